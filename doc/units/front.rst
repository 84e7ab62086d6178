Front end: time base, conditioning, blanker, notch and measurement
==================================================================

The time base (``jnd_timebase``) owns the sample grid and everything counted
in cycles. Each input then passes a chain of three units: the conditioning
(``jnd_cond``) turns the raw 4-bit samples into 6-bit samples, the pulse
blanker (``jnd_blanker``) zeroes the samples around pulses, and the adaptive
notch (``jnd_notch``) removes up to two CW interferers. The chain's output is
what the correlators see. The chains of the inputs are instantiated
together in ``jnd_front``, which also answers for the blanker and notch
register windows as one unit. The measurement unit (``jnd_meas``) turns each
epoch's channel captures into a record set for the DMA. All of them work on
the grid of eight cycles per sample, so most of their arithmetic is spread
over the phases of a sample and no path holds more than one 32-bit add or one
small multiply.

Inputs and the front-end module
-------------------------------

``jnd_front`` takes the parameter ``NUM_INPUTS`` (6, or 4 in the build with
the ports of release 1.0) from ``jnd_top``. Its pin-side ports
(``fe_strobe``, ``fe_i``, ``fe_q``) are ``NUM_INPUTS`` wide, like the top's,
and every other bus carries ``MAX_INPUTS`` (6) inputs whatever the build, with
input ``k`` at ``[W*k +: W]``. A generate loop over the six inputs builds the
full chain of conditioning, blanker and notch (or its delay) for each input
below ``NUM_INPUTS``. All chains run on the one tick of the time base, so
every input has the same ``FE_DELAY`` of 132 samples and the engines see all
six samples of index ``n`` on the same tick.

The slices of an absent input are tied to constants, so no unit downstream
needs to know the build:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Slice of an absent input
     - Value
   * - ``front_i``, ``front_q``, ``blank_out_i``, ``blank_out_q``
     - 0
   * - ``front_blank``, ``blank_out_flag``
     - 1
   * - ``cond_strobe_phase``, ``cond_strobe_seen``, miss and double counts
     - 0
   * - DC, AGC sums, ``AGC_SEQ``, histogram data
     - 0
   * - ``cond_ev_*``, ``blank_ev_sat``
     - 0

The host's controls for an absent input (``host_cond_ctrl`` and the rest) go
nowhere. The host maps the conditioning windows of present inputs only, so
software cannot reach them anyway.

The blankers and notches decode their slice from address bits [7:5] against
their input number, so inputs 4 and 5 sit at offsets 0x80 and 0xA0 with no
change in those units. ``jnd_front`` answers every access to a slice from
``NUM_INPUTS`` up, that is 0xC0 to 0xFF, or 0x80 to 0xFF in the four-input
build, with SLVERR and data 0 one cycle after the request, for the blanker
window and, when the build has notches, the notch window. Reads and writes
are treated alike there. The unit answers are OR-ed, and at most one unit
answers a request.

Time base
---------

The cycle count is kept as two 32-bit halves. The high half steps one cycle
after the low half has read all ones, from a registered flag, so there is no
64-bit carry chain. The divider phase is bit 2 to 0 of the cycle count and the
sample count is the cycle count shifted right by three, so the three can never
disagree. Cycle 0 is the first cycle after the synchronized reset, as the
interface specification defines it.

Epochs
~~~~~~

We keep the sample number of the next epoch in a 64-bit register and compare
it, in phase 4 of every sample, with the next sample count (built in phases 1
and 2). A match raises ``tb_epoch_tick`` in the tick cycle of the epoch sample
and ``tb_epoch`` for its eight cycles. In phases 1 to 3 of the epoch sample the
period is added to the register, 16 bits in each of the first two phases and
the carry into the upper half in the third. ``EPOCH_PERIOD`` values under
4,096 act as 4,096. The period is taken from the register at the arm, so a
later ``EPOCH_PERIOD`` write waits for the next ``EPOCH_CTRL`` write.

