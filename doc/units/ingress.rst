Ingress
~~~~~~~

Ingress is the fabric's AXI4 slave. It turns every AR and AW into a request confined to one 256-byte
block, maps its address through the fabric window table to a peer and a remote block, gives it a tag
and hands it to the shaper. W data is gathered per write tag into the write-data buffer, where tx
picks it up when the write is granted. Requests that fail locally (an unmapped address or an
unsupported burst) still take a tag and go to complete, so that their error responses keep their
place in the AXI ID order, but they never reach the shaper.

Address pipeline
^^^^^^^^^^^^^^^^

AW and AR share one pipeline. Whatever is accepted on the two channels in one cycle travels together
as a bundle, with one lane for the write and one for the read, so acceptance order across the
channels is kept without any sequence numbers. A read at idle goes through it like this:

.. list-table:: Read at idle
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - accept
     - AR handshake, the bundle is pushed into the two-entry accept queue
   * - 1
     - lookup
     - window compare and lowest-index select, burst check, registered per lane
   * - 2
     - issue
     - tags taken, remote block added up, request table write and allocation registered
   * - 3
     - shaper queue
     - ``enq_valid_o`` and the allocation pulse to complete

The issue stage handles one request a cycle, the write lane of a bundle first. A bundle holding both
an AW and an AR therefore spends two cycles there, which is the shaper's rate anyway. A request
waits in the issue stage while its tag pool is empty, while the two-entry shaper queue is full, or
(for a write) while the AW queue of the W side is full. Because the two channels share the accept
queue, a waiting request soon holds AWREADY and ARREADY low together. A partition at its tag cap
never gets this far, because its request is held at the handshake (see Tag caps).

AWREADY and ARREADY come from flops (the accept queue's count, a flop that rises in the first cycle
after reset and the partitions' room bits). The room bit is selected by AxUSER, so READY depends on
the request on the channel, but no combinational path runs from another unit to the fabric.

Bursts
^^^^^^

The lookup stage reduces the burst to the first and last byte it touches in its block. Byte lanes
within each beat are worked out again on the W side.

.. list-table:: Burst forms
   :header-rows: 1

   * - Form
     - Accepted when
     - First and last byte
   * - INCR
     - the aligned start plus (len + 1) x 2^size stays within the block
     - start address, aligned start + (len + 1) x 2^size - 1
   * - WRAP
     - len is 1, 3, 7 or 15, the start is aligned to the size and the wrap span is at most 256 bytes
     - the whole wrap span
   * - FIXED
     - len is 0
     - start address, aligned start + 2^size - 1
   * - Atomic (AWATOP not zero)
     - known AWATOP, len 0, size at most 5, start aligned to the size, burst not reserved
     - start address, start + 2^size - 1

Anything else (the reserved burst type included) gets SLVERR. An address that no window maps gets
DECERR and a fault report, even when its burst form is also unsupported. A 4 KiB window page always
holds whole blocks, so a hit on the start address covers the whole request.

Window table
^^^^^^^^^^^^

The 64 windows sit in flops. Each entry keeps its valid bit, base and limit page, peer, and the
difference between the remote page and the base page, so that the issue stage needs a single add
(page plus difference) to form the remote block. Both lanes compare their page against every entry
and select the lowest matching index in the same cycle, so a request always sees one consistent
version of the table. The select masks every match that has a lower match below it, with the
matches below each entry built as a tree of ORs rather than a running flag over the 64 entries. A
write from the CSR takes effect for lookups from the next cycle on.

Tags and what each request takes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Both pools hand out never-used tags first from a counter that reset clears, and then tags that
complete has returned, from a FIFO in flops. No storage needs an initial value. Each tag has a 2-bit
generation that advances when the tag is freed.

.. list-table:: Requests
   :header-rows: 1

   * - Request
     - Tags
     - Shaper kind and qid
     - Kind in the allocation
     - req_slots / rsp_slots
   * - Read
     - read
     - ReqRead, read tag
     - ReqRead
     - 1 / 1 + touched slots
   * - Write
     - write
     - ReqWrite, write tag
     - ReqWrite
     - 2 + touched slots / 1
   * - AtomicStore
     - write
     - ReqAtomic, write tag
     - ReqWrite
     - 2 + touched slots / 1
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - write and read
     - ReqAtomic, write tag
     - ReqAtomic
     - 2 + touched slots / 1 + touched slots

Complete sees ReqAtomic exactly when the request returns R data, because the allocation record has
no AWATOP field. An AtomicStore is answered like a write, with a B alone. A failed atomic with
AWATOP bit 5 set is treated as data-returning, so it gets both tags and both responses.

The allocation pulses (``cpl_rd_alloc_valid_o`` for AR, ``cpl_wr_alloc_valid_o`` for AW) come from
flops one cycle after the issue, at most one of them in a cycle. Both carry the AXI ID, burst shape,
start address within the block, status and tags. A fault report (FaultDecErr, partition, address,
peer 0) goes out in the same cycle as the DECERR allocation.

Tag caps
^^^^^^^^

Each partition has a cap in each pool, written by ``cap_commit_i`` (read and write cap of one
partition at once) and equal to the whole pool after reset. The caps are applied at the handshake
rather than in the issue stage. A capped partition that waited in the issue stage would hold the
shared accept queue, and with it every other partition on both channels, while its request also
counted as accepted long before it had a tag.

``hsk_ingress_caps`` therefore counts, per partition and pool, the requests that are open: from
the AW or AR handshake until complete returns the tag. Requests still in the accept queue or the
issue stage count too, since every accepted request takes its tags there, failed ones included. A
read and a data-returning atomic count in the read pool, and a write or any atomic in the write
pool. The tag taken at issue records its partition in a flop per tag, so that a free from complete
can be charged back.

The handshake must not wait for a count and a compare, so each partition keeps registered room bits:
room for one more read, for two more reads, and for one more write. They are computed for the next
cycle from the count after this cycle's free, for every number of new requests this cycle (none,
one or two reads, none or one write), and the handshakes select the outcome at the end. The
channels then need only a 64-to-1 select of room bits by AxUSER.

