Design review
=============

The plan was reviewed twice before design work, and its two-channel DRAM side once more before that part was built, each time against the requirements and the plan alone, and the protocol models added their own counterexamples. Each row gives the failing case, its severity, the fix that the design carries, and the test or run that covers it. Test names are those of ``dv/tests.list`` (``make test``) unless another target is named, and a name in the style ``gbuf_...``, ``stt_...`` or ``sba_...`` without a list entry is a case of that unit's testbench. The protocol model rows refer to the configurations of ``make model``, which is not part of CI.

Review of the architecture
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - 32 reads of one ID hit every buffer entry while the oldest read of that ID misses and needs a dirty victim. Reads held entries until their R beat, so all 33 hung.
     - high, hang
     - A 64-byte response slot per read. A read copies its line and releases the entry, and per-ID order is kept only on R.
     - ``dr01``, model ``granule_host``
   * - DR-02
     - A full-line write creates an entry without a fill. A later read of another line, or a write-back, waited for lines never loaded.
     - high, hang and corruption
     - A read hit on an invalid line and the write-back of an entry that is not fully valid start the fill. Write-back waits for all lines.
     - ``dr02``, ``tb_gbuf`` (partial granule)
   * - DR-03
     - Eight granules of one set were pinned by buffer residency, so a ninth could get no tag.
     - high, hang
     - Residency does not pin tags. A tag is busy only during a decode, insert or eviction, and chain-limit eviction takes a member that is not busy.
     - ``dr03``, ``tag_chain``
   * - DR-04
     - A dirty victim was being written to DRAM when a read queued a decode on it. The tag was dropped at the B and its sub-blocks reused.
     - high, corruption
     - An eviction keeps the tag, clean, if it was referenced meanwhile. An insert waits for the eviction, and decodes mark the tag busy.
     - ``dr04``, ``tag_random``, model ``granule_host``
   * - DR-05
     - With every entry dirty, a read of a cached granule first waited for a write-back, about 258 cycles.
     - medium, latency
     - At most 24 dirty entries, and read misses prefer clean victims.
     - ``dr05`` (91 cycles), ``tb_gbuf`` (dirty limit)
   * - DR-06
     - Every dirty copy held a 4-sector claim, writes were held with 200 sectors free, nothing cleaned the dirty copies and ZERO queued behind the held write.
     - high, hang
     - A held write is demand: dirty copies are written back and evicted oldest first. ZERO passes held writes. CRIT fires on a refused claim.
     - ``uc4_watermarks``, ``rev2_2``, model ``granule_zero``
   * - DR-07
     - Streaming new granules with ``GEN_PERIOD`` above the tag count left every tag referenced and no sweep due, so no victim existed.
     - high, hang
     - A scan that finds no candidate while a tag is needed runs a sweep at once.
     - ``dr07``, ``tag_gen_period_max``, ``gen_stuck``
   * - DR-08
     - A fill failed under an entry with host-written lines. The dirty entry could neither be written back nor dropped.
     - high, hang
     - The entry is poisoned, its other lines and a waiting partial write return SLVERR, and the granule is stored with the poison bit.
     - ``dr08``, ``err_gather``, ``tb_gbuf`` (fill error)
   * - DR-09
     - INVALIDATE ran beside host traffic. A write acknowledged between its flush and drop was lost.
     - high, corruption
     - INVALIDATE holds new requests and drains outstanding ones before it flushes and drops. Claims are also held from the end of the drain, so a write held on sectors completes after the command.
     - ``invalidate_traffic``, model ``granule_flush``
   * - DR-10
     - A write to an entry under write-back skipped its claim, so the reserve was overdrawn.
     - high, hang at low sectors
     - The entry turns clean when its write-back starts, and its claim travels with the data. A later write takes a new claim.
     - ``dr10``, claim assertions in ``jg_gbuf``, model ``pipeline_write``
   * - DR-11
     - Small-integer blocks of short sequences decoded at 12.8 bytes per cycle with two sequences per cycle.
     - high, target
     - Four sequences per cycle into a copy stage that builds 16 bytes from a banked history.
     - ``dcmp_short_sequences``, ``dcmp_review_worst``
   * - DR-12
     - With 64 reads on one ID, a 20-cycle front end gave 0.73 beats per cycle.
     - high, target
     - Front end of 10 cycles or less, last line of a granule within about 100 cycles.
     - ``bw_stream`` (0.758 beats per cycle on one ID)
   * - DR-13
     - A hit on the fourth chain entry exceeded the 110-cycle cache-hit budget.
     - medium, latency
     - Four chain hops of 2 cycles and a 10-cycle front end.
     - ``dr13``, ``lat_cache_hit`` (99 cycles)
   * - DR-14
     - Two encoders at 150 cycles per granule gave 5.46 GB/s against 6.4.
     - medium, bandwidth
     - Setup and drain overlap the next granule.
     - ``cmp_rate`` (121.3 to 121.9 cycles per granule)
   * - DR-15
     - ZERO of a granule whose dirty tag was being evicted was overwritten by the eviction's table update.
     - high, stale data
     - Every operation on a busy tag waits, ZERO included.
     - ``dr15``, model ``granule_zero``

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - A buffer entry counted clean while its write-back was in flight could be taken by a read miss, and a read then hit the older tag. A zero write-back could also finish before an older LZ4 one and be overwritten.
     - high, corruption
     - The entry stays in a write-back state until the insert is done. It can be read and written, but not dropped, zeroed or written back again.
     - ``rev2_1``, ``tb_gbuf`` (write during write-back), model ``granule_host``
   * - SR-2
     - ZERO of a granule with a write held on sectors, and INVALIDATE in the same state, deadlocked.
     - high, hang
     - ZERO passes every held write, including one to the same granule. INVALIDATE and FORMAT leave held writes queued.
     - ``rev2_2``, ``tb_gbuf`` (zero passes held write), model ``granule_zero``
   * - SR-3
     - A partly filled free-list sector could not be represented, so a refill after FLUSH handed out false sectors.
     - high, double ownership
     - Bit 31 of every list word is a valid bit, and a refill takes only valid words.
     - ``rev2_3``, ``tb_sec`` (spill image)
   * - SR-4
     - A failed DRAM write leaked the newly allocated sectors on every retry, and FLUSH could loop.
     - high, leak and hang
     - The new sectors are returned before busy clears, and FLUSH tries each tag a bounded number of times, then ends with an error.
     - ``rev2_4``, ``tag_scatter_err``, model ``granule_error``
   * - SR-5
     - A banked history cannot give 16 bytes per cycle when every match source starts on the same bank, and a four-piece limit costs rate on one-literal sequences.
     - high, target
     - Each sequence gets its own read in every byte bank, so there are no bank conflicts, and a word combines up to five sequences.
     - ``dcmp_review_worst``, ``dcmp_short_sequences`` (16 bytes per cycle line to line)
   * - SR-6
     - The tag payload had no poison bit, so a poisoned granule read back as good after its write-back.
     - high, corruption
     - A poison bit in the tag payload, set by the insert, checked on every hit and written to the table entry.
     - ``rev2_6``, ``tag_gather_err``, model ``granule_error``

