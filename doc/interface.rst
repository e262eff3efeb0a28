Bemidji-TOE interface specification
====================================

Bemidji-TOE terminates TCP for a storage adapter. The host keeps its sockets
and talks to the block through queue pairs in host memory: it writes
submission entries, rings a doorbell, and reaps completion entries. The block
moves payload between the wire and host buffers by DMA with no copy, and runs
the TCP state machine, acknowledgements, retransmission, congestion control and
timers itself. This document specifies everything seen at the ports and
registers, so that the block can be verified from it alone.

Two builds are shipped. Both are the same RTL with different top-level
parameters.

.. list-table::
   :header-rows: 1

   * - parameter
     - large (default)
     - small
   * - ``DATA_W``, network and host data width (bits)
     - 256
     - 64
   * - ``N_CONN``, connections
     - 8,192
     - 1,024
   * - ``N_QP``, queue pairs
     - 64
     - 16
   * - ``N_RTAG``, outstanding DMA read bursts
     - 64
     - 16
   * - ``N_WBURST``, outstanding DMA write bursts
     - 128
     - 32
   * - ``N_LISTEN``, listen table entries
     - 64
     - 16
   * - ``N_RING``, posted receive buffers and sends per connection
     - 8
     - 4

Ports
-----

Everything runs on one clock, ``i_clk``, with one synchronous active-low reset,
``i_rst_n``. There is no clock crossing inside the block.

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - direction
     - notes
   * - network receive
     - ``i_rx_tdata``, ``i_rx_tkeep``, ``i_rx_tlast``, ``i_rx_tuser``,
       ``i_rx_tvalid``, ``o_rx_tready``
     - from the MAC
     - AXI4-Stream, FCS already stripped
   * - network transmit
     - ``o_tx_tdata``, ``o_tx_tkeep``, ``o_tx_tlast``, ``o_tx_tuser``,
       ``o_tx_tvalid``, ``i_tx_tready``
     - to the MAC
     - AXI4-Stream, the MAC appends the FCS
   * - host memory
     - ``o_m_aw*``, ``o_m_w*``, ``i_m_b*``, ``o_m_ar*``, ``i_m_r*``
     - manager
     - AXI4, ``DATA_W`` data, 64-bit address, 6-bit ID
   * - registers
     - ``i_s_aw*``, ``i_s_w*``, ``o_s_b*``, ``i_s_ar*``, ``o_s_r*``
     - subordinate
     - AXI4-Lite, 32-bit data, 16-bit address
   * - interrupts
     - ``o_irq_vector`` (11 bits), ``o_irq_valid``, ``i_irq_ready``
     - to the interrupt controller
     - one transfer per interrupt message
   * - time
     - ``i_time_ns`` (64 bits)
     - input
     - nanoseconds, synchronous to ``i_clk``, monotonic, may jump forward

Network streams
~~~~~~~~~~~~~~~

Byte 0 of a frame is carried in ``tdata[7:0]`` of its first beat, and byte ``k``
of a beat in ``tdata[8k+7:8k]``. Every beat but the last has all ``tkeep`` bits
set. The last beat has ``tlast`` and a contiguous run of ``tkeep`` bits from bit
0. On receive, ``tuser`` on the last beat marks a frame with a MAC error, which
is dropped and counted. On transmit, ``tuser`` is always 0.

The block keeps ``o_rx_tready`` high from the first cycle after reset and
never back-pressures the MAC, so the MAC may present frames at wire timing
(a 64-byte frame occupies 3.2 cycles at 100 Gb/s and 480 MHz) or bunched
closer. The transmit side honours ``i_tx_tready`` on every beat and sends one
beat per cycle while the MAC accepts them. A frame, once started, is sent
without gaps of its own making.

Host memory
~~~~~~~~~~~

The block issues INCR bursts (``awburst``/``arburst`` = 1) of at most 256
bytes (8 beats in the large build, 32 in the small build) with full-width beats (``awsize``/``arsize`` = log2(``DATA_W``/8)). A burst
starts at a beat-aligned address and never crosses a 4 KB boundary. Partial
first and last beats of a write use ``wstrb``, and reads fetch whole beats and
drop the bytes they do not need. At most ``N_RTAG`` read bursts are
outstanding, each with its own ARID. Read data of different IDs may return
out of order and interleaved. Write responses may return in any order across
IDs. The block does not use ``awlock``, ``awcache``, ``awprot``, ``awqos`` or
their read equivalents, which an integrator ties to 0 (normal, non-secure,
unprivileged data access).

Receiving at line rate needs a write channel that takes a beat on nearly
every cycle. At 100GbE a 1,514-byte frame arrives every 59 cycles, and its
1,448-byte payload alone needs about 46 beats with its partial first and last
beats, before buffer splits and completion entries. A host that accepts write
beats on only 80% of cycles (47 in 59) therefore falls behind. Received
frames then wait in the 32 receive frame slots, and a frame that finds none
free is dropped (counter 1) and must be retransmitted by the peer.

An ``SLVERR`` or ``DECERR`` response is handled by the transfer it belongs to:

.. list-table::
   :header-rows: 1

   * - transfer
     - outcome
   * - submission fetch or completion write
     - the queue pair enters its error state (``QP_STATUS.ERROR``) and its
       interrupt is raised
   * - transmit payload
     - the segment is not sent and is read again when it is retransmitted;
       the send completes with ``DMA_ERROR`` once every byte is acknowledged,
       and a connection whose reads keep failing ends on its retries
       (``TIMEOUT``)
   * - receive payload
     - a receive completion with ``DMA_ERROR`` is written
   * - raw frame
     - the raw command completes with ``DMA_ERROR``

Time input
~~~~~~~~~~

The block keeps a count of the microseconds of ``i_time_ns``, floor(``i_time_ns``
/ 1,000), which gives T of the passive ISS, the ``TSval`` clock, the challenge
ACK windows and every timer deadline. While the time input moves by less than
1 µs a cycle, the count is that of the time input at most 4 cycles earlier. The
count is worked out afresh by a divider after reset and whenever the time
input is 2 µs or more past the start of the microsecond counted, which only a
forward step of more than 1 µs in one cycle can cause. Until the divider is
done (within 140 cycles of the last step) the count keeps its older value. It never runs ahead of the
time input. For example, a block whose time input reads 75 s at reset sends
``TSval`` 73,243 from its first frame, and a passive open then takes T =
75,000,000 plus the microseconds since.

Timers keep their deadlines across a forward step. A timer due within the
step fires once the timer wheel's walk has caught up with the count, and never
before it is due. The walk moves to the count at once when no timer is linked
in the wheel, passes a revolution of 2,048 µs that holds no timer in a few
cycles, and walks every microsecond of a revolution that holds one. So a
timer can fire late by the time the walk needs to catch up. A step of 1 s with
90 timers armed took the walk 197,329 cycles (411 µs, ``make test``
FILTER=timer_unit). Timers armed after the step are filed against the new
count and fire on time once the walk has caught up. A step of 2\ :sup:`30` µs
(about 18 minutes) or more is followed by the count, but the timers follow it
only when no timer, armed or cancelled, has a deadline after the time of the
step.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. A write with any
``wstrb`` bit clear is ignored for the bytes whose bit is clear. Reads of
unused offsets return 0 and writes to them are ignored. Bits outside a
register's fields read 0 and ignore writes. Every access answers
``OKAY``. The subordinate accepts one write and one read at a time. If a write
and a read arrive in the same cycle, the write is performed first.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x424D4A31
     - block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - [31:16] connections / 64, [15:8] queue pairs, [7:0] data width in bytes
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``: frames are accepted and submission entries are fetched
       only while set
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - [0] ``INIT_DONE``: the initialization sweep has finished
   * - 0x0010
     - ``MAC_LO``
     - RW
     - 0
     - local MAC address bytes 2 to 5 (byte 5 in [7:0])
   * - 0x0014
     - ``MAC_HI``
     - RW
     - 0
     - [15:0] local MAC address bytes 0 and 1 (byte 0 in [15:8])
   * - 0x0018
     - ``IPV4``
     - RW
     - 0
     - local IPv4 address (a.b.c.d reads as 0xaabbccdd)
   * - 0x0020 to 0x002C
     - ``IPV6_0`` to ``IPV6_3``
     - RW
     - 0
     - local IPv6 address, ``IPV6_0`` holds its first four bytes, the first in [31:24] as in ``IPV4``
   * - 0x0030
     - ``RTO_MIN``
     - RW
     - 200,000
     - [23:0] minimum retransmission timeout in microseconds
   * - 0x0034
     - ``RTO_MAX``
     - RW
     - 16,000,000
     - [23:0] maximum retransmission timeout in microseconds
   * - 0x0038
     - ``DELACK``
     - RW
     - 1,000
     - [23:0] delayed-ACK timeout in microseconds
   * - 0x003C
     - ``PACE_LEAD``
     - RW
     - 1,800
     - [15:0] pacing fetch lead in nanoseconds
   * - 0x0040
     - ``TIME_WAIT``
     - RW
     - 60,000,000
     - TIME_WAIT duration in microseconds
   * - 0x0044
     - ``KEEPALIVE``
     - RW
     - 0
     - keepalive idle time in microseconds, 0 turns keepalive off
   * - 0x0048
     - ``RETRY``
     - RW
     - 0x396F
     - [3:0] retransmission retries (15), [7:4] SYN retries (6), [11:8]
       keepalive probes (9), [15:12] duplicate-ACK threshold (3)
   * - 0x004C
     - ``RAW_QP``
     - RW
     - 0
     - queue pair whose completion ring receives every ``RAW_RECV`` and
       ``RAW_SEND`` completion, whichever ring the command came from
   * - 0x0050
     - ``SYN_RTO``
     - RW
     - 1,000,000
     - [23:0] first retransmission timeout of a SYN or SYN-ACK in
       microseconds
   * - 0x0054
     - ``ISN_KEY``
     - WO
     - 0
     - secret mixed into the initial sequence numbers of passive opens,
       read as 0
   * - 0x0058
     - ``KEEPALIVE_INTVL``
     - RW
     - 75,000,000
     - keepalive probe interval in microseconds
   * - 0x0060
     - ``FREE_CONN``
     - RO
     - 0
     - [15:0] context IDs on the free list
   * - 0x0064
     - ``LOOKUP_USED``
     - RO
     - 0
     - [15:0] connection entries in the hash table, [23:16] entries in the
       overflow CAM
   * - 0x0068
     - ``TIMER_USED``
     - RO
     - 0
     - [15:0] timer records linked in the wheel or held in the release stage
   * - 0x006C
     - ``SCHED_USED``
     - RO
     - 0
     - [15:0] connections on the scheduler's lists (control, data and
       calendar), counted once for each list that holds them
   * - 0x0070
     - ``BUSY``
     - RO
     - 0
     - [7:0] receive frame slots in use, [15:8] DMA read tags in flight,
       [23:16] DMA write bursts awaiting their response
   * - 0x0080 + 8 i
     - ``STAT_LO[i]``
     - RO
     - 0
     - global counter i (0 to 47), bits [31:0], and the read also captures
       bits [63:32]
   * - 0x0084 + 8 i
     - ``STAT_HI[i]``
     - RO
     - 0
     - bits [63:32] captured by the last read of any ``STAT_LO``

