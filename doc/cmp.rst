jg_cmp: LZ4 compression unit
============================

Design
------

jg_cmp takes write-back jobs from the granule buffer and returns one insert
request per job to the tag unit. Jobs enter through a two-entry input register
whose ready is a flop. Jobs of kind ``WbZero`` and ``WbTrivial`` need no encoder
and become inserts directly (format ``FmtZero`` with length 0, or ``FmtTrivial``
with length 14, with ``triv``, ``poison`` and ``claim`` copied). Jobs of kind
``WbCompress`` go to the encoder engines strictly in turn, and a job waits for
its engine to free an input buffer. There are ``Cfg.NumCmp`` engines, two in the
full build, and the dispatch works for any count from one to four.

Inserts leave the unit in job order, whichever engine finishes first, so two
write-backs of one granule can never reach the tag unit swapped. Because the
engines take jobs in turn and every engine delivers at the same pace, an insert
seldom waits for the other engine.

Each engine runs on its own clock through ``jg_clk_gate``. The gate enable is
high while the engine holds a job, an insert not yet taken or an output buffer
not yet released, while a job or an output-buffer read is addressed to it, in
reset and in the cycle after it, and while ``cg_force_i`` is high. ``clk_en_o``
is a registered copy of these enables, one cycle later.

Every output of the unit comes from a flop: the job ready, the read and insert
channels (``jg_skid``), the output-buffer ready and the output-buffer response,
which is registered after the engine select and the length mask.

Engine pipeline
---------------

An engine reads the 16 lines of a granule into one of two 1-KB input buffers and
encodes it as the lines arrive. The granule stays in its input buffer until its
block is complete. With two input buffers the load of the next granule overlaps
the encoding of the current one. The hash stage issues one 8-byte chunk per
cycle and moves to the next granule in the cycle after the last chunk, so an
engine starts a granule every 128 cycles when jobs are waiting.

The match search follows the parallel LZSS compressor described in *A
Compressed Memory Hierarchy using an Indirect Index Cache*, section 3.2: the
work per input byte is done by parallel hardware, eight byte positions per
cycle. The pipeline has the following stages.

1. Window. The chunk and the word after it are read from the input buffer and
   registered.
2. Hash. Every position of the chunk is hashed from its next 4 bytes.
3. Bank. The hash table has 16 banks of 64 entries, each entry holding a
   position and the 8 bytes that follow it. The lowest position that maps to a
   bank reads it, and positions with the same hash share the result. The
   highest position that maps to a bank writes it. Any other position gets no
   table candidate and is not entered. The bank addresses, enables and write
   data are registered.
4. Table. The banks are read and written from these registers. One flag beside
   each bank row marks the rows written in the current granule. The first chunk
   of a granule clears the flags, so the table itself is never cleared and
   stale entries are never used. The bank output passes the RAM's two
   registers.
5. Compare. Each position compares its next 8 bytes with the table entry and
   with every earlier position of the same chunk, and keeps the longest match
   (the nearest on a tie). The comparisons within the chunk and the room left
   before the block end are worked out while the banks read.
6. Walk. Matches are taken greedily in position order, at most two new
   matches per chunk, the second starting at byte 4 of the chunk or later. A
   match of 8 bytes stays open. The facts of each byte (the first candidate at
   or after it, where its match ends, and the position of the bytes at its
   offset for the next chunk) are worked out from the candidates before the
   register slice in front of the stage. For each byte at which the walk can
   start, the stage then follows them to the matches the walk closes, the
   match it leaves open and the byte where its literals resume. The eight walks
   are registered with the chunk's own bytes.
7. Select. The parse state chooses one of the registered walks. While a match
   is open it is extended 8 bytes per chunk by comparing the chunk with the
   bytes at its offset. The word that holds the first of them is kept one-hot
   in a register, with the byte within it beside, so that the fetch of the two
   words is one and-or level and the next word is the register rotated by one.
   The walk starts at the byte where the open match stops,
   or at the first byte not covered by the matches of the previous chunk, and a
   match that covers the whole chunk takes no walk. The first uncovered byte and
   the start of the compare are kept relative to the next chunk, and the
   positions of the next parse state are formed from the chunk index without an
   adder. The hash stage marks the first chunk of a granule and the chunk after
   a skip, where the parse starts afresh. The chosen matches, the stop byte and
   the parse state that the chunk started with are registered as they are, so
   that the cycle of the fetch and compare holds no length arithmetic.
