Receive
~~~~~~~

The receiver parses frames from the MAC as they arrive and never applies backpressure. It checks
slot 0 and every element header, decides per frame whether the frame is taken, and hands request
elements to the guard and the target and response elements to complete. It also owns the receive
side of every stream, the session table and the landing buffer for write data.

Work is split between a parser, which handles a whole beat (four slots) every cycle, and an element
pipeline, which handles one element a cycle. The parser turns slot 0 and each element header into an
item for the pipeline, writes request data into the landing buffer and puts beats with response data
into a small ring. Everything that depends on the stream state (taking a frame, pushing its
elements, acknowledging it) happens in the pipeline, in arrival order.

.. list-table:: Parts
   :header-rows: 1

   * - Module
     - Job
   * - ``hsk_rx``
     - top level, TREADY
   * - ``hsk_rx_parse``
     - input register, slot CRCs, slot 0 checks, element walk, landing line allocation
   * - ``hsk_rx_items``
     - item queue (48 items, up to four in and one out a cycle)
   * - ``hsk_rx_elem``
     - element pipeline: guard lookup, session and stream checks, reservations, pushes, frame ends
   * - ``hsk_rx_session``
     - per-peer session table
   * - ``hsk_rx_stream``
     - per-peer, per-class stream state and acknowledgements
   * - ``hsk_rx_land``, ``hsk_rx_freelist``
     - landing buffer, line assembly, line free lists
   * - ``hsk_rx_rspdata``
     - response data ring and read-data buffer writes

Parser
^^^^^^

A beat is registered at the port and parsed in the next cycle. The four CRC-16 checks run in
parallel, each through the package's ``crc16_tree`` (one XOR tree per CRC bit, because the serial
form is too deep for one cycle). Slot 0 passes when the destination MAC, EtherType, link-header CRC, version and destination
peer are right, the source peer exists and ``link_en`` is set. A frame that fails is dropped whole
and leaves no trace, not even an acknowledgement.

Headers are found by a chain over the four lanes. The first header is slot 1, and each header's
length (one slot for a read, two plus the touched slots for a write or atomic, the touched slots for
a response with data) gives the position of the next. A kind of zero, or the end of the frame, ends
the walk, so MAC padding is harmless. Missing bytes of the last beat read as zero. The chain does
not wait for the CRC. A header with a bad CRC still sets the next position, and the frame is refused
at its end anyway. So does an unknown kind, or a first byte above the last.

Each slot 0 and each header becomes an item. The frame's end rides on its last item, or on an item
of its own when the last beat holds none. A frame is admitted only if the item queue has room for
its slot 0 and its end. Otherwise it is dropped whole, as if lost on the wire. Element items are
written only while the queue has room for a whole beat of items and the frame's end. A frame that
runs out of room (overrun) stores nothing more and is refused at its end. The queue holds 48 items,
enough for a frame of 46 reads arriving one beat a cycle while the pipeline takes one item a cycle.

Element pipeline
^^^^^^^^^^^^^^^^

The pipeline takes one item a cycle into its stage 0 register, straight from the parser when the
queue is empty.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Stage
     - Slot 0 item
     - Element item
   * - 0
     - ``frame_boundary_o`` for a request frame
     - guard lookup for a request element
   * - 1
     - session check, stream check, frame number
     - reservation check, response header to complete
   * - 2
     - (frame end, if merged)
     - push to the target with the guard result, response result to the data writer, frame end

The guard is asked for every request element in stage 0, before its CRC is known, and its answer
comes back exactly in stage 2. The request and ``frame_boundary_o`` leave from the stage 0 register,
because the guard must have its RAM address early in the cycle, and the item queue's fall-through
from the parser arrives too late for that. Reservations are checked in stage 1 against ``rsv_i``,
minus what the element in stage 2 is pushing in that cycle (``rsv_i`` has not seen it yet). A read
needs a response entry, a response unit and a read-queue slot. A write needs an entry, a hazard entry
and a write-queue slot, and an atomic all four. Writes also need their landing lines, which the
parser has already taken. Once one element of a frame fails, no later element of that frame is
pushed.

A request frame gets a frame number (0 to 15 in turn) at its slot 0 when it is taken, unless
``rsv_i.fnum_busy`` shows that number still in use. Then the frame is refused BUSY without a number
and without ``fend``. Every numbered frame gets exactly one ``fend``, in the cycle of its last push
or later. Reads are pushed as soon as they pass, so a read's push can come long before its frame
ends.

A response frame's end waits until all its data is in the read-data buffer, and items of later
response frames wait behind it, so complete always sees the headers of one frame followed by its
``rsp_fend``. Request and control items go on meanwhile.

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
   * - sequence equal, frame good, a reservation failed (or no frame number, or overrun)
     - undone (``fend`` accept 0)
     - BUSY(seq) pending, gap NAKs held back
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
the peer, resets its streams and takes the session down, and a frame of that peer still in the
pipeline is then refused. Response frames are never refused BUSY. An overrun response frame is
simply discarded, and the gap NAK or the retransmit timer brings it back.