The status registers (0x0060 to 0x0070) are sampled counts and may lag the
block by a few cycles. Once every connection is closed, every listener is
removed and no frame or command has arrived for 10 µs, ``FREE_CONN`` reads the
connection count of the build (8,192 or 1,024) and the other four read 0. A
driver can use them to check that a quiesced block holds no state.

Configuration registers (0x0010 to 0x0058) may be written at any time. A
connection takes its RTO limits, delayed-ACK time, SYN timeout, keepalive
times and retry counts from the registers when it uses them, so a change
applies to every connection from then on.

Global counters
~~~~~~~~~~~~~~~

Every counter is 64 bits wide, starts at 0 after reset, counts up by the
amount of its event and wraps at 2\ :sup:`64`. Software reads a counter as
``STAT_LO[i]`` and then ``STAT_HI[i]``. The ``STAT_LO`` read takes both halves
from the same cycle, so the pair is one value even when the low half wraps
between the two reads. A read of another ``STAT_LO`` in between replaces the
captured half. Counters that are reserved read 0.

.. list-table::
   :header-rows: 1

   * - i
     - counts
   * - 0
     - frames received (every frame whose last beat was accepted)
   * - 1
     - frames dropped because no receive frame slot was free
   * - 2
     - frames dropped for a MAC error or a length check (runt, oversize,
       headers longer than the frame)
   * - 3
     - frames dropped before ``INIT_DONE`` or while ``ENABLE`` is clear
   * - 4
     - TCP segments dropped for a checksum failure
   * - 5
     - frames delivered to the raw receive queue (``RAW_RECV`` completions)
   * - 6
     - exception frames dropped because no raw buffer was posted or the raw
       receive queue was full
   * - 7
     - stateless RST segments sent
   * - 8
     - frames transmitted
   * - 9
     - data segments transmitted (segments with payload, retransmissions
       included; a FIN without data counts in neither 9 nor 10)
   * - 10
     - pure ACK segments transmitted (every segment without data, SYN, FIN or
       RST)
   * - 11
     - retransmitted segments (data or a FIN below ``SND.NXT`` sent again)
   * - 12
     - raw frames transmitted
   * - 13
     - bytes received, every byte of every beat accepted on the network
       receive port (FCS not included)
   * - 14
     - bytes transmitted, every byte of every beat accepted by the MAC
   * - 15
     - SYN segments dropped because the listener's backlog was full
   * - 16
     - stateless RST segments dropped because four RSTs were already waiting
   * - 17
     - connections opened (context allocated by ``OFFLOAD``, ``CONNECT`` or
       a SYN on a listener)
   * - 18
     - connections closed (context released, for any reason)
   * - 19
     - connections reset by the peer (``STATE`` completion with ``RESET``)
   * - 20
     - connections closed because retries ran out (``STATE`` completion with
       ``TIMEOUT``)
   * - 21
     - retransmission timeouts (expiries of the retransmission timer with
       data outstanding and retries left; the expiry that closes the
       connection with ``TIMEOUT`` counts in 20 only)
   * - 22
     - spurious retransmission timeouts undone (see Loss recovery)
   * - 23
     - ``TIME_WAIT`` connections reopened by a new SYN (RFC 6191)
   * - 24
     - SYN segments dropped because no context ID or no pending allocation
       entry was free
   * - 25
     - times the wait bound for control, raw and unpaced requests began to
       hold paced grants back (see Pacing)
   * - 26 to 32
     - reserved
   * - 32 + r, r = 1 to 11
     - exception frames of reason code r (see Frames that the block does not
       terminate), counted when classified, so delivered and dropped frames
       both count
   * - 44 to 47
     - reserved

Counters 17 and 18 count contexts, so their difference is the number of
contexts in use. An ``OFFLOAD`` or ``CONNECT`` that fails with
``TUPLE_IN_USE`` or ``LOOKUP_FULL`` has taken a context and released it, and
counts in both. A failed ``CONNECT`` attempt (``RESET`` or ``TIMEOUT``)
counts in 18 and in 19 or 20, and a passive connection released in
``SYN_RCVD`` counts in 18 only. A host ``ABORT`` counts in 18
only. When every frame has been handled, counters 33 to 43 add up to counters
5 and 6 together.

Queue-pair registers
~~~~~~~~~~~~~~~~~~~~

Queue pair q has its registers at 0x1000 + 0x40 q.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x00
     - ``SQ_BASE_LO``
     - RW
     - 0
     - submission ring base [31:0], 64-byte aligned
   * - 0x04
     - ``SQ_BASE_HI``
     - RW
     - 0
     - submission ring base [63:32]
   * - 0x08
     - ``SQ_SIZE``
     - RW
     - 0
     - [4:0] log2 of the number of entries (1 to 16); 0 disables the queue pair
   * - 0x0C
     - ``SQ_TAIL``
     - RW
     - 0
     - doorbell: index of the next entry the host will write
   * - 0x10
     - ``SQ_HEAD``
     - RO
     - 0
     - index of the first entry the block has not finished with; entries
       before it are read and dispatched, and the host may reuse them
   * - 0x14
     - ``CQ_BASE_LO``
     - RW
     - 0
     - completion ring base [31:0], 32-byte aligned
   * - 0x18
     - ``CQ_BASE_HI``
     - RW
     - 0
     - completion ring base [63:32]
   * - 0x1C
     - ``CQ_SIZE``
     - RW
     - 0
     - [4:0] log2 of the number of entries (1 to 16)
   * - 0x20
     - ``CQ_HEAD``
     - RW
     - 0
     - doorbell: index of the next entry the host will read
   * - 0x24
     - ``CQ_TAIL``
     - RO
     - 0
     - index of the next entry the block will write
   * - 0x28
     - ``IRQ_VECTOR``
     - RW
     - 0
     - [10:0] interrupt vector of this queue pair
   * - 0x2C
     - ``COAL_COUNT``
     - RW
     - 0
     - [15:0] completions that raise an interrupt (0 and 1 both mean every
       completion)
   * - 0x30
     - ``COAL_TIME``
     - RW
     - 0
     - [23:0] microseconds after the first unsignalled completion that raise an
       interrupt (0 turns the timer off)
   * - 0x34
     - ``IRQ_ARM``
     - WO
     - 0
     - writing 1 to bit 0 arms one interrupt message
   * - 0x38
     - ``QP_STATUS``
     - RW1C
     - 0
     - [0] ``ERROR``: an AXI error on a ring access; writing 1 clears it
       and resumes the queue pair

Writing ``SQ_SIZE`` or ``CQ_SIZE`` resets that ring's head and tail to 0, and a
size above 16 is held as 16.
Indices count entries modulo the ring size. The submission ring is empty when
``SQ_HEAD`` equals ``SQ_TAIL``, so at most size - 1 entries are outstanding.
The completion ring is full when ``CQ_TAIL`` + 1 equals ``CQ_HEAD``, and the
block then holds further completions of that queue pair (see Completions).

Submission entries
------------------

A submission entry is 64 bytes. Integers are little-endian. MAC and IP
addresses are in network byte order, as on the wire (an IPv4 address takes
the first four bytes of its field). Every entry starts with the same header.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0
     - opcode
   * - 1
     - flags, 0 unless stated
   * - 2 to 3
     - reserved, 0
   * - 4 to 7
     - connection handle: [12:0] context ID, [23:16] incarnation, other bits 0
   * - 8 to 15
     - cookie, returned unchanged in the completion
   * - 16 to 63
     - command fields

.. list-table::
   :header-rows: 1

   * - opcode
     - command
     - command fields
     - completion
   * - 0x01
     - ``LISTEN``
     - 16: [0] IPv6, [2] timestamps, [3] SACK, [4] ECN, [5] delayed ACK;
       17: backlog (1 to 255); 18 to 19: local port; 20: receive window
       scale; 21: congestion algorithm; 22 to 23: MSS; 32 to 47: local IP
       address, all zero for any
     - ``CMD``
   * - 0x02
     - ``CONNECT``
     - two entries, see below
     - ``CMD`` with the new handle, then ``STATE`` when established or
       when the attempt ends
   * - 0x03
     - ``OFFLOAD``
     - two entries, see below
     - ``CMD`` with the new handle
   * - 0x04
     - ``SEND``
     - 16 to 23: buffer address; 24 to 27: length (1 to 2\ :sup:`31`)
     - ``SEND`` once every byte is acknowledged
   * - 0x05
     - ``POST_RECV``
     - 16 to 23: buffer address; 24 to 27: length (1 to 2\ :sup:`31`)
     - ``CMD`` when posted; the data is reported by ``RECV``
   * - 0x06
     - ``CLOSE``
     - none
     - ``CMD``, then ``STATE`` when closed
   * - 0x07
     - ``ABORT``
     - none
     - ``CMD``, then ``STATE`` when closed
   * - 0x08
     - ``RAW_SEND``
     - 16 to 23: frame address; 24 to 25: frame length (60 to 1,518)
     - ``RAW_SEND``
   * - 0x09
     - ``RAW_POST_RECV``
     - 16 to 23: buffer address; 24 to 25: buffer length (at least 1,522)
     - ``RAW_RECV`` when a frame has been written into it, or at once with
       ``RING_FULL`` and both values 0 if it is taken while 16 raw buffers
       are posted
   * - 0x0A
     - ``UNLISTEN``
     - 16: [0] IPv6; 18 to 19: local port; 32 to 47: local IP address, all
       zero for any
     - ``CMD``
   * - 0x0B
     - ``CONN_STATS``
     - 16 to 23: record address, 64-byte aligned
     - ``CMD`` once the record is written

``OFFLOAD`` installs a connection that the host has already established. It
takes two consecutive entries. The first has opcode 0x03 and the second
opcode 0x83. The block fetches and dispatches both together, and waits for the
second if the tail covers only the first. A first entry whose next entry is not
0x83 completes with ``BAD_OPCODE``, and the next entry is then taken on its own,
as is a 0x83 entry that follows no first entry.

.. list-table::
   :header-rows: 1

   * - entry, bytes
     - field
   * - 1, 16
     - [0] IPv6, [1] VLAN tag present, [2] timestamps, [3] SACK permitted,
       [4] ECN, [5] delayed ACK, [6] paced, [7] keepalive
   * - 1, 17
     - [3:0] send window scale (the peer's shift), [7:4] receive window scale
       (ours)
   * - 1, 18
     - congestion algorithm: 0 NewReno, 1 CUBIC, 2 DCTCP
   * - 1, 19
     - IPv4 TTL or IPv6 hop limit
   * - 1, 20 to 21
     - VLAN tag control information
   * - 1, 22 to 23
     - MSS, the peer's maximum segment size (RFC 6691: option bytes are taken
       out of it)
   * - 1, 24 to 29
     - peer MAC address
   * - 1, 30 to 31
     - local port
   * - 1, 32 to 33
     - peer port
   * - 1, 34
     - IPv4 type of service or IPv6 traffic class
   * - 1, 36 to 39
     - [19:0] IPv6 flow label
   * - 1, 40 to 43
     - ``SND.NXT``, the next sequence number to send
   * - 1, 44 to 47
     - ``RCV.NXT``, the next sequence number expected
   * - 1, 48 to 51
     - ``SND.WND`` in bytes, already scaled
   * - 1, 52 to 55
     - ``TS.Recent``
   * - 1, 56 to 58
     - pacing interval in picoseconds per byte (8.0 ns per byte is 1 Gb/s)
   * - 2, 16 to 31
     - local IP address
   * - 2, 32 to 47
     - peer IP address

