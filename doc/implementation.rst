Implementation
==============

The controller is implemented in ASAP7 with RVT cells, on one clock of 400 MHz (2.5 ns) at the slow corner. Synthesis takes the shipped build (``JgCfgFull``) at the slow corner. Layout runs the stock OpenROAD flow scripts on the ``asap7`` platform with the synthesized netlist handed in, and times the result at the slow (``WC``) and fast (``BC``) corners. The programs that run each step, and their versions, are listed in the README of the ``tools`` folder.

Constraints
-----------

Synthesis and layout read the same constraints, ``syn/jg_top.sdc``. ASAP7 libraries time in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - constraint
     - value
     - applies to
   * - clock period
     - 2500 ps
     - ``clk_i``
   * - clock uncertainty
     - 50 ps
     - setup and hold
   * - input and output delay, maximum
     - 750 ps
     - every data port
   * - input and output delay, minimum
     - 50 ps
     - every data port
   * - false path
     - all paths
     - from ``rst_ni``

The reset input is a false path because its tree is built in layout and it is unbuffered before placement. The exception is kept through layout sign-off as well, so recovery and removal at the registers are not checked yet.

Synthesis
---------

``make synth`` synthesizes ``jg_top`` with its default configuration and writes the netlist, the report and the per-unit path report to ``build/synth/jg_top/``. ``make synth SYN_TOP=jg_top_layout`` does the same for the layout build. Slacks in the synthesis report come from ideal clocks and estimated wires, before any repair in layout.

RAM wrapper arrays above 4,096 bits are mapped to the fakeram and fakeregfile macros of the PDK. Smaller arrays are built from flip-flops.

.. list-table:: Full-size build (``make synth``)
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - cells, macros included
     - 1,742,726
   * - registers
     - 240,483
   * - area
     - 712,651 um²
   * - area of macros
     - 476,304 um²
   * - area of sequential cells
     - 74,193 um²
   * - worst setup slack
     - −2,363 ps
   * - total negative slack
     - −42,703,560 ps

.. list-table:: Macros of the full-size build (``make synth``)
   :header-rows: 1
   :widths: 50 25 25

   * - macro
     - count
     - area (um²)
   * - ``fakeram7_256x256``
     - 128
     - 352,241
   * - ``fakeram7_256x32``
     - 210
     - 72,237
   * - ``fakeram7_64x256``
     - 16
     - 24,279
   * - ``fakeregfile_32x46``
     - 312
     - 25,713
   * - ``fakeregfile_64x64``
     - 8
     - 1,835

Worst paths by unit
~~~~~~~~~~~~~~~~~~~

Each row is the worst setup path that ends in the unit, from ``make synth``. Nine of the eleven units miss the clock. Paths that start in another unit (``u_gbuf`` from ``u_tag``, ``u_sba`` from ``u_mem``) cross an unregistered interface.

.. list-table::
   :header-rows: 1
   :widths: 12 10 34 34 10

   * - unit
     - slack (ps)
     - startpoint
     - endpoint
     - cells on path
   * - ``u_cmp``
     - −2,363
     - ``g_eng[0].u_eng.hash_chunk_q[2]``
     - ``g_eng[0].u_eng.u_hash.seen_q[847]``
     - 32
   * - ``u_dcmp``
     - −1,675
     - ``g_eng[1].u_engine.u_parse.pos_q[6]``
     - ``g_eng[1].u_engine.u_parse.pos_q[0]``
     - 50
   * - ``u_gbuf``
     - −1,561
     - ``u_tag.g_fill[6].u_fill.state_q[4]``
     - ``frq_granule_q[2]``
     - 58
   * - ``u_host_trk``
     - −1,393
     - ``u_rd.fake_q[15]``
     - ``u_rd.has_prev_q[25]``
     - 41
   * - ``u_tag``
     - −1,095
     - ``u_lookup.u_free.buf_count_q[1]``
     - ``u_evict_ctl.u_order.stored_q[11]``
     - 53
   * - ``u_gen``
     - −1,065
     - ``scan_ptr_q[2]``
     - ``scan_level_q[0]``
     - 57
   * - ``u_sec``
     - −725
     - ``u_list.state_q[1]``
     - ``u_list.stack_count_q[28]``
     - 55
   * - ``u_stt``
     - −700
     - ``s2_op_q[130]``
     - ``fwd1_row_q[68]``
     - 27
   * - ``u_sba``
     - −320
     - ``u_mem.u_gather.u_buf.rd_ptr_q[0]``
     - ``g_group[0].u_ram.g_macros.row_sel_d1[1]``
     - 26
   * - ``u_mem``
     - −248
     - ``u_scatter.sector_idx_q[0]``
     - ``u_scatter_track.valid_q[1]``
     - 39
   * - ``u_ctl``
     - +388
     - ``u_tag.u_ins.rd_count_q[0]``
     - ``rdata_q[4]``
     - 12

