Receive
~~~~~~~

The receiver parses frames from the MAC as they arrive and never applies backpressure. It checks
slot 0 and every element header, decides per frame whether the frame is taken, and hands request
elements to the guard and the target and response elements to complete. It also owns the receive
side of every stream, the session table and the landing buffer for write data.

Everything that decides the fate of a frame runs at beat rate: a parser handles the four slots of a
beat in one cycle, and a frame stage takes the parser's results one cycle later and checks the
session, the stream, the reservations of every element in the beat and, at the last beat, the
frame as a whole. Elements then move on in three lanes that run in parallel, each at one element a
cycle: read requests, write and atomic requests, and response headers. Each request lane has its
own guard lookup port.

.. list-table:: Parts
   :header-rows: 1

   * - Module
     - Job
   * - ``hsk_rx``
     - top level, TREADY
   * - ``hsk_rx_parse``
     - input register, slot CRCs, slot 0 checks, element walk, landing line allocation
   * - ``hsk_rx_frame``
     - frame stage: sessions, stream checks, frame numbers, frame decision, counters
   * - ``hsk_rx_reserve``
     - frame stage: reservations of a beat's request elements against the target's free counts
   * - ``hsk_rx_line_return``
     - frame stage: landing lines of writes that are not reserved, back to the free lists
   * - ``hsk_rx_rsp_feed``
     - frame stage: response lane items and the per-peer stream reset counts
   * - ``hsk_rx_req``
     - read and write lanes, guard lookups, pushes to the target, frame ends
   * - ``hsk_rx_items``
     - request lane queues in flops (up to four in and one out a cycle)
   * - ``hsk_rx_rsp_queue``
     - response lane queue (512 items in four register-file banks, up to four in and one out a
       cycle)
   * - ``hsk_rx_elem``
     - response lane: headers to complete, data results, response frame ends
   * - ``hsk_rx_session``
     - per-peer session table
   * - ``hsk_rx_stream``
     - per-peer, per-class stream state and acknowledgements
   * - ``hsk_rx_land``, ``hsk_rx_freelist``
     - landing buffer, line assembly, line free lists
   * - ``hsk_rx_rspdata``
     - response data ring (512 beats) and read-data buffer writes

In what follows, cycle 0 is the cycle in which a beat is on the MAC port. The parser works on it in
cycle 1 and the frame stage in cycle 2.

Parser
^^^^^^

A beat is registered at the port and parsed in cycle 1. The four CRC-16 checks run in parallel, each
through the package's ``crc16_tree`` (one XOR tree per CRC bit, because the serial form is too deep
for one cycle). Slot 0 passes when the destination MAC, EtherType, link-header CRC, version and
destination peer are right, the source peer exists and ``link_en`` is set. A frame that fails is
dropped whole and leaves no trace, not even an acknowledgement.

Headers are found by a chain over the four lanes. The first header is slot 1, and each header's
length (one slot for a read, two plus the touched slots for a write or atomic, the touched slots for
a response with data) gives the position of the next. A kind of zero, or the end of the frame, ends
the walk, so MAC padding is harmless. Missing bytes of the last beat read as zero, so a slot cut
short still decodes, as padding or as a header whose CRC fails. Only whole slots count, though, when
the parser checks whether the last element ended before the frame did. For example, a frame of one
32-byte write that arrives with 104 bytes holds 8 bytes of the data slot, and it ends as truncated
instead of landing zeros in block bytes 8 to 31. The chain waits
neither for the CRCs nor for the slot 0 checks. A header with a bad CRC still sets the next position,
and the frame is refused at its end anyway. So does an unknown kind, or a first byte above the last.

The parser hands the frame stage one item per lane: slot 0 of the first beat and every header it
found. The frame's end and its ending status (bad FCS, element cut short, malformed, overrun, and
the number of ring beats that the frame stored) ride on the beat. Write data goes to the landing
buffer and beats with response data go to the response ring, one cycle later.

Frame stage
^^^^^^^^^^^

In cycle 2 the frame stage takes the beat's items from a register. At slot 0 it checks the sessions
and then the sequence number against the expected value of the frame's (source, class). A request
frame that is taken also gets the lowest frame number (0 to 15) that the target does not use
(``rsv_i.fnum_busy``) and whose ``fend`` has been sent. While a source other than the frame's holds
the target's claim, the frame needs two such numbers, because one is kept for the claimant. A taken
frame without a number is refused BUSY.