8. Sequences. The registered choice is turned into the chunk's sequences (the
   stopped long match, the closing literals of the last chunk and up to two new
   matches) with their literal and match lengths.
9. Count. The bytes that the chunk's sequences add and the literals still
   pending are summed in a cycle of their own. The next cycle adds them to the
   block size and takes the raw decision (below).
10. Records. Sequences of successive chunks are gathered into records of up to
    four. A record is offered when it is full, when it holds a sequence of more
    than 16 literals, at the end of the granule, or when the next chunk does not
    fit. The record queue holds 16 records.
11. Pack. Each cycle one sequence with up to 16 literals is packed, followed by
    the next sequence of the record when its literals fit in 16, and by up to
    two more that are bare matches of three bytes (no literals, no length bytes).
    A sequence with more than 16 literals fills both halves of the piece
    instead, 32 literals per cycle, and its offset and match length follow the
    last literals in the same cycle. The choice is registered, then the literals
    are fetched and the two halves of the piece are built, then the halves are
    joined. The piece is appended to a staging register, which writes the output
    buffer one 64-byte word at a time. The packer's state and the raw copy are
    in ``jg_cmp_pack``. The choice, fetch and join of a piece are a module of
    their own (``jg_cmp_pack_piece``), and so are the staging register, the
    output buffers and their ownership (``jg_cmp_pack_store``).
12. Hold. A finished granule waits in a two-entry queue until 48 cycles
    (``HoldCycles``) have passed since its last chunk was issued. The packer
    then already works on the next granule. The hold evens out the packer's
    tail, so granules leave the engine at the pace of the hash stage as long
    as the tail is shorter than the hold. The longest tails come from a
    closing literal run of several hundred bytes, which the two literal lanes
    of the packer finish within the hold. The hold is not made longer, because
    it delays every write-back and with it the compressed-cache hit of
    ``dr05`` (110 cycles at most).

The end-of-block rules of the LZ4 block format are applied in the walk and
select stages.
A match starts at byte 1,012 or earlier and ends at byte 1,018 or earlier, so
the last five bytes are literals. The minimum match is 4 bytes.

Decisions
---------

As soon as the bytes of the closed sequences and the literals already certain
pass 768, the rest of the granule is skipped: the hash stage jumps to the last
chunk, the packer drops the remaining sequences, and the 1,024 input bytes are
copied into the output buffer. The result is ``FmtRaw`` with length 1,024.

While the lines are loaded the engine checks whether every byte is zero and
whether bytes 0 to 1,018 are equal. Such a granule is reported as ``FmtZero``
(length 0) or ``FmtTrivial`` (length 14), whatever the encoder produced. On the
insert port ``triv`` holds the fill byte in bits 7:0 and byte 1019 + i of the
granule in tail bits 8i + 7 to 8i, the order of the trivial block in the table
entry. These results use no output
buffer and are never released.

Output buffers
--------------

Each engine has two output buffers of 16 words of 64 bytes, in one 1R1W RAM. A
buffer is handed to the tag unit with its insert and is kept until released,
while the engine goes on with the next granule in the other buffer. A read
through ``obuf_rd_i`` addresses the oldest unreleased buffer of the engine named
in the request. Word ``w`` holds bytes ``64*w`` to ``64*w+63`` of the stored
block, and bytes past the length read as zero. ``release_valid_i`` frees the
oldest unreleased buffer of ``release_eng_i``. Only inserts of ``FmtLz4`` and
``FmtRaw`` may be released.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in, out, in
     - Write-back job (``jg_wb_job_t``), ready from a flop
   * - ``gbuf_rd_valid_o``, ``gbuf_rd_ready_i``, ``gbuf_rd_o``
     - out, in, out
     - Line read with entry, line and engine
   * - ``gbuf_rd_rsp_valid_i``, ``gbuf_rd_rsp_i``
     - in
     - Line data, no backpressure, in request order for each engine, 2 or more cycles after the request
   * - ``ins_valid_o``, ``ins_ready_i``, ``ins_o``
     - out, in, out
     - Insert request (``jg_ins_req_t``), in job order
   * - ``obuf_rd_valid_i``, ``obuf_rd_ready_o``, ``obuf_rd_i``
     - in, out, in
     - Output-buffer word read, ready whenever the unit is out of reset
   * - ``obuf_rsp_valid_o``, ``obuf_rsp_data_o``
     - out
     - Read data, exactly three cycles after the request
   * - ``release_valid_i``, ``release_eng_i``
     - in
     - Release of the oldest unreleased output buffer of an engine
   * - ``cg_force_i``, ``clk_en_o``
     - in, out
     - Clock-gate override and the engine clock enables

