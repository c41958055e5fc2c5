# Junagadh-IMC

Junagadh-IMC is an inline memory-compression controller for a CXL memory-expansion chip. It sits between the CXL.mem transaction layer and two DDR5 channels, presents 128 GB of host address space over 64 GB of DRAM, and stores every 1 KB granule in the LZ4 block format in up to four 256-byte sectors. 1 MB of compressed granules is cached on chip in an indirect-indexed, sub-blocked cache. The block runs on one 400 MHz clock and is written in synthesizable SystemVerilog.

```
            AXI4 slave                                                AXI4 masters
 host ────► jg_host_trk ──► jg_gbuf ──fill──► jg_tag ──gather/scatter──► jg_mem ──┬─► DDR5 channel 0
            64 reads,       32 granules  ◄──  2,048 tags ──table──► jg_stt ──┤    └─► DDR5 channel 1
            32 writes       uncompressed      overflow chains ─sectors─► jg_sec ──┘   sector-hashed
                              │    ▲   ▲          │     ▲
                        write-back │  lines    decode  insert
                              ▼    │   │          ▼     │
                            jg_cmp ┘  jg_dcmp ◄── jg_sba (1 MB sub-blocks)
                            2 LZ4     4 LZ4        jg_gen (replacement)
                            encoders  decoders
 APB3 ────► jg_ctl: registers, maintenance, interrupt, statistics, clock-enable status
```

## Features

- AXI4 slave with 512-bit data and single-beat 64-byte requests, 64 reads and 32 writes outstanding, per-ID read order, write responses in AW order, line hazards across reads and writes.
- 32-entry uncompressed granule buffer with write merging, read-modify-write for partial strobes, zero and trivial detection, at most 24 dirty entries.
- Compressed cache of 2,048 tags in a hashed 512-set, 4-way table with overflow chains, each tag pointing to up to eight 128-byte sub-blocks of a 1 MB array, with generational replacement (four priority pools, sweeps, a 16-entry victim pool).
- Sector translation table of 2^27 16-byte entries in DRAM behind an 8,192-entry, 4-way table cache with eight line misses outstanding. Granules of 14 bytes or less compressed live in the entry.
- Four LZ4 decoders at 16 bytes per cycle and two LZ4 encoders at 8 bytes per cycle with a parallel hash-and-compare match search. Blocks over 768 bytes are stored raw.
- Sector manager with on-chip pools, a free-list stack in DRAM, low and critical watermarks and claims that let every dirty eviction complete.
- Two DDR5 channels, one 512-bit AXI4 master each, with every 256-byte sector placed on one channel by an XOR hash of the address, so that the two sectors of an aligned pair lie on different channels. Each channel has its own arbitration, write buffers, sector-hazard trackers and limits of 32 reads and 16 writes. Gathers, scatters and the table and list clients see their completions in request order. A one-channel build of full size (`JgCfgFullOneChannel`) is kept for comparison.
- Maintenance by register: FLUSH, INVALIDATE, ZERO a range, FORMAT a range. Engine clocks are gated, and SRAM enables are high only on access.

The documents are in doc/. The interface specification gives the ports, registers, formats and ordering, and sw/jg_regs.h is the register header. The microarchitecture document describes the units and their contracts, and the design review gives the review findings and the tests that cover them.

## Build and test

```
make lint     # Verilator -Wall and slang on the shipped build and the one-channel build
make elab     # design read by synthesis, both builds: no latch, loop, undriven or multiply driven net
make test     # unit and top-level tests in the simulator (dv/tests.list)
make model    # protocol models in Murphi (needs the rumur package), not part of CI
make synth    # full-size synthesis at the slow corner, not part of CI
make pnr      # unit layouts through the OpenROAD flow, not part of CI
make gatesim  # the netlist of make synth from unknown values with one top-level test, not part of CI
```

```
make formal   # SymbiYosys proofs of the allocators and the hazard tracker
make mutants  # planted test bugs, each applied to a copy and run against its test
make coverage # line and branch coverage in Verilator
```

CI runs `.ci/run`, which installs the packages it needs and runs all six targets on the whole machine: the planted test bugs from the start, lint beside the design read, the proofs, and then coverage beside the tests at a lower priority, so that the proofs keep their wall-clock limits. It closes with a table of each step's result, wall time and processor time. The run must end within 60 minutes on two cores. On the machine of the present figures it took 27 minutes on eight cores and 93.5 minutes held to two (Measured results, Known issues). Simulator runs are single-threaded, one per job, and build the design in their own thread. The commands of the simulator, the synthesis tool and the lint tools are in tools/, with their versions in tools/README.rst. The tests need the lz4 library (`liblz4-dev`), which checks the compressor and decompressor through DPI-C.

