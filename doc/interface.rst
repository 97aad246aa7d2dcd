Hornshark-SUL interface specification
=====================================

Hornshark-SUL carries AXI loads, stores and atomics from an accelerator's fabric to the HBM of a
peer node over Ethernet, and serves the peers' accesses to local HBM. One instance serves one
Ethernet port and talks to up to 64 peers. Every access is checked twice: the initiator maps it
through its fabric window table, and the target checks it against the windows of its partition
before it reaches HBM. This document gives everything that is seen at the ports and registers. The
microarchitecture is in the design document.

Clock and reset
---------------

The block has one clock, ``clk_i`` (333 MHz in the reference flow), for all ports, and one
active-low asynchronous reset, ``rst_ni``, for all logic including the APB port. While ``rst_ni`` is
low no port accepts a transfer: every ready output (AWREADY, WREADY, ARREADY on the fabric, BREADY
and RREADY on HBM, TREADY on MAC RX, PREADY on APB) and every valid output is low. Reset is released
synchronously to ``clk_i`` by the system.

After reset every table is empty and the link is disabled. Every fabric access gets DECERR until
software writes fabric windows, every remote access is refused by the guard until software commits
guard windows, and nothing is sent or received until software has written the incarnation and set
``CTRL.LINK_EN``. A node that resets is seen by its peers as a node with a newer session (see
Sessions): their requests outstanding to it end with SLVERR by their deadline, and traffic resumes
without software action at the peers.

The first cycle after ``rst_ni`` rises is an ordinary cycle. A transfer offered in it on any port is
handled as in any later cycle (a fabric request then gets DECERR, because the tables are empty).

A reset can fall between a write's AW handshake and its last W beat, and AXI has no way to abandon
an accepted write address. The slave interface of the HBM network at this port must therefore be
reset together with ``rst_ni``, as AXI resets both ends of an interface together. See HBM port for
answers that the network returns after a reset.

Ports
-----

The port structs are type parameters of ``hsk_top`` (``fab_req_t``, ``fab_rsp_t``, ``hbm_req_t``,
``hbm_rsp_t``, ``axis_req_t``, ``axis_rsp_t``, ``apb_req_t``, ``apb_rsp_t``) with defaults in
``hsk_pkg``. Field names follow the AMBA names without the channel prefix.

.. list-table:: Ports of hsk_top
   :header-rows: 1

   * - Port
     - Direction
     - Protocol
     - Notes
   * - ``clk_i``, ``rst_ni``
     - in
     - clock, reset
     - one clock, asynchronous active-low reset
   * - ``fab_req_i``, ``fab_rsp_o``
     - slave
     - AXI4 with AWATOP
     - 1024-bit data, 48-bit address, 8-bit ID, AxUSER[5:0] = partition
   * - ``hbm_req_o``, ``hbm_rsp_i``
     - master
     - AXI5
     - 1024-bit data, 40-bit address, 9-bit ID, AWATOP, AxUSER[11:0] = {source peer, partition}
   * - ``mac_tx_req_o``, ``mac_tx_rsp_i``
     - master
     - AXI4-Stream
     - 1024-bit TDATA, TKEEP, TLAST; TUSER is 0
   * - ``mac_rx_req_i``, ``mac_rx_rsp_o``
     - slave
     - AXI4-Stream
     - 1024-bit TDATA, TKEEP, TLAST, TUSER = bad frame on the last beat
   * - ``apb_req_i``, ``apb_rsp_o``
     - slave
     - APB4
     - 16-bit address, 32-bit data, PSTRB, PPROT
   * - ``irq_o``
     - out
     - level
     - high while an enabled interrupt status bit is set

Fabric port
-----------

