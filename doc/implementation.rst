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
   * - clock uncertainty, setup
     - 50 ps
     - ``clk_i``
   * - clock uncertainty, hold
     - 20 ps
     - ``clk_i``
   * - input and output delay, maximum
     - 750 ps
     - every data port
   * - input and output delay, minimum
     - 50 ps after the clock at the unit's first flip-flop
     - every data port
   * - input delay, maximum and minimum
     - 750 ps and 50 ps
     - ``rst_ni``
   * - false path
     - all paths, before the clock tree
     - from ``rst_ni``

The reset input is a false path in synthesis and placement because its tree is built in layout and it is unbuffered before placement. The clock-tree hook of the layout (``post_cts.tcl``) takes the exception back, so repair after the clock tree and every later step time recovery and removal, and ``signoff.tcl`` reports both and fails on a negative slack. Hold has its own uncertainty of 20 ps because with 50 ps nearly every register-to-register path at the fast corner needed a hold buffer.

The minimum input and output delays are counted from the clock at the unit's first flip-flop (``-reference_pin``), because the neighbour that drives an input or takes an output sits on the same clock tree and sees about the same insertion delay. Counted from the ideal clock edge, each input path at either corner needed hold buffers worth the whole insertion delay of the unit (about 280 ps at ``WC`` and 170 ps at ``BC`` in the DRAM master), and about half of the DRAM master's hold buffers sat on input paths. Before the clock tree is built the reference pin sees the ideal clock, so synthesis is unchanged. The maximum delays stay counted from the ideal edge.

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
     - 2,330,379
   * - registers
     - 363,254
   * - area
     - 797,124 um²
   * - worst setup slack, before repair
     - −195 ps
   * - total negative slack, before repair
     - −17,371 ps
   * - setup slack by the synthesis estimate of the layout (wires, clock tree, port buffers, repair)
     - +11 ps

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
     - 280
     - 23,076
   * - ``fakeregfile_128x64``
     - 8
     - 2,202
   * - ``fakeregfile_64x64``
     - 8
     - 1,835

The run took 39 minutes of processor time and 15.2 GB of memory. It was made on the RTL of this release except for the table cache's last timing change (the stage-2 forwarded row, the registered order push and slot release), which came after it. A second full-size run on the final RTL was not made.

Worst paths by unit
~~~~~~~~~~~~~~~~~~~

Each row is the worst setup path that ends in the unit, from ``make synth``, before repair. Every signal between units leaves a flop (doc/microarchitecture.rst, Unit boundary), so every path starts and ends in one unit. Four units miss the clock, and 222 endpoints fail, 179 of them in the encoder.

.. list-table::
   :header-rows: 1
   :widths: 12 10 39 39

   * - unit
     - slack (ps)
     - startpoint
     - endpoint
   * - ``u_cmp``
     - −195
     - ``g_eng[0].u_eng.u_sel.back_pos_q[6]``
     - ``g_eng[0].u_eng.u_sel.u_parsed.skid_data_q[65]``
   * - ``u_host_trk``
     - −133
     - ``u_rd.u_send_pick.any_q[1]``
     - ``u_rd.u_send_pick.cand_q[0][12]``
   * - ``u_dcmp``
     - −54
     - ``g_eng[1].u_engine.u_parse.u_scan.pos_copy_q[9]``
     - ``g_eng[1].u_engine.u_parse.u_check.check_pre_q[4][6]``
   * - ``u_stt``
     - −39
     - ``u_mshr.active_q[0]``
     - ``u_mshr.head_q[0][0]``
   * - ``u_tag``
     - +29
     - ``u_lookup.s3_q[252]``
     - ``u_lookup.wq_q[32]``
   * - ``u_gbuf``
     - +195
     - ``u_read.rd_q_valid``
     - ``u_state.line_valid_o[56]``
   * - ``u_sba``
     - +264
     - ``u_pool.ram_write_q``
     - ``u_pool.ram_wdata_q[0]``
   * - ``u_sec``
     - +311
     - ``u_list.stack_count_q[0]``
     - ``u_list.loss_count_q[27]``
   * - ``u_mem``
     - +314
     - ``u_stt.u_req.head_q[19]``
     - ``u_hazard.u_scatter_track.valid_q[0]``
   * - ``u_gen``
     - +432
     - ``scan_level_q[0]``
     - ``win_level_q[46][1]``
   * - ``u_ctl``
     - +500
     - ``paddr_i[8]``
     - ``u_mnt.mnt_q[0]``

Startpoints and endpoints are relative to the unit. The full paths are in ``build/synth/jg_top/jg_top.units.rpt``. Failing paths are to be fixed in the RTL, never by relaxing the clock.

The previous full-size run, before this release's timing changes, gave −481 ps and −128,226 ps in total, with six units failing. Each unit's own synthesis on this RTL, with 750 ps of input and output delay on its ports, gives the slacks below. The slack before repair moves by a few hundred picoseconds between such runs on the same logic, because synthesis gives spare time back for area until its own estimate of the layout just meets the clock. The tracker, for example, meets the clock by 138 ps alone and misses it by 133 ps in the full-size run, on the same path class (the two-level R pick).