## Measured results

Figures from `make test` on the shipped configuration unless noted. Targets are from the requirements.

| figure | target | measured | test or target |
| --- | --- | --- | --- |
| first R beat, buffer hit | 12 cycles | 9 | lat_gbuf_hit |
| first R beat, compressed-cache hit, fourth chain entry | 110 cycles | 100 | lat_cache_hit, dr13 |
| read streaming, 64 reads in flight, many IDs, seeds 1 to 4 | 0.75 beats per cycle | 0.925, 0.930, 0.919, 0.920 | bw_stream (seeds 3 and 4 by `make sim`) |
| read streaming, one ID, seeds 1 to 4 | 0.75 beats per cycle | 0.791, 0.788, 0.788, 0.791 | bw_stream (seeds 3 and 4 by `make sim`) |
| read streaming, one ID and many IDs, six kinds of data, each line read once in each of two passes, seeds 1 to 4 | 0.75 beats per cycle | one ID 0.767 to 0.775, many IDs 0.900 to 0.903 (layout configuration: one ID 0.767 to 0.778, many IDs 0.901 to 0.906) | bw_stream_one_id (seeds 3 and 4, and 2 to 4 in the layout configuration, by `make sim`) |
| stored bytes against lz4 default, corpus | within 10% | +2.3% (1.023) | uc2_corpus |
| encoder, cycles per granule per engine, worst granule, jobs waiting | 128 | 128 (none of 906 over 128) | cmp_rate |
| decoder, cycles per granule per engine, worst block, jobs waiting | 64 | 64 | dcmp_rate, dcmp_review_worst, dcmp_short_sequences |
| decoder, job accepted to last line of one granule | no target of its own (70 of the cache-hit budget) | 75 to 76 | dcmp_rate |
| idle: engine clock enables and RAM enables low after the last response | 64 cycles | met, also with SBA_LOW at 0x1FFF, at the sub-block count, at half of it and at the count less 40, and after a read that had to free a buffer entry, in the full, small and layout configurations, and after reads that evict dirty tags | uc5_idle_power, idle_sba_low, idle_after_starved_read, idle_starved_read_dram, idle_decode_tail, idle_evict_dirty_tags |
| held writes answered once their claim fits | within the test's bound of 756 cycles | worst 205 (small configuration), 150 (full) | held_write_progress |
| setup slack, full-size design, slow corner, by the synthesis estimate of the layout (figure of record) | 0 ps | +19 ps | `make synth` |
| worst setup slack, full-size design, slow corner, before repair (information, moves by about 300 ps from run to run) | none of its own | −270 ps (−77.5 ns total) | `make synth` |
| setup slack of the four-engine decoder alone, by the synthesis estimate of the layout | 0 ps | +3 ps (−339 ps before repair, in the copy stage) | `make synth SYN_TOP=jg_dcmp` |
| unit layouts with timing met at both corners, routed, DRC clean, routed netlist proved equal to the RTL | every unit | every unit in `PNR_UNITS` on the present RTL, the encoder and the decoder with one engine each, the DRAM master with two channels (Implementation, Repaired RTL) | `make pnr` |
| synthesized netlist from unknown values: smoke test and known control outputs | pass | pass | `make gatesim` |
| share of DRAM read and write beats on channel 0, corpus and long random traffic | 45% to 55% | reads 50.4%, writes 50.3% (corpus); reads 50.5%, writes 49.8% over 509 table sectors (random) | balance_corpus, balance_random |
| host read rate, two channels against one, each channel one R beat every four cycles, RAW granules from DRAM, seeds 1 to 4 | 1.7 times | 1.41 to 1.45 times at read latency 24, 1.16 to 1.18 times at 100 (known issue) | dr19_bw_compare, dr19_bw_compare_lat100 |
| line coverage of the RTL | 90% | 99.2% (3,492 of 3,519) | `make coverage` |
| branch coverage of the RTL | 90% | 99.0% (2,369 of 2,394) | `make coverage` |
| cover properties hit | every one, or listed with a reason | every one but the two stall points of the sector manager's list engine, which no build can reach (waivers with reasons in dv/coverage_exclude.txt) | `make coverage` |
| planted test bugs killed or proved equivalent | 30, at most 2 waived | 33 rows: 28 killed, 4 proved equivalent, 1 waived | `make mutants` |
| CI, `.ci/run` held to 2 cores (`taskset -c 0,1`, `JOBS=2`), fresh clone, empty home folder | 60 minutes | 93.5 minutes (5,611 s wall, 11,193 s processor) at `a62f577`, every step passed, 281 runs in `make test` and 265 in `make coverage` (known issue) | `.ci/run` |
| CI, `.ci/run` on 8 cores (`JOBS=8`), fresh clone, empty home folder, quiet machine | none of its own | 26.9 minutes (1,615 s wall, 12,346 s processor) at `161170e`, every step passed, 281 runs in `make test` and 265 in `make coverage`, none marked known | `.ci/run` |