Every request element of the beat is then checked against the free counts that the target exports
in ``rsv_i``, all four at once (``hsk_rx_reserve``). A read needs a response entry, a read-queue
slot and a response unit in each 128-byte line of the block that it touches, counted per line. A
write needs an entry, a hazard entry and a write-queue slot, and an atomic a unit in each line and
the rest as a write. Writes also need their landing lines, which the parser has already taken. The target's counts only see an
element when it is pushed, so the frame stage keeps its own count of elements that it has reserved
and not yet pushed, per resource, and takes them off. Lane by lane, an element passes when the
elements before it in the beat and itself still fit. Once one element of a frame fails, or has a bad
CRC, no later element of that frame passes, and the frame is refused at its end.

While the target holds freed resources for a source it has refused (``claim_i``), frames from any
other source reserve against the counts it leaves them (``rsv_for_src``). Every request frame
answered BUSY is reported on ``refusal_o`` at its end, with its source, the number of element
headers with a good CRC of each kind and the response units they need in each line, the ones after
the failing element included.

Because the read lane's queue is counted against the target's read-queue slots, and the write
lane's against its write-queue slots, the lanes can never fill up. A frame is therefore refused only
by the target's reservations, never for space in rx, whatever mix of elements it carries.

At the frame's last beat the frame stage decides. A request frame is accepted when it got a frame
number, its FCS is good, every element CRC checked, no element was cut short, nothing was malformed
and every element passed. The decision is registered and goes to the target in cycle 3 as
``fdec_o``, straight to the target's held writes. The stream update and the acknowledgement fields
(``ack_in_o``) follow in cycle 3 as well, so tx has a frame's acknowledgement about four cycles
after its last beat.

Request lanes
^^^^^^^^^^^^^

Each lane holds a queue (64 reads, 32 writes and atomics) and looks up one element a cycle in its
own guard port. The result comes back two cycles after the lookup, and the element is pushed to the
target with it in that cycle. A queue takes the frame stage's elements through a register and falls
through from it when empty, so an element that could not be looked up in cycle 2 can be in cycle 3.

The write lane looks up the oldest write that still needs a lookup: the head of its queue, else the
first such write of the beat in the frame stage (cycle 2), else a write straight from the parser
(cycle 1). A write is therefore looked up in cycle 1 when its lane is idle. A lookup in cycle 1 or 2
is made before the write's reservation is known (in cycle 1 also before its CRC), and if the frame
stage refuses the write, the result is thrown away.