The fabric port accepts reads on AR, writes and atomics on AW and W, and answers on R and B. A
request is confined to one naturally aligned 256-byte block. The accepted forms are INCR and WRAP
bursts of any legal length and size, including narrow sizes, and FIXED bursts of one beat. A burst
that crosses a 256-byte block, a FIXED burst longer than one beat, or any other form gets SLVERR.
An atomic (AWATOP not zero) must be one beat of 1 to 32 bytes, aligned to its size (an
AtomicCompare of 2 to 32 bytes to half its size), or it gets SLVERR. AWATOP follows AXI5: AtomicStore and AtomicLoad with the eight operations, AtomicSwap and
AtomicCompare. As AXI5 requires, the fabric must not give an atomic the ID of any outstanding
transaction; its R and B are returned under its AWID. W data is taken in AW order, and W is accepted only for an accepted AW.

The partition is AxUSER[5:0]. The address is mapped through the 64-entry fabric window table: the
lowest-numbered valid entry whose 4 KiB pages include the address gives the peer and the remote
address (remote page plus the offset from the window base). An address that no entry maps gets
DECERR and a fault-log entry.

Each request holds a tag from the read pool (256 tags) or the write pool (128 tags) until its
response has been handshaken. A read takes a read tag, a write or AtomicStore a write tag, and an
atomic that returns data one of each. Such an atomic gives its write tag back once its B has been
handshaken and its read tag once its R has, so a new write can take the write tag while the atomic's
R still waits. Locally failed requests take a tag too, so their responses
keep their place in the AXI ID order. A request takes its tags a few cycles after its handshake (two
at idle). While its pool is empty, up to three more requests that need that pool can be accepted,
and they wait for a tag. Up to 259 requests that take a read tag, or 131 that take a write tag, can
therefore be outstanding at the fabric. Behind them AWREADY and ARREADY both go low, because AW and
AR share one acceptance queue.

Every request granted to the link has an end-to-end deadline. A request that has no response
between ``E2E_TIMEOUT`` and 9/8 of ``E2E_TIMEOUT`` cycles after its grant completes with SLVERR and
a fault-log entry, and a response that arrives later is dropped. The deadline starts at the grant,
so a request that waits in its partition's queue, or a write whose last W beat has not arrived, is
not yet timed.

When a request times out, the generation of its tag stays stale until the late response has arrived
or the session with that peer has restarted. The tag is never used in that generation while it is
stale. It goes on serving requests in its other generations, and is held back from its pool when the
stale one would come round next. A tag that times out again while one of its generations is stale is
held until that one clears. A pool can therefore run short while a peer answers late.

R and B are returned in acceptance order per AXI ID (reads and writes ordered separately, as in
AXI). Order between different IDs is free, and so is order between partitions, even under one ID.
R beats of one burst are never interleaved with beats of another. A B is never returned before the
last W beat of its write. A data-returning atomic gets its B and its R, each in its own channel's ID
order.

Network frames
--------------

Frames are standard Ethernet frames without FCS on the streams: the MAC appends the FCS and pads
short frames on transmit, and strips the FCS on receive, reporting its status in TUSER on the last
beat. Byte k of a frame is ``TDATA[8k+7:8k]`` of its beat. A frame is built of 32-byte slots, four
to a beat. TKEEP marks whole slots on transmit. TVALID never drops between the first and the last
beat of a transmitted frame. The receive path never applies backpressure: TREADY is high whenever
the block is out of reset.

A frame has at most 47 slots (1,504 bytes). Slot 0 holds the 14-byte Ethernet header and the
18-byte link header. The remaining slots hold elements. An element kind of zero ends the elements,
so MAC padding is ignored.

Ethernet header
~~~~~~~~~~~~~~~

Bytes 0 to 5 hold the destination MAC address, 6 to 11 the source MAC address and 12 to 13 the
EtherType (``ETYPE`` register), each in network byte order. Node p's MAC address is the 42-bit MAC
prefix (``MAC_HI``, ``MAC_LO``) followed by the 6-bit peer number p. Frames whose destination or
EtherType is not this node's are dropped, and no counter is kept for them. Note that the link-header
CRC check does not look at the destination or the EtherType, so such a frame is counted in
``CNT_DISC_HDR_CRC`` when its bytes 30 and 31 do not hold the CRC of bytes 0 to 29, as is usual
for a frame of another protocol.

