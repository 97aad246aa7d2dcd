Verification
============

The top-level testbench (``hsk_tb``) joins three Hornshark endpoints, peers 0, 1 and 2, through a
switch model. All three run on one 333 MHz clock and each has its own reset. Every node has an AXI
master on its fabric port, an HBM model on its memory port, a pair of MAC models on its streams and
an APB driver. A transaction-level reference model predicts every fabric response and the final
contents of every HBM, and the tests compare the design against it. Expected values never come from
the design.

The reference model and the tests are written from the specification (interface, registers and
frame formats). They do not look inside the units.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Model
     - What it does and checks
   * - Fabric master
     - Drives AW, W and AR from per-node stimulus queues with random valid delays, and random
       RREADY and BREADY. W beats follow the AW order. An atomic waits until its AXI ID is idle,
       and no request joins the ID of an open atomic. Each partition is kept within its tag caps
       (4 reads and 2 writes by default, an equal share of each pool; the caps themselves reset to the whole pool).
       A test can hold back the W beats of one write for a number of cycles after its AW.
   * - HBM model
     - AXI5 slave over a sparse byte memory. Random ready on AW, W and AR, random latency per
       request, and responses reordered across IDs but kept in order per ID. It executes
       AtomicStore and AtomicLoad (ADD, CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN), AtomicSwap and
       AtomicCompare, little-endian. It checks WLAST and that no strobe lies outside a beat's
       lanes, and that an atomic carries its operand's AWSIZE and address, as AXI5 requires.
       Unwritten bytes read as a fixed function of node and address. Every write and atomic it
       executes is reported to the reference model, which counts executions (see below). A test
       can make the next reads or writes it accepts answer after a set number of cycles, or hold
       them until a release cycle that it sets later, once it knows the moment it aims at. With
       ``+hbm_stray_rate`` it puts stray answers on idle response channels: R beats with a write
       ID and Bs with a read ID, which can match nothing the block has issued. With
       ``+hbm_id_hold`` it keeps ARREADY low while the read on AR has an ID with a read still
       outstanding, as an HBM network may under AXI.
   * - MAC transmit
     - Paces TREADY at 200 Gb/s (75 bytes a cycle) and charges 24 bytes of FCS, preamble and gap
       per frame. It takes up to 256 bytes ahead of the wire, and a test can give it a deeper
       FIFO. A test can instead have it take a beat every cycle (TREADY high), owing no wire
       time. It pads short frames to 60 bytes with zeros and hands whole frames to the
       switch. It flags TVALID falling inside a frame, a beat that changes while not accepted, and
       TKEEP that is partial before TLAST or not contiguous.
   * - MAC receive
     - Delivers frames as beats, paced at 200 Gb/s, with TUSER set on the last beat of a bad
       frame. It can insert bubbles inside a frame. It flags TREADY low at any edge after reset.
   * - Switch
     - Store and forward, routed by destination MAC, one FIFO per output. Knobs for drop, corruption
       (one byte flipped, bad FCS), truncation (bad FCS), dropping control frames (lost
       acknowledgements), random delay and an extra delay for frames that carry acknowledgements are
       all off by default. A test can also fault chosen request frames: the next frames that hold a
       read get a bad FCS after a stall before their last beat, and the next frames that hold a
       write are cut inside that write's data. For single tests it can also cut the path between two
       nodes, lose a share of one pair's request frames, drop the next control frames of a pair,
       hold request frames until the test releases them, and deliver copies of control or request
       frames again after a delay (a late copy joins its output queue when due, so later frames can
       overtake it). The switch can also hand a node's frames for one peer to the peer model
       instead, and cut the first element of a chosen kind inside its last slot, keeping a set
       number of its bytes, while the FCS stays good. Such a frame reaches MAC RX whole in its
       beats, with TUSER low, but with a data slot cut short.
   * - Peer model
     - ``tb_peer`` (``dv/tb/hsk_tb_peer.svh``) plays one far end of a node, written from the frame
       format. It either stands in for a node (the switch diverts the node's frames for that peer to
       the model and cuts the real node's path), or takes a peer number that no node has, such as
       peers 13, 29, 43 and 58. It keeps a session with the node and both go-back-N streams with a
       window of 64 frames. It replays from a NAK at once, from a BUSY after its backoff, and from
       the oldest unacknowledged frame when its own retransmit timer expires, and it NAKs a gap once
       and acknowledges after a set wait. Reads of the node are answered at once from the reference
       memory, through the guard rows of the node the model stands in for, and the answers are
       packed into response frames of up to a set number of answers, which may wait a set time to
       fill. A test can queue request frames that it built itself, for example a read header in a
       chosen slot behind writes, or let the model send random reads and writes of 32 and 64 bytes
       from given partitions, up to 24 open, or reads of one size only, with a wait between its
       request frames drawn from a set range. Their writes join the reference model in send order, and their answers
       are checked for tag, generation, partition, bytes, status and data. The model flags a frame
       from the node with a bad link header or element CRC, a change of the node's session, and a
       node that stops echoing the model's session. A stand-in hands each frame straight to the
       node's MAC RX once the last one is taken. A wire-paced model shares MAC RX with the switch,
       so its frames take the switch latency and follow each other at 75 bytes a cycle plus 24 bytes
       a frame. The model runs once a cycle between clock edges and prints its counts in a ``PEER``
       line.
   * - Wire monitor
     - Reads slot 0 of every frame a node sends, with the cycle of each beat. It counts NAK,
       BUSY and control frames per node pair, marks replays (a request frame whose sequence
       number is behind the next new one of its stream and session), and logs every request
       element of a new request frame with its partition, kind and charge. The charge is
       computed from the element header by the rule of the specification (Shaping), not taken
       from the design. A test can also have it compare every replayed data frame, after slot 0,
       with the first copy of the same frame (sender, peer, class, sessions and sequence number).
       Frames whose slot 0 CRC is wrong are left out, because the peer discards them. While
       logging is on, every frame sent and every frame MAC RX delivers is kept whole with the
       cycles of its first and last beat, frames to peers outside the three nodes included. A
       test can also have it check, as each frame leaves MAC TX, that slot 0 and every element
       header carry the CRC of their own bytes.
   * - Stage tracker
     - Follows every access of a rate test from the ports and the wire (see Stage figures
       below) and prints, per node, where its cycles went, the tags in use, the frames sent by
       class, the idle cycles of MAC TX while elements wait, the BUSY and NAK answers sent, and
       the HBM R beats held by RREADY.
   * - Reset checker
     - While a node is in reset, every ready and valid output of its ports must be low. A test
       can force every valid and ready input of the node high during its reset to show that
       nothing is taken.
   * - APB driver
     - Zero-wait-state APB4 accesses with PSTRB. It checks PSLVERR against what the register map
       allows and flags more than one wait state.

Configuration
~~~~~~~~~~~~~

Every test configures the nodes the same way before traffic starts. Node ``n`` has MAC
``02:08:12:34:56:78`` with its low six bits replaced by ``n``, incarnation ``0x1000 + 0x111*n`` and
an end-to-end timeout of 65,536 cycles. Fabric window ``t`` of node ``n`` maps 16 MiB at
``0x10_0000_0000 * (t + 1)`` to peer ``t``, at remote address ``n * 16 MiB``, so every source has
its own remote range at each target. No window maps a node to itself.

At each target every partition gets one guard window over the 48 MiB remote range, relocated to
``(p + 1) * 64 MiB`` of HBM with read, write and atomic permission. Three partitions differ so that
the guard has something to refuse:

.. list-table::
   :header-rows: 1

   * - Partition
     - Guard row
   * - 60
     - none (every remote access refused)
   * - 61
     - read only
   * - 62
     - the first 8 KiB of remote space only (so only node 0 reaches anything)

Because the initiator (node and partition) selects both the remote range and the relocation, two
initiators never touch the same HBM byte, and the final memory has one right answer.

Reference model
---------------

The model keeps its own copy of every table the test programs. When the fabric accepts a request
(the AW or AR handshake) the model predicts it:

#. The fabric window table decides the peer and remote address of the start address (lowest
   index wins). A miss is DECERR, which the model also expects in the node's fault log.
#. A form the port does not take is SLVERR, with no fault-log entry: an INCR burst that crosses a
   256-byte block, a FIXED burst longer than one beat, a WRAP that is not 2, 4, 8 or 16 beats,
   starts unaligned to its size or covers more than 256 bytes, the reserved burst type, and an
   atomic that is not AtomicStore, AtomicLoad, AtomicSwap or AtomicCompare, is longer than one
   beat, over 32 bytes, not aligned to its size (AtomicCompare to half its size, and at least 2
   bytes) or of the reserved burst type.
#. The source ACL of the partition must allow the kind for the peer, otherwise the answer is
   SLVERR, nothing is sent, and the model expects an ACL entry in the node's fault log.
#. The target's guard row must hold one valid window that contains the whole access and permits
   its kind, otherwise the answer is SLVERR and no HBM access may happen.
#. For an OKAY write the model updates its image of the target's HBM at once, in acceptance order.
   An atomic is computed the same way and its old value becomes the expected R data.
#. For an OKAY read the model takes the expected bytes from its HBM image at acceptance.

Acceptance order is the order of the fabric handshakes, with an AW and an AR of the same cycle
taken write first. This is exactly the specification's ordering rule. A read sees every older write
of its own initiator. A younger write of the same initiator may pass it, so while a read is open,
every later write to its bytes adds an allowed value for those bytes. For example, node 0 partition
1 reads 0x100 and then writes 0x100 before the R arrives: the R may carry either the old or the new
bytes, but nothing else.

Responses are checked against per-ID queues in acceptance order: the response code of every beat,
RLAST on the last beat, data in the beat's active lanes, no R burst interleaved with another, and no
B before the last W beat of its write. A response with nothing open on its ID is an error, and so is
a request still open at the end, so every request gets exactly one response.

Every write and atomic that the model predicts OKAY joins a queue of its initiator (source peer
and partition) at its target, in acceptance order, with the bytes it must leave at HBM. When the
HBM model executes a write, it must match the oldest entry of its initiator that is still due, on
address, strobes and data (on opcode, address, AWSIZE and operands for an atomic). A match
further down the queue means that a write was skipped or reordered, and no match means that it executed twice or was
never sent. A B of OKAY for a write that has not executed exactly once is an error, so every write
and atomic executes exactly once whatever the link did to its frames.

Some requests may legally end with SLVERR where the model predicts OKAY: requests caught by the
abandonment of a session (below), and requests that meet a guard commit before
``GUARD_COMMIT.BUSY`` clears. A request accepted while a row is being written is predicted against
the old row and the one being written, because it can reach the target after the commit. For these
the model accepts OKAY or SLVERR, does not require them to execute, and leaves the bytes they would
write out of the running comparison. A later write of the
same initiator that must succeed settles those bytes again, because the earlier one either ran
before it or never runs. An atomic that meets such a byte cannot be predicted either, so its
result and the old value it returns are left open as well. Tests that set a short
end-to-end deadline tell the model, which then also accepts SLVERR for a request whose first
response beat comes a deadline or more after its acceptance, because it may have waited behind a
slow one. A read burst that begins OKAY must stay OKAY. Atomics that two initiators
race on shared words are also left out of the byte comparison and checked by the test instead.

Abandoned sessions
~~~~~~~~~~~~~~~~~~

A reset of a node, a restart command, or a path cut that will make a node mark its peer down
starts an abandonment of the pair's sessions. The test tells the model, which numbers the sessions
of each direction of a pair. Requests open at that moment belong to the old session. Requests
accepted while the abandonment is under way may fall on either side of it, because the model
cannot see the instant at which each node abandons its streams. A reset node is the exception,
since its own older requests are gone and all its new ones belong to the new session. The pair
settles when the wire shows both nodes echoing each other's current session, that session differs
from the one before, and a node that the test asked to restart has shown that session in a frame
sent at least two ``RTX_TIMEOUT`` intervals and 256 cycles after the last command. A restart asked
for sooner than the spacing allows takes effect up to an interval later, and the wire shows it only
in the node's next frame to that peer, which for a pair out of session is a probe one to two
intervals later. Requests accepted after that must succeed. The checks are:

- For one initiator and target, the writes and atomics that execute are a first part of those of
  the old session followed by those of the new one. A write that executes after an older write of
  its own session was dropped is an error.