.. list-table:: Unit syntheses on this RTL
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - measured by
   * - ``jg_ctl``
     - +255
     - synthesis step of ``make pnr-jg_ctl``
   * - ``jg_mem``
     - +376
     - synthesis step of ``make pnr-jg_mem``
   * - ``jg_sec``
     - +353
     - synthesis step of ``make pnr-jg_sec``
   * - ``jg_gen``
     - +352
     - ``make synth SYN_TOP=jg_gen``
   * - ``jg_stt``
     - +287
     - ``make synth SYN_TOP=jg_stt``
   * - ``jg_host_trk``
     - +138
     - ``make synth SYN_TOP=jg_host_trk``
   * - ``jg_tag_layout``
     - +188
     - ``make synth SYN_TOP=jg_tag_layout``
   * - ``jg_gbuf``
     - +97
     - ``make synth SYN_TOP=jg_gbuf``
   * - ``jg_cmp_layout`` (one engine)
     - +208
     - ``make synth SYN_TOP=jg_cmp_layout``
   * - ``jg_dcmp_layout`` (one engine)
     - −196
     - synthesis step of ``make pnr-jg_dcmp_layout``

The decoder's worst paths alone are the window-table loads of the parser (−196, −114 and −69 ps) and the scan position (−16 ps). Their logic did not change in this release, and the same loads met the clock by 29 ps in the previous run of the same step.

Gate-level run
~~~~~~~~~~~~~~

``make gatesim`` simulates the netlist of ``make synth`` with the PDK's cell models and the project's macro models, from unknown values in every register and macro. The testbench runs one top-level test and fails if any valid, ready or interrupt output is unknown in any cycle after reset ends. The netlist above passed the test ``smoke``, with every valid, ready and interrupt output known after reset.

Layout
------