A write of ``EPOCH_CTRL`` (``host_epoch_arm``) drops the schedule. An epoch
already found due for the next sample is dropped too, also when the arm pulse
falls in phase 7, the cycle in which the due flag moves on to the tick. With the
enable set it then places the first epoch, relative to the sample count ``m`` in
the cycle of the arm pulse:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - ``EPOCH_START`` (``S``)
     - First epoch
   * - ``S >= m + 2``
     - ``S``
   * - ``S <= m + 1`` (already past)
     - the smallest ``S + j*EPOCH_PERIOD`` greater than ``m + 24``

For example, with ``S`` = 1,000, a period of 4,096 and an arm at ``m`` =
10,000, the first epoch is 13,288. A past start needs ``(m + 24 - S) mod
EPOCH_PERIOD``. We get it with a non-restoring remainder, one bit per two
cycles. The 64-bit differences and the final add go 16 bits per cycle, so no
add is wider than 17 bits, and the whole arm takes 143 cycles. The 24-sample
guard (192 cycles) covers it. A start only one sample ahead is treated as
past, because the compare for it may already have run in the arm's own
sample. The future or past decision is taken four cycles after the arm
pulse, which is the latest cycle that still catches the compare for a start
two samples ahead when the arm falls in phase 7. ``EPOCH_START`` written without a following ``EPOCH_CTRL`` write
has no effect, and clearing the enable stops epochs at once.

PPS
~~~

``PPS`` rises in the cycle after the cycle count equals ``PPS_NEXT`` and stays
high for ``PPS_WIDTH`` cycles. After each rising edge ``PPS_PERIOD`` is added
to ``PPS_NEXT`` in two steps. The PPS registers reach the unit through one
register stage, so the enable, period and width act one cycle after they
change, and a ``PPS_NEXT`` write is in force two cycles after its write pulse.
A ``PPS_NEXT`` write that lands while an advance is under way wins, and the
advance is dropped. Software writes the halves with the enable clear.

Values the specification leaves open are handled as follows. ``PPS_PERIOD``
under 8 acts as 8, since the add needs three cycles. ``PPS_WIDTH`` 0 acts as 1.
A width of at least the period keeps ``pps`` high, because every edge restarts
the width count. The pulse ends once its count reaches the width, so a width
lowered during a pulse ends it one cycle after the write reaches the unit
when the pulse is already that long. Clearing the enable drops ``pps`` two
cycles later.

Time mark
~~~~~~~~~

``time_mark`` passes ``jnd_sync``, a two-flop synchronizer whose first flop
has no reset and keeps sampling the pin while reset is held. Its second
flop reads 1 in reset, and in cycle 1 it holds the level that the first flop
took at edge 1, where reset ends. The first flop holds no state, and the two
edges that the reset synchronizer needs before it releases fill it, so nothing
depends on its value at power-up.

The edge detector compares the synchronized level with its value one cycle
earlier, and that earlier value is reset to 1. Until cycle 1 the detector sees
only the reset value, so its first real reference is the level at edge 1. A
mark that is already high there is not counted, and a mark that rises in
cycle 0 is.

``TMARK`` is the cycle count of the cycle that ends at the clock edge where the
first synchronizer flop first samples the input high. That is the detection
cycle minus ``TMARK_LATENCY`` (3), with the detection one cycle after the second
flop rises. For example, a mark that rises during cycle 1,000 gives ``TMARK``
= 1,000, and one that rises in cycle 0 gives ``TMARK`` = 0 with its event in
cycle 4. The new ``TMARK`` and ``TMARK_COUNT`` show from cycle ``TMARK + 4``,
together with the ``tb_tmark_event`` pulse. The measurement header of epoch
sample ``n`` therefore holds the last mark with ``TMARK <= 8n - 4``.

Conditioning
------------

