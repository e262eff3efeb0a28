Bemidji-TOE microarchitecture
=============================

Bemidji-TOE terminates TCP beneath a host socket layer. It parses frames,
finds their connection, runs the TCP state machine in both directions, and
moves payload between the wire and host buffers by DMA. Everything runs on
one clock (480 MHz in the ASAP7 reference flow) with one synchronous
active-low reset.

The design rests on one rule, taken from "An Efficient Architecture for a TCP
Offload Engine Based on Hardware/Software Co-design" (section 3.2.3, design of
the coprocessing control module): every per-connection field has exactly one
writer. We push it further than the
paper does. All protocol state lives in one context store, every change to
it goes through one read-modify-write pipeline, and the logic that owns a
field computes its new value there. A unit that does not own a field sends its
owner a message. This removes the races between the receive path, the
transmit path, the timers and the host.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``bmj_rx_parse``
     - header capture, Ethernet, one VLAN tag, IPv4, IPv6, TCP options,
       pipelined checksum, receive frame buffer, exception classification
   * - ``bmj_lookup``
     - 4-tuple lookup in a 4-way cuckoo hash with a 32-entry overflow CAM,
       listen table, insert and delete engine
   * - ``bmj_ctx``
     - context banks, four-port arbiter, read-modify-write pipeline with
       interlock and forwarding
   * - ``bmj_rx_tcp``
     - receive compute: acceptance, PAWS, RST and SYN checks, ACK
       processing, out-of-order list, ACK decision, state transitions
   * - ``bmj_cc``
     - RTT and RTO, NewReno, CUBIC and DCTCP inside the receive compute
   * - ``bmj_tx_compute``
     - transmit compute: segment sizing, retransmission frontier, pure ACKs
   * - ``bmj_conn``
     - context ID free list, pending inserts, listen commands, SYN stages and
       the passive ISS, close barrier, lookup commands
   * - ``bmj_rx_place``
     - receive buffer rings, placement at the stream offset, receive
       completions
   * - ``bmj_tx_sched``
     - send eligibility, control class, pacing calendar, deficit round robin
   * - ``bmj_tx_build``
     - send rings, payload fetch with checksum, header build, segment store,
       pure-ACK lane, transmit mux
   * - ``bmj_timer``
     - three-level timing wheel with a 1 µs tick and the microsecond clock
   * - ``bmj_dma``
     - AXI4 read and write engines, tags, burst splitting, lane rotation,
       in-order return per queue
   * - ``bmj_host``
     - registers, queue pairs, submission fetch and dispatch, completions,
       coalescing, interrupts
   * - ``bmj_exc``
     - raw receive and raw transmit between the wire and the host raw queue
   * - ``bmj_stats``
     - global counters, per-connection counters, ``CONN_STATS`` records

The shared modules sit in ``rtl/common``: the package ``bmj_pkg`` with the
types and message formats that pass between units, the RAM wrappers
``bmj_ram_1r1w`` and ``bmj_ram_1rw``, the FIFO, the round-robin arbiter, the
ones'-complement adder tree and the lookup hash. A type that one area uses
sits in that area's package, for example the context banks and pipeline
events in ``bmj_ctx_pkg``.

.. code-block:: text

    MAC rx -> rx_parse -key-> lookup -RX event FIFO-+
                |  frame buffer                    v
                |           timer -expiry----> ctx pipeline <- conn <- host <- SQ/CQ rings
                |                                | X: rx_tcp, cc (receive compute)
                |                                | X: tx_compute (transmit compute)
                v           placement <----------+-- pure ACK lane ------------+
             rx_place -writes-> dma <------------+-- control, eligibility -> tx_sched
                ^                | reads         |                        | grants
                +-- payload -----+               +------ TX event <--- tx_build -> MAC tx
    exc: exception frames from rx_parse to the raw queue, raw frames from the host to the mux

The context and its pipeline
----------------------------

The context is split into four banks, each a ``bmj_ram_1r1w`` with
``N_CONN`` words and one writer.

.. list-table::
   :header-rows: 1

   * - bank
     - holds
     - written by
   * - template
     - incarnation, addresses, ports, VLAN, TTL, traffic class, MSS, window
       scales, option flags, congestion algorithm, queue pair, pacing rate
     - receive compute
   * - receive state
     - TCP state, ``RCV.NXT``, ``TS.Recent``, out-of-order ranges, posted
       edge, ``SND.UNA``, ``SND.WND``, ``SND.WL1``/``WL2``, duplicate ACKs,
       SACK scoreboard and its loss summary, recovery point and epoch, the
       ``TSval`` clock of the first RTO since the last ACK of new data, timer
       deadlines and generations, delayed-ACK state, retries
     - receive compute
   * - congestion
     - cwnd, ssthresh, srtt, rttvar, RTO, pipe_prev of that RTO, CUBIC and
       DCTCP state
     - receive compute
   * - transmit state
     - ``SND.NXT`` (never rewound), retransmission frontier and its epoch,
       rescue point and first-segment flag of a SACK recovery, IPv4 ID,
       last ACK and window sent, FIN sent, pacing departure
     - transmit compute

Five ports feed the pipeline: receive events, congestion results, timer
expiries, TX events and host events. One event enters per cycle. The stages
are A (arbitrate and check hazards), R1 and R2 (RAM read, registered on both
sides), F (forward), X1 and X2 (compute) and W (write back). Receive events
win arbitration, congestion results and timer expiries come next in that
order, and TX and host events share the rest in round robin.

Two events of one connection must see each other's writes. We hold an event
at A while another event of its connection is in R1 or R2, so two events of
one connection are at least three cycles apart. The later event's read then
misses at most the writes in W and the two cycles after it, and F replaces
the RAM data with the newest of those. Events of different connections issue
every cycle.

Each bank has one write port, driven by its owning compute for the one event
in W, so two writers of a bank never meet in one cycle. The assertions at the
end of ``bmj_ctx`` check who that writer is. A bank is written only by an
event whose incarnation matches the template of a connection in use, or by
the allocating host event (offload, connect or passive open). Only the
allocating write changes the template's incarnation, and it always bumps it,
so a late event of a closed connection can never write over the one that
reused its ID. A congestion result writes the congestion bank and nothing
else. Other host events (close, abort) write as live events of their
connection, and the spacing and forwarding above order them against the
owner's writes, the later event winning. Each check also has a form of one
expression (``f_``) for a formal harness.

The event is known at A, so the sums and compares of a segment's own fields
need no bank. ``bmj_ctx`` forms them from R2 into F (``rx_pre_t``: the
sequence length, the data end, the last sequence number, ``SEG.SEQ`` + 1,
the data end + 1, the ACK of a reset answer, and the order and overlap of
the SACK blocks), and they travel with the event, so the receive compute
starts X1 from registers. The compares of the segment with the banks are
formed in F, from the forwarded banks, by ``rx_pre_bank``. They cover the
ACK against ``SND.UNA``, ``SND.NXT``, the recovery point and our FIN, the
scaled window field against ``SND.WND``, the window update rule, the first and last sequence numbers against the receive
window and ``RCV.NXT``, the ``TSval`` against ``TS.Recent``, and the data end
against the posted edge. A unit testbench that stands in for ``bmj_ctx`` fills them with
the same two functions, ``rx_pre_of`` and ``rx_pre_bank``.

Nothing stalls after A. A receive event never waits for queue space, because
every queue it can feed has room for the worst case by construction or keeps
one pending bit per connection. Other events are admitted at A only when
every queue they may use has room for all events in flight.

Every context ID has an incarnation number, bumped when the ID is allocated.
It is stored in the lookup entry and the template and carried by every event
and message. An event whose incarnation differs from the template's belongs
to no connection. For example, a long frame looked up before an abort still
carries the old incarnation when its event reaches the pipeline after the ID
was reused, so nothing of it reaches the new connection.

Congestion control runs in X2 (``bmj_cc``) with adds, compares and shifts
only. Whatever needs a multiply chain or a divide sits beside the pipeline in
``bmj_cc_side``, which takes one request per cycle:

.. list-table::
   :header-rows: 1

   * - engine
     - computes
     - how
     - latency (cycles)
   * - ``bmj_cc_cubic_k``
     - W_max with fast convergence, and K
     - K = b (a b²)^(-1/3) with a = C × MSS and b = W_max - ssthresh, from a
       64-entry seed table and two Newton steps on a mantissa in [1, 8)
     - 19
   * - ``bmj_cc_cubic_target``
     - W_cubic(t), and the bytes per MSS of growth toward W_cubic(t + RTT)
     - the cube as (t - K)² × abs(t - K) × C × MSS, then a 32-stage
       restoring divider
     - 45
   * - ``bmj_cc_dctcp``
     - alpha
     - a 17-stage restoring divider for the marked fraction
     - 19

We ask for a computation by raising a request flag in the congestion bank
value that ``bmj_cc`` writes, and the engine takes its operands from that same
write at W. Each flag lives for one write, because ``bmj_cc`` clears every flag
in the next write it makes. ``bmj_cc_side`` pads the engines to 45 cycles and
returns one result per request, tagged with the connection and incarnation.
The result must come back as an event of that connection, so that the
receive compute writes it through the result inputs of ``bmj_cc`` like any
other bank change. A generation count in the bank drops a K or target that a
newer loss has overtaken. An ACK that arrives before its result simply uses
the older values, which is why the rules in the interface specification say
that results take effect from the next event. DCTCP counts marked bytes from
the ECE flag of each ACK of new data, which the receive compute hands to
``bmj_cc`` with the rest of its congestion request.

The DCTCP cut cannot wait for a side engine, because the transmit event that
follows the ECE ACK must already see the smaller cwnd. ``bmj_cc_dctcp_cut``
forms cwnd × (1 - alpha / 2) in X1 of every receive event from the top 8 bits
of alpha, as a sum of 8 right shifts of cwnd, and ``bmj_cc`` applies it in X2
of the ACK. For example, with cwnd at 20,000 bytes and alpha at 0.75 (bits
1100 0000), the cut is 20,000 / 4 + 20,000 / 8 = 7,500 bytes and cwnd becomes
12,500. Dropping the low bits of alpha keeps the cut below the exact one by
less than cwnd / 512.

The RTO update of RFC 6298 would put six carry chains behind each other in
X2. The receive compute forms the new SRTT and RTTVAR in X1 instead
(``rtt_estimate`` in ``bmj_cc_pkg``), since the sample and the bank are both
known there. Each outcome is one sum of the bank fields and the sample, and
the sign of the error picks the RTTVAR step, so X1 has the sample's chain and
one more. ``bmj_cc`` takes the two values registered, and the RTO and the
compares of its clamp are sums of their own, so X2 has one chain for it.

The same pattern keeps other compares off the end of a sum or a pick. The
placement end of a segment is the smaller of its data end and the posted
edge. ``RCV.NXT`` is compared with both candidates in F, and
``bmj_rx_tcp_seg`` compares every held range with both and forms the placed
lengths beside every held range, so the pick of the end and of the lowest
overlapped range only selects among finished results. In CUBIC, the compares of the grown W_est with cwnd and
W_cubic are sums of their own beside the growth. The send limit (``SND.UNA`` plus the smaller of the
window and cwnd with its limited-transmit extra) is likewise formed as the
two ends and their compare from cwnd at once.

The results wait in a FIFO of 64 entries in ``bmj_top`` and enter
``bmj_ctx`` on their own port (``EV_CC`` events carrying a ``cc_result_t``).
A result event needs no queue space, runs only ``bmj_cc`` and raises no new
request, so results cannot feed themselves. Only receive events outrank
results. A burst of receive events lasts at most about 64 cycles (the 32
frame slots of the receive FIFO draining at one per cycle while bunched
frames keep arriving), and the engines return at most one result per cycle,
so the FIFO cannot fill. The assertion ``a_cc_result_kept`` at the top checks
this in simulation, and a result that found the FIFO full would be lost, which
only leaves the connection on its older values.

