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
   * - HBM model
     - AXI5 slave over a sparse byte memory. Random ready on AW, W and AR, random latency per
       request, and responses reordered across IDs but kept in order per ID. It executes
       AtomicStore and AtomicLoad (ADD, CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN), AtomicSwap and
       AtomicCompare, little-endian. It checks WLAST and that no strobe lies outside a beat's
       lanes. Unwritten bytes read as a fixed function of node and address.
   * - MAC transmit
     - Paces TREADY at 200 Gb/s (75 bytes a cycle) and charges 24 bytes of FCS, preamble and gap
       per frame. It pads short frames to 60 bytes with zeros and hands whole frames to the
       switch. It flags TVALID falling inside a frame, a beat that changes while not accepted, and
       TKEEP that is partial before TLAST or not contiguous.
   * - MAC receive
     - Delivers frames as beats, paced at 200 Gb/s, with TUSER set on the last beat of a bad
       frame. It can insert bubbles inside a frame. It flags TREADY low at any edge after reset.
   * - Switch
     - Store and forward, routed by destination MAC, one FIFO per output. Knobs for drop,
       corruption (one byte flipped, bad FCS), truncation (bad FCS), random delay and an extra
       delay for frames that carry acknowledgements are all off by default.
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

#. A burst that crosses a 256-byte block, or a FIXED burst longer than one beat, is SLVERR.
#. The fabric window table decides the peer and remote address (lowest index wins). A miss is
   DECERR, which the model also expects in the node's fault log.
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

Every HBM access is checked as it is accepted. Its AxUSER names the source peer and partition, and
the whole access must lie inside a relocated guard window of that partition that permits its kind.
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
       FAULT_POP, a PSTRB write, then the smoke traffic.
     - Register map.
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
     - Idle node pair, one read and then one write.
     - Idle latency targets (below).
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
   * - fcs_to_hbm_aw_cycles
     - the last beat (good FCS) of the write's frame at node 1
     - AWVALID at node 1's HBM port
     - 4

Running
-------

Tests are listed in ``dv/tests/tests.list``, one a line, as ``name seed plusargs``. The testbench
file list is ``dv/tb.f`` and the top module is ``hsk_tb``. ``+test=NAME`` selects the program and
``+init=random`` marks a run whose design state starts random. The simulator and its options are
described in ``tools/``.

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
   * - ``+count``, ``+hot_bytes``
     - 1000, 8192
     - requests of the random test, hot area size

Not yet covered
---------------

The switch faults, resets of one node in mid-traffic, sequence wrap, window revocation in flight,
end-to-end timeouts with late responses, shaping accuracy and loaded latency have no test yet. The
switch knobs are in place for them.
