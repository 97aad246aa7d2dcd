Synthesis
=========

``make synth`` synthesizes the full-size block (``rtl/hsk.f``, top ``hsk_top``) for ASAP7 at the slow
corner (SS, 0.63 V, 100 C, RVT cells) and times it at 333 MHz (3,000 ps) against the constraints in
``syn/``. The RAM wrapper is built with ``HSK_RAM_MACROS`` defined, so every buffer deeper than 16 words
lands in the ``fakeram7`` one-port macros, which are timed from their Liberty models. The eight units are kept as
modules, so cells, area and paths can be given per unit. The tool, its version and its options are
described in ``tools/``.

Slacks here come from synthesis, with an ideal clock, wires estimated from fan-out, and no buffering
or resizing after mapping. They show where the RTL is too deep for the clock. The layout flow gives the
sign-off numbers, including hold, which synthesis does not time.

RAM macros
----------

``hsk_ram_1p`` picks one macro kind per array and tiles it by depth and width. Every kind is scored
by its footprint with the 2 um placement halo plus 250 um2 for straps and pin escape, and the kind
with the lowest total wins. The fixed share stops a wide array from being cut into dozens of tiny
macros. Unused columns of the last tile are tied low, and unused rows are never addressed. With
several rows, the row of the last read is registered and selects the read data. An array of 16
words or fewer is built from flops instead, because a macro would be mostly empty.

.. list-table:: Macro tiling
   :header-rows: 1

   * - Buffer
     - Instance
     - Arrays
     - Words x bits
     - Macro
     - Macros per array
     - Macros
   * - Replay buffer
     - ``u_tx.u_replay_buf``
     - 8
     - 256 x 256
     - 256x256
     - 1
     - 8
   * - Read-data buffer
     - ``u_complete.u_rdb``
     - 8
     - 256 x 256
     - 256x256
     - 1
     - 8
   * - Write-data buffer and mask
     - ``u_ingress.u_wdata``
     - 9
     - 128 x 256
     - 128x64
     - 4
     - 36
   * - Response data buffer
     - ``u_target.u_rd``
     - 8
     - 128 x 256
     - 128x64
     - 4
     - 32
   * - Landing buffer
     - ``u_rx.u_land``
     - 2
     - 64 x 1152
     - 64x256
     - 5
     - 10
   * - Guard table (active and shadow)
     - ``u_guard``
     - 2
     - 64 x 704
     - 64x256
     - 3
     - 6
   * - Read descriptors
     - ``u_ingress.u_req_table``
     - 2
     - 256 x 90
     - 256x32
     - 3
     - 6
   * - Write descriptors
     - ``u_ingress.u_req_table``
     - 2
     - 128 x 90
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
   * - Response descriptors
     - ``u_target.u_rsp``
     - 4
     - 64 x 83
     - 64x28
     - 3
     - 12
   * - Read queue
     - ``u_target.u_rdq``
     - 1
     - 64 x 97
     - 128x64
     - 2
     - 2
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

The netlist of ``make synth`` on this tree holds 145 macros: 26 of 256x256, 22 of 64x256, 81 of
128x64, 6 of 256x34, 6 of 64x28 and 4 register files of 128x64. Some rows above are from earlier
rounds and do not add up to it.

rx's response item queue takes four items a cycle and gives one, so it is built from four banks of
the platform's 1R1W register file (``hsk_ram_2p``), item n in bank n mod 4. The register file reads
and writes in one cycle on separate ports, and a row is never read in the cycle it is written.

The macros have no write mask and one port, like the wrapper. Their read data is only guaranteed in
the cycle after the read, because a write may change it. The behavioural model holds its read data
across writes, so a caller that reads ``rdata_o`` later than the cycle after its read passes in
simulation and fails in silicon. ``hsk_rx_rspdata`` keeps its read-ahead beat, so it copies the
beat into a register in the cycle after its read and never reads the macro output later.

Results
-------

The whole block, measured by ``make synth``:

.. list-table:: Whole block, slow corner, 3,000 ps
   :header-rows: 1

   * - Measure
     - Value
   * - Cells
     - 892,104
   * - Registers
     - 183,398
   * - Macros
     - 127
   * - Area (um2)
     - 230,762, of which 97,762 in macros
   * - Worst slack (ps)
     - -720
   * - Total negative slack (ps)
     - -3,743,416
   * - Run time
     - 381 s of CPU, 3.4 GB peak memory

The worst slack and the total negative slack are reg-to-reg and port paths together. Synthesis also
gives its own estimate after layout (wires, clock tree and port buffers), which has the clock
missed by 408 ps on a path inside complete (``u_rd_deadline.report_q`` to ``fault_q``).

Per unit:

.. list-table:: Per unit
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Worst slack (ps)
   * - ingress
     - 103,708
     - 21,703
     - 49
     - 31,401
     - -554
   * - shaper
     - 98,711
     - 20,038
     - 0
     - 14,916
     - -455
   * - tx
     - 171,775
     - 29,258
     - 8
     - 47,056
     - -720
   * - rx
     - 158,920
     - 37,002
     - 10
     - 39,266
     - -90
   * - guard
     - 9,274
     - 1,998
     - 6
     - 10,467
     - -258
   * - target
     - 117,838
     - 26,574
     - 46
     - 30,154
     - -347
   * - complete
     - 217,527
     - 43,450
     - 8
     - 55,249
     - -678
   * - csr
     - 13,874
     - 3,375
     - 0
     - 2,153
     - -513

A unit's worst slack is that of the worst path ending in it, which may start in another unit.

Areas include the macros. The top level holds only wiring and a few gates.

Worst paths
-----------

Every unit has paths over the period. The worst of each is listed below, with the RTL that builds
it. Timing exceptions would not help, because all of these paths are real single-cycle paths.

.. list-table:: Worst path per unit
   :header-rows: 1

   * - Slack (ps)
     - From
     - To
     - Cause in the RTL
   * - -720
     - ``u_shaper/count_q``
     - ``u_tx/deficit_q``
     - The shaper's 64-way pick reaches tx 1.9 ns after the edge. tx then compares the grant with
       its run (``hsk_tx.sv`` lines 291 to 309) and updates the class deficit with two adds and a
       clamp (lines 343 to 352).
   * - -678
     - ``u_complete/rd_done_q``
     - ``u_complete/u_rd_order.head_q``
     - The round-robin pick over 256 tags (``hsk_complete_order.sv`` lines 60 to 68) is encoded,
       then decoded again through ``next_q[pick_tag_o]`` into every ``head_q`` bit (line 94).
   * - -554
     - ``u_shaper/head_q``
     - read descriptor macro address in ``u_ingress.u_req_table``
     - tx passes the grant straight to ``desc_rd_qid_o`` (``hsk_tx_fetch.sv`` lines 102 and 103).
       The request table then subtracts, looks up the bank bit and muxes the address
       (``hsk_ingress_req_table.sv`` lines 38 to 45 and 75).
   * - -513
     - ``apb_req_i``
     - ``u_csr/u_fault_log.overflow_count_q``
     - The pop decoded from the APB write (``hsk_csr.sv`` line 507) sets the room of the fault log,
       which feeds a serial accept chain over the sources and a saturating add
       (``hsk_csr_fault_log.sv`` lines 41 to 60 and 80 to 81).
   * - -455
     - ``u_shaper/count_q``
     - ``u_shaper/deficit_q``
     - The same pick goes through tx's ready (``hsk_tx.sv`` line 318) and back as
       ``grant_fire`` into the deficit update (``hsk_shaper.sv`` lines 273 to 287).
   * - -347
     - ``u_shaper/head_q``
     - ``u_target/free_entries_q``
     - tx's choice between a grant and a response (``hsk_tx.sv`` line 319) waits for the grant,
       and the target counts the freed entry in the same cycle (``hsk_target.sv`` line 452).
   * - -258
     - ``u_rx/u_parse.s1_data_q``
     - guard macro address
     - rx drives ``guard_req_o`` from its element stage without a register
       (``hsk_rx_elem.sv`` lines 100 to 113), and the guard selects the copy and the commit
       before the macro address (``hsk_guard.sv`` lines 111 and 155 to 156).
   * - -90
     - ``u_rx/u_parse.s1_data_q``
     - ``u_rx/u_land.g_free[0].u_free.count_q``
     - Landing line allocation counts freed and taken lines in the cycle of the parse.