Review of the two-channel DRAM side
-----------------------------------

The plan for two DDR5 channels was reviewed against the requirements, the rest of the architecture and the design documents of the DRAM master, the interface, the sector manager and the table cache.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-16
     - Two scatters in flight on different channels. The younger one's error response came first, the untagged done was matched to the older job, and the older one's later OKAY was credited to the younger. A granule was marked clean while its table entry pointed at a sector whose write had failed.
     - high, corruption
     - Gathers and scatters each complete in acceptance order, and each done carries its own job's errors. A job whose last beat or response arrives first waits for the older jobs.
     - ``dr16_scatter_order``, ``mem_done_order``
   * - DR-17
     - FLUSH wrote table line 0 on channel 0 and then line 4 on channel 1 from one write-data queue. With channel 0's WREADY low, channel 1 took the queue head and wrote line 0's data at line 4's address. The list client swapped beats of a spill and a rewrite in the same way.
     - high, corruption
     - Write data is queued per channel, and a channel's W takes beats only from its own buffers, in its own AW order.
     - ``dr17_wready`` with the DRAM image check, ``mem_channels``
   * - DR-18
     - With channel 0's ready low, a granule whose table line and sectors lie on channel 1 waited behind an older table read and older gathers on channel 0, because the table client and the gathers complete in order. The plan's target that one channel's stall leaves the other's traffic unaffected could not hold.
     - medium, target contradiction
     - The target is liveness: nothing is lost, every transaction completes within the usual bound after the stall, and reads resident in the granule buffer on IDs with no older read outstanding complete during the stall.
     - ``dr18_stall``, ``dr18_buffer_hits``
   * - DR-19
     - The bandwidth comparison named no DRAM latency, and with four gather jobs of 16 beats a latency of 100 cycles left too few beats in flight for two throttled channels, so the job slots, not the channels, bound the rate.
     - medium, target missed
     - Gather and scatter job slots scale with the channel count, and the comparison runs at read latencies of 24 and 100 cycles. A requester of sub-blocks or sectors keeps the tag unit's offer until it has all it needs, which shortens the fill of a RAW granule. The target is still missed (1.41 to 1.45 times at latency 24, 1.16 to 1.18 at 100), because the host's 64 reads in flight bind.
     - ``dr19_bw_compare``, ``dr19_bw_compare_lat100`` in ``top_full`` and ``top_one``, seeds 1 to 4 (the ratio is a known issue, see the README)