Link header
~~~~~~~~~~~

Bytes 14 to 31 of slot 0 hold the link header. Fields are little-endian; the bit numbers below count
from bit 0 of byte 14 (slot bit 112).

.. list-table:: Link header
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - version
     - 1
   * - 5:4
     - class
     - 0 request, 1 response, 2 control
   * - 11:6
     - src_peer
     - sender's peer number
   * - 17:12
     - dst_peer
     - receiver's peer number
   * - 45:18
     - src_sess
     - sender's session for this receiver: {incarnation[15:0], restart count[11:0]}
   * - 73:46
     - echo_sess
     - the session the sender holds for the receiver
   * - 74
     - echo_valid
     - the sender holds a session for the receiver
   * - 90:75
     - seq
     - sequence number of this frame in its class's stream (0 in control frames)
   * - 92:91
     - req_ack_kind
     - acknowledgement of the receiver's request stream: 0 none, 1 ACK, 2 NAK, 3 BUSY
   * - 108:93
     - req_ack_seq
     - sequence number that the acknowledgement names
   * - 110:109
     - rsp_ack_kind
     - acknowledgement of the receiver's response stream
   * - 126:111
     - rsp_ack_seq
     - sequence number that the acknowledgement names
   * - 127
     - ask
     - the sender's session with the receiver is not up: answer with a frame
   * - 143:128
     - crc
     - CRC-16 of slot 0 bytes 0 to 29

The CRC-16 of a slot uses the polynomial 0x1021 with initial value 0xFFFF, no reflection and no final
XOR (CRC-16/CCITT-FALSE). It is computed over bytes 0 to 29 of the slot in order, most significant
bit of each byte first, and stored in bytes 30 (low byte) and 31 (high byte). The same CRC protects
slot 0 and every element header slot.

Element header
~~~~~~~~~~~~~~

Every element begins with a header slot. Fields are little-endian, bit 0 being bit 0 of the slot's
byte 0.

.. list-table:: Element header
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - kind
     - 0 end, 1 read request, 2 write request, 3 atomic request, 4 read response, 5 write
       response, 6 atomic response
   * - 9:4
     - part
     - partition of the initiator
   * - 16:10
     - wtag
     - initiator's write tag (writes and atomics)
   * - 18:17
     - wgen
     - generation of the write tag
   * - 26:19
     - rtag
     - initiator's read tag (reads and data-returning atomics)
   * - 28:27
     - rgen
     - generation of the read tag
   * - 60:29
     - block
     - remote address bits 39:8 (the 256-byte block)
   * - 68:61
     - first_byte
     - first byte touched within the block
   * - 76:69
     - last_byte
     - last byte touched within the block (inclusive)
   * - 82:77
     - atop
     - AWATOP of an atomic
   * - 85:83
     - asize
     - AWSIZE of an atomic
   * - 87:86
     - status
     - response status: 0 OKAY, 2 SLVERR, 3 DECERR
   * - 239:88
     - reserved
     - 0
   * - 255:240
     - crc
     - CRC-16 of header bytes 0 to 29

The touched slots of a request are the block slots ``first_byte / 32`` to ``last_byte / 32``. The
slots that follow a header are:

.. list-table:: Element bodies
   :header-rows: 1

   * - Element
     - Class
     - Slots after the header
   * - read request
     - request
     - none
   * - write request
     - request
     - a 256-bit byte mask (bit i set when block byte i is written), then the touched data slots
   * - atomic request
     - request
     - a byte mask of the operand bytes, then the touched data slots (operands)
   * - read response
     - response
     - the touched data slots when the status is OKAY, none otherwise
   * - write response
     - response
     - none
   * - atomic response
     - response
     - the touched data slots (the old value) when the status is OKAY and the atomic returns data,
       none otherwise

For an atomic, first_byte is the low byte of its AWADDR and last_byte the last byte of its outbound
data, aligned to AWSIZE. An AtomicCompare whose AWADDR names the upper half of its outbound data
therefore has a first_byte inside the data. The outbound data never leaves one slot, and the
atomic's byte mask covers all of it. An AtomicStore is answered with a write response; the other
atomics are answered with an atomic response.

