Registers
---------

Software reaches the block through APB4 with 32-bit registers at byte offsets in ``PADDR[15:0]``.
``PADDR[1:0]`` and PPROT are ignored. Every transfer completes with no wait states: PREADY is high
whenever ``rst_ni`` has been high for at least one clock edge, and no transfer completes while it is
low. A C header with the offsets, fields and fault codes is delivered with the block
(``sw/hsk_regs.h``).

A write updates only the byte lanes whose PSTRB bit is set. For command registers (``WIN_COMMIT``,
``FAULT_POP``, the write side of ``GUARD_COMMIT``, ``IRQ_STATUS``, ``ACL_COMMIT``,
``BUCKET_COMMIT``, ``TAG_CAP_COMMIT`` and ``PEER_RESTART``) a lane without its strobe is taken as zero. Bits that no field defines read as zero and ignore writes. The transfer answers
PSLVERR, and has no effect, for an offset not in the table below, a write to an RO register, and a
read of a WO register.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x48534B01
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``LINK_EN``: frames are sent and received
   * - 0x008
     - ``OWN_PEER``
     - RW
     - 0
     - [5:0] this node's peer number
   * - 0x00C
     - ``MAC_LO``
     - RW
     - 0
     - [31:6] MAC prefix bits 31:6
   * - 0x010
     - ``MAC_HI``
     - RW
     - 0x00000200
     - [15:0] MAC prefix bits 47:32
   * - 0x014
     - ``ETYPE``
     - RW
     - 0x000088B5
     - [15:0] EtherType of link frames
   * - 0x018
     - ``INCARNATION``
     - RW
     - 0
     - [15:0] incarnation of this boot
   * - 0x01C
     - ``RTX_TIMEOUT``
     - RW
     - 2048
     - [23:0] retransmit and session probe interval, in cycles
   * - 0x020
     - ``RETRY_LIMIT``
     - RW
     - 8
     - [3:0] timer expiries without progress before a peer is marked down
   * - 0x024
     - ``BUSY_BACKOFF``
     - RW
     - 256
     - [23:0] wait after BUSY before the replay, in cycles
   * - 0x028
     - ``E2E_TIMEOUT``
     - RW
     - 1048576
     - [23:0] end-to-end deadline from the grant, in cycles (0 turns the deadline off)
   * - 0x030
     - ``PEER_RESTART``
     - WO
     - none
     - [5:0] peer: abandons both streams with that peer
   * - 0x040
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] ``FAULT``: the fault log holds entries, [1] ``OVERFLOW``: a fault was dropped
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [1:0] enables of the ``IRQ_STATUS`` bits
   * - 0x050
     - ``FAULT_STATUS``
     - RO
     - 0
     - [7:0] entries held (0 to 16), [31:16] overflow count
   * - 0x054
     - ``FAULT_INFO``
     - RO
     - 0
     - oldest entry: [31] valid, [27:24] code, [21:16] peer, [13:8] partition
   * - 0x058
     - ``FAULT_ADDR_LO``
     - RO
     - 0
     - oldest entry address [31:0]
   * - 0x05C
     - ``FAULT_ADDR_HI``
     - RO
     - 0
     - [15:0] oldest entry address [47:32]
   * - 0x060
     - ``FAULT_POP``
     - WO
     - none
     - any write drops the oldest entry
   * - 0x080
     - ``WIN_BASE_LO``
     - RW
     - 0
     - [31:12] staged fabric window base, address bits 31:12
   * - 0x084
     - ``WIN_BASE_HI``
     - RW
     - 0
     - [15:0] staged base, address bits 47:32
   * - 0x088
     - ``WIN_LIMIT_LO``
     - RW
     - 0
     - [31:12] staged last 4 KiB page (inclusive), address bits 31:12
   * - 0x08C
     - ``WIN_LIMIT_HI``
     - RW
     - 0
     - [15:0] staged limit, address bits 47:32
   * - 0x090
     - ``WIN_REMOTE_LO``
     - RW
     - 0
     - [31:12] staged remote address of the base, bits 31:12
   * - 0x094
     - ``WIN_REMOTE_HI``
     - RW
     - 0
     - [7:0] staged remote address, bits 39:32
   * - 0x098
     - ``WIN_COMMIT``
     - WO
     - none
     - [5:0] entry, [13:8] peer, [16] valid: writes the staged window into that entry
   * - 0x100 + 16w
     - ``GUARD_BASE(w)``
     - RW
     - 0
     - [27:0] staged guard window w (0 to 7) base page, address bits 39:12
   * - 0x104 + 16w
     - ``GUARD_LIMIT(w)``
     - RW
     - 0
     - [27:0] last page of window w (inclusive)
   * - 0x108 + 16w
     - ``GUARD_RELOC(w)``
     - RW
     - 0
     - [27:0] relocated page of the base of window w
   * - 0x10C + 16w
     - ``GUARD_CTRL(w)``
     - RW
     - 0
     - [0] valid, [1] read, [2] write, [3] atomic
   * - 0x180
     - ``GUARD_COMMIT``
     - RW
     - 0
     - write: [5:0] partition. Read: [0] ``BUSY``, [13:8] last partition written
   * - 0x200
     - ``SESS_UP_LO``
     - RO
     - 0
     - bit p: session with peer p is up, peers 31 to 0
   * - 0x204
     - ``SESS_UP_HI``
     - RO
     - 0
     - bit p - 32: session with peer p is up, peers 63 to 32
   * - 0x300
     - ``ACL_READ_LO``
     - RW
     - 0xFFFFFFFF
     - staged read permission, bit p for peer p, peers 31 to 0
   * - 0x304
     - ``ACL_READ_HI``
     - RW
     - 0xFFFFFFFF
     - staged read permission, bit p - 32 for peer p, peers 63 to 32
   * - 0x308
     - ``ACL_WRITE_LO``
     - RW
     - 0xFFFFFFFF
     - staged write permission, peers 31 to 0
   * - 0x30C
     - ``ACL_WRITE_HI``
     - RW
     - 0xFFFFFFFF
     - staged write permission, peers 63 to 32
   * - 0x310
     - ``ACL_ATOMIC_LO``
     - RW
     - 0xFFFFFFFF
     - staged atomic permission, peers 31 to 0
   * - 0x314
     - ``ACL_ATOMIC_HI``
     - RW
     - 0xFFFFFFFF
     - staged atomic permission, peers 63 to 32
   * - 0x318
     - ``ACL_COMMIT``
     - WO
     - none
     - [5:0] partition: writes the staged row into that partition's ACL
   * - 0x340
     - ``BUCKET_RATE``
     - RW
     - 0x00FFFFFF
     - [23:0] staged rate in bytes per cycle, 8 integer and 16 fractional bits
   * - 0x344
     - ``BUCKET_BURST``
     - RW
     - 65536
     - [16:0] staged burst in bytes, read back as written (a value above 65,536 acts as 65,536)
   * - 0x348
     - ``DRR_QUANTUM``
     - RW
     - 640
     - [11:0] staged deficit round-robin quantum in bytes
   * - 0x34C
     - ``BUCKET_COMMIT``
     - WO
     - none
     - [5:0] partition, [16] enable: writes the staged rate, burst and quantum
   * - 0x380
     - ``TAG_CAP_RD``
     - RW
     - 256
     - [8:0] staged read tag cap
   * - 0x384
     - ``TAG_CAP_WR``
     - RW
     - 128
     - [7:0] staged write tag cap
   * - 0x388
     - ``TAG_CAP_COMMIT``
     - WO
     - none
     - [5:0] partition: writes the staged caps
   * - 0x400
     - ``CNT_PEER_SEL``
     - RW
     - 0
     - [5:0] peer whose counters the ``CNT_PEER`` registers show
   * - 0x404
     - ``CNT_CLEAR``
     - WO
     - none
     - any write clears every counter
   * - 0x410
     - ``CNT_RTX_EXPIRE``
     - RO
     - 0
     - [15:0] retransmit timer expiries for the selected peer
   * - 0x414
     - ``CNT_NAK_RX``
     - RO
     - 0
     - [15:0] frames received from the selected peer with a NAK
   * - 0x418
     - ``CNT_BUSY_RX``
     - RO
     - 0
     - [15:0] frames received from the selected peer with a BUSY
   * - 0x41C
     - ``CNT_REPLAY``
     - RO
     - 0
     - [15:0] frames replayed to the selected peer
   * - 0x420
     - ``CNT_NAK_TX``
     - RO
     - 0
     - [15:0] frames sent to the selected peer with a NAK
   * - 0x424
     - ``CNT_BUSY_TX``
     - RO
     - 0
     - [15:0] frames sent to the selected peer with a BUSY
   * - 0x440
     - ``CNT_DISC_FCS``
     - RO
     - 0
     - frames discarded for a bad FCS
   * - 0x444
     - ``CNT_DISC_HDR_CRC``
     - RO
     - 0
     - frames discarded for a bad link header CRC
   * - 0x448
     - ``CNT_DISC_ELEM_CRC``
     - RO
     - 0
     - frames discarded for a bad element CRC
   * - 0x44C
     - ``CNT_DISC_TRUNC``
     - RO
     - 0
     - frames discarded as truncated
   * - 0x450
     - ``CNT_DISC_SEQ_GAP``
     - RO
     - 0
     - frames discarded for a sequence gap
   * - 0x454
     - ``CNT_DISC_DUP``
     - RO
     - 0
     - frames discarded as duplicates
   * - 0x458
     - ``CNT_DISC_REFUSED``
     - RO
     - 0
     - request frames refused for want of a reservation, and in-order response frames that found
       the response queue or ring short
   * - 0x45C
     - ``CNT_DISC_SESSION``
     - RO
     - 0
     - frames discarded for their session
   * - 0x460
     - ``HBM_STRAY``
     - RO
     - 0
     - HBM R beats and Bs that matched nothing outstanding

