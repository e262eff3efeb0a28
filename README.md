# Bemidji-TOE

Bemidji-TOE is a full-offload TCP/IP engine for 100GbE storage adapters, written
in SystemVerilog. The host keeps its sockets and drives the block through
submission and completion rings in host memory, and the block runs TCP beneath
them for up to 8,192 hardware-resident IPv4 and IPv6 connections, moving payload
between the wire and host buffers by DMA with no copy.

```
 MAC rx --> rx_parse --key--> lookup --RX event FIFO--+
              |  frame buffer                         v
              |            timer --expiry------> ctx pipeline <-- conn <-- host <-- SQ/CQ rings
              |                                   | X: rx_tcp, cc   (receive compute)
              |                                   | X: tx_compute   (transmit compute)
              v            placement <------------+-- ACK state, pure ACK lane --+
           rx_place --writes--> dma <-------------+-- control, eligibility --> tx_sched
              ^                  | reads          |                        | grants
              +--- payload ------+                +------- TX event <--- tx_build --> MAC tx
  exc: exception frames to the host raw queue, raw frames from the host to the transmit mux
  stats: global counters behind the register block
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst). The microarchitecture is in
[doc/architecture.rst](doc/architecture.rst), the design review with the
test that covers each finding is in [doc/design_review.rst](doc/design_review.rst),
and the test plan is [doc/test_plan.rst](doc/test_plan.rst).
Host software includes [include/bmj_regs.h](include/bmj_regs.h).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder per area, with `bmj_large.f` and `bmj_small.f` file lists; `rtl/common/macros/` holds simulation models of the ASAP7 register-file macros |
| `dv/` | unit testbenches (`dv/unit/`), the top-level testbench and tests (`dv/tb/`, `dv/top/`), test inputs (`dv/cases/`, with their generator), the test runner, mutants |
| `model/` | rumur models of the context pipeline and of connection states |
| `formal/` | SymbiYosys proofs with their fault runs |
| `doc/` | specification, architecture, design review, test plan |
| `syn/` | elaboration check, ORFS synthesis config, SDC and timing scripts |
| `include/` | C register header |

## Builds

| parameter | large (default) | small |
|---|---|---|
| `DATA_W` | 256 | 64 |
| `N_CONN` | 8,192 | 1,024 |
| `N_QP` | 64 | 16 |
| `N_RTAG` | 64 | 16 |

The small build is selected by top-level parameters alone (`rtl/bmj_small.f`).

## Running

`.ci/run` installs what it needs and runs `make ci`, which is the test command.

```
make ci        # lint, elab, test and mutants
make lint      # Verilator -Wall and slang on both builds
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # every unit and top-level test on fixed seeds
make mutants   # one-line mutants against their unit tests, and eqy for the equivalent ones
make model     # rumur models (outside CI)
make formal    # SymbiYosys proofs (outside CI)
make synth     # ORFS synthesis and slow-corner timing, unit by unit (outside CI)
```

## Mutants

We check that the unit tests see real faults by planting one-line bugs
(mutants) in a copy of the RTL. These are deliberate test bugs, and the RTL
under `rtl/` is never changed. `dv/mutants/draw.py` drew the lines with
`shuf` in three draws, half from control lines and half from datapath lines,
and picked each fault from the fixed operator list in the table's header.
`make mutants` applies each active row to its own copy, runs the named unit
test, and counts a row as killed when the testbench reports a failure, its
watchdog fires or an RTL assertion fails. A survivor listed in the known
issues has status `survivor`; it still runs but does not fail the target. A
row marked `equivalent` is proved equal to the RTL by eqy
(`dv/mutants/equiv.sh`), which `make mutants` also runs. A row leaves the
table only when its mutant does not build or its line is gone.

## Status

Every unit of the architecture is written and connected at the top level. An
established connection installed by the host carries data both ways through
every unit, and the top-level tests run the whole block against the reference
TCP peer. 30 of the 36 top-level tests pass, and every unit test passes. The
tests that fail are listed with their reason in `dv/known_issues.txt` and
below. The listen table takes `LISTEN` and `UNLISTEN`, but connection setup
and teardown in hardware (`CONNECT`, the passive open, the closing states
beyond the FIN after `CLOSE`), SACK recovery per RFC 6675, keepalive and ECN
are not built yet.

### Features

| area | built and tested | not built |
|---|---|---|
| receive parsing | Ethernet, one VLAN tag, IPv4 with options skipped, IPv6, TCP options with edge cases, checksums, 32-slot frame buffer, exception classification with reason codes | |
| lookup | 4-way cuckoo hash with stash and 32-entry CAM, insert and delete beside lookups, listen table with `LISTEN` and `UNLISTEN` by address and port (wildcard address, exact before wildcard) | the listener's queue pair, backlog and options are checked but not kept |
| context | four banks, four-port arbiter, interlock and forwarding, incarnation check, checksum squash at W | |
| receive compute | acceptance with serial arithmetic, trimming, PAWS, ACK processing, window scaling, stateless window rule, four-range out-of-order list, SACK option, duplicate ACKs, delayed ACK, FIN, RST and challenge ACKs with a rate limit, stateless RST, TIME_WAIT, persist, ACK state sent at every change | `CONNECT`, passive open (a SYN on a listener is dropped without reply or count), the closing states beyond the FIN after `CLOSE`, keepalive, ECN |
| congestion | RTT and RTO per RFC 6298, NewReno with byte counting and fast recovery; CUBIC (RFC 9438) and DCTCP (RFC 8257) rules in the compute and their side engines (cube root, window target, alpha), connected at the top level and tested in their units | SACK recovery per RFC 6675, limited transmit, DCTCP's receiver side (CE echo); no top-level test runs CUBIC or DCTCP |
| transmit | send rings answering each command with its status (a `CLOSE` takes no ring entry), segment sizing under the send limit, payload fetch with checksum, header build, pure-ACK lane at a fixed 40 cycles, ACK fields, send edge and TSval patched at departure (RFC 1624), control class, deficit round robin, stateless RST queue; pacing calendar of 16 ns slots with wire-time bookings, and the output gate in the transmit mux for paced data and for other booked frames (lane ACKs and RSTs are not gated) | |
| timers | three-level wheel with a command pipeline, rearms and cancels in place in levels 1 and 2, structural moves in level 0 and for barriers, 16 ns release stage, generations | |
| host | registers, queue pairs, submission fetch of up to four entries with up to 32 fetches in flight, two-entry offload, POST_RECV decided by the receive ring, `CONN_STATS`, completions with phase bits, coalescing, interrupts, error state | |
| DMA | 64 read tags, 256-byte bursts split at 4 KB, one lane rotation, in-order return per queue, error reporting, a release report once a write's source has been read (receive frame slots are freed then) | |
| exception path | raw receive with class and reason, at most 8 raw frames waiting, raw transmit | |
| statistics | 48 global 64-bit counters with split carry and consistent halves; per-connection counters of segments and bytes each way, retransmissions and duplicate ACKs, read with `CONN_STATS` | counter 15 (SYNs dropped for a full backlog) is not driven |

### Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| ACK latency at the ports, delayed ACK off, transmitter idle | one count, at most 48 cycles | 40 cycles in all 336 samples; segments bunched closer than wire spacing 40 to 44 cycles, within the specified bound, over 288 samples | `make test` (ack_latency, ack_back_to_back) |
| timer lateness, 256 due in one µs sharing slots with 8,192 not due | none early, at most 1 µs | none early, worst 58 ns | `make test` (timer_unit) |
| 8,192 timers due in one tick | all within 40 µs | worst 23.2 µs | `make test` (timer_unit) |
| timer commands at 148.8 Mpps, 1,024 connections, 256 expiring per µs | filed within the specified 128 cycles, none late from queueing | worst 71 cycles, worst 90 ns late, no expiry on a superseded deadline | `make test` (timer_unit) |
| close barrier on a keepalive parked in level 2 | within the specified 256 cycles | 12 cycles | `make test` (timer_unit) |
| DMA reads of 1,448 bytes at 1 µs latency, large build | about 100 Gb/s needed | 115.3 Gb/s | `make test` (dma_perf_large) |
| DMA reads of 1,448 bytes at 1 µs latency, small build | 25 Gb/s needed | 27.4 Gb/s | `make test` (dma_perf_small) |
| deficit round robin, 24 connections, 200 to 1,448-byte segments | fair | bytes per connection 140,026 to 141,520 | `make test` (tx_sched_basic) |
| throughput, 1,024 connections, 1,448-byte payloads, 1 µs host reads, over 400,000 cycles | 100 Gb/s each way | receive 100.000 Gb/s on the wire (94.150 Gb/s payload), transmit 84.569 Gb/s on the wire (74.105 Gb/s payload); installs of 1,040 connections end at cycle 185,203 | `make test` (throughput) |
| 64-byte ACKs received | 148.8 Mpps, none dropped | 148.81 Mpps, none dropped | `make test` (throughput) |
| pacing at the scheduler and gate, 18 paced connections at 0.2 to 60 Gb/s beside unpaced, control and raw traffic | within 16 ns, rate within 0.1% | every paced start 0 to 4 ns after its departure, worst long-run rate error 0.016%; the gate is in the transmit mux, but no top-level test runs a paced connection | `make test` (tx_sched_pace) |
| clock | 480 MHz in ASAP7 | not met in most units synthesized so far (table below) | `make synth` |

`make synth` runs the ORFS synthesis step on each unit of the large build and
times it at the slow corner (SS, 2,083 ps) before placement, so nets are not
buffered yet. The whole block was not synthesized in one run, for time and
memory on this machine. The RAM wrapper maps every array over 4,096 bits to
a grid of `fakeregfile` tiles (doc/architecture.rst, RAM macros). Tiled RAMs
with a registered output now register a copy of their inputs per block of
4 x 4 tiles instead, and large FIFOs keep their first words in flops, so no
pop reaches a tile address. Rows are from different revisions of the RTL, as
the notes say.

| unit | cells | macros | area (µm²) | worst slack (ps) | notes |
|---|---|---|---|---|---|
| bmj_rx_parse | 38,902 | 64 | 23,485 | +68 | before this revision's changes |
| bmj_stats | 7,115 | 0 | 1,000 | +1,258 | before the per-connection counters |
| bmj_lookup | 191,935 | 640 | 204,336 | +1,218 | input copies per 8 tile rows, before the listen commands; 37 minutes |
| bmj_exc | 31,838 | 4 | 5,536 | +1,018 | input copies per 8 tile rows |
| bmj_dma | 77,972 | 20 | 15,837 | −60 | two attempts, before the early slot release |
| bmj_tx_compute | 12,374 | 0 | 1,916 | −75 | first of two timing changes; the second is not synthesized |
| bmj_ctx | 193,395 | 2,324 | 664,876 | −990 | input copies per 8 tile rows, before the FIFO change and the congestion result port; worst path a copy in the congestion bank driving 289 loads |
| bmj_rx_tcp | 42,558 | 0 | 6,363 | −1,628 | before the ACK-state and split changes |
| bmj_conn | 46,616 | 448 | 129,569 | −2,426 | every reported path crosses the unregistered pointer RAM of `bmj_conn_queue` (389 loads) |
| bmj_tx_sched | 32,008 | 391 | 110,541 | −6,485 | before the input copies |
| bmj_rx_place | 146,403 | 1,216 | 354,354 | −36,176 | before the input copies |
| bmj_timer | | | | | not finished: killed after 47 minutes |
| bmj_host, bmj_tx_build | | | | | not synthesized (host stopped after 40 minutes in ABC) |

### Verification

| check | what runs | status |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint.vlt` and in the files | clean |
| `make elab` | Yosys with `read_slang`, whole design, both builds | no latch, loop, undriven or multiply driven net |
| `make test` | 56 unit tests, 36 top-level tests and 23 runs of the testbench against its behavioural stand-in, on fixed seeds, assertions on | unit and stand-in tests pass; 30 top-level tests pass and 6 are known issues |
| `make mutants` | 30 one-line mutants, deliberate test bugs applied to a copy of the RTL (`dv/mutants/mutants.tsv`), and eqy on the equivalent ones | in CI: 25 active rows, 3 known survivors (M32, M37, M39, run against the top-level tests init_doorbell, ack_interleaved and csum_ipv4), 2 proved equivalent by eqy, none waived |
| `make model` | rumur: context pipeline (385,952 states, 52 s), connection states from the open to TIME_WAIT against a lossy, reordering peer (1,260,571 states, 12 s), retransmission and close against that peer (711,081 states, 7 s) | no error found |
| `make formal` | SymbiYosys: FIFO order, arbiter fairness and CAM proved unbounded, context pipeline to depth 30, timer release to depth 12 | timer release rerun and proved; the others not rerun after this revision's changes; not in CI |

