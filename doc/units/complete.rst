Complete
~~~~~~~~

Complete answers the fabric. It holds every tag that ingress has handed out until the tag's R or B
has been handshaken, matches the response headers that rx receives against those tags, and returns
R and B in acceptance order per AXI ID. Read data never passes through complete's logic on the way
in: rx writes it straight into the read-data buffer, and complete only reads it back out when the
tag's turn comes on R.

The unit is built from these modules, one per file:

.. list-table:: Modules of complete
   :header-rows: 1

   * - Module
     - Contents
   * - ``hsk_complete``
     - the wiring of the others, the input register, the B output queue, the epoch counter and the
       timeout reports
   * - ``hsk_complete_tags``
     - the read and write tag tables, with the local errors applied to them
   * - ``hsk_complete_match``
     - the response header match and the commit of walked headers
   * - ``hsk_complete_pending``
     - the matched headers of frames that have not ended yet
   * - ``hsk_complete_order``
     - the per-ID lists (one instance for reads, one for writes)
   * - ``hsk_complete_rseq``
     - the R burst sequencer
   * - ``hsk_complete_rdb``
     - the read-data buffer with the R beat assembly
   * - ``hsk_complete_deadline``
     - the end-to-end deadline and the return of tags (one instance per pool)
   * - ``hsk_complete_sweep``
     - the abandonment sweep
   * - ``hsk_onehot_index``
     - the index of a one-hot pick, shared by the order lists and the deadline

Input register
^^^^^^^^^^^^^^

The allocation records (``rd_alloc_i``, ``wr_alloc_i``), the grants (``grant_i``), the local errors
of the shaper and tx and ``abandon_i`` are registered as they enter complete, all in the same stage.
Each of them fans out to every tag row, the order lists or the sent bits, which took more of the
cycle than the unit's input budget leaves (see Synthesis). Registering them together keeps their
order, so the rest of complete sees the same sequence of events as before, one cycle later. Response
headers, ``wdone_valid_i``, the fabric's ready signals and the session restarts are not delayed,
because rx expects the match answer in the next cycle and the others meet their budgets.

A cycle of delay opens a few hazards, and this is how each is handled:

- A grant or a local error names a tag whose allocation is still in the register. Both are
  registered too, so they reach the row no earlier than the allocation does. In the block a grant
  follows its allocation by several cycles anyway. Assertions check that neither a grant nor a local
  error meets its own allocation in the register.
- A tag is returned and allocated again. The return clears the row, and the new allocation writes
  it a cycle later than before. In between the row awaits nothing, so a late header of the old
  generation is still dropped, and the grant, errors and response of the new request all come after
  the allocation. An assertion checks that a returned tag is never the one in the allocation
  register.
- The sent bit. It compares the request's stream stamp with the generation its peer has in the
  cycle of the grant. We register that generation with the grant, so the sent bit is set as it was
  before even when ``stream_gen_i`` moves in the next cycle.
- The sweep and the abandonment. The sweep starts from the registered ``abandon_i``, so a grant taken
  in the cycle of an abandonment has set its sent bit by the time the sweep first reads it. Without
  that, a request sent in the old stream in that cycle could be missed by the sweep and end only at
  its deadline, or never with the deadline off.
  An assertion checks that a tag is never granted while its sent bit is set.
- The deadline. The grant is armed with the epoch of its own cycle, which is registered with it, so
  a request still expires between ``E2E_TIMEOUT`` and 9/8 of it after the grant.

A request that fails in ingress reaches R or B one cycle later than before. Nothing else in the
latency of complete changes, because a response can only arrive a round trip after its grant.

Tag tables
^^^^^^^^^^

Each tag has one row in ``hsk_complete_tags``, written by the allocation record from ingress (a cycle
after it is on the port) and cleared when the tag goes back. The rows are flops, because in one cycle an allocation, a header
check, a commit, two local errors, expiries and a return can all touch different rows, and the
header check must see the row at once.