A read is looked up in cycle 2 straight from the frame stage when its queue is empty, and from the
queue otherwise, in both cases once every older write has been looked up, in an earlier cycle or in
the same one. Neither lane looks up in a cycle with
``guard_hold_i``, in which the guard writes a row. The hold only clears ``guard_req_valid_o``.
Which element is offered (queue head or direct lookup) is chosen without it, so the lookup fields do
not wait for the hold, and the guard ignores them in that cycle anyway. The queues hold the target's
element types (``tgt_rd_elem_t`` with the read's count of older writes, and ``tgt_wr_elem_t``),
whose guard fields are filled in at the push.

Both lanes push in arrival order. A write and a read looked up in one cycle are pushed in one
cycle, and the target counts a write pushed with a read as older, so its hazard table holds every
older write when it checks the read. A write never waits for reads. Lines of a write that is not
pushed return to the free lists one cycle after the frame stage.

Write headers can arrive faster than one a cycle, since a 32-byte write takes three slots, so a
read behind many small writes waits for the write lane. In the worst frame, fifteen 32-byte writes
and then a read in beat 11, the last write is looked up four cycles after the read's beat, and the
read goes with it and is pushed six cycles after its beat. A read whose older writes were all looked
up earlier is pushed four cycles after its beat, whatever beat it is in.

The guard swaps a partition's shadow row in at ``frame_boundary_o``. We raise it only in a cycle in
which no request frame is open in the parser and no element of an earlier frame still waits for its
lookup, so every frame is checked against one table. That is the case between frames whenever the
lanes have drained, which under sustained load is every few frames.

A frame's ``fend`` (frame number and the same accept as ``fdec_o``) leaves once both lanes have
pushed all its elements, and no earlier than its ``fdec_o``. A frame number is reused only after its
``fend``.

Frame decision and AWVALID
^^^^^^^^^^^^^^^^^^^^^^^^^^

Good FCS to AWVALID takes four cycles, counted from the last beat on the MAC port to AWVALID at the
HBM port. The table shows a write whose header arrived in an earlier beat (A) and a write whose
header is in the last beat (B, a single 32-byte write takes one beat). Column B is also the review
case of a write in its frame's last beat: its guard lookup starts in its CRC cycle.

.. list-table:: Frame end of a request frame, cycle by cycle
   :header-rows: 1

   * - Cycle
     - A: header in an earlier beat
     - B: header in the last beat
   * - earlier
     - header parsed, looked up and pushed, held in the target
     - 
   * - 0
     - last beat with TUSER on the port
     - last beat with TUSER on the port
   * - 1
     - element CRCs of the last beat, walk
     - CRCs, walk, guard lookup of the write from the parser
   * - 2
     - frame decision from TUSER, the beat's CRCs and reservations, registered
     - decision, guard compare, landing line written
   * - 3
     - ``fdec_o`` accept, the target loads AW from the held write
     - ``fdec_o`` accept and ``wr_elem_o`` with the guard result, the target loads AW from it
   * - 4
     - AWVALID
     - AWVALID

The target releases a held write on ``fdec_o`` and loads its AW register in the same cycle, from the
oldest releasable write of that source, including one pushed in that cycle. A write that is pushed
after its frame's ``fdec_o`` (the write lane was backed up) is released when it is pushed. A write
behind many reads in the same frame does not wait for them, because the lanes are separate.

Frame outcomes
^^^^^^^^^^^^^^

.. list-table:: What a frame that passed the link checks does
   :header-rows: 1

   * - Case
     - Elements
     - Stream
     - ``ack_in``
   * - source session older than recorded
     - dropped
     - none
     - no
   * - echo wrong or missing
     - dropped, ``sess_answer``
     - none
     - no
   * - sequence equal, frame good, all reserved
     - pushed, accepted
     - expected + 1, ACK pending
     - yes
   * - sequence equal, frame good, a reservation failed (or no frame number)
     - undone (``fdec`` and ``fend`` accept 0)
     - BUSY(seq) pending, gap NAKs held back
     - yes
   * - sequence equal, response frame good, overrun
     - dropped
     - NAK(expected) pending at every such arrival
     - yes
   * - sequence equal, bad FCS, bad element CRC, element cut short, malformed
     - undone
     - none
     - unless bad FCS
   * - sequence older (duplicate)
     - dropped
     - ACK pending again
     - unless bad FCS
   * - sequence newer (gap)
     - dropped
     - NAK(expected) pending once, not while BUSY is held
     - unless bad FCS

A duplicate or gap counts only when the frame is whole (good FCS, CRCs and length). A newer source
session (or the first one from a peer) is recorded, resets both receive streams from that peer and
is answered with a control frame. ``sess_restart`` pulses for every newer session except the first.
A frame that echoes our current session marks the session up. Both happen at slot 0, before the
frame's FCS is known, because slot 0 has its own CRC. ``peer_down`` advances our restart count for
the peer, resets its streams and takes the session down, and a frame of that peer still arriving is
then refused.

Response frames are never refused BUSY. A response frame that finds no room in the response lane
for a whole frame is overrun (see Response lane). It still makes the same stream decision as any
other frame, so a duplicate is acknowledged again and a gap is NAKed once, but an overrun frame is
never taken. An in-order one counts as refused and is answered NAK(expected) at every arrival
that overruns. It sets the stream's NAK-sent bit, so that the gap frames behind it are not NAKed
again. A NAK sent only
once for each expected value would not do: when the replay of that frame overruns again, nothing
would answer it, and the sender would wait for its retransmit timer although nothing was lost. The
protocol model of the receive pipeline (``rx_pipeline``) checks this rule. Overrun cannot happen
when every answer is for a tag that we still hold (see Response lane sizing). It can happen for
answers that this does not cover, such as a late answer to a request that we ended by its deadline
and whose tag we have issued again. An in-order frame that overran is not counted.

The acknowledgement and session state of the peer that tx asks about (``link_peer_i``, from a
flop in tx, in the cycle after tx chose the frame) is read from flops in the same cycle. The acknowledgement fields are picked in two AND-OR levels, first by the
low half of the peer number within groups of eight peers and then by the high half among the
groups, to keep the path from the port short (see Combinational paths).
``ack_sent_valid_i`` comes in the same cycle as the ``link_peer_i`` that it names, so what is
cleared is exactly what tx sampled. It clears the pending bits of that peer and turns a NAK or BUSY
back into an ACK with the same number, unless a frame end of that same cycle brings news.

``ack_next_valid_o`` and ``ack_next_peer_o`` name the frame end that the streams take in this
cycle. They come straight from the registers that carry the frame stage's decision to the streams,
so they cover exactly the request and response frames of current sessions. Any news of that frame
is in ``ack_pending_o`` from the next cycle, and no pending bit rises any other way. A frame end
that brings no news (a bad FCS, a gap already NAKed) is named too. tx uses the pair to sample that
peer's link state in the cycle its news appears, ahead of a long replayed frame.

What tx stamps into slot 0 is therefore the registered state, which is a cycle behind the frame
stage: a frame that ends in the cycle tx opens slot 0 for its source is not in it yet. This is safe
for acknowledgements and sessions:

- The expected sequence number only moves forward, so an acknowledgement a cycle old is still
  true. It covers fewer frames, and the newer value goes out with a later frame.
- A frame end in the same cycle as ``ack_sent_valid_i`` for its source sets the pending bit again
  (and its NAK or BUSY, if any), because the frame end is applied after the clear. The news is
  therefore sent with the next frame to that peer.
- A new session of the peer is recorded at its slot 0 and reaches tx a cycle later, in the cycle
  of ``sess_restart``. A frame that tx opens in between still echoes the old session, so the peer
  drops it as a wrong echo and answers with its session, as it does for a frame that crossed the
  change on the wire.

At the top level, ``peer_restart``, ``restart_lost_reads``, ``seq_wrap_lost_ack``,
``ack_sent_cycle`` and ``node_reset_traffic`` (``make test``) run these cases.

Response lane
^^^^^^^^^^^^^

Response frames go through a queue of 512 items: each header, with slot 0 riding on the first
item of its beat and the frame's end on the last item. The lane takes one item a cycle, sends taken
headers to complete (``rsp_hdr_o``) and records complete's answer for the data writer. A response
frame's end waits until all its data is in the read-data buffer, and items of later response frames
wait behind it, so complete always sees the headers of one frame followed by its ``rsp_fend``. The
data writer reads the ring's head beat ahead, even before its frame begins, and lets it go in the
cycle that its last element is answered. A frame therefore ends straight from the lane's second
stage when its last header is answered and its data has left the ring, and the next frame's first
header goes to complete in that same cycle (complete counts a header by the cycle after it). The
read-data buffer is written a cycle after the end, which is safe because complete reads a
response's data no earlier than three cycles after it. Apart from an end item of its own, a frame
costs the lane one cycle a header. The stream has already been updated in the frame stage. If the
peer's streams are reset between the frame stage and ``rsp_fend`` (peer down, or a newer session),
the frame ends with accept 0 and its remaining headers are not sent.

When a frame's last beat holds no header (only data or padding), its end is written into the
frame's newest item in the queue instead, so a frame of 4 read answers, whose last beat carries the
fourth answer's data alone, costs the lane 4 cycles and not 5. The item is written a cycle later,
which keeps the frame decision off the queue, so it needs three items held when the end arrives.
With fewer, the end goes in as an item of its own, which costs a cycle that the lane has to spare.

A frame that is not taken (a duplicate or a gap) still sends its end to the lane, which then drains
its ring beats, but from beat 1 on none of its other items. Beat 0 goes in whole, because the
stream decision comes late in its cycle, so such a frame costs the lane at most four items, and a
cycle for each beat that it left in the ring.

The queue holds items in four banks of 128 words (``fakeregfile_128x64``, one write and one read
port, behind the ``hsk_ram_2p`` wrapper). Item n goes to bank n mod 4, so the four items of a beat
always go to four different banks. The frame stage's items are staged in flops for a cycle, which
keeps the stream decision off the macros' pins, and written in the next. The banks are read in
order, one item a cycle, into a head of four items in flops, from which the lane takes its item.
While the banks are empty, staged items go straight into the head, as far as it has room, and the
rest into the banks. With nothing held at all, the frame stage's first item goes to the lane in its
own cycle, so an idle response header reaches complete as early as before. An amend finds the newest
item wherever it is. In the banks it is a whole-word write from a copy of the newest item in flops,
and the read of that word waits a cycle when it falls in the same cycle. On its way to the head, or
in the head, the amend is applied to the flops.

.. list-table:: Response queue state
   :header-rows: 1

   * - Part
     - Holds
   * - staging register
     - the items of the beat from the frame stage, in arrival order
   * - banks
     - items written and not yet read, up to 512
   * - read in flight
     - the item read from a bank in the cycle before
   * - head
     - up to four items, the oldest first, for the lane

The parser admits a response frame to the lane whole or not at all. At its slot 0 the queue must
have room for the longest frame (46 headers and an end of its own) and for the beat of items in the
frame stage, 51 items in all, and the ring for 12 beats and the beat on its way. A frame that finds
less is overrun: it still passes through the frame stage, which makes its stream decision (see
Frame outcomes), but none of its items and beats reach the lane or the ring.

Landing buffer
^^^^^^^^^^^^^^

Write and atomic data is realigned into the HBM lines of its block. Line k of a block holds block
bytes 128k to 128k+127, with a strobe per byte from the element's mask slot. The buffer has 128
lines in two one-port banks, a line number's lowest bit being its bank. The parser takes the lines a
write needs from the banks' free lists when it meets the header, alternating banks from one line to
the next. Lines are filled in the order they were taken, so the two lines that can be completed by
one beat always sit in different banks. A line is written once, when its last slot has arrived, and
the writer never waits.

The target reads a line with ``land_rd_*``. The read is granted unless the parser writes that bank
in the same cycle, the data follows one cycle later, and the grant returns the line to its free
list. If a write finds too few free lines, it fails its reservation and the frame is refused.

Response data
^^^^^^^^^^^^^

Beats of a response frame that carry data slots are written into a 512-beat ring (two one-port
banks, even and odd beats). Each beat is stored with the frame's number, its first frame slot and
each data lane's element number, in the same RAM word as its data. The banks are RAM macros in
synthesis, whose read data holds only in the cycle after the read, so the beat read ahead is copied
into flops in that cycle and waits there. The writer takes only beats of the frame that the
response lane is on. Frame numbers have ten bits, because frames without data leave no beat in the
ring, and a smaller number could come round again while up to 512 frames wait in the queue. Only
frames that passed the link checks write the ring. The walk of a first beat does not wait for those
checks, and a dropped frame's first beat would otherwise enter the ring under the number of the
next response frame. When complete answers a header (``rsp_hdr_ok_i``), the lane records the
element's result. A beat leaves the ring once every element with data in it has a result, and its
slots of matched elements are written to bank (frame slot mod 8) of the read-data buffer, word =
read tag. At a response frame's end every element without a result counts as unmatched.
``rsp_hdr_o.rot`` is (frame slot of the first data slot - first block slot) mod 8.

The parser counts the beats that each frame stores in the ring, and the frame's end item carries
the count (at most 12). The ring counts the beats of the lane's frame that have left, and the frame
may end once the two agree. The frame number of the beat read ahead still decides whether that
beat belongs to the lane's frame, because the beat can be read before its frame begins.

Response lane sizing
^^^^^^^^^^^^^^^^^^^^

The lane takes one header a cycle, as complete does and as the fabric issues requests, so answers
wait only while the wire brings them faster than that. Every answer that waits in rx holds its tag,
because complete frees a tag only after the lane has handed it the header. The queue therefore
never holds more than the two pools, 256 read and 128 write answers, plus a few items that are not
answers: ends of their own (only while fewer than three items are held) and beat 0 and the end of
frames that are not taken. We size the queue and the ring for any arrival of the answers to tags
that we still hold, with frames back to back at the wire's 75 bytes a cycle and 20 bytes of preamble
and gap per frame. The FCS is left out of the wire time, which brings frames a little early.

A frame of n answers with d data slots each has 1 + n(1 + d) slots. Answers without data (write
answers, SLVERR and DECERR read answers, AtomicStore answers) take one slot, so a full frame holds
46 of them and takes (47 x 32 + 20) / 75 = 20.3 cycles, which is 2.26 answers a cycle. A full frame
of 32-byte read answers holds 23 and brings 1.13 a cycle. Answers of 64 bytes or more come slower
than the lane takes them.

.. list-table:: Peaks of the unit testbench with both pools answered at once, every answer once
   :header-rows: 1

   * - Answers a frame
     - Answers without data, a cycle
     - Queue peak, both pools without data (``rsp_dense``)
     - 32-byte read answers, a cycle
     - Queue and ring peak, read pool of 32 bytes (``rsp_burst``)
   * - 1
     - 0.89
     - 0
     - 0.65
     - 0, 1
   * - 2
     - 1.29
     - 90
     - 0.83
     - 4, 3
   * - 3
     - 1.52
     - 135
     - 0.92
     - 3, 3
   * - 5
     - 1.77
     - 170
     - 1.01
     - 5, 3
   * - 8
     - 1.95
     - 191
     - 1.06
     -
   * - 16
     - 2.13
     - 209
     - 1.12
     -
   * - 23
     - 2.19
     - 214
     - 1.13
     - 40, 21
   * - 46
     - 2.26
     - 219
     -
     -

A frame of one answer without data is 84 bytes on the wire, 0.89 a cycle, and costs the lane one
item, so one-answer frames never build a queue. The read pool refused in full frames (46 five
times, then 26) peaks at 150 items.

The ring fills most when the lane is busy with answers without data while answers with data queue
behind them. In ``rsp_dense`` the 128 write answers and 128 or 192 refused reads come first and the
rest of the read pool follows with 1 to 8 data slots an answer. The queue peaks at 189 items and the
ring at 115 beats (answers of 7 slots). Both pools at once therefore never need more than 220 items
and 115 beats.

The backlog case is the larger one. While the lane works off a backlog it frees our tags at one a
cycle, and the fabric can issue new requests as fast. If the peer still holds answers of ours when
these reach it, it keeps the wire above one answer a cycle and its backlog moves over to us. In
``rsp_backlog`` the peer starts with an answer for every tag and answers each tag again after a
round trip, at the wire's rate, with or without data. With no round trip the queue peaks at 377
items, and the ring at 249 beats when answers without data come in full frames and 32-byte answers
two a frame (``0, h, d, h | d``), so that every such answer holds a beat of its own. Such a frame
brings two beats in 2.4 cycles, faster than any other shape, and the read pool bounds it at 256
beats. Answers with more data come too slowly to hold more (141 beats with 96-byte answers one a
frame).

.. list-table:: Sizes
   :header-rows: 1

   * - Case
     - Items
     - Ring beats
   * - both pools at once, worst frame size and order (``rsp_dense``)
     - 219
     - 115
   * - backlog, tags answered again after 64 cycles (``rsp_backlog``)
     - 318
     - 189
   * - backlog, tags answered again at once (``rsp_backlog``)
     - 377
     - 249
   * - room that a frame must find at its slot 0
     - 51
     - 13
   * - size
     - 512
     - 512

Answers that the tags do not cover can still fill the lane, for example late answers to tags that
we ended by their deadline and issued again, or a damaged frame and its replay that both wait. Such
frames are overrun and answered as Frame outcomes describes.

Counters
^^^^^^^^

``rx_count_o`` pulses once per event for the CSR counters. A discarded frame counts under one
reason only, the first that applies in the order of the table.

.. list-table:: Counter events
   :header-rows: 1

   * - Field
     - Event
   * - ``hdr_crc``
     - first beat with a complete slot 0 whose link-header CRC is bad
   * - ``session``
     - frame dropped for an older source session or a wrong echo
   * - ``fcs``
     - frame that passed the link checks ends with TUSER set
   * - ``truncated``
     - an element was cut short by the end of the frame
   * - ``elem_crc``
     - an element CRC failed, or a header was malformed
   * - ``duplicate``, ``seq_gap``
     - whole frame with an older or newer sequence number
   * - ``refused``
     - request frame refused BUSY (reservation or frame number), or in-order response frame not
       taken because it overran
   * - ``nak_tx``, ``busy_tx``
     - per peer, tx takes acknowledgement state with a NAK or BUSY for a frame (once a frame)

Refusals under load
^^^^^^^^^^^^^^^^^^^

Under load the reservation that runs out is the target's response units. In ``throughput`` (``make
test``), with both nodes reading from each other at every tag, we traced every refusal with a
monitor on the reservation check, which is not part of the testbench. Every one failed on response
units, never on entries, hazards, queue slots, frame numbers, landing lines or the claim:

