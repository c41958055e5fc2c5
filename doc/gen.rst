jg_gen: generational replacement
================================

Design
------

jg_gen ranks the tags of the compressed cache and keeps a pool of victims ready
for jg_tag. Every tag entry has, in flops, a valid bit, a 2-bit pool level, a
reference bit, and copies of the tag's dirty and busy flags. The state follows
the events that jg_tag sends on its two event channels.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - event
     - effect
   * - alloc
     - valid, level 1, referenced, clean
   * - hit
     - referenced
   * - drop
     - not valid
   * - busy set or clear
     - busy copy
   * - dirty set or clear
     - dirty copy

A hit, drop, busy set or alloc also takes the tag out of the victim pool.

The index of each event is decoded in two halves, the low 6 bits into 64 lines
and the rest into one line per group of 64 tags, and a tag is selected by one
line of each. The path from the event inputs into the per-tag state then holds
two short decodes and no wide one.

.. list-table:: Modules
   :header-rows: 1
   :widths: 25 75

   * - module
     - contents
   * - ``jg_gen``
     - the events that take a tag out of the pool, the clock gate and its
       enable, and ``clk_en_o``
   * - ``jg_gen_state``
     - per-tag state with the event decode and the sweep select, and the
       eligibility, levels and dirty flags of the window being loaded
   * - ``jg_gen_sweep``
     - lookup counter, pending sweep and sweep pointer
   * - ``jg_gen_scan``
     - window register, pick, pass level, parking of the scanner, and the
       candidate register with its push decision
   * - ``jg_gen_pool``
     - victim pool slots and the offer

Sweeps
------

``lookup_i`` pulses are counted, and every ``gen_period_i`` lookups (0 counts as
65,536) a sweep runs. It promotes every referenced tag one level, demotes every
unreferenced tag one level and clears the reference bits, 64 tags per cycle, so
a sweep of 2,048 tags takes 32 cycles. An idle block sees no lookups and makes
no sweeps. An event in the same cycle as the sweep of its tag wins. A sweep
pauses, with its pointer held, when the tag unit falls quiet (see Clock gating),
and goes on with its next request.

Victim pool
-----------

The scanner fills a pool of ``Cfg.VictimPool`` (16) slots with eligible tags:
valid, not busy, not referenced, not already in the pool and not handed out
since they last changed. It looks at a window of 64 tags per cycle (or
``Cfg.ScanWidth`` if larger), so one pass over the store takes 32 cycles. It
takes one candidate per cycle at the pass's target level and stays on a window
while it holds more. A clean candidate is taken before a dirty one of the same
window.

The scanner is a pipeline of three stages.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - stage
     - action
   * - load
     - copies the eligibility, level and dirty flag of the next window's tags into
       the window register, while the current window finishes
   * - pick
     - compares the window's levels with the target level, picks one candidate
       (clean first) and notes the lowest level seen, from one flag per level
   * - push
     - writes the candidate into a free slot, unless an event of the pick cycle
       has taken it out. An event of the push cycle itself clears the tag's pool
       flag and leaves the slot empty, so the event inputs stay off the decode
       of the 2,048 pool flags

The target level of the next pass is the lowest level at which the current
pass saw an eligible tag, so the pool is filled from the lowest non-empty
level. A pass that sees no eligible tag parks the scanner. A busy clear or a
sweep wakes it, and a scanner woken by a busy clear starts with the next
request (see Clock gating). When the scanner is parked, or a pass comes up
empty, while ``vic_need_i`` is high, a sweep starts at once if some valid tag
that is neither busy nor in the pool is referenced or has been handed out. The
sweep clears both flags, so the next pass finds that tag. Without such a tag no
sweep starts. When the first pass after a sweep is empty as well, no sweep
starts for ``vic_need_i`` until an alloc, hit or busy clear arrives, because
only these events can give a sweep or a pass something to find. A wanted victim
in an empty store, or in one whose valid tags are all busy, therefore leaves
the clock enable low.

Lanes of the window that an event takes out, and the lane just picked, are
cleared in the window register, so a window is never stale by more than the
current cycle. The picked lane is also kept as a one-hot mask, so clearing it
needs no decode of the lane number. The window is dropped whenever the scanner stops (pool full,
sweep, parked), because its register runs on the gated clock and misses events
while it is off. A candidate is picked only while the pool has a free slot
beyond the candidate already in the push stage.

The pool offers its first live slot on ``vic_valid_o`` and ``vic_idx_o``, both
from flops. A slot whose tag is hit, dropped, made busy or allocated leaves the
pool, and the offer of the next cycle no longer shows it. ``vic_valid_o`` can
therefore fall without a handshake. This is the one exception to the
valid/ready rule, because offering such a tag would hand out a tag that is no
longer a victim. The offer lags the events by one cycle, so a tag can be taken
in the very cycle of its own event. jg_tag reads every victim's entry again in
its lookup pipeline and drops or evicts it only if it is still idle there. A
taken tag is not offered again until its state changes or a sweep passes it.