Ports are timed too. The worst path to an output is the APB read data, at -389 ps: ``prdata`` is
a combinational read mux of the address (``hsk_csr.sv`` lines 559 to 622). With 1,200 ps on each
side of the port, such a path has 600 ps inside the block.

The four worst paths and the target path share one cause. The shaper's grant comes from a 64-way
pick late in the cycle, and tx, ingress, target and the shaper itself all act on the handshake in
the same cycle. A registered grant (the next pick computed a cycle ahead, which the interface
allows because a grant may change while it is not accepted) removes all of them.

After the timing changes
------------------------

The figures above are from the first whole-block run. Since then the shaper's grant comes from
flops, tx computes its CRC-16 as XOR trees and registers its replay pick, the fabric window select is
a tree, the CSR decodes APB in the setup phase, and rx registers the guard request. A ``make synth``
run on a snapshot of the tree taken just before the last of these changes (the tx give-up pick, timed
only in a tx-alone run) gave:

.. list-table:: Whole block after the timing changes, slow corner, 3,000 ps
   :header-rows: 1

   * - Measure
     - Value
   * - Worst slack (ps)
     - -351
   * - Total negative slack (ps)
     - -105,399
   * - Estimate after layout
     - met by 21 ps

Every path of the table above now meets the clock. The remaining worst paths end in
``u_complete/u_rd_order.head_q`` (-140 to -351 ps from one run to the next), rx's item queue
(``u_rx/u_items``, -396 ps in one run) and the target's epoch counters (-8 to -32 ps). The slack of
the same RTL moves by about 150 ps from one whole-block run to the next.

Current tree
------------

Since that run the receiver takes three lanes in parallel with a two-port guard, the target keeps
response units per 128-byte line and writes a new entry's ended flag a cycle after allocation, rx
adds a beat's reservations to its pending counts a cycle later, tx forms its acknowledgement and
frame counts ahead of the late selects and holds a frame's first beat for a lead, complete picks
the next tag of each ID a cycle ahead as a tree, ingress registers its request-table write, and the
shaper registers its bucket commit. We ran ``make synth`` twice on commit 84bbbdc, once in the
work tree with eight threads and once in a copy in another folder with three threads, both while
the machine was loaded far past its eight cores. The two netlists are the same byte for byte, and
so is every line of the reports:

.. list-table:: Whole block, commit 84bbbdc, slow corner, 3,000 ps, two runs
   :header-rows: 1

   * - Measure
     - Value
   * - Cells
     - 1,130,304
   * - Registers
     - 223,767
   * - Area (um2)
     - 274,903
   * - Worst slack (ps)
     - -152.0
   * - Total negative slack (ps)
     - -51,134
   * - Estimate after layout
     - met by 7 ps
   * - Run time
     - 424 s and 403 s of CPU, 3.8 and 3.5 GB peak memory

.. list-table:: Worst path ending in each unit, commit 84bbbdc (both runs)
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Endpoint
     - Startpoint
   * - csr
     - +706.7
     - ``u_counters.node_count_q``
     - ``u_counters.node_event_q``
   * - ingress
     - +175.7
     - ``u_caps.rd_open_q``
     - fabric request input
   * - shaper
     - +213.0
     - ``second_q``
     - ``u_target/u_rsp.u_out_fifo.rd_ptr_q``
   * - tx
     - +147.9
     - ``u_replay.held_q``
     - ``u_fetch.u_info.rd_ptr_q``
   * - rx
     - -152.0
     - ``u_req.wr_push_item_q``
     - ``u_frame.item_q``
   * - guard
     - +277.9
     - ``g_port[1].s1_copy_q``
     - ``u_rx/u_parse.in_frame_q``
   * - target
     - +2.4
     - address of a response descriptor RAM
     - ``u_wr.q_elem_q``
   * - complete
     - -81.0
     - ``u_rd_order.rr_mask_q``
     - ``u_rd_order.pick_tag_q``
   * - outputs
     - +51.7
     - ``fab_rsp_o``
     - fabric request input

Two units miss the clock. In rx the path runs about 60 cells from the frame stage's item through
the item decode to a push select of fan-out 58 that steers ``wr_push_item_q``. In complete the
registered pick (fan-out 21, then 27 behind an inverter) feeds the round-robin mask over 256 tags,
which is built as a chain of about 40 gates rather than a tree. Both are fixed in the RTL, not here.

Repeatable runs
^^^^^^^^^^^^^^^

Earlier whole-block runs of "the same RTL" were reported to differ by up to 300 ps. Thread count,
folder and machine load do not explain it: the two runs above differ in all three and agree to the
byte. The runs that differed were runs of different trees. Synthesis draws the cells of the whole
design in an order that depends on all of its text, so a change in one unit moves the slack of the
others, by some 2% of the period on large blocks and more on small ones, although their own RTL
did not change. That is how rx met the clock by 77 ps in a run of its own branch and missed it by
223 ps in a run of the merged tree.

``make synth`` now prints the commit it ran on (with a note if ``rtl/``, ``syn/`` or ``tools/``
had local changes), the worst slack ending in each unit, and a sum over the netlist. Two runs with
the same sum are runs of the same design, so a slack that moved between runs with different sums
moved because the text changed. A unit's slack in a run of its own branch is therefore an estimate
with a spread of about 100 ps, and a unit should keep that much margin until the merged tree is
run.

Merged tree
^^^^^^^^^^^

After the complete and CSR split and the target split were merged, one ``make synth`` run of
commit 4262d35 gave 1,117,984 cells (223,083 registers), -154.5 ps of worst slack, -3,370 ps of
total negative slack and a layout estimate that meets the clock by 5 ps (netlist sum
389415b936854937). It was run once, so its repeatability rests on the two runs above.

.. list-table:: Worst path ending in each unit, commit 4262d35
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Endpoint
   * - csr
     - +586.6
     - ``u_fault_log.entry_q``
   * - ingress
     - +49.0
     - ``u_caps.rd_open_q``
   * - shaper
     - +130.0
     - ``second_q``
   * - tx
     - +84.6
     - ``u_replay.returnable_q``
   * - rx
     - -144.4
     - ``u_frame.u_reserve.held_q`` (from ``u_frame.valid_q``)
   * - guard
     - +265.2
     - ``g_port[1].s1_copy_q``
   * - target
     - -154.5
     - ``u_counts.other_entries_o`` (from ``u_rsp.u_lists.cur_peer_q``)
   * - complete
     - +66.9
     - ``u_rd_order.pick_next_q``
   * - outputs
     - +50.6
     - ``fab_rsp_o``

Complete now meets the clock. rx and target miss it. In rx the frame stage's valid fans out to
about 100 loads within the first 500 ps. In target a peer compare of fan-out 43 and an inverter of
fan-out 101 feed the entry counts late in the cycle.

Tree with the input registers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

