Transmit
~~~~~~~~

The transmitter builds one frame at a time, for one peer and one class, and streams it to the MAC
while it is still being built. Request elements come from the shaper's grants, with their
descriptors and write data read from ingress. Response elements come from the target, with their
data read from the response data buffer. Every request and response frame is written to the replay
buffer beat by beat as it leaves, and stays there until the peer acknowledges it. Frames that the
peer asks for again, or that time out, are replayed go-back-N from there. Control frames (slot 0
only) carry acknowledgements and session state when no other frame to that peer is due. The unit
also owns the send side of sessions: it spaces our own restarts, abandons the streams with a peer and
keeps the per-peer stream generation that tells old requests from new ones.

The unit has these parts:

.. list-table:: Parts
   :header-rows: 1

   * - Module
     - Job
   * - ``hsk_tx``
     - the unit's top, which connects the parts below
   * - ``hsk_tx_arb``
     - front end: what to fetch next, runs and class arbitration
   * - ``hsk_tx_ctrl``
     - interval ticks, control frames due and session probes
   * - ``hsk_tx_session``
     - restarts, peers down, abandonment and stream generations, local errors and fault reports,
       counter events, blocked peers
   * - ``hsk_tx_fetch``
     - three-stage fetch of descriptors and data into a four-entry element queue
   * - ``hsk_tx_pack``
     - slot 0, packing element slots into beats, frame ends
   * - ``hsk_tx_ack``
     - acknowledgement deadlines of the open frame: when it ends, when its first beat goes, when
       its slot 0 takes the link state again
   * - ``hsk_tx_out``
     - output queue to the MAC, with the first beat of a data frame held back
   * - ``hsk_tx_replay``, ``hsk_tx_replay_buf``
     - sequence numbers, frame chains per stream, acknowledgements, go-back-N replay, retransmit
       timers, replay lines and their free list

Fetch pipeline
^^^^^^^^^^^^^^

The front end takes at most one element a cycle, a grant or a response. The
shaper's grant comes from flops, so the front end decides early in the cycle. A grant reads its
descriptor in the accept cycle. In the next cycle we build the element header and its CRC-16 from
the descriptor and read the mask and the touched data slots from the write-data buffer, all macros
at once. In the third cycle the data arrives and the whole element (up to ten slots) is captured
into the element queue. A response follows the same three stages with its data from the response
data buffer, and its unit is released the cycle after that read. Data slots are packed from the
first touched block slot, so a 64-byte write to block bytes 96 to 159 carries header, mask, block
slot 3 and block slot 4.

Acceptance is credit based. An element is taken only if the elements in stages one and two plus
those queued are fewer than four, so the queue can never overflow and the fetch never waits.

Each queue entry keeps the stream generation its peer had at the handshake, which is also the
generation that complete records for a grant. An entry that waits across an abandonment of its peer
is stale. It is taken as soon as there is room, without waiting for the peer's session, window or
replay, and the packer skips it, returning its lines and, for a response, its data unit. A stale
grant is never completed here as a grant to a peer that is down: complete ends it in its
abandonment sweep, or the fetch completes it locally when its descriptor is older than the
generation of its handshake. For example, when peer 5 restarts while a read for it waits in the
queue, the read is taken a cycle later, skipped, and complete ends its tag with SLVERR. A response
offered in the cycle of its peer's abandonment belongs to the old streams and gets the generation
before it (the target offers none in that cycle).

Packing and frame ends
^^^^^^^^^^^^^^^^^^^^^^

