jg_sec: sector manager
======================

Design
------

jg_sec allocates the 256-byte DRAM sectors of the data region and keeps the
claims that reserve sectors for dirty data. It knows the exact number of free
sectors, which are held in five places:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - place
     - contents
   * - return buffer
     - sectors returned by the tag unit, ``Cfg.SecRetDepth`` (64) entries
   * - allocation pool
     - sectors refilled from the DRAM stack, ``Cfg.SecPoolDepth`` (64) entries
   * - offer register
     - the sector offered on ``alloc_sector_o``
   * - DRAM stack
     - a chain of list sectors from ``FREE_HEAD``
   * - untouched range
     - sectors ``BUMP`` to ``DATA_LAST``

The unit is split into these modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``jg_sec``
     - allocation offer, return buffer and pool, spill sources and the
       rewrite of a listed offer
   * - ``jg_sec_count``
     - free count, claim count, available count, watermarks and claim grant
   * - ``jg_sec_mnt``
     - maintenance steps, the registered format decodes and the region size
   * - ``jg_sec_list``
     - list engine that reads and writes list sectors, with a buffer of one
       list sector
   * - ``jg_sec_queue``
     - flushable queue used for both on-chip pools

Every output that goes to another unit is driven by a flop. The offer,
``free_ready_o``, ``claim_ready_o``, ``demand_o``, ``mnt_ready_o``,
``mnt_done_o``, the DRAM client's valids, ready and last, and the status
outputs are registers. ``free_ready_o`` is registered from the next return
buffer count, so it is exact. ``BUMP`` and ``busy_o`` are registered from the
state of the cycle before, and ``busy_o`` also stays high in the cycle after
each event that changes a count.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - parameter
     - use
   * - ``Cfg.SecRetDepth``
     - return buffer entries, and the batch of a spill of a full return buffer
       (at most the list length)
   * - ``Cfg.SecPoolDepth``
     - allocation pool entries
   * - ``ListWords``
     - words of a list sector, 64. The proofs use 2, so that a list sector
       is one beat

Allocation
----------

The offer register is loaded from the return buffer first, then from the
allocation pool. With both empty, it waits for a refill while the DRAM stack
holds list sectors, and otherwise takes the next sector of the untouched range.
A refill starts only when the offer register and both pools are empty, so list
sectors stay in DRAM until they are needed. Returned sectors enter the return
buffer, and when it is full while a sector is offered, its 64 sectors are
spilled to DRAM. If the offer register is empty or allocated in that cycle, it
takes the head of the return buffer instead, and the spill waits until the
buffer is full again. Otherwise the offer would wait for the refill of the list
sector just written.

While a spill runs, the offer register is not loaded from the pools, because
the spill counted their sectors when it started. A refill also waits for the
spill to end, so in that time the offer register is loaded from the untouched
range, once the spill no longer needs the offered sector or a list sector from
that range.

List sectors
------------

A list sector holds 64 words of 32 bits. Word 0 links to the next list sector,
words 1 to 63 name free sectors, and bit 31 of each word is its valid bit. The
list engine holds one list sector in a buffer of four 64-byte beats. A spill
takes the first sector of its batch as the list sector, writes the current head
into word 0 and up to 63 further sectors into the other words, and marks the
remaining words invalid. The engine assembles one word per cycle into the
buffer and sends each beat once its 16 words are in, the four beats as one
burst. The memory may take a beat before its request, so the write ends when
both the last beat and the request have been taken. The list sector then
becomes the new head. One list write is outstanding at a time: the engine
keeps the buffer and starts no other work until the write response is good.

A refill reads the head list sector into the buffer as one four-beat burst, and
takes nothing from it until every beat has arrived without error. Word 0 then
gives the next head. Every valid word of words 1 to 63 is pushed into the
allocation pool, one per cycle, and invalid words are skipped, so a partly
filled list sector hands out only the sectors it names. The list sector itself
is pushed last, and the head moves in the same cycle, so the sector is not
handed out while it may still have to be read. A refill starts only when no
list write is outstanding. It also stalls while the allocation pool is full,
which at full size never happens, because a refill starts with the pool
empty.

Counters
--------

``free_count`` and ``claimed`` are 29-bit counts. Each is updated from an
increment that was registered in the cycle before, so no stage holds more than
one add. The list engine's stack count is kept the same way.

``claimed`` is always a multiple of 4 and is held as a count of claims in two
parts. The low 8 bits take the registered change of -2 to +1 claims. Their
carry or borrow moves the high part to one of two registers that hold it plus
one and minus one, and those registers step in turn. The longest carry is
therefore the 8-bit add, and ``claimed_o`` is the two parts side by side.