After complete's input register, rx's guard-hold and acknowledgement-pick changes, the padded FIFO
read, the session probe interval, the target's late count of freed entries and rx's tree of
reserved needs were merged, one ``make synth`` run of that RTL (the RTL of the final tree of the
round) gave 1,119,449 cells (223,288 registers), -289.1 ps of worst slack, -22,871 ps of total
negative slack and a layout estimate that misses the clock by 22 ps (netlist sum
0917816569bfc481).

.. list-table:: Worst path ending in each unit, tree with the input registers
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Endpoint
   * - csr
     - +605.9
     - ``u_counters.peer_count_q``
   * - ingress
     - -163.8
     - ``lookup_q`` (from ``u_accept.rd_ptr_q``)
   * - shaper
     - +151.0
     - ``second_q``
   * - tx
     - +36.9
     - ``u_replay_buf.head_q``
   * - rx
     - -289.1
     - ``u_frame.u_reserve.held_q`` (from ``u_frame.item_q``)
   * - guard
     - +396.7
     - ``g_port[1].s1_copy_q``
   * - target
     - +12.5
     - a descriptor bank's address pin in ``u_rsp.u_out``
   * - complete
     - +181.3
     - ``u_rd_order.pick_id_q``
   * - outputs
     - +71.6
     - ``fab_rsp_o``

The target now meets the clock. rx's path runs through the lane chain of reservation decisions,
each lane decided after the lanes before it, into the held counts, and the tree of reserved needs
behind the chain did not shorten it. Ingress's RTL did not change, and its path from the accept
queue's read pointer into the lookup register moved from +49.0 to -163.8 ps with the cells drawn
anew around it.

Tree of the fixes at the ports
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

One run of ``make synth`` on d9bff3e, whose RTL is that of the layouts of the port fixes below, gave
1,104,295 cells (213,674 registers), -180.1 ps of worst slack, -20,097 ps of total negative slack
and a layout estimate that misses the clock by 4 ps on a path from ``fab_req_i`` to ``fab_rsp_o``
(netlist sum fada48172f8add17). The worst path ending in each unit: csr +539.4 ps, ingress
+128.9 ps, shaper -106.5 ps (``second_q``), tx +99.5 ps, rx -180.1 ps
(``u_frame.u_reserve.held_q``), guard +35.5 ps, target +85.3 ps, complete +164.6 ps, outputs
+27.3 ps and from ``rst_ni`` +234.1 ps. The shaper's RTL did not change in this round, and two
earlier runs of this round gave rx -20.8 and +0.9 ps and the shaper -35.9 and -23.4 ps, so a
unit's slack moves by up to 200 ps with changes elsewhere in the block.

Tree with the reset timed
^^^^^^^^^^^^^^^^^^^^^^^^^

``make synth`` now reads ``syn/hsk_top_reset.sdc`` after the block constraints, so ``rst_ni`` is
timed like a data input (1,200 ps in, 0 ps minimum) against the buffering that synthesis gives its
107,915 loads, and the run prints the worst path from ``rst_ni``. One run of commit 13d8cec gave
1,118,892 cells (223,288 registers), -62.1 ps of worst slack, -4,516 ps of total negative slack and
a layout estimate that meets the clock by 9 ps (netlist sum b71f87327ddaa89a, 285 s of CPU on two
threads, 3.1 GB peak memory).

.. list-table:: Worst path ending in each unit, commit 13d8cec with the reset timed
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Endpoint
   * - csr
     - +565.5
     - ``u_fault_log.entry_q``
   * - ingress
     - +47.3
     - ``lookup_q``
   * - shaper
     - +212.7
     - ``second_q``
   * - tx
     - -62.1
     - ``u_replay.returnable_q``
   * - rx
     - -58.3
     - ``u_frame.u_reserve.held_q``
   * - guard
     - +106.9
     - ``g_port[1].s1_copy_q``
   * - target
     - +108.5
     - ``u_counts.other_units_o``
   * - complete
     - +17.5
     - ``u_rd_order.pick_next_q``
   * - outputs
     - +39.9
     - ``fab_rsp_o``
   * - from ``rst_ni``
     - +240.3
     - ``mac_rx_rsp_o[0]``

The worst path from ``rst_ni`` runs through a buffer to the MAC receive ready, which is held low in
reset. The estimate puts 258 ps on the reset net itself, and every recovery path to a register has
more slack than that output.

Tree of the acknowledgement deadlines and the response queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

One run of ``make synth`` on 12ae535, whose RTL is that of this tree, gave 1,074,756 cells
(204,699 registers), an area of 294,645 um2, -115.4 ps of worst slack, -2,107 ps of total negative
slack, and a layout estimate that meets the clock by 6 ps (netlist sum 34df2d0b73a73aff, 259 s of
CPU on three threads, 3.4 GB peak memory).

.. list-table:: Worst path ending in each unit, commit 12ae535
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
     - -108.2
     - ``u_ctrl.next_q``
   * - rx
     - -18.3
     - ``u_frame.u_stream.stream_q``
   * - guard
     - +232.1
     - ``g_port[1].s1_copy_q``
   * - target
     - -115.4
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

tx's worst path is the second control-frame pick: the peer served a cycle before, through the
choice of the longest wait, into ``next_q``. Its nets of 36 to 68 loads are not buffered before
repair, and d9bff3e, with the same pick logic, gave tx +99.5 ps. rx's worst path starts in tx's
fetch stage and runs through tx's frame choice and ``ack_sent_valid`` into rx's stream state. The
target's runs from a write slot's element into a response descriptor's macro address. Neither the
target's new marks of old frames nor its push stamp is on it; those paths have 1,356 ps of slack.

Not covered here
----------------

Synthesis times setup and reset recovery at the slow corner only. Hold, removal, the fast corner,
the clock tree and the reset tree as built are timed by the layout flow, which reads
``syn/layout/hsk_layout.sdc`` (section Layout below).

Layout
------

``make pnr`` lays out the block unit by unit at full size, from one flow configuration and one SDC
(``syn/layout/``, described in ``syn/README.rst``). Each unit is synthesized alone with its RAM
macros, placed and routed on ASAP7 with both corners loaded, and then checked. Unit inputs that are
inputs of the block, ``rst_ni`` among them, get 0 ps of minimum input delay as in the block
constraints, and the inputs from other units get the input credit. A unit passes when every net is
routed, the router reports no DRC violation, no path group has negative setup or hold slack at
``WC`` or ``BC``, the final constraints give those minimum delays, the input credit is no larger
than the unit's earliest clock latency at ``BC``, and the routed netlist is proved equal to the
unit's RTL. The proof runs even when the
report check fails, and it starts both designs from two cycles of reset. At the end ``make pnr``
checks the credit against the layouts of all eight units, which fails while any of them has none.

Clock tree
^^^^^^^^^^

Ingress, target and complete came out of the tree builder with 300 to 332 ps of skew and tens of
thousands of hold buffers, while the other units had 8 to 26 ps. We reproduced it on ingress
(current RTL, one placement) by building only the tree, several times over, and reading its latency
at both corners:

.. list-table:: Clock tree of ingress, one placement
   :header-rows: 1

   * - Tree
     - Latency at ``WC`` (ps)
     - Skew at ``WC`` (ps)
     - Earliest latency at ``BC`` (ps)
   * - Macros placed by the macro placer, default tree
     - 208 to 507
     - 300
     - 116
   * - Macros in columns at the side edges, default tree
     - 256 to 477
     - 221
     - 156
   * - The same, minimum input delay raised from 200 to 600 ps
     - 352 to 364
     - 12
     - 191
   * - The same, tree built without looking at the data paths
     - 364 to 372
     - 8
     - 198
   * - The same, skew limited to 40 ps
     - 337 to 346
     - 10
     - 184

Latency and skew at ``WC`` are those that the tree builder reports. The earliest ``BC`` latency is
that of timing after the tree, over registers and macros alike.

