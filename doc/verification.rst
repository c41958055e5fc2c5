Verification
============

The top-level testbench drives ``jg_top`` through its three ports and checks it against one transaction-level reference model. It is a module-based SystemVerilog harness (``jg_tb``) with bus-functional models for the host AXI4 port, the DRAM AXI4 ports (one per channel) and APB3. The tests and the model were written from the interface specification and the architecture, without reference to the unit RTL. Where the testbench and the RTL disagree, the specification decides which one is fixed.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - file
     - contents
   * - ``dv/tb/jg_tb.sv``
     - harness: clock, reset, ``jg_top`` (``JgCfgFull``, or ``JgCfgSmall`` under ``JG_CFG_SMALL``, or ``JgCfgFullOneChannel`` under ``JG_CFG_ONE_CHANNEL``, or ``JgCfgLayout`` under ``JG_CFG_LAYOUT``, or the synthesized netlist under ``JG_GATE``), DRAM model, watchdog, reset checks, test selection
   * - ``dv/tb/jg_tb_host.svh``
     - host AXI4 master, reference model and scoreboard
   * - ``dv/tb/jg_tb_apb.svh``
     - APB3 master and register tasks (setup, commands, FORMAT)
   * - ``dv/tb/jg_tb_power.svh``
     - power monitor of the engine clock enables and the RAM chip enables
   * - ``dv/tb/jg_tb_macro_mon.sv``
     - chip-enable monitor, bound into every RAM macro model
   * - ``dv/tb/jg_tb_image.svh``
     - DRAM image checker
   * - ``dv/tb/jg_tb_tests.svh``
     - the tests, and their dispatch by name (``run_test``)
   * - ``dv/tb/jg_tb_tests_errors.svh``
     - the random table-error test with its error monitor, and the held-write test
   * - ``dv/tb/jg_tb_tests_maint.svh``
     - the tests of refused commands, the interrupt and the drain of a held write
   * - ``dv/tb/jg_tb_tests_slots.svh``
     - the tests of the table cache's line slots
   * - ``dv/tb/jg_tb_tests_chan.svh``
     - the two-channel tests, their port monitor and their dispatch (``run_chan_test``)
   * - ``dv/tb/jg_tb_tests_repair.svh``
     - the tests of ZERO's races, the sector list's errors, the claim at the critical watermark and the idle rule
   * - ``dv/tb/jg_tb_tests_fill.svh``
     - the tests of fills: length extensions across lines, failed and malformed fills, their error codes and the reads around them
   * - ``dv/tb/jg_tb_tests_stream.svh``
     - the test of malformed blocks in read streams, with an editor of LZ4 sequences and a decoder that applies the block rules of the read path
   * - ``dv/tb/jg_tb_tests_idle.svh``
     - the tests of the idle rule after reads that start work of their own: starved reads, decoder tails, evictions, failed fills and table-line write-backs
   * - ``dv/tb/jg_tb_dram.sv``
     - DRAM AXI4 slave model, one port per channel
   * - ``dv/tb/jg_tb_pkg.sv``
     - register offsets, transaction records, DPI imports of the lz4 library, state shared with the macro monitors
   * - ``dv/tb/tb.f``
     - file list of the testbench

Host master
~~~~~~~~~~~

Tests queue single-line reads and writes, and illegal requests with any ``len`` and ``size``. The master keeps presenting requests as long as the block accepts them, so all 64 reads and 32 writes can be in flight. Knobs set the gap probability on AR, AW and W, a lag of W behind its AW, a limit on the reads outstanding, and the probability of ``s_rready`` and ``s_bready`` in each cycle. W data is shown as soon as its AW is shown, never after waiting for ``s_awready``. ``s_awburst`` and ``s_arburst`` are random, and address bits 5 to 0 are random because the block ignores them.

Reference model
~~~~~~~~~~~~~~~

The model is a flat memory of 64-byte lines. Because the testbench knows the data of every write when it queues it, a write is applied to the model in the cycle of its AW handshake, whether or not its W has arrived. A read takes a snapshot of its line in the cycle of its AR handshake. Handshakes of one cycle are processed AR first, so a read never sees a write accepted in the same cycle. This is exactly the ordering rule of the interface specification (Host port, Ordering on one line), and it holds for any W timing because W data is bound to AWs in order.

Each R beat is matched with the oldest outstanding read of its ID and checked for data, response and ``s_rlast``. Each B is matched with the oldest outstanding write, whatever its ID, because B follows AW order. A request gets SLVERR and zero data when it is illegal, when ``CTRL.ENABLE`` is 0 in the model, or when the granule is marked poisoned. A test can mark a granule as zeroing, so that a read may return the snapshot or zero, or as unknown, so that its reads are not checked. A test can also mark the next writes to a granule as failing, which expects SLVERR and leaves the model unchanged.

The model also records every granule that was written, and the sector accounting is done from the DRAM image (below).

DRAM model
~~~~~~~~~~

The DRAM model has one AXI4 slave port per channel in front of one global image, which stores 64-byte beats in an associative array. A burst at local address ``l`` on channel ``c`` is stored at the global address ``{l[34:8], b, l[7:0]}``, with ``b = c ^ a[13] ^ a[18] ^ a[23] ^ a[28] ^ a[33]`` taken from the bits of that global address. The image, the backdoor, the error tables and the region checks all use global addresses, so preloads and the image checker see the same image in every build. With one channel the address passes unchanged.

Read and write latencies, a random jitter and the readiness of AR, AW and W are programmable for every channel, or per channel where a test overrides them, and each channel draws from its own random stream. Responses are returned in order per ID and out of order across IDs. Each channel can also be given an R throttle of one beat every N cycles, a stall window in which its AR, AW and W ready stay low, a hold of R and of B, and error injection on its next N bursts.

A chosen sector can answer reads or writes with SLVERR or DECERR, every write to the table region can be answered the same way, and a write with an error response is not stored. Write errors are counted when the last W beat is taken and again when the B is taken, which tells a test whether the block has seen the error yet, and the errors taken in the table region are also counted on their own. A random refusal mode answers one burst in N with SLVERR or DECERR, chosen at random, for bursts that start inside an address range and arrive inside a window of model cycles. It records every 64-byte line of a refused burst with its cycle, and for every line the number of its writes refused in a row, and it draws from its random stream only while the mode is on, so that other tests see the same stream.

The model checks every request of the block (``len`` at most 3, ``size`` 6, INCR, beat-aligned, inside one sector, ``wlast``). On each channel it checks the limits of 32 reads and 16 writes outstanding, and that no read of a sector is accepted while a write of it is in flight, nor a write while a read is. After the inverse map every burst must lie in the table region, in the data region or in a sector that the test placed by backdoor. The testbench snoops the APB writes of ``STT_BASE``, ``DATA_FIRST`` and ``DATA_LAST``, so the model's regions follow the block's registers. The model counts read beats in the data region and in the table region and write beats in the data region, in total and per channel. In the two-channel builds every run prints the read and write beats of each channel at its end. Tests read and write the image by backdoor.

DRAM image checker
~~~~~~~~~~~~~~~~~~

After a FLUSH with no host traffic, the checker requires ``CLAIMED`` and ``DIRTY_ENTRIES`` to be 0. For every granule that the test wrote it reads the table entry, checks the reserved bits, the poison bit and the length for the format, decodes TRIVIAL and LZ4 blocks with the lz4 library and compares the result with the model byte for byte. An all-zero granule must be stored as ZERO and a trivial granule as TRIVIAL. A test can allow either poison bit for a granule whose outcome after an error is open, and the data of such a granule is then checked only while the bit is clear. It then walks the free-list stack from ``FREE_HEAD``, and it requires every sector from ``DATA_FIRST`` to ``BUMP - 1`` to belong to exactly one granule, list sector or list entry, and ``FREE_COUNT`` to equal the list sectors, the listed sectors and the sectors from ``BUMP`` to ``DATA_LAST``. A sector outside the data region that the test placed by backdoor may also be held by a granule or be free, at most once, because the block takes it over when it rewrites or zeroes the granule that named it (interface specification, Storage formats). The tag unit reuses the old sectors of a rewritten granule in order, so a granule that was placed there and then written usually keeps them. Such sectors are counted as free in ``FREE_COUNT`` and left out of the count from ``DATA_FIRST`` to ``BUMP - 1``. Any other sector that a granule names or the list holds fails the check.

Power monitor
~~~~~~~~~~~~~

The block may work in the background only for an accepted request not yet answered or a command not finished. The monitor counts a cycle as busy while reset is asserted, while a read or write accepted by the block is unanswered, and while a command runs, from the ``CMD`` write until a read of ``STATUS`` shows ``MNT_BUSY`` low. From the 64th cycle after the last busy cycle or host response it fails the test in any cycle in which an engine clock enable is high without ``CTRL.CG_FORCE``, or a RAM macro has its chip enable high. The engines register their clock enables, so the monitor takes a write that clears ``CG_FORCE`` into account one cycle after its handshake. The engine clock enables are the ``clk_en_o`` outputs of ``u_dcmp``, ``u_cmp`` and ``u_gen``, in the bit order of ``CLK_STATUS``. The chip enables are watched by ``jg_tb_macro_mon``, which is bound into every ``fakeram7`` and ``fakeregfile`` model (``ce_in``, or ``ren_in`` or ``wen_in``) and samples on the testbench clock, because an engine's macros sit on its gated clock. While a test marks reads of ZERO and TRIVIAL granules, any decoder clock enable and any DRAM beat in the data region also fail it.

The monitor is armed in every top-level test.

Running
-------

The harness is the top module ``jg_tb``. Reset is asserted from time zero and held over the first nine clock edges, and no clock edge reaches the design before it. The fall of ``rst_n`` is scheduled with ``#0``, because the simulator loads its random start state after the first assignments of time zero and would otherwise hide the edge, and the asynchronous reset then acts before the first clock edge. The test is chosen by ``+test=NAME`` (with or without the ``test_`` prefix) and the seed by ``+seed=N``. ``+corpus=PATH`` names the corpus file, which is otherwise looked for as ``dv/tests/cases/corpus_granules.hex`` in the working folder and up to five folders above it. The lz4 library is reached through ``dv/common/jg_lz4_dpi.c``, which must be linked with ``-llz4``. Every test prints ``PASS NAME`` or ``FAIL NAME REASON`` and ends with ``$finish`` or ``$fatal``. A watchdog fails any test that runs past its cycle budget. Every test also fails on a DRAM protocol error and on any ready or valid output of the block that is high during reset, the first clock edge included.

A test is a task ``test_NAME`` in a file included by ``jg_tb.sv`` and one dispatch line in ``run_test``, written ``"NAME": fork test_NAME(); join``. The fork gives each test a process of its own, which Verilator compiles as a function of its own, so the coverage build spreads the tests over many C++ files that compile in parallel. A line without the fork runs the same test, inside the dispatching process. The two-channel tests are dispatched the same way by ``run_chan_test`` in their own file, which the harness tries first, and each of them resets the block before it starts. Every two-channel test except the DR-19 pair fails at once in a one-channel build.

Configurations and suites
~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level suites and the unit suites of the DRAM master build these configurations:

.. list-table::
   :header-rows: 1
   :widths: 16 26 26 12 20

   * - suite
     - configuration
     - define
     - channels
     - testbench
   * - ``top_full``
     - ``JgCfgFull``
     - none
     - 2
     - ``jg_tb``
   * - ``top_small``
     - ``JgCfgSmall``
     - ``JG_CFG_SMALL``
     - 2
     - ``jg_tb``
   * - ``top_one``
     - ``JgCfgFullOneChannel``
     - ``JG_CFG_ONE_CHANNEL``
     - 1
     - ``jg_tb``
   * - ``top_layout``
     - ``JgCfgLayout``
     - ``JG_CFG_LAYOUT``
     - 2
     - ``jg_tb``
   * - ``mem``
     - ``JgCfgFull``
     - none
     - 2
     - ``dv/mem/tb_mem.sv``
   * - ``mem_one``
     - ``JgCfgFullOneChannel``
     - ``JG_CFG_ONE_CHANNEL``
     - 1
     - ``dv/mem/tb_mem.sv``

``top_one`` is the full size with one channel. It is kept for the bandwidth comparison of DR-19 and runs one seed of random traffic, so the one-channel path of the DRAM master stays tested. ``make lint`` and ``make elab`` check ``jg_top`` and also the one-channel build, through the wrapper ``lint/jg_top_one_channel.sv``, which sets its configuration. ``top_layout`` is the configuration that the layouts of the tag store, the table cache and the sub-block array stand for. It runs in the simulator only, for the streaming, idle and failed-fill tests whose figures must also hold there. ``make sim`` passes ``PLUSARGS`` to the run, for example ``PLUSARGS=+dram_rd_latency=100``, which sets the DRAM read latency of the DR-19 tests.

Test list
~~~~~~~~~

``dv/tests.list`` holds one run a line: the suite, the test and the seed, optionally followed by a mark and a comment after ``#``. ``make test`` runs every line not marked ``coverage-only`` in the simulator, and ``make coverage`` runs the lines of its suites not marked ``test-only`` in Verilator. A line may also carry ``seconds=N``, the processor seconds of its simulator run, which the runners use to start the longest runs first. A run that fails in both is marked ``known``. A run that fails in one of them only is marked ``known-test`` (the simulator) or ``known-coverage`` (Verilator), and its line must give the reason after ``#``, or the list is refused. A failing run that is marked for its target is reported as ``KNOWN`` and does not fail the target, and a marked run that passes is reported as passing. ``make test`` closes with ``N passed, N failed``, with the known failures counted on the line before it. Every failing test stays in the list with its mark and is described under Known issues below.

Gate-level run
~~~~~~~~~~~~~~