Two rumur models (``make model``) settled the details of this pipeline and
of the connection states. A RAM read in the same cycle as a write to that
word returns the old data, so forwarding covers W and the two write-back
cycles after it, bank by bank, each gated by its own write enable and by the
checksum squash. Events without a connection skip the hold and never write.
Only the head of a port can issue, so a held event is never overtaken by a
later event of its own port. The pipeline model keeps one bit per bank for
one connection and at most three events in flight, to stay under five
minutes. The connection models are described under Connections and timers.

Receive path
------------

``bmj_rx_parse`` captures the first 128 bytes of each frame and parses from
that register, so one parser serves both data widths. The checksum runs over
the whole frame as it streams, and its verdict is ready a fixed number of
cycles after the last beat. The frame is written into one 2 KB slot of the
receive frame buffer (32 slots), and a frame that finds no free slot is
dropped at its first beat and counted.

The lookup keeps each connection's 4-tuple in one of four ways of a cuckoo
hash, or in the 32-entry overflow CAM. Way w is indexed by the CRC-32C of the
tuple rotated left by w quarters of its 289 bits (0, 72, 144 and 216 bits),
folded to the index width. A CRC from any seed is one linear map of its input
plus a constant, so with the seeds alone two tuples that shared an index in
one way would share it in all four, and no kick could part them. With the
rotations the index bits of the four ways are linearly independent over the
address and port bits of an IPv4 tuple on both builds, and N_CONN random
tuples all go into the ways (``lookup_capacity`` and ``lookup_capacity_large``
in ``make test``). An insert that finds its four slots taken moves one of
their keys to another way, up to 16 times, before the homeless key takes a
CAM entry. Each way rotates by wiring alone, so the hash stays one parity tree
per index bit.

Every latency on this path is fixed. The parsed segment reaches the lookup
6 cycles after the last beat, and the receive event leaves the lookup 6
cycles later, stamped with the cycle of the last beat. The event waits in a
FIFO with one entry per frame slot, so it cannot overflow. At wire timing two
minimum frames are 3 or 4 cycles apart, which the three-cycle distance of the
interlock never delays.

The event issues before its checksum verdict is known. The verdict joins at
W, where a failed segment's writes are dropped, and its ACK and placement
never leave, because they leave only from W. This is how the ACK is built in
parallel with checksum verification and discarded on failure (the same
paper, section 3.2.2).

The receive compute checks acceptance with 32-bit serial arithmetic, PAWS,
and RST and SYN in the window, then processes the ACK and the out-of-order
list. Bytes below ``RCV.NXT`` and past the posted receive space are trimmed.
An in-order segment is placed whole, and ``RCV.NXT`` moves to its end or to
the end of a held range that reaches past it. Held bytes that the segment
overlaps are written to the host buffer a second time with the same data.
That is safe because they lie above the in-order edge, and the ``RECV``
completion that covers them waits for this segment's writes. An
out-of-order segment places only its bytes outside the one held range it
overlaps. It is not taken when those bytes would form two pieces or when it
overlaps two ranges. For example, with 6000 to 7000 held, a segment from 6500
to 7500 places 7000 to 7500, and the held range grows to 6000 to 7500.

``bmj_rx_place`` keeps up to ``N_RING`` posted buffers per connection in one
wide RAM word, each with its starting sequence number, so the buffers that a
segment touches are found by parallel compares. It splits a segment at buffer
boundaries, writes each piece by DMA, and reports the in-order edge only
after the write responses of all data below it have arrived. The frame slot
does not wait for those responses. ``bmj_dma_wr`` reports each request once
it has read the request's last beat out of the frame buffer, and the slot is
freed on that report for the last piece. A slot is then held through the
pipeline and the DMA queue rather than for the memory's write latency. The connection and edge of each frame wait in a
queue until its last write response, which also brings back any write error.

A FIN takes a sequence number but no byte, so the receive compute hands the
placement the FIN's own sequence number as the edge and marks the command.
The ``STATE`` entry with value 0 = 1 is written by the placement rather than
by the receive compute, because only the placement knows when the data below
the FIN has been reported. The FIN's record reaches the ring behind the
records of every frame before it, and a FIN without data queues a bare
record that waits for no write response. The ring word then holds a pending
FIN beside the pending ``RECV`` report, and the completion pass writes the
``RECV`` entry first and the ``STATE`` entry on the connection's next pass
through the pending list. For example, 600 bytes from sequence number S
with a FIN give a ``RECV`` entry with value 0 = S + 600, the FIN's own
sequence number, and then the ``STATE`` entry, so a host that ends the
stream on that entry has every byte. The
close barrier waits for the edge records as well as the write responses, so
a FIN whose data is still being written is in the ring word before the
barrier drops the buffers. Its ``STATE`` entry is therefore also ahead of the
``ABORTED`` entry and of the closing ``STATE`` entry.

The ``STATE`` entry with value 0 = 3 is written by the ring as well, so a
listener whose host does not read its completion ring fills ring words and
not the shared completion store. The event that establishes the connection
marks its ring message as established and adds the negotiated options. When
a SYN-ACK opens the ring again, the same message does both. The ring word
keeps a pending flag and the options, and the completion pass writes this
entry before any other entry of the word. A placement never passes a post
waiting in the post queue, so a FIN taken by the establishing event is
reported after it, and the closing ``STATE`` entry follows it as it follows
the other reports.

The ring is the one place that decides whether a ``POST_RECV`` is taken, in
the same way as ``bmj_tx_build`` decides for sends. The allocating event opens
the ring from W with the incarnation, the queue pair and ``RCV.NXT``. Dispatch
then offers each buffer to ``bmj_rx_place`` before anything else happens, and
the ring reserves an entry or refuses with ``RING_FULL`` (every entry posted or
reserved) or ``UNKNOWN_CONN`` (no open ring of that incarnation). An offer
waits a cycle in a register before it reads the ring word, so the ring's read
address comes from registers only, and the register takes the next offer in
the cycle the waiting one reads. Offers of different connections are still
taken one per cycle. A refused buffer completes at once from dispatch and
never reaches the pipeline. An accepted one becomes the ``POST_RECV`` event,
whose receive compute widens the posted edge, writes the ``CMD`` completion
and fills the reserved entry from W with the buffer's starting sequence. So
the window is widened exactly for the buffers that have a ring entry. A
reservation whose event finds the connection gone is dropped by the close
barrier, which reports only filled buffers.

ACKs
----

An ACK that is due when its receive event reaches W is built in that event.
The transmit compute hands the header fields to the pure-ACK lane, which adds
the checksum and starts the first beat exactly 40 cycles after the segment's
last-beat stamp. Lane ACKs keep their own event's fields and leave in event
order, so with the transmitter idle every in-order segment gets its own ACK
at that one count, whatever its payload length and options. The mux may pick
a due lane ACK during the last two beats of the frame before it, which lets
the ACKs of back-to-back segments follow each other without a gap.

A data segment waits about a microsecond for its payload, and a window update
or a newer ACK can leave in the meantime. Data segments, FINs and
control-class frames therefore take their ACK fields when they leave rather
than when they are built. The receive compute keeps the connection's ACK state
(ACK number, window field, ``TSecr`` and ECE) in the receive bank with an
8-bit version, bumps the version whenever one of these fields changes, and
sends the new state from W to ``bmj_tx_build``. Events that send no frame
count too, such as a ``POST_RECV`` that widens the window. A squashed event
sends nothing.

The window field is the posted edge minus ``RCV.NXT``, shifted right by the
window scale and rounded down, or one unit when that gives zero while some
posted space is free. It depends on the current state only, so
``bmj_rx_tcp_wnd`` forms it in X2 from the state that X1 registered, and the
transmit compute reads it in the same stage as before. The right edge
can fall back by less than one unit as ``RCV.NXT`` advances, which RFC 7323
section 2.4 allows, and it passes the posted edge only by the one-unit
minimum. For example, at scale 7 with 3,000 bytes posted, the window is 23
units and the right edge lies 2,944 bytes out. After 1,000 bytes arrive the
window is 15 units, and the right edge (2,920 bytes past the old ``RCV.NXT``)
has fallen back by 24 bytes.

The peer may already have sent up to that older edge, so the acceptance test
takes segments that start less than one unit past the right edge, as the
interface specification gives it. ``bmj_ctx`` forms this compare in F from the
forwarded receive state and template, beside the segment's own sums
(``rx_pre_bank``), so X1 only adds a registered bit to its acceptance.

``bmj_tx_build`` keeps the newest ACK state of every connection that has a
frame waiting anywhere on the transmit side, in a table of 48 entries that is
searched in parallel (``bmj_tx_build_acks``). A frame takes a reference on
its connection's entry in the cycle its command or ACK request leaves W, and
the entry is allocated then if the connection has none. The reference is
returned when the frame leaves or is dropped. The next event of the same
connection reaches W at least three cycles later, so its ACK state always
finds the entry, and an assertion checks this. At most 41 frames can wait (16
queued commands, 16 store slots, 8 lane entries and the lane's input
register), so the table cannot fill.

.. list-table:: ACK state table entry
   :header-rows: 1

   * - field
     - contents
   * - key
     - connection and incarnation
   * - references
     - frames of the connection still waiting
   * - newest
     - version, ACK number, window, ``TSecr`` and ECE of the last ACK state
   * - held
     - the state of a CE-change ACK that has not left yet
   * - last sent
     - the newest version and the highest ACK number that left

A frame is committed when the mux picks it. A data segment, FIN, control
segment or required reply then takes its entry's state: the ACK number,
window, ECE bit and ``TSecr`` are rewritten in the header, the TCP checksum is
updated incrementally (RFC 1624) over two pipeline stages, and the version it
carries becomes the last sent. A lane ACK is dropped at the head of the lane
once a frame that left carried the same or a newer version. A duplicate ACK
is dropped only once a frame with a higher ACK number left, and otherwise
keeps its own ACK number and SACK blocks, because a peer counts only dataless
ACKs as duplicates. Replies that a received segment requires are marked
``required``: the reply to an unacceptable or old segment, to a window or
keepalive probe, and a challenge ACK. They are never dropped and leave with
the newest state, like a segment.

A full lane turns an ACK into a control request to ``bmj_tx_sched``. An
ordinary ACK sets the connection's ACK bit, which merges it with the other
ACKs waiting there, because the newest state covers them. A required reply
adds one to a count in the connection's control bits instead (``dupacks``),
and each control grant takes one from it, so every required reply leaves as
a control segment of its own, with the newest state. The count is 7 bits wide
and saturates at 127, so the replies of one connection past 127 waiting there
merge like ordinary ACKs.

A patched frame keeps the SACK blocks it was built with. The header builder
hands the segment store and the lane the lowest left edge of those blocks
and the checksum change that writes the whole SACK option as ``NOP``
options. When the new ACK number reaches that edge, the patch writes the
``NOP`` options and adds the change to the checksum, so a block that the
new ACK number covers never reaches the peer, where it would read as a
D-SACK (RFC 2883). The frame keeps its length, and the blocks still held are
reported by the pure ACKs that the receive compute sends when they change.

The entry also follows the connection's send edge on the wire, because a
pure ACK or control segment that overtakes new data waiting for its payload
must not carry a sequence number past that data. New data of a connection
leaves in sequence order, so the edge is the start of the oldest new segment
still waiting, and the end of the last one that left once none waits. A
dataless frame takes the edge as its sequence number at the pick. Until the
entry has seen new data, the ``SND.NXT`` it was built with is already on the
wire. For example, with 1,000 bytes at 5,000 waiting for their read, an ACK
built with ``SND.NXT`` at 6,000 leaves with 5,000, and one that leaves after the
data leaves with 6,000. Zero-window probes keep ``SND.UNA`` - 1. Every frame
with timestamps also takes ``TSval`` from the timestamp clock at the pick, so a
data segment built before a pure ACK cannot leave after it with an older
``TSval``.

