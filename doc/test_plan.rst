Test plan
=========

Every test is self-checking and runs on a fixed seed in ``make test``. Unit
tests drive one unit against a model in their own testbench. Top-level tests
drive ``bmj_top`` with the testbench in ``dv/tb``, whose TCP peer and
scoreboard are written from the specification. The tests that fail on the
current design are listed in ``dv/known_issues.txt``.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``smoke_ipv4``, ``smoke_ipv6``, ``small_build``
     - one offloaded connection with data both ways, random send and buffer
       sizes and alignments, tshark checks of checksums and streams
   * - ``multi_conn_64``
     - 64 connections with data both ways
   * - ``ack_latency``
     - exactly 40 cycles from a segment's last beat to its pure ACK's first
       beat, measured at the ports over every payload length and option mix
       with host and timer events running; it prints the count it measured
       in an ``ACK LATENCY`` line
   * - ``send_sizes``
     - sends of every size from 1 byte to several MSS at every alignment,
       completion only after the peer acknowledged everything
   * - ``recv_buffers``
     - every posted-buffer boundary and alignment, buffers running out
       mid-segment
   * - ``dupack_ooo``
     - out-of-order arrivals with queued data give pure duplicate ACKs
   * - ``lossy_link``
     - drops, duplicates, reordering, corruption and delay in both directions,
       with ``RTO_MAX`` at 100 µs so tail losses recover quickly
   * - ``cc_lossy_newreno_sack``, ``cc_lossy_newreno_nosack``,
       ``cc_lossy_cubic_sack``, ``cc_lossy_cubic_nosack``,
       ``cc_lossy_dctcp_sack``, ``cc_lossy_dctcp_nosack``
     - four connections of one congestion algorithm, with SACK on or off,
       over a link that drops, duplicates, reorders, corrupts and delays by
       5 µs each way, one of them wrapping both sequence spaces. Streams must
       be exact both ways, every new data byte must lie below the peer's
       window edge, and outside a SACK recovery below ``SND.UNA`` + cwnd of
       the testbench's congestion model. The model keeps the largest cwnd
       the rules allow: slow start with L = 2, NewReno growth in congestion
       avoidance (for CUBIC 17/32 of the bytes acknowledged, which bounds
       its growth toward a target of 1.5 cwnd), limited transmit, fast
       recovery at the third duplicate ACK with ssthresh at beta (1/2, or
       179/256 for CUBIC) times the largest flight the block can have had,
       and inflation and partial-ACK deflation never below ssthresh. Where
       the block's timing decides, the model takes the larger window: the
       flight at a loss, the 3,000 cycles an ACK may take to reach a send
       decision, and after an RTO (a retransmission from ``SND.UNA``
       outside recovery) slow start with no fast recovery until the
       recovery point. The block's recovery point is only known to lie
       between the lowest and highest ``SND.NXT`` it can have had, so a third
       duplicate ACK in that range (outside slow start) may start a new
       recovery or not, and the model then keeps the larger of both
       (the inflated cwnd of a new recovery, and the old cwnd and its growth
       as the floor) until the new recovery point. 2 MSS plus 1/64 of the
       bound is allowed for fixed
       point. A SACK recovery sends by pipe, which the model does not keep,
       so its new data is checked against the window edge only. The model
       must see at least one fast recovery
   * - ``sack_hole_update``
     - one segment lost with SACK on, and while its hole waits the peer
       starts sending data and opens its window from 64 KB to 256 KB. Only
       the hole may be retransmitted, by fast retransmit (within 30,000
       cycles of the loss, far below the 1 ms RTO floor), and no byte may
       reach the peer twice
   * - ``wrap_recovery``
     - the segment that carries the send sequence past 2\ :sup:`32` is lost,
       with timestamps on and SACK off: only it is retransmitted, by fast
       retransmit, and both streams stay exact
   * - ``rst_in_recovery``
     - in fast recovery, a RST 1,000 bytes into the receive window gets a
       challenge ACK and the connection goes on; in a second recovery, a RST
       at ``RCV.NXT`` closes it with ``RESET`` after its sends complete with
       ``ABORTED``, and counter 19 counts it
   * - ``rto_backoff``
     - everything the block sends is lost from some point on. The first
       timeout comes 1 to 5 ``TSval`` units after the last ACK of new data and the
       second after twice that, within 20 µs. ``RTO_MAX`` is lowered to
       300 µs after the first, so the third comes 300 µs after the second.
       Each is one segment of at most one SMSS at ``SND.UNA`` with nothing
       else sent. Once the link heals, data leaves in order from
       ``SND.UNA`` up to what had been sent
   * - ``persist_backoff``
     - a zero window with queued data: the first probe comes 1 to 5 units
       after the window closed and the second after twice that, within half
       a unit. ``RTO_MAX`` is lowered to 300 µs after the first, so the
       third and fourth come 300 µs apart. Then the window opens and the data
       completes
   * - ``keepalive``
     - ``KEEPALIVE`` at 200 µs, ``KEEPALIVE_INTVL`` at 100 µs and three
       keepalive probes: two answered probes, each ``KEEPALIVE`` after the
       last segment from the peer, then with the peer silent three probes
       ``KEEPALIVE_INTVL`` apart, no fourth, and the close with ``TIMEOUT``
       no sooner than one interval after the last, counted in counter 20.
       Each probe must leave at most 1 µs before and 5 µs after its time
   * - ``ecn_dctcp``
     - one DCTCP connection with ECN. As receiver it gets 30 segments, 40%
       of them CE, and each pure ACK must carry its own segment's CE as ECE.
       As sender it gets 40 ACKs of one SMSS from a quiet link, some with
       ECE. After each, the flight it leaves open must match a model of
       slow start, congestion avoidance, one cut to cwnd × (1 - alpha / 2)
       per observation window and alpha × 15/16 + F/16 at each window's
       end, within 2 MSS plus 1/64 (one SMSS more below). CWR must be on
       the first new data after a cut and nowhere else, ECT(0) on every new
       data segment and Not-ECT on every other frame
   * - ``ecn_newreno``, ``ecn_cubic``
     - one NewReno or CUBIC connection with ECN as sender, with 40 ACKs of
       one SMSS from a quiet link and ECE on six of them. After each, the
       flight it leaves open must match a model of slow start, congestion
       avoidance and the loss rule of the algorithm (FlightSize / 2, or 0.7
       FlightSize for CUBIC) at an ECE ACK past the ``SND.NXT`` of the
       previous cut, within 2 MSS plus 1/64 (one SMSS more below). The ECE
       ACKs inside a cut's window must not cut again, no byte may be sent
       twice, and CWR must be on the first new data after each cut and
       nowhere else
   * - ``pace_64``
     - 64 paced connections with random rates summing to 50 Gb/s, raw frames
       every 1,500 to 3,000 cycles, and a transmit MAC that takes frames at
       line rate. A frame's wire bytes are its length plus 24 (FCS, preamble
       and gap). The ideal departure of each segment is the earliest start
       of the connection's segments less the paced wire time of its frames
       before it. Each segment must start within 16 ns of it, or later only
       by the wire time of other connections' paced frames that started
       since, from 160 ns before the ideal departure (and further back by
       however much a frame's wire time exceeds 1,538 bytes). Control, raw
       and unpaced frames, from ``PACE_LEAD`` earlier because they can leave
       ahead of their booking, explain a late start only when global counter
       25, read every 64 cycles through the register port, moved within
       ``PACE_LEAD`` plus 1,024 ns before it. Starts are the MAC model's wire
       times, which carry the fraction of a cycle from one frame to the next
       as a MAC with a deficit idle count does. Each connection's rate must
       be within 0.1% of its pacing interval, measured from the least late
       departure among the first third of its segments to the least late
       among the last third. A departure held back by paced bookings cannot
       anchor the rate, because the connection can then catch up by up to
       1,024 ns of frames. The two must lie at least 16 µs apart at the
       connection's rate, so that 0.1% of the span exceeds the start
       tolerance. A connection with fewer than three segments, or a shorter
       span, fails
   * - ``pace_starve``
     - eight paced connections at 15 Gb/s each (120 Gb/s), two unpaced
       connections with data both ways and raw frames: each raw frame must
       leave within 20 µs, and each unpaced connection must reach 5 Gb/s,
       half its deficit round robin share
   * - ``pace_idle``
     - a 10 Gb/s paced connection idle for 200 µs, then 200 segments queued:
       no segment may start earlier than the paced wire time of the one
       before it, less 16 ns and one cycle
   * - ``pace_1024``
     - as ``pace_64`` with 1,024 connections summing to 90 Gb/s, at rates
       within 10% of each other, over 960 µs, so each sends six to eight
       segments. Most departures collide at this load, and the least late
       in each third of a connection's segments anchors its rate
   * - ``pace_q1``
     - review case Q1: 16 paced connections summing to 40 Gb/s, four unpaced
       bulk connections, raw frames and host reads of up to 600 cycles
       (1,250 ns), so payload fetches complete out of order. The test sets
       ``PACE_LEAD`` to 2,050 ns, the slowest read plus the 800 ns that the
       reset value of 1,800 ns allows for the build beyond reads of 1 µs.
       Checked as ``pace_64``
   * - ``pace_q2``
     - review case Q2: as ``pace_q1`` with the usual read latency and no raw
       frames, while the peer sends 347,520 bytes to every paced connection with
       delayed ACK off, so a lane ACK follows nearly every received segment.
       Host memory takes every write beat, because line-rate placement needs
       more than 80% of them
   * - ``pace_q3``
     - review case Q3: a 10 Gb/s connection idle for 1 ms, and a 20 Gb/s
       connection beside a 100 Gb/s one and then alone. No run of segments may
       leave more than 1,024 ns plus 16 ns ahead of its rate
   * - ``pace_q4``
     - review case Q4: as ``pace_q2`` with paced connections summing to
       20 Gb/s and no peer data
   * - ``pace_jumbo``
     - 16 paced connections summing to 30 Gb/s beside four unpaced bulk
       connections at MSS 9,000, every other one IPv6, so unpaced frames of
       up to 9,074 bytes sit between paced ones. Checked as ``pace_64``
   * - ``pace_jumbo_paced``, ``pace_jumbo_paced_bulk``
     - twelve paced connections summing to 30 Gb/s over 400 µs, every third
       at MSS 9,000 and every fourth IPv6 without timestamps, beside four
       unpaced bulk connections at MSS 1,460 or, in the second test, at MSS
       9,000. Checked as ``pace_64``, so every connection is paced and
       measured by the wire bytes of its own frames, and at least one paced
       frame must be longer than 1,514 bytes
   * - ``pace_r1``
     - review case R1: eight paced connections at 12.5 Gb/s (100 Gb/s), two
       unpaced connections with data both ways and raw frames, checked as
       ``pace_starve``
   * - ``pace_r1_starve_627``
     - ``pace_r1`` at seed 12 (the seed comes from the name), where the paced
       departures interleave at exactly the line rate and only the 1,024 ns
       wait rule lets control, raw and unpaced frames in
   * - ``pace_two_40``, ``pace_three_75``
     - large build: two connections paced at 40 Gb/s, or three at 35, 25
       and 15 Gb/s, beside one unpaced connection. Every connection has an
       8 MB window, a send backlog and prompt ACKs. Over 60 µs after 15 µs
       of warm-up, each paced rate must be within 0.1% of its pacing
       interval, measured as in ``pace_64`` on the segments that started in
       the window, and the wire must be busy at least 99% of the window, so
       the unpaced backlog takes the rest of the line
   * - ``pace_two_10_small``, ``pace_three_18_small``
     - as ``pace_two_40`` on the small build, with two connections paced at
       10 Gb/s, or three at 8, 6 and 4 Gb/s, over 90 µs after 20 µs of
       warm-up
   * - ``jumbo_connect_small``
     - small build: ``CONNECT`` with MSS 9,000 on both sides, then
       2,000,000 bytes in sends of 9,000 to 30,000 bytes that the peer
       acknowledges as they arrive, and a close. At least one frame must be
       longer than 1,514 bytes. The peer and tshark check every byte, and
       the build's assertions are on, so one that fires fails the run
   * - ``tx_sched_starve``
     - unit test of the bookings with eight paced grants at exactly the line
       rate: raw frames and control grants, apart and together, must be
       booked within 2 µs of their request or of the booking before them,
       and control goes first, and the wait bound must have fired (counter 25's event)
   * - ``tx_sched_order``
     - unit test of the booking choice: four paced grants 2 µs behind their
       ideal departures, a raw frame and an unpaced grant wait together, and
       the bookings must go in the order of the table in the specification
       (the four paced grants, then the raw frame, then the unpaced grant)
       with no firing of the wait bound
   * - ``tx_sched_pace_frames``, ``tx_sched_pace_jumbo``
     - pacing unit test with connections of their own frames (IPv6 with
       timestamps, IPv4 with a VLAN tag and no timestamps, IPv6 with a VLAN
       tag, and MSS 1,448 or 8,948 beside unpaced bulk of the same MSS): every
       booking must match the testbench's model from the frame lengths, every
       paced start must be within 16 ns of its departure and every long-run
       rate within 0.1%, measured on the frames' own wire lengths
   * - ``reset_mid_traffic``, ``reset_mid_traffic_seed2``
     - reset in mid-traffic, a register access in the first cycle after it,
       then a new offload
   * - ``abort_reoffload``
     - abort during a burst of long frames, then re-offload of the same tuple
       with sequence numbers 2\ :sup:`30` away, so old frames are out of its
       window. The ID need not be the same one, which ``abort_long_frame``
       forces
   * - ``completion_ring_full``
     - one queue pair not reaped and another in error while others run at
       full rate
   * - ``cpl_isolation_raw``, ``cpl_isolation_raw_small``
     - three queue pairs with 4-entry completion rings, ``RAW_QP`` = 1 and
       ring 1 no longer read, then 76 ``RAW_POST_RECV`` entries of 1,522
       bytes on queue pair 0 with no exception frame. 20,000 cycles later an
       ``OFFLOAD`` on queue pair 2 must complete within four times the
       latency of one measured with every ring read, plus 2,000 cycles.
       Queue pair 0 itself need not move meanwhile. Once ring 1 is read
       again, it must hold exactly the 60 refusals (``RAW_RECV`` with
       ``RING_FULL``, handle 0, values 0), and 16 exception frames must then
       fill the 16 posted buffers in posting order
   * - ``cpl_isolation_opcode``, ``cpl_isolation_opcode_small``
     - the same with 60 entries of the undefined opcode 0x0F on queue pair 1
       in place of the raw posts: ring 1 must then hold exactly 60 ``CMD``
       entries with ``BAD_OPCODE`` and opcode 0x0F
   * - ``cpl_store_listener``, ``cpl_store_listener_small``
     - a listener on queue pair 1 (backlog 255, SACK, timestamps, window
       scale 7) whose 4-entry ring the host stops reading, and 300 passive
       opens one after another with MSS 600 + n. Every SYN must get its
       SYN-ACK within 10,000 cycles and within four times the latency with
       every ring read plus 2,000 cycles. Then 40,000 bytes on queue pair 0
       must be reported within 40,000 cycles and an ``OFFLOAD`` on queue
       pair 2 must complete within 20,000 cycles. Once ring 1 is read again,
       each passive connection must be reported exactly once by a ``STATE``
       entry with value 0 = 3 and its negotiated options
   * - ``cpl_store_rings``, ``cpl_store_rings_small``
     - eleven queue pairs with 4-entry rings, of which 1 to 9 are not read
       and get 40 entries of the undefined opcode each. 20,000 cycles later
       40,000 bytes on queue pair 0 must be reported within 40,000 cycles and
       an ``OFFLOAD`` on queue pair 10 must complete within 20,000 cycles,
       and once the rings are read every answer must arrive once on its own
       ring
   * - ``cpl_store_all_rings``, ``cpl_store_all_rings_small``
     - the same with every queue pair of the build, all but the first and
       the last unread, and 40 answers each from a mix of commands answered
       by dispatch, the connection unit and the receive compute
   * - ``close_barrier_full_ring``, ``close_barrier_full_ring_small``
     - queue pairs 0 and 1 with 4-entry completion rings. Connection R on
       queue pair 1 has three 3,000-byte buffers posted, the host stops
       reading ring 1 and submits 40 entries of the undefined opcode there,
       and R's peer sends 3,000 bytes and then a RST at ``RCV.NXT``. Then
       G's peer resets G and the host aborts A, both on queue pair 0, and
       their ``ABORTED``, ``CMD`` and closing ``STATE`` entries, and A's RST
       on the wire, must come within 5,000 cycles while ring 1 is still
       unread. Once ring 1 is read again, R's entries and the 40 answers
       must arrive there once each and in order, ``FREE_CONN`` must read the
       build's connection count and a new connection must work on each
       queue pair. The same reset and abort with every ring read come first
   * - ``close_barrier_full_ring_sends``, ``close_barrier_full_ring_sends_small``
     - the same with S in place of R. S has one 2,000-byte buffer posted and
       three 3,000-byte sends on the wire that its peer never acknowledges,
       and its peer's RST carries ``SND.UNA`` in its ACK field. Once ring 1
       is read again, S's three ``SEND`` entries with ``ABORTED`` must come
       in submission order, its ``RECV`` entry with ``ABORTED`` and value 1
       = 1 anywhere among them, and then one closing ``STATE`` entry with
       ``RESET``
   * - ``min_segments``
     - 2,000 minimum frames of one connection at 100GbE wire spacing (84
       bytes of wire time each), where now and then the MAC holds a frame
       for 4 to 9 cycles and hands over the ones behind it on consecutive
       beats, never ahead of their wire slots. Every frame is taken, none is
       counted as dropped, and each segment gets its own pure ACK in order,
       40 cycles after its last beat at wire spacing and within the bunched
       bound of ``ack_back_to_back`` otherwise. It prints a ``MIN SEGMENTS``
       line with the latencies seen
   * - ``zero_window``
     - zero window with queued data, then reopening. ``RTO_MIN`` is 20 µs,
       so the persist timer runs on SRTT + 1,024 µs. The peer answers within
       one timestamp unit, so RTT samples are 0 or 1 unit, and the first probe
       must come 1 to 5 units after the window closed (less 1 µs, because
       timers count whole microseconds). The second must follow
       after twice that interval, within half a unit
   * - ``throughput``
     - 1,024 connections with 1,448-byte payloads and 1 µs host reads, which
       must reach 100 Gb/s each way, then 64-byte pure ACKs, which must be
       received at 148.8 Mpps with none dropped; it prints ``THROUGHPUT`` and
       ``ACK RATE`` lines with the measured figures
   * - ``post_recv_during_fetch``
     - a ``SEND`` and a ``POST_RECV`` fetched together at 1 µs host read
       latency, and a peer segment landing while the payload is read: an ACK
       leaves first, and the data segment must then carry exactly the newest
       ACK number and window
   * - ``ack_back_to_back``
     - bursts of 16 in-order minimum segments, at wire timing and bunched on
       consecutive beats, with the transmitter idle: one pure ACK per segment,
       each with its own segment's ACK number. At wire timing each leaves
       exactly 40 cycles after its segment's last beat. A bunched segment's
       ACK leaves between 40 cycles after its last beat and 40 cycles after
       that beat respaced to 3 cycles behind the previous segment's, in
       order, and at least one segment must have needed the respacing
   * - ``ack_interleaved``
     - in-order minimum segments of two to four connections with one option
       mix (so segments and ACKs take the same number of beats) interleaved
       at wire timing, in turn and in random order: one pure ACK per segment,
       on its own connection with its own ACK number, each exactly 40 cycles
       after the segment's last beat
   * - ``reorder_burst_sack``, ``reorder_burst_nosack``
     - S2 to S5 before S1, for segments of 1 to 600 bytes: exactly four pure
       duplicates at S1's sequence number, with one SACK block covering the
       out-of-order data received so far when SACK is on, then one ACK past
       the hole and no repeat of it
   * - ``required_replies``
     - old data retransmitted, an in-window RST (challenge ACK), a zero-window
       probe and a keepalive probe at ``RCV.NXT`` - 1, each sent after the
       previous ACK was lost on the link: exactly one pure ACK each, with the
       newest ACK number
   * - ``seq_wrap``
     - both sequence spaces and the peer's ``TSval`` wrap past 2\ :sup:`32`
       with timestamps on, and ``i_time_ns`` steps forward to 9 µs before
       the block's ``TSval`` wraps from 0xFFFFFFFF to 0. Every connection
       must show that wrap, and every ``TSval`` it sends is checked against
       the time input as in ``clock_time_input``
   * - ``buffers_run_out``
     - posted space ending inside a segment at several offsets and scales:
       the ACK and the ``RECV`` edge stop exactly at the posted edge, then a
       ``POST_RECV`` past ``N_RING`` outstanding buffers completes with
       ``RING_FULL`` and widens nothing
   * - ``small_buffer_ws7``
     - one 48-byte buffer at a time at receive window scale 7: the one-unit
       window is advertised and the data keeps flowing
   * - ``timer_ack_stream``
     - 32 connections sending while the peer acknowledges each one in steps
       of 8 to 256 bytes, with ``RTO_MIN`` and ``RTO_MAX`` both at 50 µs
       and ``DELACK`` at 5 µs, and delayed ACK on for a quarter of the senders
       and for eight receivers that get one short segment at a time. Each
       sender's ACKs stop now and then for half to four fifths of the RTO, so
       a timer that fires early retransmits. Any retransmitted byte fails, every byte must arrive once, and the ACK for
       each short segment must leave within ``DELACK`` plus 1 µs. It prints
       an ``ACK STREAM`` line with the peer's ACK rate
   * - ``close_cwnd_limited``
     - 64 KB queued (one send, or eight of 8 KB) and ``CLOSE`` right behind
       it, with a 2,000-cycle delay on the peer's side so the initial
       congestion window holds most of it back. At most 32 KB may have left
       when ``CLOSE`` completes. The FIN must carry the sequence number after
       the last byte, leave after every byte and leave once, and no
       retransmission may happen (``RTO_MIN`` and ``RTO_MAX`` at 100 µs)
   * - ``abort_long_frame``
     - small build. Every context ID is taken, then one connection is
       aborted while its long frames arrive back to back, and a new
       connection is offloaded as soon as the closed report is reaped, with
       the old frames still arriving. The new connection must get the
       aborted ID with a new incarnation. It expects the old frames'
       sequence and ACK numbers, so any of their bytes that reached it would
       be placed and caught by the memory model, and its ACK number and
       ``RECV`` edge must stay at 0 until its own data flows
   * - ``init_doorbell``, ``init_doorbell_reset``
     - queue pairs set up, ``ENABLE`` set and 24 ``OFFLOAD`` doorbells written
       before ``INIT_DONE`` (checked), then data both ways and ``CLOSE`` on
       every connection. ``init_doorbell_reset`` does it again after a reset
       in mid-traffic on the first 24 connections, so the sweep must clear
       their state
   * - ``raw_arp``
     - an ARP request from the peer, broadcast, reaches the raw receive queue
       of ``RAW_QP`` (another queue pair than the one that posted the buffer)
       with its length, reason 1 and its bytes; the host's reply by
       ``RAW_SEND`` leaves byte for byte before its completion; lengths 0 and
       1,519 complete with ``BAD_PARAM``; counters 5, 6, 12 and 33
   * - ``raw_interleave``
     - four connections at full rate both ways while ARP, UDP and
       other-ethertype frames arrive and raw frames of 60 to 1,518 bytes are
       sent, then 64 exception frames among the offloaded frames with no raw
       buffer posted. No retransmission, no frame dropped for want of a slot,
       every ``RAW_SEND`` completes after its frame left unchanged, every
       ``RAW_RECV`` matches a frame sent, and counters 5, 6, 12 and 33 to 43
       equal the testbench's counts
   * - ``counters``
     - every global counter against the testbench's own count, read
       ``STAT_LO`` then ``STAT_HI``: frames before ``INIT_DONE`` and with
       ``ENABLE`` clear, every exception and length case of
       ``dv/cases/exc_frames.svh``, MAC errors, checksum failures, raw sends,
       data with a peer that resets one connection at ``RCV.NXT`` and goes
       silent on another until its one retry runs out, with ``RTO_MAX`` at
       200 µs so that takes 400 µs (counters 19, 20, 21),
       300 segments for no connection with the transmitter ready 3% of the
       time so stateless RSTs are dropped (7 and 16, each RST checked against
       RFC 9293 section 3.10.7.1), and three SYNs to a listener with a backlog
       of one (15 and 17). Reserved counters must read 0. All mismatches are
       listed before the test fails
   * - ``conn_stats``
     - ``CONN_STATS`` on three connections after known traffic, one of them
       given three duplicate ACKs with data outstanding and one in
       ``CLOSE_WAIT``: segment and byte counts both ways, retransmissions and
       duplicate ACKs against the peer's counts, smoothed RTT 0 without
       timestamps and at most 1,024 µs with them, cwnd against slow start with
       byte counting on the clean connections, the state and zero reserved
       bytes; then ``UNKNOWN_CONN`` and no write for an aborted handle
   * - ``csum_ipv4``
     - six IPv4 connections whose peer addresses are all-ones and all-zeros
       patterns, segments of 1 to 1,460 bytes, 2% corrupted on the link, and
       60 copies with one bit of the IPv4 source address flipped and the
       header checksum redone: every corrupted copy is dropped, counted in
       counter 4 and not answered, every intact segment is taken
   * - ``reset_first_access``
     - a register write and a frame presented in the first cycle after the
       bring-up reset and after a one-cycle reset in mid-traffic that cuts a
       register write short. The write must take effect, the frame is counted
       as dropped before ``INIT_DONE``, no response to the dropped write may
       appear, and every global register and counter must read its reset
       value before the block starts afresh
   * - ``rto_spurious``
     - a flight of eight segments with timestamps whose ACKs the link holds
       past the RTO and then releases one at a time: the first ACK of new
       data echoes an original ``TSval``, so counters 21 and 22 read 1,
       only ``SND.UNA`` is sent again (on the wire and in counter 11), and
       ``CONN_STATS`` gives the undo's cwnd plus slow start on the later ACKs
   * - ``rto_spurious_not``, ``rto_spurious_nots``
     - the same flight lost on the link, so the first ACK echoes the
       retransmission, and the held ACKs without timestamps: the RTO stands
       (counter 22 at 0), the old flight is sent again and cwnd stays within
       one SMSS plus slow start
   * - ``icmp_live_tuple``
     - an ICMPv4 fragmentation-needed and an ICMPv6 packet-too-big quoting the
       newest segment of a live connection reach the raw receive queue with
       reason 2, and both connections go on with full-size segments, no RST
       and every byte delivered
   * - ``raw_order``
     - raw IPv4 UDP frames with a wrong checksum, in bursts from one
       submission ring among four connections at full rate both ways: they
       leave byte for byte in submission order, and their ``RAW_SEND``
       completions come on ``RAW_QP`` in the same order
   * - ``soak_1``, ``soak_2``, ``soak_3``
     - constrained-random soak on three seeds. Three bulk connections open
       first and carry 1 MB to 1.125 MB each way (``+soak_bulk=3``,
       ``+soak_bulk_bytes=1048576``), with a largest send of 4,096 to
       16,384 bytes, buffers of at least 1,024 bytes and peer segments of at least
       536 bytes. Beside them, new connections start for 300,000 cycles, up
       to 240 in all and 64 at a time, opened by ``OFFLOAD`` or
       ``CONNECT`` and by a SYN on a listener (``+soak_passive=1``), each
       with its own family, options, algorithm, stream sizes up to
       24,000 bytes each way, send and buffer sizes and alignments, and end
       (host ``CLOSE``, the peer's FIN, host ``ABORT`` or the peer's RST at
       ``RCV.NXT``), with ``CONN_STATS`` reads and aborts in mid-stream of
       the small connections. The bulk connections end the same ways once
       their streams are done. The
       link drops, duplicates, reorders, corrupts and delays both ways at
       drawn rates, host memory has a drawn latency with reordering across
       IDs, and the transmit MAC back-pressures. Every check of the
       testbench runs, and every connection must close, with a close or
       bulk progress at least every 120,000 cycles. ``make soak`` runs
       more seeds for longer, outside ``make test``
   * - ``initial_cwnd_mss``, ``initial_cwnd_mss_no_jumbo``
     - 17 opens at once, nine by ``CONNECT`` and eight on listeners of
       their own queue pairs, over IPv4 and IPv6, with an MSS of 536, 1,440,
       1,460, 4,096, 8,000, 8,960 or 9,000 on each side, a SYN or SYN-ACK
       without an MSS option (536, or 1,220 over IPv6), and timestamps and
       window scale on and off. The peer opens its window to 1 MB where the scale allows
       and acknowledges nothing until every connection has sent what it can
       of 128 KB. Each first flight must be exactly 10 segment sizes (the
       negotiated MSS, less 12 with timestamps, with no 14,600-byte cap), or
       the 65,535-byte window less at most one segment where that is
       smaller, and ``CONN_STATS`` must show a cwnd of exactly 10 segment
       sizes. ``initial_cwnd_mss_no_jumbo`` runs the ten cases whose frames
       fit in 1,514 bytes
   * - ``sack_dupack_burst``
     - three connections in turn with SACK, an MSS of 1,000 and no
       timestamps send 10 segments each, and the test sends the peer's ACKs
       itself, in bursts back to back at wire spacing. Its own model of the
       specification's scoreboard, IsLost, pipe and NextSeg gives the data
       segments each burst must draw, in order, and no burst may leave anything to send
       between its ACKs. A first duplicate SACKing 2 SMSS and a second
       SACKing one more segment start the recovery by IsLost (only
       ``SND.UNA`` is resent). Then a duplicate that leaves the lowest hole
       not lost and one carrying only the newest block make it lost, so
       exactly its two segments follow, where a stale scoreboard sends
       nothing and a scoreboard walked in its stored order sends the hole
       below the newest block. A partial ACK must send new data before the
       holes, and an ACK with a D-SACK below ``SND.UNA`` and no hole above
       the frontier the rescue retransmission. On the second connection one
       duplicate with three SACKed ranges of 100 bytes starts the recovery by
       their count, and on the third two duplicates SACKing one segment
       start nothing and the third duplicate starts it
   * - ``timer_exact``
     - 36 connections with ``RTO_MIN``, ``RTO_MAX``, ``DELACK`` and
       ``KEEPALIVE`` at 30 µs and ``KEEPALIVE_INTVL`` at 20 µs, with timer
       arming frames for all of them back to back: a short segment to a
       delayed-ACK receiver, an ACK of the first of three segments in
       flight, and a pure ACK to a keepalive connection. Every delayed ACK,
       timeout retransmission (of the second segment) and keepalive probe
       must leave no sooner than 1 µs before its due time and no later than
       1 µs after it, plus 300 cycles of transmit path (400 with the payload
       read) and the wire time of other connections' frames that started in
       between. The second probe is timed from the first, the close with
       ``TIMEOUT`` follows one interval later (within 4,000 cycles more for
       the report), and a ``TIMER EXACT`` line gives the extremes seen

Every top-level test runs the peer's checks on each frame the block sends.
New data must lie below ``SND.UNA`` + min(cwnd, scaled rwnd), with cwnd
from the testbench's congestion model as described for the ``cc_lossy_*``
tests. A ``RECV`` entry must not land in the completion ring before every
stream byte below its edge is in the host's buffers. A checker bound to
``bmj_timer`` matches every expiry with the arm it answers, and fails on a
second expiry, one after a cancel or a close barrier, one before its
deadline, one more than 2 µs late, and at the end on an arm more than 3 µs
past its deadline that never fired. A test that closes every connection and
removes every listener then waits 10 µs with nothing moving and reads the
status registers, and ``FREE_CONN`` must read the build's connection count
and the others 0.
A FIN must carry the sequence number after the host's last byte and may only
leave once every earlier byte has been sent. The register manager fails on a
write response or read data that answers no outstanding access.
The ACK number must never go back. The right edge (ACK number plus the window
shifted by the scale) must never fall a whole scale unit or more below the
highest edge already sent, and never lie a scale unit or more past the posted
edge. The window field must not exceed the posted space above the ACK number,
shifted and rounded down, or 1 when that gives 0 with space free. The posted
edge here counts only buffers the block accepted and the host had submitted
before the frame started. The peer also counts duplicate ACKs as RFC 5681
defines them, and three in a row that no received segment explains
(out-of-order, old, trimmed or unacceptable data, a RST or a probe) fail the
test as a spurious fast retransmit.

Tests that wait out long TCP timers skip the idle stretches. In
``rto_backoff``, ``persist_backoff``, ``zero_window``, ``keepalive`` and the
wait for the RTO in the ``rto_spurious`` tests, once the ports and links have
been quiet for 2,000 cycles, the testbench steps the time input forward to
30 µs before the earliest deadline armed in ``bmj_timer``, by at most 1 s at a
time. Timers keep their deadlines across a forward step, and the 30 µs give
the microsecond count and the timer walk time to catch up, so every timer
still fires on time and the timer checker still holds it to 2 µs. A step
never passes an armed deadline, and these tests measure their intervals on
the time input, so a timer filed late or not at all still fails them. The
stand-in has no timer checker, so ``tb_ref_zero_window`` runs at the real
rate.

The ``tb_ref_*`` entries run the same tests on the behavioural stand-in in
``dv/tb/bmj_ref_model.svh``, which checks the testbench itself. The stand-in
has no SACK and drops out-of-order data, so ``reorder_burst_sack`` has no
stand-in run. It acknowledges every segment at once, so its run of
``timer_ack_stream`` only checks the upper bound on the delayed ACK.
``tb_ref_abort_long_frame`` builds it with the small build's parameters
(``dv/top/tb_ref_small.f``). It takes no RTT samples, so its RTO is
``RTO_MIN`` or 1,024 µs, whichever is larger, and its ``CONN_STATS`` record
shows a smoothed RTT of 0. Its raw path classifies by the Ethernet, ARP and IP
rules only, and it has no listen table and no stateless RST, so ``counters``
has no stand-in run.

Design-review cases
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - test
   * - K1, data leaving with older ACK fields than a frame already sent
     - ``post_recv_during_fetch``, and the peer's ACK and right-edge checks in
       every test
   * - P1, lane ACKs patched with a newer segment's state
     - ``ack_back_to_back``, ``ack_interleaved`` and ``ack_latency``
   * - P2, duplicate ACKs patched into false duplicates
     - ``reorder_burst_sack`` and ``reorder_burst_nosack``, and the peer's
       duplicate-ACK check in every test
   * - P3, required replies suppressed as repeats
     - ``required_replies``
   * - P4, SYN-ACK and the CE-change ACK patched
     - not tested, because SYN handling, ECN and the receiving side of DCTCP
       are not built (see Planned tests)
   * - O1, a close overtaking data that the congestion window holds back
     - ``close_cwnd_limited``, and on an opened connection
       ``close_after_connect``
   * - L3, a long frame of an aborted connection reaching the reused ID
     - ``abort_long_frame``

Connection state cases
----------------------

The states model (``model/conn_states.m``) fails in two ways when a rule of
the passive open is left out, and it settled the other choices listed under
Connection states in the interface specification. Each becomes a top-level
test. All but ``passive_open_fast_ack`` are written, with the peer of
Connection setup and teardown below, and ``close_before_established`` is
part of ``close_after_connect``. The peer there answers a SYN-ACK as soon as
it arrives, so every passive open is also a fast ACK, but no test yet
checks that no RST leaves in that window.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``passive_open_fast_ack``
     - a peer that answers the SYN-ACK within a few cycles: its ACK is
       taken, no RST leaves, and a ``STATE`` entry (value 0 = 3) reaches the
       accepting queue pair. This is the model's trace with the SYN-ACK sent
       before the lookup insert is done, where the ACK hits the listener
   * - ``passive_open_syn_repeat``
     - the peer's SYN twice, back to back, so the second arrives while the
       insert is in flight: counter 17 rises by one, and a SYN-ACK with the
       same ISS answers each SYN. This is the model's trace without the
       check against inserts in flight, which allocates a second context
   * - ``syn_rcvd_repeat``
     - the SYN-ACK lost and the SYN repeated: the same SYN-ACK again, then
       the open completes
   * - ``syn_rcvd_paws``
     - in a passive ``SYN_RCVD``, an ACK of the SYN-ACK with a TSval older
       than the SYN's: an ACK answers it, the handshake stays open, and the
       next good ACK completes it
   * - ``passive_fin_on_ack``
     - the peer's FIN on the ACK that completes a passive open: the
       ``STATE`` entry with value 0 = 3, then within 2 µs (and 4,000 cycles
       for the report) the one with value 0 = 1, and ``CLOSE_WAIT`` until
       the host's data and ``CLOSE``
   * - ``simultaneous_open``
     - ``CONNECT`` while the peer's SYN for the same tuple crosses ours: a
       SYN-ACK with our ISS, then ``ESTABLISHED`` on the peer's SYN-ACK with
       no further segment
   * - ``simultaneous_close``
     - ``CLOSE`` on both sides at once: ``CLOSING``, then ``TIME_WAIT``, a
       repeated FIN in ``TIME_WAIT`` answered by an ACK, a RST in
       ``TIME_WAIT`` ignored, and the closing ``STATE`` entry after
       ``TIME_WAIT``
   * - ``closing_rst``
     - the ACK of our FIN lost in ``LAST_ACK`` and in ``CLOSING``, and the
       peer answering our repeated FIN with a RST: the connection closes
       with ``RESET``
   * - ``close_before_established``
     - ``CLOSE`` in ``SYN_SENT`` and in ``SYN_RCVD``: the FIN leaves after
       the open and after the data

Connection setup and teardown
-----------------------------

The peer runs the handshake itself for connections opened by ``CONNECT`` or
by its own SYN on a listener (``dv/tb/bmj_tb_peer_open.svh``). Every SYN and
SYN-ACK the block sends is checked: flags, window 0, the ACK of the peer's
ISS, the command's ISS, the same ISS and options on every copy, ECN setup
flags and no ECN codepoint (RFC 3168 section 6.1.1), the MSS option of the
command or the send MSS of the listener, a window scale option with the command's shift (in
a SYN-ACK only when the SYN had one), SACK-permitted and timestamps exactly
when both sides asked, a SYN-ACK's ``TSecr`` equal to the SYN's ``TSval``,
and the option layout of the SYN of ``CONNECT``. Once the peer's side is
established, the connection is checked as an offloaded one with the
negotiated options and send MSS, and an ECN connection's new data must
carry ECT(0) and every other frame Not-ECT. ``STATE`` entries must follow the handshake, value 1 of the
established one must give the negotiated options, and a passive
connection's entry is matched to the oldest handshake the peer completed on
that queue pair. The stand-in has no listen table, no open and no
``CLOSING``, ``TIME_WAIT`` or RST handling in the closing states, and it
never completes an ``OFFLOAD`` whose two entries straddle the end of the
submission ring, so none of these tests has a stand-in run.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``open_active_ipv4``, ``open_active_ipv6``
     - ``CONNECT`` with timestamps, SACK and window scaling asked. Over IPv4
       the peer offers all of them and ECN, with data both ways and the host
       closing first, so the block passes ``TIME_WAIT``, which must end
       ``TIME_WAIT`` microseconds after the peer's FIN (less 1 µs, and within
       1 µs plus 4,000 cycles for the report). Over IPv6 the peer offers
       SACK alone with an MSS of 1,200, and closes first
   * - ``open_passive_ipv4``, ``open_passive_ipv6``
     - a SYN on an exact IPv4 listener with every option and ECN, the peer
       closing first, and on a wildcard IPv6 listener without timestamps
       whose peer offers no SACK, the host closing first
   * - ``syn_retry``
     - with ``SYN_RTO`` at 10 µs, ``RTO_MAX`` at 30 µs and three SYN
       retries in ``RETRY``: two SYNs lost and the third answered, no SYN
       answered (four copies 10, 20 and 30 µs apart, then ``TIMEOUT`` 30 µs
       after the last), two SYN-ACKs lost and the third answered, and no
       SYN-ACK answered (four copies, then the context released with no
       report). Each gap must hold within 1 µs and 700 cycles of
       control-segment lead
   * - ``handshake_rst``
     - an acceptable RST for our SYN closes the attempt with ``RESET``, a
       RST at ``RCV.NXT`` in a passive ``SYN_RCVD`` releases the context with
       no report, after which an ACK for the tuple draws a RST, and a
       SYN-ACK with a wrong ACK draws a RST at that ACK and changes nothing,
       so the right SYN-ACK after it opens the connection
   * - ``syn_flood``
     - 200 SYNs from distinct tuples on a listener with a backlog of 8 while
       four offloaded connections send and receive: 8 SYN-ACKs, counter 15
       at 192, and no drop or retransmission on the offloaded connections
   * - ``close_after_connect``
     - design review case O1 on an opened connection: 64 KB queued with the
       ``CLOSE`` right after ``ESTABLISHED``. Then ``CLOSE`` in
       ``SYN_SENT`` with the first SYN lost: the FIN leaves only after the
       open
   * - ``sq_wrap_pair``
     - an ``OFFLOAD`` pair across the end of a four-entry submission ring,
       then data both ways on that connection
   * - ``passive_open_syn_repeat``, ``syn_rcvd_repeat``, ``closing_rst``,
       ``simultaneous_open``, ``simultaneous_close``
     - the cases of the same names under Connection state cases
   * - ``abort_states``, ``abort_states_small``
     - ``ABORT`` of one connection in each of ``SYN_RCVD``, ``ESTABLISHED``,
       ``FIN_WAIT_1``, ``FIN_WAIT_2``, ``CLOSE_WAIT``, ``CLOSING``,
       ``LAST_ACK`` and ``TIME_WAIT``, with ``CONN_STATS`` showing the state
       first. ``SYN_RCVD`` comes from a simultaneous open whose SYN-ACK the
       peer holds back, because the host has no handle for a passive
       connection before it is established. ``CLOSING`` comes from crossing
       FINs with ours never acknowledged. Each ``ABORT`` must complete with
       ``CMD`` and ``OK``, then a ``STATE`` entry with value 0 = 2 and
       ``OK``. In the first five states exactly one RST at ``SND.NXT`` with
       the connection's TTL and traffic class must leave, and no other
       frame, and in the last three nothing at all (RFC 9293 section
       3.10.5). ``RTO_MIN``, ``RTO_MAX``, ``SYN_RTO`` and ``DELACK`` are
       20 µs and keepalive is off, so every timer that could send a frame
       falls due within 20 µs of the ``ABORT`` (the end of ``TIME_WAIT``
       sends nothing). The wire is watched for 60 µs after the
       closing entry, and a case with a FIN or SYN-ACK outstanding aborts
       right after a retransmission, so that no copy can cross the
       ``ABORT``. ``TIME_WAIT`` is 3,000 µs
   * - ``tw_reuse_ts``, ``tw_reuse_seq``, ``tw_reuse_ipv6``
     - a passive connection in ``TIME_WAIT`` and a new SYN on its tuple, new
       by a ``TSval`` above ``TS.Recent`` with a sequence number below
       ``RCV.NXT``, or without timestamps by a sequence number above it: the
       old connection's closing entry with ``OK``, counter 23 at 1, one
       SYN-ACK, a new handle on the listener's queue pair, data both ways and
       a close
   * - ``tw_reuse_old``
     - SYNs with ``TSval`` equal to ``TS.Recent`` at ``RCV.NXT``, and with
       both below: no answer, and ``TIME_WAIT`` ends at its time
   * - ``tw_reuse_no_listener``
     - a new SYN after ``UNLISTEN``: one ACK from ``TIME_WAIT``, which then
       ends at its time
   * - ``tw_reuse_fast_ts``, ``tw_reuse_fast_seq``
     - the states model's reopening of ``TIME_WAIT`` after 1 MB sent at
       full rate, with the new SYN new by ``TSval`` or by sequence number.
       The SYN-ACK's ISS must be serially above the old ``SND.NXT``. Old
       segments right behind the SYN reach the block while the new insert is
       in flight. Their ACK numbers are the old ``SND.NXT`` and values around
       where 4 × T + H alone would put the new ISS, so a block without the
       rule answers one of them with a RST at the new peer's ``RCV.NXT``.
       The RSTs must answer those ACK numbers statelessly and are held back
       until the peer has the SYN-ACK. The peer then takes them by RFC 5961,
       and one that lands at its ``RCV.NXT`` fails the test. An old segment
       after the SYN-ACK must draw the SYN-ACK (an ACK with timestamps,
       where PAWS fails first). Then the held ACK, data both ways, a close,
       counter 23 at 1 and counter 7 at the RSTs seen
   * - ``syn_rcvd_answers``, ``syn_rcvd_answers_in_flight``
     - a passive ``SYN_RCVD`` with the peer's ACK held back. The same SYN
       again, a SYN at another sequence number with a newer ``TSval``, a
       segment far above the window and data below ``RCV.NXT`` must each
       draw exactly one SYN-ACK with the first ISS, the first SYN's ``TSecr``
       and no ACK, and counter 17 must stay at 1 with counters 7, 15 and 24
       at 0. The held ACK then completes the open with one ``STATE`` entry,
       ``CONN_STATS`` shows ``ESTABLISHED``, and data flows both ways. In the
       second form the first SYN is sent twice back to back, so the second
       arrives while the insert is in flight and two SYN-ACKs answer them
   * - ``syn_rcvd_challenge_limit``
     - the challenge limit in a passive ``SYN_RCVD`` with the peer's ACK
       held back, beside an idle offloaded connection. The time input starts
       at 0 with the reset, and the first challenges come 200 µs into a
       window. There, 40 SYNs at other sequence numbers must each draw one
       SYN-ACK and 24 in-window RSTs on the offloaded connection one
       challenge ACK each. After that a further RST and further SYNs at
       other sequence numbers, one every 40 µs up to 16 µs before the window
       ends, must draw nothing, while the first SYN repeated, a segment far
       above the window and data above the offloaded connection's window are
       still answered. From 4 µs after the edge, 64 SYNs at other sequence
       numbers must each draw one SYN-ACK and one more SYN and a RST nothing.
       Every segment lands at least 4 µs from a window edge, and its expected
       answer comes from the test's own model of the limit. Then the held
       ACK completes the open, both connections carry data and close, and
       counters 7, 15 and 24 stay at 0
   * - ``clock_time_input``
     - the time input starts at 75 s. A passive open with timestamps carries
       data and ends in a short ``TIME_WAIT``, then the time input steps
       forward by 3 s and the peer opens the same tuple again. Every
       ``TSval`` the block sends must be that of the time input at the
       frame's first beat or at most 5 µs before it, so the first SYN-ACK
       carries 73,243. The second ISS must exceed the first by four times
       the microseconds between the SYNs, where each T lies between the SYN
       being sent and its SYN-ACK's first beat. Counter 23 stays at 0
   * - ``conn_recycle``
     - small build. 3,000 connections opened and closed in sequence, 16 at a
       time, half by ``CONNECT`` and half on listeners, closing from either
       side, so context IDs and incarnations recycle. Counters 17 and 18 must
       both reach 3,000, ACKs to 32 old tuples must draw RSTs, and then
       ``N_CONN`` offloads must succeed and one more complete with
       ``NO_CONTEXT``. ``offload_recycle`` does the same with ``OFFLOAD``
       alone