- A request of the old session still open 1,024 cycles (the specification's bound) plus 256 cycles
  of response ordering after the pair settled is an error, and so is a request caught by the
  abandonment that ends with SLVERR after that time. The worst time from settling to the end of an
  old request is printed as ``MEASURE ..._abandoned_end_worst_cycles``.
- At the end, for every byte left out of the running comparison, the model replays the initiator's
  writes in acceptance order, applying only those that executed, and compares HBM with the result.
  Bytes that an atomic or a racing request touched are left out.

The wire monitor also counts every advance of each node's restart count per peer. A test can set
the minimum spacing of advances, and two advances seen closer than that are an error.

Every HBM access is checked as it is accepted. Its AxUSER names the source peer and partition, and
the whole access must lie inside a relocated guard window of that partition that permits its kind.
While a commit of that partition's row is pending the old row is allowed too, as is the row
being written, and from the cycle that ``GUARD_COMMIT.BUSY`` reads 0 only the new row.
At the end the HBM contents are compared byte for byte with the model. A byte the model expects to
differ is an error, and so is a byte written that the model never wrote.

Tests
-----

Each test ends with ``TEST <name> PASSED`` or ``TEST <name> FAILED with <n> errors`` and, on
failure, a fatal error so that the run exits non-zero. A watchdog (400,000 cycles by default,
``+timeout=N``) ends a hung test as a failure. After its traffic every test waits for all responses,
lets the links settle for 3,000 cycles, and checks the final memory.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Stimulus
     - Checks
   * - smoke
     - One write, its read-back and a small read from node 0 to node 1, and the same the other
       way.
     - End to end path, sessions up (SESS_UP) both ways.
   * - csr
     - Register reset values, refused writes to read-only and unmapped addresses, refused read of
       FAULT_POP, a PSTRB write, the ACL staging registers written and read back, and a DECERR
       with ``IRQ_ENABLE`` off and then on, then the smoke traffic.
     - Register map. ``irq_o`` stays low while ``IRQ_ENABLE`` is 0, goes high with
       ``IRQ_ENABLE[0]`` set and a fault logged, and falls once the log is drained and
       ``IRQ_STATUS.FAULT`` is cleared.
   * - csr_map
     - Before configuration, on all three nodes: a table of every register of the map (offset,
       access, reset value, defined bits, the eight guard windows included) drives reads of every
       register after the power-up reset, PSLVERR for reads of write-only registers, writes to
       read-only ones and every unmapped word offset up to 0x4FC, full writes of all ones, zero
       and random values, and writes with each single lane, no lane and random lanes strobed.
       Command writes that leave the node as reset left it, among them window commits whose valid
       lane is not strobed, which a DECERR to page 0 then shows. One DECERR fills the fault log,
       which is read, popped and cleared. Then every read-write register is written away from its
       reset value, the log is filled past its capacity and ``OVERFLOW`` cleared and set again, a
       window commit is still on its way, and every node is reset. Then the smoke traffic.
     - Reset values, access rules, undefined bits reading zero and exactly the strobed lanes
       changing, for every register. After the second reset every register reads its reset value
       again and a read of the committed window's page is a DECERR, so a dropped reset shows in
       a two-state simulator too. No frame leaves while ``LINK_EN`` is clear.
   * - staging_reset
     - Every staging register written away from reset, every node reset, and rows committed from
       untouched staging before configuration: a fabric window from ``WIN_COMMIT`` alone, a guard
       row with only ``GUARD_CTRL(0)`` written, ACL rows with one register written, buckets and
       tag caps from their commits alone. Traffic through each row after configuration.
     - Each committed row is the one built from reset values (the guard window is page 0 alone,
       its limit before the reset was larger), seen in the responses, HBM addresses, and the flow
       of the bucket and tag cap partitions.
   * - staging_strobes
     - Guard row, fabric window, ACL row, bucket and tag caps staged with partial PSTRB writes
       over known values, then committed, with traffic at both edges of each window.
     - The committed rows hold the strobed lanes' new values and the others' old ones. Requests
       over a cap of one are accepted only in a cycle after the one before returned its tag. The
       strobed writes of the window, ``TAG_CAP_RD`` and the bucket rate and quantum keep zero or
       unseen lanes, and ``ACL_*_HI`` names peers the pod does not have, so those strobes are
       checked by csr_map's read-back, not here.
   * - sizes
     - Node 0 to node 1: for every size from 1 to 128 bytes, INCR bursts (one beat, two beats, up to
       the block end, unaligned start), WRAP of every legal length and unaligned FIXED, each
       written and read back.
     - Burst conversion, byte lanes, 1 to 256 bytes.
   * - decerr
     - Unmapped addresses (no window, own node, beyond the last peer) mixed with mapped traffic on
       the same IDs.
     - DECERR, per-ID order across local and remote answers, fault log contents and overflow.
   * - guard
     - Random traffic from partitions 60, 61, 62 and 7, the last block inside and the first block
       past the small window, and bursts crossing a block.
     - SLVERR for guard refusals and block crossings, nothing refused reaches HBM.
   * - bad_bursts
     - From every node, reads and writes of every form the fabric port refuses: WRAP of illegal
       lengths (1 to 17 beats and lengths whose low bits are legal), WRAP starting unaligned to
       its size, WRAP over 256 bytes, INCR crossing a block, FIXED longer than one beat, the
       reserved burst type, and atomics too long, too large, unaligned, of unknown AWATOP or with
       the reserved burst type. Legal requests on the same IDs around each, legal WRAPs at the
       block edges, a partition whose ACL denies everything, and a read-back of every byte the
       refused writes would have touched.
     - SLVERR for every refused form (R beats and B), ahead of the ACL check, with no fault-log
       entry and nothing reaching HBM. Per-ID order across refused and legal requests.
   * - atomics
     - 120 atomics of every opcode and operand size from all nodes, with reads and writes of the
       same words.
     - Atomic execution exactly once, returned old values, B and R for data-returning atomics.
   * - two_node
     - 400 random requests between nodes 0 and 1, 4 partitions, 4 IDs.
     - Data, order, memory.
   * - three_way
     - 600 random requests among all three nodes, 6 partitions, 4 IDs.
     - Data, order, memory.
   * - multi
     - 800 random requests, 8 partitions spread over the ID space (0 to 63), 16 IDs.
     - Many partitions and IDs at once.
   * - backpressure
     - three_way with 25% fabric ready, 40% fabric valid, 30% HBM ready, HBM latency up to 200
       cycles and 30% bubbles inside received frames.
     - Backpressure on every interface that has it.
   * - random_1..3
     - 1,000 random requests of every form among all nodes, 8 partitions, 5 IDs, on three seeds.
     - Everything above.
   * - latency
     - Idle node pair, four rounds of a 64-byte read, a 224-byte write whose frame has three
       beats (header in the first) and a 32-byte write whose frame is one beat (header in the
       last).
     - Idle latency targets (below), worst of the four rounds for each.
   * - link_drop, link_corrupt, link_truncate
     - 500 random reads and writes among all nodes with 3% of frames dropped, corrupted or
       truncated in the switch, both classes.
     - Go-back-N recovery, every request answered once, every write executed once.
   * - link_mix, link_mix_bp
     - The same with 1% of each fault, atomics, random switch delay, and in link_mix_bp
       backpressure on every interface.
     - Recovery under reordering delay and backpressure.
   * - ack_delay, ack_loss
     - Reads and writes with frames that carry acknowledgements delayed by 400 cycles, or with
       half of all control frames dropped.
     - Retransmit timer, duplicates dropped and acknowledged again.
   * - early_read_discard
     - Frames of writes, reads of the same lines and atomics from node 0 to node 1. Six
       request frames that hold reads stall 300 cycles before their last beat and then end with
       bad FCS, while HBM answers in 8 to 12 cycles.
     - Reads issued before the frame ends (``MEASURE early_reads_before_bad_fcs``), their data
       dropped, the replay answered once, nothing of the discarded frame executed.
   * - cut_write
     - Eight request frames cut inside the data of a write, between nodes 0 and 1.
     - Discard of a truncated frame, writes executed once after the replay.
   * - reset_mid
     - Node 2 is reset for 40 cycles under random traffic among all nodes, then configured with
       a new incarnation while the others carry on. 200 more requests follow.
     - Requests caught by the reset end with OKAY or SLVERR, exactly once. Sessions come up
       again with no software at the peers, and requests after that succeed. Recovery is
       promised only for a pair with a request waiting, so the reset node and each peer send
       each other a read before the sessions are polled.
   * - reset_mid_rw, guard_revoke_rw
     - reset_mid and guard_revoke with reads and writes only (``+atomic_pct=0``).
     - The same checks, kept apart from the atomic path.
   * - reset_edges
     - Each node in turn is reset under traffic with every input forced active. In the first
       cycle after reset the fabric master offers a read and a write, the APB driver starts a
       read of ``ID``, and the MAC offers the oldest waiting frame.
     - Nothing taken in reset. DECERR for both requests and two fault-log entries, ``ID``
       read with no wait state, the frame dropped (link off), traffic resumes.
   * - reset_hbm_stray
     - reset_edges with an R and a B that match no request offered on the HBM port in the first
       cycle after reset.
     - The block stays usable (see known issues).
   * - reset_mid_frame
     - Each node in turn is reset under traffic among all nodes in a cycle in which it is inside
       a frame on MAC TX and inside another on MAC RX, so both are cut. Every input is forced
       during reset. In the first cycle after reset the fabric master offers a read and a write,
       the MAC offers the oldest waiting frame, and the APB transfer is a write of
       ``BUSY_BACKOFF``.
     - As reset_edges, and ``BUSY_BACKOFF`` reads back the value written in the first cycle.
   * - guard_commit_in_flight
     - Nodes 0 and 1 read and write partitions 4 to 6 of node 2, whose HBM answers in 150 to 400
       cycles. Each commit is written only once its partition has a read, and a write if its
       row allows writes, open at node 2's HBM port. Partition 4 shrinks to node 0's range and
       partition 5 becomes read-only (two commits back to back), then both grow back, then
       partition 6 loses its window. A partition that grows gets no request that its current
       row refuses while one is still open, because the model cannot predict an answer that
       the new row turns into OKAY. 150 requests follow the last commit.
     - Every request answered once, nothing outside the old or new row reaches HBM. When BUSY
       reads 0, no HBM access that was open at the commit, and none outside the new row, is
       still open. One guard fault entry per refusal. After the last commit only the new rows
       decide.
   * - guard_revoke
     - Nodes 0 and 1 send to node 2 in partitions 4 to 6. Node 2 makes partition 4 read-only
       and then removes every window of partition 5, polling ``GUARD_COMMIT`` until ``BUSY``
       clears after each commit.
     - Requests in flight across the commit may end either way, later ones are refused.
       Nothing outside the windows reaches HBM. One guard fault entry per refusal.
   * - raw_order
     - 400 writes, each followed by an overlapping read of the same initiator under another
       AXI ID, back to back (one frame) or 100 to 400 cycles later (another frame), sometimes
       with a younger write behind.
     - A read returns every older overlapping write of its initiator.
   * - atomic_order
     - 240 rounds on two lines: a write of a word, an atomic of every opcode on it, a read of
       the line, and now and then a write. Half of the AtomicCompares compare against the value
       just written, so they match.
     - Exact old values and memory, atomics in send order with writes.
   * - atomic_race
     - Node 0 partition 8 and node 1 partition 9 share four words of node 2's HBM through
       their guard rows. 160 AtomicLoad, AtomicSwap and AtomicCompare race on them, with reads.
     - Each word's returned old values chain from its start value to its final value, and
       racing reads see values of that chain.
   * - acl_deny
     - Node 0 partition 3 may read anywhere, write only to peer 2 and use no atomics. 60
       requests of every kind, with partition 4 beside it.
     - SLVERR for every denial, fault-log entries with partition, peer and remote address, and
       the overflow count.
   * - tag_cap
     - Partition 6 capped at 2 read tags and 1 write tag. The fabric master offers 3 reads and
       then 2 writes, with HBM latency of 300 cycles.
     - The third read and the second write are accepted only after a tag of the partition has
       been returned.
   * - slow_partition
     - Partition 10 shaped to 1 byte a cycle with a 1 KiB burst, at full caps (8 and 4).
       Partition 11 of the same node, unshaped, sends 300 requests meanwhile.
     - Partition 11 is not held up (``MEASURE conforming_worst_latency_cycles``, at most 1,600).
   * - shaping
     - Node 0 partitions 1 to 8 with buckets of 3.75, 4.5, 5.25, 6, 8, 10.5, 15 and 22 bytes a
       cycle (75 in all, the link rate) and a 4 KiB burst, each kept at 32 reads and 16 writes
       to nodes 1 and 2 (both tag pools between them), with every fabric handshake ready.
       Requests cover a random span of one block of a 64 KiB area in one or two full-width
       beats, so that the fabric's W and R channels are never the limit and reads seldom wait
       for writes of their own partition. 10,000 cycles of warm-up, then a 20,000-cycle
       window.
     - Shaping accuracy and the burst bound (below). Each partition's backlog share is printed
       too, to tell a partition held by its bucket from one held by its tags.
   * - shaping_all
     - All 64 partitions of node 0 at 0.78, 1.04, 1.30 and 1.56 bytes a cycle in turn (75 in
       all), each kept at 4 reads and 2 writes to nodes 1 and 2.
     - Accuracy and the burst bound with every bucket and DRR queue in use.
   * - shaping_two_node
     - Partitions 1 to 8 of node 0 send to node 1 and partitions 1 to 8 of node 1 send to
       node 0, each node at half the rates of shaping (75 for both nodes together).
     - Accuracy while each direction carries one node's requests and the other's responses.
   * - shaping_long, shaping_all_long, shaping_two_node_long
     - The same with 20,000 cycles of warm-up and the full 200,000-cycle window
       (``dv/tests/long.list``, outside CI).
     - Shaping accuracy as the requirement states it.
   * - loaded_latency
     - Node 0 partitions 1 to 63 unshaped and kept at 2 writes and 2 reads of 256 bytes each.
       Nodes 1 and 2 keep 32 partitions each at 4 reads of 256 bytes from node 0, so node 0
       sends responses all the time. Partition 0 of node 0 has a 1 byte a cycle bucket and
       sends one 256-byte read (600 bytes of charge) every 1,000 cycles, 20 in all (40 in
       ``loaded_latency_long`` of ``dv/tests/long.list``).
     - ``MEASURE loaded_conforming_worst_cycles``: AR handshake of each partition 0 read to
       its element on node 0's wire, at most 1,600. Every partition sends. Response and control
       frames must take at least 45% of node 0's link while the probes run
       (``loaded_node0_response_share``), or the load did not meet the target's condition.
   * - throughput
     - Nodes 0 and 1 send each other reads, then writes, of 32, 64, 224 and 256 bytes, both
       ways at once, from 16 partitions held at 16 reads or 8 writes each (every tag of both
       pools), with every fabric and HBM handshake ready and no loss in the switch. Each size
       has 1,000 cycles of warm-up and a 1,500-cycle window (``throughput_long`` in
       ``dv/tests/long.list``: 1,500 and 10,000).
     - At least 90% of the rate the wire allows (below) at each node for every size, and no
       retransmit-timer expiry. The link counters and the frames on the wire are printed for
       each size, and a replay or NAK counter that reads zero after the wire showed one fails
       the test.
   * - write_packing
     - Node 0 writes 256 bytes to node 1 from 16 partitions at 8 writes each, and node 1 sends
       only write responses, with every handshake ready. 1,500 cycles of warm-up and a
       4,000-cycle window.
     - At least 90% of 57.5 bytes a cycle (four writes in every request frame) and at least 3.6
       writes in a request frame on average.
   * - one_way_reads, one_way_reads_256
     - Node 0 reads 32 (or 256) bytes from node 1 with every read tag, and node 1 sends
       nothing else. Every handshake ready, 1,000 cycles of warm-up and a 2,500-cycle window.
     - At least 90% of 32 bytes a cycle (one read a cycle at the fabric) or of 64.2 bytes a
       cycle (full response frames of 256-byte reads). BUSY refusals are printed.
   * - class_split
     - Node 0 writes 256 bytes to node 1 with every write tag while node 1 reads 256 bytes from
       node 0 with every read tag, so node 0's link has more of both classes than it carries.
       1,500 cycles of warm-up and a 4,000-cycle window.
     - Requests, and responses with control frames, each take at least 45% of node 0's link.
   * - rx_line_rate, rx_line_rate_256
     - Nodes 1 and 2 read 32 (or 256) bytes from node 0 and node 0 reads as much from both, 16
       partitions at 16 reads each on every node, every handshake ready, no loss in the switch,
       6,000 cycles of load. Node 0's rx gets request and response frames from two sources
       back to back.
     - rx never drops a frame for its own space: no frame carries a NAK, no response frame is
       replayed, no retransmit timer expires, and request frames are replayed only after BUSY.
   * - e2e_late_read
     - Node 0 has a 2,000-cycle deadline. One read is answered by node 1's HBM after 8,000
       cycles. While the late response comes back, and after it, node 0 sends 600 more
       requests on the same ID and partition, enough to reuse every read tag.
     - The late read ends with SLVERR 2,000 to 2,250 cycles after its grant. The late
       response completes nothing (DR-03, DR-08), and every later request gets its own data.
       One timeout entry is logged per timeout.
   * - e2e_write_wlast
     - Node 0 has a 2,000-cycle deadline. A write's W beats come 6,000 cycles after its AW.
       Then a write whose W beats come 2,000 cycles late and whose B node 1's HBM holds for
       6,000 cycles. Then 200 more requests to the same bytes.
     - The first write leaves only after WLAST and ends OKAY. The second ends with SLVERR a
       deadline after its grant (not after its AW), and later writes of its source go on.
   * - peer_reset_old_responses
     - Node 1's HBM holds 8 reads of node 0 for 6,000 cycles. Node 0 resets, comes back with a
       new incarnation and reads other bytes of node 1 for 8,000 cycles on the same IDs and
       partition, so its fresh tags meet the old responses (SR-01).
     - Every new read gets its own data; no response of the old session completes anything.
   * - restart_lost_reads
     - Node 0 (3,000-cycle deadline) holds all 256 read tags in reads to node 1, whose HBM
       holds them. Node 1 resets. Then 600 reads and writes from 32 partitions (SR-02).
     - The lost reads end with SLVERR or OKAY, and the 600 later requests complete, which
       needs every read tag back.
   * - peer_never_up
     - Node 2 is cut off from node 0 from the start. Node 0 (retransmit interval 1,024, retry
       limit 3) sends it 10 reads and 10 writes while node 0 and node 1 carry traffic. The
       path then returns (SR-03).
     - Each of the 20 ends with SLVERR, a peer-down entry names node 2, the session comes up
       once the path is back, and later requests succeed.
   * - busy_not_down
     - Node 1's HBM answers every read after 1,500 cycles while node 2 keeps 256 small reads
       open at node 1. Node 0 (retransmit interval 1,024, retry limit 2) sends 12 rounds of 32
       reads of 32 bytes (SR-04).
     - Node 1 refuses node 0 with BUSY, node 0 never marks node 1 down, and every read ends
       OKAY.
   * - lost_session_answer
     - Node 0 resets while node 1 has nothing to send, and node 1's first control frame to node
       0 is dropped. Node 0 then sends 60 requests.
     - Node 0 asks again and every request succeeds.
   * - restart_count_wrap
     - 17 rounds: the path from node 1 to node 0 is cut until node 0 marks node 1 down, then
       restored until the session is up, then 16 requests (protocol model, restart count wrap).
       Node 0 advances its restart count for node 1 each round, so it wraps.
     - One peer-down per round, the session up again and the requests successful every round.
   * - restart_burst
     - A request frame with a write from node 0 to node 1 is held in the switch. Node 0 gets
       seven ``PEER_RESTART`` commands for node 1, one every 1,100 cycles with ``RTX_TIMEOUT`` at
       1,024, and the held frame is released once the session is up.
     - Exactly 7 advances of the restart count, and the held write never executes after its
       release.
   * - stale_ack
     - Copies of node 1's control frames to node 0 arrive 300 cycles late, four at a time,
       during 400 requests from node 0 (mostly writes) and 100 from node 1.
     - No B before its write has executed exactly once, data and memory as predicted.
   * - busy_behind_gap
     - The busy_not_down load with ``BUSY_BACKOFF`` at 600 and 8 rounds.
     - Frame n is sent again no earlier than 600 cycles after BUSY(n) left node 1, and node 1
       sends no NAK to node 0 between BUSY(n) and the arrival of frame n.
   * - back_to_back
     - Nodes 0 and 2 each send node 1 1,500 reads of 32 bytes as fast as the fabric takes them.
     - Frames starting within two cycles of each other at node 1 (counted), and no NAK or
       replay of a request frame from either source.
   * - ack_sent_cycle
     - Node 1 takes frames from nodes 0 and 2 and sends to both, and 10% of node 0's request
       frames to node 1 are delivered again up to 56 cycles later. A second phase drops 1.5%
       of all frames, so streams replay while acknowledgements fall due.
     - Every frame taken, or received again, is answered in a frame to its source that starts
       after its last beat and no later than the first frame the receiver starts more than
       16 cycles after that beat. Gap frames are left out, since a gap is NAKed once only. The
       acknowledgement a node sends one peer never goes back, replayed frames included.
   * - seq_wrap_lost_ack
     - link_faults built with 3-bit sequence numbers (``+define+HSK_TB_SEQW=3``), half of all
       control frames and 1% of all frames dropped.
     - Sequence wrap with lost acknowledgements: every request answered once, every write
       executed once.
   * - node_reset_alone, node_reset_traffic, node_reset_first
     - Each node in turn is reset and rejoins with a new incarnation: with no other traffic,
       under traffic among all nodes (60% writes, 5% atomics), or under traffic with every input
       forced during reset and a transfer on every port in the first cycle after it (with stray
       HBM answers). Right after ``LINK_EN`` one read waits each way between the reset node and
       each peer.
     - Abandonment checks (above). Both sides of every pair with the reset node in session within
       4 x ``RTX_TIMEOUT`` of ``LINK_EN`` (``MEASURE <mode>_node<n>_peer<p>_session_cycles``).
       In node_reset_first: DECERR for the first-cycle requests, two fault-log entries, ``ID``
       read with no wait state, and ``HBM_STRAY`` equal to the stray answers taken.
   * - hbm_stray
     - 20,000 cycles of traffic among all nodes while every HBM model puts stray answers on idle
       response channels (2% of idle cycles).
     - Every request answered as predicted, no assertion, and ``HBM_STRAY`` at each node equal to
       the stray R beats and Bs it took.
   * - peer_restart
     - Traffic among all nodes with ``RTX_TIMEOUT`` at 1,024. Node 0 writes ``PEER_RESTART`` for
       node 1, later node 1 for node 0, then four restart commands 150 cycles apart from both
       sides. Then 90 requests between nodes 0 and 1.
     - Abandonment checks. Node 2's traffic is undisturbed (it must succeed). The pair settles
       within 4 x ``RTX_TIMEOUT`` of each command, the restart count advances at most once per
       interval and at least three times each way, and traffic between nodes 0 and 1 resumes.
   * - restart_alias_a, restart_alias_b
     - A request frame with a write from node 0 to node 1 is held in the switch. Restart commands
       come every 341 cycles, with ``RTX_TIMEOUT`` at its smallest allowed value of 1,024, at node
       0 for node 1 (``_a``: the frame's own session grows old) or at node 1 for node 0 (``_b``: the
       session it echoes grows old), until shortly before the hold time (``+hold``, 60,000
       cycles here). Then a read waits each way until the pair has settled, and the frame is
       released.
     - The held write never executes, the restart count advances at most once per interval, and
       traffic resumes.
   * - restart_alias_a_long, restart_alias_b_long
     - The same with a hold of 1,040,000 cycles, close to the frame lifetime of 2\ :sup:`20`
       cycles, so that the restart count advances about 1,000 times (``dv/tests/long.list``).
     - As above, at the bound the specification states.
   * - refused_source
     - Node 1 keeps 256 reads of 32 bytes open at node 2 from 32 partitions, and node 2's HBM
       answers reads after 1,500 cycles. Node 0 (``RTX_TIMEOUT`` 1,024, ``RETRY_LIMIT`` 2) sends
       ten rounds of 32 reads of 32 bytes to node 2, a frame each.
     - Every frame of node 0 that node 2 refuses is acknowledged as taken within 5/4 x
       ``BUSY_BACKOFF`` + 2D + 128 cycles (plus 40 cycles for the acknowledgement) of the point
       where node 2 has sent 32 answers since node 0's claim began and their acknowledgements can
       have returned. D is the switch latency plus 48 cycles. Node 0 never marks node 2 down, and
       every read ends OKAY.
   * - tag_cap_flood
     - Node 0 caps partition 20 at 64 read and 16 write tags and partition 21 at 16 and 8.
       Partition 20 keeps 64 reads open at node 1, whose HBM answers them after 4,000 cycles,
       while partition 21 sends 200 reads to node 2. Then partition 20 is offered one read and
       one write over its caps while it holds all its tags.
     - Partition 21's reads are accepted within 200 cycles of ARVALID and answered within
       1,600 (the time spent in the master's own queue behind partition 20 is printed but not
       checked). The reads and writes over the cap are accepted only after a tag of their own
       pool has come back.
   * - two_source_reads
     - Nodes 0 and 2 read 32 bytes from node 1 with every read tag, over both lines of each
       block, and node 1 sends nothing else. Every handshake ready, 1,000 cycles of warm-up and
       a 2,500-cycle window. The reference load for the three tests below.
     - Node 1's answers completed in the window use at least 90% of its link as the model's
       full frames would carry them (``MEASURE <test>_response_link_use``), and every read
       completes within 20,000 cycles of the end of the load. Stage figures printed.
   * - line0_reads
     - The two_source_reads load with every read in line 0 of its block (TR-06).
     - As two_source_reads.
   * - hbm_id_hold
     - The two_source_reads load with node 1's HBM holding a read at AR while its ID has a read
       outstanding (``+hbm_id_hold``, TR-07).
     - As two_source_reads. The cycles in which the HBM model held a read are printed.
   * - two_line_head
     - The two_source_reads load where a quarter of node 0's reads are 64-byte reads at block
       byte 96, which touch both lines and need a whole word at the target (TR-08).
     - As two_source_reads.
   * - unit_churn
     - Nodes 0 and 2 load node 1 from eight partitions each, with all 256 read tags and 128 write
       tags of both in use, in 16 blocks per initiator: reads of one line at any slot (32, 64
       and 128 bytes, three in four of them in line 1, ``+line1_pct``), reads of both lines (64
       bytes at block byte 96, 224 and 256 bytes), writes and atomics on the same blocks. HBM answers in 8 to 100 cycles with 60%
       ready and 70% valid, and RREADY and BREADY are 60%. 1,500 cycles of load
       (``unit_churn_long`` in ``dv/tests/long.list``: 20,000).
     - Every R beat, atomic old value and HBM byte against the model, so a unit taken from the
       wrong half of a word or read from the wrong lane shows as wrong data. Every access ends
       OKAY within 20,000 cycles of the end of the load (design review TR-06, TR-08, RV-02), and
       every kind of the mix completed at least once.
   * - packed_replay
     - Nodes 0 and 1 send each other reads and writes of 32 bytes (64 in one of four) from 16
       partitions with every tag in use and every handshake ready, so both classes wait at each
       tx in small elements.
       Partition 15 of each node writes a slot and reads it back under another ID, over and over
       on eight slots. In the middle third of 1,800 cycles of load the switch drops and corrupts
       30 and truncates 15 frames per mille (``+fault_per_mille``; ``packed_replay_long``:
       20,000 cycles).
     - The model's checks, read-after-write order on the rewritten slots, and every replayed
       request or response frame the same as its first copy after slot 0. At least one replay of
       each class must carry two element headers in one beat, as a frame does when two small
       elements are packed in a cycle (design review LR-02, RV-03).
   * - restart_staged
     - The packed_replay load without faults and with ``RTX_TIMEOUT`` at 1,024. Node 0 writes
       ``PEER_RESTART`` for node 1 a third of the way into 2,400 cycles of load, and node 1 for
       node 0 at two thirds, while both classes wait at each tx. Then a read waits each way until
       the pair has settled, and 80 requests follow.
     - Abandonment checks of the model, each restart count advanced, and the requests after the
       settle succeed.
   * - short_last_slot
     - Node 1 sends node 0 three frames in turn that the switch cuts inside the last slot of
       their first element, keeping 8 of its 32 bytes with a good FCS: a write of block bytes
       0x00 to 0x1F (one data slot), an 8-byte AtomicLoad ADD at block byte 0x10, and the
       response frame to a 32-byte read of node 0.
     - Each cut frame counted once in ``CNT_DISC_TRUNC`` and replayed by its sender, the write
       and the atomic executed exactly once, every request OKAY with the model's data.
   * - dense_answers, dense_answers_6, dense_answers_4
     - Node 0 reads 32 bytes from a peer model standing in for node 1, 16 partitions at 16
       reads each (every read tag), every handshake ready. The model answers each read at once
       and packs up to 23 answers a frame (6 and 4, each frame waiting up to 16 cycles to fill,
       ``+answers``, ``+answer_wait``) at the wire's pace. 1,000 cycles of warm-up and a
       2,500-cycle window.
     - No response frame NAKed (at the model and in ``CNT_NAK_TX``), replayed or left
       unacknowledged for an interval, no sequence-gap discard, and at least 90% of the rate
       that frames of that many answers allow, capped by the fabric's one read a cycle (32 bytes
       a cycle, or 30.77 with four answers).
   * - guard_commit_queue
     - Node 0's HBM holds four reads of node 1's partition 2 for 1,500 cycles. Node 0 then
       commits partition 2 read-only (row A), partitions 0 and 1 unchanged, and partition 2
       read-write again (row C). 100 cycles after row C node 1 sends a write of partition 2.
     - The write ends OKAY, so row C was in force at the next request frame, and no guard
       violation is logged.
   * - read_behind_writes
     - A peer model standing in for node 1 sends idle node 0 request frames, beats back to back,
       whose 32-byte read header sits in slot 1 or in any slot of beats 1 to 7, behind the fewest
       or the most writes (3 to 10 slots each) that fill the slots before it. Frames whose read
       is in an odd slot past the first carry one more write after it.
     - The read's RX header beat to ARVALID at node 0's HBM within 8 cycles at every position
       (``MEASURE read_behind_writes_worst``), read data as predicted, every write executed
       exactly once.
   * - abandon_answer
     - 42 rounds. Node 0 sends node 1 two writes and two reads of a partition of their own,
       which node 1's HBM holds. Then node 1 writes ``PEER_RESTART`` for node 0, or node 0 for
       node 1 so that node 1's rx records the newer session from node 0's next frame, and the
       HBM lets the answers go at offsets of -6 to 14 cycles from that moment (``+offset_lo``,
       ``+offset_hi``). ``RTX_TIMEOUT`` is 1,024.
     - No answer of a batch leaves node 1 in a response frame of another session pair than
       the one its requests came in, and the abandonment checks of the model.
   * - restart_tag_pool, restart_tag_pool_late
     - Node 0 has a 2,000-cycle deadline. A round issues every read tag (256) and then every
       write tag (128) to node 2, whose HBM answers each access 900 cycles after it arrives.
       After one round all tags go to node 1 over a cut path, and ``PEER_RESTART`` for node 1 is
       written 40 cycles before (120 cycles after, ``+restart_offset``) the deadline of the
       median request. Five more rounds follow.
     - Every request to node 1 ends with SLVERR, and in every round all 256 reads and all 128
       writes are outstanding together.
   * - link_off_replay
     - Node 0 (``RTX_TIMEOUT`` 1,024, ``RETRY_LIMIT`` 2) sends a read to node 1 over a cut
       path and clears ``LINK_EN`` 40 cycles after the frame starts, for six intervals. Then
       the path returns and ``LINK_EN`` is set again.
     - No frame starts on node 0's MAC TX while ``LINK_EN`` is clear, the read stays open,
       no peer-down entry is logged, and the read completes once the link is back.
   * - abandon_open_frame
     - Node 0 sends node 1 a 32-byte read or write every 2 to 4 cycles, so a request frame
       opens every few cycles. Node 1 restarts its session with node 0 16 times (``+events``),
       at least one ``RTX_TIMEOUT`` of 1,024 apart, and the last time by a reset. Each restart
       moves the traffic to a new partition.
     - Slot 0 and element header CRCs of every frame node 0 sends. A request frame that echoes a
       newer session of node 1 carries no partition whose requests were all accepted before that
       session arrived, and neither does any frame that starts more than 16 cycles after a newer
       session arrived. A new stream starts at sequence 0. Every session of node 1 that node 0
       records is newer than the one before, at least one restart within node 1's first
       incarnation reaches node 0, node 0 ends on node 1's last session with both ``SESS_UP``
       bits set, and every request of the load gets its response. Node 0 need not see every
       session, because node 1 answers a wrong echo at most once per retransmit interval and a
       restart can come before that.
   * - abandon_queued_reads
     - 21 rounds. A peer model in place of node 1 sends node 0 one request frame of 24 32-byte
       reads (``+queued_reads``), and node 0 writes ``PEER_RESTART`` for it 0 to 40 cycles after
       the model lets the frame go, in steps of 2 (``+offset_lo``, ``+offset_hi``,
       ``+offset_step``). rx hands the reads to the target one a cycle, so the abandonment falls
       before the frame's end, between its acceptance and its last read, and after its last read.
       ``RTX_TIMEOUT`` is 1,024, and a read of node 0 brings the session back up each round.
     - Every read answer that node 0 sends leaves in the session pair of the frame that carried
       its request, and the model gets no answer to a read that it dropped when it saw node 0's
       new session. In at least one round every read of the frame reaches node 0's HBM and none
       is answered.
   * - ack_six_peers
     - For 12,000 cycles node 0 reads and writes nodes 1 and 2, which read and write it, and
       four wire-paced peer models (peers 13, 29, 43 and 58) read and write it with up to 24
       requests each. Node 0's MAC TX takes a beat every cycle, and HBM answers in 100 to 300
       cycles.
     - Every request or response frame that node 0 takes from any of the six, or gets again as a
       duplicate, is acknowledged or refused BUSY in a frame to its sender that starts within 16
       cycles of its last beat. At least 1,000 frames checked.
   * - ack_two_way, ack_two_way_six, ack_two_way_bp, ack_two_way_hbm_err, ack_two_way_restart
     - For 12,000 cycles node 0 and a peer model in place of node 1 read each other with 32-byte
       reads, 32 of node 0's in flight, and the model answers at once in response frames of up to
       15 answers. Variants: nodes 2 and four more peer models also load node 0 (``+six_peers``),
       MAC TX holds TREADY low for 1 to 12 more cycles at random (``+pause_pct``,
       ``+pause_max``), node 0's HBM answers 30% of reads SLVERR (``+hbm_error_pct``), and node 0
       restarts its session with the model three times (``+restarts``).
     - Every frame that node 0 takes is acknowledged in a frame to its sender whose first beat is
       on MAC TX within 16 cycles of its last beat on MAC RX, leaving out the cycles in which MAC
       TX held a beat. Frames left with a restarted session are not counted.
   * - ack_long_frame
     - Node 0 writes 256-byte blocks to the peer model as fast as its fabric takes them (request
       frames of four writes, 11 beats). The model answers each write in a frame of its own and
       sends request frames of one read at random times.
     - The same acknowledgement bound, and every write executed once in the model's memory.
   * - ack_replay_other, ack_replay_other_2
     - For 20,000 cycles node 0 writes 256-byte blocks to node 2 as fast as its fabric takes them
       (request frames of four writes, 11 beats). The switch loses one in eight of those frames,
       on that path only (``+loss=125``, per mille), so node 2 NAKs the gaps and node 0 replays
       them. The peer model in place of node 1 sends request frames of one 32-byte read, 5 to 40
       cycles apart. The two tests differ in seed.
     - The same acknowledgement bound for every frame that node 0 takes from the model and from
       node 2, at least one frame lost and replayed, every read answered once and every write
       executed once.
   * - ack_same_peer_writes, ack_same_peer_writes_2
     - For 20,000 cycles nodes 0 and 1 write 64-byte blocks to each other as fast as their fabric
       ports take them, 8 writes in flight in each of 8 partitions on each side (``+per_part``),
       so each link carries one node's request frames and the other's response frames. The two
       tests differ in seed.
     - The same acknowledgement bound for every frame that node 0 takes from node 1, and every
       write executed once.
   * - ack_replay_storm, ack_replay_storm_12, ack_replay_storm_rsp
     - For 12,000 cycles node 0 writes 256-byte blocks to node 2 as fast as its fabric takes them
       (request frames of four writes, 11 beats), and the switch loses one in eight of those frames
       on that path only, so node 0 keeps replaying long frames. Meanwhile short frames end on node
       0's MAC RX back to back. In ack_replay_storm four wire-paced peer models (peers 13, 29, 43
       and 58) send request frames of one 32-byte read with no wait of their own, up to 16 open
       each (``+storm_open``), and node 1 sends node 0 a 32-byte read every 2 cycles
       (``+node1_gap``). ack_replay_storm_12 writes 32-byte blocks instead (``+write_bytes=32``),
       so that the replayed frames have 12 beats. In ack_replay_storm_rsp (``+storm=responses``)
       the storm is made of answers: node 0 also reads 32 bytes from the peer model in place of
       node 1, 192 reads open (``+read_per_part=24`` in 8 partitions), and the model answers each
       at once in a response frame of its own. Here node 0 keeps 96 writes open
       (``+per_part=12``), so that the write tags never run out and hold back the reads at the
       fabric port. Two partitions of node 0 send one 32-byte read every 400 cycles
       (``+probe_gap``), one to node 2 and one to the other peer.
     - The same acknowledgement bound for every frame that node 0 takes from node 2 and from every
       other sender, at least one frame lost and replayed (and, with 32-byte writes, a 12-beat
       frame replayed), every write to node 2 answered OKAY and executed once, and every read
       answered once. The probe read to the other peer reaches the wire within the
       loaded-latency target of 1,600 cycles of its acceptance. The probe to node 2 is reported
       against the same figure but not failed, because the specification bounds no wait behind
       go-back-N replays on a lossy path. The test also reports the storm's frame rate, the worst
       wait of the backlogged writes from acceptance to the wire, the worst wait from a NAK of
       node 2 to the replay it asks for, and the longest stretch without a request frame to node
       2 while writes to it were open.
   * - ack_long_wait, ack_long_wait_12
     - For 40,000 cycles node 0 writes 256-byte blocks to node 2 as fast as its fabric port takes
       them, with four AWs always queued (``+aw_queue``), so that its request frames carry up to
       four writes in 11 beats. The switch loses a quarter of those frames (``+loss=250``), so node
       2 NAKs the gaps and node 0 replays them go-back-N. Eight wire-paced peer models (peers 5,
       10, 20, 21, 25, 29, 51 and 60, ``+readers``) send node 0 request frames of one 32-byte read
       as fast as their links take them, with up to 32 reads open each (``+storm_open``), so that
       short frames end on MAC RX in bursts at the wire's rate. MAC TX takes beats at the wire's
       rate behind a 3,200-byte FIFO (``+mac_tx_fifo``). ack_long_wait_12 writes 32-byte blocks
       instead (``+write_bytes=32``), so that the replayed frames have 12 beats.
     - The acknowledgement bound for every frame that node 0 gets from node 2 and the readers,
       whether it is taken, refused BUSY or a duplicate. An acknowledgement that never comes
       counts as late. Frames that arrive behind a refused one are dropped without an answer of
       their own and are not measured. Each late acknowledgement is printed with its cycles, its
       held cycles and the request frame to node 2 that it followed. At least one frame is lost and one long frame replayed,
       and every write to node 2 completes OKAY after exactly one execution, with the final memory
       as the model predicts. The test prints the latency histogram and the longest wait of a
       replayed frame to node 2, counted from the NAK that named it or the end of the frame before
       it in its run.
   * - ack_replay_storm_rsp_9001, ack_replay_storm_rsp_9002, ack_replay_storm_rsp_9003
     - ack_replay_storm_rsp on seeds 9001, 9002 and 9003.
     - As ack_replay_storm_rsp.
   * - ack_shape_reads
     - For 12,000 cycles, in rounds of about 600 cycles, node 0 replays request frames of 46
       reads (47 slots, 12 beats) to node 2 in a storm of short frames. In each round the storm
       and node 0's other reads pause until no acknowledgement is due, and MAC TX takes a beat
       about every five cycles while node 0 reads 32 bytes from node 2 in a batch of 46, so tx
       packs the batch into one frame. The switch loses node 0's request frames to node 2 until
       that frame has gone. Then MAC TX returns to the wire's rate, the storm resumes, and a
       read 40 cycles later shows node 2 the gap, so the frame is replayed in the storm. The slow
       MAC is needed because tx packs one element a cycle and, at the wire's rate, ends a frame
       of reads after a few beats. The storm: eight wire-paced peer models (peers 13, 19, 23, 37,
       41, 47, 53 and 59) send request frames of one 32-byte read or write with no wait of their
       own, up to 8 open each (``+storm_open``), and node 1 sends node 0 a 32-byte read or write
       every 2 cycles. Node 0 keeps one 32-byte read to node 1 open, and two partitions send one
       32-byte read every 400 cycles, one to each node.
     - Every frame that node 0 takes from any sender is acknowledged in a frame to its sender
       whose first beat is on MAC TX within 16 cycles of its last beat on MAC RX, leaving out the
       cycles in which MAC TX held a beat, and so is every frame that nodes 1 and 2 take from
       node 0. At least one 12-beat request frame is replayed. Every access is answered once,
       none with SLVERR, with read data and final memory as the model predicts. The replay that
       a NAK of node 2 asks for starts within 1,600 cycles of the NAK's last beat. The
       specification bounds no such wait, and this figure only catches a replay held back
       without end. While a read to node 1 waits, a new request frame leaves node 0 within 1,600
       cycles, and the probe read to node 1 reaches the wire within the loaded-latency target.
       The worst acknowledgement, the worst wait for a replay and the longest stretch without a
       new request frame are reported.
   * - ack_shape_answers
     - For 12,000 cycles node 2 reads 256-byte blocks from node 0, one in four of 224 bytes
       (block bytes 32 to 255), 8 open in each of 6 partitions (``+q_reads``). Node 0's response
       frames to node 2 then hold five answers in 11 or 12 beats. The switch loses one in eight
       of them on that path only (``+lossy=responses``, ``+loss=125``), so node 2 NAKs the gaps
       and node 0 replays response frames. The storm, node 0's read to node 1 and the probes are
       those of ack_shape_reads, all along.
     - As ack_shape_reads, for node 0's response stream to node 2, with at least one response
       frame of 11 or 12 beats replayed.
   * - ack_shape_reads_q
     - As ack_shape_reads, with node 2 alone as the storm: it sends node 0 a 32-byte read or
       write every 2 to 4 cycles (``+storm=none``, ``+q_sends``), so the news falls due for the
       peer that the replay goes to.
     - As ack_shape_reads.
   * - ack_shape_answers_q
     - As ack_shape_answers, with node 2 also among the storm's senders, a 32-byte read or write
       every 2 to 4 cycles (``+q_sends``).
     - As ack_shape_answers.
   * - ack_shape_reads_one
     - As ack_shape_reads, with one peer model as the storm, which sends a request frame of one
       32-byte read or write every 2 to 4 cycles with up to 64 open (``+storm=one``). Frame ends
       then keep coming from one peer while a long replay is due.
     - As ack_shape_reads.
   * - ack_shape_answers_one
     - As ack_shape_answers, with the storm of ack_shape_reads_one.
     - As ack_shape_answers.
   * - ack_shape_reads_fifo
     - As ack_shape_reads, with node 0's MAC TX taking beats at the wire's rate behind a
       3,200-byte FIFO outside the slow phases (``+mac_tx_fifo=3200``), so that it takes bursts
       of beats at once and then holds them.
     - As ack_shape_reads.
   * - ack_shape_answers_pauses
     - As ack_shape_answers, with node 0's MAC TX holding TREADY low for 1 to 12 more cycles at
       random in 5% of cycles (``+pause_pct=5``, ``+pause_max=12``).
     - As ack_shape_answers.
   * - rsp_error_burst
     - ``E2E_TIMEOUT`` 30,000 at node 0 and ``RTX_TIMEOUT`` 2,048 at the peer model. Node 0 sends
       256 reads of 32 bytes, the model refuses each with SLVERR and holds the answers, then sends
       them back to back at the wire's rate in five frames of 46 and one of 26.
     - Every frame taken at its first arrival: no ``CNT_DISC_*`` counter moves, no NAK on MAC TX
       or in ``CNT_NAK_TX``, no replay or timer expiry at the model. Every read ends SLVERR
       within the wire time of the burst plus one cycle per answer plus 64 cycles.
   * - rsp_pools_burst, rsp_single_burst, rsp_mixed_burst
     - As rsp_error_burst with 128 writes and 256 reads held, answered in a random order:
       writes OKAY and reads refused SLVERR or DECERR in full frames, the same 384 answers in
       frames of one answer, and a third of the reads answered with data in full frames.
     - The same checks, the writes executed once, and read data as predicted.
   * - \*_rinit
     - The same tests with the design's flops started from random values.
     - No reliance on initial values.