Lane ACKs that keep their own fields skip the two patch stages. Their sequence
number, ``TSval`` and checksum are rewritten in the header register while the
first beat leaves, which is possible because the TCP header starts past the
first beat in both builds, so the 40-cycle count holds.

A segment loads and patches its header in a stage of its own beside the
frame that is streaming. The mux may pick the next control or data segment
into the stage during the last three beats of the frame before it (not in the
cycle its last beat leaves), and the segment takes the output over with that
last beat, so its first beat follows at once. With the MAC taking every beat
the pick still comes five cycles before the first beat, as from idle. While a
frame streams, a choice of a lane or raw frame picks nothing and waits for the
boundary, and a lane ACK that falls due behind a staged segment leaves after
it, so frames leave in the order they were picked. We need the stage because
a block receiving at line rate sends an ACK after nearly every segment, and a
66-byte ACK holds the wire for 3.5 cycles, less than the five cycles a segment
takes from its pick to its first beat, so without the stage the wire would
wait for the segment after every such ACK.

Two kinds of frame are never patched. SYN and SYN-ACK segments carry their
own unscaled window and ECN setup flags (RFC 7323 section 2.2). An ACK state
with ``hold`` set belongs to the ACK that DCTCP sends at a change of CE state
(RFC 8257 section 3.2). That ACK keeps its own fields, and until it has left,
the other frames of the connection are patched with the held state instead of
a newer one.

Header fields split into a per-connection template written at establishment
and per-segment fields computed in hardware, and the payload checksum
accumulated during the DMA fetch, follow the paper (section 3.2.1).

ECN
---

The ECE bit of the ACK state is the one ECN field of the receive bank
(``ece_pending``). ``bmj_rx_tcp_ecn`` sits beside the event decision in X1
and looks at each receive event of an ECN connection that is acceptable, in a
synchronized state and carries data. For NewReno and CUBIC a CE mark sets the
bit and a CWR without CE clears it. For DCTCP the bit copies the CE mark of
every such segment, and when it changes we force an immediate ACK and clear
any delayed-ACK debt, so the bytes owed are reported with the new state in
the same ACK. That ACK goes out with ``hold`` set, so no frame of the
connection that leaves before it carries a later ECE. The bit changes the
ACK state like any other field, so it bumps the version and reaches
``bmj_tx_build`` with the state. The transmit compute also copies the bit into
the flags of every segment it builds except a SYN or SYN-ACK, because a
segment whose event sends no ACK state, the state being unchanged, makes the
connection's table entry from its own fields.

As a sender, ``bmj_cc`` cuts cwnd on ECE. NewReno and CUBIC take their loss
rule, and DCTCP its alpha cut. NewReno and CUBIC keep the flight left at their
last reduction in the fields of the DCTCP observation window, which they do
not otherwise use, and a loss starts that window too. CWR has to leave on the
first new data after a cut, but the congestion bank belongs to the receive
compute and the transmit state to the transmit compute. We therefore count
cuts in the congestion bank (``ece_cuts``) and the cuts already echoed in the
transmit state (``cwr_cuts``). The transmit compute sets CWR on new data while
the two differ and copies the count when it does. The counts are 2 bits wide,
which is enough because DCTCP can cut at most twice before new data leaves
and NewReno and CUBIC only once.

On the transmit side the ECN field of the IP header is set where the header
request is formed. A segment command with ``new_data`` and a payload on an
ECN connection gets ECT(0), and every other frame, lane ACKs included, gets
Not-ECT. The IPv4 header checksum is summed after that, so it needs no
patch.

Transmit path
-------------

``bmj_tx_sched`` keeps a small table per connection (send limit, end of
queued data, next sequence, deficit, list membership, pending control bits,
pacing rate and ideal departure) that messages keep current. A connection may send new data while it has queued
data below its send limit ``SND.UNA`` + min(cwnd, scaled window), or while it
has retransmission work. Control segments go first, raw frames next, and
data last, by deficit round robin among connections. The scheduler's view is
only a hint, and the TX event decides what is sent. When the event finds
nothing, it reports the connection ineligible together with the values it
used, and the scheduler clears eligibility only if those still match, so a
send that arrived in between is never lost.

The scheduler is split along its pipeline. ``bmj_tx_sched_front`` holds the
input queues and picks one operation per cycle (a message, a list pop, a
calendar release or the close barrier). The table read-modify-write and the
eligibility decision stay in ``bmj_tx_sched``, and ``bmj_tx_sched_apply``
applies a message, a calendar release or a barrier to the entry in S1.
Transmit feedback takes one more stage (S1b) before S2, because its pacing
step is the wire bytes S1 works out times the connection's rate. S1b forms it
as two 16 by 16 products, which S2 adds to the ideal departure. The front
picks nothing in the cycle after it picks feedback, so S1b and S1 never hand
S2 an operation in the same cycle, and the forwarding from S2 and S3 still
covers every operation in flight.
``bmj_tx_sched_round`` holds the control list and the two deficit round robin
rounds, ``bmj_tx_sched_cal`` the calendar, and ``bmj_tx_sched_resv`` the wire
bookings in front of the grant output, with the paced grants waiting in
``bmj_tx_sched_paced``.

Pacing
~~~~~~

Every grant, raw frame and frame booked again takes the port for exactly its
wire time (frame, FCS, preamble and gap) from a single end pointer, so the
bookings follow one another in start order. The wire time per byte and the
other figures of the line rate are functions of ``DATA_W`` in
``bmj_tx_sched_pkg`` (``wire_q16_per_byte``, ``pace_paced_extra_ns``,
``pace_return_ahead_ns``, ``pace_starve_ns`` and ``pace_credit_ns``), and
``bmj_top`` hands ``DATA_W`` to the scheduler, so the small build books at 25 Gb/s and the large one at 100 Gb/s. A data grant books its own
frame: the scheduler table keeps each connection's header length and full
segment payload, which the transmit compute sends with ``SM_INIT`` (from the
offload parameters) and with every grant's feedback (from the template). The
feedback also carries the payload and header length of the segment it built,
and that frame's wire length is the pacing step, formed in one add on the
way into S1. Control and unpaced grants book
at the later of now plus ``PACE_LEAD`` and that end, and only while the end
is no more than ``PACE_LEAD`` plus 32 ns ahead, as at their pop. A paced
booking made while such a grant was on its way from the pop can move the end
up to a frame further, and without that wait the grant would book behind it
on the departure of a paced connection that the calendar was about to
release. A paced connection is released by the calendar when its ideal
departure is the paced lead (``PACE_LEAD`` plus 192 ns on the large build,
576 ns on the small one) away, goes to a list
of its own that takes turns with the data round, and its grant waits in
``bmj_tx_sched_resv`` until the next control, raw or unpaced frame would no
longer fit before its ideal departure with 16 ns to spare. It then books at
the later of its ideal departure, the end and now plus ``PACE_LEAD``. The
extra 192 ns (576 ns) exceed a standard frame, a calendar slot and the 32 ns
pop margin, so an unpaced booking of a standard frame never lands on a paced
departure whose connection the calendar has not released yet (review case Q4).

By the rule above, every paced grant leaves idle the gap in front of it that
the next frame no longer fits in. Beside an unpaced backlog that is one gap
at every paced booking, and beside dense paced load, such as one connection
above about half the line or two at 40 Gb/s, no standard frame fits between
paced frames at all, so unpaced data would get in only through the wait
bound (review case R1). The grant therefore yields the gap, whichever
booking lies before it. When unpaced data is next, the waiting paced grant is
not counted ready, and the unpaced grant books across its ideal departure.
Unpaced data is next when no raw request or control connection waits and
either the head grant is unpaced data of at most a standard frame, or no
grant is at the head and a data connection is listed in either round
(``o_data_waiting`` of ``bmj_tx_sched_round``) or was popped in the last two
cycles. Either round counts, because the next round opens only once every
grant of the running one is back, and with two unpaced connections the yield
would otherwise miss the gap left after both have booked
(``tx_sched_bulk_30``). Once the unpaced booking has moved the end past the
ideal departure, the paced grant is due at once and books ahead of the next
unpaced one, so a segment is delayed by at most that one frame. The paced
grants behind it book at once too, and the next yield comes only when a
paced grant lies ahead of the end again, so no paced segment is delayed by
more than one unpaced frame beyond what the paced frames before it explain.
Ideal departures are left alone, so the connections catch up. Beside one
unpaced backlog, a 60 Gb/s connection then sends three segments for every two
unpaced frames, two connections at 40 Gb/s send four between them for every
unpaced frame, and the line is full (``tx_sched_bulk_60``,
``tx_sched_bulk_2x40``, ``tx_sched_bulk_3x25`` and
``tx_sched_bulk_small_2x10``). Gaps in which a frame fits are filled as
before. An unpaced frame longer than a standard frame does not take a gap,
so beside dense paced load jumbo unpaced data still gets in only through the
wait bound.

With every gap yielded the bookings leave the wire no slack. A segment built
later than its booking, or a raw frame sent early in the place of a segment
that gave its booking up, then delays every frame booked after it, and
nothing would let the wire catch up, so the paced connections would fall
behind until the credit cut their rates. The bookings therefore watch the
starts the mux reports (``i_started_ns`` against the time, in
``start_lag_r``), and for about one wait bound after a frame is picked more
than the lane allowance (8 ns) after its booked start no paced grant yields
(``wire_late_r``). The gaps left idle then take the lag up. Frames on time
are picked up to 15 ns before their start.

The yield clears the limit the gap is compared with, so it runs beside the
wire time of the next frame and stays off the path through the gap. It reads
only the head grant and the list flags, with no compare against the paced
grant. The path through the gap is shorter too, because the gap is formed
against the booked end and against now plus ``PACE_LEAD`` at once and the
choice of the horizon then only selects, rather than the gap being
subtracted from the chosen horizon.
The hand-back of the latest booking's wire time no longer waits on the
booking choice either. No booking is made in a cycle that hands wire time
back, and the booking waits a cycle instead, so the choice no longer feeds
the booked end (``res_end_r``). These changes have not been through
``make synth``.

The booking choice is a priority order of five rows (paced due, starvation,
control, raw or rebooked, unpaced), written in ``bmj_tx_sched_resv`` as one
named condition per row and given as a table in the specification. A paced
grant goes first however late it is. The others are protected by a wait
bound only. Each of them keeps the time it began to wait, on a clock
(``held_r``) that stops while the grant output holds a grant the builder has
not taken, because a full builder holds every grant alike. A raw request
starts its wait at its booking request, the control list when it stops
being empty, and the unpaced list when it stops being empty and at each of
its pops. A popped grant carries its list's start to the head, two cycles
later, so the wait is not restarted by the pop latency. Once any wait passes
the bound (``pace_starve_ns``), ``starve_r`` (registered a cycle ahead of the
choice) holds paced grants back, and control and unpaced grants may pop and
book up to the paced lead ahead, so the others get in about one bound after
they begin to wait. The bound is eight standard frames at the build's line
rate, rounded up (1,024 ns on the large build, 4,096 ns on the small one).
Through it an unpaced backlog gets about one frame per bound whatever the
paced rates, so at 1,024 ns the small build's backlog would take about a
third of its line and paced connections below the line rate would lose
theirs. The first cycle of each stretch of ``starve_r`` in which a paced
grant is ready pulses ``o_starve_event``, which counts in global counter 25.

The departures of the three kinds of booking (a paced grant, a raw frame or
frame booked again, and a control or unpaced grant) are each formed as the
later of their floor and the end beside the choice, so the choice only
selects one into ``book_depart_r`` and no subtract follows it.