``CONNECT`` opens a connection actively. Its two entries (opcodes 0x02 and
0x83) are fetched and paired as those of ``OFFLOAD``, and keep the ``OFFLOAD``
layout with the differences below. The block allocates a context in
``SYN_SENT`` and inserts the tuple into the lookup. Only then, once the insert
is done, does the SYN leave, so the SYN-ACK always finds the connection. The
command completes with ``CMD`` and the new handle once the insert is done, and
the SYN may leave before the ``CMD`` entry is written.

.. list-table::
   :header-rows: 1

   * - entry, bytes
     - field in ``CONNECT``
   * - 1, 16
     - as in ``OFFLOAD``, except that [2] timestamps, [3] SACK permitted and
       [4] ECN request the option in the SYN, and the connection uses it
       only if the SYN-ACK agrees
   * - 1, 17
     - [3:0] ignored, [7:4] receive window scale offered in the SYN (0 to
       14)
   * - 1, 22 to 23
     - MSS sent in the SYN (536 to 9,000)
   * - 1, 40 to 43
     - ISS, the initial send sequence number, chosen by the host (RFC 6528)
   * - 1, 44 to 55
     - ignored

The SYN always carries the MSS and window scale options and carries SACK
permitted and timestamps as requested, laid out as MSS, then a 4- or 12-byte
group of SACK permitted and timestamps padded with ``NOP`` at its front, then
``NOP`` and window scale. A requested ECN sets ECE and CWR in the SYN (RFC
3168 section 6.1.1). Its window field is 0, because no receive buffer can be
posted before the connection is established. The SYN-ACK decides the
options:

.. list-table::
   :header-rows: 1

   * - option
     - in use when
   * - MSS
     - always; the send MSS is the smaller of the SYN-ACK's MSS option (536
       without one, 1,220 for IPv6) and the command's MSS
   * - window scale
     - the SYN offered it and the SYN-ACK has one; otherwise both scales are
       0
   * - SACK
     - requested and the SYN-ACK has SACK permitted
   * - timestamps
     - requested and the SYN-ACK has timestamps
   * - ECN
     - requested and the SYN-ACK has ECE without CWR

A SYN-ACK whose ACK is ISS + 1 makes the connection ``ESTABLISHED``. The
block answers it with an ACK and writes a ``STATE`` entry with value 0 = 3
and the negotiated options in value 1 (see Completion entries). An ACK other
than ISS + 1 gets a RST with that ACK as its sequence number and changes
nothing. A RST whose ACK is ISS + 1 ends the attempt with a ``STATE`` entry
with value 0 = 2 and status ``RESET``, and other RSTs are ignored (RFC 9293
section 3.10.7.3). A SYN without ACK is a simultaneous open (see Connection
states).

The SYN is sent again when ``SYN_RTO`` microseconds pass without a SYN-ACK,
and the timeout doubles with each retry, limited to ``RTO_MAX``. After the
SYN retries of ``RETRY`` the next expiry ends the attempt with a ``STATE``
entry with value 0 = 2 and status ``TIMEOUT``. ``ABORT`` during the attempt
ends it without a RST, and ``CLOSE`` keeps the FIN mark for later (see
Connection states). Data may be sent with ``SEND`` from the ``CMD``
completion on. It waits until the connection is established. ``POST_RECV``
fails with ``WRONG_STATE`` until the connection is established, because the
receive sequence space is not known before. The ``STATE`` entry with value 0 =
3 is written by the connection's receive ring, so the ``CMD`` entry of a
command submitted before the host has seen it can come first.

.. list-table::
   :header-rows: 1

   * - command
     - condition
     - status
   * - ``CONNECT``
     - receive window scale above 14, or MSS below 536 or above 9,000
     - ``BAD_PARAM``
   * - ``CONNECT``, ``OFFLOAD``
     - no free context ID (a context released by a failed command may still
       be in use for the next command)
     - ``NO_CONTEXT``
   * - ``CONNECT``, ``OFFLOAD``
     - a connection with the same 4-tuple exists
     - ``TUPLE_IN_USE``
   * - ``CONNECT``, ``OFFLOAD``
     - the lookup has no room for the tuple (its four ways and the overflow
       CAM are taken)
     - ``LOOKUP_FULL``
   * - ``CONNECT``, ``OFFLOAD``
     - otherwise
     - ``OK``, with the new handle

A command that fails with ``TUPLE_IN_USE`` or ``LOOKUP_FULL`` has taken a
context and released it, and its ``CMD`` entry carries the handle of that
context, which names no live connection. A failed command sends nothing.

``LISTEN`` adds a listener to the listen table, which has ``N_LISTEN``
entries. A listener is named by its family, local address and local port, and
a local address of all zeros is the wildcard, which stands for any local
address of the family. A SYN without ACK that matches no connection goes to
the listener with its exact local address and port if there is one, and else
to the wildcard listener of its port. So an exact and a wildcard listener on
one port can coexist. The queue pair that the ``LISTEN`` was submitted on is
the listener's accepting queue pair, which gets the completions of its
passive connections. The backlog is the number of its connections that may be
in ``SYN_RCVD`` at once. A passive connection is reported on the accepting
queue pair by a ``STATE`` entry with value 0 = 3 and its new handle when it
becomes established, and nothing is reported of one that never does. A SYN
that would exceed the backlog is dropped and counted in counter 15, and one
that finds no free context ID, or eight passive and host allocations waiting
for their inserts, is dropped and counted in counter 24. A passive connection
takes the delayed-ACK flag and congestion algorithm of its ``LISTEN``, sends
with TTL (or hop limit) 64, traffic class 0 and flow label 0, and is neither
paced nor kept alive.
The SYN-ACK of a passive open has the initial sequence number ISS = 4 × T +
H, where T is the time input in microseconds when the SYN reaches the
listener stages and H a hash of the 4-tuple and ``ISN_KEY`` (RFC 6528), so
tests take the ISS from the SYN-ACK. A SYN that reuses its tuple, because it
reopens a ``TIME_WAIT`` connection or finds the tuple's connection closed
but not yet deleted, keeps 4 × T + H only when (4 × T + H - ``SND.NXT``)
modulo 2\ :sup:`32` is at least 65,536 and below 2\ :sup:`31`, where
``SND.NXT`` is the old connection's, and otherwise takes ``SND.NXT`` +
65,536 modulo 2\ :sup:`32`. It answers
the SYN's options with the listener's settings: MSS with the send MSS (the
smaller of the listener's MSS and the SYN's), window scale with the listener's receive scale when the SYN has one and either scale is not 0, SACK
permitted and timestamps when both the SYN and the listener have them, and
ECE alone when the listener has ECN and the SYN has ECE and CWR. Its window
field is 0, as in the SYN of ``CONNECT``, and the send MSS and the options
in use follow the table for ``CONNECT`` with the SYN in place of the
SYN-ACK. The SYN-ACK is sent again on ``SYN_RTO`` with the backoff and retry
count of the SYN, and a passive connection whose retries run out is released
without a report. The ACK that acknowledges ISS + 1 makes the connection
``ESTABLISHED``, and data on that ACK is taken as on any later segment. A
FIN on it is taken too, and its ``STATE`` entry with value 0 = 1 follows the
one with value 0 = 3.
``UNLISTEN`` removes the listener with exactly that
family, address and port (a wildcard is removed only by a wildcard), and the
connections it has accepted stay. Both commands complete with ``CMD`` on
their own queue pair, with handle 0 and both values 0.

.. list-table::
   :header-rows: 1

   * - command
     - condition
     - status
   * - ``LISTEN``
     - backlog 0
     - ``BAD_PARAM``
   * - ``LISTEN``
     - a listener with the same family, address and port exists
     - ``ADDR_IN_USE``
   * - ``LISTEN``
     - every entry is taken
     - ``LISTEN_FULL``
   * - ``LISTEN``
     - otherwise, the listener is added
     - ``OK``
   * - ``UNLISTEN``
     - no listener with that family, address and port
     - ``NOT_LISTENING``
   * - ``UNLISTEN``
     - otherwise, the listener is removed
     - ``OK``

Only the conditions in the first row that applies are checked, and a command
that fails changes nothing. Listen commands are carried out one at a time, in
the order they leave dispatch.

``CONN_STATS`` writes one 64-byte record of the connection's own counters and
state to host memory. The counters start at 0 when the context is allocated
and wrap. The record is a snapshot taken when the command passes the context
pipeline. It counts every segment received before that point and every
segment of the connection that left before the command was dispatched. A
segment that leaves while the command is on its way may fall on either side.
A handle with no live connection, or whose context ID is not below
``N_CONN``, completes with ``UNKNOWN_CONN`` and writes nothing. The low six
bits of the record address are ignored. The record is written as two 32-byte
writes, and the ``CMD`` entry is written after both are answered. If either
fails, the status is ``DMA_ERROR`` and the record may be partly written.
Entries of later commands on the same ring may come before the ``CMD``
entry.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 7
     - segments received (every segment of the connection with a good
       checksum that reached the receive compute, duplicates, out-of-window
       segments and pure ACKs included)
   * - 8 to 15
     - payload bytes of those segments
   * - 16 to 23
     - segments sent (data, retransmissions, FINs, probes, pure ACKs,
       window updates and the RST of ``ABORT``, each counted once when it
       leaves)
   * - 24 to 31
     - payload bytes of those segments
   * - 32 to 35
     - retransmitted segments (data or a FIN below ``SND.NXT`` sent again)
   * - 36 to 39
     - duplicate ACKs received: acceptable segments without data, FIN, SYN
       or RST that acknowledge exactly ``SND.UNA``, leave the send window
       unchanged and arrive while ``SND.NXT`` is above ``SND.UNA``
       (``SND.NXT`` moves when a segment is granted)
   * - 40 to 43
     - smoothed RTT in microseconds, rounded down (0 before the first
       sample)
   * - 44 to 47
     - congestion window in bytes
   * - 48
     - state: 4 ``ESTABLISHED``, 5 ``FIN_WAIT_1``, 6 ``FIN_WAIT_2``, 7
       ``CLOSE_WAIT``, 8 ``CLOSING``, 9 ``LAST_ACK``, 10 ``TIME_WAIT``
       (RFC 9293 order, with 0 ``CLOSED``, 2 ``SYN_SENT`` and 3 ``SYN_RCVD``)
   * - 49 to 63
     - reserved, 0

Completion entries
------------------

A completion entry is 32 bytes. The block writes each entry once, and its
last byte's bit 7 is the phase bit, which is 1 on the first pass through the
ring, 0 on the second, and so on. The host clears the ring before use, so an
entry whose phase bit differs from the host's expected phase has not been
written yet.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0
     - kind: 1 ``CMD``, 2 ``SEND``, 3 ``RECV``, 4 ``STATE``, 5 ``RAW_SEND``,
       6 ``RAW_RECV``
   * - 1
     - status
   * - 2
     - opcode of the command, for ``CMD``
   * - 4 to 7
     - connection handle
   * - 8 to 15
     - cookie of the command, 0 for ``RECV`` and ``STATE``
   * - 16 to 19
     - value 0
   * - 20 to 23
     - value 1
   * - 31
     - [7] phase