A frame opens when the packer is idle and an element is queued or on its way (control frames are
the exception, see Sessions and control frames). In the opening cycle we register slot 0's own
fields (peer, class and the stream's sequence number) with their share of the CRC. In the next
cycle ``link_peer_o`` names the frame's peer to rx and ``ack_sent_valid_o`` pulses, both from
flops, rx returns that peer's ``link_state_i``, and slot 0 is completed with the link state and
its share of the CRC (the CRC is linear, so the shares combine by XOR). The pulse also comes, with
the open frame's peer and in the cycle of that decision, when that frame's slot 0 takes the link
state again before its first beat has left (see Acknowledgement latency). That decision comes from
flops through a short select and not through the frame choice. rx treats both alike: it clears the peer's pending
acknowledgements, and a frame end in the same cycle sets them again, so news of that cycle goes
with a later frame. The frame choice, and ``sess_up_i`` in it, therefore reach no port to rx. Every CRC-16 in tx, here and in the element header, is the package
function ``crc16_tree``, one XOR tree per bit, which rx uses too. Slot 0 is the first slot of a
hold register of up to four slots. Each cycle, up to four slots of the head element join the held
slots. A full beat is pushed to the four-entry output queue only once a later slot of the frame
exists, because until then the held slots may still have to become the last beat.

When the frame opens from a queued element of at most three slots (a read request, or the answer to
a read of up to 64 bytes), that element joins slot 0 in the opening cycle, in lanes 1 to 3 of the
hold register. A frame of small elements therefore costs the packer no cycle of its own, and the
packer pops an element every cycle across frame boundaries. A larger element starts in the next
cycle, because the beat that it would fill carries slot 0, which is only complete then. A data
frame never opens in the cycle after another frame opened, so every such frame still takes at least
two packer cycles. Control frames are the exception (see Sessions and control frames), and a
replayed frame may open in the cycle in which a control frame pushes its beat (see Acknowledgement
latency).

The frame ends (the held slots are pushed with TLAST) in these cases:

* the next element starts a new run (another peer or class, or the run is full);
* the frame is not yet on the wire and nothing more is queued or being fetched for it;
* the frame is on the wire and the beat now leaving the output queue is its last one, so TVALID
  would drop next cycle;
* a control frame to another peer has been due for two cycles, and the head element's last slots
  have just been packed or no element is at hand;
* an acknowledgement would otherwise reach the wire too late: the one that slot 0 carries, while
  the first beat is still in the hold register, or news for the frame's own peer that came after
  its first beat left (see Acknowledgement latency).

The third rule is what keeps TVALID high inside every frame. We never wait for an element that is
not yet fetched. If the MAC drains the output faster than elements arrive, the frame simply ends
early, and the rest of the run goes into the next frame. The MAC can drop TREADY at any time, and
the output queue holds the beat.

On its own the third rule makes frames short whenever elements come slower than the wire. Answers
to 32-byte reads arrive at one a cycle (two slots), while the wire takes a beat of four slots a
cycle, so a response frame ran dry after about three answers. When each new frame still cost the
packer its opening cycle, tx took only 0.74 answers a cycle. To avoid this, the first beat of a data
frame is held back in the output queue (TVALID low) until one of these holds:

* the output queue holds at least two beats, so the frame has a lead;
* the beat is also the last one of its frame;
* nothing more can join the frame (no further element queued and none following in the fetch stage);
* a control frame was picked in the cycle before;
* the news that slot 0 carries has reached the age budget of Acknowledgement latency.

Each of these comes from a flop (the last one from the pick register of Sessions and control
frames), so TVALID depends on no input of the unit.

The first beat is marked in the queue's TUSER bit, which is cleared towards the MAC. A frame counts
as on the wire, for the third rule, only from the cycle its first beat is shown. Until then the
packer keeps filling it as if it had not started. Once shown, a beat stays valid until it is taken.
A one-beat frame is never held, so an idle read, answer or control frame is as fast as before, and
replayed frames are never held. With the hold and the element taken in the opening cycle,
``one_way_reads`` (make test) reads 29.4 bytes a cycle. A lead of one beat (no hold) gave 28.8 with
219-byte frames and a lead of three beats 28.5 with 423-byte frames, so the lead is kept at two.
Releasing a held beat earlier than the acknowledgement budget asks for costs the test too: at 9
cycles it read 28.6. What is left of that test's loss is the read tags' round trip (see Line rate).

The output queue is four beats deep so that the packer can run ahead of the MAC. A 256-byte write
takes the packer three cycles for its 2.5 beats, and the MAC takes beats in bursts when its credit
allows. With two entries the queue ran dry in such bursts while the next write was already queued,
and the third rule then ended request frames after one or two writes. With four, a run of 256-byte
writes leaves four to a frame (41 of 47 slots) when the replay lines and the window allow it.

At idle a read reaches the wire five cycles after its grant. The grant is accepted into the queue
in cycle 0 and taken in cycle 1. In cycle 2 the header is built and the frame opens from the element
in stage one. Slot 0 is completed in cycle 3, and in cycle 4 the element joins it and the frame is
closed because nothing else is coming. TVALID is high in cycle 5. A frame takes at least two packer cycles, which is about what the MAC
needs for a one-beat frame with its FCS, preamble and gap.

.. list-table:: Pipeline latency at idle
   :header-rows: 1

   * - Path
     - Cycles
   * - grant handshake to TVALID
     - 5
   * - response handshake to TVALID
     - 5

Runs and class arbitration
^^^^^^^^^^^^^^^^^^^^^^^^^^

A run is a sequence of elements for one stream (peer and class) that the front end takes while the
shaper or the target keeps offering elements for the same peer. A run is at most 46 element slots,
so it always fits in one frame with slot 0. A run ends when the offered element is for another
peer or does not fit. A cycle with nothing on offer does not end the run, so a late grant can still
join a frame that is on the wire. A cycle in which only the other side offers, right after the run's
own side offered an element for the run's peer, does not end it either: the other side waits that one
cycle. The shaper can miss a cycle between two grants, and without this a response taken in that
cycle would end the request frame after one write.

At a run boundary a deficit counter splits the link between requests and the response side
(responses and control frames). It counts slots, plus two slots for each run to cover slot 0, FCS,
preamble and gap. Requests add and the response side subtracts. The response side wins while the
counter is zero or above, and requests win while it is negative. The charges of a cycle are
registered and added to the counter at the start of the next cycle, from flops, so the arbiter sees
the same value as with the add at the end of the cycle while the take decision stays off the adder. The counter saturates at plus and
minus 64 slots, so a long stretch of one class alone buys the other class at most about one frame of
catch-up.

A run also ends early when its side is ahead by a whole frame and its overhead (49 slots) while the
other side has an element on offer. Without this a run of 46 small reads, which the packer may cut
into several frames because the MAC drains faster than one read a cycle arrives, would hold
responses off the link for all of them.

Control frames never pass through the element queue. The packer opens them itself at a frame
boundary (see Sessions and control frames), and each one counts as three slots for the response side.

Line rate
^^^^^^^^^

The front end takes at most one element a cycle, and the packer packs at most one element a cycle
(up to four of its slots). With both directions loaded, each transfer of a node passes its tx twice,
because tx sends our request and also our answer to the peer's request of the same kind. The table
gives the rate that this allows per node, with the packer cycles an element needs (one per group of
four slots, plus the opening cycle of a frame whose first element has four slots or more), against
the wire's rate that ``throughput`` (make test) uses.

.. list-table:: Rate limit of one element a cycle, both directions loaded
   :header-rows: 1

   * - Access
     - Request and answer slots
     - Packer cycles a transfer
     - tx limit (bytes a cycle)
     - Wire's rate (bytes a cycle)
     - Limit against the wire
   * - 32-byte read
     - 1 and 2
     - 2
     - 16.0
     - 24.1
     - 66%
   * - 64-byte read
     - 1 and 3
     - 2
     - 32.0
     - 36.1
     - 89%
   * - 256-byte read
     - 1 and 9
     - 4, and one an answer frame
     - 64.0
     - 57.8
     - 111%
   * - 32-byte write
     - 3 and 1
     - 2
     - 16.0
     - 18.0
     - 89%
   * - 64-byte write
     - 4 and 1
     - 2, and one a request frame
     - 32.0
     - 28.9
     - 111%
   * - 256-byte write
     - 10 and 1
     - 4, and one a request frame
     - 64.0
     - 52.3
     - 122%

So 32-byte and 64-byte reads and 32-byte writes cannot reach 90% of the wire's rate in
``throughput`` while tx takes one element a cycle, whatever the shaper and the target offer. That
needs a front end that takes a grant and an answer in the same cycle, and a packer that packs two
small elements of one stream a cycle. Neither is built.

.. list-table:: Measured with both directions loaded, ``throughput`` (make test), node 0 and node 1
   :header-rows: 1

   * - Access
     - Before the opening cycle was removed
     - Now
   * - reads of 32 / 64 / 224 / 256 bytes
     - 12.2 to 14.4 / 22.6 to 31.9 / 47.1 / 48.3 to 48.4
     - 13.4 to 17.2 / 26.2 to 28.1 / 48.1 / 50.5 to 51.2
   * - writes of 32 / 64 / 224 / 256 bytes
     - 12.2 to 14.1 / 24.0 to 24.4 / 47.2 to 47.5 / 49.0 to 49.5
     - 13.6 to 15.7 / 25.4 to 25.5 / 46.9 to 48.2 / 49.7 to 50.5

The two nodes share the 32-byte reads unevenly, and together they run at 96% of tx's limit. The
reads of 224 and 256 bytes lose the rest to request frames that the peer refuses BUSY and that are
replayed (24 to 28 in the window).

With one node reading 32-byte blocks from the other (``one_way_reads``), the answering tx sends
nothing but answers, and its limit of one a cycle is the test's own rate of 32 bytes a cycle. The
test reads 29.4. What is missing is the read tags' round trip: 256 tags at 0.9 reads a cycle come
back after about 285 cycles, and one read a cycle needs 256. A longer first-beat hold builds longer
frames but adds to that round trip (see Packing and frame ends).

Replay buffer
^^^^^^^^^^^^^

The replay buffer holds 512 lines of 128 bytes in eight one-port 256 x 256 macros (two banks by the
top line bit, four lanes). Each beat of a request or response frame takes one line. Control frames
are never written.

Free lines form a linked list. Lines are popped in list order, so the lines of one frame are already
linked to each other when they are written. The frames of one stream are linked by rewriting the
next pointer of the stream's last line when its next frame writes its first line, which gives each
stream one chain from its oldest frame to the newest. A per-line end-of-frame flag marks the frame
boundaries in the chain. The next pointers and flags are flops, because the list must be valid
straight out of reset and is read and written in the same cycle.

A cumulative acknowledgement for next sequence number n moves the frames below n from unacknowledged
to returnable. All three ack kinds (ACK, NAK, BUSY) name the next frame the peer expects, so all
three release the frames below it. An acknowledgement is ignored unless it advances by between 1 and
the number of ended unacknowledged frames. A walker returns the lines of returnable frames one line
a cycle, round robin over streams. Since at most one line is written a cycle, this keeps up. The
mask of streams after the last one walked is taken from the walker's stream register a cycle late,
which keeps the 128-bit shifter out of the walker's loop. Any stream with lines to return is a
correct choice, so the late mask only changes the order. The line being returned sits in a register
that is loaded with the picked stream's head (a one-hot select in the pick cycle) and then follows
the next pointer of each line returned, so the chain lookup starts from a flop and not from a
128-way select of the heads. The walked line's end-of-frame flag comes
through two table lookups, so a frame whose last line has gone is taken off its stream's count of
returnable frames a cycle later, and the count reads one less until then.

Line accounting
"""""""""""""""

Lines are counted per class as held (reserved or written). A class may use the shared half and its
own quarter of the lines, but never the part of the other quarter that the other class has not
taken. An element reserves ceil((s + 1) / 4) lines when it is taken, where s is its slot count. The
packer can end a frame at any element boundary, so a run can turn into several frames, each with its
own slot 0. Reserving per element with room for a slot 0 of its own covers every such split, since
ceil((1 + s1 + s2) / 4) is never more than the two elements' reservations. When a frame ends the
packer returns what its elements reserved minus the lines it wrote. The replay control registers
that return and takes it off the held count a cycle later, so the packer's frame decision does not
run into the held-count adders. A class then shows fewer lines available for that one cycle.

For example, a run of two 256-byte writes (ten slots each) reserves 3 + 3 lines. As one frame it has
21 slots, which is six lines, so nothing is returned. If the output runs dry between them it becomes
two frames of 11 slots and three lines each, again six lines.

Sequence numbers and windows
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each stream has its own sequence number of ``Cfg.SeqW`` bits, stamped into slot 0 when the frame
opens and zero-extended on the wire. Control frames carry 0. A stream may have at most
min(2^(SeqW-1), lines) frames unacknowledged. Elements still in the fetch pipeline can each become a
frame, so an element is taken only while the stream's unacknowledged frames plus all elements in the
pipeline stay below that limit.

Sessions and control frames
^^^^^^^^^^^^^^^^^^^^^^^^^^^

No request or response is taken for a peer whose session is not up, and ``peer_blocked_o`` tells the
shaper so one cycle later. ``peer_blocked_o[p]`` is also set while the request stream to p is at its
window, while the request class has fewer than three lines available, and while the link is
disabled.

A control frame is due for peer p for three reasons:

.. list-table:: Control frames
   :header-rows: 1

   * - Reason
     - Due when
   * - acknowledgement
     - ``ack_pending_i[p]`` is set
   * - session probe
     - not ``sess_up_i[p]``, and ``peer_wanted_i[p]`` or p is down
   * - session answer
     - ``sess_answer_valid_i`` named p

Any frame to p serves all three, because every slot 0 carries the current acknowledgements and
sessions. Probes and answers share one rate limit per peer. A peer may get a session frame on the
fifth quarter-interval tick (the stream timers' tick, every ``RTX_TIMEOUT / 4`` + 1 cycles) since
its last frame, so two of them are always more than one interval and at most five ticks apart. The
session-due term takes ``peer_wanted_i`` and ``sess_up_i`` from registers, a cycle late, which
keeps these inputs off the picks below. With ``RTX_TIMEOUT`` = 1,024 a probe becomes due 1,029 to
1,285 cycles after the last frame to that peer.

``hsk_tx_ctrl`` counts for every peer the cycles its control frame has been due (four bits,
saturating), leaving out cycles in which the MAC stalls a beat, so that the wait is the age of the
news that no frame carries yet, counted as the acknowledgement bound counts it. The stall is taken
from a register a cycle late, to keep TREADY off every peer's wait, and a wait starts at 1 as
though its first cycle were not stalled. The wait then reads one more than the unstalled cycles
after a stalled cycle, and never less. rx clears what a new frame carries in the cycle after the
frame choice, which is also the cycle in which the frame samples it, so ``ack_pending_i`` of that
peer is left out in that cycle and its wait starts again from the next. A second sample of an open
frame's slot 0 is cleared in its own cycle, and a peer still due a cycle later has news of that
cycle, so its wait starts again from 1. A peer due only for a session probe or answer counts to 1
and stops: those frames have no latency bound, so an acknowledgement that has waited two cycles
goes ahead of any number of them, and they never end a data frame. Each cycle it registers two
picks: the peer that has waited longest, and the one that has waited longest apart from the peer
shown to the packer in that cycle. Ties go round robin after the peer served last. The waits are
compared only among the peers that were due in the cycle before
(a register), less the peer of a frame that opened in that cycle, because the 64-way comparison is
too deep to follow ``ack_pending_i`` and ``cfg_i`` in the same cycle. A peer that is due now and
not among those has waited least, and one of them is picked round robin when none of those is due.
A peer whose frame is chosen in the picking cycle is still counted as due, because rx clears its
pending acknowledgement only later, and leaving the packer's choice out of the pick keeps that path
within the clock. In the next cycle the first pick is shown unless a frame to that peer
opened in the cycle before, and then the second pick stands in when it was computed without that
peer. Otherwise nothing is shown for a cycle. An acknowledgement is therefore due at the packer
from the second cycle after ``ack_pending_i`` rises.

We find the longest wait without comparing waits against each other. Each peer's wait is decoded
to one of 16 values, and every value has its own OR tree over the peers that can be picked. The
highest value with any peer is the longest wait, and the peers at that value go to the round-robin
prefix tree. For example, with peers 3 and 9 at a wait of 5 and peer 12 at 2, value 5 is the highest
present, so peers 3 and 9 remain and the one after the peer served last is picked. The second pick
must leave out the peer shown, which is only known a few gates into the cycle (it depends on
``sent_q``). To keep that off the OR trees and the round-robin trees, we form the second pick in
full for each peer that can be shown (over all but the first pick and over all but the second
pick), and the shown peer selects one of the two at the end, or the first pick when none is shown.
The flags that the second pick is alone and that its news is young are formed the same way. The
peers that can be picked are registered from the terms they are made of, so no decode of the last
frame's peer sits in front of the trees. The picks are the same as those of a full comparison of
the waits.

At every frame boundary the packer opens the control frame before any new or replayed data frame,
with one exception. When the picked peer is the only one due and the frame that would open instead
is for that same peer and shows its slot 0 as early, that frame goes and carries the
acknowledgement. This holds for a replayed frame that opens in the same cycle, and for a data frame
whose first element is queued and joins slot 0 as the frame opens (three slots at most). A data
frame with a larger queued first element shows its first beat a cycle later than the control frame
would. It takes the control frame's place while the news is at most ``AckLargeAge`` (7) cycles old.
A data frame whose element is still being fetched opens empty, takes its element two cycles later
and shows its first beat up to four cycles after it opens, so it takes the control frame's place
only while the news is at most ``AckStageAge`` (6) cycles old. Older news goes in a control frame.
``hsk_tx_ctrl`` registers with each pick whether the picked peer's news will still be within each of
the two ages when it is shown. It reads the wait from the longest-wait value, which is ready well
before the pick itself. A control frame takes two packer cycles, one to build slot 0 and one to push
it as a one-slot last beat, and the next control frame can open in the cycle of that push, so
control frames leave one a cycle. ``hsk_tx_ctrl`` also reports every peer whose control frame has
been due for two cycles (``ctrl_late``, from flops). A data frame that is being built for another
peer is then ended at its next element boundary, and the control frame opens in the same cycle (see
Packing and frame ends). News for the peer of the frame being built goes into that frame's slot 0
while its first beat waits, and otherwise ends the frame only when the next frame to the peer would
leave too late (see Acknowledgement latency). Ending it for every acknowledgement would halve the
request frames of a one-way write load, whose answers come back from the same peer all the time.
While a replayed frame of 11 or 12 beats waits to open, the packer also sends early control frames
that the pick does not show (see Acknowledgement latency).

The larger element matters most to a responder under 256-byte reads, whose answers are ten slots
each. With the 6-cycle limit for every larger element, node 1 of ``one_way_reads_256`` sent 18
control frames in the window and node 0 read 63.9 bytes a cycle. With the 7-cycle limit it sends
11 and node 0 reads 64.5.

For example, with frames to peer 3 waiting and an acknowledgement pending for peer 5, the frame on
the wire ends, a control frame to peer 5 goes next, and the frame to peer 3 follows it. If the
acknowledgement were for peer 3, the frame to peer 3 would carry it and no control frame would be
sent. At idle a control frame reaches TVALID four cycles after ``ack_pending_i`` rises.

Acknowledgement latency
"""""""""""""""""""""""

An acknowledgement must reach the wire within 16 cycles of the end of the frame it answers, not
counting the cycles in which the MAC holds TREADY low against TVALID. rx raises ``ack_pending_i``
4 cycles after that frame's last beat, so tx has 12 cycles (``AckBudget`` in ``hsk_pkg``, where
the figures derived from it are kept too) from the first cycle in which it sees the news. Every
age in tx counts the same way and stands still in a stalled cycle. A frame carries all the news that rx shows in the cycle its slot 0 is sampled.

