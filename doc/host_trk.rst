jg_host_trk: host tracker
=========================

Design
------

jg_host_trk is the AXI4 slave of the host port. It accepts single-beat 64-byte
reads and writes, tracks up to ``Cfg.RdOutstanding`` reads (64) and
``Cfg.WrOutstanding`` writes (32), issues them to the granule buffer in an order
that respects the line hazards, and returns R beats in per-ID order and B
responses in AW order. The unit is split into the address stages
(``jg_host_trk``), the read tracker (``jg_host_trk_rd``) with its buffer issue
(``jg_host_trk_issue``) and its R pick (``jg_host_trk_pick``), and the write
queue (``jg_host_trk_wr``).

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
   * - read ahead
     - the youngest older read of the same ID that waits for the same write,
       found through a per-entry tail bit. The read is not issued to the buffer
       before that read.

The links are taken from registered state. The same-ID link is found in the
allocation cycle. When the tail of the ID sends its last beat in that cycle, the
new entry is still linked and drops the link one cycle later. The write wait is
found in the cycle of the AR handshake, by comparing the new line with every
write entry as it will stand in the allocation cycle, a write allocated in that
cycle included. The result is registered, so the wait that gates the buffer
issue of the read comes from flops. A read linked to a write that clears in the
allocation cycle drops its wait one cycle later, on the write's cleared flag.
The read ahead is found in the allocation cycle from the registered write wait
and the write entries that the older reads wait for.

Reads with no write wait are issued in arrival order. Their entry numbers enter
a queue of ``Cfg.RdOutstanding`` places, and the head of the queue is registered
into ``rd_req_o``. A new read with no wait skips the queue when the queue is
empty and no other read is waiting to issue, so the buffer request is valid two
cycles after the AR handshake. Reads that waited for a write are picked round
robin once their write clears, ahead of the queue, so a stream of new reads
cannot hold them back. A new entry is allocated in the entry that sent its last
beat in the previous cycle, or else in the lowest entry that was free in that
cycle.

A write clears for all the reads that wait for it in the same cycle. The read
ahead link keeps those of one ID in AR order: a linked read is left out of the
round-robin pick until its read ahead has been taken into ``rd_req_o``. The
link is released from a register one cycle after that take, so each link in a
chain costs one cycle. A linked read that is otherwise ready still keeps the
queue and new reads waiting, because a younger read of its line that arrived
after the write cleared may be in the queue.

Reads of one ID and one line therefore reach the buffer in AR order, which is
what a ZERO between them requires (interface specification, Maintenance).
Where they wait for different writes, the younger one waits for a write that
cannot clear before the older read has its buffer response, because the older
read blocks the first write of its line behind it. For the same reason a read
that waited never passes an older read of its line in the queue. A read that
needs no write never passes an older read of its line that waited. While the
write of that read has not cleared, the new read waits for it as well, and once
it has cleared, the older read holds the queue and new reads. An older read
allocated in the cycle in which its write clears drops its wait one cycle
later, on the write's cleared flag, so it holds them already in that cycle. Reads of one ID to different lines may reach the buffer out of
AR order, and their R beats still leave in AR order.

The links cannot form a cycle of waits, because each points to an older
request: a read waits for an older write, a write for older reads and writes
of its line and for the writes ahead of it in AW order, and a linked read for
an older read behind the same write. That older read was ready no later than
the linked one, so the oldest read of a chain is always free to go.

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

``rd_head_o`` has one bit per entry and marks the reads that are next in their
ID order among those the buffer has not yet answered, as the lead flags below
define them. A marked read is not malformed and has no buffer response yet.
Behind a malformed read of the same ID the mark comes only with that read's last
beat, which costs bandwidth on such an ID. The buffer serves marked reads first, so the read that
holds back the R beats of its ID does not queue behind younger reads. Each entry
keeps a lead flag for this. It is set at allocation when no older read of the ID
is in the tracker, or when the youngest one leads and has its response or needs
none. It is set later when the read ahead receives its response while leading,
or sends its last beat. Where one ID is answered out of order, the lead
therefore reaches a read only once the read ahead of it has been sent.
``rd_head_o`` is a register loaded from the lead flags of the entries that still
wait for a response, and a lead taken from a send reaches it one cycle after the
flag.

