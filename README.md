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
make ci        # lint, elab, test, coverage, formal and mutants
make lint      # Verilator -Wall and slang on both builds
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # every unit and top-level test on fixed seeds
make coverage  # the tests with line, branch and covergroup coverage, and the report
make formal    # SymbiYosys proofs and their fault runs
make mutants   # one-line mutants against their unit tests, and eqy for the equivalent ones
make model     # rumur models (outside CI)
make synth     # ORFS synthesis, placement and slow-corner timing, unit by unit (outside CI)
make pnr       # ORFS layout to the routed chip, timed at both corners, unit by unit (outside CI)
make soak      # constrained-random soak on more seeds and longer runs (outside CI)
```

`make ci` runs lint, elab and formal beside the tests and prints each stage's
wall time, the longest twenty tests, builds and mutant rows, and the processor
seconds of the tests and of the builds. In `make ci` the tests are built with
Verilator's line and branch coverage and the covergroups (`COVERAGE=1`), every
test writes its `coverage.dat`, and `dv/coverage/report.py` merges them into
`build/coverage/report.txt`. The report gives each unit's share of RTL lines and
branches hit against a target of 90%, the points left out with their reasons
(`dv/coverage/exclude.tsv`), the points missed by every unit below the target,
and every covergroup bin hit or not. A unit below the target is listed and does
not fail CI, while a passing test without coverage data, a file that does not
parse or a missing cover point does. A failing test stops before it writes its
data, so it is named in the report and adds nothing to the figures. The
mutants are built with the same options so that they find the tests' C++ in the
compiler cache. `JOBS` sets the parallelism (all cores
by default), and every build shares a compiler cache in `build/ccache` when
ccache is installed. A mutant's baseline is the test stage's result when that
stage passed the test on the same tree, so it is not built or run again.

## Mutants

We check that the unit tests see real faults by planting one-line bugs
(mutants) in a copy of the RTL. These are deliberate test bugs, and the RTL
under `rtl/` is never changed. `dv/mutants/draw.py` drew the lines with
`shuf` in five draws, half from control lines and half from datapath lines,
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
TCP peer. `CONNECT` opens a connection in hardware (`open_active_ipv4` and
`_ipv6`), a SYN on a listener opens a passive connection with the listener's
queue pair, backlog and options (`open_passive_ipv4` and `_ipv6`,
`syn_flood`), and the closing states follow a `CLOSE` or the peer's FIN
(`simultaneous_close`). A new SYN for a tuple in `TIME_WAIT` ends that
connection and opens a new one on the listener (`tw_reuse_*`). Thousands of connections open and close in sequence
and every context ID returns to the free list (`offload_recycle`,
`conn_recycle`). NewReno, CUBIC and DCTCP connections recover from loss with
and without SACK (`cc_lossy_*`) and reduce their window on ECE (`ecn_*`).
A constrained-random soak test runs three bulk connections of 1 MB or more
each way beside about 170 others that open by `OFFLOAD`, `CONNECT` and passive
open, send and close or abort, with random sends and posted buffers, over a
link with every impairment (`soak_1` to `soak_3`). The tests that fail are listed
with their reason in `dv/known_issues.txt` and below.

### Features

| area | built and tested | not built |
|---|---|---|
| receive parsing | Ethernet, one VLAN tag, IPv4 with options skipped, IPv6, TCP options with edge cases, checksums, 32-slot frame buffer, exception classification with reason codes, ECN bits | |
| lookup | 4-way cuckoo hash with stash and 32-entry CAM, insert and delete beside lookups, a full table reported as `LOOKUP_FULL`, listen table with `LISTEN` and `UNLISTEN` by address and port (wildcard address, exact before wildcard) keeping the listener's queue pair, backlog and options | |
| connections | `OFFLOAD`; `CONNECT` with MSS, window scale, SACK-permitted, timestamps and ECN setup, SYN retry with backoff and a retry limit, `STATE` entry with the negotiated options; simultaneous open; passive open with the listener's queue pair, backlog (counter 15) and options, ISS from `ISN_KEY`, SYN-ACK retry, SYNs repeated during the insert kept on one context, SYNs with no free context or pending entry counted (counter 24), backlog counts kept apart for a listener added again at the same index; PAWS, challenge ACK and a FIN on the last handshake ACK in `SYN_RCVD`; `CLOSE` during the handshake kept; a new SYN (RFC 6191) reopens a `TIME_WAIT` connection through its release and a passive open held until the old tuple is deleted (counter 23); the free list, listen commands, listener SYN stages and close barrier in their own modules | |
| context | four banks, four-port arbiter, interlock and forwarding, incarnation check, checksum squash at W | |
| receive compute | acceptance with serial arithmetic (a zero-length segment exactly at the right edge is taken for its ACK), trimming, PAWS, ACK processing, window scaling, stateless window rule, four-range out-of-order list, SACK option, duplicate ACKs, delayed ACK, FIN, RST and challenge ACKs with a rate limit (a RST in TIME_WAIT is ignored), stateless RST, closing states and TIME_WAIT, persist, keepalive with its own interval register and a per-connection enable, CE state with ECE by the RFC 3168 rule or by DCTCP's, ACK state sent at every change, an in-order segment placed whole over ranges held out of order | |
| congestion | RTT and RTO per RFC 6298 with backoff, NewReno per RFC 6582 with byte counting, limited transmit (RFC 3042), SACK recovery per RFC 6675 (a four-range scoreboard, IsLost with DupThresh, pipe, NextSeg rules 1 to 4), CUBIC (RFC 9438) and DCTCP (RFC 8257) with their side engines, connected at the top level; the reaction to ECE of NewReno, CUBIC and DCTCP (RFC 3168 section 6.1.2, RFC 8257) at most once per window of data; a SACK recovery started by the duplicate ACK whose own scoreboard makes `SND.UNA` lost; a spurious RTO detected by the timestamp echo and undone (RFC 3522, RFC 4015, counter 22) | |
| transmit | send rings answering each command with its status (a `CLOSE` takes no ring entry), segments up to the 9,000-byte MSS that `CONNECT` allows, segment sizing under the send limit, less the SACK option a segment carries (RFC 6691), payload fetch with checksum, header build with ECT(0) on new data of ECN connections and CWR on the first new data after a cut for ECE, pure-ACK lane at a fixed 40 cycles, ACK fields, send edge and TSval patched at departure (RFC 1624), control class, deficit round robin, stateless RST queue, SYN and SYN-ACK; pacing calendar of 16 ns slots with wire-time bookings, and the output gate in the transmit mux for paced data and for other booked frames (lane ACKs and RSTs are not gated) | |
| timers | three-level wheel with a command pipeline, rearms and cancels in place in levels 1 and 2, structural moves in level 0 and for barriers, 16 ns release stage with its bin heads in RAM, generations | |
| host | registers, queue pairs, submission fetch of up to four entries with up to 32 fetches in flight, two-entry offload, POST_RECV decided by the receive ring, `CONN_STATS`, completions with phase bits, `SQ_HEAD` moved once a chunk of entries is dispatched, coalescing, interrupts, error state; a full completion ring holds back only its own queue pair, through admission at dispatch and held closing reports (`completion_ring_full`, `cpl_isolation_*`); status registers `FREE_CONN`, `LOOKUP_USED`, `TIMER_USED`, `SCHED_USED` and `BUSY` from running counts kept in the units | |
| DMA | 64 read tags, 256-byte bursts split at 4 KB, one lane rotation, in-order return per queue, error reporting, a release report once a write's source has been read (receive frame slots are freed then) | |
| exception path | raw receive with class and reason, at most 8 raw frames waiting, raw transmit completed once the MAC takes its last beat | |
| statistics | 48 global 64-bit counters with split carry and consistent halves; per-connection counters of segments and bytes each way (sent segments counted as they leave), retransmissions and duplicate ACKs, read with `CONN_STATS` | |

### Measured results

| figure | requirement | measured | make target |
|---|---|---|---|
| ACK latency at the ports, delayed ACK off, transmitter idle | one count, at most 48 cycles | 40 cycles in all 336 samples; segments bunched closer than wire spacing 40 to 44 cycles, within the specified bound, over 288 samples | `make test` (ack_latency, ack_back_to_back) |
| timer lateness, 256 due in one µs sharing slots with 8,192 not due | none early, at most 1 µs | none early, worst 66 ns | `make test` (timer_unit) |
| 8,192 timers due in one tick | all within 40 µs | worst 23.3 µs | `make test` (timer_unit) |
| timer commands at 148.8 Mpps, 1,024 connections, 256 expiring per µs | filed within the specified 128 cycles, none late from queueing | worst 70 cycles (172 for records due in the walk window), worst 95 ns late, no expiry on a superseded deadline | `make test` (timer_unit) |
| close barrier on a keepalive parked in level 2 | within the specified 256 cycles | 13 cycles | `make test` (timer_unit) |
| DMA reads of 1,448 bytes at 1 µs latency, large build | about 100 Gb/s needed | 115.3 Gb/s | `make test` (dma_perf_large) |
| DMA reads of 1,448 bytes at 1 µs latency, small build | 25 Gb/s needed | 27.4 Gb/s | `make test` (dma_perf_small) |
| deficit round robin, 24 connections, 200 to 1,448-byte segments | fair | bytes per connection 140,026 to 141,520 | `make test` (tx_sched_basic) |
| throughput, 1,024 connections, 1,448-byte payloads, 1 µs host reads, over 400,000 cycles | 100 Gb/s each way | receive 100.000 Gb/s on the wire (94.150 Gb/s payload), transmit 99.991 Gb/s on the wire (88.632 Gb/s payload), `PACE_LEAD` at its reset value | `make test` (throughput) |
| 64-byte ACKs received | 148.8 Mpps, none dropped | 148.81 Mpps, none dropped | `make test` (throughput) |
| pacing at the scheduler and gate, 18 paced connections at 0.2 to 60 Gb/s beside unpaced, control and raw traffic, about 92% of the link | within 16 ns, rate within 0.1% | every paced start 0 to 4 ns after its departure, worst long-run rate error 0.034%; the top-level pacing tests are listed below | `make test` (tx_sched_pace, tx_sched_pace_late_base) |
| pacing of IPv6, VLAN and no-timestamp connections, each charged its own frame, at the scheduler | within 16 ns, rate within 0.1% | every paced start 0 to 3 ns after its departure, worst long-run rate error 0.029% | `make test` (tx_sched_pace_frames) |
| one paced connection beside unpaced bulk data, 8 MB windows, at the scheduler (large: 60 and 30 Gb/s paced; small: 15 and 7.5 Gb/s paced, and 135% paced over the line) | paced rate within 0.1%, the rest of the line used | line 99.9 to 100.0% used, paced rates within 0.0034%, paced starts at most one standard frame plus 16 ns late; the wait bound fired 282 times over the line | `make test` (tx_sched_bulk_60, _30, _small_15, _small_7, _small_over) |
| the same at the top level, 60 µs (large) or 90 µs (small) after a warm-up | as above | wire 99.996 to 100.000% busy, paced rates within 0.0625%; over the line counter 25 moved 21 times for 21 unpaced segments | `make test` (pace_beside_60, _30, _15_small, _7_small, pace_over_line_small) |
| two or three paced connections beside one unpaced backlog at the top level (large: 2 × 40 Gb/s, and 35, 25 and 15 Gb/s; small: 2 × 10 Gb/s, and 8, 6 and 4 Gb/s) | paced rate within 0.1%, the rest of the line used | wire 99.986 to 99.998% busy, paced rates within 0.0505%, unpaced payload 18.73, 23.55, 4.76 and 6.56 Gb/s | `make test` (pace_two_40, pace_three_75, pace_two_10_small, pace_three_18_small) |
| `N_CONN` random IPv4 tuples offloaded | all `OK` | 1,024 on the small build all `OK`; at the lookup, 1,024 and 8,192 all in the hash ways with the CAM empty | `make test` (lookup_random_small, lookup_capacity, lookup_capacity_large) |
| status registers after 3,000 offloaded connections open and close, then 10 µs idle | `FREE_CONN` reads the connection count and the others read 0 | `FREE_CONN` 1,024, the others 0 | `make test` (offload_recycle) |
| clock | 480 MHz in ASAP7 | with the current SDC and the release's logic, met before placement and after the repair by `bmj_lookup` at 256 connections (+402.9 ps after the repair), `bmj_host` at 16 queue pairs and 1,024 connections (+295.1), `bmj_stats` (+287.6), `bmj_dma` (+203.6), `bmj_rx_place` at 256 connections (+182.2), `bmj_ctx` at 256 connections (+163.0), `bmj_rx_parse` (+125.5), `bmj_conn` at 256 connections (+98.7) and `bmj_exc` (+442.8); missed by `bmj_tx_compute` (−37.3 after the repair), `bmj_tx_sched` at 256 connections (−149.4 after the repair), `bmj_timer` at 256 connections (−369.4 before placement) and `bmj_rx_tcp` (−970.8 after the repair); `bmj_tx_build` reached no netlist (known issue 8). Routed with no negative slack at either corner: `bmj_stats` and `bmj_exc` (Layout, `make pnr`, known issue 23) | `make synth` |

`make synth` runs every unit of the large build alone, `SYNTH_JOBS` (3) at
a time with the machine's cores shared among them, each under a memory limit
(7 GB, or `SYNTH_LIMIT_GB`): the stock ORFS synthesis, then the floorplan,
timing-driven global placement and the resizer's repair, and slow-corner
timing (SS, 2,083 ps) before placement and after the repair with
placement parasitics. The reset is left out of the timing before placement,
where it has no buffers yet, and is timed after the repair like any other
input. A unit named in `SYNTH_SIZES` runs at the size given there. The
default list holds eight units, each at the size of its row below, so these
eight are not synthesized at full size (known issue 8). Synthesis may take `SYNTH_STEP_MINUTES`
(40) and placement `SYNTH_PLACE_MINUTES` (90). With `SYNTH_PLACE=0` each run
stops after synthesis, and `SYNTH_RESUME=1` places such a run later.
`syn/report.py` generates `syn/results.md` from the last run, lists each
unit's worst path before placement, its five worst after the repair, and
any tiled array under half full, and fails on a unit that did not finish or
has negative slack before placement or after the repair. A unit without a
run in the output folder keeps its committed row. The transmit compute's
die is sized for its 7,707 IO pins rather than from utilization
(`syn/config.mk`).

The SDC (`syn/constraint.sdc`) gives the 480 MHz clock, the port budgets
and the allowances for what a unit timed alone does not see. Before the
clock tree is built, setup keeps 170 ps of clock uncertainty, 150 ps for
skew (the routed `bmj_exc` has clock latencies from 178 to 328 ps) and
20 ps for jitter, and hold keeps 20 ps. Every input is driven by a
`BUFx2_ASAP7_75t_R` and every output drives 2 fF, about four gate inputs
of the unit after.

The RAM wrapper fills at least half of every `fakeregfile` tile it uses,
packing narrow entries into tile words through the write mask
(doc/architecture.rst, RAM macros), which takes the block from 11,331 tiles
to 8,909 by the wrapper's own count. `syn/tile_fill.sh` checks every array
over 4,096 bits of a unit against that rule. At full size it finds the 58
tiled arrays of the 14 units filled from 0.55 to 1.00, and the three
`bmj_tx_build` arrays kept in flops (40,320 bits). At the reduced sizes run
below, every tiled array is at least 0.55 full as well.

`syn/same_logic.sh UNIT A B` tells whether a unit's logic changed between
two revisions. It reads the unit at both as the ORFS front end does (the
files of `rtl/bmj_files.f`, `SYNTHESIS` and `BMJ_RAM_MACROS` defined,
assertions ignored, tiles as black boxes), flattens it, runs `proc`,
`memory_collect` and `opt_clean -purge`, and drops source locations.
`syn/netlist_compare.py` then compares the two netlists as graphs. Every
cell is labelled with its type and parameters (a memory's name left out)
and then, round after round, with the labels that drive each of its input
bits, starting from the port names, until no class of labels splits. A
unit is reported unchanged only when both netlists have the same labels the
same number of times, that is, the same cells wired the same way, with only
internal names changed. This is not a formal proof. A rewrite that keeps
the function but changes the netlist is reported as a change, and the
refinement cannot tell apart some highly symmetric graphs, which a unit
anchored at its ports is unlikely to be. It reports a one-line change in a
copy of `bmj_stats`, and finds the transmit compute unchanged across the
commit that moved its TSval clock into a submodule.

The rows below are `make synth`, each with the revision it ran on and
whether `syn/same_logic.sh` finds the unit's logic of the release the same as
on that revision. Every row is timed with the SDC described above, and
`syn/same_logic.sh` was run on every row against the release except
`bmj_tx_build`, whose logic changed after its run. `bmj_tx_build` at 256 connections reached no netlist (known issue 8).
The flow's own metrics reports are skipped (`syn/config.mk`), because the
`bmj_ctx` placement spent over 20 minutes in them after its repair and was
stopped at the one-hour limit. The sizes differ, so the rows do not add up
to the block. Summed as they stand, the 13 synthesized rows hold 376 macros
in 250,167 µm², and
`bmj_tx_build`, whose segment store alone takes 144 tiles at full size, is not in that sum. Worst path cells count every cell from the launching register, tile
or input to the endpoint, with buffers and inverters in parentheses.

| unit | size | revision | logic at the release | cells | macros | bits / tile bits | area (µm²) | slack before placement (ps) | worst path cells before placement | slack after repair (ps) | worst path cells after repair | largest fanout after repair |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| bmj_stats | full | 7e5a3e9 | unchanged | 20,506 | 0 | 0 / 0 | 2,906 | +704.6 | 18 (5) | +287.6 | 18 (6) | 49 |
| bmj_exc | full | 8a7ca39 | unchanged | 31,993 | 4 | 32,768 / 32,768 | 5,568 | +818.4 | 17 (7) | +442.8 | 14 (4) | 57 |
| bmj_rx_parse | full | 7e5a3e9 | unchanged | 39,137 | 64 | 524,288 / 524,288 | 23,621 | +438.0 | 25 (2) | +125.5 | 30 (5) | 22 |
| bmj_tx_compute | full | ec76ff9 | unchanged | 23,323 | 0 | 0 / 0 | 3,250 | +229.6 | 26 (6) | −37.3 | 25 (5) | 13 |
| bmj_rx_tcp | full | 50ff07c | unchanged | 86,000 | 0 | 0 / 0 | 12,039 | −1,105.4 | 55 (6) | −970.8 | 53 (7) | 5 |
| bmj_tx_sched | N_CONN 256 | 03e0d7e | unchanged | 159,896 | 24 | 112,640 / 129,408 | 25,569 | +84.4 | 33 (2) | −149.4 | 30 (10) | 14 |
| bmj_dma | full, 4 write queues | 3e4cd57 | unchanged | 102,638 | 20 | 131,584 / 163,840 | 19,108 | +237.1 | 18 (6) | +203.6 | 20 (4) | 22 |
| bmj_lookup | N_CONN 256 | 4561645 | unchanged | 168,013 | 20 | 159,232 / 163,840 | 30,570 | +1,119.8 | 15 (4) | +402.9 | 11 (9) | 39 |
| bmj_host | N_QP 16, N_CONN 1024 | 2647aec | unchanged | 93,722 | 22 | 162,304 / 180,224 | 18,629 | +609.9 | 18 (3) | +295.1 | 18 (3) | 24 |
| bmj_conn | N_CONN 256 | df3da65 | unchanged | 103,643 | 13 | 91,136 / 106,496 | 18,253 | +491.3 | 14 (5) | +98.7 | 19 (7) | 66 |
| bmj_ctx | N_CONN 256 | 61173b9 | unchanged | 74,579 | 98 | 647,040 / 668,416 | 36,182 | +515.7 | 20 (3) | +163.0 | 23 (7) | 19 |
| bmj_rx_place | N_CONN 256 | e765547 | unchanged | 112,027 | 39 | 304,128 / 319,488 | 26,649 | +135.9 | 17 (2) | +182.2 | 24 (5) | 29 |
| bmj_timer | N_CONN 256 | 7e5a3e9 | unchanged | 60,711 | 72 | 370,688 / 589,824 | 27,822 | −369.4 | 22 (6) | +62.6 | 24 (7) | 33 |
| bmj_tx_build | N_CONN 256 | 59bd7a4 | changed (the RST spared by the close barrier, required replies counted, SACK options past the ACK written as NOPs, per-build wire time; the barrier acknowledged as owed while sends wait for a full completion store, and their last `ABORTED` entry marked for a drained notice) | 657,043 | 208 | | 147,155 | synthesis stopped at the 40-minute limit as it wrote the netlist | | | | |

### Layout

`make pnr` takes every unit of the block through the whole stock ORFS flow
on ASAP7 to the routed and filled chip (`syn/pnr.sh`), from the same
`syn/config.mk` and `syn/constraint.sdc` as `make synth`, `PNR_JOBS` (2)
units at a time. A unit past about 40,000 cells at full size runs at the
reduced size given in `PNR_SIZES`, chosen so that every array the full size
keeps in `fakeregfile` tiles is still tiled and at least half full:
`bmj_dma` with 64-bit data, 16 read tags and 32 write bursts, `bmj_host` with
8 queue pairs and 256 connections, and `bmj_rx_place` with 512 connections,
4 queue pairs and 2 rings. The other units run at full size. Each run is
limited to 16 GB of memory (`PNR_LIMIT_GB`) and 180 minutes (`PNR_MINUTES`),
`PNR_WRAP` is a command that each run is wrapped in, such as a job-slot lock,
and `PNR_RESUME=1` goes on from the last stage a stopped run finished, which
the table notes.

A layout run sets `BMJ_LAYOUT`, which makes global placement routability
driven as well as timing driven and floorplans at 30% utilization, against
40% in `make synth`, to leave room for hold buffers. The SDC holds every
input only 0.05 T after the ideal clock edge, while the routed registers
are clocked several hundred ps after it, so every input written straight
into a register gets a chain of hold buffers (15,114 in `bmj_rx_parse`).
`syn/repair_hook.tcl` therefore lifts the resizer's buffer limit in the
repairs after clock tree synthesis and after global routing, which stopped
there with RSZ-0060 at its default of 20%, and lets the detailed placements
of those steps move a cell up to 2,000 µm across and 400 µm up or down,
which no die here reaches, against the default of 500 sites and 100 rows
(27 µm each way), because the hold chains of a wide input bus crowd the die
edge beside its pins. Hold is
repaired to 20 ps past the SDC's margin (`HOLD_SLACK_MARGIN`), because the
flow repairs nothing after the detailed route. Macro clock pins are grouped
at most two to a leaf buffer within 30 µm.

After the flow, `syn/pnr_sta.tcl` times the routed unit on the extracted
parasitics at the slow (WC, SS) and fast (BC, FF) corners with propagated
clocks, which carry the real skew, so setup keeps the 20 ps of jitter
alone. It also counts the nets of two or more pins that have no wire.
`syn/gate_reset.py` then takes the routed netlist through reset in Icarus,
with every flop starting at X and every input at 0, and counts the outputs
still unknown four cycles after reset is released. It fails on an unknown
control output (a valid, ready, strobe or counter increment), while data
outputs, which a valid qualifies, may stay unknown. `syn/pnr_report.py`
writes `syn/layout.md` from these reports and the detailed router's, and
fails on a missing report or a line it cannot parse. A unit meets the
layout when every net is routed, the detailed router leaves no violation,
no setup or hold slack is negative at either corner, and no control output
is unknown after reset. An unknown control output, or a reset check that
does not run, also fails the unit in `syn/pnr.sh` with the status
`routed, reset check failed`. The flow's own repairs after clock tree
synthesis still keep the SDC's 170 ps of setup uncertainty.

The rows below are copied from `syn/layout.md`, which is generated, for
the units laid out on the current flow settings. Slack is in ps and area in
µm², with the macros and without fill, taps and end caps. Both rows were
resumed after global routing (`PNR_RESUME`), because their detailed routes
had been stopped by the build host's out-of-memory killer while other jobs
ran beside them. `bmj_exc` took its clock tree and global route on ab5f57f,
which differs from the current flow settings only in the placements' reach
and in the macro halos of 4 µm, and `bmj_stats`, which has no macros, ran
on c09073c. Neither was run again after those changes.

| Unit | Size | Revision | Status | Routed nets | Router DRC | Setup WC | Setup BC | Hold WC | Hold BC | Output arrival (ps) | Cells | Hold buffers | Macros | Area | Control outputs unknown after reset |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| bmj_stats | full | c09073c | met in 83 min | 20,542 / 20,542 | 0 | +555.1 | +1118.4 | +61.3 | +17.8 | 364 | 20,545 | 369 | 0 | 2,986 | 0 of 0 (data 0 of 1) |
| bmj_exc | full | ab5f57f | met in 75 min after the resume | 41,955 / 41,955 | 0 | +353.2 | +1000.3 | +65.0 | +0.8 | 1313 | 41,424 | 9,762 | 4 | 6,451 | 0 of 8 (data 8 of 8) |

The output arrival is that of the latest output at the slow corner. The
unit reading it is timed as if it arrived by 417 ps (0.20 T), so a unit
output past that is covered by neither run, and the pairing of the port
budgets holds only for outputs launched from a register. In `bmj_stats`
the latest arrives at 364 ps, because the 64-bit counter read adds the low
half's carry before its register. In `bmj_exc` the latest is `o_wr_req`,
the DMA write request, at 1,313 ps. The input minimum of 0.05 T stands for
the clock latency and clock-to-output of the unit before, and every output
is held at least that long (output minimum −0.05 T). With one clock tree
balanced across the block, the unit before launches as late as our own
registers are clocked, so most hold buffers come from the budget and not
from the design. The `fakeregfile` macros have one timing library, so they
are timed the same at both corners.

The other units have no routed figure (known issue 23). A gate-level run of
the whole block's synthesized netlist through a top-level test was not
done, and the block was not synthesized as one netlist, so the reset check
on each routed unit is the only gate-level simulation.

### Verification

| check | what runs | status |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint.vlt` and in the files | clean |
| `make elab` | Yosys with `read_slang`, whole design, both builds | no latch, loop, undriven or multiply driven net |
| `make test` | 96 unit tests, 156 top-level tests (three of them constrained-random soak runs with bulk connections and passive opens) and 24 runs of the testbench against its behavioural stand-in, on fixed seeds, assertions on | 266 pass; 10 fail and are listed known issues (`throughput`, the top-level pacing tests `pace_q1`, `pace_q2`, `pace_q4`, `pace_1024`, `pace_jumbo`, `pace_jumbo_paced`, `pace_jumbo_paced_bulk` and `pace_beside_60_light`, and the scheduler's unit test `tx_sched_pace_jumbo`), in the 8-core `.ci/run` below. The runner stops a test after 1,800 s of wall time (`TEST_TIMEOUT`) and counts it as failed |
| `make mutants` | 30 one-line mutants, deliberate test bugs applied to a copy of the RTL (`dv/mutants/mutants.tsv`), and eqy on the equivalent ones | 27 killed, 1 proved equivalent by eqy (M26), 2 waived (M30, M39, known issue 10) in the 8-core `.ci/run` below |
| `.ci/run` | installs the tools, ccache among them, and runs `make ci` on a clean clone, printing each stage's and the whole run's wall time, the longest tests and builds with their processor seconds, and the free disk at the start and end | passed on 8 cores on a clean clone of e036eb7 in 1,438 s (24.0 minutes), with nothing else running: lint and elab 240 s and formal 434 s beside the tests, `make test` 1,067 s (266 passed, 10 listed known issues failed), the coverage report 5 s and `make mutants` 366 s. The later commits change only the README. The 2-core run was not repeated on this revision |
| `make soak` | the soak test on eight more seeds at 1,000,000 cycles and 800 connections, three of them bulk connections of 1 MB or more each way | not run in CI; on 3a0e2fb, before this release's RTL changes and without bulk connections, all eight seeds passed with 410 to 800 connections opened, and it was not run on this revision or with bulk connections |
| `make model` | rumur: context pipeline (385,952 states), connection states from the open to TIME_WAIT and its reopening by a second incarnation of the peer, against a lossy, reordering peer (5,138,240 states), retransmission and close against that peer (711,081 states) | no error found in any model; on this revision with the machine at a load average of about 18, retransmission passed in 34 s, and connection states and the unchanged context pipeline ran past the 300-s limit (connection states took 241 s on two cores at lower load) |
| `make coverage` | Verilator line and branch coverage of `rtl/` and the covergroups of `dv/coverage/bmj_cover.sv`, collected by the test runs of `make ci` and merged by `dv/coverage/report.py` | in the 8-core `.ci/run` on b6107d1, 262 runs left data (the 10 failing tests stop before writing theirs), and with the two elaboration-time function groups of `dv/coverage/exclude.tsv` left out every unit met 90% of its line and branch points (lowest `rx_tcp`, 95.8% of 168 line points and 96.5% of 282 branch points); Verilator counts a straight block of statements as one line point. Covergroup bins not hit are known issue 20 |
| `make formal` | SymbiYosys: FIFO order, arbiter fairness, CAM and the context ID free list proved unbounded, context pipeline with its port waits to depth 30, timer release to depth 12, DMA read tags to depth 18, and 33 fault runs that must fail (`formal/README.md`) | all 14 tasks and 33 fault runs passed beside the tests of the 8-core `.ci/run` on b6107d1, two sby runs at a time; the frame-slot free list of the receive parser has no proof |

`make pnr` lays units out to the routed chip (Layout, above).

The top-level testbench (`dv/tb`) is class-based SystemVerilog: a MAC model
at wire timing that writes pcap files, an AXI4 host memory with random
latency, reordering and error injection, a host driver, and a TCP peer
written from RFC 9293, RFC 5681, RFC 6298 and RFC 7323 behind a link that
drops, duplicates, reorders, corrupts and delays. The peer checks on every
frame that the ACK number never moves back and that the right edge follows
the specified window rule, and that new data stays below `SND.UNA` +
min(cwnd, scaled rwnd) of a congestion model run in every test. A checker
bound to `bmj_timer` matches every timer arm with its one expiry or cancel,
a `RECV` entry may not land before its payload, and a stream byte may be
written to the host again only with its own value and only before a `RECV`
entry covers it. Tests that close every connection read the status registers
once the block is quiet. Scenario classes draw connection options, the
congestion algorithm, the host command mix, buffer sizes and alignments and
the link's impairments with `randomize()`. tshark checks checksums and
reassembled streams. The testbench was checked against a behavioural stand-in for the block
(`dv/tb/bmj_ref_top.sv`, tests `tb_ref_*`).

### Known issues

Failing tests are listed with their reason in `dv/known_issues.txt`, and
`make test` reports them apart from its count.

1. Transmit reaches 99.991 Gb/s on the wire (88.632 Gb/s payload) in
   `throughput` at the reset value of `PACE_LEAD` against the 100 Gb/s target, while receive reaches 100.000
   Gb/s and 148.81 Mpps of pure ACKs with none dropped. A trace of every
   idle cycle of the transmit wire over the measured window found what held
   it at 93.722 Gb/s before the segment stage was added to the mux: the wire
   was idle for 22,661 cycles, each of them with the mux between a segment's
   pick and its first beat (five cycles), which a 66-byte lane ACK ahead of
   the segment (3.5 cycles of wire) does not cover. The window held 6,643
   lane ACKs, about 3.4 idle cycles each, while all 16 store slots were full
   and built segments waited about 680 cycles for the wire, so the fetch
   lead, read latency and scheduler grants were not short. With the stage the wire is idle for 12 cycles of the
   window, each with the scheduler booked up to its lead and the head of the
   data queue still being fetched, and the store 11 to 13 slots full. By
   reasoning, the rest cannot be made up: grants book exactly their wire
   time (0.08 ns a byte, rounded up to 5,243 in Q16), so the scheduler hands
   out at most the line rate, and wire time lost to a late fetch is never
   booked again. Letting a built unpaced segment of another connection take
   over the booking of a late unpaced head, keeping each connection's own
   segments in order, would recover that time, and it is not built, because
   the order of the data queue is kept in the transmit builder.
2. A full completion ring holds back only its own queue pair
   (`completion_ring_full`, `cpl_isolation_*`, `cpl_store_*`). A closing
   `STATE` entry waiting for a full ring keeps its context ID out of the free
   list, whether it waits in the close barrier's held queue or in the ring
   word of `bmj_rx_place` behind the receive reports and `ABORTED` send
   entries its connection still owes. Once the completions waiting or owed
   in the whole block reach 1,151 in the large build (239 in the small one),
   every queue pair goes on one
   completion at a time, and a held queue pair reads up to four submission
   entries again each time it is woken. The allowance of 12 entries that a
   queue pair can still be handed after its flag rises is derived from the
   sources' pipelines and checked by an assertion, and the tests have not
   driven every source to it at once. A connection closes while its ring
   is full in `close_barrier_full_ring`, where it owes receive reports, and
   in `close_barrier_full_ring_sends`, where it owes `ABORTED` send entries
   and one receive report (both builds). The held closing reports are run by
   the `conn_alloc_release` unit test, the closing report kept behind owed
   receive reports or `ABORTED` send entries by `conn_alloc_release` and the
   `rx_place_*` unit tests, and the `ABORTED` send entries kept for a full
   ring by `tx_build_w256` and `tx_build_w64`. The completion writer takes
   about 7 cycles an entry. `bmj_exc` frees an exception frame's slot at the
   write response.
3. An out-of-order segment that overlaps two held ranges, or whose new bytes
   would form two pieces, is not taken, and the peer must send it again. An
   in-order segment is placed whole, so bytes held out of order can be
   written to the host a second time with the same data before their `RECV`
   entry, which the specification allows and the memory model checks. A
   connection's closing `STATE` entry waits for the transmit builder's
   completion queue to empty.
4. The passive ISS is a pair of CRC-32C values of the tuple combined with
   `ISN_KEY`, which is linear, not the pseudorandom function of RFC 6528.
   Repeated SYNs inside the insert window get one more
   SYN-ACK, however many there are, and the passive SYN-ACK waits 128 cycles
   after the insert, a guard sized by reasoning. A SYN that reopens a
   `TIME_WAIT` connection, or finds its tuple's connection closed but not yet
   deleted, holds the passive opens behind it until every release queued
   before its old connection's has passed the barrier. With many connections
   closing at once that wait grows with the release queue, and it is bounded
   only by reasoning, well below the peer's 1 s SYN timeout. The top-level
   reopen tests send one SYN each, so the wait behind other releases, a
   repeat of the SYN during it and the listener generations are checked by
   the `conn_syn` unit test only. A passive open that reuses its tuple
   takes 4 × T + H only when that is at least 65,536 above the old
   `SND.NXT`, and else the old `SND.NXT` + 65,536, which the peer of the old
   connection can predict. The old `SND.NXT` is read from the old context's
   transmit state when the SYN passes the pipeline. The `conn_iss` unit test
   checks the rule, `rx_tcp_time_wait_syn` the old `SND.NXT` handed on, and
   `tw_reuse_fast_ts` and `tw_reuse_fast_seq` a reopen after a fast
   connection at the top level. The model's two rules for `SYN_RCVD`
   (a challenge for any other SYN, the SYN-ACK as the answer to a segment
   outside the window, ahead of the ACK check) are checked against the block
   by `syn_rcvd_answers` and `syn_rcvd_answers_in_flight` after a passive
   open and by `rx_tcp_syn_rcvd` after a simultaneous one.
   `syn_rcvd_challenge_limit` spends the challenge limit there. A `TIME_WAIT`
   connection that handed a new SYN to a listener stays silent until it
   ends, also when the backlog refuses that SYN, and it judges the SYN by
   the timestamp rule even for a listener without timestamps.
5. A `POST_RECV` offered in `SYN_SENT` whose event lands after the SYN-ACK has
   reopened the ring fills a cleared reservation; this race is not tested.
   The rumur model of connection states covers the passive open's SYN stages
   and the reopening of `TIME_WAIT` by a second incarnation of the peer. It
   passes only with an ISS above the old `SND.NXT` for the reopened
   connection, which 4 × T + H alone does not give for a connection that
   sent more than 4 bytes per microsecond. The model opens it at the old
   `SND.NXT` + 1, because its sequence space has 16 numbers, and the block
   at the old `SND.NXT` + 65,536 or above (doc/interface.rst, Connection
   states). It takes the first incarnation's SYNs and data to be gone from the link
   when the peer reconnects, so a very late old SYN or data byte is not
   tried. At 5.1 million states it needs about 4 minutes on two cores and
   ran past the 5-minute limit of `make model` on a heavily loaded machine.
6. Loss and congestion: the scoreboard keeps four ranges, and new data in
   a SACK recovery stays under `SND.UNA` + min(cwnd, `SND.WND`). RTT samples
   are held to 20 bits (about 1.05 s) and SRTT to 2.1 s, so the RTO that a
   spurious RTO leaves after a longer delay is computed from the shortened
   sample, and the timer that an ACK restarts takes the RTO from before
   that ACK's own sample. Two X stages of the recovery take more than
   one carry chain, and the DCTCP cut adds a tree of eight adds to X1 of the
   receive compute. Before placement on 99a2bec (`make synth`), a path of
   94 cells runs into the receive compute's X2 registers (known issue 8), but
   which of these the path crosses was not traced. CUBIC uses a
   reduction factor of 179/256 (0.7 in RFC 9438), and the DCTCP cut uses the
   top 8 bits of alpha, so the window it leaves is at most cwnd / 512 plus 8
   bytes larger than the exact cut. Data segments carry the SACK blocks of
   their build time, or none when the ACK number they leave with reaches
   one of them, so their blocks can miss a range that the newest pure ACK
   reports.
7. Pacing: `pace_64`, `pace_idle`, `pace_q3`, `pace_r1`, `pace_r1_starve_627`
   and `pace_starve` pass. A paced grant books ahead of control, raw and
   unpaced requests however late it is. Those book ahead of it only once
   one of them has waited the wait bound (1,024 ns on the large build,
   4,096 ns on the small one), and global counter 25 counts each time
   that bound holds paced grants back. Every data segment is booked and
   paced for its own frame, from the connection's header length and MSS
   (`tx_sched_pace_frames`). `PACE_LEAD` resets to 1,800 ns, which covers
   host reads of up to 1 µs and the build of a 9,000-byte segment on the
   large build. On the small build the fetch of a 9,000-byte segment alone
   takes about 2,344 ns, so the reset value does not cover it there. The
   top-level checks charge each frame its own wire bytes, count a late
   start as explained by paced frames booked before it, or by the wait
   bound only when counter 25 moved within `PACE_LEAD` plus 1,024 ns before
   it, and measure each connection's rate from the least late departure of
   its first third of segments to the least late of its last third, at
   least 16 µs apart. Measured from the very first departure the rates are
   up to 0.66% off, because the first segments collide and a connection
   may catch up by 1,024 ns. Under these checks `pace_q1`, `pace_q2`,
   `pace_q4`, `pace_1024`, `pace_jumbo`, `pace_jumbo_paced` and
   `pace_jumbo_paced_bulk` fail (`dv/known_issues.txt`). These tests run
   their paced load beside four unpaced bulk connections, and most of their
   late starts are yields (known issue 21): the paced segment leaves one
   unpaced standard frame (123.0 ns) after an unpaced start, which the
   specification's yield rule allows and these checks do not credit. Since a
   paced grant yields whichever connection booked before it, `pace_q1`,
   `pace_q2`, `pace_q4` and `pace_jumbo_paced` have 299, 266, 222 and 442
   late starts, the worst 250.3, 138.0, 107.1 and 109.5 ns beyond the
   allowance, against 4, 8, 1 and 1 before, with every rate still within
   0.1%. A yield held back until the unpaced data had waited 128 or 256 ns
   brought `pace_q1` down to 88 and 47 late starts, but left the line about
   90% used beside one connection paced at 60 Gb/s (`pace_beside_60`), so it
   was not kept. In
   `pace_q2` two lane ACKs behind a paced frame can take a little more than
   the 8 ns lane allowance, because the mux checks each against its own
   estimate of the free wire, which leaves out the lane frame picked just
   before. A lane frame picked during the second-to-last beat of a segment
   still leaves one idle cycle before the segment behind it. A change that
   closed that cycle lowered `throughput` to 99.990 Gb/s and was not kept.
   `pace_1024` at 90 Gb/s of paced load has 586 rates off by more than
   0.1% and 111 late starts, and how much of that comes from the load was
   not analysed. `tx_sched_pace_jumbo` fails because the testbench's booking
   model puts the booked end 1 ns before the scheduler's, and which of the
   two is off was not found. A connection opened with `CONNECT` books its
   first data segment with the header length and MSS its template held at
   the SYN, a short segment with SACK blocks is booked up to 36 bytes
   short, and the control list keeps the start of its wait until it
   empties, so a backlog of control connections drains ahead of paced
   grants. At high paced load the wait bound fires often (133 times in
   `tx_sched_pace`). A control segment late for its booking is still booked
   again behind every booking already made, up to the paced lead ahead.
   Lane ACKs and RSTs are not booked and can delay a paced segment by up to
   the 8 ns lane allowance. A forward step of the time input past the
   33 µs calendar stops paced connections until the walk catches up, and
   after a backward step paced bookings made before it can hold every
   grant. The 64-entry queue of congestion results is sized by reasoning,
   with an assertion.
8. Timing. `make synth` fails, because these units miss the 2,083 ps clock
   with the current SDC on the release's logic (synthesis table):
   - `bmj_rx_tcp` by 970.8 ps after the repair, 53 cells from the SACK
     stage's register `u_sack.x2_thresh_bytes_r` to `o_rx2tx` (the nine
     operand sum of the loss threshold), and by 1,105.4 ps before placement,
     55 cells from the X2 receive state to `o_rx2tx`. The worst paths start
     or end at a port, where the SDC leaves 0.20 T on each side, and run
     through 32-bit compares and carry chains of X1 and X2. Registering
     `o_rx2tx` would move the transmit compute's X2 by a cycle, and an extra
     X stage would move it too, as well as the in-flight reserves of the
     queues that events fill from W, so neither was done.
   - `bmj_tx_compute` by 37.3 ps after the repair, 25 cells (5 buffers) from
     the MSS field of `i_x_tmpl` through the SMSS subtract, the edge
     SND.NXT − SMSS, the SACK rescue compares and the rescue start's pick
     into the segment register `size`. It meets the clock before placement
     (+229.6 ps).
   - `bmj_tx_sched` at 256 connections by 149.4 ps after the repair, 30 cells
     (10 of them buffers) from `s2_entry_r` through the S2 eligibility
     compare, the round's empty flag and the front's pop choice to the read
     enable of a connection table tile. Before placement these paths have
     over 190 ps of slack, and the unit meets the clock there by 84.4 ps.
   - `bmj_timer` at 256 connections by 369.4 ps before placement, 22 cells
     from `u_wheel.a_replay_r` into `u_wheel.b_addr_r`, where one AO21
     drives `b_addr_r` and the read address of all 32 head tiles, a net that
     synthesis leaves unbuffered. It meets the clock after the repair
     (+62.6 ps). A version that banks the slot heads in two met it before
     placement (+265.6 ps) and missed it after the repair by 144.4 ps on the
     head write data, so it was not taken.
   - `bmj_tx_build` reached no netlist. At 256 connections Yosys maps it to
     657,043 cells in 147,155 µm² (2.3 GB at its peak), 208 tiles and
     105,693 flip-flops among them, and ABC's mapping alone takes 1,706 s, so
     the run reaches the 40-minute synthesis limit as Yosys writes the
     netlist. Which arrays hold the flip-flops was not broken down. At full
     size the send rings alone take 2,048 tiles.

   The eight units of `SYNTH_SIZES` run at reduced sizes, chosen to fit the
   memory and time limits of `make synth` on a 24 GB build host, and were not
   run at full size, so the full-size design is not synthesized. The budget
   allows one 32-bit add or one 16x16 multiply per stage, with RAM reads
   registered on both sides. `syn/budget.sh` puts both through the same
   flow between registers: the add takes 10 cells and 586 ps after the
   repair, and the multiply 22 cells (1 buffer) and 1,166 ps.

   The tile mapping is exercised by `ram_macros` and by runs of the connection, scheduler and large
   receive placement unit tests on the macro models. The timer's run on the
   macro models (`timer_unit_macros`) is a scenario of its own, because a
   cycle of the timer costs about eight times as much on the tiles. Every
   record is armed and fires, with random rearms and cancels, barriers during
   a burst of expiries, second release copies, and cascades out of levels 1
   and 2, and the expiries are checked against the testbench's model as in
   `timer_unit`. Monitors bound to the tiles and to the wrapper fail the run
   unless every one of the timer's 1,288 tiles in 24 arrays is written and
   read, every lane of a packed array is written and read, and every packed
   array meets a masked write beside a read of the same word. The four tiles
   of slot heads past level 2 are never read by the design and are exempt.
   The run passes on the runner's seed. Of seeds 1 to 7, seeds 4 and 6 fail
   it, because the release stage's link RAM meets no masked write beside a
   read of the same word, although the step aimed at it runs its 8 rounds.
   A copy of the wrapper whose packed writes also write the top lane of the
   word fails the run with 8,150 timers missing. Copies of the tile model
   that return the new word on a collision, or drop the read data while the
   read enable is low, still pass it, so this run does not test the two
   assumptions below. `ram_macros` fails on both copies.
   The platform does not confirm the models' two assumptions (old word when
   one address is read and written in a cycle, read data held while the read
   enable is low). The `fakeregfile` Liberty views give the read data an
   unconditional arc from the read clock, 218 ps in one table used at every
   corner, setup and hold of 50 ps, and no collision rule, and the LEF views
   have pins and obstructions only. The platform's Verilog files of the same
   names model a one-port macro whose pins match neither view. That model
   returns the old word on a read and write of one address, and drives its
   read data unknown while its enable is low. Three shallow `bmj_tx_build`
   arrays (40,320 bits) are in flops, because no tile shape is half full at
   16 words or fewer.
