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
     - 2,329,739
   * - registers
     - 361,210
   * - area
     - 797,256 um²
   * - worst setup slack, before repair
     - −234 ps
   * - total negative slack, before repair
     - −29,221 ps
   * - setup slack by the synthesis estimate of the layout (wires, clock tree, port buffers, repair)
     - +3 ps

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

The run took 31 minutes of processor time (14 minutes of wall time with ``JOBS=6``) and 15.3 GB of memory, on the RTL of this release before the last change of the control unit (the INVALIDATE sequence skipping the tag drop after a give-up, one next-state term). The previous full-size run, on the RTL before this release's last timing changes, gave −195 ps and −17,371 ps in total, and the one before it −481 ps.

A second run on the final RTL gave −197 ps and −11,829 ps in total (2,326,480 cells, +11 ps by the synthesis estimate of the layout, 32 minutes of processor time, 15.4 GB). Its worst paths end in the tag store (−197 ps, ``u_lookup.s3_q[174]`` into ``u_lookup.wq_q[19]``), the decoder (−101 ps, ``g_eng[2].u_engine.u_copy.word_q[2]`` into ``u_seq_fifo.head_valid_q[3]``), the encoder (−53 ps, ``u_pack.seq_idx_q[0]`` into ``u_pack.plan_q[8]``) and the tracker (−11 ps, the R pick), while the sub-block array meets by 248 ps and the decoder's scan loop is no longer its worst path. The tag store's path met by 90 ps in the first run, and neither it nor the sub-block array changed between the two runs, so the worst slack before repair moves by about 300 ps between runs on the same logic. The table below is of the first run.

Worst paths by unit
~~~~~~~~~~~~~~~~~~~

Each row is the worst setup path that ends in the unit, from ``make synth``, before repair. Every signal between units leaves a flop (doc/microarchitecture.rst, Unit boundary), so every path starts and ends in one unit. Three units miss the clock: the decoder in the position loop of its parser's scan stage, the sub-block array in the count of its free pool, and the tracker in the R pick. The sub-block array did not change in this release and met the clock by 264 ps in the previous run, so its miss shows how far the slack of unchanged logic moves between runs.

.. list-table::
   :header-rows: 1
   :widths: 12 10 39 39

   * - unit
     - slack (ps)
     - startpoint
     - endpoint
   * - ``u_dcmp``
     - −234
     - ``g_eng[2].u_engine.u_parse.u_scan.pos_copy_q[24]``
     - ``g_eng[2].u_engine.u_parse.u_scan.pos_copy_q[0]``
   * - ``u_sba``
     - −120
     - ``u_pool.ram_write_q``
     - ``u_pool.ram_count_q[13]``
   * - ``u_host_trk``
     - −31
     - ``ar_q[44]``
     - ``u_rd.u_send_pick.cand_q[1][15]``
   * - ``u_cmp``
     - +59
     - ``g_eng[0].u_eng.u_sel.u_counted.out_data_q[164]``
     - ``g_eng[0].u_eng.u_sel.out_q[178]``
   * - ``u_stt``
     - +87
     - ``u_lookup.u_stages.s3_op_q[136]``
     - ``mq_mask_q[3]``
   * - ``u_tag``
     - +90
     - ``u_evicts.u_evict_ctl.flush_ptr_q[2]``
     - ``u_evicts.u_evict_ctl.flush_ptr_q[9]``
   * - ``u_gbuf``
     - +110
     - ``u_fill.fs_entry_q[1]``
     - ``u_read.u_rdq.u_pick.mask_q[33]``
   * - ``u_sec``
     - +335
     - ``u_list.stack_count_q[0]``
     - ``u_list.loss_count_q[27]``
   * - ``u_mem``
     - +436
     - ``u_gather.burst_sector_q[26]``
     - ``u_lst.u_req.head_q[37]``
   * - ``u_gen``
     - +483
     - ``win_valid_q``
     - ``cand_idx_q[0]``
   * - ``u_ctl``
     - +494
     - ``paddr_i[8]``
     - ``rdata_q[1]``

Startpoints and endpoints are relative to the unit. The full paths are in ``build/synth/jg_top/jg_top.units.rpt``. Failing paths are to be fixed in the RTL, never by relaxing the clock.

Each unit's own synthesis, with 750 ps of input and output delay on its ports, gives the slacks below. The slack before repair moves by a few hundred picoseconds between such runs on the same logic, because synthesis gives spare time back for area until its own estimate of the layout just meets the clock. The tracker, for example, meets the clock by 251 ps alone and misses it by 31 ps in the full-size run, on the same path class (the R pick).