The R pick works in two levels. The entries form four groups of 16, and each
group holds its round-robin choice in flops. The choice is made a cycle ahead,
from the state that every entry will have in the next cycle (allocation, buffer
response, bypass and the beats sent in this cycle included), so an entry that
becomes ready can still send in the next cycle and the pick adds no cycle to a
read. In the cycle of use only the groups are picked, round robin. An entry
waits for at most 16 picks of its group, and a group with a ready entry waits
for at most four picks.

The group grant settles late in the cycle, so little logic follows it. Each
group makes its next choice twice, once as if it is granted now and once as if
not, and the grant selects between them. A read waiting on a single-beat read
of its ID sees that read finish by comparing its position with the candidate of
its group, which is held in flops, and by the grant of that group. The ID and
burst length of the read that sends are selected by the one-hot grant, not by
the encoded index.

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

Status and maintenance
----------------------

``rd_idle_o``, ``wr_idle_o`` and ``stat_o`` come from flops. ``stat_o.host_rd``
and ``stat_o.host_wr`` pulse one cycle after each accepted AR and AW, including
requests answered with SLVERR.

``wr_idle_o`` is high when no write is in the address stage or the queue and no
B is pending. ``rd_idle_o`` is high when no read is in the address stage, the
slot pipeline or the R queue, and every read left in the tracker either waits
for a write or has its data and waits behind such a read of its ID. Such reads
can only move once a write clears, and that write keeps ``wr_idle_o`` low. Both
flags are low in the cycle after a request is accepted, so they are never late
for the drain of a maintenance command.

``hold_i`` keeps ``s_arready`` and ``s_awready`` low. ``park_i`` stops every
read issue to the buffer. jg_ctl raises ``park_i`` when the drain of INVALIDATE
or FORMAT ends with a write held on sectors, and lowers it with ``hold_i``. Reads
behind that write then stay in the tracker during the command and are issued
after it, in their order behind the write.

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

Synthesis of the unit alone at the slow corner (``make synth
SYN_TOP=jg_host_trk``, 2.5 ns, 750 ps of input and output delay, slack before
repair) gave these figures for the earlier forms of the R pick. The slot RAM
macro is a black box.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - RTL
     - worst slack (ps)
     - worst path
   * - single round-robin R pick over 64 reads
     - −199.6
     - ``u_rd.valid_q`` through the pick into ``u_rd.stage1_q``
   * - two-level pick, bypass terms taken through the response slot
     - −28.9
     - ``rd_rsp_i`` through the bypass into ``u_rd.u_send_pick.cand_q``
   * - two-level pick, bypass terms per entry
     - +137.8
     - ``ar_q`` through the write hazard compare and the read issue into
       ``u_rd.u_issue.u_order.head_q``

With the per-entry bypass terms the R pick met the clock by 279 ps in the unit
alone, but missed it by 133 ps in the full-size ``make synth``, where synthesis
relaxes the whole clock for a path elsewhere that misses far. The present RTL
shortens the logic behind the group grant (Reads) and finds the write wait in
the AR handshake cycle. The synthesis and layout figures of the present RTL
(``make pnr-jg_host_trk``) are in the implementation document (Repaired RTL).
The equivalence check of the routed netlist compares the slot RAM macros at
their pins.

