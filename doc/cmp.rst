jg_cmp: LZ4 compression unit
============================

Design
------

jg_cmp takes write-back jobs from the granule buffer and returns one insert
request per job to the tag unit. Jobs of kind ``WbZero`` and ``WbTrivial`` need
no encoder and become inserts directly (format ``FmtZero`` with length 0, or
``FmtTrivial`` with length 14, with ``triv``, ``poison`` and ``claim`` copied).
Jobs of kind ``WbCompress`` go round robin to an encoder engine with a free
input buffer. There are ``Cfg.NumCmp`` engines, two in the full build, and the
dispatch works for any count from one to four.

Inserts leave the unit in job order, whichever engine finishes first, so two
write-backs of one granule can never reach the tag unit swapped.

Each engine runs on its own clock through ``jg_clk_gate``. The enable
(``clk_en_o``) is high while the engine holds a job, an insert not yet taken or
an output buffer not yet released, while a job or an output-buffer read is
addressed to it, in reset and in the cycle after it, and while ``cg_force_i`` is
high.

Engine pipeline
---------------

An engine reads the 16 lines of a granule into one of two 1-KB input buffers and
encodes it as the lines arrive. The granule stays in its input buffer until the
block is complete. With two input buffers the load of the next granule overlaps
the encoding of the current one, and the encoder handles one 8-byte chunk per
cycle, so a granule takes 128 cycles when the reads and the insert port keep up.

The match search follows the parallel LZSS compressor described in *A
Compressed Memory Hierarchy using an Indirect Index Cache*, section 3.2: the
work per input byte is done by parallel hardware, eight byte positions per
cycle. The pipeline has the following stages.

1. Hash. Every position of the chunk is hashed from its next 4 bytes. The hash
   table has 16 banks of 64 entries, each entry holding a position and the 8
   bytes that follow it. The lowest position that maps to a bank reads it, and
   positions with the same hash share the result. The highest position that
   maps to a bank writes it. Any other position gets no table candidate and is
   not entered.
2. Compare. Each position compares its next 8 bytes with the table entry and
   with every earlier position of the same chunk, and keeps the longest match
   (the nearest on a tie). A flop bitmap marks the entries written in the
   current granule and is cleared by the first chunk, so the table itself is
   never cleared and stale entries are never used.
3. Select. Matches are taken greedily in position order, up to two new matches
   per chunk. A match of 8 bytes or more stays open and is extended 8 bytes per
   cycle by comparing the input with the bytes at its offset.
4. Count. The bytes of the block are counted as sequences close, and the raw
   decision is taken (below). While the record queue is full, the sequences of
   the next chunk are merged into the waiting record.
5. Pack. Each cycle one sequence with up to 16 literals is packed, followed by
   the next sequence of the record when it has 8 literals or fewer. The packed
   bytes are registered and then appended to a staging register, which writes
   the output buffer one 64-byte word at a time.

The end-of-block rules of the LZ4 block format are applied in the select stage.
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
(length 0) or ``FmtTrivial`` (length 14, ``triv`` holding the fill byte and the
5 tail bytes), whatever the encoder produced. These results use no output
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
     - Write-back job (``jg_wb_job_t``)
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
     - Read data, exactly two cycles after the request
   * - ``release_valid_i``, ``release_eng_i``
     - in
     - Release of the oldest unreleased output buffer of an engine
   * - ``cg_force_i``, ``clk_en_o``
     - in, out
     - Clock-gate override and the engine clock enables

No port accepts a transfer in reset or in the first cycle after it. A reset
drops every job in flight, every output buffer and every insert not yet taken.

Verification
------------

The unit testbench is in ``dv/cmp`` and runs under ``make test``, with one and
with two engines. It reads the shared corpus (``corpus_granules.hex`` in the
test cases) and adds its own edge cases: random prefixes around the 768-byte
limit, near-trivial granules, and matches that run into the block end. A granule
buffer model with random ready and read latency and an insert sink with random
ready and release delay surround the unit.

Every LZ4 block is decoded by the lz4 library and by the testbench's own parser,
which also checks the end-of-block rules. RAW results are compared byte for
byte. Zero and trivial decisions and the copied fields are checked against the
job.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``cmp_backpressure``
     - every granule with random job kinds, latencies and backpressure, then the clock enables low when idle and high when forced
   * - ``cmp_rate``
     - cycles per granule per engine over the corpus, back to back, at most 128
   * - ``cmp_ratio``
     - stored bytes over the library's, at most 1.10
   * - ``cmp_raw_bound``
     - no granule stored RAW where the library needs fewer than 698 bytes (768 / 1.10)
   * - ``cmp_reset``
     - reset with jobs, reads and inserts in flight, no port active in reset, a job in the first cycle after it, then traffic

Measured results
----------------

Fixed seeds 1 to 5, each giving the same figures, in both simulators:

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - One engine
     - Two engines
   * - Cycles per granule per engine, back to back
     - 128 or less
     - 121.3
     - 121.9
   * - Stored bytes over the library's
     - 1.10 or less
     - 1.021
     - 1.021
   * - Granules stored RAW where the library needs fewer than 698 bytes
     - none
     - 0
     - 0

By class, with two engines:

.. list-table::
   :header-rows: 1

   * - Class
     - Stored bytes
     - Library bytes
     - Cycles per granule per engine
   * - smallint
     - 29,696
     - 29,312
     - 121.4
   * - pointer
     - 19,131
     - 17,999
     - 130.2
   * - text
     - 32,768
     - 31,723
     - 128.1
   * - float
     - 31,105
     - 30,588
     - 116.6
   * - limit
     - 11,515
     - 11,524
     - 130.4

The per-class rate includes about 24 cycles of pipeline fill in each run, which
weighs on the short runs. Granules that are not cut short by the raw decision
take 128 to 129 cycles each.

Known limitations
-----------------

* A granule that is not cut short by the raw decision needs exactly 128 cycles
  in the hash stage, so an engine has no margin on such granules. The target is
  met on the corpus because RAW granules end early.
* Pointer granules are stored about 6% larger than by the library.
* The input buffers are flops (16,384 per engine) because the hash, select and
  pack stages read them at unaligned offsets in the same cycle. Synthesis of the
  two-engine unit at the slow corner gives about 404,000 cells, 48,000 of them
  registers, and 152 register-file macros, and meets 2.5 ns with about 30 ps to
  spare before layout.