Every one of these tests also checks counters 15 and 17 to 20 against its
own count. The interface specification does not say what TTL and traffic
class a passive connection uses, whether SYNs and SYN-ACKs count in
counters 9 and 10, or how the host learns a passive connection's tuple.
The peer takes the TTL and traffic class from the SYN-ACK, counts neither,
and matches passive connections to their reports in order.

Listen unit tests
-----------------

The listen table and the listen commands are checked in the unit tests of
``bmj_lookup`` and ``bmj_conn``, each against its own model.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``lookup_random``, ``lookup_collide``, ``lookup_reset``,
       ``lookup_large``
     - ``LISTEN`` and ``UNLISTEN`` commands among the inserts and deletes,
       on exact and wildcard keys of IPv4 and IPv6, filling the table past
       full. Every answer (``OK``, ``LISTEN_FULL``, ``ADDR_IN_USE``,
       ``NOT_LISTENING``) and the entry taken or freed is checked against a
       model of the table, and every lookup's listener against the rule that
       an exact listener wins over a wildcard one. ``lookup_random`` and
       ``lookup_large`` require every answer at least once, and
       ``lookup_random`` wildcard and exact hits
   * - ``conn_alloc_release``
     - listen commands mixed with allocations, releases and plain events,
       then 300 back to back with the completion output stalled 95% of the
       time: none reaches the pipeline, one at a time reaches the lookup with
       the host's key, each completes once on its own queue pair with its
       cookie and opcode and the status that the lookup stand-in's answer
       maps to, a backlog of 0 completes with ``BAD_PARAM`` without a lookup
       command, and the completion FIFO never overflows
   * - ``host_large``, ``host_small``
     - the dispatcher's decode of ``LISTEN`` and ``UNLISTEN`` entries into
       the key, options and backlog
   * - ``conn_syn``
     - directed, against a lookup stand-in that fails any insert of a tuple
       it still holds: a SYN from a ``TIME_WAIT`` connection queued behind
       four releases whose barriers take 30 cycles each sends the reopen
       event at once, and its passive open waits until every earlier
       release and the old tuple's delete are done. A repeat meanwhile
       allocates nothing and marks the SYN-ACK request. A SYN new only by
       sequence number is dropped by a listener with timestamps, a full
       backlog counts in 15, connections of an earlier listener at the same
       index leave the new one's backlog alone, and the ninth of nine SYNs
       on every other cycle counts in 24
   * - ``conn_iss``
     - directed and random: the ISS of each passive open against the
       testbench's own CRC-32C of the tuple and the reuse rule, for fresh
       tuples (4 × T + H whatever the old ``SND.NXT`` field says, T past
       2\ :sup:`30` included), closed tuples with 4 × T + H at 0, 1, 65,535,
       65,536, 65,537, 2\ :sup:`31` - 1, 2\ :sup:`31`, 2\ :sup:`31` + 1 and
       2\ :sup:`32` - 1 above the old ``SND.NXT``, reopened ``TIME_WAIT``
       connections, and 240 random SYNs near those edges. Both outcomes of
       the rule must occur at least 40 times
   * - ``rx_tcp_time_wait_syn``
     - directed, in the receive compute: SYNs in ``TIME_WAIT`` with and
       without timestamps, on both sides of ``RCV.NXT`` and ``TS.Recent``
       across the wrap, each with a listener (handed on with both verdicts,
       nothing sent, and the connection marked when the SYN is new) and
       without one (an ACK only when the sequence number is above
       ``RCV.NXT``), old segments behind a new SYN (no answer, not even to a
       repeated FIN), then the reopen event (release
       with a ``STATE`` entry of ``OK``, no RST) and a SYN on the closed
       connection (handed to the listener, no RST). Every SYN handed on
       carries the old connection's ``SND.NXT``
   * - ``rx_tcp_syn_rcvd``
     - directed, in the receive compute after a simultaneous open: in
       ``SYN_RCVD`` a repeated SYN, a SYN at another sequence number and a
       segment outside the window with an acceptable ACK are each answered
       with a SYN-ACK request and never a bare ACK or RST, a RST off
       ``RCV.NXT`` (outside the closed window) is dropped, none of them
       changes the state or ``RCV.NXT``, and the ACK at ``RCV.NXT`` then
       ends the handshake
   * - ``rx_tcp_wnd_update``
     - directed, in the receive compute with a receive scale of 7: small
       buffers posted into a closed window send a window update only when
       the window field changes (0 to 1 unit, then 1 to 2 units), and a
       buffer that leaves the field at 1 unit sends nothing