``hsk_tx_ack`` decides for the open data frame, from flops, in three ways:

* Carried age. When a data frame opens, its carried age starts at the age of the news for its peer
  (0 when there is none). While the first beat is still in the hold register, the frame ends once
  the carried age plus the beats queued ahead of it (at least one) reaches 12. Pushed in that
  cycle, the beat is on the wire by an age of 12, because the sum grows by at most one a cycle. A
  first beat held in the output for its lead goes when the carried age reaches 12.
* Slot 0 sampled again. While a data frame's first beat has not been shown, news for its peer goes
  into that slot 0 rather than waiting for the next frame. In that cycle ``link_peer_o`` names the
  frame's peer, ``ack_sent_valid_o`` pulses, and the acknowledgement fields of slot 0 are loaded
  again. Sessions, class and sequence number stay as sampled at open. In the next cycle slot 0 is
  rebuilt into the hold register, or written over lane 0 of the queued first beat. If that beat is
  at the head of the queue in that cycle, lane 0 goes to the MAC straight from the rebuilt slot 0,
  so the beat never waits for the rewrite. Its CRC share of the link state comes from the stored
  slot 0 through a tree of its own, not from ``link_state_i``. A sample is taken only when nothing
  that could open in the cycle names another peer (the head element is for the same peer, no
  replay waits, and a control frame shown is for that peer), and never in the cycle after a frame
  opened, when a new frame's slot 0 is completed. It is not taken for a slot 0 that carries a NAK
  or BUSY, because rx has turned that back into an ACK with the same number and a new sample would
  lose it, nor after a restart of the peer, because the frame keeps the old session.
