Hornshark-SUL design
====================

This document explains how the block is built. What the ports and registers do is in the interface
specification; here we follow a request through the units and describe their pipelines, tables and
RAMs.

Overview
--------

One clock runs everything, and the datapath is 1024 bits (one 128-byte line, four 32-byte slots)
from end to end. There are eight units::

               fabric AXI4                                   HBM AXI5
                   |                                            ^
                   v                                            |
   +---------+  +--------+  +------+     MAC TX     +-------+  +--------+
   | ingress |->| shaper |->|  tx  |--------------->        |  | target |
   +---------+  +--------+  +------+                        |  +--------+
        ^            ^        ^   ^                         |     ^  |
        |            |        |   +---- responses ----------------+  |
   +----------+      |        |                              |  +-------+
   | complete |<-----+        +--- acknowledgements ---+     |  | guard |
   +----------+                                        |     |  +-------+
        ^                                              |     |     ^
        |                 MAC RX                     +------+     |
        +--------------- responses ------------------|  rx  |-----+
                                                     +------+
                              csr (APB4, tables, fault log)

A read from the fabric is accepted by ingress, which maps its address through the window table to a
peer and a remote address, takes a tag and queues the request in its partition's queue in the
shaper. The shaper grants it when its partition's turn comes, and tx places it in a request frame to
the peer, writing the frame into the replay buffer as it leaves. At the peer, rx parses the frame as
it arrives, checks the element's CRC, asks the guard whether the partition may read that range, and
hands the read to the target, which issues it to HBM before the frame has even ended. When the frame
turns out good, the target's response becomes visible to its tx, which sends it back in a response
frame. Our rx matches the response to its tag, writes the data into the read-data buffer, and
complete returns it on R in AXI ID order.

Writes follow the same path, with their data in the write-data buffer at the initiator and in the
landing buffer at the target. A write is released to HBM only when its frame has been accepted
whole, so a frame with a bad FCS never writes memory.

Interfaces between units
------------------------

The units talk through the structs in ``hsk_pkg``. Most are one-cycle pulses or valid/ready
handshakes. Three kinds of buffer are read by another unit than the one that writes them, and in each
case the reader gets the data on the next cycle and the side that can wait does:

.. list-table:: Shared buffers
   :header-rows: 1

   * - Buffer
     - Owner
     - Written by
     - Read by
     - Priority
   * - Request table and write-data buffer
     - ingress
     - ingress (AW, W)
     - tx
     - tx reads win, W waits
   * - Response data buffer
     - target
     - target (HBM R)
     - tx
     - tx reads win, HBM R waits
   * - Read-data buffer
     - complete
     - rx
     - complete (R)
     - rx writes win, R waits
   * - Landing buffer
     - rx
     - rx
     - target (HBM W)
     - rx writes win, W drain waits

The busy decision at rx uses reservation counters that the target exports, so it needs no handshake
with the target and is ready by a frame's last beat. rx pushes request elements into the target's two
element queues without a ready signal, because the reservation already guarantees room.

The link state (expected sequence numbers, pending acknowledgements, sessions) lives in rx, which
owns the receive side of every stream. tx looks up the state of one peer at a time when it builds a
slot 0, and tells rx in the same cycle that the acknowledgement has been sent.

Units
-----

.. include:: units/ingress.rst
.. include:: units/shaper.rst
.. include:: units/tx.rst
.. include:: units/rx.rst
.. include:: units/guard.rst
.. include:: units/target.rst
.. include:: units/complete.rst
.. include:: units/csr.rst

RAMs
----

Every array over 4,096 bits sits behind the one-port wrapper ``hsk_ram_1p``, which has a behavioral
model for simulation and maps onto the PDK's one-port macros in synthesis. None of the macros has a
write mask, so every producer merges partial data into whole words first.

.. list-table:: RAMs
   :header-rows: 1

   * - Buffer
     - Unit
     - Size
     - Organization
   * - Read-data buffer
     - complete
     - 64 KiB
     - 8 banks of 256 x 256 bits, word = read tag
   * - Replay buffer
     - tx
     - 64 KiB
     - 512 lines of 1024 bits
   * - Write-data buffer
     - ingress
     - 32 KiB and masks
     - 8 slot macros of 128 x 256 bits and a 128 x 256 mask macro, word = write tag
   * - Response data buffer
     - target
     - 32 KiB
     - 8 slot macros of 128 x 256 bits, a word holds the response units of its two lines
   * - Landing buffer
     - rx
     - 16 KiB and strobes
     - 128 lines of 1024 data and 128 strobe bits, two banks interleaved by line
   * - Request table
     - ingress
     - 384 entries
     - one entry per write and read tag
   * - Guard table
     - guard
     - 2 x 64 rows
     - row = partition, eight windows
