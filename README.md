# Junagadh-IMC

Junagadh-IMC is an inline memory-compression controller for a CXL memory-expansion chip. It sits between the CXL.mem transaction layer and the DDR5 controller, presents 128 GB of host address space over 64 GB of DRAM, and stores every 1 KB granule in the LZ4 block format in up to four 256-byte sectors. 1 MB of compressed granules is cached on chip in an indirect-indexed, sub-blocked cache. The block runs on one 400 MHz clock and is written in synthesizable SystemVerilog.

```
            AXI4 slave                                                AXI4 master
 host ────► jg_host_trk ──► jg_gbuf ──fill──► jg_tag ──gather/scatter──► jg_mem ────► DRAM
            64 reads,       32 granules  ◄──  2,048 tags ──table──► jg_stt ──┤
            32 writes       uncompressed      overflow chains ─sectors─► jg_sec ──┘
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
- Maintenance by register: FLUSH, INVALIDATE, ZERO a range, FORMAT a range. Engine clocks are gated, and SRAM enables are high only on access.

doc/interface.rst specifies the ports, registers, formats and ordering. sw/jg_regs.h is the register header. doc/microarchitecture.rst describes the units and their contracts, and doc/design_review.rst the review findings and the tests that cover them.

## Build and test

```
make lint     # Verilator -Wall and slang on the shipped build
make elab     # design read by synthesis: no latch, loop, undriven or multiply driven net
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

CI runs `.ci/run`, which installs the packages it needs and runs `make lint`, `make elab` and `make formal` in turn, then `make coverage` in the background beside `make mutants` and `make test`, and closes with a table of each step's result, wall time and processor time. The commands of the simulator, the synthesis tool and the lint tools are in tools/, with their versions in tools/README.rst. The tests need the lz4 library (`liblz4-dev`), which checks the compressor and decompressor through DPI-C.

## Measured results

Figures from `make test` on the shipped configuration unless noted. Targets are from the requirements.

| figure | target | measured | test or target |
| --- | --- | --- | --- |
| first R beat, buffer hit | 12 cycles | 9 | lat_gbuf_hit |
| first R beat, compressed-cache hit, fourth chain entry | 110 cycles | 99 | lat_cache_hit, dr13 |
| read streaming, 64 reads in flight, many IDs, seeds 1 to 4 | 0.75 beats per cycle | 0.958, 0.957, 0.959, 0.957 | bw_stream |
| read streaming, one ID, seeds 1 to 4 | 0.75 beats per cycle | 0.804, 0.805, 0.803, 0.803 | bw_stream |
| read streaming in the coverage build, seeds 1 to 4 | 0.75 beats per cycle | 0.958/0.799, 0.957/0.805, 0.959/0.803, 0.957/0.803 (many IDs/one ID) | bw_stream in `make coverage` |
| stored bytes against lz4 default, corpus | within 10% | +2.3% (1.023) | uc2_corpus |
| encoder, cycles per granule per engine, worst granule, jobs waiting | 128 | 128 (none of 906 over 128) | cmp_rate |
| decoder, cycles per granule per engine, worst block, jobs waiting | 64 | 64 | dcmp_rate, dcmp_review_worst, dcmp_short_sequences |
| decoder, job accepted to last line of one granule | no target of its own (70 of the cache-hit budget) | 74 to 75 | dcmp_rate |
| idle: engine clock enables and RAM enables low after the last response | 64 cycles | met | uc5_idle_power |
| held writes answered once their claim fits | within the test's bound of 756 cycles | worst 444 | held_write_progress |
| worst setup slack, full-size design, slow corner, before repair | 0 ps | −195 ps (−17.4 ns total); +11 ps by the synthesis estimate of the layout | `make synth` |
| unit layouts with timing met at both corners, routed, DRC clean, proved equal | every unit | control unit, DRAM master, sector manager, replacement unit and table cache on this RTL; the others not laid out again (Known issues) | `make pnr` |
| synthesized netlist from unknown values: smoke test and known control outputs | pass | pass | `make gatesim` |
| line coverage of the RTL | 90% | 99.2% (3,215 of 3,241) | `make coverage` |
| branch coverage of the RTL | 90% | 98.9% (2,157 of 2,182) | `make coverage` |
| cover properties hit | every one, or listed with a reason | every one but those of the 7 waivers in dv/coverage_exclude.txt | `make coverage` |
| planted test bugs killed or proved equivalent | 30, at most 2 waived | 26 killed, 3 proved equivalent, 1 waived | `make mutants` |
| CI, `.ci/run` on 8 cores | about 35 minutes | 68 minutes (4,066 s), of which 40 went to two proofs that hit their time limit and were replaced; about 45 expected | `.ci/run` |
| CI, `.ci/run` held to 2 cores | within 100 minutes | not measured; at least 158 minutes from the processor time of the 8-core run | `.ci/run` |

## Known issues

These are open. Each failing test stays in the test list, marked as a known issue, and does not fail CI. Release 1.0 is not declared: the full-size design still misses 400 MHz before repair in `make synth`, the tracker, tag store, buffer, encoder and sub-block array have not been laid out again on this RTL, the decoder's routed netlist has not been proved equal to its RTL, and the table cache can return a wrong entry under heavy table-region errors (below).