With the define ``JG_GATE`` the harness instantiates ``jg_top`` without parameters, as the synthesized netlist has none, and leaves out the engine clock enables, which the netlist need not keep. The RAM chip-enable monitors stay, because the netlist instantiates the same macros. From the first release of reset on, every valid, ready and interrupt output (``s_awready``, ``s_wready``, ``s_bvalid``, ``s_arready``, ``s_rvalid``, ``m_awvalid``, ``m_wvalid``, ``m_bready``, ``m_arvalid``, ``m_rready``, ``pready``, ``irq``, each ``m_`` signal on every channel) must be 0 or 1 in every cycle in which reset is released. The run reads ``rtl/common/jg_pkg.sv`` for the testbench, the netlist, the standard-cell models, ``dv/models/models.f`` and ``dv/tb/tb.f``, starts from unknown values and runs ``smoke``.

Tests
-----

Each test starts from reset, programs the regions (table at ``STT_BASE`` 1, data region from sector 0x100_0000), runs FORMAT over the granules it uses and sets ``CTRL.ENABLE``, unless it says otherwise. Figures are printed on the PASS or FAIL line.

The table-cache error tests check one rule: a table-entry update that meets a DRAM error stays on chip, so no read of the granule returns the old entry's data with OKAY. A read returns the latest data or SLVERR, the error is recorded in ``ERR_STATUS`` and ``ERR_ADDR``, and after FLUSH with the error removed the image checker accounts for every sector. The granule's poison bit may be either value, except in ``stt_fill_err_parked``, where the interface specification fixes it. The lines that compete with a line in the table cache are those of granules ``g + 4 * k * SttSets``, which are formatted with the test's range. An install never evicts a dirty line while the set has a clean one, so reads alone cannot push a dirty line out. The tests make every way of the set dirty by zeroing stored granules of the competing lines instead. A set whose four lines all hold updates that DRAM refuses is called a refused set below. It is made by zeroing four stored granules of one set while the writes of their lines fail, followed by two FLUSH steps.

The ZERO race tests (``zero_fill_race``, ``zero_race_random`` and ``zero_id_order``) record every request to the granules under the command with its answer. Once every line of such a granule has been read again after ``MNT_BUSY`` was seen low, each line goes through the ZERO line check. The requests of the line are taken in handshake order, an AR ahead of an AW of the same cycle, and its writes divide its reads into runs. The line passes when the zero can be placed in one run so that every request fits. Requests ahead of that run are before the zero, and the write that ends the run and every later request are after it. A read of the run itself may be on either side, except that a read after the zero puts after it every later read of its ID and every read accepted in or after the cycle of its R. A request answered by the cycle of the ``CMD`` write is before the zero, and one accepted after ``MNT_BUSY`` was seen low is after it. A read before the zero must return OKAY with the old contents and the writes ahead of it merged in, and a read after it OKAY with zero and the writes since merged in. Before its traffic each of these tests gives the check ten request sets made by hand whose verdicts follow from the rule, and any other verdict fails the test. Among them, zero followed by the old contents on one ID and the old contents for a read accepted in the cycle of a zero R must fail, and zero followed by the old contents on two IDs outstanding together must pass.

A request whose table line misses must be answered within twice the sum of the compressed-cache hit budget (110 cycles), two table-line reads and two table-line writes (one already in flight in the set and one written back in place), each at the DRAM model's latency and jitter. With the default latencies (reads 24, writes 12, jitter 8 cycles) the bound is 428 cycles.