.. list-table::
   :header-rows: 1

   * - kind
     - value 0
     - value 1
   * - ``CMD``
     - 0
     - 0
   * - ``SEND``
     - bytes of the send
     - 0
   * - ``RECV``
     - in-order edge: the sequence number up to which every byte has been
       written to host buffers
     - buffers completed on this connection so far (cumulative)
   * - ``STATE``
     - 1 peer closed its side (FIN received), 2 connection closed and its
       handle released, 3 established
     - with value 0 = 3, the negotiated options: [2] timestamps, [3] SACK,
       [4] ECN, [11:8] send window scale, [15:12] receive window scale,
       [31:16] send MSS; otherwise 0
   * - ``RAW_SEND``
     - frame length
     - 0
   * - ``RAW_RECV``
     - frame length
     - exception reason code

.. list-table::
   :header-rows: 1

   * - status
     - name
     - meaning
   * - 0x00
     - ``OK``
     -
   * - 0x01
     - ``UNKNOWN_CONN``
     - the handle names no live connection (or an old incarnation)
   * - 0x02
     - ``WRONG_STATE``
     - the command is not allowed in the connection's state
   * - 0x03
     - ``RING_FULL``
     - the connection already has ``N_RING`` sends or posted buffers, or 16
       raw buffers are posted
   * - 0x04
     - ``NO_CONTEXT``
     - every context ID is in use
   * - 0x05
     - ``TUPLE_IN_USE``
     - another connection has the same 4-tuple
   * - 0x06
     - ``LISTEN_FULL``
     - the listen table is full
   * - 0x07
     - ``ABORTED``
     - the connection was closed, aborted or reset before this completed
   * - 0x08
     - ``BAD_OPCODE``
     - the opcode is not defined
   * - 0x09
     - ``DMA_ERROR``
     - a host memory access for this work failed
   * - 0x0A
     - ``RESET``
     - the peer reset the connection
   * - 0x0B
     - ``TIMEOUT``
     - retries were exhausted
   * - 0x0C
     - ``BAD_PARAM``
     - a length or field is out of range
   * - 0x0D
     - ``ADDR_IN_USE``
     - a listener with that family, local address and port already exists
   * - 0x0E
     - ``NOT_LISTENING``
     - no listener with that family, local address and port exists
   * - 0x0F
     - ``LOOKUP_FULL``
     - the connection lookup has no room for the tuple

A ``SEND`` that cannot be accepted (unknown connection, wrong state, ring
full, bad length) completes at once with kind ``SEND`` and its status. A
``POST_RECV`` for a connection that already has ``N_RING`` buffers posted
completes at once with ``RING_FULL``, and one for a handle with no live
connection with ``UNKNOWN_CONN``. A ``CLOSE`` marks the end of the queued
data and takes no ring entry, so it is accepted with ``N_RING`` sends queued.
Sends of one connection complete in the order they were submitted. A
``SEND`` or ``RAW_SEND`` completion returns its buffer to the host, and the
block reads it no more. Posted buffers
of a connection are laid end to end in sequence space in posting order, so
the host finds its completed buffers from value 1 and the data in them from
value 0 of ``RECV``. A ``POST_RECV`` buffer is inside the posted edge
before its ``CMD`` completion is written, so a segment whose first beat
arrives after the host has seen that completion finds the buffer. A buffer
is reported as done exactly once. ``RECV``
reports may be coalesced, so one entry can cover several segments and
buffers. When a connection is aborted or reset, its outstanding sends and
buffers complete with ``ABORTED`` before its ``STATE`` entry with value 0 = 2,
and so do the buffers still posted when it closes.
The ``STATE`` entry with value 0 = 1 follows the ``RECV`` entry that reports
every byte before the FIN.
The ``RECV`` entry with ``ABORTED`` counts in value 1 every buffer posted on
the connection, because all of them are done once it is written. The closing
``STATE`` entry gives the reason in its status: ``OK`` after ``CLOSE`` or
``ABORT``, ``RESET`` when the peer reset the connection and ``TIMEOUT`` when
retries ran out.

Completions are derived from state. When a completion ring is full, the
block keeps what it must report in per-connection state and writes it when
the host frees entries, so a full completion ring stalls neither the receive
path nor other queue pairs.

A queue pair is full while 29 of its completions are waiting in the block or
owed by work under way, or while it has one and the completions waiting or
owed in the whole block number 1,151 or more in the large build (239 in the
small one). The block then takes no
further entry whose completion would go to that queue pair until the host
frees completion entries. The entry stays in its submission ring with the
entries behind it, and ``SQ_HEAD`` stays on it. Work already under way still
completes, so a few more completions can wait than the limit. ``RAW_SEND`` and
``RAW_POST_RECV`` complete on the ring of ``RAW_QP``, so they wait on that
ring, whichever ring they are in, and every other entry waits on its own
ring. For example, with ``RAW_QP`` = 1 and a completion ring of 4 entries on
queue pair 1 that the host does not read, the raw posts of queue pair 0
beyond the 16 that take buffers complete with ``RING_FULL`` until about 29 of
those completions wait behind the 3 in the ring. The rest of queue pair 0's
ring then waits, and queue pair 2 goes on.

Interrupts
~~~~~~~~~~

Each queue pair counts the completions written since its last interrupt. An
interrupt message carrying ``IRQ_VECTOR`` is sent when the queue pair is armed
and either the count reaches ``COAL_COUNT`` or ``COAL_TIME`` microseconds have
passed since the first completion counted. Sending the message disarms the
queue pair and clears the count. A queue pair entering its error state sends
its interrupt as soon as it is armed. Messages wait for ``i_irq_ready``, and
messages of different queue pairs are sent in any order.

A queue pair in its error state fetches nothing and writes no completions, and
its completions wait in the block. An entry whose fetch failed is fetched again
once ``QP_STATUS.ERROR`` is cleared (``SQ_HEAD`` points at it). A completion whose
write failed is lost, as are completions of that queue pair whose writes were
still outstanding, and writing resumes at ``CQ_TAIL``.

TCP behaviour
-------------

The block behaves as a TCP endpoint per RFC 9293 with window scaling and
timestamps (RFC 7323), SACK (RFC 2018), congestion control per RFC 5681 and
RFC 6582, and the retransmission timer per RFC 6298. The following figures
and rules are specific to it.

.. list-table::
   :header-rows: 1

   * - item
     - rule
   * - ACK latency
     - With the transmit side idle and delayed ACK off, the first beat of the
       pure ACK for an in-order data segment leaves exactly 40 cycles after the
       cycle in which the segment's last beat was accepted, for every payload
       length and option mix, segments arriving back to back at wire spacing
       included (at least 84 bytes of wire time per frame, 3 or 4 cycles for
       a minimum frame). Segments of one connection that the MAC bunches
       closer than 3 cycles can wait in the receive FIFO. Take V as the
       segment's last-beat cycle, moved later where needed so that the
       segments of the connection are at least 3 cycles apart (V of the
       first is its last beat, V of each next one is the later of its last
       beat and the previous V plus 3). The ACK of a bunched segment then
       leaves at least 40 cycles after its last beat and at most 40 cycles
       after V, and ACKs keep the order of their segments.
   * - advertised window
     - The window field is the posted edge (end of the last accepted posted
       buffer) minus ``RCV.NXT``, shifted right by the receive window scale
       and rounded down, and 1 when that gives 0 but some posted space is
       free. Bytes past the posted edge are trimmed. So the right edge
       (``RCV.NXT`` plus the field shifted left by the scale) never moves left
       by a whole scale unit or more between any two frames sent, and never
       passes the posted edge by a scale unit or more. It can move left by
       less than a unit when ``RCV.NXT`` moves, as RFC 7323 section 2.4
       expects of a scaled window, and the peer may already have sent up to
       the older edge. We keep the field rounded down rather than round it up
       to hold the edge (RFC 9293 section 3.8.6 discourages shrinking),
       because an edge that may never move back can be pushed up by almost a
       unit at every step of ``RCV.NXT`` and so pass the posted edge by more
       than a unit, and data sent past the posted edge is trimmed and must be
       sent again. Instead the acceptance test of RFC 9293 section 3.10.7.4
       honours the older edge. That edge is less than one unit past the
       current one, so no record of it is kept. A segment without data is
       acceptable when it starts less than one scale unit past the right edge,
       with the window open or closed, and a segment with data when the window
       is open and it starts less than one unit minus one byte past the right
       edge and below the posted edge. This takes a zero-length segment
       exactly at the right edge too, as Linux does. A FIN needs no buffer, so
       one that ends the data exactly at the posted edge is taken, and the
       posted edge then counts the FIN's sequence number too (a zero window
       at ``RCV.NXT`` one past the last posted byte).
   * - window update
     - A ``POST_RECV`` that finds less than one segment size free above
       ``RCV.NXT`` sends a window update, but only when the buffer changes the
       window field. An update that repeats the field already advertised would
       reach the peer as a duplicate ACK (RFC 5681 section 2), so three small
       buffers in a row could start a spurious fast retransmit there.
   * - ACK fields of departing frames
     - Data segments, FINs and control-class frames (window updates, delayed
       ACKs, probes, challenge ACKs) carry the connection's newest ACK number,
       window, ``TSecr`` and ECE at the moment they start to leave, so the ACK
       number sent never decreases and the right edge obeys the rule above
       across every frame of the connection. They keep the SACK blocks of the
       time they were built. When the new ACK number reaches the left edge of
       one of those blocks, the frame carries ``NOP`` options in place of
       its whole SACK option, so no frame leaves with a SACK block at or below
       its own ACK number.
   * - pure ACKs for received segments
     - An ACK due when a received segment is processed is sent pure with that
       segment's own ACK number, window and SACK blocks, in the order the
       segments were received. It is not sent when a frame that already left
       carried the same or a newer ACK state. A duplicate ACK is not sent when
       a frame with a higher ACK number already left. A delayed ACK leaves at
       its expiry even when a frame already carried its ACK state.
   * - required replies
     - The reply to an unacceptable or old segment, to a window probe or a
       keepalive probe, and a challenge ACK within the RFC 5961 rate limit are
       always sent, with the newest ACK state, even when they repeat the last
       ACK sent. They pass the two patch stages, so with the transmit side
       idle they leave two cycles later than a pure ACK for an in-order
       segment. The ACK latency rule does not cover them.
   * - challenge ACK limit
     - At most 64 challenge ACKs (RFC 5961 sections 3.2, 4.2 and 5.2) are
       sent in each window of 1,024 µs (bit 10 of the microsecond count), for
       the whole block. A segment that would need one over the limit is
       dropped without a reply.
   * - stateless RST
     - A segment that matches no connection is answered per RFC 9293
       section 3.10.7.1 with TTL (or hop limit) 64, traffic class 0 and flow
       label 0, because no template exists for it. This includes segments of
       a connection that arrive after its abort or close has removed it from
       the lookup.
   * - SYN and SYN-ACK
     - Carry their own unscaled window and ECN setup flags (RFC 7323 section
       2.2), and are never given a newer ACK state.
   * - segment size
     - At most the MSS minus 12 bytes when timestamps are on, else the MSS.
       A segment that carries n SACK blocks (the receive side's held ranges,
       at most 3 with timestamps and 4 without) is shorter by 4 + 8 n bytes
       more (RFC 6691 section 2).
   * - send limit
     - A new data byte is sent only while its sequence number is below
       ``SND.UNA`` + min(cwnd + L, ``SND.WND``). L is 0, except outside a
       recovery after the first duplicate ACK (one SMSS) and after the
       second or later (two SMSS), which is limited transmit (RFC 3042).
   * - initial cwnd
     - 10 segment sizes, so 10 (MSS - 12) with timestamps (RFC 6928 with
       SMSS as the segment size; its 14,600-byte cap is not applied), with
       ssthresh at 2\ :sup:`32` - 1 (RFC 5681). The ACK that ends
       ``SYN_RCVD`` covers only our SYN, which is no data, so it leaves cwnd
       at this value (RFC 5681 section 3.1).
   * - duplicate ACKs
     - Every out-of-order or unacceptable data segment is answered at once by
       a pure ACK.
   * - bytes past the posted space
     - Trimmed. The peer retransmits them once buffers are posted.
   * - timestamps clock
     - ``TSval`` counts units of 1,024 microseconds of the time input, plus
       one, so it is never 0 in the first unit after reset (a ``TSecr`` of 0
       gives no RTT sample). Every frame with
       timestamps except SYN and SYN-ACK takes the clock's value when it starts
       to leave, so ``TSval`` never decreases on the wire (RFC 7323).
   * - retransmission timeout
     - RFC 6298 with RTT samples from timestamp echoes and a clock
       granularity G of 1,024 µs (one ``TSval`` unit), so RTO is at least
       SRTT + 1,024 µs, then limited to ``RTO_MIN`` and ``RTO_MAX``. RTO is
       1 s until the first sample, limited to ``RTO_MIN`` and ``RTO_MAX``
       likewise. The timer starts when a segment is granted, up to
       ``PACE_LEAD`` before it leaves. Persist probes use the same RTO with
       exponential backoff.
   * - timers
     - No timer fires before it is due, and none fires more than 1 µs late,
       with the time input following real time at the rated clock, while at
       most 256 expire in one microsecond, except after a forward
       step of the time input (see Time input). Every timer command is
       filed within 128 cycles of arriving at up to two commands per receive
       event at 148.8 Mpps, and the timer acknowledges a close barrier within
       256 cycles at that load. A command for a record due within the next
       tick can also wait for the walk of its slot.
   * - zero window
     - Probes are zero-length segments with sequence number ``SND.UNA`` - 1.
   * - pure ACK sequence number
     - The send edge on the wire when the segment starts to leave. That is the
       start of the oldest new data segment still waiting to leave, or else
       the end of the highest new data (or FIN) that has left. Pure ACKs and
       control segments can overtake waiting data, but never carry a sequence
       number past data that has not been sent. Zero-window probes keep
       ``SND.UNA`` - 1.