Configuration
~~~~~~~~~~~~~

Node p's MAC address is the 42-bit prefix ``{MAC_HI[15:0], MAC_LO[31:6]}`` followed by the peer
number p. The reset prefix, 02:00:00:00:00 and two more bits, is a locally administered address.
``MAC_LO[5:0]`` always reads zero. Software writes ``INCARNATION`` with a value newer than the one
of the previous boot before it sets ``LINK_EN``. The timer registers are read by the units
continuously, so a new value applies from the next cycle on. For a request granted before
``E2E_TIMEOUT`` is changed to a value other than zero, the deadline can then fall at any time up to
9/8 of the new value after the change.

Fabric windows
~~~~~~~~~~~~~~

The fabric window table has 64 entries, all invalid after reset. An entry maps a fabric address to
a peer when ``base <= addr[47:12] <= limit``, and the lowest-numbered matching entry wins. The remote
address is ``remote + (addr - base)`` at byte granularity within the window. To set entry 5 to map
0x40_0000_0000 to 0x40_0000_FFFF onto peer 9 at remote address 0x10_0000, software writes:

.. list-table:: Example window commit
   :header-rows: 1

   * - Register
     - Value
   * - ``WIN_BASE_LO``, ``WIN_BASE_HI``
     - 0x00000000, 0x00000040
   * - ``WIN_LIMIT_LO``, ``WIN_LIMIT_HI``
     - 0x0000F000, 0x00000040
   * - ``WIN_REMOTE_LO``, ``WIN_REMOTE_HI``
     - 0x00100000, 0x00000000
   * - ``WIN_COMMIT``
     - 0x00010905

