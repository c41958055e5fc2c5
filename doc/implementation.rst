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

The timing figure of record is the setup slack by the synthesis estimate of the layout, which counts wires, the clock tree, buffers at the ports and repair, at the slow corner for the full-size design. The slack before repair is given for information only. Synthesis gives spare time back for area until its own estimate of the layout just meets the clock, so the slack before repair of unchanged logic moves by about 300 ps from one run to the next.

.. list-table:: Full-size build (``make synth``), release 1.0
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - cells, macros included
     - 2,344,230
   * - registers
     - 361,230
   * - area
     - 797,952 um²
   * - setup slack by the synthesis estimate of the layout
     - +35 ps
   * - worst setup slack, before repair
     - −140 ps
   * - total negative slack, before repair
     - −19,161 ps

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

The run took 17 minutes of processor time, 6.7 minutes of wall time with ``JOBS=8`` and 16.8 GB of memory. The latest path of the estimate runs in the encoder's packer (``u_pack.u_piece.piece_len_q`` into ``u_pack.u_store.stage_q``). The two runs before it, on the RTL before the last changes of this release (the sector manager's offer, the split replacement unit and packer, the table cache's miss table), gave +3 and +11 ps by the estimate and −234 and −197 ps before repair.

Worst paths by unit
~~~~~~~~~~~~~~~~~~~

Each row is the worst setup path that ends in the unit, from ``make synth``, before repair. Every signal between units leaves a flop (Microarchitecture, Unit boundary), so every path starts and ends in one unit.

.. list-table::
   :header-rows: 1
   :widths: 12 10 39 39

   * - unit
     - slack (ps)
     - startpoint
     - endpoint
   * - ``u_dcmp``
     - −140
     - ``g_eng[1].u_engine.parse_length_q[7]``
     - ``g_eng[1].u_engine.u_parse.u_tab.step_tab_o[24]``
   * - ``u_cmp``
     - −124
     - ``g_eng[0].u_eng.u_pack.u_piece.piece_len_q[5]``
     - ``g_eng[0].u_eng.u_pack.u_store.stage_q[9]``
   * - ``u_tag``
     - −71
     - ``u_lookup.s3_q[249]``
     - ``u_lookup.wq_q[32]``
   * - ``u_host_trk``
     - −56
     - ``ar_q[44]``
     - ``u_rd.u_send_pick.cand_q[3][7]``
   * - ``u_gbuf``
     - +179
     - ``u_mnt.mnt_state_q[1]``
     - ``u_state.line_valid_o[336]``
   * - ``u_sba``
     - +253
     - ``u_pool.ram_write_q``
     - ``u_pool.ram_wdata_q[0]``
   * - ``u_sec``
     - +344
     - ``u_list.stack_count_q[0]``
     - ``u_list.loss_count_q[27]``
   * - ``u_stt``
     - +351
     - ``u_mshr.len_q[5][0]``
     - ``u_mshr.head_q[0][0]``
   * - ``u_mem``
     - +375
     - ``u_stt.u_req.head_q[27]``
     - ``u_hazard.u_gather_track.info_q[9][2]``
   * - ``u_gen``
     - +445
     - ``u_scan.scan_level_q[0]``
     - ``u_scan.cand_idx_q[0]``
   * - ``u_ctl``
     - +492
     - ``paddr_i[10]``
     - ``rdata_q[1]``

Startpoints and endpoints are relative to the unit. The full paths are in ``build/synth/jg_top/jg_top.units.rpt``. Failing paths are to be fixed in the RTL, never by relaxing the clock.

Each unit's own synthesis, with 750 ps of input and output delay on its ports, gives the slacks below, from the synthesis step of ``make pnr`` on the RTL of release 1.0 and from ``make synth SYN_TOP=jg_dcmp`` for the decoder with four engines.