.. list-table:: Row of a tag
   :header-rows: 1

   * - Field
     - Read tag
     - Write tag
     - Meaning
   * - live
     - yes
     - yes
     - allocated and not yet freed
   * - await
     - yes
     - yes
     - a response from the peer is still expected
   * - done
     - yes
     - yes
     - the outcome is known and the response may go out
   * - wdone
     -
     - yes
     - the last W beat is in
   * - atomic
     - yes
     - yes
     - the tag belongs to an atomic that returns data
   * - gen, peer
     - yes
     - yes
     - what a response must echo to match
   * - resp
     - yes
     - yes
     - final status for R or B
   * - len, size, burst, addr_lo
     - yes
     -
     - AXI burst shape for the R beats
   * - rot, data
     - yes
     -
     - where the data sits in the buffer, and whether there is any
   * - rtag
     -
     - yes
     - the read tag of a data-returning atomic
   * - stream, sent
     - yes
     - yes
     - the peer's stream generation stamped by ingress, and whether the grant was taken in it

A request that failed in ingress (DECERR or SLVERR) arrives with done already set and await clear,
so it simply waits for its turn in the ID order. The wdone bit is kept apart from the allocation
because the last W beat can be reported before the allocation record arrives. It is set by
``wdone_valid_i`` and cleared only when the B is handshaken.

Ingress records an atomic as ReqAtomic in the allocation only when it returns data, and then it
carries both tags. An AtomicStore comes as ReqWrite and is answered by its B alone. Complete
cannot tell an AtomicStore from a plain write, so either response element kind (ElemWrRsp or
ElemAtRsp) completes it.

Order lists
^^^^^^^^^^^

Every AXI ID has a singly linked list of read tags and one of write tags, in acceptance order. The
lists keep a tail and a busy bit per ID, and per tag a next pointer, a has-next bit and a head bit.
Only a list head is ever considered, and a tag becomes a candidate when it is a head and done (and,
for writes, has its wdone). One candidate a cycle is picked round-robin over the tag numbers.

The pick is a register. A 256-way pick followed by the ID and next-pointer selects and the list
update did not fit in one cycle, so the next pick is chosen a cycle ahead, as the shaper does with
its grants. The candidates for it are the ready heads without the current pick, plus the current
pick's successor when it is ready, which is what the heads will be once the current pick leaves.
The register also keeps the pick's ID and a copy of its next pointer and has-next bit, which an
append behind the pick updates. When the pick is taken, the list update works from these flops
alone: the pick loses its head bit, its successor gains one, and the new pick is loaded in the same
cycle, so one ID can still be served on consecutive cycles. A pick that is not taken stays as it
is. This relies on a done bit never falling while its tag is listed, which holds because done is
only cleared when the R or B goes out.

The round-robin pointer is the last tag picked (``rr_tag_q``), and the pick looks first at the tags
above it, then wraps to the lowest candidate. The mask of the tags above the pointer is decoded
from that register in the next cycle, beside the candidates. We used to register the mask itself,
which put a second 256-bit prefix tree behind the pick and missed the clock by 81 ps in
``make synth``. The pointer resets to the highest tag, which makes the first pick the lowest
candidate, as the old mask did.

The read lists take two appends a cycle. A data-returning atomic puts its read tag on the read list
of its AWID, ahead of an AR accepted in the same cycle, which is the acceptance order across the two
channels. Both appends can land in the same list, and either can land in a list whose only tag is
being picked in that cycle, which then takes the new tag as its head.

For example, take ID 5 with reads on tags 12 and 40, where 40 gets its response first. Tag 40 is
done but not a head, so nothing goes out. When 12 is committed it becomes a candidate and is loaded
into the pick register. When the sequencer takes it, 40 becomes the head and, being 12's ready
successor, is loaded as the next pick in the same cycle. Its beats follow those of 12 with no gap.

Response match
^^^^^^^^^^^^^^

rx hands over one element header a cycle. The header names its tags, generations and responding
peer, and ``rsp_hdr_ok_o`` answers in the next cycle: 1 when the tag awaits a response with that
generation from that peer, and the element kind fits the tag. An ElemAtRsp for a data-returning
atomic must also name the read tag that the write tag recorded. rx writes the data slots of the
element only when the answer is 1.