Random requests fall in an 8 KiB hot area per initiator and target (``+hot_bytes=N``), so reads
often meet writes of the same initiator. One write in ten has random holes in its strobes.

Latency is measured at the ports and printed as ``MEASURE <name>=<cycles> target=<cycles>``. A
value above its target fails the test.

.. list-table::
   :header-rows: 1

   * - Measure
     - From
     - To
     - Target
   * - ar_to_tx_cycles
     - AR handshake at node 0
     - first TVALID of the request frame at node 0's MAC
     - 10
   * - rx_hdr_to_hbm_ar_cycles
     - the receive beat carrying the read header at node 1
     - ARVALID at node 1's HBM port
     - 8
   * - fcs_to_hbm_aw_early_header_cycles
     - the last beat (good FCS) of a frame whose write header came in an earlier beat
     - AWVALID at node 1's HBM port
     - 4
   * - fcs_to_hbm_aw_last_header_cycles
     - the last beat (good FCS) of a frame whose write header is in that beat
     - AWVALID at node 1's HBM port
     - 4

Resets
~~~~~~

The block has one reset, ``rst_ni``, for all of its logic, APB included. In the testbench every
node has its own, so a reset of one node is a reset of the block alone while its peers, its HBM
model and the switch carry on. The reset checker runs in every test and flags any ready or valid
output of a node that is not low at a clock edge while its reset is low. Resets fall between clock
edges (at the falling edge), as an asynchronous reset may, and rise at a falling edge, so the
rising edge that follows is the first cycle after reset. The tests cover the cases as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Tests
   * - Reset alone, no traffic
     - node_reset_alone (each node in turn)
   * - Reset in mid-traffic
     - reset_mid, reset_mid_rw (node 2), node_reset_traffic, reset_edges, reset_hbm_stray,
       node_reset_first (each node), reset_mid_frame (each node, inside a frame on both MAC
       streams), peer_reset_old_responses, restart_lost_reads, lost_session_answer
   * - Access in the first cycle after reset
     - reset_edges, reset_hbm_stray, node_reset_first (fabric AR and AW, APB read of ``ID``, a
       frame on MAC RX, and stray R and B on HBM with ``+hbm_stray``), reset_mid_frame (the same
       with an APB write)
   * - No port takes a transfer in reset
     - the reset checker in every test, with every valid and ready input forced high during reset
       in reset_edges, reset_hbm_stray, node_reset_first and reset_mid_frame, and the
       ``_rinit`` tests, whose first reset starts from random state