The entry is written in the cycle after the ``WIN_COMMIT`` write, and every fabric request accepted
after that cycle is mapped by it. A request accepted in the cycle of the entry write or earlier may
be mapped by the old or the new entry. Writing ``WIN_COMMIT`` with bit 16 clear invalidates the entry.
The staging registers keep their values, so the next commit only needs the fields that change.

Guard windows
~~~~~~~~~~~~~

Each partition has eight guard windows, all invalid after reset, so every remote access is refused
until software commits windows. An access is allowed when its first and last byte both lie in pages
``base`` to ``limit`` of one valid window whose permission bit for the access kind is set. Its HBM
address is ``reloc + (address - base)``.

Software writes all eight windows of the staging row and then the partition number into
``GUARD_COMMIT``. The row replaces that partition's windows at a request frame boundary of the
guard's lookups (see Guard). ``GUARD_COMMIT.BUSY`` reads 1 from the cycle after the commit write
until the new row is in force and every access checked under the old row has been answered by HBM.
A frame that begins to arrive before BUSY reads 0 may be checked against either the old or the new
row. Software must wait for BUSY to read 0 before it gives memory removed from a window to anyone
else.

Source ACL
~~~~~~~~~~

Every request that a fabric window maps is checked against its partition's source ACL, one bit
per peer for each of reads, writes and atomics (any nonzero AWATOP counts as an atomic). A denied
request completes at the fabric with SLVERR (all beats of a read, or the B of a write, and both for
an atomic that returns data), its W data is taken and discarded, it is never sent, and it leaves a
fault log entry. DECERR and an unsupported burst are reported instead when they apply.

