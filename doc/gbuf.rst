Granule buffer
==============

``jg_gbuf`` holds up to 32 uncompressed granules and is the point of coherence for host traffic. Every host read and write is served from it, every fill from the compressed cache or DRAM lands in it, and every dirty granule leaves it through a write-back job. An entry is found by a granule CAM of 32 registers, compared in parallel by each request stream. The data is kept in a 32 KB RAM of four one-port banks.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - function
   * - ``jg_gbuf``
     - connections of the modules below, entry use and victim masks, drop mask, status and cross-module assertions
   * - ``jg_gbuf_state``
     - entry state and line flags, dirty count
   * - ``jg_gbuf_read``
     - read port skid register, read lookup, parking and issue
   * - ``jg_gbuf_issue``
     - read issue into the banks, lines passed from the fill stage, and the five-entry response queue
   * - ``jg_gbuf_write``
     - write port skid buffer, write lookup, held write, claims and ``wr_held_o``
   * - ``jg_gbuf_commit``
     - host line writes and read-modify-write, write responses and the queue that holds them
   * - ``jg_gbuf_fill``
     - line skid register, fill stage, fill response skid buffer, expander, fill requests, fills in progress and their order, accepted fills
   * - ``jg_gbuf_pick``
     - victim choice, write-back selection and triggers, LRU
   * - ``jg_gbuf_wb``
     - write-back job preparation: snapshot of the line flags, classification, job register
   * - ``jg_gbuf_enc``
     - encoder read port with its skid register and response register
   * - ``jg_gbuf_mnt``
     - maintenance steps, drops and claim releases
   * - ``jg_gbuf_status``
     - hit and write-back events, error events, registered status outputs
   * - ``jg_gbuf_banks``
     - four banks of 128 lines of 64 B, one round-robin arbiter per bank over four ports
   * - ``jg_gbuf_rdq``
     - looked-up reads, one per tracker slot, woken or passed the line when it is stored, or held until the fill is accepted, the pick of ready reads, and a count of parked reads per entry
   * - ``jg_gbuf_lru``
     - 32 by 32 age matrix, oldest entry of a set
   * - ``jg_gbuf_expand``
     - writes a zero or trivial granule one line per cycle
   * - ``jg_gbuf_flags``
     - uniform flag, first byte and tail of a line, computed as the line is stored

Unit boundary
-------------

Every output to another unit comes from a flop. The read, line and encoder-read ports enter through a skid register that is bypassed while the stage behind it accepts, so their readies are flops and an unstalled request loses no cycle. Writes and fill responses pass a ``jg_skid`` and so take one cycle more. ``rd_rsp`` leaves the response queue, whose head and flags are registers. ``enc_rsp``, ``claim_rel_o``, ``wr_held_o``, ``mnt_ready_o``, ``dirty_count_o`` and ``busy_o`` are registers, the last two one cycle behind the entry state.

Entry state
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - ``valid``, ``granule``
     - the entry holds the granule, and no other valid entry holds it
   * - ``line_valid[16]``
     - the line is readable
   * - ``written[16]``
     - the line was written by the host since the entry was allocated, so a fill never overwrites it
   * - ``uniform[16]``, ``value[16]``, ``tail``
     - the line is one repeated byte (line 15 over its first 59 bytes), that byte, and granule bytes 1019 to 1023
   * - ``dirty``
     - the entry holds a claim and must be written back
   * - ``poison``
     - four fills in a row failed under host-written lines
   * - ``fail_count``
     - fills of the entry that failed in a row since its allocation
   * - ``fill_want``, ``fill_run``
     - a fill is wanted, or has been requested and not yet completed
   * - ``wb_want``, ``flight``
     - a write-back is wanted, or its job was sent and ``ins_done`` has not arrived
   * - ``forced``
     - the write-back was wanted by a trigger other than FLUSH and ``ins_done`` has not arrived