Coverage is not collected yet, and `make pnr` does not exist yet.

The top-level testbench (`dv/tb`) is class-based SystemVerilog: a MAC model
at wire timing that writes pcap files, an AXI4 host memory with random
latency, reordering and error injection, a host driver, and a TCP peer
written from RFC 9293, RFC 5681, RFC 6298 and RFC 7323 behind a link that
drops, duplicates, reorders, corrupts and delays. The peer checks on every
frame that the ACK number never moves back and that the right edge follows
the specified window rule. tshark checks checksums and reassembled streams.
The testbench was checked against a behavioural stand-in for the block
(`dv/tb/bmj_ref_top.sv`, tests `tb_ref_*`).

### Known issues

Failing tests are listed with their reason in `dv/known_issues.txt`, and
`make test` reports them apart from its count.

1. Transmit reaches 84.569 Gb/s on the wire in `throughput` against the
   100 Gb/s target, while receive reaches 100.000 Gb/s and 148.81 Mpps of
   pure ACKs with none dropped. Unpaced and control bookings carry 24 ns of
   slack, which caps unpaced 1,448-byte segments at about 84% of the wire.
   Booking unpaced frames with no slack gave 93.356 Gb/s in one run of the
   same test, and was taken back because raw frames then missed the
   scheduler tests' bounds (`tx_sched_pace`, `_r1`, `_late_base`).
   Submission entries are dispatched one at a time, about 8 cycles each
   (estimated, not measured).