.. list-table:: Unit syntheses, release 1.0
   :header-rows: 1

   * - unit
     - cells
     - worst slack before repair (ps)
     - measured by
   * - ``jg_ctl``
     - 3,761
     - +143
     - synthesis step of ``make pnr-jg_ctl``
   * - ``jg_sec``
     - 20,467
     - +342
     - synthesis step of ``make pnr-jg_sec``
   * - ``jg_host_trk``
     - 68,261
     - +251
     - synthesis step of ``make pnr-jg_host_trk``
   * - ``jg_mem``
     - 92,780
     - +376
     - synthesis step of ``make pnr-jg_mem``
   * - ``jg_gbuf``
     - 96,751
     - +97
     - synthesis step of ``make pnr-jg_gbuf``
   * - ``jg_gen``
     - 98,269
     - +352
     - synthesis step of ``make pnr-jg_gen``
   * - ``jg_tag_layout``
     - 126,302
     - +188
     - synthesis step of ``make pnr-jg_tag_layout``
   * - ``jg_stt_layout``
     - 60,248
     - +383
     - synthesis step of ``make pnr-jg_stt_layout``
   * - ``jg_sba_layout``
     - 30,702
     - +401
     - synthesis step of ``make pnr-jg_sba_layout``
   * - ``jg_dcmp_layout`` (one engine)
     - 281,235
     - +20
     - synthesis step of ``make pnr-jg_dcmp_layout``
   * - ``jg_cmp_layout`` (one engine)
     - 233,486
     - +96
     - synthesis step of ``make pnr-jg_cmp_layout``
   * - ``jg_dcmp`` (four engines)
     - 1,135,372
     - −137 (−3,065 total), +2 by the estimate of the layout
     - ``make synth SYN_TOP=jg_dcmp``

The decoder with four engines meets the clock by 2 ps by the estimate of the layout, in 8 minutes of processor time and 7.2 GB. Before repair it misses by up to 137 ps, in the window tables of its parser and in the copy stage, as the decompression unit document gives (Decompression unit, Synthesis). The encoder with two engines (``jg_cmp``) and the table cache at full size (``jg_stt``) were not synthesized alone on this RTL. They are part of ``make synth``, and their layout builds are above.

Gate-level run
~~~~~~~~~~~~~~

``make gatesim`` simulates the netlist of ``make synth`` with the PDK's cell models and the project's macro models, from unknown values in every register and macro. The testbench runs one top-level test and fails if any valid, ready or interrupt output is unknown in any cycle after reset ends. The netlist of the run above passed the test ``smoke``, with every valid, ready and interrupt output known after reset (7 s of wall time, 3.4 GB).

Two-channel build
~~~~~~~~~~~~~~~~~

The figures above are of release 1.0, with one DRAM channel. The build with two DRAM channels, on the present RTL, gives the figures below from ``make synth``, ``make gatesim`` and the layouts of the units that changed since release 1.0 (Results, below).

.. list-table:: Full-size build with two DRAM channels (``make synth``)
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - cells, macros included
     - 2,447,842
   * - registers
     - 386,775
   * - area
     - 812,572 um²
   * - setup slack by the synthesis estimate of the layout
     - +88 ps
   * - worst setup slack, before repair
     - −197 ps
   * - total negative slack, before repair
     - −11,890 ps

The run took 23 minutes of processor time, 10 minutes of wall time with ``JOBS=6`` and 15.3 GB of memory. The latest path of the estimate runs in the decoder's copy stage (``u_seq_fifo.head_idx_q`` into ``u_copy.c2_link_q``). Before repair, paths miss the clock in the tracker (−197 ps, the R pick), the tag store (−112 ps, ``u_lookup.wq_q``) and the decoder (−110 ps, the parser's check stage), and the DRAM master meets it by 300 ps. A run on the RTL before the tag unit's change of its sub-block and sector takes gave +76 ps by the estimate and −175 ps before repair. The netlist passed ``make gatesim`` (test ``smoke``, every valid, ready and interrupt output known after reset, 9 s and 3.5 GB).