An entry is pinned while a fill is wanted or running, a read of it is parked or issued, a host write that will be stored into it is in the commit stage, the held write refers to it, or its write-back is being prepared or in flight. A pinned or dirty entry is never chosen as a victim. The pins are taken from one-hot copies of the entry registers of the fill stage, expander, fill request, commit stage, read issue and write-back steps, and from a count of parked reads per entry, so the victim choice starts from flops. A parked read enters its count one cycle late and is pinned by a one-hot register meanwhile, and it leaves the count one cycle after it is issued, when the read issue stage pins it.

Data RAM
--------

Line ``l`` of entry ``e`` is held in bank ``(l + e) % 4`` at address ``4e + l / 4``, so the 16 lines of a fill, expansion or encoder read rotate over the banks. The entry offset matters when the decoders stream: four engines that run four lines apart would otherwise write their lines, and the reads parked on them would read, one bank at a time, which held the line port to four lines in six cycles. Each bank is a ``jg_ram_1rw`` of 128 by 512 bits with a read latency of two cycles. Four ports request banks, each with one line per cycle: the fill stage (decoded and expanded lines), the read issue stage, the host commit stage (writes and the read of a read-modify-write) and the encoder read stage. A port that loses arbitration holds its request. Line writes from the fill stage skip host-written lines without a bank access.

Read path
---------

A read is compared with the CAM as it arrives, registered together with its hit vector and, in the next cycle, parked in ``jg_gbuf_rdq`` at the index of its tracker slot. The hit vectors of the lookup and skid registers are updated with every allocation and drop, so they always equal a compare of the request's granule with the CAM, and the lookup decisions start from flops. A hit on a valid line is parked ready. A hit on an invalid line waits and starts the fill of the entry if none is wanted or running. A miss allocates a victim, preferring a free entry and then the least recently used clean one, and starts its fill. A ready read is picked, reads its bank and is pushed into a five-entry response queue. Ready reads whose tracker slot is marked on ``rd_head_i`` (next in their ID order, see the host tracker) are picked first, round-robin among themselves, and the other ready reads round-robin when none of them is marked. ``rd_head_i`` is registered before the pick. When an accept makes many held reads ready in one cycle, the read that the R channel of its ID waits for is therefore issued first. A read is issued only when the queue has room for it, for every read already in the bank pipeline and for every line passed from the fill stage, with one place to spare, so ``rd_rsp_ready`` may be held low without losing data.

When the fill stage stores a readable line (see Fills), one read parked on that line takes the line's data from the fill stage in the same cycle, without a bank read. That read is the lowest slot marked on ``rd_head_i``, or the lowest slot when none is marked. The line is held in a register and pushed into the response queue in the next cycle, through a queue input of its own beside the bank pipeline. A line of the oldest fill in progress is passed on whenever the queue has a place, and the read issue leaves the last place to it. Any other line is passed on only when no read left the issue stage in the cycle before and the queue has room for the line and for a read issued beside it, so the reads that an accept makes ready are not held back behind the lines of newer fills. Otherwise, and for further reads of the same line, the read is woken and issued as above. A read that waits for a decoded line is answered 2 cycles after the line is stored instead of 5, which shortens every read of a stream that outruns the decoders.

The oldest fill matters for a stream of reads on one ID. The R channel then catches up with the decoder on the last lines of each granule, while the accepts of newer fills keep the read issue busy in nearly every cycle. The marks of ``rd_head_i`` do not help there, because the reads of the ID are answered out of order and a mark only reaches the read that the R channel already waits for.

A read hit is answered 6 cycles after its ``rd_req`` handshake (handshake to handshake, with ``rd_rsp_ready`` high and no bank conflict), which leaves room for the tracker within the 12-cycle budget of the architecture (section Budgets). The whole buffer-hit read takes 9 cycles from the AR handshake to the first R beat (``lat_gbuf_hit``). When no victim exists the lookup stage waits. It starts the write-back of the least recently used dirty entry only when no write-back is wanted or in flight, because those will free a victim anyway. A read that starts such a write-back then stays in the lookup stage until the write-back's ``ins_done``, even if another entry becomes free first, and the reads behind it wait with it. No other host response waits for that write-back, so without the hold the encoders could run on after the last response. A write-back that was already wanted or in flight was started by FLUSH or for a write, whose answer waits for it (Write path). The hold comes from registers in ``jg_gbuf_pick`` and gates only the park and the allocation of the lookup stage, so the read queue and the read issue are unchanged.