A W beat is not offered in the first cycle, because W is taken only for an accepted AW. In
reset_mid_frame no node was inside a W burst when its reset fell (printed as ``w_burst_open``),
so a W burst cut by reset is left to the random timing of the other reset tests.

Shaping, loaded latency and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The grant is not seen at a port, so we observe it on the wire: the shaping and latency tests
take the cycle in which a request element's header slot leaves node 0's MAC, for new request
frames only (replays are left out). tx takes a grant only when it can place it in the frame it
is sending, so an element leaves at most one frame time after its grant. The burst bound allows
32 cycles of that delay.

A partition's bytes moved are the sum of the charges of its elements, where a charge is 32
bytes per wire slot of the request element and of its expected response element plus two
allowances of 140 bytes. The accuracy check takes the charges of the elements in the window after
the first one, divides them by the cycles from the first element to the last, and fails beyond
1% of the rate. Measuring between elements keeps the bucket level at either end of the window out
of the figure, so the short window resolves the rate of the slowest partition to well under 1%.
A partition whose elements span less than half the window is measured over the whole window.
The target applies to backlogged partitions only, so the test also tracks, from the acceptance and
wire cycles, the share of the window in which a partition had a request accepted and not yet on
the wire. A partition below 99% fails as not backlogged (held by its tags or the fabric) instead
of being compared with its rate, since its bucket fills while it waits.
The bound is checked on every interval between two elements of a partition, from the bucket
commit on: the charge of the elements i to j must not exceed burst + rate x (t\ :sub:`j` -
t\ :sub:`i` + 32). The tests print the worst excess (negative when the bound holds with room).
The bucket starts full, so the first interval includes the burst.

The shaping tests in ``tests.list`` run a 20,000-cycle window. Their long versions in
``dv/tests/long.list`` run the 200,000 cycles of the requirement and are left out of CI for
their run time.

Throughput is the data of the requests completed in the window, per cycle, at each fabric port.
The test computes the rate that the wire allows from the frame format, as the Throughput section
of the interface specification does, and fails below 90% of it. Retransmit-timer expiries are
read from the link counters, which must stay at zero on a loss-free switch.

The response-unit tests (two_source_reads, line0_reads, hbm_id_hold, two_line_head) load node 1
from two sources, so that its answers queue and its units fill. The split of node 1's link
between the two sources is free, so the figure is node 1's response link in use: each read
completed in the window is charged the wire bytes of its answer in full response frames (33.2
bytes a slot, two slots for a 32-byte read and three for a two-line read), and the sum is divided
by 75 bytes a cycle times the window. The sources offer more than the link carries, so the model
expects 1.0 and the test fails below 0.9.

Stage figures
~~~~~~~~~~~~~

