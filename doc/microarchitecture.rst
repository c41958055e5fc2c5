Microarchitecture
=================

The block is built from eleven units around one shared package, ``jg_pkg``. The package holds the configuration struct ``jg_cfg_t``, the stored formats and every struct that passes between units. Every unit takes ``parameter jg_cfg_t Cfg`` and its request and response structs as type parameters. ``jg_top`` instantiates the units and connects them by name. The shipped build is ``JgCfgFull``. ``JgCfgLayout`` has a smaller tag store and sub-block array for layout, and ``JgCfgSmall`` is a pressure build for tests in which evictions are frequent. All three have two DRAM channels (``DramChannels`` of 2), each with an AXI4 master of its own. ``JgCfgFullOneChannel`` is the full size with one channel, kept for the bandwidth comparison of the two builds and for one seed of random traffic.

.. code-block:: text

                 AXI4 slave                                        AXI4 masters
   host ───────► jg_host_trk ──rd/wr──► jg_gbuf ──fill──► jg_tag ──gather/scatter──► jg_mem ═══► DRAM ch 0, 1
                 (slots, hazards)       (32 entries)  ◄──  (tags,   ──stt──► jg_stt ──►  ▲
                                          │   ▲  ▲          chains) ──sectors─► jg_sec ──┘
                                   write-back  │ lines        │  ▲
                                          ▼   │  │          jobs  inserts
                                        jg_cmp ┘ jg_dcmp ◄────┘  │
                                          └──────────────────────┘
                 jg_sba (sub-blocks) serves jg_dcmp, jg_mem and jg_tag.  jg_gen ranks tags.
                 APB3 ───► jg_ctl: registers, maintenance sequencing, interrupt, statistics.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - unit
     - function
   * - ``jg_host_trk``
     - AXI4 slave with single-beat bursts, 64 read entries with a 64-B response slot each, 32-entry write queue, line hazards, per-ID R order, B in AW order, SLVERR for illegal requests and while disabled
   * - ``jg_gbuf``
     - 32-entry uncompressed granule buffer: granule CAM, banked data RAM, line valid and host-written bits, fills, write merging, LRU, ``DIRTY_MAX`` of 24, write-back dispatch, trivial expander, zero and trivial detection
   * - ``jg_tag``
     - compressed-cache tag store: match and payload arrays, hashed sets with overflow chains, fill and insert sequencing, sub-block allocation, victim eviction to DRAM
   * - ``jg_gen``
     - generational replacement state in flops, sweeps, victim scanner and victim pool
   * - ``jg_stt``
     - table cache of 2,048 lines of four entries, 4-way, write-back, non-blocking
   * - ``jg_sba``
     - 1 MB sub-block array in eight bank groups and the free sub-block pool
   * - ``jg_dcmp``
     - four LZ4 decoders at 16 B per cycle and the RAW copy path
   * - ``jg_cmp``
     - two LZ4 encoders at 8 B per cycle and the write-back dispatch
   * - ``jg_sec``
     - sector allocation, free pools, DRAM free-list stack, claims and watermarks
   * - ``jg_mem``
     - one AXI4 master per DRAM channel, channel map, per-class queues, sector gather and scatter, sector hazards and outstanding limits per channel, completions in order for every client
   * - ``jg_ctl``
     - APB3 registers, interrupt, statistics with DRAM beats per channel, maintenance sequencing, clock-enable status

Interfaces between units
------------------------

Every channel is valid/ready unless it is listed as having no backpressure. A payload is stable while valid is high and ready is low. Channels with no backpressure are valid pulses that the receiver must take.

Unit boundary
~~~~~~~~~~~~~

Every signal that one unit sends to another is driven directly by a flop: a register, the output register of a RAM wrapper, the registered flag of a FIFO, or the output of a ``jg_skid``. No logic stands between that flop and the port, so a path from one unit into another has logic on the receiving side only and never spans two units. A ready that depends on the receiver's state is registered too. The usual form is a ``jg_skid`` at the receiving end, whose ``in_ready_o`` comes from a flop. The one gate allowed between that flop and the port is an AND with ``rst_ni`` on a ready (``jg_skid``, ``jg_fifo`` and the sub-block pool's return ready), which holds every ready low in reset and lets it rise with the synchronous release, so a transfer in the first cycle after reset is taken. Latency figures in the unit documents count these boundary registers. The rule applies between units and does not cover the block's own ports, whose timing is set by the input and output delays of the constraints.

Host tracker and buffer
~~~~~~~~~~~~~~~~~~~~~~~

The tracker issues a read (``jg_rd_req_t``) only when no older write to the same line is still without its write response. It issues writes (``jg_wr_req_t``) in AW order, each only when every older read of the same line has received its read response. The buffer answers every read exactly once with the line or an error (``jg_rd_rsp_t``), in any order, and every write exactly once (``jg_wr_rsp_t``, no backpressure) once the write is in the buffer, its claim has been taken and it can no longer be lost. A write that waits for a claim does not stop later writes to granules that are already dirty, so write responses can return out of AW order. The tracker restores AW order on B. The tracker also marks on ``rd_head``, one bit per tracker slot, the reads that are next in their ID order among those the buffer has not answered, and the buffer issues such reads first among those ready. The mark only orders the buffer's work and has no handshake.

