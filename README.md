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
make pnr      # layout build through the OpenROAD flow, not part of CI
```

```
make formal   # SymbiYosys proofs of the allocators and the hazard tracker
make mutants  # planted test bugs, each applied to a copy and run against its test
make coverage # line and branch coverage in Verilator
```

CI runs `.ci/run`, which installs the packages it needs and runs `make lint elab formal mutants coverage test`. The commands of the simulator, the synthesis tool and the lint tools are in tools/, with their versions in tools/README.rst. The tests need the lz4 library (`liblz4-dev`), which checks the compressor and decompressor through DPI-C.

## Measured results

Figures from `make test` on the shipped configuration unless noted. Targets are from the requirements.

| figure | target | measured | test |
| --- | --- | --- | --- |
| first R beat, buffer hit | 12 cycles | 9 | lat_gbuf_hit |
| first R beat, compressed-cache hit, fourth chain entry | 110 cycles | 99 | lat_cache_hit, dr13 |
| read streaming, 64 reads in flight, many IDs | 0.75 beats per cycle | 0.773 | bw_stream |
| read streaming, one ID | 0.75 beats per cycle | 0.758 | bw_stream |
| stored bytes against lz4 default, corpus | within 10% | +2.3% (1.023) | uc2_corpus |
| encoder, cycles per granule per engine | 128 | 121.3 to 121.9 | cmp_rate |
| decoder, copy rate per engine | 16 B per cycle | 16.0 line to line | dcmp_rate |
| idle: clock enables low after last response | 64 cycles | met | uc5_idle_power |
| line coverage of the RTL | 90% | 98.9% | `make coverage` |
| branch coverage of the RTL | 90% | 98.4% | `make coverage` |
| planted test bugs killed or proved equivalent | 30, at most 2 waived | 25 killed, 3 proved equivalent, 2 waived | `make mutants` |

## Known issues

These are open. Each failing test stays in the test list, marked as a known issue, and does not fail CI.

| item | reason |
| --- | --- |
| Timing at 400 MHz: full-size synthesis misses 2.5 ns at the slow corner by about 2.4 ns (`make synth`). Worst paths per unit: encoder hash stage, decoder scan loop, buffer and tag cross-unit fill paths, tracker hazard compare, replacement scan. | The units were built for correctness first. The decoder had two timing passes (one engine now about 0.3 ns short before repair, the four-engine unit 0.27 ns short on the layout estimate); the other units have had one. doc/implementation.rst lists the paths. |
| Layout of the whole layout build (`make pnr`) | The layout configuration synthesizes to about 1.5 million cells, so layout runs unit by unit. ctl, sec, host_trk, mem and gbuf pass layout with timing met at both corners, no DRC violation and equivalence proved. tag, stt, sba, gen, cmp and dcmp are not laid out because they fail setup in synthesis. The synthesized netlist has not been simulated. |
| Decoder rate measured from the first sub-block data to the last line is 14.6 to 14.8 bytes per cycle against 16 (`dcmp_rate`, `dcmp_review_worst`, `dcmp_short_sequences`) | The copy stage runs at 16.0 bytes per cycle on every block, and 8 to 9 cycles pass between the first data and the first line. Job accepted to last line is 73 to 74 cycles against the 70-cycle decode share of the cache-hit budget, although the whole cache-hit read meets 110 cycles (99). |
| Decoder engines take the next job only after done | Four engines deliver about 54 bytes per cycle together, not 64. Streaming still meets 0.75 beats per cycle. |
| Encoder rate per class: short runs of pointer, limit and zero granules take 130 to 139 cycles per granule (`cmp_rate` passes at 121 to 122 on the corpus) | The hash stage takes exactly 128 cycles, so there is no margin where the RAW decision does not cut a granule short. |
| Poison is kept per granule | Host data written into a buffer entry after a failed fill reads SLVERR again once the entry is written back, because the table has one poison bit per granule (found by the protocol model). |
| Sector manager loses the stack below a failed list read or write | The loss is taken off FREE_COUNT exactly, and the sectors come back only at the next FORMAT. |
| A table-line write whose DRAM write fails on a victim line loses the line | The DRAM write error is recorded in ERR_STATUS, which is the only record. |
| INVALIDATE and FORMAT drain every read (`cex_read_behind_held_write` fails) | The interface specification exempts reads of a line that a write held on sectors precedes, but the drain waits for every read, so such a read keeps the command from ending. |
| Host hold is registered | One request can still be accepted in the cycle of the CMD write that starts INVALIDATE or FORMAT. It is then drained and preserved. |
| Files over 600 lines of logic: jg_gbuf.sv, jg_tag.sv, jg_tag_lookup.sv | Not yet split. |
| Design read warnings SV-276 (an index can pass the end of an array whose size is not a power of two) and SV-258 (registers on a gated clock read registers of the same edge, seen because the clock gate is read as a black box) | They do not fail `make elab`. SV-276 sites are in jg_tag, jg_dcmp and jg_ram_1r1w. |
| Formal proofs are small or bounded | The sub-block pool is proved at 4 sub-blocks for all depths. The sector manager is checked to 16 cycles on its on-chip parts only, and the tracker to 10 cycles (doc/formal.rst). |
| Protocol models can exceed their five-minute limit on a loaded machine | `make model` then fails. The models are cut down as doc/protocol_model.rst says. |
| Hold repair in layout | The clock uncertainty of 50 ps also applies to hold, so repair buffers are 35 to 50% of each unit layout. Reset recovery and removal are not timed. |
| `tag_gather_err` fails in Verilator from a random start state (436 gather errors injected, 435 reported) | It passes in the simulator and in Verilator from a zero start. Not yet investigated. |
| The top-level testbench drops reset only after the first clock edge | From a random start state Verilator fires assertions at that edge, so the coverage runs start registers at zero. The simulator runs every test from a random two-state start. |
| The tag arbiter is not strictly round robin | When a new request arrives while the winner waits for ready, priority afterwards moves past the new pick, so that request is skipped once. It cannot starve. |
| Uncovered RTL | Mostly error and stall paths of the free-list sector machine, the table cache's maintenance scan and install, and the tag unit's table-error branches (doc/verification.rst, Coverage). |
| Cover points inside the units | Only the 23 cover points visible at the ports are measured. The others are checked by their tests only. |

## Layout

Layout runs on the layout configuration (`JgCfgLayout`: 256 tags and 1,024 sub-blocks, everything else as shipped) from the same package and SDC. doc/implementation.rst gives what was run and the results.
