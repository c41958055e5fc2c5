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
     - entry arrays, boundary registers, DRAM request, fill, write-data and
       response queues, status
   * - ``jg_stt_lookup``
     - stages 0 to 3 joined: the pick, the tag stages, the lookups of the
       ways, the spare line and the slots, the decisions and the entry-array
       port
   * - ``jg_stt_decide``
     - the stage 3 decisions and the fatal state
   * - ``jg_stt_port``
     - the entry-array port a cycle after stage 3, the install slot, the
       bypass buffer, the refill register with the lines a flush visit has
       read again, and the failed-read flags of the MSHRs
   * - ``jg_stt_pick``
     - stage 0 pick and the empty slot after an install
   * - ``jg_stt_tags``
     - stages 1 to 3 and the tag array with its write forwarding
   * - ``jg_stt_ways``
     - stage 3 tag compare, flush candidates and victim choice
   * - ``jg_stt_spare``
     - the spare line
   * - ``jg_stt_slots``
     - the refused-line slots
   * - ``jg_stt_out``
     - stages 4 to 6, queue credits, the write line queue and the B response
       queue
   * - ``jg_stt_maint``
     - maintenance sequencing and the clearing of the tag array after reset
   * - ``jg_stt_mshr``
     - miss table and parked requests

The operation kinds, the park entry, the spare line and slot lookups with their
actions, the stage 4 output type and the queue entries are in ``jg_stt_pkg``.

.. list-table:: Storage
   :header-rows: 1
   :widths: 25 75

   * - array
     - organization
   * - tags
     - ``jg_ram_1r1w`` of one row per set, with the fields below for each way
   * - entries
     - four ``jg_ram_1rw`` of 128 bits, one per entry position, addressed by
       set and way, so an entry write needs no read of the line
   * - miss table
     - ``Cfg.SttMissMax + 2`` line misses (MSHRs) and 16 parked requests in flops
   * - write lines
     - the line and cleaned entries of each of up to 16 line writes waiting for
       their B response, in flops
   * - spare line
     - one line of four entries with the tag fields of a way, the line number
       and the MSHR that installed it, in flops
   * - bypass buffer
     - the four entries updated during a bypass and their valid bits, in flops
   * - refused-line slots
     - ``SttSlots`` (2) lines of four entries, each with its line number, a
       held, a poison and a known bit per entry and a count of writes in
       flight, in flops

.. list-table:: Tag row fields of one way
   :header-rows: 1
   :widths: 20 15 65

   * - field
     - bits
     - meaning
   * - ``valid``
     - 1
     - the way holds a line
   * - ``tag``
     - ``LineW - SetW``
     - line number above the set bits
   * - ``dirty``
     - 4
     - the entry is newer than DRAM
   * - ``lost``
     - 4
     - with ``dirty``, the entry is an update that DRAM refused and reads as
       poisoned. Without ``dirty``, the entry is unknown
   * - ``writing``
     - 1
     - a write of the line waits for its B response
   * - ``fails``
     - 2
     - failed writes of the line since its last good one, at most 2

The tag array holds no reset value, so the unit clears every row after reset,
one set per cycle, before it accepts a request or a maintenance step.

Unit boundary
-------------

Requests from the tag unit and fills from the DRAM master enter through a
``jg_skid``, and responses, DRAM requests and write data leave through one.
``mnt_ready_o``, ``mnt_done_o``, ``busy_o``, ``stat_o`` and the error port are
flops. A request therefore spends one more cycle at each edge of the unit.

Pipeline
--------

Every operation passes one in-order pipeline. Stage 0 picks one operation,
stage 1 reads the tag row from the registered operation, and stage 3 compares
the tags and decides. The entry arrays take the stage 3 access a cycle later
from flops (stage 4), and stage 6 carries the read data out as a response or as
a line write. Line reads and writes enter the DRAM request queue, parked
requests their MSHR list, and the MSHR of each line read the fill order queue,
from a register a cycle after stage 3. A read that stage 3 parks gives its
response slot back from a register too, a cycle later. The pipeline
never stalls. Stage 0 issues an operation only when every resource it may take
later is free for all operations in stages 0 to 3 and in that register: an MSHR
and a park entry for a request, a response slot for a read, and room in the
DRAM request queue and write-data queue for anything that may write a line.