9. Past the 600-line split guideline are `bmj_top.sv` (1,010 lines of
   logic), which is port wiring and stays whole.
10. Mutants M39 and M30 are waived, the two waivers the table allows
    (`dv/mutants/mutants.tsv` gives each reason). M39 cannot change the
    parser's verdict by reasoning, and eqy cannot show it equivalent at
    `bmj_rx_parse_hdr`, whose pseudo-header sum it does change. M30 is
    equivalent by inspection, but its eqy proof needs about 10 minutes on two
    cores and reached the 20-minute limit twice on a loaded machine, because
    the queue pairs' register arrays become memories with several hundred
    write ports whose enables eqy proves bit by bit. The eqy proofs run at
    the mutated module from the files it needs, one partition per signal and
    abc pdr on each, and M26 took 139 s on two cores (236 s to 439 s with the
    machine heavily loaded). eqy's sat strategy, used before, is not used
    now, because it passed a gate of `bmj_exc` whose fill pointer skipped an
    advance.
11. Timer deadlines are 32-bit microsecond counts, so a timer can be armed at
    most about 35 minutes ahead. A command for a record in the level-0 slot
    being walked waits for that walk, and cascades use only the cycles that
    commands leave free. The ordering property `f_last_command_wins` runs as
    SVA in simulation and is not proved in SymbiYosys, because the wheel
    clears 8,192 heads after reset at any size.