``available = free_count - claimed`` is registered from the two counters and
can be negative while allocations made under claims are in flight.
``available_o`` shows zero in that case, and the comparisons use the signed
value. ``low_o`` is high while ``available < WM_LOW``.

Claims
------

A claim of 4 sectors is granted on ``claim_valid_i``/``claim_ready_o`` while
``available > WM_CRIT`` and ``available >= 4``, so every claim is backed by
free sectors. The two conditions are one comparison with a registered level,
``WM_CRIT + 1`` but at least 4. ``claim_ready_o`` is registered from the
available count, which shows a grant or an allocation three cycles after it.
``claim_ready_o`` is therefore low for three cycles after each of these events,
and it falls one cycle after ``claim_hold_i`` rises. While a claim is refused,
``demand_o`` is high one cycle later. ``crit_o`` pulses when a request is
refused and not again until a claim is granted, so a write that keeps waiting,
or withdraws its request and asks again, raises it once.
``claim_rel_gbuf_i`` and ``claim_rel_tag_i`` each release one claim and may
pulse in the same cycle.

A refused request may be withdrawn without a grant. The buffer withdraws it
only while the command sequence holds the host for INVALIDATE or FORMAT, and
its own assertions check that rule, because ``jg_sec`` does not see that hold.

Two assertions in ``jg_sec_count`` guard against a claim that fits and is
never granted. The first compares the threshold with
``AVAILABLE > WM_CRIT`` and ``AVAILABLE >= 4``, computed from the count that
``AVAILABLE`` shows and the ``WM_CRIT`` of the cycle before. The second
requires ``claim_ready_o`` after three cycles in which a fitting claim is
requested with no hold, grant or allocation.

Maintenance
-----------

A step is taken into a request register while ``mnt_ready_o`` is high, and
``mnt_ready_o`` stays low until the cycle after ``mnt_done_o``. The step starts
once a spill, refill or rewrite in progress has finished and its write has a
good response. UnitSpill spills the
return buffer and then the allocation pool, as many list sectors as needed, and
waits for every B response. An empty offer register is loaded in the cycle the
step starts, before the sectors on chip are counted. The sectors counted at the
start are spilled, and sectors returned meanwhile may stay on chip. The offered
sector is written into the last list sector as well, unless it came from the
untouched range, where ``BUMP`` already counts it (``BUMP`` reads as the
offered sector then). If nothing else is on chip, a list sector is taken from
the untouched range to hold it. The offered sector is never the first sector of
a batch, which would make it a list sector, so a batch of 64 is cut to 63 when
only the offered sector would remain. The offered sector stays offered. If it
is then allocated, its word is struck out by rewriting that one beat of its
list sector, and a refill of that list sector while it is still offered leaves
it out. If the offer register is empty before a batch that takes sectors from
the pools, it is loaded with the first of them. That sector stays on chip, and
the step then lists no offered sector. After UnitSpill with no other
traffic, the chain from ``FREE_HEAD``, the range from ``BUMP`` to ``DATA_LAST``
and the allocated sectors name every data-region sector exactly once, and
``FREE_COUNT`` equals the number of free sectors named. An offered sector from
the pools cannot be listed when nothing else is on chip and the untouched range
is empty, and the image then misses that one sector until it is allocated.

UnitDrop waits for the list engine to finish, a repeated list write included,
then sets ``BUMP`` to ``DATA_FIRST``, empties the stack and both pools, sets
``free_count`` to ``DATA_LAST - DATA_FIRST + 1`` (zero if
``DATA_LAST < DATA_FIRST``) and clears the claims. The offered sector is withdrawn, which is safe only because FORMAT
holds every client.

Errors
------

An error response on a list sector loses no sector. Every free sector stays in
the pools, the offer register, the DRAM stack or the untouched range, and
``free_count`` and the stack count stay exact.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - error
     - reported
     - action
   * - error on any beat of a refill
     - ErrListRead (code 6) with the address of the list sector, by
       ``err_o``
     - Nothing of the list sector is taken and the head stays. The next
       refill reads the same list sector again, which starts as soon as the
       offer register and both pools are empty, so a read that fails in
       turn is tried again without delay. Meanwhile only returned sectors
       are offered, and allocation from the stack continues once DRAM
       answers.
   * - error response to a spill's list write
     - code 4 by the DRAM master
     - The write is sent again at once with the same request and beats from
       the buffer, after every further error as well. The list sector is
       already the head and counted, and no refill, spill, rewrite or
       maintenance step starts until the write has a good response.
   * - error response to the rewrite of a listed offer
     - code 4 by the DRAM master
     - The one-beat rewrite is sent again in the same way.