The capture register takes ``fe_i`` and ``fe_q`` on every strobe, so a second
strobe in a sample period replaces the first. On the tick the period's value
and a valid flag move to the processing registers. The steps of the next
sample period then run at fixed phases, taken from a one-hot ring of flops that
is realigned on every tick, so that no step decodes the phase input:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Phase
     - Step
   * - 0
     - hand-over of the closed period
   * - 1
     - AGC sums, read of the two histogram bins, window count
   * - 2
     - write of the two bins plus one, ``y = 2x - (acc >>> n)``
   * - 3
     - window close (copy to the readable bank), ``acc = acc + y``, saturation of ``y``, LO table look-up from ``theta[31:27]``
   * - 4
     - four 6 x 5 products, ``theta = theta + NCO_RATE`` (the sum is formed ahead, low half then high half)
   * - 5
     - mixer sums, rounding, blanking to 0
   * - 7
     - delay line shift, settings for the next hand-over

The delay line then puts the sample on ``cond_i``, ``cond_q`` and
``cond_blank`` from the tick of sample ``m + OUT_DELAY`` for a strobe during
sample ``m``, whatever the strobe phase. ``OUT_DELAY`` is at least 2. Its
default of 4 is what the conditioning bench runs, and the block sets it to
``COND_DELAY`` (2), because the blanker and the notch take the rest of
``FE_DELAY``. The first ``OUT_DELAY`` samples after reset are blank zeros.

Settings and the AGC window restart follow one rule. A ``COND_CTRL`` or
``NCO_RATE`` value first shown during sample ``s`` applies to the sample
periods from ``s + 2`` on, and a ``COND_CTRL`` write restarts the window with
that period. The register block shows a new value in the cycle of its write
response, so a write answered during sample ``m`` takes effect for the strobes
of sample ``m + 2`` and later. It must also show the new ``COND_CTRL`` value in
the cycle of ``host_cond_ctrl_wr``. The settings pass two registers clocked in
phase 7 and are taken in phase 7 before the hand-over that uses them.

Strobes and errors
~~~~~~~~~~~~~~~~~~

Every strobe loads its phase into the phase register. The first one after reset
sets ``cond_strobe_seen`` and raises no event, and each later strobe at another
phase raises ``cond_ev_phase``, so a double strobe at two phases raises two
phase events. A period with no strobe, once a strobe has been seen, raises
``cond_ev_miss`` in the cycle after the tick. A strobe after the first one in a
period raises ``cond_ev_double``. Both counters are 16 bits and saturate.

Arithmetic
~~~~~~~~~~

DC removal follows the specification. With ``DC_SHIFT`` fixed, ``y`` stays in
-30 to 30. Lowering ``DC_SHIFT`` while ``acc`` is large can push ``y`` far out
of that range for a few samples, so we saturate the ``y`` passed on to -32 to
31, while ``acc`` takes the full value. A missing sample leaves ``acc`` alone,
is passed as a blank zero, and still steps ``theta`` while mixing is on, so
the translation phase follows time. ``DC_I`` and ``DC_Q`` show ``acc >>>
DC_SHIFT`` and are refreshed every cycle.

AGC windows count sample periods, missing ones included, but only real samples
add to the sums and bins. The first window after reset begins with the sample
of period 0. Bins and sums are held in 25 and 28 bits, which a window of
``2^24`` samples cannot overflow, and read as 32-bit values. ``AGC_SEQ`` wraps.
``cond_hist_data`` follows ``host_hist_addr`` one cycle later.

The AGC sums add the sample magnitude first and apply a window restart in a
select behind the adder, so a restarted sum takes the magnitude alone. The
select reads its own copy of the restart flag (``restart_sum_q``). The
original flag also clears the histogram bins and the window count, and with
the clear in front of the adder that fan-out sat on the 28-bit carry chain.
In synthesis of ``jnd_front`` the path from the restart flag to
``agc_sum_q_q[27]`` had 48 ps of setup slack before this change, and the sums
now have 563 ps.

Pulse blanker
-------------

