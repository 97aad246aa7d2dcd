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

Synthesis times setup and reset recovery at the slow corner with an ideal clock, wires estimated
from fan-out, and no buffering or resizing after mapping. Its slack shows where the RTL is too deep
for the clock. Hold, the fast corner, and the clock and reset trees as built are timed only in
layout. ``rst_ni`` is timed like a data input, against the buffering that synthesis gives its
loads. There are no timing exceptions, and a path that misses the clock is fixed in the RTL.

Runs of one tree give the same netlist byte for byte, whatever the thread count, folder or load of
the machine. A change in any unit still moves the slack of the others, by up to 300 ps, because
synthesis draws the cells of the whole design in an order that depends on all of its text. For
that reason ``make synth`` prints the commit it ran on, the worst slack ending in each unit and a
sum over the netlist, and two runs with the same sum are runs of the same design. A unit
synthesized alone (``make synth SYNTH_TOP=<unit>``) gives only an estimate, so a unit should keep
about 100 ps of margin until the whole block is run.

Synthesis results
^^^^^^^^^^^^^^^^^

The figures below are from one ``make synth`` run on commit 12ae535. The RTL has changed since only
where tx's acknowledgement-age width moved into the package with the same value. The netlist holds
1,074,756 cells, 204,699 registers and 145 macros in 294,645 um2, and its sum is 34df2d0b73a73aff.
The run took 259 s of CPU on three threads and 3.4 GB of memory.

.. list-table:: Worst path ending in each unit, whole block, slow corner, 3,000 ps
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Endpoint
   * - csr
     - +550.2
     - ``u_counters.peer_count_q``
   * - ingress
     - +46.5
     - ``u_caps.rd_open_q``
   * - shaper
     - +198.0
     - ``grant_entry_q``
   * - tx
     - -108.2 (missed)
     - ``u_ctrl.next_q``
   * - rx
     - -18.3 (missed)
     - ``u_frame.u_stream.stream_q``
   * - guard
     - +232.1
     - ``g_port[1].s1_copy_q``
   * - target
     - -115.4 (missed)
     - address of a response descriptor macro in ``u_rsp.u_out``
   * - complete
     - +20.0
     - ``u_rd_order.pick_id_q``
   * - outputs
     - +54.2
     - ``fab_rsp_o``
   * - from ``rst_ni``
     - +234.1
     - ``mac_rx_rsp_o[0]``

A unit's row gives the worst path that ends in it, which may start in another unit. The block
misses the clock by 115.4 ps, with -2,107 ps of total negative slack, in three units:

* The target's path runs from a write slot's element into the address of a response descriptor
  macro.
* tx's path is the second control-frame pick. It runs from the peer served a cycle before, through
  the choice of the longest wait, into ``next_q``, and its nets of 36 to 68 loads are not buffered
  before repair.
* rx's path starts in tx's fetch stage and runs through tx's frame choice and ``ack_sent_valid``
  into rx's stream state.

Synthesis also estimates the timing after layout, with wires, clock tree and port buffers, and
that estimate meets the clock by 6 ps. The worst path from ``rst_ni`` runs through a buffer to the
MAC receive ready, which is held low in reset.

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

The proof runs even when the report check fails, so a unit gets all of its results. ``make
pnr`` ends by checking the credit against the layouts of all eight units, which fails while any
unit has none.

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
2 um around each macro and a hold margin of 10 ps in every repair. Three units differ, for the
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
       aligned, and a soft placement blockage 8 um deep in front of the pins.
     - rx has 24 macros. In a square core they stand in two columns a side, and the 256-bit buses
       of each outer column must cross the inner one. Global routing needed about 1.5 times the
       tracks there, and wider channels still left over 200 violations on wires over the inner
       macros. In the tall core, cells packed against the pin faces left 782 violations, and the
       narrow register files, flush with the edge in a notch between wide macros, left 600 at
       their pins.
   * - target
     - 35% utilization.
     - The target has 44 macros, the most of any unit. At 40% it left 15,242 router violations on
       wires over its response data buffer's macros, the same in two runs.

The larger cores cost setup on the block inputs, as described under Ports and hold.

Ports and hold
^^^^^^^^^^^^^^

