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
              v            placement <------------+-- pure ACK lane -------------+
           rx_place --writes--> dma <-------------+-- control, eligibility --> tx_sched
              ^                  | reads          |                        | grants
              +--- payload ------+                +------- TX event <--- tx_build --> MAC tx
  exc: exception frames to the host raw queue, raw frames from the host to the transmit mux
```

The specification of everything seen at the ports and registers is
[doc/interface.rst](doc/interface.rst). The microarchitecture is in
[doc/architecture.rst](doc/architecture.rst), and the design review with the
test that covers each finding is in [doc/design_review.rst](doc/design_review.rst).
Host software includes [include/bmj_regs.h](include/bmj_regs.h).

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, one folder per area, with `bmj_large.f` and `bmj_small.f` file lists |
| `dv/` | unit testbenches (`dv/unit/`), the top-level testbench and tests (`dv/tb/`, `dv/top/`), test inputs (`dv/cases/`), the test runner |
| `model/` | rumur models of the context pipeline and of connection states |
| `doc/` | specification, architecture, design review |
| `syn/` | elaboration check |
| `include/` | C register header |

## Builds

| parameter | large (default) | small |
|---|---|---|
| `DATA_W` | 256 | 64 |
| `N_CONN` | 8,192 | 1,024 |
| `N_QP` | 64 | 16 |
| `N_RTAG` | 64 | 16 |

The small build is selected by top-level parameters alone (`rtl/bmj_small.f`).

## Mutants

We check that the unit tests see real faults by planting one-line bugs
(mutants) in a copy of the RTL. These are deliberate test bugs, and the RTL
under `rtl/` is never changed. `dv/mutants/draw.py` drew the lines once with
`shuf`, half from control lines and half from datapath lines, and picked each
fault from the fixed operator list in the table's header. `make mutants`
applies each active row to its own copy, runs the named unit test, and counts
a row as killed when the testbench reports a failure, its watchdog fires or an
RTL assertion fails. A survivor listed in the known issues has status
`survivor`; it still runs but does not fail the target. A row leaves the table
only when its mutant does not build or its line is gone.

## Running

`.ci/run` installs what it needs and runs `make ci`, which is the test command.
It takes about half an hour on eight cores.

```
make ci        # lint, elab, test and mutants
make lint      # Verilator -Wall and slang on both builds
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # every unit and top-level test on fixed seeds
make model     # rumur models (outside CI)
```

## Status

Every unit of the architecture is written and connected at the top level,
and each passes its own tests. The top-level tests run the whole block
against the reference TCP peer, and they do not pass yet: the block installs
a connection and moves data both ways, but the first check that fails in most
of them is an advertised window whose right edge moves left (see Known
issues). So no end-to-end figure below is measured yet.

### Features

| area | built and tested in its unit | not built |
|---|---|---|
| receive parsing | Ethernet, one VLAN tag, IPv4 with options skipped, IPv6, TCP options with edge cases, checksums, 32-slot frame buffer, exception classification with reason codes | |
| lookup | 4-way cuckoo hash with stash and 32-entry CAM, insert and delete beside lookups, listen table | |
| context | four banks, four-port arbiter, interlock and forwarding, incarnation check, checksum squash at W | |
| receive compute | acceptance with serial arithmetic, trimming, PAWS, ACK processing, window scaling, four-range out-of-order list, SACK option, duplicate ACKs, delayed ACK, FIN, RST and challenge ACKs, stateless RST, TIME_WAIT, persist | CONNECT, LISTEN and SYN handling, keepalive, ECN |
| congestion | RTT and RTO per RFC 6298, NewReno with byte counting and fast recovery, SACK hole selection | CUBIC and DCTCP (they run NewReno) |
| transmit | send rings, segment sizing under the send limit, payload fetch with checksum, header build, pure-ACK lane at a fixed 40 cycles, piggybacking with TSecr and ECE, control class, deficit round robin, stateless RST queue | pacing calendar (paced connections are sent unpaced) |
| timers | three-level wheel, 16 ns release stage, generations, barrier cancel | |
| host | registers, queue pairs, submission fetch of up to four entries, two-entry offload, completions with phase bits, coalescing, interrupts, error state | per-connection statistics |
| DMA | 64 read tags, 256-byte bursts split at 4 KB, one lane rotation, in-order return per queue, error reporting | |
| exception path | raw receive and raw transmit | |

### Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| timer lateness, 256 due in one µs sharing slots with 8,192 not due | none early, at most 1 µs | none early, worst 58 ns | `make test` (timer_unit) |
| 8,192 timers due in one tick | all within 40 µs | worst 23.3 µs | `make test` (timer_unit) |
| DMA reads of 1,448 bytes at 1 µs latency, large build | about 100 Gb/s needed | 115.8 Gb/s | `make test` (dma_perf_large) |
| DMA reads of 1,448 bytes at 1 µs latency, small build | 25 Gb/s needed | 27.4 Gb/s | `make test` (dma_perf_small) |
| pure ACK release, unit level | one count, at most 48 cycles | 40 cycles after the stamp, 11 cycles from request to first beat | `make test` (tx_build_w256) |
| deficit round robin, 24 connections, 200 to 1,448-byte segments | fair | bytes per connection 140,026 to 141,520 | `make test` (tx_sched_basic) |
| ACK latency at the ports | one count, at most 48 | not measured (ack_latency fails first) | `make test` (ack_latency) |
| throughput, 1,024 connections | 100 Gb/s each way | not measured | `make test` (throughput) |
| 64-byte ACKs received | 148.8 Mpps, none dropped | not measured | `make test` (throughput) |
| pacing | within 16 ns, rate within 0.1% | not built | |
| clock | 480 MHz in ASAP7 | not synthesized | |

### Verification

| check | what runs | status |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint.vlt` and in the files | clean |
| `make elab` | Yosys with `read_slang`, whole design, both builds | no latch, loop, undriven or multiply driven net |
| `make test` | 35 unit tests and 18 top-level tests on fixed seeds, assertions on | unit tests pass; top-level tests are known issues |
| `make model` | rumur: context pipeline (385,952 states), connection states and retransmission against a lossy peer (711,081 states) | no error found |
| `make formal` | SymbiYosys: FIFO order, arbiter fairness and CAM proved unbounded, context pipeline to depth 30, timer release to depth 12 | all proved; not in CI yet |
| `make mutants` | one-line mutants, deliberate test bugs applied to a copy of the RTL (`dv/mutants/mutants.tsv`) | in CI: 18 killed, 2 known survivors, 2 equivalent and 1 waived by argument |