The blanker holds the last 127 input samples in a circular buffer behind
``jnd_ram_1r1w`` (128 x 12 bits, so it stays in flops), and next to it two
127-bit shift registers with each sample's upstream flag and own mark. The
output register takes the oldest entry at the end of every period, so a
sample leaves exactly ``BLANK_DELAY`` (128) periods after it came in. The
marks live in flops rather than in the buffer, because a crossing sets up to
127 of them at once: every position below ``PRE`` is OR-ed with the crossing
in one cycle. A 7-bit fill count keeps marks off the positions that hold no
sample since reset, so the blank samples after reset are never counted.

Each period runs these steps, from a one-hot phase ring realigned on every
tick:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Phase
     - Step
   * - 1
     - power of the input and of the presented sample (two 6 x 6 squares each)
   * - 2
     - ``p << (k + 4)``, and the threshold times three 9-bit slices of the floor
   * - 3
     - sum of the three slice products
   * - 4
     - comparison, ``S >> k``
   * - 5
     - marks, post-guard count, ``S - (S >> k)``
   * - 6
     - estimate update, excess count, count and saturation event, duty window, training count, buffer read
   * - 7
     - buffer write, mark and flag shift, output register and its unblanked copy, settings and written values made active

The estimate takes the power of the presented sample from a copy of the
output register that is never zeroed, because a marked sample updates it
while the excess count is at ``BLANK_RUN_MAX``. The excess count is a 14-bit
register next to the estimate. Both change in phase 6, and the estimate reads
the count from before that update, as the specification orders the steps.

The threshold product is split into slices because a 10 x 27 multiply with
the comparison behind it does not fit one cycle. ``T * S`` stays below
``2^37``, so the sum of the slices has no carry out of its 28 bits.

Register writes are answered one cycle after the request. The write is
committed two cycles after the request, in the cycle in which the host raises
``bvalid``, so the sample count that times it is the one software sees. A
commit during period ``m`` is staged at the end of ``m`` and made active at
the end of ``m + 1``, and ``FLOOR``, ``COUNT``, the training start and the
window restart travel the same way as pulses with their values. Writing a
value at the end of a period, after that period's update, is what makes the
update of period ``m + 2`` apply to the written value. This relies on the
host raising ``bvalid`` exactly one cycle after the unit's answer.

A training start is sent down that path for a ``BLANK_CTRL`` write with
``TRAIN`` set and also for one that sets ``EN`` while the readable ``EN`` is
clear. We compare with ``ctrl_q`` in the request cycle, where it still holds
the previous write, and carry the result with the answer and the commit. So
a write that sets ``EN`` and ``TRAIN`` together loads the count once, and a
later write with ``EN`` still set loads nothing unless ``TRAIN`` is set. For
example, ``BLANK_CTRL = 0x0081`` after reset (``EN``, ``k`` = 8) blocks
crossings for 1,024 periods, and a second ``0x0081`` a little later changes
nothing.

Adaptive notch
--------------

``jnd_notch`` holds the register slice of one input and two
``jnd_notch_section`` instances in cascade. Each section works on one sample
per period and has its output register loaded at the end of phase 7, which
gives the one-sample delay per section. It takes its input sample into a
register in phase 0, so no path runs from the port to the state.

The filter state, 24 bits per rail, must be rotated by ``c + js`` once per
sample. The rotation runs free on every cycle, without enables, behind a copy
of the state: 16 x 5 products of the coefficients and 4-bit nibbles of the
state, with the two sign bits of the top nibble in 16 x 2 products of their
own, the three slice sums (a 4-operand add, 6 operands in the top slice), the
full sum with rounding, ``w`` with ``w >>> R``, and the feedback
``w - (w >>> R)``. The coefficients change at the end of phase 5 and the state
at the end of phase 3, so ``w`` has settled by phase 2 and the feedback by
phase 3, and ``w`` holds until the end of phase 0 of the next period. The copy
of the state keeps the fanout of the state registers off the multipliers.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Phase
     - Filter, for this sample
     - Frequency and coefficients, for the next sample
   * - 0
     - input sample registered
     - ``F`` takes ``F + 2^STEP``, ``F - 2^STEP`` or itself
   * - 1
     - 
     - quarter-wave look-up, ``d * 51472``
   * - 2
     - ``w`` settled
     - quadrant signs of the table values, ``delta`` rounding
   * - 3
     - new state (saturated, held at ``w`` on a blanked sample, 0 when disabled)
     - ``Sn * delta``, ``Cn * delta``, each as nine rows, the table value or 0 for each bit of ``delta``
   * - 4
     - output ``sat6((v - w + 128) >>> 8)``
     - sum of the rows with the rounding half, for both products
   * - 5
     - gradient products of the high and low 3 bits of each output rail
     - ``c``, ``s``, loaded straight into the filter
   * - 6
     - gradient sums
     - low halves of ``F + 2^STEP`` and ``F - 2^STEP`` settled
   * - 7
     - sign of the gradient and the move it picks, output register
     - both stepped words settled