A matched header is not applied yet, because its frame may still be discarded. It is queued in
``hsk_complete_pending`` (128 entries, with a frame needing at most 46), and at the frame end
(``rsp_fend_valid_i``) a mark with the frame's count and verdict is queued behind its headers. A
header reported in the same cycle as the frame end came in the cycle before, so it is counted in the
ending frame. The walker takes the oldest marked frame and replays its headers one a cycle: as
commits when the frame was accepted, and as drops otherwise. Since rx delivers at most one header a
cycle and the walker keeps that pace, the store holds at most two frames, which an assertion checks.
The marks get the same 128 entries, because short frames can end every cycle while the walker is
still on a long one (a four-entry mark queue overflowed in the unit tests).

Each commit checks the match again against the current row, because the tag may have timed out or
been answered by a local error since its header came in. A commit clears await, sets done and records the
status. For a read it also records the rotation and whether the buffer holds data (only for an OKAY
status). An ElemAtRsp completes both tags of a data-returning atomic.

A dropped frame leaves its data in the buffer and the tags awaiting, so the replayed frame matches
again and overwrites the same words. We rely on the link delivering each response at most once,
because a second copy that matched before the first one was committed would write the buffer again.

Local errors
^^^^^^^^^^^^

The shaper (ACL denial) and tx (peer down) each report at most one local error a cycle by qid. A
qid below 128 is a write tag, and if that tag belongs to a data-returning atomic its read tag is
completed too. A higher qid is read tag qid minus 128. The error applies only to a tag that still
awaits a response, and sets done with the reported status.

R channel
^^^^^^^^^

The sequencer keeps one picked tag in a register while the burst before it runs. When the last beat
of the current burst leaves, it loads the next burst from the tag's row. Each beat carries its
128-byte line of the block and its first and last active byte lanes. Beat addresses follow AXI: an
INCR burst steps from the aligned start, so a narrow first beat may start unaligned; a WRAP burst
wraps within ``(len + 1) << size`` bytes; a FIXED burst repeats its address.

The read-data buffer is eight ``hsk_ram_1p`` banks of 256 words by 256 bits, bank b holding one
block slot of every read tag. rx writes data slot f of a frame into bank f mod 8 and records
``rot = (f_first - s_first) mod 8``, so block slot s of the tag sits in bank ``(s + rot) mod 8``.
For example, a 224-byte response (block slots 1 to 7) whose first data slot is frame slot 2 has
rot 1, so slot 1 is in bank 2 and slot 7 in bank 0. Its first R beat (slots 1 to 3 of line 0) reads
banks 2, 3 and 4, and its second (slots 4 to 7 of line 1) reads banks 5, 6, 7 and 0.

rx writes always win a bank, and a frame beat writes banks 0 to 3 or 4 to 7, so a beat spanning
both halves often gets only part of its banks in a cycle. The assembly therefore reads every bank
on its own, only for the lanes the beat needs. A beat starts reading in the cycle it is accepted,
and three beats are gathered at once, with the oldest beat served first. The oldest beat leaves in
the cycle its last reads return, taking that data straight from the banks, into a two-entry R
output queue. Bytes outside a beat's active lanes, and every byte of an error beat, are zero.

The four lanes of a beat read four consecutive banks mod 8, so a beat uses exactly one bank of each
pair (b, b + 4). The assembly therefore keeps the gathered data of an entry by pair, not by lane:
pair p of an entry takes bank p or bank p + 4 through a 2:1 choice, and only the leaving beat is
rotated into its R lanes, by a 4:1 choice per lane. In the example above, the first beat's lanes 1
to 3 read banks 2, 3 and 4, so pairs 2, 3 and 0 (bank 4) hold them, and the rotation puts pair 2 on
lane 1. A bank output now feeds one 2:1 choice per entry, where it used to feed an 8:1 choice in
every lane of every entry. The pairs change no cycle of the assembly, only the wiring between the
banks and the lanes.

