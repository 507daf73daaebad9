Control block and commit engine
===============================

``ebc_control`` is the APB4 slave of the node. It sequences every transfer,
decodes the register map, checks every bank write, allows or refuses a
relock, holds the table window registers and merges the read data. It
contains these sub-blocks:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ebc_control_regs``
     - The global registers and their write checks, the sticky status, the
       interrupt and the double-bit error capture
   * - ``ebc_control_table``
     - The table window checks (table, streams, index and the write rules of
       each bank), and the table port below it
   * - ``ebc_commit``
     - Arm check pipeline, and per target the arm state, the count C and the
       active bank number
   * - ``ebc_stream_bank``, ``ebc_beam_bank``
     - The current and next settings of one target, the release copy, the
       write check of the bank and the read words of both registers
   * - ``ebc_table_port``
     - Buffer of four posted table writes, the checks that hold or refuse a
       table access, one request per stream, and the 64-cycle time-out
   * - ``ebc_counters``
     - Every counter of the register map, saturating, one event per cycle,
       with its own copy of the bus address and the read word of the addressed
       counter

What software sees is specified in the interface document. This note gives the
structure behind it.

Arm check
---------

An ARM_CMD write captures ARM_TARGETS, ARM_COUNT and T into the first stage
of the check. The four stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Capture the command, lock the named targets
   * - 1
     - Low half of T + 1,024 (or T + 256 for a cancel), both halves of C
       against the count of every target, target set and boundary rules
   * - 2
     - High half of the limit, low half of the compare with C
   * - 3
     - Join the halves
   * - decide
     - Reason from the current arm state of every target, update the state

Only one check runs at a time. ARM_CMD and RELOCK writes and ARM_RESULT
reads wait while it runs, so the decide stage never meets a relock, and the
count compares of stage 1 never see a count that changes before the decision.
Bank writes do not wait, and the lock of stage 0 refuses those that name a
target under check.

Release
-------

A shared pipeline forms T, T + 256 and T - 8 Nmax, the last with a flag for
a negative result so that a count near zero never releases early. Each target
compares its C with the three values in two stages. The first compare after
an arm is taken is ignored, because it still holds the old count. The
release flips the target's active bank number and pulses ``release_i`` of its
bank module.

A bank module does not store bank 0 and bank 1. It keeps a current register,
which is the active bank and drives ``cur`` of ``stream_sw_t`` or
``beam_sw_t``, and a next register, which is the shadow and drives ``next``.
Software writes reach only the next register. On ``release_i`` the current
register loads the next register, and the next register keeps its value as
the copy, with CTRL.model_load cleared in a stream bank. The active bank
number from ``ebc_commit`` only maps a bank address to the current or the
next register. The copy has priority over a bank write, and a write in that
cycle is refused anyway because the target is still locked.

Register reads
--------------

Every bank and ``ebc_counters`` keep their own copy of PADDR, which is
stable from the setup phase until PREADY, and drive their read words from
their own flops. A bank drives the word at its offset from both its current
and its next register, and the counters drive the addressed counter or zero.
In the access cycle that commits a read, ``ebc_control`` picks the current or
the next word of the addressed target by the active bank number, forms
STREAM_STATUS from the arm state and the bank enables, ORs in the counter
word and loads the result into its PRDATA register. PRDATA comes from that
register in the next cycle, in which PREADY is high. A read therefore returns
the values of its commit cycle, and every register transfer keeps its single
wait state. No path runs from a sub-block's input to its output, or through
``ebc_control`` from one sub-block pin to another, so each partition keeps
its port budget (see the synthesis guide).

The requests that commit a transfer in a sub-block (a bank write, a counter
clear, a table write or read, an arm command) are formed in ``ebc_control``
from its registered transfer state, and each sub-block applies its own late
inputs. A bank refuses a write to its active register or while its target is
locked. The counters clear only the counter that their copy of the address
names. The table port waits for LOCK.ram_ready and for room in its buffer,
or for an empty buffer before a read, and refuses a write that the state of
the named streams does not allow. ``ebc_commit`` takes ARM_CMD only when the
RAMs are ready, the table buffer is empty and no check is running.

For PREADY and PSLVERR, ``ebc_control`` evaluates the same checks from the
same inputs in the same cycle: the waits, the bank write checks (active bank,
lock, CTRL.log2n, LAUNCH_DELAY and DEADLINE limits), the table window checks
and the relock rule (every stream stopped, no stream arm that changes the
enable, no arm within 256 samples of its count or draining). Assertions in
``ebc_control`` compare the rule of every sub-block with its sequencer.