Loss recovery
~~~~~~~~~~~~~

With SACK permitted, the block recovers per RFC 6675, and without it per RFC
6582 with limited transmit (RFC 3042). Both kinds start a recovery on the
DupThresh-th duplicate ACK, where DupThresh is ``RETRY[15:12]``, and set the
recovery point to ``SND.NXT``. With SACK, a duplicate ACK also starts one
when the scoreboard it leaves makes ``SND.UNA`` lost (RFC 6675 section 5).
A duplicate ACK acknowledges nothing new, carries no data, no FIN and no
window change, and arrives while data is in flight. An ACK at or above the
recovery point ends the recovery. SMSS below
is the segment size of the connection (the MSS, less 12 bytes with
timestamps). The retransmission frontier is the RFC's HighRxt. It starts at
``SND.UNA`` when a recovery or an RTO begins, and it never moves back within
one recovery.

The scoreboard holds up to 4 SACKed ranges per connection. Each acceptable
ACK rebuilds it from its own SACK blocks and the ranges held before:

* A block is taken when its left edge is below its right edge, its right
  edge is above the new ``SND.UNA`` and at most ``SND.NXT``. Other blocks,
  D-SACK blocks below ``SND.UNA`` among them, are ignored, and so is a block
  that overlaps a later block of the same ACK (a D-SACK block inside a
  SACKed range, RFC 2883).
* The ACK's blocks come first, in the order sent, then the held ranges that
  no block overlaps or touches, in their order. Ranges past the fourth are
  forgotten, and so are ranges at or below the new ``SND.UNA``.
* A range that starts below ``SND.UNA`` counts as SACKed from ``SND.UNA``.
* An RTO clears the scoreboard (RFC 2018 section 8). An ACK that is dropped
  changes nothing.

.. list-table::
   :header-rows: 1

   * - quantity
     - rule
   * - IsLost
     - An unSACKed byte is lost when the SACKed bytes above it total more
       than (DupThresh - 1) × SMSS, or when DupThresh or more ranges lie
       above it. With DupThresh 3 and SMSS 1,448, one range of 2,000 bytes
       above a hole does not make it lost, and one of 2,897 bytes does.
   * - pipe
     - ``SND.NXT`` - ``SND.UNA`` less the SACKed bytes, less the lost bytes
       at or above the frontier, plus the bytes below the frontier that are
       neither SACKed nor lost. This is SetPipe of RFC 6675 section 4 with
       every byte below the frontier taken as retransmitted.
   * - cwnd at entry
     - ssthresh of the connection's algorithm (see Congestion control).
       Duplicate ACKs and partial ACKs in a SACK recovery leave cwnd as it
       is, and the full ACK sets it to ssthresh.

A SACK recovery first sends the segment at ``SND.UNA`` (RFC 6675 section 5
step 4.3) whatever pipe is. After that, each transmit event sends at most one
segment of up to SMSS, and only while cwnd - pipe is at least SMSS. It takes
the first of these that exists (NextSeg, RFC 6675 section 4):

1. the first unSACKed range at or above the frontier that ends at a SACKed
   range and is lost, from its start up to that range;
2. new data, within the send limit (``SND.UNA`` + min(cwnd, ``SND.WND``)),
   which therefore holds in a recovery too;
3. the first unSACKed range at or above the frontier that ends at a SACKed
   range, lost or not;
4. the rescue retransmission, once ``SND.UNA`` has passed the end of the
   first segment and at most once per recovery: the bytes from the latest of
   ``SND.UNA``, ``SND.NXT`` - SMSS and the highest SACKed right edge up to
   ``SND.NXT``.

Rules 1 and 3 move the frontier to the end of the segment, and rule 4 leaves
it. A FIN already sent is part of the unSACKed space and is sent again with
the byte before it.

Without SACK, the segment at ``SND.UNA`` is sent at once on entry and again
after every partial ACK (RFC 6582 section 3.2 steps 3 and 5). On entry
ssthresh follows the algorithm and cwnd is ssthresh + 3 SMSS. Each further
duplicate ACK adds SMSS to cwnd. A partial ACK takes the bytes it
acknowledges off cwnd and adds back SMSS when it acknowledged at least SMSS,
and the full ACK sets cwnd to ssthresh. Outside a recovery, the first and the
second duplicate ACK each let one segment of new data go past cwnd, up to
cwnd + 2 SMSS of flight, when the peer's window and the queued data allow
(RFC 3042, see the send limit above). Limited transmit applies with SACK too,
and not between an RTO and the ACK of its recovery point.

When the retransmission timer expires with data in flight (RFC 6298 section
5), RTO doubles up to ``RTO_MAX``, the timer restarts with it, ssthresh
follows the algorithm and cwnd becomes one SMSS. The scoreboard is cleared,
any recovery ends, the recovery point becomes ``SND.NXT`` and the frontier
goes back to ``SND.UNA``. Everything from ``SND.UNA`` to the recovery point is
then sent again in order as cwnd opens in slow start, before new data,
except ranges that ACKs after the RTO report as SACKed again. ACKs below the
recovery point start no fast recovery. After ``RETRY[3:0]`` retransmissions
in a row without an ACK of new data, the next expiry closes the connection
without sending anything, and the host gets the ``STATE`` entry with status
``TIMEOUT``. RTT
samples come only from timestamp echoes, so a retransmission never gives a
wrong sample.

With timestamps in use, a spurious RTO is detected as in the Eifel detection
algorithm (RFC 3522) and undone as in the Eifel response (RFC 4015). At the
first expiry after the last ACK of new data, the block records the ``TSval``
clock at the expiry and pipe_prev = max(``SND.NXT`` - ``SND.UNA``,
ssthresh), where ssthresh is the value before the expiry. Later expiries
before that ACK keep the record. The first acceptable ACK after the expiry
that acknowledges new data decides. When its ``TSecr`` is not 0, is below the
recorded clock value in serial comparison and the ACK has no ECE, it
acknowledges a transmission sent before the timeout, so the RTO was spurious
and counter 22 counts it. Then the RTO's recovery ends with the recovery
point and the frontier at ``SND.NXT``, so nothing more of the old flight is
sent again, ssthresh becomes pipe_prev, cwnd becomes ``SND.NXT`` - ``SND.UNA``
after the ACK plus the smaller of the bytes it acknowledges and 10 × SMSS, and
the backoff is cleared so that RTO is computed from SRTT and RTTVAR with this
ACK's sample. A CUBIC connection keeps the W_max and K that the expiry set.
In every other case, and without timestamps, the RTO stands. Because
``TSval`` counts units of 1,024 µs, an RTO that expires in the same unit as
the original transmission is never taken as spurious.

Keepalive and persist
~~~~~~~~~~~~~~~~~~~~~

A connection offloaded with the keepalive bit sends keepalive probes while
``KEEPALIVE`` is not 0. The protocol timer runs as the keepalive timer while
the connection is ``ESTABLISHED`` or ``CLOSE_WAIT`` with nothing in flight
and no persist timer. It expires ``KEEPALIVE`` microseconds after the last
segment received from the peer. Each expiry with no segment received since
the last one sends one probe and counts it, and the next expiry is
``KEEPALIVE_INTVL`` microseconds later. A probe is a zero-length segment with
sequence number ``SND.UNA`` - 1 and the current ACK fields, which the peer
answers with an ACK (RFC 9293 section 3.8.4). Any acceptable segment from
the peer clears the count and restarts the idle time. When ``RETRY[11:8]``
probes have been sent and ``KEEPALIVE_INTVL`` has passed after the last one
with no segment received, the block sends a RST, closes the connection and
writes its ``STATE`` entry with status ``TIMEOUT``. With ``RETRY[11:8]`` at 0
this happens at the first expiry.

A zero window with queued data and nothing in flight starts the persist
timer. Its interval is RTO × 2\ :sup:`n` after the n-th probe, limited to
``RTO_MAX``, and each expiry sends one zero-window probe, a zero-length
segment with sequence number ``SND.UNA`` - 1. A window that opens ends
persist and resets n. Persist never closes a connection, because the peer
answers its probes.

Connection states
~~~~~~~~~~~~~~~~~

Each connection goes through the states of RFC 9293 section 3.3.2, numbered
as in the ``CONN_STATS`` record. ``LISTEN`` is not a connection state here,
because a listener is a listen table entry and owns no context. ``OFFLOAD``
starts a connection in ``ESTABLISHED``, ``CONNECT`` in ``SYN_SENT``, and a SYN
on a listener in ``SYN_RCVD``. A ``CLOSE`` puts the FIN mark at the end of the
queued data, and the FIN leaves with the last byte or after it.

The rules below are where the block chooses among what RFC 9293 allows, or
departs from its text. The rumur model of connection states
(``model/conn_states.m``) checks them against a lossy, reordering peer.