``throughput``, ``one_way_reads`` and the response-unit tests print where each access of the
window spent its cycles, measured at the ports and on the wire only. An access is found on its
own MAC TX by peer, partition, kind and remote first byte (replayed frames are skipped), and from
then on by its tag and generation. At the peer its HBM request is the oldest one of its source,
partition and first line whose AxVALID rose after the last copy of its element arrived, so reads
issued early from a frame that was then refused are not counted. The stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - From
     - To
   * - ``fab_to_wire``
     - AR or AW handshake
     - header beat of the element on the node's MAC TX
   * - ``wire_to_axvalid`` (``rx_to_axvalid``)
     - that beat (the header beat at the peer's MAC RX)
     - first cycle of the peer's ARVALID or AWVALID
   * - ``hbm``
     - AxVALID
     - last R beat or B taken at the peer's HBM port
   * - ``answer_to_wire``
     - that R beat or B
     - header beat of the response element on the peer's MAC TX
   * - ``wire_to_fab`` (``rx_to_fab``)
     - that beat (its header beat at the node's MAC RX)
     - first R beat or B at the fabric

Each is printed as mean and 99th percentile (``STAGES`` lines), with the count of accesses traced
through every stage. The switch model forwards whole frames and queues them per output, so
``wire_to_axvalid`` includes one frame time and the queue, while ``rx_to_axvalid`` is the peer's
own part. Per node the tests also print the mean tags in use from acceptance to the last response
beat (``TAGS``), the frames sent by class with their mean bytes and elements and the share of the
window the wire was busy (``FRAMEBYTES``), the cycles in which TVALID on MAC TX was low while a
request or an answer of that node waited (``TXIDLE``), the BUSY and NAK answers sent (``ACKS``),
and the cycles in which an HBM R beat waited for RREADY (``HBMR``). An element counts as waiting
only from 10 cycles after its acceptance or its HBM answer, the idle latency to the wire, so that
one passing through the pipeline does not count.

Unit testbenches
~~~~~~~~~~~~~~~~

Five units have a testbench of their own, because their corners are hard to steer to from the
ports: target, tx, rx, complete and guard. Each lives in ``dv/unit/<unit>`` with its file list
``tb_<unit>.f``, top ``tb_<unit>`` and ``tests.list``, and ``make test`` runs all five lists
after the top-level one (``UNITS`` in the Makefile). Stand-ins for the neighbouring units and a
reference written from the unit document check every output. Each unit document describes its
testbench and every test. The guard's testbench (``tb_guard``) drives lookups on both ports,
random frame boundaries and bursts of commits against a reference table. A target model counts
every access per epoch until an answer drawn 10 to 1,500 cycles later. Every result must match
the row in force in the cycle of its lookup, and whenever ``busy_o`` is low no commit may be
pending and no access checked under a replaced row may still be in flight.

The unit tests below reproduce the port cases inside one unit, where the cycle can be hit exactly.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``rx_read_beats_10``, ``rx_read_beats_11``
     - Eight rounds of a read whose header lands in each of beats 1 to 11, behind small writes,
       mixed writes and atomics, or a read and writes, sometimes with a write after it, the node
       idle and the beats back to back. The read must be pushed to the target within 6 cycles of
       its beat, which with the target's 2 cycles to ARVALID gives the 8 of the requirement.
   * - ``rx_trunc_12``
     - Request and response frames cut short with a good FCS, keeping 1 to 31 bytes of their
       last slot: a one-slot write (cut three ways), an atomic, a read and a write, two reads, a
       read answer, an atomic answer and a frame of 23 read answers. Each must be discarded,
       counted once as truncated, and taken when replayed whole. A frame whose padding alone is
       cut short must be taken.
   * - ``rx_rsp_burst_13``
     - The answers of a whole tag pool back to back at the MAC model's pace: 32-byte read
       answers 1 to 6 and 23 a frame, write answers, both classes in either order or shuffled,
       and 64 and 256-byte reads. No response frame may be marked overrun.
   * - ``tx_link_off``
     - A read's frame goes to a peer that never answers, and ``LINK_EN`` is cleared 40 cycles
       later for eight intervals. No replay, expiry or give-up while it is clear, and the replay
       is delivered once it is set again.
   * - ``tx_session_open``
     - rx records a newer session of a peer in exactly the cycle a data frame (eight times) or a
       replayed frame (at least once) to that peer opens. Such a frame must leave as a control
       frame with a good CRC, and none of its elements after the restart.
   * - ``tx_abandon_take``
     - Answers to one peer wait at tx through 40 session restarts of that peer. No answer may be
       taken in the cycle of the abandonment event.
   * - ``tx_ack_age``
     - Six peers both ways for 20,000 cycles, TREADY high, a frame end in about half the
       cycles. Every acknowledgement must be taken by the MAC within 12 cycles of
       ``ack_pending_i``, which rx raises 4 cycles after the frame's last beat.
   * - ``target_abandon_head``
     - 300 frames, a random source abandoned after 10% of them. Each abandonment waits for an
       answer of its source at the head of the output and has tx ready in its cycle. Such an
       answer taken is an error, and at least one abandonment must meet one.
   * - ``target_late_restart``
     - 400 frames, most decided before their last push. At a push after the acceptance the
       frame's source is abandoned in 20% of the cases, so that elements of the accepted frame
       reach the target after the abandonment. No answer of that source from before the
       abandonment may be taken, while the frame's writes still execute.
   * - ``complete_abandon_deadline``
     - Timeout of 1,600 cycles, each of eight peers abandoned once, in the first third of the
       test when at least three of its unanswered requests are due to time out 3 to 60 cycles
       later. Deadline and sweep race for them, and every abandoned tag must be free of its
       await flag 1,024 cycles after the abandonment.
   * - ``complete_deadline_close``, ``_2``
     - Timeout of 1,600 cycles on seeds 15 and 16, a third of the responses arriving around the
       deadline and slow frame ends, so that headers match before their deadline and are walked
       after it.
   * - ``complete_restart_grant``
     - Timeout of 200 cycles. Every 150 cycles a read that is never answered is granted one or
       two cycles after a restart of its own peer. A read granted in the cycle after the restart
       must end with SLVERR and leave no stale mark. One granted two cycles after a lone restart
       must have its tag marked by 9/8 of the timeout after the grant.
   * - ``guard_behind_three_1``
     - Row A, two unchanged rows and row C committed while reads checked under the oldest row
       wait 1,500 cycles at HBM. A write of partition 2 in a frame of its own, 100 cycles after
       row C, must pass.
   * - ``guard_random_2``, ``_3``
     - 200 rounds of random rows of four partitions, commits one to six at a time, HBM latency
       up to 300 or 1,500 cycles. After each round the traffic stops and ``busy_o`` must drop
       within 20 cycles of the last answer.
   * - ``guard_all_4``
     - ``behind_three`` and 40 random rounds.

Running
-------

Tests are listed in ``dv/tests/tests.list``, one a line, as ``name seed plusargs``. The testbench
file list is ``dv/tb.f`` and the top module is ``hsk_tb``. ``+test=NAME`` selects the program and
``+init=random`` marks a run whose design state starts random. The simulator and its options are
described in ``tools/``.

A test that fails on a known issue stays in the list. ``dv/tests/known_issues.list`` names it, a
line each, with the rate figures it may miss (their ``MEASURE`` names, joined by commas) and the
reason. The testbench prints every missed rate target as an error of the form ``rate miss
<figure>: ...``. The test runner counts a listed test as a known issue only when it ran to its
final report, that report counts exactly its errors, and every error it printed is a rate miss of
a figure that its line names. For example, a ``throughput`` run that misses
``throughput_rd_32_node0_bytes_per_cycle`` and nothing else is a known issue, while the same run
with one wrong data byte fails. A timeout, a crash, an assertion, the watchdog or any other error
fails a listed test as it fails any other. ``make coverage`` applies the same rule (Coverage, in
the design documents).

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+fab_valid_pct``, ``+fab_ready_pct``
     - 70, 70
     - fabric master VALID and READY probability, percent
   * - ``+fab_rd_cap``, ``+fab_wr_cap``
     - 4, 2
     - open reads and writes per partition
   * - ``+hbm_ready_pct``, ``+hbm_valid_pct``
     - 80, 80
     - HBM model READY and VALID probability, percent
   * - ``+hbm_lat_min``, ``+hbm_lat_max``
     - 8, 40
     - HBM latency range, cycles
   * - ``+rx_bubble_pct``
     - 0
     - bubbles inside received frames, percent
   * - ``+sw_drop``, ``+sw_corrupt``, ``+sw_truncate``
     - 0
     - switch faults, per mille of frames
   * - ``+sw_latency``, ``+sw_delay``, ``+sw_ack_delay``
     - 16, 0, 0
     - switch latency, random extra delay and extra delay for acknowledgements, cycles
   * - ``+sw_ctrl_drop``
     - 0
     - control frames dropped, per mille
   * - ``+count``, ``+hot_bytes``
     - 1000, 8192
     - requests of the random test (500 in link_faults), hot area size
   * - ``+atomic_pct``
     - 8
     - share of atomics in link and reset traffic, percent
   * - ``+e2e``
     - 65536
     - end-to-end timeout written at configuration (reset tests use 20,000)
   * - ``+hbm_stray``
     - off
     - stray HBM responses in the first cycle after reset
   * - ``+hbm_stray_rate``
     - 0
     - stray HBM answers on idle response channels, per mille of cycles
   * - ``+hold``
     - 60000
     - cycles a restart aliasing test holds its frame in the switch
   * - ``+sess_trace``
     - off
     - print every change of the sessions that one node sends another
   * - ``+hbm_watch=ADDR``
     - off
     - print every write and atomic that changes one HBM byte (hexadecimal address)
   * - ``+hbm_id_hold``
     - off
     - HBM model holds a read at AR while its ID has a read outstanding
   * - ``+tput_warmup``, ``+tput_window``
     - 1000, 2500
     - warm-up and window of the rate tests, cycles (1,500 and 4,000 in write_packing and
       class_split)
   * - ``+two_line_pct``
     - 25
     - share of node 0's reads in two_line_head that touch both lines, percent
   * - ``+load_cycles``
     - 6000, 1500, 1800, 2400
     - cycles of load in rx_line_rate, unit_churn, packed_replay and restart_staged
   * - ``+line1_pct``
     - 75
     - share of unit_churn's one-line reads that are in line 1 of their block, percent
   * - ``+fault_per_mille``
     - 30
     - frames dropped and corrupted in packed_replay's fault window, per mille (half as many
       truncated)

Results
-------

The link, reset, guard, ordering and shaping tests were run once each on the seeds in
``tests.list`` while the receive, target, guard and completion units were still landing. The
results below are from that run.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - link_drop, link_corrupt, link_truncate
     - pass
     - 40 to 46 frames faulted in each, every request answered once and every write executed
       once.
   * - ack_delay, ack_loss
     - pass
     - 212 control frames and 5 per mille of all frames dropped in ack_loss.
   * - reset_mid_rw, guard_revoke_rw
     - pass
     - Node 2's sessions were up again 2,252 cycles after its reset. ``GUARD_COMMIT.BUSY``
       cleared 45 and 27 cycles after the two commits, and 110 refusals left 16 entries and an
       overflow count of 94.
   * - raw_order, acl_deny, slow_partition
     - pass
     - Worst conforming latency 444 cycles behind the slow partition. 23 ACL denials, 16 logged
       and 7 counted as overflow.
   * - atomic_race
     - fails
     - Only on the AXI5 form of atomics at HBM (first known issue). Every word's chain held.
   * - atomics, atomic_order, link_mix, link_mix_bp, reset_edges, reset_mid, cut_write,
       guard_revoke
     - fail
     - An atomic reaches HBM, then its request ends with SLVERR at the end-to-end deadline
       (65,536 cycles after the grant) and the writes of its source behind it wait as long.
       ``GUARD_COMMIT.BUSY`` stays set while such an atomic is in flight.
   * - early_read_discard
     - fails
     - No read of a faulted frame reached HBM before the frame's last beat, though none of them
       overlapped a held write (``early_reads_before_bad_fcs=0``).
   * - tag_cap
     - fails
     - The third read of a partition capped at 2 read tags is accepted before either tag comes
       back, and the same for the second write under a cap of 1.
   * - reset_hbm_stray
     - fails
     - An R and a B with no request behind them, offered in the first cycle after reset, fire
       the target's assertions. The specification does not say what the block does with them.

The target, deadline and review-case tests were then run once each on their seeds while the
units were still being fixed. Tests not in the table below have not been run yet.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - e2e_write_wlast
     - pass
     - The write held 6,002 cycles before WLAST left 8 cycles after WLAST and ended OKAY. The
       late write ended with SLVERR 2,060 cycles after its grant (2,068 after WLAST).
   * - shaping, shaping_all
     - pass
     - With rx's line-rate fix on main every partition was backlogged throughout and the worst
       rate error was 0.014% in both. Worst burst excess -120 and -18 bytes. Before that fix
       the partitions were held by their tags (backlogged in at most 2% of the window) and
       moved 2 to 19% of their rates.
   * - shaping_two_node
     - passes
     - Worst rate error 0.008% over the 16 partitions of both nodes, worst burst excess -54
       bytes.
   * - throughput
     - fails
     - Bytes a cycle at nodes 0 and 1 against the wire rate, on main with the rx and tx fixes:
       32-byte reads 10.0 and 10.0 against 24.1, 64-byte reads 18.6 and 18.3 against 36.1,
       224-byte reads 41.8 and 41.8 against 55.9, 256-byte reads 46.1 and 42.7 against 57.8,
       32-byte writes 15.8 and 9.4 against 18.0, 64-byte writes 24.2 and 24.6 against 28.9,
       224-byte writes 43.6 and 47.3 against 50.5, 256-byte writes 49.4 and 48.8 against 52.3
       (42 to 94%). No retransmit timer expired, and the link counters agree with the wire:
       in the 32-byte read phase each node took 4 BUSY answers and replayed 32 frames. Before
       rx's fix reads ran at 1 to 20% and small writes at 1 to 26%. With the target's response
       units per 128-byte line: 32-byte reads 12.2 and 12.6, 64-byte reads 19.4 and 31.3,
       224-byte reads 47.4 and 47.6, 256-byte reads 48.2 and 47.8, 32-byte writes 12.5 and
       12.8, 64-byte writes 24.6 and 24.6, 224-byte writes 44.5 and 45.5, 256-byte writes 49.0
       and 49.6 (50 to 95%). Read phases had at most 3 BUSY answers per node, and frames stayed
       short (32-byte reads: 213 request frames of 177 bytes and 343 response frames of 214
       bytes at node 0 in the window). The expected rates still match the specification's
       table.
   * - shaping_all_long, shaping_two_node_long
     - pass
     - Run again with ``make long``'s list on a tree with the receive line-rate fix. Over the
       200,000-cycle window every one of the 64 partitions of shaping_all_long was backlogged
       throughout and within 0.004% of its rate, and the 16 partitions of shaping_two_node_long
       within 0.001%. Worst burst excess -17.2 and -54.4 bytes. They took 752 s and 341 s.
       Before the fix they moved 6 to 17% and 4 to 31% of their rates, and four requests of
       shaping_all_long ended at the 65,536-cycle deadline on a loss-free switch.
   * - shaping_long
     - pass
     - Not run here. Before the receive fix its eight partitions moved 0.94 to 0.99 bytes a cycle
       against 3.75 to 22.
   * - write_packing, class_split
     - pass
     - With tx's fixes request frames carried 3.99 writes on average and node 0 wrote 57.6 bytes
       a cycle (100% of 57.5). In class_split requests took 49.9% of node 0's link and responses
       49.4%. Before them a request frame carried 2.53 writes.
   * - one_way_reads, one_way_reads_256
     - fail
     - 16.4 bytes a cycle against 32 and 45.4 against 64.2, with node 1 answering BUSY in 3 and
       8 frames (before rx's fix 0.45 and 3.8). With the target's response units per line
       one_way_reads_256 passes at 64.8 bytes a cycle with 7 BUSY answers, and one_way_reads
       reaches 22.4 with one, its response frames carrying about three answers. The one-way
       figures are not in the specification's table. They follow from its frame format (full
       response frames in one direction) and its fabric rate of one request a cycle, and one
       read a cycle also needs each of the 256 read tags back within 256 cycles.
   * - rx_line_rate, rx_line_rate_256
     - pass
     - With rx's fix no frame carried a NAK and no response frame was replayed. 446 and 1,315
       request frames were replayed after 33 and 28 BUSY answers. Before the fix 22 and 44
       frames carried a NAK and 1,327 and 2,276 response frames were replayed.
   * - loaded_latency
     - passes
     - The 40 reads of the conforming partition reached the wire 262 cycles after their AR on
       average and 664 at worst, against 1,600. Response frames took 42% of node 0's link and
       control frames another 7%, 49% together with the link 97% busy. The test now counts
       control frames with responses, as the class split of the specification does, and so
       passes. With rx's fix alone the worst was 724 cycles with responses at 46%, and before it
       2,310 at 32%. With the target's response units per line the worst was 697 cycles (mean
       261), with responses and control frames at 49.3%.
   * - latency
     - passes
     - AR to the first TX beat 8 cycles, RX header beat to ARVALID 6, and good FCS to AWVALID 4
       for a write whose header came in an earlier beat and 4 for one whose header is in the
       last beat. Before rx's frame-end path landed the last two were 5 and 6.
   * - ack_sent_cycle
     - passes
     - With tx's fixes every one of the 2,367 frames was answered in time, the latest 14 cycles
       after its last beat under load and 13 while replays ran. No acknowledgement went back.
       Before them 8 frames were late (up to 20 cycles), and before rx's fix 188 (up to 46).
   * - reset_edges, reset_hbm_stray
     - fail
     - With a read each way before the sessions are polled, sessions were up again 1,356, 2,700
       and 2,028 cycles after each node's reset in reset_edges, and both passed. With the
       abandonment checks of the reference model they fail again: requests caught by the reset
       end at their end-to-end deadline, not within 1,024 cycles of the abandonment.
   * - e2e_late_read
     - fails
     - The late read ended with SLVERR, but 11 other requests of node 0 also timed out behind
       it. One of them, a 126-beat read, was returned with OKAY beats 0 to 26 and SLVERR from
       beat 27 on. The model now accepts a timeout of a request that waited a deadline.
   * - peer_never_up
     - fails (test fault, fixed)
     - The side traffic of node 0 also went to the cut-off node 2. The 20 requests ended with
       SLVERR after 5,311 cycles, one peer-down entry named node 2, and the session came back
       618 cycles after the path returned.

Known issues found by these tests:

#. Atomics leave the HBM port with AWSIZE of 128 bytes and a line address. AXI5 wants the
   operand's own size and address, and without them an AtomicCompare whose address points to
   the upper half of its operand cannot be told from one that points to the lower half.
#. Atomics end with SLVERR at the deadline although the HBM model answers them, and they hold up
   every later write of their source.
#. Reads of a request frame are not seen at HBM before the frame ends.
#. Tag caps written through ``TAG_CAP_COMMIT`` do not stop a partition at its cap.
#. Throughput stays at 42 to 94% of the rate the wire allows. The target refuses small reads
   BUSY for response units, and the rest of the loss is not traced yet.
#. A read that is being returned when its deadline passes can end with SLVERR beats after
   OKAY beats, and a read that HBM answers late makes other requests of its source time out.

Session tests
~~~~~~~~~~~~~