A data slot carries a whole 32-byte block slot. Responses echo the partition, tags, generations,
first byte and last byte of their request; their block field is zero. For example, a 64-byte write at block offset 0x30
touches bytes 0x30 to 0x6F, so it carries the header, the mask and block slots 1 to 3, five slots in
all; its read twin needs one slot and its read response four.

Streams and acknowledgements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each pair of nodes runs two independent go-back-N streams in each direction, one for the request
class and one for the response class, each with its own 16-bit sequence space. Control frames carry
only slot 0 and are never sequenced or replayed.

A receiver takes a request or response frame whose sequence number equals the next expected value
of its (source, class) stream, and only when the whole frame is good: good FCS, every element CRC
good, no element cut short by the frame's end, and, for request frames, every element able to
reserve its resources at the target. An older frame is a duplicate: it is dropped and acknowledged
again. A newer frame shows a gap: it is dropped and the gap is answered with one NAK. A frame that
ends in any other way is discarded whole, and all its early effects are undone.

Response space is reserved up front, so a response frame whose answers are all for requests that
the receiver still holds tags for is never short of room. A response frame that also carries
answers beyond those (late answers to requests that already ended at their deadline) can find the
receiver's response queue short. It is then overrun: it is not taken, it counts in
``CNT_DISC_REFUSED``, and if it is in order it is answered NAK(expected) at each such arrival. Its
stream decision is otherwise that of a whole frame, so a duplicate is acknowledged again and a gap
is NAKed once.

A request or response frame may hold no elements, when an abandonment dropped its elements after the
frame had opened. It is taken and acknowledged like any other.

Every frame (control frames too) carries one acknowledgement for each class of the receiver's
streams. ACK(n) acknowledges every frame before n. NAK(n) asks for a replay from n. BUSY(n) says that
frame n was refused for lack of resources at the target: the sender replays from n after the
``BUSY_BACKOFF`` interval, and the receiver sends no gap NAK on that stream until frame n arrives
again. Acknowledgements reach the wire within 16 cycles of the end of the frame they answer,
piggybacked on a frame to that peer or in a control frame. Cycles in which MAC TX holds a beat
(TVALID high, TREADY low) are not counted. Acknowledgement fields are used only from
frames with a good link-header CRC, current sessions and good FCS.

A request frame is refused BUSY only when the target cannot reserve what its elements need:
response entries and units, element-queue space, hazard entries, and one of 16 frame slots. A frame
slot is freed once its frame has ended and every element of it has been issued or dropped. So that a source with large frames is not refused forever while smaller
frames from other sources take every freed resource, the target keeps the sources it has refused in
the order of their first refusal, and the oldest one holds a claim. While it does, frames from other
sources may use only the resources beyond what its refused frame needs, one frame slot included, so
that what is freed collects for it. The claim passes to the next waiting source when a frame from the claimant is
accepted, when this node abandons its streams with the claimant, or when no frame from it has been
refused for ``BUSY_BACKOFF`` + ``RTX_TIMEOUT`` cycles since it took the claim or was last refused.
A waiting source also leaves the order when one of its frames is accepted or its streams are
abandoned. The claimant's frame is accepted at its first arrival that begins after everything it
needs and a frame slot are free. The sender replays between 1 and 5/4 ``BUSY_BACKOFF`` intervals
after the BUSY, so this comes at most 5/4 x ``BUSY_BACKOFF`` + 2D + 128 cycles after that point,
where D is the one-way network delay between the two nodes. A BUSY counts as progress against
``RETRY_LIMIT``, and a source that keeps being refused is never marked down. For example, when node
0 sends frames of 32 reads to node 2 while other peers keep node 2's response units nearly full,
node 0 takes the claim at its first refusal if no other source waits, and its frame is accepted
within that bound once node 2 has freed 32 units by sending answers to other peers.