Startpoints are relative to the unit except where they name another unit. The full paths are in ``build/synth/jg_top/jg_top.units.rpt``. Failing paths are to be fixed in the RTL, never by relaxing the clock.

The estimate for the whole design assumes the wire lengths of its much larger die. A unit can therefore miss the clock here and still meet it when it is synthesized and laid out alone, as ``jg_sec`` and ``jg_mem`` do below. A path that enters a unit from another one, as into ``jg_gbuf``, is timed in the unit layout only against the port delays of the constraints.

Layout
------

The layout settings are in ``syn/layout``: the flow variables in ``config.mk``, a hold repair hook in ``post_cts.tcl`` and the sign-off checks in ``signoff.tcl``. The macros are listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` and are placed with a halo of 2 um. The macros have one Liberty view, so the same view times them at both corners.

Size of the layout build
~~~~~~~~~~~~~~~~~~~~~~~~

The layout build ``jg_top_layout`` contains ``jg_top`` with ``JgCfgLayout``, which reduces the tag store, the translation-table cache and the sub-block array. It still synthesizes to 1,534,968 cells with 227,271 registers and 218 macros (``make synth SYN_TOP=jg_top_layout``), because most of the logic is in the compressors, decompressors and buffers that both configurations share. This is far above the limit of 40,000 cells for laying out a block whole, so layout is run unit by unit from the same ``config.mk`` and the same constraints. ``make pnr`` lays out each unit in ``PNR_UNITS`` at its default configuration. The units taken so far are ``jg_ctl``, ``jg_sec``, ``jg_host_trk``, ``jg_mem`` and ``jg_gbuf``, whose RTL is the same in both configurations.

For each unit, ``make pnr`` synthesizes it, runs the flow to the final layout, runs ``signoff.tcl`` and then checks the routed netlist against the RTL. ``signoff.tcl`` fails on negative setup or hold slack at either corner, on a signal net without wires, and on any violation in the router's DRC report.

Results
~~~~~~~

Cells after layout exclude fill and tap cells. Slacks are taken on the extracted parasitics of the final layout.

.. list-table:: Unit layouts (``make pnr``)
   :header-rows: 1
   :widths: 24 15 15 15 15 15

   * - figure
     - ``jg_ctl``
     - ``jg_sec``
     - ``jg_host_trk``
     - ``jg_mem``
     - ``jg_gbuf``
   * - cells after synthesis
     - 3,481
     - 19,957
     - 56,411
     - 78,914
     - 90,055
   * - cells after layout
     - 5,420
     - 35,407
     - 112,784
     - 159,907
     - 163,667
   * - timing repair buffers
     - 1,855
     - 14,792
     - 52,959
     - 77,643
     - 66,017
   * - macros
     - 0
     - 0
     - 8
     - 0
     - 16
   * - design area (um²)
     - 684
     - 4,326
     - 14,993
     - 19,156
     - 44,356
   * - utilization
     - 53 %
     - 59 %
     - 60 %
     - 66 %
     - 47 %
   * - setup slack, WC (ps)
     - 333.9
     - 93.5
     - 130.2
     - 431.8
     - 46.5
   * - hold slack, WC (ps)
     - 53.1
     - 88.4
     - 47.6
     - 94.5
     - 76.1
   * - setup slack, BC (ps)
     - 800.1
     - 802.1
     - 828.4
     - 716.0
     - 526.0
   * - hold slack, BC (ps)
     - 17.7
     - 15.7
     - 17.8
     - 17.9
     - 13.5
   * - nets without wires
     - 0
     - 0
     - 0
     - 0
     - 0
   * - router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
   * - routed netlist equal to RTL
     - yes
     - yes
     - yes
     - yes
     - yes

Most of the timing repair buffers are hold buffers. The clock uncertainty of 50 ps also applies to hold, and at the fast corner nearly every register-to-register path is shorter than that. The flow's own hold repair stops at its buffer limit, so ``post_cts.tcl`` repairs hold again with a higher limit.

Equivalence
~~~~~~~~~~~

The routed netlist of each unit is proved equal to the RTL of the same unit, with registers matched freely and fill, tap and decap cells left out. Where the reference holds unknown values (an index past the end of an array or an explicit x, as in ``jg_sec`` and ``jg_host_trk``), the netlist may take any value there.

Not run
-------

* The layout of the units ``jg_tag``, ``jg_stt``, ``jg_sba``, ``jg_gen``, ``jg_cmp`` and ``jg_dcmp``. Every one of them misses setup by 320 ps to 2.4 ns in synthesis, and ``jg_tag``, ``jg_stt`` and ``jg_sba`` also need a wrapper with ``JgCfgLayout`` to be laid out at the reduced size.
* The layout of ``jg_top_layout`` as a whole, for the size given above.
* Simulation of the synthesized netlist (one top-level test, and reset from unknown values with every control output known).
* Recovery and removal checks on the reset, which the false path on ``rst_ni`` leaves out.
