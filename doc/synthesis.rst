Synthesis
=========

``make synth`` synthesizes the whole block (``rtl/hsk.f``, top ``hsk_top``) for ASAP7 and times it
at 333 MHz (3,000 ps) at the slow corner (SS, 0.63 V, 100 C, RVT cells). The RAM wrapper is built
with ``HSK_RAM_MACROS`` defined, so the buffers land in the platform's SRAM macros, which are
timed from their Liberty models. The eight units are kept as modules, so slack can be given per
unit. ``make pnr`` lays the block out unit by unit at full size and proves each routed netlist
equal to its RTL. The constraints and the commands are described in the Synthesis constraints
document, and the tools, their versions and their options in ``tools/``.

RAM macros
----------

``hsk_ram_1p`` maps an array of more than 16 words onto one kind of ``fakeram7`` one-port macro,
tiled by depth and width. We score each kind by its footprint with the 2 um placement halo plus
250 um2 for straps and pin escape, and the tiling with the lowest total wins. The fixed share keeps
a wide array from being cut into dozens of small macros. Unused columns of the last tile are tied
low, and unused rows are never addressed. Where an array takes several rows of macros, the row of
the last read is registered and selects the read data. An array of 16 words or fewer is built from
flops, because a macro would be mostly empty.

.. list-table:: Macro tiling
   :header-rows: 1

   * - Buffer
     - Instance
     - Arrays
     - Words x bits
     - Macro
     - Macros per array
     - Macros
   * - Write-data buffer and mask
     - ``u_ingress.u_wdata``
     - 9
     - 128 x 256
     - 128x64
     - 4
     - 36
   * - Read descriptors
     - ``u_ingress.u_req_table``
     - 2
     - 256 x 98
     - 256x34
     - 3
     - 6
   * - Write descriptors
     - ``u_ingress.u_req_table``
     - 2
     - 128 x 98
     - 128x64
     - 2
     - 4
   * - Source ACL, write and atomic rows
     - ``u_ingress.u_acl``
     - 1
     - 64 x 128
     - 128x64
     - 2
     - 2
   * - Source ACL, read rows
     - ``u_ingress.u_acl``
     - 1
     - 64 x 64
     - 128x64
     - 1
     - 1
   * - Replay buffer
     - ``u_tx.u_replay_buf``
     - 8
     - 256 x 256
     - 256x256
     - 1
     - 8
   * - Landing buffer
     - ``u_rx.u_land``
     - 2
     - 64 x 1152
     - 64x256
     - 5
     - 10
   * - Response data ring
     - ``u_rx.u_rspdata``
     - 2
     - 256 x 1069
     - 256x256
     - 5
     - 10
   * - Response item queue
     - ``u_rx.u_rsp_queue``
     - 4
     - 128 x 64
     - 128x64 register file (1R1W)
     - 1
     - 4
   * - Guard table, two ports with an active and a shadow copy each
     - ``u_guard``
     - 4
     - 64 x 704
     - 64x256
     - 3
     - 12
   * - Response data buffer
     - ``u_target.u_rd``
     - 8
     - 128 x 256
     - 128x64
     - 4
     - 32
   * - Read-response descriptors
     - ``u_target.u_rsp.u_out``
     - 2
     - 128 x 83
     - 128x64
     - 2
     - 4
   * - Write-response descriptors
     - ``u_target.u_rsp.u_out``
     - 2
     - 64 x 83
     - 64x28
     - 3
     - 6
   * - Read queue
     - ``u_target.u_rdq``
     - 1
     - 64 x 97
     - 128x64
     - 2
     - 2
   * - Read-data buffer
     - ``u_complete.u_rdb``
     - 8
     - 256 x 256
     - 256x256
     - 1
     - 8

That makes 145 macros: 26 of 256x256, 22 of 64x256, 81 of 128x64, 6 of 256x34, 6 of 64x28 and 4
register files. By unit, ingress has 49, tx 8, rx 24, the guard 12, the target 44 and complete 8.

