Granule protocol models
=======================

A granule can be held at once by the granule buffer, by the compressed cache
(a tag and its sub-blocks) and by DRAM (its STT entry and sectors). The buffer
is the point of coherence for host traffic, and the cache is authoritative over
DRAM while it holds a tag. Two Murphi models check the protocol that keeps these
copies, the claims on sectors and the host's per-line order consistent while
fills, write-backs, evictions to DRAM and maintenance commands run beside each
other:

* ``model/granule.m`` is message level. Every unit step that reads or changes
  protocol state is one rule. A message that finds its receiver in a state
  that cannot take it (no entry or tag for the granule, a claim released
  twice, an allocation with nothing free behind its claim) stops the check.
* ``model/pipeline.m`` is cycle level. It models the tag lookup pipeline and the
  buffer's write pipeline, which read protocol state in one stage and write it
  in a later one, with their tables and RAM latency.

The rules P-1 to P-24 below are what the models needed in order to pass. The
RTL and the reference model must follow them. ``make model`` runs both models
in every configuration of the table in `Configurations and results`_. It is not
part of CI.

Message-level model
-------------------

Size
~~~~

The model is the smallest system in which requests collide.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - item
     - model
     - full build
   * - granules, all in one tag set
     - 2
     - 2^27
   * - lines per granule
     - 2
     - 16
   * - buffer entries
     - 2
     - 32
   * - tag entries (home ways, chain limit)
     - 3 (1, 0)
     - 2,048 (4, 4)
   * - sub-blocks
     - 3
     - 8,192
   * - DRAM sectors
     - 4
     - 2^28
   * - stored size of an LZ4 granule
     - 1 or 2 units
     - 1 to 4 sectors, 1 to 8 sub-blocks
   * - claim per dirty copy
     - 2 units
     - 4 sectors
   * - ``WM_CRIT``
     - 0
     - programmed
   * - host reads, writes in flight
     - 2, 2
     - 64, 32
   * - decoders, encoders, evictions in flight
     - 1, 1, 1
     - 4, 2, several
   * - data per line
     - version 0 to 2
     - 64 bytes

A set holds one tag, so the second granule of the set always needs a
chain-limit eviction. Free tag entries remain, as in the full build. One stored
unit stands for one sector and one sub-block, and a claim covers the largest
stored granule, so the model keeps the full build's rule that a dirty copy
usually needs less than its claim.

The model at this size runs well past five minutes, so every run cuts it down
by the constants listed in `Configurations and results`_. All runs keep two
versions per line, so a stale copy two writes old is not told apart from the
current one. Only the host and error runs keep two lines and partial writes,
and only the host run keeps stored sizes of two units. The zero and flush runs
have two sectors, so a held write can find the pool empty with nothing left to
clean. Two reads of one ID and two writes are in flight only in the order run,
which has one buffer entry.

Each line carries a version number. A host write stores the next version and
ZERO stores version 0, so a granule whose lines are all 0 is written back as
ZERO. Sub-blocks and sectors carry the granule number and versions they were
written with, which lets the model tell another granule's bytes from stale
bytes of the right granule.

Checked properties
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - property
     - statement
   * - one entry, one tag per granule
     - no two valid buffer entries or tags hold the same granule
   * - sub-block owned once
     - a sub-block is in use exactly when one valid tag points to it, and no two
       tag pointers are equal
   * - sector owned once
     - a sector is in use exactly when one STT entry, or the fresh part of the
       eviction in flight, points to it
   * - claims balanced
     - ``claimed`` equals the claim size times the dirty copies (dirty entries,
       dirty tags and write-backs in flight), and a copy is dirty exactly when
       it holds a claim
   * - buffer holds the last write
     - every valid line of an entry that is not poisoned equals the reference
       memory
   * - host writes stay dirty
     - an entry holding a host write that no write-back has taken is dirty
   * - fill data
     - every line a fill places in the buffer equals the reference memory unless
       the granule is poisoned, and a decode or gather reads only sub-blocks and
       sectors of its own granule
   * - read data and order
     - a read returns the reference memory at its copy point and the value that
       the specification order gives: the youngest older write to the line, or
       a ZERO of the granule that completed before the copy
   * - poison
     - a read of a poisoned granule returns SLVERR, unless it reads a line the
       host wrote into the current entry
   * - no hang
     - a rule lets the host and software go quiet at any time. From then on the
       model must finish every outstanding read, write and command, or reach a
       write held on sectors with no dirty copy left to clean, which only a
       ZERO can release. A state whose only enabled rules lead back to itself
       is a hang.