.. list-table::
   :header-rows: 1
   :widths: 18 44 22 16

   * - test
     - checks
     - cover points
     - covers
   * - ``smoke``
     - one write and two reads
     - first read and write
     - bring-up
   * - ``uc1_directed``
     - a text granule is stored as LZ4. A one-sector granule grows to RAW while reads of it are in flight, is recompressed, turns trivial, LZ4, zero and trivial again. Same-line AR and AW in one cycle. Image check after each step
     - growth 1 to 4 sectors, shrink, TRIVIAL to LZ4, ZERO, same-cycle AR and AW
     - UC1, corner cases 1 and 2
   * - ``uc1_random``
     - 64 reads and 32 writes accepted with R and B stalled, then 4,500 random requests on 64 IDs and on one ID with random strobes, W lag and backpressure on both ports. Final image check. Runs in the full and the small configuration
     - 96 outstanding, W after AW, partial strobes
     - UC1, DR-04 (small)
   * - ``uc2_corpus``
     - the corpus is written and flushed, every stored granule decodes bit-exactly, stored bytes at most 1.10 times the library's, counted as the LZ4 length or 1,024 above 768. Library blocks (up to 1,024 bytes), RAW, TRIVIAL and ZERO entries placed by backdoor read back correctly
     - every corpus class, LZ4 above 768 bytes on the read path
     - UC2
   * - ``lat_gbuf_hit``
     - AR handshake to first R beat at most 12 cycles on buffer hits
     - hit on host-written and on filled lines
     - UC3
   * - ``lat_cache_hit``
     - nine granules of one tag set, flushed and pushed out of the buffer, each read of line 15 that counts in ``STAT_TAG_HITS`` takes at most 110 cycles, and at least eight of them hit
     - hit on the fourth chain entry
     - UC3, DR-13
   * - ``bw_stream``
     - all 16 lines of cache-resident granules with 64 reads in flight, at least 0.75 beats per cycle on 64 IDs and on one ID
     - 64 reads in flight
     - UC3, DR-12
   * - ``bw_stream_one_id``
     - 96 granules of six kinds (text, small integers, pointer tables, floating point, repeated runs and sparse data), compressed by the lz4 library and placed by backdoor, are read once at line 0 with one compressed-cache miss each, and the block is left to go idle. Every line is then read once in each of two passes, granule after granule, 3,072 reads with an AR offered every cycle and at most 64 outstanding, first on ARID 0 and then on 64 IDs. Each stream must reach 64 reads outstanding, move no DRAM read beat, and count two compressed-cache hits per granule (one per pass, since the buffer holds 32 of the 96) and no miss. The rate, R beats over the cycles from the first AR handshake to the last R beat, must be at least 0.75 beats per cycle on both. Runs in the full and the layout configuration
     - one ID with 64 reads in flight, each fill serving 16 reads
     - UC3
   * - ``reset_mid_traffic``
     - reset asserted between clock edges during random traffic (once during FLUSH), outputs low in reset, register reset values, SLVERR before enable, then FORMAT, traffic and image check
     - reset with reads, writes and a command in flight
     - reset requirement
   * - ``reset_first_cycle``
     - an AR and an AW held valid through reset and into the first cycle after it both get SLVERR, also after the block was enabled
     - request in the first cycle after reset
     - reset requirement
   * - ``illegal_req``
     - ``len`` 1, 3, 15 and 255 and ``size`` 0, 4, 5 and 7 get SLVERR with ``len`` + 1 zero beats or one B, and change no data
     - long illegal burst, illegal and legal requests on one ID
     - Host port
   * - ``disabled_slverr``
     - SLVERR and zero data before enable and after clearing ``CTRL.ENABLE``, no data changed
     - disabled read and write
     - Reset and enable
   * - ``err_gather``
     - gather SLVERR on a read miss (SLVERR, ``ERR_STATUS`` code 1 with the granule address, then a good retry), under a full write (the entry keeps the written line and its write-back fills it again once DRAM answers), under a partial write (SLVERR, not merged), DECERR under both. Poison bit in the image, cleared by ZERO
     - SLVERR and DECERR, full and partial write
     - DR-08
   * - ``err_malformed``
     - five malformed blocks (short, long, offset 0, offset past the start, truncated) placed in stored granules return SLVERR with code 2, and the block keeps working
     - each malformed shape
     - error handling
   * - ``uc4_watermarks``
     - random granules until writes stall. LOW is set when ``AVAILABLE`` is first seen below ``WM_LOW``, and CRIT when ``AVAILABLE - 4`` is below ``WM_CRIT``. Reads pass the held writes, ZERO of 40 granules raises ``FREE_COUNT`` and releases them. Image check
     - LOW, CRIT, held write, ZERO with held writes
     - UC4, DR-06
   * - ``uc5_idle_power``
     - with the power monitor armed, idle stretches after FORMAT, random traffic, writes, FLUSH, INVALIDATE, a decode, reads of ZERO and TRIVIAL granules, ZERO and FORMAT of a range, with ``CLK_STATUS`` 0 and ``STATUS.IDLE`` 1 after each. With ``CTRL.CG_FORCE`` the monitored enables and ``CLK_STATUS`` both show every engine. The reads of ZERO and TRIVIAL granules move no DRAM beat in the data region and enable no decoder
     - idle after each command, after decode and after traffic, trivial read from DRAM
     - UC5
   * - ``zero_range``
     - ZERO of 44 granules held in DRAM, in the cache and dirty in the buffer, beside traffic. Reads of the range during the command return the old line or zero, and zero afterwards. Image check
     - ZERO of each residency
     - Maintenance
   * - ``flush_image``
     - FLUSH beside traffic on other granules. When ``MNT_BUSY`` falls, every granule written before the command decodes from DRAM to the model. Final image check
     - FLUSH under traffic
     - Maintenance
   * - ``invalidate_traffic``
     - INVALIDATE four times under random traffic. No AR or AW is accepted while ``MNT_BUSY`` is seen high. No compressed-cache hit after it. Image check
     - INVALIDATE with reads and writes in flight
     - DR-09
   * - ``dr01``
     - one ID, the oldest read misses while younger reads hit every entry, with R stalled, and reads chained behind writes on one ID
     - 32 entries busy, R stalled
     - DR-01
   * - ``dr02``
     - a line written into a granule held in DRAM, then a read of another line, and a single-line granule written back
     - fill after partial granule write
     - DR-02
   * - ``dr03``
     - twelve granules of one tag set resident and read at once, then rewritten
     - chain at its limit
     - DR-03
   * - ``dr04``
     - more granules than the sub-block array holds (random data), random reads and writes over them and over a hot range. Image check
     - eviction under read and write hits
     - DR-04
   * - ``dr05``
     - after 32 writes to distinct granules, a cache hit takes at most 110 cycles
     - 32 dirty candidates
     - DR-05
   * - ``dr07``
     - ``GEN_PERIOD`` 0 (65,536), 1.25 times as many granules as tags written and read in a stream without a hang
     - empty victim pool
     - DR-07
   * - ``dr08``
     - a malformed block under a full and then a partial write (poisoned, partial write SLVERR), a gather error under a partial write alone (entry dropped, data intact), writes continue
     - poison from each source
     - DR-08
   * - ``dr10``
     - writes during the write-back of their granule, ``CLAIMED`` a multiple of 4 and at least 4 times ``DIRTY_ENTRIES``, and ``AVAILABLE`` equal to ``FREE_COUNT`` after the final FLUSH
     - write during write-back
     - DR-10
   * - ``dr13``
     - as ``lat_cache_hit`` with ten set members
     - fourth chain entry
     - DR-13
   * - ``dr15``
     - ZERO of eight granules beside traffic, with more random granules than sub-blocks so that evictions are in flight. Image check
     - ZERO during eviction
     - DR-15
   * - ``rev2_1``
     - a dirty granule with an older tag copy is written back while reads push its entry out of the buffer. Its reads return the latest data. In odd trials it is overwritten with zeros during the write-back and must be stored as ZERO
     - hit during own write-back
     - second review 1, corner case 4
   * - ``rev2_2``
     - with every copy clean and ``WM_CRIT`` at ``AVAILABLE - 3``, a write is held. ZERO of a range starting at its granule completes, and so does INVALIDATE. The held write then completes when ``WM_CRIT`` is lowered
     - command with a held write
     - second review 2
   * - ``rev2_3``
     - FLUSH after ZERO spills a partly filled list sector, later writes refill from it. Image check after each FLUSH
     - partial spill and refill
     - second review 3
   * - ``rev2_4``
     - growth from one sector to four with a failing write to the old sector. FLUSH ends with ``MNT_ERR`` and code 4 or 8, ``FREE_COUNT`` does not fall over a retry, and the image is exact once the error is removed
     - write error during growth
     - second review 4
   * - ``rev2_6``
     - poison from four failed fills under a host-written line survives the write-back, buffer eviction and INVALIDATE
     - poison in each residency
     - second review 6
   * - ``cex_read_behind_held_write``
     - with ``WM_CRIT`` at ``AVAILABLE - 3`` a write to an absent granule is held, and a read of the same line is accepted behind it. INVALIDATE must end with both still outstanding, and once ``WM_CRIT`` is lowered the read returns the held write's data
     - read queued behind a held write
     - rule P-20
   * - ``cex_fill_error_after_rewrite``
     - 15 lines of a stored granule are written, FLUSH starts its fill, and the last line is written while the failing gather is in flight. The granule reads back without poison from the buffer, from DRAM after the image check, and after INVALIDATE
     - fill error with every line written
     - rule P-11
   * - ``cex_poison_then_full_write``
     - a granule poisoned by four failed fills and written back to its tag gets a full-line write in a new entry. That line reads its data, other lines read SLVERR, a line written after the failure reads SLVERR once written back, and rewriting all 16 lines clears the poison
     - poison under a write-allocated entry
     - rule P-12
   * - ``cex_partial_merge_before_writeback``
     - ``DIRTY_MAX`` plus 16 stored granules each get partial writes that wait for their fills with slow DRAM reads. Every byte is checked by reads and by the image check
     - write-back pressure beside waiting merges
     - rule P-5
   * - ``cex_tag_same_set_misses``
     - four granules of one tag set are read back to back from DRAM, rewritten with two new members of the set, and flushed. Image check, then each member must hit the compressed cache with the right data
     - back-to-back misses and inserts in one set
     - rule P-22
   * - ``cex_same_granule_writes``
     - pairs of AWs to two lines of one granule with no entry, absent and stored in DRAM, full and partial. At least one pair must be accepted in consecutive cycles, ``DIRTY_ENTRIES`` must not exceed the number of granules, and every line is read back
     - back-to-back write misses of one granule
     - rule P-23
   * - ``cex_writeback_beside_write``
     - FLUSH runs while 48 writes go to eight dirty granules at offsets of 0 to 21 cycles. The final image check finds every write
     - write-back start beside a write
     - rule P-24
   * - ``cex_partial_same_line``
     - two or three partial writes with overlapping strobes to one line, on resident lines, on lines that need a fill and on zero granules. At least one pair must be accepted in consecutive cycles, and the lines are checked byte by byte before and after the write-back
     - merge of back-to-back partial writes
     - rule P-24
   * - ``stt_wr_err_victim``
     - three stored granules whose lines share a table-cache set are zeroed, and FLUSH fails both writes of each line, so an install no longer writes them back. Then a fourth granule of the set is zeroed with every write to its table sector failing, and the ZERO of a fifth makes the install write that line back in place. The write must fail, and ``ERR_STATUS`` must hold code 4 with an address in the table sector. The granule is then read three times from outside the buffer, each time followed by reads of the competing granules. Once the error is removed, FLUSH, INVALIDATE, reads and the image check
     - write error on a dirty victim
     - table-cache error paths
   * - ``stt_wr_err_clean_evict``
     - as ``stt_wr_err_victim``, but the line is written by FLUSH with B responses 3,000 cycles late, and the competing reads push it out, clean, before its failing B. The B must not arrive before those reads are answered. Code 4, reads of the granule, then the final checks as above
     - clean eviction between a failed write and its B
     - table-cache error paths
   * - ``stt_fill_err_parked``
     - a dirty granule is written back by FLUSH with B responses 2,500 cycles late. Meanwhile its table line is pushed out and a read of the other granule of the line starts a fill with 1,500 cycles of latency that fails twice. The last B of the write-back must fall inside that fill, so the new entry waits on it. The read of the other granule gets SLVERR, and ``ERR_STATUS`` holds code 5 with the table address. After the final FLUSH and INVALIDATE the granule reads SLVERR and is stored with the poison bit set, and the other granule reads back and is stored without it
     - entry write parked on a fill that fails twice
     - table-cache error paths
   * - ``stt_flush_err_invalidate``
     - eight stored granules are rewritten with contents of another length or format, and DRAM answers every write to the table region with SLVERR. FLUSH must fail a table-line write and record code 4 with the address of their table sector. After INVALIDATE, and again once DRAM takes writes and the buffer has been emptied, every read of the granules returns the new data or SLVERR. Final checks as above. FORMAT is not run under the error, because the interface specification requires its range to cover every granule in use
     - FLUSH and INVALIDATE with table writes refused
     - table-cache error paths
   * - ``stt_wr_err_full_set``
     - in a refused set, where two FLUSH steps must have written each line and code 4 names one of the four lines, one request at a time: reads of the four granules and of four formatted granules of the set, and a write and two reads on each of three more. Each must be answered within the bound above, with the latest data or SLVERR. The same reads on another set of four dirty lines, which DRAM takes, must meet the bound too. Final checks as above
     - set whose four ways cannot be written
     - table-cache error paths, progress bound
   * - ``stt_wr_err_bypass``
     - in a refused set, with every write to the table region refused, a formatted granule of the set is written with TRIVIAL contents and written back by FLUSH, and INVALIDATE follows. Every read of the granule, after INVALIDATE and again once DRAM takes writes, returns the TRIVIAL contents or SLVERR. Final checks as above
     - update of a line outside a refused set, refused as well
     - table-cache error paths
   * - ``stt_rd_err_bypass``
     - in a refused set, every read of the table line of a formatted granule of the set fails. One read of the granule must get SLVERR within the bound above, and ``ERR_STATUS`` must hold code 5 with the line address. Once the error is removed the granule reads zero. Final checks as above
     - read of a line outside a refused set whose reads fail
     - table-cache error paths, progress bound
   * - ``stt_wr_err_spare``
     - as ``stt_wr_err_bypass``, but two granules of two more lines of the set are written and each written back by two FLUSH steps, so that the second update meets a spare line that DRAM refuses as well. Every read of both granules returns the TRIVIAL contents or SLVERR
     - update of a line outside a refused set and a refused spare line
     - table-cache error paths
   * - ``stt_rd_err_spare``
     - as ``stt_rd_err_bypass``, but the update of a fifth line of the set, refused by DRAM through two FLUSH steps, first fills the spare line
     - read of a line outside a refused set and a refused spare line whose reads fail
     - table-cache error paths, progress bound
   * - ``stt_err_random``
     - 128 granules of four table-cache sets, eight lines to a set, are written and stored. For six rounds of random reads and writes on 32 IDs (60% full strobes), each with a FLUSH beside the traffic, the ZERO of one granule and INVALIDATE, the DRAM model refuses one table-region burst in eight with SLVERR or DECERR. An error monitor clears and reads ``ERR_STATUS`` and ``ERR_ADDR`` on each interrupt and polls them every 200 cycles, and a monitor on the DRAM port counts each table line's refused reads and writes in a row. A code 5 must follow two refused reads in a row of its line and a code 4 a refused write of it, both with a line-aligned table address. A code 3 or 8 must name a granule of the test, a code 8 only during a FLUSH or INVALIDATE in which its line failed a second read in a row and which ends with MNT_ERR, and a code 9 the table region. No other code may appear. A report found by polling must show in ``IRQ_STATUS.ERR`` and on ``irq_o``. SLVERR and code 3 are allowed for a granule only after the DRAM answers that permit them (a second refused read in a row, a third refused write in a row, or a refused write while four lines of its set are refused) and a report of that line, or a report that a ``MORE`` or an interrupt that found ``ERR_STATUS`` empty may have hidden, and for every granule after a code 9. Every read returns the model's data or SLVERR. A full-strobe write must not get SLVERR, and a partial write that does is taken out of the model. Once DRAM takes every burst, FLUSH and INVALIDATE (and FORMAT of the granules after a code 9) must end without MNT_ERR unless a code 9 was seen, then every granule is read. Those without SLVERR allowed must read back exactly and be stored without poison, the others return their data or SLVERR. Final image check
     - table reads and writes refused at random under traffic
     - table-cache error paths
   * - ``zero_fill_race``
     - In each of six trials a text granule is stored as LZ4 with a newer version of its even lines in a dirty tag (``DIRTY_ENTRIES`` 0 and ``CLAIMED`` 4), and ZERO of that granule runs while a read of line 9 and a full write of line 7 are queued 0 to 5 cycles after the ``CMD`` write. The command must end without ``MNT_ERR``, every read must return OKAY, and once all 16 lines have been read again each line must pass the ZERO line check above, every line but line 7 must end at zero, and the final image check follows
     - fill of a granule between ZERO's tag drop and its entry write
     - RR-2
   * - ``zero_race_random``
     - In four rounds eight granules of text or small-integer contents are stored, some of their lines are rewritten and pushed out of the buffer and single writes leave others in it, and ZERO of the eight starts 0 to 60 cycles into 48 random reads and writes of the range (70% full strobes) at gaps of 0 to 12 cycles. Every ZERO must end without ``MNT_ERR``, and once every line of the range has been read again each line must pass the ZERO line check above, followed by the final image check
     - reads and writes of a zeroed range around the ``CMD`` write
     - RR-2, RR-12
   * - ``zero_id_order``
     - In each of 64 rounds one of 16 granules gets a full-strobe write W of a random line on ID 0, whose W beat lags its AW by 40 to 60 cycles. Five to twelve reads of that line follow in random order at gaps of 0 to 3 cycles, three to six on one ID and one to three on each of two others, so that they wait in the tracker for W. The ``CMD`` write of ZERO of the granule ends 3 to 10 cycles after W's B, one cycle later from round to round and again from 3 after every eighth round, while reads of 48 other granules and writes to four of them continue on other IDs. In half the rounds the granule is dirty in the buffer beforehand. Every ZERO must end without ``MNT_ERR``, and once all 16 lines have been read again each line must pass the ZERO line check above. The test counts the rounds whose reads returned both W's data and zero, and those in which one ID returned both, and it fails when no round has one ID on both sides of the zero. The final image check follows. Runs in the full and the small configuration
     - reads of one ID and one line released together by a write, with ZERO's first buffer step among their issue
     - Maintenance, Host port
   * - ``zero_table_fail``
     - Two RAW granules in different table sectors are stored and invalidated, and ZERO of both runs while DRAM refuses every read of the first one's table sector at a read latency of 200 cycles. Every report must be code 5 with that table sector or code 7 with the granule's address, code 7 must be seen (or ``MORE`` behind the fourth code 5) with ``IRQ_STATUS.ERR`` and ``irq_o`` high, the command must end with ``MNT_ERR``, ``FREE_COUNT`` must rise by exactly 4, the refused granule must read its old contents and the other zero, and the final image check follows
     - ZERO over a table line whose reads fail
     - RR-7
   * - ``zero_wb_race``
     - With ``SBA_LOW`` at 7,992, each of 40 rounds runs 100 to 300 random requests over 40 granules and then ZERO of 8 of them, which in odd rounds follows INVALIDATE and one full-line write to each of the eight and starts when DRAM takes a read of one of their stored sectors (read latency 100 cycles, at most 3,000 cycles of waiting) while 100 to 200 requests go to the other granules. Every ZERO must end without ``MNT_ERR``, and after 1,000 idle cycles under the power monitor every line of the eight must read zero, with an image check in every round
     - ZERO while write-backs of its range start
     - RR-3, RR-17
   * - ``sec_list_err``
     - 96 RAW granules are stored in a data region of 450 sectors, ZERO of 80 of them and FLUSH leave a free-list sector in DRAM (``FREE_HEAD`` valid), and DRAM refuses the next read of that sector once while RAW granules are written four at a time, each batch followed by FLUSH, until the sector has been read (at most 80 granules). ``ERR_STATUS`` must then hold code 6 with an address in the list sector, and the final image check must account for every sector
     - failed read of a free-list sector
     - RR-6
   * - ``claim_crit_edge``
     - In four rounds from reset, four RAW granules are stored in a data region of 200 sectors (``AVAILABLE`` must read 184), and a full-line write goes to an absent granule with ``WM_CRIT`` 1, 2, 3 and 0 below ``AVAILABLE``. At 1 to 3 sectors below, the B must arrive within the bound given after the table with CRIT clear, and at 0 below the write must stay unanswered for 20,000 cycles with CRIT set, and not set again or answered over 4,000 more cycles once CRIT is cleared, then be answered within the bound when ``WM_CRIT`` is lowered by 1, with ``CLAIMED`` 4 and an image check in every round
     - claim with ``AVAILABLE`` one to three above ``WM_CRIT``
     - RR-9, sectors and watermarks
   * - ``idle_after_hits``
     - 48 text granules are stored as LZ4 and one random line of each is read, and 48 rounds of 34 random reads of them follow on 16 IDs, with ``GEN_PERIOD`` 34 from round 24 on. ``CLK_STATUS`` read with its setup phase 64 cycles after the last R beat of each round must be 0, and ``STAT_TAG_HITS`` must rise by at least 192 (4 a round)
     - replacement engine idle after compressed-cache hits
     - RR-11
   * - ``fill_ext_cross``
     - 192 granules are placed as LZ4 blocks built by the test, which the lz4 library must decode to the built data: half with bytes 60 to 90 of the block set to FF, a quarter with a match-length extension ``FF FF y`` at bytes 62 to 64 and a quarter with a literal-length extension ``FF y`` at bytes 63 and 64. Eight rounds read one random line of each on 64 IDs with at least 32 reads in flight, 24 of them are then read at line 0 and in three more rounds after the buffer is emptied, and every read must return the placed data with ``ERR_STATUS`` 0 at the end
     - length extension from line 0 into line 1 behind stale bytes of 255
     - RR-1
   * - ``fill_ext_cross_cache``
     - 36 granules of one tag set are written by the host in three rounds, 10 whole with random data whose bytes 60 to 90 are FF and 26 with only line 0 written (56 to 58 nonzero random bytes), so that the encoder makes the shapes of ``fill_ext_cross``, and are read back before and after FLUSH. Eight rounds then empty the buffer and read a random line of two whole-written and two line-0 granules in turn, 13 times a round, and every read must return its data, with ``ERR_STATUS`` 0 and the final image check
     - the same extensions in blocks made by the encoder
     - RR-1
   * - ``fill_fail_keeps_line``
     - Two text granules are stored as LZ4 and each gets a full write of line 0 while every read of its first sector fails, and for the first, one read of line 5 must get SLVERR and code 1, after which FLUSH and INVALIDATE with the error removed must leave line 0 and the rest of the granule readable. For the second, reads of further unwritten lines must each start a gather and get SLVERR and code 1 until DRAM has seen four failed gathers, line 0 must return its data after each of them, and after the final image check (second granule poisoned, first not) and INVALIDATE a read of its line 0 must get SLVERR with code 3
     - written line kept over one to three failed fills, poison after the fourth
     - RR-4
   * - ``fill_err_codes``
     - Four failed fills are made one at a time, each read answered SLVERR: an LZ4 block that decodes to 1,023 bytes, a gather SLVERR on a stored granule, a valid block placed with its poison bit set and a block whose table line DRAM refuses on every read. ``ERR_STATUS`` must read exactly code 2, 1, 3 and 5 in turn, with ``MORE`` clear and the granule's address (the table line's for code 5), and the stored granule must read back with ``ERR_STATUS`` 0 once the gather error is removed
     - one code for each failed fill, code 3 for poison only
     - RR-8
   * - ``fill_malformed_late``
     - A block of 631 bytes that the lz4 library decodes to exactly 1,024 bytes is extended by one more sequence of one literal (``10 41``), which the library refuses, and placed for one granule. Reads of line 0, whose bytes come from the first literals, and of line 15, queued together, must both get SLVERR, ``ERR_STATUS`` must hold code 2 with the granule's address, and a later read of line 0 must get SLVERR as well
     - block malformed after its 1,024th byte, with reads of early lines waiting
     - Storage formats, Host port
   * - ``stream_malformed``
     - 96 granules are placed in DRAM in an order drawn from the seed: 54 LZ4 blocks of the lz4 library of the six kinds of ``bw_stream_one_id``, 6 RAW, 5 TRIVIAL and 4 ZERO granules, and 27 library blocks edited to be malformed near their end. There are three of each fault: a match offset of 0, or past the output so far, in one of the last three matches, an output one to three bytes short or long, the last match starting after byte 1012, one to four last literals, a cut in the last sequence, a last literal count that runs past the block, and 1 to 16 bytes after the last sequence. A decoder of the block rules in the testbench must find each fault, and no other, after at least 768 output bytes, and the library must refuse every malformed block but those with offset 0. Line 0 of every granule is read and the buffer is emptied. Every line is then read once in each of two passes from the compressed cache, and once from DRAM after INVALIDATE, each first on ARID 0 and then on 64 IDs, with an AR offered every cycle and 64 reads outstanding. Every read of a malformed granule must get SLVERR with zero data and every other read OKAY with its data, in AR order on each ID. ``ERR_STATUS``, read and cleared every 64 to 256 cycles, may show only code 2 with the address of a malformed granule, must show ``MORE`` after the first reads, and ``IRQ_STATUS.ERR`` must be set. The passes from the compressed cache must move no DRAM read beat and count at least one compressed-cache hit per LZ4 or RAW granule and pass, and the passes from DRAM must read the first sector of each such granule. Runs in the full and the layout configuration
     - block found malformed after its first 12 lines were decoded, with reads of all its lines and of later granules queued on one ID, from the compressed cache and from DRAM
     - Storage formats, Host port, UC3
   * - ``fill_fail_mix``
     - 16 granules are placed in DRAM as LZ4 blocks of the lz4 library: five that read back, five with SLVERR or DECERR on one of their sectors and six whose block the library refuses (trailing bytes, a cut end or one changed byte). About 4,000 random reads and full- and partial-strobe writes follow in 24 windows on one ID or on many, with random backpressure on both sides and a slow R channel in some windows. Outside FLUSH no write-back is wanted, so every failed fill answers a request with SLVERR. A read of a failing granule must return OKAY with the last written data where the host wrote its line in full, and SLVERR otherwise. A partial write must be refused where its line was not written in full and may be refused where it was, and a refused partial write is not merged. Granules that read back never get SLVERR. After each window ``ERR_STATUS`` must be clear with no SLVERR, and otherwise name a granule of the window with its code (1 for the sector error, 2 for the block, 3 once five SLVERR answers under written lines allow the poison), with ``MORE`` set for errors of two granules and ``IRQ_STATUS.ERR`` set with it. One FLUSH runs beside traffic, in which a failing granule may answer either way. After each FLUSH with no traffic, a failing granule with written lines must be stored poisoned, one written whole must decode to the written data, and one never written must be left as placed
     - reads of written lines beside a failed fill, poison by four failed fills, code 3 of a poisoned entry, granule written whole after failed fills
     - DR-08
   * - ``fill_fail_written_reads``
     - In each of 24 rounds, lines 3 and 4 of a granule placed as an LZ4 block of the lz4 library are written in full while DRAM answers SLVERR to its first sector. The 48 reads of three other placed granules, one read of line 5 and 250 to 350 reads alternating lines 3 and 4 follow with up to 64 reads in flight, with ``s_rready`` held low for 400 to 600 cycles in every other round. Line 5 must get SLVERR, every read of lines 3 and 4 OKAY with the written data, ``ERR_STATUS`` code 1 for the granule, and a read of the granule with DRAM good again must return the written lines and the placed ones. Runs in the full and the layout configuration
     - reads of written lines queued in the buffer when the fill of their entry fails
     - DR-08
   * - ``idle_sba_low``
     - 60 granules in five ranges are formatted over a data region of 20,000 sectors. For each of four ``SBA_LOW`` values (0x1FFF, half the sub-block count, the count less 40 and the count) 1,500 random reads and writes with full and partial strobes run with ``GEN_PERIOD`` 1 to 8 and random backpressure on both sides. ``CLK_STATUS`` read 64 cycles after the last response must be 0, and every engine clock enable and RAM enable must stay low from then on. Runs in the full, small and layout configurations
     - victims wanted for the reserve after the last response
     - UC5
   * - ``idle_after_starved_read``
     - In each of 54 rounds, 24 text granules are written in full, line by line across the granules, so that 24 buffer entries are dirty. A short granule (an LZ4 block held in the compressed cache, a TRIVIAL entry or a zero entry, with its table line cached) is read once and pushed out of the buffer by reads of zero granules. Eight reads of placed granules then take the other entries at a DRAM read latency of 150 cycles without jitter, as LZ4 blocks that the decoders expand, zero entries behind table-line misses or LZ4 blocks whose first sector DRAM refuses, and the read of the short granule follows as the last request, from about 100 cycles before to 10 cycles after the first fill is expected to free its entry. ``CLK_STATUS`` read 64 cycles after the last response must be 0, and every engine clock enable and RAM enable must stay low from then on. The rounds in which ``STAT_WRITEBACKS`` rose are counted
     - idle rule after a read that found no free buffer entry
     - UC5, Power
   * - ``idle_starved_read_dram``
     - In each of 30 rounds, 24 granules are written in full with text, line by line across the granules, and ``DIRTY_ENTRIES`` must read 24. A ZERO granule Z of the formatted range is read, and then eight more of the range, so that Z leaves the buffer with its table line cached. Eight text granules are placed in DRAM as LZ4 blocks, every DRAM read is answered 150 cycles after its AR without jitter, and one line of each is read. One line of Z is read D cycles after the first of these AR handshakes, with D swept from 200 to 461 over the rounds, and none of these reads may hit the buffer. ``CLK_STATUS`` read with its access phase 64 cycles after the last response must be 0, and every engine clock enable and RAM enable must stay low from then on. At least one round must place the read of Z ahead of every answer to the eight
     - read of a ZERO granule that finds every buffer entry dirty or filling from DRAM
     - UC5, Power
   * - ``idle_starved_light``
     - as ``idle_starved_read_dram`` over 20 rounds, with the 24 dirty entries written as ZERO and as TRIVIAL granules in turn and D swept from 200 to 461 over the rounds of each kind
     - write-back of a ZERO or TRIVIAL entry for a starved read
     - UC5, Power
   * - ``idle_starved_half``
     - as ``idle_starved_read_dram`` over 10 rounds, with lines 0 to 7 written of 24 text granules placed in DRAM as LZ4 blocks, so that the write-back of such an entry must first fill it from DRAM
     - write-back that fills its entry for a starved read
     - UC5, Power
   * - ``idle_decode_tail``
     - Granules of one 8-byte word repeated (LZ4 blocks of 21 bytes), of byte runs and of text are placed in DRAM as LZ4 blocks. In 24 rounds, line 0 is read of one granule held only in the compressed cache, of twice as many such granules as there are decoders, or of one granule held only in DRAM, or a partial write of line 0 goes to a granule that the host wrote and FLUSH stored. ``STAT_TAG_HITS`` or ``STAT_TAG_MISSES`` must rise by the number of requests, and the idle rule is checked as in ``idle_starved_read_dram``
     - response to line 0 while the decoder still copies the later lines
     - UC5, Power
   * - ``idle_evict_dirty_tags``
     - Random granules written in full, 24 more than the sub-block array holds as RAW blocks, leave the compressed cache full of dirty tags. DRAM writes are then answered after 400 cycles, and in each of 12 rounds four more random granules are written and two or four granules placed in DRAM (LZ4 or RAW) are read. The idle rule is checked as above, and ``STAT_EVICTIONS`` must rise in at least one round
     - read miss whose victims are dirty tags written to DRAM
     - UC5, Power
   * - ``idle_slow_dram``
     - LZ4 and RAW blocks and TRIVIAL entries placed in DRAM and ZERO granules of the formatted range are read in 16 rounds of 20 to 150 reads on 1 to 64 IDs with no write, at a DRAM read latency of 150 to 400 cycles with up to 50 cycles of jitter, ``GEN_PERIOD`` 1 to 8 and a random ``s_rready`` and AR gap. The idle rule is checked after each round
     - reads alone at slow DRAM
     - UC5, Power
   * - ``idle_fill_fail``
     - In 16 rounds, one read of a granule placed in DRAM (read latency 150) gets SLVERR from a failed fill: its first sector refused while the other channel answers after 400 cycles, a block three bytes short, a poisoned table entry, or a table line whose reads are refused. ``ERR_STATUS`` must hold code 1, 2, 3 and 5 in turn, and the idle rule is checked as above
     - read answered by a failed fill
     - UC5, Power
   * - ``idle_table_dirty_set``
     - In each of eight table-cache sets, stored text granules of four lines of the set are zeroed, so that every way holds a dirty line, and a ZERO granule of a fifth line of the set is read at a DRAM read latency of 150 and a write latency of 300 cycles. A table line must be written to DRAM before the answer in at least one round, and the idle rule is checked as above
     - table-line miss in a set of dirty lines
     - UC5, Power
   * - ``held_write_progress``
     - 64 RAW granules are stored in a data region of 400 sectors, and ``WM_CRIT`` is set 3 below ``AVAILABLE`` so that every new claim is refused. 24 RAW granules are then written to absent granules, 384 writes. No write may be answered for 3,000 cycles, CRIT is set, and reads of stored granules complete beside the held writes. The test then zeroes one stored granule at a time (4 sectors), or lowers ``WM_CRIT`` by 4 once none is left. Whenever ``AVAILABLE`` is read at ``WM_CRIT + 4`` or more with writes outstanding, a write must be answered within the bound below. LOW must be set when a raised ``WM_LOW`` passes ``AVAILABLE``, and whenever ``AVAILABLE`` is read at ``WM_LOW`` or more and then below it. LOW must stay clear while ``WM_LOW`` is below ``AVAILABLE`` and after it is cleared with ``AVAILABLE`` unchanged, and CRIT must stay clear with no write refused. Every line is read back, and final image check
     - release of held writes in steps of one granule
     - UC4, sectors and watermarks
   * - ``stt_wr_err_slots_full``
     - as ``stt_wr_err_spare``, but granules of four more lines of the set are written with every write to the table region refused, so that the first fills the spare line, the next two fill both refused-line slots and the fourth finds none. ``ERR_STATUS`` must then hold code 9 with the address of the fourth line, and a read of a stored granule of another set, which no error touched, must return SLVERR. After FORMAT of the first 64 granules with the error removed, reads of a formatted granule of the set and of the stored granule return zero. The test ends there, because the granules outside the range are still in use
     - update of a line outside a refused set that no slot can keep
     - table-cache error paths
   * - ``stt_slot_refill``
     - one table-cache set is filled with four lines whose writes DRAM refuses and a fifth held in the spare line. A granule of a sixth line is written back by FLUSH while that line's reads fail, so its update is kept in a refused-line slot with unknown entries beside it, and code 5 must name the line. With the error gone, a read of another entry of the line must read it exactly once and complete the slot. A second slot is made the same way in a seventh line, and the next FLUSH must read that line once and write it once. Both kept entries must carry the poison bit in DRAM and decode to the written data beside zero entries. After INVALIDATE a read of a kept granule returns SLVERR with code 3. Final image check
     - slot completed by a fill, slot refilled by UnitFlush, bypassed fill with no request waiting
     - table-cache error paths
   * - ``stt_slot_merge``
     - as ``stt_slot_refill``, but a trivial granule is written into a sixth line whose writes DRAM refuses (code 4), and then only the slot's line stays refused. A read of another entry of the line must read it once and install it in a clean way, with the held entry merged. Once DRAM takes the line, FLUSH must write it exactly once without reading it, with ``ERR_STATUS`` staying 0, and the kept entry must carry the poison bit in DRAM. Final image check
     - held entry merged into the way that its line takes
     - table-cache error paths
   * - ``cmd_refused``
     - a FLUSH of 8 dirty granules runs while ``CMD`` is written with ZERO, FORMAT, INVALIDATE and FLUSH. Every such write must complete with PSLVERR, a read of ``CMD`` must return the running FLUSH, and ``STATUS.MNT_BUSY`` must stay high. The FLUSH must end without ``MNT_ERR`` and with every granule written before it decoding from DRAM to the model, ``CMD`` must then read 0, and ``MNT_DONE`` must not be raised again. Every line is read back, and final image check
     - ``CMD`` write while a command runs
     - registers, maintenance
   * - ``irq_set_and_clear``
     - an idle FLUSH takes a fixed number of cycles, which the test measures, and then a write of 0x9 to ``IRQ_STATUS`` (clearing LOW, set beforehand by raising ``WM_LOW``, and ``MNT_DONE``) is placed at seven offsets around the end of the command. At every offset LOW must be clear afterwards, and ``MNT_DONE`` set when the write lands on or before the end and clear when it lands after, with ``irq_o`` following the enabled bits. One offset must land exactly on the end
     - ``IRQ_STATUS`` write in the cycle of a new event
     - registers, interrupts
   * - ``drain_held_write``
     - a write to an absent granule is refused its claim (``WM_CRIT`` at its maximum) with a read of its line behind it, then a write to a dirty granule is accepted with its W beat withheld, with a read of its line and a read on the same ID behind it, and a read of another granule that waits on no write is outstanding. INVALIDATE, and in a second round FORMAT, is then written. The command must end while the W beat is still withheld, with the held write unanswered and the read that waits on no write answered. Once the W beat is sent and ``WM_CRIT`` lowered, every queued request must complete in its order with the model's data. After INVALIDATE every line keeps its data. After FORMAT both queued writes take effect after the command, the rest of their granules and every other formatted granule read zero. Final image check
     - drain of INVALIDATE and FORMAT with a write held on sectors
     - maintenance, UC4
   * - ``dr16_scatter_order``
     - 16 granules of one sector each are stored. In each of two rounds they are rewritten and flushed while one channel answers writes after 1,500 cycles with OKAY and the other after 2 cycles with SLVERR, so a failed scatter is answered ahead of an older scatter on the other channel. ``ERR_STATUS`` must hold code 4 with a failed sector, the granules read back from the chip and, after FLUSH and INVALIDATE, from DRAM, and every failed sector that still holds its granule must be written again with OKAY. Image check
     - failed scatter answered ahead of an older scatter on the other channel
     - DR-16
   * - ``dr17_wready``
     - FLUSH of 64 dirty granules with one channel's W ready held low for 3,000 cycles, once for each channel, then reads after INVALIDATE. Then random traffic on 64 IDs and on one ID with FLUSH beside it, while every 700 cycles each channel draws new AR, AW and W readiness, latencies and holds of R and B. Image check
     - table and list writes on both channels with one channel's W held
     - DR-17
   * - ``dr18_stall``
     - random traffic with at most 8 requests pending, and in each of two rounds a stall of 6,000 cycles of one channel's AR, AW and W ready, once on each channel. The transactions open at the end of the stall must complete within 756 cycles for each of them (the bound of a write that waits for one write-back). Image check
     - long stall of one channel under traffic
     - DR-18
   * - ``dr18_buffer_hits``
     - three reads of stored granules whose sector lies on one channel wait while that channel is stalled for 5,000 cycles. Reads of six granules resident in the buffer, on other IDs, must each be answered during the stall while the three stay open, which then complete within the bound above. Image check
     - buffer hits during a stall of one channel
     - DR-18
   * - ``balance_corpus``
     - the corpus is written, flushed, invalidated and read back. Channel 0 must carry 45% to 55% of the read beats and of the write beats, and ``STAT_DRAM_RD_BEATS``, ``STAT_DRAM_WR_BEATS``, ``STAT_DRAM1_RD_BEATS`` and ``STAT_DRAM1_WR_BEATS`` must equal the beats seen at the ports. Image check
     - both channels under the corpus
     - channel balance, statistics
   * - ``balance_random``
     - 2,500 single-line writes spread over 8,192 granules (2,048 in the small configuration) with reads beside them, FLUSH, INVALIDATE and reads of every second written line. Same bounds and counter checks as ``balance_corpus``, and the number of table sectors touched is printed. Image check
     - random traffic over many table sectors
     - channel balance, statistics
   * - ``chan_table_line``
     - the table lines of two trivial granules, on different channels, are written by FLUSH and, after INVALIDATE and reads of competing lines, read again. Each line's local address must be written and read on its own channel and never appear on the other. Image check
     - table line on each channel
     - address map
   * - ``chan_gather_split_err``
     - ten RAW granules are stored. Two whose sectors lie on both channels each get one sector whose reads fail, one on channel 0 and one on channel 1. Reads of those two return SLVERR and every other read returns its data, ``ERR_STATUS`` holds code 1 with a failed granule, and once the error is removed every granule reads back. Image check
     - read error on one burst of a gather split over both channels
     - DRAM errors
   * - ``chan_reset_busy``
     - in three rounds, reset asserted between clock edges while both channels have bursts open, in the last two with the writes of a FLUSH among them. An AR and an AW shown through reset get SLVERR after it with no DRAM beat, and the registers read their reset values. Then traffic and image check
     - reset with bursts open on both channels
     - reset requirement
   * - ``dr19_bw_compare``, ``dr19_bw_compare_lat100``
     - 192 RAW granules placed in DRAM by backdoor are read line by line with 64 reads in flight on 64 IDs, while each channel returns at most one R beat every four cycles, at a read latency of 24 or 100 cycles. Every line must return its data, 64 reads must be in flight, and every granule must come from DRAM. The host read beats per cycle are printed, and the ratio between the builds is taken from the printed lines, so no bound on the rate is checked
     - 64 reads in flight with throttled channels
     - DR-19