.. list-table:: Refusals in ``throughput``, seed 82
   :header-rows: 1

   * - Reads
     - Refusals (both nodes)
     - Free units of line 0 / line 1 at the refusal
   * - 32 bytes
     - 2
     - 3 / 26 and 15 / 2
   * - 64 bytes
     - 3
     - 10 / 21, 11 / 21 and 11 / 35
   * - 224 and 256 bytes
     - 26
     - 0 to 12 in both lines, most of them already reserved by reads not yet pushed

A one-line read needs a unit of its own line, and each line has 128. About 230 of the 256 units are
held while answers wait for tx, and the reads fall on the two lines at random, so one line runs dry
while the other still has room for the whole frame. Reads of both lines take a whole word, and the
128 words cannot hold the 256 reads that one source may have open. The first case goes away when a
one-line answer may use either half of a word (a lane swap on tx's read port, a pooled count in
``rsv_i`` and charges of up to two units an element here), which needs the target and tx to change
with rx. The second needs a larger response data buffer, or it stays as the BUSY pacing of large
reads.

Latency and limits
^^^^^^^^^^^^^^^^^^

.. list-table:: Latency at idle, measured in the unit testbench
   :header-rows: 1

   * - Path
     - Cycles
   * - beat with a read header at the port to ``rd_elem_valid_o``, older writes already looked up
     - 4
   * - beat with a read header in beats 1 to 11 to ``rd_elem_valid_o``, behind writes (worst)
     - 6
   * - last beat at the port to ``fdec_valid_o`` and ``wr_elem_valid_o`` (write header in the last beat)
     - 3

