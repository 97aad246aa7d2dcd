hsk_shaper
~~~~~~~~~~

The shaper holds every mapped request between ingress and tx, one queue per partition, and decides
which request goes next. It grants at most one request a cycle, by deficit round-robin over the
partitions whose head request may leave now. There is no queue after the grant: tx takes a grant
only when it can place the request in the frame it is building, so shaping is defined at the
handshake.

.. list-table:: Ports of hsk_shaper
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``enq_valid_i``, ``enq_ready_o``, ``enq_i``
     - in
     - one accepted request from ingress (``shp_enq_t``). Ready is always high, because every
       queue id owns its own table entry.
   * - ``wdone_valid_i``, ``wdone_wtag_i``
     - in
     - pulse when the last W beat of a write tag is in the write-data buffer
   * - ``grant_valid_o``, ``grant_ready_i``, ``grant_o``
     - out
     - the current pick (``grant_t``), from flops. It may change or drop while not accepted. The
       handshake is the grant.
   * - ``peer_blocked_i``
     - in
     - tx cannot take requests for these peers now
   * - ``peer_wanted_o``
     - out
     - a partition's head is ready except that its peer is blocked (registered)
   * - ``lerr_valid_o``, ``lerr_o``, ``fault_valid_o``, ``fault_o``
     - out
     - local completions and fault reports, held at zero (see Source ACL below)
   * - ``bucket_commit_i``
     - in
     - pulse from the CSR with one partition's rate, burst, quantum and bucket enable

Queues
^^^^^^

A request is named by its queue id (``qid``): write tags take ids 0 to 127 and read tags 128 to
383. Since every id is in at most one queue at a time, each id owns one entry of the per-tag tables
and the queues are linked lists through those entries. The tables are split by tag pool, because
the pools carry different information:

.. list-table:: Per-tag tables (flops, written at enqueue)
   :header-rows: 1

   * - Table
     - Entries
     - Contents
   * - Write info
     - 128
     - atomic flag, peer, request slots, response slots
   * - Read info
     - 256
     - peer, response slots (a read always has one request slot)
   * - Write links, read links
     - 128, 256
     - qid of the next entry in the same queue
   * - Write data complete
     - 128 bits
     - set by ``wdone``, cleared when the write is granted

We keep the tables in flops rather than in a RAM because a busy cycle needs an enqueue write and a
refill read together, which a one-port macro cannot give. Each table stays under 4,096 bits.

Each partition holds in flops its count, the qid of its tail, its head and second entries in full
(qid, kind, peer, request slots, cost, write-done flag) and the qid of its third entry. The
scheduler only ever looks at heads, so a grant needs no table access at all. When a partition is
granted, the second entry moves up to the head, the third entry is read from the tables into second
place, and the link of the third entry gives the new third qid. All of this happens in the grant
cycle, so one partition can be granted on consecutive cycles.