The paced grants waiting for their booking sit in eight flop slots of
``bmj_tx_sched_paced``, and the one with the earliest ideal departure books
first. A tree of seven compares over the low 24 bits of the ideal
nanoseconds picks it a cycle ahead, which is safe because bookings are at
least two cycles apart. The order matters when departures collide. A
connection that fell behind comes back from its grant loop with an ideal
departure earlier than those already waiting, and in first-in order it would
lose a turn to each of them. In ``tx_sched_pace`` a 60 Gb/s connection
beside 28.8 Gb/s of other paced load and about 3 Gb/s of unpaced, control and
raw frames falls behind after such collisions and catches up within the
credit. The worst departure there lies 855 ns past its ideal time.

The mux asks for a booking for the raw frame at the head of the raw queue
(``i_raw_book_valid``, ``i_raw_book_len``, ``o_raw_book_ready``,
``o_raw_book_depart_ns``), with the length from its submission entry, and
for a control segment or raw frame that gave its booking up. The request is a
single cycle. The scheduler holds it with its wire time and answers with
``o_raw_book_ready`` and the departure from its booking register a cycle
after it books. Until then the mux sends no other
request and does not pick the frame that asked, so every booking has its
frame. Such a booking
starts no sooner than now plus 32 ns, so the mux sees it before it starts,
and is taken while the wire is booked no more than the paced lead ahead. A
control segment that gave its booking up holds the control queue until it
starts, so its new booking must not wait until paced bookings fall back to
the unpaced lead. Pure ACKs and RSTs of the ACK lane are not booked, but each pushes the
end by its wire time when it starts, so later bookings leave it room.

The bookings not yet started wait in a ring of 32 in ``bmj_tx_sched_resv``,
in start order, and leave it when the mux reports their frame started
(``i_started_valid``, ``i_started_ns``) or 5 ns after their start. The mux sees
the two earliest (``o_next_resv_*``, ``o_after_resv_*``), the earliest
protected one (``o_prot_resv_*``), where protected means paced, control, raw
or booked again, and the earliest control or raw one (``o_ctrl_raw_resv_*``),
frames booked again included. The output gate (``bmj_tx_gate``) has one
instance per candidate (control head, data head, booked raw frame and lane
head):

* A booked frame starts at its booked start.
* A control segment or raw frame may start early if it ends before the
  earliest booking not yet started other than its own.
* An unpaced data segment may start whenever it ends before the earliest
  control or raw booking. Data grants book in the order they enter the data
  queue, so every data booking not yet started is the head's own or one of a
  segment behind it. A head that starts no later than its booking ends before
  the next data booking, and one that is late simply takes the time booked
  for the segments queued behind it. A data segment is never booked again.
* A paced segment never starts early. One that was ready keeps its booking
  even if the mux is still busy at its start. One that is not ready 5 ns after
  its start gives its booking up and from then on is gated like a late
  unpaced segment.
* A lane frame starts while the wire, as the mux tracks it from the frames it
  picked, runs at most 8 ns past the earliest protected booking once the
  frame has ended. Any gap on the wire clears that lag.

Early frames go in the order control, raw, data. A later kind waits for an
earlier one only until that one's gate has given its verdict, because a raw
frame can sit at the mux for up to the paced lead waiting for its booking,
and the data queue must be able to use the time in front of it.

Because grants are booked, paced load cannot crowd out control, raw or
unpaced data (review case R1). Beside paced load at the line rate or above
they get in through the wait bound, about one bound after they begin to
wait.

A paced connection's ideal departure is nanoseconds with 16 fractional bits.
When a grant comes back charged, the ideal time advances by the wire length
of the frame it built times the rate, and the connection is filed in the calendar by its new ideal time. The calendar
is a ring of 2,048 slots of 16 ns (about 33 µs). Each slot is the head of a
singly linked list of connection IDs, kept in two copies of a slot-head RAM
(one for inserts, one for the walk), a link RAM indexed by connection, and a
valid bit per slot in flops. An insert reads the slot head and links the
connection in front of it, one per cycle. The walk follows the time plus
the paced lead and hands every connection of a slot to the table pipeline as
a calendar release, after which the connection joins the paced list.

The work is bounded per slot. The walk spends two cycles on the slot head and
one cycle per connection it releases, and one slot passes every 7.7 cycles,
so it keeps pace with up to five connections per slot and runs behind, then
catches up, in a denser slot. An insert closer than four slots to the walk is
filed four slots ahead of it instead, because the walk could pass a nearer
slot while the insert is in flight. Such a connection is released up to 80 ns
late, which the lead absorbs. Only the walk feeds the release FIFO, and it
stops while the FIFO is nearly full, so the FIFO cannot overflow. A departure past the ring is filed in the slot just behind the walk,
comes round one revolution later, and is filed again. So a 0.2 Gb/s
connection costs one extra operation every 33 µs.

Two things keep the bookings near real time. The pipeline pops a control
or data connection only while the wire is booked no more than ``PACE_LEAD``
plus 32 ns ahead and no such grant is waiting for its booking, so bookings
run at most one frame past that. A connection that had nothing it could send
has its ideal time raised to at least now plus the paced lead when it becomes
eligible again, so it never bursts (review case R5). At every grant the ideal
time is also raised to at least now plus the paced lead minus the credit
(``pace_credit_ns``, 1,024 ns on the large build and 4,096 ns on the small
one), so a connection that fell behind catches up by about eight standard
frames at most (Q3).
With 512 ns, the collisions of ``tx_sched_pace`` put its 60 Gb/s connection
past the floor often enough to lose 0.56% of its rate. A
connection whose ideal time is already due when it becomes eligible skips the
calendar, whose nearest slot lies four slots ahead of the walk.

Pacing times are 40-bit nanoseconds and wrap about every 18 minutes, and the
time base after reset can be anywhere in that range. We therefore compare two
times by the sign of their difference, which is only right while they lie
within 2\ :sup:`39` ns of each other. The booked end starts at the time of
reset and is pulled up to the current time whenever it falls behind. It is
also set back to the current time when it reads 2\ :sup:`17` ns or more
ahead, which bookings cannot reach and which means the time input stepped
back. A new connection starts with its ideal time at now plus the lead. An idle
connection keeps its ideal time, so one idle for minutes could read as far
ahead. Because an idle connection's ideal time is never more than one step
(about 26 ms at the slowest rate) past the lead, one that reads 2\ :sup:`26`
ns ahead or more is raised like one in the past.

For a new colleague, here is an example. A connection paced at 10 Gb/s has
an interval of 800 ps per byte, which converts to 52,428 (0.79999 ns per byte
in Q16). A full segment of 1,448 bytes counts 1,538 wire bytes, so its ideal
time advances by 1,230.4 ns. If another frame is booked until 30 ns after the
ideal time, the segment departs 30 ns late, but the next ideal time is still
1,230.4 ns after the last one.

A candidate brings its wire time in nanoseconds with 16 fractional bits.
``bmj_tx_build_seg`` writes it into the slot a cycle after the slot fills,
long before the header is built, and ``bmj_tx_build_lane`` with the lane
entry's length, so no gate multiplies. The gate registers the earliest wire
start (the later of the wire free time and now plus its look) a cycle ahead,
and each test of the verdict is then one three-operand sum whose sign decides
it, for example the next booking less that start less the wire time. The
verdict is registered once and names the candidate it was worked out for. The
mux presents the next candidate as soon as it picks a frame, so the verdict
is ready a cycle later, well before the frame being sent ends, and
back-to-back frames leave without an idle cycle. The raw head's wire time is
registered from its length, which stays put while its booking is made. The
verdict is two cycles old, and a segment's first beat leaves five cycles
after its pick, a lane frame's three and a raw frame's two, so each gate
looks that far ahead (15, 10 and 8 ns). Segments marked for
dropping are picked at once and report their booking as started.

.. list-table:: ``bmj_tx_gate`` ports
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``i_time_ns``
     - 64
     - the block's time input
   * - ``i_next_valid``, ``i_next_ns``, ``i_after_valid``, ``i_after_ns``
     - 1, 40, 1, 40
     - the two earliest bookings not yet started, or the earliest protected
       one alone for the data and lane gates
   * - ``i_wire_free``
     - 56
     - when the wire frees, in nanoseconds with 16 fractional bits, as the mux
       tracks it
   * - ``i_cand_valid``, ``i_cand_tag``
     - 1, 8
     - a candidate is presented, and its slot
   * - ``i_cand_wire_q16``
     - 32
     - its wire time (frame, FCS, preamble and gap) in nanoseconds with 16
       fractional bits
   * - ``i_cand_lane``, ``i_cand_paced``
     - 1, 1
     - it is a lane frame, or a paced segment
   * - ``i_cand_start_ns``
     - 40
     - its booked start
   * - ``o_at_start``, ``o_early_ok``, ``o_lane_ok``, ``o_given_up``
     - 1 each
     - its booked start has come, it may start early, a lane frame may
       start, its booking is 5 ns past
   * - ``o_settled``
     - 1
     - the verdicts above are of the candidate now presented, so the mux may
       let a later kind of frame go early past one that does not fit

``bmj_tx_build`` owns the send rings, which map sequence numbers to host
addresses. Data stays in host memory until acknowledged, and a retransmission
is fetched again from there. Payload is fetched by DMA straight into a
segment-store slot reserved when the read is issued, the checksum accumulates
as the data arrives, and it is folded into the header when the last beat
lands. A send completes only when every byte is acknowledged and no fetch of
its buffer is outstanding, so the host never reuses a buffer that a
retransmission is still reading.

The store has 16 slots of 9,216 bytes (288 beats of 256 bits). One slot holds
the longest frame the MSS range allows, 78 header bytes with VLAN and IPv6
and a 9,000-byte segment, so a jumbo segment takes one slot like any other
and streams at one beat per cycle. Slots are not shared between frames, so
the store keeps its 16 frames of any size in flight.

Retransmission is never a rewind of ``SND.NXT``. The receive compute starts a
new recovery epoch on fast retransmit or RTO, and the transmit compute resets
its retransmission frontier to ``SND.UNA`` when it sees the new epoch, then
sends holes before new data.

The transmit compute finds the hole bounds, the room under the send limit and
the data available in X1, and sizes the segment in X2. X1 places every SACKed
range against both frontier candidates (``SND.UNA`` and the stored frontier)
and picks after. SMSS is formed once from the template MSS less the timestamp
option and enters every sum as one 16-bit operand, so the MSS bits drive one
subtract rather than every sum. X1 registers both send-limit candidates with
the window compare, and X2 picks one before its compares. A segment
length is the least of a few bounds measured from the segment start. Wherever
a length counts, each bound lies within 2^31 above the start, so X2 compares
the bounds with each other directly and tests each against the start plus
SMSS with the sign of one three-operand sum. The next ``SND.NXT`` or frontier
is then picked from values already at hand (the hole end, the send limit, the
end of the data or the FIN plus one) or from the start plus SMSS, which is
summed beside the compares. For example, new data with 3,000 bytes of room,
800 bytes queued and an SMSS of 1,448 takes 800 bytes, and the next
``SND.NXT`` is the end of the queued data with no add after the choice.

Loss recovery
~~~~~~~~~~~~~

The SACK scoreboard is four ranges in the receive-state bank, and the rules
it follows are in the interface specification. Four ranges cover what a
peer reports in one ACK, and a loss pattern with more holes than that
degrades to the oldest ranges being forgotten, which only makes the block
retransmit data the peer already holds. The cost is 260 bits of ranges and
97 bits of summary per connection (2.9 Mbit in the large build), in the same
bank words, so the scoreboard needs no RAM or port of its own.