Sequence of a write and a read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write at the head of the write pipeline waits for older reads of its line to
copy it. It then takes its claim, or is held on sectors, and only afterwards
takes a buffer entry. A full-line write stores its line at once. A partial
write starts the entry's fill and merges when the line is valid. The write is
acknowledged when it has been stored.

A read waits for the youngest older write to its line, looks up the buffer,
and on a miss takes a clean entry and starts its fill. The fill looks up the
tag. A hit on an LZ4 tag dispatches a decode, a miss reads the STT entry, and
an LZ4 entry allocates a busy tag and sub-blocks and gathers the sectors. The
read copies its line into its response slot as soon as the line is valid and
releases the entry. Responses leave in per-ID order.

Left out
~~~~~~~~

The message-level model does not contain the following. Each item was cut to
keep a run within five minutes or because another model or test covers it.

* The STT cache and its line misses. STT entries are read and written in one
  step.
* TRIVIAL granules. They use no sub-blocks or sectors, like ZERO, and differ
  only in the data path.
* ``DIRTY_MAX`` (DR-05), replacement pools, sweeps and the victim pool (DR-07).
  A victim is any eligible tag or entry, chosen without a policy.
* FORMAT, the sector pools and the free-list stack in DRAM, and the CRIT and
  LOW interrupts. Sector allocation takes any free sector.
* Sector-address ordering in jg_mem. A gather reads its sectors when its data
  returns and a scatter writes them when its B response returns, which is the
  order jg_mem enforces.
* Malformed LZ4 blocks, which take the same path as a gather error.
* Reset, ``CTRL.ENABLE``, AXI requests of a wrong size, and the throughput
  cases DR-11 to DR-14.
* Livelock. The hang check finds states with no way forward, not cycles that
  never finish. Every background rule of the model runs only on demand.
* Insert into the tag store is one step. Its window is covered by the
  cycle-level model.
* The exact victim rule for buffer entries. Any pending miss lets a dirty
  entry start its write-back, which the architecture allows only when the
  miss finds no clean victim. The model therefore contains every behaviour of
  the stricter rule, but a hang that only a missing write-back would cause can
  be hidden.
* Refills in runs with two entries and no maintenance. With two granules and
  two entries no entry is ever evicted, so the error and order runs use one
  entry, and the zero and flush runs drop entries by command.

Pipeline model
--------------

Tag pipeline
~~~~~~~~~~~~

The model has the match array of three entries in a single-port RAM with a
read latency of two cycles, the free-entry flops and a write queue of two
match writes. An operation is a lookup that allocates on a miss, or a drop. It
reads the home entry at the RAM stage and compares two cycles later. A miss on
the home entry with a chain follows the chain with one more RAM read, which
re-enters the RAM stage ahead of new operations. A decision that changes the
match array queues one or two RAM writes. The RAM port takes a queued write
first, then a chain hop, then a new operation. Up to eight operations enter in
one run, each cycle offering any operation or none.

Buffer write pipeline
~~~~~~~~~~~~~~~~~~~~~

The model has the entry flops (valid, granule, dirty, claim), the line RAM and
six stages: lookup, allocation and claim, line write or the read of a
read-modify-write, two cycles of RAM latency, and the merged line write. A
write-back start, offered in any cycle for any entry, turns the entry clean and
sends its claim with the data. A partial write to a line that is not valid
fills it from the lower copy. Up to four writes enter in one run.

Checked properties
~~~~~~~~~~~~~~~~~~

The tag pipeline must give a granule at most one tag, and a lookup must find
the tag where the pipeline placed it. The write pipeline must keep one entry
per granule and balanced claims, keep every entry that holds an unsaved write
dirty, store the lines of a granule in AW order, and let a merge read the line
of the write just before it. Both pipelines must drain.