Write path
----------

Writes enter through a skid buffer, so ``wr_req_ready_o`` comes from a register, and are looked up in order. A write that hits a dirty entry whose job is not being prepared goes straight to the commit stage: a full-strobe write is stored in one bank access, a partial-strobe write to a valid line reads the line, merges the strobed bytes and stores it. Every other write moves to the held slot, and later writes continue as long as they hit dirty entries and are not to the held granule. A later write that needs the held slot, or is to the held granule, waits.

The held write keeps its CAM match in a register in the same way. The held slot allocates an entry if needed (without a fill for a full strobe), waits for the line of a partial write to be filled, waits until fewer than 24 entries are dirty, and then requests a claim. When the claim is taken the entry turns dirty and the write enters the commit stage. A claim request stays up until it is granted, and a granted claim is always kept by the write.

``claim_stop_i`` is high while the command sequence holds the host for INVALIDATE or FORMAT. A claim request refused while it is high is withdrawn, and no new request is made until it falls. ``wr_held_o`` is a register that is high from the cycle after such a refusal for as long as the write waits in the held slot and ``claim_stop_i`` stays high. The claim request is low in every cycle in which ``wr_held_o`` is high, so the drain of the command can end on ``wr_held_o`` and no claim is granted to the write until the hold ends. A request granted in the cycle the hold starts is kept, and its write completes as usual. The write is answered one cycle after its line is stored, so a read issued after ``wr_rsp`` always sees it.

A write-back that a trigger other than FLUSH wants (DIRTY_MAX, demand or victim) marks its entry ``forced`` until its ``ins_done``. While any entry is forced, or a trigger is about to mark one, the commit stage keeps storing lines but queues their answers in store order, and the queue sends one answer per cycle once no entry is forced. The write that forced a write-back is therefore answered only after the encoders and the compressed cache have taken the granule, and the tracker holds the B of every later write behind it, so the engines are idle when the last response leaves. Writes at the dirty limit take one write-back time longer to be answered, and reads of their lines wait for the answers. Reads of other lines are not delayed.

Write-back
----------

A write-back is wanted for one of four reasons. UnitZero and UnitDrop start none, and wait for write-backs in flight.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - trigger
     - rule
   * - DIRTY_MAX
     - dirty entries plus the new dirty entries needed by the held write and the next write exceed 24 plus the write-backs already wanted
   * - demand
     - a claim is refused and no write-back is wanted
   * - victim
     - a read or the held write finds no victim, and no write-back is wanted or in flight. A read that starts it waits for its ``ins_done`` (Read path).
   * - FLUSH
     - every entry dirty when the command is accepted

The first three pick the least recently used dirty entry that is not already wanted or in flight. An entry whose lines are not all valid starts its fill first. Line flags are written one cycle after their line, and the snapshot reads them two cycles after the selection at the earliest, so it never misses a stored line. A selected entry is classified from its line flags one cycle later: ZERO when all lines are uniform with value 0 and the tail is zero, TRIVIAL when all lines are uniform with the same value, and COMPRESS otherwise. A poisoned entry is sent as a ZERO job with the poison bit, because its lines are unreadable and some may never have been filled. While a job is being prepared or presented, writes to its entry go to the held slot, so the job always matches the data. A selection made in the same cycle as a direct write to the entry is dropped one cycle later, when that write is seen in the commit stage, and made again afterwards. When the job is accepted the entry turns clean, its claim leaves with the job, and it stays in flight until ``ins_done``. The held write waits only for the job to be accepted, which brings the dirty count under the limit, and its answer then waits for ``ins_done`` (Write path). A write during the flight takes a new claim, and the entry is written back again only after ``ins_done``.

Fills
-----

A fill request names the entry and the granule. The entry is picked without the ``fill_req_ready_i`` handshake, which only loads the request register, and a pick that is dropped in the same cycle sends no request.

