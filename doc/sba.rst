jg_sba: sub-block array
=======================

Design
------

jg_sba holds the compressed granules of the on-chip cache in ``Cfg.SubBlocks``
sub-blocks of 128 bytes (8,192 in the full build, 1 MB), and it keeps the pool of
free sub-blocks. Every access moves 64 bytes, the lower or upper half of one
sub-block. The array is built from eight bank groups. Bank group
``ptr[2:0]`` holds the sub-blocks of that pointer residue, so consecutive
pointers fall in different groups. Each group is one ``jg_ram_1rw`` of
``2 * Cfg.SubBlocks / 8`` rows of 512 bits, addressed by ``{ptr[12:3], half}``,
which the wrapper builds from 32-byte macros (16 macros of 256 x 256 per group in
the full build). Only the macros of the addressed row are enabled.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - port
     - user
     - kind
   * - ``gw``
     - DRAM master
     - gather writes
   * - ``iw``
     - tag unit
     - insert writes
   * - ``dr``
     - decoders
     - reads, response four or more cycles after the handshake, in request order
   * - ``sr``
     - DRAM master
     - reads, response four or more cycles after the handshake, in request order

Every port enters through a ``jg_skid``, so its ready comes from a flop, and the
bank group of the request is decoded into a one-hot vector before the skid
register. The skid gates its ready with ``rst_ni``, so every port ready is low
while ``rst_ni`` is low and high in the first cycle after reset, and a request
offered then is taken. Each bank group has its own round-robin arbiter over the
four skid outputs, and the grant goes straight to the macro. A group serves one
access per cycle, so up to four ports proceed in the same cycle on four
different groups. A read is granted one cycle after its handshake when its group
is free, its data leaves the wrapper's output register two cycles after the
grant, and the response register of the port drives it one cycle later, four
cycles after the handshake when nothing holds it. Responses have no backpressure
and return in request order per port. A write is performed in the cycle of its
grant. A read is not granted while a write of its bank group waits at a port
head, so writes compete only with each other and reach the array within a few
cycles of their handshake, and a held read answers more than four cycles after
its handshake. A read and a write of one sub-block accepted in the same cycle
take effect in either order, because no unit issues them. The last beat of a
gather is therefore written well before the decoder can read it after the
gather's done. ``busy_o`` is a register that is high while a port request or a
read is in flight, or while the pool moves pointers.

Free pool
---------

``jg_sba_pool`` offers one free pointer at a time from a registered output
(``free_valid_o``, ``free_ptr_o``). Returned pointers enter a four-entry buffer
and are written into a list RAM of ``Cfg.SubBlocks`` entries
(``jg_ram_1rw``), which is used as a ring. A four-entry prefetch queue in front
of the output register is filled from the list RAM, and from the untouched range
when the list RAM is empty. The untouched range is a counter of pointers never
used since reset or the last pool reset, so no initialization sweep is needed.
The RAM serves one read or one write per cycle, reads first, so returns wait
while allocations run at full rate. The choice between them is made a cycle
ahead from the next values of the counts, and the address and write data of the
access are registered with it, because they fan out to every list macro.
``ret_ready_o`` is a register gated with ``rst_ni`` in the same way, and a
return offered in a cycle of ``pool_reset_i`` is dropped.

``free_count_o`` counts returns and allocations and is exact every cycle.
``pool_reset_i`` empties every queue, withdraws the offered pointer and restarts
the untouched range at zero, which makes every sub-block free again. It is used
only while the tag unit has dropped every tag.

Assertions
----------

The cover points ``cp_sub_block_pool_empty`` (every sub-block allocated) and
``cp_sub_block_from_list`` (a returned sub-block allocated again) are in
``jg_sba_pool``. Besides the handshake checks, the pool asserts that ``free_count_o`` never
exceeds ``Cfg.SubBlocks`` and, in simulation only, keeps one bit per sub-block
and flags a pointer that is allocated while not free or returned while free.

Synthesis
---------

In the full-size build (``make synth``) the unit holds 128 array macros and 32
list macros. Its longest path runs from the registered write choice of the list
RAM (``ram_write_q``) into its write data register (``ram_wdata_q``). The unit
alone at full size (``make synth SYN_TOP=jg_sba``) was not synthesized on this
RTL.

The unit is laid out at the layout size (``JgCfgLayout``, 16 array macros and 4
list macros) through the wrapper ``jg_sba_layout``, with ``make
pnr-jg_sba_layout`` and the wrapper added to the synthesis sources. The routed
netlist is proved equal to the RTL with the macros compared at their pins. The
layout figures of the unit are in the implementation document (Repaired RTL).
That layout (at ``4b50ea0``) also has the following figures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - synthesis of the wrapper, worst setup slack before repair
     - +363 ps
   * - synthesis of the wrapper, registers
     - 7,605
   * - design area
     - 52,158 um², 41% utilization, 20 macros

Verification
------------

The unit testbench runs the pressure build (256 sub-blocks) against a model of
the array and of the pool.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - checks
   * - sba_ports
     - every row written, then 6,000 cycles of random traffic on all four ports
       with read data checked in grant order, three cycles from grant to
       response and four to sixteen from handshake to response, and more than a
       quarter of the cycles with parallel accesses
   * - sba_pool
     - every pointer taken once, returns and reallocations in rounds, exact
       count after each round
   * - sba_pool_reset
     - after a pool reset every sub-block can be taken again
   * - sba_reset
     - reset under traffic: every ready and valid output low in each cycle of
       reset, every ready high in the first cycle after it, and a write and a
       read offered in that cycle taken, the read answered and the write
       read back

The testbench also asserts at every clock edge that every ready and valid
output is low while ``rst_ni`` is low.