The node reset, restart, stray answer, refused-source and tag-cap tests were first run against
main before the transmit side of the abandonment rule and of ``PEER_RESTART`` had landed, then
against the transmit branch, and the reset and restart tests again on main once it had landed.
The figures below are from that last run unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - node_reset_alone
     - pass
     - Each pair with the reset node was in session 2,226 to 3,792 cycles after ``LINK_EN``,
       against 8,192 (4 x ``RTX_TIMEOUT``). Before the transmit side landed, the read that a
       peer sends right after ``LINK_EN`` went out in the old session and ended at its
       20,000-cycle deadline.
   * - node_reset_traffic, node_reset_first
     - pass
     - Sessions back 86 to 212 cycles after ``LINK_EN``. The last request of an abandoned
       session ended at most 379 cycles after its pair settled, against 1,024 (before the
       transmit side landed they ended at their deadline, up to 19,216 cycles after). Two stray
       answers taken and counted at each node in node_reset_first. A first run with the transmit
       branch flagged two HBM bytes; a watch on them showed a fault of the reference model (an
       atomic predicted from a byte that a dropped write had left open), now fixed.
   * - reset_mid, reset_mid_rw, reset_edges, reset_hbm_stray, restart_count_wrap
     - pass
     - Both failed while requests caught by an abandonment ended at their deadline.
   * - hbm_stray
     - pass
     - 842, 791 and 827 stray answers taken at the three nodes, each counted in ``HBM_STRAY``,
       with no assertion and no effect on about 2,000 requests.
   * - peer_restart
     - pass
     - Each restart count advanced 3 times, the pair settled 2,320 to 2,864 cycles after each
       command, and the last old request ended 36 cycles after its pair settled.
   * - restart_alias_a, restart_alias_b, restart_burst
     - pass
     - With a command every 341 cycles the restart count advanced 52 times in 58,576 cycles of
       hold, and the released frame was dropped. Seven commands 1,100 cycles apart advanced the
       count 7 times (the transmit branch first gave 5, waiting two intervals for a deferred
       restart).
   * - refused_source
     - pass
     - With the target's response units per line, whose claim keeps a frame slot as the
       specification now says, node 2 refused 19 frames of node 0 and took each at most 444
       cycles after node 2 had sent 32 answers since node 0's claim began (bound 616), and at
       most 675 cycles after its refusal. The test's bound was left as it was, since it already
       follows the specification's rule. Before the receive and transmit branches landed, node 2
       refused 15 frames of node 0, each taken at most 379 cycles after those answers. Between
       those landings and the target's change a frame was taken up to 1,500 cycles after them,
       because it also needed one of the 16 frame slots, which node 1's frames kept taking. No
       peer-down entry in any run.
   * - busy_not_down, peer_never_up
     - pass
     - Run again with ``RTX_TIMEOUT`` at 1,024.
   * - tag_cap_flood
     - fails
     - Reads and writes over partition 20's caps wait for a tag of their pool (accepted 3 cycles
       after the first came back), and partition 21's reads are accepted at most 3 cycles after
       ARVALID. The test fails because 16 of partition 21's reads took up to 2,423 cycles to be
       answered: node 0 discarded response frames of node 2 on a loss-free link (3 response
       NAKs), the receive fault listed under throughput.
   * - csr, csr_rinit
     - pass
     - ``irq_o`` follows ``IRQ_STATUS`` and ``IRQ_ENABLE``, ACL staging registers read back.
   * - reset_edges (before the reset tests were changed)
     - failed
     - The pair of nodes 1 and 2 came back only 40,108 cycles after node 1's reset, but a trace
       of every frame between them shows that neither sent anything until the test's next
       traffic, after which the pair was up in 57 cycles. Nothing waited between them, so the
       specification sets no bound there, and this was not a fault of the design.

With the new reference model, two_node, link_mix, guard_revoke_rw, e2e_late_read,
peer_reset_old_responses, lost_session_answer, atomics and atomic_order still pass.

Guard commits and mid-frame resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both tests were run on their own seeds and two more each, on main with the transmit fixes.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - guard_commit_in_flight
     - pass
     - Seeds 72, 172 and 272. Every commit found 1 to 7 reads and up to 3 writes of its
       partition open at node 2's HBM port (no write for partition 5 while it was read-only).
       ``BUSY`` read 0 225 to 516 cycles after the commit, and no access open at the commit or
       outside the new row was still open then. 497 to 513 requests, 109 to 127 of them refused,
       each refusal with one fault entry (16 held, the rest counted as overflow).
   * - reset_mid_frame
     - pass
     - Seeds 73 and 173 pass. Each reset fell 7 to 3,244 cycles after the test began to wait for
       a cycle inside frames on both streams, and twice in nine resets the node was also inside a
       W burst. On seed 273 a read of node 0 was reported with one wrong byte. The byte was open
       at the read's acceptance (written by a write that node 0's reset abandoned), and a later
       write settled it in the model before the R came back. With the model's fix for the same
       fault in restart_burst (a read byte open at acceptance stays unchecked) seed 273 passes.

Stage figures and response-unit limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``throughput``, ``one_way_reads`` and ``one_way_reads_256`` were run once each on their seeds with
the stage tracker on the RTL of commit 8db62b5, and the four response-unit tests on that of
84bbbdc, before the shaper's grant-gap change. Of the other tests only latency, atomics,
backpressure, hbm_stray and reset_hbm_stray were run with the changed models, on 84bbbdc, and
they pass. The rates of ``throughput`` per size are in the throughput table of the
interface specification, and every access of every window was traced through all stages.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - throughput
     - fails
     - 57 to 84% of the wire's rate for reads and 72 to 94% for writes. In the phases of 32 and
       64-byte accesses a node's elements sent plus its frames sent come to 93 to 100% of the
       window (32-byte reads at node 0: 2,131 elements and 394 frames in 2,500 cycles), while its
       MAC TX is idle in 20 to 59% of the cycles with elements waiting. Requests carry 5 to 7
       elements a frame. In the 32-byte read phase answers wait 330 cycles on average (p99 641)
       from their HBM R to the wire, against 10 from the header to ARVALID and 27 in HBM, and all
       256 read tags stay in use. 224 and 256-byte reads keep the wire 89 to 90% busy, with 6.0 to
       6.3 requests a frame and 4 BUSY answers per node.
   * - one_way_reads, one_way_reads_256
     - fails, passes
     - 27.2 bytes a cycle against 32, with node 0's own MAC TX idle in 1,798 of 2,500 cycles while
       requests wait 153 cycles from AR to the wire, 5.9 requests a frame. 63.4 against 64.2 with
       node 1's wire fully busy.
   * - two_source_reads
     - fails
     - 27.4% of node 1's link, against the model's 100% and the 90% floor. Node 1 sends 18 BUSY
       answers and each source waits 760 to 960 cycles from AR to the wire.
   * - line0_reads, two_line_head
     - fail
     - 25.4% and 29.7%, as the reference load. Reads wait 35 to 40 cycles on average from their
       header to ARVALID (p99 65), so no read waits long at the head of the queue.
   * - hbm_id_hold
     - fails
     - 13.3%. The HBM model held ARREADY in 5,513 cycles for a shared ID, and reads waited 260
       cycles on average (p99 553) from their header to ARVALID.

Every access completed in all four response-unit tests. The Verilator build of the testbench with
the stage tracker was checked with one test (``python3 dv/coverage/run.py --bench top --test
line0_reads``): it builds, and line0_reads runs to its end there with 28.2% of the link on
Verilator's random sequence, failing as in the simulator.