Decoded lines are stored as they arrive on ``line_i``, but a read sees them only once the decoder has accepted the fill's block on ``accept_valid_i`` and ``accept_entry_i`` (one pair per decoder engine), or at FillDecoded. The fill stage keeps one flag per entry for this, cleared when the entry's fill request is picked, so an accept from an earlier fill of the entry is never taken for the new one. Until the flag is set, a read of a line that the fill has stored is treated as a miss on the line and parked held, and is not woken by the store. Held reads of the entry are woken in the cycle of the accept and read their lines from the banks. On FillError they are answered with an error like every other read that waits on the fill. Lines written by the host and lines written by the expander are readable at once. The accept ports have no backpressure and are used in the cycle they arrive.

The fill unit keeps the entries of its fill requests in request order, in a list of 32. The oldest fill in progress is the head of the list, shown in a one-hot register one cycle later. It leaves the list once its line 15 has passed the fill stage or its fill has ended. A request that finds the list full is left out, which costs it only the preference described under Read path.

For FillDecoded the lines have already arrived on ``line_i``, so the response is taken only when the fill stage holds no line of that entry. FillZero and FillTrivial start the expander, which writes the 16 lines in 16 cycles and then ends the fill. FillError first blocks lookups, allocations and commits for one cycle and is taken in the next, so its effects are decided from flops. It ends the fill, fails every parked read of the entry that is not yet ready and answers a held partial write to the entry with an error. A read that is already ready reads a line that the host wrote, which the entry keeps, and is answered with its data. An entry without host-written lines is dropped. An entry with host-written lines keeps them, its other lines become invalid, and it stays dirty and unpoisoned. A later read of an unwritten line, a partial write or the entry's write-back then fills it again, and a wanted write-back asks for the fill at once. The fourth failed fill of the entry in a row poisons it instead, so that a dirty entry whose fills keep failing is still written back. The count of failed fills is cleared only when the entry is allocated, because a successful fill leaves every line valid and no further fill follows it.

A read or partial write of an invalid line of a poisoned entry is answered with an error at once and starts no fill. Such a read gives one ``err_o`` event two cycles after its lookup (ErrPoisonRead, the granule host address). A failed fill gives no event here, because the unit that answered it records its cause. Poison is cleared when all 16 lines have been written by the host.

Maintenance
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - step
     - behaviour
   * - UnitFlush
     - writes back every entry dirty at acceptance and waits for its ``ins_done``, and for the ``ins_done`` of entries already in flight
   * - UnitDrop
     - stops lookups, allocations and commits, waits until no fill, parked read, commit or write-back is in progress, then drops every entry in one cycle and releases the claim of each dirty one
   * - UnitZero
     - stops lookups, allocations and commits, waits until the granule's entry has no fill, parked read, commit or write-back in progress, then drops it and releases its claim if dirty. A write held on its claim does not delay it and completes afterwards. No fill of the granule is then requested until the next step is accepted (see below).
   * - UnitSpill
     - done at once

While UnitDrop or UnitZero waits, entry use is sampled in one cycle and acted on in the next. No new use can start in between, because the step stops lookups, allocations and commits, UnitDrop selects no write-back and UnitZero selects none of its entry. A drop therefore takes at least two cycles after acceptance (three for UnitZero, whose entry is looked up a cycle earlier still). A write-back of the zeroed entry selected before the step is seen as use, so the step waits for its ``ins_done`` and the insert lands before the tag unit zeroes the granule. ZERO runs UnitZero of a granule twice, before and after the tag unit's own step. Between the two, the compressed cache may still hold an older copy of the granule than the dirty entry that the first step dropped. A read or partial write of the granule in that interval allocates an entry and waits with its fill wanted but not requested. The second UnitZero, recognized as a UnitZero of the same granule accepted while its fills are held, lets the fill go, waits for it and for the reads it answers, and drops the entry again without holding fills afterwards. Any other step also ends the hold when it is accepted.

UnitDrop releases claims for dirty entries in every case. After INVALIDATE no entry should be dirty. For FORMAT the releases reach ``jg_sec`` before its own reset of the claims, so they cancel exactly the claims held by the dropped entries. ``claim_rel_o`` carries one release per cycle from a counter.