2. The top-level peer counts as unexplained the duplicate ACKs that answer
   frames the block dropped for want of a frame slot, and `min_segments`
   offers one connection's minimum frames 2 cycles apart (about 240 Mpps,
   above line rate), which the per-connection interlock takes one every 3
   cycles, so frames are dropped there. In `completion_ring_full` frames are
   dropped for want of a frame slot while the completion ring is full (seen
   with a probe on the drop count's event), and why the slots run out there
   is not found. `bmj_exc` still frees its slots at the write response.
3. `CONN_STATS` counts a segment sent when it is built, so a pure ACK that
   the ACK lane drops, or one rebuilt after a full lane, is counted though it
   does not leave once (`conn_stats`). `CONN_STATS` holds dispatch while four
   records wait for their writes or completions, and its completions leave
   in order across queue pairs.
4. In `counters` the silent peer's connection is not reported closed with
   `TIMEOUT` within the test, so counters 20 and 21 are not compared on the
   block; the cause is not analysed. Counter 15 is never counted, because
   the passive open is not built.
5. Not built: `CONNECT` (no completion) and the passive open (a SYN on a
   listener is dropped without reply or count), the SYN backlog, simultaneous
   open and close, the closing states, RST rules and TIME_WAIT of the
   specification's connection states beyond the FIN after `CLOSE` (the
   receive compute closes on an exact RST in every synchronized state, while
   the specification has TIME_WAIT ignore it), and `LISTEN` keeps no queue
   pair, backlog or options yet. SACK recovery per RFC 6675 (a hole counts as
   lost when any SACKed byte lies above it, and retransmissions are limited
   by NewReno's inflated cwnd), limited transmit, keepalive (the probe
   interval and per-connection enable are not specified yet), ECN and
   DCTCP's receiver side (CE echo), and review case B4 with 1,024
   connections. No top-level test runs CUBIC, DCTCP or a paced connection.