Mixed load on the response units and the packer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``unit_churn``, ``packed_replay`` and ``restart_staged`` were run once each on their seeds on the
RTL of 6a18753. ``unit_churn`` was also run on the RTL of c1db78f (response halves of either line
and counts from the allocator's view, TR-06 and RV-02), and ``restart_staged`` on that of 0c4d005
(complete registers its allocations, grants, local errors and abandonments). The CPU seconds
were taken while the machine ran 60 to 75 jobs on its 8 cores, where peer_restart took 358 CPU
seconds against the 59 of ``dv/tests/durations.txt``. After the merge of 3b76707, whose RTL is that of 6a18753, all three
were run again and pass with the same figures. The Verilator build of the testbench with these
tests was checked with ``python3 dv/coverage/run.py --bench top --test packed_replay``: it builds,
and packed_replay passes there in 26 CPU seconds.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - unit_churn
     - passes
     - On 6a18753, 129 one-line reads of line 0, 371 of line 1, 291 reads of both lines, 184
       writes and 92 atomics, every one OKAY with its data as the model predicts. Node 1 refused
       8 frames BUSY and the sources replayed 296 request frames. The last access ended 8,169
       cycles after the load stopped. c1db78f gave 123, 372 and 287 reads, all OKAY, with 8
       refusals and a drain of 8,054 cycles. 203 to 251 CPU seconds.
   * - packed_replay
     - passes
     - The switch dropped 5, corrupted 4 and truncated 3 frames. 39 request and 39 response
       frames were replayed, each the same as its first copy, and 35 and 30 of them carried two
       element headers in one beat. 55 reads of a slot just written returned the write's data.
       117 CPU seconds.
   * - restart_staged
     - passes
     - Each restart count advanced once. 1,024 requests caught by the restarts ended with
       SLVERR, none of them after the pair settled, and every later request succeeded. 0c4d005
       gave the same, with 1,023. 124 CPU seconds.

Port cases
~~~~~~~~~~

The twelve top-level tests of the port cases and the rx and tx unit lists were run once each on
their seeds on main, on aa6a87e or its parent, which differ only in tx's control-frame pick. The
tx list and ack_six_peers were run on both with the same results. Beside them we ran latency,
one_way_reads, one_way_reads_256, write_packing, ack_sent_cycle, peer_restart, restart_staged,
link_truncate and smoke, and all of them pass.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - short_last_slot
     - pass
     - The write and atomic frames were cut to 104 bytes and the response frame to 72. Each was
       counted once in ``CNT_DISC_TRUNC`` and replayed once, the write and the atomic executed
       once, and the read returned its data.
   * - dense_answers, dense_answers_6, dense_answers_4
     - pass
     - 31.62, 31.54 and 30.77 bytes a cycle (98.8%, 98.6% and 100% of 32, 32 and 30.77), with
       5.58, 6.00 and 4.00 answers a frame. No response frame was NAKed or replayed, and none
       waited for the retransmit timer.
   * - guard_commit_queue
     - pass
     - The write was accepted 101 cycles after row C was committed and ended OKAY. ``BUSY``
       cleared 1,453 cycles after row C, once HBM had answered the held reads.
   * - read_behind_writes
     - pass
     - 6 cycles from the header beat to ARVALID at 57 of the 58 positions and 7 at the worst
       (slot 31 in beat 7, behind the most writes), against 8.
   * - abandon_answer
     - pass
     - 42 rounds. No answer of a batch left in a later session pair, and one left in its own
       before the abandonment.
   * - restart_tag_pool, restart_tag_pool_late
     - pass
     - All 256 reads and 128 writes were outstanding together in the round before the restart
       and in all five after it. Every request to node 1 ended with SLVERR, the last one 2,445 and
       2,602 cycles after the batch was issued. In restart_tag_pool 16 reads to node 2 of the first
       round after the restart ended at their deadline, which the model allows for requests that
       waited that long.
   * - link_off_replay
     - pass
     - No frame started in 6,150 cycles with ``LINK_EN`` clear, no retransmit expiry was counted
       and no peer-down entry logged, and the read completed once the link was back.
   * - abandon_open_frame
     - pass
     - Node 1 restarted 16 times (15 ``PEER_RESTART`` commands and one reset), and node 0 recorded
       13 of its sessions, each newer than the one before (14 and 15 on seeds 155 and 156). 2,235
       request frames, every slot 0 and element CRC good, no element of an abandoned stream sent,
       and every new stream begun at sequence 0. On the RTL before the fix the same test fails on
       four request frames with a wrong slot 0 CRC.
   * - ack_six_peers
     - pass
     - 3,505 frames checked, the worst acknowledged 13 cycles after its last beat against 16,
       none within 3 cycles of the bound. Each peer model had 900 to 942 of its own requests
       answered, replayed 10 to 15 request frames and got 2 to 5 BUSY answers.
   * - latency
     - pass
     - AR to the first TX beat 8 cycles, RX header beat to ARVALID 6, and good FCS to AWVALID 4
       for a write whose header came in an earlier beat and 4 for one whose header is in the
       last beat.
   * - one_way_reads, one_way_reads_256
     - pass
     - 28.90 bytes a cycle (90.3% of 32) with no BUSY answer, and 64.92 (101.2% of 64.17) with 8.
   * - write_packing, ack_sent_cycle
     - pass
     - 57.28 bytes a cycle (99.6%) with 3.99 writes a request frame. Acknowledgements at most 13
       cycles after the frame under load and 14 while replays ran, none went back.

All 13 rx unit tests pass. In ``rx_read_beats_10`` and ``_11`` a read header past beat 0 was
pushed at most 6 cycles after its beat. In ``rx_rsp_burst_13`` no response frame was marked
overrun, and the response data ring held at most 59 entries. All 8 tx unit tests pass.
``tx_link_off`` saw no expiry, replay or give-up, ``tx_session_open`` hit 8 data and 3 replayed
frames at a restart (10 control frames sent), ``tx_abandon_take`` withdrew 29 answers, and in
``tx_ack_age`` every acknowledgement left within 8 cycles of ``ack_pending_i``, against 12.

``make mutants`` on the same RTL killed 30 rows, with rows 10 and 31 waived and row 45 proved
equivalent (Mutants, below).

Not run here: the target, complete and guard unit lists, the rest of the top-level list, and
``make coverage`` and ``make formal``. The full ``make test``, coverage and formal run in the
final CI run, and the README reports them.

Reads queued at an abandonment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs check the target's marking of frames accepted before an abandonment of their source
(PD-11 in the design review), each once on its seed. Beside the tests in the table,
restart_lost_reads, lost_session_answer, restart_count_wrap, restart_burst, peer_restart,
restart_alias_a, restart_alias_b, restart_staged, abandon_answer, restart_tag_pool,
restart_tag_pool_late and abandon_open_frame pass, and so do the other sixteen tests of the target
unit list. ``make lint`` and ``make elab`` are clean.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - abandon_queued_reads
     - pass
     - At offsets 0 and 2 the abandonment cut the frame and 5 of its reads reached HBM. From 4 to
       28 all 24 reads reached HBM and none was answered, and from 30 to 40 between 1 and 9 were
       answered in the old session. No answer left in a later session pair. Before the fix the
       test failed with 72 answers in response frames of the new session.
   * - ``target_late_restart``
     - pass
     - 64 abandonments between a frame's acceptance and its last push, 746 answers dropped by
       abandonments and 1,500 checked. With the old count taken out of the push stamps, 17
       answers, reads and writes, were taken after their source had been abandoned.
   * - ack_two_way_restart
     - pass
     - The peer model got no answer to a read that it had dropped at a restart (before the fix,
       one such answer left at cycle 6,706).

Acknowledgement deadlines and answer bursts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check tx's acknowledgement deadlines (PD-12 and PD-13 in the design review) and rx's
response queue (PD-14). Each was written from the specification and failed on the tree before
those changes. The figures are from ``make test`` on the merged tree, with every unit list and the
whole top-level list passing apart from the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - ack_two_way
     - pass
     - 1,324 frames, none late, the worst 16 cycles. Before: 64 of 1,439 late, the worst 22.
   * - ack_long_frame
     - pass
     - 2,158 frames, none late, the worst 15, with 1,770 writes served. Before: 143 of 2,158
       late, the worst 18.
   * - ack_two_way_six, ack_two_way_bp, ack_two_way_hbm_err, ack_two_way_restart
     - pass
     - 2,045, 1,143, 1,319 and 1,179 frames, none late, the worst 16 in each. Before: 6, 104, 54
       and 47 late, the worst 19, 22, 24 and 25.
   * - ack_six_peers, ack_sent_cycle
     - pass
     - 3,590 frames, the worst 14 (13 before). 10 cycles under load and 13 in the replay phase
       (13 and 14 before).
   * - rsp_error_burst
     - pass
     - 6 frames taken at their first arrival, no NAK, no replay. The last read ended 311 cycles
       after the burst began, against a bound of 434. Before: frames 5 and 6 dropped, replayed
       after the model's timer, the last read 2,270 cycles after the burst began.
   * - rsp_pools_burst, rsp_single_burst, rsp_mixed_burst
     - pass
     - 9, 384 and 12 frames, each taken at its first arrival. The last answers 601, 637 and 578
       cycles after the burst began, against 619, 899 and 676. Before: frames 5 to 9 dropped twice
       each (pools) and 8 to 12 once (mixed). Frames of one answer passed before too.
   * - write_packing, dense_answers
     - pass
     - 57.02 bytes a cycle with 3.93 writes a frame, and 32.00, 31.54 and 30.77 with 23, 6 and 4
       answers a frame.

In the tx unit list ``tx_ack_hold``, ``tx_ack_long_frame``, ``tx_ack_many`` and ``tx_ack_restart``
pass within 16 cycles of the answered frame's end. The rx unit tests ``rx_rsp_dense_14`` and
``rx_rsp_backlog_15`` took every frame, with at most 377 items queued and 249 ring beats held, and
``rx_rsp_overrun_16`` answered each overrun arrival of the expected frame with NAK(expected).

Acknowledgements behind replays and long frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check tx's rules for long replays and for the frame that carries news to its own peer
(RV-16 to RV-19 and RV-23 in the design review). The top-level tests were written from the
specification and each failed on the tree before those rules. The figures are from ``make test`` on
the merged tree, with every unit list and the whole top-level list passing apart from the known
issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - ack_replay_other, ack_replay_other_2
     - pass
     - 1,099 and 1,166 frames, none late, the worst 15. Before: 2 late in each, the worst 17,
       behind 11-beat replays to node 2.
   * - ack_same_peer_writes, ack_same_peer_writes_2
     - pass
     - 3,607 and 3,610 frames, none late, the worst 16. Before: 2 and 1 late, the worst 18.
   * - ack_replay_storm, ack_replay_storm_12, ack_replay_storm_rsp
     - pass
     - 4,463, 5,167 and 1,752 frames, none late, the worst 15, 16 and 16, with 31, 41 and 9 frame
       ends a hundred cycles, 67 replays of 11 beats and 18 of 12. 353, 449 and 279 writes to node
       2 with no SLVERR, and the probe read to the other peer on the wire within 456 cycles.
       Before: 23, 20 and 15 late, the worst 17, 18 and 17.
   * - ``tx_ack_replay_open``, ``tx_ack_stage``, ``tx_ack_replay`` (tx unit)
     - pass
     - The two timelines of the design review at tx's ports, within 16 cycles of the frame's end.
       Before: 17 and 18 cycles, and ``tx_ack_replay`` 13 cycles from rx's report.
   * - ``tx_ack_soon_always`` (tx unit)
     - pass
     - See Acknowledgements behind long replays without a cap.
   * - reset_mid_frame
     - pass
     - Node 1's first round of traffic drained before it was inside a frame on both MAC streams,
       so the test now runs up to four rounds a node, and node 1 was reset in its second.
   * - one_way_reads, one_way_reads_256
     - known issue, pass
     - 28.76 bytes a cycle, below the 28.8 floor, and 64.00. Over seeds 110 to 117 the 32-byte
       figure reads 28.24 to 28.85 (28.19 to 29.39 on the tree before), and over seeds 111 to 116
       the 256-byte figure 63.18 to 65.64 (63.39 to 65.95 before).

Acknowledgements behind long replays without a cap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests were written for the early control frames that replace the 64-cycle cap on long
replays. Each was run on the tree with the cap (b98fe72) and on this tree's RTL. The timing changes
after the early control frames (the front end's per-peer terms, the one-hot shown peer and rx's
reservation prefix) were proved equal to the RTL before them, so they change no cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Result
     - Notes
   * - ack_long_wait, ack_long_wait_12
     - pass
     - 18,943 and 21,356 frames, none late, the worst 16. Replays to node 2 waited at most 87 and
       83 cycles. On seeds 301 to 303 and 305 to 309 none late, the worst 15 or 16, replay waits 93
       to 121. Before: 8 and 4 late on the list seeds (the worst 17), and 1 to 7 late on each of
       the eight other seeds (the worst 17 or 18), with replays held up to 135 cycles.
   * - ack_replay_storm_rsp_9001, _9002, _9003
     - pass
     - 3,317, 2,771 and 2,592 frames, none late, the worst 16, 16 and 15. Before: 3, 8 and 4 late,
       the worst 17.
   * - ack_shape_* (eight tests)
     - pass
     - 1,557 to 4,031 frames each, none late, the worst 15 or 16, with no SLVERR and data as the
       model predicts. ack_shape_reads and ack_shape_reads_fifo also pass seeds 9101 to 9104 (the
       worst 16), and ack_shape_answers_pauses seed 9101 (15). Before: ack_shape_reads late on
       seeds 9101 to 9104 (4 to 10, the worst 18), ack_shape_reads_fifo on its list seed and all
       four (2 to 7, the worst 18), ack_shape_reads_one and ack_shape_answers_one on their list
       seeds (1 each, 18), ack_shape_answers_pauses on seed 9101 (2, 18).
   * - ``tx_ack_soon_always``, ``tx_ack_storm_12`` (tx unit)
     - pass
     - Frame ends at the wire's rate from several peers with replays of 11 and 12 beats, every
       acknowledgement within 16 cycles and every long replay opened within 80 cycles of being
       offered. Before: 29 and 52 late (17 or 18), replays held up to 87 cycles.
   * - ``tx_ack_storm_stall`` (tx unit)
     - known issue
     - 12-beat replays behind a MAC TX at the wire's rate: 2 and 2 of about 3,000 late at 17
       (README, Known issues). Before: 61 late.

Not yet covered
---------------

The protocol model's cases have no direct hook into a single cycle of the design, so
back_to_back, ack_sent_cycle and busy_behind_gap create the conditions with load and check the
outcome on the wire. Both long restart aliasing runs pass on the tree with the receive
line-rate fix. In each, 3,012 restart commands advanced the restart count 939 times while the
frame was held for about 1,038,000 cycles (the lifetime is 1,048,576), the advances were at least
2,050 (``_a``) and 1,770 (``_b``) cycles apart against a spacing of 1,024, and the held write never
executed. They took 255 s and 491 s. With the transmit branch ``restart_alias_a_long`` had
advanced the count only 507 times.

Cover points
------------

The cover points show that the regression reaches the cases the requirements name and the
recovery paths behind them. Each is one bin of the covergroup ``cg_plan`` in
``dv/tb/hsk_tb_cover.sv``, which is bound into ``hsk_top`` of every node and reads its ports and
the nets between its units. A point counts when any node hits it in any test. ``make coverage``
reports every point as hit or missed from the coverage data, and a missed point fails it. The list
that it checks is ``dv/coverage/cover_points.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Point
     - Event
     - Hit in the coverage run by
   * - ``cp_fabric_slverr``, ``cp_fabric_decerr``
     - A fabric R or B with SLVERR, and with DECERR
     - guard, acl_deny, e2e tests; decerr
   * - ``cp_fabric_backpressure``, ``cp_hbm_backpressure``
     - ARVALID held while ARREADY is low, at the fabric and at the HBM port
     - backpressure and most others
   * - ``cp_atomic_store``, ``cp_atomic_load``, ``cp_atomic_swap``, ``cp_atomic_compare``
     - Each AXI5 atomic kind leaves the HBM port
     - atomics, atomic_order, reset_mid
   * - ``cp_rx_bad_frame``
     - A received frame ends with TUSER set (bad FCS or cut short)
     - link_corrupt, link_truncate, link_mix
   * - ``cp_discard_after_read``
     - A request frame whose read already reached the target is discarded at its end (bad FCS
       after an early read)
     - link_corrupt, link_truncate
   * - ``cp_discard_with_write``
     - A request frame holding a write is discarded at its end (truncation inside a write)
     - link_corrupt, link_truncate, link_mix
   * - ``cp_nak_received``, ``cp_busy_received``
     - A NAK, and a BUSY, arrive for one of the node's streams
     - link tests; busy_not_down, backpressure
   * - ``cp_sequence_wrap``
     - An acknowledged sequence number drops below the previous one of its peer (a wrap, or a
       stream restarted at 0)
     - seq_wrap_lost_ack, reset and restart tests
   * - ``cp_peer_down``, ``cp_session_restart``
     - A peer is marked down after its retries, and a newer session of a peer restarts the
       streams
     - peer_never_up; reset_mid
   * - ``cp_guard_refused``, ``cp_guard_commit_in_flight``
     - The guard refuses an access on either lookup lane, and a guard row is committed while
       accesses checked under the current epoch are not yet answered by HBM
     - guard; guard_commit_in_flight
   * - ``cp_acl_denied``
     - The source ACL denies a request
     - acl_deny
   * - ``cp_timeout``, ``cp_late_response``
     - A request ends at its end-to-end deadline, and complete refuses a response header (stale
       tag or generation, or a copy)
     - e2e tests, reset tests; most tests
   * - ``cp_reset_in_traffic``
     - A node's reset falls while it has fabric requests open
     - peer_reset_old_responses

``cp_guard_commit_in_flight`` was missed in earlier coverage runs for two reasons. Its nets are
the right ones (the CSR's commit to the guard, and the target's per-epoch counts of accesses not
yet answered by HBM), and in the simulator it is true at every commit of guard_commit_in_flight.
But guard_revoke commits at node 2, and Verilator built the clocked covergroup of the bound module
once, on the nets of node 0, so events at nodes 1 and 2 were never counted. The covergroup is now
sampled through arguments from each instance. In a coverage run of guard_commit_in_flight alone
(``dv/coverage/run.py --bench top --test guard_commit_in_flight``) the point was hit 5 times,
once for each commit, and ``cp_guard_refused`` and ``cp_hbm_backpressure`` were hit at node 2 as
well, so the point has left ``dv/coverage/known_misses.txt``. ``cp_guard_refused`` also read only
the guard's read lane until then. The whole of ``make coverage`` has not been run since.
``early_read_discard``
does not hit ``cp_discard_after_read`` (its faulted frames end before their reads reach the
target), and ``cp_late_response`` and ``cp_sequence_wrap`` are wider than the corner cases they
stand for, so they show only that the paths run.

Continuous integration
----------------------

``make ci`` runs six targets in this order, and ``.ci/run`` runs them one by one on a clean clone
with all cores. For every target it prints the wall time and the CPU time, which is the user and
system time of everything the target ran, and at the end both for the whole run. CI must end within
120 minutes on the machine it lands on, which may have only two cores, so we budget in CPU seconds:
a run on two cores takes at least half its CPU seconds. We aim at about half an hour on eight cores
and under 90 minutes on two. A failing target does not stop the later ones, and CI fails when any
of them fails.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Target
     - What it checks
   * - ``lint``
     - Verilator ``-Wall`` and slang on the shipped build, with the waivers of
       ``rtl/lint/verilator.vlt``.
   * - ``test``
     - Every test of ``dv/tests/tests.list`` and of the unit lists, in the simulator, the
       longest first. The properties of ``formal/sim.f`` and the cover points are bound into the
       top-level testbench.
   * - ``elab``
     - Synthesis reads the whole design and finds no latch, combinational loop, undriven or
       multiply driven net (see ``tools/``).
   * - ``coverage``
     - Line and branch coverage of ``rtl/`` and the cover points above, in Verilator, over the
       tests of ``dv/coverage/tests.list`` (Coverage, in the design documents).
   * - ``formal``
     - Every SymbiYosys task, several at a time (Formal verification, in the design documents).
   * - ``mutants``
     - Every row of the mutant table against its own test (below).

Keeping CI short
~~~~~~~~~~~~~~~~

Most of the CPU time goes to the top-level tests in the simulator, where three nodes with 1024-bit
datapaths cost several milliseconds a simulated cycle, so a test costs roughly its cycles. We keep
the cost down in five ways.

- One build per testbench. The test runner gives every test of a list one cache folder, and the
  simulator keys its build on the sources and options, not on the seed or the plusargs. The first
  test of the run order compiles and the others wait for its image, so a list compiles once
  instead of once a job. A ``+init=random`` test runs two-state, which the simulator does not
  cache, and compiles on its own in about 4 CPU seconds. The coverage run builds each testbench
  once for each set of defines that its listed tests use, and all those tests share the build.
- The longest tests first. ``dv/tests/durations.txt`` holds CPU seconds per test (its header says
  where they come from), and the runner starts the top-level and unit lists in that order, so no
  long test trails at the end. Tests without a figure go first.
- A coverage run over the tests that add coverage, not every test a second time. How the list was
  chosen is in the coverage document (Choosing the tests).
- A cheaper build check for mutants. The test runner asks the simulator to compile the copy before
  the run, which takes under a second, instead of a Verilator lint of every copy (about 40 CPU
  seconds a row).
- Shorter runs of the long measurements in CI, with the full length in ``make long`` (below).

Every test of CI keeps all its checks, and every target that the requirements set is still
measured by a target named in the README. The measurements that need long runs are in ``make
long``, which runs ``dv/tests/long.list`` outside CI and gives each test two hours. The figures
that the README credits to ``make long`` come from there.

.. list-table::
   :header-rows: 1
   :widths: 22 22 22 34

   * - Test
     - In CI (``make test``)
     - In ``make long``
     - Reason
   * - shaping, shaping_all, shaping_two_node
     - 10,000 cycles of warm-up, 20,000-cycle window
     - ``*_long``: 20,000 and 200,000, the requirement's window
     - The rate is measured between a partition's first and last element in the window, so the
       bucket level at either end stays out of it. At 20,000 cycles the slowest partition (0.78
       bytes a cycle) still has over 30 elements, and the worst error was 0.053% against 1%. The
       burst bound is checked on every interval in both.
   * - loaded_latency
     - 20 probes
     - ``loaded_latency_long``: 40 probes
     - Each probe costs 1,000 cycles of full load. Twenty still measure the worst wait with
       responses above 45% of the link, and the response share is checked the same way.
   * - throughput
     - 1,500-cycle window for each of the eight sizes
     - ``throughput_long``: 1,500 of warm-up and 10,000
     - Eight phases of full load in both directions make it the longest test. The 90% floor and
       the counter checks stay in every phase.
   * - busy_not_down
     - 15,000 cycles of node 2's read flood (``+flood_cycles``)
     - ``busy_not_down_long``: 30,000
     - Node 0's twelve rounds of large read frames still meet BUSY refusals (6 in the CI run),
       and no peer-down entry is allowed in either. 35,440 cycles instead of 42,870.
   * - busy_behind_gap
     - 10,000 cycles of flood
     - ``busy_behind_gap_long``: 20,000
     - The eight rounds of read frames set the length, so the saving is small (30,452 cycles
       instead of 33,275). Five BUSY refusals were followed by their replay and checked.
   * - e2e_late_read
     - 300 requests after the late read (``+count``)
     - ``e2e_late_read_long``: 600
     - The 12,000 cycles of traffic before them already reuse every read tag many times. The
       deadline window, the dropped late response and the fault log are checked as before.
       25,568 cycles instead of 30,112.
   * - stale_ack
     - 200 requests from node 0 and 50 from node 1 (``+count``)
     - ``stale_ack_long``: 400 and 100
     - Node 1's control frames are still copied late every 40 requests. 13,455 cycles instead
       of 19,502.
   * - back_to_back
     - 750 reads from each of nodes 0 and 2 (``+count``)
     - ``back_to_back_long``: 1,500 each
     - 445 frame pairs still arrived back to back, with no NAK and no replay. 9,677 cycles
       instead of 15,132.

The cycle counts are those that each test prints at its end, from runs of the CI lines of
``dv/tests/tests.list`` and of the matching lines of ``dv/tests/long.list`` in the simulator on the
same tree. ``restart_count_wrap`` and ``restart_burst`` keep their full length. The first needs all
17 rounds for the restart count to wrap, and the second checks that exactly seven restart commands
advanced the count.

The restart aliasing tests keep their hold of 60,000 cycles in CI. With a hold of 30,000
(``restart_alias_a_hold30k`` and ``restart_alias_b_hold30k`` in ``make long``) both failed on
6a18753: reads caught by the abandonment ended with SLVERR 1,365 to 1,373 cycles after the pair
settled, where the model allows 1,280. The wire showed that the model had settled too early. The
restarting node's last restart took effect inside the model's window of two intervals after the
last command, but while the pair is out of session that node sends its peer only a probe every
2,050 cycles, so the new session reached the wire about 350 cycles after the window. The model settled
on the session just abandoned. The reads had never been sent (the session was not up during the
commands), so the specification gives them no bound but their turn, and they ended 32 and 34
cycles after the new session was echoed. Both runs pass with the model's fix (a restarting node
must show its session in a frame sent after the window), on the same tree, with the same seeds.
peer_restart, restart_burst, and restart_alias_a and restart_alias_b at the hold of CI, which
also wait for a restarted pair to settle, were run again with the fix and pass (peer_restart now
sees no old request end after its pair settled). restart_count_wrap and peer_never_up, which
trigger an abandonment through a cut path, were not run again.

Cost of each target
~~~~~~~~~~~~~~~~~~~

The figures below are CPU seconds. "Before" is the last clean-clone ``.ci/run`` of the tree
before these changes on eight cores, which took 2,617 s of wall time and 18,478 CPU seconds and
failed in ``coverage`` only, on ``one_way_reads`` (Coverage, in the design documents). "After" is
the present tree. The machine was shared and loaded to 50 to 75 runnable jobs on 8 cores
throughout, which stretched wall times up to twentyfold and inflates CPU times too, so the two
columns compare only where they were taken under the same load.