Found by the protocol models and by simulation
----------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PM-1
     - A partial write's fill failed with no host-written line, and the claim it had taken was never released.
     - high, leak
     - The entry is dropped, its claim released and the write answered SLVERR (rule P-4).
     - model ``granule_error``, ``err_gather``, ``cex_fill_error_after_rewrite``
   * - PM-2
     - A write-back started while a partial write to the entry waited for its fill, and stored the line before the merge.
     - high, corruption
     - A write-back does not start while a partial write waits for the entry's fill (rule P-5).
     - model ``granule_host``, ``cex_partial_merge_before_writeback``
   * - PM-3
     - In the tag pipeline, a younger operation of a set that had read the match array before an older one wrote it used a stale row.
     - high, duplicate tags
     - Such operations restart from the home row (rule P-22).
     - model ``pipeline_tag``, ``cex_tag_same_set_misses``
   * - PM-4
     - In the write pipeline, a write-back or victim choice took an entry with a write between its claim and its line write.
     - high, lost write
     - Both skip such an entry, and a write waits while an older partial write to its line merges (rule P-24).
     - model ``pipeline_write``, ``cex_writeback_beside_write``, ``cex_partial_same_line``, ``tb_gbuf`` (selection meets a write)
   * - IN-1
     - ZERO ran the buffer step before the tag step, so a read between them filled the old data back into the buffer, where it stayed.
     - high, stale data
     - The buffer step runs again after the tag step.
     - ``zero_range``
   * - PM-5
     - INVALIDATE drained a read that waited for a write held on sectors to its line, so the command never ended.
     - high, hang
     - Rule P-20 leaves such reads queued with the held write, and the drain keeps them.
     - model ``granule_flush``, ``cex_read_behind_held_write``
   * - IN-2
     - The buffer reported a write as held on sectors in the cycle its claim was granted. An INVALIDATE drain ending then let the write turn dirty after the flush had listed the dirty entries, and the drop discarded it after its B.
     - high, lost write
     - The held flag excludes the grant cycle, and claims are held from the end of the drain to the end of INVALIDATE and FORMAT.
     - ``invalidate_traffic``, ``tb_gbuf``
   * - IN-3
     - The tracker freed entries before the host took the last R beat or the B, so it accepted 65 reads and 33 writes.
     - medium, protocol
     - Counters of requests not yet answered hold AR and AW ready at the limits.
     - ``limits`` (tracker unit test), ``uc1_random``
   * - IN-4
     - The sector manager granted a claim in the first cycle after reset, and a claim judged on an available count that did not yet show an allocation, up to two sectors below the critical watermark.
     - medium, reserve
     - The critical level leaves reset at 4, and claims wait two cycles after an allocation.
     - ``make formal`` (sector manager, ``a_claim_fits``)
   * - IN-5
     - A held write gave back a claim granted in a cycle in which it was shown held, and was shown held again after three refusals. The sector manager refuses for three cycles after every grant, so at the critical watermark the write gave back every grant and never completed.
     - high, hang
     - A granted claim is always kept. A refused claim request is withdrawn only while the command sequence holds the host, and the write is shown held only then.
     - ``held_write_progress``, ``tb_gbuf`` (``gbuf_claim_handshake``)
   * - IN-6
     - With the four ways of a set and the spare line holding refused table lines, an update of a line served without caching was dropped when its own line write failed, and a later read returned the older entry with OKAY.
     - high, stale data
     - Two refused-line slots keep such updates and answer later reads until a write of the line succeeds. When no slot can be freed, code 9 is recorded and every table read fails until FORMAT.
     - ``stt_wr_err_spare``, ``stt_wr_err_slots_full``, ``stt_err_random``
   * - IN-7
     - In the same state, a read of a line that DRAM kept refusing was read again without limit.
     - high, hang
     - After the second failed read the waiting reads are answered SLVERR and the waiting updates are kept poisoned in a slot.
     - ``stt_rd_err_spare``, ``stt_err_random``
   * - IN-8
     - The decoder's table of two-token output lengths was six bits wide and wrapped at 64 bytes, so two sequences of 14 literals and an 18-byte match in a row decoded wrongly.
     - high, corruption
     - The table is wide enough for the longest pair.
     - ``dcmp_blocks_ok`` (corpus block ``lit14_match18``)
   * - IN-9
     - The sector manager rewrote a list sector in the cycle a loss dropped the chain, and the stack count went below zero.
     - high, lost sectors
     - The rewrite is not done in the cycle of a loss.
     - ``make formal`` (sector manager), ``sec_retry_patch``