12. The transmit builder's record of the last ACK state sent lives only while
    the connection has an entry in its ACK state table, so after the entry is
    reused a lane ACK repeating a state already sent is not dropped.
    `txs.last_ack_sent` is recorded when a frame is built, not when it
    leaves. Required replies leave 42 cycles after the stamp. Lane ACKs carry
    no incarnation, so a reused context relies on the close barrier to drop
    the old connection's ACKs.
13. Queues without back-pressure in `bmj_tx_build`, `bmj_tx_sched`,
    `bmj_rx_place` and the departure count of `bmj_stats_conn` are sized by
    argument, with an overflow assertion, and not proved. Completions of
    work admitted before a queue pair's list fills are still accepted, up to
    53 more from the sources with a ready (an assertion checks the sum), and
    receive and send completions already on their way run a few entries past
    the limit as well (bounded by reasoning only). The global counter of opened connections
    also counts an `OFFLOAD` that fails with `TUPLE_IN_USE`, which the closed
    counter counts too. A `CONN_STATS` record may or may not include a frame
    that leaves while the command is in flight.
14. The host unit testbench predicts a refused post from the dispatcher's
    decode state and admission, which it reads inside the unit, so that
    prediction is not independent of the design (the top-level `raw_post_*`
    tests check the refusal from the ports). `ack_interleaved` mixes
    only connections with one option set, and the specification does not say
    how ACKs of connections with different option sets share the port. ICMP
    errors quoting an offloaded tuple are classified by protocol only, which
    `icmp_live_tuple` checks with a live connection. Raw frames of one ring
    leave and complete in ring order (`raw_order`), and their place after
    control and before data among bookings with equal starts is checked only
    by the transmit builder's unit test.