.. list-table:: Room at the handshakes
   :header-rows: 1

   * - Channel
     - Accepted when
   * - AW, write or AtomicStore
     - room for one more write
   * - AW, data-returning atomic
     - room for one more write and one more read
   * - AR
     - room for one more read, or for two when an AW of the same partition that takes a read tag
       is accepted in the same cycle

A commit takes effect for the room bits at its clock edge, and a cap below the current count simply
holds the partition until enough tags have come back. For example, with a read cap of 2 for
partition 6, two ARs from partition 6 are accepted at once and a third is held on the AR channel
until the first R of the two has completed and complete has returned its tag. Only that channel is
held, and only because AXI lets nothing pass a request on its channel. The interface specification
asks the fabric to keep each partition within its caps, so that this does not happen. A cap of zero
holds the partition's next request for good.

Stream generation
^^^^^^^^^^^^^^^^^

tx keeps a generation per peer (``stream_gen_i``) and advances it whenever it abandons its streams
with that peer, with a one-cycle ``abandon_i`` pulse. The issue stage writes the peer's generation
into the request table entry and the allocation record (``stream_gen``), and tx compares it with the
current one when it takes the grant, so a request of an abandoned stream is never sent.

A request belongs to the streams that were current at its handshake, but its peer is only known
after the window lookup. Each entry of the accept queue therefore collects the peers abandoned
since its handshake as a 64-bit mask, and each lane of the issue stage keeps one flag for its own
peer. An abandonment in the issue cycle itself counts as well. A request with its flag set is
stamped with the current generation minus one, which can never be the current one. For example, a
read to peer 3 that is accepted while the issue stage waits for a free read tag, and that waits
through an abandonment of peer 3, is stamped as old and ends with SLVERR at its grant, while a read
to peer 3 accepted in the cycle of the abandonment or later is sent in the new streams.