Stage 0 takes, in this order: a B response of a line write, a fill ready to
install, a parked request to replay, a refill of UnitFlush, a maintenance step,
and a new request. An
install is followed by an empty slot. The installed line is written into the
entry arrays in the cycle after its stage 3, from the head of the fill queue,
which is popped in that cycle. An install that writes no line pops the fill, if
it is done with it, in the same cycle, and stage 0 takes the next install only
after that.

The tag row read in stage 1 does not see the rows written by the two operations
ahead of it. The row that stage 3 will need is therefore chosen in stage 2 and
registered. When the operation in stage 3 is valid and has the same set, its
outgoing row is taken, which holds every earlier write and its own. Otherwise the
most recent tag write is taken when its set matches. Stage 3 then chooses
between that register and the array row with a select from a flop, so the tag
compare and the decisions after it wait on no set compare.

Reads and writes
----------------

In stage 3 a request first looks for an active MSHR of its line. If there is
one, the request is parked behind it. Otherwise a hit on a known entry reads it
(a read) or writes it and sets its dirty bit (a write). A miss, or a hit on an
unknown entry, allocates an MSHR, parks the request and queues a one-beat read
of the line. A read response leaves stage 6 three cycles after the hit and
carries the request id and granule. Responses of different ids can return in
any order. A read of an entry whose ``lost`` and ``dirty`` bits are both set
returns the entry with the poison bit (bit 125) set.

Parked requests form one list per MSHR in arrival order. Fills return in request
order and go through the pipeline as installs. A fill of a line that is already
in the cache writes only its unknown entries into the way of the line.
Otherwise the install takes a free way, or else a clean way in round-robin
order. If every candidate way is dirty and no way of the set has a write in
flight, the install writes one of them back in place, clears its dirty bits and
is retried later, so the line stays in the cache until its B response. Only a
way with fewer than two failed writes since its last good one is written back
for an install. A way whose line still has parked requests or a write in flight
is never chosen, so every replay hits. While such a way exists, the install is
retried later. Once the line is in, the parked requests of that MSHR are
replayed in order, and the MSHR is freed when its last replay passes stage 3.
Requests to the line that arrive before then are parked too, so every operation
on one line takes effect in arrival order and a read sees every earlier write.

Spare line and bypass
---------------------

A set can hold four lines that DRAM keeps refusing to write, or lines whose
updates wait beside unknown entries. An install into such a set finds no free or
clean way, no way that may be written back, and no way that a replay or a B
response will release. It then takes the spare line, a fifth line in flops that
any set can use. The spare line has the fields of a way and is treated as one by
reads, updates, installs, line writes, B responses, UnitFlush, UnitDrop and
UnitZero. Reads of it return the entry from flops through stages 4 to 6. A fill
is written into the spare line in the empty cycle after its install, from the
head of the fill queue, as for a way. The install takes the spare line if it is
free or clean and the MSHR that last installed it has finished its replays. If
the spare line holds dirty entries with fewer than two failed writes, the
install writes it back and is retried later. While it is pinned or being
written, the install is retried later.

When the spare line itself is refused, the fill is served without a line (a
bypass). It stays at the head of the fill queue, installs wait, and the parked
requests of its MSHR are replayed against it in order:

* A read returns the entry from the fill, or from an earlier update of the same
  pass.
* An update is placed in a bypass buffer of four entries, and the whole line,
  the fill merged with every update of the pass, is written to DRAM at once as
  a line write with the updated entries as its mask. Only one such write is in
  stages 1 to 3 at a time.

Requests that arrive during the pass park on the MSHR and are replayed in the
same pass. After the last replay and its line write have left stage 6 the fill
is popped. The DRAM request queue keeps the line write ahead of any later read
of the line. A fill that failed once is read again under the same MSHR. After
the second failure it is bypassed as well: reads get ``err`` and updates are
kept poisoned in a slot, with no line write.

Refused-line slots
------------------