The tree builder is timing-driven. When the minimum input delay is far below its own latency, it
shortens the branches to the sinks that input ports feed, to save hold buffers on those paths, and
leaves the rest of the tree deep. Ingress addresses its write-data macros straight from
``wdb_rd_wtag_i``, target addresses its response data buffer from ``rsb_rd_unit_i``, and complete
writes all eight read-data banks straight from ``rdb_wr_i``, so in these three units a large share
of the sinks was pulled early. The early macros then launch read data into registers that see the
clock up to 300 ps later, which asks for hold padding on every read-data bit, and in complete on
every input of the bank-to-lane crossbar. The units that kept 8 to 26 ps of skew were not examined
in the same way. Buffer spacing and cluster size (``CTS_BUF_DISTANCE``, ``CTS_CLUSTER_SIZE``,
``CTS_CLUSTER_DIAMETER``) moved the latency and the skew by 15 ps at most.

The tree is now built with a skew limit of 40 ps, which is an option of the layout tool and is
set in ``tools/``. The RAM macros are placed in columns at the left and right edges of the core,
in name order and with their pins towards the middle (``syn/layout/macro_place.tcl``), which keeps
the banks of one buffer together and leaves the middle of the core in one piece for the tree.

Every input from another unit still needs hold padding of about the ``WC`` latency less the
credit, because the credit is one figure for both corners and is bounded by the ``BC`` latency. A
block input needs padding of the whole latency. The guard's earliest register, 113.6 ps after the
edge at ``BC``, set the credit to 100 ps in place of 200 ps. The CSR's tree is now the smallest, at
103.6 ps (section Layouts with the block inputs at 0 ps). Registering wide inputs in the RTL would
move that padding to other paths, not remove it.

Layouts of this tree
^^^^^^^^^^^^^^^^^^^^

Every unit was laid out again on this round's trees, one at a time, with ``make pnr
PNR_UNITS=<unit>`` and four or five threads, beside test runs on the machine's other cores. The
configuration and constraints are those of the sections below, with the block inputs at 0 ps, the
100 ps credit on unit inputs and the 40 ps skew limit, and rx has settings of its own (below). The
RTL of every unit is that of this tree: CSR, ingress, the shaper, the guard and complete did not
change after the commits named.

.. list-table:: Unit layouts of this tree
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Routed, DRC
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
   * - ``hsk_guard``
     - 7760dce
     - 14,643
     - 286.9 / 429.2
     - 57.5 / 22.6
     - yes, 0
     - equal
     - 75 s
   * - ``hsk_complete``
     - af5477a
     - 241,811
     - 370.3 / 1,119.5
     - 72.0 / 32.5
     - yes, 0
     - equal
     - 512 s
   * - ``hsk_rx``
     - 0a77799
     - 132,512
     - -298.0 (fails) / 190.5
     - 73.4 / 27.7
     - yes, 0
     - equal
     - 819 s
   * - ``hsk_tx``
     - 0a77799
     - 218,230
     - -206.7 (fails) / 192.8
     - 75.5 / 29.8
     - yes, 0
     - equal
     - 580 s
   * - ``hsk_target``
     - c9ecb27
     - 194,032
     - -383.1 (fails) / 339.0
     - 36.6 / 14.6
     - yes, 0
     - equal
     - 711 s

Slacks are those of the clock's path group. "Equal" means that the routed netlist was proved equal
to the RTL with x free.

rx now holds 24 macros: ten of 256x256 for the response ring, ten of 64x256 for the landing buffer
and four register files. In the square core of the other units they stood in two columns a side,
and the 256-bit buses of the outer columns had to cross the inner ones. Global routing asked for
about 1.5 times the tracks there, wider channels still left 232 violations on wires over the inner
macros, and a tall core (aspect ratio 3.3) with one column a side left 782 at cells packed against
the pin faces and 600 at the register files, which stood in notches between the wide macros. rx
therefore places its banks balanced over the two sides, with the pin faces of a column aligned and a
soft placement blockage of 8 um in front of them, at 30% utilization and a placement density of
0.5. That layout routes with no violation and meets hold. Its register-to-register paths miss
setup at ``WC`` by 4.3 ps, and the inputs by up to 298.0 ps (239 endpoints, total -16,657 ps): in
the tall core a MAC RX data pin can lie hundreds of microns from its flop in the parser, and the
hold padding that the 0 ps minimum input delay asks for runs along that wire. A core closer to
square, with the macros of one side in one column, needs a different macro arrangement (rows along
the top and bottom as well), which was not tried.

tx routes clean, meets hold and is proved equal, but misses setup at ``WC`` by 206.7 ps on 446
endpoints (total -15,526 ps), every one an output. Its register-to-register paths meet the clock by
29.8 ps. The worst path runs from the fetch stage's descriptor pointer through the frame choice to
``ack_sent_valid_o``: the acknowledgement deadlines add the second sample of slot 0 to that output,
on top of the combinational paths from ``sess_up_i`` that failed before. Between the two 1,200 ps
port budgets and the 50 ps of uncertainty these paths have 550 ps inside the unit, and they need a
register on one side.

The target, at the 40% utilization of the port fixes' layout, left 15,242 violations after detailed
routing, most on wires over the macros of its read response buffers, in two runs with four and five
threads that gave the same counts. Its RTL differs from that layout only by the marks of old frames
and the decision source. At 35% it routes with no violation, meets hold and is proved equal, but
misses setup at ``WC`` by 383.1 ps on 47 endpoints (total -6,281 ps), the worst from ``hbm_rsp_i``
into the read data FIFO, and by 16.3 ps between registers. As in rx, the larger core puts input pins
further from their flops, and the hold padding for the 0 ps minimum input delay runs along those
wires.

``make pnr-credit`` over the eight layouts in the table passes: the CSR's 103.6 ps is the earliest
``BC`` latency of any unit, against the 100 ps credit.

Layouts of the port fixes
^^^^^^^^^^^^^^^^^^^^^^^^^

Guard, target, complete, tx and rx were laid out again once their fixes at the ports had landed on
main. The configuration and constraints are those of the section below, with the block inputs at
0 ps, the 100 ps credit on unit inputs and the 40 ps skew limit. Each unit ran alone, by
``make pnr PNR_UNITS=<unit> PNR_CORES=4`` at lower priority, on a machine shared with other jobs
(between 12 and 55 runnable jobs on its eight cores). Every unit was run at full size. The table
names the commit that each run started from and the last commit that changed the unit's own RTL
files. Main had the same RTL for that unit when the run started.