A write whose claim fits may still wait for one write-back of another granule. Its bound is twice the sum of the compressed-cache hit budget (110 cycles), the compression of one granule at 8 bytes per cycle (128 cycles), an eviction of 16 beats from the compressed cache with one write response, and that eviction's table update of two table-line reads and two table-line writes, each at the DRAM model's latency and jitter. With the default latencies the bound is 756 cycles.

DRAM master unit testbench
--------------------------

The unit testbench of ``jg_mem`` (``dv/mem/tb_mem.sv``, suites ``mem`` and ``mem_one``) drives the four clients against one AXI4 slave model per channel. The models share one reference memory through the inverse address map, and each channel has its own random latency and readiness, answers out of order across IDs and can inject errors on its own. The testbench checks that:

- every burst arrives on the channel of its sector, at the mapped local address, with a legal shape, and within the limits of 32 reads and 16 writes of its channel,
- no read and write of one sector are in flight together on a channel,
- W data matches the request and read data matches the reference memory,
- gathers and scatters complete in acceptance order, each with its own ``err``,
- table and list responses reach their client in request order, each with its own ``err``,
- the status beat pulses of each channel match the beats at its port,
- every failed write response gives exactly one ErrDramWrite, with the global address.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - checks
     - suites
   * - ``tb_mem``
     - mixed traffic of all four clients, gathers and scatters on shared sectors, error responses at a random rate per channel with one ErrDramWrite per failed response, and ``mem_reset_traffic``: reset during gathers, AXI outputs low in reset, then one request of each kind
     - ``mem`` and ``mem_one``, seeds 1 and 2
   * - ``mem_write_loses``
     - with AR held, a list read of a sector is queued ahead of a table-line write into it. At the ports, the write's AW must follow the read's last R beat, and DRAM must hold the written data
     - ``mem`` and ``mem_one``
   * - ``mem_channels``
     - mixed traffic on both channels with W readiness held at random, every class on every channel in both directions (DR-17)
     - ``mem``
   * - ``mem_done_order``
     - gathers and scatters on different channels with the younger answered first, with and without errors (DR-16)
     - ``mem``
   * - ``mem_client_order``
     - table and list reads and writes answered out of order across the channels reach their clients in request order
     - ``mem``
   * - ``mem_split_error``
     - an error on one burst of a gather split over both channels fails that gather only
     - ``mem``
   * - ``mem_limits``
     - each channel in turn with R and B held and every class aimed at it reaches at least half of its limits and never passes them
     - ``mem``

