# Top-level testbench

The testbench drives `bmj_top` from its ports alone. A class environment
(`bmj_tb_pkg`) models everything around the block, and a reference TCP peer
holds the far end of every connection. Tests live in `dv/top/bmj_tests.svh`
and are picked with `+test=NAME`.

## Structure

| class or module | role |
| --- | --- |
| `bmj_tb_top` | clock, the block, interfaces, checker, environment |
| `bmj_axi_checker` | SVA on the AXI manager, the transmit stream, interrupts and reset |
| `bmj_env` | runs every model once a cycle, bring-up, end-of-test checks, tshark |
| `bmj_mem` | host memory behind an AXI4 subordinate, with latency, reordering, interleaving, back-pressure and SLVERR ranges |
| `bmj_lite` | AXI4-Lite manager for registers and doorbells |
| `bmj_host` | queue pairs, submission entries, completion reaping with phase bits, interrupts, send and receive buffers |
| `bmj_mac_rx`, `bmj_mac_tx` | receive stream at 100GbE (25GbE for the small build) wire timing, transmit stream with back-pressure or line-rate pacing |
| `bmj_link` | drop, duplicate, reorder, corrupt, delay and MAC-error rates for each direction, and frames held until a test releases them one at a time |
| `bmj_peer` | the TCP peer: sends the peer's stream, acknowledges, retransmits, and checks every segment the block sends |
| `bmj_ref_model` | behavioural stand-in for the block, built only by `tb_ref.f` to check the testbench itself |
| `bmj_tb_timer_check`, `bmj_timer_watch` | bound to `bmj_timer` by `tb_large.f` and `tb_small.f`: every timer arm against its expiry, cancel or close barrier |
| `bmj_rand_conn`, `bmj_rand_xfer`, `bmj_rand_link`, `bmj_rand_host`, `bmj_rand_step` | constrained-random draws of a connection's set-up and close, its stream, send and buffer sizes, the link and host profiles, and the soak's next host step |

Every model works from the cycle tick in `bmj_env.tick()`. It samples the
block's outputs before the clock edge and drives inputs with nonblocking
assignments, so there are no races with the block's flops. Test sequences run
as a separate thread and wait on the clock.

## What is checked

Payload bytes are a hash of a per-stream salt and the byte offset, so no
stream is stored. The peer checks every byte the block sends against the
host's send buffers, and the memory model checks every byte the block writes
into a receive buffer against the peer's stream, and that it was delivered
before it was placed. A byte may be written again with its own value (an
in-order segment rewrites bytes held out of order), but never after a `RECV`
entry that covers it has been written. Writes anywhere else than a
completion ring or a posted buffer fail at once.

Each segment from the block is checked against the peer's view of what the
block has been told through the link. The checks cover addresses, TTL and
traffic class, flags and options, checksums, segment size, the send limit,
ACKs that never go back or cover bytes that were not delivered intact, and the
advertised window against the host's posted space.

The send limit is `SND.UNA` <= `SND.NXT` <= `SND.UNA` + min(cwnd, scaled
rwnd), checked on every new data byte in every test. The window part uses the
highest right edge the peer's ACKs gave the block. The cwnd part comes from the
congestion model in `bmj_tb_peer_cc.svh`, which runs on the ACKs that reached
the block and keeps the largest cwnd the specification allows for the
connection's algorithm: 10 segment sizes at the start, slow start with L = 2
SMSS, NewReno growth (17/32 of the bytes acknowledged for CUBIC), limited
transmit, fast recovery with ssthresh from the largest flight the block can
have had (and, at a third duplicate ACK that may or may not start a recovery
because the block's recovery point is not known exactly, the larger of both
outcomes), the RTO, and the Eifel undo of an RTO whose first
ACK of new data echoes a `TSval` below the retransmission's, which raises
ssthresh to pipe_prev and cwnd to the flight plus up to 10 SMSS. Where the
block's timing decides, the model takes the larger window, and 2 MSS plus 1/64
of the bound is allowed for fixed point.