Each port partner gets 1,200 ps of the cycle, so a path from an input to an output has 550 ps inside
the unit after the 50 ps of uncertainty. ``make io-paths IO_UNIT=<unit>`` lists those paths, and the
unit documents give them.

The credit is one figure for both corners and is bounded by the ``BC`` latency. An input from
another unit therefore needs hold padding of about its ``WC`` latency less the credit, and a block
input needs the whole latency. That padding adds delay at the slow corner too, on the same paths
that setup is timed on. An input that feeds deep logic is therefore registered first. The guard,
for example, registers its staged rows from the CSR (``commit_i``) before the offset subtract. In a
large or tall core the padding of a block input also runs along the wire from its pin to its flop,
which is where rx and the target lose setup (Layout results).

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

Every unit was laid out on this tree's RTL (see Synthesis results for the one later change), one at
a time, with ``make pnr PNR_UNITS=<unit>`` on four or five threads. The commit is that of the tree
that the run started from. Slacks are those of the clock's path group, and "equal" means that the
routed netlist was proved equal to the RTL with x free.

.. list-table:: Unit layouts at full size
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Routed, DRC violations
     - Proof
     - Wall time
   * - ``hsk_csr``
     - 7760dce
     - 42,114
     - 302.6 / 432.4
     - 56.0 / 37.8
     - yes, 0
     - equal
     - 96 s
   * - ``hsk_ingress``
     - 7760dce
     - 103,741
     - 30.8 / 279.4
     - 86.5 / 28.1
     - yes, 0
     - equal
     - 702 s
   * - ``hsk_shaper``
     - 7760dce
     - 121,807
     - 529.4 / 1,193.2
     - 62.1 / 27.8
     - yes, 0
     - equal
     - 486 s
   * - ``hsk_tx``
     - 0a77799
     - 218,230
     - -206.7 (missed) / 192.8
     - 75.5 / 29.8
     - yes, 0
     - equal
     - 580 s
   * - ``hsk_rx``
     - 0a77799
     - 132,512
     - -298.0 (missed) / 190.5
     - 73.4 / 27.7
     - yes, 0
     - equal
     - 819 s
   * - ``hsk_guard``
     - 7760dce
     - 14,643
     - 286.9 / 429.2
     - 57.5 / 22.6
     - yes, 0
     - equal
     - 75 s
   * - ``hsk_target``
     - c9ecb27
     - 194,032
     - -383.1 (missed) / 339.0
     - 36.6 / 14.6
     - yes, 0
     - equal
     - 711 s
   * - ``hsk_complete``
     - af5477a
     - 241,811
     - 370.3 / 1,119.5
     - 72.0 / 32.5
     - yes, 0
     - equal
     - 512 s

CSR, ingress, the shaper, the guard and complete pass every check. rx, tx and the target route with
no violation, meet hold at both corners and are proved equal, but miss setup at ``WC``:

* rx misses by 298.0 ps on input paths, the worst from MAC RX (239 endpoints, total -16,657 ps),
  and by 4.3 ps between registers. In the tall core a MAC RX data pin can lie hundreds of microns from its
  flop in the parser, and the hold padding for the 0 ps minimum input delay runs along that wire.
* tx misses by 206.7 ps on 446 endpoints (total -15,526 ps), every one an output, while its
  register-to-register paths meet the clock by 29.8 ps. The worst path runs from the fetch stage's
  descriptor pointer through the frame choice to ``ack_sent_valid_o``, and the others end in the
  outputs that go back to rx and the front end. These paths need a register on one side, which is
  a change to tx's RTL.
* The target misses by 383.1 ps on 47 endpoints (total -6,281 ps), the worst from ``hbm_rsp_i``
  into the read data FIFO, and by 16.3 ps between registers. As in rx, the larger core puts the
  input pins further from their flops.

``make pnr-credit`` over these eight layouts passes, with the CSR's 103.6 ps as the earliest ``BC``
latency against the 100 ps credit.

Not run
-------

* A whole-block layout, which would give the block's own clock tree and so the true bound on the
  credit.
* A layout of any unit at a reduced size.
* A layout of rx in a core closer to square, with macros in rows along the top and bottom as well as
  in the side columns.
* Whole-block timing at the fast corner. Hold is timed only in the unit layouts.