RFC 6675 needs, for a hole, the SACKed bytes above it (IsLost), and for pipe
the lost and SACKed byte counts. A search over the ranges in the transmit
event would put a sort and a sum behind each other in one stage, so we split
the work. The receive event that rebuilds the scoreboard also computes its
loss summary in ``bmj_rx_tcp_sack``: the SACKed total, the lost edge (every
hole below it is lost, because IsLost only grows towards ``SND.UNA``) and the
unSACKed bytes below that edge. In X1 it takes, for all eight candidate ranges
(the ACK's blocks and the held ranges) at once, the length from the new
``SND.UNA``, the gap above it and every pairwise order of left edges. Every
difference is formed from both candidates of the new ``SND.UNA``, and the clip
only picks among them. The lengths are registered already masked by the kept
ranges. In X2 each candidate's SACKed bytes at and above it, and its unSACKed
bytes below it, are masked sums with one carry chain each, and the byte
threshold is one more operand of the first sum, so its sign is the compare.
The summary is written with the scoreboard, so the next event of the
connection reads it from the bank like any other field and no forwarding of
its own is needed.

A duplicate ACK starts a recovery when its own scoreboard makes ``SND.UNA``
lost, and that is known only in X2. X1 therefore marks a duplicate ACK that
could start one and plans the timer arm for it, and ``bmj_rx_tcp_wb`` applies
the start in X2 when ``bmj_rx_tcp_sack`` reports ``SND.UNA`` lost: the
recovery request to ``bmj_cc``, the recovery point, the new epoch, the timer
record and the ``SM_RTX`` message. The test for ``SND.UNA`` is one sum of the
kept lengths with the threshold folded in. Such an event carries no other
congestion request, so ``bmj_cc`` forms the bank value with the recovery
entered beside the one without it, and the send limit is formed both ways too.
The late start then only drives the last select before W. A duplicate ACK has
no other timer command, and ``a_lost_entry_timer_free`` checks that.

The undo of a spurious RTO keeps its record in two banks. X1 of the expiry
writes the ``TSval`` clock and a valid bit into the receive state, and
``bmj_cc`` writes pipe_prev, a compare of the flight with ssthresh, into the
congestion bank in X2 of the same event. The first ACK of new data compares
its ``TSecr`` with the record in X1, and ``bmj_cc`` sets ssthresh and cwnd in
X2, where the flight before the ACK is already one of the two values cwnd can
take. The receive compute counts its own copy of the ``TSval`` clock exactly
as the transmit compute does, so the record is the ``TSval`` of frames that
leave at the expiry. The frontier lives in the transmit state, so the undo
ends the RTO's recovery by clearing its valid bit. The transmit compute then
has no retransmission work, and the next recovery or RTO starts a new epoch,
which puts the frontier back at ``SND.UNA``.

The transmit event reads the scoreboard and the summary. ``bmj_tx_compute_sack``
places both frontier candidates (``SND.UNA`` and the stored frontier) among the
ranges in parallel in X1 and picks after, finds the hole above the frontier
and whether it ends at or below the lost edge, and the rescue range. Pipe
is SND.NXT - SND.UNA - SACKed - lost + (frontier - SND.UNA) - SACKed below
the frontier, and cwnd - pipe - SMSS is split so that X1 sums the terms known
from the banks and X2 adds the SACKed bytes below the frontier and takes the
sign. For example, with SMSS 1,000, 10,000 bytes in flight, ranges at 2,000
to 3,000 and 5,000 to 8,000, DupThresh 3 and the frontier at ``SND.UNA``,
the lost edge is 5,000 (3,000 bytes lie above the second hole, and the first
hole has 4,000 above it), 4,000 bytes are SACKed and 4,000 are lost, so pipe
is 2,000.

The X1 and X2 work of both modules is a tree of operands ahead of one carry
chain, except the choice of the lost edge in X2 of ``bmj_rx_tcp_sack``, which
follows its sums with a priority over eight candidates. The pipe terms in X1
sum the sequence numbers themselves into a sum and a carry word, and an
unsigned compare beside them adds 2^32 where ``SND.NXT`` - ``SND.UNA`` or the
frontier offset wraps. X1 also reduces the SACKed bytes below the frontier to
a sum and a carry word, so X2 adds four words for the sign of
cwnd - pipe - SMSS.

A close is a FIN mark at the end of queued data. The data class sends the FIN
on the segment that reaches it, under the same send limit and pacing, so a
FIN never overtakes data.

The send ring answers every ``SEND`` and ``CLOSE`` before dispatch takes the
next entry of that submission ring. It answers ``UNKNOWN_CONN`` when it holds
no live ring of that incarnation, ``WRONG_STATE`` once the FIN is marked and
``RING_FULL`` for a send with ``N_RING`` sends queued, and otherwise takes the
request. The FIN mark is a bit and one sequence number in the ring state, not
an entry, so a close is taken behind ``N_RING`` queued sends and has no
``SEND`` completion of its own.

Connections and timers
----------------------

Context IDs come from a free list. An allocating event runs both computes, so
every bank is written at its W, and the lookup insert is issued from that W.
No segment can reach the ID before its context is complete. A closed
connection frees its ID only after the close barrier, in which the timer,
``bmj_tx_sched``, ``bmj_tx_build``, ``bmj_rx_place`` and the lookup delete
each confirm that they hold nothing for it beyond completions owed to a
full completion ring, which are described below.

The closing ``STATE`` entry is written by ``bmj_conn`` at the end of the
barrier, not by the receive compute at W. The barrier is where
``bmj_tx_build`` and ``bmj_rx_place`` complete the remaining sends and buffers
with ``ABORTED``, so writing the entry after it keeps them ahead of it. In
``bmj_tx_build`` the barrier also drops every frame of the connection still
in the segment store except a RST. Only an ``ABORT`` or a keepalive timeout
puts a RST there, in the event that closes the connection, so that RST must
still leave. It carries its own header and no reference to the ACK state
table. The receive compute still decides the entry's status (``OK``, ``RESET`` or
``TIMEOUT``) and hands it over with the release, and a host ``ABORT`` owes a
``STATE`` entry with status ``OK`` after its ``CMD`` completion. A silent abort
of a failed insert owes none, because the host never got the handle. We also
wait until the completion queue of ``bmj_tx_build`` is empty, because that unit
acknowledges the barrier once its ``ABORTED`` entries are queued rather than
once they have left.

A ring word of ``bmj_rx_place`` can still owe reports when its barrier runs,
because the completion pass takes none for a queue pair whose completion list
is full. The placement then acknowledges the barrier at once and marks the
ack as owing. Once every unit has acknowledged and the completion queue of
``bmj_tx_build`` is empty, ``bmj_conn`` hands the placement the closing
report (its status, or no report for a silent abort) and goes on with the
next release. The ring word keeps that report as its last pending one, so
the closing ``STATE`` entry is written on the word's pass after every other
entry. The context ID returns to the free list once the completion store has
taken that entry, so the ID is never given out while its word still owes
reports. For example, when connection R's ``RECV`` entry waits for a full
completion ring on queue pair 1 and R is reset, R's barrier passes at once,
connections of queue pair 0 close behind it with their ``ABORTED`` and
closing ``STATE`` entries, and R's ``RECV``, ``ABORTED`` and closing
``STATE`` entries follow in that order once the host reads ring 1.

The send ring of ``bmj_tx_build`` works the same way. Its barrier completes
the connection's remaining sends with ``ABORTED`` one at a time, and when the
next one waits for a full completion store and no payload read of the
connection is left, it acknowledges the barrier as owing sends. The sends
stay in the ring with the connection marked as closing and owing, and the
held queue brings them back once the store has room. The last of them is
marked in the completion queue, and it leaves only together with a drained
notice to ``bmj_rx_place``, which takes one notice at a time. ``bmj_conn``
hands the closing report over whenever either unit owes, and says whether
sends are owed. The hand-over and the notice can reach the ring word in
either order, so each flips a bit of the word, and the closing ``STATE`` entry
waits while that bit is set. The ID therefore returns only after the last
``ABORTED`` send entry and every receive report of the connection have been
taken. For example, when connection S closes with three sends for a full
ring on queue pair 1, its barrier passes at once, connections of queue pair 0
close behind it, and once ring 1 is read S's three ``ABORTED`` send entries
come in order, followed by its closing ``STATE`` entry.

A listener is an entry of the listen table in ``bmj_lookup``, not a context.
An entry holds the family, the local address (zero for the wildcard) and the
local port in flops, and every lookup compares its key with all
``N_LISTEN`` entries in parallel in the same stage as the CAM. An exact entry
wins over a wildcard one, and the lowest index wins within each kind. The
receive event carries the listener's index. ``LISTEN`` and ``UNLISTEN`` go
from ``bmj_conn`` to the lookup's insert and delete engine, which hands them
to the listen table. The table compares the command's key with every entry
in a second set of comparators, registers the result with the free entries,
and in the next cycle adds or removes the entry and answers with one of
``OK``, ``LISTEN_FULL``, ``ADDR_IN_USE`` and ``NOT_LISTENING``. The engine
takes one command at a time, so no other table change falls between the
compare and the write. ``bmj_conn`` turns the answer into the ``CMD``
completion, from a completion slot it reserved when it took the command, and
takes the next listen command only after that.

An active open follows the same path as an offload up to the insert.
``CONNECT`` allocates the context in ``SYN_SENT`` with ``SND.UNA`` at the ISS
and ``SND.NXT`` one above it, because the SYN takes the ISS. The template
holds the options the host asked for until the SYN-ACK decides them. When the
insert succeeds, ``bmj_conn`` writes the ``CMD`` entry and queues a second
host event, the SYN request, in the same queue as the silent aborts of failed
inserts. The pending entry is kept until that event has left, so the queue
never holds more than one event per pending entry, and a host command that
follows the ``CMD`` entry always reaches the pipeline after it. The SYN
request sets the control bit ``syn`` in ``bmj_tx_sched`` and arms the
protocol timer as a SYN retry. The SYN itself is a control segment built by
a TX event, with ``SND.UNA`` as its sequence number, and ``bmj_tx_build``
lays out its options from the template. ``bmj_rx_tcp_state`` decides every
event of a connection in ``SYN_SENT`` or ``SYN_RCVD``, and
``bmj_rx_tcp_event`` applies its plan through the same write, message and
timer logic as its own decisions. The SYN-ACK writes the negotiated template,
starts congestion control again with the send MSS, opens the receive ring
again at ``RCV.NXT`` and sends the limit to ``bmj_tx_sched``. The ACK that
answers it is built in the same event, and takes its timestamp option from
the template as that event writes it. An ACK that completes a ``SYN_RCVD``
handshake is only marked by ``bmj_rx_tcp_state``, and the event goes on as in
``ESTABLISHED``, so data on it is taken at once. A FIN on it is taken too,
and the placement reports it as any other FIN, after the ``STATE`` entry
with value 0 = 3 that the event hands to the receive ring. A ``POST_RECV``
refused in ``SYN_SENT`` or ``SYN_RCVD`` opens the receive ring again, which
drops the reservation its buffer took, because the ring holds no buffer yet.

A SYN on a listener passes the pipeline as an event without a connection,
and its W sends the segment's tuple, sequence number, window and options to
``bmj_conn`` with the listener's index. ``bmj_conn`` keeps each listener's
accepting queue pair, backlog and options at the index that the listen table
gave it, and counts the listener's connections in ``SYN_RCVD``. Each
``LISTEN`` bumps a generation at its index, which a passive connection keeps
in its receive state, so a connection that outlives its listener leaves no
count of a later listener at that index. It takes one
SYN per cycle in two stages (``bmj_conn_syn``). The first compares the
tuple with every pending passive entry and hashes it for the ISS, and the
second decides and forms the ISS. For a SYN that reuses its tuple the first
stage also takes the old ``SND.NXT`` from 4 × T and adds the margin to it,
so the second needs one add to test 4 × T + H against the old ``SND.NXT``
and another beside it for the ISS itself. A SYN whose tuple is pending is a repeat of that connection. Otherwise a full backlog
drops it (counter 15), and a free ID and pending entry make it an allocation.
The allocating event is a host-port event built from the pending entry, with
the options already negotiated, and it runs both computes, bumps the
incarnation and issues the insert from W like a ``CONNECT``. The receive
compute tells ``bmj_conn`` from W when a passive connection leaves
``SYN_RCVD`` for any reason, and the count drops.

