hsk_target
~~~~~~~~~~

The target runs the peers' requests on the HBM port and keeps their answers until tx sends them. rx
pushes every element into one of two queues as soon as it has checked the header and asked the
guard, without waiting for the frame to end. Reads leave their queue at once and go to HBM unless an
older overlapping write from the same source is still held or outstanding. Writes and atomics wait
in their own queue until rx reports the frame accepted, and then drain their data from the landing
buffer into W. Every access takes a response entry, and an answer is shown to tx only once its frame
has been accepted, because an early read can finish before its frame is discarded.

The unit is split into a read side (``hsk_target_rd`` with its queue ``hsk_target_rdq``), a write
side (``hsk_target_wr``), the hazard table (``hsk_target_hazard``), the response manager
(``hsk_target_rsp``), the frame numbers (``hsk_target_frames``), the counts exported to rx
(``hsk_target_counts``) and the claim of refused sources (``hsk_target_claim``). The top module
keeps the write sequence, the restart counts per source and the per-epoch access counts. The write
side keeps its queue slots and age matrices in ``hsk_target_wr_slots`` and the landing line jobs
with the W buffer in ``hsk_target_wr_drain``. The response manager keeps the per-entry state and
routes completions, with its free pools in ``hsk_target_rsp_pool``, the frame and peer lists in
``hsk_target_rsp_lists`` and the descriptor RAMs and output buffer in ``hsk_target_rsp_out``.

.. list-table:: Ports of hsk_target
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``hbm_req_o``, ``hbm_rsp_i``
     - out, in
     - AXI5 master to HBM, AxUSER = {source peer, partition}
   * - ``rd_elem_valid_i``, ``rd_elem_i``
     - in
     - read element pushed by rx (no ready, the reservation guarantees room)
   * - ``wr_elem_valid_i``, ``wr_elem_i``
     - in
     - write or atomic element, its data already in the landing lines it names
   * - ``fdec_valid_i``, ``fdec_i``
     - in
     - decision of a request frame (frame number and accept), at or before its end
   * - ``fdec_src_i``
     - in
     - source peer of the decided frame, in the cycle of ``fdec_valid_i``
   * - ``fend_valid_i``, ``fend_i``
     - in
     - end of a request frame after its last push, with the same accept as its decision
   * - ``rsv_o``
     - out
     - free counts and busy frame numbers, registered
   * - ``claim_o``
     - out
     - the source holding the claim and the counts left to all other sources, registered
   * - ``refusal_i``
     - in
     - a request frame refused BUSY: source and its reads, writes and atomics
   * - ``land_rd_*``
     - out, in
     - landing buffer read: granted in the same cycle, data in the next, the grant frees the line
   * - ``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``
     - out, in
     - one answer for tx, stable until taken or withdrawn by an abandonment
   * - ``rsb_rd_*``
     - in, out
     - tx reads of the response data buffer, one lane per block slot, data in the next cycle
   * - ``rsp_release_valid_i``, ``rsp_release_unit_i``
     - in
     - tx has read the last slot of a unit that carried data
   * - ``abandon_i``
     - in
     - the streams with that peer were abandoned, no answer is offered in this cycle
   * - ``cfg_i``
     - in
     - CSR settings, of which ``BUSY_BACKOFF`` and ``RTX_TIMEOUT`` set the claim timeout
   * - ``epoch_busy_o``
     - out
     - per guard epoch, some access checked under it is not yet answered
   * - ``guard_fault_valid_o``, ``guard_fault_o``
     - out
     - one guard refusal, logged once its frame has been accepted
   * - ``count_o``
     - out
     - pulses for the ``HBM_STRAY`` counter: a stray R beat, a stray B

Reads
^^^^^

The read queue holds ``Cfg.RdElemDepth`` (64) elements. At 97 bits each it is too large for flops,
so it is a one-port RAM with a four-entry prefetch buffer in front. A push into an empty queue goes
straight into the buffer, which is what gives the two-cycle idle latency. Otherwise the push writes
the RAM, and the RAM is read in a cycle without a push.

Each read carries a mark, the number of writes pushed before it (a write pushed in the same cycle
counts as older). At the head, the read is compared against all 64 hazard entries in one cycle: an
entry blocks it when it has the same source, the same block, a common 64-byte line and a sequence
number below the mark. A blocked read moves into one of four park slots together with the set of
entries it waits for. Bits drop out of that set as the entries are answered, and a slot whose set is
empty goes ahead of the queue head. An entry answered in the very cycle of the compare still blocks,
so such a read parks for one cycle. Masking it would put the write side's B and atomic picks in
front of every read issue. Later reads pass a parked one. When all four slots are taken, a
blocked head waits.