.. list-table:: Unit layouts of the port fixes
   :header-rows: 1

   * - Measure
     - ``hsk_guard``
     - ``hsk_target``
     - ``hsk_complete``
     - ``hsk_tx``
     - ``hsk_rx``
   * - Commit of the tree
     - 23c09ec
     - 23c09ec
     - a0465d0
     - 99989f3
     - f5488fb
   * - Last change of the unit's own RTL files
     - e07b04d
     - c8436e8
     - 961f921
     - 0555dcc
     - 68abffc
   * - Cells after synthesis
     - 14,643
     - 193,537
     - 241,811
     - 217,793
     - 173,110
   * - Registers
     - 3,021
     - 41,204
     - 47,232
     - 35,713
     - 34,421
   * - Macros
     - 12
     - 44
     - 8
     - 8
     - 18
   * - Worst slack after synthesis (ps)
     - 338.2
     - -401.8
     - 362.1
     - -238.5
     - -285.8
   * - Input bits at 0 ps, with the credit
     - 1, 830
     - 1,053, 1,639
     - 1,347, 3,034
     - 2, 5,048
     - 1,156, 380
   * - Utilization of the core
     - 42%
     - 49%
     - 45%
     - 47%
     - 44%
   * - Clock tree at ``WC`` (ps)
     - latency 248.2 to 268.2, skew 20.0
     - latency 475.5 to 488.4, skew 12.9
     - latency 441.7 to 450.4, skew 8.7
     - latency 466.6 to 480.4, skew 13.8
     - latency 427.2 to 436.1, skew 8.9
   * - Earliest clock latency at ``BC`` (ps)
     - 128.0
     - 231.2
     - 217.7
     - 227.1
     - 214.1
   * - Hold buffers after the tree, after global routing
     - 4,174, 1,581
     - 45,708, 33,313
     - 33,910, 18,710
     - 51,803, 9,390
     - 20,386, 9,874
   * - Every net routed
     - yes
     - yes
     - yes
     - yes
     - yes
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Setup slack at ``WC`` / ``BC`` (ps)
     - 286.9 / 429.2
     - 80.6 / 415.1
     - 370.3 / 1,119.5
     - -194.1 (fails) / 160.9
     - 0.1 / 258.7
   * - Hold slack at ``WC`` / ``BC`` (ps)
     - 57.5 / 22.6
     - 62.9 / 5.5
     - 72.0 / 32.5
     - 73.6 / 32.5
     - 74.4 / 28.1
   * - Routed netlist equal to the RTL (x free)
     - proved in 4 s
     - proved in 176 s
     - proved in 96 s
     - proved in 153 s
     - proved in 104 s
   * - Run time, synthesis to proof
     - 2 minutes
     - 9 minutes
     - 8 minutes
     - 12 minutes
     - 12 minutes

Slacks are those of the clock's path group, and the reset pins have more slack at every corner.
The worst slack after synthesis is taken with an ideal clock and before any repair. The input bits
count the unit's input ports by their minimum delay in the final constraints. The guard's single
bit at 0 ps is ``rst_ni``, target's 1,053 are ``rst_ni`` and ``hbm_rsp_i``, complete's 1,347 are
``rst_ni`` and ``fab_req_i``, tx's two are ``rst_ni`` and ``mac_tx_rsp_i``, and rx's 1,156 are
``rst_ni`` and ``mac_rx_req_i``. Hold buffers count every pass of the repair in each stage.

Guard and target pass every check of the layout and are proved equal to their RTL with x free.
Target's hold repair after the tree stopped at the flow's limit on buffers (45,708), and the repair
after global routing closed hold with 33,313 more. Its worst hold slack at ``BC`` is 5.5 ps, which
is inside the 10 ps margin that the repairs aim for but not negative.

Complete passes every check as well, with hold closed after the tree and again after global
routing. A first run of complete, from 1e9df1a, was stopped during global routing, because a
further change of complete's deadline flag (961f921) landed on main a minute after it started.
The run in the table is of the RTL with that change.

tx routes clean, meets hold at both corners and setup at ``BC``, and its routed netlist is proved
equal to its RTL. It misses setup at ``WC`` by 194.1 ps on 16 outputs, with a total of -1,705.2 ps.
Every failing path runs combinationally from rx's session state (``sess_up_i``) to an output of
the unit. Between the two 1,200 ps port budgets and the 50 ps of uncertainty such a path has
550 ps inside the unit, and the worst takes 739 ps. These are paths of the RTL, which needs a
register on one side of each, so no layout setting was changed for them. The hold repair after
the tree stopped at the flow's limit on buffers (51,803), and the repair after global routing
closed hold. The failing endpoints at ``WC``, each with its worst start point:

.. list-table:: Setup misses of tx at ``WC``
   :header-rows: 1

   * - Endpoint
     - Start point
     - Slack (ps)
   * - ``ack_sent_valid_o``
     - ``sess_up_i[21]``
     - -194.1
   * - ``ack_sent_peer_o[1]``
     - ``sess_up_i[21]``
     - -177.1
   * - ``link_peer_o[1]``
     - ``sess_up_i[21]``
     - -177.0
   * - ``link_peer_o[0]``
     - ``sess_up_i[21]``
     - -131.5
   * - ``ack_sent_peer_o[0]``
     - ``sess_up_i[21]``
     - -130.0
   * - ``ack_sent_peer_o[2]``
     - ``sess_up_i[20]``
     - -112.4
   * - ``desc_rd_valid_o``
     - ``sess_up_i[49]``
     - -105.1
   * - ``grant_ready_o``
     - ``sess_up_i[49]``
     - -97.7
   * - ``link_peer_o[2]``
     - ``sess_up_i[20]``
     - -91.1
   * - ``rsp_ready_o``
     - ``sess_up_i[49]``
     - -87.3
   * - ``link_peer_o[3]``
     - ``sess_up_i[21]``
     - -71.8
   * - ``ack_sent_peer_o[3]``
     - ``sess_up_i[21]``
     - -70.3
   * - ``link_peer_o[4]``
     - ``sess_up_i[20]``
     - -69.1
   * - ``ack_sent_peer_o[4]``
     - ``sess_up_i[20]``
     - -67.9
   * - ``link_peer_o[5]``
     - ``sess_up_i[20]``
     - -63.4
   * - ``ack_sent_peer_o[5]``
     - ``sess_up_i[20]``
     - -59.3

The same outputs failed in the layout of tx before the skew limit (section Earlier layouts), then
from ``sess_restart_valid_i``.

tx changed three times while it was being laid out, so it was run four times. The run from d6fe1f5
stopped during global routing because the disk was full. The run from f5488fb, with the
control-frame pick by wait value (93ffc1c), finished and gave the figures in the table, apart from
139 s for the proof. The run from ef2098f, with the picks encoded before their registers (2b28491),
was stopped when the next change landed. The table gives the run from 99989f3,
whose only change of tx since f5488fb is the encoding of the shown peer's index (0555dcc).
Synthesis gave the same number of cells, and every layout figure came out as before.

rx passes every check. Its worst setup path at ``WC`` has 0.1 ps to spare and runs from ``rst_ni``
to the MAC RX ready (``mac_rx_rsp_o``), which is ``rst_ni`` itself. The path has no logic, but the
ready is taken from the reset net behind six hold buffers, which ``rst_ni`` needs at 0 ps of minimum
delay, and behind the buffering of its tens of thousands of loads. So the 550 ps between the port
budgets is nearly all spent in buffers, and a small change of the reset net can turn it negative.
A register or a separate branch of ``rst_ni`` for the ready would remove the risk.

``make pnr-credit`` over all eight units passes. It read these five layouts and those of CSR,
ingress and the shaper from 13d8cec, whose reports were copied into the same build folder. The
CSR's 103.6 ps is still the earliest ``BC`` latency of any unit, so the 100 ps credit holds, and
among the five units here the guard's 128.0 ps is the earliest.

Layouts with the block inputs at 0 ps
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The unit constraints used to give every input the 100 ps credit, although the APB, fabric, MAC,
HBM and reset inputs come from outside the block, where nothing is known of the launch. They now
get 0 ps, as in the block constraints, and the report check reads the final constraints to confirm
it. CSR, ingress and the shaper were laid out again with ``make pnr PNR_UNITS=<unit> PNR_CORES=4``,
one at a time, on a machine loaded with 15 to 50 runnable jobs on its eight cores. The shaper was
laid out as shipped, with its grant bypass from the ingress handshake. The first ingress run was on
c65f274, which has the same RTL as 13d8cec and differs in its layout settings only by the repair
margins of ingress.

