jg_host_trk: host tracker
=========================

Design
------

jg_host_trk is the AXI4 slave of the host port. It accepts single-beat 64-byte
reads and writes, tracks up to ``Cfg.RdOutstanding`` reads (64) and
``Cfg.WrOutstanding`` writes (32), issues them to the granule buffer in an order
that respects the line hazards, and returns R beats in per-ID order and B
responses in AW order. The unit is split into the address stages
(``jg_host_trk``), the read tracker (``jg_host_trk_rd``) and the write queue
(``jg_host_trk_wr``).

Every accepted AR and AW is registered once and allocated into its tracker in
the next cycle. Both address channels pass through the same one-cycle stage, so
an AR and an AW accepted in the same cycle reach allocation together, and the
read is then recorded as the older of the two. ``s_arready`` and ``s_awready``
are high while a free entry is certain for the request in the address stage,
``hold_i`` is low and reset has been released for at least one cycle.

A read entry is freed when its last beat enters the R pipeline and a write entry
when its B is loaded, before the host has taken either answer. Two counters
therefore hold the reads and writes that have been accepted and not yet
answered, counted up at the AR or AW handshake and down at the handshake of the
last R beat or of the B. ``s_arready`` is also low while the read count equals
``Cfg.RdOutstanding``, and ``s_awready`` while the write count equals
``Cfg.WrOutstanding``, so the host never has more requests outstanding than
these limits.

Reads
-----

A read entry holds the ID, the line address (host address bits 36:6), the burst
length and these links, which are set at allocation by comparing the new request
with every entry in parallel:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - link
     - meaning
   * - previous read
     - the youngest older read of the same ID, found through a per-ID tail bit.
       The entry may not send R beats until that read has sent its last beat.
   * - write wait
     - the youngest older write to the same line that is not yet cleared (see
       Writes). The read is not issued to the buffer until that write clears.
   * - blocked write
     - the oldest younger write to the same line, set when that write is
       allocated. The write queue does not issue it until this read has its
       buffer response.

Reads with no wait are picked round robin and registered into ``rd_req_o``. A
read allocated with no wait can be picked in its allocation cycle, so the buffer
request is valid two cycles after the AR handshake.

Each read owns a 64-byte response slot in a ``jg_ram_1r1w`` of 64 lines. A
buffer response that is next in its ID order is written straight into the
four-beat R queue when no slot read is in flight, which puts the beat on R one
cycle after the response. Other responses go to the slot. Entries whose
previous read is done and whose response has arrived are picked round robin, one
beat per cycle, and read from the slot through the two-cycle RAM pipeline into
the R queue. Slot reads are started only while the R queue has room for every
beat in flight, so ``rd_rsp_ready_o`` is always high. A multi-beat SLVERR read
holds the scheduler until its last beat, so beats of different reads are never
interleaved. The entry is freed when its last beat enters the pipeline.

Writes
------

Writes form a circular queue in AW order with separate head (B), issue and tail
pointers. W beats wait in a four-entry FIFO, so W may arrive before, with or
after its AW. The entry at the issue pointer is sent to the buffer with the W
beat at the head of the FIFO when no read blocks it. The buffer may answer
writes in any order, including two writes to one line. A write therefore counts
as cleared only when it has its response and the previous write to its line
(linked at allocation through a per-line tail bit) has cleared. Reads wait for
this clear, so a read never overtakes any older write to its line. B for the
head entry is sent once it has cleared.

Error responses
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - request
     - handling
   * - ``len`` other than 0 or ``size`` other than 6
     - never reaches the buffer. A read returns ``len`` + 1 beats of zero data with
       SLVERR and ``rlast`` on the last. A write drains ``len`` + 1 W beats and
       returns one SLVERR B.
   * - ``enable_i`` low at the address handshake
     - as above, so no buffer state is touched
   * - buffer read response with ``err``
     - one beat of zero data with SLVERR
   * - buffer write response with ``err``
     - B with SLVERR

These requests keep their place in the per-ID R order and the AW order of B.
They do not block or wait for other requests.

Status
------

``rd_idle_o`` is high when no read is in the address stage, the tracker, the
slot pipeline or the R queue. ``wr_idle_o`` is high when no write is in the
address stage or the queue and no B is pending. ``stat_o.host_rd`` and
``stat_o.host_wr`` pulse one cycle after each accepted AR and AW, including
requests answered with SLVERR.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - path
     - cycles
   * - AR handshake to ``rd_req_valid_o``, unloaded
     - 2
   * - buffer response to ``s_rvalid_o``, next in ID order, unloaded
     - 1
   * - buffer response to ``s_rvalid_o`` through the slot
     - 3 or more
   * - R beats and B responses per cycle, sustained
     - 1

Synthesis of the unit alone at the slow corner, with the slot RAM macro as a
black box, meets 2.5 ns by the layout estimate with about 50 ps to spare. The
longest path runs from the AR address stage through the write-queue line compare
and the issue arbiter into ``rd_req_o``. The unit has about 57,000 cells, 12,400
of them registers.

Verification
------------

The unit testbench drives both address channels, W, R and B with random
backpressure against a model of the granule buffer that answers reads and
writes out of order after a random latency. The model fails a read of a line
that has a write in flight, and a write of a line that has a read in flight. The
scoreboard computes each read from every write whose AW handshake came before
the AR handshake, and checks per-ID R order and AW order of B. In every cycle it
also checks that no more than 64 reads and 32 writes are accepted and not yet
answered.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - content
   * - ``random``
     - mixed traffic on 8 lines and 4 IDs, with malformed requests and buffer
       errors
   * - ``random_wide``
     - as ``random`` on 200 lines and 64 IDs with longer buffer latency
   * - ``disabled``
     - requests with ``enable_i`` low, none of which may reach the buffer
   * - ``same_cycle``
     - an AR and an AW to one line accepted together, then a third request
   * - ``late_w``
     - a write and a read of one line with W beats arriving late
   * - ``hold``
     - no request accepted while ``hold_i`` is high
   * - ``limits``
     - with R and B stalled, exactly ``Cfg.RdOutstanding`` reads and
       ``Cfg.WrOutstanding`` writes are accepted, and the rest after the stall
   * - ``reset``
     - reset under traffic, with an AR and an AW waiting in the first cycle after
       reset
   * - ``latency``
     - the unloaded latencies of the table above
   * - ``stream``
     - 2,000 reads on 16 IDs then 2,000 writes at full rate, at least 0.9 R beats
       and 0.9 B per cycle
   * - ``stream_one_id``
     - as ``stream`` with every read on one ID
