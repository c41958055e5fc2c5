jg_tag: compressed-cache tag store
==================================

Design
------

jg_tag holds the tags of the compressed cache and sequences every operation
that reads or changes them: fills for the granule buffer, write-back inserts
from the encoders, evictions to DRAM and maintenance. The store has
``Cfg.TagSets`` x ``Cfg.TagWays`` entries (512 x 4 in the full build). A tag
index is ``{set, way}``, so every entry has a home row. The set of a granule is
the XOR fold of its 27-bit number onto the set index: bit ``i`` of the granule
goes to bit ``i mod log2(TagSets)``.

A lookup reads the four entries of the home row. When the granule is in none of
them, it follows the set's overflow chain, one entry per RAM access, from a head
pointer kept per set. A new tag takes a free home way when there is one.
Otherwise it takes any free entry from the free list and is linked in at the
head of the chain. A chain holds at most ``Cfg.ChainMax`` (4) entries. An entry
of row ``r`` can be a chain member of another set, so the free list can always
serve any granule.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - array
     - size (full build)
     - contents
   * - match RAMs
     - 4 x 512 x 39
     - one RAM per way: granule, next valid, next index
   * - head RAM
     - 512 x 11
     - chain head pointer per set
   * - payload RAM
     - 2,048 x 119
     - ``jg_tag_pay_t``: format, length, dirty, poison, eight sub-block
       pointers or the trivial bytes
   * - free list
     - 2,048 x 11
     - FIFO of freed indices, in a 1R1W RAM
   * - demand order
     - 2,048 x 11
     - FIFO of tags in the order they turned dirty, in a 1R1W RAM
   * - flops
     - 7 bits per tag, 4 bits per set
     - per tag: used, linked, busy, dirty, read since allocated, and whether
       it is in the free list or the demand order. Per set: head valid and
       chain length.

Entries that were never handed out are served from a bump pointer, so the free
list needs no initialization after reset or a drop. The next free entry waits
in a head register, refilled from the list or the bump pointer in the cycle it
is taken, so an allocation sees a flop and not the list behind it. A free home
way is taken directly, which leaves its index in the free list. Such stale
indices are discarded when they reach the head register, and an index is never
listed twice, so the list cannot overflow.

Lookup pipeline
---------------

Every tag operation goes through one pipeline, which is what keeps a granule to
at most one tag.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - action
   * - issue
     - picks a chain hop, a pending RAM write, a replay, or a new operation
       (round robin over 11 requesters), in that order, and reads the match and
       head RAMs. The home set of every requester is hashed ahead of the grant
   * - wait
     - RAM access. The linked flags of the row read and the head flag of the set
       are copied from the tag flops into the pipeline register here, together
       with the pending decision of the cycle before
   * - compare
     - applies the decision of the cycle before to the linked flags, compares
       the four ways with the granule, or one chain entry, and sends a chain
       hop straight back to the issue stage
   * - decide
     - checks the flops, answers the requester, allocates, marks busy, unlinks,
       queues at most one RAM write, and starts the payload read of a hit

A home hit reaches the decide stage 3 cycles after issue, and every chain hop
adds 2 cycles. The decide stage changes at most one set per cycle. Any
operation of that set still in flight is marked stale and restarts from its
home row, and so is any operation that read the row in which an entry was just
allocated. New passes are not issued while the RAM write is pending.

A decision reaches the tag flops one cycle later, from a register. Each stage
checks its pass against that register, and the compare stage corrects the
linked flags of its row from it, so no decision feeds a pipeline register in
the cycle it is made. Every other pass of the same set is stale once the
decision is registered, and so is every pass that read the row of a new entry.
Three readers can still meet the pending change, and see it through a bypass: the free-list head and the home-way check of an allocation
(whose chain walk did not read the home row) see a pending allocation, and the
decide stage sees a pending busy flag, because a hit marks no pass stale.

Operations on a tag index whose granule is unknown (victims, flush) first read
that entry, then restart from the granule's home row through the replay queue.

