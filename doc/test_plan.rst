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
     - one fixed ACK latency of at most 48 cycles over every payload length
       and option mix, with host and timer events running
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
     - abort and re-offload with new sequence numbers, and a long frame of the
       old connection in flight while the ID is reused
   * - ``completion_ring_full``
     - one queue pair not reaped and another in error while others run at
       full rate
   * - ``min_segments``
     - one connection's minimum segments on consecutive beats
   * - ``zero_window``
     - zero window with queued data, persist probes, reopening
   * - ``throughput``
     - 1,024 connections at 100 Gb/s each way with 1 µs host reads, and
       64-byte ACKs at 148.8 Mpps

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

Planned tests
-------------

These cases wait for the pacing calendar.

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
   * - O1
     - send 64 KB and close while cwnd holds data back: the FIN follows the
       last byte and no RTO is needed