Layout
------

The layout settings are in ``syn/layout``: the flow variables in ``config.mk``, a hold repair hook in ``post_cts.tcl`` and the sign-off checks in ``signoff.tcl``. The macros are listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` and are placed with a halo of 2 um. The macros have one Liberty view, so the same view times them at both corners.

Size of the layout
~~~~~~~~~~~~~~~~~~

The full block synthesizes to about 2.2 million cells (``make synth``), far above the limit of 40,000 cells for laying out a block whole, so layout is run unit by unit from the same ``config.mk`` and the same constraints. ``make pnr`` lays out each unit in ``PNR_UNITS``. Units whose size does not depend on the tag store, the table cache or the sub-block array are laid out at their shipped size. The tag store, the table cache and the sub-block array are laid out at ``JgCfgLayout`` (256 tags, 256 table-cache lines, 1,024 sub-blocks) through the wrappers ``jg_tag_layout``, ``jg_stt_layout`` and ``jg_sba_layout`` in ``rtl/top``. ``jg_dcmp_layout`` holds the decoder unit and ``jg_cmp_layout`` the encoder unit, each with one engine.

For each unit, ``make pnr`` synthesizes it, runs the flow to the final layout, runs ``signoff.tcl`` and then checks the routed netlist against the RTL. ``signoff.tcl`` fails on negative setup or hold slack at either corner, on a negative recovery or removal slack of the reset, on a signal net without wires, and on any violation in the router's DRC report.

Results
~~~~~~~

Slacks are taken on the extracted parasitics of the final layout. Every row comes from one ``make pnr-UNIT`` of each unit in ``PNR_UNITS`` on the RTL of release 1.0, with ``JOBS=4`` and two units at a time on eight cores, beside simulations. The run time is the wall time of ``make pnr-UNIT`` from synthesis to the end of the equivalence check, and the time of the equivalence check is given beside its result.

.. list-table:: Unit layouts (``make pnr``), release 1.0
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
     - routed netlist equal to RTL (min)
     - run time (min)
   * - ``jg_ctl``
     - shipped
     - 3,761
     - 637
     - 46 %
     - 680.6 / 824.0
     - 23.9 / 20.4
     - 1,470.0 / 45.0
     - 0
     - 0
     - yes (0.1)
     - 0.7
   * - ``jg_sec``
     - shipped
     - 20,467
     - 3,305
     - 44 %
     - 622.0 / 1,242.0
     - 32.2 / 19.1
     - 1,272.0 / 70.9
     - 0
     - 0
     - yes (0.1)
     - 1.4
   * - ``jg_host_trk``
     - shipped
     - 68,261
     - 12,680
     - 44 %
     - 811.6 / 879.2
     - 34.5 / 19.8
     - 900.7 / 161.4
     - 0
     - 0
     - yes (0.3)
     - 2.6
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
     - yes (0.3)
     - 2.9
   * - ``jg_gbuf``
     - shipped
     - 96,751
     - 40,877
     - 42 %
     - 706.3 / 1,284.5
     - 25.6 / 15.4
     - 772.3 / 159.0
     - 0
     - 0
     - yes (0.4)
     - 5.4
   * - ``jg_gen``
     - shipped
     - 98,269
     - 15,155
     - 43 %
     - 544.1 / 521.7
     - 64.2 / 19.5
     - 601.4 / 120.0
     - 0
     - 0
     - yes (0.5)
     - 4.7
   * - ``jg_tag_layout``
     - layout
     - 126,302
     - 20,885
     - 43 %
     - 783.5 / 1,303.3
     - 31.9 / 15.7
     - 876.4 / 128.4
     - 0
     - 0
     - yes (1.3)
     - 5.2
   * - ``jg_stt_layout``
     - layout
     - 60,248
     - 16,089
     - 42 %
     - 1,050.2 / 1,399.7
     - 27.8 / 12.5
     - 1,072.0 / 115.4
     - 0
     - 0
     - yes (0.4)
     - 3.2
   * - ``jg_sba_layout``
     - layout
     - 30,702
     - 51,900
     - 41 %
     - 1,013.2 / 1,377.9
     - 15.2 / 13.8
     - 1,061.0 / 130.5
     - 0
     - 0
     - yes (0.1)
     - 2.9
   * - ``jg_dcmp_layout``
     - one engine
     - 281,235
     - 42,336
     - 44 %
     - 387.8 / 520.3
     - 24.0 / 11.9
     - 484.4 / 211.8
     - 0
     - 0
     - yes (8.8, in ten parts)
     - 24.8
   * - ``jg_cmp_layout``
     - one engine
     - 233,486
     - 44,520
     - 44 %
     - 246.8 / 640.2
     - 37.7 / 18.6
     - 569.7 / 253.6
     - 0
     - 0
     - yes (2.5)
     - 16.4

Since release 1.0 the DRAM master, the control unit and the tag store changed, and they were laid out again on the present RTL with ``JOBS=8``, ``JOBS=2`` and ``JOBS=6``:

.. list-table:: Unit layouts of the present RTL (``make pnr``)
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
     - run time (min)
   * - ``jg_mem``
     - shipped, two channels
     - 181,052
     - 29,493
     - 43 %
     - 807.1 / 1,214.0
     - 30.5 / 16.6
     - 841.9 / 196.4
     - 0
     - 0
     - yes
     - 5.1
   * - ``jg_ctl``
     - shipped
     - 4,131
     - 694
     - 46 %
     - 720.1 / 836.6
     - 20.2 / 20.4
     - 1,372.0 / 53.2
     - 0
     - 0
     - yes
     - 1.0
   * - ``jg_tag_layout``
     - layout
     - 126,766
     - 21,017
     - 43 %
     - 791.2 / 1,292.7
     - 28.1 / 11.3
     - 810.0 / 171.4
     - 0
     - 0
     - yes
     - 4.9

The other units did not change since release 1.0, so their rows above stand for the present RTL.

Every unit meets setup and hold at both corners, routes every net with no violation in the router's DRC report, and its routed netlist is proved equal to its RTL. The decoder's check is cut into the ten parts of Equivalence, below, and every part of both checks passed.

The worst setup path of the encoder at ``WC`` runs between registers of its packing stage (``u_pack.u_piece.piece_len_q`` into ``u_pack.u_store.stage_q``), the path that also ends the synthesis estimate of the full-size design.

Hold buffers
~~~~~~~~~~~~

Hold buffers were a large share of each layout while the minimum input and output delays were counted from the ideal clock edge. The table gives the hold buffers of each layout with the delays counted from the unit's own clock (Constraints, above) and, in the first column, of the same flow with the ideal-edge delays. That run of the DRAM master was stopped after the clock tree and that of the replacement unit after global routing, the last hold repair of the flow, with 4,253 hold buffers. The whole layouts before the change held 289 hold buffers in the control unit and 6,018 in the sector manager, and the previous decoder layout 47,036. The flow's own hold repair stops at its buffer limit, so ``post_cts.tcl`` repairs hold again with a higher limit. The last two columns are of the layouts of release 1.0.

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
     - 5
     - 7
   * - ``jg_sec``
     - 4,463
     - 18
     - 27
   * - ``jg_gen``
     - 2,846
     - 168
     - 193
   * - ``jg_stt_layout``
     - not run
     - 1,275
     - 1,471
   * - ``jg_sba_layout``
     - not run
     - 668
     - 1,492
   * - ``jg_dcmp_layout``
     - not run
     - 1,458
     - 2,358
   * - ``jg_gbuf``
     - not run
     - 282
     - 2,646
   * - ``jg_tag_layout``
     - not run
     - 1,356
     - 1,458
   * - ``jg_host_trk``
     - not run
     - 1,962
     - 2,828
   * - ``jg_cmp_layout``
     - not run
     - 3,435
     - 6,377

Before the change, 24,686 of the DRAM master's 50,920 hold buffers after the clock tree sat directly behind an input port or its input buffer, 7,685 directly behind a register and the rest behind other logic. The worst endpoint was the gather skid register, whose input arrived at 102 ps against a clock at 280 ps (``WC``). Of the 2,569 left in the finished layout, 1,958 sit just ahead of a register's data pin behind the write multiplexer of a buffer, one or two to a path.

The chain figures below were taken on the layouts before the last changes of this release to the sector manager, the replacement unit, the encoder's packer and the table cache, and were not taken again.

``syn/layout/hold_report.tcl`` lists, for a finished layout, the chains of hold buffers in front of each pin, what drives each chain (a port, a register or other logic) and the minimum-delay paths through the longest chains between registers with the clock arrival at both ends. It is not part of ``make pnr``. It runs on the final database through the flow's ``run`` target with ``RUN_SCRIPT`` set to it, as ``signoff.tcl`` does, and the figures below come from it. It was not run on the tag store, the table cache or the control unit.

The longest chains left are on the reset. ``rst_ni`` keeps its minimum input delay from the ideal clock edge, so its removal check at the flip-flops needs hold delay worth the clock insertion delay: 20 buffers on one branch in the sub-block array (about 310 ps, against a clock arrival of 196 ps at ``BC``), 26 in the decoder (8 at the port and 18 on one branch), 23 on one branch in the encoder and 14 in the tracker. Counting the reset's minimum delay from the unit's clock, as for the data ports, is expected to remove them, but was not tried.

Between registers, one to three buffers per path remain, and up to six in the encoder. They come from clock skew, the hold times of the macros and the margin of the hold repair:

* In the sub-block array the register-to-register buffers sit in front of the write data of the ``fakeram7_256x256`` macros. The macro's Liberty hold time is 50 ps, against about 13 ps for a flip-flop, and the macro's clock pin is reached about 21 ps after the skid registers that feed it at ``BC``, with the common part of the clock tree counted once.
* In the buffer only 95 of the 2,646 hold buffers sit on chains that a register drives directly, one per path, on shift registers with no logic between the flip-flops, such as the encoder's pipeline (``u_enc.ep1_eng_q`` into ``u_enc.ep2_eng_q``). Both ends sit on the same clock leaf, so the skew is nearly zero, and without the buffer the path meets hold by about 2 ps. The hold repair keeps a margin of 20 ps (``HOLD_SLACK_MARGIN``), which adds one buffer to such a path. Most of the other buffers sit behind other logic, one or two to a path, and 498 on chains from ports, 8 of them on the reset.
* In the decoder the register-to-register buffers sit on direct flip-flop to flip-flop wires, such as the parser's window table (``u_tab.next_tab_o``) into the check stage (``u_check.check_win_q``). Both ends hang off the engine's gated clock, whose AND gate was cloned in layout, and they sit on different leaves, 6 ps apart at ``BC``. Without buffers such a path meets hold by about 3 ps, and the repair's margin of 20 ps took two buffers (33 ps).
* In the encoder the longest chains between registers, five or six buffers, sit between ``u_hash.port_wdata_q`` and the write data of the hash table's ``fakeregfile_32x46`` macros, whose hold time is also 50 ps. With the final wires such a path meets hold by about 60 ps at ``BC``, more than the repair's margin.

Equivalence
~~~~~~~~~~~

The routed netlist of each unit is proved equal to the RTL of the same unit, with registers matched freely and fill, tap and decap cells left out. Where the reference holds unknown values (an index past the end of an array or an explicit x), the netlist may take any value there.

The decoder (``jg_dcmp_layout``) is checked in two parts, because one check of the whole routed netlist against the RTL gave no answer within its budget. The routed netlist is checked against the synthesized one with every register paired with the register of the same name, and the synthesized netlist is checked against the RTL. Both checks are cut at the registers into the parts listed in ``syn/layout/jg_dcmp_layout.parts``, because the uncut check of the synthesized netlist against the RTL gave no answer either (it was stopped at 14 GB after 4 minutes). Each part holds the registers whose names begin with one of its prefixes and the logic in front of every pin of theirs. A register of another part that this logic reads becomes an input port of the same name on both sides, and every register of the part drives an output port, so none is swept. Registers that match no prefix form the part ``rest``, and the logic in front of the output ports forms the part ``ports``. The checks of all parts together cover every register and every output of the unit.

Routed against synthesized netlist
""""""""""""""""""""""""""""""""""

Layout keeps the registers and their names and changes only the gates between them, so ``syn/layout/cut_netlist.py`` cuts both netlists at the same register cells, and each part is checked with registers paired. The clock gates are included in every part whose registers they clock.

Layout removes registers that nothing observable reads (in the one-engine decoder, the 20 registers of the dispatch tracker's data and write pointer, whose engine number has no bits). The cut leaves a register of one netlist out only if no output port and no register of both netlists reads it, and stops otherwise.

RTL against synthesized netlist
"""""""""""""""""""""""""""""""

The reference written from the RTL holds word-level cells and one register cell per variable, so ``syn/layout/cut_reference.py`` names every register bit by its source bit and cuts the reference at whole cells. The register list that synthesis writes beside its stages (``ladder.txt``) gives for each source bit the netlist register that holds it and the pin that carries it, or the constant or the other register that replaced it. The netlist side of each part is cut as in the routed check, with the same source-bit names on its ports.

Synthesis does not keep the polarity of every register. In the present netlist 5,826 of the 40,952 register cells hold the complement of their source bit, so the cut inverts the input port that stands for such a register where the netlist's logic reads it, and inverts its output port as well. A register that synthesis removed as a constant is read as that constant in the other parts of the reference, and one that it merged with another register is read there as the kept register or its complement. Each of these is still compared at its own part's output port, where the netlist gives the constant or the kept register.

The latch of the engine's clock gate is not cut. It is included with its input logic in every part that its gated clock reaches, so that each part keeps a single clock. Each part is checked as the uncut check was, with registers matched freely and the netlist free to take any value where the reference is unknown, but without the stages of synthesis, which describe the whole design.

Budgets and results
"""""""""""""""""""

Each part of both checks has the budget ``EQ_PART_BUDGET_S`` (600 s unless set), and an uncut check of the RTL the budget ``EQ_BUDGET_S`` (3,600 s unless set). The layout counts as proved only if every check passes. The result, time and peak memory of each check are written to ``summary.txt`` in the unit's ``eq`` folder.

The decoder's layout of release 1.0 was synthesized, laid out, signed off and checked by ``make pnr-jg_dcmp_layout`` with ``JOBS=4``, in 25 minutes beside other layouts and simulations. Every part of both checks passed. The equivalence step took 9 minutes, with the reference and both cuts, and no part needed more than 7.3 GB. The times below are from that run. The routed check counts register cells, and the RTL check counts the register bits of the reference, including those that synthesis removed or merged. Register names below are under ``u_dcmp.g_eng[0]``.

.. list-table:: Decoder equivalence by part
   :header-rows: 1

   * - part
     - registers of
     - registers (routed check)
     - time (s)
     - memory (MB)
     - register bits (RTL check)
     - time (s)
     - memory (MB)
   * - ``inbuf``
     - ``u_engine.inbuf_q``
     - 16,384
     - 3
     - 537
     - 16,384
     - 8
     - 542
   * - ``engine``
     - the rest of ``u_engine``
     - 382
     - 0
     - 164
     - 382
     - 5
     - 413
   * - ``scan``
     - ``u_parse.u_scan``
     - 234
     - 1
     - 199
     - 234
     - 6
     - 663
   * - ``table``
     - ``u_parse.u_tab``
     - 9,258
     - 5
     - 885
     - 13,726
     - 59
     - 1,830
   * - ``check``
     - ``u_parse.u_check``
     - 1,267
     - 2
     - 358
     - 1,329
     - 17
     - 984
   * - ``history``
     - ``u_copy.hist_q``
     - 8,192
     - 5
     - 987
     - 8,192
     - 92
     - 6,010
   * - ``copy``
     - the rest of ``u_copy``
     - 730
     - 5
     - 885
     - 755
     - 120
     - 6,185
   * - ``fifos``
     - ``u_seq_fifo`` and ``u_line_fifo``
     - 3,362
     - 7
     - 1,129
     - 3,371
     - 91
     - 7,270
   * - ``rest``
     - dispatch, skid buffers and clock gate
     - 1,123
     - 0
     - 161
     - 1,157
     - 1
     - 176
   * - ``ports``
     - logic in front of the output ports
     - 0
     - 1
     - 145
     - 0
     - 1
     - 153

To confirm that the cut checks can fail, one AND gate in front of a register of the part ``scan`` was changed into an OR gate in a copy of an earlier routed netlist, and the check of that part against the synthesized netlist reported the two not equal. In the same way, the AND gate ``_438418_`` (``AND2x2_ASAP7_75t_R``), which drives the data pin of ``u_engine.raw_count_q[4]`` in the part ``engine``, was changed into ``OR2x2_ASAP7_75t_R`` in a copy of the synthesized netlist. The check of that part against the RTL reported the two not equal (exit 1) after 10 s, with the first difference at the output port of ``raw_count_q[4]``.

Repaired RTL
------------

The faults listed in the design review under Found on reading the released RTL changed the decoder, the granule buffer, the tag store, the table cache, the sector manager, the replacement unit and the skid buffer and FIFO that every unit uses, so every unit in ``PNR_UNITS`` was laid out again, ``make synth`` and ``make gatesim`` were run again, and the tables above stay the record of release 1.0 and of the first two-channel build. The faults RR-13 to RR-17 (Design review, Found by the tests of the repairs) then changed the granule buffer, the host tracker and the tag store, which were laid out again at ``4b2256d``, RR-18 changed the granule buffer once more, which was laid out again at ``4fa9561``. RR-20 to RR-22 and the hold of a read that had to free a buffer entry (RR-19) then changed the host tracker, the granule buffer and the tag store, which were laid out again at ``ca025fc``, ``0df8b75`` and ``0073d0a``, and ``make synth`` and ``make gatesim`` were run again at ``ca025fc``. Each layout below comes from one ``make pnr-UNIT`` at the commit given, with ``JOBS`` of 2 to 4 and other runs beside it. The RTL of each unit and of the files it reads is the same at that commit and at the commit of ``make synth`` (``ca025fc``). Slacks are in ps, taken on the extracted parasitics of the final layout. Every layout has no signal net without wires and no violation in the router's DRC report, and every routed netlist was proved equal to its RTL (the decoder in its ten register-cut parts, both checks of every part exit 0).

.. list-table:: Unit layouts (``make pnr``), repaired RTL
   :header-rows: 1

   * - unit
     - commit
     - cells after synthesis
     - estimate of the layout in synthesis
     - setup WC / BC
     - hold WC / BC
     - recovery / removal
     - run time (min)
   * - ``jg_ctl``
     - ``4b50ea0``
     - 4,131
     - +524
     - 720.1 / 836.6
     - 20.2 / 20.4
     - 1,372.0 / 53.2
     - 0.5
   * - ``jg_sec``
     - ``4b50ea0``
     - 27,074
     - +183
     - 631.0 / 1,263.4
     - 31.6 / 19.8
     - 1,321.0 / 77.7
     - 1.0
   * - ``jg_host_trk``
     - ``ca025fc``
     - 73,081
     - +25
     - 280.7 / 626.3
     - 31.3 / 18.9
     - 901.9 / 135.8
     - 2.3
   * - ``jg_mem``
     - ``4b50ea0``
     - 182,788
     - +143
     - 241.0 / 618.7
     - 31.5 / 17.1
     - 1,128.0 / 153.7
     - 3.9
   * - ``jg_gbuf``
     - ``0df8b75``
     - 105,373
     - +2
     - 350.6 / 651.3
     - 30.9 / 16.6
     - 763.9 / 147.9
     - 4.8
   * - ``jg_gen``
     - ``fcdf144``
     - 103,729
     - +174
     - 628.1 / 558.5
     - 50.9 / 19.7
     - 628.1 / 109.5
     - 3.7
   * - ``jg_tag_layout``
     - ``0073d0a``
     - 126,564
     - +22
     - 505.4 / 1,148.9
     - 33.8 / 11.7
     - 909.7 / 168.9
     - 5.5
   * - ``jg_stt_layout``
     - ``4b50ea0``
     - 60,767
     - +211
     - 364.8 / 667.7
     - 30.0 / 16.7
     - 1,200.0 / 90.9
     - 1.8
   * - ``jg_sba_layout``
     - ``4b50ea0``
     - 30,742
     - +588
     - 278.5 / 610.6
     - 34.1 / 15.2
     - 1,028.0 / 139.3
     - 1.6
   * - ``jg_dcmp_layout``
     - ``0e93c16``
     - 314,499
     - +6
     - 271.9 / 573.3
     - 31.2 / 18.8
     - 271.9 / 207.6
     - 38.9
   * - ``jg_cmp_layout``
     - ``4b50ea0``
     - 233,718
     - +103
     - 0.0 / 229.2
     - 22.0 / 16.0
     - 303.6 / 208.0
     - 9.6

The encoder's layout meets setup at the slow corner with no slack to spare, after repair. Its RTL did not change apart from the skid buffer and FIFO readies.

.. list-table:: Full-size build, repaired RTL (``make synth`` at ``ca025fc``)
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - cells, macros included
     - 2,550,924
   * - registers
     - 409,350
   * - area
     - 828,799 um²
   * - setup slack by the synthesis estimate of the layout
     - +19 ps
   * - worst setup slack, before repair
     - −270 ps
   * - total negative slack, before repair
     - −77,535 ps

The run took 22 minutes of processor time, 8.1 minutes of wall time with ``JOBS=6`` beside two simulator runs, and 16.7 GB of memory. The latest path of the estimate runs in a decoder engine from its sequence queue into its copy stage (``u_seq_fifo.head_idx_q`` into ``u_copy.c2_link_q``). Before repair the worst path ends in an encoder engine's match selection (−270 ps, ``u_sel.back_hot_q``), followed by a decoder engine's window table (−160 ps), the sector manager's free count (−125 ps), the host tracker's issue queue (−26 ps) and the tag store's lookup (−21 ps). The granule buffer meets the clock before repair with 65 ps. The encoder, the decoder and the sector manager did not change since the previous run, so these figures before repair move from run to run. The netlist passed ``make gatesim`` (test ``smoke``, every valid, ready and interrupt output known after reset).

Not run
-------

* The layout of the encoder with two engines (about 484,000 cells, ``make synth SYN_TOP=jg_cmp``). The unit is laid out with one engine through ``jg_cmp_layout``.
* The layout of the decoder with four engines (about 1.25 million cells). The unit is laid out with one engine through ``jg_dcmp_layout``.
* The layout of the whole block or of ``jg_top_layout``, for the size given above.
* A gate-level run of a routed netlist. ``make gatesim`` runs the synthesized netlist of the whole design.