``mem_done_order``, ``mem_client_order`` and ``mem_split_error`` need two channels and stop at once in ``mem_one``.

Results
-------

The test list runs every top-level test in the full configuration. The random, INVALIDATE, counterexample and table-cache error tests also run in the small configuration, and so do ``dr16_scatter_order``, ``dr17_wready``, ``dr18_buffer_hits``, ``chan_table_line``, ``chan_gather_split_err`` and ``chan_reset_busy``. The one-channel suite ``top_one`` runs ``uc1_random`` and the DR-19 pair. The latency, bandwidth and compression targets are those of the full configuration, and their figures are in the README (Measured results).

The two-channel figures below come from single runs of the simulator with ``make sim``, seed 1, in the full configuration.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - measured
   * - share of channel 0, ``balance_corpus``
     - reads 50.4%, writes 50.3% (bounds 45% to 55%)
   * - share of channel 0, ``balance_random``
     - reads 49.7%, writes 50.0% over 509 table sectors (bounds 45% to 55%)
   * - buffer hits during a stall of one channel, ``dr18_buffer_hits``
     - 36 reads answered, worst 11 cycles

The DR-19 pair ran with seeds 1 to 4 in ``top_full`` and ``top_one`` (``make sim``). The figure is the host read beats per cycle, and the target is a ratio of at least 1.7 between the builds.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - read latency
     - build
     - seeds 1 to 4
     - ratio
     - target
   * - 24 cycles
     - two channels
     - 0.3551, 0.3470, 0.3550, 0.3567
     - 1.41 to 1.45
     - 1.7
   * - 24 cycles
     - one channel
     - 0.2455, 0.2460, 0.2464, 0.2470
     -
     -
   * - 100 cycles
     - two channels
     - 0.2072, 0.2074, 0.2071, 0.2070
     - 1.16 to 1.18
     - 1.7
   * - 100 cycles
     - one channel
     - 0.1776, 0.1762, 0.1783, 0.1759
     -
     -

The target is missed, which is a known issue (below).

The failing tests are marked ``known`` in the test list and listed as known issues in the README, each with its reason.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL with Verilator, which runs the same testbenches as the simulator. Every suite of the make file but ``top_one``, ``top_layout`` and ``trk_props`` is built once with ``--coverage-line`` and ``--coverage-user``, and its tests from the test list run in parallel from that binary. ``top_layout`` runs in the simulator only, and ``trk_props`` is left out for the reason given under Figures. The suite ``top_one`` is left out: the one-channel build differs from the shipped build only in the DRAM master's one-channel branches and the control unit's channel count, which the suites ``mem_one`` and ``ctl`` measure, and its own build and runs would cost about ten minutes of processor time in CI. The data of all runs are merged with ``verilator_coverage --write`` and reported per unit (folder of ``rtl/``) and in total. Files outside ``rtl/`` (testbenches, macro models) are not counted for lines and branches. The top-level suites start every variable that has no initial value, in the design and in the testbench, from a random value seeded by the test's seed (built with ``--x-initial unique`` and run with ``+verilator+rand+reset+2``), as the simulator does in ``make test``. The unit suites start from zero, because the tag unit's testbench counts each injected gather error from the error flag of the previous response, whose first value is then random (``tag_gather_err`` reports one error more injected than seen).

A line counts as covered when every Verilator block that contains it has run. A branch is one arm of an ``if`` or of a ``?:`` operator. The arms of a ``case`` are Verilator line blocks and so count as lines. The target is 90% of the lines and 90% of the branches in total, and the target fails with ``FAIL coverage <figure> below 90%``, where the figure is the lower of the two. A build error, a crash, a missing coverage file, an exclusion that matches nothing, a cover property that is never hit and not waived, or a failing test that is not listed as a known issue also fails the target. The merged data, the uncovered points (``uncovered.txt``) and annotated sources are left in ``build/coverage``.

Builds
~~~~~~

Verilator generates the C++ of every suite with the options above, and the target compiles it with the generated make file itself rather than through ``--build``. This lets it set the optimisation of each part and link one copy of Verilator's runtime into every suite. None of this changes the model, the coverage points or the runs, so the figures are measured exactly as before.

The runtime (``verilated``, ``verilated_cov``, ``verilated_timing`` and the rest) is compiled once, at the start, from a one-line module built with the same options, and every suite links those objects instead of compiling its own copy. A suite whose make switches (coverage, timing, tracing) differ from the runtime's fails its build.

The design code of the suites in ``COV_OPTIMISE`` (``top_full``, ``top_small``, ``dcmp_e4``, ``dcmp_e1``, ``tag`` and ``gen``) is compiled at ``-O1``, because at ``-O0`` their runs would take longer than the compile saves. The other suites are compiled at ``-O0`` throughout, as are the constructors of every suite. In the optimised suites, the generated files that hold only testbench processes (coroutines, with no evaluation function of the design) are moved to the ``-O0`` part. GCC takes about three times as long on them at ``-O1``, and they take under 1% of a top-level run.

The generated files are joined into six compile units per part (``--output-groups 6``) whatever the job count, so every machine compiles the same units. Builds start in the order of ``COV_SUITES``, the longest first (``top_full``, ``top_small``, ``dcmp_e4``, ``gbuf``, ``dcmp_e1``, ``cmp_e2``, ``stt``, then the make file's order). One build runs for every two jobs, rounded up, and at most three, so ``JOBS=2`` builds one suite at a time. Each build compiles with ``COV_BUILD_JOBS`` jobs, half of ``JOBS``. Each run of a suite starts as soon as its build is done.

Every build prints its wall time, processor time and the memory of its largest process, every run its wall and processor time, and the target closes with the processor time of all builds and of all runs.

Build and run time
~~~~~~~~~~~~~~~~~~

The table gives the processor time of ``make coverage JOBS=3`` before and after the changes above, both measured before the two-channel DRAM side. Both runs were made on the machine of eight cores while other work kept it busy (load average 11 to 22), so their wall times (1,680 s and 1,516 s) say little, and the same runs vary by about 5% from one such run to the next. The earlier run built the working tree of its day, which failed on one exclusion left stale by an RTL change in progress. The later run built the committed design, passed, and gave the line and branch figures below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - part
     - before
     - after
     - change
   * - builds of ``top_full`` and ``top_small``
     - 832 s, 693 s
     - 574 s, 460 s
     - −491 s
   * - unit builds and the shared runtime
     - 1,675 s
     - 896 s
     - −779 s
   * - top-level runs
     - 3,018 s
     - 3,066 s
     - +48 s
   * - unit runs
     - 124 s
     - 203 s
     - +79 s
   * - whole target
     - 6,342 s
     - 5,199 s
     - −1,143 s
   * - largest single process of a build
     - not measured
     - 1.68 GB
     -

The unit runs slow down at ``-O0``, which the smaller builds more than repay. The top-level runs are now the larger part. Their time goes to the design's own evaluation. A profile of ``dr01`` puts about 45% of it in the combinational logic of the four decoder engines.

With ``JOBS=2`` the target builds one suite at a time with one compile job, which takes about 1,930 s, while the runs start on the other core once ``top_full`` is built. Alone on two cores it needs at least the processor time over two, about 43 minutes. With ``JOBS=8`` the target was not run alone. Up to twelve compile processes can then run at once, each under 1.7 GB.

Exclusions
~~~~~~~~~~

``dv/coverage_exclude.txt`` holds one exclusion a line, as a file pattern, a source pattern and a reason, separated by ``|``. The source pattern is a regular expression matched against the line of the coverage point, or one of two region forms: ```ifndef SYNTHESIS`` (the region up to its ```endif``) and ``function NAME`` (the function body). A line whose first field is ``cover`` waives a cover property instead: its second field is a pattern matched against the label (``cp_name``) and against ``module.cp_name``. A waiver that matches no unhit cover property fails the target like a stale exclusion.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - excluded
     - points
     - reason
   * - ```ifndef SYNTHESIS`` regions of every RTL file
     - 40
     - assertions and their helper logic, not part of the synthesized design
   * - ``ceil_div`` and ``pick_kind`` in the RAM wrappers
     - 10
     - constant functions, evaluated only at elaboration to pick the macro kind
   * - state ``default`` arms in ``jg_cmp_pack``, ``jg_sec_mnt``, ``jg_sec_list`` and ``jg_stt_maint``, operation ``default`` in ``jg_stt_lookup``
     - 5
     - every state or operation kind has an arm of its own, so the default is reached only from an encoding that the enumeration does not name

Other ``default`` arms are not excluded. The default of ``mnt_i.op`` in ``jg_stt_maint`` handles ``UnitSpill``, a legal value, and stays counted.

Figures
~~~~~~~

Measured by the CI run on eight cores of the present tree given under Step times, on every suite of ``make coverage``, with the exclusions above. The property suite of the host tracker is left out of ``make coverage``, because Verilator does not compile its properties with a local variable across a variable delay. Its unit is measured by the suite ``host_trk``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - unit
     - lines
     - branches
   * - cmp
     - 416 of 416 (100.0%)
     - 312 of 312 (100.0%)
   * - common
     - 40 of 40 (100.0%)
     - 52 of 52 (100.0%)
   * - ctl
     - 194 of 194 (100.0%)
     - 74 of 74 (100.0%)
   * - dcmp
     - 484 of 484 (100.0%)
     - 216 of 218 (99.1%)
   * - gbuf
     - 387 of 388 (99.7%)
     - 322 of 322 (100.0%)
   * - gen
     - 152 of 152 (100.0%)
     - 117 of 118 (99.2%)
   * - host_trk
     - 165 of 165 (100.0%)
     - 154 of 154 (100.0%)
   * - mem
     - 122 of 122 (100.0%)
     - 148 of 148 (100.0%)
   * - sba
     - 71 of 71 (100.0%)
     - 44 of 44 (100.0%)
   * - sec
     - 248 of 248 (100.0%)
     - 117 of 126 (92.9%)
   * - stt
     - 505 of 508 (99.4%)
     - 313 of 318 (98.4%)
   * - tag
     - 668 of 691 (96.7%)
     - 459 of 468 (98.1%)
   * - total
     - 3,452 of 3,479 (99.2%)
     - 2,328 of 2,354 (98.9%)

``jg_top`` contains only instances and continuous assignments, which carry no line or branch points.

The uncovered points that are worth a test are:

- error paths in the sector manager's list (``jg_sec_list``): a write error on the spill path, the recovery after it, and stalls of the spill and refill steps,
- the table cache's maintenance scan waiting for a busy pipeline (``jg_stt_maint``), a ``UnitSpill`` operation reaching it, and an install whose line was already present (``jg_stt_lookup``),
- a table read error during eviction and maintenance of the tag store (``stt_err_i`` in ``jg_tag_evict`` and ``jg_tag_maint``), a malformed entry found by a fill, and the error port held busy (``err_ready_i`` low).

Cover points
~~~~~~~~~~~~

Cover points are SVA ``cover property`` statements labelled ``cp_<name>``. Those visible at the ports of ``jg_top`` are in ``dv/coverage_points.sv``, which is bound into ``jg_top`` for the top-level suites of ``make coverage`` only. The others are placed in the unit module that holds their signals, inside its ```ifndef SYNTHESIS`` region.