No port accepts a transfer in reset or in the first cycle after it (the cycle
that ends with the first rising edge of ``clk_i`` at which ``rst_ni`` is high). A reset
drops every job in flight, every output buffer and every insert not yet taken.

Verification
------------

The unit testbench is in ``dv/cmp`` and runs under ``make test``, with one and
with two engines. It reads the shared corpus (``corpus_granules.hex`` in the
test cases) and adds its own cases: random prefixes around the 768-byte limit,
near-trivial granules, matches that run into the block end, and shapes that load
the packer (long closing literal runs, many short matches, alternating literal
and zero runs). A granule buffer model with random ready and read latency and an
insert sink with random ready and release delay surround the unit. The sink
takes inserts whenever its ready is high and reads and releases the output
buffers in the background.

Every LZ4 block is decoded by the lz4 library and by the testbench's own parser,
which also checks the end-of-block rules. RAW results are compared byte for
byte. Zero and trivial decisions and the copied fields are checked against the
job.

The cycles of a granule are the cycles from the previous insert of the same
engine to its own insert. A granule counts only when its job had been offered
before that previous insert, so the engine had a job waiting.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``cmp_backpressure``
     - every granule with random job kinds, latencies and backpressure, then the clock enables low when idle and high when forced
   * - ``cmp_rate``
     - every granule at most 128 cycles, with jobs back to back and every port ready, over the corpus in order, each class on its own, backwards and shuffled
   * - ``cmp_ratio``
     - stored bytes over the library's, at most 1.10
   * - ``cmp_raw_bound``
     - no granule stored RAW where the library needs fewer than 698 bytes (768 / 1.10)
   * - ``cmp_reset``
     - reset with jobs, reads and inserts in flight, no port active in reset, a job in the first cycle after it, then traffic
   * - ``cmp_stalls``
     - slow line reads under a raw copy, and inserts held off until finished granules wait in the engines

Cover points
~~~~~~~~~~~~

The cover properties sit at the end of the module that holds their signals.
All are hit by the tests above.

.. list-table::
   :header-rows: 1

   * - Cover property
     - Module
     - Test plan cover point
   * - ``cp_result_lz4``, ``cp_result_raw``
     - ``jg_cmp_pack``
     - every corpus class
   * - ``cp_raw_decision``, ``cp_raw_after_sequences``, ``cp_skip_to_last``
     - ``jg_cmp_sel``, ``jg_cmp_pack``, ``jg_cmp_eng``
     - RAW above 768 bytes
   * - ``cp_lz4_near_limit``
     - ``jg_cmp_pack``
     - LZ4 close to 768 bytes
   * - ``cp_result_zero``, ``cp_result_trivial``, ``cp_pass_zero``, ``cp_pass_trivial``
     - ``jg_cmp_pack``, ``jg_cmp``
     - TRIVIAL and ZERO decisions
   * - ``cp_long_match_to_end``
     - ``jg_cmp_sel``
     - end-of-block rules
   * - ``cp_raw_write_stall``, ``cp_finish_stall``, ``cp_no_free_buffer``
     - ``jg_cmp_pack``
     - stalls of the packer
   * - ``cp_record_merge``, ``cp_record_full``, ``cp_four_sequences``, ``cp_hash_credit_stall``
     - ``jg_cmp_sel``, ``jg_cmp_pack_piece``, ``jg_cmp_eng``
     - packer under load
   * - ``cp_insert_stall``, ``cp_insert_held``, ``cp_insert_order_wait``, ``cp_engine_busy``
     - ``jg_cmp``, ``jg_cmp_eng``
     - insert and job port stalls

