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
TCP peer. 16 of the 28 top-level tests pass, and every unit test passes. The
tests that fail are listed with their reason in `dv/known_issues.txt` and
below. Connection setup and teardown in hardware (CONNECT, LISTEN, the
closing states), SACK recovery per RFC 6675, keepalive, ECN, and the
output gate that applies pacing at the ports are not built yet.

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
| ACK latency at the ports, delayed ACK off, transmitter idle | one count, at most 48 cycles | 40 cycles in all 336 samples; bunched back-to-back segments miss it (known issue 1) | `make test` (ack_latency) |
| timer lateness, 256 due in one µs sharing slots with 8,192 not due | none early, at most 1 µs | none early, worst 58 ns | `make test` (timer_unit) |
| 8,192 timers due in one tick | all within 40 µs | worst 23.2 µs | `make test` (timer_unit) |
| timer commands at 148.8 Mpps, 1,024 connections, 256 expiring per µs | filed within the specified 128 cycles, none late from queueing | worst 71 cycles, worst 90 ns late, no expiry on a superseded deadline | `make test` (timer_unit) |
| close barrier on a keepalive parked in level 2 | within the specified 256 cycles | 12 cycles | `make test` (timer_unit) |
| DMA reads of 1,448 bytes at 1 µs latency, large build | about 100 Gb/s needed | 115.3 Gb/s | `make test` (dma_perf_large) |
| DMA reads of 1,448 bytes at 1 µs latency, small build | 25 Gb/s needed | 27.4 Gb/s | `make test` (dma_perf_small) |
| deficit round robin, 24 connections, 200 to 1,448-byte segments | fair | bytes per connection 140,026 to 141,520 | `make test` (tx_sched_basic) |
| throughput, 1,024 connections | 100 Gb/s each way | not measured (the test ends first, known issue 8) | `make test` (throughput) |
| 64-byte ACKs received | 148.8 Mpps, none dropped | not measured (as above) | `make test` (throughput) |
| pacing at the scheduler and gate, 18 paced connections at 0.2 to 60 Gb/s beside unpaced, control and raw traffic | within 16 ns, rate within 0.1% | every paced start 0 to 4 ns after its departure, worst long-run rate error 0.016%; not yet at the ports (known issue 9) | `make test` (tx_sched_pace) |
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
| `make test` | 49 unit tests, 28 top-level tests and 15 runs of the testbench against its behavioural stand-in, on fixed seeds, assertions on | unit and stand-in tests pass; 16 top-level tests pass and 12 are known issues |
| `make mutants` | 30 one-line mutants, deliberate test bugs applied to a copy of the RTL (`dv/mutants/mutants.tsv`), and eqy on the equivalent ones | in CI: 25 active rows, 3 known survivors (M32, M37, M39), 2 proved equivalent by eqy, none waived |
| `make model` | rumur: context pipeline (385,952 states), connection states and retransmission against a lossy peer (711,081 states) | no error found; not rerun after this revision's changes |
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

1. Minimum segments of one connection bunched 2 cycles apart (faster than
   wire timing) reach W 3 cycles apart because of the per-connection
   interlock, so from the twelfth segment of a burst the ACK leaves after 41
   cycles (`ack_back_to_back`). The architecture lets bunched frames wait in
   the receive FIFO, so the specification must still say whether the fixed
   count covers them.
2. Frame slots are freed only when the DMA write response of their payload
   arrives, so bunched minimum frames with data run out of the 32 slots when
   host write latency exceeds about 100 cycles, and frames are dropped
   (`min_segments`). Freeing a slot once `bmj_dma_wr` has read it is the
   planned fix.
3. The peer sees three duplicate ACKs that no received segment explains in
   `recv_buffers`, `lossy_link` and `completion_ring_full`. The cause is not
   found. Frames dropped for want of a slot explain some of them.
4. A `SEND` on an aborted handle completes with `RING_FULL` instead of
   `UNKNOWN_CONN`, because the send ring answers only accepted or refused
   (`abort_reoffload`). A `CLOSE` behind `N_RING` queued sends is refused with
   `RING_FULL`, and the specification does not say whether it may be
   (`close_cwnd_limited`).
5. `zero_window` expects window probes at the 20 µs `RTO_MIN` it sets, but the
   specified RTO is at least SRTT + 1,024 µs (the timestamp granule), so its
   first probe comes after its 200,000-cycle limit. The test needs rework.