The frequency register holds ``F`` of the sample after the one being
filtered. The sign of sample ``t`` is turned at phase 7 into a move (up, down
or none) that ``F`` takes at phase 0 of the next period, which is the
specification's two-sample delay. Both stepped words are worked out ahead in
two 16-bit halves that run free on every cycle: the low halves with their
carries, then the high halves. ``F`` and ``STEP`` hold from the end of phase 0
to the end of phase 7, so both words have settled by the end of phase 7, and
the update itself is a select. A ``FREQ`` write is loaded at the end of the
period in which it is committed, one period ahead of the other settings,
because the coefficients of a sample are worked out during the period before
it. The load also drops the two steps still in flight. The quarter-wave table
of 64 cosines is ``rtl/include/jnd_notch_table.vh``, written by
``rtl/include/jnd_notch_table.py``.

In a build without notches ``jnd_front`` puts a two-stage register in place of
each notch, loaded in phase 7 like the sections' output registers, and leaves
``jnd_notch.v`` and ``jnd_notch_section.v`` out of the file list.

Measurement
-----------

An epoch tick is accepted when no record set is in flight, counting a set whose
last word is taken in the tick cycle as sent. Otherwise the epoch is dropped
whole and ``meas_drop`` pulses in the next cycle. The header is latched in the
tick cycle. Its sequence number counts every epoch since reset, dropped ones
included, so software sees a drop as a gap.

Word 0 of the header takes the six strobe phases from ``cond_strobe_phase``
in the tick cycle. Inputs 0 to 3 stay in bits 27 to 16, where release 1.0 had
them, and inputs 4 and 5 go into the spare bits 10 to 8 and 13 to 11
(``MEAS_HDR_PHASE_HI_LSB``). An absent input reads 0 there, because the front
end ties its phase to 0. For example, inputs 0 to 5 at phases 2, 6, 7, 4, 1
and 5 give a low word of ``0x09F2_294D``.

The engines write their captures during the epoch sample, so we wait
``CAP_WAIT`` (16) cycles and read the 64 captures on consecutive cycles from
cycle 17 after the tick. Every engine must have its capture for the epoch
sample readable by then and hold it until the next epoch. Each capture is
written, already in record layout with its channel number, as one 256-bit line
of a 64-entry buffer behind ``jnd_ram_1r1w`` (four 64 x 64 register-file
macros). The stream starts with the header while the buffer fills, and reads a
line in the cycle that the last word of the previous line is loaded, so it can
send one word per cycle. The words leave through an output register with one
skid word behind it, and the stream loads while the skid word is free, so
``meas_ready`` drives only those two registers. Without backpressure the last of the 260 words is
taken 277 cycles after the epoch tick.