.. list-table:: Unit layouts with the block inputs at 0 ps
   :header-rows: 1

   * - Measure
     - ``hsk_csr``
     - ``hsk_ingress`` (first)
     - ``hsk_ingress`` (second)
     - ``hsk_shaper``
   * - Commit of the tree
     - 13d8cec
     - c65f274
     - 13d8cec
     - 13d8cec
   * - Last change of the unit's own RTL files
     - 6a18753
     - 8487cac
     - 8487cac
     - eb0de17 (grant bypass)
   * - Cells after synthesis
     - 42,114
     - 103,741
     - 103,741
     - 121,807
   * - Registers
     - 10,090
     - 22,140
     - 22,140
     - 20,206
   * - Macros
     - none
     - 49
     - 49
     - none
   * - Worst slack after synthesis (ps)
     - 262.0
     - -132.1
     - -132.1
     - -65.3
   * - Input bits at 0 ps, with the credit
     - 59, 442
     - 1,347, 956
     - 1,347, 956
     - 1, 166
   * - Utilization of the core
     - 44%
     - 46%
     - 46%
     - 43%
   * - Clock tree at ``WC`` (ps)
     - latency 215.7 to 222.1, skew 6.3
     - latency 342.1 to 372.4, skew 30.4
     - the same tree
     - latency 266.5 to 270.5, skew 3.9
   * - Earliest clock latency at ``BC`` (ps)
     - 103.6
     - 174.7
     - 174.2
     - 131.0
   * - Hold buffers after the tree, after global routing
     - 1,868, 594
     - 25,418, 14,010
     - 25,418, 15,958
     - 1,075, 1,462
   * - Every net routed
     - yes
     - yes
     - yes
     - yes
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
   * - Setup slack at ``WC`` / ``BC`` (ps)
     - 302.6 / 432.4
     - -2.6 (fails) / 262.5
     - 30.8 / 279.4
     - 529.4 / 1,193.2
   * - Hold slack at ``WC`` / ``BC`` (ps)
     - 56.0 / 37.8
     - 86.6 / 27.9
     - 86.5 / 28.1
     - 62.1 / 27.8
   * - Routed netlist equal to the RTL (x free)
     - proved in 27 s
     - proved in 98 s
     - proved in 67 s
     - proved in 187 s
   * - Run time, synthesis to proof
     - 4 minutes
     - 9 minutes
     - 13 minutes
     - 15 minutes

Slacks are those of the clock's path group, and the reset pins have more slack at every corner.
The input bits count the unit's input ports by their minimum delay in the final constraints: the
CSR's 59 are ``rst_ni`` and ``apb_req_i``, ingress's 1,347 are ``rst_ni`` and ``fab_req_i``, and
the shaper has ``rst_ni`` alone. CSR and the shaper pass every check, and the shaper's earlier pass
(section Layouts after the change) was of its RTL before the bypass.

With the fabric inputs at 0 ps, ingress took 25,418 hold buffers after the tree in place of 17,552.
The first run missed setup at ``WC`` by 2.6 ps on the path from ``tag_free_rd_tag_i[2]`` to
``u_caps.both_room_q[0]``. That input comes from complete and keeps the credit, but five hold
buffers sit on its net ahead of the branch to this path, for the shorter paths from the same bit.
The repair after global routing had met setup on estimated wires, with 14 ps to spare, and the hold
padding placed after it and the routed wires took more than that. The second run keeps 20 ps of setup margin in the
repair after global routing, for ingress alone (``syn/layout/grt_margins.tcl``, next to the 40 ps
of hold margin). The stages before global routing gave the same tree and the same buffers, and
ingress now passes every check with 30.8 ps of setup slack at ``WC``.

The credit check over CSR, ingress and the shaper passes, with the CSR's 103.6 ps as the smallest
``BC`` latency. The other five units were laid out afterwards on their RTL of that round (section
Layouts of the port fixes).

Layouts of 6a18753
^^^^^^^^^^^^^^^^^^

CSR and ingress were laid out on main at 6a18753 with the configuration above (skew limit, macro
columns, 100 ps credit), by ``make pnr PNR_UNITS=<unit> PNR_CORES=4``. Their RTL has not changed
since the complete and CSR split. The RTL of rx, tx, target and complete was changing on other
branches at the time, so those units were left for later. The machine ran at a load of about 50
runnable jobs on its eight cores, so the run times are several times those of a quiet machine.

.. list-table:: Unit layouts on 6a18753
   :header-rows: 1

   * - Measure
     - ``hsk_csr``
     - ``hsk_ingress`` (first)
     - ``hsk_ingress`` (second)
   * - Commit of the RTL, of the layout configuration
     - 6a18753, 6a18753
     - 6a18753, 6a18753
     - 6a18753, 42b24a9 from global routing on
   * - Cells after synthesis
     - 42,114
     - 103,741
     - 103,741
   * - Registers
     - 10,090
     - 22,140
     - 22,140
   * - Macros
     - none
     - 49
     - 49
   * - Worst slack after synthesis (ps)
     - 262.0
     - -132.1
     - -132.1
   * - Utilization of the core
     - 44%
     - 44%
     - 45%
   * - Clock tree at ``WC`` (ps)
     - latency 215.8 to 217.6, skew 1.8
     - latency 339.6 to 351.4, skew 11.8
     - the same tree
   * - Earliest clock latency at ``BC`` (ps)
     - 102.9
     - 161.7
     - 162.5
   * - Hold buffers after the tree, after global routing
     - 1,022, 536
     - 17,552, 2,878
     - 17,552, 11,065
   * - Every net routed
     - yes
     - yes
     - yes
   * - Router DRC violations
     - 0
     - 0
     - 0
   * - Setup slack at ``WC`` / ``BC`` (ps)
     - 298.9 / 425.4
     - 56.1 / 291.1
     - 53.0 / 289.8
   * - Hold slack at ``WC`` / ``BC`` (ps)
     - 58.6 / 42.6
     - -7.1 (fails) / 10.0
     - 30.8 / 25.6
   * - Routed netlist equal to the RTL (x free)
     - proved in 193 s (54 s of CPU)
     - proved in 515 s (197 s of CPU)
     - proved in 203 s (189 s of CPU)
   * - Run time
     - 10 minutes to the reports, 17 with the proof
     - 53 minutes to the reports, 67 with the proof
     - 11 minutes from global routing to the reports, 20 with the proof