``make coverage`` counts every cover property of the design and of the testbenches from Verilator's data, and it fails when one is never hit unless it is listed with a reason in ``dv/coverage_exclude.txt``. Hits are summed over instances, runs and the parameter sets of the property's module, wherever it sits in the hierarchy, because the one-channel builds cannot reach the points of completions held for an older job. The target prints each cover property with its module, label, hit count and source line, and it also fails when a label of ``dv/coverage_points.sv`` has no data at all. The labels ``cp_watermark_low`` and ``cp_watermark_crit`` exist both in ``jg_cov_points`` at the ports and in ``jg_sec``, and the report tells them apart by module. The two cover properties waived in ``dv/coverage_exclude.txt`` carry their reasons there.

The table lists the port cover properties first, then the unit cover properties of the test plan in the order of the Tests table. A plan point that no cover property stands for is checked by its test alone, and its row says so. The rows from ``cp_raw_decision`` on hold the cover points of the unit chapters that the top-level test plan does not list.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - cover property
     - cover point
     - placed in
   * - ``cp_read_okay``, ``cp_write_okay``
     - first read and write
     - ports
   * - ``cp_same_line_ar_aw``
     - same-cycle AR and AW
     - ports
   * - ``cp_reads_open_64``
     - 64 reads in flight
     - ports
   * - ``cp_open_96``
     - 96 outstanding
     - ports
   * - ``cp_w_after_aw``
     - W after AW
     - ports
   * - ``cp_partial_strobe``
     - partial strobes
     - ports
   * - ``cp_illegal_long_burst``
     - long illegal burst
     - ports
   * - ``cp_read_slverr``, ``cp_write_slverr``
     - disabled read and write
     - ports
   * - ``cp_dram_read_slverr``, ``cp_dram_read_decerr``
     - SLVERR and DECERR
     - ports
   * - ``cp_dram_write_error``, ``cp_command_error``
     - write error during growth
     - ports
   * - ``cp_reset_in_traffic``, ``cp_reset_in_command``
     - reset with reads, writes and a command in flight
     - ports
   * - ``cp_request_after_reset``
     - request in the first cycle after reset
     - ports
   * - ``cp_flush_traffic``
     - FLUSH under traffic
     - ports
   * - ``cp_invalidate_traffic``
     - INVALIDATE with reads and writes in flight
     - ports
   * - ``cp_zero_traffic``
     - ZERO of each residency (beside traffic only)
     - ports
   * - ``cp_zero_held_write``
     - ZERO with held writes
     - ports
   * - ``cp_watermark_low``, ``cp_watermark_crit``
     - LOW, CRIT
     - ports
   * - none
     - growth 1 to 4 sectors, shrink
     - checked by test ``uc1_directed`` only
   * - ``cp_result_trivial``, ``cp_result_zero``
     - TRIVIAL to LZ4, ZERO
     - ``jg_cmp_pack``
   * - ``cp_pass_trivial``, ``cp_pass_zero``
     - TRIVIAL to LZ4, ZERO
     - ``jg_cmp``
   * - ``cp_same_cycle_line``
     - same-cycle AR and AW
     - ``jg_host_trk_rd``
   * - ``cp_partial_strobe_merge``
     - partial strobes
     - ``jg_gbuf_commit``
   * - ``cp_result_lz4``, ``cp_result_raw``
     - every corpus class
     - ``jg_cmp_pack``
   * - none
     - LZ4 above 768 bytes on the read path
     - checked by test ``uc2_corpus`` only
   * - none
     - hit on host-written and on filled lines
     - checked by test ``lat_gbuf_hit`` only
   * - ``cp_hit_fourth_chain_entry``
     - hit on the fourth chain entry (also in ``dr13``)
     - ``jg_tag_lookup``
   * - none
     - illegal and legal requests on one ID
     - checked by test ``illegal_req`` only
   * - ``cp_gather_error``, ``cp_gather_beat_dropped``
     - SLVERR and DECERR
     - ``jg_mem_gather``
   * - ``cp_fill_error_poisons``, ``cp_fill_error_drops``
     - full and partial write, poison from each source
     - ``jg_gbuf``
   * - ``cp_block_error``
     - each malformed shape
     - ``jg_dcmp_parse``
   * - ``cp_error_drain``, ``cp_job_refused``
     - each malformed shape
     - ``jg_dcmp_engine``
   * - ``cp_watermark_low``, ``cp_watermark_crit``
     - LOW, CRIT
     - ``jg_sec``
   * - ``cp_irq_low``, ``cp_irq_crit``
     - LOW, CRIT
     - ``jg_ctl``
   * - ``cp_claim_refused``
     - held write
     - ``jg_sec_count``
   * - none
     - idle after each command, after decode and after traffic, trivial read from DRAM
     - checked by test ``uc5_idle_power`` only
   * - none
     - ZERO of each residency
     - checked by test ``zero_range`` only
   * - ``cp_drain_wait``
     - INVALIDATE with reads and writes in flight
     - ``jg_ctl_mnt``
   * - ``cp_half_busy_r_stalled``
     - 32 entries busy, R stalled
     - ``jg_host_trk_rd``
   * - ``cp_fill_after_partial_write``
     - fill after partial granule write
     - ``jg_gbuf_fill``
   * - ``cp_chain_limit_eviction``
     - chain at its limit
     - ``jg_tag_lookup``
   * - ``cp_victim_pool_hit``
     - eviction under read and write hits
     - ``jg_gen_state``
   * - ``cp_dirty_max_reached``
     - 32 dirty candidates, write-back pressure beside waiting merges
     - ``jg_gbuf_state``
   * - ``cp_sweep_on_empty_scan``
     - empty victim pool
     - ``jg_gen_sweep``
   * - ``cp_write_during_write_back``
     - write during write-back, write-back start beside a write
     - ``jg_gbuf``
   * - none
     - ZERO during eviction
     - checked by test ``dr15`` only
   * - ``cp_hit_during_own_write_back``
     - hit during own write-back
     - ``jg_gbuf``
   * - ``cp_drain_held_write``
     - command with a held write
     - ``jg_ctl_mnt``
   * - ``cp_spill_partial``, ``cp_refill``
     - partial spill and refill
     - ``jg_sec``
   * - ``cp_mnt_err``
     - write error during growth
     - ``jg_ctl_mnt``
   * - none
     - poison in each residency
     - checked by test ``rev2_6`` only
   * - ``cp_read_parked``
     - read queued behind a held write
     - ``jg_host_trk_rd``
   * - none
     - fill error with every line written
     - checked by test ``cex_fill_error_after_rewrite`` only
   * - none
     - poison under a write-allocated entry
     - checked by test ``cex_poison_then_full_write`` only
   * - none
     - back-to-back misses and inserts in one set
     - checked by test ``cex_tag_same_set_misses`` only
   * - none
     - back-to-back write misses of one granule
     - checked by test ``cex_same_granule_writes`` only
   * - ``cp_partial_merges_back_to_back``
     - merge of back-to-back partial writes
     - ``jg_gbuf_commit``
   * - ``cp_victim_written_in_place``, ``cp_write_error_line_kept``
     - write error on a dirty victim
     - ``jg_stt_lookup``
   * - ``cp_install_waits_for_write``
     - clean eviction between a failed write and its B
     - ``jg_stt_lookup``
   * - ``cp_fill_give_up_write_kept``
     - entry write parked on a fill that fails twice
     - ``jg_stt_lookup``
   * - ``cp_drop_keeps_line``
     - FLUSH and INVALIDATE with table writes refused
     - ``jg_stt_lookup``
   * - ``cp_install_bypass``, ``cp_bypass_read``
     - set whose four ways cannot be written
     - ``jg_stt_lookup``
   * - ``cp_bypass_write``
     - update of a line outside a refused set, refused as well
     - ``jg_stt_lookup``
   * - ``cp_install_stuck_fill_retry``
     - read of a line outside a refused set whose reads fail
     - ``jg_stt_lookup``
   * - ``cp_slot_kept``, ``cp_slot_poisoned``
     - update of a line outside a refused set and a refused spare line
     - ``jg_stt_slots``
   * - ``cp_bypass_failed_fill``
     - read of a line outside a refused set and a refused spare line whose reads fail
     - ``jg_stt_lookup``
   * - ``cp_raw_decision``
     - RAW above 768 bytes
     - ``jg_cmp_sel``
   * - ``cp_raw_after_sequences``
     - RAW above 768 bytes
     - ``jg_cmp_pack``
   * - ``cp_skip_to_last``
     - RAW above 768 bytes
     - ``jg_cmp_eng``
   * - ``cp_lz4_near_limit``
     - LZ4 close to 768 bytes
     - ``jg_cmp_pack``
   * - ``cp_long_match_to_end``
     - end-of-block rules
     - ``jg_cmp_sel``
   * - ``cp_raw_write_stall``, ``cp_finish_stall``, ``cp_no_free_buffer``
     - stalls of the packer
     - ``jg_cmp_pack``
   * - ``cp_record_merge``, ``cp_record_full``
     - packer under load
     - ``jg_cmp_sel``
   * - ``cp_four_sequences``
     - packer under load
     - ``jg_cmp_pack_piece``
   * - ``cp_hash_credit_stall``
     - packer under load
     - ``jg_cmp_eng``
   * - ``cp_engine_busy``, ``cp_insert_stall``, ``cp_insert_order_wait``
     - insert and job port stalls
     - ``jg_cmp``
   * - ``cp_insert_held``
     - insert and job port stalls
     - ``jg_cmp_eng``
   * - ``cp_cmd_flush``, ``cp_cmd_invalidate``, ``cp_cmd_zero``, ``cp_cmd_format``
     - each maintenance command
     - ``jg_ctl_mnt``
   * - ``cp_cmd_empty_range``
     - ZERO or FORMAT of an empty range
     - ``jg_ctl_mnt``
   * - ``cp_done_in_handshake``
     - unit done in the handshake cycle
     - ``jg_ctl_mnt``
   * - ``cp_cmd_refused``
     - ``CMD`` write while a command runs
     - ``jg_ctl``
   * - ``cp_irq_err_more``, ``cp_irq_mnt_done``
     - errors with ``MORE``, and ``MNT_DONE``
     - ``jg_ctl``
   * - ``cp_irq_set_and_clear``, ``cp_irq_raised``
     - an event in the cycle of a W1C write, and the interrupt raised
     - ``jg_ctl``
   * - ``cp_overlap_match``
     - back-reference that overlaps its own output
     - ``jg_dcmp_parse``
   * - ``cp_match_start_limit``, ``cp_match_end_limit``
     - match near the end of a block
     - ``jg_dcmp_parse``
   * - ``cp_lit_extension``, ``cp_lit_extension_255``, ``cp_match_extension``, ``cp_split_literals``, ``cp_window_jump``
     - extended literal and match lengths, long literal runs
     - ``jg_dcmp_parse``
   * - ``cp_overlap_in_word``, ``cp_five_sequences``
     - overlap inside one output word, five sequences in one word
     - ``jg_dcmp_copy``
   * - ``cp_raw_copy``, ``cp_job_overlap``
     - RAW copy of a whole granule, copy stage handed from one job to the next
     - ``jg_dcmp_engine``
   * - ``cp_same_id_chain``, ``cp_same_id_tail_done``
     - same-ID chain, and a link to a tail that finishes in the allocation cycle
     - ``jg_host_trk_rd``
   * - ``cp_read_behind_write``, ``cp_chain_behind_write``
     - reads chained behind writes on one ID
     - ``jg_host_trk_rd``
   * - ``cp_write_blocked``
     - write behind a read of its line
     - ``jg_host_trk_rd``
   * - ``cp_issue_backlog``, ``cp_late_before_queue``
     - reads waiting to issue
     - ``jg_host_trk_issue``
   * - ``cp_bypass``
     - response next in ID order sent past its slot
     - ``jg_host_trk_rd``
   * - ``cp_same_line_writes``
     - write behind a write of its line
     - ``jg_host_trk_wr``
   * - ``cp_response_before_older``
     - write response before that of an older write to the line
     - ``jg_host_trk_wr``
   * - ``cp_w_before_aw``, ``cp_queue_full``
     - W before AW, 32 writes outstanding
     - ``jg_host_trk_wr``
   * - ``cp_read_waits_on_write``, ``cp_write_waits_on_read``
     - sector hazard in each direction
     - ``jg_mem_chan``
   * - ``cp_write_loses_same_sector``
     - a DRAM write held back by a read candidate of its sector
     - ``jg_mem_wr``
   * - ``cp_r_both_channels``, ``cp_ar_both_channels``
     - R beats, and AR handshakes, on both channels in one cycle
     - ``jg_mem``
   * - ``cp_werr_both_channels``
     - failed write responses on both channels in one cycle
     - ``jg_mem``
   * - ``cp_gather_split_channels``
     - a gather whose bursts go to both channels
     - ``jg_mem_gather``
   * - ``cp_gather_done_held``
     - a gather's last beat passes while an older gather is incomplete
     - ``jg_mem_gather``
   * - ``cp_scatter_done_held``
     - a scatter's last B response arrives while an older scatter is incomplete
     - ``jg_mem_scatter``
   * - ``cp_client_rsp_reordered``
     - a younger table or list read beat or write response arrives before an older one
     - ``jg_mem_client``
   * - ``cp_stat_two_rd_beats``, ``cp_stat_two_wr_beats``
     - two DRAM read or write beats counted in one cycle
     - ``jg_ctl``
   * - ``cp_sub_block_pool_empty``, ``cp_sub_block_from_list``
     - every sub-block allocated, a returned sub-block allocated again
     - ``jg_sba_pool``
   * - ``cp_spill``, ``cp_patch``, ``cp_bump_alloc``
     - spill of a full return buffer, listed offer struck out of its list sector, allocation from the untouched range
     - ``jg_sec``
   * - ``cp_list_read_error``, ``cp_list_write_error``
     - list read and write errors
     - ``jg_sec``
   * - ``cp_refill_retry``, ``cp_write_retry``
     - a failed refill that kept its head, a list write sent again after an error
     - ``jg_sec_list``
   * - ``cp_spill_source_stall``, ``cp_spill_write_stall``, ``cp_refill_read_stall``, ``cp_refill_pool_stall``
     - stalls of the spill and of the refill
     - ``jg_sec_list``
   * - ``cp_misses_outstanding``
     - ``Cfg.SttMissMax`` line misses outstanding
     - ``jg_stt_mshr``
   * - ``cp_forward_last``, ``cp_forward_second``
     - tag row forwarded from the last and from the second last tag write
     - ``jg_stt_lookup``
   * - ``cp_install_present``
     - install of a line already present
     - ``jg_stt_lookup``
   * - ``cp_write_give_up``
     - line given up after repeated write errors
     - ``jg_stt_lookup``
   * - ``cp_scan_waits_pipeline``
     - maintenance scan waiting for a busy pipeline
     - ``jg_stt_maint``
   * - ``cp_unit_spill``
     - ``UnitSpill`` reaching the table cache
     - ``jg_stt_maint``
   * - ``cp_busy_tag_wait``
     - fill, allocation or insert waiting on a busy tag
     - ``jg_tag_lookup``
   * - ``cp_insert_under_eviction``
     - insert into a tag under eviction
     - ``jg_tag``