The payload RAM is driven from a request register. A hit loads it straight from
the decide stage, ahead of every other requester, so its payload arrives 3
cycles after the decision. Other requesters go through a round-robin arbiter
into the same register.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - module
     - contents
   * - ``jg_tag``
     - the units below, the insert sequencer and the status outputs
   * - ``jg_tag_lookup``
     - match and head RAMs, pipeline registers and stale checks
   * - ``jg_tag_state``
     - pending decision register, tag flops, clear sequence and replacement
       events
   * - ``jg_tag_issue``
     - issue stage: requester arbitration and RAM controls
   * - ``jg_tag_compare``
     - compare stage
   * - ``jg_tag_decide``
     - decide stage
   * - ``jg_tag_free``
     - free list, head register and bump pointer
   * - ``jg_tag_pay``
     - payload arbiter, request register and RAM
   * - ``jg_tag_ports``
     - the shared ports, the owner-update register and the retry kick
   * - ``jg_tag_port``
     - a shared output port: round-robin arbiter and ``jg_skid``
   * - ``jg_tag_take``
     - a registered ready for the sub-block and sector offers
   * - ``jg_tag_fills``
     - the eight fill slots and the dispatch of fill requests
   * - ``jg_tag_evicts``
     - the eviction slots, their control, maintenance and the release queue
   * - ``jg_tag_evict_wait``
     - the evictions that a fill or an insert which waited for an entry or a
       sub-block must see done before it answers
   * - ``jg_tag_fill``, ``jg_tag_ins``, ``jg_tag_evict``, ``jg_tag_evict_ctl``,
       ``jg_tag_maint``, ``jg_tag_release``
     - the sequencers
   * - ``jg_tag_arb``, ``jg_tag_idx_fifo``
     - round-robin arbiter that holds its winner while the port stalls and then
       moves priority past it, index FIFO in a 1R1W RAM

Unit boundary
-------------

Every output to another unit comes from a flop.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - outputs
     - source
   * - table requests, gathers, scatters, decode jobs, fill responses, returned
       sub-blocks and sectors, output-buffer reads, sub-block writes
     - ``jg_skid`` behind the arbiter or the sequencer
   * - ``claim_rel_o``, ``err_valid_o`` and ``err_o``
     - ``jg_skid`` with ready tied high
   * - ``fill_req_ready_o``
     - flop, set while a fill slot is idle and not started in this cycle
   * - ``ins_ready_o``, ``mnt_ready_o``
     - flop that mirrors the idle state of the sequencer
   * - ``sb_free_ready_o``, ``sec_alloc_ready_o``
     - flop, set a cycle after a requester is picked (see Sub-block and sector
       takes). One take per cycle
   * - ``vic_ready_o``, ``vic_need_o``
     - flops. Ready is set only when the operation slot is free in the next
       cycle, and a victim offered then goes ahead of every other source
   * - ``release_valid_o``, ``ins_done_valid_o``, ``mnt_done_o``, ``mnt_err_o``,
       ``busy_o``, ``stat_o``, ``gen_evt_o``, ``lookup_o``
     - flops, one cycle after the event
   * - ``dcmp_done_ready_o``, ``stt_rsp_ready_o``
     - constant high

An insert leaves its data state only once its last sub-block write has left the
skid, so the write lands before busy is cleared.

Busy tags
---------

A tag is busy while a decode reads its sub-blocks, while an insert writes it,
and while it is written to DRAM. Only the owner clears busy, through a single
state-update port that also carries the dirty changes. An update reaches the tag
flops one cycle after its grant, from a register. An operation that finds
its tag busy is answered ``Wait`` and retries when the tag's busy flop clears,
so it holds no pipeline slot. A busy tag is never dropped. Resource waits
(``WaitRes``: no free entry, or a chain that is full of busy members) retry
when an entry is freed or a busy tag is released, and otherwise every 64
cycles.

Fills
-----

Eight fill slots take fill requests from the buffer. Each slot issues a lookup
and then proceeds as below.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - lookup result
     - response
   * - hit, poisoned
     - ``FillError``
   * - hit, ZERO or TRIVIAL
     - ``FillZero`` or ``FillTrivial`` from the payload
   * - hit, LZ4 or RAW
     - decode job, sent in the cycle the payload arrives, then ``FillDecoded``,
       or ``FillError`` with ``ErrMalformed``
   * - miss
     - table read with the slot number as ``id``, held while ``UnitZero`` of
       the granule runs (see Maintenance), then as below
   * - table entry poisoned, or table read error
     - ``FillError``
   * - table entry ZERO or TRIVIAL
     - ``FillZero`` or ``FillTrivial``, no tag
   * - TRIVIAL entry that is not the trivial block, LZ4 length 0 or over 1,024
     - ``FillError`` with ``ErrMalformed``
   * - table entry LZ4 or RAW
     - busy tag, ``subblocks_for`` sub-blocks, gather of ``ceil(length/64)``
       beats (16 for RAW), payload write, then decode as for a hit
   * - gather error
     - sub-blocks returned, tag dropped, ``FillError`` with ``ErrGather``