Source ACL
^^^^^^^^^^

The source ACL holds, per partition, one permission bit per peer for reads, writes and atomics. It
lives in ``hsk_ingress_acl`` as two one-port RAMs of 64 rows: one of 64 bits with the read bits for
the read lane, and one of 128 bits with the write and atomic bits for the write lane. Both lanes of
a bundle are looked up in the cycle the bundle moves into the issue stage, with the partition from
AxUSER, and the row comes out in the first issue cycle, where the window lookup has produced the
peer. The peer's bit of the row (the atomic bits when AWATOP is not zero) decides. Because a lane
can wait in the issue stage, the row is copied into flops after its first cycle and used from
there. The check therefore costs no cycle, and AR accepted to ``enq_valid_o`` stays at 3 cycles.

A denied request is treated like an unsupported burst: it keeps its tag, its allocation goes to
complete with SLVERR, it is not enqueued, its W beats are taken and dropped (``wdone_mapped_o`` is
low), and a fault report (FaultAcl, partition, peer, remote address of the first byte) goes out with
the allocation. DECERR and an unsupported burst take precedence, so such a request is neither
checked nor reported as an ACL denial.

RAM contents are not reset. A flop per partition records whether its row has ever been committed,
and a partition without a committed row allows everything, so the ACL allows every access after
reset. ``acl_commit_i`` carries a whole row. It is held for one cycle and then written into both
RAMs, and in that cycle no bundle enters the issue stage. A request accepted at the fabric in the
cycle of the commit pulse or later is checked against the new row. One accepted earlier that is
still in the accept queue can see either row.

Request table
^^^^^^^^^^^^^

The table holds a ``req_desc_t`` per qid, written from a register loaded in the issue stage and
read by tx on ``desc_rd_*``. At one request a cycle tx reads an entry every cycle while we write another, which a
one-port RAM cannot do. Each of the two tables (128 write qids, 256 read qids) is therefore kept in
two banks. A write goes to bank 0 unless tx reads bank 0 of the same table in that cycle, and a bank
bit per qid (in flops) tells the read side which bank holds the entry. Writes are never refused, and
tx reads always complete on the next cycle.

The write is registered because the remote block comes out of a 28-bit adder late in the issue
cycle, and the RAM inputs of four banks are a heavy load behind it. An entry is therefore written
at the clock edge that ends the first cycle of ``enq_valid_o``, so it is valid from the cycle after
the enqueue until the tag is reused. Tx must not read a qid in the cycle it is written, which it
cannot do anyway, because the shaper grants a request a cycle after the enqueue at the earliest and
tx only reads granted requests.

W path and write-data buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

W beats are taken only while some accepted AW still owes data. A counter goes up with every AW
handshake and down with every WLAST handshake, and WREADY also needs room in a two-entry beat queue,
so WREADY comes from flops too. The issue stage pushes each write's tag and shape into an 8-entry AW
queue on the W side, and a beat is processed when both its queue and this one have an entry. At idle
the first beat is processed in cycle 3 after the AW handshake.

Each beat's address follows the AXI rules (the first beat may be unaligned, WRAP wraps at its span).
The active byte lanes of the beat, ANDed with WSTRB, are merged into a 256-byte assembly register
and its 256-bit byte mask. At WLAST, the merged block goes into the buffer in one cycle: every
touched slot into its slot macro and the mask into the mask macro, all at the write tag's word.
Bytes outside the mask are written as zero. A tx read wins, so a WLAST beat waits while tx reads any
macro it needs. Other beats never wait. ``wdone_valid_o`` pulses in the cycle after the buffer
write, so it always comes after the write's allocation. A failed write's beats are taken and
dropped, and its wdone still pulses at WLAST.