A read that may go takes a free response unit of the lines it touches (see Responses), which is also
its response entry. The AR register is loaded in the same cycle with ID {1, unit}, the first
touched 128-byte line of the block, INCR, size 7 and one or two beats. A skid register stands
behind the AR register, and a read issues while the skid register is empty, so ARREADY only moves
the two registers and never reaches the issue decision. A read that the guard refused takes a unit too and
is answered with SLVERR without reaching HBM. A read whose frame has been discarded by the time it
reaches the head is dropped, and its reservation is returned then.

Every unit has a read ID of its own, and a unit is reused only after tx has read its data, so HBM
never holds two reads with one ID. An R beat's ID names its unit directly. The HBM ID is 9 bits wide
for this reason. With 8 bits the two units of a word shared an ID, and an HBM network that holds a
second read of an ID until the first has returned then stalled every later read behind the one AR
register (``target_id_hold`` went from 0.81 to 0.17 AR a cycle, with 162 of 200 frames refused).

Every R beat is registered at the port and then passes a two-beat buffer. RREADY is asserted while
the buffer's count plus the registered beat is below two, so it comes from flops, and a beat taken
in one cycle always finds room in the next. The registered beat is written on at once when the
buffer is empty, so the port register adds no cycle: a beat taken at one edge is written into the
response data buffer at the next, unless tx reads its lanes. The beat looks up its unit and the
unit's touched slots while it is in the port register, which keeps those lookups out of the
decision at the buffer head. A beat is written into the response data buffer lanes of its line
that the access touches, in the word of its unit. Writing only those
lanes matters: a beat that wrote all four lanes of its line waited for tx in about a third of the
cycles with single-slot reads. R beats of atomics carry the
atomic's write ID {3'b010, source}, and go to the unit of the atomic that source has outstanding. tx
reads of the buffer win every lane, so a beat whose lanes are being read waits. The unit keeps the
first error status of its beats, and the last beat posts the completion.

Writes and atomics
^^^^^^^^^^^^^^^^^^

Write elements wait in a 32-entry queue in flops (``Cfg.WrElemDepth``). That is two line-rate
frames of fifteen 32-byte writes, because one frame's writes still leave one a cycle after its
decision while the next frame reserves. An element stays in the slot it was pushed into, and an age
matrix (and a second one restricted to the same source) orders the slots, so that a pick only
clears a valid bit and never moves other entries. The next free slot is found a cycle ahead from
the valid flops (the lowest one, or the highest when the last push took the lowest), so a slot
freed by a pick is counted free in ``rsv_o`` a cycle later, when the search can see it. rx decides a frame on ``fdec`` as soon as its last
beat is in, which can be before the last elements of the frame are pushed. Every cycle we pick the oldest entry whose
frame is decided (the decision cycle counts), that has no older entry of its source queued, and
whose source is free for it. Each slot looks up whether its source is free a cycle ahead, from what
the per-source flags will hold, so that lookup is not in front of the pick. If no queue entry qualifies, the element pushed in this cycle can be
picked under the same rules, without entering the queue. The pick acts in the same cycle, so a
write loads the AW register at the edge after its frame's decision, or after its own push when that
comes later. Only the oldest element of each source can be picked, which keeps each source in
order while the other sources pass a blocked one. What the pick needs depends on the case:

.. list-table:: Release of a write element
   :header-rows: 1

   * - Case
     - Waits for
     - Action
   * - frame discarded
     - a landing job slot
     - landing lines read and thrown away, hazard entry freed, reservation returned, no answer
   * - accepted, guard refused
     - a response entry
     - landing lines thrown away, hazard entry freed, answered SLVERR
   * - accepted write
     - a response entry, an empty AW skid register, no atomic outstanding for the source
     - AW with ID {3'b000, source}, lines drained into W, joins the source's B order list
   * - accepted atomic
     - as a write, and no write outstanding for the source
     - AW with ID {3'b010, source} and AWATOP, later writes of the source wait for its B

The pick loads AW, pushes the landing job and allocates the response entry. Each slot works out
from its own flops whether it would be released or refused, the pick only selects that bit, and
the two allocation readies are applied last, because the read class waits on the read side's
request. The AW register has a skid register as AR has, and a write is released while it is empty.
The source's B order
list and atomic state are updated from a release register a cycle later, and whether a source is
free for a write or an atomic is kept in flops another cycle on. The pick therefore also checks the
releases of the last two cycles, so an atomic waits behind a write of its source just released and a
write behind an atomic. A dropped or refused element frees its hazard entry one cycle after it
leaves, and a dropped one leaves its frame's count a cycle late, so that neither the read side nor
the frame state waits on the write pick.

The read class of entries is shared by reads and data-returning atomics. Reads allocate first. An
atomic that lost a cycle to a read raises a request from a flop, and the next cycle belongs to it.
Neither side then waits for the other's release decision in the same cycle, and a steady stream of
reads cannot hold an atomic off.

Every HBM write is INCR, size 7, aligned to its first 128-byte line, one beat per touched line, with
strobes from the landing line. An atomic is a single beat at its own address (block and first byte)
with the fabric's AWSIZE, so an AtomicCompare keeps the half its address names. Its data never
leaves one 32-byte slot, so the W beat is the landing line that holds it. A release
pushes a job with the landing lines into a four-entry queue. The drain reads one line a cycle while
the three-beat W buffer has room for it, and a granted read frees the line in rx.

All writes of one source share one HBM ID, so their B responses return in release order. B is
registered at the port and buffered in the same way as R, also without an added cycle. The write
side keeps, per source, a list of the hazard entries of its released writes, and a B answers the
head of that list. An atomic has one B of its own, and a data-returning atomic also an R; it posts
its completion when both have arrived. With only one atomic outstanding per source the atomic's ID
needs no list.

An AtomicStore is answered with a write response element (kind 5), not an atomic response. The
response header does not echo AWATOP, so rx on the initiator could not tell an atomic response
without data from one with data, and it reads an OKAY atomic response as one that carries data.
Complete at the initiator takes either kind for an AtomicStore, because it records it as a write.

The hazard table has 64 entries in flops (``Cfg.NumHazardEntries``). An entry is inserted when rx
pushes a write or atomic, so a write whose frame has not ended already blocks overlapping reads, and
it is freed a cycle after its B, or after the element is dropped or refused. Writes never wait on the
hazard table.

Responses
^^^^^^^^^

There are two classes of response entry. A read or a data-returning atomic answers from its
response unit, so its entry is the unit (256 of them). Writes and AtomicStore take one of 128
write-class entries. The read class keeps its descriptors in two RAM banks of 128 x 83 bits and the
write class in two of 64 x 83 bits, even entries in one and odd in the other, written when the entry
is allocated. When tx's side reads a descriptor from one bank, the class allocates from the other,
so allocation and answers both run at one a cycle. A bank's address and write enable are therefore
steered by the pop's read, which comes from flops, and only its select waits for the allocation. Per entry, flops keep the frame number, source,
status, drop flag and link.

The response data buffer has 128 words of 256 bytes, one lane per block slot, and each word holds
two units, one per 128-byte line of the block. Unit {0, w} uses lanes 0 to 3 of word w and unit
{1, w} lanes 4 to 7. A read that touches one line takes a unit of that line, and a read that
touches both lines, or an atomic, takes unit {0, w} and holds {1, w} with it. tx reads every lane of an answer
at the word of its unit, so it never needs to know which kind of unit it has. A 32-byte read
therefore pins 128 bytes of the buffer instead of 256, and up to 256 small reads can wait for tx.

Read units are allocated from per-line free flags. For each kind of unit (line 0, line 1, both
lines) and descriptor bank, the best and the second best word with the lines free are found from
the flops a cycle ahead. Last cycle's allocation can take at most one of the two, so one of them is
always good when two exist, and an allocation never waits on this cycle's frees. An atomic takes a
whole word, so that its unit and its ready come from flops and not from the line that the write
side's pick turns out to need. A one-line unit goes first into a word whose other unit is
taken, and only then into a free word. That keeps whole words free for reads of both lines.

Units are sized by Little's law: a unit is held from the push of its read until tx has read its
data, which is the HBM latency (8 to 40 cycles in the testbench), the wait for the frame's end, the
wait in the peer list and tx's own pipeline. We measured the hold in ``one_way_reads`` (seed 110)
with units per line, by sampling the units in use every cycle (with a monitor added for that run
only): in steady state 188 units were in
use at 0.78 reads pushed a cycle, so a unit was held about 240 cycles. The frame numbers in use
averaged 8 at 0.17 frames a cycle, about 47 cycles each, which covers the HBM latency, so most of
the 240 cycles are the wait for tx. In that run tx's response frames carried 2.9 answers on
average.

.. list-table:: Units in use at the wire's rate with the measured hold of 240 cycles
   :header-rows: 1

   * - Read
     - Reads a cycle
     - Units in use
     - Units of 256 bytes (old)
     - Units per line (2 x 128)
   * - 32 bytes, one way
     - 1.0
     - 240
     - 128, short by 112
     - 120 in each line, 8 left
   * - 32 bytes, both ways
     - 0.753
     - 181
     - short by 53
     - 90 in each line, 38 left
   * - 64 bytes, both ways
     - 0.564
     - 135
     - short by 7
     - 68 in each line, 60 left
   * - 256 bytes, both ways
     - 0.226
     - 54 words
     - 74 left
     - 74 words left

The split assumes reads spread evenly over the two lines of their blocks, as the testbench's are.
A request frame of 32-byte reads from tx holds four to five reads, and a full one 46, so one-way
32-byte reads at the full rate would still be refused now and then with a hold of 240 cycles. The
units do not make ``one_way_reads`` pass on their own; the hold has to come down, and its largest
part is the wait for tx. A refused frame costs the stream a ``BUSY_BACKOFF`` interval (256 cycles).
With 256-byte reads at the wire's rate the response link is the bottleneck, so the reads of a
source's 256 tags queue at the target and the 128 words fill whatever the hold. That case still
needs BUSY to push back, and its rate depends on how well the link stays busy through the backoff.

With these units ``make test`` (``one_way_reads_256``) reaches 64.8 bytes a cycle against 64.2 and
passes, and ``one_way_reads`` reaches 22.4 to 23.8 bytes a cycle against 32 with at most one refusal.

.. list-table:: Bytes a cycle per node in ``make test`` (``throughput``), both directions loaded
   :header-rows: 1

   * - Access
     - Floor (90% of the wire's rate)
     - Node 0, node 1
     - Frames refused per node
   * - 32-byte read
     - 21.7
     - 12.2, 12.6
     - 2
   * - 64-byte read
     - 32.5
     - 19.4, 31.3
     - 1, 2
   * - 224-byte read
     - 50.3
     - 47.4, 47.6
     - 6
   * - 256-byte read
     - 52.0
     - 48.2, 47.8
     - 6
   * - 32-byte write
     - 16.2
     - 12.5, 12.8
     - 0
   * - 64-byte write
     - 26.0
     - 24.6, 24.6
     - 0
   * - 224-byte write
     - 45.5
     - 44.5, 45.5
     - 0
   * - 256-byte write
     - 47.1
     - 49.0, 49.6
     - 0

Writes are never refused, so their loss lies outside the target. In the 32-byte read phase each node
sent about 340 response frames of 214 bytes on average in the 2,500-cycle window, about 32 bytes a
cycle, so the link was far from full while answers waited for tx and units ran out.

A completion is registered and then routed:

* if its frame is still open, it joins that frame's list;
* otherwise it joins the list of its source peer.

When a frame ends, its list is spliced whole onto the peer's list, one frame a cycle, so even a
frame of 32 early reads costs one cycle. Each frame list keeps its source peer, so the splice never
looks it up through the head entry. At a discard, every entry of that frame is marked to be
dropped, including reads still waiting for HBM. tx is served from one peer list at a time, for up to
32 answers before we move round-robin to the next peer with answers. A popped entry reads its
descriptor in the next cycle and lands in a four-entry output buffer that drives ``rsp_o``. Entries
marked dropped are freed when they are popped instead of being shown. A write-class entry is freed
at the tx handshake. A unit is freed at the handshake when its answer has no data, and otherwise at
``rsp_release``.

The output hands tx one answer a cycle. To see whether that is what limits small accesses, we
counted per 500-cycle interval how often it offers an answer, how often tx takes one and how many
answers wait behind it, with a monitor bound into the unit for those runs only (``make test``
runs of ``one_way_reads`` and ``throughput``, the tree before the 9-bit read IDs):

.. list-table:: Answers offered to tx, per 500 cycles in steady state
   :header-rows: 1

   * - Test and node
     - Offered
     - Taken by tx
     - Answers waiting (mean)
     - Cycles with answers waiting and none offered
   * - ``one_way_reads``, the responding node
     - 500
     - 421 to 426
     - 30
     - 0
   * - ``throughput``, 32-byte reads, each node
     - 500
     - 132 to 333
     - 160 to 213
     - 0

The output never runs dry while answers wait, so the loss lies in how fast tx takes them. tx takes
one element a cycle from either class, and a 32-byte answer fills half a beat. In
``one_way_reads`` tx's runs of answers held 22 to 24 answers, but its frames only about 5.3, and
each of the 74 to 79 frames per interval cost a cycle in which tx took nothing. With both
directions loaded, 32-byte reads at 90% of the wire's rate need 0.68 requests and 0.68 answers a
cycle, 1.36 elements, and 32-byte writes need 1.02. One element a cycle cannot carry either. A
second answer a cycle from the target only helps once tx can take two.

A guard refusal is logged as its answer reaches the output buffer, which is after its frame was
accepted, with the address {block, first byte}.

Frames and free counts
^^^^^^^^^^^^^^^^^^^^^^

Each of the 16 frame numbers has a state (idle, open, accepted, discarded) and a count of elements
that have not taken a response entry yet (or been dropped). The first push makes a number open, the
frame end moves it to accepted or discarded. It becomes idle again when its count is zero and its
frame list has been spliced, so a number is held for the length of its frame and the issue of its
reads, not for their HBM latency. The count is decremented a cycle after an element takes its entry,
to keep the read and write picks out of the frame state.

Once an element has its entry, only the entry says which frame it belongs to. Each entry therefore
has an ended flag, set at the frame end for every entry of that frame (and at allocation when the
frame has already ended). The discard marks and the routing of a completion into a frame list only
look at entries whose flag is clear, so a number that is reused while reads of its last frame are
still at HBM never drops or delays them. For example, frame number 3 of an accepted frame whose
reads wait 1,500 cycles for HBM can carry the next frame after a few cycles, and if that frame is
discarded only its own entries are marked to be dropped.

A write entry is set up a cycle after its allocation, from registers that hold its entry, frame
number, source and marks, because the write pick does not leave time for the entry flops in the
same cycle. The frame-end and restart loops do not see the entry in that cycle, so the set-up reads
the frame state itself (a frame end registered then has already moved the number on) and applies a
restart of that cycle, and a fail answer taken in that cycle takes the frame number and source from
the registers. Atomics set up their units from a register in the same way. Note that the first write of a
frame can be released in the cycle it is pushed, while its number is still idle. Its flag is taken
a cycle later, when the number is open, so its answer waits for the frame end like the others.

``rsv_o.fnum_busy`` is set for every number that is not idle. A decision that comes before the frame
end is kept in a flag per number until the frame end. It already releases or drops the frame's
writes and drops its reads, while answers still join the peer lists only at the frame end, because
elements can be pushed up to then. An acceptance releases writes in its own cycle, but a discard is
seen by the read and write picks a cycle later. A read that issues in that cycle is simply marked to
be dropped at the frame end.

.. list-table:: Free counts in rsv_o
   :header-rows: 1

   * - Field
     - Reset value
     - Taken by
     - Returned when
   * - ``rsp_entries``
     - 128
     - a write or AtomicStore push
     - its entry is freed, or it is dropped before release
   * - ``rsp_units[line]``
     - 128 each
     - a read push, one for each line it touches, or a data-returning atomic push, one of each
     - its unit is freed, or it is dropped before issue or release
   * - ``hazards``
     - 64
     - a write or atomic push
     - its hazard entry is freed
   * - ``rd_queue``
     - 64
     - a read push
     - the read leaves the queue (issued, refused, parked or dropped)
   * - ``wr_queue``
     - 32
     - a write or atomic push
     - the element leaves the write queue

A push is taken off at once, and every return reaches the counts a cycle late, which keeps the
read and write picks and the pop off the paths into them.

Note that ``rsp_entries`` counts write-class entries only. rx charges a read one entry as well, which
is merely conservative for one cycle. An AtomicStore needs no unit, though rx reserves one in each
line for it. The unit counts are exact for reads of one line. A read of both lines (or an atomic)
can find units free in each line but no word with both free, and it then waits until one is, a read
at the head of the read queue. Only answers being sent free units, and they never wait for the read
queue, so the wait always ends.
The reservations of a discarded frame come back as its elements reach the read head or the write
pick, a few cycles after the decision when the queues are short. Every count is back at its
reset value when the unit is idle, which the unit testbench checks at the end of every run.

Refused sources and the claim
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

When rx refuses a request frame BUSY it reports the source and the frame's reads, writes and atomics
on ``refusal_i``. Sources wait in a 64-entry FIFO in the order of their first refusal, each at most
once, with a waiting bit and the mix of their last refused frame. When no claim is held, the head of
the FIFO is popped and takes the claim if it is still waiting. A source leaves the waiting set when a
frame of it is accepted (at the frame end, under the source of the frame's first push) or its
streams are abandoned, and a stale FIFO entry is skipped when it reaches the head. The claimant's
need follows rx's charges:

.. list-table:: Need of a refused frame with r reads, w writes and a atomics
   :header-rows: 1

   * - Count
     - Need
   * - ``rsp_entries``
     - r + w + a
   * - ``rsp_units[line]``
     - the reads touching that line + a
   * - ``hazards``, ``wr_queue``
     - w + a
   * - ``rd_queue``
     - r

``claim_o`` gives every other source each count less the need, at least zero, computed from the
next-cycle counts so that it is registered like ``rsv_o``. rx checks a frame from the claimant
against ``rsv_o`` and any other frame against ``claim_o`` (``rsv_for_src`` in the package). rx gives
a request frame the lowest frame number that is neither busy at the target nor open in rx, and
while another source holds the claim it starts a frame only when at least two numbers are free, so
one number stays for the claimant. What is
freed therefore stays with the claimant until its frame fits. The claim ends when a frame of the
claimant is accepted, when its streams are abandoned, or when it has not been refused for
``BUSY_BACKOFF`` + ``RTX_TIMEOUT`` cycles. A refusal of the claimant restarts that timer and updates
its need.

For example, with 20 units of line 0 free and a claimant whose frame of 32 reads in line 0 was
refused, other sources see no free units of line 0, and the claimant's next arrival fits once 12
more are freed.

Abandoned streams and guard epochs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

When the streams with peer p are abandoned (``abandon_i``: peer down, restart command, or a newer
session recorded from p), every allocated entry of source p is marked to be dropped, and a response
already in the output buffer is withdrawn. Elements of p that are still queued carry p's restart count from
their push. When one of them takes its entry later with an older count, the entry is marked to be
dropped at once. Writes of an accepted frame still execute, only their answers are lost.

Elements of an accepted frame can still be on their way when the abandonment comes, because rx
pushes them one a cycle through its lanes and decides the frame well before the last of them. So
each frame number keeps the source of its decision (``fdec_src_i``, which the top level takes from
rx's acknowledgement fields of the same cycle), and a frame accepted in a cycle before an
abandonment of its source is marked old until its frame end. An element of an old frame is pushed with the restart
count from before the abandonment and is dropped like the others. rx checks a frame's session at
slot 0 and decides it at its last beat, and an abandonment reaches us two cycles after rx reset the
streams for a peer down or a restart command. A frame decided before that was therefore checked in
the old session, and a frame decided later began after the reset or was cut by it and discarded.
For example, rx accepts a frame of 24 reads from p in cycle 100 and pushes them in cycles 101 to
124, and p is abandoned in cycle 110. The reads pushed up to cycle 110 carry the old count, and
those pushed from cycle 111 on take it from the mark, so none of the 24 is answered. After a newer
session recorded from p the abandonment comes three cycles after the slot 0 that carried it, so a
frame of one or two beats that carried the new session itself is dropped too. A peer sends only
control frames until its new session is echoed, so such a frame holds no elements.

The marks are set at the edge that ends the cycle of ``abandon_i``, but tx already takes answers
under p's new stream in that cycle. So ``rsp_valid_o`` is held low for the whole cycle of
``abandon_i``, whatever the peer of the answer at the head. An answer of another peer is offered
again in the next cycle, and one of p is withdrawn for good by its mark. This costs tx one cycle of
answers per abandonment and keeps the path from ``abandon_i`` to ``rsp_valid_o`` to a single gate,
which a compare with the head's peer would lengthen. For example, when p is abandoned in
cycle 100 with an answer of p at the head and tx ready, nothing is taken in cycle 100, and the
answer is dropped from the buffer in cycle 101.

Every element carries the guard epoch it was checked under. The target counts elements per epoch
from the push until HBM has answered them, or until they are dropped or refused, and
``epoch_busy_o`` shows which counts are not zero. Parked and queued reads therefore count as in
flight, and so do writes still waiting for their frame end.

Reset and stray answers
^^^^^^^^^^^^^^^^^^^^^^^

The slave interface of the HBM network at this port is reset with the block, but the network may
still return R beats and B responses to requests issued before the reset. We take every such answer
whose ID has nothing outstanding and drop it. An R beat counts as known when its unit has a read
outstanding, or when it carries an atomic ID and that source's atomic still waits for its R. A B
counts as known when its source has a write outstanding, or when it carries an atomic ID and that
source's atomic still waits for its B. Anything else, including an R with a write ID and a B with a
read ID, is counted on ``count_o`` and popped from its buffer without touching the response data
buffer, the hazard table, the epoch counts or the completions.

For example, an R with ID {1, 0x5A} offered in the first cycle after reset is taken one cycle later,
because RREADY is held low until the first edge after reset, and it is dropped since unit 0x5A has
no read outstanding. A late answer to an ID that has been issued again since the reset would be
taken as the new request's answer, which is why the link must stay disabled until the network will
return nothing more for requests issued before the reset.

Sizes and timing
^^^^^^^^^^^^^^^^

.. list-table:: Storage
   :header-rows: 1

   * - Structure
     - Size
     - Kind
   * - read queue
     - 64 x 97 bits
     - one-port RAM, 4-entry prefetch buffer
   * - park slots
     - 4 reads
     - flops
   * - write queue
     - 32 elements in slots, two 32 x 32 age matrices
     - flops
   * - hazard table
     - 64 entries
     - flops
   * - descriptor RAMs
     - 2 x 128 x 83 and 2 x 64 x 83 bits
     - one-port RAMs, two banks per class
   * - response data buffer
     - 8 x 128 x 256 bits
     - one-port RAMs, lane = block slot, two units per word
   * - AR and AW registers
     - one each, with a skid register
     - flops
   * - R and B port registers
     - one beat each
     - flops
   * - R, W and B buffers
     - 2, 3 and 2 entries
     - flops

.. list-table:: Measured at idle in the unit testbench
   :header-rows: 1

   * - Path
     - Cycles
     - Target
   * - read pushed to ARVALID
     - 2
     - 2
   * - decision (accept) to AWVALID, write already held
     - 1
     - 1
   * - write pushed after its frame's decision to AWVALID
     - 1
     - 1

With HBM and tx never stalling, the target keeps up with rx. In ``target_rate_reads`` the rate (0.80
AR a cycle) is that of the testbench's frames. In ``target_rate_writes`` the writes reach 0.60 AW a
cycle, again the rate at which they arrive.

At the top level, ``make test`` (``latency``) measures good FCS to AWVALID at 4 cycles, both for a
write whose header came two beats before the last and for one whose header is in the last beat.

One output of ``hsk_target`` depends combinationally on an input: ``rsp_valid_o`` on
``abandon_i.valid``, through its last gate (see Abandoned streams and guard epochs). tx drives
``abandon_i`` from a register and reads ``rsp_valid_o`` in its take logic, so the path is a register
of tx, the gate and tx's own logic, with no logic of the target's inputs in front of it. Every
other output comes from a register, the count or head of a FIFO, or the read data of a RAM, which is
registered. Inside the unit the submodules have more such paths (tx's ``rsp_ready_i``, for example,
frees an entry in the same cycle), but each ends in a register before it reaches an output of the
unit. ``make io-paths IO_UNIT=hsk_target``, which synthesizes the unit alone at the slow corner
with the block's port budgets, finds only this path: two cells, 188 ps from the input pin to
``rsp_valid_o``, with 362 ps of slack.

In ``make synth`` (whole block, slow corner, ideal clock, wires estimated from fan-out) the target
has about 191,000 cells and 42,200 um2, most of it in the 512 response entries. Its worst path meets
the 3.0 ns clock by 271 ps, into the write completion flags (``u_wr.done_q``). The write release,
decided per slot, has over 1,000 ps of slack from a write slot into a descriptor RAM's address in a
synthesis of the unit alone.

Several stages are there for timing alone: completions are registered twice on their way into the
lists, a pop reads its descriptor a cycle later, a frame list keeps its peer, a queued write's
discard and stale marks are worked out per slot, the source state is updated from a release
register, dropped writes leave the hazard table and the frame count a cycle late, answers leave the
epoch counts a cycle late, and whether a source may release a write or an atomic is kept in flops.
With the units per line came more: the write queue's next free slot is found from the valid flops
alone, hazard frees reach the table a cycle after B, a discard reaches the picks a cycle late, an
atomic takes a whole word so that its unit and ready come from flops, and an atomic's unit leaves
the free flags and writes its entry a cycle after its release. For the layout and the write release
came the last ones: R and B are registered at the port, AR and AW have skid registers, each write
slot looks up its source's state a cycle ahead and works out its own release, a write entry is set
up a cycle after its allocation, the descriptor RAMs are steered by the pop's read, and every return
reaches the free counts a cycle late.

Limits
^^^^^^

* Writes of a source that are queued behind its atomic keep their write queue slots until the
  atomic's B. A burst of atomics mixed with writes from few sources can fill the 32 slots, and the
  following request frames are answered BUSY.
* A guard refusal whose answer is dropped by an abandonment is not logged.
* A frame number stays busy while an element of its frame waits in a queue, for example a read
  parked behind a slow write or a write behind its source's atomic. Such waits can still use up
  the 16 numbers, and the claim then keeps one number for the claimant.
* A unit sits in the lanes of its line, because tx reads block slot s from lane s. A stream of
  reads that all touch the same line of their blocks therefore sees 128 units, as before units
  were split by line. Random reads meet the same limit under load. In ``throughput`` (``make
  test``, with a monitor added for that run) a unit is held 330 to 440 cycles waiting for tx, and
  the 1 to 2 BUSY answers per node in the 32 and 64-byte read phases were all refused on one line
  with 21 to 35 units free in the other. Letting
  a one-line read take either half of a word needs a lane swap on tx's read port and counts of
  free halves and whole words in place of the counts per line, which rx and the claim must take
  over at the same time.
* Reads of 224 and 256 bytes take whole words, and the 128 words are fewer than the initiator's
  256 read tags. Under ``throughput`` every word is taken, and BUSY (3 to 4 answers per phase)
  paces the reads. Only a larger response data buffer removes that.
* A read of both lines that finds no whole word waits at the head of the read queue, and later
  reads of every source wait behind it even where one-line units are free. A guard-refused read of
  both lines waits the same way, although its answer carries no data. A waiting read whose frame is
  discarded is dropped at once, because the head is decided again every cycle.
* A read is treated as younger than any write whose sequence number lies less than 32,768 writes
  before its mark, so a write must not stay outstanding while 32,768 later writes are pushed. Should
  that happen, a read only waits longer than needed.

Verification
^^^^^^^^^^^^

The unit testbench (``dv/unit/target``) models rx, tx, the landing buffer and HBM around the target,
and predicts every answer from its own model of memory. It builds frames of up to 12 (or 32)
elements from a few or all 64 sources on a small set of blocks per source, so that reads often
overlap older writes and atomics. Each element is pushed as soon as the free counts allow it, a read
sometimes in the same cycle as a write, and a frame is discarded at random or when a reservation
fails. A refused frame is reported on ``refusal_i``, and every push is checked against the counts
that its source sees. In about a third of the frames the decision comes before the last one or two
pushes, sometimes in the same cycle as a push. HBM applies random latency and backpressure on every channel, reorders reads across IDs,
interleaves their beats and executes AtomicSwap, AtomicLoad EOR and AtomicStore EOR. One block per
source always answers SLVERR. The tx model takes answers and reads their data lanes, at most four
slots a cycle like tx itself, and also reads other lanes to collide with R.

The model keeps memory as the accepted writes leave it, in push order, and works out each read's
data when the read is pushed, from memory and the earlier writes of its own frame. To keep that
exact, the testbench never writes a block that has a read outstanding from the same source. It
checks every field of every answer and its data, that no read ID is issued while a read with it is
outstanding, that
each accepted write reaches HBM exactly once
with the right ID, user, strobes and atomic opcode, that no read reaches HBM without a pushed
element, that every access reaching HBM is counted under its guard epoch, the guard fault reports,
and at the end the whole memory, the free counts, the busy frame numbers, the epoch counts, the
landing lines, that no claim is left, and that the stray count equals the R beats and B that HBM
still held at a reset. Answers still owed to a source are forgiven at its abandonment, and so are
the answers of elements of an accepted frame of that source pushed after it. An answer of that
source taken in the abandonment's own cycle is an error.

.. list-table:: Unit tests (``dv/unit/target/tests.list``)
   :header-rows: 1

   * - Test
     - What it adds
   * - ``target_random_1`` to ``_3``
     - 300 frames, 12 % discards, 5 % guard refusals, HBM latency 3 to 40 cycles
   * - ``target_stress``
     - frames of up to 32 elements, HBM latency up to 300 cycles, tx and HBM ready 30 to 40 %
   * - ``target_sources``
     - all 64 sources, frames of up to 30 elements
   * - ``target_restart``
     - streams of random sources abandoned between frames
   * - ``target_reset``
     - reset in mid-traffic, with a frame starting in the first cycle after it
   * - ``target_reset_stray``
     - reset in mid-traffic while HBM, which is not reset, still answers the R and B it holds
   * - ``target_clean``
     - no discards, refusals or backpressure
   * - ``target_rinit``
     - the same as ``target_random_1``, started from a random register state
   * - ``target_rate_reads``, ``target_rate_writes``
     - single-slot reads only, or writes only, pushed back to back without stalls, to measure rates
   * - ``target_claim``
     - source 0 sends frames of 32 reads and replays a refused one after ``BUSY_BACKOFF``, while 7
       other sources keep the units nearly full with frames of 1 to 4 reads and tx takes answers in
       15 % of the cycles
   * - ``target_id_hold``
     - ``target_rate_reads`` with an HBM that holds a read until the last read of its ID has
       returned (0.81 AR a cycle, as without the hold)
   * - ``target_line0``
     - every read in line 0 of its block, 8 sources, frames of up to 32 elements, tx ready in
       25 % of the cycles
   * - ``target_abandon_head``
     - an abandonment waits for an answer of its source at the head, and tx is ready in its cycle
   * - ``target_late_restart``
     - frames decided early where the counts allow (80 %), and at each push after an acceptance a
       20 % chance that the frame's source is abandoned in that cycle

The testbench also prints how many cycles HBM offered R and B while the target held its ready low
(up to 2,500 for R and 122 for B in one test, from collisions with tx's reads and from the buffers
filling), and ``target_random_1`` fails unless both happen at least once.

The testbench counts free units per line as rx does and prints how many cycles a read of both lines
waited for a whole word while each line had a unit free (195 in ``target_claim``, none in the other
tests), and how many frame numbers were reused while entries of their last frame were still at HBM
(from 11 to 343 a test, none in ``target_clean`` and the two rate tests).

``target_claim`` fails if source 0 is refused 16 times in a row, if it is refused at an arrival that
finds its whole need free while it holds the claim, or if the units held for it ever fall. At the
end it checks, with no traffic, that the first refused source takes the claim, that an abandoned
waiting source is skipped, that a silent claimant keeps the claim for the whole timeout and no
longer, and that abandoning the claimant ends its claim. In its run with units per line the 20
frames of source 0 were accepted after at most 5 tries and 905 cycles from their first refusal.
Without the hold, source 0 was refused 16 times in a row (a run with whole-block units).

All seventeen pass in the simulator, each in under ten seconds. The first eleven also passed when the
testbench was built with Verilator, before atomics went to HBM at their own size, before stray
answers were dropped and before the claim and the early decision. Run there with line coverage, they
reached every line and every branch point of the target's RTL at that time. The Verilator runs have
not been repeated since. The guard has a unit testbench of its own (``dv/unit/guard``).