The top-level testbench (`dv/tb`) is class-based SystemVerilog: a MAC model
at wire timing that writes pcap files, an AXI4 host memory with random
latency, reordering and error injection, a host driver, and a TCP peer
written from RFC 9293, RFC 5681, RFC 6298 and RFC 7323 behind a link that
drops, duplicates, reorders, corrupts and delays. tshark checks checksums and
reassembled streams. The testbench was checked against a behavioural stand-in
for the block (`dv/tb/bmj_ref_top.sv`, tests `tb_ref_*`).

Coverage is not collected yet, and `make pnr` and `make synth` do not exist
yet.

### Known issues

Failing tests are listed with their reason in `dv/known_issues.txt`, and
`make test` reports them apart from its count.

1. A data segment whose header was built before a window update can leave
   after the update, carrying the older window, so the advertised right edge
   moves left. This is the first failure of most top-level tests. A trial fix
   that refreshed queued data segments from every pure ACK and control
   segment of their connection moved the top-level tests past this point but
   broke the segment builder's own tests, so it is not in the design. It also
   showed the next fault: the receive compute keeps its window edge
   (`rcv_edge`) from events that send no segment, so a later window can be
   rounded up past the free posted space.
2. `POST_RECV` beyond `N_RING` outstanding buffers is not refused by the
   receive compute, which completes it with `OK` and widens the window, while
   `bmj_rx_place` refuses it with `RING_FULL`. Data landing in the refused
   range is lost, so host software must keep at most `N_RING` buffers
   outstanding per connection.
3. The `STATE` completion for a closed connection is written when the
   connection is released, before the close barrier completes its sends and
   buffers with `ABORTED`, which is the reverse of the specified order.
4. Not built: pacing calendar (second-review cases R1 and R5, B4), CONNECT,
   LISTEN, UNLISTEN and SYN handling (these commands get no completion),
   keepalive, ECN, CUBIC, DCTCP, per-connection statistics.
5. Timing has not been synthesized. Known long paths: the receive compute
   chains several 32-bit adds in X1 (event-only sums should move before A),
   SACK hole selection in the transmit compute, the TCP option ripple in the
   parser, 52-bit burst address increments in the DMA, and the arbiter at A.
6. The ACK lane's exact count holds with the transmitter idle. An ACK due
   while a frame is leaving waits for the frame boundary.
7. SACK recovery counts a hole as lost when any SACKed byte lies above it
   (RFC 6675 uses three), and retransmissions are limited by NewReno's
   inflated cwnd rather than pipe. Persist can send one needless probe when
   an ACK closes the window with nothing queued.
8. Several files exceed the 600-line split guideline (`bmj_rx_place.sv`,
   `bmj_tx_build_ring.sv`, `bmj_tx_build_seg.sv`, `bmj_tx_sched.sv`).
9. Mutants M32 and M33 survive: no test uses a connection before its
   initialization, so the transmit ring state sweep is not observed, and the
   host test writes `IPV6_1` only once from zero. M14 is waived, and M26 and
   M30 are marked equivalent, by argument from the RTL, not by an eqy proof.
   Seven rows left the table because edits moved their lines, so it holds 23
   rows until the next draw adds seven.
10. The timer takes about six cycles per command. Bursts of commands queue
    (one entry per record, so nothing is lost) and arms are then late.
    Timer and release use bits are memories with several ports.
11. Queues without back-pressure in `bmj_tx_build`, `bmj_tx_sched` and
    `bmj_rx_place` are sized by argument, with an overflow assertion, and
    not proved.