The target issues a read two cycles after its push, so six cycles here are eight at ARVALID. The
unit figures are measured with the guard model's hold cycles switched off. A hold in the cycle of a
read's lookup sends the read through its queue, which adds one cycle.

These figures are for a read whose lane holds no earlier read. The read lane looks up one read a
cycle, as HBM's AR channel takes one, so a read behind other reads of its frame waits one cycle for
each. In a frame of five reads, three in beat 0 and two in beat 1, the fifth reaches ARVALID nine
cycles after its beat, and so does the fourth read of a beat that holds four.

In the top-level ``latency`` test (``make test``) a read reaches ARVALID six cycles after the beat
with its header, against eight, and good FCS to AWVALID takes four cycles, against four, both for a
write whose header came in an earlier beat and for one whose header is in the last beat.

Timing
^^^^^^

The guard lookup of a write in cycle 1 comes from the lane walk, which does not wait for the CRCs or
the slot 0 checks, so only the walk and a four-way select sit in front of the guard's RAM address.
Which of the queue head, the frame stage and the parser a lane looks up is decided from flops, and
so is whether a read may go with the last older write. Reads are looked up from flops. The frame stage's longest path runs from the stream state through
the sequence check, the frame number and the reservations of the beat, so the lanes register what
they push into their queues and the frame ends they hand the target, and neither the queue's write
decode nor the target's frame state follows that path. The landing free lists register the pops
that the parser takes late in the cycle, and take them off the read pointer and the count after the
flops in the next cycle, so no adder follows the lane walk. The count that the parser sees is still
exact.