Fills
~~~~~

The buffer sends one fill request (``jg_fill_req_t``) for an entry and gets exactly one fill response (``jg_fill_rsp_t``). For FillZero and FillTrivial the buffer expands the lines itself. For a decoded granule the decoder writes every line of the entry on the line channel (``jg_line_wr_t``) before the tag unit sends FillDecoded. FillError means the fill failed. The buffer never overwrites a host-written line with filled data. No granule has a fill and an insert in flight at once, because the buffer keeps an entry from its write-back until the insert is done.

Write-back and insert
~~~~~~~~~~~~~~~~~~~~~

The buffer sends a write-back job (``jg_wb_job_t``) for an entry whose 16 lines are valid. Zero and trivial jobs pass through ``jg_cmp`` straight to the insert channel. Other jobs go to an encoder, which reads the entry's lines (``jg_gbuf_rd_req_t``, responses with no backpressure) and sends an insert (``jg_ins_req_t``). The tag unit reads the encoder's output buffer (``jg_obuf_rd_req_t``, responses in order with no backpressure), writes the sub-blocks, releases the output buffer for LZ4 and RAW inserts, and sends ``jg_ins_done_t`` to the buffer. Only then does the entry leave its write-back state. An entry in write-back can be read and written, but it is not dropped, zeroed or written back again until the insert is done.

Each job carries the claim of the dirty entry. An insert into an absent or clean tag makes the tag dirty and moves the claim to it. An insert into a dirty tag releases the claim (``claim_rel`` pulse to ``jg_sec``). An insert with the poison bit makes the tag poisoned.

Decode jobs
~~~~~~~~~~~

The tag unit marks a tag busy and sends a decode job (``jg_dcmp_job_t``). The decoder reads the sub-blocks (64 B per read, responses in request order with no backpressure), writes the lines in order, and sends done with an error flag. The tag unit then clears busy and answers the fill.

Table cache
~~~~~~~~~~~

A read (``SttRead``) gets exactly one response with its ``id``. Responses to different ids may return in any order. A write (``SttWrite``) gets no response, and a later read of the same granule returns the written entry. Maintenance: UnitFlush writes every dirty line to DRAM, UnitDrop drops every line without writing, and UnitZero writes a zero line for the four granules of the given granule's line directly to DRAM and drops any cached copy.

Transfers
~~~~~~~~~

A gather (``jg_xfer_req_t``) reads ``beats`` beats from the sectors and writes beat b into sub-block ``ptr[b/2]``, half ``b%2``. Beat b comes from sector ``sector[b/4]``, offset ``64*(b%4)``. Its done (no backpressure) follows the last sub-block write, with ``err`` set when any beat had an error response. A scatter does the reverse, and its done follows the last B response. The tag unit matches dones to its jobs by order, so gathers complete in the order in which they were accepted, and so do scatters, each done with its own job's ``err``. A job that finishes on one channel ahead of an older job on the other waits for it.

DRAM channels
~~~~~~~~~~~~~

Every unit other than ``jg_mem`` works on global 36-bit DRAM addresses: the table base, the data region, sector pointers, free-list words and error addresses. ``jg_mem`` alone maps each sector to its channel and local address by the address map of the interface specification (DRAM port), and no sector spans two channels. Table-line requests of ``jg_stt`` and list-sector requests of ``jg_sec`` get their read data and write responses in request order, although the two channels answer independently. ``jg_mem`` reports one read and one write beat bit per channel to ``jg_ctl``, and its ``busy`` covers both channels.

Sectors and claims
~~~~~~~~~~~~~~~~~~

``jg_sec`` offers one free sector at a time on the alloc channel, and takes returned sectors on the free channel. The buffer takes a claim with a valid/ready handshake, which ``jg_sec`` refuses while ``available - 4 < WM_CRIT``. Each ``claim_rel`` pulse releases one claim. ``demand`` is high while a claim is refused. The buffer then writes back dirty entries, least recently used first, and the tag unit evicts dirty tags to DRAM, oldest first.

Replacement
~~~~~~~~~~~

The tag unit reports allocation, hit, drop and changes of busy and dirty for each tag index on two event channels with no backpressure, and counts lookups on ``lookup``. ``jg_gen`` offers victims from its pool, each a tag that was valid, not busy and not referenced when it entered the pool, and removes a tag from the pool when it is hit, dropped or made busy. ``vic_need`` asks for a sweep when the pool is empty and a tag or sub-blocks are needed.

Maintenance
~~~~~~~~~~~