Busy is cleared before the response is sent. ``stat_o.tag_hit`` and
``stat_o.tag_miss`` pulse once per fill, when its lookup is answered.

Sub-block and sector takes
--------------------------

The sub-block pool and the sector manager offer one pointer at a time. The
fill slots and the insert sequencer share the sub-block offer, and the eviction
slots share the sector offer. The requester that is served next is picked a
cycle ahead, so ready is a flop. It is served until it has every pointer it
needs, one per cycle, and the next requester is then picked round robin. Each
requester raises a second flag beside its request while it needs more than the
pointer being taken. The winner is kept after a take only with this flag,
because a requester may stop asking in the cycle after its last take. Otherwise
the next winner is picked from the other requesters, whose requests stay up
until they are served.

A fill that misses on a RAW granule takes its eight sub-blocks in eight
consecutive cycles when the pool offers one in each, and offers its gather in
the cycle after the last take. Fills that miss on the same table line get their
table entries together, and the first of them does not wait for the
sub-blocks of the others. In a stream of RAW granules read from DRAM its gather
therefore leaves 15 cycles after the table entry arrives, where sub-blocks
shared round robin at one take every other cycle held it for about 60.

Inserts
-------

The insert sequencer takes one insert at a time. It looks the granule up, or
allocates a tag, and marks it busy. It reuses the tag's sub-blocks in order,
takes more from the pool when the granule grew and returns the surplus when it
shrank. It reads ``ceil(length/64)`` output-buffer words (16 for RAW, none for
ZERO and TRIVIAL) and writes them to the sub-blocks, at most four reads ahead
of the writes. It then writes the payload with the dirty bit set, releases the
encoder for LZ4 and RAW, and pulses ``ins_done``.

An insert into a dirty tag pulses ``claim_rel_o``, because the tag already
holds a claim. An insert into a clean or new tag moves the job's claim to the
tag.

Evictions
---------

Two eviction slots write dirty tags to DRAM. An eviction marks the tag busy,
reads its payload and its table entry, reuses the old sectors in order, takes
``new - old`` more from the sector manager and scatters the sub-blocks. After
the scatter is done it writes the table entry (sector pointers, or the 14-byte
trivial block, or a ZERO entry), returns the surplus old sectors, pulses
``claim_rel_o``, and clears busy and dirty. A victim eviction then drops the tag
unless the tag was looked up while the eviction ran.

A scatter error is reported as ``ErrDramWrite`` with the DRAM address of the
first sector. The sectors taken for that attempt are returned before busy is
cleared, the table entry is not written and the tag stays dirty. A table read
error abandons the attempt with nothing allocated.

Evictions start for four reasons.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - reason
     - rule
   * - chain limit
     - an allocation in a set whose chain is full drops a chain member that is
       not busy. A clean member is preferred, then one that has been read since
       it was allocated, then the newest. An over-full set is usually read in
       turn, and the member read last is the one least likely to be wanted
       next. When every candidate is dirty, the chosen one is evicted first
       and the waiting allocation then drops it as a clean member.
   * - victim
     - while an allocation finds no free entry or a sub-block request waits on
       an empty pool, victims are taken from jg_gen. Clean victims are dropped
       at once and dirty ones evicted first. A dirty victim is evicted only if
       the allocation still waits in the cycle it is taken and no dropped tag
       is in the release queue or waiting for its drop, and is skipped
       otherwise, because the entry or sub-blocks on their way back may end the
       wait. While fewer than
       ``regs_i.sba_low`` sub-blocks are free, victims are also taken to keep a
       reserve (see below). ``vic_need_o`` is high while a victim is needed and
       none is offered. No victim is taken while a flush scans the store.
   * - demand
     - while ``demand_i`` is high, dirty tags are evicted in the order they
       turned dirty. A tag is listed one cycle after it turns dirty, and leaves
       the list one cycle after its eviction starts. Entries of the order that
       are no longer dirty are skipped. The head is checked in the cycle before
       it is used, and a head that turned dirty since is kept.
   * - flush
     - ``UnitFlush`` scans for dirty tags in two passes, so a tag whose write
       failed in the first pass is tried once more. A failure in the second pass
       ends the step with ``mnt_err_o`` and ``ErrFlushRetry`` for that granule,
       and the failed tags stay dirty.

Dropped tags go to a release queue. It reads the payload, returns the
sub-blocks to the pool and then frees the entry.