6. Pacing, by reasoning and unit tests only: control segments can wait up to
   `PACE_LEAD` for their booking under paced load, raw frames book 1,542
   bytes whatever their length, lane ACKs and RSTs are not booked and can
   delay a paced segment by up to 11.4 ns, and the gate needs its candidate
   unchanged for about 6 cycles, which adds a gap between back-to-back short
   control frames. The pacing rate counts payload plus 90 bytes per segment,
   so IPv6 or no-timestamp connections are paced about 1.3% off. A forward
   step of the time input past the 33 µs calendar stops paced connections
   until the walk catches up, and after a backward step paced bookings made
   before it can hold every grant. The 64-entry queue of congestion results
   is sized by reasoning, with an assertion.
7. Timing is not met at 480 MHz in seven of the eleven units synthesized
   (table above), `bmj_timer`'s synthesis did not finish, and `bmj_host` and
   `bmj_tx_build` are not synthesized. `bmj_conn` misses on the unregistered
   pointer RAM of `bmj_conn_queue`, and RAMs without a registered output
   still drive every tile from one address. The timer's 7,936-bit bin array
   in `bmj_timer_release.sv` is outside the RAM wrappers, because it is read
   in the cycle its address arrives. The tile input copies and FIFO head
   slots are exercised only by `ram_macros`, since unit tests simulate the
   plain array. The `fakeregfile` models assume that a read of the address
   being written returns the old word and that read data holds while the
   read enable is low, which the platform does not specify. `bmj_dma` misses
   by 60 ps after two attempts. The ACK lane's checksum now sums six terms.