* Same-peer cut. News for the frame's peer that comes after its first beat has left waits for the
  next frame to that peer, and the frame takes its next element only if that frame would still be
  in time. With the news at age a, n beats queued, h slots held and an element of s slots, the
  element is taken while a + max(n + ceil((h + s) / 4), ceil(s / 4) + 1) is at most 12, the age at
  which the next frame's first beat would leave if the frame ended after the element. Otherwise
  the frame ends before the element, and the next frame, for the same peer or a control frame to
  it, carries the news. With no element at hand, the frame ends when a + max(n + 1, 2) reaches 12.

For example, with 256-byte writes to one peer a frame of four writes has 11 beats. News that comes
before the frame's first beat leaves goes into its slot 0. News that comes later reaches the next
frame, which follows without a gap, at an age of 12 at most, so no frame is cut and
``write_packing`` (make test) keeps 3.99 writes a frame.

A replayed frame cannot be ended early. It opens only when at most two beats are ahead of it,
counting a control frame pushed in the same cycle, so that its first beat leaves two cycles after it
opens. A due control frame opens in the cycle in which the replay pushes its last line, so its slot
0 follows the replay with no gap. A replay of L beats that opens in cycle c therefore keeps news of
another peer that appears in cycle a until cycle c + L + 2, an age of c + L + 2 - a. With the 11 or
12 beats of a frame of four 256-byte writes or of 15 small ones, news that appears in c or c + 1
would leave too late, while news of c + 2 and later is in time.

The replay buffer marks the first line of every frame of ``AckLongBeats`` (11) lines or more, and
the packer reads the mark at ``rp_line_o`` a cycle after the line has settled. rx names on
``ack_next_valid_i`` and ``ack_next_peer_i`` the frame end that its streams take in this cycle.
Its news, if any, appears in the next cycle, and no news appears any other way. The packer keeps
the pair for a cycle, and ``hsk_tx_ctrl`` registers whether a peer other than the replay's was due a
control frame. A long replay to peer q then opens in cycle c only when none of these holds:

* rx names a frame end of another peer in c, whose news would appear in c + 1;
* rx named a frame end of another peer in c - 1, and the frame that opened in c - 1 is not for that
  peer, so nothing samples its news in c;
* a peer other than q was due in c - 1, or a control frame to another peer is shown in c.

News for q itself never holds the replay, because the replay's slot 0 samples q in c + 1.