The model also reopens ``TIME_WAIT`` with a second incarnation of the peer.
It shows that the context opened by a new SYN needs an ISS above the old
``SND.NXT``. With the old ISS, the RST that the block sends for a segment of
the old incarnation while the new insert is in flight lands at the peer's
``RCV.NXT`` and resets the new connection. 4 × T + H alone gives this only
while the old connection has sent fewer than 4 bytes for each microsecond
since its own ISS, which is why a passive open that reuses its tuple can
fall back to an ISS above the old ``SND.NXT`` by the rule given with
``LISTEN`` under Submission entries.
The model's sequence space has only 16 numbers, so it opens the new context
at the old ``SND.NXT`` + 1.

.. list-table::
   :header-rows: 1

   * - situation
     - behaviour
   * - passive open
     - The SYN allocates the context in ``SYN_RCVD``. The SYN-ACK is sent
       once the lookup insert of the new connection is done, so every segment
       the peer sends in answer finds the connection. A SYN-ACK sent before
       the insert lets the peer's ACK reach the listener, which answers it
       with a RST.
   * - SYN arriving while its connection's insert is in flight
     - Belongs to that connection and is answered like a repeated SYN in
       ``SYN_RCVD``. It never allocates a second context. Any number of
       such SYNs are answered by one SYN-ACK after the first.
   * - repeated SYN in ``SYN_RCVD`` (same sequence number, no ACK)
     - The SYN-ACK is sent again. A bare ACK, as in RFC 9293, would be
       dropped by a peer in ``SYN_SENT``.
   * - SYN without ACK in ``SYN_SENT`` (simultaneous open)
     - Goes to ``SYN_RCVD`` and sends a SYN-ACK with the connection's ISS.
   * - SYN-ACK in ``SYN_RCVD`` after a simultaneous open
     - When its sequence number plus 1 is ``RCV.NXT`` and its ACK is
       ``SND.NXT``, the connection becomes ``ESTABLISHED`` and nothing is
       sent. The sequence test of RFC 9293 section 3.10.7.4 would reject it
       as old.
   * - ACK for something never sent, in ``SYN_SENT`` or ``SYN_RCVD``
     - Answered with a RST whose sequence number is the segment's ACK.
   * - ``CLOSE`` in ``SYN_SENT`` or ``SYN_RCVD``
     - The FIN mark is kept and the FIN leaves once the connection is
       established and its data has been sent. ``ABORT`` ends the attempt at
       once, with a RST at ``SND.NXT`` in ``SYN_RCVD`` and silently in
       ``SYN_SENT``.
   * - segment outside the receive window, a repeated FIN included
     - Answered with an ACK, in every synchronized state. This is how
       ``CLOSE_WAIT``, ``CLOSING``, ``LAST_ACK`` and ``TIME_WAIT`` answer a
       FIN whose ACK was lost.
   * - segment without data at the right edge or less than one scale unit
       past it (``SEG.SEQ`` from ``RCV.NXT`` + ``RCV.WND`` up)
     - Acceptable, for its ACK, SACK blocks and window, although RFC 9293
       section 3.10.7.4 would reject it. A peer that has sent up to the
       right edge over a hole sends its ACKs there (Linux takes them too),
       and the right edge can have fallen back by less than a unit below
       what the peer already sent (advertised window above). We need their
       duplicate ACKs for fast retransmit. A segment with data, a SYN or a
       FIN at the right edge is acceptable only under the advertised window
       rule, and a RST there is ignored.
   * - RST
     - Takes effect only at exactly ``RCV.NXT``. Elsewhere in the window it
       gets a challenge ACK (RFC 5961). In a passive ``SYN_RCVD`` the
       context is released without a ``STATE`` entry, because the host never
       saw the connection. In ``TIME_WAIT`` a RST is ignored (RFC 1337).
   * - both sides close at once
     - ``FIN_WAIT_1`` goes to ``CLOSING`` on the peer's FIN and to
       ``TIME_WAIT`` on the ACK of its own FIN. A RST in ``CLOSING`` or
       ``LAST_ACK`` closes the connection with status ``RESET``. It comes
       from a peer whose ``TIME_WAIT`` ended before our FIN's ACK arrived.
   * - ``TIME_WAIT``
     - Lasts ``TIME_WAIT`` microseconds from the last FIN received, and the
       context is then released with a ``STATE`` entry of status ``OK``.
   * - SYN without ACK in ``TIME_WAIT``
     - The SYN is new, as RFC 6191 section 2 puts it, when the connection
       uses timestamps, the SYN has a timestamp option, the listener enables
       timestamps and the SYN's ``TSval`` is above ``TS.Recent``, or equal to
       it with the SYN's sequence number above ``RCV.NXT``. When these four
       conditions hold, no other SYN is new, so a ``TSval`` below
       ``TS.Recent`` is old whatever its sequence number. When any of them
       fails (no timestamps on the connection, or none for the new one), the
       SYN is new when its sequence number is above ``RCV.NXT``. Both
       comparisons are serial. A new SYN that a listener takes ends the
       ``TIME_WAIT`` connection at once with its ``STATE`` entry of status
       ``OK``, counts in counter 23, and is then handled as a passive open
       with a new context and handle, the backlog included. A new SYN with
       no listener is answered with an ACK, and one that the backlog refuses
       is dropped and counted in counter 15. A SYN that is not new is dropped
       without an answer. In these three cases ``TIME_WAIT`` goes on and its
       timer is not restarted. Once it has handed a new SYN to a listener,
       the ``TIME_WAIT`` connection answers no later segment but a SYN, not
       even a repeated FIN, until it ends, because only old segments of the
       earlier incarnation can follow that SYN. For this the SYN is new by
       the timestamp rule whenever it and the connection have timestamps,
       whatever the listener's setting.
   * - any other SYN in a synchronized state, or a SYN at another sequence
       number in ``SYN_RCVD``
     - Gets a challenge ACK (RFC 5961 section 4) and changes nothing. Such a
       SYN can come from an older incarnation of the peer.
   * - segment that needs an answer in ``SYN_RCVD`` (outside the window, or a
       challenge)
     - Answered with the SYN-ACK, once the insert is done. Before the SYN-ACK
       has left, ``SND.NXT`` is still the ISS, and a bare ACK at the ISS would
       reach a reconnecting peer in ``SYN_SENT`` as an ACK without a SYN.
       The sequence test comes first, as in RFC 9293 section 3.10.7.4, so a
       segment outside the window gets the SYN-ACK even when its ACK is for
       something never sent.

Congestion control
~~~~~~~~~~~~~~~~~~

The congestion algorithm of the offload command selects NewReno (0), CUBIC
(1) or DCTCP (2) for each connection. All three share the RTO estimator
(RFC 6298), slow start with byte counting (RFC 3465, L = 2) and fast recovery
(RFC 6582). NewReno sets ssthresh to max(FlightSize / 2, 2 MSS) at a loss and
grows cwnd by one MSS for each cwnd of bytes acknowledged in congestion
avoidance. CUBIC follows RFC 9438 with fast convergence and the Reno-friendly
region. DCTCP follows RFC 8257 and reacts to loss as NewReno does. How a
connection reacts to ECE is given under Explicit congestion notification.

Windows are kept in bytes. The CUBIC and DCTCP quantities use these formats
and constants:

.. list-table::
   :header-rows: 1

   * - quantity
     - format or value
   * - cwnd, ssthresh, W_max, W_est, W_cubic
     - unsigned 32-bit bytes
   * - CUBIC time t and K
     - 16-bit count of ticks of 1,024 µs (the ``TSval`` clock). t counts
       from the tick of the first ACK of the congestion avoidance stage and
       stops at 65,535
   * - RTT in W_cubic(t + RTT)
     - srtt truncated to whole ticks
   * - beta_cubic, alpha_cubic
     - 179/256, 17/32
   * - fast convergence factor
     - 55,706/65,536 (0.85)
   * - C
     - 0.4 segments per s³
   * - DCTCP alpha
     - unsigned Q16, where 65,535 stands for 1. It starts at 65,535
   * - DCTCP g
     - 1/16

A CUBIC connection behaves as follows:

* At a loss (third duplicate ACK or RTO), ssthresh is max(beta_cubic ×
  FlightSize, 2 MSS). W_max is cwnd, or cwnd times the fast convergence
  factor when cwnd is below the previous W_max, and K is the cube root of
  (W_max - ssthresh) / (C × MSS).
* In congestion avoidance every ACK adds alpha_cubic MSS to W_est for each
  cwnd of bytes acknowledged. While W_cubic(t) is below W_est, cwnd is raised
  to W_est. Otherwise cwnd grows by one MSS each time cwnd × MSS / (target -
  cwnd) bytes have been acknowledged, where the target is W_cubic(t + RTT)
  held within cwnd and 1.5 cwnd.
* W_cubic(t) and the target are evaluated once per tick, at the first ACK of
  the tick and with the cwnd that this ACK leaves, and are used from the next
  event of the connection on. Until K and the first target of an epoch are
  known, cwnd grows by the NewReno rule.
* t - K is limited to ±32,767 ticks and K to 65,535 ticks, which covers
  W_max up to about 50,000 segments.

A DCTCP connection counts the bytes acknowledged by ACKs of new data, and
among them those acknowledged by ACKs with ECE. An observation window ends at
the first ACK that moves ``SND.UNA`` past the ``SND.NXT`` of the window's
start, and alpha then becomes alpha × (1 - g) + g × F, where F is the marked
fraction of the window's bytes. The first ACK with ECE in a window sets
ssthresh to max(cwnd × (1 - alpha / 2), 2 MSS) and lowers cwnd to it, with
alpha as it stood before that ACK. When the ACK that ends a window carries
ECE, its cut counts for the new window. The cut and the new alpha take effect
from the next event of the connection.

Fixed point may differ from real arithmetic by at most the amounts below.
The trajectory row compares against a model that follows the rules above
with beta_cubic 0.7, C 0.4, alpha_cubic 3(1 - beta_cubic) / (1 + beta_cubic)
and a fast convergence factor of 0.85, on the same inputs. The other rows
compare each result with the real formula applied to the bank values the
result was computed from. Given the bank value before it, a CUBIC ACK in
congestion avoidance follows the growth rule above exactly, except for one
byte from rounding 17/32 MSS.

.. list-table::
   :header-rows: 1

   * - quantity
     - allowed difference
   * - K, against the cube root taken with the W_max returned beside it
     - 2 ticks plus K / 1,024
   * - W_max after fast convergence
     - 2 bytes plus W_max / 1,024
   * - W_cubic(t)
     - 1 MSS
   * - target - cwnd, as implied by the growth count (MSS of 536 or more)
     - 1 MSS plus 1/1,024 of target - cwnd
   * - DCTCP alpha
     - 1/256
   * - DCTCP cut cwnd × (1 - alpha / 2), before the 2 MSS floor
     - never below, and above by less than cwnd / 512 plus 8 bytes
   * - cwnd and ssthresh at every event of a trajectory
     - 2 MSS plus 1/64 of the model's value

Explicit congestion notification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A connection uses ECN (RFC 3168) when flag [4] of its ``OFFLOAD`` command is
set, which the host does when its own handshake agreed on ECN, or when the
handshake of ``CONNECT`` or of a passive open agreed on it as described
above. On a connection without ECN every frame is Not-ECT, ECE and CWR are
never sent, and received CE marks, ECE and CWR are ignored.