8. `bmj_timer_wheel.sv` (820 lines), `bmj_tx_build_out.sv` and
   `bmj_rx_place.sv` (685 each) and `bmj_conn.sv` (670) are above the
   600-line split guideline, counting ports and comments.
9. Mutants M32, M37 and M39 survive (`dv/mutants/mutants.tsv` gives each
   reason), also against the top-level tests `init_doorbell`,
   `ack_interleaved` and `csum_ipv4` now named in their rows (`make
   mutants`).
10. Timer deadlines are 32-bit microsecond counts, so a timer can be armed at
    most about 35 minutes ahead. A command for a record in the level-0 slot
    being walked waits for that walk, and cascades use only the cycles that
    commands leave free. The ordering property `f_last_command_wins` runs as
    SVA in simulation and is not proved in SymbiYosys, because the wheel
    clears 8,192 heads after reset at any size.
11. The transmit builder's record of the last ACK state sent lives only while
    the connection has an entry in its ACK state table, so after the entry is
    reused a lane ACK repeating a state already sent is not dropped.
    `txs.last_ack_sent` is recorded when a frame is built, not when it
    leaves. Required replies leave 42 cycles after the stamp. Nothing sets
    the hold bit for DCTCP's CE-change ACK yet.
12. CUBIC uses a reduction factor of 179/256 (0.7 in RFC 9438). NewReno and
    CUBIC connections do not react to ECE.
13. An in-order segment that overlaps bytes already held out of order is cut
    at that range and the peer must resend the rest. A connection's closing
    `STATE` entry waits for the transmit builder's completion queue to empty.
14. Queues without back-pressure in `bmj_tx_build`, `bmj_tx_sched` and
    `bmj_rx_place` are sized by argument, with an overflow assertion, and not
    proved. The global counter of opened connections also counts an `OFFLOAD`
    that fails with `TUPLE_IN_USE`, which the closed counter counts too.
15. The specification does not say whether data may arrive for a
    `POST_RECV` buffer as soon as its completion is written. The block can
    write the completion before the receive compute has the buffer, so a
    segment in that gap is trimmed, and the peer in `recv_buffers` counts
    the duplicate ACKs that follow as unexplained.
16. No limit on posted raw buffers is specified. In one run, 64
    `RAW_POST_RECV` entries posted ahead of `OFFLOAD` entries on the same ring
    kept those from completing within 400,000 cycles. `ack_interleaved` mixes
    only connections with one option set, and the specification does not say
    how ACKs of connections with different option sets share the port.