6. With 1,024 connections at 1 µs host read latency, the 1,040 `OFFLOAD`
   commands take about 316,000 cycles and transmit falls far short of line
   rate, so `throughput` ends before its measured window. The throughput and
   pure-ACK rate targets are not measured.
7. `smoke_ipv4` and `multi_conn_64` passed earlier in this revision's
   development and fail since the last merges (the shared testbench's new
   reset and timer tests, and pacing): the receive compute's assertion
   `a_rcv_edge_within_unit` fires in `smoke_ipv4`, and the peer sees three
   unexplained duplicate ACKs in `multi_conn_64`. The cause is not found.
8. A one-cycle reset in mid-traffic fires the assertion `a_count_step` in the
   interrupt unit's microsecond clock (`reset_first_access`).
9. Not built: CONNECT, LISTEN, UNLISTEN and SYN handling with the closing
   states (these commands get no completion), SACK recovery per RFC 6675
   (a hole counts as lost when any SACKed byte lies above it, and
   retransmissions are limited by NewReno's inflated cwnd), limited transmit,
   keepalive, ECN, the connection of the CUBIC and DCTCP side engines to the
   receive compute, the use of the output gate and raw-frame bookings in the
   transmit mux (so paced segments can leave before their departure, and the
   pacing figures are measured at the scheduler and gate only), review case
   B4 with 1,024 connections, per-connection statistics, global counters 15
   and 16, and a count of retransmission timeouts.
10. Timing is not met at 480 MHz in seven of the nine units synthesized, and
    five units are not synthesized yet. `bmj_timer` and `bmj_exc` keep arrays
    over 4,096 bits outside the RAM wrappers. The `fakeregfile` models assume
    that a read of the address being written returns the old word and that
    read data holds while the read enable is low, which the platform does not
    specify. `bmj_dma` misses by 60 ps after two attempts.
11. `bmj_rx_tcp.sv`, `bmj_tx_build_ring.sv`, `bmj_tx_sched.sv` and
    `bmj_rx_place.sv` are still over the 600-line split guideline.
12. Mutants M32, M37 and M39 survive (`dv/mutants/mutants.tsv` gives each
    reason). M32 needs a test that uses a connection before its
    initialization message.
13. Timer deadlines are 32-bit microsecond counts, so a timer can be armed at
    most about 35 minutes ahead. A command for a record in the level-0 slot
    being walked waits for that walk, and cascades use only the cycles that
    commands leave free. The ordering property `f_last_command_wins` runs as
    SVA in simulation and is not proved in SymbiYosys, because the wheel
    clears 8,192 heads after reset at any size.
14. The transmit builder's record of the last ACK state sent lives only while
    the connection has an entry in its ACK state table, so after the entry is
    reused a lane ACK repeating a state already sent is not dropped.
    `txs.last_ack_sent` is recorded when a frame is built, not when it
    leaves. Required replies leave 42 cycles after the stamp. Nothing sets
    the hold bit for DCTCP's CE-change ACK yet.
15. CUBIC uses a reduction factor of 179/256 (0.7 in RFC 9438). NewReno and
    CUBIC connections do not react to ECE.
16. An in-order segment that overlaps bytes already held out of order is cut
    at that range and the peer must resend the rest. A connection's closing
    `STATE` entry waits for the transmit builder's completion queue to empty.
17. Every grant books wire time, including grants whose TX event finds
    nothing to send, unpaced and control bookings are 24 ns longer than the
    frame, control and unpaced data book no sooner than `PACE_LEAD` ahead
    (so a delayed ACK or window update waits that long for its booking), and
    grants stop while the wire is booked `PACE_LEAD` ahead. By
    that rule unpaced data is capped at about 84% of 100 Gb/s (found by
    reasoning, not measured). The pacing rate counts payload plus 90 bytes
    per segment, so IPv6 or no-timestamp connections are paced about 1.3%
    off. A forward step of the time input past the 33 µs calendar stops
    paced connections until the walk catches up, and after a backward step
    paced bookings made before it can hold every grant.
18. Queues without back-pressure in `bmj_tx_build`, `bmj_tx_sched` and
    `bmj_rx_place` are sized by argument, with an overflow assertion, and not
    proved. The global counter of opened connections also counts an `OFFLOAD`
    that fails with `TUPLE_IN_USE`, which the closed counter counts too.