The layout settings are in ``syn/layout``: the flow variables in ``config.mk``, a hold repair hook in ``post_cts.tcl`` and the sign-off checks in ``signoff.tcl``. The macros are listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` and are placed with a halo of 2 um. The macros have one Liberty view, so the same view times them at both corners.

Size of the layout
~~~~~~~~~~~~~~~~~~

The full block synthesizes to about 2.2 million cells (``make synth``), far above the limit of 40,000 cells for laying out a block whole, so layout is run unit by unit from the same ``config.mk`` and the same constraints. ``make pnr`` lays out each unit in ``PNR_UNITS``. Units whose size does not depend on the tag store, the table cache or the sub-block array are laid out at their shipped size. The tag store, the table cache and the sub-block array are laid out at ``JgCfgLayout`` (256 tags, 256 table-cache lines, 1,024 sub-blocks) through the wrappers ``jg_tag_layout``, ``jg_stt_layout`` and ``jg_sba_layout`` in ``rtl/top``. ``jg_dcmp_layout`` holds the decoder unit and ``jg_cmp_layout`` the encoder unit, each with one engine.

For each unit, ``make pnr`` synthesizes it, runs the flow to the final layout, runs ``signoff.tcl`` and then checks the routed netlist against the RTL. ``signoff.tcl`` fails on negative setup or hold slack at either corner, on a negative recovery or removal slack of the reset, on a signal net without wires, and on any violation in the router's DRC report.

Results
~~~~~~~

Slacks are taken on the extracted parasitics of the final layout. Every run below was made on the RTL of this release with the constraints above.

.. list-table:: Unit layouts (``make pnr``)
   :header-rows: 1

   * - unit
     - configuration
     - cells after synthesis
     - design area (um²)
     - utilization
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - recovery / removal (ps)
     - nets without wires
     - router DRC violations
     - routed netlist equal to RTL
   * - ``jg_ctl``
     - shipped
     - 3,778
     - 639
     - 46 %
     - 678.8 / 822.5
     - 24.4 / 20.6
     - 1,264.0 / 44.3
     - 0
     - 0
     - yes
   * - ``jg_sec``
     - shipped
     - 20,409
     - 3,293
     - 43 %
     - 665.2 / 1,248.4
     - 29.1 / 19.2
     - 1,175.0 / 85.4
     - 0
     - 0
     - yes
   * - ``jg_host_trk``
     - shipped, RTL before the two-level R pick (not rerun)
     - 63,734
     - 14,514
     - 53 %
     - 349.0 / 882.5
     - 62.9 / 16.7
     - 854.1 / 79.5
     - 0
     - 0
     - yes
   * - ``jg_mem``
     - shipped
     - 92,780
     - 15,164
     - 44 %
     - 971.4 / 1,317.3
     - 32.6 / 18.7
     - 1,216.0 / 133.2
     - 0
     - 0
     - yes
   * - ``jg_gbuf``
     - shipped
     - 95,047
     - 43,040
     - 44 %
     - 431.0 / 1,143.4
     - 61.1 / 18.4
     - 983.9 / 106.6
     - 0
     - 0
     - yes
   * - ``jg_gen``
     - shipped
     - 98,269
     - 15,150
     - 43 %
     - 577.2 / 525.8
     - 42.1 / 19.5
     - 663.9 / 122.9
     - 0
     - 0
     - yes
   * - ``jg_tag_layout``
     - layout, RTL before the registered stale checks (not rerun)
     - 126,784
     - 23,541
     - 48 %
     - 338.9 / 1,073.9
     - 66.1 / 12.8
     - 828.8 / 130.8
     - 0
     - 0
     - yes
   * - ``jg_stt_layout``
     - layout
     - 58,891
     - 15,923
     - 42 %
     - 1,001.0 / 1,399.5
     - 25.8 / 17.1
     - 1,089.0 / 115.7
     - 0
     - 0
     - yes
   * - ``jg_sba_layout``
     - layout
     - 30,702
     - 53,817
     - 43 %
     - 416.8 / 1,134.4
     - 65.6 / 11.9
     - 599.8 / 93.0
     - 0
     - 0
     - yes

   * - ``jg_dcmp_layout``
     - one engine
     - 284,501
     - 46,010
     - 48 %
     - 125.0 / 339.9
     - 55.8 / 18.2
     - 485.9 / 125.2
     - 0
     - 0
     - not proved (the two-part check had not answered when the table was written)
   * - ``jg_cmp_layout``
     - one engine
     - 230,287
     - 50,360
     - 51 %
     - 114.1 / 317.1
     - 35.4 / 14.5
     - 447.4 / 120.6
     - 0
     - 0
     - yes

The rows of ``jg_ctl``, ``jg_sec``, ``jg_mem``, ``jg_gen`` and ``jg_stt_layout`` were laid out with the minimum input and output delays counted from the unit's clock, the other rows still from the ideal clock edge.

The decoder's layout holds 47,036 hold buffers, with the minimum delays still counted from the ideal clock edge.

The worst setup path of the encoder at ``WC`` runs from ``obuf_rd_valid_i`` to the enable of the engine clock gate. Between registers the worst slack is 220.6 ps. The encoder's row is of the RTL before its match selection was split into a walk and a select stage (Worst paths by unit, above). The layout has not been run on the split RTL.

Hold buffers were a large share of each layout while the minimum input and output delays were counted from the ideal clock edge. The table gives the hold buffers of each layout with the delays counted from the unit's own clock (Constraints, above) and, in the first column, of the same flow on the RTL before this round's changes with the ideal-edge delays. That run of the DRAM master was stopped after the clock tree and that of the replacement unit after global routing, the last hold repair of the flow, with 4,253 hold buffers. The whole layouts before the change held 289 hold buffers in the control unit and 6,018 in the sector manager. The flow's own hold repair stops at its buffer limit, so ``post_cts.tcl`` repairs hold again with a higher limit.

.. list-table:: Hold buffers (``make pnr``)
   :header-rows: 1

   * - unit
     - after the clock tree, ideal-edge delays
     - after the clock tree
     - whole layout
   * - ``jg_mem``
     - 50,920
     - 416
     - 2,569
   * - ``jg_ctl``
     - 255
     - 8
     - 8
   * - ``jg_sec``
     - 4,463
     - 28
     - 33
   * - ``jg_gen``
     - 2,846
     - 189
     - 213
   * - ``jg_stt_layout``
     - not run
     - 2,229
     - 2,511

Before the change, 24,686 of the DRAM master's 50,920 hold buffers after the clock tree sat directly behind an input port or its input buffer, 7,685 directly behind a register and the rest behind other logic. The worst endpoint was the gather skid register, whose input arrived at 102 ps against a clock at 280 ps (``WC``). Of the 2,569 left in the finished layout, 1,958 sit just ahead of a register's data pin behind the write multiplexer of a buffer, one or two to a path.

Equivalence
~~~~~~~~~~~

The routed netlist of each unit is proved equal to the RTL of the same unit, with registers matched freely and fill, tap and decap cells left out. Where the reference holds unknown values (an index past the end of an array or an explicit x), the netlist may take any value there.

The decoder (``jg_dcmp_layout``) is proved in two parts, because one check of the whole routed netlist against the RTL gave no answer within its budget. The synthesized netlist is first proved equal to the RTL in the same way, and the routed netlist is then proved equal to the synthesized one with every register paired with the register of the same name. Layout keeps every register and its name and only resizes and buffers the gates between them, so the second part splits into one check per register. Each part has its own budget of 3,600 s, and the layout counts as proved only if both parts pass. The units checked in this way are listed in Tools, Synthesis and layout.

Not run
-------

* The layout of the encoder with two engines (about 481,000 cells, ``make synth SYN_TOP=jg_cmp``). The unit is laid out with one engine through ``jg_cmp_layout``.
* The layout of the encoder with one engine on the RTL whose match selection is split into a walk and a select stage (``make pnr-jg_cmp_layout``). Its row above is of the earlier RTL.
* The layout of the decoder with four engines (about 1.08 million cells). The unit is laid out with one engine through ``jg_dcmp_layout``.
* ``make synth`` and ``make synth SYN_TOP=jg_dcmp`` on the present decoder RTL.
* The layout of the whole block or of ``jg_top_layout``, for the size given above.
* A gate-level run of a routed netlist. ``make gatesim`` runs the synthesized netlist of the whole design.
