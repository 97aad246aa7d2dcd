hsk_csr
~~~~~~~

The CSR unit is the APB4 slave. It holds the global configuration, the staging registers for the
fabric window table, the guard table, the source ACL, the token buckets and the tag caps, the link
counters, the restart command, the fault log and the interrupt. The register map itself is in the
interface specification.

.. list-table:: Modules of the CSR unit
   :header-rows: 1

   * - Module
     - Contents
   * - ``hsk_csr``
     - the configuration registers, the restart command, the interrupt and the read data
   * - ``hsk_csr_decode``
     - PREADY, the address decode of the setup phase and the registered selects and PSLVERR
   * - ``hsk_csr_staging``
     - the staging registers of the tables and their commit pulses
   * - ``hsk_csr_counters``
     - the link counters
   * - ``hsk_csr_fault_log``
     - the fault log
   * - ``hsk_csr_pkg``
     - the word offsets and the read select numbering, shared by the modules above

Every transfer completes in its access cycle (PREADY high). Because PREADY is never low outside
reset, the cycle after a setup phase is always its access, with the same address, direction and
strobes. We therefore decode the address in the setup phase and register what the access needs: a
one-hot read select (one bit per readable word), PSLVERR and the write select. In the access cycle
PRDATA is a flat AND-OR of the selected word, PSLVERR comes straight from a flop, and a write takes
only its data and strobes from the bus. Registers are still read in the access cycle, so a read
whose setup phase directly follows a write already sees it. Write-only and unmapped words select
nothing and read as zero.

PREADY comes from a flop that is cleared by reset and set on the first clock edge after it, so no
transfer can complete while ``rst_ni`` is low. A setup phase in the first cycle after reset is served
normally. An access that PREADY held in that cycle is decoded in the same way as a setup phase, so it
completes one cycle later with its write or read data intact.

.. list-table:: Outputs to the units
   :header-rows: 1

   * - Output
     - Kind
     - Contents
   * - ``cfg_o``
     - level
     - link enable, own peer, MAC prefix (``MAC_HI[15:0]`` above ``MAC_LO[31:6]``), EtherType,
       incarnation, timers, retry limit
   * - ``win_wr_o``
     - pulse
     - one fabric window entry, the cycle after a write to ``WIN_COMMIT``
   * - ``guard_commit_o``
     - pulse
     - a partition number and all eight staged guard windows, the cycle after a write to
       ``GUARD_COMMIT``
   * - ``acl_commit_o``
     - pulse
     - a partition number and its whole staged ACL row (read, write and atomic bits of 64 peers),
       the cycle after a write to ``ACL_COMMIT``
   * - ``bucket_commit_o``
     - pulse
     - a partition number, enable, rate, burst (clamped to 65,536) and quantum, the cycle after a
       write to ``BUCKET_COMMIT``
   * - ``cap_commit_o``
     - pulse
     - a partition number with its read and write tag caps, the cycle after a write to
       ``TAG_CAP_COMMIT``
   * - ``restart_o``
     - pulse
     - a peer number, the cycle after a write to ``PEER_RESTART``, to tx
   * - ``irq_o``
     - level
     - OR of the enabled interrupt status bits

.. list-table:: Counter event inputs
   :header-rows: 1

   * - Input
     - From
     - Events, at most one of each kind a cycle
   * - ``tx_count_i``
     - tx
     - per peer: retransmit timer expiries, NAKs and BUSYs received, replayed frames
   * - ``rx_count_i``
     - rx
     - per peer: NAKs and BUSYs sent. Per node: discards by reason
   * - ``tgt_count_i``
     - target
     - stray R beats and stray Bs on the HBM port

Staging and commits
^^^^^^^^^^^^^^^^^^^

Window and guard entries are wider than one register, so software builds them in staging registers
and then writes a commit register. The commit copies the staging registers into a registered pulse,
so the unit that owns the table sees one complete entry in one cycle and never a half-written one.
The staging registers keep their values after a commit, which lets software commit the same row to
several partitions, or change one field and commit again.

The shaping staging registers reset to values whose commit changes nothing: an all-ones ACL row,
the largest rate and burst with the quantum of 640 bytes, and caps of the whole pool. The units
keep the committed settings themselves (the ACL and caps in ingress, buckets and quanta in the
shaper), so nothing here holds 64 copies, and committed settings cannot be read back.

The guard swaps a committed row in at the next request frame boundary and keeps ``guard_busy_i``
high until no access checked under the old row is in flight. Because the guard raises that flag a
cycle or two after our pulse, ``GUARD_COMMIT.BUSY`` is also forced high for the pulse cycle and the
cycle after it. A read that directly follows the commit write therefore never reports the old table
as retired.