Left out
~~~~~~~~

Busy flops, the payload array, more than one set, and RAM bank conflicts in the
buffer, which the architecture resolves by bank arbitration.

Rules
-----

Order and claims
~~~~~~~~~~~~~~~~

P-1
   A host write takes effect in the specification order when it is stored in
   its buffer entry, a read when it copies its line into its response slot,
   and ZERO when it drops the granule's copies and writes its STT entry.
P-2
   A write that needs a claim takes it, or is held on sectors, before it takes
   a buffer entry, so a held write holds no entry and starts no fill.
P-3
   ``claimed`` equals 4 sectors times the dirty copies, which are dirty buffer
   entries, dirty tags and write-backs between their start and their insert.
P-4
   A partial write takes its claim before its fill. When that fill fails and
   the entry has no host-written line, the entry is dropped, its claim is
   released and the write returns SLVERR.
P-5
   A write-back does not start while a partial write to the entry waits for its
   fill.
P-6
   A write held on sectors is demand. It starts the write-back of dirty
   entries and the eviction of dirty tags until its claim fits or no dirty copy
   is left.

Buffer entries
~~~~~~~~~~~~~~

P-7
   A read copies its line into its response slot and releases the entry in the
   same step. A buffer entry is never held by a read that waits for its R
   response.
P-8
   A read hit on an invalid line starts the entry's fill if none is running,
   and so does a write-back of an entry that is not fully valid. A write-back
   waits for all lines.
P-9
   From write-back start until its insert is done the entry is in write-back
   state. It is clean, it can be read and written (a write takes a new claim),
   and it is not dropped, zeroed or written back again.
P-10
   A miss takes only an entry that is free, or clean with no fill running, no
   waiting read and no write-back in flight.
P-11
   A failed fill under an entry with host-written lines poisons the entry. All
   its lines count as valid, and its host-written marks are cleared. A fill
   that fails after the host has written every line loses nothing and ends
   without poison. A write-back does not start while the entry's fill runs.
P-12
   A read of a poisoned granule returns SLVERR, except a read of a line that
   the host has written into the granule's current buffer entry, which returns
   that data. The buffer learns of the poison only from a failed fill, so an
   entry that a full-line write allocated serves its written lines. The poison
   clears when all lines have been written again in the buffer or when the
   granule is zeroed. A partial write to a poisoned entry returns SLVERR and is
   not merged, and a full-line write is stored. Because the STT keeps one
   poison bit per granule, lines written after the failure read SLVERR again
   once the entry has been written back, until every line is rewritten.

Tags
~~~~

P-13
   Buffer residency does not pin a tag. Chain-limit eviction takes a member
   that is not busy.
P-14
   A decode dispatch marks its tag busy until the decoder has read the
   sub-blocks, and a fill from DRAM keeps its new tag busy from allocation to
   the end of its decode.
P-15
   A lookup that finds its tag under eviction waits and marks the tag as
   referenced, and an insert into that tag waits. The eviction keeps a marked
   tag, clean, and drops an unmarked one.
P-16
   The tag payload holds the poison bit. An insert copies it from the
   write-back, and an eviction writes it to bit 125 of the STT entry.
P-17
   When an eviction's DRAM write fails, the sectors it allocated are returned
   before the tag leaves busy. The tag stays dirty and is the only valid copy,
   because the sectors it reused may have been partly overwritten.

Maintenance
~~~~~~~~~~~

P-18
   ZERO waits until the granule's entry has no fill, no waiting read and no
   write-back in flight, and its tag is not busy. It then drops both copies,
   releases their claims, writes the STT entry ZERO, returns its sectors and
   clears the poison in one step.
P-19
   ZERO passes every write held on sectors, including a write to the same
   granule, and that write is ordered after the ZERO. ZERO does not pass a
   write that is not held, such as one waiting for its fill. Writes accepted
   after the ZERO started stay behind it.
P-20
   INVALIDATE holds new AR and AW and drains outstanding requests, except
   writes held on sectors and reads that wait for a held write to their line.
   Those stay queued, and the write pipeline does not restart until
   INVALIDATE ends. INVALIDATE then flushes and drops every copy
   that is clean and not busy. A copy that is still dirty because its flush
   gave up is kept, and the command ends with the error status. FORMAT leaves
   held writes queued in the same way.
