Formal verification
===================

The allocators and the host tracker are proved with SymbiYosys at small sizes.
Each unit has a checker module (``formal/<unit>_props.sv``) that sees only the
unit's ports, keeps shadow state of what the environment holds, and states the
properties. A harness module (``formal/<unit>_harness.sv``) instantiates the
unit with a reduced configuration, drives it from free inputs, and constrains
those inputs with the checker's environment rules and the handshake rules of
the microarchitecture page.

Every property is written twice in the checker. With ``FORMAL`` defined it is a
clocked ``assert property`` of a single expression, which is the form the proof
front end accepts. Otherwise it is a concurrent assertion with ``disable iff``
and implication, and the environment rules become assertions as well. The bind
files ``formal/sba_bind.sv`` and ``formal/sec_bind.sv`` attach the checkers to
``jg_sba_pool`` and ``jg_sec`` in their unit testbenches. ``formal/sec_bind.sv``
also runs the sector manager's harness beside the unit testbench, driven by
``formal/sec_drive.sv`` with random traffic under the harness rules, so that
the harness's own properties and invariants run in the simulator with spills,
refills and list errors. The RTL is read with
``SYNTHESIS`` defined, so the units' own assertions are left to simulation.

``sh formal/run.sh BUILD`` runs every task of every ``.sby`` file, two at a
time, and exits non-zero unless every task passes. A failed, errored, timed-out
or undecided task counts as a failure. Each task has a limit of 420 seconds,
except those of the sub-block pool and the sector manager, which have 900. The
pool's proof takes about 2 minutes of processor time, and the sector manager's
three tasks about 1.6, 1.7 and 0.6 minutes. On a machine loaded six to eight
times over the pool's proof took up to 14 minutes. On one loaded about four
times over, the whole of ``make formal`` took 8.5 minutes, of which the pool's
proof took 3.7.

Sub-block pool
--------------

``jg_sba_pool`` is proved with ``SubBlocks`` set to 4. The return buffer and
the prefetch queue keep their depth of 4, so both fill. The environment returns
only pointers it holds, keeps a waiting return stable, and neither takes nor
returns in a cycle with ``pool_reset_i``. Reset and ``pool_reset_i`` may come at
any time.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - property
     - statement
     - result
   * - ``a_offer_in_range``
     - an offered pointer is below ``SubBlocks``
     - proved
   * - ``a_offer_not_held``
     - an offered pointer is never one the environment holds
     - proved
   * - ``a_count_exact``
     - ``free_count_o`` equals ``SubBlocks`` less the pointers held, in every
       cycle
     - proved
   * - ``a_offer_soon``
     - while ``free_count_o`` is non-zero, a pointer is offered within 6 cycles
     - proved

The engine is ``abc pdr``, so the results hold for every depth. Together the
four properties rule out a lost or duplicated pointer: a duplicate would be
offered while held, and a lost pointer would leave a non-zero count with
nothing to offer. The cover task reaches a drained pool, a returned pointer
offered again, and ``pool_reset_i`` with every pointer held.

With ``SubBlocks`` of 8, ``abc pdr`` did not converge in 5 minutes, and
bounded checking took 10 minutes to reach 17 cycles.

Sector manager
--------------

``jg_sec`` is proved with its list engine, a data region of 4 sectors
(``DATA_FIRST`` 5), ``SecRetDepth`` and ``SecPoolDepth`` of 2, and list
sectors of ``ListWords`` 2, a link and one entry. A list sector is then one
beat, and a full return buffer spills one list sector with one entry. The
harness holds a DRAM model of the region that keeps the valid bit and the
region index of every list word. It writes a beat at the address of the
engine's request, which is the request the beat belongs to because a list write
is one beat and the next request waits for it. A refused write leaves free
values in its line, and a failed read returns free values. Returned sectors are
given as an index into the region. The environment is constrained by the rules below, and
every input they do not name is free, ``claim_hold_i`` included.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - assumption
     - rule
   * - ``m_start_in_reset``, ``m_reset_once``
     - reset is asserted in the first cycle and never again, because a later
       reset returns every register that a property reads to its reset value
   * - ``m_wm_stable``
     - ``WM_CRIT`` is any value from 0 to 7 and does not change
   * - ``m_mnt_ops``
     - the maintenance steps are UnitDrop and UnitSpill
   * - ``m_quiet_in_format``
     - while a maintenance step is requested and while UnitDrop runs, nothing
       is taken, returned, claimed or released, as FORMAT holds every client
   * - ``m_ret_legal``
     - only a sector that the environment holds is returned
   * - ``m_rel_legal``
     - no more claims are released than are held
   * - ``m_handshakes_kept``
     - a waiting return keeps its sector and a waiting maintenance step keeps
       its request until taken. A claim request is not held: it may rise and
       fall in any cycle, and a request that was not granted may be withdrawn,
       as the granule buffer does while the host is held
   * - ``m_mreq_stall``, ``m_mw_stall``, ``m_rd_wait``
     - the DRAM model takes a request or a beat, and answers a read, within 2
       cycles
   * - ``m_b_owed``, ``m_b_wait``
     - a write response comes in the cycle after the write's request and beat
       have both been taken, so at most one is owed

