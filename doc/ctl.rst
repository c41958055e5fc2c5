jg_ctl: registers and maintenance
=================================

Design
------

jg_ctl holds the APB3 register file of the interface specification, drives
``regs_o`` to the units, raises the level interrupt, counts statistics, captures
errors and runs the maintenance commands as sequences of unit steps. The
sequencer is the submodule ``jg_ctl_mnt``. Every output to another unit comes
from a flop.

APB access
----------

The address is decoded and the read data registered in the setup phase.
``pready_o`` is high in every cycle after the first one out of reset, so each
access completes in its first access cycle, and it is low while ``rst_ni`` is
low. An unaligned or unmapped offset gives PSLVERR and reads as zero, and a write
to it changes nothing. A ``CMD`` write while a command runs gives PSLVERR and is
ignored. A ``CMD`` write with an operation code other than 1 to 4 is accepted
and starts nothing. Writes to read-only registers are ignored without an error.

Interrupt and status
--------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - bit
     - set by
   * - ``LOW``
     - a rising edge of ``sec_low_i`` (``AVAILABLE`` below ``WM_LOW``, computed
       by jg_sec)
   * - ``CRIT``
     - a write that starts to wait for its claim (``sec_crit_i``), once per waiting write
   * - ``ERR``
     - any error event
   * - ``MNT_DONE``
     - the last cycle of a command