Waiting until no frame end at all is named for two cycles would not do. With frames of other peers
ending a few cycles apart, each end would hold the replay for two cycles and its control frame would
take the third, so the replay, and every new frame behind it, could wait for as long as they last.
Instead, while the long replay is next and the pick shows no control frame, the packer turns the
frame end that rx names into an early control frame to its peer, opened in the same cycle. It
samples that peer's link state in the next cycle, the one in which the news appears, and rx clears
the news there as for any frame. Early control frames go one a cycle, and the replay can open as
the last of them pushes its beat, so it needs only one cycle in which rx takes no frame end of
another peer. A request or response frame with an element takes at least 88 bytes of wire time
against the 75 that the wire brings in a cycle, so at the wire's pace such a cycle comes at least
once in every seven. A MAC RX that runs ahead from its buffer can put frame ends in consecutive
cycles for as long as its buffer lasts (about 20 behind the testbench's 256 bytes of credit).

An early control frame costs 84 bytes of wire time, the same as the control frame that the pick
would send for that news a cycle or two later. A frame end that brings no news (a bad FCS, a gap
already NAKed) gets one too, which repeats the current state, and a NAK or BUSY is not counted
twice because rx turns it into an ACK once sampled. Early control frames go only to peers whose
frame was current, so their session is up. Like any frame to the peer, they restart its session
frame spacing, but they do not move the pick's round robin.

For example, say a replay of 12 beats to peer q is next in cycle 0 with one beat queued, and rx
names frame ends of peer p1 in cycle 0 and of peer p2 in cycle 1, and none in cycle 2. Early control
frames to p1 and p2 open in cycles 0 and 1 and sample their news in cycles 1 and 2. In cycle 2
nothing holds the replay, and it opens as p2's control frame is pushed. Its beats leave in cycles 4
to 15, after those of p1 and p2. News that appears in cycle 4 leaves in cycle 16, 12 cycles later.

MAC TX stalls are left out of the bound only from the end of the answered frame on. Counted that way,
news that waits behind a long replay opened in cycle c leaves within 16 cycles of its frame's end
when that frame ended in c - 2 or later: the beats ahead and the replay take L + 2 unstalled cycles
from c, the control frames behind it go one a cycle, longest wait first, and rx ends at most one
frame a cycle, so the k-th of them answers a frame that ended in c - 3 + k or later. A stall
between c and the end of such a frame delays the replay but is not left out for that frame. When
frames of three or more peers end in consecutive cycles from c - 2 on, each such stall then adds a
cycle for the third and later of them, and a 12-beat replay leaves no room for it (an 11-beat one
leaves one cycle). No order of the control frames avoids this once the replay has opened, and the
packer cannot know in c of frames that end after c - 3. The pick also counts its waits from rx's
report, so when MAC TX stalls in the cycle of one report, a frame reported a cycle later can tie
with it and go first, which costs the earlier one a cycle. tx's own count from ``ack_pending_i``
reads up to 14 in these cases.

.. list-table:: Worst case from the first cycle in which tx sees the news (cycle 0)
   :header-rows: 1

   * - Delay source
     - Worst case
   * - first beat held for its lead or waiting for slots
     - on the wire at 12 (carried age)
   * - data frame to the same peer
     - sampled into its slot 0 in cycle 1 if its first beat has not left, else the next frame to
       the peer at 12
   * - data frame to another peer
     - ended at the next element boundary by cycle 5, control frame on the wire by cycle 10 behind
       at most three queued beats
   * - control frames to several peers
     - one a cycle, longest wait first, at most two session frames ahead, within 12
   * - replayed frame of 11 or 12 beats
     - not opened while news of another peer can appear unsampled in its first two cycles, news of
       its third cycle on the wire by 12 (more behind MAC stalls, see above)
   * - MAC stalls
     - not counted, and no age advances

Control frames to several peers are bounded because rx ends at most one frame a cycle, so every
acknowledgement ahead of p became pending at least a cycle earlier and the cut or the control
frames it caused began that much earlier. A session frame can only take the picks of cycles 0 and
1, before p's wait reaches 2.

``tx_ack_age`` (unit tests) runs six peers with requests and answers both ways, TREADY high and a
frame end from one of the six peers in half the cycles, and checks every acknowledgement against the
12 cycles. The worst it saw was 8 cycles. The tests ``tx_ack_hold``, ``tx_ack_long_frame``,
``tx_ack_replay``, ``tx_ack_many``, ``tx_ack_restart``, ``tx_ack_replay_open``, ``tx_ack_stage``
and the storm tests (``tx_ack_soon_always``, ``tx_ack_storm_12``, ``tx_ack_storm_stall``) check every
acknowledgement against the 16 cycles from its frame's end with stalls left out (see Results).

Restarts and stream generations
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We abandon the streams with peer p in three cases: rx records a newer session from p
(``sess_restart_valid_i``), we give p up (see Peers down), or software writes p into
``PEER_RESTART`` (``restart_cmd_i``). The last two are our own restarts. They reach rx on
``peer_down_valid_o``, which advances our restart count for p and resets the receive streams from p.

Our own restarts of one peer are spaced by more than one ``RTX_TIMEOUT`` interval. A free-running
counter ticks every ``RTX_TIMEOUT / 16`` + 1 cycles (rounded down before the add), and each peer
counts these ticks from its last own restart, up to 17. A restart goes once the count is full. For
example, with ``RTX_TIMEOUT`` = 1,024 the tick comes every 65 cycles, so a restart goes 1,041 to 1,105
cycles after the previous one: commands 1,100 cycles apart take effect at most five cycles late, and
commands 341 cycles apart advance the restart count every 1,041 to 1,105 cycles. One own restart goes a cycle. The peer is chosen
a cycle ahead (lowest index first) and checked again when it goes, and it never goes in a cycle with
``sess_restart_valid_i``, because both reset rx's receive streams and, a cycle later, share the
replay control's restart port.

Both kinds of restart act inside tx one cycle after rx sees them: the cycle after
``sess_restart_valid_i`` or after our own ``peer_down_valid_o``. They are registered first, so that
no path runs from ``sess_restart_valid_i`` to the frame choice, the link state port and the
handshakes. An own restart is still never sent to rx in a cycle with ``sess_restart_valid_i``,
which is the one combinational use of that input (to ``peer_down_valid_o``).

A restart resets both streams to p to sequence 0. Frames already ended become returnable at once. A
frame still being built carries the old session, so it is returned as soon as it ends. No frame to
p opens in the cycle the restart acts in tx.

rx shows p's new session from the cycle of its ``sess_restart_valid_i`` pulse, one cycle before our
streams restart, and our own new session from the cycle after ``peer_down_valid_o``, when our
streams restart too. Slot 0 samples the link state a cycle after its frame opens. A data or
replayed frame to p whose slot 0 is completed in the cycle of rx's pulse or the next, or in the
cycle after our own restart, therefore samples a new session with a sequence number and elements
of the old stream. At sequence 0 the peer would take it as the first frame of the new session and
execute requests that complete ends with SLVERR. We turn the frame into a control frame as slot 0
is completed. The class field becomes control and the sequence number 0, and the CRC is corrected
by the CRC share of the changed bits, so slot 0 is exactly what a control frame opened a cycle
earlier would carry: the new session and the acknowledgements sampled with it. Only slot 0 goes
out, as a one-slot last beat:

* a data frame is closed in the next cycle, when the replay control has seen the restart, without
  a line written to the replay buffer. Its elements are dropped, their reserved lines go back, and
  ``start_cancel`` tells the replay control that the frame being built is gone, so nothing of it
  is counted;
* a replayed frame sends its first line cut to slot 0. The rest of its lines are still read, one a
  cycle, and dropped, so that the replay control sees the frame end and ends the replay there.

A control frame opened in that cycle is correct as it is and goes out unchanged. The replayed frame
is still counted in ``replay_frame``.

Every abandonment advances ``stream_gen_o[p]`` (eight bits) and pulses ``abandon_o`` for p, both two
cycles after ``sess_restart_valid_i`` or ``peer_down_valid_o``, one cycle after the restart acts in
tx. Ingress stamps each request with the generation of its peer at acceptance.
A grant taken in the cycle of ``abandon_o`` or later already sees the new generation. The event
therefore covers exactly the grants taken before it, which complete ends with SLVERR.

Responses carry no generation of their own, so a response taken in the cycle of ``abandon_o`` would
join the new stream. The front end takes no response for the peer that ``abandon_o`` names in that
cycle. The target withdraws such a response from the event on, and one taken in an earlier cycle
carries the old generation and is skipped at the packer.

A grant whose request was accepted before its peer's last abandonment is not sent. The fetch compares
the stamp in the descriptor (``desc_rd_i.stream_gen``) with the generation of the grant cycle, which
is the same compare that complete makes on the grant. On a mismatch the element keeps its place in
the pipeline with no slots, so its lines go back through the packer, and ``lerr_o`` reports its qid
with SLVERR three cycles after the grant. A grant to a peer that is down waits one cycle when it
would complete in the same cycle, because both use the one local error port.

Each element carries the generation of its peer at the cycle it was taken. When it reaches the
packer before its first slot is packed, an element whose generation is no longer current is
skipped. It packs no slots and its replay lines go back at the frame end, or at once if no frame is
open. A frame already open for p at the restart may still go out with the old session, but only
with elements packed before the restart, and the peer drops it as stale.

Special cases
^^^^^^^^^^^^^

When an element reaches the front of the queue while the packer is idle and the link has been
disabled, or the element is sequenced and its peer's session has gone down, the element is dropped
and its lines are returned. The requests among them end by their deadline in complete. A frame that
is already open always finishes. While ``LINK_EN`` is clear no frame of any kind opens, replays
included, and the retransmit timers hold (see Timers, backoff and retries).

Response elements echo part, tags, generations and byte range, but the response descriptor from the
target carries no block address, so the block field of a response header is sent as zero.

Reset
^^^^^

The unit has one reset. It empties the element queue, the output and the replay buffer, returns
every stream to sequence 0 and every line to the free list, clears every replay mark, timer, retry
count, down peer and waiting restart, sets every stream generation to 0, and marks every peer
blocked. A frame on the wire is cut. Nothing is taken while ``rst_ni`` is low or in the first cycle after it, so a
grant or response offered then is taken one cycle later.

Go-back-N replay
^^^^^^^^^^^^^^^^

The replay control registers the acknowledgement fields from rx, together with a one-hot copy of
the peer that selects the acknowledged stream's counts, so that no adder of the window follows an
input and no wide select follows the peer number. An acknowledgement therefore frees lines, and a
NAK or BUSY starts its replay or backoff, one cycle after rx reports it. One that rx reports in the cycle of its peer's session restart meets the restart in the
replay control and is ignored, which leaves the same counts because the restart returns every
ended frame.

Every acknowledgement names the next frame the peer expects, so NAK(n) and BUSY(n) also
acknowledge the frames below n, and a replay always starts at the stream's oldest unacknowledged
frame. An acknowledgement is used only if n lies between the oldest unacknowledged frame and the
last frame that has ended. Anything else (a stale or corrupted number) is ignored. The number of
the oldest unacknowledged frame of each stream is kept in a register, loaded with n when an
acknowledgement advances and cleared by a restart, so the check is one subtraction from flops ahead
of the stream timers. Only as many low bits are subtracted as it takes to count the window. The
high bits of n must then equal those of the oldest frame, or exceed them by one when the low bits
wrap. Within that window a stream is marked for replay by:

* NAK(n), when frames from n onwards have been sent;
* BUSY(n), after the backoff, when frames from n onwards have been sent;
* its retransmit timer, when it has ended frames that are not acknowledged.

A stream marked for replay, waiting out a backoff or being replayed is held: ``peer_blocked_o`` is
set for its peer (request streams), and the front end takes no new grant or response for it. New
frames already in the fetch pipeline may still go out, and the replay covers them too.

One replay engine serves all streams. It picks a marked stream round robin once the walker has
returned that stream's acknowledged lines, so that the head of the chain is the first line of the
oldest unacknowledged frame, and locks it. The pick is registered, and in the next cycle the engine
checks that the stream is still ready and only then loads its chain head and first sequence number,
so the 128-way pick and the reads of that stream's state fall in different cycles. While a stream is
locked the walker leaves its chain alone and the packer opens no new frame for it. The engine hands
the packer one frame at a time from the chain, with its sequence number, until it has sent the
newest frame of the stream. Acks that arrive meanwhile free nothing until the lock is released, and
the frames they cover are still sent (the peer drops them as duplicates). A BUSY or a session
restart for the locked stream ends the replay at the next frame boundary. A BUSY that arrives in
the very cycle the engine loads the stream is seen a cycle later in the stream's backoff flag, which
withdraws the replay before its first frame, so the backoff holds then too.

The packer opens a replayed frame like a new one: in the next cycle it names the peer to rx, pulses
``ack_sent_valid_o`` and completes a new slot 0 with current acknowledgements and sessions, the
replayed sequence number and a new CRC. Lane 0 of the first line is replaced by that slot 0, and
the remaining lines are read from the replay buffer one a cycle. A line is read only when the
output queue will have room for it a cycle later, counting the line already in flight, so once the
first line is out the queue never runs dry and TVALID stays high to the last beat. The buffer
keeps the slot count of every frame's last line, so the replayed frame carries exactly the
original TKEEP. It also marks the first line of every frame of 11 lines or more, which decides
when a replay may open (see Acknowledgement latency). Replays never write the buffer, and new frames
never read it, so the one-port macros see one access a cycle.

Replayed and new frames share the link. At a frame boundary a waiting replay goes before a new
frame of its own side (requests, or responses and control) and before the other side when its
own side is behind in the deficit counter, and replayed slots are counted in that counter. A due
control frame always goes first, and replayed and new frames alternate while both wait, so the
element queue waits for at most one replayed frame. A replay whose turn it is waits until the
output holds at most two beats, and a replay of 11 beats or more also until rx has announced no
frame end for two cycles (see Acknowledgement latency). No new frame opens
meanwhile. The packer reads a frame's mark a cycle after ``rp_line_o`` settles, so a replay opens
no earlier than the second cycle of ``rp_valid_o``.

Timers, backoff and retries
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The stream timers run on a tick every ``RTX_TIMEOUT / 4`` cycles, and the BUSY backoff on a tick
every ``BUSY_BACKOFF / 4`` cycles. A timer or backoff expires on the fifth tick after it was
started, so between 1 and 1.25 times the configured value later. This keeps three bits per stream
instead of a 24-bit counter.

A stream's timer runs while the stream has ended frames that are not acknowledged and it is not
marked, backing off or being replayed. It restarts when an acknowledgement advances, when a BUSY
arrives and when a replay of the stream has been sent. Each expiry without progress is counted.
Progress is an advancing acknowledgement or a BUSY, because a target that keeps refusing a large
frame is alive. When a timer expires with the count already at ``RETRY_LIMIT``, the stream is not
replayed and its peer is given up.

For example, with ``RTX_TIMEOUT`` = 2048 and ``RETRY_LIMIT`` = 8, a peer that stops answering in
mid-traffic is replayed eight times and given up between about 18,400 and 23,000 cycles later.

Session probes count the same way. Each probe sent while ``peer_wanted_i[p]`` is set and the
session is not up counts, a cycle after its frame opens, and the probe after ``RETRY_LIMIT`` unanswered ones gives the peer up.
The count clears when the session comes up.

While ``CTRL.LINK_EN`` is clear the stream timers get no tick, so they keep their age, and no timer
expires or counts toward ``RETRY_LIMIT``. Nothing is sent in that time, so there is nothing for the
peer to answer, and a link that is off for longer than an interval must not give its peers up. When
``LINK_EN`` is set again every timer goes on from the age it had, so an expiry still comes 1 to 1.25
intervals after the timer started, counting only the cycles with the link enabled. The retry counts
are kept too. The BUSY backoff keeps running, because it only delays a replay, and a stream whose
replay falls due while the link is off is replayed once it is on again. The session probe spacing
also keeps running, but no probe is sent and none is counted while the link is off. For example, a
read whose frame left 40 cycles before ``LINK_EN`` was cleared is replayed about an interval less 40
cycles after it is set again, however long the link was off.

Peers down
^^^^^^^^^^

Giving a peer up is an own restart (see Restarts and stream generations). In its cycle
``peer_down_valid_o`` pulses. In the next cycle both streams to the peer are reset to sequence 0,
their lines are freed and the peer counts as down, and a fault report with ``FaultPeerDown``
follows on the cycle after. A restart command is reported
as ``FaultSessRestart``, like a session restart from rx.

While a peer is down:

* grants to it are accepted at once and completed with a ``lerr_o`` pulse (its qid and SLVERR) on
  the next cycle, so ``peer_blocked_o`` is clear for it;
* responses to it are accepted and dropped at the packer, which releases their data units;
* elements for it still in the fetch pipeline are dropped at the packer;
* session probes go to it once a retransmit interval (at most five quarter ticks apart), with or without
  ``peer_wanted_i``, so that its return is seen.

The peer stays down until ``sess_up_i[p]`` rises again.

Counter events
^^^^^^^^^^^^^^

``count_o`` carries one registered pulse of each kind a cycle, with its peer, for the counters in
the CSR.

.. list-table:: Counter events
   :header-rows: 1

   * - Field
     - Pulses for
   * - ``rtx_expire``
     - a retransmit timer of the peer expired (including the expiry that gives it up)
   * - ``nak_rx``
     - a received frame from the peer carried NAK in either acknowledgement field
   * - ``busy_rx``
     - a received frame from the peer carried BUSY in either acknowledgement field
   * - ``replay_frame``
     - a replayed frame to the peer opened

A frame with NAK (or BUSY) in both fields counts once. Timers expire on the shared quarter tick, so
several peers can expire in one cycle. Their expiries wait in a per-peer flag and are reported one a
cycle, lowest peer first, long before the next tick.

Replay control ports
^^^^^^^^^^^^^^^^^^^^

``hsk_tx_replay`` runs at any ``Cfg.NumPeers`` and ``Cfg.SeqW`` (two peers and 3-bit sequence
numbers for the proofs). Its ports are these.

.. list-table:: hsk_tx_replay ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``rsv_*``, ``release_*``, ``avail_o``
     - in, out
     - line reservations per class and the lines still available to each
   * - ``inflight_i``, ``win_ok_o``
     - in, out
     - elements in the fetch pipeline, and per stream whether one more frame fits the window
   * - ``start_valid_i``, ``start_stream_i``, ``start_seq_o``
     - in, out
     - a new frame opens, and the sequence number it gets
   * - ``start_cancel_i``
     - in
     - the frame being built was dropped before its first line (opened as its peer restarted)
   * - ``beat_valid_i``, ``beat_first_i``, ``beat_last_i``
     - in
     - a beat of the new frame is written (first, last line of the frame)
   * - ``ack_in_valid_i``, ``ack_in_i``
     - in
     - acknowledgement fields of a received frame
   * - ``restart_valid_i``, ``restart_peer_i``
     - in
     - both streams to the peer restart at 0 (session restart or peer given up)
   * - ``rtx_tick_i``, ``backoff_tick_i``, ``retry_limit_i``
     - in
     - quarter-interval ticks (the first held low while the link is disabled) and the retry limit
   * - ``hold_o``
     - out
     - per stream: marked for replay, backing off or locked
   * - ``expired_o``
     - out
     - per peer: a stream ran out of retries (level, until the restart)
   * - ``expiry_o``
     - out
     - per peer: a stream's retransmit timer expired (pulse)
   * - ``rp_active_o``, ``rp_stream_o``
     - out
     - the engine holds a locked stream
   * - ``rp_valid_o``, ``rp_seq_o``, ``rp_line_o``
     - out
     - a replayed frame may open, its sequence number, and the next line to read
   * - ``rp_start_i``, ``rp_read_i``
     - in
     - the packer opened the replayed frame, and read the line ``rp_line_o``
   * - ``rp_next_i``, ``rp_eof_i``
     - in
     - next pointer and end-of-frame flag of ``rp_line_o``
   * - ``alloc_*``, ``link_*``, ``free_*``, ``look_*``
     - out, in
     - free list and chain updates in the replay buffer

Assertions
^^^^^^^^^^

.. list-table:: Assertions
   :header-rows: 1

   * - Module
     - Checks
   * - ``hsk_tx_pack``
     - nothing else on the output inside a replayed frame or while a control frame is pushed, TVALID
       held inside a frame, no output overflow, frame at most 47 slots, lines written within the
       reservation, elements packed only into their own stream, an element taken in the opening
       cycle fits beside slot 0, a frame turned into a control frame before its first beat only, no
       frame opened with the link disabled, a first beat held no longer than the age budget and
       shown within it (unless its frame opened with older news), the frame ended when its first
       beat would otherwise be late, no element taken that makes the peer's acknowledgement late,
       slot 0 sampled again only before its beat is shown and only for the frame's peer, a replay
       opened behind at most two beats counting a control frame pushed beside it, a replay opened
       beside a control frame only as that frame is pushed, a long replay opened only when no news
       of another peer can appear unsampled in its first two cycles, an early control frame only
       while a long replay to another peer is next and no control frame is shown, never in the
       cycle of a second sample, and sampling the news it was opened for
   * - ``hsk_tx_ack``
     - no frame ended for its own peer without news waiting, slot 0 sampled again only for an owed
       peer
   * - ``hsk_tx_out``
     - count and marked beats in range, no push into a full queue, the youngest marked entry keeps
       its mark, lane 0 rewritten, and a first beat held for it, only while a marked beat is queued
       and before it is shown, beat stable while not accepted
   * - ``hsk_tx_fetch``
     - element taken only with room, descriptor matches its grant (peer and slot count)
   * - ``hsk_tx_replay``
     - held lines cover the written lines, reservations within the available lines, one frame built
       at a time, no frame started at a full window or for a restarting peer, a frame dropped only
       while its peer restarts, replayed frames only when ready and within the sent frames, no new
       frame on a locked stream, no replay read in a cycle with a write
   * - ``hsk_tx_replay_buf``
     - free count matches the free lines, no allocation from an empty list, no line freed twice, no
       replay read of a free line
   * - ``hsk_tx_arb``
     - one element taken a cycle, responses stable while not accepted (except after an
       abandonment, when the target withdraws them), nothing taken with the link disabled, runs
       within a frame, nothing taken for a held stream, no response taken for the peer named by
       ``abandon_o``, a grant never both sent and completed locally, one local error a cycle
   * - ``hsk_tx_ctrl``
     - the picked peer is due and has waited longest, the second pick has waited longest apart
       from the peer shown, a control frame opens only with a pick, a peer is not shown again in the
       cycle after its frame opened
   * - ``hsk_tx_session``
     - no own restart in a cycle with a session restart, at rx's port or at the replay control's,
       own restarts spaced, a peer is given up only while it is not down
   * - ``hsk_tx``
     - grants sent only to peers in session

Input-to-output paths
^^^^^^^^^^^^^^^^^^^^^

These combinational paths from an input to an output of ``hsk_tx`` are left. Every other output
comes from a flop, or depends on inputs only through flops. In the layout of the unit alone each of
them must fit the input and output delays together.

.. list-table:: Combinational paths through tx
   :header-rows: 1

   * - From
     - To
     - Reason
   * - ``cfg_i`` (``link_en``)
     - ``link_peer_o``, ``ack_sent_valid_o``, ``ack_sent_peer_o``
     - A second sample of slot 0 waits while a replay or control frame could open. The field is a
       CSR register.
   * - ``desc_rd_i``
     - ``wdb_rd_valid_o``, ``wdb_rd_wtag_o``, ``rsb_rd_valid_o``
     - The data reads are issued in the cycle the descriptor arrives, from the request table's
       flops.
   * - ``sess_restart_valid_i``
     - ``peer_down_valid_o``
     - One gate of its own: our own restart is never sent to rx in the cycle of rx's session
       restart. The internal restart net has its own gate and load.
   * - ``link_state_i`` (returned for ``link_peer_o``)
     - none
     - Slot 0 is completed into registers, so the round trip through rx ends in a flop.

``link_peer_o``, ``ack_sent_peer_o`` and ``ack_sent_valid_o`` come from flops, a cycle after the
frame choice, or from the flops of the open frame and a short select for a second sample of its
slot 0 (see Packing and frame ends). The list was made from the
elaborated unit by following every input through combinational cells to the outputs, with
registers and registered RAM reads as the end points.

The readies to the shaper and the target and the descriptor read are still decided in the cycle
of the offer, from the grant's or response's peer and byte range, so they remain paths from the
inputs to the outputs, whose slack is given with the layout results of the synthesis document.
A two-entry queue in front of the front end would take them off the ports, but a grant accepted
into it can wait there without bound while its peer's session is down, and the shaper, which no
longer holds the grant, stops asking for the peer, so no session frame falls due and the session
never comes back. A held head would also block every other peer's grants. We therefore keep the
handshake in the cycle of the take. In the unit's layout the pins of these paths stand in one
group on the top edge, next to the front end (synthesis document, section Floorplans).
Acknowledgement
fields from rx (``ack_in_i``) are registered in the replay control, and MAC TX's TREADY takes part
neither in the replay's line reads nor in the waits of Sessions and control frames, so none of them
runs into the unit's state through deep logic in its own cycle. Incoming NAKs therefore start their
replay a cycle later.

The front end forms each peer's session, window, hold, down and abandonment terms before the
offer's peer selects them, and the line and run checks for every slot count from flops, so the
offer's select comes last on the paths to ``grant_ready_o``, ``rsp_ready_o`` and
``desc_rd_valid_o``. The peer hits that make that select are formed only for a valid offer, so an
idle offer's unknown peer leaves the take known in a netlist simulated from X. The control-frame picks register the shown peer one-hot, and the index that
names it to the packer is encoded from the first and the second pick apart, which keeps a decode
off the head of the round trip from a second sample of slot 0 through rx's link state into lane 0 of
the output queue.

In whole-block synthesis (``make synth``) tx meets by 226.2 ps, at the control-frame picks
(synthesis document). Synthesis of tx alone charges the block's port budgets on inputs that come
from flops in the block, so it serves only for the front end's same-cycle paths. Laid out alone
(``make pnr``), tx routes with no violation, meets setup by 32.8 ps at ``WC`` and 233.3 ps at
``BC`` and hold by 72.9 ps at ``WC`` and 28.8 ps at ``BC``, and the routed netlist is proved equal
to the RTL. The worst setup path is the same-cycle path from ``rsp_i`` to ``rsp_ready_o``.

Results
^^^^^^^

The unit testbench (``dv/unit/tx/tb_tx.sv``) models the shaper, ingress, target, rx and MAC, and a
switch with a go-back-N receiver behind it that loses frames and acknowledgements, refuses frames
BUSY and can stop answering. Like the target, its target model withdraws an answer that waits at tx
when its peer's streams are abandoned (one to four times a test). It checks every frame against the
receiver's own model: new frames carry the granted elements in order, a replayed frame matches its
original beyond slot 0, every frame is delivered once, lines all return, grants to a peer that is
down or of an old stream generation end in SLVERR, and every restart and give-up is reported. It
decides the fate of a grant or answer when tx takes it from its queue, with the generation of its
handshake, as complete does. It
also checks that no data frame opens while an acknowledgement to another peer is due, that every
restart is followed by an abandonment event and a new generation on the next cycle, that elements
taken before a restart are never sent in the new session, that restart commands for one peer are
more than an interval apart, and the counter events against the NAKs and BUSYs that the far end sent
and the replays seen on the wire. Every slot 0 must carry a good CRC, a data or replayed frame
opened in the cycle of a session restart of its peer must leave as a control frame, no answer that
waited across its peer's abandonment may be sent, and no frame may start while the link is
disabled.
Its rx model turns a NAK or BUSY that tx has sampled back into an ACK, as rx does, and every slot 0
must carry the link state sampled for its frame: the acknowledgement fields of the last sample when
slot 0 was sampled again. The build with 3-bit sequence numbers (``TB_SEQ3``) wraps the sequence
space many times with lost acknowledgements, and ``TB_FULL`` runs 64 peers and 512 lines.

The first four tests of ``dv/unit/tx/tests.list`` run the random sequence above. Fourteen directed
tests follow. Ten of them (``tx_ack_hold`` to ``tx_ack_storm_stall``) check every acknowledgement
as the specification counts it, 16 cycles from the answered frame's last beat on MAC RX (4 cycles
before ``ack_pending_i`` rises) with stalled cycles left out, and report a miss as a missed
figure. They also report the age from ``ack_pending_i``, against tx's own 12 cycles. The
testbench's rx decides at most one frame end a cycle, names it on ``ack_next_valid_i`` in the next
cycle and raises ``ack_pending_i`` for its news in the cycle after that, as rx does. Its MAC TX
takes beats at random, or at the wire's 75 bytes a cycle behind a FIFO, counting for every frame
its bytes padded to 60 and 24 more.