Sequence numbers are compared as serial numbers. A receiver takes a frame equal to its expected
value, treats one 1 to 2\ :sup:`15`-1 ahead as a gap and anything else as a duplicate. A gap is NAKed
once (again only after the expected value has advanced). A sender keeps at most 2\ :sup:`15` frames
outstanding per stream. It takes an ACK(n) only if n lies between its oldest unacknowledged frame and
its next new frame, both included. A NAK(n) or BUSY(n) frees the frames below n under the same check,
and replays from n only if n is below the next new frame.

A sender replays from the named frame on NAK, after the backoff on BUSY, and from the oldest
unacknowledged frame when the stream's retransmit timer expires. The timer runs while the stream has
a sent frame unacknowledged and no replay or BUSY backoff is pending or running, and it starts again
after each replay and at each acknowledgement that frees frames. While the link is enabled, a timer
expires between 1 and 5/4 x ``RTX_TIMEOUT`` cycles after it starts. An acknowledgement that frees
frames, or a BUSY, counts as progress. The stream is replayed at each of its first ``RETRY_LIMIT``
expiries without progress, and the next expiry marks the peer down. For example, when only the
request stream to a silent peer holds frames and ``RETRY_LIMIT`` has its reset value of 8, the peer
is marked down at the ninth expiry and ``CNT_RTX_EXPIRE`` then reads 9.

Session probes (see Sessions) count the same way. The probe that follows ``RETRY_LIMIT`` unanswered
ones marks the peer down, so a request to a peer whose session never comes up ends with SLVERR.

Sessions
~~~~~~~~

A node's session with peer p is {incarnation, restart count}. Software writes a new incarnation,
newer as a 16-bit serial number than the one of the previous boot (incrementing it is enough), before
it sets ``CTRL.LINK_EN``. The restart count (per peer, 12 bits) advances whenever this node abandons
its streams with p. Sessions are compared by incarnation as 16-bit serial numbers and, where the
incarnations are equal, by restart count as 12-bit serial numbers. A source session that differs
from the recorded one and is not older counts as newer.

The restart count for one peer advances at most once per ``RTX_TIMEOUT`` interval. A restart that
comes sooner (a peer down or a restart command) takes effect when that interval has passed since the
previous advance. The network must deliver or drop every frame within 2\ :sup:`20` cycles (3.1 ms at
333 MHz), and ``RTX_TIMEOUT`` must be at least 1,024 cycles. Within a frame's lifetime the count
therefore advances at most 1,024 times, less than half of its serial space, so a frame of an
abandoned session always compares older and is dropped, however many restarts it was held across.

A frame whose source session is older than the one recorded for its sender is stale and dropped. A
newer one means that the peer has abandoned its streams: the receiver records it, restarts its
receive streams from that peer and its own send streams to it at sequence zero, and drops every
response it still holds for that peer, without advancing its own restart count. A frame whose echo
is not this node's current session for the sender (or that has no echo) carries no elements that are
taken and updates nothing but the recorded session. A session is up once the peer's frames echo the
current session. Until then only control frames are sent to that peer, once per retransmit interval
while requests for it wait, and every frame to it has the ask bit set. A frame with a wrong echo, or
one with the ask bit that passes the session checks, is answered with a control frame, at most once
per retransmit interval per peer; without the ask bit a restarted node whose peer has nothing to send
would never see its session echoed. Recording a newer source session resets the receive streams from
that peer and restarts the send streams to it at sequence 0 in one step. It leaves this node's session
with that peer up (its ``SESS_UP`` bit stays set). Only this node's own abandonment (a peer down or a
``PEER_RESTART`` command) takes the session down. The first frame from a peer that this node holds no
session for is taken as a newer session.

A node abandons its streams with peer p when it marks p down, when software writes p into
``PEER_RESTART``, and when it records a newer session from p. Every request to p that was accepted at
the fabric port before the abandonment and has not completed then ends with SLVERR, and none of them
is sent after it:

- a request that has already been sent ends with SLVERR within 1,024 cycles of the abandonment;
- a request still waiting in its partition's queue ends with SLVERR when its turn comes, without
  being sent.