Found on reading the released RTL
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-1
     - A valid block whose length extension ran from line 0 into line 1 was refused as malformed when line 1 arrived late and the bank still held bytes of 255 of an earlier block there.
     - high, data loss without a DRAM error
     - An extension with no end among the four bytes looked at counts as four bytes long, so the scan waits for the line that holds its end.
     - ``dcmp_ext_stale``, ``fill_ext_cross``, ``fill_ext_cross_cache``
   * - RR-2
     - ZERO dropped the tag before it read and wrote the table entry, and a fill of the granule that missed in between read the old entry and installed a tag with pre-ZERO data.
     - high, stale data
     - The tag unit holds the table reads of fills of the granule from the start of its UnitZero until the ZERO entry is written, and drops the tags that fills ahead of the hold install.
     - ``tag_zero_fill``, ``tag_zero_insert``, ``zero_fill_race``, ``zero_race_random``
   * - RR-3
     - A buffer write-back was dispatched in the cycle between ZERO's sampling of the entry and its drop, and its insert landed as a dirty tag with pre-ZERO data.
     - high, stale data
     - An entry under UnitZero cannot be picked for write-back, and a job picked earlier holds the drop until its insert is done.
     - ``gbuf_zero_meets_write_back``, ``zero_wb_race``
   * - RR-4
     - One failed fill under an entry with a line written in full poisoned the granule, so the written line read SLVERR after the write-back.
     - high, data loss after one DRAM error
     - The entry keeps its written lines and is filled again. Only four failed fills in a row poison it.
     - ``gbuf_fill_error_keeps_write``, ``gbuf_fill_error_four``, ``fill_fail_keeps_line``
   * - RR-5
     - A table-cache flush whose line writes kept failing wrote the same lines again without limit and never ended.
     - high, hang
     - The lines written in the current visit are left out, so each line is written at most twice in the step.
     - ``stt_flush_bound``
   * - RR-6
     - A failed free-list read or write lost the stack below it until FORMAT.
     - high, lost sectors
     - The list engine keeps the whole list sector and repeats the failed read or write, and the head stays until a read succeeds.
     - ``sec_refill_retry``, ``sec_write_retry``, ``sec_retry_patch``, ``sec_list_err``, ``make formal`` (sector manager)
   * - RR-7
     - ZERO over a table line that kept failing wrote ZERO without returning the sectors and reported nothing.
     - medium, lost sectors
     - ZERO leaves that granule's entry and sectors alone, records code 7 and ends with MNT_ERR.
     - ``tag_zero_read_err``, ``zero_err`` (control unit), ``zero_table_fail``
   * - RR-8
     - A failed fill recorded code 3 after the code of its cause, so ERR_STATUS showed MORE for a single error.
     - low, misleading report
     - Code 3 is recorded only where a fill finds poison.
     - ``gbuf_error_codes``, ``fill_err_codes``, ``tag_random`` (one code 3 per poisoned fill)
   * - RR-9
     - With AVAILABLE one to three above WM_CRIT and nothing dirty, a write waited until software freed sectors.
     - high, hang above the critical watermark
     - A claim is granted when AVAILABLE > WM_CRIT and AVAILABLE >= 4.
     - ``sec_claim_rule``, ``claim_crit_edge``, ``make formal`` (sector manager, ``a_claim_fits``)
   * - RR-10
     - Every unit input behind a skid buffer, a FIFO's push and the sub-block pool's return showed ready during reset.
     - medium, transfer taken in reset
     - Those readies are ANDed with ``rst_ni``.
     - ``sba_reset``, ``tb_mem`` (``a_quiet_in_reset``)
   * - RR-11
     - The replacement engine's clock stayed enabled 65 to 81 cycles after the last response, while a sweep of 2,048 tags or a pool refill ran, also when a busy clear trailed the response or when a wanted victim could not be found.
     - medium, power
     - Background work runs only for 16 cycles after a lookup, a victim take or a wanted victim, pauses and resumes, and no sweep starts for a victim again until a tag event comes.
     - ``gen_idle_sweep``, ``gen_idle_update``, ``idle_after_hits``, ``dr17_wready``
   * - RR-12
     - Between ZERO's buffer step and its tag step, a read of the granule allocated a buffer entry again and its fill hit the compressed cache's older copy, so the read returned a version older than the dirty buffer entry just dropped. The repeated buffer step removed the data only afterwards.
     - high, stale data
     - After the first buffer step the buffer requests no fill of the granule until the repeated step, which releases the fill once the tag step has written ZERO.
     - ``gbuf_zero_read_before_tag``, ``zero_race_random``