Any read and any write response may carry an error.

The ownership check counts, for every sector of the region, the places that
hold it: the environment, the offer register, the return buffer, the
allocation pool, the untouched range, the chain from ``FREE_HEAD`` (list
sectors and valid entries), and the list engine. During a spill the engine
holds the list sector it builds and the entries of its beat. Once a refill has
read its list sector without error, the chain is followed from the link that
it read, and the engine holds the list sector until it is pushed and the
entries not yet pushed. A line whose write was refused is read as the beat
that the engine holds to send again. The entry of an offered sector that was
also listed is not counted until it is struck out or skipped.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - property
     - statement
     - proof
   * - ``a_own_exact``
     - in every cycle after a format, list errors included, every sector of
       the region is in exactly one place
     - induction
   * - ``a_list_write_in_region``
     - a list write goes to a list sector of the region, and every valid word
       names a sector of the region
     - induction
   * - ``a_list_read_in_region``
     - a list read is of a list sector of the region
     - induction
   * - ``a_offer_in_region``
     - after a format, an offered sector lies in the data region
     - induction
   * - ``a_offer_not_held``
     - an offered sector is never one the environment holds
     - induction
   * - ``a_count_exact``
     - ``free_count_o`` equals the free sectors of the cycle before
     - induction
   * - ``a_claimed_exact``
     - ``claimed_o`` equals 4 times the claims granted less those released, as
       of the cycle before
     - induction
   * - ``a_claim_fits``
     - a claim is granted only while ``free - claimed > WM_CRIT`` and
       ``free - claimed >= 4``
     - induction
   * - ``a_claim_soon``
     - a claim that waits while it fits, with ``claim_hold_i`` low and no
       sector allocated meanwhile, is granted within 4 cycles (it waits at
       most 3)
     - induction
   * - ``a_offer_soon``
     - while sectors are free, a sector is offered within 24 cycles, spills
       and refills included, up to the first list error
     - BMC from reset to a depth of 44

The task prove runs k-induction with ``smtbmc`` and yices at a depth of 6: the
base case checks the first 6 cycles from reset, and the induction step shows
that 6 cycles in which every property holds are always followed by one in which
they hold again. Its results therefore hold for every depth, and they cover
every spill, refill, rewrite of a listed offer, UnitSpill batch, format, failed
list read, refused list write and withdrawn claim the environment allows. The
step needs 74 helper invariants, which are properties of the harness checked
like the others. They state that the queues, the untouched range, the chain
root, the list sector in the engine and every beat word stay in the region,
that the chain ends within 4 list sectors, that the registered decodes match
the maintenance state, that the claim count's high registers hold it plus and
minus one, that the spill bookkeeping leaves enough sources and never makes the
offer a list sector, how the listed offer relates to its list sector and its
rewrite, and how each engine state relates to the model's request, beat, read
and write response. Three of them carry the counts across list errors. A write
in flight or refused holds in the engine the beat that its line holds or is to
hold again, and a refused line is marked exactly while the engine owes its
write. The stack count equals the list sectors and entries of the chain from
``FREE_HEAD``, less the entry a refill has skipped. The free count equals the
sectors in the offer register, both pools, the untouched range, the stack and
the spill being built. The task took about 1.6 minutes of processor time.