Requests accepted after the abandonment are sent in the new session. A request sent in the abandoned
session can execute at p only before p has recorded the new session, so it never executes after a
request of the new session. For one source and one peer, the writes and atomics that execute are
therefore some first part, in send order, of those accepted before the abandonment, followed by those
accepted after it. The target side drops every response it still holds for p. That covers every
request that it took from p before the abandonment and has not answered, whether the request has
executed, is at HBM or still waits to be issued, so none of them is answered after the abandonment.

When a node resets, its peers see a newer incarnation. With no frame lost, once the reset node has
written its new incarnation and set ``CTRL.LINK_EN``, its sessions with every live peer that has a
request waiting for it, or for which it has a request waiting, are up within 4 x ``RTX_TIMEOUT``
cycles, with no software action at the peers.

HBM port
--------

A peer's read is issued to HBM as soon as its element header has checked and the guard has passed
it, before its frame ends, unless an older write or atomic from the same source that overlaps one of
its 64-byte lines is still held or outstanding; then it waits for that write's B. If the frame is
later discarded, the read's data is dropped and it is not answered. Writes and atomics are issued only
after their frame has been accepted, in frame order per source.

All writes from one source peer use HBM ID {3'b000, source}, atomics use {3'b010, source}, and reads
use {1'b1, response unit}. No two reads outstanding at HBM share an ID, so the HBM network may return
reads in any order and may hold a read of an ID until an earlier one has returned. An atomic waits until its source has no write outstanding, and later writes
from that source wait for the atomic's B. Every HBM request has AxUSER = {source peer, partition} and
burst INCR. Reads and writes have size 128 bytes and one or two beats covering the lines the access
touches, and writes carry byte strobes for exactly the touched bytes. An atomic is one beat with the
fabric's AWATOP and AWSIZE, at the relocated block plus its first_byte.

An access that HBM answers with SLVERR or DECERR is answered to its initiator with that status
(status field 2 or 3 in the response element), and nothing is logged.

The HBM network must provide ordered write observation for writes of one ID (the AXI5
Ordered_Write_Observation property): the block relies on it for writes from one initiator to take
effect in send order.

The slave interface of the HBM network at this port is reset with the block (see Clock and reset),
but the network may still return R beats and Bs for requests that the block issued before the reset.
The block takes every R beat and B whose ID has nothing outstanding and drops it. Its only effect is a
count in ``HBM_STRAY``. That covers a read ID whose unit has no read in flight, a write ID whose
source has no write awaiting its B, an atomic ID whose source has no atomic awaiting that response,
an R beat with a write ID and a B with a read ID. The block cannot tell such an answer from the
answer to a new request that reuses its ID. Software must therefore not set ``CTRL.LINK_EN`` after a
reset until the HBM network will return nothing more for requests issued before it.

Guard
-----

The target checks every access against its partition's eight guard windows. An access is allowed
when it lies wholly inside one valid window (its first and last byte pages between base and limit,
inclusive) whose permission bit for the access kind (read, write, atomic) is set. The HBM address is
the window's relocation page plus the offset from its base. A refused access is answered with SLVERR
and logged (partition, source peer, remote address) when its frame is accepted, and it never reaches
HBM.

Software changes a partition's windows through a staging row and ``GUARD_COMMIT`` (see Guard
windows). The new row takes effect at a request frame boundary of the guard's lookups. That boundary
can trail the frames at the port while elements of earlier frames still wait for their lookups.
Every frame is checked against one row, old or new.

Shaping
-------

Each partition's requests pass the source ACL (partition by peer, with read, write and atomic bits)
and a token bucket before they are sent. A denied request completes with SLVERR and a fault-log
entry. The bytes moved by a request, which the bucket and the deficit round-robin both count, are its
charge: the wire bytes of its request element and of its expected response element, plus an allowance
of 140 bytes for each. The allowance covers the 56 bytes of framing of a frame of its own (slot 0,
FCS, preamble and inter-frame gap) and an 84-byte acknowledgement frame. A read of 256 bytes is
therefore charged 32 + 140 + 288 + 140 = 600 bytes, and a write of 256 bytes 320 + 140 + 32 + 140 =
632 bytes.