.. list-table:: Unit syntheses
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
     - +221
     - ``make synth SYN_TOP=jg_stt``
   * - ``jg_host_trk``
     - +251
     - ``make synth SYN_TOP=jg_host_trk``
   * - ``jg_tag_layout``
     - +188
     - ``make synth SYN_TOP=jg_tag_layout``
   * - ``jg_gbuf``
     - +97
     - ``make synth SYN_TOP=jg_gbuf``
   * - ``jg_cmp`` (two engines)
     - +227
     - ``make synth SYN_TOP=jg_cmp``
   * - ``jg_dcmp_layout`` (one engine)
     - +20
     - ``make synth SYN_TOP=jg_dcmp_layout``
   * - ``jg_dcmp`` (four engines)
     - −137
     - ``make synth SYN_TOP=jg_dcmp``

The rows of ``jg_ctl``, ``jg_mem``, ``jg_sec``, ``jg_gen``, ``jg_tag_layout`` and ``jg_gbuf`` are of RTL that did not change since. The four-engine decoder misses in the table of the token three ahead (−137 ps), the sums of the scan stage's output lengths (−60 ps), the check stage's error flag (−40 ps), the next-token table (−40 ps) and the scan position loop (−20 ps), and the worst path moves between these, the window tables and the copy stage from run to run.

Gate-level run
~~~~~~~~~~~~~~

``make gatesim`` simulates the netlist of ``make synth`` with the PDK's cell models and the project's macro models, from unknown values in every register and macro. The testbench runs one top-level test and fails if any valid, ready or interrupt output is unknown in any cycle after reset ends. The netlists of both full-size runs above passed the test ``smoke``, with every valid, ready and interrupt output known after reset (11 s of wall time, 3.4 GB).

Layout
------