Clock gating
------------

The sweep and scan pointers and the window run on a clock from
``jg_clk_gate``. Sweeps and pool refills run only while the tag unit is awake,
that is within 16 cycles of its last request (a lookup, a victim taken or
``vic_need_i``). A sweep of 32 cycles and a few passes of the scanner take
longer than the 64 cycles that the interface specification allows after the
last host response, so they pause when the requests stop. Each request serves a
host transfer that is not yet answered, so the enable falls in time.

Events are not requests. An owner update (busy clear, dirty set or clear) can
come after the host response, such as the busy clear at the end of a hit's
decode, and work started by it could outlast the 64 cycles. Events that arrive
while the work is paused still update the per-tag state, which is on the free
clock, and the window is dropped at the pause, so the work gives a correct
result when it resumes. ``vic_need_i`` counts as a request, so a wanted victim
is never held up.

The enable is high while a candidate is in the push stage, while ``cg_force_i``
is high, and, while the tag unit is awake, while a sweep is pending or running
or the pool is not full and the scanner is not parked. It therefore falls at
most 18 cycles after the last request. ``clk_en_o`` reports it one cycle late,
from a flop. The per-tag state, the pool and the window's valid flag stay on the
free clock, because events arrive at any time.

Synthesis
---------

The synthesis step of ``make pnr-jg_gen``, the same as ``make synth
SYN_TOP=jg_gen``, at the slow corner (full build, 2,048 tags):

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - worst setup slack, 2.5 ns clock, before repair
     - +403 ps
   * - registers
     - 16,928
   * - area
     - 14,607 um2

The worst path before repair runs from ``cg_force_i`` into the enable of the
clock gate. The latest path of the layout estimate runs from the event inputs
(``evt_i``) into the eligibility flags of the scan window
(``u_scan.win_elig_q``). The cells and the slack by the estimate of the layout
are given in the implementation document (Repaired RTL). With the event index
decoded in one piece, the paths from the event inputs into the per-tag dirty
flags had +58 ps.

Layout
------

``make pnr-jg_gen`` lays the unit out at the full build. The layout figures of
the unit are in the implementation document (Repaired RTL). That layout (at
``fcdf144``) also has the following figures.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - hold buffers
     - 77
   * - design area
     - 15,566 um2
   * - utilization
     - 43 %

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - contents
   * - ``gen_random``
     - 30,000 cycles of random events, lookups and victim takes on 2,048 tags.
       Every victim taken must be valid and not busy in the testbench's own
       copy of the tag state, and not handed out before since its last event or
       sweep. A tag taken in the cycle of its own event is judged by its state
       before that event.
   * - ``gen_stuck``
     - every tag referenced, ``GEN_PERIOD`` 0 and no lookups, then
       ``vic_need_i``: a victim must be offered within 300 cycles (measured:
       102)
   * - ``gen_idle``
     - 20 rounds of random traffic, after each the clock enable must be low
       within 64 cycles of the last event (measured: at most 6)
   * - ``gen_idle_sweep``
     - eight unreferenced tags and a sweep due at the last lookup, three
       times: the clock enable must stay low from 64 cycles after the last
       request on (measured: 17). Then ``vic_need_i``, and a victim must be
       offered within 300 cycles
   * - ``gen_idle_update``
     - two tags hit and made busy by lookups, and a sweep due at the last
       lookup, three times. About 100 cycles after the last lookup, busy clears
       and a dirty set of those tags: the clock enable must stay low from then
       on, because such updates can come in the last of the 64 cycles after
       the response (measured: 0 cycles high). Then ``vic_need_i``, and a
       victim must be offered within 300 cycles
   * - ``gen_need_busy``
     - ``vic_need_i`` held high, first with no valid tag and then with eight
       tags allocated and made busy: the clock enable must stay low from 64
       cycles after the last event on (measured: 35 and 54), and no victim is
       offered. Then a busy clear of one of them, and that tag must be offered
       within 300 cycles (measured: 37)

Assertions in these modules check that an offered tag is valid, not busy and in
the pool, that no tag is in the pool twice, that a running sweep takes one step
a cycle and a paused one holds its place, and that nothing moves while the clock
is gated.

.. list-table::
   :header-rows: 1

   * - cover property
     - test plan cover point
     - hit by
   * - ``cp_sweep_on_empty_scan``
     - sweep on an empty scan
     - ``gen_random``, and ``tag_random`` in the tag testbench
   * - ``cp_victim_pool_hit``
     - victim pool hits
     - ``gen_random``, and ``tag_random`` in the tag testbench

The cover points were counted in Verilator with ``--coverage-user``, seed 1.
