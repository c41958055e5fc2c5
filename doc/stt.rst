jg_stt: translation-table cache
===============================

Design
------

jg_stt caches the in-DRAM translation table for the tag unit. It holds
``Cfg.SttSets`` sets of ``Cfg.SttWays`` lines (512 by 4 in the full build), and
each 64-byte line holds the four 16-byte entries of four consecutive granules.
Entry g lives at DRAM address ``{STT_BASE, 31'b0} + 16*g``, and its line at that
address with the low six bits cleared. The set is line number bits
``SetW-1:0``, and the rest of the line number is the tag. The cache is
write-back with a dirty bit per entry.

.. list-table:: Modules
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``jg_stt``
     - entry arrays, DRAM request, fill, write-data and response queues, status
   * - ``jg_stt_lookup``
     - stage 0 pick, stages 1 and 2, the tag array with its write forwarding,
       victim choice and the stage 2 decisions
   * - ``jg_stt_out``
     - stages 3 and 4, queue credits, the write line queue and the lines to mark
       dirty again
   * - ``jg_stt_maint``
     - maintenance sequencing
   * - ``jg_stt_mshr``
     - miss table and parked requests

The park entry and the stage 3 output types are in ``jg_stt_pkg``.

.. list-table:: Storage
   :header-rows: 1
   :widths: 25 75

   * - array
     - organization
   * - tags
     - ``jg_ram_1r1w`` of one row per set: valid, tag and four dirty bits for
       each way
   * - entries
     - four ``jg_ram_1rw`` of 128 bits, one per entry position, addressed by
       set and way, so an entry write needs no read of the line
   * - miss table
     - ``Cfg.SttMissMax + 2`` line misses (MSHRs) and 16 parked requests in flops
   * - write lines
     - the line of each of up to 16 line writes waiting for their B response,
       in flops

Pipeline
--------

Every operation passes one in-order pipeline. Stage 0 picks one operation and
reads the tag row, stage 2 compares the tags and decides, and stages 3 and 4
carry the entry read data out as a response or as a line write. The pipeline
never stalls. Stage 0 issues an operation only when every resource it may take
later is free for all operations in stages 0 to 2: an MSHR and a park entry for
a request, a response slot for a read, and room in the DRAM request queue and
write-data queue for anything that may write a line.

Stage 0 takes, in this order: a line to mark dirty again after a write error,
a fill ready to install, a parked request to replay, a maintenance step, and a
new request. An install is followed by an empty slot, because the installed
line is written into the entry arrays in stage 3.

The tag row read in stage 0 does not see the rows written by the two operations
ahead of it. Stage 2 therefore takes the row from the two most recent tag writes
when their set matches.

Reads and writes
----------------

In stage 2 a request first looks for an active MSHR of its line. If there is
one, the request is parked behind it. Otherwise a hit reads the entry (a read)
or writes it and sets its dirty bit (a write). A miss allocates an MSHR, parks
the request and queues a one-beat read of the line. A read response leaves
stage 4 two cycles after the hit and carries the request id and granule.
Responses of different ids can return in any order.

Parked requests form one list per MSHR in arrival order. Fills return in request
order and go through the pipeline as installs. The install takes a free way, or
else the next way in round-robin order. A way whose line still has parked
requests is never chosen, so every replay hits. When every way of the set is
held that way, the install is retried later. A dirty victim is read in stage 2
and written to DRAM ahead of any later read of the same line, because all line
reads and writes leave through one queue in program order. Once the line is in,
the parked requests of that MSHR are replayed in order, and the MSHR is freed
when its last replay passes stage 2. Requests to the line that arrive before
then are parked too, so every operation on one line takes effect in arrival
order and a read sees every earlier write.

Line read errors
----------------

A fill with an error response is not installed. The first time, the line is
read again under the same MSHR, and the parked requests wait for the second
fill. If that fill fails too, every read parked on it is answered with ``err``
set, and ``err_o`` reports ErrSttRead with the line address. This one event
also stands for the writes parked on the line, which are lost, because a line
is installed only whole and the other three entries are unknown. The MSHR is
freed after its replays, so the next access to the line reads it from DRAM
again.

Line write errors
-----------------

The line of every line write is queued until its B response. B responses of
the table class return in order, so the head of that queue names the line of
each response. The DRAM master reports the error as ErrDramWrite. On an error
the line is queued again, and a stage 0 operation sets all four dirty bits of
the line if it is still cached, so the next UnitFlush or eviction writes it
again. Stage 0 starts an operation that may write a line only while at most
13 line writes are waiting, so the queue of 16 cannot overflow.

A write error on a victim leaves nothing to retry, because its way already
holds the new line. Its data is lost, with the ErrDramWrite event as the only
record.

Maintenance
-----------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - step
     - action
   * - UnitFlush
     - waits until every MSHR active at the start, or allocated by a request
       that was already in the pipeline, has been freed, so writes accepted
       before the step are in the cache, then visits every set once and
       writes each dirty line to DRAM, and finally waits for every line write to
       get its B response. If a line write failed during the step, every set
       is visited once more. After that second pass the step ends even if a
       write failed again, and the failed lines stay dirty
   * - UnitDrop
     - holds new requests, waits until no miss is outstanding, and clears every
       tag row without writing anything
   * - UnitZero
     - writes a zero line at the line address of the given granule without
       reading it, invalidates a cached copy and waits for the B response
   * - UnitSpill
     - not used by this unit, and acknowledged at once

``mnt_done_o`` pulses for one cycle when the step ends. Requests other than
those held by UnitDrop continue during every step.

Limits
------

* A write whose fill fails twice is dropped, as described above.
* A victim whose write fails is lost.
* A line that is evicted clean between its failed write and the B response is
  not written again.
* UnitFlush takes about three cycles per set plus one pass per dirty line, and
  twice that after a write error.

Verification
------------

The unit testbench runs the pressure build (8 sets) against a flat model of the
table and an in-order DRAM model with random latency and random backpressure.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - checks
   * - stt_random
     - 6,000 reads and writes over 64 lines, each read against the model
   * - stt_flush_image
     - after UnitFlush the DRAM image equals the model for every entry
   * - stt_drop_refetch
     - after UnitDrop every granule reads back from DRAM
   * - stt_flush_race
     - writes that miss, with UnitFlush requested while the last one is still
       in the pipeline, all reach DRAM
   * - stt_zero
     - UnitZero leaves a zero line in DRAM and in the cache
   * - stt_read_error
     - three reads on a failing line get ``err``, one ErrSttRead event with the
       line address, then a retry succeeds
   * - stt_fill_retry
     - a line read fails once, and the write and two reads parked on it take
       effect with no error event
   * - stt_write_lost
     - a line read fails twice, the parked read gets ``err``, one ErrSttRead
       event with the line address, and the parked write is lost
   * - stt_write_retry
     - a line write fails once during UnitFlush, and the step writes the line
       exactly twice and leaves it in DRAM
   * - stt_write_give_up
     - a line whose every write fails is written exactly twice by UnitFlush,
       which then ends, and the next UnitFlush writes it
   * - stt_reset_traffic
     - reset in the middle of traffic, then a read