An update made during a bypass is also kept in a refused-line slot, so that it
is never lost on a write error. A slot belongs to one line and holds, for each
entry, its newest update with a held bit and a poison bit, and counts the line
writes that carry its entries. The update of a bypass takes the slot of its line
or a free one, sets the entry held, clears its poison bit and counts the line
write. B responses of those writes carry a slot bit through the write line
queue. A failed one poisons the held entries it carried and reports
ErrDramWrite with the line address when an entry is newly poisoned. A good one
clears the poison bits it carried, and when it is the last write in flight,
releases every held entry that is not poisoned. A slot is free once no entry is
held and no write is in flight. An update kept after a failed fill is held and
poisoned at once.

A line write always carries all four entries, so a slot also keeps the entries
that it does not hold, and a known bit marks those that equal the newest copy.
An update made with a good fill copies the other entries from the fill, and a
good fill that is served by bypass completes the slot of its line in the empty
cycle after its install. An update kept after a failed fill knows only its own
entries.

Every read answered in stage 3 first looks for a held entry of its line. A held
entry answers the read from flops, with the poison bit if it is poisoned. A line
that a slot holds entries of is never in a way or in the spare line. An install
of the line into a way or the spare line moves the held entries there as dirty
entries, ``lost`` set on those that are poisoned, and releases them from the
slot. An install after a failed fill keeps them beside unknown entries. UnitZero
releases the whole line. UnitFlush writes every slot whose entries are all known
and that has poisoned entries and no write in flight, with the held entries as
mask and the poison bit set, after the dirty ways and the spare line of the set.
A slot with unknown entries is not written. UnitFlush reads its line again (a
refill), and the fill completes the slot or moves its entries into the way or
spare line that it takes. A fill that no request waits for ends its bypass at
once, and one that takes the spare line does not pin it. Stage 0 holds the
replay of an update for a bypass while no slot is free for its line and some
slot still has a write in flight. If no slot can free, the update is written
without a slot, the unit reports ErrSttLost (code 9) with the line address and
enters the fatal state, in which every read response carries ``err``. The fatal
state ends with the first UnitZero, which only FORMAT sends.

Line writes
-----------

The line and the dirty entries of every line write are queued until its B
response. B responses of the table class return in order, so the head of that
queue names the line of each response. Every B response passes the pipeline as
an operation on the tag row of its line, which clears ``writing``. On an error
the entries of that write are marked dirty again, and the next eviction or
UnitFlush writes the line again. A good write clears ``fails``. Stage 0 starts
an operation that may write a line only while at most 13 line writes are
waiting. At most one install or bypass write and one maintenance
operation are in stages 0 to 3 at once, so with the request register no more
than three writes are still to be counted, and the queue of 16 cannot
overflow. The same bound keeps the
write-data queue of 4 from overflowing. A line write sets the poison bit of
every entry whose ``lost`` and ``dirty`` bits are set.

DRAM errors
-----------

Apart from reset and the fatal state, a table update is never dropped on a DRAM
error. Either it stays in the cache until it reaches DRAM, or it is given
up and read as poisoned, and reads never return an older entry without an
error.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - error
     - outcome
   * - first failed read of a line
     - The fill is not installed, and the line is read again under the same
       MSHR. The parked requests wait for the second fill.
   * - second failed read of a line
     - ``err_o`` reports ErrSttRead with the DRAM address of the line. The line
       is installed with all four entries unknown. Parked reads of unknown
       entries are answered with ``err`` set. Parked writes are applied with
       ``lost`` set, so each stays in the cache as a poisoned update. A later
       request to an unknown entry reads the line again, and that fill
       completes the unknown entries only.
   * - failed write of a line (eviction or UnitFlush)
     - The DRAM master reports ErrDramWrite. The line cannot have left its way,
       because ``writing`` kept it there. Its entries are dirty again and are
       written by the next eviction or UnitFlush.
   * - third failed write of a line in a row
     - The entries of that write get ``lost`` set and stay dirty, and
       ``err_o`` reports ErrDramWrite with the DRAM address of the line each time
       entries are newly poisoned. Reads of those entries return the poison bit.
       Later writes of the line carry the poison bit to DRAM. A new write of an
       entry clears its ``lost`` bit.
   * - failed write of a line from a bypass
     - ``err_o`` reports ErrDramWrite with the DRAM address of the line. The
       updates of that write stay in their slot, poisoned, until a later write
       of the line succeeds. UnitFlush writes them again.
   * - second failed read of a line that a bypass would serve
     - ``err_o`` reports ErrSttRead with the DRAM address of the line. Parked
       reads get ``err`` unless a slot holds their entry, and parked writes are
       kept poisoned in a slot. UnitFlush writes that slot only after a good
       read of the line. A second failed read of a line that takes the spare
       line installs it with every entry unknown, as for a way.
   * - update of a bypassed line that no slot can take
     - ``err_o`` reports ErrSttLost with the DRAM address of the line, and the
       fatal state fails every read until UnitZero.