Known issues and specification questions
----------------------------------------

No run of the list is marked ``known``. The table holds a run that is left out of the list, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - reason
   * - ``bw_stream`` (small configuration)
     - Not in the list. The small configuration has one decoder at 16 B per cycle, which bounds the rate at 0.25 beats per cycle, so the target applies to the full configuration only.

The bandwidth target of DR-19 is missed. Two channels give 1.41 to 1.45 times the host read rate of one channel at a read latency of 24 cycles, and 1.16 to 1.18 times at 100, against a target of 1.7. The channels do not bind the rate. The host's read window does: 64 reads in flight are only four granules, and each turn of that window holds one table-line miss and one gather in series. The DR-19 tests pass, because they check the data, the 64 reads in flight and that every granule came from DRAM, and print the rate without a bound.

``stt_wr_err_victim``, ``stt_wr_err_clean_evict``, ``stt_fill_err_parked``, ``stt_flush_err_invalidate`` and ``stt_wr_err_full_set`` pass in both configurations with seeds 1 and 2 (``make sim``), and ``stt_wr_err_bypass`` and ``stt_rd_err_bypass`` with seed 1. ``stt_wr_err_spare``, ``stt_rd_err_spare`` and ``stt_wr_err_slots_full`` pass in both configurations with seed 1. In ``stt_rd_err_bypass`` the read gets SLVERR after 110 cycles (120 in the small configuration), and in ``stt_rd_err_spare`` after 112 (111). In ``stt_wr_err_full_set`` with seed 1 the worst request takes 87 cycles in the refused set and 111 in the set that DRAM takes, in both configurations.

``stt_err_random`` passes in both configurations with seeds 1 to 6 in the simulator (``make sim``). Per run of the full configuration, DRAM refused 77 to 102 table reads and 31 to 40 table writes, and 7 to 12 granules were answered SLVERR; in the small configuration 130 to 165 reads and 49 to 69 writes, and 9 to 14 granules. Seeds 4 and 6 of the full configuration each record one code 8 under the rule above. Every other granule read back exactly after the refusals. With the code 8 check applied to code 3 reports the test fails on the first one, and with three refused reads required for a code 5 it fails on the first code 5. The list holds seeds 1, 2, 3 and 11 of the full configuration and seeds 1 to 3 of the small one.

In the coverage build (Verilator) the full configuration passes with seeds 1 to 3. With seed 1 the FLUSH of an INVALIDATE gives up on granule ``0x310C`` after its table line fails a second read in a row. The granule's tag holds a poisoned ZERO, written back by the buffer after a fill of the granule failed, and it is kept through the command and written by the next FLUSH, so later reads of the granule get SLVERR. The test cannot check that every read of a poisoned granule records code 3, because ``ERR_STATUS`` keeps one address, nor that a tag given up by FLUSH keeps its data, because its line's code 5 allows SLVERR for the granule.

``stt_err_random`` and ``invalidate_traffic`` were also run once outside CI on seeds 1 to 16, in both configurations and in both simulators (128 runs), on the RTL as it stood before the sector manager's offer change and the module splits. 127 runs passed. Seed 11 of ``stt_err_random`` in the full configuration failed in the simulator on a code 4 that named a table line whose refused write the monitor had seen only after the report was read. The trace showed the block right: DRAM refused the one-beat write of that line, the DRAM master reported it in the next cycle with the line's address, and ``ERR_STATUS`` held code 4 one cycle later, when the monitor's read of it took place. The monitor had stamped its read in the cycle it asked for the bus, while the read waited behind a command's status poll. It now stamps the read once ``ERR_STATUS`` is sampled, and seed 11 of the full configuration runs in CI. No run returned wrong data, so the wrong read once seen in the small configuration with seed 2 on an earlier tree did not recur.

Specification questions:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - description and proposed rule
   * - tag set index
     - The specification does not give the set hash. The architecture names an XOR fold. The tests pick granules ``g ^ k ^ (k << 9)``, which fall into one set under any XOR fold of 9-bit slices, whereas ``g ^ (k << 9)`` alone would change the set.
   * - host-written line of a poisoned entry
     - The interface returns SLVERR for a read of a poisoned granule, and the architecture says the other lines of the entry return SLVERR. It is not said whether the host-written lines still read back while the entry is in the buffer. Proposed rule: every line returns SLVERR. The tests do not read such lines before the write-back.
   * - reads behind a held write
     - Reads never wait on sectors, but a read of a line with an older write held for a claim must wait for that write by the ordering rule. Proposed rule: ordering wins, and the specification says so.
   * - data after reset
     - Reset loses the allocator state, so FORMAT is the only defined way back and the DRAM contents cannot be reused. The tests re-format after every reset.
   * - TRIVIAL length field
     - The length of a TRIVIAL entry is taken to be 14, the length of its block. The image checker requires it.
   * - match offset 0
     - The lz4 library decodes a block with a match offset of 0, which the LZ4 format forbids. The specification does not name it. Proposed rule: malformed, code 2, as the decompression unit treats it. ``stream_malformed`` depends on it.
   * - reads outstanding
     - The block accepted 65 to 66 reads that had not yet returned their beat (``uc1_random``). The specification gives 64 as the host's limit. Proposed rule: the block never has more than 64 reads and 32 writes accepted and unanswered.

Planted test bugs
-----------------

The planted test bugs are deliberate one-line faults in the RTL, drawn across the units with ``dv/mutants/draw.py``, about half of them in control logic. They exist to show that the tests catch real faults, and they are applied only to copies of the tree in the build folder, never to the design. The table ``dv/mutants/mutants.tsv`` holds 33 rows and gives each row's file, line, fault kind and operator, the old and the new text of the line, and the test that must catch it (``suite:test:seed``). A row leaves the table only if it does not build or its line is gone, and a later draw only adds rows.

``make mutants`` runs ``dv/mutants/run.py`` over every row. The runner copies the tree, replaces the old text with the new one and runs the row's test in the simulator. A row has one of three results:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - result
     - rule
   * - killed
     - the test prints a FAIL line, an assertion fails or the cycle watchdog expires
   * - proved equivalent
     - the test column reads ``eqy:NAME:-`` and the equivalence proof passes, with the untouched tree as gold and the mutated copy as gate: ``dv/mutants/eqy/NAME.ys`` (a register-matched induction in Yosys) where it exists, else ``dv/mutants/eqy/NAME.eqy``
   * - waived
     - the test column reads ``waived:-:-`` and ``dv/mutants/waivers.tsv`` gives the reason

A build error, a wall-clock time-out, a proof that fails or does not finish, and a waiver without a reason all fail the row. At most two rows may be waived, and the run fails with a third. ``--only M02 M11`` runs the named rows alone.

Each proof runs on the unit that holds the changed line. The proof of ``jg_gbuf`` keeps the RAM macros and the larger submodules as black boxes on both sides, because they are unchanged and are then compared at their pins.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - row
     - fault
     - result
   * - M01
     - buffer commit stage not made valid on a load
     - killed by ``gbuf:tb_gbuf``
   * - M02
     - tag fill ``hit_o`` outside the lookup answer
     - killed by ``tag:tag_stats``, which requires one hit per fill of a cached granule, one miss per fill of a dropped one and one pulse per fill in random traffic
   * - M03
     - tag release payload valid inverted
     - killed by ``tag:tag_random``
   * - M04
     - generation pool entry kept on a drop
     - killed by ``gen:gen_random``
   * - M05
     - tag release queue popped outside idle
     - killed by ``tag:tag_random``
   * - M08
     - tag insert operation valid inverted
     - killed by ``tag:tag_random``
   * - M10
     - scatter ``busy_o`` inverted
     - killed by ``mem:tb_mem``, also after the rewrite of the DRAM master for two channels
   * - M11
     - tag port arbiter advances on ready alone
     - killed by ``tag:tag_arb_order``, which checks round-robin order through stalls on a stand-alone arbiter with three requesters
   * - M12
     - decoder ``need_end`` of a long literal subtracts
     - proved equivalent (``jg_dcmp_parse_check``, the check stage alone with its registers matched), because ``need_end`` is never read
   * - M13
     - encoder final literal length adds
     - killed by ``cmp_e2:cmp_raw_bound``, because compressible granules then exceed the bound and are stored raw, which ``cmp_backpressure`` accepts
   * - M14
     - scatter ready inverted
     - killed by ``mem:tb_mem``, also after the rewrite of the DRAM master for two channels
   * - M15
     - tag busy flop set instead of cleared by its owner
     - killed by ``tag:tag_random``
   * - M17
     - table step of ZERO not sent to the table unit
     - killed by ``ctl:sequence``
   * - M18
     - decoder extension table loop one past the end
     - proved equivalent (``jg_dcmp_parse_tab``, the window tables alone with their registers matched), because the extra write is out of range and dropped
   * - M19
     - tag table response slot match inverted
     - killed by ``tag:tag_random``
   * - M20
     - tag insert operation marked as victim
     - waived (below)
   * - M21
     - encoder response slot reset to 1
     - killed by ``cmp_e2:cmp_backpressure``
   * - M22
     - buffer fill run flag not cleared when the fill is done
     - killed by ``gbuf:tb_gbuf``
   * - M24
     - sub-block pool count decremented on return
     - killed by ``sba:tb_sba``
   * - M25
     - buffer write-back selection loop one past the end
     - proved equivalent (``jg_gbuf``): the extra write is out of range and dropped, and a register-matched induction proves it in about six minutes where the partitioned proof did not finish in twenty
   * - M26
     - tag victim operation not marked in progress
     - killed by ``tag:tag_random``
   * - M28
     - tag index FIFO pushes on OR of its terms
     - killed by ``tag:tag_random``
   * - M29
     - encoder insert order check inverted
     - killed by ``cmp_e2:cmp_backpressure``
   * - M33
     - encoder match-length count of the hash compare stepped down instead of up
     - killed by ``cmp_e2:cmp_backpressure``
   * - M34
     - tag fill completion matched on a different tag
     - killed by ``tag:tag_random``
   * - M35
     - tag insert stores a granted sub-block pointer outside its allocation state
     - killed by ``tag:tag_random``
   * - M36
     - buffer error report valid set instead of cleared by reset
     - killed by ``top_full:reset_mid_traffic``, which finds ``IRQ_STATUS`` set after reset
   * - M37
     - buffer insert wait flag set instead of cleared when the insert is done
     - killed by ``gbuf:tb_gbuf`` (assertion)
   * - M38
     - decoder copy roll-over compare made inclusive
     - killed by ``dcmp_e4:dcmp_random``
   * - M39
     - burst tracker sector match inverted
     - killed by ``mem:tb_mem``, whose channel-1 model sees a write accepted with a read of its sector in flight
   * - M40
     - write side ``busy_o`` inverted
     - killed by ``mem:tb_mem`` (watchdog)
   * - M41
     - write burst select loop one past the end
     - proved equivalent (``jg_mem_wr``, a register-matched induction), because the arbiter of the three write classes never gives index 3
   * - M42
     - read reservation limit of the one-channel client cast to a narrower width
     - killed by ``mem_one:tb_mem`` (watchdog)