On an ECN connection the two ECN bits of the IP header (bits [1:0] of the
IPv4 type of service or the IPv6 traffic class) replace those of the command's
byte 34, and the IPv4 header checksum covers them. The receive compute keeps
one ECE state per connection, and every frame with ACK set except SYN and
SYN-ACK carries it in the ECE flag, under the same rules as the other ACK
fields (see TCP behaviour). A segment counts below when it is acceptable (RFC 9293
section 3.10.7.4, PAWS included) in a synchronized state and carries data.

.. list-table::
   :header-rows: 1

   * - item
     - rule
   * - ECT on frames sent
     - ECT(0) (binary 10) on every segment of new data (payload of at least
       one byte from ``SND.NXT``, a FIN with it included). Not-ECT (00) on
       retransmissions (RFC 3168 section 6.1.5), pure ACKs, window updates,
       zero-window probes, keepalives, a FIN without data, SYN, SYN-ACK and
       RST (section 6.1.4).
   * - CE received
     - A counted segment whose IP ECN field is CE (11) is marked. Other
       segments, and segments that fail the checksum, leave the state alone.
   * - ECE state, NewReno and CUBIC
     - Set by a marked segment. Cleared by a counted segment with CWR that is
       not itself marked (RFC 3168 section 6.1.3), so ECE stays on every ACK
       until the peer's CWR arrives.
   * - ECE state, DCTCP
     - The CE bit of the last counted segment (RFC 8257 section 3.2). CWR is
       ignored.
   * - ACK at a change of the DCTCP state
     - A counted segment that changes the state is acknowledged at once,
       never delayed, and its ACK carries the new state. Bytes whose ACK was
       delayed before that segment are covered by the same ACK. The ACK keeps
       its own ACK number, window and ECE, and until it has left, the other
       frames of the connection carry its state rather than a newer one.
   * - reaction to ECE, NewReno and CUBIC
     - The first ACK of new data with ECE outside recovery reduces cwnd as a
       loss would (ssthresh by the connection's rule from the flight before that
       ACK, cwnd set to ssthresh),
       at most once per window of data: the next reduction needs an ECE ACK
       that acknowledges data sent after the previous one (RFC 3168 section
       6.1.2). The start of a fast recovery and an RTO count as reductions
       here, so ECE on ACKs below their recovery point is not acted on. No
       segment is retransmitted for it.
   * - reaction to ECE, DCTCP
     - As under Congestion control, with alpha.
   * - CWR sent
     - After a reduction for ECE, the first segment of new data to leave
       carries CWR (RFC 3168 section 6.1.2). Retransmissions and pure ACKs
       never carry it.

Pacing
~~~~~~

A connection offloaded with a nonzero pacing interval is paced. Each of its
segments gets a computed departure, which is the later of its ideal
departure and the end of the wire time already booked. The ideal departure
advances by the segment's wire length times the pacing interval, with the
fraction carried, so a segment that had to wait does not delay the ones after
it. The wire length is that of the frame the segment went out in: its
payload, its header (Ethernet, VLAN tag, IPv4 or IPv6, TCP with its options)
and 24 bytes of FCS, preamble and gap. The interval is converted to
nanoseconds per byte with 16 fractional bits as interval × 67,109 / 1,024,
rounded down.

Every frame the scheduler grants, and every raw frame, books wire time at
the line rate of its build for the frame, its FCS, preamble and inter-frame
gap (24 bytes beyond the frame), with no slack. The large build drives a
100 Gb/s line and the small build a 25 Gb/s line, and the figures that
follow from that are given per build below. A data segment, paced or not,
books its sendable bytes up to a full segment of its connection (the MSS
less the timestamp option when timestamps are on, up to 9,000 bytes) and
the connection's own header with timestamps and no SACK option. A
retransmission books a full segment. The header length and MSS are taken
from the offload parameters when the connection is set up and from its
template at every grant after, so the first data segment of a connection
opened with ``CONNECT`` books the header length and MSS its template held
when the SYN was sent. A control segment books 142 bytes. A raw frame books
its length from its submission entry plus 24 when it reaches the head of the
raw queue. Bookings follow one another in start
order. When the frame of the latest booking starts while the wire time booked
before it still ends at least the hand-back distance ahead, that booking is
taken back, and the booked wire time ends where it ended before it. A raw frame booked behind
every other booking and then sent early in a gap therefore does not push the
next paced departure back. Control and unpaced data start no sooner than
the current time plus ``PACE_LEAD``, and raw frames and frames booked again no
sooner than the current time plus 32 ns. The scheduler stops granting
control and unpaced data while the wire is booked more than ``PACE_LEAD``
plus 32 ns ahead (the paced lead while they starve, see below), and a control
or unpaced grant already on its way waits for the same before it books. It takes raw frames and frames booked again while the wire is booked
no more than the paced lead ahead.

A paced connection waits in the calendar until its ideal departure is the
paced lead away, which is ``PACE_LEAD`` plus the paced extra, and its grant
then waits until the next control, raw or unpaced frame would no longer end
16 ns before its ideal departure, unless it yields the gap (below).
It starts at the later of its ideal departure and the end of the wire time
already booked, which is its computed departure (``depart_ns``),
but no sooner than the current time plus ``PACE_LEAD``, the time its segment
takes to build. Paced grants waiting for their booking book in the order of
their ideal departures, so a connection that fell behind goes ahead of those
that did not.

The reset value of ``PACE_LEAD`` (1,800 ns) covers host reads of up to
1 µs and the build of the longest segment in the large build. We take the
build as the fetch of a 9,000-byte payload at 32 bytes a cycle (282 cycles,
588 ns) plus about 100 cycles (208 ns) for the grant, the header build and
the checksum patch, which gives 1,796 ns, rounded up. A driver whose host
memory can take longer to answer a read raises it by the difference.

The paced extra exceeds a standard frame, a calendar slot (16 ns) and the
32 ns above, so a control or unpaced booking of up to 1,538 bytes never takes
the wire at the departure of a paced connection the calendar has not yet
released. A longer unpaced frame can, and that paced departure then waits
for it.

.. list-table::
   :header-rows: 1

   * - figure
     - large build (100 Gb/s)
     - small build (25 Gb/s)
   * - wire time per byte
     - 0.08 ns, 5,243 in nanoseconds with 16 fractional bits (rounded up)
     - 0.32 ns, 20,972
   * - standard frame (1,514 bytes, 1,538 on the wire)
     - 123 ns
     - 492 ns
   * - paced extra, the paced lead less ``PACE_LEAD``
     - 192 ns
     - 576 ns
   * - hand-back distance of the latest booking
     - 256 ns
     - 640 ns
   * - wait bound of control, raw and unpaced requests
     - 1,024 ns
     - 4,096 ns
   * - pacing credit
     - 1,024 ns
     - 4,096 ns

The wait bound and the pacing credit are each about eight standard frames at
the build's line rate.

A paced grant that waits until the next frame no longer fits in front of it
leaves that gap idle. Beside an unpaced backlog every paced booking meets such
a gap, whichever booking lies before it, and beside dense paced load no
standard frame fits between paced frames at all (81.5 ns between the frames
of one connection at 60 Gb/s on the large build, 61.5 ns in all per step
between those of two at 40 Gb/s). The paced grant therefore yields the gap
to unpaced data, so that an unpaced backlog can use the line. It yields when
all of these hold:

* its ideal departure lies ahead of the later of the booked end and now plus
  ``PACE_LEAD``, but too close for the next other frame plus 16 ns,
* no booked frame has started more than 8 ns after its booked start within
  the last wait bound (table above),
* no control grant or raw frame waits, and
* unpaced data is next, that is, the grant waiting for its booking is
  unpaced data of at most 1,538 wire bytes, or no such grant waits and a
  connection is listed for deficit round robin or has just been popped.

The unpaced grant then books at the end as usual, although its frame runs
past the paced ideal departure. The paced grant is then behind the booked end
and books at once, ahead of the next unpaced grant. Its computed departure
is the end of that unpaced frame, at most one standard frame after its ideal
departure, unless the wait bound holds it back as well. Paced grants behind
it also book at once, so none of them is delayed by more than that one frame
beyond what the paced frames before it explain, and the next yield
comes only once a paced grant lies ahead of the booked end again. This
happens at any load, light or saturated. Yielding books the line without
slack, so a frame that starts late, such as a segment whose build took longer
than ``PACE_LEAD``, delays every frame booked after it. The second condition
above then leaves the gaps in front of paced departures idle for a while,
and they let the wire catch up with its bookings. Ideal departures are not
moved, so every paced connection catches up on the segments after and keeps
its long-run rate. For example, a connection paced at 133 ps a byte (60 Gb/s)
on the large build steps 204.5 ns a standard frame. Beside one unpaced
backlog it leaves its gap of 81.5 ns to an unpaced frame of 123.0 ns and
departs 41.5 ns late. Its next gap is 40.0 ns, so the segment after that
departs 83.1 ns late, and the one after that lies behind the booked end and
departs 1.6 ns late. Three paced and two unpaced frames take 615.2 ns
against three steps of 613.6 ns, so the line is full. Two connections at
40 Gb/s each step 307.6 ns, and with their departures spread evenly they
leave 30.8 ns between frames. An unpaced frame that takes one of those gaps
delays the four paced frames after it by 92.3, 61.5, 30.8 and 0.0 ns, and
the next gap is 30.8 ns again, so one unpaced frame goes with every four
paced frames and the line is full. Beside paced connections whose rates add
up to less than the line rate, an unpaced backlog therefore takes the rest of
the line.

Paced traffic carries the block's timing promise and the others carry none,
so a paced grant books ahead of control, raw and unpaced requests however
far behind its ideal departure it lies. The only exception is the wait
bound. Each waiting request keeps the time it began to wait: a raw frame
from its booking request, a control or unpaced grant from the time its list
last began to wait. The control list begins to wait when it stops being
empty, and the unpaced data list when it stops being empty and again at
each of its grants, so unpaced data gets at least one grant per bound. Time
in which the builder takes no grant is not counted. Once one of these waits
passes the wait bound (1,024 ns on the large build, 4,096 ns on the small
one), paced grants wait, and the others book in their own order up to the
paced lead ahead. Each firing of the bound that holds a paced grant back
counts once in global counter 25, so a test can tell a paced departure
delayed by the bound from one delayed by anything else.

Every booking is made by the first row of this table whose condition holds.
Bookings are at least two cycles apart, and none is made while the grant
output holds a grant the builder has not taken, except in the raw row.

.. list-table::
   :header-rows: 1

   * - row
     - condition
     - books
   * - paced due
     - a paced grant waits and no request has passed the wait bound, and
       either its ideal departure lies at or behind the later of the booked
       end and now plus ``PACE_LEAD`` while the wire is booked no more than
       the paced lead ahead, or the next other frame plus 16 ns would no
       longer fit before it and the grant does not yield the gap
     - the paced grant with the earliest ideal departure
   * - starvation
     - a control, raw or unpaced request has waited the wait bound
     - nothing paced; the rows below book
   * - control
     - the head grant is control and the wire is booked no more than
       ``PACE_LEAD`` plus 32 ns ahead (the paced lead when starving)
     - the control grant
   * - raw or rebooked
     - a raw frame or a frame booked again waits and the wire is booked no
       more than the paced lead ahead, and no control grant waits (the paced
       and control rows are passed over while the builder takes no grant)
     - the raw frame or frame booked again
   * - unpaced
     - the head grant is unpaced data and the wire is booked no more than
       ``PACE_LEAD`` plus 32 ns ahead (the paced lead when starving)
     - the unpaced grant