A poisoned entry keeps the body of the update that DRAM refused. The tag unit
takes the sectors of an entry from its body, so a later write-back or ZERO of
the granule reuses or frees the sectors of that update. The sectors named only
by the older entry in DRAM were returned to the free list when the update was
made and are not named again. A line with unknown entries and dirty entries is
neither written nor evicted until a fill has completed it. UnitFlush reads such
a line again, so that the poisoned update reaches DRAM beside the entries that
DRAM holds, and UnitDrop keeps it.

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
       get its B response. A set whose dirty line still waits for the B response
       of an earlier write is visited again until it can be written. A visit
       writes each way, the spare line and each slot at most once, because a
       refused write makes its line dirty again at once. If a line write failed
       during the step, every set is visited once more. After that second pass
       the step ends even if a write failed again, and the failed lines stay
       dirty, so no line is written more than twice in one step. A line with dirty and unknown entries, and a slot with
       unknown entries, is not written. Instead the visit posts a read of it (a
       refill), which completes the unknown entries through a normal MSHR with
       no parked request. The visit stays on its set until every such line of
       the set has been read once, one at a time, and a second pass is made
       once the refills and writes of the first have ended. A refill that fails
       twice is reported with ErrSttRead and leaves the line as it was
   * - UnitDrop
     - holds new requests, waits until no miss is outstanding, and clears every
       tag row without writing anything, except the ways that hold dirty entries
       or wait for a B response. Those stay, poison and unknown entries
       included, so no update is lost. The drop after reset clears every row
   * - UnitZero
     - writes a zero line at the line address of the given granule without
       reading it, invalidates a cached copy and waits for the B response
   * - UnitSpill
     - not used by this unit, and acknowledged at once

``mnt_done_o`` pulses for one cycle when the step ends. Requests other than
those held by UnitDrop continue during every step.

Limits
------

* No path returns an older entry without an error, and no request waits
  without bound. A request is answered after at most two reads of its line.
  Before each read is installed, at most one write-back of a way or of the
  spare line and the B response of a write in flight may come first, and the
  replay of an update for a bypass may wait for the B responses of the slots'
  writes. With DRAM latencies of R and W cycles, this is about
  2 * (110 + 2R + 2W) cycles, the bound that the top-level tests check.
* There are two refused-line slots. Once both hold lines whose writes DRAM keeps
  refusing, or whose reads failed twice and that no UnitFlush has read again, a
  third line updated by bypass puts the unit in the fatal state, and every read
  fails until FORMAT.
* UnitDrop keeps the lines that UnitFlush could not write. In FORMAT, which
  has no UnitFlush before the drop, every dirty line survives the drop, and only
  those in the range are then cleared by UnitZero.
* UnitFlush takes about three cycles per set plus one pass per dirty line, and
  twice that after a write error or a refill. A line whose refills fail in
  both passes keeps its poisoned updates on chip until the next UnitFlush.

Timing and layout
-----------------

The layout runs ``jg_stt_layout``, which holds ``jg_stt`` with ``JgCfgLayout``
(64 sets), through the same flow and constraints as the other units.

A fill of the spare line and the completion of a slot are written in the cycle
after their install, because written in stage 3 they put the install decisions
on the enables of 512 entry flops, with a worst setup slack of −15.5 ps and
−6.9 ps. In the full-size build (``make synth``) the longest path of the unit
runs from the stage 3 operation through the install decisions into the failure
count of the spare line. The unit alone at full size (``make synth
SYN_TOP=jg_stt``) was not synthesized on this RTL.