The plan for the passive open keeps the rules that the connection model
found necessary. The SYN-ACK is requested only when the lookup insert is
done, as the SYN of an active open is, because a SYN-ACK sent from the
allocating event's W can be answered by the peer before the insert lands,
and that ACK would hit the listener and draw a RST. A retransmitted SYN can
arrive inside the insert window and would otherwise allocate a second
context. So the pending entry outlives the insert by 128 cycles, which
covers a SYN that was looked up just before the insert landed and then
waited behind 32 receive events and the pipeline. The SYN-ACK request leaves
at the end of that wait and carries a mark when repeats came meanwhile. The
transmit compute then builds the first SYN-ACK without clearing the request
in ``bmj_tx_sched``, so a second control grant builds the copy. Two requests
in a row would merge there into one.

A SYN without ACK for a tuple in ``TIME_WAIT`` finds the old connection in
the lookup, which reports the listener beside the connection hit. The
receive compute does not know the listener's settings or its backlog, so it
writes nothing and hands the SYN to ``bmj_conn_syn`` with two verdicts, new
by the timestamp rule and new by the sequence rule, and S2 picks one by the
listener's timestamp setting. A SYN that is not new, or that the backlog or
the free list refuses, is dropped there and ``TIME_WAIT`` is left alone. An
allocation takes a new ID and pending entry as usual, and also queues a
reopen event for the old connection ahead of the passive events. That event
is a silent abort with a mark. In ``TIME_WAIT`` it releases the connection
with its ``STATE`` entry of status ``OK``, as the expiry does, and in any
other state it does nothing, because the connection has already been
released. Either way its W reports back to ``bmj_conn``.

The new insert must not reach the lookup ahead of the old tuple's delete,
which waits in the release queue behind any number of other releases. We
order the two with release tickets. ``bmj_conn`` counts the releases pushed
and the releases freed, and the pending entry holds its allocating event until
the freed count reaches the pushed count as it stood when the reopen event
came back. Releases are freed in order, so the old connection's release is
done by then, whether the reopen event pushed it or an earlier expiry or
abort did. A SYN that found its tuple's connection already closed but not yet
deleted takes its ticket at once in S2 and holds the same way. A held entry
stops the passive events behind it, and host events go past it. A repeat of
the SYN in the meantime, whether it reaches the old connection or the
listener, matches the pending entry and is answered by one more SYN-ACK, as
inside the insert window.

A simultaneous open has the same race the other way round. The peer's
SYN-ACK can make the connection ``ESTABLISHED`` before our own SYN-ACK is
built, so the receive state keeps a bit that the SYN-ACK is still owed, and
``bmj_tx_compute_syn`` builds it from ``SND.UNA`` - 1 in that case.

Two rumur models (``make model``) cover the connection states. The
retransmission model (``model/conn_retx.m``) starts from an established
connection and checks the block's retransmission frontier, fast retransmit
and the close against a peer that rewinds ``SND.NXT``. It settled that a
duplicate ACK is counted only for a pure ACK that acknowledges nothing new
while data is outstanding. The states model (``model/conn_states.m``) runs one
4-tuple between the block and an RFC 9293 peer from the open to the end of
``TIME_WAIT``, over a link that drops, reorders and keeps a segment for any
time, at a sequence space of 16 in which both streams of the first
connection wrap. It starts three ways (the block connects to a listening
peer, the peer connects to a listening block, both connect at once) and lets
either host close in any state, so both closing orders and the simultaneous
close are covered. The passive open goes through its stages as specified: the
SYN allocates the context in ``SYN_RCVD``, the SYN-ACK waits for the lookup
insert, and a repeated SYN or one that arrives during the insert goes to the
same connection. While the block is in ``TIME_WAIT``, the peer's second
incarnation may reconnect from the same port with a SYN above ``RCV.NXT`` or
at it, with or without a listener. Each segment carries its incarnation.
Every segment of the current incarnation that the receiving state could not
get from a correct peer is an error, and so is a segment of the other
incarnation that changes any state. It checks that ``SND.UNA`` <=
``SND.NXT`` <= the highest sequence sent <= the end of the stream, that the
block never rewinds ``SND.NXT`` and keeps its retransmission frontier inside
the flight, that each byte is delivered once and in order and the FIN after
it, that a connection closes or reaches ``FIN_WAIT_2`` or ``TIME_WAIT`` only
after the peer has every byte and the FIN of that incarnation, and that no
state is stuck. Apart from the two passive-open rules above, it settled the
choices listed under Connection states in the interface specification: the
SYN-ACK repeated for a repeated SYN, the SYN-ACK of a simultaneous open taken
as the ACK of our SYN, RST closing ``CLOSING`` and ``LAST_ACK`` but ignored
in ``TIME_WAIT``, the SYN-ACK as the answer in ``SYN_RCVD``, the challenge
ACK for a SYN of an older incarnation, and an ISS above the old ``SND.NXT``
when a SYN reopens ``TIME_WAIT``. Each of the two passive-open rules and the
ISS rule can be turned off by a constant in the model, which then fails
within a million states. To keep its run near four minutes on two cores
(5.1 million states), the states model lets
the second incarnation start only while the block is in ``TIME_WAIT`` and
only once, drops the first incarnation's SYNs and data from the link when it
starts (they are older than both FINs) and every segment of an incarnation
when its ``TIME_WAIT`` runs to its end, and leaves out fast retransmit,
windows and congestion control, SACK, timestamps and PAWS, retry limits and
abort, the backlog, a second connection on one listener while the first is
open, and more than one data byte each way.

Each connection has two timer records, the protocol timer (retransmission,
persist, keepalive, SYN retry or TIME_WAIT) and the delayed-ACK timer. Only
the receive compute arms, rearms or cancels them, and every arm bumps the
record's generation. An expiry carries its generation and deadline, and the
receive compute drops one that no longer matches.

Keepalive uses the protocol timer while it has nothing else to do, and it
costs no timer command per segment. Each acceptable segment only writes the
microsecond count into ``last_rx_us`` in the receive state and clears the
probe count. The timer is armed for the idle time when the connection goes
idle (the offload, or the ACK that empties the flight and cancels the
retransmission timer). At its expiry the receive compute works out
``KEEPALIVE`` + ``last_rx_us`` - now in one three-operand add. A positive
result means a segment came in meanwhile, and the timer is armed again for
just that remainder, so the idle time still counts from the last segment.
Otherwise a probe is requested through the control class like a zero-window
probe, and the timer is armed for ``KEEPALIVE_INTVL``. The expiry that finds
the probes used up closes the connection, and the transmit compute sends a
RST from that timer event as it does for a host ``ABORT``. Retransmission
and persist take the timer over whenever they need it, and the next idle ACK
arms keepalive again.

Timer wheel
~~~~~~~~~~~

``bmj_timer`` files records in a wheel of three levels with 2,048 slots each
and a 1 µs tick. Level 0 has separate heads for this revolution and the next,
and every slot holds two doubly linked lists that take inserts in turn. During
tick k the walk moves the records of level-0 slot k + 1 into a release stage
of 64 bins of 16 ns, which fires each record once the time input has passed
its own deadline. At the start of a revolution the next level-1 slot is
cascaded into level 0, and once every 2,048 revolutions the next level-2 slot
is cascaded into level 1.

The microsecond count comes from ``bmj_timer_clock``. It holds a time sample,
the count of that sample and the start of its microsecond in nanoseconds, and
steps the count by one when a sample is 1,000 ns or more past that start. Only
the low words are subtracted and the high words are compared for equality, so
the comparison fits one 32-bit subtract. A step taken in the cycle before moves
the start under a distance already computed, which is allowed for by a
threshold 1,000 ns higher. A sample 2,000 ns or more past the start, and the
first sample after reset, go to a shift-subtract divider that takes one
quotient bit a cycle over 64 cycles. The count has 42 bits, because the
``TSval`` clock takes bits 41 to 10 of it. The release stage works from the
sample that the count belongs to, so a record never fires while the count is
still below its deadline.

The walk and the release stage start at the count. After a forward step the
release stage moves straight to the count when both its bin sets are empty,
and otherwise passes empty ticks at one a cycle. The wheel counts its linked
records by level, level 0 by half. A walk that is behind and idle moves to the
release position when no record is linked, or else to the first tick of the
next revolution when the rest of its own revolution is empty. It never passes
the release position, so the release stage still gets no record more than a
tick ahead. Records cancelled in levels 1 and 2 stay linked until their
cascade, so they count as well.

The receive compute sends up to two commands per receive event, and events
drain from the receive FIFO at one per cycle, so the wheel must file commands
at that rate. The intake keeps the newest command of each record in a RAM and
queues the record number once, so a command is never refused and a newer one
replaces an older one still waiting. The command RAM is read as a record
moves to the head of the queue, a cycle before the pipeline takes it, so the
pipeline gets the command from a register. A command written in the cycle of
that read, or while the record waits at the head, is copied into the register.
One written in the cycle the record is taken is left out, because the record
is then queued again. The queue feeds a pipeline of three stages shared by
commands, cascade re-files and slot detaches:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - issue
     - picks one operation and reads the record, its next and previous
       links and its walk mark
   * - decide
     - chooses what to do (table below) and reads the head word of the slot
       involved
   * - write
     - writes at most one word each of the head, next-link, previous-link and
       record RAMs, or hands the record to the release stage

One operation issues per cycle. A move takes two, because the insert half is
issued again in the cycle after the unlink. A re-file of a record that is
not cancelled takes two as well. Its first pass keeps the deadline from the
record RAM in a register, and the second pass files or releases the record
by that register, so no head is read at an address worked out from a deadline
read in the same cycle. A cascade therefore re-files at most one record every
two cycles. Reads that could not see last cycle's writes take them from a
register copy, and the decide stage also takes this cycle's link writes, so
back-to-back operations on neighbouring records see each other. We keep two
operations of one record two cycles apart, which means a record word never
needs forwarding from the stage in front. A record at the head of its list
has a stale previous link, so an unlink compares the head word with the
record to tell the cases apart.

.. list-table::
   :header-rows: 1

   * - command
     - record in level 0
     - record in level 1 or 2
     - record not in the wheel
   * - arm
     - move (rewrite in place if the new deadline is in the same slot)
     - rewrite deadline and generation in place, or move if the new deadline
       is earlier and in another slot
     - insert, or hand to the release stage if already due
   * - cancel
     - unlink
     - mark cancelled in place, or unlink if it comes from a close barrier
     - nothing

The cascade re-files a rewritten record by its new deadline and drops a
cancelled one. Because rearms to later deadlines and ordinary cancels in
levels 1 and 2 cost one record write, the retransmission timer rearmed on
every ACK is cheap. In level 0 we move and unlink for real, so the walk never
spends a cycle on a record that is not due. A barrier cancel and an arm earlier
than the record's slot are structural at every level, so a released ID never
leaves a record parked hours ahead.