A beat's reservations come late in the cycle, since the response units are counted per line, so
nothing heavy follows them. The frames' pending counts add a beat's reservations one cycle later,
and the frame decision adds that registered count itself, so the frame end stays in its cycle. The
count of reserved writes selects among sums formed from its own flop. The lines of refused writes
are registered as they stand and packed into the landing free ports after the flops, which change
in the same cycle as before. The lanes' item registers (the four push items of each lane and the
last stage of a write's lookup) load for every element of the beat whether or not it was reserved,
so the reservations drive only the registered push valids and never the enable of a wide register.
The reservations are compared against both the target's counts and those its claim leaves to other
sources, and the frame's source picks among the results, so the source compare does not sit in front
of the compares.

The response queue writes its banks from the staging register, so the stream decision that the
frame stage puts into a response item ends at flops. Its bank addresses and write enables come from
the write pointer and the staged count, and the head takes a bank's read data through a four-way
select. The ring's retire decision starts at the read data of the beat read ahead in the cycle
after the read, and the frame end compares two four-bit counts. A peer's restart count counts up
from its own flops, so the peer number of ``peer_down`` only enables the write and no 64-way select
of the table follows it.

Each lane of a beat is checked against the needs of the lanes up to it, not against the verdict
of the lane before, so no lane waits for another. The sums of the passing lanes' needs are formed
from flops and kept as they are (``keep``, because synthesis otherwise folded the select back into
one add after the admit), and the frame's admit selects among them last, into the held counts
(``u_frame.u_reserve.held_q``). In the whole-block synthesis at the slow corner (``make synth``,
synthesis document, Synthesis results) rx meets the clock by 230.2 ps, at the count of reserved
writes of the request lane (``u_req.writes_reserved_q``), at the end of a path from the frame end
register through the session and stream checks and the admit.

