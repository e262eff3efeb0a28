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
     - drops, duplicates, reordering, corruption and delay in both directions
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
   * - ``min_segments``
     - one connection's minimum segments on consecutive beats
   * - ``zero_window``
     - zero window with queued data, persist probes, reopening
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
     - bursts of 16 in-order minimum segments, back to back and at wire
       timing, with the transmitter idle: one pure ACK per segment, each with
       its own segment's ACK number and each exactly 40 cycles after the
       segment's last beat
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
       with timestamps on, and ``i_time_ns`` crosses the point where a
       ``TSval`` taken from it wraps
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
   * - ``reset_first_access``
     - a register write and a frame presented in the first cycle after the
       bring-up reset and after a one-cycle reset in mid-traffic that cuts a
       register write short. The write must take effect, the frame is counted
       as dropped before ``INIT_DONE``, no response to the dropped write may
       appear, and every global register and counter must read its reset
       value before the block starts afresh

Every top-level test runs the peer's checks on each frame the block sends.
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

The ``tb_ref_*`` entries run the same tests on the behavioural stand-in in
``dv/tb/bmj_ref_model.svh``, which checks the testbench itself. The stand-in
has no SACK and drops out-of-order data, so ``reorder_burst_sack`` has no
stand-in run. It acknowledges every segment at once, so its run of
``timer_ack_stream`` only checks the upper bound on the delayed ACK.
``tb_ref_abort_long_frame`` builds it with the small build's parameters
(``dv/top/tb_ref_small.f``).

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
     - ``ack_back_to_back`` and ``ack_latency``
   * - P2, duplicate ACKs patched into false duplicates
     - ``reorder_burst_sack`` and ``reorder_burst_nosack``, and the peer's
       duplicate-ACK check in every test
   * - P3, required replies suppressed as repeats
     - ``required_replies``
   * - P4, SYN-ACK and the CE-change ACK patched
     - not tested, because SYN handling, ECN and the receiving side of DCTCP
       are not built (see Planned tests)
   * - O1, a close overtaking data that the congestion window holds back
     - ``close_cwnd_limited``
   * - L3, a long frame of an aborted connection reaching the reused ID
     - ``abort_long_frame``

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
       against the real formula on its own operands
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
     - ECE of ACKs of new data counted, the cut asked at the first marked
       ACK and not again in its window, a window closed only once
       ``SND.UNA`` passes its end, alpha and the cut within the specified
       differences, a result of a stale incarnation writing nothing, and a
       result writing only the congestion bank
   * - ``rx_tcp_cubic``
     - K asked at fast retransmit and returned within the specified
       difference, then a timeout before the result is back, after which
       the older K is dropped by its generation and the newer one applied

Planned tests
-------------

Cases B4, R1 and R5 are top-level pacing tests not yet written, and P4
waits for SYN handling, ECN and the receiving side of DCTCP.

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