15. Checks of the requirements' invariants: the peer checks every new byte
    against `SND.UNA` + min(cwnd, scaled rwnd) of its own congestion model,
    except new data during a SACK recovery, which is checked against the
    window only. A checker bound to `bmj_timer` matches every arm with one
    expiry or cancel, judging early against the timer's own microsecond
    count, not the time input. No assertion yet checks at the context banks'
    write ports that each field has one writer. Tests that leave
    connections open skip the end-of-test status register check and say so
    in their log.
16. After a forward step of the time input, timers due within the step fire
    late, once the timer wheel's walk has caught up with the microsecond
    count. A step of 1 s with 90 timers armed took 197,329 cycles (411 µs) in
    `timer_unit`. A step of 2^30 µs or more while a record is linked in the
    wheel (an armed timer, or one cancelled in level 1 or 2 whose slot has
    not been cascaded) is beyond what the wheel can follow, and by reasoning
    its timers can then fire at wrong times, which an assertion of
    `bmj_timer_wheel` reports in simulation. No top-level test steps the time
    input while timers are armed. `TSval` is checked against the time input
    in `seq_wrap` and `clock_time_input` only.
17. Jumbo segments: transmit builds every segment size that `CONNECT`
    allows (MSS up to 9,000, frames up to 9,078 bytes) in a segment store of
    16 slots of 9,216 bytes (144 tiles), which `initial_cwnd_mss` checks
    byte for byte. Receive drops frames over 1,522 bytes as the
    specification says, so a peer that uses an MSS above 1,460 from our SYN
    loses its segments. No upper bound is specified for the peer MSS of
    `OFFLOAD` or the MSS of `LISTEN`, and above 9,000 a segment would overrun
    its slot (an assertion stops the simulation). Every data segment is now
    booked for its own frame, so a jumbo frame books its 726 ns of wire.
    Beside unpaced jumbo bulk, paced segments still leave up to about 650 ns
    later than the paced frames before them explain (`pace_jumbo`,
    `pace_jumbo_paced_bulk`, known issue 7). Releasing paced connections
    800 ns past the unpaced lead made `pace_jumbo` worse (a segment 1,299.5 ns
    late against 320.7 ns), so the release stays 192 ns past it.