Combinational paths
^^^^^^^^^^^^^^^^^^^

Every other output of rx comes from a flop. A synthesis of rx alone at the slow corner (``make
io-paths IO_UNIT=hsk_rx``, on 0c4d005) finds these paths and no others, and every one of them meets
the layout constraints' port budgets. The table gives the worst slack of each.

.. list-table:: Input to output paths through logic alone
   :header-rows: 1

   * - From
     - To
     - Slack
     - Reason
   * - ``rst_ni``
     - ``mac_rx_rsp_o`` (TREADY)
     - +296 ps
     - TREADY is low in reset and high from the first cycle after it, so no beat is taken in reset
       and the first beat after it is.
   * - ``link_peer_i``
     - ``link_state_o``
     - +49 ps
     - tx reads the acknowledgement and session state of the peer whose slot 0 it builds in the same
       cycle. The state comes from flops and only the peer select is in the path.
   * - ``guard_rsp_i``
     - ``rd_elem_o``, ``wr_elem_o``
     - +508 ps
     - The guard's relocated block, verdict and epoch join the element in the cycle it is pushed,
       which saves a cycle of read latency.
   * - ``guard_hold_i``
     - ``guard_req_valid_o``
     - +218 ps
     - No lookup starts in a cycle in which the guard writes a row.
   * - ``land_rd_valid_i``, ``land_rd_line_i``
     - ``land_rd_ready_o``
     - +427 ps
     - A landing line read is granted unless the parser writes the same bank in that cycle.