The changes leave the cycle behaviour of the unit unchanged. The figures below
were measured on this RTL (``make sim SUITE=top_full`` and ``make sim
SUITE=host_trk``). The RTL before the change, built with the same other units,
gave the same ``bw_stream`` figures for seed 1.

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - test
     - limit
     - measured
   * - ``lat_gbuf_hit``, first R beat
     - 12 cycles
     - 9
   * - ``lat_cache_hit`` and ``dr13``, first R beat
     - 110 cycles
     - 100
   * - ``bw_stream`` seeds 1 to 4, many IDs (beats per cycle)
     - 0.75
     - 0.958, 0.957, 0.959, 0.957
   * - ``bw_stream`` seeds 1 to 4, one ID (beats per cycle)
     - 0.75
     - 0.796, 0.796, 0.795, 0.795
   * - unit tests ``stream`` and ``stream_one_id`` (R beats per cycle)
     - 0.9
     - 0.967, 0.914

Verification
------------

The unit testbench drives both address channels, W, R and B with random
backpressure against a model of the granule buffer that answers reads and
writes out of order after a random latency. The model fails a read of a line
that has a write in flight, and a write of a line that has a read in flight. The
scoreboard computes each read from every write whose AW handshake came before
the AR handshake, and checks per-ID R order and AW order of B. In every cycle it
also checks that no more than 64 reads and 32 writes are accepted and not yet
answered, and that ``rd_idle_o`` is low while a read is open and no write is.

In every simulation of the tracker, unit or top level, the assertion
``a_issue_line_order`` of ``jg_host_trk_rd`` fails a buffer request of a read
while an older read of the same ID and line has not been issued.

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
   * - ``park``
     - a read behind a write whose response is held raises ``rd_idle_o`` while
       ``wr_idle_o`` stays low, and with ``park_i`` high the read is not issued
       after the write completes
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
   * - ``head_order``
     - 6,000 reads of distinct lines on three IDs, with malformed reads, buffer
       errors, writes before and after some reads and buffer answers out of
       order. In every cycle ``rd_head_o`` is compared with a model built from
       the AR, buffer and R handshakes. A marked read must be next in its ID
       order, the oldest open read of an ID must be marked once it is issued, and
       so must a read whose read ahead was answered while marked.
   * - ``id_order``
     - 60 rounds, each with full writes of one line or of two held in the buffer
       model, then 4 to 10 reads of those lines on ARIDs 5 and 7 (the first
       three on 5, 7 and 5) between reads of other lines on other IDs that vary
       the entries taken. The writes are then answered, one line at a time when
       there are two, with more reads on ARID 5 of the first line after its
       write. The model changes a line after each read of it, as a ZERO would,
       and a read of a line on one ID must return newer contents than the read
       before it on that ID. At least 200 reads are checked in this way.

Cover points
~~~~~~~~~~~~

The tracker's cover points of the test plan are ``cover property`` statements at
the end of ``jg_host_trk_rd``, ``jg_host_trk_issue`` and ``jg_host_trk_wr``.
They are checked in the simulator and are not counted by ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - cover property
     - test plan cover point
   * - ``cp_same_id_chain``, ``cp_same_id_tail_done``
     - same-ID chain, and a link to a tail that finishes in the allocation cycle
   * - ``cp_read_behind_write``, ``cp_chain_behind_write``
     - reads chained behind writes on one ID
   * - ``cp_same_cycle_line``
     - same-cycle AR and AW to one line
   * - ``cp_write_blocked``, ``cp_same_line_writes``
     - write behind a read or a write of its line
   * - ``cp_response_before_older``
     - write response before that of an older write to the line
   * - ``cp_w_before_aw``, ``cp_queue_full``
     - W before AW, 32 writes outstanding
   * - ``cp_issue_backlog``, ``cp_late_before_queue``
     - reads waiting to issue
   * - ``cp_same_id_behind_write``, ``cp_ahead_held``, ``cp_late_held``
     - reads of one ID behind one write, a ready read held for its read ahead,
       and the queue held meanwhile
   * - ``cp_half_busy_r_stalled``
     - 32 entries busy, R stalled
   * - ``cp_bypass``
     - response next in ID order sent past its slot
   * - ``cp_read_parked``
     - read queued behind a held write