A set event wins over a W1C write in the same cycle. ``irq_o`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``.

Note that a write of ``WM_LOW`` above the current ``AVAILABLE`` also raises
``sec_low_i`` and therefore ``LOW``, because the edge is taken from jg_sec and
the two causes cannot be told apart here.

The first error after ``ERR_STATUS`` was cleared stores its code and address.
When several sources report in one cycle, the lowest source index is taken as
the first and ``MORE`` is set. Any later error sets ``MORE``. An error in the
cycle of a clearing write is kept as the new first error. ``ERR_ADDR`` keeps its
value until the next first error.

``STATUS.IDLE`` is high when both tracker idle inputs are high, no command runs
and ``busy_i`` is zero. The bit of ``busy_i`` from jg_mem covers both DRAM
channels. ``STATUS.MNT_ERR`` is cleared when a command starts and
set by any ``tag_mnt_err_i`` pulse while it runs. ``CLK_STATUS`` places the
``Cfg.NumDcmp`` decoder enables at bit 0, the ``Cfg.NumCmp`` encoder enables at
bit 4 and the replacement engine enable at bit 6.

``FREE_HEAD`` and ``BUMP`` show ``free_head_i`` and ``bump_i`` of jg_sec.

Statistics
----------

Twelve 32-bit counters follow the ``stat_i`` fields and wrap. Every field adds
one in a cycle in which it is set, except the DRAM beat fields, which carry one
bit per channel.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - counter
     - increment per cycle
   * - ``STAT_DRAM_RD_BEATS``
     - number of set bits of ``dram_rd_beat``, 0 to 2
   * - ``STAT_DRAM_WR_BEATS``
     - number of set bits of ``dram_wr_beat``, 0 to 2
   * - ``STAT_DRAM1_RD_BEATS``
     - ``dram_rd_beat[1]``
   * - ``STAT_DRAM1_WR_BEATS``
     - ``dram_wr_beat[1]``

Only the bits of the ``Cfg.DramChannels`` channels of the build are counted. In
a one-channel build the channel 1 bits are ignored and the two channel 1
counters stay zero. ``STAT_CLEAR`` and reset clear all twelve.

Maintenance sequencer
---------------------

A command runs as a list of steps. A unit step holds its valid until the unit
takes the request and then waits for the unit's ``mnt_done`` pulse, which may
come in the handshake cycle. The done pulses are registered, so a step ends one
cycle after its done. Only one step is active at a time. The valid, the request
and ``sba_pool_reset_o`` are registered from the next step, so the next
request is valid in the cycle after a step ends.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - command
     - steps
   * - FLUSH
     - gbuf UnitFlush, tag UnitFlush, stt UnitFlush, sec UnitSpill
   * - INVALIDATE
     - drain, the FLUSH steps, gbuf UnitDrop, tag UnitDrop,
       ``sba_pool_reset_o`` for one cycle, stt UnitDrop. When the tag
       UnitFlush ended with ``tag_mnt_err_i``, tag UnitDrop and the pool reset
       are left out
   * - ZERO
     - for each granule from ``RANGE_BASE``: gbuf UnitZero, tag UnitZero,
       gbuf UnitZero
   * - FORMAT
     - drain, gbuf UnitDrop, tag UnitDrop, ``sba_pool_reset_o`` for one cycle,
       stt UnitDrop, sec UnitDrop, then stt UnitZero for each table line of the
       range, with the granule field set to the first granule of the line

``trk_hold_o`` is high from the cycle after the ``CMD`` write to the end of an
INVALIDATE or FORMAT. The drain step waits for ``trk_rd_idle_i`` and for
``trk_wr_idle_i`` or ``gbuf_wr_held_i``. The tracker raises ``trk_rd_idle_i``
also while its only reads wait for an unanswered write, so a read behind a write
held on sectors does not keep the drain from ending. ``claim_hold_o`` is set
when the drain ends and cleared with ``trk_hold_o``. It keeps ``jg_sec`` from
granting any claim in between, and it also parks the tracker's reads, which
then complete after the command in their order behind the held write. The
buffer takes ``trk_hold_o`` as its claim stop. It withdraws a claim request
that is refused during the hold and raises ``gbuf_wr_held_i`` only then, so a
write held at the end of the drain can take no claim until the command ends and
is not discarded by UnitDrop.

ZERO walks the range with a granule counter and a remaining count, and FORMAT
with a line counter and a line count of (``RANGE_BASE`` mod 4 +
``RANGE_COUNT`` + 3) / 4, which is registered from the range registers in
every cycle. Granule numbers wrap at 2^27. ZERO and FORMAT with
``RANGE_COUNT`` of 0 run no step and end at once with ``MNT_DONE``. A flag
beside the remaining count marks the last item. It is loaded and stepped with
the count, from compares of the range count, the registered line count or the
count before the step, so the decision to end the walk reads one flop. The low
byte of the count takes each decrement, and a borrow loads the upper part from
a register that holds it minus one.
``STATUS.MNT_BUSY`` and ``CMD`` read back the command until its last cycle.

Timing
------

Each counter's increment (two bits) and the ``STAT_CLEAR`` write are registered
before the counters, so every counter adds from flops. A read in the cycle
after a clear returns zero.

The unit is synthesized alone at the slow corner by the synthesis step of
``make pnr-jg_ctl``, which is the same as ``make synth SYN_TOP=jg_ctl``. The
longest path runs from the APB address into the error address register. Before
the remaining count was split, synthesis folded the step decision into the
carry of the whole 28-bit decrement, and that path had 21 ps of slack.

The synthesis and layout figures of the unit are in the implementation document
(Repaired RTL).

Verification
------------

The unit testbench reaches the registers through an APB master and models the
four units with random ready and random done delays, including a done in the
handshake cycle. Expected step lists are built from the command table above.
A second instance with the one-channel configuration receives the same inputs.
Every output of it must equal that of the two-channel instance in every cycle,
except the read data of the DRAM beat counters, which the tests check against
the expected values of each build. Counter wrapping is reached by forcing
the counters near 2^32 for one cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - content
   * - ``regs``
     - reset values, read-write masks, ``regs_o``, read-only registers,
       unmapped offsets, status inputs and ``STATUS.IDLE``
   * - ``events``
     - statistics counters from random and back-to-back events, two beats in
       one cycle on each DRAM direction, the channel 1 counters, wrapping at
       2^32 and ``STAT_CLEAR``, error capture with ``MORE``, ``ERR``, ``LOW``
       and ``CRIT`` interrupts, W1C and ``irq_o``
   * - ``sequence``
     - every command with fixed and random ranges, the drain condition, the
       hold, a refused ``CMD`` write, ``MNT_ERR`` and ``MNT_DONE``
   * - ``reset``
     - reset during a ZERO with counters at non-zero values, and an access in
       the first cycle after reset
   * - ``zero_err``
     - a ZERO whose tag ``UnitZero`` of the third granule reports code 7 with
       ``tag_mnt_err_i``: every step of the range, ``MNT_ERR``, ``ERR_STATUS``
       and ``ERR_ADDR``, then a ZERO that starts with ``MNT_ERR`` clear

Cover points
~~~~~~~~~~~~

The cover points of the test plan that concern maintenance, the interrupt and
the statistics are ``cover property`` statements at the end of ``jg_ctl_mnt`` and ``jg_ctl``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - cover property
     - test plan cover point
   * - ``cp_cmd_flush``, ``cp_cmd_invalidate``, ``cp_cmd_zero``, ``cp_cmd_format``
     - each maintenance command
   * - ``cp_cmd_empty_range``
     - ZERO or FORMAT of an empty range
   * - ``cp_drain_wait``
     - INVALIDATE with reads and writes in flight
   * - ``cp_drain_held_write``
     - command with a held write
   * - ``cp_done_in_handshake``
     - unit done in the handshake cycle
   * - ``cp_mnt_err``
     - write error during a command
   * - ``cp_cmd_refused``
     - ``CMD`` write while a command runs
   * - ``cp_irq_low``, ``cp_irq_crit``, ``cp_irq_err_more``, ``cp_irq_mnt_done``
     - LOW, CRIT, errors with ``MORE`` and ``MNT_DONE``
   * - ``cp_irq_set_and_clear``, ``cp_irq_raised``
     - an event in the cycle of a W1C write, and the interrupt raised
   * - ``cp_stat_two_rd_beats``, ``cp_stat_two_wr_beats``
     - two DRAM read or write beats counted in one cycle