The layout settings are in ``syn/layout``: the flow variables in ``config.mk``, a hold repair hook in ``post_cts.tcl`` and the sign-off checks in ``signoff.tcl``. The macros are listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` and are placed with a halo of 2 um. The macros have one Liberty view, so the same view times them at both corners.

Size of the layout
~~~~~~~~~~~~~~~~~~

The full block synthesizes to about 2.2 million cells (``make synth``), far above the limit of 40,000 cells for laying out a block whole, so layout is run unit by unit from the same ``config.mk`` and the same constraints. ``make pnr`` lays out each unit in ``PNR_UNITS``. Units whose size does not depend on the tag store, the table cache or the sub-block array are laid out at their shipped size. The tag store, the table cache and the sub-block array are laid out at ``JgCfgLayout`` (256 tags, 256 table-cache lines, 1,024 sub-blocks) through the wrappers ``jg_tag_layout``, ``jg_stt_layout`` and ``jg_sba_layout`` in ``rtl/top``. ``jg_dcmp_layout`` holds the decoder unit and ``jg_cmp_layout`` the encoder unit, each with one engine.

For each unit, ``make pnr`` synthesizes it, runs the flow to the final layout, runs ``signoff.tcl`` and then checks the routed netlist against the RTL. ``signoff.tcl`` fails on negative setup or hold slack at either corner, on a negative recovery or removal slack of the reset, on a signal net without wires, and on any violation in the router's DRC report.

Results
~~~~~~~

Slacks are taken on the extracted parasitics of the final layout. The run time is the wall time of ``make pnr-UNIT`` from synthesis to the end of ``signoff.tcl`` on a machine shared with other jobs, with ``JOBS=4``, or with ``JOBS=3`` for the tracker, the table cache, the encoder, the decoder and the control unit, which were laid out two at a time on six cores. The time of the equivalence check is given beside its result.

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
     - yes (under 0.1 min)
     - 1.5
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
     - not recorded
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
     - yes (0.5 min)
     - 4.4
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
     - not recorded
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
     - yes (1 min)
     - 7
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
     - not recorded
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
     - yes (1.5 min)
     - 6
   * - ``jg_stt_layout``
     - layout
     - 59,569
     - 16,194
     - 42 %
     - 981.5 / 1,390.4
     - 29.2 / 15.2
     - 1,025.0 / 111.9
     - 0
     - 0
     - yes (0.5 min)
     - 4.4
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
     - yes (0.4 min)
     - 9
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
     - proved in ten parts, routed against synthesized and synthesized against RTL (12 min in all)
     - 37.6
   * - ``jg_cmp_layout``
     - one engine
     - 234,230
     - 44,579
     - 44 %
     - 330.8 / 645.8
     - 32.9 / 15.0
     - 447.3 / 247.1
     - 0
     - 0
     - yes (12 min)
     - 25.5

Every row is of the present RTL, with the minimum input and output delays counted from the unit's clock. The rows of ``jg_sec``, ``jg_mem`` and ``jg_gen`` were laid out earlier in this release, and the others after the last change to their RTL (for the control unit, INVALIDATE keeping the compressed cache after a FLUSH gave up on a tag).

The decoder's synthesis in this run gave +20 ps before repair (the scan stage's offset flag, from ``pos_copy_q``), and its layout meets the clock at both corners with 388 ps to spare at ``WC``.

The worst setup path of the encoder at ``WC`` runs between registers of its packing stage (``u_pack.piece_len_q`` into ``u_pack.stage_q``).

Hold buffers
~~~~~~~~~~~~

Hold buffers were a large share of each layout while the minimum input and output delays were counted from the ideal clock edge. The table gives the hold buffers of each layout with the delays counted from the unit's own clock (Constraints, above) and, in the first column, of the same flow with the ideal-edge delays. That run of the DRAM master was stopped after the clock tree and that of the replacement unit after global routing, the last hold repair of the flow, with 4,253 hold buffers. The whole layouts before the change held 289 hold buffers in the control unit and 6,018 in the sector manager, and the previous decoder layout 47,036. The flow's own hold repair stops at its buffer limit, so ``post_cts.tcl`` repairs hold again with a higher limit.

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
     - 28
     - 33
   * - ``jg_gen``
     - 2,846
     - 189
     - 213
   * - ``jg_stt_layout``
     - not run
     - 2,420
     - 2,665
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
     - 3,067
     - 6,786

Before the change, 24,686 of the DRAM master's 50,920 hold buffers after the clock tree sat directly behind an input port or its input buffer, 7,685 directly behind a register and the rest behind other logic. The worst endpoint was the gather skid register, whose input arrived at 102 ps against a clock at 280 ps (``WC``). Of the 2,569 left in the finished layout, 1,958 sit just ahead of a register's data pin behind the write multiplexer of a buffer, one or two to a path.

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

The decoder's layout of the present RTL was synthesized, laid out, signed off and checked by ``make pnr-jg_dcmp_layout`` with ``JOBS=6``, in 29 minutes on a machine shared with other jobs. Every part of both checks passed. The equivalence step took 12 minutes, with the reference and both cuts, and no part needed more than 7.3 GB. The times below are from that run. In an earlier run of the same netlists on a less loaded machine, the part ``fifos`` of the RTL check took 137 s. The routed check counts register cells, and the RTL check counts the register bits of the reference, including those that synthesis removed or merged. Register names below are under ``u_dcmp.g_eng[0]``.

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
     - 528
     - 16,384
     - 7
     - 529
   * - ``engine``
     - the rest of ``u_engine``
     - 382
     - 1
     - 168
     - 382
     - 5
     - 408
   * - ``scan``
     - ``u_parse.u_scan``
     - 234
     - 1
     - 196
     - 234
     - 5
     - 594
   * - ``table``
     - ``u_parse.u_tab``
     - 9,258
     - 7
     - 826
     - 13,726
     - 51
     - 1,646
   * - ``check``
     - ``u_parse.u_check``
     - 1,267
     - 3
     - 331
     - 1,329
     - 15
     - 943
   * - ``history``
     - ``u_copy.hist_q``
     - 8,192
     - 9
     - 880
     - 8,192
     - 73
     - 6,245
   * - ``copy``
     - the rest of ``u_copy``
     - 730
     - 7
     - 836
     - 755
     - 96
     - 6,314
   * - ``fifos``
     - ``u_seq_fifo`` and ``u_line_fifo``
     - 3,362
     - 11
     - 1,038
     - 3,371
     - 330
     - 7,297
   * - ``rest``
     - dispatch, skid buffers and clock gate
     - 1,123
     - 1
     - 154
     - 1,157
     - 4
     - 170
   * - ``ports``
     - logic in front of the output ports
     - 0
     - 1
     - 147
     - 0
     - 2
     - 151

To confirm that the cut checks can fail, one AND gate in front of a register of the part ``scan`` was changed into an OR gate in a copy of an earlier routed netlist, and the check of that part against the synthesized netlist reported the two not equal. In the same way, the AND gate ``_438418_`` (``AND2x2_ASAP7_75t_R``), which drives the data pin of ``u_engine.raw_count_q[4]`` in the part ``engine``, was changed into ``OR2x2_ASAP7_75t_R`` in a copy of the synthesized netlist. The check of that part against the RTL reported the two not equal (exit 1) after 10 s, with the first difference at the output port of ``raw_count_q[4]``.

Not run
-------

* The layout of the encoder with two engines (about 481,000 cells, ``make synth SYN_TOP=jg_cmp``). The unit is laid out with one engine through ``jg_cmp_layout``.
* The layout of the decoder with four engines (about 1.08 million cells). The unit is laid out with one engine through ``jg_dcmp_layout``.
* The layout of the whole block or of ``jg_top_layout``, for the size given above.
* A gate-level run of a routed netlist. ``make gatesim`` runs the synthesized netlist of the whole design.