Row M09 (sector manager claim lock) left the table when its line was rewritten to lock claims until the available count is current, and the first row M30 (table cache third stage) left it when the table cache was split and the line renamed. Rows M06, M07, M23, M27, M31 and M32 left it when a timing rewrite removed their lines, and M33 to M38 were drawn over every unit with seed 3, three in control and three in datapath logic, to keep thirty rows, and each of them was committed before it was run. Row M16 (DRAM write error reported on every B) left the table when the DRAM master was rewritten for two channels, because its line is gone. M39 to M42 were then drawn on the new lines of the DRAM master (``draw.py --units mem --count 4 --seed 2``), two in control and two in datapath logic. The four new rows and the rows M10 and M14 were run on their own (``--only``) on the two-channel design, and the other rows were last run in the CI runs given under Step times.

The waived row cannot change any output under the unit contracts, but its proof needs an invariant over several registers, which a partitioned equivalence check cannot use. M20 sets the victim bit of insert operations. The decide stage reads that bit only for victim and evict operations, and an insert keeps its kind through the pipeline and the replay queue.

Continuous integration
----------------------

CI runs ``.ci/run``, the single entry point, on a fresh machine. It installs the Debian packages that the build, the testbenches and the step timing use (``liblz4-dev``, ``make``, ``gcc``, ``g++``, ``python3`` and ``time``) and then runs the six targets, each with the whole machine, and lets the kernel share the cores. ``make mutants`` starts first, in the background, because its proofs are the longest single jobs. ``make lint`` runs beside ``make elab``, then ``make formal`` runs, both beside the planted test bugs. Once the proofs and lint are done, ``make coverage`` and ``make test`` start side by side at a lower priority (``nice -n 10``), so that they take only what the proofs leave idle. The proofs keep their wall-clock limits, and the simulations have limits far above their run times. Every step runs even when an earlier one fails, and the run fails when any step fails. Each step writes its output to ``build/ci/STEP.log``, and the run closes with a table of every step's result, wall time and processor time, followed by the output of ``make coverage`` and ``make test``, whose closing line is ``N passed, N failed``. On a machine with nothing else running, the run must end within 60 minutes on two cores and within 25 minutes on eight. On the machine of the present figures neither is met (Step times).

``JOBS`` (the core count by default, as ``nproc`` gives it) is passed to every step. It bounds the parallel proof tasks, planted test bugs, simulations and coverage runs, and the compile jobs of the coverage builds. Each simulator run is single-threaded, and the simulator builds the design in the same thread as the run. A run that passes its wall-clock limit of 3,600 s fails. The limit is far above the longest run (137 s of processor time on a quiet machine by the test list, about twice that on a busy one), so it ends only a run that the testbench's cycle watchdog did not.

Both runners start the longest runs first. A line of the test list may carry ``seconds=N``, the processor time of its run in the simulator on a quiet machine, and the runners start those runs in falling order of ``N`` and then the rest in list order. Every top-level run of 10 s or more carries the figure. ``make test`` builds the DPI object of each suite once, in ``build/tests/dpi``, and links it into the folder of every run, where make finds it up to date.

Seeds split between the targets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some seeds of the longer top-level tests that run several seeds run in one target only. They are marked ``test-only`` (``make test`` alone) or ``coverage-only`` (``make coverage`` alone) in the test list, so every seed still runs once in CI, and every test keeps at least one seed in each target. Each move takes one run of 10 to 75 s out of one target. The DR-19 pair keeps every seed in both, because ``make test`` gives its rates of ``top_full`` beside those of ``top_one`` for the comparison.

.. list-table::
   :header-rows: 1

   * - suite
     - test
     - seeds in ``make test``
     - seeds in ``make coverage``
   * - ``top_full``
     - ``invalidate_traffic``
     - 1
     - 2
   * - ``top_full``
     - ``stt_err_random``
     - 1, 2
     - 3, 11
   * - ``top_small``
     - ``stt_err_random``
     - 1
     - 2, 3
   * - ``top_full``
     - ``bw_stream``
     - 1, 2
     - 3, 4
   * - ``top_full``
     - ``bw_stream_one_id``
     - 1, 2
     - 3
   * - ``top_full``
     - ``stream_malformed``
     - 1
     - 2
   * - ``top_small``
     - ``uc1_random``
     - 1
     - 2
   * - ``top_full``
     - ``held_write_progress``
     - 1
     - 2
   * - ``top_small``
     - ``held_write_progress``
     - 1
     - 2
   * - ``top_layout``
     - ``idle_starved_read_dram``, ``idle_decode_tail``, ``idle_evict_dirty_tags``
     - 1
     - none

The top-level tests of the repairs to the released RTL (``zero_fill_race``, ``zero_race_random``, ``zero_id_order``, ``zero_table_fail``, ``zero_wb_race``, ``sec_list_err``, ``claim_crit_edge``, ``idle_after_hits``, ``fill_ext_cross``, ``fill_ext_cross_cache``, ``fill_fail_keeps_line``, ``fill_err_codes``, ``fill_malformed_late``, ``fill_fail_written_reads``, ``fill_fail_mix`` and ``idle_sba_low``) run seed 1 in ``make test`` and seed 2 in ``make coverage``, in every configuration in which they are listed, except the two runs of ``zero_wb_race`` in ``top_small``, which run in both. Their runs in the layout configuration (``top_layout``) run in ``make test`` only, because ``make coverage`` does not build that configuration. Together they took about 690 s of processor time in each target, which the two-core limit could not hold twice. The tests of the idle rule after reads (``idle_starved_read_dram``, ``idle_starved_light``, ``idle_starved_half``, ``idle_decode_tail``, ``idle_evict_dirty_tags``, ``idle_slow_dram``, ``idle_fill_fail`` and ``idle_table_dirty_set``) run seed 1 in both targets in the full and small configurations, and in ``make test`` only in the layout configuration.

Where the time goes
~~~~~~~~~~~~~~~~~~~

The simulator starts a build thread beside each run unless it is told not to. That thread kept a second core busy for the first seconds of every run, and on a machine with one run per core it competed with the runs themselves. Pinned to one core, ``dr01`` took 12.8 s of processor time with the build thread and 7.8 s without it, and ``uc4_watermarks`` took 20 to 21 s against 13 to 15 s, with the same results. ``dr04``, which runs far longer, gained about 6%. The runs now build in their own thread, and ``make test`` took 1,805 s of processor time with ``JOBS=6`` against 2,288 s before with ``JOBS=4``. The older CI figures of about 5,900 s for ``make test`` were measured with two runs per core (tests beside planted test bugs on every core), where the build threads of both took their share.

The simulator keeps no compiled design from one run to the next, so every run elaborates its top level again, in about 1 s of processor time, or about 200 s of ``make test``. The testbench's setup is a small share of a run. FORMAT of 1,024 granules, the largest range that most tests format, takes about 11,700 cycles and under 1 s, against 10 to 110 s for the longer top-level runs, so the setup tasks are unchanged.

On the machine of the earlier runs, processor times measured with every core busy were inflated. ``make test`` took 3,966 s of processor time in the two-core CI run that shared the machine with a six-core run, and 2,456 s in a run of its own with ``JOBS=2`` while other work ran on the machine.

Of the samples that the simulator's profile of ``dr04`` gives to source lines, about 20% fall in the replacement unit (18% in its per-tag update of 2,048 tags each cycle), 11% in the tracker, 9% in the encoder and under 3% in the four decoder engines. A profile of the Verilator coverage build of the same test spreads the time over the large blocks of logic that Verilator evaluates on every clock edge, and its largest single function (10%) holds the granule buffer's age matrix with other registered logic. Neither profile gives the decoder engines the share that an earlier profile of ``dr01`` in the coverage build gave them (about 45%), and no RTL was changed for simulation speed.

Step times
~~~~~~~~~~

The processor time carries over to another machine, because the steps share the cores: on ``N`` cores the run takes at least the total processor time divided by ``N``. Every run below was made on the machine of eight cores.

The table gives two runs of ``.ci/run`` from fresh clones with empty home folders on the machine of the present figures: on eight cores (``JOBS=8``) at ``6704339`` with nothing else running, and held to two cores (``taskset -c 0,1``, ``JOBS=2``) at ``cb4c4ad``. The two trees differ in the commit stage's entry change of RR-18 and the four runs of ``idle_after_starved_read``. For the last 38 minutes of the two-core run a layout, a synthesis and single simulations ran on the other six cores. Both runs passed every step, and the planted test bugs gave 28 killed, 4 proved equivalent and 1 waived.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 12 14 36

   * - step
     - wall, 8 cores
     - processor, 8 cores
     - wall, 2 cores
     - processor, 2 cores
     - notes
   * - lint
     - 69 s
     - 53 s
     - 119 s
     - 62 s
     - both builds
   * - elab
     - 18 s
     - 14 s
     - 35 s
     - 15 s
     - both builds
   * - formal
     - 212 s
     - 726 s
     - 773 s
     - 945 s
     - every task passed
   * - mutants
     - 444 s
     - 511 s
     - 890 s
     - 627 s
     -
   * - test
     - 1,839 s
     - 7,994 s
     - 7,052 s
     - 7,208 s
     - 260 runs with 2 known failures (8 cores), 258 runs (2 cores), none failed otherwise
   * - coverage
     - 1,915 s
     - 6,990 s
     - 6,784 s
     - 6,839 s
     - 247 runs with 2 known failures (8 cores), builds 2,782 s and runs 4,193 s of processor time, lines 99.2%, branches 98.9%
   * - whole run
     - 2,145 s
     - 16,288 s
     - 7,860 s
     - 15,696 s
     -

Held to two cores the run took 131 minutes against 60. It is bound by its processor time, which hardly changes with the number of cores, so two cores of this machine cannot take less than about 130 minutes. A single simulator run takes two to four times as long here as on the machine of the runs below (``dr01`` took 17 to 46 s of processor time in repeated identical runs on idle cores here, against 7.8 s there), and lint, the design read, the proofs and the planted test bugs take 1.3 to 2 times as long.

The earlier runs of the two-channel tree were made on that other machine, each from a fresh clone with an empty home folder. At ``9a90b78`` the run held to two cores took 83 minutes beside a six-core run. At ``a08dce5``, after the repairs of the released RTL, it took 57.9 minutes (3,474 s wall, 6,905 s processor, 245 runs in ``make test`` and 237 in ``make coverage``), with a synthesis and a layout on the other six cores for its first 15 minutes. At ``230dfcc`` the run on eight cores took 16.5 minutes (992 s wall, 7,480 s processor).

The runs below were made on the release tree, before the two-channel DRAM side and its added tests and planted test bugs, and each started from a fresh clone, at a folder depth other than the working tree's, with an empty home folder. On eight cores with ``JOBS=8``, on that tree with 173 test runs, ``.ci/run`` passed every step in 835 s (13.9 minutes) of wall time and 5,812 s of processor time, with nothing else running.

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 58

   * - step
     - wall
     - processor
     - notes
   * - lint
     - 32 s
     - 22 s
     - beside elab and the planted test bugs
   * - elab
     - 5 s
     - 4 s
     -
   * - formal
     - 125 s
     - 395 s
     - beside the planted test bugs, every task passed
   * - mutants
     - 285 s
     - 295 s
     - from the start, 30 passed (26 killed, 3 proved equivalent, 1 waived)
   * - test
     - 449 s
     - 2,106 s
     - beside coverage, 173 runs, 173 passed
   * - coverage
     - 705 s
     - 2,990 s
     - builds 1,359 s and runs 1,624 s of processor time, lines 99.2% (3,310 of 3,337), branches 99.1% (2,209 of 2,230)
   * - whole run
     - 835 s
     - 5,812 s
     -

Held to two cores (``taskset -c 0,1`` with ``JOBS=2``), from another fresh clone of the same tree at another folder depth, ``.ci/run`` passed every step in 2,572 s (42.9 minutes) of wall time and 5,054 s of processor time, with nothing else running. A first run of this kind, on the commit that introduced the present step order with 157 test runs and with other simulations, proofs and a layout on the other six cores, took 2,610 s.

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 58

   * - step
     - wall
     - processor
     - notes
   * - lint
     - 40 s
     - 15 s
     - beside elab and the planted test bugs
   * - elab
     - 7 s
     - 3 s
     -
   * - formal
     - 337 s
     - 390 s
     - beside the planted test bugs, every task passed
   * - mutants
     - 294 s
     - 253 s
     - from the start, 30 passed (26 killed, 3 proved equivalent, 1 waived)
   * - test
     - 2,166 s
     - 1,883 s
     - beside coverage, 173 runs, 173 passed
   * - coverage
     - 2,228 s
     - 2,509 s
     - builds 1,087 s and runs 1,418 s of processor time, lines 99.2%, branches 99.1%
   * - whole run
     - 2,572 s
     - 5,054 s
     -