.. list-table:: Idle latency from a frame end to R
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - ``rsp_fend_valid_i``, frame mark queued
   * - 1
     - walker commits the header, row updated
   * - 2
     - tag is a candidate and is loaded into the pick register
   * - 3
     - sequencer takes the pick
   * - 4
     - sequencer loads the burst from the row
   * - 5
     - first beat accepted by the assembly, bank reads issued
   * - 6
     - data returns, beat moves to the output queue
   * - 7
     - RVALID

B channel
^^^^^^^^^

The write lists pick one candidate a cycle straight into a two-entry B output queue with the
tag's ID and status. A B never goes out before its write's wdone, because wdone is part of the
candidate condition.

End-to-end deadline
^^^^^^^^^^^^^^^^^^^

The deadline of a request starts at its grant (``grant_fire_i``), because before that it has not left
the node, and a write is granted only after its last W beat. Rather than keep a timestamp per tag, we
divide time into epochs of ``E2E_TIMEOUT >> 3`` cycles (one cycle for timeouts under 16) and a
4-bit epoch counter. A granted tag is armed with the current epoch, and every armed tag that still
awaits its response compares its epoch with the counter in every cycle. It expires when the
counter is nine epochs on, so a request times out between ``E2E_TIMEOUT`` and 9/8 of it after its
grant. An ``E2E_TIMEOUT`` of zero turns the deadline off. A data-returning atomic is granted by its
write tag, and its read tag is armed with the same epoch, so both time out together.