The task bmc checks ``a_offer_soon`` alone, from reset to a depth of 44. The
first format ends 8 cycles after reset at the earliest, so every wait that
starts within 10 cycles of it is followed past the bound. On the earlier
sector manager the check failed at step 37. In that trace an allocation emptied
the offer register while the full return buffer spilled, a UnitSpill accepted
meanwhile spilled a sector returned during that spill as a second list sector,
and the refill of that list sector followed the batch. No sector was offered
for 25 cycles, although one was still in the untouched range, and with longer
stalls of the model the wait reached 28 cycles. The sector manager now lets a
full return buffer feed an empty offer register before it spills, loads an
empty offer register when a UnitSpill starts and before each of its batches,
and offers from the untouched range while a spill runs, and the unit test
``sec_offer_spill`` follows the trace. The task took about 1.7 minutes of
processor time.

The cover task reaches a claim at cycle 11, a claim granted after 3 cycles of
waiting (so a bound of 3 would fail) and a returned sector offered again at 14,
the list write of a spill at 16, a refused list write sent again at 19, a
failed list read at 20, an allocation after the refill of a spilled list
sector at 22 and a list sector read again after a failed read at 24, in 38
seconds of processor time. ``abc pdr`` did not converge in 5 minutes at this
size, and ``abc bmc3`` after register merging was no faster than yices.

What is not proved: the offer bound past a depth of 44, at the shipped sizes,
where a 64-word spill batch can still hold an offer taken while it runs longer
than 24 cycles, and after a list error, which may hold a refill back for as
long as DRAM refuses; write responses that come later than the cycle after the
write; and sizes other than the ones above. In particular a list sector of
more than one beat, with a failed beat among good ones or a burst sent again,
is left to the unit tests. In simulation the harness runs beside the unit
testbench with write responses in the next cycle, about one read and one write
response in 150 failing at random and every one that follows 40 good ones of
its kind failing, and claims that are refused and then withdrawn.

The critical level leaves reset at 4, so no claim is granted on the zero
counts of the first cycles, and claims are locked after a grant or an
allocation until the available count shows it, so no claim is judged on a
count that misses an allocation.

Host tracker
------------

``jg_host_trk`` is proved with ``RdOutstanding`` and ``WrOutstanding`` of 2 and
with two lines, so that the two read entries can hold reads of both lines while
writes to either line arrive. Requests are well-formed single-line bursts with
``enable_i`` high and ``hold_i`` and ``park_i`` low. Reads take IDs 0 and 1,
and at most one read of a line is outstanding, which lets the checker name the
read behind a buffer request or an R beat by its line. AW IDs count the AWs
modulo 4, so the outstanding writes have different IDs. The buffer returns the
line address as read data and never answers with an error. It answers every
request within a number of cycles that the harness sets (``BufferBound``), in
any order. For the tracker this stands for pools above the critical watermark,
because below it a write held on sectors is not answered. R, B, ``rd_req`` and
``wr_req`` are stalled for one cycle at most, and W follows its AW at once.
Reset comes at the start and may come again at any time. Uninitialized storage
starts at zero, so that the wide data paths, which carry only constants here,
fold away, and memories are mapped to registers before that.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - property
     - statement
     - result
   * - ``a_rd_known``
     - a buffer read belongs to an accepted read not yet issued
     - proved
   * - ``a_raw_clear``
     - a read is not issued while an older write to its line has no write
       response
     - proved
   * - ``a_war_clear``
     - a write is not issued while an older read of its line has no read
       response
     - proved
   * - ``a_wr_in_order``
     - writes reach the buffer in AW order
     - proved
   * - ``a_r_known``
     - every R beat belongs to an outstanding read, carries its ID and its
       data
     - proved
   * - ``a_r_in_id_order``
     - R beats of one ID leave in AR order
     - proved
   * - ``a_b_in_order``
     - B leaves in AW order, once for each AW
     - proved
   * - ``a_rd_rsp_ready``
     - ``rd_rsp_ready_o`` is always high
     - proved
   * - ``a_rd_in_time``
     - every read has its last R beat within 26 cycles of AR
     - proved
   * - ``a_wr_in_time``
     - every write has its B within 26 cycles of AW
     - proved