The shaping target holds for backlogged partitions whose rates sum to at most the link rate, with
mixed reads and writes. A write-only load is bounded by the 128 write tags at the round trip: at the
pod's 2.5 µs round trip it carries about 54 charged bytes per cycle, so it cannot reach the line
rate, and the accuracy target does not apply above that.

Throughput
----------

The link carries 200 Gb/s, which is 75 bytes a cycle at 333 MHz. On top of its stream bytes every
frame takes 24 bytes of wire time (8 of preamble, 4 of FCS and 12 of inter-frame gap), and a frame
shorter than 60 stream bytes is padded to 60. The table gives the rate that the wire allows when two
nodes read from each other, or write to each other, at the same rate with every access of one size.
Each direction then carries one node's request frames and the other node's response frames.

We count a backlogged link, on which every frame holds as many elements of its class as its 46
element slots take. An element never spans two frames and a frame never mixes classes. With two
nodes every frame goes to the one peer, so acknowledgements ride in slot 0 and no control frame is
needed. Because both nodes send at the same rate, each direction carries, per access, a share of a
full request frame (its wire bytes divided by the requests it holds) and a share of a full response
frame. The rate in accesses a cycle is 75 bytes divided by that cost, and the figure is that rate
times the access size, counted at each node's fabric port.

For example, with 32-byte reads a request frame holds 46 read requests in 1,528 wire bytes (33.2
bytes each) and a response frame holds 23 two-slot responses in 1,528 bytes (66.4 bytes each). A
read costs 99.7 wire bytes per direction, so the link carries 75 / 99.7 = 0.753 reads a cycle, which
is 24.1 bytes a cycle per node.

.. list-table:: Rate allowed by the wire, both directions loaded, and measured
   :header-rows: 1

   * - Access
     - Request slots, per frame
     - Response slots, per frame
     - Wire bytes per access
     - Accesses a cycle
     - Bytes a cycle per node
     - Gb/s per node
     - Measured, bytes a cycle at nodes 0 and 1
   * - 32-byte read
     - 1, 46
     - 2, 23
     - 99.7
     - 0.753
     - 24.1
     - 64.2
     - 15.2 and 15.6
   * - 64-byte read
     - 1, 46
     - 3, 15
     - 133.0
     - 0.564
     - 36.1
     - 96.3
     - 29.4 and 28.0
   * - 224-byte read
     - 1, 46
     - 8, 5
     - 300.4
     - 0.250
     - 55.9
     - 149.1
     - 48.7 and 48.7
   * - 256-byte read
     - 1, 46
     - 9, 5
     - 332.4
     - 0.226
     - 57.8
     - 154.0
     - 50.2 and 50.5
   * - 32-byte write
     - 3, 15
     - 1, 46
     - 133.0
     - 0.564
     - 18.0
     - 48.1
     - 14.5 and 14.5
   * - 64-byte write
     - 4, 11
     - 1, 46
     - 166.3
     - 0.451
     - 28.9
     - 77.0
     - 25.5 and 25.9
   * - 224-byte write
     - 9, 5
     - 1, 46
     - 332.4
     - 0.226
     - 50.5
     - 134.8
     - 47.5 and 47.5
   * - 256-byte write
     - 10, 4
     - 1, 46
     - 367.2
     - 0.204
     - 52.3
     - 139.4
     - 49.3 and 50.9

A node should carry at least 90% of the wire's rate in each row. The measured column is the data
of the accesses completed in a 1,500-cycle window, per cycle, at the fabric ports of nodes 0 and 1
in ``throughput`` (``make test``, seed 82), on the RTL of commit 3b76707, which gave the same
figures as that of 890ddc3. Every row but the 224-byte and 256-byte writes is below 90%.

