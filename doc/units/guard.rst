hsk_guard
~~~~~~~~~

The guard holds each partition's eight windows and tells rx, two cycles after a request, whether an
access may proceed and where it lands in HBM. It has two lookup ports, one for rx's read lane and
one for its write lane, and both can look up in every cycle. The table has two copies (active and
shadow), and a select flop per partition says which copy is active. Each port has its own one-port
RAM per copy with one row per partition, so the guard holds four RAMs. Software writes a whole row
into the shadow copy, and the partition's select flips at the next frame boundary from rx, so every
frame is checked against one table.

.. list-table:: Ports of hsk_guard
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``req_valid_i[p]``, ``req_i[p]``
     - in
     - lookup on port p (0 for reads, 1 for writes): kind, partition, block, first and last byte
   * - ``rsp_valid_o[p]``, ``rsp_o[p]``
     - out
     - result exactly two cycles after the request: ok, HBM block, epoch
   * - ``frame_boundary_i``
     - in
     - no lookup of an earlier frame is still to come, so a swap may happen in this cycle
   * - ``hold_o``
     - out
     - from a flop: rx must make no lookup in this cycle, because a row is written
   * - ``commit_i``
     - in
     - a partition's whole staged row from the CSR
   * - ``busy_o``
     - out
     - a commit is not yet in force, or accesses of an older epoch are in flight
   * - ``epoch_busy_i``
     - in
     - from the target, per epoch, accesses not yet answered

Lookup
^^^^^^

In the request cycle the partition's row is read from both copies, and which one is active is
registered. In the next cycle all eight windows are
compared in parallel and each one's relocated page is added up, and both are registered. In the
result cycle the lowest hit is picked from those flops. A request never leaves its 256-byte block,
so it lies in one 4 KiB page, and comparing that page with each window's base and limit (both inclusive)
is enough. A window hits when it is valid, its permission bit for the request kind (read, write or
atomic) is set and the page lies inside it. The lowest window that hits gives the HBM block, its
relocation page plus the offset of the page from its base, with the block's low four bits kept. For
example, a window with base page 0x100, limit 0x1ff and relocation 0x8000 sends block 0x1234 to block
0x80234.

The RAM keeps each window's relocation as an offset from its base (relocation minus base, modulo
2^28), computed when the row is written, so the second cycle needs one add per window next to the
compares. When nothing hits, ``ok`` is 0 and the block is returned unchanged, which is what the
fault log reports. A row that was never written reads as empty, so after reset every access is
refused.

Commits and swaps
^^^^^^^^^^^^^^^^^

A commit is registered as it arrives and enters a two-entry queue in the next cycle, with each
window's offset worked out on the way. While the queue holds a row, the guard raises ``hold_o`` from a
flop, rx makes no lookup in that cycle, and the row is written into the partition's shadow copy on
both ports. Each commit therefore costs rx one cycle of lookups on both lanes, and no lookup ever
waits on the write's arbitration. Once the row is written, the partition waits for a boundary. At a
boundary that is not a hold cycle, every partition with a written row flips its select. A lookup in
the boundary cycle already uses the new rows, because it belongs to the new frame. A row committed
in cycle T is thus in force from the first boundary in cycle T+3 or later that is not a hold cycle,
however many commits are still pending.

rx raises the boundary only while no request frame is open in its parser and no element of an
earlier frame waits for a lookup, which includes every idle cycle. A frame whose first beat arrives
in such a cycle is checked against the new rows, and one that arrives while its predecessor's
elements still queue is checked against the old rows, and the swap waits for a later boundary.

A commit for a partition that already has a row waiting simply overwrites the shadow copy, and the
later row is the one swapped in. No swap happens in a hold cycle, so a row never lands in a copy
that becomes active in the same cycle.

Epochs and busy
^^^^^^^^^^^^^^^

The epoch is two bits. Each access carries the epoch of its lookup to the target, which counts the
accesses of each epoch that HBM has not yet answered (``epoch_busy_i``). We use the epochs to tell
when every access checked under a replaced row has been answered. The epoch moves on with a swap,
so accesses checked under the old rows stay behind in older epochs.