The walk does not take pipeline cycles. It detaches its slot through the
pipeline, then reads its own copies of the next-link and record RAMs at one
record per cycle, alternating between the two lists. Instead of writing each
record it flips the record's bit in a walk-mark RAM that only it writes, and a
level-0 record counts as linked only while its stored mark equals that bit.
The walk gives up one cycle of the release port whenever the decide stage
holds an arm or a second-pass re-file that is already due, because only such
an operation can hand a record to the release stage, and the walk's read must
not wait for the record word that decides it. Issue priority is fixed: the
second pass of a move or re-file, the walk's detach, a cascade's detach, a
command, then a cascade re-file. Cascades therefore run in cycles that
commands leave free, and a revolution does not start until the cascade for
it has finished.

Every timer memory has one write port and one writer. The queued state of a
record and the use of each release entry are both kept as a pair of parity
RAMs, one flipped on the push or add side and one on the pop side, and the
state is their XOR. For example, a record is queued when its push parity
differs from its pop parity. Each pop copies the parity that its push stored
with the queue entry or release entry, so neither side reads the other's RAM
to write its own.

Three cases wait. A command for a record in the level-0 slot being walked is
put back into the queue until that walk ends, because the walk may still
follow the record's next link. A command for a record in a level-1 or level-2
slot being cascaded is rewritten in place whatever its kind, and the cascade
files it when it reaches it. An arm that would hand a record to the release
stage or link it at level 0 is put back while both release entries of the
record are in use. This happens to a record that was walked, armed again into
the tick just walked, and then armed into the next slot, whose walk would
otherwise hand over a third copy before the first two have fired. The arm
goes through once one of those copies fires, within the current tick.

A close barrier must also reach the copies that the walk or an arm has
already handed to the release stage, because its cancels find such a record
unlinked. The release stage keeps the incarnation of each connection's last
barrier in a RAM of ``N_CONN`` words that only the barrier and the sweep
write, and a copy of that incarnation that pops after the barrier is dropped
instead of fired. A copy that had already left its bin waits in the
four-entry output FIFO, so the FIFO output is compared with the barrier as
well, and the barrier is acknowledged only once every expiry that was in the
FIFO when it arrived has left. That takes a few cycles unless the pipeline
holds expiries back. A dropped copy frees its entry and leaves
``TIMER_USED`` like a fired one.

The wheel's decide stage picks its action and head in
``bmj_timer_wheel_decide``, and ``bmj_timer_wheel_scan`` sequences the walk
and the cascade. The release stage keeps its entry parities in
``bmj_timer_release_entry``, and its output FIFO with the barrier drop in
``bmj_timer_release_out``.

Each command is filed, with its effect written to the wheel RAMs, within
128 cycles (267 ns) of its arrival. This holds while commands arrive at most
one per cycle, average no more than two per receive event at 148.8 Mpps, and
include at most one move per event. A command deferred behind the walk is
filed within 128 cycles after that walk ends, and the walk of a slot takes one
cycle per record plus a few. A close barrier is acknowledged once the cancels
of both records are filed, within 256 cycles at the same load.

.. list-table::
   :header-rows: 1

   * - figure
     - bound
     - measured (``make test``, ``timer_unit``)
   * - command to filed, receive events at 148.8 Mpps on 1,024 connections
     - 128 cycles
     - 40 cycles, and 94 cycles for records due in the walk window, which
       are checked against 160 cycles plus one per record due within 3 µs
   * - lateness while 256 expire per µs during that load
     - 1 µs
     - 95 ns
   * - close barrier during that load, 16 connections with timers in every
       level
     - 256 cycles
     - 89 cycles
   * - barrier on a record parked in level 2, no other load
     - 256 cycles
     - 13 cycles

Host interface and DMA
----------------------

Each queue pair has a submission ring and a completion ring in host memory.
``bmj_host`` fetches up to four submission entries per read, round robin
across queue pairs, and dispatches the entries of one queue in order. Up to
32 such chunks are out at once, several of them from one queue pair if it has
the entries, so installs and sends keep up with a 1 µs read latency. The
dispatcher takes chunks in fetch order. When it hands a chunk back with a
rewind (an offload whose second entry is not in the chunk, an entry that
must wait for completion room, or a read error),
the later chunks of that queue pair are stale and are handed back unread,
and the fetch starts again from the rewound head.
Completions are derived from state: a connection with something to report
keeps it pending and is written when its ring has room, so a full completion
ring never stops the receive path.

Completions wait for their ring in ``bmj_host_cpl``, a store shared by every
queue pair with one linked list per queue pair. It holds 2,048 entries in the
large build and 512 in the small one. The store itself never holds a source
back for one queue pair, because the source's later entries may belong to
others. Each queue pair has a full flag instead, and whatever would add to its
list stops while the flag is set.

The flag counts what the queue pair waits for: the entries in its list and the
answers it is owed. An answer is owed from the moment dispatch hands an event
to the connection unit or a raw send to ``bmj_exc``, or the close barrier
queues a closing ``STATE`` entry, until that entry is taken into the store.
Every event has exactly one answer, a ``CMD`` entry from the connection unit,
the receive compute or ``bmj_stats_conn``, and a raw send has its ``RAW_SEND``
entry. The flag rises once 29 entries are waiting or owed (``QP_LIMIT`` - 3).
While the entries of the store and all answers owed add up to ``TIGHT_AT`` or
more, the store runs tight and the flag rises at one entry. A queue pair whose
ring the host reads then goes on an entry at a time, and one whose ring is full
keeps what it has.

The sources keep a flagged queue pair's completions out of the way in one of
two ways. The send rings, the receive rings and the close barrier hold them
themselves. A send that is done stays at the head of its ring, and its
connection waits in a held queue that passes over it for as long as its queue
pair is full, so ``SEND`` completions of other queue pairs keep flowing. The
receive ring word keeps its connection's pending reports, the ``STATE`` entry
with value 0 = 3 among them, because a listener's new connections are not
bounded by anything the host submits. It also keeps a closing ``STATE``
entry handed to it by the barrier. A closing ``STATE`` entry whose queue pair is full moves with its
connection's ID into a held queue of ``N_CONN`` places in
``bmj_conn_release``, and the barrier goes on with the next release. The head
of that queue goes to the back while its queue pair is full. The ID returns to
the free list only when the entry is pushed, so the handle is not given out
again before the host learns that it was released.

The other completions answer submission entries, so dispatch bounds them by
admission. Before it starts an entry, dispatch looks at the queue pair that
its completion will go to, which is ``RAW_QP`` for ``RAW_SEND`` and
``RAW_POST_RECV`` and the entry's own queue pair for every other opcode. If
that queue pair is full, dispatch hands the chunk back with a rewind to the
entry and a hold. ``SQ_HEAD`` stays on the entry, the later chunks of its
queue pair come back stale, and the fetcher leaves the queue pair out until
its flag drops. Dispatch goes on with the chunks of other queue pairs.

A flag reaches each source a few cycles after the entry that raised it, so a
queue pair can still be handed the entries decided in between. ``FLAG_LAG``
allows 12 of them per queue pair.

.. list-table::
   :header-rows: 1

   * - source
     - entries decided before the flag reached it
   * - send rings
     - 6: a completing pass every cycle between the decision and the flag's
       arrival through the output queue, the store's append and two flag
       registers
   * - receive rings
     - 1, because a completion pass waits for the one before to be taken
   * - close barrier
     - 2 held reports, through its own flag register
   * - dispatch
     - 1, an offload's first entry answered ``BAD_OPCODE`` and its second
       decoded at once
   * - ``bmj_exc``, ``RAW_RECV`` on ``RAW_QP``
     - 31 (``UNHELD_MAX``), for buffers posted before, counted apart

Once the store runs tight, a queue pair can add at most ``FLAG_LAG`` + 1 = 13
entries to what it waits for, and ``RAW_QP`` 31 raw receive entries. So
``TIGHT_AT`` is the depth less 32 free entries, 13 for each queue pair, 31 and
the two cycles the tight flag takes (1,151 entries in the large build, 239 in
the small one), and the store and its receive FIFO keep 32 entries free
whatever the host reads. The depth is the power of two that leaves at least
128 entries below ``TIGHT_AT``, because busy queue pairs whose rings are read
keep many entries waiting for the writer (133 at the peak of
``multi_conn_64``). Sources with a ready are never held for room, and the
context pipeline is never held by ``o_space_ok`` for completions. Assertions
in ``bmj_host_cpl`` check the lag of each queue pair, the raw receive entries,
that an answer is owed when it is taken and the free entries. Everything the
receive compute writes into the store is a ``CMD`` answer.

``bmj_dma`` serves three read queues (submission fetch, transmit payload, raw
transmit) and three write queues (receive payload, raw receive,
completions). It splits transfers at 4 KB boundaries into bursts of up to 8
beats aligned to the beat, and returns read data to each queue in its issue
order, even though the memory may reorder and interleave IDs.

Exception path and counters
---------------------------

Frames that the block does not terminate reach ``bmj_exc`` as a notice with
their frame slot, length and reason code. We pair each notice with the oldest
raw buffer the host has posted and write the frame by DMA straight from its
slot, then complete it to the raw queue pair and return the slot. Raw frames
wait here for their writes, but no more than 8 at a time (a quarter of the
frame slots), so a slow host cannot starve offloaded connections of slots. A
notice that finds no buffer or a full queue is dropped on the spot, which
keeps the receive path free of any wait on the raw queue. Posted buffers wait
in a 16-entry FIFO. Dispatch looks at the FIFO's room as it decodes a
``RAW_POST_RECV`` and offers the post only when there is room. Otherwise it
writes the ``RING_FULL`` completion itself and goes on with the next entry,
so dispatch never waits on the raw queue either. Only dispatch fills the
FIFO, so the room it saw is still there when it offers the post. The refusal
and every later ``RAW_RECV`` go to the ring of ``RAW_QP``, so dispatch takes a
raw post, like a raw send, only while that queue pair is not full (Host
interface and DMA).
Raw transmit frames are fetched into a two-frame buffer and handed to the
transmit mux, which serves them after control segments and before data.

``bmj_stats`` keeps 48 counters of 64 bits in flops. Each is split into two
32-bit halves: the low half adds the cycle's amount and registers its carry,
and the high half adds that carry one cycle later, so no stage holds more than
one 32-bit add at 480 MHz. A register read picks the low half, the high half
and the pending carry in one cycle and adds the carry on the way out, which
keeps the two halves of a read consistent. Units send one-cycle pulses on a
shared vector indexed by ``stat_e``. The byte counters take the beats at the
network ports, and the connection counters are decoded from the allocation,
release and ``STATE`` completion messages of the receive compute.

The status registers read running counts kept where the state lives. Each is
an up/down counter that adds and subtracts the events of its cycle: IDs in
``bmj_conn_free``, hash and CAM entries in the lookup engine, timer records
in ``bmj_timer`` (linked by the wheel, or appended to the release stage and
not yet taken as expiries), list entries in ``bmj_tx_sched``, frame slots in
``bmj_rx_parse``, and read tags and write bursts in ``bmj_dma``. A kick in the
lookup only moves a key, so it counts nothing. The register block registers
the counts once more, which is why a read can lag by a few cycles. An
assertion beside each counter checks that it never goes below zero or above
the size of what it counts, and the frame slot and read tag counts are also
compared with their free bitmaps in simulation. A count above zero on a quiet
block means a leak.

The per-connection counters sit in ``bmj_stats_conn``, which watches W of
the receive compute and the frames leaving the transmit mux. Each direction
has its own lane, a ``bmj_ram_1r1w`` of ``N_CONN`` words with two 64-bit
counters and one 32-bit counter. A lane is a read-modify-write pipeline: read, wait, add the low
halves, add the carries into the high halves, write. The read of an
operation misses the writes of the four operations ahead of it, so we compare
IDs a stage early and forward the newest result. The low half comes from the
stage that computed it, and the high half of the operation just ahead is taken
from W a cycle later. The allocating event clears both words, and a sweep
zeroes every word after reset before ``INIT_DONE``.