An expiry clears await, sets done and sets the status to SLVERR, so the R or B goes out in its turn
like any other error. It also queues a fault report (FaultTimeout with the partition from the grant
and the tag's peer, address zero), one report a cycle through ``fault_o``. The read tag of an
atomic does not report, so an atomic gives one fault.

Stale generations
^^^^^^^^^^^^^^^^^

The response of an expired request can still arrive later. By then its tag has been freed and its
generation has moved on, so the late header matches nothing and is dropped. The danger is a tag
that comes round to the same generation while the late response is still on its way, because that
response would then match the new request. So the expired generation is recorded as stale, with
its peer, and a finished tag is not returned to ingress while its next generation would be the stale
one. For example, tag 23 times out in generation 0 and is freed into generation 1, then used in
generations 1, 2 and 3. When generation 3 finishes, the tag is held until the mark clears.

A mark clears when a header arrives that names the tag, the stale generation and the peer (the late
response), or when the session with that peer restarts (``sess_restart_valid_i``). It clears as soon
as the late header arrives, even if that header's frame is later discarded. A replay of that frame
comes back within a round trip, long before the tag could use that generation again.

The response can also arrive just before the deadline. Its header matches while the tag still
awaits, so there is no mark for it to clear, and the request then expires while the header waits in
the pending store for its frame to end. The commit finds the tag no longer awaiting and is dropped,
and the request ends with SLVERR. No other copy of that response will come, so the header must
clear the mark when the walker takes it out of an accepted frame. Each deadline instance therefore
gets every header walked from an accepted frame (tag, generation and peer, whether it matched or
not) through a register, and clears a first or second mark that it names. The register keeps this
off the commit path into ``rd_done_q``, and it also makes a walk in the cycle of the expiry arrive
after the mark is set. Holding the mark until the walk matters for DR-03, because the old header
could otherwise commit to the tag after it came round to that generation again. A header walked out
of a discarded frame clears nothing, because its replay will either clear the mark on arrival or
match again before the deadline.

For example, with an ``E2E_TIMEOUT`` of 1,600, write tag 12 is granted in cycle 1,000 and expires in
cycle 2,700. Its response header matched in cycle 2,690, and the frame ends in cycle 2,720. The B
goes out with SLVERR and a timeout report, the walk of cycle 2,721 clears the mark a cycle later,
and the tag goes back to the pool as soon as the B has been taken.

Each tag has room for one mark. If a tag times out again while its first mark is still set, the
second timeout is kept on the tag's own row (its current generation and peer), and the tag is held
until the first mark clears. Then the second one takes its place and the tag goes back.

A request whose peer's session restarts after its grant can never be answered, because the restart
ends the streams it was sent in. Its expiry therefore leaves no mark. Each tag has a flag that the
grant clears and a restart of the tag's peer sets, and the expiry marks only while the flag is
clear. This case is common after an abandonment: the restart comes two cycles ahead of
``abandon_i``, and the sweep reaches a tag up to 256 cycles later, so a deadline that falls in
between would otherwise leave a mark that nothing clears but another restart of that peer.
For example, with an ``E2E_TIMEOUT`` of 1,600, read tag 40 to peer 3 is granted in cycle 1,000 and
peer 3 restarts in cycle 2,550. The tag expires in cycle 2,600, before the sweep reaches it, and
ends with SLVERR and a timeout report but no mark, so it goes back to the pool as soon as its R has
been taken.

A restart in the cycle before the grant also sets the flag. tx moves the peer's stream generation
at the end of the cycle after the restart reaches complete, so a grant that tx takes in that cycle
is still sent in the old stream, and its frame is lost with the stream. The grant reaches the
deadline a cycle after complete took it, so the flag is set from two registered copies of the
restart input and the input itself. A restart two cycles before the grant does not count, because
tx has moved the generation by then. A grant in that cycle is either ended by tx with a local error
or sent in the new stream, and the mark of its timeout must stay (DR-03). For example, peer 5
restarts in cycle 100, with an ``E2E_TIMEOUT`` of 200. Read tag 250, granted in cycle 101, is
flagged. It can expire in cycle 301 to 326, before the sweep that starts with the abandonment of
cycle 102 reaches it, and then leaves no mark.

Abandonment
^^^^^^^^^^^

When tx abandons its streams with a peer, it advances that peer's stream generation
(``stream_gen_i``) and pulses ``abandon_i``. No response from the old streams can be accepted after
that, so every request to the peer that was sent in them must be ended here. Requests of the old
streams that were not sent yet are ended by tx when it takes their grant, and requests accepted
after the abandonment carry the new generation and must not be touched.

Each tag keeps the generation that ingress stamped on its request, and a sent bit. At the grant,
sent is set when the stamp equals the peer's current generation, that is, when tx takes the grant
in the stream the request belongs to. A grant from an old stream leaves sent clear, because tx ends
that request with a local error a few cycles later.

Every ``abandon_i`` starts a full pass of a sweep (``hsk_complete_sweep``) that visits one read tag
and one write tag a cycle (the write tags twice per pass). A visited tag is ended when it still
awaits a response, is sent, and its stamp differs from the current generation of its peer. The
decision is registered and applied in the next cycle, only if the tag still awaits. Ending sets done
and the status SLVERR, like an expiry, but it marks no stale generation and reports no fault,
because no answer from the old streams can arrive any more. The R or B then goes out in its turn in
the ID order, and a B never before its wdone. An abandonment during a pass restarts the count, so
every tag is visited within 256 cycles of the last abandonment, well within the 1,024 cycles that
the specification allows.

For example, peer 9 is abandoned while read tag 17 (sent, stamp 4) awaits data and read tag 30
(stamp 4) waits in the shaper. tx moves peer 9 to generation 5. The sweep reaches tag 17 within 256
cycles and ends it with SLVERR. When tag 30 is granted, its stamp differs from 5, so sent stays
clear, tx reports a local error for it, and it ends with SLVERR too. A read to peer 9 accepted after
the abandonment is stamped 5 and is left alone.

Tag return
^^^^^^^^^^

A tag is finished when its last R beat or its B is handshaken. Finished tags that are not held are
returned one a cycle per pool, lowest number first, with ``tag_free_rd_valid_o`` or
``tag_free_wr_valid_o`` two cycles after the handshake at the earliest. A tag is also held while its
timeout report waits, because the report reads the tag's peer from the row. A data-returning atomic
returns each of its tags when its own channel is done with it. The row stays live until the return,
so a tag is never allocated while complete still holds it.

Paths from inputs to outputs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Complete has no combinational path from an input to an output. Every output comes from a flop:
R and B from their two-entry output queues, ``rsp_hdr_ok_o`` from the match register, the tag
returns from the deadline's return registers and ``fault_o`` from the report register. The
unit-alone synthesis (``make synth SYNTH_TOP=hsk_complete``) finds no input-to-output path.

Checks
^^^^^^

The assertions at the end of each file cover R and B stability under backpressure, allocation of a
tag that is still live, a return of a tag that is not live or still awaits, a return into a stale
generation, a second wdone, a B before wdone, a local error or grant for a tag that awaits nothing,
the per-ID lists (every head is listed, every successor is in the same list, every tail is listed
and last, one head per busy list, the pick register holds a ready head with its own ID and link, and
a pick not taken stays), a grant, local error or tag return that meets its own allocation in the
input register, a grant of a tag that is already sent, the bank grants (never on a bank rx writes),
one read per bank pair and entry, an answer only after a header, a commit only for a tag that awaits, a one-hot pick into
``hsk_onehot_index``, no sweep decision outside a pass, and overflow of the header store and the
frame marks.

Verification
^^^^^^^^^^^^

The unit testbench (``tb_complete``) puts stand-ins for ingress and rx around the unit. The ingress
stand-in allocates reads, writes and atomics of every burst form on a few IDs, with local errors,
wdone early and late, and local errors from the shaper and tx. The rx stand-in answers requests in
frames, drops some frames and replays them, and mixes in stray headers (wrong generation, wrong
peer, wrong kind, answered long ago). Its own model predicts every ``rsp_hdr_ok_o``, the AXI beat
addresses and the data of every active byte, the response status, the per-ID order, every tag
return and every timeout fault. It also checks that no tag goes back into a stale generation and
that no request times out before ``E2E_TIMEOUT``. In the tests with a deadline, a finished tag must
come back within 1,000 cycles of its end, or of the clearing of its model's last stale mark, unless
the model still holds a stale generation of that tag. The model marks a timeout only when the
request's peer has not restarted since the cycle before its grant. After traffic has settled, every
deadline test also checks that the design holds a stale mark only on tags where the model holds
one. The random test also ran from a random initial state.

In ``deadline_close`` a third of the requests are answered from 120 cycles before the deadline to 40
cycles after the latest expiry, frame ends are held back for about 20 cycles, and tags are reused
as soon as they come back. Such a request may end with its response or with SLVERR and a timeout
report, but its response always arrives, so the model marks nothing for it. A header that the design
refuses has come after the expiry, and then only SLVERR is allowed.

For the abandonment tests the stand-in for tx keeps its own stream generation per peer, stamps the
allocations with it, and abandons one of four peers in about 1% of cycles. Its model ends every
request to that peer that was granted in its own stream and not yet answered, stops sending the
responses still queued for it, and ends requests granted from an old stream with a local error.
A request answered in the 32 cycles before the abandonment, or whose response header was already
sent, may end with either status, because its commit and the sweep race for it. A request that an
earlier abandonment already ended is left as it is. The bench also
reads each abandoned tag's await flag and fails if it is still set 1,024 cycles after the
abandonment.

In ``abandon_deadline`` the session restart comes two cycles ahead of each abandonment, as tx makes
them, and each of eight peers is abandoned once. In the first third of the test a peer is
abandoned when at least three of its requests that will never be answered are due to time out 3 to
60 cycles later, and afterwards the peers left are abandoned and no request is lost any more. Each
test then has a few dozen requests whose deadline and the sweep race, and either may end them,
with or without a timeout report.

``restart_grant`` runs with an ``E2E_TIMEOUT`` of 200 and answers every other request within 42
cycles of its grant. Every 150 cycles a read that is never answered goes to a peer of its own, and
that peer restarts four cycles later. Every other time the restart comes two cycles ahead of an
abandonment, and the read is granted in the cycle after the restart, on the highest free tag. Passes
of the sweep never overlap in this test, so they all start at tag 0 and reach that tag last, after
the read's deadline. Such a read must end with SLVERR and leave no mark. The other times the restart
comes alone and the read is granted two cycles after it. The bench then requires the design to hold
a mark for its tag by 9/8 of the timeout after the grant.

.. list-table:: Unit tests (the simulator, seeds as in the test list)
   :header-rows: 1

   * - Test
     - What it varies
     - Result
   * - random
     - mixed traffic, RREADY and BREADY 70%
     - pass
   * - busy_fabric
     - RREADY and BREADY 15%
     - pass
   * - full_rate
     - allocations nearly every cycle, no backpressure
     - pass
   * - errors
     - many local errors, dropped frames and stray headers
     - pass
   * - reset
     - reset in mid-traffic, traffic in the first cycle after it
     - pass
   * - atomics
     - data-returning atomics and reads on two IDs, often in the same cycle
     - pass
   * - deadline
     - timeout 1,600 cycles, 10% of responses lost and 10% late, session restarts
     - pass
   * - deadline_reset
     - the same with a reset in mid-traffic
     - pass
   * - deadline_burst
     - 70% of responses lost, so many tags expire together, and returned tags reused at once
     - pass
   * - rate
     - R beat rate while rx writes a group of banks every cycle
     - pass, see below
   * - abandon
     - abandonments of four peers in mixed traffic, deadlines far off
     - pass
   * - abandon_busy
     - the same with RREADY and BREADY 20%
     - pass
   * - abandon_reset
     - the same with a reset in mid-traffic
     - pass
   * - abandon_deadline
     - timeout 1,600 cycles, abandonments aimed at requests about to time out, no later restart
     - pass
   * - deadline_close
     - timeout 1,600 cycles, a third of the responses around the deadline, slow frame ends
     - pass
   * - restart_grant
     - timeout 200 cycles, reads granted one or two cycles after a restart of their peer
     - pass

.. list-table:: Measured R rate with half the tags answered and rx writing the other half (seed 1)
   :header-rows: 1

   * - Read
     - Beats per cycle
   * - 32 bytes, one beat
     - 1.000
   * - 64 bytes, one beat
     - 1.000
   * - 128 bytes, one beat
     - 0.995
   * - 224 bytes, two beats
     - 1.000
   * - 256 bytes, two beats
     - 1.000

With two assembly entries instead of three, 128-byte reads reached only 0.92 beats a cycle in the
same test, which is why we gather three beats. The idle latency from ``rsp_fend_valid_i`` to RVALID
measured 7 cycles, as in the table above. In the abandonment tests each test ended 1,298 to 2,114
requests by abandonment, and the longest time from an abandonment to the end of a tag was 258
cycles. In the deadline test no timeout came earlier than
``E2E_TIMEOUT`` after the grant, and tags were held back for a stale generation 82 times
(seed 2). In ``deadline_close`` 83 (seed 15) and 59 (seed 16) requests expired after their header
had matched in an accepted frame. Before the walk cleared marks, 14 and 16 tags were held back
with no cause in the same two runs. In ``abandon_deadline`` 58 requests were abandoned less than 300 cycles before their deadline.
In ``restart_grant`` 20 reads were granted in the cycle after a restart, and 15 of them expired
before the sweep reached them. With the flag counting restarts only from the grant's own cycle, 16
of 24 did so in the same test, and 11 tags kept a mark with no cause. A copy of the RTL that also
counted a third registered copy of the restart failed the test, because the reads granted two
cycles after a restart lost their marks.

Nineteen faults planted by hand in a copy of the RTL were each caught by one of these tests, before
the pick register and the sweep were added. A copy with the read side of the sweep turned off
fails abandon. Fourteen
were in the main path (rotation, list links and pops, wdone, frame verdict, generation match, WRAP
addressing, same-cycle appends, atomic local errors, bank bypass, frame counts, bank priority,
the commit of an atomic's read tag), and five in the deadline (expiry age, stale hold, second
mark, restart clear, report hold). The report hold is caught only by deadline_burst, which reuses
a tag while its timeout report still waits.

Synthesis
^^^^^^^^^

The figures below come from the project's synthesis script at the slow corner, with a 3.0 ns ideal
clock and the block's port budgets (40% of the period on each side of a port). The whole-block run
(``make synth``) is the one that decides. The unit-alone run (``make synth SYNTH_TOP=hsk_complete``)
is a quicker check, but it gives every input of complete the full input budget of a block port, so
its worst paths start at the unit's inputs.

.. list-table:: Worst setup slack into complete, slow corner, 3,000 ps
   :header-rows: 1

   * - Run
     - Tree
     - Worst slack
     - Worst path
   * - ``make synth``
     - 84bbbdc, before the order list and crossbar changes
     - -81 ps
     - ``u_rd_order.pick_tag_q`` to ``u_rd_order.rr_mask_q``
   * - ``make synth``
     - e81b6ef
     - +250 ps
     - ingress's allocation register to ``u_rd_order.pick_next_q``
   * - ``make synth SYNTH_TOP=hsk_complete``
     - 84bbbdc
     - -279 ps (TNS -22,266 ps)
     - ``rd_alloc_i`` to ``u_rd_order.pick_next_q``
   * - ``make synth SYNTH_TOP=hsk_complete``
     - 58fd8d9, the RTL of complete as in e81b6ef
     - -225 ps (TNS -74,488 ps)
     - ``grant_i`` to ``u_sweep.rd_sent_q``
   * - ``make synth SYNTH_TOP=hsk_complete``
     - 6a18753, the same RTL of complete
     - -225 ps (TNS -74,488 ps)
     - ``grant_i`` to ``u_sweep.rd_sent_q``
   * - ``make synth SYNTH_TOP=hsk_complete``
     - 0c4d005, with the input register
     - +220 ps (no negative slack)
     - ``cfg_i`` (``e2e_timeout``) to ``epoch_q``
   * - ``make synth SYNTH_TOP=hsk_complete``
     - 527b111
     - +220 ps (no negative slack)
     - ``cfg_i`` (``e2e_timeout``) to ``epoch_q``
   * - ``make synth SYNTH_TOP=hsk_complete``
     - c8436e8, with the restart flags of the deadline
     - +18 ps (no negative slack)
     - ``u_match.u_pending`` read pointer to ``u_tags.rd_done_q``
   * - ``make synth SYNTH_TOP=hsk_complete``
     - 961f921, with the header walk and the second copy of the restart
     - +135 ps (no negative slack)
     - ``cfg_i`` (``e2e_timeout``) to ``epoch_q``

A change of text anywhere in the block makes synthesis draw every unit's cells anew, so a figure
moves by tens of picoseconds, and sometimes far more, without a change in the unit itself. rx's
worst path, for example, went from -152 to -223 ps between the two whole-block runs above,
with the same rx RTL.

Under the unit's own port budgets, which the layout of complete alone also uses, the paths from
``grant_i``, ``rd_alloc_i`` and ``wr_alloc_i`` into the sent bits, the tag rows and the order lists
missed the clock by up to 225 ps. In the whole block they met it, because they arrive well before
the input budget runs out. They now start at the input register (see Input register), which adds
176 flops. On 527b111 the worst path of the unit-alone run with an ideal clock was the epoch
counter's compare with the configured timeout, at +220 ps, then the header match from
``rsp_hdr_i`` at +376 ps, and the estimate of the layout met the clock with 64 ps to spare, on the
path from ``wr_alloc_q`` to ``u_rd_order.pick_next_q``. The restart flags of the deadline add 397
flops. With them the worst path with an ideal clock runs from the walk of the pending headers
through the commit into ``rd_done_q``, at +18 ps, which is logic that the flags do not touch, and
the estimate of the layout meets the clock with 63 ps to spare on that path.
The registered header walk that clears stale marks (34 flops over both pools) and the second
registered copy of the restart (14 flops) came next. On 961f921, which has both, the worst path
with an ideal clock is the epoch counter's compare again, at +135 ps, and the commit from the
pending store's read pointer into the tag rows has +303 ps. The estimate of the layout meets the
clock with 13 ps to spare, on the path from ``wr_alloc_q`` to ``u_rd_order.pick_next_q``, which
neither change touches, and the restart input reaches the restart flags with 296 ps to spare.
The unit has 243,089 cells and 47,228 registers in that run, and still no path from an input to an
output.

In the unit-alone netlists the bank pairs of the read-data buffer cut the combinational cells
between the bank outputs and the registers they feed from 15,400 to 8,224, and the loads on a bank
output bit from 6.0 to 4.5 on average. The unit has 234,313 cells and 47,188 registers alone, most
of them the per-tag state of the tag tables, the order lists and the deadline.