An RTO ends any recovery and sets ssthresh by the algorithm's rule from the
largest flight the block can have had at the expiry, from the highest
`SND.NXT` it can have reached down to the lowest `SND.UNA` it can still have
held (ACKs that reached it within 6,000 cycles of the retransmission may not
have been read). The model keeps its own cwnd rather than one SMSS, because it
does not know when the timer expired, and grows it by the same rules. Until
the next fast recovery it also lets a slow-start step of the block, which may
still be below ssthresh, pass ssthresh by up to 2 SMSS. A retransmission from
`SND.UNA` is taken for an RTO outside a recovery, and inside one when no ACK
of new data and no third or later duplicate ACK (any duplicate with SACK)
reached the block in the 3,000 cycles before it. A fast or partial-ACK
retransmission leaves within that time of its ACK, and `RTO_MIN` is far
longer. No fast recovery starts before the ACK of the RTO's recovery point.

New data in a SACK recovery is sent by pipe, which the model does
not keep, so it is checked against the window edge only. A pure ACK must carry
a sequence number at or above the ACK number the block has received, which
covers `SND.UNA` <= `SND.NXT`. Zero-length segments must be pure ACKs or window probes at `SND.UNA` - 1.
A FIN must carry the sequence number after the host's last byte and may only
leave once every earlier byte has been sent. With `expect_no_rtx` set, any
retransmitted byte or repeated FIN fails at once. A RST sent after the
connection is gone is stateless, so its TTL, traffic class and flow label are
not checked.

A test can set `check_tsval` in the peer (`seq_wrap` and `clock_time_input`
do). Every `TSval` the block sends, in SYNs and SYN-ACKs too, must then be
floor(T / 1,024,000) + 1 modulo 2^32 for a time input T between 5 µs before
the frame's first beat and that beat. A SYN's `TSval` of 0 fails only where
this value is not 0.

The window check follows the specification's rounding. The right edge may move
left by less than one scale unit, because the field is rounded down, but never
by a whole unit from the highest edge sent, and it may pass the posted edge by
less than one unit only through the one-unit minimum. The posted edge is taken
from buffers the block accepted and the host had submitted before the frame
started. A `POST_RECV` beyond `N_RING` outstanding buffers is expected to
complete with `RING_FULL`, takes no sequence space and owns no memory, so a
write into it fails. The host only predicts the refusal when no data has
reached the block since its oldest outstanding buffer was posted, because its
own count of outstanding buffers lags the block's.

The peer counts duplicate ACKs as RFC 5681 defines them (same ACK number and
window, no data, data outstanding). Each segment delivered to the block that
could not move its ACK number (out of order, old, trimmed, unacceptable, a
RST) may explain one duplicate carrying an ACK number from the block's
ACK number at that segment up to the highest byte the peer has sent. The
upper end is that high because the reply leaves with the newest ACK state, so
a reply to an old retransmission can acknowledge data that arrived after it.
Three unexplained duplicates in a row fail the test as a spurious fast
retransmit.

Every byte reaches the host once and in order, and a `RECV` entry decides.
When the last byte of a `RECV` entry is written into the completion ring, every
stream byte below its edge must already be in the host's buffers, written
exactly once, so an entry that overtakes its payload writes fails at once.

The host writes a submission entry only into a slot that its last `SQ_HEAD`
read shows consumed, and reads `SQ_HEAD` again while entries wait.
The host checks each completion against its command: status, cookie, handle,
ring order, phase bit, and that a `SEND` completes only after the peer's ACK for
its last byte reached the block. `RECV` edges must not go back, must be backed
by bytes in the host buffers, and must count the buffers below them. A command
that a test builds with `test_checks` set is only recorded with its entry, for
the test to check. The `STATE` entry of a new passive connection is taken for
the oldest connection whose ACK reached the block on that queue pair, or, with
`match_by_value` set in the opener, for the oldest one whose negotiated options
give its value 1, because the specification orders no reports of different
connections. At the end every command must have completed, the streams must be
whole, and the global counters must equal the testbench's own counts. tshark
then checks checksums in both capture files and reassembles every stream against
the host's bytes. In the block's capture only segments with payload or FIN are
followed, because a pure ACK may carry a `SND.NXT` ahead of the data on the wire
and tshark would start the stream there.