.. list-table::
   :header-rows: 1

   * - counter
     - lane
     - counted for
   * - segments, payload bytes
     - receive
     - a receive event at W of the live connection that the checksum did not
       squash
   * - duplicate ACKs
     - receive
     - such an event that the receive compute counts as a duplicate ACK
   * - segments, payload bytes
     - transmit
     - a frame of the connection whose last beat the transmit mux hands to
       the MAC (stateless RSTs and raw frames are not counted)
   * - retransmissions
     - transmit
     - such a frame that carries old data or a FIN again

``CONN_STATS`` is a host event like any other. At X1 we keep SRTT, cwnd and
state, and at W the command reads both lanes as an operation that adds
nothing, so it sees exactly the events ahead of it in the pipeline. Four
cycles later the counts and the kept fields go into a small record queue. A
command enters ``bmj_conn`` only while the queue has a place that no earlier
command has claimed, so nothing after A ever waits for it. The record goes out
as two 32-byte inline writes on a DMA write queue of its own, tagged with a
completion slot, and the ``CMD`` completion leaves its slot in command order
once both responses are back.

Sent segments are counted as they leave rather than when they are built,
because a pure ACK that the lane drops never leaves and one that a full lane
turns into a control request is built twice. The transmit mux reports each
frame after its last beat with the connection, the payload length and a
retransmission mark. The report waits in a four-entry queue while W holds the
transmit lane for a clear or a read. Frames leave at most one per two cycles
and W holds the lane for one cycle per allocation or ``CONN_STATS``, so the
queue stays short, and an assertion checks that it never overflows. A frame
that leaves while a ``CONN_STATS`` command is in the pipeline can land on
either side of its snapshot.

RAM macros
----------

Every RAM in the design sits behind ``bmj_ram_1r1w``, and every one of them
is read and written in the same cycle at independent addresses: the context
banks are read at A and written at W, the rings are filled and drained
together, and the lookup ways are searched while an insert writes. The ASAP7
platform has one-port ``fakeram`` macros without write mask and one family of
two-port macros, ``fakeregfile``, of at most 128 words by 64 bits with a
per-bit write mask. We build every array of more than 4,096 bits from a grid
of ``fakeregfile`` tiles, so the wrapper keeps its ports and its timing and
no caller changes. Arrays of 4,096 bits or fewer become flops. Simulation
uses the behavioural array for every size.

Every array on tiles must fill at least half of the bits of the tiles it
occupies. The wrapper tries the three tile shapes (128 x 64, 64 x 64 and
32 x 46) and takes the one with the fewest tiles among those at least half
full, and the smaller tile on a tie. A narrow array keeps several entries in
each tile word, as many as fit and a power of two, so the low address bits
pick the entry. A write replicates the entry across the word and sets the
mask bits of its own entry only, so no read-modify-write is needed and the
array takes a write in every cycle. For example, a 16,384 x 1 array keeps 64
entries per word and fits in two 128 x 64 tiles instead of 128. A shallow,
wide array that no shape fills by half (16 words in a 32-word tile) is kept
in flops, written as a packed array so that the flow does not infer a
memory.

A write enables only the tile row that holds the address. A read enables
only its own row and registers the row number and the entry within the
word, and a mux after the tiles picks the row and then the entry that was
read last. Without ``OUT_REG`` the mux follows the macro clock-to-output
(218 ps in the slow library) in the caller's cycle. With ``OUT_REG`` set,
the output register moves in front of the tiles. The read and write
addresses and the row enables are registered once per block of 4 x 4 tiles,
and the write data and mask once per 16 tile rows, and a copy loads only
when its rows are accessed. Reads and writes both reach the tiles one cycle
late, so the latency and the collision rule are those of the behavioural
array, and no address or data net drives more than one block. Without
``OUT_REG``, a narrow array forms its write mask per tile row from that row's
write enable, and its write data per 16 rows and entry, cleared unless that
entry of those rows is written. Otherwise one lane select would drive the mask
pins of every tile, which synthesis leaves unbuffered (672 pins on the timer's
slot heads). The tiles are selected by ``BMJ_RAM_MACROS``, which only the ORFS
configuration defines.

The arrays of the large build over 4,096 bits are listed below, with the
tiles of the earlier mapping by depth alone (before) and of the packed
mapping (after) where they differ. The fill is the stored bits over the tile
bits. The other 33 arrays keep their tiles, with fills from 0.55 (the timer
wheel records, 16,384 x 71) to 1.00. The whole block goes from 11,331 tiles
to 8,909, and 40,320 bits of ``bmj_tx_build`` move to flops.
``syn/ram_list.sh`` prints the mapping of any unit.

.. list-table::
   :header-rows: 1

   * - Arrays
     - Depth x width
     - Tiles before (fill)
     - Tiles after (fill)
   * - ``bmj_timer``, parity, query and walk-mark bits (11)
     - 16,384 x 1
     - 128 of 128 x 64 (0.02)
     - 2 of 128 x 64, 64 per word (1.00)
   * - ``bmj_timer``, queue, wheel next, next walk and prev links (4)
     - 16,384 x 15
     - 128 of 128 x 64 (0.23)
     - 32 of 128 x 64, 4 per word (0.94)
   * - ``bmj_timer``, release next links
     - 32,768 x 15
     - 256 of 128 x 64 (0.23)
     - 64 of 128 x 64, 4 per word (0.94)
   * - ``bmj_timer``, wheel heads
     - 8,192 x 31
     - 64 of 128 x 64 (0.48)
     - 32 of 128 x 64, 2 per word (0.97)
   * - ``bmj_tx_sched``, data and control lists (3), ``bmj_conn`` free
       list, ``bmj_rx_place`` ID queue, ``bmj_tx_build`` walk list
     - 8,192 x 13
     - 64 of 128 x 64 (0.20)
     - 16 of 128 x 64, 4 per word (0.81)
   * - ``bmj_tx_sched``, calendar links
     - 8,192 x 14
     - 64 of 128 x 64 (0.22)
     - 16 of 128 x 64, 4 per word (0.88)
   * - ``bmj_tx_sched``, calendar heads (2)
     - 2,048 x 13
     - 16 of 128 x 64 (0.20)
     - 4 of 128 x 64, 4 per word (0.81)
   * - ``bmj_tx_build``, lane headers
     - 8 x 1,024
     - 23 of 32 x 46 (0.24)
     - flops
   * - ``bmj_tx_build``, segment headers
     - 16 x 1,024
     - 23 of 32 x 46 (0.48)
     - flops
   * - ``bmj_tx_build``, segment FIFO
     - 16 x 984
     - 22 of 32 x 46 (0.49)
     - flops

We rejected one-port macros with two banks. A read and a write that fall in
the same bank need a stall or a write buffer, and the buffer cannot drain when
the pipeline reads in every cycle, which the context pipeline does at line
rate.

The platform gives no simulation model of the two-port ``fakeregfile``
and no collision behaviour, so our models in ``rtl/common/macros`` assume
two things that the wrapper promises its callers: a read of the address
being written in the same cycle returns the old word, and the read data
holds while the read enable is low. The Liberty views say neither. They
declare a RAM with separate read and write clocks, a read data arc from the
rising edge of ``rclk`` (218 ps, flat, one table used at every corner) with
no condition on ``ren_in``, setup and hold of 50 ps on every input, and
``wmask_in`` as a write bus on ``wclk``. They have no attribute for a read
and a write of one address, and the LEF views are abstracts with pins and
obstructions only. The platform's Verilog files of the same names describe
a different, one-port macro (one clock, ``ce_in``, ``addr_in``, ``we_in``,
no mask) whose pins match neither view. That model returns the old word
when it reads and writes one address, and drives its read data unknown in
every cycle that ``ce_in`` is low, so it does not hold the data. We
therefore take neither assumption as confirmed. A real register
file must be checked for both before the wrapper is pointed at it. If it
returns the new word or an unknown value on a collision, the wrapper needs
its own bypass, and if its output changes while the read enable is low, the
row and entry registers need a holding register after the mux.

``bmj_fifo`` reads its head combinationally. A FIFO of more than 4,096 bits
(the receive event FIFO in front of the context, the segment FIFO and the
scheduler write FIFO) therefore keeps its words in a staged ``bmj_ram_1r1w``
in the ORFS flow, behind a queue of four flop slots that holds the first
words. A push goes straight into a slot while the RAM holds no unread word
and a slot is free, and otherwise into the RAM. The RAM is read ahead into
the slots whenever one is free, and four slots cover its two-cycle read, the
cycle that stores the word and the pop that frees a slot. The pop therefore
never reaches the tile address, and the outputs are the same in every cycle
as those of the flop version. The ``ram_macros`` test runs both wrappers on
the macro models against reference models for 100,000 cycles, covering each
tile size, every packed shape of the large build, the flop arrays, partial
rows and columns and both output options. A quarter of its reads hit the
address being written and an eighth hit its neighbour, which shares the
tile word when entries are packed. The unit tests of ``bmj_conn``,
``bmj_tx_sched`` and ``bmj_rx_place`` (large build) also run on the macro
models (``conn_alloc_release_macros``, ``tx_sched_basic_macros`` and
``rx_place_random_large_macros``). The timer's testbench has a scenario for
the macro models (``timer_unit_macros``) that arms and fires every record and
drives rearms, cancels, barriers, second release copies and cascades out of
levels 1 and 2, checked against its own model as in ``timer_unit``. Monitors
bound to every tile and wrapper fail the run unless each tile is written and
read, each lane of a packed array is written and read, and each packed array
sees a masked write beside a read of the same word. The slot heads past
level 2 (addresses 7,168 and up) are never read, so their four tiles only
need the reset sweep's writes. The testbench looks into the wheel's slot
lists through copies of the head and next-link RAMs that it keeps from their
write ports, so the look works on both builds.

The whole block is too large to synthesize at once on a shared build host,
so ``make synth`` runs each unit alone from the same configuration and
constraints in ``syn/``, with unit ports given a fifth of the cycle on each
side. Each run is limited to 7 GB of memory. After the stock ORFS synthesis
it runs the floorplan, global placement and the resizer's repair, and times
the unit at the slow corner with placement parasitics, so fanout is buffered
and what remains is logic depth. Eight of the units run at the reduced sizes
that the README gives, with fewer connections or queue pairs, and
``make pnr`` lays the units out one by one in the same way.

``bmj_ram_1rw`` has no user and no mapping. A read returns the addressed
word after the edge that takes the address; a write or an idle cycle leaves
the output unchanged. In the ORFS flow an instance of more than 4,096 bits
stops elaboration with an error.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - figure
     - how it is met
   * - receive frame rate
     - 148.8 Mpps, 3.2 cycles per minimum frame
     - lookup one key every 2 cycles, pipeline one event per cycle, no
       credit waits for receive events
   * - transmit line rate
     - a 1,514-byte frame is 48 beats in a 59-cycle wire slot
     - one beat per cycle, segment store decouples fetch from output
   * - host reads at 1 µs
     - about 57 tags for 100 Gb/s of 1,448-byte segments
     - 64 tags, beat-aligned 8-beat bursts, tags freed at the last beat
   * - ACK latency
     - one fixed count, at most 48 cycles
     - ACK built in the receive event, released 40 cycles after the stamp
   * - timers
     - none early, at most 1 µs late at 256 per µs, 8,192 in a tick within
       40 µs
     - release stage of 16 ns bins, balanced lists, priority below receive
   * - pacing
     - each paced segment within 16 ns of its computed departure, long-run
       rate within 0.1%
     - bookings, calendar, gate. Measured by ``make test FILTER='tx_sched_pace '``
       at the scheduler and gate: worst start 4 ns after departure, worst
       rate error 0.083%
   * - clock
     - 480 MHz, 2.08 ns
     - at most one 32-bit add or one 16x16 multiply per stage, RAM reads
       registered on both sides