Table port
----------

An accepted TBL_DATA write enters the buffer and the transfer completes. The
port takes the oldest write, sends one request per selected stream with the
request low for one cycle after every answer, and ends a request that gets no
answer after 64 cycles. A table read waits until the buffer is empty and the
port is idle, and then uses the same request path. With a unit that answers
in the next cycle, a single-stream write takes two cycles of the port, so the
buffer never fills at one APB transfer per word (three cycles).

Verification
------------

``make test-commit`` builds ``dv/unit/commit`` once for each shipped build,
with the parameters of its file list (``rtl/ebc_default.f``,
``rtl/ebc_reduced.f`` and ``rtl/ebc_correlator.f``), and runs it with
assertions on. The testbench drives the APB port and the time base. Its
reference model of every target is written from the interface specification:
the reason of every command from the model state at the commit cycle, pending
from the fifth cycle after the commit, draining and release in cycle k + 4,
and the copy without the load bit. Every cycle it compares ``stream_sw_o`` and
``beam_sw_o`` with the model. The model evaluator is connected to the stream
settings, and the testbench checks its delay against the segments.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
   * - ``bank_rules``
     - Active bank refused, shadow accepted, CTRL.log2n limits, DEADLINE
       reset and limit, playout limits, RING_CFG, ARM_CMD with both bits
   * - ``reasons``
     - Every reason code of an arm, C = T + 1,024 refused and T + 1,025
       accepted, two arms on one count and on one target, cancels
   * - ``landings``
     - A start by an arm, a gain-only arm mid-segment, a load arm and a stop,
       with STREAM_STATUS, the copy and STATUS.arm_landed. The model
       evaluator's delay is compared for 3,456 steps and must not restart at
       the gain-only arm.
   * - ``lock``
     - Shadow, gain bank, prototype and coefficient writes refused while an
       arm is pending, a shadow write committed in the copy cycle refused and
       the next one accepted
   * - ``same_cycle``
     - A shadow write committed while the arm of its target is checked is
       refused, a write to another target in the same cycles is accepted, and
       a refused arm unlocks its target
   * - ``cancel_race``
     - A cancel at C = T + 257 accepted, at C = T + 256 refused, and a cancel
       of a draining arm refused
   * - ``beam_length``
     - Length arms from 8,192 to 256 and 512 points, a beam arm off 8,192
       refused, and a length arm of a member stream under a pending beam arm
   * - ``relock``
     - Relock refused with a pending start, a running stream and a draining
       arm, and accepted with only idle arms, which it cancels
   * - ``table``
     - Posted gain writes at one APB transfer per word, table 1 limits,
       table 3 refused, an unanswered write and read ending after 64 cycles
   * - ``reset_pending``
     - A core reset with a stream arm draining and a beam arm pending, and the
       first access after it
   * - ``landing_counts``
     - Length arms through every N from 256 to the build's largest, and two
       arms released on and landing on a 2^32 boundary. With T held, the arm
       state is checked at C - 1, C, C + 8 Nmax - 1 and C + 8 Nmax, and the
       new length and epoch after each release.

Every case runs in every build. In the reduced build, which has two streams,
``lock`` arms stream 1 and writes a coefficient of stream 0,
``same_cycle`` and ``cancel_race`` use streams 0 and 1, ``same_cycle`` writes
beam 0 as the target that is not under check, and ``reset_pending`` uses
stream 1. The DEADLINE reset is checked against the limit of the build, which
gives 12,000 in the default build and 1,356 in the reduced build.

The cases also check what a build leaves out. In the reduced build the stream
windows of streams 2 and 3 return PSLVERR, an arm that names one of them is
refused with reason 2 (TARGETS), and a TBL_DATA transfer whose mask names one,
alone or with stream 0, returns PSLVERR and reaches no table. In the
correlator build the beam windows return PSLVERR, and an arm that names a beam
is refused with reason 2, alone, with a busy stream and with a stream whose
boundary rule it breaks.

.. list-table::
   :header-rows: 1

   * - Build
     - Streams, Nmax, skew rows, beams
     - Cases run and passed by ``make test-commit``
   * - ``default``
     - 4, 8,192, 1,024, yes
     - 11 of 11
   * - ``reduced``
     - 2, 1,024, 256, yes
     - 11 of 11
   * - ``correlator``
     - 4, 8,192, 1,024, no
     - 11 of 11

``make test-control`` keeps the register-level tests of the control block,
now with starts and stops by arms.