Every test ends with two more checks. The timer checker, bound to each
`bmj_timer` instance, follows arms, cancels and close barriers at the timer's
command port and matches every expiry with the arm it answers by context,
record, incarnation, generation and deadline. An expiry that no outstanding
arm explains (a second expiry, or one after a cancel or after the barrier)
fails at once, as does one before its deadline by the timer's own microsecond
count or more than 2 µs late while at most 256 fire in a microsecond. An arm
replaced or cancelled within 3 µs of its deadline may still fire once, because
it can already sit in the release stage. At the end, an arm more than 3 µs past
its deadline that never fired fails the test. The timer's `o_space_ok` is not
checked, because its meaning is not given at the ports. Then, in a test where
every connection has closed and no listener is left, the environment waits
until nothing has moved for 10 µs and reads `FREE_CONN`, `LOOKUP_USED`,
`TIMER_USED`, `SCHED_USED` and `BUSY`. `FREE_CONN` must read the build's
connection count and the others 0. A test that leaves a connection or listener
open prints why the registers were not checked.

The register manager fails on a write response or read data that answers no
outstanding access. It skips this check in the cycles when the block enters
reset, because a response to an access that the reset dropped may still show.

## Running

From the repository root:

    BUILD_DIR=build/verif dv/run_tests.sh smoke_ipv4

Each test writes `sim.log`, `rxN.pcap` (frames the block accepted) and
`txN.pcap` (frames the block sent) in its run folder. Useful plusargs are
`+max_cycles=N` (watchdog), `+mem_mb=N` (host memory), `+trace_frames` (one
line per frame the block sends, with its ACK number, window and right edge),
for the throughput test `+conns=N`, `+window=N` and `+ack_cycles=N`, and for
`pace_jumbo` `+bulk_mss=N` (the unpaced connections' MSS, 9,000).

Bring-up writes a drawn `ISN_KEY`, so the ISS of a passive open differs
between seeds, and its log line gives the drawn time input base, the peer's
`TSval` base and the key. A retransmission from the peer that lands below the
block's `RCV.NXT` is dropped with its ACK field, so the peer still owes the
ACK it carried and sends it as a pure ACK once it has nothing else to send.

The soak test (`+test=soak`, entries `soak_1` to `soak_3`) takes
`+soak_conns=N` (240), `+soak_width=N` (connections open at once, 64),
`+soak_cycles=N` (cycles in which new connections start, 250,000),
`+soak_bulk=N` (bulk connections opened first, 0), `+soak_bulk_bytes=N`
(the least each bulk stream carries each way, 1,048,576) and
`+soak_passive=1`, which adds passive opens on two listeners. The `soak_1` to
`soak_3` entries run 300,000 cycles with three bulk connections and passive
opens. Bulk connections are never aborted in mid-stream. CONNECT and OFFLOAD draw their congestion algorithm
alike, and passive connections take NewReno from their listeners. Each run draws its link and
host profile and every connection with `randomize()`, so the seed decides the
whole run. `make soak` runs it on more seeds with longer runs, outside
`make test`.

A test that waits out long TCP timers sets `skip_max_us` in the environment
for the wait. Once the ports, the links and the timer checker have seen
nothing for 2,000 cycles, the time input then steps forward to 30 µs before
the earliest deadline armed in `bmj_timer`. `env.time_in_cycles(c)` gives the
time input at cycle `c` in cycles, so intervals measured with it include the
steps. `+no_time_skip` turns the steps off, and `+trace_timers` prints every
timer arm and step.

The `tb_ref_*` entries build the same tests against `bmj_ref_model` instead
of the RTL. They check the testbench, not the block.