Link counters
^^^^^^^^^^^^^

``hsk_csr_counters`` keeps six 16-bit counters for each of the 64 peers and nine 32-bit counters
for the node, all saturating. Every event input is registered first. Since a unit reports at most
one event of each kind a cycle, each per-peer kind needs a single read-modify-write: the registered
event's peer selects the count, one saturating increment is formed, and the result is written back
to that peer's entry. A stray R beat and a stray B can come in the same cycle, so ``HBM_STRAY`` adds
up to two.

The per-peer counters are read through ``CNT_PEER_SEL``. A register per kind is loaded every cycle
with the selected peer's count, so PRDATA still sees a flat AND-OR of flops. The view lags the
select and the counts by one cycle, which a read never notices because the next access phase is at
least two cycles after a ``CNT_PEER_SEL`` write. An event reaches the view three cycles after its
pulse.

A ``CNT_CLEAR`` write clears every counter at the end of its access cycle. A registered event that
would be counted at that same edge is lost with the rest, so the clear covers every event reported
before the access cycle, and events from the access cycle on are counted.

Restart command
^^^^^^^^^^^^^^^

A ``PEER_RESTART`` write is turned into a one-cycle ``restart_o`` pulse with the peer number in the
cycle after the access. The unit does not rate-limit commands. tx applies the spacing of restarts
per peer.

Fault log
^^^^^^^^^

The fault log (``hsk_csr_fault_log``) is a 16-entry FIFO in flops, fed by the five fault ports. In
one cycle any number of them can report. The reports are placed in port order (ingress, shaper,
guard, complete, tx) behind the existing entries as long as room remains, and room counts an entry
that software pops in the same cycle. The pop comes from the registered write select, so neither the
APB port nor the pop reaches the room calculation late in the cycle, and each source compares its own
rank with the room in parallel. Reports that do not fit are counted in a 16-bit saturating overflow
count and dropped. The dropped reports are registered and added to the count in the next cycle, so
``FAULT_STATUS[31:16]`` lags the drop by one cycle while ``IRQ_STATUS.OVERFLOW`` is set at once. For example, with 14 entries held and ingress, guard and tx reporting
together, the ingress and guard reports are stored and the tx report is counted.

``IRQ_STATUS.FAULT`` is set in every cycle that the log holds an entry and stays set until software
clears it with the log empty, so a single clear after draining the log is enough. ``OVERFLOW`` is
set when a report is dropped and stays set until cleared.

Paths from inputs to outputs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Two inputs reach an output without a flop, both through the read data. Every other output comes
from a flop, and no APB input reaches the APB response in the same cycle. The unit-alone synthesis
(``make synth SYNTH_TOP=hsk_csr``) lists exactly these two, with 362 ps of slack at worst under the
block's port budgets.

.. list-table:: Input-to-output paths of the CSR unit
   :header-rows: 1

   * - Input
     - Output
     - Reason
   * - ``sess_up_i``
     - ``apb_rsp_o.prdata`` (``SESS_UP_LO``, ``SESS_UP_HI``)
     - Registers are read in the access cycle, so a read returns the session flags of that cycle.
       The flags leave flops in rx, and the path is one AND-OR of the read data.
   * - ``guard_busy_i``
     - ``apb_rsp_o.prdata`` (``GUARD_COMMIT.BUSY``)
     - BUSY must never show the old table as retired. A register on the flag would leave a one-cycle
       gap after the two cycles that the commit pulse covers, so the flag is read as it comes from
       the guard, a few gates behind its flops.

Synthesis
^^^^^^^^^

In the whole-block run (``make synth``) of e81b6ef the worst path into the CSR unit has 840 ps of
slack, from one link counter event to its count. The tree before the unit was split into its modules
(84bbbdc) gave 707 ps on the same path. The difference comes from synthesis drawing the whole block
anew, because the unit-alone netlists of the two trees differ only in the names of their registers.

Assertions
^^^^^^^^^^

In simulation the unit checks the APB protocol (PENABLE only after a setup cycle with PSEL, address,
direction, data and strobes stable into the access phase, PENABLE only with PSEL), that a registered
write select and a registered response only appear in an access phase of the same address, that the
commit pulses follow commit writes, that ``GUARD_COMMIT.BUSY`` is set in the cycle after a guard
commit pulse, and that the log's count stays within its depth. The fault log checks
that its pointers agree with its count, that the count moves by exactly the accepted reports minus
the pop, and that reports are dropped only when the log is full. The counters check that a per-node
kind other than ``HBM_STRAY`` never gets two events at once, that a saturated count stays put, and
that a clear leaves the per-node counts at zero.
