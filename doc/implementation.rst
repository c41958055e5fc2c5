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
     - 50 ps
     - every data port
   * - input delay, maximum and minimum
     - 750 ps and 50 ps
     - ``rst_ni``
   * - false path
     - all paths, before the clock tree
     - from ``rst_ni``

The reset input is a false path in synthesis and placement because its tree is built in layout and it is unbuffered before placement. The clock-tree hook of the layout (``post_cts.tcl``) takes the exception back, so repair after the clock tree and every later step time recovery and removal, and ``signoff.tcl`` reports both and fails on a negative slack. Hold has its own uncertainty of 20 ps because with 50 ps nearly every register-to-register path at the fast corner needed a hold buffer.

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
     - 2,356,901
   * - registers
     - 358,954
   * - area
     - 796,824 um²
   * - worst setup slack, before repair
     - −481 ps
   * - total negative slack, before repair
     - −128,226 ps
   * - setup slack by the synthesis estimate of the layout (wires, clock tree, port buffers, repair)
     - +29 ps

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

The run took 43 minutes of processor time and 15.7 GB of memory, on the RTL of this release.

Worst paths by unit
~~~~~~~~~~~~~~~~~~~

Each row is the worst setup path that ends in the unit, from ``make synth``, before repair. Every signal between units leaves a flop (doc/microarchitecture.rst, Unit boundary), so every path starts and ends in one unit. Six units miss the clock.

.. list-table::
   :header-rows: 1
   :widths: 12 10 39 39

   * - unit
     - slack (ps)
     - startpoint
     - endpoint
   * - ``u_cmp``
     - −481
     - ``g_eng[1].u_eng.u_info_skid.out_data_q[119]``
     - ``g_eng[1].u_eng.u_sel.back_next_q[5]``
   * - ``u_dcmp``
     - −293
     - ``g_eng[0].u_engine.u_parse.pos_copy_q[25]``
     - ``g_eng[0].u_engine.u_parse.check_out_len_q[10]``
   * - ``u_tag``
     - −242
     - ``u_lookup.s3_q[187]``
     - ``u_lookup.s2_linked_q[2]``
   * - ``u_host_trk``
     - −170
     - ``u_rd.valid_q[62]``
     - ``u_rd.stage1_q[9]``
   * - ``u_ctl``
     - −157
     - ``u_mnt.step_q[0]``
     - ``u_mnt.remain_q[27]``
   * - ``u_mem``
     - −54
     - ``u_gather.burst_sector_q[17]``
     - ``u_hazard.u_scatter_track.sector_q[7][25]``
   * - ``u_stt``
     - +14
     - ``u_lookup.s3_op_q[133]``
     - ``u_lookup.fwd1_row_q[21]``
   * - ``u_gbuf``
     - +111
     - ``u_fill.fs_line_q[0]``
     - ``u_read.u_rdq.u_pick.mask_q[35]``
   * - ``u_gen``
     - +239
     - ``scan_level_q[0]``
     - ``win_elig_q[2]``
   * - ``u_sba``
     - +262
     - ``u_pool.ram_write_q``
     - ``u_pool.ram_wdata_q[0]``
   * - ``u_sec``
     - +336
     - ``u_list.stack_count_q[0]``
     - ``u_list.loss_count_q[27]``

Startpoints and endpoints are relative to the unit. The full paths are in ``build/synth/jg_top/jg_top.units.rpt``. Failing paths are to be fixed in the RTL, never by relaxing the clock.

The slack before repair moves by up to about 200 ps from run to run on the same or nearly the same RTL, because synthesis gives spare time back for area until its own estimate of the layout just meets the clock. In this run the control unit, the tracker, the tag store and the DRAM master, whose RTL did not change since the previous run, went from +27, +17, +38 and +244 ps to the figures above, while the sector manager and the buffer, whose paths were shortened, went from −49 and −41 ps to +336 and +111 ps. The encoder's parse and the decoder's scan stage hold the deepest logic. Every unit meets the clock after layout at both corners (Layout, below).

Gate-level run
~~~~~~~~~~~~~~

``make gatesim`` simulates the netlist of ``make synth`` with the PDK's cell models and the project's macro models, from unknown values in every register and macro. The testbench runs one top-level test and fails if any valid, ready or interrupt output is unknown in any cycle after reset ends. The netlist above passed the test ``smoke``.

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
     - 3,633
     - 650
     - 48 %
     - 666.9 / 822.9
     - 50.7 / 20.6
     - 1,400.0 / 45.2
     - 0
     - 0
     - yes
   * - ``jg_sec``
     - shipped
     - 20,391
     - 3,758
     - 50 %
     - 660.3 / 1,204.6
     - 65.2 / 18.9
     - 1,371.0 / 51.5
     - 0
     - 0
     - yes
   * - ``jg_host_trk``
     - shipped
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
     - 92,618
     - 20,386
     - 59 %
     - 708.5 / 1,246.2
     - 62.4 / 15.4
     - 934.5 / 47.4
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
     - 116,492
     - 18,105
     - 45 %
     - 159.6 / 392.9
     - 64.6 / 19.6
     - 351.8 / 125.1
     - 0
     - 0
     - yes
   * - ``jg_tag_layout``
     - layout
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
     - 53,611
     - 15,871
     - 45 %
     - 869.1 / 1,320.7
     - 54.9 / 17.3
     - 1,011.0 / 70.3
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
     - 279,784
     - 46,677
     - 49 %
     - 219.9 / 381.4
     - 44.2 / 15.7
     - 948.8 / 110.8
     - 0
     - 0
     - not proved (the check did not finish)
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

The worst setup path of the encoder at ``WC`` runs from ``obuf_rd_valid_i`` to the enable of the engine clock gate. Between registers the worst slack is 220.6 ps.

Hold buffers are still a large share of each layout, although hold now has its own uncertainty of 20 ps. The flow's own hold repair stops at its buffer limit, so ``post_cts.tcl`` repairs hold again with a higher limit.

Equivalence
~~~~~~~~~~~

The routed netlist of each unit is proved equal to the RTL of the same unit, with registers matched freely and fill, tap and decap cells left out. Where the reference holds unknown values (an index past the end of an array or an explicit x), the netlist may take any value there.

Not run
-------

* The layout of the encoder with two engines (about 481,000 cells, ``make synth SYN_TOP=jg_cmp``). The unit is laid out with one engine through ``jg_cmp_layout``.
* The layout of the decoder with four engines (about 1.08 million cells). The unit is laid out with one engine through ``jg_dcmp_layout``.
* The layout of the whole block or of ``jg_top_layout``, for the size given above.
* A gate-level run of a routed netlist. ``make gatesim`` runs the synthesized netlist of the whole design.