A new entry goes into the first free place of head, second and third (after any shift by a grant
in the same cycle). From the fourth entry on it is only linked behind the tail, because an entry is
reached through a link only once it becomes the third. For example, with a queue of A, B, C, D, the
flops hold A and B in full and C's qid, and D is reached through C's link. If the partition is
granted and E is enqueued in the same cycle, the flops then hold B, C (read from the tables), the
qid D (C's link), and E is linked behind D.

A write or atomic may leave only once its last W beat is in. The ``wdone`` pulse can come before,
with or after the enqueue, so the bit is kept per write tag, and the head and second entries carry a
copy that is also set by a ``wdone`` pulse for their tag in any cycle.

Scheduling
^^^^^^^^^^

A partition is eligible when its queue is not empty, its head's write data (if any) is complete,
its head's peer is not blocked by tx, and its token bucket holds the head's charge. The charge of a
request is its wire bytes in both directions plus an allowance per element for framing and
acknowledgements::

   cost = 32 * (req_slots + rsp_slots) + 2 * 140

A 256-byte read costs 600 bytes and a 256-byte write 632. The same cost is charged to the bucket and
to the deficit counter.

Deficit round-robin keeps a turn pointer and a deficit counter per partition. Each partition has
its own quantum, set through the CSR and 640 bytes after reset, which is one maximum request, so a
partition whose turn comes always sends at least one request. In each cycle:

1. If the partition holding the turn is eligible and its deficit covers its head's cost, it is
   picked.
2. Otherwise the pick is the next eligible partition after the turn, wrapping round to the turn
   itself last. It is offered with its deficit plus one quantum. If that does not cover the head's
   cost (only possible with a quantum below the largest cost), the turn passes to it without a
   grant and its deficit keeps the quantum. The pass is registered and takes effect in the next
   cycle, which offers no grant either.
3. Deficits and the turn change only at the handshake. A move takes the turn to the picked
   partition, adds the quantum and subtracts the cost. The partition that lost the turn keeps its
   deficit if it is still eligible and drops it to zero if not, so an idle or blocked partition
   never saves up credit.

The grant leaves the shaper from flops, because tx, ingress, the target and complete all act on
the handshake in the same cycle. We therefore make the pick for the next cycle in the current one,
twice, and the handshake only chooses between the two:

* Without a handshake, the pick is made from the current state as in steps 1 and 2.
* With a handshake, the granted partition holds the turn. It is offered again with its second
  entry if that entry's write data is complete, its peer is not blocked, its bucket holds both
  charges and its deficit after this charge covers the second cost. Otherwise the search of step 2
  runs from the granted partition over the others. If that visit cannot afford its head, the turn
  passes to it as in step 2, and the granted partition keeps what is left of its deficit only if
  its second entry could have gone. When no other partition is eligible, the round comes straight
  back to the granted partition, so its second entry is offered with one more quantum, as a move
  to itself. This is what the pick without a handshake does too, one cycle earlier.

As an example, take partitions 3 and 7 backlogged with 256-byte reads (600 bytes) and the turn at
3 with a deficit of 40. Partition 3 cannot afford its head, so partition 7 is offered with 0 + 640.
At the handshake 7 gets the turn with 40 left, and 3 keeps its 40. In that same cycle the pick for
the next one finds that 7 cannot afford another read, so 3 is offered next with 40 + 640 = 680 and
keeps 80 after its grant. The grants follow each other on consecutive cycles.

Making the pick a cycle early has a few effects, all on the safe side:

* A request enqueued into an idle shaper would be offered two cycles later, once its head flops
  are written. We bypass the pick for it instead (see Idle bypass below), so it is offered in the
  cycle after the enqueue.
* The pick sees ``peer_blocked_i`` a cycle before the grant is offered. tx checks the peer again
  and refuses a grant that has become blocked, and the pick then changes.
* Buckets are compared before the refill of the cycle in which the pick is made, so a bucket can
  only hold more than the pick assumed. A partition whose settings are being applied in a cycle
  takes no part in that cycle's picks, because the commit may lower its burst or switch its bucket
  on.
* The search after a handshake leaves the granted partition out, because its next state is not
  known in time. The granted partition's own next quantum is therefore worked out apart, per
  partition ahead of the select, and compared with the cost of both entries. The sum depends on
  how the grant being handshaken was made. After a grant that kept the turn it is the deficit
  plus one quantum, and after a grant that moved the turn it is the deficit plus two quanta,
  because the move already added one.

For example, with partition 5 alone backlogged with 32-byte reads (376 bytes each) and a quantum
of 640, the move to 5 leaves a deficit of 264. Its second read is then offered at once with
264 + 640 = 904, and the third with 528 from the turn it holds. Without the move to itself, every
other grant would be followed by a cycle without one.

Within one round every backlogged partition sends at most one quantum plus one request, which is
what the loaded latency budget below relies on. Over any interval in which two partitions stay
backlogged their charged bytes differ by at most one quantum plus two maximum costs (1,904 bytes).

Idle bypass
^^^^^^^^^^^

tx keeps a request run open across one cycle without a grant, but closes it after two. While
requests trickle in (for example while the read tags are out and each returned tag brings one new
read), a request that waited two cycles from its enqueue to its grant therefore ended the run, and
the next request opened a new frame. So when the shaper is idle, the entry on ``enq_i`` goes
straight into the grant flops at the enqueue edge, as well as into its queue as the head. Idle
means that no grant is offered, no pass is pending, no partition is eligible and the entry's own
queue is empty, so the pick of the next cycle would have found this entry alone. The checks are
those of the pick, made on the incoming entry: write data complete (with a ``wdone`` in the same
cycle), peer not blocked, settings not being applied, bucket holding the charge, and the deficit
(kept when the partition holds the turn and covers the cost, otherwise a move with one quantum).
A bypassed grant is the head of its queue from the cycle it is offered, so the handshake, the
deficits and the queue update are the same as for any other grant. An entry that fails a check
goes the normal way. AR accepted to the first TX beat at idle drops from 9 to 8 cycles
(``make test``, ``latency``).

Loaded latency budget
^^^^^^^^^^^^^^^^^^^^^

The specification bounds the wait of a conforming partition's request at 1,600 cycles from
acceptance to the wire, with all 64 partitions backlogged and responses taking half the link. We
work it out for the worst case, in which the request arrives just after the turn has passed its
partition, so every one of the other 63 partitions gets a visit first.

A visit starts with a deficit below one maximum cost (631 bytes at most, or the partition would
have gone on) plus one quantum. With the reset quantum of 640 that is at most 1,271 bytes, which
pays for two requests at the most (two 256-byte writes are 1,264 bytes). The largest request on
the wire is a 256-byte write in a frame of its own: slot 0, ten element slots and 24 bytes of FCS,
preamble and gap, 376 bytes in all. Partitions of one node often alternate between peers, so we do
not count on sharing a frame.

.. list-table:: Worst-case wait of a conforming request
   :header-rows: 1

   * - Part
     - Bytes
     - Cycles
   * - 63 visits of two 256-byte writes each, on half the link (37.5 bytes a cycle)
     - 47,376
     - 1,263
   * - Class split lag in tx (its deficit is clamped at 64 slots)
     - 2,048
     - 55
   * - Acceptance to first pick, grant to first beat on the wire
     -
     - 16
   * - Total
     -
     - 1,334

That leaves 266 cycles against the target. The budget needs quanta of at most 640 bytes. A larger
quantum lets a visit carry more requests and lengthens the round in proportion. A smaller one saves
nothing in the worst case for 256-byte requests, because a visit that cannot pay for its head
passes the turn with two empty cycles, and that costs grant rate when requests are small.

The budget also needs the link to run at its rate. It counts wire time only, so a stall that holds
the request stream (a replay, a BUSY backoff or a retransmit timeout) adds its full length. A
conforming partition must also stay conforming at the bucket: if acceptance is held up at the
fabric (for example because the tags of slow reads are not back yet) and its requests then arrive
together, the later ones wait for tokens, and that wait counts too.

Each partition's two deficit compares (deficit against cost, deficit plus quantum against cost)
are made in parallel ahead of the pick, so a pick is the eligibility vector, the round-robin
search, and a 64-way select of the head flops, and it ends in the grant flops. The handshake
drives only the final selects of the grant flops, the deficits and the queues.

``peer_wanted_o[p]`` is set when some partition's head is for peer ``p``, its write data is
complete, and ``p`` is blocked. tx uses it to open a session with ``p``.

Token buckets
^^^^^^^^^^^^^

Each partition has its own ``hsk_token_bucket``. The level is in bytes with 16 fractional bits. It
gains the rate (bytes per cycle, 8.16) every cycle, loses the charge at a grant, saturates at the
burst (up to 64 KiB) and never goes negative. Both next values, with and without the charge, are
saturated before the grant is known, so the handshake only drives the final select. The bucket
starts full at 64 KiB after reset. Charges and bursts are whole bytes, so only the integer part
of a sum is compared with them, and the integer sums are built for both carries out of the
fraction. The level is also an output, for the shaper's check of two charges after a handshake.

Rate, burst, quantum and an enable bit per partition sit in flops here and are written by
``bucket_commit_i``, all four at once. A disabled bucket still counts but always reports that it
holds the charge, and every bucket is disabled after reset, so an unprogrammed shaper schedules by
deficit round-robin alone. The commit pulse is registered first, with its partition decoded into
one bit per partition, and is applied at the next edge. That keeps the decode off the grant pick.
In the cycle in between, the bucket is fed the new burst, so a level above a smaller burst is cut
at the same edge that applies the settings, and a grant never draws on more than the burst in
force. For example, a partition whose bucket holds 10,000 bytes when software commits a 2,048-byte
burst in cycle t can be granted at most 2,048 bytes plus its refill from cycle t + 2 on.

A partition whose burst is below its head's charge (at most 632 bytes) never becomes eligible, and
neither does a partition with a zero rate once its bucket is empty. Its requests then wait, holding
their tags within the partition's caps in ingress.

Source ACL
^^^^^^^^^^

The source ACL is checked in ingress, not here. The check needs the request's peer, which ingress
knows only after the window lookup, and the issue stage there has the cycle that a RAM read takes,
whereas here a lookup would delay the first grant of an idle partition. A denied request takes the
same local error path as an unsupported burst and never reaches our queues, so the shaper has no
local completions of its own and ``lerr_*`` and ``fault_*`` stay at zero.

Combinational paths
^^^^^^^^^^^^^^^^^^^

The shaper has no path from an input to an output. ``enq_ready_o`` is tied high, the grant and
``peer_wanted_o`` leave from flops, and the local error and fault outputs are held at zero. Inputs
such as ``grant_ready_i``, ``peer_blocked_i`` and ``enq_i`` end in the grant flops, the deficits and
the queues. A synthesis of the shaper alone at the slow corner (``make io-paths
IO_UNIT=hsk_shaper``) finds no input-to-output path.

Assertions
^^^^^^^^^^

The module checks, in simulation:

- a qid is never enqueued while it is still queued, and a granted qid is queued,
- every grant is the head of a non-empty queue whose write data is complete, whose peer was not
  blocked in the cycle before, whose bucket holds its charge and whose deficit (with a quantum when
  it is a move) covers its cost, and a grant that keeps the turn is for the partition holding it,
- the queue counts add up to the number of queued ids, and the head, second, third and tail of each
  queue are queued and distinct,
- reads use read qids and writes and atomics write qids, and no write tag gets two ``wdone``
  pulses without a grant in between.

The token bucket checks that a grant is taken only when the bucket holds the charge and that the
level never exceeds the burst it was given in the cycle before.

Measured
^^^^^^^^

The shaper has no testbench of its own. Its accuracy, burst bound and latency are measured at the
top level by the ``shaping``, ``shaping_long`` and ``loaded_latency`` tests of ``make test``, and
those figures depend on the whole link reaching its rate, so they are given with the block's other
results in the README. Timing comes from ``make synth``:

.. list-table:: Synthesis, whole block, slow corner, 3,000 ps
   :header-rows: 1

   * - Path
     - Slack
   * - Worst path ending in the shaper (``grant_part_q`` to ``second_q``, the refill of the
       granted partition)
     - +183 ps
   * - Paths from the shaper into other units
     - none among the block's 40 worst endpoints, and no unit's worst path starts in the shaper

These figures predate the lone-partition move and the idle bypass, and ``make synth`` has not been
run since. The shaper alone was synthesized with them as in the first step of ``make pnr``: 121,925
cells against 119,050 before, and a worst slack after synthesis of -64 ps (``peer_blocked_i`` to
``grant_entry_q``, through the eligibility, the round-robin search and the head select of the pick)
against -166 ps before, with the estimate of the layout meeting the clock by 29 ps. Layout, which
took the earlier -166 ps to +642 ps at ``WC``, has not been rerun.