Congestion control unit tests
-----------------------------

The testbench in ``dv/unit/cc`` plays the congestion bank, and for CUBIC and
DCTCP also the path that returns side-engine results. Its models use real
arithmetic, and the allowed differences are those of the interface
specification.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``cc_random``
     - NewReno and the RTO estimator over random events against RFC 5681,
       RFC 3465, RFC 6582 and RFC 6298
   * - ``cc_cubic``
     - slow start, a loss, the concave and convex regions past K, a loss
       above W_max, one below it that takes fast convergence, and a short-RTT
       connection held in the Reno-friendly region, and a long-RTT connection
       that grows along the cubic curve; every K, W_max, W_cubic(t) and target
       checked against the formula, every congestion avoidance ACK checked
       against the growth rule applied to the bank value before it, and cwnd
       and ssthresh at every event against the model
   * - ``cc_engines``
     - 20,000 random requests to the side engines, one per cycle, each result
       against the real formula on its own operands, and 20,000 random DCTCP
       cuts of ``bmj_cc_dctcp_cut`` against cwnd × (1 - alpha / 2)
   * - ``cc_dctcp``
     - CE on one byte in four, then one in two, with alpha checked at every
       window end, every cut checked, and alpha settling within 0.03 of the
       marked fraction

The loop through the pipeline is tested with the protocol computes in
``dv/unit/rx_tcp``, where the testbench feeds ``bmj_cc_side`` from the
congestion write at W as ``bmj_top`` does and hands each result back as an
``EV_CC`` event.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - ``rx_tcp_dctcp``
     - ECE of ACKs of new data counted, the cut made at the first marked
       ACK and not again in its window, CWR on the next new data only, a
       window closed only once ``SND.UNA`` passes its end, alpha and the cut
       within the specified differences, a result of a stale incarnation
       writing nothing, and a result writing only the congestion bank
   * - ``rx_tcp_cubic``
     - K asked at fast retransmit and returned within the specified
       difference, then a timeout before the result is back, after which
       the older K is dropped by its generation and the newer one applied

Planned tests
-------------

Case B4 runs at 64 connections in ``pace_64`` and at 1,024 in
``pace_1024``, and R1 and R5 are ``pace_starve`` and ``pace_idle``. P4 waits
for SYN handling with ECN setup.

.. list-table::
   :header-rows: 1

   * - case
     - test
   * - B4
     - 1,024 paced connections summing to half the line rate, with raw
       frames: each segment within 16 ns of its departure, each rate within
       0.1%
   * - R1
     - paced connections summing to the line rate plus unpaced bulk data and
       ACKs: control segments and unpaced data keep flowing
   * - R5
     - a paced connection idle for 10 ms, then 1 MB queued: no burst above its
       rate
   * - P4
     - passive open with ECN setup: the SYN-ACK keeps its unscaled window and
       ECN flags, then CE marks toggling with the echoed ECE checked against
       RFC 8257 section 3.2