Measured results
----------------

Seed 1, in the simulator (``make sim SUITE=cmp_e2`` and ``SUITE=cmp_e1``):

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - One engine
     - Two engines
   * - Cycles per granule per engine, worst granule
     - 128 or less
     - 128 (none of 919 granules over 128)
     - 128 (none of 906 granules over 128)
   * - Stored bytes over the library's (corpus and the testbench's cases)
     - 1.10 or less
     - 1.019
     - 1.019
   * - Granules stored RAW where the library needs fewer than 698 bytes
     - none
     - 0
     - 0

At the top level the corpus alone is stored at 1.023 times the library's
(``make sim SUITE=top_full TEST=uc2_corpus``).

Synthesis of the unit with two engines at the slow corner, before repair
(``make synth SYN_TOP=jg_cmp``). The select stage registers its choice before
the sequence lengths and fetches the bytes at the open match's offset through a
one-hot word register. The second column is the same run with the clock period
set to 2,400 ps in a copy of the constraints, which shows the margin that the
unit has at 2.5 ns. Both runs were made before the shared skid buffer and FIFO
took their present ready logic, which is the only part of the encoder's RTL
that differs.

.. list-table::
   :header-rows: 1

   * - Figure
     - Period 2,500 ps
     - Period 2,400 ps
   * - Cells
     - 484,373
     - 490,447
   * - Registers
     - 64,604
     - 64,604
   * - Area
     - 79,146 µm²
     - 79,452 µm²
   * - Worst setup slack, ideal clock
     - +227 ps (count, from the sequences to the byte sums)
     - +101 ps (count, from the sequences to the byte sums)
   * - Slack on the synthesis estimate of the layout
     - 5 ps
     - 11 ps

At 2,500 ps the select stage's worst path (from the open match's word back to
its own register) has 283 ps to spare, and the packer's 329 ps. At 2,400 ps the
select stage's paths are no longer among the 200 worst endpoints. The worst
paths there are the byte sums of the count stage (+101 ps) and the packer's
staging register (+111 ps). Every path of the unit therefore meets 2.5 ns with
about 200 ps to spare. In the full-size build (``make synth``), which holds
the present RTL with two engines, the encoder's worst path before repair lies
in the packer. Its slack is given in the implementation document (Repaired
RTL).

Synthesis trades the time that a path has to spare for area until its own
estimate of the layout just meets the clock, so the slack before repair at the
target period does not show the depth of the logic, and it moves by up to about
200 ps from run to run.

The unit is laid out with one engine through the wrapper ``jg_cmp_layout``
(``make pnr-jg_cmp_layout``), from the same layout settings and constraints as
the other units. In the synthesis step of the layout the worst path before
repair runs from the piece length into the packer's staging register, with
+181 ps. The layout figures of the unit are in the implementation document
(Repaired RTL). That layout (at ``4b50ea0``) also has the following figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Hold buffers
     - 5,444
   * - Design area, utilization
     - 44,924 µm², 45 %

The worst setup path at the slow corner runs from ``rst_ni`` into the enable
latch of the engine clock gate. It meets setup by borrowing 106 ps from the
latch's transparent phase, so the timer reports no slack to spare on it.

Known limitations
-----------------

* A granule that is not cut short by the raw decision needs exactly 128 cycles
  in the hash stage, so an engine has no margin on such granules.
* The packer handles two sequences per cycle, or four when the last two are
  bare matches, and 32 literals per cycle. A granule of more than about 250
  sequences, few of them bare, would need more than 128 packer cycles. None of
  the corpus or testbench granules comes near.
* The insert hold adds up to 48 cycles to the write-back of a granule whose
  packer finished early.
* The input buffers are flops (16,384 per engine) because the hash, walk, select
  and pack stages read them at unaligned offsets in the same cycle.
* The layout with one engine meets setup at the slow corner with no slack to
  spare on the path into the enable latch of the engine clock gate (see
  Measured results). Two engines are not laid out.