The storm tests drive frame ends for 200 cycles after every NAK as fast as the wire brings frames
of 64 bytes (88 bytes of wire time) from peers 0 to 3, with 256 bytes of MAC RX credit, so runs of
about 20 frame ends in consecutive cycles. One frame end in ten brings no news. Frames of writes to
peer 1 are lost one in eight, so long replays to peer 1 fall due in the storm. Besides the
acknowledgements they check that every long replay opens within 80 cycles of being offered to the
packer.

.. list-table:: Directed tests
   :header-rows: 1

   * - Test
     - Case
   * - ``tx_link_off``
     - a read's frame goes to a peer that does not answer, and ``LINK_EN`` is cleared 40 cycles
       later for eight intervals: no frame, no expiry and no give-up until it is set again, then
       the replay is delivered
   * - ``tx_session_open``
     - rx records a newer session of a peer in the cycle a data or replayed frame to it opens, or
       in the next, when its slot 0 is completed, eight and three times
   * - ``tx_abandon_take``
     - answers to one peer wait at tx, at the port or in its queue, through 40 session restarts of
       that peer
   * - ``tx_ack_age``
     - six peers both ways with TREADY high and a frame end in half the cycles, every
       acknowledgement on the wire within 12 cycles of ``ack_pending_i`` (64 peers built)
   * - ``tx_ack_hold``
     - one-slot reads and answers to one peer trickle in (30 to 50% of cycles together), so first
       beats wait for slots and for their lead, while frames from that peer end in rx
   * - ``tx_ack_long_frame``
     - 256-byte writes to one peer back to back (frames of 11 beats), the MAC ready in 59% and then
       100% of cycles, then with answers between the writes and frame ends from four peers
   * - ``tx_ack_replay``
     - frames of writes and then of reads piled up behind a slow MAC, to three peers, one in 12 of
       one peer's frames lost and replayed, and a frame end in the cycle each replay opens
   * - ``tx_ack_many``
     - 64 peers built, requests, answers and frame ends of 24 of them, 16 others out of session and
       probed on the same ticks
   * - ``tx_ack_restart``
     - session restarts of one peer every 150 to 250 cycles while its requests, answers and frame
       ends keep coming
   * - ``tx_ack_replay_open``
     - 256-byte writes to one peer in frames of 11 beats, one frame in eight lost and replayed,
       and for 48 cycles after each NAK a frame end from one of three peers in 15% of cycles, the
       MAC ready in 59% of cycles
   * - ``tx_ack_stage``
     - 64-byte writes to one peer back to back and its one-slot write answers, so long request
       frames are often followed by an answer still being fetched, frame ends from that peer in 15%
       of cycles, the MAC ready in every cycle
   * - ``tx_ack_soon_always``
     - storm with frames of four 256-byte writes to peer 1 (11 beats), MAC TX at the wire's rate
       behind a FIFO of 3,200 bytes, then of 256 bytes, then taking every beat
   * - ``tx_ack_storm_12``
     - storm with frames of 15 writes of 32 bytes to peer 1 (12 beats), MAC TX taking every beat
   * - ``tx_ack_storm_stall``
     - storm with 12-beat frames, MAC TX at the wire's rate behind FIFOs of 3,200 and 256 bytes,
       whose stalls between a replay's opening and a later frame end are not left out for that
       frame (see Acknowledgement latency)