``link_peer_i`` to ``link_state_o`` keeps little margin: the acknowledgement fields are picked in
two levels, the session fields in one. The layout gives this pair of ports a budget of its own
(synthesis document, Ports and hold). The path would go away if rx registered the state of the peer
it was asked for and tx took it a cycle later, which would add a cycle to every frame's slot 0.

Verification
^^^^^^^^^^^^

The unit testbench (``tb_rx``) drives frames into the MAC port and models the guard (fixed
relocation, one partition without windows, two ports), the target (reservation counters, frame
numbers, line reads with random gaps) and complete (read tags below 200 are live). A reference model
of sessions and streams, written from the specification, predicts each frame's outcome, its pushes
and acknowledgements, and the testbench checks element fields, landing line contents and strobes,
read-data buffer contents and the acknowledgement state that tx would sample. It covers the link
checks, every frame outcome above, newer, stale and wrong-echo sessions, peer down, busy frame
numbers, response frames without data between frames with data, random bursts of back-to-back frames
with bad FCS, truncation and element CRC errors, frames whose last data slot or header is cut
short with good FCS (``+test=trunc``, write data, atomic operands and read response data), bursts
of every answer of both tag pools at the MAC model's pace (``+test=rsp_burst``, see Response lane
sizing), floods of full frames from a go-back-N sender
(requests, responses and landing buffer exhaustion), and a reset in mid-traffic followed by a frame
in the first cycle after reset. Every landing line is back in its free list at the end. The guard
model raises a hold cycle now and then, and the testbench checks that no lookup falls in one, that
every ``fend`` repeats its ``fdec`` and that every frame refused BUSY is reported to the target.

The read-latency test (``+test=read_beats``) sends frames at idle, beats back to back, in which a
read header lands in each of beats 1 to 11, behind 32-byte writes, behind writes and atomics of
random sizes, and behind a read and writes. Every such read must be pushed within six cycles of its
beat.

Three tests load the response lane with answers that come faster than one a cycle, paced at 75
bytes a cycle with 20 bytes between frames. Every frame in them is whole and good, so the testbench
expects every one in order to be taken at its first arrival.

- ``+test=rsp_dense`` sends the read pool refused (SLVERR and DECERR) in full frames, 46 five times
  and then 26, both pools without data in frames of 1, 2, 3, 5, 8, 16, 23 and 46 answers, and both
  pools with the write answers and 128 or 192 refused reads ahead of reads with 1 to 8 data slots.
- ``+test=rsp_backlog`` answers every tag once and then answers each tag again after the lane has
  handed it to complete, 64 cycles later with full data checks, and at once in shapes that fill the
  queue or the ring most, with headers and frame outcomes checked.
- ``+test=rsp_overrun`` sends more answers than the tags allow from a go-back-N sender, 40 full
  frames of refused reads replayed from each NAK. After every round that left a frame not taken, the
  acknowledgement state must be NAK(expected). The replay of a NAKed frame that finds the lane full
  again must be NAKed again, and a duplicate that finds it full must be acknowledged again. Every
  frame must be taken exactly once in the end.

The line-rate test (``+test=line_rate``) streams full frames of every element mix (reads, writes,
atomics, a mix of the three, read responses, write responses, a mix of both) and frames of one or
two 32-byte reads or read responses, paced at the MAC's 75 bytes a cycle with 24 bytes of framing.
Where the line rate would bring one lane more than one element a cycle (frames of reads only, or of
write responses only), frames are paced at one element a cycle. The target model frees a read's
queue slot two cycles after its push and a write's two cycles after its frame decision. Every frame
must be accepted, with no BUSY and no overrun.

``hsk_rx_stream`` is also proved at two peers with 3-bit sequence numbers (property directed
reachability, so the proof is unbounded, ``hsk_rx_stream_ack`` in ``make formal``). The expected
value moves only by one accepted frame or to zero on a reset, a NAK is raised only by a frame end,
once until a frame is taken and never while a BUSY is held, BUSY is presented only while held, and
the check sees the update of a frame ending in the same cycle. Each of these properties failed on a
copy of the module with a planted fault. The proof leaves the overrun input at its default of zero,
so the NAK of an in-order frame that overran, which repeats at every arrival, is covered by
``+test=rsp_overrun`` and by the protocol model, not by the proof.