In both proof tasks the buffer answers within 4 cycles. The task order proves
the order properties by ``abc pdr`` after ``scorr`` and ``dc2``. The same task
proves the invariants below, which state that the tracker holds the same
requests as the checker has outstanding. They are given on the harness, which
reaches the tracker's registers by hierarchical name.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - invariant
     - statement
   * - ``a_rd_count_exact``
     - the read count equals the reads outstanding and the reads in the
       address stage, the entries, the slot pipeline and the beat queue, the
       entry count equals the valid entries, and the next free entry is free
   * - ``a_rd_lines_exact``
     - an outstanding read is in one of those places and in no other, and it
       is in the address stage only in the cycle after its AR
   * - ``a_rd_entries_known``
     - the address stage and each valid entry match their read in the checker
       (ID, issued, answered) and in the buffer model, and an answered entry
       holds its data in the slot memory
   * - ``a_rd_links_exact``
     - a read waits only on a valid older write of its line, blocks only a
       valid younger one that has not issued, links only to a valid older read
       of its ID, is held only for a read of its ID and line that waited and has
       not issued, no two entries of one ID are both its newest, and the issue
       queue holds the entries that neither issued nor waited, once each
   * - ``a_rd_beats_known``
     - each beat in the slot pipeline or the beat queue carries the line, ID
       and response of an answered read
   * - ``a_wr_count_exact``
     - the write count equals the writes outstanding, the ring pointers match
       the checker's, and the W beats owed or queued equal the writes not yet
       issued
   * - ``a_wr_entries_known``
     - each valid entry matches its write in the checker and in the buffer
       model, the issued entries come first in AW order, and the address
       stage, the buffer request and B match the checker
   * - ``a_wr_links_exact``
     - a write waits only on a valid older write of its line that has not
       cleared
   * - ``a_fifos_sound``
     - the flags and pointers of the three queues match their counts

The task progress proves the two time bounds by k-induction at depth 28 with
``smtbmc`` and yices. It assumes the order properties and the invariants, which
the task order proves for the same harness. The depth exceeds the bound by two,
so a request that could break its bound in the last step of the window was
accepted inside it. A request that was already in the tracker in the first step
must finish within the window, because its bound holds in each step of it. The
invariants exclude first steps in which the tracker holds work that the checker
does not count. With a write bound of 18 a bounded check from reset fails at
cycle 23, and with a read bound of 12 at cycle 17, so neither check is vacuous.
A bound of 24 is not inductive at depth 26. With the buffer answering within 2
cycles, bounds of 20 are proved at depth 22.

Run as ``make formal`` runs them, two at a time, the three tasks took just over
2 minutes on a machine loaded about four times over. The task order spent 72
seconds of processor time, progress 71 and cover 11. The cover task reaches,
within 9 cycles, a read issued after it waited on a write to its line, a write
issued after it waited on a read of its line, a last R beat while a younger
read of the same ID is outstanding, a read that overtakes an older read of the
other ID, a B while both writes are outstanding, and an R beat and a B in the
same cycle.

The following is not proved. No size above two entries and two lines is proved
in ``make formal``. The task order with four lines passed, but took 229 seconds
of processor time, too much of the time given to ``make formal``, and the
progress task was not tried at that size. The time bounds hold only for answers
within 4 cycles. Malformed or disabled requests, error answers, ``hold_i`` and
``park_i`` are left to the unit testbench. With one outstanding read per line
no read is ever held for a read ahead of it behind the same write, so the order
in which reads of one ID and line reach the buffer is checked only in
simulation.

The checker's conventions (one outstanding read per line, AW IDs counted by the
harness, the line as read data) do not hold in the top-level testbench, so it
is not bound there.

Simulation
----------

The concurrent forms run in the simulator with assertions on. A failing
assertion fails the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - checker
     - testbench
   * - ``jg_sba_pool_props``
     - the sub-block array testbench, with ``formal/sba_bind.sv``
   * - ``jg_sec_props``
     - the sector manager testbench, with ``formal/sec_bind.sv``
   * - ``jg_sec_harness``
     - beside the sector manager testbench, with ``formal/sec_bind.sv``, for
       as long as that testbench runs
   * - ``jg_host_trk_props``
     - ``formal/tb_host_trk.sv``, which drives the host tracker harness with
       random traffic under the harness rules for 20,000 cycles, with four
       lines. The harness invariants run there as well