Slacks are those of the clock's path group. The reset pins (the asynchronous group) have more
slack at every corner. CSR passes every check of ``make pnr``. Its earliest register sees the clock
102.9 ps after the edge at ``BC``, the smallest tree of any unit layout so far, so the 100 ps credit
holds with 2.9 ps to spare (the guard's earliest register is at 115.4 ps).

The first layout of ingress failed hold at ``WC`` by 7.1 ps, on the path from ``wdb_rd_wtag_i[2]``
to the address pin of a write-data macro (``u_wdata.gen_macro[0]``, column 3). Ingress addresses
its write-data macros straight from its ports, and the macros sit in the side columns, so these are
long wires. The repair after global routing had left the path its 10 ps of margin on estimated
wires, and the routed wires took 17 ps of it. The second attempt keeps 40 ps of hold margin in that
repair, for ingress alone (``PRE_GLOBAL_ROUTE_TCL`` in ``syn/layout/config.mk``, commit 42b24a9),
while the repairs after placement and after the tree keep 10 ps. The stages before global routing
do not read the hook, so the second attempt ran the flow again from global routing on the first
attempt's placement and tree. The repair then added 11,065 hold buffers in place of 2,878, and
ingress passes every layout check with 30.8 ps of hold slack at ``WC``. The earliest register of
ingress sees the clock at 162.5 ps at ``BC``, well above the credit.

Layouts after the change
^^^^^^^^^^^^^^^^^^^^^^^^

The runs below were made with ``make pnr PNR_UNITS=<unit> PNR_CORES=4`` on a machine whose load
stayed between 30 and 100 runnable jobs on its eight cores, so their run times are several times
those of a quiet machine. Synthesis for layout now keeps the registers of the RTL by name, which
left complete with 240,526 cells in place of 241,773. Every run below used the RTL of 84bbbdc, and
the commit named in the table is that of the layout scripts and constraints (the skew limit and the
100 ps credit are in every one but the first guard run). All proofs below required the netlist to
agree for every value of an x in the RTL. The complete and CSR split and the target split were
merged after these runs, so the layout of complete is that of its RTL before the split. The
shaper's grant bypass from the ingress handshake (eb0de17) also came later, so the shaper column
is of its RTL before the bypass. The shaper as shipped is in the section above.

.. list-table:: Unit layouts with the skew limit
   :header-rows: 1

   * - Measure
     - ``hsk_guard`` (first)
     - ``hsk_guard``
     - ``hsk_shaper``
     - ``hsk_complete``
   * - Commit of the layout scripts
     - 2e9a502 with the macro columns and registers kept, credit 200 ps, no skew limit
     - ab9a78b
     - 6c3f467
     - 420e5cc
   * - Cells after synthesis
     - 14,619
     - 14,619
     - 119,457
     - 240,526
   * - Registers
     - 3,020
     - 3,020
     - 20,206
     - 46,988
   * - Worst slack after synthesis (ps)
     - 326.9
     - 326.9
     - -171.2
     - -258.8
   * - Clock tree at ``WC`` (ps)
     - latency 230 to 242, skew 11.6
     - latency 226 to 253, skew 27.1
     - latency 275 to 285, skew 10.6
     - latency 432 to 453, skew 20.6
   * - Earliest clock latency at ``BC`` (ps)
     - 113.6
     - 115.4
     - 134.0
     - 215.0
   * - Hold buffers after the tree, after global routing
     - 363, 1,528
     - 3,195, 1,461
     - 2,248, 1,406
     - 54,130, 16,627
   * - Every net routed
     - yes
     - yes
     - yes
     - yes
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
   * - Setup slack at ``WC`` / ``BC`` (ps)
     - 271.5 / 421.0
     - 271.8 / 421.2
     - 494.6 / 1,171.1
     - 265.1 / 1,056.3
   * - Hold slack at ``WC`` / ``BC`` (ps)
     - 42.1 / 24.6
     - 63.4 / 30.1
     - 74.3 / 33.8
     - 74.3 / 33.8
   * - Input credit check
     - fails (200 ps against 113.6 ps)
     - passes (100 ps against 115.4 ps)
     - passes (100 ps against 134.0 ps)
     - passes (100 ps against 215.0 ps)
   * - Routed netlist equal to the RTL
     - proved in 25 s
     - proved in 41 s
     - proved in 77 s
     - proved in 21 minutes (555 s of CPU on four threads)
   * - Run time
     - 7 minutes
     - 16 minutes
     - 24 minutes
     - 75 minutes to the reports, 96 with the proof

The first guard run came before the credit was lowered and the skew limit was set. It passed every
check but the new credit check, which is how the 113.6 ps came to light, and its figures are kept
because that latency set the credit. The second run, with the skew limit and the 100 ps credit,
passes every check, and its earliest register now sees the clock at 115.4 ps.

Complete now passes every check at full size, and its routed netlist is proved equal to its RTL. Hold closed after the tree (18,340
endpoints, most of them ``rdb_wr_i`` into the bank pins) and again after global routing, with
70,757 hold buffers in all against about 110,000 and a failed repair before. The design uses 47%
of its core. The tightest spot of global routing sits in the middle of the core, away from the
read-data buffer banks, where the earlier run stopped at 147%. The detailed router started from
28,623 violations and ended with none.


Earlier layouts
^^^^^^^^^^^^^^^

The figures below were measured by ``make pnr PNR_UNITS=<unit> PNR_CORES=3`` before the skew limit,
the macro columns and the lower credit, with 200 ps of credit and the registers free to merge in
synthesis. They are kept for comparison. The RTL of guard, CSR, ingress, shaper and complete has not
changed since, rx and tx were laid out before their latest changes, and target before a last small
change to its response and write paths. Slacks are the worst over the register paths, the port
paths and the asynchronous reset pins. The run time covers synthesis, layout, the report check and
the proof.

.. list-table:: Unit layouts at full size, measured by ``make pnr``
   :header-rows: 1

   * - Measure
     - ``hsk_guard``
     - ``hsk_csr``
     - ``hsk_ingress``
     - ``hsk_shaper``
     - ``hsk_rx``
     - ``hsk_tx``
     - ``hsk_target``
     - ``hsk_complete``
   * - Cells after synthesis
     - 14,682
     - 41,943
     - 105,961
     - 119,050
     - 196,253
     - 190,544
     - 207,411
     - 241,773
   * - Registers
     - 3,034
     - 10,089
     - 22,139
     - 20,206
     - 45,287
     - 34,519
     - 43,622
     - 46,984
   * - Macros
     - 12
     - none
     - 49
     - none
     - 10
     - 8
     - 44
     - 8
   * - Worst slack after synthesis (ps)
     - -30
     - 362
     - -166
     - -166
     - -283
     - -564
     - -352
     - -279
   * - Utilization of the core
     - 41%
     - 43%
     - 45%
     - 43%
     - 43%
     - 43%
     - 49%
     - 42%
   * - Clock tree at ``WC`` (ps)
     - latency 197 to 222, skew 26
     - latency 227 to 236, skew 9
     - latency 208 to 507, skew 300
     - latency 265 to 273, skew 8
     - latency 382 to 396, skew 13
     - latency 402 to 410, skew 8
     - latency 280 to 612, skew 332
     - latency 487 to 787, skew 300
   * - Hold buffers
     - 1,523
     - 626
     - 27,611
     - 1,492
     - 7,767
     - 15,319
     - 76,135
     - 109,891
   * - Every net routed
     - yes
     - yes
     - yes
     - yes
     - yes
     - yes
     - yes
     - no (global route stopped)
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - not reached
   * - Setup slack at ``WC`` (ps)
     - 315.1
     - 321.2
     - 31.4
     - 642.5
     - 61.5
     - -193.4 (fails)
     - 129.6
     - not reached
   * - Hold slack at ``WC`` (ps)
     - 74.8
     - 77.9
     - 46.1
     - 71.0
     - 71.5
     - 59.8
     - 37.3
     - not reached
   * - Setup slack at ``BC`` (ps)
     - 439.8
     - 439.0
     - 282.6
     - 1236.4
     - 299.6
     - 181.6
     - 953.1
     - not reached
   * - Hold slack at ``BC`` (ps)
     - 17.9
     - 38.1
     - 19.8
     - 34.5
     - 24.0
     - 33.8
     - 28.0
     - not reached
   * - Routed netlist equal to the RTL
     - proved
     - proved
     - proved
     - proved
     - no answer in 1,800 s
     - proved
     - not finished
     - no routed netlist
   * - Run time
     - 4 minutes
     - 4 minutes
     - 8 minutes
     - 10 minutes
     - 28 minutes
     - 15 minutes
     - 15 minutes before the proof
     - 29 minutes to the stop

The proofs take the registers as free (not paired one to one) and compare the macros at their pins.
Guard, CSR, ingress and shaper were proved in their ``make pnr`` runs before the proof named the
reset, and again from reset with the same script afterwards. Both proofs passed for each.
The clock tree figures are those that the tree builder reports before timing repair. The hold
buffers are those inserted after the tree and after global routing.

Guard, CSR, ingress and shaper pass every check. rx passes the layout checks, but its proof gave no
answer. A first try (900 s, one thread, no reset named) and a second one (1,800 s, one thread, from
reset) both ran out of time before the search had related the 45,861 registers of the RTL to the
45,287 of the netlist. A third try on two threads was stopped after a few minutes, to leave the
machine's memory to the layout of target. tx, of about the same size, was proved in 5 minutes on
three threads, so a proof of rx on three threads is the next step.

tx routes clean and meets hold, but misses setup at ``WC`` by 193.4 ps on 16 outputs. Every one of
them is a combinational path from an input to an output, for example ``sess_restart_valid_i`` to
``ack_sent_peer_o[0]``, which has 600 ps inside the unit between the two 1,200 ps port budgets and
takes about 740. The other ends are ``link_peer_o``, ``ack_sent_valid_o``, ``desc_rd_valid_o``,
``rsp_ready_o`` and ``grant_ready_o``. The fix belongs in tx's RTL, with a register on one side of
each path. Its routed netlist is proved equal to the RTL, in 5 minutes on three threads.

Target was laid out after its timing changes. Its tree came out with 332 ps of
skew, like those of ingress and complete, and the hold repair after the tree stopped at its buffer
limit (48,975), but the repair after global routing closed hold, and target routes clean and meets
setup and hold at both corners. Its proof had run for 10 minutes on three threads without an answer
when these figures were written down, and its result is not recorded here.

Complete fails, as described below.

Ports and hold
^^^^^^^^^^^^^^

The guard was the first unit through the flow, and it failed on its ports. Its staged rows from the
CSR (``commit_i``) went through the offset subtract into the commit queue, which took about
1,600 ps behind the 1,200 ps input delay. With the minimum input delay at 0 ps, every input needed
hold padding as long as the clock tree (up to 344 ps at ``WC``), and the padding on ``commit_i``
pushed the same paths past the clock. That run had -35.7 ps of setup slack at ``WC`` and -175.0 and
-113.8 ps of hold slack at ``WC`` and ``BC``, all on paths from input ports.

We fixed it in two steps. The guard now registers ``commit_i`` before the subtract (see the guard
document), which leaves those input paths nearly the whole cycle. That alone still failed hold on
the new register, by 23.8 ps at ``WC`` and 46.4 ps at ``BC``, because the hold repair stopped at the
flow's limit on buffers (4,445 after the tree and 5,339 after global routing) with most inputs padded
by a whole tree. The constraints now credit 200 ps of minimum input delay for the clock insertion at
the driving register, which sits on the same tree (reason in ``syn/README.rst``). With both changes
the guard passes with 1,523 hold buffers.

Complete
^^^^^^^^

Complete (241,773 cells, 46,984 registers, 8 macros of 256x256) did not route. Its clock tree
reached the registers after 487 to 787 ps at ``WC``, with 300 ps of skew and a slew of up to 223 ps at
a register, so thousands of input paths (200 ps credited) and register paths needed hold padding.
The repair after the tree stopped at its limit of 58,321 buffers, and the repair after global
routing added about 51,600 more. It then estimated 8 ps of setup slack and -0.5 ps of hold slack,
but the rerouting of the crowded die stopped on congestion (up to 147% of the tracks near
the read-data buffer macros). The run took 29 minutes to that point. There is no routed netlist, so
there is no DRC count, no corner slack and no proof.

A first run with the 0 ps minimum input delay failed the same way earlier (320 to 651 ps of tree
latency, 57,834 hold buffers at the limit), and we stopped it during global routing.

A second attempt gave the unit more room (``CORE_UTILIZATION=30`` and ``PLACE_DENSITY=0.50`` on the
``make pnr`` command line, on two cores, with 32% of the core used). It did not help the tree, which
reached the registers after 245 to 648 ps with 403 ps of skew, and 23,731 endpoints missed hold
after it. The repair stopped again at its buffer limit (58,881). We stopped that run at the start of global
routing, 14 minutes in, because the machine was short of memory and the outcome was already clear.

The cause is the clock tree, not a path in the RTL, and the section Clock tree above gives what
made it so. With the skew limit and the macro columns the tree came out balanced, hold closed after
the tree, and global routing converged (section Layouts after the change).

Proofs
^^^^^^

Every proof takes the RTL's x as free, so the netlist has to agree for every value that such an x
could take. An x comes from a read that can pass the end of an array with fewer than 2^n entries.
It is harmless where the index never gets there, but the proof then has to find that out over the
whole unit, and for rx and target it gave no answer. Taking x as don't care lets an x of the RTL
take whatever value the netlist has. That is a weaker claim, so the proof script in ``tools/`` no
longer uses it, and a proof that gives no answer fails.

On main at 6a18753, the reference that the proof writes from the RTL reports no such read in rx.
Its item queue now reads through a view padded to 64 entries with tied rows, and the x left in the
reference (``writes_plus[count]`` in ``hsk_rx_req.sv``) is bounded within one cycle, since
``count`` never exceeds the four lanes. Target has one such read left. The W FIFO of ``hsk_target_wr_drain.sv``
has three entries of 1,153 bits (``WDepth``), and ``hsk_fifo.sv`` line 29 reads ``mem_q[rd_ptr_q]``
with a two-bit pointer that never reaches 3. The fix belongs in ``hsk_fifo``: read through a view
padded to 2^n entries with tied rows, as rx's item queue does. Every other ``hsk_fifo`` in the block
has a power-of-two depth.

We proved the synthesized netlists of rx and target from main at 6a18753 (the layout's own
synthesis with registers kept by name, the hints of synthesis, four threads, 7,200 s), by the
steps that ``make pnr-proof-<unit>`` now runs. To check that the fix is enough, we also synthesized and proved
target with the padded read in a copy of the tree, whose reference then reported no read past an
array end.

.. list-table:: Proofs of synthesized netlists, x free
   :header-rows: 1

   * - Unit
     - RTL
     - Registers in the netlist
     - Result
   * - rx
     - 6a18753
     - 45,415
     - proved in 1,327 s (423 s of CPU, 4.3 GB)
   * - rx, by ``make pnr-proof-hsk_rx``
     - 433675f (the same RTL)
     - 45,415
     - proved in 554 s (495 s of CPU)
   * - target
     - 6a18753
     - 41,202
     - no answer after 65 minutes (954 s of CPU), stopped
   * - target
     - 6a18753 with the padded FIFO read
     - 41,202
     - proved in 3,209 s (684 s of CPU, three threads at lower priority)

So rx's synthesized netlist is proved equal to its RTL with the full claim. The proof of target
on 6a18753 that gave no answer was stopped after 65 minutes, because it had made no progress that
the log shows and the layout of ingress needed the CPU. ``hsk_fifo`` now reads through a padded
view, and on the RTL of the tree with the input registers ``make pnr-proof-hsk_target`` proved
target's synthesized netlist equal to its RTL with x free, in about 15 minutes on a machine with
one CI run beside it. rx's proof was not rerun on that tree.

The earlier rounds, on the RTL of 84bbbdc, are kept for comparison. With x free, neither rx
(1,466 s of CPU in 80 minutes) nor target (1,052 s of CPU in 65 minutes) gave an answer. With x
taken as don't care both were proved in about four minutes.

The proof of a routed netlist is the same job with ``6_final.v`` in place of the synthesized one,
and layout adds buffers and resizes cells but does not move or merge registers. The routed
netlists of every unit on this tree are proved with x free (section Layouts of this tree).

Not run
^^^^^^^

* A layout of tx that meets setup. It needs a register on one side of each output path that
  misses (section Layouts of this tree), which is a change to tx's RTL.
* A layout of rx or of the target that routes and meets setup at ``WC`` in one core (section
  Layouts of this tree). Both need a macro arrangement that keeps the input pins near their flops.
* A reduced size of any unit. Every unit was run at full size.
* Whole-block layout, which would give the block's own tree and so the true bound on the credit.