## Release 1.0

Release 1.0 is the RTL of commit `64a2fe6`, with one DRAM channel. Every release check of the requirements passed on that RTL: lint, elab, test, coverage, formal and mutants in CI (`.ci/run`, 13.9 minutes on eight cores and 42.9 held to two), and outside CI `make synth` (+35 ps by the synthesis estimate of the layout, −140 ps before repair), `make synth SYN_TOP=jg_dcmp` (+2 ps by the estimate), `make pnr` of every unit with every routed netlist proved equal to its RTL, and `make gatesim`. The implementation document gives every synthesis and layout figure of the release. The two-channel DRAM side was built after the release, and the faults found on reading the released RTL were then repaired (Design review, Found on reading the released RTL). Release 1.0 is not declared on the present RTL. The figures of Measured results, and `make synth`, `make gatesim` and the layout of every unit in `make pnr`, are of the present RTL (Implementation, Repaired RTL). The known issues below are open in the present build. None of them returns wrong data with OKAY or hangs. One loses host-written lines, with the errors recorded, when a granule's fill fails four times in a row.

## Known issues

These are open. A test that fails stays in the test list, marked as a known issue, and does not fail CI. No run is marked.

| item | reason |
| --- | --- |
| Hold buffers | With the minimum port delays counted from the unit's own clock, the layouts of release 1.0 hold 7 (control unit) to 6,377 (encoder) hold buffers (Implementation, Hold buffers). The longest remaining chains are on `rst_ni`, whose minimum delay is still counted from the ideal clock edge (up to 23 buffers on one branch). Between registers one to six remain per path: ahead of the RAM macros' write data (hold time 50 ps), and on paths of the decoder's gated engine clock whose ends are 6 ps apart. |
| INVALIDATE keeps the whole compressed cache after a FLUSH gave up on a tag | A tag whose table line failed a second read holds the only copy of its data, so the sequence then skips the tag drop and the sub-block pool reset, and the clean tags stay on chip as well. Keeping only the given-up tags would need changes to the tag store's clear, its free list and the pool reset. |
| Parts of the proofs are bounded or restricted | The sub-block pool (4 sub-blocks) and the tracker (2 read and 2 write entries, two lines, buffer answers within 4 cycles) are proved for all depths. The sector manager's ownership, region, count and claim properties are proved for all depths by induction with an environment that may withdraw an ungranted claim in any cycle, `a_claim_fits` with list errors included, and a claim that fits is granted within 4 cycles. Its 24-cycle offer bound is checked from reset to a depth of 44 only, at the proof harness's size, and its memory model answers every write in the next cycle (Formal verification). The offer bound at the shipped size is the next row. The tracker's proof holds one outstanding read per line, so the order in which reads of one ID and line reach the buffer is checked in simulation only (`a_issue_line_order`). |
| The encoder's packer split is checked by simulation only | The packer's three modules keep the registers of the single module, but a register-matched induction between the two does not finish within 45 minutes (2,150 of 3,305 points proved). Every encoder unit test and the top-level corpus pass on it. |
| Offer bound at the shipped size | The sector manager offers a sector while a spill runs and before each UnitSpill batch, but a sector offered and taken while a 64-word spill batch lists the offer register, or while the untouched range is empty, still waits for that batch, which can take longer than 24 cycles. |
| Two-channel read bandwidth against one channel | With each channel returning at most one R beat every four cycles and 64 reads streaming through RAW granules that only DRAM holds, two channels give 1.41 to 1.45 times the host read rate of one channel at a read latency of 24 cycles and 1.16 to 1.18 times at 100 (seeds 1 to 4, `dr19_bw_compare` and `dr19_bw_compare_lat100` in `top_full` and `top_one`), against 1.7. Gather and scatter job slots scale with the channel count, and a RAW fill takes its eight sub-blocks in eight cycles. The DRAM master is not the limit. The host's 64 reads in flight are four granules, and each turn of that window holds one table-line miss and one gather in series. Even without contention a turn cannot fall below about 155 cycles at latency 24, where 1.7 needs 153, and at latency 100 the two DRAM trips alone take 236 cycles, where 1.7 needs 212. Only fetching ahead of the host, which the power rules forbid, or a wider host window would meet the target. |
| One stalled channel holds most traffic of the other | While one channel holds W low for 3,000 cycles, the other channel writes almost nothing in the small build (`dr17_wready`), because the table client and the gathers and scatters complete in order. The architecture asks only for liveness here, and `dr18_stall` and `dr18_buffer_hits` check it. |
| `dr18_stall` bound | The test gives each transaction still open when the stall ends the usual bound of 756 cycles once for every transaction open ahead of it, because B leaves in AW order, so a single bound of 756 cycles does not hold for a transaction with others open ahead of it. |
| DRAM master unit test reach | The unit testbench reaches the limit of 16 writes per channel but at most 21 to 26 of the 32 reads. |
| CI held to two cores takes more than 60 minutes | On the machine of the present figures `.ci/run` held to two cores took 93.5 minutes against 60 at `a62f577` (11,193 s of processor time), and 26.9 minutes on eight cores at `161170e` (12,346 s). The run is bound by its processor time, so two cores of this machine cannot take much less than 95 minutes. Single simulator runs here take two to four times as long as on the machine of the earlier figures, where the steps of that time took 6,905 s of processor time and 57.9 minutes held to two cores, and identical runs vary by up to a factor of two. No run was dropped or moved between the targets. |
| Decoder single-job latency 75 to 76 cycles | The decode share of the cache-hit budget is 70 cycles. The whole cache-hit read meets 110 cycles (100). |
| Encoder and decoder laid out with one engine each | The two-engine encoder (about 484,000 cells) and the four-engine decoder (about 1.25 million cells) are past the size of one layout, so `jg_cmp_layout` and `jg_dcmp_layout` hold the units with one engine. |
| A read that had to free a buffer entry waits for the write-back and then its fill | A read that finds every buffer entry dirty or filling starts a write-back and stays in the buffer's lookup stage until that write-back is stored, so its fill starts only afterwards, and the reads behind it in the lookup wait as well (interface specification, Power). In `idle_after_starved_read` such a read is answered 275 cycles after its AR on average (321 at most) in the full configuration and up to 607 in the small one, against 140 on average before the hold. No requirement bounds this case, and letting the fill overlap the write-back would need the hold in the read queue, which is on the buffer's tightest path. |
| Idle margin after a read of a short block | A read of line 0 of a short LZ4 block (about 20 bytes) is answered once its block is accepted, long before the decoder has copied line 15, and the decoder's clock enable then falls 59 cycles after the response, the RAM enables at 57 (`idle_decode_tail`). The rule of 64 cycles is met with 5 cycles to spare, so any added stage in the decoder's copy or in the buffer's fill path would break it. |
| Evictions that no answer waits for | A fill or insert that waited for an entry or a sub-block is answered only after the evictions started while it waited, but evictions for sector demand are waited for by nothing, so a held write's B can come before one of them ends. An eviction's table write is also not acknowledged by the table cache, so if its table line were pushed out during the eviction's DRAM write, the line's fill or write-back could run after the answer. Neither was tested or seen; both were found by reading the RTL. |
| Reserve of free sub-blocks | Below SBA_LOW the tag unit drops clean victims only, and only within 16 cycles of the last request that reaches the compressed cache, so that no eviction for the reserve runs on after the last host response (interface specification, Power). The architecture also writes dirty victims to DRAM for the reserve. Under sub-block pressure a dirty tag is written back only when an allocation waits for a victim, for sector demand or by FLUSH, and an idle block may stay below SBA_LOW until the next request. `held_write_progress` (worst held write 205 cycles, small build) and `dr17_wready` pass. No throughput figure under sub-block pressure is measured. |
| One-ID streaming margin | With each line read once per pass, one ID gives 0.767 to 0.778 beats per cycle against 0.75 (`bw_stream_one_id`). The loop of one granule, from the AR of its line 0 to the R beat of its line 15, is about 102 cycles, most of it the decode (about 77). Three smaller losses are left: after a beat that bypassed the tracker's response RAM the next beat of the ID is read from that RAM two cycles later, at most granule boundaries; a decoder engine takes no job between its last copied word and its done (2 to 7 cycles), so a job arriving then may start up to 20 cycles late on a busier engine; and the tracker's head mark seldom appears in a one-ID stream, so the read queue's head-first pick does little there. The buffer's list of fills in request order can keep a stale copy of a refilled entry at its head for a while, which delays the preference for the oldest fill's lines but never their data. |
| Written lines lost after four failed fills | A buffer entry whose fill fails four times in a row (a DRAM error that persists, or a corrupt stored block) is poisoned, and the lines that the host wrote into it read SLVERR once it is written back, because the table entry has one poison bit per granule. A single failed fill keeps them. |
| Free-list errors are retried at once | A failed read or a refused write of a free-list sector is repeated at once and recorded again each time, with no backoff. While DRAM keeps refusing a list write, FORMAT waits for it, and while a refill keeps failing only returned sectors are offered. The list engine's buffer of one list sector (2,048 bits) is not clock-gated. |
| ZERO's write-back race is reached rarely | `zero_wb_race` starts a ZERO on a fill of the range in half its rounds, and the race of a write-back with the buffer's drop occurs in only some of those rounds. The buffer's unit testbench (case `gbuf_zero_meets_write_back`) reaches it only through a zero or trivial fill, because a decoded fill's write-back is picked before the fill ends. |
| Some top-level repair tests do not require their race | `zero_fill_race`, `zero_race_random` and `zero_wb_race` print whether their requests met ZERO's race window but do not require it, so a run that misses the window passes. `fill_ext_cross` and `fill_ext_cross_cache` never hold line 1 back behind line 0, which the fault of RR-1 needs, so only the decoder's unit test `dcmp_ext_stale` reaches that fault, and `fill_ext_cross_cache` does not check that its reads come from the compressed cache. `sec_list_err` refuses a free-list read but never a list write, and `zero_table_fail` takes `MORE` behind the fourth code 5 as its code 7. `zero_range` checks each read during ZERO on its own (old contents or zero) and `zero_wb_race` only the values after the command, so neither applies the order of a line's reads around the zero, which the line check of `zero_fill_race`, `zero_race_random` and `zero_id_order` does. |
| Two checks of the read queue's head-first pick restate it | `a_pick_head` and `a_fwd_head` check the pick against the marks that it is made from, so they cannot fail while the pick is written as it is. That a mark names the read which the R channel of its ID waits for is checked from outside, by the host tracker's `head_order` test and by the streaming tests. |
| Skipped reserve victims may hold off demand evictions (suspected) | A dirty victim taken for the sub-block reserve is skipped, and so is one taken for a waiting allocation while a dropped tag is still on its way back, but the skip takes the tag unit's operation slot ahead of demand evictions, and the tag stays handed out in the replacement engine until a sweep passes it. While host traffic keeps the 16-cycle window open with dirty victims in the pool, the evictions that a write waiting on its claim needs may be held off. This was found by reading the RTL and was not reproduced in simulation. It cannot hang the block, because the window closes 16 cycles after the last request. |
| One assertion is not safe from unknown values | Every testbench starts the design from random two-state values. Run from unknown values in four states, which no target does, `a_fs_show` of the buffer's fill unit fails in every cycle after reset until the fill stage's entry register is first loaded, because it compares two values read at that unreset index. Its check does not depend on them once the register is loaded. |
| Warnings of the design read about gated clocks | Registers on a gated clock read registers of the same edge, which the design read reports because it takes the clock gate as a black box. They do not fail `make elab`. |
| Protocol models can exceed their five-minute limit on a loaded machine | `make model` then fails. The models are cut down as the granule protocol models document says. |

## Layout

The full block is far past the size that one layout takes (about 2.5 million cells in `make synth`), so `make pnr` lays out the units one by one from the same `config.mk` and constraints. The control unit, the sector manager, the host tracker, the DRAM master (with two channels), the granule buffer and the replacement unit are laid out at their shipped size. The tag store, the table cache and the sub-block array are laid out at the layout configuration (`JgCfgLayout`: 256 tags, 256 table-cache lines and 1,024 sub-blocks, everything else as shipped) through the wrappers in rtl/top. The decoder and the encoder are laid out with one engine each through `jg_dcmp_layout` and `jg_cmp_layout`. The implementation document gives what was run and the results (Implementation, Layout).
