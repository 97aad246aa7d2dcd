Formal verification
===================

Six parts of the block are proved with SymbiYosys at small sizes: one token bucket of the shaper,
the sequence acceptance and acknowledgements of the receive streams, the replay pointers and the
replay free list of the transmit streams, the per-ID order lists of complete and the write hazard
table of the target.
These are the places where simulation most easily misses a corner (a wrap of the sequence space, a
reset in the same cycle as a frame end, a saturating level, two appends to one list while its last
tag leaves), and where a small size shows the same behaviour as the real one.

Every proof has the same three pieces in ``formal/``. A harness drives the RTL module from free
inputs, under assumptions that state what its neighbours guarantee. A property module holds the
properties, and a bind file attaches it to every instance of the RTL module. The property module
has each property twice: as an immediate assertion, which is what the prover reads, and as a
concurrent SVA property for simulation. Adding the property and bind files of a module to a test's
file list checks the properties in every instance during that test. A few properties need the
harness (frame numbers wider than the wire, the peer's receive count) and exist only in the proof.
The last section lists them.

The order lists, hazard table and free list proofs state their properties at the module ports only.
The property module keeps its own picture of the module's state from what went in and out, so a
redesign of the inside for timing does not touch the proof.

``make formal`` runs every task, ``JOBS`` at a time, and prints ``N passed, N failed``. It is part
of ``make ci``. All 20 tasks passed in 109 s with two at a time (``make formal JOBS=2``) on the
shared 8-core machine. The times in the tables of the order lists and of the acknowledgements are
from that run, and the other tables keep the times of their first runs. A failed, undecided or
timed-out task fails the target. A bounded task is a failure-finder up to its depth and nothing
more, and the tables below say which tasks are bounded.

Token bucket
------------

The harness drives ``hsk_token_bucket`` with free rate, burst, charge, enable and reset, and takes
a grant whenever the bucket reports ok and a free input asks for one. This is how the shaper uses
it, since a partition is eligible only while its bucket is ok. Rate and burst may change in any
cycle.

.. list-table:: Token bucket properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Level within burst
     - From the second cycle out of reset, the level never exceeds the burst of the cycle before.
   * - Grant only when covered
     - ``ok_o`` is high exactly when the bucket is disabled or the level covers the charge, so an
       enabled take never drives the level below zero.
   * - Bucket rule
     - With enable high, the next level is min(level + rate - charge, burst), computed in wider
       signed arithmetic.
   * - Window bound
     - Over any window of N cycles in which enable is high and rate and burst are constant, the
       granted bytes never exceed burst + rate * N.

The window bound is checked through an arrival envelope. We keep E(t) = min(E(t-1) + rate -
charge(t-1), burst), started at the burst when a window can open. Unrolling the recurrence gives
E(t) = min over s of (burst + rate * (t - s) - granted in [s, t)), so E(t) >= 0 for every t is
exactly the statement that every window ending at t is within its bound. The envelope is
deterministic, so the same check runs in simulation. The ``window`` task also states the bound
literally, with a window opened at a cycle of the solver's choice and explicit sums of grants and
rate, as a cross-check of the envelope.

A window opens only from the second cycle out of reset and only when the burst did not change in
the cycle before. The bucket resets to 64 KiB whatever the burst, and clamps to a smaller burst one
cycle later, so a grant in the first cycle out of reset could exceed the bound by up to one
charge. The shaper cannot grant in that cycle, because its queues are empty at reset. The same
one-cycle lag applies after the burst is lowered.

.. list-table:: Token bucket tasks
   :header-rows: 1

   * - Task
     - Engine
     - Size (charge, fraction, rate, burst bits)
     - Depth
     - Time
   * - ``full``
     - k-induction (smtbmc, yices)
     - 11, 16, 24, 17 (as built)
     - unbounded (induction length 6)
     - 20 s
   * - ``small``
     - abc pdr
     - 3, 2, 4, 4
     - unbounded
     - 10 s
   * - ``window``
     - bounded model check (smtbmc, yices)
     - 2, 1, 2, 2
     - 24 cycles
     - 35 s
   * - ``cover``
     - smtbmc, yices
     - 3, 2, 4, 4
     - 24 cycles
     - 5 s

The explicit window is only bounded because neither induction nor PDR finishes on its sums, even at
four-bit widths. Planted faults (the charge not subtracted, the clamp dropped on a take, ok from
the refilled level) each fail ``full`` within three steps.

Receive sequence acceptance
---------------------------

The harness runs ``hsk_rx_stream`` at two peers with 3-bit sequence numbers. Checks, frame ends
(intact or not, refused or not), stream resets and ``ack_sent`` are all free. The properties watch
the two streams of the peer that ``ack_peer_i`` selects. In the proof that peer is fixed at a
value the solver picks, so every stream is covered, and in simulation a step is checked whenever tx
asks about the same peer in two cycles running.

.. list-table:: Receive stream properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Taken only at the expected number
     - The expected value changes only by a stream reset or by a frame end that is intact, not
       refused and carries the expected number.
   * - One step per accepted frame
     - Such a frame end advances the expected value by exactly one, and a reset sets it to zero.
   * - Duplicates and gaps dropped
     - A frame end with any other number leaves the expected value alone.
   * - Start check sees the same-cycle end
     - ``check_take_o`` is high exactly when the checked number equals the expected value after any
       frame end of the same stream in that cycle, or zero when the peer is reset in that cycle.
   * - No frame accepted twice (proof only)
     - The harness numbers the sender's frames two bits wider than the wire. A frame that ends
       carries one of the last four numbers sent in the current session. Every frame taken is
       the next one the sender numbered, and the sender is never more than the window ahead.

.. list-table:: Receive stream tasks
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Time
   * - ``prove``
     - abc pdr
     - unbounded
     - 20 s
   * - ``cover``
     - smtbmc, yices
     - 24 cycles
     - 5 s

The acceptance rule alone keeps frames unique up to a window of seven frames at 3-bit numbers,
and the proof fails with a window of eight, where a stale duplicate aliases the expected frame.
The smaller window of half the sequence space is what lets the stream tell a duplicate from a gap.
Removing the same-cycle bypass, ignoring the refusal, or checking a reset peer against its old
expected value each fail ``prove`` within three steps.

The proof leaves out the acknowledgement kinds and the NAK and BUSY flags, the session checks that
decide which frames reach the stream, and the element pipeline that turns ``check_take_o`` into
pushes.

Receive stream acknowledgements
-------------------------------

A second harness runs ``hsk_rx_stream`` at the same size, with every input free, and states what
the stream tells tx. These properties watch every stream in every cycle, from the stream records
themselves, which the bind file passes to the property module whole.

.. list-table:: Acknowledgement properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Expected value steps
     - Every stream's expected value moves by exactly one on an accepted frame end, to zero on a
       reset of its peer, and not otherwise.
   * - NAK once per gap
     - A NAK is raised only by a frame end of that stream that is not taken, once until a frame is
       taken, and never while a BUSY is held until the refused frame comes again.
   * - BUSY only while held
     - The kind is BUSY only while the stream's BUSY hold is set.
   * - Kind known
     - The kind is never the unused code.
   * - Start check sees the same-cycle end
     - As for the sequence proof, but for the checked peer in every cycle, not only the peer that
       tx asks about.

.. list-table:: Acknowledgement tasks
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Time
   * - ``prove``
     - abc pdr
     - unbounded
     - 1 s
   * - ``cover``
     - smtbmc, yices
     - 20 cycles
     - 1 s

Dropping the NAK-sent flag, raising a NAK while a BUSY is held, and removing the same-cycle bypass
of the check each fail ``prove`` (planted in a copy of the RTL). The proof does not cover what tx
does with the acknowledgement once it is sampled, nor the 16-cycle bound on handing it over, which
the top-level test ``ack_sent_cycle`` measures.

Replay pointers
---------------

The harness runs ``hsk_tx_replay`` with the real replay buffer at two peers, 3-bit sequence
numbers and eight replay lines (four for the bounded tasks). RAM contents are left free. A small
frame builder model opens one frame at a time, within the window and never for a locked stream or
a peer restarting in that cycle, writes one line per beat with one line reserved per beat, and reads
replayed frames line by line. A peer model counts, per stream, the frames sent, ended and
received in the current session. Its acknowledgements name its receive count, at most three frames
stale, with any kind. Restarts and timer ticks are free.

.. list-table:: Replay pointer properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Next and oldest match the rules (bound)
     - A reference of every stream keeps the next sequence number and the frames outstanding, from
       starts, acknowledgements that advance by 1 to the number of ended frames, and restarts. The
       design's sequence number and unacknowledged count equal it.
   * - Window (bound)
     - No stream has more than min(2^(SeqW-1), lines) frames outstanding.
   * - Frame being built stays unacknowledged (bound)
     - While a frame of the current session is being built, its stream has at least one frame
       outstanding.
   * - Never cross (proof only)
     - The sequence number equals the frames sent in the session, and the unacknowledged count
       never exceeds them.
   * - Acknowledgement frees only received frames (proof only)
     - The frames the design no longer counts as unacknowledged never exceed the peer's receive
       count.
   * - Lines returned once, when acknowledged (proof only)
     - A line is freed only while it is in use, after its frame has ended, and only when that frame
       was acknowledged or its session restarted. An allocated line is never in use.
   * - Lines freed equal lines allocated (proof only)
     - The free count equals the lines not in use, and a stream with nothing unacknowledged or
       returnable that is not building holds no line.

.. list-table:: Replay pointer tasks
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Time
   * - ``pointers``
     - abc pdr, bound properties only, acknowledgements free, no replays
     - unbounded
     - 25 s
   * - ``lines``
     - bounded model check (smtbmc, yices), four lines, all properties
     - 8 cycles
     - 60 s
   * - ``cover``
     - smtbmc, yices, four lines
     - 16 cycles
     - 12 s

The ``pointers`` task drops the replay engine, the free list and the peer model from its cone,
because none of them writes the sequence state, and with them in, PDR did not finish in fifteen
minutes. The ``lines`` task is bounded for the same reason, and an 8-cycle trace is enough for one
frame, a restart and a walk, but not for a sequence wrap with lines in use. The proof leaves out the
line reservations of the front end (one line is reserved per beat), timers and retries beyond their
effect on replays, and the data in the buffer.

Per-ID order lists
------------------

``hsk_complete_order`` keeps, per AXI ID, the tags of complete in acceptance order and offers the
oldest ready one from a register loaded a cycle ahead. The harness drives it with 2 IDs and 4 tags
(5 for ``wide``). Appends are free under the rules complete keeps: a tag is appended only while it
is in no list, the two appends of a cycle name different tags (A counts as older than B), and a
listed tag's ready bit never falls before the tag is picked. ``pick_ready_i`` is free.

The property module records, from the ports, which tags are listed, the ID of each and which
listed tag came before which. In simulation it keeps a queue per ID instead, which gives the same
order and is cheap at 256 tags.

.. list-table:: Order list properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Oldest first, once
     - An offered pick names a listed, ready tag with the offered ID, and no listed tag of that ID
       is older. A tag leaves only by its pick, so it is never picked twice, and a tag of an ID
       never leaves ahead of an older one.
   * - Nothing stuck, full rate
     - When a tag is ready in a cycle and is the oldest of its ID once that cycle's pick has left,
       a pick is offered in the next cycle. This includes the successor of the tag being picked,
       so one ID can be served on consecutive cycles.

.. list-table:: Order list tasks
   :header-rows: 1

   * - Task
     - Engine
     - Tags
     - Depth
     - Time
   * - ``prove``
     - k-induction (smtbmc, yices)
     - 4
     - unbounded (induction length 6)
     - 9 s
   * - ``wide``
     - k-induction (smtbmc, yices)
     - 5
     - unbounded (induction length 4)
     - 43 s
   * - ``cover``
     - smtbmc, yices
     - 4
     - 12 cycles
     - 1 s

Both proofs decide by induction because the harness states how the lists stand against the
property module's record, as induction helpers. Each listed tag has the recorded ID, its link
names the next younger listed tag of its ID (or it has none and is the youngest), the heads are
exactly the oldest listed tags, an ID is busy exactly when it has a listed tag and its tail is the
youngest, and the registered pick is a listed, ready head whose copied link matches the list. The
order the property module records must also be a strict order within each ID. The helpers are
assertions like the properties, so they are proved too, not assumed.

Without them, PDR at 4 tags had not decided after 15 minutes, and a bounded check took over a
minute a step from the sixth cycle. The helpers bring the 4-tag proof to seconds. At 8 tags the
induction step had not finished after 10 minutes, so ``wide`` stops at 5 tags, which also leaves
three tag numbers unused and checks that no link or tail ever names one.

Four tags with two IDs are enough for every collision the module has to handle. Both appends of a
cycle can land on one list while its last tag leaves, with the pick's successor ready, or on two
lists that share the tags. A list can hold all four tags while the other is empty, so a pick can
leave with two younger tags behind it. Ignoring the second append to the same list, taking an
append into a list whose last tag leaves in that cycle as a link behind the old tail, or leaving
the pick's copied link alone when an append lands behind the pick each fail ``prove`` in its base
case, within six steps (each planted in a copy of the RTL).

An earlier form of the second property only asked for a pick after a cycle in which an oldest ready
tag was passed over. It let the module idle one cycle after each pick of an ID with more tags
waiting. Leaving the pick's successor out of the next pick's candidates passed that form, and it
also passes ``complete_full_rate`` and ``complete_rate`` in the complete unit testbench (run on a
copy of the RTL). It fails the present form in ``prove``, and ``cover`` reaches two picks of one ID
on consecutive cycles in four steps.

Write hazard table
------------------

``hsk_target_hazard`` holds every write from its arrival until its B and answers whether a read
has an older overlapping write of the same source. The harness drives it as the target does:
inserts only while ``next_valid_o`` is high, write sequence numbers that count the inserts, frees
of held entries only (two a cycle at most) and any query.

.. list-table:: Hazard table properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Older overlapping writes match
     - For every held write, a query matches exactly when the write has the query's source and
       block, shares a 64-byte line with it and was inserted before the read took its mark. This
       holds while no held write has 32,768 younger ones and the read's mark is younger than
       that, which the read queue keeps. A read therefore never passes an older overlapping write,
       and waits for nothing else.
   * - Free entry
     - ``next_valid_o`` is high exactly when an entry is free, and ``next_idx_o`` then names a free
       one, so no entry is held twice.
   * - Nothing lost
     - ``free_count_o`` equals the entries not held.

The property module computes age as the number of inserts since the write and since the read's
mark, not with the serial compare of the design, so the two are checked against each other.

.. list-table:: Hazard table tasks
   :header-rows: 1

   * - Task
     - Engine
     - Entries
     - Depth
     - Time
   * - ``prove``
     - k-induction (smtbmc, bitwuzla)
     - 4
     - unbounded (induction length 4)
     - 8 s
   * - ``wide``
     - k-induction (smtbmc, bitwuzla)
     - 16
     - unbounded (induction length 4)
     - 174 s
   * - ``cover``
     - smtbmc, yices
     - 4
     - 12 cycles
     - 3 s

The harness adds induction helpers that tie the table's stored fields to the property module's
copy. Yices did not finish the induction step in nine minutes, where bitwuzla takes seconds.
Testing the lines with OR in place of AND fails the base case in two steps, and comparing one
bit too low of the serial difference fails the induction.

Replay free list
----------------

``hsk_tx_replay_buf`` keeps the free replay lines as a linked list, popped one line per beat and
appended one line a cycle as acknowledged frames return theirs. The harness allocates only from a
non-empty list, returns only lines it holds, and links only a held line in a cycle that allocates,
as replay control does. Data, chain reads and the RAM contents are free.

.. list-table:: Free list properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - Never held twice
     - An allocated line is never one that is in use.
   * - Nothing lost
     - ``free_count_o`` equals the lines not in use. Together with the first property, every line
       returned comes out of the list again before the list runs empty.

.. list-table:: Free list tasks
   :header-rows: 1

   * - Task
     - Engine
     - Lines
     - Depth
     - Time
   * - ``lines4``
     - abc pdr
     - 4
     - unbounded
     - 11 s
   * - ``lines8``
     - bounded model check (smtbmc, yices)
     - 8
     - 12 cycles
     - 15 s
   * - ``cover``
     - smtbmc, yices
     - 4
     - 12 cycles
     - 2 s

PDR on eight lines had not finished after three minutes, and the bounded check took over a
minute a step past 13 cycles, so eight lines stop at 12 cycles, enough to allocate every line,
return some and allocate them again. Moving the tail only when the list is not empty (a plausible
slip in the empty-list case) fails ``lines4`` at once.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Case
     - Counterexample
     - Status
   * - Peer restarted twice while one frame is built (``pointers``, ``lines``)
     - Frame to peer 1 opens, peer 1 restarts in its first beat and again in its last. The second
       restart computes the ended frames as unacknowledged minus one while the count is already
       zero, so the returnable count wraps to zero and the frame's two lines are never freed. The
       same underflow in the acknowledgement decode lets an acknowledgement after the first restart
       free up to seven frames of the new session. The frame being built should not count once its
       frame is stale, in both places.
     - ``pointers`` and ``lines`` pass on the current RTL
   * - Grant in the first cycle out of reset (token bucket)
     - The level is 64 KiB for one cycle whatever the burst.
     - no fix, the shaper cannot grant then

Simulation
----------

``formal/sim.f`` lists the property and bind files that run in simulation, and the top-level
testbench includes it (through ``dv/tb/checks.f``), so every top-level test checks these properties
as concurrent assertions in every instance of the three nodes. The table gives, per proof, the
assertions that run in simulation and the properties that exist only in the proof harness.

.. list-table:: Proof properties in simulation
   :header-rows: 1
   :widths: 22 40 38

   * - Proof
     - Concurrent assertions in every top-level test
     - Proof only
   * - Token bucket
     - ``a_level_within_burst``, ``a_ok_matches_level``, ``a_take_never_negative``,
       ``a_level_update``, ``a_window_bound``, ``a_envelope_above_level``
     - The explicit window of the ``window`` task, which restates ``a_window_bound`` from a start
       cycle that the solver picks.
   * - Receive sequence acceptance
     - ``a_taken_at_expected``, ``a_one_step``, ``a_reset_to_zero``,
       ``a_duplicate_or_gap_dropped``, ``a_check_sees_end``
     - No frame accepted twice, which needs the harness's sender numbers. In simulation the
       testbench fails any write or atomic that executes twice.
   * - Receive stream acknowledgements
     - ``a_expected_step``, ``a_nak_once``, ``a_busy_held``, ``a_kind_known``,
       ``a_check_sees_end``
     - none
   * - Replay pointers
     - ``a_next_matches``, ``a_outstanding_matches``, ``a_within_window``, ``a_building_unacked``
     - Never cross, acknowledgement frees only received frames, lines returned once and lines
       freed equal lines allocated. They compare the design with the harness's frame builder and
       peer models. In simulation the free list's assertions below check that no line is held
       twice or lost, but not when a line is returned.
   * - Replay free list
     - ``a_alloc_not_in_use``, ``a_free_count_matches``
     - none
   * - Per-ID order lists
     - ``a_pick_oldest``, ``a_pick_offered``
     - none
   * - Write hazard table
     - ``a_older_writes_match``, ``a_next_is_free``, ``a_count_matches``
     - none (the harness's assertions are induction helpers)

The properties cost no measurable simulation time. With a compiled testbench, smoke took 28.4 s of
CPU time with every property bound and 28.6 s without the acknowledgement properties, on the loaded
machine. ``smoke``, ``two_node``, ``link_corrupt``, ``link_truncate``, ``seq_wrap_lost_ack``,
``ack_sent_cycle``, ``busy_behind_gap``, ``back_to_back``, ``ack_loss``, ``link_mix``, ``random_1``,
``atomic_order``, ``multi``, ``early_read_discard``, ``reset_mid``, ``lost_session_answer``,
``node_reset_traffic`` and ``peer_restart`` pass with all of them in the simulator. Dropping the
NAK-sent flag from a copy of ``hsk_rx_stream`` makes ``a_nak_once`` fail ``link_corrupt``, which
shows that the acknowledgement properties are bound and live. The top-level build of the coverage
run reads the same file list, so its tests carry the properties in Verilator too. The
acknowledgement properties have not been through a coverage run yet, but Verilator reads the
top-level testbench with them, under the coverage run's options, without an error or warning.

The acknowledgement properties check the sequence check in every cycle, but rx feeds the check
from a beat register that holds no reset value and is unknown until the first frame arrives, so in
simulation ``a_check_sees_end`` skips cycles whose check inputs are unknown.

The bucket's ``ok_o`` check holds only while the charge is known. The shaper leaves the charge of an
empty partition queue unknown, so in the four-state simulator ``ok_o`` is unknown too and the check
failed 7,028 times in ``slow_partition`` until it was limited to known charges. The proof and
Verilator, which are two-state, never see either case.