Checkers
--------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Properties
   * - ``jnd_timebase_chk``
     - cycle count 0 after reset and one step per cycle, phase, tick and sample count derived from it, epoch tick only on a tick, epoch level for exactly eight cycles, time-mark count follows its events, a time-mark event exactly four cycles after each rise of the pin from a level sampled at or after the edge where reset ends (none for a mark high there), ``TMARK`` four cycles before its event, no PPS while disabled
   * - ``jnd_cond_chk``
     - sample changes only on the tick, blank samples are zero, phase register and events follow the strobes, missing and double counts follow their events and stay 0 before the first strobe
   * - ``jnd_blanker_chk``
     - phase ring one-hot and at 0 on the tick, presented sample changes only on the tick, blanked samples are zero and known, a marked sample is flagged, every input sample is presented exactly 128 ticks later unchanged or flagged (a shadow line of the inputs), a sample flagged upstream stays flagged, the first 128 samples after reset are flagged and not counted, no mark beyond the samples since reset, the count moves only by its increment or a write, the saturation event only on the step to ``2^32 - 1``, no read data outside an answer
   * - ``jnd_notch_chk`` (each section)
     - output changes only on the tick, blanked outputs are zero and known, the flag of every sample is passed one period later, a disabled section passes the sample unchanged, ``R`` in 2 to 8, the state input within 24 bits so that its saturation never acts
   * - ``jnd_front_chk`` (bound in ``jnd_top``)
     - each present input hands the engines one known sample per tick, zero when blanked, with the blanker's flag of two ticks before, and without notches exactly the blanker's sample of two ticks before; a sample period without a strobe reaches the engines flagged exactly ``FE_DELAY`` ticks later on every present input (the whole chain's latency); every slice of an absent input holds the constants above
   * - ``jnd_meas_chk``
     - valid held with stable data until taken, last flag exactly on word 260, words only inside an accepted set, at most one set open, drops only while a set is open, captures read once each in channel order, header word 0 carries the six strobe phases of its epoch tick

Verification
------------

Each unit has a directed bench in ``dv/bench/front`` with its checker bound.
The expected values come from models in the benches written from the
interface specification: a sample-level conditioning model with its own LO
table from ``cos`` and ``sin``, 64-bit reference arithmetic for the epoch grid,
PPS and time marks, and record sets built from the capture values and the
record tables.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Bench
     - Cases
     - Result
   * - ``tb_timebase``
     - future, past and boundary starts (``m``, ``m + 1``, ``m + 2``, grid points at ``m + 24`` and ``m + 25``), short period, disable and re-arm, counts moved past 2^32 cycles and samples and to 2^60 cycles, periods near 2^32, PPS with minimum period and width and a rewrite during an advance, time marks at random offsets and across a borrow, reset with the mark held high and an arm in the first cycle after reset, marks rising two cycles and one cycle before reset ends (not counted), in cycle 0 before and after the reset input rises (``TMARK`` 0) and in cycle 1
     - seeds 1 to 5 pass, in both simulators
   * - ``tb_cond``
     - strobe phases 0 to 7 from reset, phase changes, 20 % missing and double strobes, DC removal at several shifts with a saturating transient, mixing at several rates, settings written at random phases and at phase 7, histograms of three windows, a restart on the last sample of a window, reset in mid-traffic with a strobe in the first cycle after it
     - seeds 1 to 5 pass, in both simulators
   * - ``tb_cond`` on one input of ``jnd_front`` (``bench_front_cond_chain``, ``COND_INPUT`` 0 to 5, ``COND_NUM_INPUTS`` 6 or 4)
     - the same run on the chosen input of a whole front end, with the blankers and notches at reset, so the bench's model output is checked ``FE_DELAY`` (132) samples after the strobe. The other inputs strobe at their own phases with 3 % missing strobes, and ``jnd_front_chk`` is bound. Before the missing and double strobes, every slice 0 to 7 of the blanker and notch windows is read and written once: slices below ``NUM_INPUTS`` answer OKAY, the others SLVERR with data 0, and the other unit selects get no answer from the front end
     - inputs 4 and 5 of six, input 0 of six and input 3 of four pass, 64 window accesses each, and input 4 of six and input 3 of four also in Verilator. A fault moving the absent-slice decode by one, a blanked flag of 0 on an absent input and a latency check one tick early were each caught
   * - ``tb_cond`` against the project model
     - the same run, with every conditioned sample compared with the model's conditioning (``dv/model``)
     - fails on one sample of 3,932. After ``DC_SHIFT`` drops from 6 to 0 the model gives -462, which a 6-bit sample cannot hold, and the design gives the saturated -32. The interface specification must say what happens there.
   * - ``tb_front_unit`` with the blanker (``front_blanker_*``)
     - DME pulse pairs in noise with 2 % missing samples, training, all eight registers read at random phases, a count written near its limit and the saturation event, writes of every setting while a pulse is blanked (guards from 5/10 to 127/255, thresholds 0x020 to 0x3FF, the enable cleared and set, the floor and count replaced), a reset while a pulse is blanked with an access in the first cycle after it, random settings and writes, a random start of the unit's registers, an enable after reset without ``TRAIN`` on pulses in noise with a pair inside the training period, a control write with ``EN`` already set, the enable cleared and set again, recovery from a floor estimate of 0 after a training on a silent input, from a noise step of 12 dB and from a ``FLOOR_SHIFT`` change of 6 without a new floor, and 10 ms of DME pulse pairs at 3 % duty with the largest guards (seeds 1 and 2)
     - every presented sample, answer and event matches the bench reference (``front_ref.py``) and the project model; the random case also runs in Verilator. In the recovery cases, at most 10 % of the samples are still blanked at the end, and a reference without the rule keeps at least 90 % blanked. In the DME cases the rule never acts (the excess count peaked at 3,209 and 2,590 of 8,192). In ``front_blanker_enable_trains`` nothing is blanked before a training period ends (except samples that the pre-guard of a later crossing reaches), every blanked sample after it lies in the guards of an input sample above 6 times the noise power, every pulse centre after training is blanked, and at most ``2 * (PRE + POST + 1) * exp(-T)`` of the samples away from the pulses are blanked (2.3 % was seen against a limit of 4.1 %).
   * - ``tb_front_unit`` with the notch (``front_notch_*``)
     - two tones with blanked stretches and frequency reads, random control and frequency writes with probes of unmapped offsets and of the other windows, a reset in mid-run with an access in the first cycle after it, a full-scale input at ``R`` = 8, a random start
     - every presented sample and answer matches the bench reference and the project model; the two-tone case also runs in Verilator
   * - ``tb_front_unit`` window cases on inputs 4 and 5 (``--input 4`` and ``5``)
     - ``blanker_window`` and ``notch_window`` with the unit at input 4 or 5, so its slice is at 0x80 or 0xA0 and the probes of the other seven slices include 0 to 3
     - pass against the reference (seeds 5 and 6)
   * - ``tb_meas``
     - free stream, ready at 70, 40, 10 and 3 %, drops, an epoch on the cycle of the last word, reset in mid-stream with an epoch in the first cycle after it, random strobe phases of all six inputs in every header
     - seeds 1 to 5 passed with four inputs in both simulators. With six inputs, seeds 1 and 2 and the random start (seed 5) pass in the four-state simulator

Together with the engine checker, which asserts that every sample of an
active channel enters its accumulators once or is counted as blanked, the
blanker and front-end checkers cover the invariant that every sample enters
each active accumulator once or is flagged blanked: each sample reaches the
engines exactly once per tick, at its fixed index, unchanged by the blanker
or flagged and zero. The notch changes sample values by design, so for it
the checkers hold the flag and the index, and the value only when a section
is disabled.

Every bench also runs with its unit's registers started from random values
(random starts 5 and 11 were run). We applied about fifty one-line faults to
copies of the RTL by hand, and the benches caught all but two. One takes the
sign of the arm remainder from bit 32 instead of bit 33 and is equivalent,
since the remainder never needs bit 33. The other lets the hand-over at the
first tick after reset count in the AGC window. It shows only in a window of
``2^24`` samples after reset without a ``COND_CTRL`` write, which we did not
simulate. The project's mutant table was not drawn for these units yet.

Synthesis of each unit alone at 450 MHz, slow corner, gives the figures
below. The blanker and notch rows are from ``make synth TOP=jnd_blanker`` and
``make synth TOP=jnd_notch``, and the last rows from ``make synth
TOP=jnd_front``, which holds the inputs' conditioning, blankers and notches.
The ``jnd_meas`` and six-input ``jnd_front`` rows are from the six-input
tree, the others from the four-input release.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - Cells
     - Registers
     - Worst setup slack
   * - ``jnd_timebase``
     - 4,199
     - 986
     - 111 ps
   * - ``jnd_cond``
     - 8,965
     - 2,419
     - 287 ps
   * - ``jnd_meas``
     - 1,975 and 4 macros
     - 460
     - 329 ps
   * - ``jnd_blanker``
     - 10,389
     - 2,670
     - 203 ps
   * - ``jnd_notch`` (two sections)
     - 18,226
     - 3,231
     - 192 ps
   * - ``jnd_front``, four inputs (release 1.0)
     - 149,328
     - 32,719
     - 30 ps
   * - ``jnd_front``, six inputs
     - 222,671
     - 52,145
     - 83 ps

The notch first missed the clock by 78 ps. Its late paths were the 16 x 9
rotation and coefficient products and the gradient products, each alone in its
stage, and the frequency update behind the fanout of its phase enable. We
moved the coefficient load from phase 7 to phase 5 and the state update from
phase 4 to phase 3, which gives the rotation five stages and the gradient two,
split the products to 16 x 5, registered the input sample and a copy of the
state, and folded the step's enable into the step word. The samples, flags
and frequency reads are unchanged, and the notch benches pass bit for bit
against the same reference.

Synthesis of the whole front end then showed the frequency update, a 32-bit
add alone in phase 0, missing the clock by 10 ps (synthesis built it as a
ripple adder of 2.1 ns). Both stepped words are now worked out ahead in two
16-bit stages and phase 0 only selects one, as described above. In the same
run the notch's worst path went from -10 ps to 113 ps (the 16 x 5 rotation
products behind the fanout of the state copy) and the blanker's is at 149 ps
(the floor decay). The worst path of ``jnd_front`` is now in the
conditioning, the AGC sum behind the fanout of its restart register, at 30
ps. That path is not in the blanker or the notch and was left as it is. Its
slack was 48, 30 and 172 ps in three runs that changed only the notch. We tried a second copy of the state for the
sine products, to halve the fanout, but synthesis merges the two copies.