After reset no partition has a row and every access is allowed. Software writes the six staging
registers and then the partition number into ``ACL_COMMIT``, which replaces the whole row of that
partition. From then on the row alone decides, and committing an all-ones row allows everything
again. The staging registers reset to all ones and keep their values after a commit. A request
accepted at the fabric in any cycle after the ``ACL_COMMIT`` access is checked against the new
row. A request accepted in that cycle or earlier may be checked against the old or the new row.

For example, to let partition 12 read from every peer and write only to peers 3 and 40, with no
atomics, software writes 0xFFFFFFFF to both ``ACL_READ`` registers, 0x00000008 to ``ACL_WRITE_LO``,
0x00000100 to ``ACL_WRITE_HI``, zero to both ``ACL_ATOMIC`` registers and then 12 to
``ACL_COMMIT``.

Token buckets and deficit round-robin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each partition has a token bucket and a deficit round-robin quantum. A request costs its charge,
which is 32 bytes for every wire slot of its request and expected response element plus 280 bytes
(see Shaping). A partition is granted a request only when its bucket holds at least the charge.
The bucket gains ``rate`` every cycle, loses the charge at each grant, never holds more than
``burst`` and never goes negative. Over any interval of n cycles a partition with an enabled bucket
is therefore granted at most burst + rate x n bytes of charge. The deficit round-robin among
eligible partitions counts the same charges and gives each partition its quantum per round.

Software writes ``BUCKET_RATE``, ``BUCKET_BURST`` and ``DRR_QUANTUM`` and then ``BUCKET_COMMIT``
with the partition and the enable bit. All four settings of that partition change together. A
commit with the enable clear turns the bucket off, and the partition is then limited by the
deficit round-robin alone. A new burst smaller than the bucket's content cuts the content at once.
The bucket content itself is not reset by a commit.

After reset every bucket is disabled and full, and every quantum is 640 bytes, so no partition is
rate limited until software commits its settings. For example, 1.5 bytes per cycle (500 MB/s of
charge at 333 MHz) with a 4 KiB burst is a rate of 0x018000 and a burst of 4096.

A burst smaller than a request's charge (632 bytes at most), a zero rate or a zero quantum stops
the partition. Its requests wait in the queue and hold their tags. The shaping accuracy of the
specification holds for rates whose sum is at most the link rate.

Tag caps
~~~~~~~~

Each partition may hold at most ``TAG_CAP_RD`` of the 256 read tags and ``TAG_CAP_WR`` of the 128
write tags. A read takes a read tag, a write or AtomicStore a write tag, and any other atomic one
of each, including requests that fail at the fabric. A tag is held until its response has been
returned. Software writes both staging registers and then the partition number into
``TAG_CAP_COMMIT``. An AR or AW offered in the cycle of the ``TAG_CAP_COMMIT`` access or in the next
one may be checked against the old or the new caps, and from the second cycle after the access the
new caps apply. After reset every cap is the whole pool, so one partition alone gets the full
throughput. Software sets the shares, keeping the sum of the caps of each pool within the pool so
that no partition can be starved of tags by another.

Caps are applied at the AW and AR handshakes. A partition's requests count against its caps from
the handshake until their tags are returned, so AWREADY or ARREADY stays low for a request whose
partition is at its cap in a pool it needs, until one of that partition's tags comes back. For
example, with a read cap of 2, a third AR from the partition is accepted only after the R of one
of the first two has completed. A data-returning atomic and an AR of the same partition in one
cycle both need a read tag, and when the partition has room for only one, the atomic is accepted
and the AR waits. READY therefore depends on the partition in AxUSER, through one registered bit
per partition and pool.

A request held at its cap holds only its own channel, and requests of other partitions on the other
channel go on. Behind it on the same channel the fabric cannot present another request, so the
fabric should keep each partition within its caps: at most ``TAG_CAP_RD`` reads and data-returning
atomics, and at most ``TAG_CAP_WR`` writes and atomics, outstanding per partition. A cap of zero
holds the partition's next request on its channel for good.