Status outputs
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - output
     - meaning
   * - ``dirty_count_o``
     - number of dirty entries one cycle earlier, never above 24
   * - ``busy_o``
     - any request, fill, write-back, claim or maintenance step in progress one cycle earlier
   * - ``stat_o.gbuf_hit``
     - one pulse per read or write that found its granule, two in one cycle leave one cycle apart
   * - ``stat_o.writeback``
     - one pulse per job sent

Verification
------------

The unit testbench in ``dv/gbuf`` models the host tracker with its line ordering rules and its oldest open read marked on ``rd_head_i``, the tag unit and decoders (fills from a backing store, decoded lines interleaved between fills, block accepts at random points of a valid fill's lines, zero and trivial responses, failed fills, or lines and accepts in an order that the test gives), the encoders and inserts, and the sector manager's claims. Reads are checked against a flat reference memory updated in program order. After each final flush every stored granule must equal the reference. The design's assertions cover claim balance, one entry per granule, no drop during write-back, DIRTY_MAX, handshake stability and the registered copies (hit vectors, one-hot entry registers, parked-read counts). They also check that a granted claim is kept and that no claim is requested while ``wr_held_o`` is high, and the testbench checks the same from outside. A further assertion requires a held write that needs a claim to keep its request up until the grant, except while ``claim_stop_i`` withdraws it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - checks
   * - ``gbuf_hit_latency``
     - hit latency of 8 cycles or less from the ``rd_req`` handshake to the ``rd_rsp`` handshake (6 measured)
   * - ``gbuf_partial_granule``
     - a read of another line of a written granule starts its fill, a partial write merges, the flushed image is right, and a fully written granule needs no fill
   * - ``gbuf_trivial_kinds``
     - ZERO, TRIVIAL with a tail, TRIVIAL of zeros with a nonzero tail, a granule broken at byte 1018 and a random one give the right job kinds, then read back through the expander and line port
   * - ``gbuf_fill_error``
     - entry poisoned by four failed fills, error event of a read of it, partial write error, dropped entry, reads of lines decoded before a failure refused, poison cleared by a full rewrite
   * - ``gbuf_fill_error_keeps_write``
     - a fill fails under a full-strobe written line and a partial write is refused, then a read or the write-back fills the entry again and the stored granule holds the written line without poison
   * - ``gbuf_fill_error_four``
     - four failed fills in a row asked for by reads, and then by a write-back, poison the entry, which then asks for no fill
   * - ``gbuf_fill_error_meets_error_write``
     - a partial write that reaches the held slot in the cycle before the failed fill of its entry is taken is answered with an error. A failed fill of entry 0 taken while that write is in the commit stage drops entry 0, which has no host line, and one of seven write offsets must meet it.
   * - ``gbuf_error_codes``
     - failed fills, with and without written lines, give no error event, and one read of a poisoned entry gives one event with code 3 and the granule address
   * - ``gbuf_fill_accept``
     - with the accept held 40 cycles after the last decoded line, reads of lines 0, 15 and one other are answered only after the accept, and reads of a fill that stores all 16 lines and then fails are refused
   * - ``gbuf_read_order``
     - 12 reads held on a fill until its accept become ready together, and the one marked on ``rd_head_i`` is answered first (eight rounds). Of two reads waiting on line 15 of a zero or trivial fill, the marked one, always the higher of the two slots, takes the line from the fill stage and is answered first (eight rounds).
   * - ``gbuf_oldest_fill_forward``
     - a line of the oldest fill is stored while the accept of a newer fill has made 16 reads ready, with no read marked on ``rd_head_i``, and its waiting read is answered within 5 cycles of the line's handshake on ``line_i`` (eight rounds, 5 measured)
   * - ``gbuf_write_during_write_back``
     - a write during a write-back takes a new claim, the writes past DIRTY_MAX are stored but not all answered while the insert of their write-back is open, UnitDrop waits for that insert, dropped dirty entries release their claims
   * - ``gbuf_write_while_job_waits``
     - a write to an entry whose ZERO job is waiting for the encoders is not lost
   * - ``gbuf_zero_passes_held_write``
     - UnitZero finishes while a write to the same granule waits for its claim, and the write lands after it
   * - ``gbuf_zero_meets_write_back``
     - UnitZero waits for the expanded fill of a dirty entry whose write-back wants it, then drops the entry with no job started, and UnitZero of an entry whose job was sent waits for its insert. The granules read zero and the claims balance.
   * - ``gbuf_zero_read_before_tag``
     - after the first UnitZero of a dirty granule, reads of a written and an unwritten line request no fill for 150 cycles while the backing store still holds the older granule, and both are answered with zero once the store is zeroed and the second UnitZero runs
   * - ``gbuf_select_meets_write``
     - a ZERO and a TRIVIAL entry are selected for write-back in the cycle a direct write to them enters the commit stage, at least once each over a sweep of six flush offsets, and the selection is dropped so that the write reaches the backing store
   * - ``gbuf_dirty_max``
     - 32 writes to distinct granules leave a clean victim, and a read miss asks for its fill within a few cycles with write-backs stopped
   * - ``gbuf_demand``
     - with sectors for four claims only, held writes obtain claims by writing back dirty entries
   * - ``gbuf_claim_handshake``
     - held writes complete against a sector manager that follows every grant with four to seven refusals, a write refused during a hold is shown held, takes no claim and completes after the hold, and with claims granted only when they fit under a limit of three every held write completes
   * - ``gbuf_starved_read``
     - with 24 entries dirty and 8 waiting for fills, a read of another granule starts one write-back and is answered after its insert, both when it takes the written-back entry and when the fills end first (four rounds)
   * - ``gbuf_read_flood``
     - 300 reads over 40 granules with the read response almost always back-pressured
   * - ``gbuf_random``, ``gbuf_random_pressure``
     - random reads and partial or full writes over 48 and 40 granules, random back-pressure and claim refusal, flushes, final image and claim check

Cover points are ``cover property`` statements in the modules that hold their signals:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - cover property
     - test plan cover point
   * - ``cp_hit_during_own_write_back``
     - hit during own write-back (``rev2_1``)
   * - ``cp_write_during_write_back``
     - write during write-back (``dr10``)
   * - ``cp_partial_strobe_merge``, ``cp_partial_merges_back_to_back``
     - partial strobes (``uc1_random``), merge of back-to-back partial writes (``cex_partial_same_line``)
   * - ``cp_dirty_max_reached``
     - 32 dirty candidates (``dr05``), write-back pressure beside waiting merges
   * - ``cp_fill_after_partial_write``
     - fill after partial granule write (``dr02``)
   * - ``cp_fill_error_poisons``, ``cp_fill_error_drops``
     - a fill that fails under host-written lines or under none, with SLVERR and DECERR under full and partial writes (``err_gather``) and poison from each source (``dr08``)

Synthesis
---------

The synthesis step of ``make pnr-jg_gbuf`` (at ``4fa9561``) synthesizes the unit alone at the slow corner against the constraints of the block, with 750 ps of input and output delay. It gives 101,018 cells, 21,304 of them registers, and −152 ps of worst setup slack before repair. The latest path of the layout estimate runs from the fill stage's entry register into the ready flags of the read queue, behind the read queue's pick, and no CAM compare lies on a path into the allocation. The synthesis tool trades spare time for area, so the worst slack moves by about 100 ps between small changes of the netlist. The layout figures are in the implementation document (Repaired RTL).

Layout
------

``make pnr-jg_gbuf`` lays out the unit alone, checks it at both corners and proves the routed netlist equal to the RTL, with the 16 bank macros compared at their pins. At ``4fa9561`` its design area is 41,448 um² at 42% utilization, every net is routed with no router DRC violation, and the routed netlist is proved equal. Its slacks are in the implementation document (Repaired RTL).

Limitations
-----------

The buffer does not know which command a maintenance step belongs to. A held write is kept from taking a claim between the FLUSH steps and UnitDrop of INVALIDATE only by ``claim_stop_i``, so a step sequence that ran UnitDrop without that hold could discard an acknowledged write. Likewise a UnitZero that no further step follows holds the fills of its granule, and reads of it wait, until the next step is accepted.

A read-modify-write holds the commit stage for about five cycles, so partial-strobe writes are committed at about one every five cycles. Full-strobe writes are committed at one per cycle when their banks are free.