rx's response item queue takes four items a cycle and gives one, so it is built from four banks of
the platform's 1R1W register file (``hsk_ram_2p``), item n in bank n mod 4. The register file reads
and writes in one cycle on separate ports, and a row is never read in the cycle it is written.

The macros have one port and no write mask, like the wrapper. Their read data is guaranteed only in
the cycle after the read, because a write may change it. The behavioural model holds its read data
across writes, so a caller that uses ``rdata_o`` later than that passes in simulation and fails in
silicon. ``hsk_rx_rspdata`` keeps a beat read ahead, so it copies the beat into a register in the
cycle after its read.

Whole-block synthesis
---------------------

Synthesis times setup and reset recovery at the slow corner with an ideal clock and wires estimated
from fan-out. Its slack shows where the RTL is too deep for the clock. The block SDC sets the
platform's slew limit of 320 ps on the whole design, so synthesis buffers nets whose load would
exceed it, as layout does, and does no other buffering or resizing after mapping. Hold, the fast
corner, and the clock and reset trees as built are timed only in layout. ``rst_ni`` is timed like a
data input, against the buffering that synthesis gives its loads. There are no timing exceptions,
and a path that misses the clock is fixed in the RTL.

Runs of one tree give the same netlist byte for byte, whatever the thread count, folder or load of
the machine. A change in any unit still moves the slack of the others, because synthesis draws the
cells of the whole design in an order that depends on all of its text. Without the slew limit that
draw also decided which nets of up to a hundred loads were left with slews near 450 ps, and units
whose RTL had not changed moved by up to 400 ps between runs (the target between +271 ps and
-249 ps in runs of this round's trees).
With the limit those nets are buffered, and the moves are much smaller. ``make synth`` prints the
commit it ran on, the worst slack ending in each unit and a sum over the netlist, and two runs with
the same sum are runs of the same design. A unit synthesized alone (``make synth
SYNTH_TOP=<unit>``) gives only an estimate, so a unit should keep about 100 ps of margin until the
whole block is run.

Synthesis results
^^^^^^^^^^^^^^^^^

The figures below are from one plain ``make synth`` run on a clean clone of 28c756c, which gave
the same netlist and the same figures as the run on 8fae3ab before the last RTL change (the spelling
of tx's stream index). The netlist holds 1,083,462 cells, 206,913 registers and 145 macros in
296,328 um2, and its sum is bba3ba8270b663a7. The run took 410 s of CPU on four threads and 3.5 GB
of memory.

.. list-table:: Worst path ending in each unit, whole block, slow corner, 3,000 ps
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Endpoint
   * - csr
     - +712.4
     - ``u_decode.read_sel_q``
   * - ingress
     - +214.7
     - ``u_caps.rd_open_q``
   * - shaper
     - +249.4
     - ``second_q``
   * - tx
     - +226.2
     - ``u_ctrl.next_q``
   * - rx
     - +230.2
     - ``u_req.writes_reserved_q``
   * - guard
     - +199.7
     - ``g_port[1].s1_copy_q``
   * - target
     - +176.2
     - ``u_wr.atomic_status_q``
   * - complete
     - +292.0
     - ``u_rd_order.pick_next_q``
   * - outputs
     - +41.7
     - ``fab_rsp_o``
   * - from ``rst_ni``
     - +234.1
     - ``mac_rx_rsp_o[0]``

A unit's row gives the worst path that ends in it, which may start in another unit. Every unit meets
the clock by 176 ps or more, and there is no negative slack. The worst path of the block runs from
``fab_req_i`` to ``fab_rsp_o`` through ingress. The reservation lanes of rx are checked against the
needs up to each lane, with the frame's admit selecting the held counts last (rx document, section
Timing). In tx the round trip through rx's link state into lane 0 of the output queue, its worst
path before, starts from a one-hot register of the shown peer (tx document, section Timing).
Synthesis also estimates the timing after layout, with wires, clock tree and port buffers, and that
estimate meets the clock by 6 ps, on a path from ``fab_req_i`` to ``fab_rsp_o``.

Layout
------

The block has about 1.07 million cells, so ``make pnr`` lays it out unit by unit, each at full size
(``Cfg = DefaultCfg``), from one flow configuration and one SDC in ``syn/layout/``. The macros and
paths of each unit are then those that ship. Each unit is synthesized alone with its macros and
with the registers of the RTL kept by name. The stock OpenROAD-flow-scripts flow for ASAP7 then
places it, builds its clock tree, repairs it and routes it. Timing is repaired at the slow corner
(``WC``, SS) and checked at both the slow and the fast corner (``BC``, FF). A unit passes when:

* every net is routed and the router reports no DRC violation,
* no path group has negative setup or hold slack at ``WC`` or ``BC``,
* the final constraints give the block inputs 0 ps of minimum input delay and every other input
  the credit,
* the input credit is no larger than the unit's earliest clock latency at ``BC``,
* the routed netlist is proved equal to the unit's RTL.

The proof runs even when the report check fails, so a unit gets all of its results. Plain ``make
pnr`` lays out all eight units one after another and goes on past a unit that fails.
``PNR_UNITS`` names fewer. It ends by listing the result of each of the eight layouts in
``build/pnr`` and checking the credit against them, and it fails unless every unit has a passing
layout and the credit holds.

Clock tree
^^^^^^^^^^

The clock tree is built with a skew limit of 40 ps, and the macros stand in columns at the left and
right edges of the core, in name order with their pins towards the middle. The columns keep the
banks of one buffer together and leave the middle of the core in one piece for the tree.

We need the limit because the tree builder is timing-driven. When the minimum input delay is far
below its own latency, it shortens the branches to sinks fed straight from input ports, to save
hold buffers on those paths, and leaves the rest of the tree deep. Ingress addresses its write-data
macros from ``wdb_rd_wtag_i``, the target addresses its response data buffer from
``rsb_rd_unit_i``, and complete writes its eight read-data banks from ``rdb_wr_i``, so in these
units a large share of the sinks was pulled early. The early macros then launched read data into
registers that saw the clock up to 300 ps later, and each read-data bit needed hold padding.
Without the limit these three units came out with 300 to 332 ps of skew, and complete did not
route at all. On one placement of ingress the macro placer's own arrangement gave 300 ps of skew,
the side columns 221 ps, and the side columns with the limit 10 ps. Buffer spacing and cluster size
moved the skew by 15 ps at most.

Input credit
^^^^^^^^^^^^

Port delays count from the ideal clock edge, while a unit's registers see the clock only after its
tree. An input from another unit comes from a register on the same tree, which launches late by its
own insertion delay. Its minimum input delay is therefore credited with 100 ps. With 0 ps on every
input, each needed hold padding as long as the whole tree, and on the guard that padding pushed
the path from the CSR past the clock and ran the hold repair into the flow's limit on buffers.
Block inputs, ``rst_ni`` among them, keep 0 ps, because nothing is known of the partner's launch.
Outputs keep their -20 ps minimum, because our own launch is already late by our tree.

A unit's own tree is a lower bound of what the block's tree gives its registers, so the credit may
not exceed the earliest ``BC`` latency of any unit layout. The report check reads that latency from
each layout and fails when the credit is larger. The CSR has the smallest tree, with its earliest
register 103.6 ps after the edge at ``BC``, so the 100 ps credit holds with 3.6 ps to spare. Only a
whole-block layout would give the true bound.

Floorplans
^^^^^^^^^^

All units start from the same floorplan: 40% utilization, a placement density of 0.60, a halo of
2 um around each macro and a hold margin of 10 ps in every repair. Four units differ, for the
reasons below.

.. list-table:: Floorplan settings of single units
   :header-rows: 1

   * - Unit
     - Setting
     - Reason
   * - ingress
     - The repair after global routing keeps 40 ps of hold margin and 20 ps of setup margin
       (``syn/layout/grt_margins.tcl``).
     - Ingress addresses its write-data macros straight from its ports, across the core. On the
       worst of those wires the routed parasitics left 17 ps less hold slack than global routing
       had estimated. Hold padding on those inputs also lands on nets that fan out to long paths, and
       one of them lost 3 ps of setup to the routed wires.
   * - rx
     - A tall core (aspect ratio 3.3) at 30% utilization and a placement density of 0.50, with
       one macro column a side, the banks balanced over the two sides, the pin faces of a column
       aligned, and a soft placement blockage 8 um deep in front of the pins. The MAC RX pins,
       the ready and ``rst_ni`` are placed on the top edge and the clock pin halfway up the left
       edge (``syn/layout/rx_pins.tcl``).
     - rx has 24 macros. In a square core they stand in two columns a side, and the 256-bit buses
       of each outer column must cross the inner one. Global routing needed about 1.5 times the
       tracks there, and wider channels still left over 200 violations on wires over the inner
       macros. In the tall core, cells packed against the pin faces left 782 violations, and the
       narrow register files, flush with the edge in a notch between wide macros, left 600 at
       their pins. With the pins spread over the outline, a MAC RX pin could lie hundreds of
       microns from the parser, and its hold padding ran along that wire (-298 ps at ``WC``). The
       top edge has no macro below it, so the parser is placed right behind its pins. The clock
       pin in a corner added the height of the core to the latency of every register.
   * - tx
     - The inputs that reach the front end's readies in the same cycle, the readies themselves and
       ``desc_rd_qid_o`` are kept in one group on the top edge, with the readies in the middle
       (``syn/layout/tx_pins.tcl``). The inputs are read from the timing graph. They are the
       valids, the peer and size fields of the grant and the response, the grant's queue index,
       ``sess_up_i`` and the link enable of ``cfg_i``.
     - The readies are decided in the cycle of the offer, so each of these paths has 550 ps inside
       the unit. Left to the pin placer, the inputs lay on three edges and the readies behind the
       right macro column, up to 160 um from the front end. Port buffers and the wires to and from
       the front end then took 185 ps of the worst path, and setup missed by 49.0 ps at ``WC``. With
       the group, the front end is placed about 50 um behind its pins and the same stretch takes
       74 ps.
   * - target
     - 35% utilization, and 30 ps of hold margin in every repair.
     - The target has 44 macros, the most of any unit. At 40% it left 15,242 router violations on
       wires over its response data buffer's macros, the same in two runs. In the larger core the
       routed wires left the write data of one response data buffer macro up to 18 ps less hold at
       ``BC`` than the repair had estimated.

The larger cores put block input pins further from their flops, as described under Ports and hold.

Ports and hold
^^^^^^^^^^^^^^

Each port partner gets 1,200 ps of the cycle, so a path from an input to an output has 550 ps inside
the unit after the 50 ps of uncertainty. ``make io-paths IO_UNIT=<unit>`` lists those paths, and the
unit documents give them. One pair of ports has a budget of its own: rx answers tx's ``link_peer``
with that peer's link state in the same cycle, through a 64-way select, while tx drives
``link_peer`` from its frame-choice registers through a short select. 120 ps of that round trip
therefore move from tx's output to rx's input (``syn/layout/hsk_layout.sdc``), which leaves the
total of the round trip as it was.

The credit is one figure for both corners and is bounded by the ``BC`` latency. An input from
another unit therefore needs hold padding of about its ``WC`` latency less the credit, and a block
input needs the whole latency. That padding adds delay at the slow corner too, on the same paths
that setup is timed on. An input that feeds deep logic is therefore registered first. The guard,
for example, registers its staged rows from the CSR (``commit_i``) before the offset subtract. In a
large or tall core the padding of a block input also runs along the wire from its pin to its flop,
which is why rx keeps its MAC RX pins next to the parser and the target registers ``hbm_rsp_i``
at the port (see the target document).

Proofs
^^^^^^

The proof compares the routed netlist with the unit's RTL, with the macros compared at their pins
and both designs started from two cycles of reset. Synthesis for layout keeps the registers of the
RTL by name and leaves its steps as hints, and layout adds buffers and resizes cells without moving
or merging registers, so the proof can pair the registers. ``make pnr-proof-<unit>`` proves the
synthesized netlist of a unit in the same way, without a layout.

An x of the RTL is taken as free, so the netlist has to agree for every value that the x could
take. A proof that gives no answer fails. An x comes from a read that can pass the end of an array
with fewer than 2^n entries. It is harmless where the index never gets there, but the proof then has
to find that out over the whole unit, and for rx and the target it gave no answer. Such arrays are
therefore read through a view padded to 2^n entries with tied rows (``hsk_fifo`` and
``hsk_rx_items``), and the proof names any read past an array end that is left. Taking the x as
don't care would be a weaker claim, and it is not used.

Layout results
^^^^^^^^^^^^^^

Every unit was laid out by one plain ``make pnr`` on a clean clone of 28c756c, one unit after
another on eight threads, while ``.ci/run`` ran beside it. The RTL, constraints and layout files of
that tree are those of this tree. Slacks are those of the clock's path group, and "equal" means that
the routed netlist was proved equal to the RTL with x free.

.. list-table:: Unit layouts at full size
   :header-rows: 1

   * - Unit
     - Cells
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Routed, DRC violations
     - Proof
     - Wall time
   * - ``hsk_csr``
     - 42,114
     - 302.6 / 432.4
     - 56.0 / 37.8
     - yes, 0
     - equal
     - 162 s
   * - ``hsk_ingress``
     - 103,741
     - 30.8 / 279.4
     - 86.5 / 28.1
     - yes, 0
     - equal
     - 494 s
   * - ``hsk_shaper``
     - 121,807
     - 529.4 / 1,193.2
     - 62.1 / 27.8
     - yes, 0
     - equal
     - 421 s
   * - ``hsk_tx``
     - 223,177
     - 32.8 / 233.3
     - 72.9 / 28.8
     - yes, 0
     - equal
     - 1,513 s
   * - ``hsk_rx``
     - 133,041
     - 24.5 / 301.8
     - 72.5 / 12.5
     - yes, 0
     - equal
     - 1,230 s
   * - ``hsk_guard``
     - 14,643
     - 286.9 / 429.2
     - 57.5 / 22.6
     - yes, 0
     - equal
     - 118 s
   * - ``hsk_target``
     - 191,245
     - 34.5 / 400.3
     - 61.2 / 2.9
     - yes, 0
     - equal
     - 1,418 s
   * - ``hsk_complete``
     - 241,811
     - 370.3 / 1,119.5
     - 72.0 / 32.5
     - yes, 0
     - equal
     - 1,073 s

All eight units pass every check, and the run ends with the credit check over the eight passing, with
the CSR's 103.6 ps as the earliest ``BC`` latency against the 100 ps credit. The tightest figures are
the target's hold at ``BC`` (2.9 ps), rx's setup at ``WC`` (24.5 ps) and tx's setup at ``WC``
(32.8 ps). tx's worst setup path is the same-cycle path from ``rsp_i`` to ``rsp_ready_o``, which
its pin group (Floorplans) brings within the clock.

The report check reads slack, routing, the router's DRC count, the constraints and the credit. It
does not read the electrical limits that the flow's final report lists. There the target has 744
pins over the 320 ps slew limit (the worst at 733 ps), rx 37 (the worst by 85 ps), ingress 11 (the
worst by 194 ps), and the guard one (by 25 ps). The other units have none.

Every layout is a full run of the flow. The project has no ECO or metal-change scripts.

Not run
-------

* A whole-block layout, which would give the block's own clock tree and so the true bound on the
  credit.
* A layout of any unit at a reduced size.
* A layout of rx in a core closer to square, with macros in rows along the top and bottom as well as
  in the side columns.
* A check of the electrical limits (slew, capacitance, fan-out) in the layouts.
* Whole-block timing at the fast corner. Hold is timed only in the unit layouts.