Figures below are from these tests (``make test``), with ``RTX_TIMEOUT`` = 300, ``BUSY_BACKOFF`` =
200 and ``RETRY_LIMIT`` = 4.

.. list-table:: Measured
   :header-rows: 1

   * - Case
     - Result
   * - grant handshake to TVALID at idle
     - 5 cycles
   * - ``ack_pending_i`` to TVALID of the control frame at idle
     - 4 cycles
   * - ``ack_pending_i`` to slot 0 under load (MAC ready 60 to 90% of cycles)
     - 7 to 10 cycles
   * - ``ack_pending_i`` to slot 0 taken by the MAC, six peers, TREADY high (``tx_ack_age``)
     - at most 8 cycles
   * - acknowledgement age from the answered frame's end, stalls left out (``tx_ack_hold``,
       ``tx_ack_long_frame``, ``tx_ack_many``, ``tx_ack_restart``)
     - at most 16 cycles over 13,500 acknowledgements (at most 11 and 15 in ``tx_ack_many``),
       12 from ``ack_pending_i``
   * - the same behind replays (``tx_ack_replay``, ``tx_ack_replay_open``)
     - at most 16 with frames of writes (14 from ``ack_pending_i``), 9 with frames of reads, 16
       with news timed to the replays (13 from ``ack_pending_i``)
   * - the same after long frames and answers still being fetched (``tx_ack_stage``)
     - at most 16 cycles (12 from ``ack_pending_i``)
   * - the same in storms of frame ends behind replays of 11 beats (``tx_ack_soon_always``)
     - at most 16 over 5,400 acknowledgements with MAC TX at the wire's rate, 14 with it taking
       every beat (12 from ``ack_pending_i``)
   * - the same behind replays of 12 beats, MAC TX taking every beat in the storms
       (``tx_ack_storm_12``)
     - at most 16 over 1,500 acknowledgements (12 from ``ack_pending_i``)
   * - the same behind replays of 12 beats, MAC TX at the wire's rate (``tx_ack_storm_stall``)
     - 4 of 3,000 acknowledgements at 17, the rest within 16 (13 from ``ack_pending_i``)
   * - long replay offered to opened, in the storms
     - at most 39 cycles (32 unstalled) behind replays of 11 beats, 17 behind replays of 12 beats
       with MAC TX taking every beat, 50 (44 unstalled) with it at the wire's rate
   * - frames opened at a session restart of their peer (``tx_session_open``)
     - 11 frames opened in a restart cycle or the one before (8 new, 3 replayed), 10 control
       frames sent, every CRC good, none of their elements sent
   * - ``LINK_EN`` clear for eight intervals with a frame unacknowledged (``tx_link_off``)
     - no frame, no expiry, no give-up, replay delivered once enabled
   * - NAK delivered to the replayed frame's slot 0
     - 6 to 9 cycles
   * - BUSY delivered to the replayed frame's slot 0
     - 214 to 250 cycles (backoff 200 to 250, plus the frame in progress)
   * - every acknowledgement lost to the first timer replay
     - 315 to 380 cycles (interval 300)
   * - first frame lost to an unreachable peer to peer given up
     - 1,826 to 1,897 cycles (five expiries of 300 to 375 cycles, each after its replay)
   * - requests wait for a peer without session to peer given up
     - 1,506 to 1,519 cycles (five probes one interval to five quarter ticks apart)
   * - two restart commands 20 cycles apart, restart to restart
     - 318 to 322 cycles (interval 300, spacing tick every 19 cycles)
   * - requests of an old generation granted after a restart
     - 8 of 8 completed with SLVERR, none sent
   * - 256-byte writes for one peer, MAC ready 59% of cycles, slots a frame
     - 40.9 (four writes; 19.0 with 3-bit sequence numbers, where the window of four frames
       limits)
   * - request share with both classes backlogged
     - 49 to 53%