When the paced rates add up to the line rate or more, the others therefore
book about one wait bound (1 µs on the large build, 4 µs on the small one)
after they begin to wait, and paced departures pay for that with the frames
booked in between. Control segments go first, then raw
frames and frames booked again, then unpaced data.

At every grant, a paced connection's ideal departure is raised to at least
the current time plus the paced lead minus the pacing credit (1,024 ns on the
large build, 4,096 ns on the small one), so a connection that fell behind
catches up by at most about eight standard frames.
Collisions of paced departures on a link loaded to about 90% can put a
connection several frames behind, and it must catch up within this credit
for its long-run rate to hold. A connection that becomes
eligible after having nothing it could send has its ideal departure raised to
at least the current time plus the paced lead, so it never bursts to catch
up.

The calendar holds paced connections in 16 ns slots. Its walk spends two
cycles on each slot and one more on each connection it releases, and an
insert takes one cycle, so no operation searches a RAM. A slot passes every
7.7 cycles, so the walk keeps time with up to five releases per slot and
catches up after a denser one.

The output gate keeps the bookings not yet started in start order. Paced,
control and raw bookings and bookings made again are protected. A booking is
of the queue its frame goes to, so a data grant that sends only a pure ACK
holds a control booking, and a control grant whose frame carries a FIN holds
an unpaced data booking. The transmit mux starts a frame by these rules:

* A booked frame starts at its booked start.
* A control segment or raw frame may start early only if it ends before the
  earliest booking not yet started other than its own.
* An unpaced data segment may start whenever it ends before the earliest
  control or raw booking not yet started, bookings made again included.
  Segments leave the data queue in grant order, and every data booking not
  yet started is of the segment at its head or of one behind it, so a segment
  that is late for its booking takes the time booked for the segments behind
  it.
* A paced segment never starts before its computed departure. One that was
  ready in time keeps its booking, even if the wire is still busy at its
  start. One that is not ready 5 ns after it gives the booking up and, once
  ready, starts like an unpaced segment late for its booking. It is not booked
  again, because it holds the data queue and a booking made again lies behind
  every booking already made, which the segments behind it would all miss.

Pure ACKs and RSTs that the block sends on its own (the fixed-latency ACKs
of received segments, duplicate ACKs and stateless RSTs) are not booked. The
gate tracks how far the wire runs behind the bookings, which any gap on the
wire clears, and starts such a frame only while, once the frame has ended,
the wire runs at most 8 ns past the earliest protected booking not yet
started. When one starts, the booked end is pushed by its wire time, so later
bookings leave it room. With no protected booking waiting it leaves at once,
so its latency stays as specified.

With the link unsaturated, a paced segment must start within 16 ns of its
computed departure, and its long-run rate must stay within 0.1% of the rate
set by the pacing interval. The 16 ns are made of the give-up wait (5 ns),
the lane allowance (8 ns) and the rounding of a start to the clock (one
cycle, 2.1 ns). A segment that yielded the gap is held to its
computed departure like any other, so it starts at most one standard frame
plus 16 ns after its ideal departure. An unpaced backlog saturates the link,
and while the paced rates add up to less than the line rate less one standard
frame per wait bound (about eight-ninths of the line on either build), every
paced connection must still keep its long-run rate beside it.

Frames that the block does not terminate
----------------------------------------

Every frame is first checked for length and errors. A frame is dropped,
counted in counter 2 and never seen by the host when any of these holds:

* the MAC error bit is set on its last beat (``tuser`` on other beats is
  ignored)
* it is longer than 1,522 bytes
* it is shorter than its Ethernet header (14 bytes, 18 with a VLAN tag)
* it is ARP and shorter than the Ethernet header plus 28 bytes
* it is IPv4 and shorter than the Ethernet header plus the IPv4 header
  (at least 20 bytes), or IPv6 and shorter than the Ethernet header plus 40
* it is TCP with a valid IP header and shorter than the Ethernet, IP and TCP
  headers together (the TCP header at its data offset)

Frames that pass go either to a connection, as a TCP segment for the local
addresses, or to the raw receive queue with a reason code. The first rule
that matches decides:

.. list-table::
   :header-rows: 1

   * - order
     - condition
     - outcome
   * - 1
     - group bit set in the source MAC, or a second VLAN tag (0x8100 or
       0x88A8)
     - reason 7
   * - 2
     - ARP
     - reason 1
   * - 3
     - destination MAC is not ``MAC_HI``/``MAC_LO``
     - reason 4
   * - 4
     - ethertype other than IPv4, IPv6 or ARP
     - reason 11
   * - 5
     - IP version wrong, IHL below 5, total length below the header, or the
       IP length past the end of the frame
     - reason 8
   * - 6
     - IPv4 header checksum wrong
     - reason 9
   * - 7
     - destination IP is not ``IPV4`` or ``IPV6_0`` to ``IPV6_3``
     - reason 4
   * - 8
     - IPv4 fragment (MF set or a non-zero offset)
     - reason 5
   * - 9
     - IPv6 next header 0, 43, 44, 50, 51, 60, 135, 139, 140, 253 or 254
     - reason 6
   * - 10
     - ICMP or ICMPv6
     - reason 2
   * - 11
     - any other protocol than TCP
     - reason 3
   * - 12
     - headers running past the first 128 bytes (only possible with both
       IPv4 options and TCP options)
     - reason 8
   * - 13
     - TCP data offset below 5 or past the IP payload, or malformed options
     - reason 10
   * - 14
     - none of the above
     - TCP segment for the block

The payload length comes from the IP length, so Ethernet padding is ignored.
TCP options are read as follows. An option of a known kind with the wrong
length is skipped. The first instance of each kind is used. A window scale
above 14 is taken as 14. EOL ends the walk, and NOP is a whole option
wherever it stands. Any other kind in the last byte of the option space, a
length below 2 or a length that runs past the option space makes the options
malformed (reason 10). Unknown kinds with a valid length are skipped. A TCP
checksum failure is not an exception: the segment is dropped, counted in
counter 4 and not acknowledged.

.. list-table::
   :header-rows: 1

   * - frame
     - outcome
   * - TCP for the local address with no connection and no listener
     - answered with a RST (RFC 9293 section 3.10.7.1) unless it is a RST
   * - TCP with no connection that hits a listener, other than a SYN without
       ACK
     - answered with a RST unless it is a RST (RFC 9293 section 3.10.7.2)
   * - SYN without ACK with no connection that hits a listener
     - passive open (see Connection states)
   * - exception frame with a raw receive buffer posted
     - written to the buffer, up to the buffer length, and completed with
       ``RAW_RECV`` (value 0 is the whole frame length, so a truncated frame
       shows, and value 1 the reason code), counted in counter 5
   * - exception frame with no raw buffer posted, or with 8 exception frames
       already waiting for their buffer writes to complete
     - dropped, counted in counter 6

Counter 0 counts every frame at its last beat, dropped ones included.
Counters 1 and 3 count a frame at its first beat. Counter 5 counts every
``RAW_RECV`` completion of a frame, including those with ``DMA_ERROR``.

Exception frames take the posted raw buffers in posting order, whichever ring
posted them. A buffer counts as posted from its ``RAW_POST_RECV`` until an
exception frame is assigned to it, so up to 16 buffers wait for frames while
up to 8 more are being written. A ``RAW_POST_RECV`` taken while 16 are posted
takes no buffer and completes at once on the ring of ``RAW_QP`` with
``RING_FULL`` (connection handle 0), and no counter counts it. While
the ring of ``RAW_QP`` holds the block back, a ``RAW_POST_RECV`` is not taken
and waits in its own submission ring instead (see Completions).

An exception frame keeps its receive frame slot until its raw buffer has been
written. At most 8 of the 32 slots are held this way, so a burst of
exception frames or slow raw buffer writes never takes the slots that
offloaded connections need. A frame that cannot be delivered at once is
dropped, and the receive path never waits for the raw queue. ICMP and ICMPv6
errors that quote an offloaded connection's tuple (fragmentation needed or
packet too big, for example) are delivered like any other ICMP frame, and the
block does not act on them. Note that a neighbour solicitation sent to a
solicited-node multicast group fails the destination MAC check first and is
delivered with reason 4.

A ``RAW_SEND`` of length 0 or above 1,518 completes with ``BAD_PARAM`` and
is not fetched. Otherwise its ``RAW_SEND`` completion is written after the
frame's last beat has left. When raw receive and raw send completions are
both waiting, they are written in turn.

.. list-table::
   :header-rows: 1

   * - reason code
     - frame
   * - 1
     - ARP
   * - 2
     - ICMP or ICMPv6
   * - 3
     - IP protocol other than TCP
   * - 4
     - not for the local MAC or IP address
   * - 5
     - IPv4 fragment
   * - 6
     - IPv6 extension header
   * - 7
     - malformed Ethernet header
   * - 8
     - malformed IP header
   * - 9
     - bad IPv4 header checksum
   * - 10
     - malformed TCP header or options
   * - 11
     - other ethertype

Reset and initialization
------------------------

While ``i_rst_n`` is low, every ready output (``o_rx_tready``,
``o_s_awready``, ``o_s_wready``, ``o_s_arready``) and every valid output is
low, and the AXI manager issues nothing. The block has one clock domain, so a
reset always resets all of it. From the first cycle after reset, register
accesses are served and ``o_rx_tready`` is high. An initialization sweep then
clears the lookup tables, timer wheel, rings and free list, and sets
``STATUS.INIT_DONE`` when it ends (at most 20,000 cycles). Frames received
before then are dropped and counted, and doorbells written before then take
effect after it. A reset in mid-traffic abandons every connection without
sending anything, and outstanding AXI transfers are not waited for, so the
host must quiesce its memory system around a reset.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - entries of one submission ring
     - dispatched in ring order, and a ``SEND`` or ``CLOSE`` is queued on its
       connection before the next entry of that ring is dispatched
   * - entries of different submission rings
     - order is free
   * - ``RAW_SEND`` entries of one ring
     - the frames leave in ring order, and their completions follow in that
       order
   * - a raw frame and offloaded segments
     - order is free apart from the booking priority given under Pacing
   * - commands on one connection from different queue pairs
     - order is free
   * - a ``CLOSE`` after ``SEND`` on the same ring
     - the FIN follows every byte of the earlier sends
   * - ``SQ_TAIL`` written while entries are being fetched
     - the new entries are fetched after the ones in flight
   * - a register write and a read in the same cycle
     - the write is performed first
   * - ``ABORT`` while a segment of that connection is being received
     - the segment is discarded, and nothing of it reaches any later
       connection on the same context ID
   * - a segment arriving while a ``LISTEN`` or ``UNLISTEN`` of its port is
       carried out
     - order is free: the segment sees the table before or after the change
   * - a ``LISTEN`` and an ``UNLISTEN`` of one listener on different queue
       pairs
     - carried out in the order they leave dispatch, which is free
   * - a posted buffer and data arriving for it in the same cycle
     - bytes beyond the posted space at the moment the segment is processed
       are trimmed
   * - a ``POST_RECV`` when the connection already has ``N_RING`` buffers
       outstanding
     - completes with ``RING_FULL``, the window is not widened and the buffer
       is never written
   * - completions of one queue pair
     - written in the order they became ready; ``SEND`` entries of one
       connection in submission order, ``RECV`` edges of one connection never
       decrease