The acknowledgement state of the peer that tx asks about (``link_peer_i``) is read from flops in the
same cycle. ``ack_sent_valid_i`` clears the pending bits of that peer and turns a NAK or BUSY back
into an ACK with the same number, unless a frame end of that same cycle brings news.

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
list. Lines of a write that the pipeline did not push (bad CRC, failed reservation, frame not taken)
return in stage 2. If a write finds too few free lines, it fails its reservation and the frame is
refused.

Response data
^^^^^^^^^^^^^

Beats of a response frame that carry data slots are written into a 16-beat ring (two one-port banks,
even and odd beats), with each data lane's element number and the frame's number. The writer takes
only beats of the frame that the pipeline is on. Frame numbers have six bits, because frames without
data leave no beat in the ring, and a smaller number could come round again while a frame waits.
When complete answers a header (``rsp_hdr_ok_i``), the pipeline records the element's result. A beat
leaves the ring once every element with data in it has a result, and its slots of matched elements
are written to bank (frame slot mod 8) of the read-data buffer, word = read tag. At a response
frame's end every element without a result counts as unmatched. ``rsp_hdr_o.rot`` is (frame slot of
the first data slot - first block slot) mod 8. A response frame that finds the ring full is
discarded (overrun).

Latency and limits
^^^^^^^^^^^^^^^^^^

.. list-table:: Latency at idle, measured in the unit testbench
   :header-rows: 1

   * - Path
     - Cycles
   * - beat with a read header at the port to ``rd_elem_valid_o`` (header in the first beat)
     - 5
   * - last beat at the port to ``fend_valid_o`` (write header alone in the last beat)
     - 4
   * - last beat at the port to ``fend_valid_o``, write in the last beat behind 28 reads
     - 26

A header behind slot 0 in the same beat waits one cycle for it, and every element waits for the
elements ahead of it, since the guard takes one lookup a cycle. With the target's two cycles from
``rd_elem_valid_o`` to ARVALID, a read reaches the HBM port seven cycles after its beat, within the
eight-cycle target. With its two cycles from ``fend`` to AWVALID, a write alone in a frame's last beat
reaches AWVALID six cycles after the beat, two more than the four-cycle target, and a write behind
many reads later still. Sustained traffic of more than one element a cycle (frames of small reads or
small responses at line rate) overruns the item queue. Request frames are then refused BUSY and
response frames discarded, and the senders replay them.

Timing
^^^^^^

The guard request is registered in stage 0, which takes the slot 0 checks, the lane walk and the item
queue's fall-through off the path into the guard's RAM address. It costs one cycle on every element
and every frame end. The landing free lists register the pops that the parser takes late in the
cycle, and take them off the read pointer and the count after the flops in the next cycle, so no
adder follows the lane walk. The count that the parser sees is still exact.

Synthesized together with the guard at the slow corner, with the RAMs as macros and 40% of the period
given to the far side of every port, the two units are about 170,000 cells, 39,000 of them flops.
The guard's RAM address then has about 80 ps to spare and the free-line counts over 900 ps. The
longest path left starts at the stage 1 register and runs through the session compare of slot 0 (a
20-bit serial-number compare) and the stream check into the frame state (``acc_refused_q``,
``next_fnum_q``). It misses the clock by about 150 ps in that run and by about 250 ps in the
whole-block synthesis.

Verification
^^^^^^^^^^^^

The unit testbench (``tb_hsk_rx``) drives frames into the MAC port and models the guard (fixed
relocation, one partition without windows), the target (reservation counters, frame numbers, line
reads with random gaps) and complete (read tags below 200 are live). A reference model of sessions
and streams, written from the specification, predicts each frame's outcome, its pushes and
acknowledgements, and the testbench checks element fields, landing line contents and strobes,
read-data buffer contents and the acknowledgement state that tx would sample. It covers the link
checks, every frame outcome above, newer, stale and wrong-echo sessions, peer down, busy frame
numbers, response frames without data between frames with data, random bursts of back-to-back frames
with bad FCS, truncation and element CRC errors, floods of full frames from a go-back-N sender
(requests, responses and landing buffer exhaustion), and a reset in mid-traffic followed by a frame
in the first cycle after reset. Every landing line is back in its free list at the end. It passes on
seeds 1 to 15 with 1,000 to 1,500 random frames each, and from a random initial state of the unit's
flops.

``hsk_rx_stream`` is also proved at two peers with 3-bit sequence numbers (property directed
reachability, so the proof is unbounded, ``hsk_rx_stream_ack`` in ``make formal``). The expected value moves only by one accepted frame or to
zero on a reset, a NAK is raised only by a frame end, once until a frame is taken and never while a
BUSY is held, BUSY is presented only while held, and the check sees the update of a frame ending in
the same cycle. Each of these properties failed on a copy of the module with a planted fault.