P-21
   FLUSH attempts the DRAM write of each dirty tag a bounded number of times
   (once in the model). After the last failure it stops covering that tag,
   and it ends with ``ErrFlushRetry``.

Pipelines
~~~~~~~~~

P-22
   A tag operation that decides to write the match array marks its set. Every
   younger operation of that set that has read the RAM, including a chain hop
   waiting for the port, restarts from its home row, and no operation of that
   set issues until the queued writes are done. Hits write nothing, so home
   hits keep one lookup per cycle. Match writes take the RAM port before chain
   hops, and chain hops before new operations. A new chain member is written
   before it is linked, and a member is unlinked before it is invalidated.
P-23
   The write pipeline takes its allocation and claim decision from the entry
   flops in the cycle it is made, not from the registered lookup result.
P-24
   A write-back start, and the choice of a victim entry, skip an entry that has
   a write between the claim stage and its line write. A write to a line waits
   at the RAM stage while an older partial write to the same line is between
   its read and its merged write, so lines are stored in AW order.

Configurations and results
--------------------------

``make model`` runs every configuration below. A passing configuration must
explore its whole state space with no error. A counterexample configuration
switches one rule off (a constant named ``FIX_...`` in the model) and must stop
on the error given. Some counterexample runs use a narrower configuration than
the passing run of the same area, so that the search reaches the error within
the limit, and ``model/run.sh`` lists the constants of every run. Any other
outcome, or a run longer than five minutes, fails the target. Figures are from the
last run of each configuration on an 8-core machine shared with other jobs, so
the times vary several-fold between runs.

.. list-table::
   :header-rows: 1
   :widths: 18 50 14 10 8

   * - run
     - configuration
     - states
     - seconds
     - result
   * - ``granule_host``
     - message level, one read and one write, two lines, stored size 1 or 2, no maintenance or errors
     - 1,330,258
     - 172
     - pass
   * - ``granule_error``
     - one buffer entry, one read and one write, two lines, one gather error, stored size 1
     - 3,936,980
     - 112
     - pass
   * - ``granule_zero``
     - ZERO commands, one line, full-line writes, stored size 1, two sectors
     - 62,344
     - 3
     - pass
   * - ``granule_flush``
     - FLUSH and INVALIDATE with one DRAM write error, one line, full-line writes, stored size 1, two sectors
     - 144,294
     - 21
     - pass
   * - ``granule_order``
     - one buffer entry, two reads of one ID, two writes, one line, full-line writes, stored size 1
     - 567,240
     - 24
     - pass
   * - ``pipeline_tag``
     - tag pipeline, up to eight operations
     - 1,743
     - 0
     - pass
   * - ``pipeline_write``
     - buffer write pipeline, up to four writes
     - 153,113
     - 6
     - pass

Design review and counterexample cases
--------------------------------------

The case numbers DR-nn are those of the design review of the architecture.
Each row gives the result with the rule switched off and with it on, and the
directed top-level test that should reproduce the case in simulation.