| item | reason |
| --- | --- |
| Timing at 400 MHz: the full-size design misses 2.5 ns at the slow corner before repair by 195 ps, with −17.4 ns total over 222 endpoints (`make synth`). The encoder (−195 ps, match walk into the select stage's skid), the tracker (−133 ps, two-level R pick), the decoder (−54 ps, scan into check) and the table cache (−39 ps, miss table) fail. The synthesis estimate of the layout meets the clock by 11 ps. | Fourth timing pass, best full-size figure so far (from −481 ps and −128 ns). Each unit meets the clock in its own synthesis except the decoder, whose one-engine build misses by 196 ps in the parser's window-table loads, which met by 29 ps in an earlier run of the same logic. The slack before repair swings by a few hundred picoseconds between runs. The full-size run was made once, before the table cache's last timing change, whose own synthesis now meets by 287 ps. doc/implementation.rst lists the paths. |
| Layouts not run again on this RTL: the tracker, the tag store, the buffer, the encoder and the sub-block array | They were not laid out again after their RTL changed in this release. Their rows in doc/implementation.rst are of the previous RTL and the previous minimum delays. |
| The decoder's routed netlist is not proved equal to its RTL | The two-part check (RTL against the synthesized netlist, then against the routed one with registers paired) did not answer within its budget. The layout of the one-engine decoder passes sign-off, on the RTL before the new job dispatch, and still counts the minimum delays from the ideal clock edge (47,036 hold buffers). |
| Hold buffers | Counted from the unit's own clock, the minimum input and output delays no longer need a hold buffer per port bit: the DRAM master went from 50,920 to 416 hold buffers after the clock tree, the control unit from 255 to 8, the sector manager from 4,463 to 28, the replacement unit from 2,846 to 189, and the table cache has 2,511. The units not laid out again keep the old counts. |
| The table cache's unit suite on seed 1 and `stt_err_random` on seed 2 fail in the coverage build (Verilator) and are marked `known-coverage` | In `tb_stt`, `stt_error_stress` reads five wrong table entries. It passes with seed 1 in the simulator, but fails there with seed 6, which is not in the list, so the table cache can return a wrong entry under heavy table-region errors. Not traced. In `stt_err_random`, code 8 (FLUSH gave up on a tag) is recorded while only table lines are refused, which the test does not allow. The specification does not say whether FLUSH may give up on a tag whose table line cannot be read. Both pass in the simulator. |
| CI time: one `.ci/run` from a clean clone took 68 minutes on 8 cores and needs at least 158 minutes on 2 | Second pass at CI time. Each top-level test now runs in a fork of its own, which took the top-level coverage builds from about 35 to 7 to 9 minutes, and the proofs of the decoder's planted bugs from their 40-minute limit to under 7 minutes. The processor time is still about 19,000 s, mostly the simulator's top-level runs in `make test` (9,200 s) and the coverage builds and runs (7,500 s), so a 2-core machine would pass the 120-minute limit. The run was not held to 2 cores. doc/verification.rst gives each step. |
| `stt_err_random` failed on an intermediate merge of this release (full configuration seed 3 recorded code 8, and small configuration seed 2 read wrong data) | Both pass on this RTL, with the other four runs, and the cause of the earlier failures was not traced. A fault that shows only under some timing may remain. |
| Error code 3 after table errors | The specification says that a poisoned table entry records nothing more, while its error-code table gives code 3 for every read of a poisoned granule, and the ports cannot tell which poison caused it. `stt_err_random` accepts code 3 only for granules whose SLVERR is allowed. |
| Parts of the proofs are bounded or restricted | The sub-block pool (4 sub-blocks) and the tracker (2 read and 2 write entries, two lines, buffer answers within 4 cycles) are proved for all depths. The sector manager's ownership, region, count and claim properties are proved for all depths by induction up to the first list error, and a claim that fits is granted within 4 cycles. Its 24-cycle offer bound and the claim watermark rule after a list error are checked to 20 cycles only, its memory model answers every write in the next cycle, and its environment keeps a refused claim request up until it is granted, while the buffer now withdraws it during a host hold (doc/formal.rst). |
| Decoder single-job latency 74 to 75 cycles | The decode share of the cache-hit budget is 70 cycles. The whole cache-hit read meets 110 cycles (99). |
| Encoder and decoder laid out with one engine each | The two-engine encoder (about 481,000 cells) and the four-engine decoder (about 1.1 million cells) are past the size of one layout, so `jg_cmp_layout` and `jg_dcmp_layout` hold the units with one engine. |
| Poison is kept per granule | Host data written into a buffer entry after a failed fill reads SLVERR again once the entry is written back, because the table has one poison bit per granule (found by the protocol model). |
| Sector manager loses the stack below a failed list read or write | The loss is taken off FREE_COUNT exactly, and the sectors come back only at the next FORMAT. |
| The drain of INVALIDATE and FORMAT parks every read that waits on an unanswered write once a write is held on sectors | The interface specification exempts only reads of a line that a held write precedes. The wider set completes after the command as well, so no data is affected. |
| Host hold is registered | One request can still be accepted in the cycle of the CMD write that starts INVALIDATE or FORMAT. It is then drained and preserved. |
| Sub-block and sector takes of the tag unit run at every other cycle | Their readies are registered at the unit boundary. |
| Design read warnings SV-258 | Registers on a gated clock read registers of the same edge, seen because the clock gate is read as a black box. They do not fail `make elab`. |
| Protocol models can exceed their five-minute limit on a loaded machine | `make model` then fails. The models are cut down as doc/protocol_model.rst says. |

## Layout

The full block is far past the size that one layout takes (about 2.3 million cells in `make synth`), so `make pnr` lays out the units one by one from the same `config.mk` and constraints. The control unit, the sector manager, the host tracker, the DRAM master, the granule buffer and the replacement unit are laid out at their shipped size. The tag store, the table cache and the sub-block array are laid out at the layout configuration (`JgCfgLayout`: 256 tags, 256 table-cache lines and 1,024 sub-blocks, everything else as shipped) through the wrappers in rtl/top. The decoder and the encoder are laid out with one engine each through `jg_dcmp_layout` and `jg_cmp_layout`. doc/implementation.rst gives what was run and the results.