The reserve below ``regs_i.sba_low`` is kept only while host work is recent. A
victim is wanted for it within 16 cycles of the last accepted fill request,
insert or sub-block take, and only while the release queue is empty. Such a
victim is dropped when clean and skipped when dirty. Every fill, insert and
sub-block take serves a host transfer that is not yet answered, so the last
victim for the reserve is taken at most 17 cycles after the last of them, and
its drop needs no DRAM access. jg_gen falls idle at most 18 cycles after its
last request, so both end inside the 64 cycles that the interface
specification (Power) allows after the last host response, at every value of
``SBA_LOW``. A dirty victim is not evicted for the reserve, because its
eviction waits on a DRAM write and would outlast that limit by the DRAM
latency. An allocation that waits takes victims at any time, so it cannot wait
for ever.

Answers after a wait
--------------------

An eviction started for an allocation can outlast the allocation. Two victims
are often evicted side by side, and the first may free all that the waiting
requests need. The other one then writes its table entry and releases its tag
one DRAM write latency later. A fill or an insert that waited for an entry or a
sub-block therefore answers only once the evictions started for it are done.
It records the victim evictions taken while it waits (followed from the take
to the slot that the victim's lookup starts) and the chain-limit evictions
started while it waits. A fill writes its payload, and so sends its decode job
or its gather error, only after they are done. An insert gives its tag back and
then holds ``ins_done`` until they are done. A fill or insert that did not wait
answers as before, with no added cycle. The eviction's drop and release follow
within about 20 cycles, inside the 64 cycles that the interface specification
(Power) allows after the last host response.

Maintenance
-----------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - step
     - action
   * - ``UnitFlush``
     - evicts every dirty tag as above, keeps the tags valid and clean, pulses
       ``mnt_done_o``
   * - ``UnitDrop``
     - waits until no operation is in flight, sends a drop event for every
       entry in use (two per cycle), clears the store, the free list and the
       demand order, pulses ``mnt_done_o``. No sub-block or claim is returned,
       because the sub-block pool and the sector manager are reset in the same
       command.
   * - ``UnitZero``
     - holds the fills of the granule (see below), waits until the granule's
       tag is not busy, drops it (its sub-blocks go to the release queue, and
       ``claim_rel_o`` pulses if it was dirty), reads the table entry, writes it
       as ZERO, releases the held fills and returns the sectors after the write.
       A read answered with ``err`` is repeated, up to four reads in all. When
       the fourth read fails, the entry and its sectors are left unchanged,
       error code 7 is reported with the host address of the granule, and the
       step ends with ``mnt_err_o``
   * - ``UnitSpill``
     - nothing to do, ``mnt_done_o`` at once

A fill that misses must not read the old table entry while ``UnitZero`` of
its granule runs, because it would install a tag with the old data after the
drop and gather sectors that the step returns. From the cycle after the step is
accepted until its table write is sent, a fill of the granule that misses waits
before its table read. Each fill slot compares its granule with that of the step
into a register, so it sees the hold one cycle later. The step therefore waits
one more cycle and then until no fill of the granule has a table read issued or
an entry that is not yet in a busy tag, and until the insert sequencer holds no
insert of the granule. Such a fill or insert then leaves a tag that the drop
finds, waiting on it if it is busy. The hold adds no cycle to a fill that does
not meet it.

Replacement events
------------------

The decide stage reports alloc, hit, drop and busy set on ``gen_evt_o[0]``. The
state-update port reports busy clear and dirty set or clear on ``gen_evt_o[1]``.
During ``UnitDrop`` both channels carry the drop events. ``lookup_o`` pulses
once for every new fill or insert lookup.

Budgets
-------

Measured in the unit testbench (``tag_chain``) with every neighbour ready, from
the accepted fill request to the decode job at the unit's port, boundary
registers included:

.. list-table::
   :header-rows: 1

   * - path
     - budget
     - measured
   * - fill request to decode job, home hit
     - 8 cycles
     - 8 cycles
   * - fill request to decode job, fourth chain entry
     - 16 cycles
     - 16 cycles

The fill response leaves through a boundary register, one cycle later than the
decode done would allow otherwise. That is the only cycle the unit adds to a
compressed-cache hit.

Synthesis
---------

In the full-size synthesis of the block (``make synth``) the worst path of the
unit ran from a decision (``u_lookup.s3_q``) into the linked flags of the
compare stage (``u_lookup.s2_linked_q``), at −242 ps before repair. The
decision now reaches the stages only from the pending register. In the present
full-size build the unit's worst path before repair lies in the lookup, and its
slack is given in the implementation document (Repaired RTL).

On an earlier RTL the full-size unit alone (``make synth SYN_TOP=jg_tag``, 2,048
tags) missed the clock before repair, on paths from the flush pointer of the
eviction control (``u_evicts.u_evict_ctl.flush_ptr_q``) into that pointer or
into the operation register (``op_q``). The unit alone at full size was not
synthesized on the present RTL.

Layout
------

The unit is laid out at the layout configuration (``JgCfgLayout``: 64 sets, 256
tags) through the wrapper ``jg_tag_layout``, with ``make pnr-jg_tag_layout``.
The synthesis and layout figures of the unit are in the implementation document
(Repaired RTL).

Verification
------------

The unit testbench connects jg_tag to jg_gen and to behavioural models of the
buffer, the encoders, the decoder, the table, the sub-block pool and array, the
sector manager and the DRAM. A reference store of granule contents checks every
decode job byte by byte against the sub-blocks it points to, every trivial and
zero answer, and, after a flush, the table and DRAM image of every granule.
The models also check that no sub-block or sector is returned twice, that no
sector leaks and that no claim is left after a flush. The single-tag invariant
is checked at every allocation.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - contents
   * - ``tag_random``
     - 1,500 inserts of every format (5% poisoned), fills and ZERO steps on 96
       granules over 32 tags, flush, image check, drop, 4,000 fills from DRAM,
       second flush
   * - ``tag_chain``
     - nine granules of one set, latency of the home and chain hits, chain-limit
       eviction
   * - ``tag_gen_period_max``
     - ``tag_random`` with ``GEN_PERIOD`` 0 (65,536 lookups)
   * - ``tag_gather_err``
     - gather errors under random traffic, then flush and read back
   * - ``tag_scatter_err``
     - DRAM write errors under random traffic, a flush in which every write
       fails (must end with ``mnt_err_o``), then a clean flush and read back
   * - ``tag_stats``
     - one hit or miss pulse per fill of inserted and dropped granules
   * - ``tag_zero_fill``
     - 40 granules held only in DRAM, each filled once, from 8 cycles before
       to 31 cycles after the start of its ``UnitZero``, then 40 more at random
       offsets with random neighbour timing. A fill accepted after the start must
       answer zero and must not read the entry before the ZERO write, and a
       fill after the step must answer zero.
   * - ``tag_zero_insert``
     - the ninth granule of a set whose eight tags are dirty is inserted, and
       its ``UnitZero`` is requested 0 to 7 cycles after the insert was
       accepted, eight times with every neighbour ready and eight times with
       random timing.
       A fill after the step must answer zero, and the flush must leave no
       claim.
   * - ``tag_zero_read_err``
     - every read of the entry fails during ``UnitZero`` of a clean and of a
       dirty granule: four reads, entry and sectors unchanged, one code 7 with
       the granule's address and ``mnt_err_o``. Both granules then read as
       their entries name, and a later ``UnitZero`` zeroes one of them.
   * - ``tag_reserve``
     - with every tag dirty and the sub-block pool held empty, no victim may be
       wanted or taken more than 17 cycles after the last fill, insert or
       sub-block take. A fill whose table entry arrives 80 cycles after its
       request must see victims taken within the window and none evicted, and
       must get a victim once it waits on the empty pool
   * - ``tag_victim_idle``
     - 24 granules are stored in DRAM, every tag is made dirty and DRAM writes
       take 400 cycles. In 12 rounds, three new granules are inserted and then
       two to four of the stored granules are filled at once, so that the
       allocations wait for dirty victims. After each group, no table request,
       transfer, sector or sub-block handshake, claim release, victim take or
       busy unit may come more than 64 cycles after the last fill response or
       ``ins_done``. At least 12 tags must be written to DRAM
   * - ``tag_arb_order``
     - a stand-alone ``jg_tag_arb`` with three requesters and random ready:
       strict round-robin order, also for requests that arrive while the winner
       is held

.. list-table::
   :header-rows: 1

   * - cover property
     - module
     - test plan cover point
     - hit by
   * - ``cp_hit_fourth_chain_entry``
     - ``jg_tag_lookup``
     - hit on the fourth chain entry
     - ``tag_chain``, ``tag_random``
   * - ``cp_chain_limit_eviction``
     - ``jg_tag_lookup``
     - chain at its limit
     - ``tag_chain``, ``tag_random``
   * - ``cp_busy_tag_wait``
     - ``jg_tag_lookup``
     - busy tag waits
     - ``tag_random``, ``tag_scatter_err``
   * - ``cp_insert_under_eviction``
     - ``jg_tag``
     - insert into a tag under eviction
     - ``tag_random``, ``tag_scatter_err``

The cover points were counted in Verilator with ``--coverage-user`` on the unit
testbench, seed 1.