.. list-table:: RAMs
   :header-rows: 1

   * - RAM
     - Organization
     - Word
   * - Write-data slot macros
     - 8 x 128 words x 256 bits, macro i holds block slot i
     - write tag
   * - Write-data mask macro
     - 128 words x 256 bits
     - write tag
   * - Request table, write qids
     - 2 banks x 128 words x 98 bits
     - write tag
   * - Request table, read qids
     - 2 banks x 256 words x 98 bits
     - read tag
   * - Source ACL, read lane
     - 64 words x 64 bits
     - partition
   * - Source ACL, write lane
     - 64 words x 128 bits (write bits, then atomic bits)
     - partition

Combinational paths
^^^^^^^^^^^^^^^^^^^

Every output of ingress comes from a flop or a RAM, except the two address READY signals, which
select the partition's room bits by AxUSER so that a capped partition is held at its own
handshake without a cycle of delay.

.. list-table:: Input-to-output paths
   :header-rows: 1

   * - Output
     - Inputs
     - Reason
   * - ``fab_rsp_o.aw_ready``
     - ``fab_req_i.aw.user`` (partition), ``fab_req_i.aw.atop[5]``
     - a 64-to-1 select of the registered room bits, the write room or, for a data-returning
       atomic, the room for a write and a read
   * - ``fab_rsp_o.ar_ready``
     - ``fab_req_i.ar.user``, ``fab_req_i.aw_valid``, ``fab_req_i.aw.user``,
       ``fab_req_i.aw.atop[5]``
     - the read room selected by ARUSER, less the last read tag when a data-returning atomic of the
       same partition is offered in the same cycle and goes first

Both are one select and a few gates deep. ARREADY depending on AWVALID is unusual, but it cannot
close a loop, because no AXI master may hold AWVALID back for ARREADY. A synthesis of ingress alone
at the slow corner (``make io-paths IO_UNIT=hsk_ingress``) finds these two paths and no other, with
69 ps of slack to AWREADY and 122 ps to ARREADY, both from the partition bits of AxUSER, when each
side of the unit boundary gets 40% of the period, as in the layout constraints.

Assertions
^^^^^^^^^^

The unit checks that AW, AR, W and the shaper handshake hold their data while waiting, that no
request is accepted at its partition's cap and no free is charged to a partition holding none, that the ACL
RAMs are never looked up while a commit writes them, that every ACL denial is reported, that no ready
is high in reset or in the first cycle after it, that no tag is handed out twice and no tag is freed
unless it is allocated, that the pool counts stay in range and add up, that WLAST comes exactly at
AWLEN, that a buffer write never meets a tx read of the same macro, and that tx never reads a
descriptor in the cycle it is written.

Measured
^^^^^^^^

These figures come from a unit-level testbench run during development. It drives random bursts of
every form, atomics, unmapped addresses, tx reads that collide with buffer writes, shaper
backpressure, tag frees in any order and a reset in mid-traffic. Later runs add random ACL rows
and small tag caps for every partition, a row committed in the cycle before a request, and a
partition held at its cap while its tags are kept. The bench predicts each request's status from
its own copy of the ACL and counts the tags each partition holds as the issue stage sees them.
Expected values come from its own AXI beat model.

.. list-table:: Unit results
   :header-rows: 1

   * - Quantity
     - Result
   * - AR accepted to ``enq_valid_o`` at idle
     - 3 cycles
   * - Back-to-back full-line reads, shaper always ready
     - 1,000 requests in 1,000 cycles
   * - Back-to-back single-beat full-line writes, no tx reads
     - 997 W beats in 1,000 cycles
   * - Partition with a read cap of 2 and its tags held, 200 cycles of ARs
     - 2 read tags taken, AR stopped
   * - Tags held above a partition's cap, random traffic with caps of 1 to 8
     - never
   * - Synthesis of the unit alone at 3.0 ns, RAMs as black boxes
     - met by the layout estimate, with the issue stage to the request table's write data as the
       worst path

The two cap rows and the unit synthesis were measured while the caps were still applied in the
issue stage, and the stream generation stamp did not exist yet. Caps at the handshakes and the stamp
were run only at the top level (``tag_cap``, ``slow_partition`` and the tests listed in the
verification plan), and timed in ``make synth``.
