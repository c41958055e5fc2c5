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
list needs no initialization after reset or a drop. A free home way is taken
directly, which leaves its index in the free list. Such stale indices are
discarded when they reach the head of the list, and an index is never listed
twice, so the list cannot overflow.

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
       head RAMs
   * - wait
     - RAM access
   * - compare
     - compares the four ways with the granule, or one chain entry, and sends a
       chain hop straight back to the issue stage
   * - decide
     - checks the flops, answers the requester, allocates, marks busy, unlinks,
       and queues at most one RAM write

A home hit reaches the decide stage 3 cycles after issue, and every chain hop
adds 2 cycles. The decide stage changes at most one set per cycle. Any
operation of that set still in flight is marked stale and restarts from its
home row, and so is any operation that read the row in which an entry was just
allocated. New passes are not issued while the RAM write is pending.

Operations on a tag index whose granule is unknown (victims, flush) first read
that entry, then restart from the granule's home row through the replay queue.

Busy tags
---------

A tag is busy while a decode reads its sub-blocks, while an insert writes it,
and while it is written to DRAM. Only the owner clears busy, through a single
state-update port that also carries the dirty changes. An operation that finds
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
     - decode job, then ``FillDecoded``, or ``FillError`` with ``ErrMalformed``
   * - miss
     - table read with the slot number as ``id``, then as below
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
     - while an allocation finds no free entry, sub-blocks are below
       ``regs_i.sba_low`` or a sub-block request waits on an empty pool, victims
       are taken from jg_gen. Clean victims are dropped at once and dirty ones
       evicted first. ``vic_need_o`` is high while a victim is needed and none
       is offered. No victim is taken while a flush scans the store.
   * - demand
     - while ``demand_i`` is high, dirty tags are evicted in the order they
       turned dirty. Entries of the order that are no longer dirty are skipped.
   * - flush
     - ``UnitFlush`` scans for dirty tags in two passes, so a tag whose write
       failed in the first pass is tried once more. A failure in the second pass
       ends the step with ``mnt_err_o`` and ``ErrFlushRetry`` for that granule,
       and the failed tags stay dirty.

Dropped tags go to a release queue. It reads the payload, returns the
sub-blocks to the pool and then frees the entry.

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
     - waits until the granule's tag is not busy, drops it (its sub-blocks go to
       the release queue, and ``claim_rel_o`` pulses if it was dirty), reads the
       table entry, writes it as ZERO and returns its sectors after the write
   * - ``UnitSpill``
     - nothing to do, ``mnt_done_o`` at once

Replacement events
------------------

The decide stage reports alloc, hit, drop and busy set on ``gen_evt_o[0]``. The
state-update port reports busy clear and dirty set or clear on ``gen_evt_o[1]``.
During ``UnitDrop`` both channels carry the drop events. ``lookup_o`` pulses
once for every new fill or insert lookup.

Budgets
-------

Measured in the unit testbench with every neighbour ready:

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