In the full-size synthesis of the block (``make synth``) the step products
then missed the clock by 45 ps, behind the fanout of ``delta`` into the two
16 x 5 products of each coefficient. Phase 3 now only registers nine rows per
product, the table value or 0 for each bit of ``delta``, and the round of
phase 4 adds them up with the rounding half, so the coefficients are the same
bit for bit. After that change the products of the signed top nibble of the
rotation were the notch's worst paths, at 17 ps, behind the fanout of the
sign bit of the state copy. The two upper bits of that nibble now have 16 x 2
products of their own, which the top slice adds with a weight of 2^6.
In the run of the block with both changes no endpoint of the notch is among
the 100 worst, which reach +131.5 ps, and the block's worst setup slack before
layout is +83.5 ps, outside the front end.

The blanker's products and its floor update met the clock once their
registers ran free of enables.

The blanker and notch benches compare the register timing exactly: a write
answered while the sample count reads ``m`` is checked to act from period
``m + 2``, on the assumption that the host raises ``bvalid`` in the cycle
after the unit's answer. The top-level write cases check the same rule
through the host.

At the top level the blankers and notches are exercised through the host's
unit windows by the cases ``top_blank_*``, ``top_notch_*`` and ``top_dme_snr``
of the test plan, against the project model.

In the six-input run of ``jnd_front`` the worst endpoints are the notch
rotation products (``part_sr_q`` and ``part_cr_q``) at 83 to 84 ps, the same
in every input, so the two new chains add no path of their own. The six-input
front end was not synthesized with ``NUM_INPUTS`` = 4, and the four-input
figure above is from the four-input release.

Not run: a full ``2^24``-sample AGC window (the default after reset), and
layout.