.. list-table:: Synthesis of the layout configuration (synthesis step of ``make pnr-jg_stt_layout``)
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - worst setup slack, before repair
     - +224.3 ps
   * - registers
     - 16,635

The cells and the slack by the estimate of the layout are given in the
implementation document (Repaired RTL). Before repair the worst path runs from
the active flags of the MSHRs (``u_mshr.active_q``) into the set counter of the
maintenance scan. The latest path of the layout estimate runs from the stage 3
operation into an entry of the refused-line slots (``u_slots.entry_q``).

The layout figures of the unit are in the implementation document (Repaired
RTL), and the table below gives the other figures of that layout.

.. list-table:: Layout (``make pnr-jg_stt_layout`` at ``4b50ea0``)
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - hold buffers
     - 1,530
   * - macros
     - 18
   * - design area
     - 16,110 um²
   * - utilization
     - 42 %

Verification
------------

The unit testbench runs the pressure build (8 sets) against a flat model of the
table and an in-order DRAM model with random latency, random backpressure and
chosen lines that fail reads or writes a given number of times. A second unit
in the layout configuration (64 sets), with an in-order DRAM model of its own,
serves the last test. Its tests run in sequence in one simulation. A failed check prints a ``FAIL`` line and
the following tests still run, and the suite fails at its end if any check
failed.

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
   * - stt_spill
     - UnitSpill ends with no line read or written
   * - stt_read_error
     - three reads on a failing line get ``err``, one ErrSttRead event with the
       line address, then a retry succeeds
   * - stt_fill_retry
     - a line read fails once, and the write and two reads parked on it take
       effect with no error event
   * - stt_fill_give_up
     - a line read fails twice. The parked read gets ``err``, one ErrSttRead
       event names the line, the parked write reads back with the poison bit,
       the other entry is read again from DRAM, and after UnitFlush DRAM holds
       the poisoned update beside the untouched entries. A new write clears
       the poison
   * - stt_drop_keeps_dirty
     - a poisoned line and a line whose two writes failed survive UnitDrop,
       read back their updates, and reach DRAM once it takes writes again
   * - stt_stuck_set
     - four lines of one set refuse every write. Reads of four other lines of
       the set, two updates of one of them and reads of the refused lines all
       complete within 4,000 cycles through the spare line, the refused lines
       are written at most twice, and no error event is seen. Then the spare
       line is refused too, and reads and an update of other lines of the set
       complete within 4,000 cycles by bypass, the update is written with its
       line, and after UnitFlush DRAM holds every update, the given-up ones
       poisoned
   * - stt_flush_refill
     - a write parked on a line whose fill fails twice is written by UnitFlush
       beside the entries that DRAM holds, once the line can be read. While it
       cannot, UnitFlush ends without writing the line
   * - stt_slot_flush
     - four ways and the spare line of one set refuse every write. A slot freed
       by one line is taken by a line whose read fails twice, and a second line
       keeps an update whose write fails. While the first line cannot be read,
       UnitFlush writes the second slot and not the first. Once it can,
       UnitFlush writes the first line exactly once. A third line whose read
       fails twice is installed, with its kept update, once DRAM takes writes
       again, and DRAM then holds every update, the kept ones poisoned, beside
       the entries that it held
   * - stt_slot_fill
     - four ways and the spare line of one set refuse every write. The fill of
       a read completes the slot of a line whose read failed twice, so
       UnitFlush writes that slot without reading its line, and reads the line
       of a second incomplete slot exactly once before writing it. Two more
       lines with kept updates take the spare line and a way that UnitZero
       freed, every entry reads back, the kept ones poisoned, and DRAM holds
       them after UnitFlush
   * - stt_error_stress
     - 3,000 random reads and writes over two sets, with UnitFlush now and then,
       while four lines of one set refuse every write and random lines fail one
       or two reads. Every answer is the model's entry, its poisoned form or an
       error, and after recovery DRAM holds the model's entry or its poisoned
       form. If an update found no slot, UnitZero ends the fatal state before
       the next test
   * - stt_victim_retry
     - four dirty lines of one set, each of whose first write fails, are pushed
       out by three misses. Every line is written exactly twice, DRAM equals
       the model after UnitFlush, and no error event is seen
   * - stt_write_pending_evict
     - a line write fails and the DRAM model holds its B response until five
       misses to its set have been answered, so at least one install meets
       the line in flight. The line is written exactly twice and DRAM equals
       the model
   * - stt_write_poison
     - a line whose every write fails gets no event from the two writes of the
       first UnitFlush and one ErrDramWrite event with the line address from
       the third write. The entry reads back poisoned, its neighbour does not,
       and once DRAM takes writes again UnitFlush leaves the poisoned entry in
       DRAM, where it is read after UnitDrop
   * - stt_write_retry
     - a line write fails once during UnitFlush, and the step writes the line
       exactly twice and leaves it in DRAM
   * - stt_write_give_up
     - a line whose every write fails is written exactly twice by UnitFlush,
       which then ends, and the next UnitFlush writes it
   * - stt_reset_traffic
     - reset in the middle of traffic, then a read
   * - stt_flush_bound
     - layout configuration, seven lines of one set. Before each UnitFlush
       one more line refuses every write and its four entries are written.
       Every step ends within 20,000 cycles with no line written more than
       twice, the only error events are write errors of the refused lines,
       every entry reads back as written or poisoned, and once DRAM takes
       writes UnitFlush leaves every entry in DRAM

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 20 50

   * - cover property
     - module
     - test plan cover point
   * - ``cp_misses_outstanding``
     - ``jg_stt_mshr``
     - ``Cfg.SttMissMax`` line misses outstanding
   * - ``cp_forward_last``, ``cp_forward_second``
     - ``jg_stt_lookup``
     - tag row forwarded from the last and from the second last tag write
   * - ``cp_scan_waits_pipeline``
     - ``jg_stt_maint``
     - maintenance scan waiting for a busy pipeline
   * - ``cp_unit_spill``
     - ``jg_stt_maint``
     - UnitSpill reaching the table cache
   * - ``cp_install_present``
     - ``jg_stt_lookup``
     - install of a line already present
   * - ``cp_victim_written_in_place``, ``cp_write_error_line_kept``
     - ``jg_stt_lookup``
     - victim line whose DRAM write fails
   * - ``cp_install_waits_for_write``
     - ``jg_stt_lookup``
     - line that would be evicted while its write waits for the B response
   * - ``cp_write_give_up``
     - ``jg_stt_lookup``
     - line given up after repeated write errors
   * - ``cp_fill_give_up_write_kept``
     - ``jg_stt_lookup``
     - write parked on a line whose fill fails twice
   * - ``cp_drop_keeps_line``
     - ``jg_stt_lookup``
     - UnitDrop keeping a line that DRAM has not taken
   * - ``cp_install_spare``, ``cp_spare_written_in_place``,
       ``cp_spare_write_error_kept``
     - ``jg_stt_lookup``
     - fill of a set with no way to take, installed in the spare line
   * - ``cp_install_bypass``, ``cp_bypass_read``, ``cp_bypass_write``
     - ``jg_stt_lookup``
     - fill of a set with no way and a refused spare line, served by bypass
   * - ``cp_install_stuck_fill_retry``
     - ``jg_stt_lookup``
     - failed fill of a set with no way and a refused spare line, read again
   * - ``cp_bypass_failed_fill``
     - ``jg_stt_lookup``
     - fill of a set with no way and a refused spare line that failed twice,
       served by bypass
   * - ``cp_slot_kept``, ``cp_slot_poisoned``
     - ``jg_stt_slots``
     - update of a bypassed line kept in a slot, and its write refused
   * - ``cp_slot_completed``
     - ``jg_stt_slots``
     - slot with unknown entries completed by a fill
   * - ``cp_slot_merged``, ``cp_slot_refill``
     - ``jg_stt_decide``
     - held entries moved into the way or spare line that their line takes,
       and UnitFlush reading a slot's line again
   * - ``cp_bypass_no_replay``
     - ``jg_stt_port``
     - bypassed fill that no request waits for
   * - ``cp_flush_refill``, ``cp_refill_read``
     - ``jg_stt_lookup``
     - UnitFlush reading a line with updates beside unknown entries
   * - ``cp_flush_second_pass_refill``
     - ``jg_stt_maint``
     - second UnitFlush pass after a refill