.. list-table::
   :header-rows: 1
   :widths: 12 14 14 60

   * - Target
     - Before
     - After
     - How the figure was taken
   * - ``lint``
     - 39
     - 57
     - ``.ci/run`` on a clean clone of 74d7301 held to two cores. Unchanged in substance.
   * - ``test``
     - 10,373
     - about 10,000
     - Not measured as a whole after the change. The five shortened tests run 114,592 cycles
       instead of 140,891, and a top-level test costs roughly its cycles.
   * - ``elab``
     - 3
     - 3
     - Unchanged.
   * - ``coverage``
     - about 8,450
     - about 2,650
     - Before: a clean-clone ``make coverage`` of 6a18753 with ``JOBS=6``, 3,718 for six builds
       (1,528 and 1,495 for the two top-level ones) and 4,729 for 83 runs. After: the same builds
       without ``HSK_TB_SEQW``, 2,223, and 443 for the 16 runs of the new list, taken from those
       runs and the ones of the missing tests. ``make coverage`` as a whole was not run on the
       new list.
   * - ``formal``
     - 281
     - 281
     - Unchanged.
   * - ``mutants``
     - 1,691
     - 1,691
     - Unchanged. Each row compiles its own copy of the RTL (about 5 CPU seconds, and needed
       because the copy differs) and runs only its own test. Nothing else is rebuilt per row.

The sum after the changes is about 14,700 CPU seconds, so on two cores CI takes at least 123
minutes. That is over CI's 120 minutes and well over the 90 aimed at, and the aim of 9,000 CPU
seconds is not met. Nearly all of the rest is ``test``. ``.ci/run`` on a clean clone of 74d7301
held to two cores (``taskset -c 0,1``) was started before the coverage list changed, and had not
finished ``test`` when this was written, so no two-core wall time is measured. On eight cores no
run after the changes was timed either.

Much of that is load. In the two-core run, whose cores the rest of the machine left alone after
its first half hour, ``busy_not_down`` took 69 CPU seconds where the same line took 221 on the
loaded cores. Its ``test`` took 4,232 s and 5,310 CPU seconds (124 passed, the known issues
failed as listed), about half the loaded eight-core figure. Its ``elab`` took 5 s. ``coverage``,
``formal`` and ``mutants`` of that run, which still had the old coverage list, had not ended when
this was written, so the two-core time of the whole of CI is not measured.

A cheaper Verilator build was tried on one design file of the top-level build. At ``-O0`` its C++
compiled in 8 CPU seconds against 23 at ``-O1``, and the design files at ``-O1`` are about 58% of
the generated C++. The tests would then run slower, which was not measured, so the build keeps
``-O1``.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds deliberate test bugs: one-line faults drawn
with ``shuf`` across the units, half in control logic, each with the line's old and new text and
the test that should catch it. ``make mutants`` applies each row to a copy of the RTL in
``build/mutants/`` and runs its test there. The product never carries a mutant.

A row is killed when its test fails. A test that runs past the cycle limit of its row also fails,
because the runner binds a cycle watchdog (``dv/mutants/hsk_mutant_watchdog.sv``) into the
testbench. The limits are twice the cycles of a clean run plus 20,000, kept per test in
``dv/mutants/cycles.tsv`` and written by ``python3 dv/mutants/run.py --calibrate``, which also
checks that every test passes on the clean copy. A row that does not build or runs into the
wall-clock limit of 900 s is not killed. The test runner tells a copy that does not build, because
it asks the simulator to compile the testbench before any run. That takes under a second, where a
Verilator lint of each copy took about 40 CPU seconds. Every row has its own copy of the RTL and
so its own build, and runs only its own test.

A row's line number follows its statement when the RTL moves it. ``python3 dv/mutants/run.py
--check`` finds every row's statement in the present RTL, at its own line or as the one matching
line of its file, and builds its mutant. ``--renumber`` writes the moved line numbers back to the
table. The row leaves the table only when the statement is gone or the mutant does not build, and
later draws only add rows, with ``dv/mutants/draw.py`` and the seed noted in the table.

Survivors are listed in ``dv/mutants/known.tsv``, each as ``open`` with what its test must check,
``equivalent`` with its proof, or ``waived`` with the reason. ``make mutants`` fails when a row
survives that is not listed there, when a row could not be applied or run, or when more than two
rows are waived. An equivalence proof is a miter in ``dv/mutants/equiv/`` that runs the module and
its mutant copy side by side from reset and proves their outputs equal by induction
(``python3 dv/mutants/run.py --equiv ID``). Registers that have no reset in either copy power up
alike, and the mutant's own register powers up at any value.

Rows 5, 11, 19, 29 and 31 were once taken out as
gone, but their statements had only moved, so they were put back at their new lines, and rows 41 to
45, drawn in their place, stay. Row 29 has since left for good, because the target's rework of its
response buffer removed its statement, row 17 left when tx's output hold rewrote its
``must_push`` line, and row 44 left when rx's response ring moved the held beat's record from
flops into the RAM word, which rewrote its ``hold_current`` line. The table stays above 30 rows,
so nothing new was drawn. Rows 46 to 48 were added outside the draw, because each passed every
test of an earlier tree: the ``ACL_ATOMIC_HI`` staging write taking every lane whatever PSTRB, the
guard staging limits without their reset, and the WRAP form check taking a WRAP of any length or
alignment that fits a block. ``csr_map`` and ``bad_bursts`` were written for them, and
``staging_reset`` also catches row 47 through a commit. The table now has 35 rows, 19 of them in
control logic. The state of every row:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Rows
     - State
   * - 3, 7, 8, 9, 13, 16, 22, 24, 25, 26, 32, 33, 36
     - Killed by their own tests in the first run of the table, on the RTL of that time.
   * - all rows
     - Run again on the tree with tx's output hold, before the target's delayed ended flag: every
       row was killed except the two waived and the one proved equivalent, and row 33, whose line
       had moved. After the target change rows 5 and 33 were renumbered and run again, and both
       were killed (``target_random_1`` by the cycle watchdog, ``tx_small_1``).
   * - 5, 11, 19
     - Killed by ``target_random_1`` in the first run and again after they were put back (5 and 11
       by the cycle watchdog), on the RTL before the target's response buffer rework.
   * - 15
     - Killed by ``csr`` in the first run and again on the present RTL.
   * - 1
     - Killed by ``multi`` (the cycle watchdog ends the test), instead of ``sizes``, which it
       survived.
   * - 12
     - Killed by ``acl_deny``: the staging registers stay at their reset values, so the ACL
       never denies. The csr test survived it.
   * - 2, 6, 28
     - Killed by ``csr_rinit`` and ``csr``, which now read ``IRQ_ENABLE`` after reset from random
       state, check ``irq_o`` against ``IRQ_STATUS`` and ``IRQ_ENABLE``, and read back the ACL
       staging registers.
   * - 10, 31
     - Waived. Each drops the reset of a data register (a response unit's last lane, a tag's
       size) that is written at allocation and read only for an allocated unit or tag. Both
       survive their tests from random start state (``target_rinit``, ``complete_random_rinit``).
       No equivalence proof was run.
   * - 37, 39, 40
     - Killed by ``rx_all_1``, ``guard`` and ``complete_random_1``.
   * - 38
     - Survived ``multi``, which never enables a bucket, and is killed by ``slow_partition``
       (the cycle watchdog ends it), which is now its test.
   * - 41, 42, 43
     - Killed by ``csr``, ``rx_all_1`` and ``acl_deny``.
   * - 45
     - Survives ``rx_all_1`` and ``rx_rinit_7``. It drops the reset of the source of a waiting
       frame end, which is read only through its accept flag, and its miter proves it equal to
       the RTL. The miter compares every output of the lane, the ring beat count of a frame end
       among them, and was proved again on the present RTL.
   * - 3, 5, 32, 33, 37, 39
     - Their statements moved with the port fixes, so ``--renumber`` gave them their new lines.
       Run again, they were killed by ``rx_all_1``, ``target_random_1`` (the cycle watchdog),
       ``rx_all_1``, ``tx_small_1``, ``rx_all_1`` (the cycle watchdog) and ``guard``.
   * - all rows
     - Run again with the port fixes: 30 killed, rows 10 and 31 waived and row 45 equivalent.
   * - all rows
     - Run again in ``.ci/run`` on the tree before rows 46 to 48: 29 killed, rows 10 and 31 waived
       and row 45 equivalent.
   * - 46, 47, 48
     - Killed by ``csr_map`` (46 by a write with one lane strobed, 47 by the reads after the
       second reset), ``csr_map`` and ``bad_bursts``, with ``python3 dv/mutants/run.py 46 47 48``.
   * - all rows
     - Run again in the ``.ci/run`` of this tree: 32 killed, rows 10 and 31 waived and row 45
       equivalent.

Gate-level simulation
---------------------

For a release we also simulate the whole-block netlist that ``make synth`` writes
(``build/synth/hsk_top.v``). ``make gate`` runs it after ``make synth`` and outside CI, and
``make synth gate GATE_NODES=1`` repeats every run below on a new tree with one command. The
simulation has zero delay, because the cell models of the PDK are read without their timing, so
the setup slack of the netlist does not matter here. The RAM wrappers are mapped to fakeram7
macros in the netlist, and these get behavioural models in ``dv/gate/fakeram7_models.sv``, written
from the macros' pin lists. A write leaves the read port unchanged, as in the wrapper's own model.
An access with an unknown enable or address makes the read port unknown, and also every word if it
may have been a write.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - What it runs
   * - ``reset_from_x``
     - ``hsk_gate_reset_tb`` with the netlist alone, started from X (four states, no initial
       values). Reset is unknown for 2 cycles and asserted for 16 with the clock running, with the
       inputs idle (no valid, every sink ready). From the release on, for 500 cycles, every valid
       and ready output and ``irq_o`` must be 0 or 1 in every cycle. So must the fields that
       steer a transfer whenever their valid is high (B, the ID, response and last of R, AW and AR
       on the HBM port, WLAST, TKEEP and TLAST, PSLVERR). Data, strobes and PRDATA may stay X.
       The five AXI valids (B and R to the fabric, AW, W and AR to the HBM) must stay low, since no
       request is made. The run then reads all 85 readable registers over APB (every register but
       the write-only ones, with the guard's eight staged windows), and each must answer without
       PSLVERR and with the reset value of the register map. The reads also show that the netlist
       clocks, which the checks on known outputs alone would not.
   * - ``reset_from_random``, ``_2``, ``_3``
     - The same bench started from random values on seeds 7, 8 and 9. The netlist first runs for
       2 cycles out of reset from its random state, so that reset must also stop whatever that
       state started, and then gets the same reset and checks.
   * - ``csr``
     - The top-level ``csr`` test with node 0 as the netlist. After reset every node reads the
       reset values of 13 registers, then the test checks refused writes, PSTRB, the ACL staging
       rows and ``irq_o`` after a DECERR. The testbench's reset checker requires every port of a
       node to stay idle while the node is in reset.
   * - ``csr_from_random``
     - The same test with the netlist started from random values.
   * - ``atomics``
     - The top-level ``atomics`` test on its seed from ``tests.list``, with node 0 as the netlist.
       It sends 120 atomics of every opcode, 30 reads and 30 writes between all three nodes, so the
       netlist starts and serves every access type and the reference model checks every response
       and the final memory.
   * - ``atomics_from_random``
     - The same test with the netlist started from random values.

Nodes are swapped through ``dv/gate/node_tb.f``. It defines the node module of ``hsk_tb`` as
``hsk_gate_node``, which puts the netlist in place of the RTL for the nodes set in
``GATE_NODES`` (one bit per node, 7 by default) and the RTL for the rest. The netlist's modules are
renamed with a ``gate_`` prefix in the build folder so that both can sit in one run. The
netlist knows only the default configuration, and ``hsk_gate_node`` stops at elaboration if the
testbench asks for another one (``HSK_TB_SEQW``). The cover points and bound properties stay on
the RTL nodes. ``make gate`` fails when the netlist or the cell models are missing, when a run
fails or crashes, and when a run passes ``GATE_TIMEOUT`` (3,600 s). ``GATE_TESTS`` picks runs by
name.

Random start values
~~~~~~~~~~~~~~~~~~~

A run marked ``+init=random`` starts every flop of the netlist from a random 0 or 1 and then
simulates in four states, as the runs from X do. The flops are cell models whose state lives in a
sequential table, and the simulator can start those tables from a seed (``tools/`` names the
option). It leaves behavioural memories alone, so the fakeram7 models fill every word and their
read port with random values themselves when they see ``+init=random``. Nothing else starts
random. In a top-level run the RTL nodes beside the netlist start from X, and the testbench starts
as it always does. Because no X is left in the netlist at the start, an output that is still X
after reset in such a run would come from the inputs or the memories alone.

The earlier runs put the netlist into the simulator's two-state mode instead, with random values
from the seed. That mode is a trial in the simulator and runs at its plain pace. On the netlist of
``6a18753`` the reset bench in that mode, cut to 4 reset cycles and 20 checked cycles, had not
reached its second clock cycle after 112 s of CPU (254 s wall) and 6.1 GB, and was stopped to keep
memory free for the other runs on the machine. The whole four-state run of the same bench with
500 checked cycles took 13 to 35 s of CPU and about 2.5 GB, build included, in eight runs from X
and from random values. The time therefore goes to the two-state build and its first cycles, not
to the number of cycles or to the testbench's checks, so shorter runs would not have given a
verdict. ``GATE_RANDOM=two-state`` still selects that mode.

Results
~~~~~~~

On the netlist of commit ``6a18753`` (``make synth``: 1,117,984 cells, of which 223,083 registers,
worst setup slack -155 ps, netlist checksum ``389415b936854937``), with ``GATE_NODES=1`` and the
testbench of ``b977948``, in one ``make gate`` run. It took 34 min of wall time and 1,566 s of CPU,
with a peak of 3.8 GB. The machine carried a load of 60 to 80 runnable jobs on its eight cores at
the time, which inflated the CPU seconds of one run by up to three times and the wall time by up to
four. The first run of each list includes the build of the netlist.

.. list-table::
   :header-rows: 1
   :widths: 24 10 44 10 12

   * - Check
     - Result
     - Notes
     - CPU
     - Wall
   * - ``reset_from_x``
     - pass
     - 14 control outputs X before reset, none in reset or in the 500 cycles after it, AXI valids
       low, 85 registers read their reset values.
     - 26 s
     - 35 s
   * - ``reset_from_random``, ``_2``, ``_3``
     - pass
     - No output X at any time. Before reset 1, 2 and 3 AXI valids were high, so the random state
       was live. After reset the same checks as from X passed.
     - 30, 33, 30 s
     - 47, 57, 45 s
   * - ``atomics``
     - pass
     - 9,117 cycles, 180 responses OKAY. Node 0 answered 61 requests and executed 42 writes and
       atomics and 6 reads at its HBM.
     - 233 s
     - 305 s
   * - ``atomics_from_random``
     - pass
     - The same cycle count and counts as from X.
     - 373 s
     - 479 s
   * - ``csr``
     - pass
     - 10,274 cycles.
     - 373 s
     - 450 s
   * - ``csr_from_random``
     - pass
     - 10,259 cycles. The seed differs from that of ``csr``, so the traffic timing differs.
     - 409 s
     - 526 s

A baseline ``make gate`` from X on the same netlist before the random runs were changed
(``reset_from_x`` and ``atomics`` only) took 5 min 5 s of wall time and 290 s of CPU, with a peak
of 4.1 GB: ``reset_from_x`` passed in 26 s of CPU and ``atomics`` in 219 s (9,117 cycles). An
earlier run of the full list, with the reset bench ending on the ``ID`` read alone, also passed
every check.

Not run on this netlist: all three nodes as the netlist (``GATE_NODES=7``), which puts three
netlists in one simulation and was left out to spare the shared machine's memory; a timed (SDF)
simulation; the routed netlists of ``make pnr``, which are laid out unit by unit and proved equal
to their RTL instead; and the two-state mode to a verdict. The macro models follow the wrapper's
read behaviour, which the macros' LEF and Liberty files do not describe.

Earlier netlists passed the runs from X. On ``e4e0ab4`` (1,061,028 cells) ``reset_from_x`` and
``atomics`` with all three nodes as the netlist passed, and ``smoke`` with node 0 as the netlist
passed when run by hand. On ``84bbbdc`` and ``4262d35`` ``reset_from_x`` and ``atomics`` with node 0
as the netlist passed. The runs from random values on ``84bbbdc`` used the two-state mode and gave
no verdict (``reset_from_random`` hit the 3,600 s limit).