Each refused attempt is reported again. While DRAM keeps refusing, the engine
keeps trying, and a refill, a spill of a full return buffer and UnitSpill or
UnitDrop wait. Returns are still taken until the return buffer is full, and
outside UnitSpill the offer register is still loaded from the pools.

Implementation
--------------

The decodes of the format states that load or clear most of the unit
(``dropping_q`` and ``drop_set_q``) are registers of their own, so the
allocation path does not decode the maintenance state.

The unit is synthesized at full size by the synthesis step of ``make
pnr-jg_sec``, which is the same as ``make synth SYN_TOP=jg_sec``. The list
engine's buffer takes 2,048 of its registers, and the longest paths add
``free_delta`` into ``free_count``. The synthesis and layout figures of the
unit are in the implementation document (Repaired RTL).

Verification
------------

The unit testbench uses a 700-sector region, a DRAM model for list sectors and
a model of the allocator written from this page. The DRAM model returns random
words with a failed read beat and leaves random words in the lines of a
refused write. The expected free sectors are the region less the sectors the
model holds.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - checks
   * - sec_format
     - free count, ``BUMP``, ``FREE_HEAD`` and claims after UnitDrop
   * - sec_waves
     - six rounds of allocation and return with random backpressure, which
       spill and refill, no sector handed out twice or outside the region,
       exact free count after each step
   * - sec_spill_image
     - after UnitSpill every sector is accounted exactly once
   * - sec_spill_image_offer
     - the same with the offered sector taken from the return buffer
   * - sec_spill_image_patch
     - the listed offer is allocated, then the image is exact again after the
       next UnitSpill
   * - sec_spill_image_batch
     - 64 sectors on chip besides the offered one, so the batch is cut
   * - sec_claims
     - number of claims granted while ``AVAILABLE > WM_CRIT``, one ``crit_o``
       pulse, ``demand_o`` and ``low_o``, a waiting claim granted after a
       release
   * - sec_refill_retry
     - a failed beat on the head list sector, ErrListRead with its address and
       the head kept, then DRAM answers again: the sector is read again, the
       free count is exact, the image after UnitSpill accounts for every
       sector once, and every sector of the region is then allocated once
       (also the last step of ``tb_sec``)
   * - sec_offer_spill
     - the offer is allocated in the cycle a full return buffer would spill,
       then in the cycle after such a spill starts, and each time a UnitSpill
       follows, with one more sector returned once it is taken. A sector is
       offered within the bound of ``a_offer_soon`` throughout, and the free
       count is exact (its own run, ``+test=sec_offer_spill``)
   * - sec_write_retry
     - the list write of a spill of a full return buffer is refused twice and
       the first write of a UnitSpill once: three extra writes, no error from
       the unit, free count exact, the image after UnitSpill accounts for
       every sector once, and every sector is then allocated once (its own
       run)
   * - sec_retry_patch
     - a spill lists the offered sector, its list write is refused, and the
       offer is allocated with the error response: the write is repeated, the
       offer is struck out, the image accounts for every sector once and
       every sector is then allocated once (its own run)
   * - sec_claim_rule
     - a claim at ``AVAILABLE`` of ``WM_CRIT + 1`` and ``WM_CRIT + 3`` is
       granted at once, one at ``WM_CRIT`` waits with one ``crit_o`` pulse
       and ``demand_o`` until ``WM_CRIT`` falls, and with ``WM_CRIT`` 0 the
       claims stop with 1 to 3 sectors available, ``AVAILABLE`` taken from
       the model (its own run)

The proofs of the allocator are described on the formal verification page.

Cover points
------------

The cover points of the test plan that are seen inside the unit are SVA
``cover property`` statements at the end of ``jg_sec``, ``jg_sec_count`` and
``jg_sec_list``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cover property
     - test plan cover point
   * - ``cp_spill``
     - spill of a full return buffer
   * - ``cp_spill_partial``
     - partial spill (a UnitSpill batch shorter than a list sector)
   * - ``cp_refill``
     - refill
   * - ``cp_patch``
     - a listed offer allocated and struck out of its list sector
   * - ``cp_bump_alloc``
     - allocation from the untouched range
   * - ``cp_watermark_low``
     - LOW
   * - ``cp_watermark_crit``
     - CRIT
   * - ``cp_claim_refused``
     - claim refused (held write)
   * - ``cp_list_read_error``
     - list read error
   * - ``cp_list_write_error``
     - list write error
   * - ``cp_refill_retry``
     - refill that failed and kept the head
   * - ``cp_write_retry``
     - list write sent again after an error
   * - ``cp_spill_source_stall``, ``cp_spill_write_stall``
     - stalls of the spill
   * - ``cp_refill_read_stall``, ``cp_refill_pool_stall``
     - stalls of the refill