.. list-table::
   :header-rows: 1
   :widths: 14 30 20 16 8 22

   * - case
     - failing case
     - without the rule
     - with the rule
     - rules
     - directed test
   * - DR-01
     - Reads of one ID hold their entries until R while the oldest read misses
     - hang (3,192 states)
     - passes in ``granule_order``
     - P-7
     - ``dr01``
   * - DR-02
     - A full-line write creates an entry with no fill, then a read of another line or a write-back needs the rest
     - hang (1,063 states)
     - passes in ``granule_host``
     - P-8
     - ``dr02``
   * - DR-03
     - Buffer residency pins the only tag of a full set
     - hang (81,338 states)
     - passes in ``granule_host``
     - P-13
     - ``dr03``
   * - DR-04
     - A read or a write-back insert meets a tag under eviction, which is dropped at its B response
     - fill returned stale data (263,053 states)
     - passes in ``granule_error``
     - P-14, P-15
     - ``dr04``
   * - DR-06
     - A write held on sectors starts no write-back and a ZERO queues behind it
     - hang (3,012 states)
     - passes in ``granule_zero``
     - P-6, P-19
     - ``uc4_watermarks``, ``rev2_2``
   * - DR-08
     - A fill fails under an entry with host-written lines
     - hang (64,277 states)
     - passes in ``granule_error``
     - P-11, P-12
     - ``dr08``
   * - DR-09
     - INVALIDATE runs beside host traffic and drops a write taken after its flush
     - fill returned stale data (2,319 states)
     - passes in ``granule_flush``
     - P-20
     - ``invalidate_traffic``
   * - DR-10
     - A write during write-back skips its claim
     - claims balanced fails (2,902 states)
     - passes in ``granule_host``
     - P-3, P-9
     - ``dr10``
   * - DR-15
     - ZERO of a granule whose tag is being written to DRAM
     - fill returned stale data (20,872 states)
     - passes in ``granule_zero``
     - P-18
     - ``dr15``
   * - entry clean in write-back
     - An entry counted clean during its write-back is dropped, and a read refills it from the old copy
     - fill returned stale data (9,205 states)
     - passes in ``granule_zero``
     - P-9
     - ``rev2_1``
   * - ZERO behind a held write
     - ZERO of a granule waits behind a write to the same granule held on sectors
     - hang (15,241 states)
     - passes in ``granule_zero``
     - P-19
     - ``rev2_2``
   * - INVALIDATE with a held write
     - INVALIDATE drains a write held on sectors
     - hang (16,518 states)
     - passes in ``granule_flush``
     - P-20
     - ``rev2_2``
   * - read behind a held write
     - INVALIDATE drains a read that waits for a held write of its line
     - hang (35,685 states)
     - passes in ``granule_flush``
     - P-20
     - ``cex_read_behind_held_write``
   * - DRAM write error
     - A failed eviction write keeps the sectors it allocated
     - sector owned once fails (328 states)
     - passes in ``granule_flush``
     - P-17, P-21
     - ``rev2_4``
   * - poison in the tag
     - A poisoned granule is written back into a tag without the poison bit
     - read of a poisoned granule returned data (383,697 states)
     - passes in ``granule_error``
     - P-16
     - ``rev2_6``
   * - fill error after a full rewrite
     - A fill fails after the host wrote every line, while the write-back of those lines is in flight
     - read of a poisoned granule returned data in ``granule_error`` (1,176,711 states)
     - passes in ``granule_error``
     - P-11
     - ``cex_fill_error_after_rewrite``
   * - poison and a write-allocated entry
     - A full-line write allocates an entry for a granule that is poisoned in the cache and a read hits the written line
     - the stricter rule failed, a read of a poisoned granule returned data in ``granule_error`` (907,995 states)
     - passes in ``granule_error``
     - P-12
     - ``cex_poison_then_full_write``
   * - fill error under a partial write
     - A partial write took its claim, its fill fails and the entry has no host-written line
     - claims balanced fails (1,130 states)
     - passes in ``granule_error``
     - P-4
     - ``err_gather``
   * - write-back before a merge
     - A write-back starts while a partial write with its claim waits for its fill
     - host writes stay dirty fails (204 states)
     - passes in ``granule_host``
     - P-5
     - ``cex_partial_merge_before_writeback``
   * - tag set hazard
     - Two lookups of one set miss back to back and both allocate
     - a granule was given a second tag (64 states)
     - passes in ``pipeline_tag``
     - P-22
     - ``cex_tag_same_set_misses``
   * - write lookup hazard
     - Two writes to one granule miss back to back
     - one entry per granule fails (306 states)
     - passes in ``pipeline_write``
     - P-23
     - ``cex_same_granule_writes``
   * - write-back beside a write
     - A write-back starts between a write's claim decision and its line write
     - written lines are dirty fails (279 states)
     - passes in ``pipeline_write``
     - P-24
     - ``cex_writeback_beside_write``
   * - merge hazard
     - Two partial writes to one line back to back
     - merge read a stale line (3,952 states)
     - passes in ``pipeline_write``
     - P-24
     - ``cex_partial_same_line``