Found by the tests of the repairs
---------------------------------

The tests of the repairs above found RR-13 to RR-17, and a reading of those repairs found RR-18 and RR-19. RR-16 is a fault of a repair made after release 1.0. RR-20 was found by random traffic with ZERO commands, RR-21 by a one-ID stream that reads each line once, and RR-22 by the idle tests of reads that start work of their own.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RR-13
     - A failed fill answered every parked read of its entry with SLVERR, also the reads of lines that the host had written in full, which wait on no fill and were already ready in the read queue.
     - medium, refused reads
     - Only the reads that are not yet ready are failed. Lines that a decoded fill stores are held until the block is accepted, so no ready read depends on a fill that can still fail.
     - ``fill_fail_written_reads``, ``fill_fail_mix``
   * - RR-14
     - A partial-strobe write looked up in the cycle that the commit stage stored a full write of the same line saw the line as invalid. Into a poisoned entry it was refused, and as a held write it was failed with the entry's fill.
     - medium, refused writes
     - The commit stage's store of the cycle counts as a valid line, and a held write whose line is valid no longer fails with the fill.
     - ``fill_fail_mix``, ``tb_gbuf``
   * - RR-15
     - A held full write loaded into the commit stage, which made its entry dirty, one cycle before a failed fill of the entry was taken. The entry had no host-written line yet and was dropped under the write.
     - high, data loss
     - An entry whose write the commit stage holds counts as written at a failed fill, so it is kept and the write lands in it.
     - ``tb_gbuf``, ``fill_fail_mix``
   * - RR-16
     - With one ID, read streaming missed 0.75 beats per cycle, because an accept released many held reads at once and the read queue picked them by tracker slot, not by age, so the read that the R channel waited for queued behind younger ones.
     - medium, bandwidth
     - The host tracker marks the reads that lead their ID, and the read queue serves and forwards to marked reads first.
     - ``bw_stream``, ``bw_stream_one_id``, ``head_order``, ``tb_gbuf``
   * - RR-17
     - With SBA_LOW at or above the sub-block count the tag unit kept asking for victims after the last response, so the replacement engine and the RAMs stayed enabled more than 64 cycles after it. A dirty victim evicted for the reserve could keep RAM enables on past 64 cycles at any setting, because its eviction waits on DRAM.
     - medium, power
     - The reserve asks for victims only within 16 cycles of the last fill request, insert or sub-block take, and drops only clean victims. An allocation that waits still evicts any victim.
     - ``idle_sba_low``, ``tag_reserve``, ``zero_wb_race``
   * - RR-18
     - A held partial write that lost its entry at a failed fill entered the commit stage as an error write naming entry 0. A failed fill of entry 0 taken in that cycle counted the write as a host line, so entry 0 stayed valid with no line in it.
     - low, a wasted entry
     - The commit stage names no entry for an error write.
     - ``tb_gbuf`` (case ``gbuf_fill_error_meets_error_write``)
   * - RR-19
     - A read that found every buffer entry dirty or filling made the buffer write a dirty entry back to free one, and was answered while that write-back was still being compressed and inserted, so the encoder's clock enable stayed on up to about 140 cycles after the last response.
     - medium, power
     - A read that starts a write-back for want of a victim stays in the buffer's lookup stage until that write-back is stored, as the interface specification (Power) states.
     - ``idle_after_starved_read``, ``tb_gbuf`` (case ``gbuf_starved_read``)
   * - RR-20
     - Reads of one line that waited for a write were issued to the buffer round robin over the tracker's entries once the write cleared, not in AR order. When ZERO's first buffer step for the granule fell among them, an earlier read of one ID returned zero and a later one the written data.
     - medium, wrong data
     - A read that waits for a write is linked to the youngest older read of its ID waiting for the same write, and is not issued before that read. A read whose write clears in the cycle of its allocation holds new reads back in the next cycle, in which its wait is still set, because a read of its ID and line accepted then needs no write and was issued ahead of it (found by the assertion ``a_issue_line_order`` in ``fill_fail_mix``).
     - ``zero_id_order``, ``fill_fail_mix``, ``host_trk`` (case ``id_order``)
   * - RR-21
     - With one ID and each line read once, read streaming missed 0.75 beats per cycle (0.745 to 0.749). The accept of a block made its held reads ready together, they kept the buffer's read issue busy, and a line stored by the oldest fill, which the R channel waited for, could be passed to its read only in a cycle with no read issue, so it took 7 cycles on average and up to 35 to reach its response.
     - medium, bandwidth
     - The fill unit marks the oldest fill that still has lines to store, and the response queue takes the lines of that fill through an input of its own, in a place that the read issue leaves free.
     - ``bw_stream_one_id``, ``tb_gbuf`` (case ``gbuf_oldest_fill_forward``)
   * - RR-22
     - A fill waiting on an empty sub-block pool had dirty victims evicted, and the eviction control took a further dirty victim in the cycle after each drop, while the freed sub-blocks were still in the release queue, and evicted it as well. The fill was answered from the first evictions, and the others wrote their table entries and released their tags one DRAM write latency later, so a table-cache RAM and the tag store's RAMs were enabled up to 409 cycles after the last response. Inserts that waited for victims did the same.
     - medium, power
     - A dirty victim is evicted only while an allocation still waits in the cycle it is taken and no dropped tag is on its way back. A fill or insert that waited for an entry or a sub-block answers only once the evictions started while it waited are done.
     - ``idle_evict_dirty_tags``, ``tag`` (case ``tag_victim_idle``)