Link counters
~~~~~~~~~~~~~

The counters report link events. Each one counts up by one for every event and stops at its
largest value. The per-peer counters are 16 bits wide and there is a set of six for each of the 64
peers. Software writes the peer number into ``CNT_PEER_SEL`` and then reads that peer's set at
0x410 to 0x424. A read in the transfer that follows the ``CNT_PEER_SEL`` write already shows the
new peer. The per-node counters at 0x440 to 0x460 are 32 bits wide.

.. list-table:: Counted events
   :header-rows: 1

   * - Register
     - Counted when
   * - ``CNT_RTX_EXPIRE``
     - the retransmit timer of the peer expires
   * - ``CNT_NAK_RX``, ``CNT_BUSY_RX``
     - a frame from the peer carries a NAK (or a BUSY) in either acknowledgement field, counted once
       a frame
   * - ``CNT_REPLAY``
     - a frame to the peer is sent again by a replay
   * - ``CNT_NAK_TX``, ``CNT_BUSY_TX``
     - this node sends the peer a frame with a NAK (or a BUSY) in either acknowledgement field,
       counted once a frame
   * - ``CNT_DISC_*``
     - a received frame is discarded for that reason (one reason per frame). A frame cut inside an
       element header counts under either ``CNT_DISC_TRUNC`` or ``CNT_DISC_ELEM_CRC``.
   * - ``HBM_STRAY``
     - an R beat or a B arrives on the HBM port with nothing outstanding that matches it (a stray R
       beat and a stray B in one cycle count two)

A count can be read at most four cycles after the unit reports the event. A write to
``CNT_CLEAR`` clears the counters of all peers and the per-node counters. Events reported before its
access cycle are cleared with them, and events from the access cycle on are counted from zero.
Reset also clears the counters.

For example, to read how often frames to peer 9 were replayed, software writes 9 to
``CNT_PEER_SEL`` and reads ``CNT_REPLAY``.

Restart command
~~~~~~~~~~~~~~~

A write of peer number p to ``PEER_RESTART`` abandons both streams with peer p, as a peer-down
does. Every request to p that was accepted at the fabric before the abandonment and has not
completed ends with SLVERR, and requests accepted after it are sent in a new session. The command
reaches tx in the cycle after the access. A node advances its restart count for one peer at most
once per ``RTX_TIMEOUT`` interval, so the abandonment for a command that comes sooner waits until
that interval has passed.

Fault log and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

The fault log holds up to 16 entries, oldest first. ``FAULT_INFO``, ``FAULT_ADDR_LO`` and
``FAULT_ADDR_HI`` show the oldest entry and read zero when the log is empty. A write to
``FAULT_POP`` drops it (a pop of an empty log does nothing). When reports arrive in one cycle they
are stored in the order ingress, shaper, guard, complete, tx while room remains, and an entry popped
in the same cycle counts as room. A report that does not fit is dropped, counted in
``FAULT_STATUS[31:16]`` (saturating at 65,535), and sets ``IRQ_STATUS.OVERFLOW``.

.. list-table:: Fault codes
   :header-rows: 1

   * - Code
     - Fault
   * - 1
     - DECERR at the fabric (unmapped address)
   * - 2
     - ACL denial
   * - 3
     - guard violation
   * - 4
     - end-to-end timeout
   * - 5
     - peer marked down
   * - 6
     - session restart

A DECERR entry carries the initiating partition and the fabric address, with peer 0. An ACL
denial carries the initiating partition, the peer that the window maps to, and the remote address
of the first byte of the access. A guard violation carries the partition, the source peer and the
remote address of the refused access. A timeout carries the partition and the peer of the request,
with address 0. A peer-down or session-restart entry carries the peer, with partition and address 0.

``IRQ_STATUS.FAULT`` is set in every cycle in which the log holds an entry. Writing 1 clears it only
when the log is empty, so software drains the log and then clears the bit once. ``OVERFLOW`` is
cleared by writing 1. ``irq_o`` is high while a status bit and its enable in ``IRQ_ENABLE`` are
both set.

All registers return to their reset values when ``rst_ni`` is asserted, and the fault log is
emptied.
