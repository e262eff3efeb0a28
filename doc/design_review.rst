Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second reading of the plan against the requirements added cases
R1 to R6, and a review of the changes to the ACKs, the receive window and
the timer command pipeline added K1, K2 and P1 to P5, and a review of exact
wire bookings added T1 and Q1 to Q4. Q5 to Q9 came from the pacing tests
after that review rather than from a reviewer. Each row gives the
failing case, its severity, the fix (in the design unless marked planned),
and the test or run that covers it. A test named here that does not exist
yet, or fails, says so.

The rumur model of the context pipeline found no fault in the interlock and
forwarding as planned. Each rule it was built from was also broken on
purpose (hold on R1 only, no forward from the older write-back cycle,
forwarding a squashed write, forwarding a whole word), each broken model
fails, and each of those traces is a directed case in ``ctx_random``. The
model of retransmission and close against a lossy, reordering peer found no
fault either. The model of connection states from the open to TIME_WAIT
found two faults of the planned design, both now rules of the
specification: a SYN-ACK that leaves before the lookup insert is done lets
the peer's ACK hit the listener and draw a RST, and a repeated SYN that is
not checked against inserts in flight allocates a second context.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - O1
     - The host sends 64 KB and closes while cwnd holds most of it back. A
       FIN sent as a control segment took a sequence number past unsent bytes.
     - high
     - A close is a FIN mark at the end of queued data, sent by the data
       class under the same send limit.
     - top-level ``close_cwnd_limited`` (passes on the block and the
       stand-in)
   * - O2
     - An offload on a reused ID kept ``SND.NXT`` and the epoch of the old
       connection, so the peer's first ACK seemed to cover unsent data.
     - high
     - Every allocating event runs both computes and writes all four banks,
       and the lookup insert leaves from its W.
     - top-level ``abort_reoffload`` (passes)
   * - O3
     - A piggybacked ACK was lost when the promoted segment had nothing to
       send, paced connections sent one segment per ACK, and duplicate ACKs
       rode on data.
     - high
     - ACKs are built in the receive event, piggybacking only patches a
       waiting unpaced segment, duplicate ACKs are pure, and a TX event that
       finds nothing still sends its control bits.
     - unit ``tx_build_w256`` (a duplicate ACK stays pure); top-level ``dupack_ooo`` (passes)
   * - O4
     - The walk unlinked an RTO record and queued its expiry, then an ACK
       rearmed it. The old generation fired early, a new one lost the timer.
     - high
     - Linked bit per record, every arm bumps the generation, an expiry
       carries generation and deadline and is checked in the receive
       compute.
     - unit ``timer_unit`` (rearms and cancels in the cycles between walk and delivery, every armed timer fires once); the top-level case is not tested
   * - O5
     - The ACK passed through the arbiter a second time, so its latency
       varied with other traffic.
     - medium
     - The ACK is built in the receive event and released 40 cycles after
       the segment's last-beat stamp.
     - unit ``tx_build_w256`` (first beat at exactly stamp + 40); top-level ``ack_latency`` (passes)
   * - L1
     - One full or failed completion ring refused every receive event.
     - high
     - Receive events never wait for space, and completions are derived
       from state with a pending bit per connection.
     - unit ``host_large`` (one ring held full while another completes); top-level ``completion_ring_full`` fails earlier (known issue)
   * - L2
     - A timer expiry racing a rearm gave a lost or early timer (as O4).
     - high
     - As O4.
     - as O4
   * - L3
     - A long frame looked up before an abort reached the reused ID.
     - high
     - Incarnation number in the lookup entry, the template and every event.
     - unit ``ctx_random`` (stale incarnations read as no connection); top-level ``abort_long_frame``, which passes on the stand-in and on the
       block
   * - L4
     - A piggybacked ACK vanished when the promoted event found a zero
       window (part of O3).
     - medium
     - As O3.
     - top-level ``zero_window`` (passes)
   * - L5
     - Minimum segments of one connection on consecutive beats waited at A.
     - medium
     - A FIFO in front of A with one entry per frame slot keeps them in
       order and cannot overflow.
     - top-level ``min_segments``, which fails: with its frames at wire
       spacing and short MAC bunches, one in-order segment a few frames after
       a bunch is never acknowledged, and the ACKs of the later ones repeat
       the ACK number before it (known issue)
   * - B1
     - Records not due shared level-0 slots with due ones and delayed them
       by 17 to 35 µs.
     - high
     - Separate level-0 heads for this revolution and the next, and level-0
       rearms move the node.
     - unit ``timer_unit``: 256 due in one microsecond among 8,192 not due, none early, worst 58 ns late
   * - B2
     - Tick rounding and list imbalance were missing from the lateness
       budget.
     - high
     - Release stage of 16 ns bins fed one tick ahead, alternating inserts,
       timer priority just below receive events.
     - unit ``timer_unit``: 8,192 in one tick within 23.2 µs; the case of all 256 in one list parity is not forced
   * - B3
     - ACK latency varied with arbitration and credits (as O5).
     - high
     - As O5 and L1.
     - as O5
   * - B4
     - Paced segments of different connections delayed each other by up to
       113 ns when departures met on the port.
     - high
     - Wire-time bookings in the scheduler, departure is the later of ideal
       time and the previous booking, and an output gate per candidate in the
       transmit mux.
     - unit ``tx_sched_pace`` (18 paced connections from 0.2 to 60 Gb/s with
       unpaced data, control and raw frames, worst rate error 0.083%);
       top-level ``pace_1024`` (1,024 connections with raw frames) sends every
       segment but fails its check of on-time segments (known issue)
   * - B5
     - Read tags fell short at 100 Gb/s with 256-byte alignment.
     - medium
     - Beat-aligned 8-beat bursts, payload written straight into a reserved
       slot, four submission entries per fetch.
     - unit ``dma_perf_large``: 115.3 Gb/s of 1,448-byte reads at 1 µs with 64 tags; top-level ``throughput`` ends before its measured window (known issue)
   * - R1
     - Paced rates summing to the line rate leave no gap between
       reservations, so ACKs, control segments and unpaced data starve.
     - high
     - Control, raw and unpaced frames take bookings too, control first.
       Paced grants book ahead of them however late, until one of them has
       waited 1,024 ns, and each such firing of the wait bound counts in
       global counter 25.
     - unit ``tx_sched_pace_r1`` (120 Gb/s of paced load with raw frames);
       top-level ``pace_r1`` and ``pace_starve`` send every raw frame within
       20 µs, and their unpaced connections reach 17.98 and 18.16 Gb/s
   * - R2
     - A TX event that found an empty ring reported the connection
       ineligible after a new send had arrived, and the send hung.
     - high
     - The report carries the queue end, send limit and epoch it used, and
       the scheduler clears eligibility only if they still match.
     - unit ``tx_sched_basic`` (a stale report leaves the connection eligible, a matching one clears it)
   * - R3
     - A send completed while a retransmission was still reading its
       buffer, so a reused buffer could leave in a valid frame.
     - high
     - A fetch count per send-ring entry, and a send completes only when
       acknowledged with no fetch outstanding.
     - unit ``tx_build_w256`` (a send completes only when acknowledged with no fetch outstanding)
   * - R4
     - With window scale 7, a 48-byte posted buffer rounded the window to 0
       and the connection hung.
     - high
     - The advertised window is at least one scaled unit whenever posted
       space is free.
     - unit ``rx_tcp_directed`` (the one-unit minimum window)
   * - R5
     - A paced connection idle for 10 ms sent its next 691 segments back to
       back.
     - medium
     - A connection that becomes eligible after having nothing to send has
       its ideal departure raised to at least now plus the fetch lead.
     - unit ``tx_sched_pace_r5`` (20 µs idle)
   * - R6
     - A piggybacked ACK carried a stale timestamp echo and no ECN echo.
     - medium
     - TSecr and ECE are patched with the ACK number and window, and a pure
       ACK is sent if the SACK option would change.
     - unit ``tx_build_w256`` (ACK number, window, TSecr and ECE patched, checked byte for byte)
   * - K1
     - A data segment's ACK number, window, TSecr and ECE were fixed when it
       was built. Its payload read took about 1 µs, a pure ACK or window
       update built meanwhile left first, and the data segment then moved the
       ACK number and right edge back.
     - high
     - The receive compute sends the ACK state with a version from W whenever
       it changes. ``bmj_tx_build`` keeps it for every connection with a frame
       waiting and patches data, FIN and control frames as they leave (RFC
       1624).
     - top-level ``post_recv_during_fetch`` (a POST_RECV and a peer segment
       during a 1 µs payload read), and the peer's ACK and right-edge checks
       on every frame of every test
   * - K2
     - The timer took one command in about six cycles. Receive events at
       148.8 Mpps issue up to two commands each, so the backlog grew without
       bound and arms were filed late.
     - high
     - A three-stage command pipeline on separate head, next-link,
       previous-link and record RAMs with forwarding, rearms to later
       deadlines and ordinary cancels in levels 1 and 2 done in place, and a
       walk that reads its own RAM copies.
     - unit ``timer_unit`` (1,024 connections rearmed on every receive event
       at 148.8 Mpps while 256 expire per µs: worst 40 cycles to filed against
       128, worst 95 ns late, no expiry on a superseded deadline, barriers
       acknowledged within 89 cycles)
   * - P1
     - Minimum segments A and B three cycles apart. A's lane ACK, patched with
       B's newer state, acknowledged B early and B's own ACK was dropped, so
       the latency depended on B's length.
     - target
     - Lane ACKs keep their own event's fields and leave in event order. One
       is dropped only when a frame that already left carried the same or a
       newer state.
     - top-level ``ack_latency`` and ``ack_back_to_back`` (both pass,
       bunched segments checked against the bound of the ACK latency rule); unit
       ``tx_build_w256`` (back-to-back ACKs of 1 to 1,448-byte segments each at
       40 cycles)
   * - P2
     - S2 to S5 arrived before S1. S1's W came before S2's duplicate ACK left,
       the four duplicates were patched to the new ACK number, and the peer saw
       three false duplicates and retransmitted.
     - protocol
     - As P1. Duplicate ACKs keep their own ACK number and SACK blocks and are
       dropped once a higher ACK number has left.
     - top-level ``reorder_burst_sack`` and ``reorder_burst_nosack``
   * - P3
     - A challenge ACK, or the reply to old data, a keepalive or a window
       probe, repeated the last ACK sent and was suppressed, so the peer
       retried until it gave up.
     - protocol
     - Replies that a received segment requires are always sent, with the
       newest state.
     - top-level ``required_replies`` (each reply after the previous ACK was
       lost)
   * - P4
     - An ECN-setup SYN-ACK was patched to ECE 0 and a scaled window, and
       DCTCP's CE-change ACK left with the new ECE.
     - protocol
     - SYN and SYN-ACK are never patched. The CE-change ACK keeps its own
       fields and holds later patching until it has left (the hold bit of the
       ACK state).
     - not yet tested: SYN handling, ECN and DCTCP's CE echo are not built,
       and nothing sets the hold bit yet
   * - P5
     - A keepalive record sat in a level-2 slot hours ahead and an abort only
       marked it, so the barrier waited for the cascade, or a reused ID
       inherited the record.
     - hang
     - A barrier cancel, and an arm earlier than the record's slot, unlink or
       move the record at every level.
     - unit ``timer_unit`` (barrier on a keepalive 30 minutes ahead in level
       2: acknowledged after 13 cycles, record gone from its slot, then a 1 s
       arm of the reused ID fires on time); the 32-bit tick holds deadlines up
       to about 35 minutes ahead, so 30 minutes stands in for hours
   * - T1
     - Transmit reached 84.6 Gb/s on the wire with 1,024 connections,
       because every unpaced and control booking carried 24 ns of slack for
       the output gate, which started a frame only if it ended 8 ns before
       the next paced booking.
     - target
     - Every frame books its exact wire time. A booked frame starts at its
       booked start. Each frame carries its wire time from when it was
       queued, and the gate works its verdict out in one registered stage, so
       the next frame's verdict is ready a cycle after it is presented and
       back-to-back frames leave without an idle cycle. A segment is picked
       into a stage of the mux during the last three beats of the frame
       before it, so it follows a short lane ACK at once.
     - top-level ``throughput``: 99.991 Gb/s on the wire, below the
       target (known issue)
   * - Q1
     - With exact bookings, an unpaced segment waited for its payload fetch
       at the head of the data queue while a control segment booked after it
       was already built. The control segment started early in the unpaced
       booking, the unpaced segment then started at its own booked start
       behind it, and the paced booking after them started late by the
       control segment's wire time.
     - high
     - An early frame starts only if it ends before the earliest booking not
       yet started other than its own. A frame not ready 5 ns after its
       booked start gives the booking up and is booked again.
     - top-level ``pace_q1`` fails: a paced segment leaves far later than
       the frames before it explain (known issue)
   * - Q2
     - Lane ACKs are not booked. Receiving at line rate with delayed ACK off
       puts an ACK between most frames, and behind a run of back-to-back
       unpaced bookings their wire time added up, so the paced segment after
       the run started tens of nanoseconds late.
     - high
     - The gate tracks how far the wire runs behind the bookings and starts a
       lane frame only while, once it has ended, the wire runs at most 8 ns
       past the earliest paced, control or raw booking. A lane frame that
       starts pushes the booked end by its wire time, so later bookings leave
       a gap that clears the lag.
     - top-level ``pace_q2`` fails: a paced segment leaves far later than
       the frames before it explain (known issue). Its receive runs through
       once host memory takes every write beat
   * - Q3
     - A paced connection that shared the link with an over-subscribed
       neighbour fell far behind its ideal departure. Alone again, it sent at
       line rate until it caught up, far above its own rate.
     - high
     - Bounded credit. At every grant the ideal departure is raised to at
       least now plus the paced lead minus 1,024 ns (512 ns in the review,
       widened for Q5).
     - top-level ``pace_q3`` (also 1 ms idle): at most 410.5 ns ahead of the
       rate alone after the neighbour, 2.6 ns after the idle spell
   * - Q5
     - With 512 ns of credit and paced grants booked first in, first out, a
       60 Gb/s connection that collided with other paced departures on a link
       loaded to about 92% came back from each grant behind the grants
       already waiting, fell more than 512 ns behind and lost the time to the
       credit floor, so it ran 0.56% slow.
     - high
     - Paced grants waiting for their booking go earliest ideal departure
       first, and the credit is 1,024 ns.
     - unit ``tx_sched_pace``, ``tx_sched_pace_late_base``
   * - Q6
     - A raw frame and a paced segment that gave its booking up waited for a
       booking behind a control or paced grant that could not leave, because
       the builder's slots were full of segments waiting for those very
       bookings. Transmit stopped for good.
     - hang
     - A raw frame or a frame booked again books while the grant output is
       blocked, and within the paced lead rather than the unpaced one.
     - unit ``tx_sched_pace_hold``; top-level ``pace_q1`` and ``pace_1024``
       no longer stall, and fail later checks (known issues)
   * - Q4
     - Paced and unpaced bookings used one lead. An unpaced grant booked at
       now plus the lead could take the wire at a paced connection's ideal
       departure just before the calendar released it, so the paced segment
       started up to a frame late.
     - high
     - The paced lead exceeds the unpaced lead by 192 ns, more than a
       longest frame plus 16 ns and the pop margin. Released paced
       connections have a list of their own, and their grants wait until the
       next unpaced frame would no longer fit before their ideal departure.
     - top-level ``pace_q4`` fails in the collision of the first segments
       (known issue)
   * - Q7
     - A paced segment that was not ready 5 ns after its booked start was
       booked again at the end of the bookings, up to the paced lead ahead,
       and held the data queue until then. Every segment behind it missed
       its own booking, and the paced ones were booked again in turn, so the
       wire idled over bookings made for segments that could not leave and
       the data queue fell further and further behind them.
     - high
     - A data segment is never booked again. A paced segment that gave its
       booking up is gated like a late unpaced one, and data segments leave
       room only for control and raw bookings, because every data booking not
       yet started is of the head of the data queue or of a segment behind
       it.
     - top-level ``pace_q1`` fails later: its worst paced segment leaves
       122.5 ns after its ideal departure with 16.0 ns explained, against
       16,409.6 ns with 2,969.0 ns explained before (known issue)
   * - Q8
     - A paced grant counted as late (more than 140 ns behind the booked end)
       whenever its ideal departure lay less than 140 ns ahead of the end, so
       one that a single frame bumped lost its precedence. In paced load above
       the line rate, late paced grants also kept precedence over every
       unpaced grant, which then booked only when no paced grant was waiting,
       and an unpaced grant popped before a paced booking could book behind
       it, on the departure of a paced connection about to be released.
     - high
     - The late test has its sign fixed. Control and unpaced grants book only
       while the wire is booked no more than ``PACE_LEAD`` plus 32 ns ahead,
       as at their pop, and late paced grants take turns with them.
     - top-level ``pace_64`` passes (worst rate error 0.0047%), ``pace_r1``
       and ``pace_starve`` pass (R1), and ``pace_q4`` fails in the collision
       of the first segments, once unpaced frames take turns with the late
       paced grants (known issue)
   * - Q9
     - A raw frame waiting at the mux for its booking, up to the paced lead
       ahead, held back every early data segment, even after its own gate had
       said it did not fit. A late data segment then left the wire idle for
       up to the paced lead.
     - high
     - A later kind of frame waits for an earlier one only until that one's
       gate has given its verdict (``o_settled``).
     - top-level ``pace_q1`` (see Q7)