These rates need full frames. A frame keeps taking requests (or responses) for its peer while one
is ready and fits in its 46 element slots, and it never waits for one that is not ready yet. For
example, with 256-byte writes waiting for one peer, every request frame to it carries four writes.
When requests and responses both wait for the link, each class gets at least half of its bytes,
counted over a few frames, and control frames count with responses. For example, a node that
writes 256 bytes to a peer while the peer reads 256 bytes from it sends request and response
frames in about equal shares.

Accesses are aligned to their size, and a 224-byte access covers block bytes 32 to 255 (seven
slots). Partial beats do not lower these rates. A frame of n stream bytes takes n / 128 beats,
rounded up, on the 1024-bit stream but (n + 24) / 75 cycles on the wire, and the wire time is always
the longer (12 beats against 20.4 cycles for a full frame, one beat against 1.12 cycles for a
control frame). The fabric takes one request a cycle, which is more than any row needs.

When one node reads and the other only answers, the response direction sets the rate. Full response
frames of 32-byte reads carry 1.13 answers a cycle, so the fabric's one request a cycle is the limit,
and with 256-byte reads the full response frames are (see the table below). Note that
a node keeps at most 256 reads outstanding, so one read a cycle also needs every read answered within
256 cycles of its acceptance, queueing included.

.. list-table:: One node reading from another, allowed and measured
   :header-rows: 1

   * - Access
     - Limit
     - Bytes a cycle
     - Measured, bytes a cycle
   * - 32-byte read
     - one request a cycle at the fabric
     - 32.0
     - 28.9 (``one_way_reads``, seed 110)
   * - 256-byte read
     - full response frames
     - 64.2
     - 63.0 (``one_way_reads_256``, seed 111)

Both were measured with ``make test`` over a 2,500-cycle window on the RTL of commit 3b76707, which
gave the same figures as that of 890ddc3.

Where requests meet
-------------------

.. list-table:: Outcome of requests that meet on one address or resource
   :header-rows: 1

   * - Case
     - Outcome
   * - Two requests with the same AXI ID, same channel
     - responses in acceptance order
   * - Read and write with the same AXI ID
     - free (separate channels)
   * - Write, then read of an overlapping byte, same initiator (node and partition), same peer
     - the read returns the write's data
   * - Read, then write of an overlapping byte, same initiator
     - free: the write may pass the read
   * - Two writes from one initiator to one peer
     - executed once each, in send order
   * - Atomic and write from one initiator to one peer
     - executed in send order
   * - Accesses from different initiators (other partition or other node) to the same bytes
     - order free; each access is executed whole (a 1024-bit HBM beat is not split)
   * - Requests from different partitions for the same tags
     - a partition at its tag cap waits at the channel; the fabric keeps each partition within its
       caps, so one partition never blocks another's requests

Errors
------

.. list-table:: Errors
   :header-rows: 1

   * - Case
     - Outcome
   * - Unmapped fabric address
     - DECERR, fault log
   * - Burst crossing a 256-byte block, FIXED longer than one beat, bad atomic
     - SLVERR
   * - ACL denies
     - SLVERR, fault log
   * - Guard denies
     - SLVERR at the initiator, fault log at the target
   * - No target resources
     - frame refused BUSY and replayed after the backoff
   * - Bad FCS, truncation, element CRC error
     - frame discarded, early effects undone, replayed after NAK or timer
   * - Lost frame or acknowledgement
     - NAK on the next gap, or retransmit timer
   * - Peer down
     - streams abandoned (see Sessions), requests to it accepted before end with SLVERR, new
       requests to it complete with SLVERR while it stays down, responses to it dropped
   * - Peer reset, peer restart or ``PEER_RESTART`` write
     - streams abandoned and restarted at zero (see Sessions), requests to that peer accepted before
       end with SLVERR
   * - Stale session or stale echo
     - frame dropped
   * - End-to-end deadline passes
     - SLVERR; a late response is dropped

A request that ends with SLVERR after it left the node may or may not have executed. Every other
request executes exactly once.

.. include:: registers.rst