18. Found with other seeds than the fixed ones of `make test`:
    the advertised right edge moves back by less than one window-scale unit
    when the window field is rounded down, and the block refused the pure
    ACKs of a peer that had already sent up to the older edge, so it missed
    their duplicate ACKs (`cc_lossy_dctcp_nosack` and
    `cc_lossy_newreno_nosack` with `+verilator+seed+2`, on the stimulus from
    before the drawn `ISN_KEY`). A segment less than one unit past the edge
    is now acceptable, and the specification gives the reason for keeping the
    field rounded down. The first version of this made
    `cc_lossy_newreno_nosack` fail at its fixed seed on that older stimulus.
    The cause was the testbench's congestion model and not the edge: the
    block left a recovery at an ACK between the lowest and highest recovery
    points the model allowed and started a new one on the next three
    duplicate ACKs (RFC 6582), and its inflated cwnd passed the model's
    bound. The model now follows that case. Both tests then failed at seed 7
    (conn 3, new data 1,343 bytes past the allowed bound at cycle 176,343),
    where an RTO during a long recovery gave the block an ssthresh of half
    its flight (36,592 bytes, RFC 5681), above the model's 8,241. The model
    did not see an RTO inside a recovery and left slow start at its own
    recovery point. It now takes a late retransmission from `SND.UNA` in a
    recovery for an RTO, ends the recovery and sets ssthresh from the largest
    flight the block can have had (dv/tb/README.md). Later changes moved
    the stimulus, and the model from before this change already passes seed
    7, so that failure was not reproduced. With the new model both tests,
    and the CUBIC and SACK variants, pass at their fixed seeds and at seeds
    2, 6 and 7. The RTL before the edge change passes seed 7 on
    other stimulus and failed `cc_lossy_dctcp_nosack` at seed 6 (new data
    past the model's bound, the model out of recovery); that run was not
    repeated with the new model rule on the old RTL.
    With the testbench's drawn `ISN_KEY` (new in this release, which moves
    every test's stimulus), `cc_lossy_dctcp_nosack` (new data past the
    model's bound), `pace_q3` (a connection 11.8 µs ahead of its rate) and
    `multi_conn_64` (three frames dropped for want of a receive frame slot)
    failed on the RTL of 3a0e2fb and were not analysed. They pass at their
    fixed seeds on this release, which does not show that their causes are
    gone. `timer_ack_stream` failed on this release's RTL before the drawn
    key, with a delayed ACK 3,484 cycles after its segment against the
    test's bound of 3,480 (DELACK plus 1 µs plus 600 cycles), from the merge
    of the scheduler's raw booking stage on, and passes with the drawn key.
    Its margin was not measured.
19. `SQ_HEAD` now moves when the dispatcher hands a chunk of entries back,
    not when their read is issued. Before, a host could write a new entry
    into a slot whose read was still out, and the block then ran that entry
    twice and lost the one before (`sq_wrap_pair` showed it with the
    testbench's drawn `ISN_KEY`). The host unit testbench frees entries as
    they are dispatched, which is earlier than `SQ_HEAD` moves, so no
    assertion checks that `SQ_HEAD` stays behind the fetch. At the top level
    `sq_reuse_at_head` writes entries again as soon as an `SQ_HEAD` read
    shows them consumed, on rings of 4 and 8 entries going round some 200
    to 440 times, and a lost or repeated entry fails it. The memory model
    counts slots written again while a read of them is still out, but that
    count only prints, because such a read cannot be told from a harmless
    read past `SQ_TAIL`.
20. Coverage bins of the test plan are only partly in place and partly hit.
    Every unit meets 90% of its line and branch points in `make ci`, and
    `build/coverage/report.txt` lists the points missed. The covergroups
    (`dv/coverage/bmj_cover.sv`) cover host commands, completion kinds and
    status codes, exception reasons, timer arms, cancels and expiries, TCP
    states and their moves, and register reads and writes. The test plan's
    cover points for congestion phases, pacing, DMA splits and lookup paths
    have no covergroup yet. In the `make ci` run given under Verification,
    29 of the bins were not hit, and why was not analysed: eight completion
    status codes (`WRONG_STATE`, `TUPLE_IN_USE`, `LISTEN_FULL`,
    `BAD_OPCODE`, `DMA_ERROR`, `ADDR_IN_USE`, `NOT_LISTENING`,
    `LOOKUP_FULL`), the cancel of a delayed-ACK timer, the state
    `FIN_WAIT_2` with its two moves and the move from `SYN_RCVD` to
    `FIN_WAIT_1`, reads of `ISN_KEY`, `KEEPALIVE_INTVL` and `SYN_RTO`, and
    reads of 13 queue-pair registers. Some of the status codes are reached
    by unit tests, which the covergroups do not sample.
21. Pacing beside unpaced data: a paced grant yields the gap in front of it,
    whoever booked before it, to unpaced data of up to 1,538 wire bytes, so
    its start can be one standard frame plus 16 ns late while its rate
    holds. `pace_beside_60_light` (25 Gb/s of unpaced data offered beside
    60 Gb/s paced, below the line) fails the 16 ns check for that reason,
    since no standard frame fits the 81.5 ns gaps of a 60 Gb/s connection,
    and the yields are most of the late starts of the listed `pace_q*` and
    `pace_jumbo_paced` tests (known issue 7). After a frame starts more than
    8 ns late the yield pauses for one wait bound, and in `pace_q1` the wire
    still runs up to 250 ns behind its bookings. Unpaced frames over 1,538
    bytes do not yield.
22. Found by reasoning and not tested: the slow-start and congestion-avoidance
    sums of `bmj_cc` are 32 bits with no cap below `ssthresh`'s initial
    2^32 - 1, so a loss-free connection limited by the peer's window could
    grow cwnd until it wraps after about 4 GB acknowledged. Required replies
    past the ACK lane are counted up to 127 per connection and merge past
    that. The DMA unit test
    runs three write queues, and only the top-level tests run the block's
    four. The delay of the FIN's `STATE` entry follows the host's write
    latency of every frame placed before it.
23. Layout. `make pnr` fails, and only `bmj_stats` and `bmj_exc` meet the
    layout (Layout). The other units, by their last layout run:
    - `bmj_rx_parse` (full size, 8d6cd8d) passed clock tree synthesis with
      5,154 hold buffers and global routing with 94 more, and its detailed
      route reached the 16 GB limit of `PNR_LIMIT_GB` (16.5 GB at its peak)
      after 97 minutes. `bmj_exc` needed 14.8 GB there on 41,424 cells.
      With 2 µm macro halos its global route kept 178 to 304 overflows
      between the frame buffer's macro rows after 20 of 30 iterations and
      failed.
    - `bmj_dma` at its layout size (5c0d273) passed clock tree synthesis
      with 53 hold buffers, and its global route failed with congestion
      (GRT-0116) beside the write request pins `i_wr_req`, at 20%
      utilization as at 30%.
    - `bmj_tx_compute`, `bmj_rx_tcp`, `bmj_tx_sched`, `bmj_timer` and
      `bmj_tx_build` were not laid out, because they miss the clock in
      `make synth` or have no netlist (known issue 8).
    - `bmj_lookup`, `bmj_conn`, `bmj_ctx`, `bmj_host` and `bmj_rx_place`
      were not laid out. Their synthesis rows hold 74,579 to 168,013 cells,
      past what the 16 GB limit holds by the detailed routes above, and
      their layout sizes were not run.