``jg_ctl`` runs each command as a sequence of unit steps (``jg_mnt_req_t``), each acknowledged by a ``mnt_done`` pulse:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - command
     - steps
   * - FLUSH
     - buffer UnitFlush (write back every entry dirty at the start and wait for its insert), tag UnitFlush (write every dirty tag to DRAM), table UnitFlush, sectors UnitSpill
   * - INVALIDATE
     - hold the tracker, wait until every outstanding read is done or ordered behind a write that is still unanswered (such reads stay parked until the hold is released), and until every outstanding write is done or one write is held on sectors (the writes still unanswered then complete after the command), then the FLUSH steps, then buffer UnitDrop, tag UnitDrop, sub-block pool reset, table UnitDrop, release the hold
   * - ZERO
     - for each granule: buffer UnitZero (wait for the entry's fill or write-back, drop it, release its claim if dirty), then tag UnitZero (hold the table reads of fills of the granule, wait until the tag is not busy, drop it, free its sub-blocks, release its claim if dirty, read the table entry, write it ZERO, return its sectors), then buffer UnitZero again. Between the two buffer steps the buffer requests no fill of the granule
   * - FORMAT
     - hold and drain as for INVALIDATE, buffer UnitDrop, tag UnitDrop, sub-block pool reset, table UnitDrop, sectors UnitDrop (reset the allocator and the claims), then table UnitZero for each table line of the range, release the hold

Read latency
------------

A read that misses in the buffer and hits in the compressed cache passes every unit of the fill path once. The table gives the cycles of each step for the last read of ``lat_cache_hit``, of line 15 of a granule two hops down its set's chain, read from the unit ports in the simulator. The steps add up to 95 cycles from the AR handshake to the R handshake. Each chain hop adds 2 cycles in the tag unit, so the same read of a home hit takes 91 cycles, and ``lat_cache_hit`` reports 99 cycles for its worst set member. A read of line 0 is answered only once the decoder has accepted the block, after the check of its last sequence, so it gains less than the copy of the other 15 lines. The cycle counts of the table were measured before the DRAM side became two channels, and a compressed-cache hit does not reach the DRAM master.

.. list-table::
   :header-rows: 1
   :widths: 16 60 12

   * - unit
     - step
     - cycles
   * - ``jg_host_trk``
     - AR handshake to the buffer request
     - 2
   * - ``jg_gbuf``
     - lookup, miss, victim and allocation, fill request register
     - 3
   * - ``jg_tag``
     - fill slot, lookup with two chain hops, payload read, decode job
     - 12
   * - ``jg_dcmp``
     - dispatch to an engine and the first sub-block read
     - 1
   * - ``jg_sba``
     - first sub-block read to its data
     - 4
   * - ``jg_dcmp``
     - first data to line 0 at the buffer: scan, check, copy, line queue, line slice
     - 9
   * - ``jg_dcmp``
     - lines 1 to 15, one per 4 cycles at 16 B per cycle
     - 60
   * - ``jg_gbuf``
     - line 15 into the fill stage, stored and passed to the waiting read, response queue
     - 3
   * - ``jg_host_trk``
     - buffer response to the R beat
     - 1

With 64 reads in flight the read streaming rate is 64 divided by the mean read latency, so 0.75 beats per cycle needs a mean of at most 85 cycles. On many IDs the R beats leave as the lines are decoded, and the four engines bound the rate at one beat per cycle. The mean latency then depends on how evenly the engines are loaded.

On one ID the R beats leave in AR order, and the R channel catches up with the decoder on the last lines of each granule, which arrive one every 4 cycles. The AR of line 0 of a granule follows the R beat of line 0 of the granule four places earlier, so the rate follows the time from that AR to the R beat of line 15, and every cycle that a decoded line takes to reach the R channel costs rate. In ``bw_stream_one_id`` (one ID, seed 1) this time is 100 cycles on average, of which line 15 takes 90 to reach the buffer, and the mean read latency is 81 cycles. The decoder's accept makes the reads of a block's early lines ready at once, and these keep the buffer's read issue busy while the R channel waits for the last lines of an older granule. The buffer therefore passes every line of its oldest fill in progress straight from the fill stage to the read waiting on it, which answers it about 4 cycles after the buffer takes the line from the decoder.

The steps that serve the stream are the dispatch of each job to the engine that will finish first (see the decoder), the spread of each entry's lines over the banks of the buffer by entry, the parked read answered from the fill stage, the preference for the oldest fill, and the buffer's preference for the read next in its ID order (see the granule buffer). ``bw_stream`` reads all 16 lines of 64 compressible granules on 64 IDs and then of 64 others on one ID, and ``bw_stream_one_id`` reads 96 granules of six kinds, each line once in each of two passes:

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 18 18

   * - seed
     - ``bw_stream``, many IDs
     - ``bw_stream``, one ID
     - ``bw_stream_one_id``, one ID
     - ``bw_stream_one_id``, one ID, layout configuration
     - ``bw_stream_one_id``, many IDs
   * - 1
     - 0.925
     - 0.791
     - 0.769
     - 0.772
     - 0.901
   * - 2
     - 0.930
     - 0.788
     - 0.767
     - 0.775
     - 0.900
   * - 3
     - 0.919
     - 0.788
     - 0.767
     - 0.767
     - 0.900
   * - 4
     - 0.920
     - 0.791
     - 0.775
     - 0.778
     - 0.903