The epoch never moves into an epoch that still has accesses in flight, because two generations of
accesses would then share one count, and it moves at most once in 9 cycles. A swap does not wait
for that. If the next epoch is still busy, the rows are swapped and the epoch stays, and a flag
(``stale_q``) notes that the current epoch also holds accesses checked under the old rows. The epoch
then moves on in the first cycle in which the next one is free, boundary or not.

``busy_o`` is high while a commit is registered or queued (from the cycle after ``commit_i``),
while a written row waits for its boundary, while the flag is set, for 8 cycles after the epoch
moves, and while any epoch other than the current one still has accesses in flight. The 8 cycles
cover the elements that rx has looked up but not yet pushed to the target, so rx must push every
element within 8 cycles of its lookup. Once no commit is pending and every access has been answered,
``busy_o`` drops within 20 cycles.

For example, take reads of partition 2 that HBM answers after 1,500 cycles, all in epoch 0.
Software commits row A for partition 2, unchanged rows for partitions 0 and 1, and row C for
partition 2 again. The first three swaps move the epoch to 1, 2 and 3. The fourth finds epoch 0
busy, so row C is in force at that boundary and the epoch stays at 3 with the flag set. When the
reads of epoch 0 have been answered, the epoch moves to 0, and ``busy_o`` drops once the accesses
of epochs 1 to 3 have been answered too.

Timing
^^^^^^

The copy select is repeated in one flop per window, because a single select flop fanning out to
all eight windows was the worst path, and the pick of the lowest hit sits after the register for the
same reason. Lookups read both copies, so the copy select only reaches a flop and the shadow write is decided a
cycle ahead. The RAM address and enable then depend only on rx's request and the hold flop. A row's
written flag is read in the second lookup cycle, from the registered partition, and a committed
row's offsets are worked out as it enters the queue, so the RAM's write data comes from flops. In
the whole-block synthesis at the slow corner (``make synth``) the guard's worst path meets the
3.0 ns clock with 336 ps to spare.

The staged row from the CSR is registered before the offset subtract. Laid out alone, the guard
gets 1,200 ps of the cycle for the path from the CSR, and the hold padding that the flow puts on
these inputs at the fast corner adds several hundred picoseconds at the slow one, so the subtract
behind both did not fit. The register delays a commit by one cycle, which ``busy_o`` covers. The
guard's layout (``make pnr``) meets setup and hold at both corners, and the figures are in the
synthesis document, section Layout.

Combinational paths
^^^^^^^^^^^^^^^^^^^

One output depends on inputs in the same cycle: ``busy_o`` is the OR of the guard's own busy flops
and of ``epoch_busy_i`` with the current epoch's bit masked, so the status that software polls
after a commit drops in the cycle the last access of an old epoch is answered. At the block level
the path starts at the target's epoch counters and runs through this OR and the CSR's read select
to PRDATA. The lookup results, ``hold_o`` and everything else come from flops. A synthesis of the
guard alone at the slow corner (``make io-paths IO_UNIT=hsk_guard``) finds this path only, from
``epoch_busy_i`` to ``busy_o`` with 415 ps of slack against the layout constraints.

Verification
^^^^^^^^^^^^

The unit testbench (``tb_guard`` in ``dv/unit/guard``) drives lookups on both ports, random frame
boundaries and bursts of commits, and keeps a reference table written from the rules above. A
target model counts every access per epoch from its result until an answer drawn between 10 and
1,500 cycles later. Every result is compared with the reference table in force in the cycle of its
lookup, and in every cycle in which ``busy_o`` is low the testbench checks that no commit is pending
and that no access checked under a replaced row, pushed or not, is still in flight. After each round
the traffic stops and ``busy_o`` must drop within 20 cycles of the last answer.

.. list-table:: Tests of tb_guard
   :header-rows: 1

   * - Test
     - Case
   * - ``behind_three``
     - the example above: a write of partition 2 in a frame of its own, 100 cycles after row C,
       must pass
   * - ``random``
     - 200 rounds of random rows of four partitions, commits one to six at a time, HBM latency up
       to 300 or 1,500 cycles

The guard is also covered by the top-level tests ``guard``, ``guard_revoke`` and
``guard_commit_in_flight``.
