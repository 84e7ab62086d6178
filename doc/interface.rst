Jundiai-GNSS interface specification
====================================

This document defines everything that can be seen at the ports and registers of
``jnd_top``: the ports, the register map, the records written to memory, the
sample timing, reset, errors and the outcome of every collision. It is written
to be verified from. Widths and field positions are repeated in
``rtl/include/jnd_defs.vh`` and ``rtl/include/jnd_regs.vh``, and the C view is
``sw/jnd_regs.h``.

The block runs on one clock, ``clk`` (450 MHz), and one asynchronous active-low
reset, ``rst_n``. Numbers are decimal unless written with ``0x``. Signed
quantities are two's complement. "Sample ``n``" means the sample whose receiver
sample count is ``n``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 450 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset. Released internally through a reset synchronizer.
   * - ``fe_strobe``
     - in
     - ``NUM_INPUTS``
     - Sample strobe of each front-end input (bit ``k`` for input ``k``). Synchronous to ``clk``, one cycle wide, once per eight cycles.
   * - ``fe_i``, ``fe_q``
     - in
     - ``4*NUM_INPUTS``
     - 4-bit two's-complement I and Q of each input, input ``k`` in bits ``4k+3:4k``. Valid in the cycle of the strobe.
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite slave. Address 16 bits (``awaddr``, ``araddr``), data 32 bits, ``wstrb`` 4 bits, ``awprot``/``arprot`` 3 bits (ignored), ``bresp``/``rresp`` 2 bits.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write-only master. ``awid`` 4 bits (always 0), ``awaddr`` 32 bits, ``awlen`` 8, ``awsize`` 3 (always 3), ``awburst`` 2 (always INCR), ``awcache`` 4 (``0011``), ``awprot`` 3 (``000``), ``wdata`` 64, ``wstrb`` 8 (always all ones), ``wlast``, ``bid`` 4, ``bresp`` 2. There is no read channel.
   * - ``time_mark``
     - in
     - 1
     - Asynchronous time-mark input, rising edge active, high and low for at least two cycles each.
   * - ``pps``
     - out
     - 1
     - Pulse-per-second output, registered.
   * - ``irq``
     - out
     - 4
     - Level interrupts: 0 measurement, 1 symbol, 2 acquisition, 3 event or error. Registered.

Top-level parameters are ``NUM_INPUTS`` (6 or 4, default 6), ``NOTCH_EN`` and
``CODELESS_EN`` (default 1, remove the notch and the codeless monitor),
``NUM_ENGINES`` (default 8, channels ``8*NUM_ENGINES`` and up exist in the
register map but are refused by every command) and ``ACQ_LOG2N_MAX`` (default
15). The capability register reports them. Any other value of ``NUM_INPUTS``
stops elaboration.

The six inputs are numbered 0 to 5. Inputs 4 and 5 are meant for E6 and L2,
beside L5/E5a and E5b on inputs 0 to 3, but every input is the same. The
four-input build (``NUM_INPUTS`` = 4, file list ``rtl/jnd_four_input.f``) has
the ports of release 1.0, and in it inputs 4 and 5 are absent. An input select
is three bits wide wherever it is given (the channel's ``CFG``, ``ACQ_CFG``
and ``MON_AID``), and inputs 0 to 3 keep the encodings of release 1.0. A
select of an absent input, 6 or 7 in any build and 4 or 5 in the four-input
build, is refused where it is given and changes nothing:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where
     - Outcome
   * - ``START``, ``COMMIT`` or ``RESTART`` of a channel whose shadow ``CFG`` names an absent input
     - the command is refused (SLVERR, ``CMD_REFUSED``, ``REFUSED_COUNT`` + 1) and the channel, its pending commit and its active context stay as they were
   * - handoff load whose template ``CFG`` names an absent input
     - the engine refuses the ``START``, ``host_ho_result`` is 2 and the record's status is "found, and the handoff was refused"
   * - ``ACQ_PUSH`` with ``ACQ_CFG`` naming an absent input
     - the push is refused (SLVERR, nothing queued, ``ACQ_REFUSED_COUNT`` + 1, no record)
   * - write of ``MON_AID`` with ``OWN_INPUT`` set and ``AID_INPUT`` naming an absent input
     - the write is refused (SLVERR, ``MON_REFUSED_COUNT`` + 1), the register keeps its value and the monitor is not restarted, so no run ever starts on an absent input

A select is never folded onto another input. An ``AID_INPUT`` written with
``OWN_INPUT`` clear is not a select and is accepted, but a later write that
sets ``OWN_INPUT`` is checked with the ``AID_INPUT`` it writes. The shadow
``CFG`` itself accepts any value, because it is checked when a command uses
it.

AXI4-Lite slave
~~~~~~~~~~~~~~~

Write address and write data are accepted independently. A write completes when
both have arrived, and its response follows at least one cycle later. Partial
writes (``wstrb`` not all ones) update only the enabled bytes of plain
read-write registers, and are refused with SLVERR on command registers, data
windows, unit windows and channel contexts. The response to any access is OKAY
unless this document names SLVERR for it. Reads of unmapped addresses return 0
with SLVERR. Writes to unmapped or read-only addresses answer SLVERR and change
nothing.

The slave holds at most one write and one read, and serves them one at a time.
A read whose address arrives while the address or the data of a write is held,
or in the same cycle, is served after that write, so a read issued together
with a write returns the written value. Any other read is served before the
writes that arrive after it. A second write is accepted only after the response
of the first, and a second read only after the first read's, so neither
direction ever waits behind more than one access of the other.

Accesses that another unit answers take longer: ``MCODE_DATA_LO``,
``SCODE_DATA_LO``, ``LOOP_DBG_DATA``, the unit windows 0x0600 to 0x09FF, the
channel windows and ``CH_CMD`` writes. Every other access, the conditioning
registers and loop profiles included, answers 4 cycles after the request,
counted from the cycle in which the read address, or the later half of the
write, is accepted. So does an access that the host refuses without passing
it on, such as a partial write to a window or a command to a channel that the
build does not have. An access that another unit has not answered 256 cycles
after the host took it up answers SLVERR, which in a working block never
happens. An access that finds the slave idle is therefore answered within 260
cycles, and any read or write within 520 cycles, however the other direction
is used. Cycles in which a response waits for ``bready`` or ``rready``, or in
which only one half of a write has been accepted, are not counted in these
bounds.

AXI4 master
~~~~~~~~~~~

The master writes INCR bursts of 1 to 16 beats of 64 bits. No burst crosses a
4 KB boundary or the end of a ring. At least four write bursts can be
outstanding. Write data of a burst follows its address in order and may be
sent before the address is accepted. ``bid`` is ignored. Priority between the
queues is measurement, then symbol, then acquisition, chosen again at the
start of every burst. A queue claims its next burst from the cycle after all
the words of that burst are in its FIFO, unless it is halted or the burst
begins a record that may not start yet (the queue is disabled or its ring has
no room for the record). A burst of a lower queue never starts while a higher
queue claims. So a backlog of a higher queue is written before any burst of a
lower one, and a queue that waits for ring space or for data lets the lower
ones go.

Sample timing
-------------

Let edge 0 be the first rising edge of ``clk`` at which ``rst_n`` is sampled
high. Cycle ``c`` is the clock period that begins at edge ``c + 1``. In cycle
``c`` the cycle count reads ``c``, the divider reads ``c mod 8`` and the sample
count reads ``floor(c/8)``. The cycle in which the divider is 0 is the sample
tick, so the sample count holds the value ``n`` for the eight cycles from tick
``n``, and the cycle count of sample ``n`` is ``8n``.

Each input delivers one sample per eight cycles at a fixed strobe phase
``p`` (0 to 7), the value of the divider in the cycle of its strobe. A sample
whose strobe comes while the sample count reads ``m`` is processed by the
correlators as sample ``m + FE_DELAY``, whatever its phase and whatever the
register settings (``FE_DELAY`` = 132, readable in ``FE_DELAY``). Every channel
sees every sample index exactly once, and all channels see sample ``n`` on the
same tick.

If no strobe comes during a sample period, the sample is 0 and marked blanked.
If two come, the second replaces the first. Both are counted per input and raise
an event, but only once the input has delivered its first strobe since reset.
The phase of each strobe is compared with the phase register. The first strobe
after reset sets the register without an event, and later changes update it and
raise the phase-change event.

A write to ``COND_CTRL`` or ``NCO_RATE`` whose response is given while the
sample count reads ``m`` applies to the input samples of sample period
``m + 2`` onward, and a ``COND_CTRL`` write restarts the AGC window at that
period. The mixer phase advances on blanked samples too.

Everything that software or the model sees happens on a sample: dumps, context
applies, rate updates, starts, stops and measurement epochs. The only figures
that depend on cycles are latencies, given in this document as bounds.

Conditioning
------------

For each input, with raw sample ``x = (xi, xq)`` (4-bit), the conditioning
computes, in this order:

1. DC removal, per rail, with a leaky integrator ``acc`` (24-bit signed, reset
   0) and shift ``n = DC_SHIFT``: ``y = 2*x - (acc >>> n)`` and then
   ``acc = acc + y``. With ``DC_EN`` clear, ``y = 2*x`` and ``acc`` holds at 0.
   ``y`` is in half-LSB units. In steady state it lies in -30 to 30, but just
   after ``DC_SHIFT`` is lowered it can leave that range, so the value passed on
   is saturated to -32 to 31 while ``acc`` adds the unsaturated ``y``.
2. AGC statistics and the histogram on the raw values ``x`` (next section).
3. Frequency translation by a 32-bit NCO with phase ``theta`` (reset 0) and
   signed rate ``NCO_RATE``. With ``k = theta[31:27]`` and the table below,
   ``mi = yi*C[k] + yq*S[k]`` and ``mq = yq*C[k] - yi*S[k]``, then
   ``out = (m + 16) >>> 5`` per rail, and ``theta = theta + NCO_RATE``. With
   ``MIX_EN`` clear, ``out = y`` and ``theta`` holds.

The conditioned sample ``out`` is 6-bit signed per rail, with a blanked flag.
A blanked sample is passed as 0 and leaves ``acc`` unchanged.

The local-oscillator table is shared with the correlators: for ``k`` in 0 to
31, ``C[k] = round(15*cos(2*pi*(k+0.5)/32))`` and
``S[k] = round(15*sin(2*pi*(k+0.5)/32))`` (no value falls on a tie).

AGC statistics are kept over windows of ``2^AGC_WINDOW`` samples (``AGC_WINDOW``
from 8 to 24, other values read as 24). In each window the block sums ``|xi|``
and ``|xq|`` and counts each raw value in a 16-bin histogram per rail (bin
``x + 8``). Blanked samples from missing strobes are not counted. At the end of
a window the sums and bins are copied to the readable bank and ``AGC_SEQ``
increments. A write to ``COND_CTRL`` restarts the window.

Front-end chain
---------------

Each input passes the conditioning, the pulse blanker and the adaptive notch,
in this order. Every stage hands the next one a 6-bit signed I and Q and a
blanked flag once per sample, and adds a fixed delay in samples:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Stage
     - Delay
     - Localparam
   * - conditioning
     - 2
     - ``COND_DELAY``
   * - pulse blanker
     - 128
     - ``BLANK_DELAY`` (``BLANK_PRE_MAX + 1``)
   * - adaptive notch, two sections of one sample each
     - 2
     - ``NOTCH_DELAY``
   * - the whole chain
     - 132
     - ``FE_DELAY``

No setting changes a delay. A disabled blanker, a disabled notch section and a
build without notches (``NOTCH_EN`` = 0, where a two-sample delay stands in for
the notch) pass every sample with the same delay. So a sample whose strobe
comes in sample period ``m`` is the blanker's input in period ``m + 2``, the
notch's input in period ``m + 130`` and correlator sample ``m + 132``.

A sample that one stage blanks stays blanked in the later stages and reaches
the correlators as 0 with its flag set, so the engines count every sample that
any stage blanked. The samples presented in the first ``FE_DELAY`` sample
periods after reset are blanked zeros, and the blanker does not count them.

Below, "period ``t``" is the sample period in which the sample count reads
``t``, and ``x[t]`` is the sample a stage receives in period ``t``.

Pulse blanker
~~~~~~~~~~~~~

The blanker compares the power of each sample with a running estimate of the
noise floor and replaces the samples around every sample that crosses the
threshold by zeros. It holds ``BLANK_DELAY`` samples in a delay line, so a
sample can still be blanked when a later sample crosses the threshold (the
pre-guard). The quantities are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Name
     - Definition
   * - ``u[t]``
     - blanked flag of the input ``x[t] = (I, Q)``
   * - ``p[t]``
     - ``I*I + Q*Q``, 0 to 2,048
   * - ``S``
     - floor estimate, 27-bit unsigned, reset 0. The mean power it stands for is ``S / 2^k``.
   * - ``k``, ``w``, ``T``, ``PRE``, ``POST``, ``EN``
     - ``FLOOR_SHIFT``, ``DUTY_WINDOW``, ``THRESHOLD`` (unsigned, four fraction bits), the guards and the enable in force in the period
   * - ``o[t]``
     - own mark of sample ``x[t]``, set when the blanker blanks it
   * - ``P``
     - post-guard count, 8 bits, reset 0
   * - ``N``
     - training count, 18 bits, reset 0
   * - ``R``
     - excess count, 14 bits, 0 to ``BLANK_RUN_MAX`` (8,192), reset 0

In period ``t`` the blanker presents sample ``y = x[t - 128]`` to the notch,
replaced by 0 and flagged when ``u[t - 128]`` or ``o[t - 128]`` is set. Then it
works through these steps, in this order:

1. Detection. ``d[t]`` is set when ``EN`` is set, ``N`` is 0, ``u[t]`` is
   clear and ``p[t] * 2^(k+4) > T * S``, with ``S`` as it stands at the start
   of the period.
2. Marking. If ``d[t]`` is set, ``o[j]`` is set for ``j`` from ``t - PRE`` to
   ``t``, but not below 0 (the first period after reset), and ``P`` is loaded
   with ``POST``. Otherwise ``o[t]`` is set when
   ``P`` is not 0, and ``P`` then decreases by 1 if it is not 0. So a crossing
   in period ``t`` blanks samples ``t - PRE`` to ``t + POST``, and the windows
   of several crossings merge.
3. Counting. If ``o[t - 128]`` is set, ``BLANK_COUNT`` increments (it stays at
   ``2^32 - 1``) and the duty count of the current window increments.
4. Estimate. If ``EN`` is set, ``u[t - 128]`` is clear, and either
   ``o[t - 128]`` is clear or ``R`` is ``BLANK_RUN_MAX``,
   ``S = S - (S >> k) + p`` with ``p`` the power of ``x[t - 128]`` as it came
   in (before any replacement by 0). Otherwise ``S`` holds.
5. Excess. If ``o[t - 128]`` is set, ``R`` increases by 1 unless it is
   ``BLANK_RUN_MAX``. If ``o[t - 128]`` and ``u[t - 128]`` are both clear,
   ``R`` decreases by 1 unless it is 0. Otherwise ``R`` holds.
6. Training. If ``N`` is not 0 it decreases by 1.

A presented sample is final, because a crossing can mark at most
``BLANK_PRE_MAX`` (127) samples back. In normal operation only samples that
reach the notch unflagged update the estimate, which therefore lags the
detection by 128 samples. Samples already blanked upstream (a missing
strobe) are never tested and never update ``S``, but the blanker still marks
them when they fall in a window. ``S`` cannot overflow. It stays below ``2^(k+11) + 2^k``, and below
``2^27`` even after a write of any 27-bit value.

Clearing ``EN`` stops new crossings and freezes ``S``, but a window already
marked is still blanked and a running post-guard runs out. With ``EN`` clear
and no window open the blanker is a delay of 128 samples.

Recovery. Because blanked samples do not update ``S``, an estimate far below
the real floor would otherwise blank nearly every sample for good. That
happens after a change of ``k`` without a new ``BLANK_FLOOR``, after a write
of a low ``BLANK_FLOOR``, after a step up in the noise, and after a training
period in which the input was silent. The excess count ``R`` rises by one for
every presented sample this blanker marked and falls by one for every sample
presented unflagged. Once it reaches ``BLANK_RUN_MAX`` the marked samples
update ``S`` as well, with their power as they came in, until an unflagged
sample brings ``R`` below the limit. ``S`` then climbs towards the floor with
the usual time constant of ``2^k`` samples, fewer samples cross, and ``R``
falls back. For example, with ``S`` at 0 and ``EN`` set, a steady noise input
is blanked for at least 8,192 samples (146 us) before the estimate starts to
learn. Samples from missing strobes hold ``R`` unless the blanker marked
them, and no register reads or writes ``R``.

The limit is set well above what DME leaves. A pulse pair 20 dB above the
noise crosses a threshold of 8.0 for about 950 samples at 56.25 MS/s (two
pulses of 3.5 us, 12 us apart), about 1,330 with both guards at their
largest, and the quiet time between pairs at 3% duty (about 13,000 samples on
average) brings ``R`` back down. Pairs arrive at random, though, and with the
largest guards a few of them close together, plus the noise crossings, can
raise ``R`` to several thousand. The unit bench case
``front_blanker_dme_recovery`` plays 10 ms of such pulses with the largest
guards, a threshold of 8.0 and ``k`` = 6, reports the peak of ``R`` and
requires that the recovery never acts.

Training. A ``BLANK_CTRL`` write starts a training period when it has
``TRAIN`` set, and also when it sets ``EN`` while ``EN`` is clear, that is,
when the ``EN`` it replaces (the value of the previous ``BLANK_CTRL`` write in
the order the writes were answered, 0 after reset) is 0. The write loads
``N = 4 * 2^k`` in the period in which it takes effect, using the ``k`` of
that write. A write that does both (``EN`` rising with ``TRAIN`` set) starts
one training period, not two. A write with ``EN`` already set starts no
training unless ``TRAIN`` is set, whatever else it changes. ``EN`` is 0 after
reset and only a ``BLANK_CTRL`` write changes it, so the blanker is never
enabled without a training period.

For the ``4 * 2^k`` periods in which ``N`` is not 0 nothing crosses, and the
estimate learns the floor from every unflagged sample that is presented. A
write that takes effect in period ``m + 2`` therefore blocks crossings in
periods ``m + 2`` to ``m + 1 + 4 * 2^k``. Some lengths:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``k``
     - Training period (samples)
     - At 56.25 MS/s
   * - 0 (reset value)
     - 4
     - 71 ns
   * - 8
     - 1,024
     - 18.2 us
   * - 10
     - 4,096
     - 72.8 us
   * - 15
     - 131,072
     - 2.33 ms

Because the presented samples lag the input by 128 periods, the first 128
samples that the estimate learns from arrived before the write. On an input
that was silent before the write only ``4 * 2^k - 128`` samples of noise are
learned. For ``k`` of 6 or more that is at least two time constants, so
``S`` ends the training at 0.86 of its settled value or more. An input that
is silent through the whole training period leaves ``S`` near 0, and the
recovery above then acts.

A pulse inside the training period is let through, apart from samples that
fall in the guard window of a crossing outside it, and raises the estimate
for a while. The blanker then still catches pulses more than about ``T``
times that level, and the estimate settles back because the blanked samples
no longer update it. Clearing ``EN`` does not stop a running training period,
and ``BLANK_STATUS`` reads training while ``N`` is not 0.

Duty. The duty count covers windows of ``2^w`` periods (``w`` from 8 to 24,
other values act as 24). The first window begins with period 0 after reset,
and a ``BLANK_CTRL`` write begins a new window in the period in which it takes
effect, discarding the count so far. At the end of the last period of a window
the count goes to ``BLANK_DUTY`` and ``BLANK_DUTY_SEQ`` increments. The
window counts every period, including those that present upstream-blanked
samples.

Saturation event. An increment that brings ``BLANK_COUNT`` to ``2^32 - 1``
pulses ``blank_ev_sat`` for that input, which sets ``BLANK_SATURATION`` (bit
20). The floor estimate and the duty count cannot saturate, so they raise no
event. A write of ``2^32 - 1`` does not raise it either.

Writes. A write to a blanker register whose response is given while the
sample count reads ``m`` takes effect in period ``m + 2``, before step 1 of
that period. That holds for every field of ``BLANK_CTRL``, ``BLANK_THRESHOLD``
and ``BLANK_GUARD``, and a write of ``BLANK_FLOOR`` or ``BLANK_COUNT`` replaces
``S`` or the count at that point, so the update or increment of period
``m + 2`` applies to the written value. Writes that take effect in the same
period apply in the order they were answered. A change of ``PRE`` or ``POST``
acts on crossings from period ``m + 2`` on. Marks made before stay, and a
running post-guard keeps the count it was loaded with, so a write while a
pulse is being blanked never shortens or cuts the window of that pulse.

Adaptive notch
~~~~~~~~~~~~~~

The notch is a cascade of two sections, section 0 first, each a complex
one-pole one-zero filter that tracks one CW interferer. A section has its zero
on the unit circle at its frequency estimate ``F`` and its pole at radius
``r = 1 - 2^-R`` on the same ray. Acting on the two rails, each section is a
second-order filter with two real state variables. A section takes ``x[t]`` in
period ``t`` and presents its output in period ``t + 1``.

Rotation coefficients. ``F`` is a 32-bit phase increment in cycles per sample
times ``2^32``, read as signed. From the ``F[t]`` used for sample ``t``, with
``k = F[31:24]`` and ``d = F[23:12] - 2048``:

* ``delta = (d * 51472 + 2^18) >>> 19`` (51,472 is ``round(2*pi*2^13)``)
* ``c = Cn[k] - ((Sn[k] * delta + 2^13) >>> 14)``
* ``s = Sn[k] + ((Cn[k] * delta + 2^13) >>> 14)``

where ``Cn[k] = round(16384*cos(2*pi*(k+0.5)/256))`` and
``Sn[k] = round(16384*sin(2*pi*(k+0.5)/256))`` for ``k`` in 0 to 255 (no value
falls on a tie). So ``c + j*s`` is ``exp(j*2*pi*F/2^32)`` in units of
``2^-14``.

Filter. The state ``v = (vr, vi)`` is two 24-bit signed values in units of
``2^-8`` of an input LSB, reset 0. In period ``t``:

1. ``wr = (c*vr - s*vi + 2^13) >>> 14`` and ``wi = (s*vr + c*vi + 2^13) >>> 14``.
2. With the section enabled and ``x[t] = (I, Q)`` not flagged, per rail
   ``vn = sat24(256*x + w - (w >>> R))`` and ``e = vn - w``, then ``v = vn``.
   The output ``o = sat6((e + 128) >>> 8)`` per rail is not flagged, and the
   gradient is ``g[t] = or*(wi >>> 8) - oi*(wr >>> 8)``, taken from the
   rounded output.
3. With the section enabled and ``x[t]`` flagged, ``v = sat24(w)``, the output is 0
   and flagged, and ``g[t] = 0``. The state keeps rotating at ``F`` through a
   blanked pulse, so the section is still in step with the interferer after
   it, and adaptation is frozen.
4. With the section disabled, the output is ``x[t]`` with its flag,
   ``v = 0`` and ``g[t] = 0``.

``sat24`` and ``sat6`` saturate to the signed range of that many bits. With
``R`` at most 8 the state stays within about ``2^22``, so ``sat24`` never acts
in practice, but the model applies it.

Adaptation. The frequency follows the sign of the gradient, two samples later:
``F[t+2] = F[t+1] - 2^STEP * sign(g[t])`` modulo ``2^32``, with ``STEP`` in
force in period ``t`` and ``sign(0) = 0``. A disabled section therefore holds
``F``. A ``NOTCH_FREQ`` write whose response is given while the sample count
reads ``m`` sets ``F[m+2] = F[m+3] = W``, dropping the step of ``g[m+1]``.
The other fields of ``NOTCH_CTRL`` take effect in period ``m + 2``, and
``R`` is clamped to 2 to 8.

Performance. With both sections enabled, ``R`` = 6, ``STEP`` = 14 (a slew of
214.6 Hz per sample) and both estimates started at 0, the notch meets the
figures below. The input is rounded
to 6 bits from tones plus complex Gaussian noise of 1.5 LSB per rail (noise
power 4.5), a tone of amplitude 21 has an interference-to-noise ratio of
19.9 dB and one of amplitude 15 of 17.0 dB. Suppression is the ratio of a
tone's power in the input and in the output, both measured by correlation with
the tone over the samples from the convergence bound to twice that bound.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Case
     - Converged (one section within 20 kHz of each tone from then on)
     - Suppression of each tone
   * - one tone of amplitude 21, anywhere within 10 MHz of 0
     - by sample 60,000
     - at least 35 dB
   * - tones of amplitude 21 and 15, within 10 MHz of 0 and at least 3 MHz apart
     - by sample 250,000
     - at least 20 dB
   * - one tone of amplitude 21 swept at 1 MHz per ms, after converging
     - stays within 20 kHz
     - 
   * - one tone of amplitude 21 with DME pulses blanked upstream at 3% duty
     - by sample 60,000
     - at least 35 dB

A section adds noise of its own of about ``(1 - r)/(1 + r)`` of the input
power (0.8% for ``R`` = 6), and a section without an interferer wanders over
the band at the slew rate, so unused sections are best left disabled.

Code generation
---------------

Each channel has a pilot code and a data code, and each is either an LFSR code
or a memory code. Chip values are bits. Bit 0 correlates as +1 and bit 1 as -1.

LFSR codes
~~~~~~~~~~

An LFSR code is the exclusive-or of two registers A and B of ``N_A`` and
``N_B`` stages (1 to 25; 0 and larger values act as 25, and ``TAPS`` and
``INIT`` bits at and above ``N`` are ignored). Register state ``s[0..N-1]`` holds the next ``N``
output bits, with ``s[0]`` the current output. Each step computes
``f = XOR over k of (TAPS[k] AND s[k])`` for ``k < N``, shifts
``s[k] = s[k+1]`` for ``k < N-1`` and sets ``s[N-1] = f``. ``TAPS`` bit ``k``
is the coefficient of ``x^k`` in the characteristic polynomial
``x^N + ... + 1``, so the output satisfies
``u[i+N] = XOR over k of TAPS[k]*u[i+k]``. For example the polynomial
``x^14 + x^13 + x^11 + x^4 + 1`` has ``N = 14`` and
``TAPS = 0x2811`` (bits 0, 4, 11, 13). ``INIT`` bit ``k`` is the output bit
``u[k]`` at chip 0, so the first ``N`` chips of a register are its ``INIT``
bits.

Chip ``c`` of an epoch is produced as follows. At chip 0 both registers hold
``INIT``. After each chip both step, except that register A reloads ``INIT``
instead when ``A_SHORT`` is not 0 and ``A_SHORT`` chips have passed since it
last loaded, and both reload at the end of chip ``CODE_LEN - 1``, where the
epoch ends and chip 0 follows. The code is truncated at ``CODE_LEN`` chips
(2 to 2^25 - 1; 0 and 1 act as 2).

Memory codes
~~~~~~~~~~~~

Chip ``c`` of a memory code is bit ``c mod 64`` of word
``(BASE + floor(c/64)) mod 4096`` of the memory-code RAM (4,096 words of 64
bits), where ``BASE`` is the 12-bit ``A_TAPS`` field of the code. A code that
runs past word 4,095 continues at word 0. For example an E6 code of 5,115
chips takes 80 words, and placed at ``BASE`` 4,056 it uses words 4,056 to
4,095 and 0 to 39. The RAM holds twelve E6 data and pilot pairs and twelve
pairs of 4,092-chip codes.

Memory-code words are fetched ahead of their use by every running code, and a
start fetches its first words during the start lead. With all 128 code streams
running memory codes at 2.0 chips per sample, the host writing the RAM and the
acquisition engine reading it in every cycle, two bounds hold:

* A running stream's next word has arrived before the stream takes its first
  chip from it, so a running memory code never reads a word late.
* A channel started on ``START_SAMPLE`` equal to the command's sample count
  plus ``START_LEAD`` has all its memory-code words and secondary chips before
  its first sample, even when the other 63 channels (126 streams) raise
  fetches on the same sample. Its first dump is then the same as with an idle
  RAM.

The start lead stays 64 samples with the 4,096-word RAM, whose banks add one
cycle to every fetch.

Secondary codes
~~~~~~~~~~~~~~~

The secondary-code table has 64 entries of 128 chips. Chip ``j`` of entry
``e`` is bit ``j`` of the 128-bit value ``{word 2e+1, word 2e}``. A code
selects an entry and a length ``SEC_LEN`` (1 to 128; 0 and values over 128
read as 128). An offset of ``SEC_LEN`` or more is taken modulo ``SEC_LEN``.
Each code has a free-running position, 0 at the start and incremented at every
epoch modulo ``SEC_LEN``, and an offset written by the loop (or a warm start).
Its effective position is ``(free + offset) mod SEC_LEN``, and it is the chip
that the secondary wipe uses for every tap, so at an epoch edge a tap that
already reads the next primary epoch still uses the current secondary chip.
That costs at most the tap's offset over the code length in correlation, for
example 0.02% for a one-chip offset on a 10,230-chip code, and is accepted.

Correlation
-----------

For an active channel and each sample ``n`` the engine takes the conditioned
sample ``(si, sq)`` of the selected input and its blanked flag, and the state at
the start of the sample: carrier phase ``phi`` (48 bits), carrier cycles,
prompt chip ``c`` and fraction ``f`` (32 bits), positions and counters.

1. Wipe-off with ``k = phi[47:43]``: ``wi = si*C[k] + sq*S[k]`` and
   ``wq = sq*C[k] - si*S[k]``. A blanked sample gives ``wi = wq = 0``.
2. Tap chips. With ``x = 64*c + f[31:26] + TAP_OFFSET[t]`` (offset in 1/64
   chip, -127 to 127), tap ``t`` reads the pilot code at chip
   ``floor(x/64)`` relative to the current epoch (one or two chips before 0 or
   at or past ``CODE_LEN`` read the previous or next epoch's chips, which are
   the same code) and the half-chip bit ``h = (x mod 64) >= 32``. A chip that
   lies before the channel's first chip 0 after its start gives 0. The data
   prompt and the pilot prompt read their codes at chip ``c`` with
   ``h = f[31]``.
3. Chip value ``v = (1 - 2*bit)``, times ``(1 - 2*h)`` when the code has
   ``BOC`` set, times ``(1 - 2*(sec XOR polarity))`` when the channel's wipe is
   on, where ``sec`` is the code's secondary chip at its effective position and
   ``polarity`` is the channel's polarity bit.
4. Each accumulator adds ``(wi*v, wq*v)``, saturating at the 32-bit signed
   limits and setting its sticky saturation flag for the integration.
5. Advance. ``phi = phi + CARR_RATE`` modulo ``2^48``, and the cycle count
   increments when a non-negative rate wraps and decrements when a negative
   rate wraps (modulo ``2^32``). The code fraction adds ``4*CODE_RATE`` (code
   rate is U2.30, values of 2.0 and more act as ``0x7FFFFFFF``), and the carry
   (0, 1 or 2) advances ``c``. When ``c`` reaches ``CODE_LEN`` it wraps, and
   sample ``n+1`` begins a new epoch.

Accumulator indices are 0 to 4 for the pilot taps, 5 for the data prompt and 6
for the pilot prompt. The taps, the pilot prompt and the data prompt of a
channel without ``DATA_EN`` use the codes as above. Blanked samples are counted
per pilot integration.

Integration and dumps
~~~~~~~~~~~~~~~~~~~~~

Integration is counted in epochs and aligned to the prompt epoch. A channel is
in the short stage (pilot and data integrate one epoch) or the long stage (pilot
integrates ``PILOT_LEN`` epochs and data ``DATA_LEN``, each 1 to 20, with 0
read as 1 and values over 20 as 20). At each new epoch the engine counts one
more epoch into each running integration. The pilot integration ends when its
count reaches its length or the pilot code's effective secondary position
becomes 0. The data integration ends the same way against the data code. So
after a start at an arbitrary secondary position, the first integrations are
shortened and the later ones line up with the secondary period.

A dump is posted on the first sample of the new integration. Its kind is given
by two flags: ``PILOT_DONE`` (the taps and the pilot prompt completed) and
``DATA_DONE`` (the data prompt completed). Only the completed accumulators
restart. ``DATA_FULL`` is set when the data integration that completed counted
exactly its length. A dump without ``PILOT_DONE`` is data-only. A channel posts
at most one dump per sample.

A dump carries all seven accumulators, all seven sticky saturation flags and
the pilot blanked count as they stand, so the ones whose integration did not
complete hold running values. The secondary positions in a dump are those of
the last epoch of the completed integration, and the rates are those in force
on the dump sample, including an update applied on it. The other fields
describe the integration that completed. In the short stage the integration
lengths in the dump are 1 and 1. ``DATA_EN`` tells the loop that the data code
is present and does not change the correlation.

Contexts
~~~~~~~~

A channel context has a host-owned part (words 0 to 14), restart fields (words
16 to 23) and loop-owned tracking fields (carrier and code rates, secondary
offsets, polarity, wipe, stage and status word). The host writes a shadow copy
of the first two parts through the channel window. Four commands act on it.

A command takes effect from sample ``m + 1``, where ``m`` is the sample count
in the cycle in which its write response (``bvalid``) is first asserted. The
same ``m`` is the "sample count at the command" below.

``START`` (idle channel only) copies the host part and the restart fields,
increments the generation and arms the channel for ``START_SAMPLE``. On that
sample the channel becomes active at chip 0 with fraction ``START_FRAC``,
carrier phase ``START_PHASE * 2^16``, cycles 0, free positions 0, the given
rates and, with ``WARM_EN``, the warm ladder state, offsets, polarity, wipe and
stage (without ``WARM_EN`` they are 0). The first sample processed is
``START_SAMPLE``. A start is accepted when ``START_SAMPLE >= m + START_LEAD`` (64) and refused
otherwise. ``START``, ``COMMIT`` and ``RESTART`` are also refused when the
shadow ``CFG`` names an input that the build does not have. The lead is 64
samples rather than 16 so that 64 channels started together can all fetch
their first memory-code words and secondary codes, four words per channel,
through one port.

``STOP`` (armed or active) makes the channel idle from sample ``m + 1``,
without waiting for a dump, increments the generation and
cancels a pending commit and a held update (which is not counted as stale). A
stop that takes effect on a dump sample cancels that dump, and a dump already
in the mailbox is still issued.

The code definition (words 1 to 12 and 15, and ``CFG`` bits 5, 8 and 9) is
loaded only by ``START``, because a new code needs its memory words and
secondary chips fetched during the start lead. The committable part is the rest
of the host part: ``CFG`` without those bits, and the tap offsets.

``COMMIT`` (active channel) marks the shadow for a plain apply, which copies
the committable part at the channel's next dump that has ``PILOT_DONE`` and
leaves the tracking fields alone. That dump restarts all seven accumulators, so a data
integration in progress is discarded (the next data dump has ``DATA_FULL``
clear unless it counts a full length).

``RESTART`` (active channel) marks the shadow for a restart apply at the same
point. It copies the committable part and the rates, and with ``WARM_EN`` the warm
fields, increments the generation and restarts all accumulators. The code and
carrier phases continue.

The refusal rules use the channel state at sample ``m``, where an armed
channel whose start sample is ``m`` counts as active. A start or a restart
apply sets the status word to 0 until the first update applies, and a restart
without ``WARM_EN`` sets the offsets, polarity, wipe and stage to 0. A held
update that a restart overtakes is counted as stale.

The dump that follows a start or a restart apply, the first one with
``PILOT_DONE``, carries the first-dump flag. A commit and a restart apply
between two dumps act on the dump sample itself, which begins the new
integration under the new context.

Loop updates
~~~~~~~~~~~~

Every dump with ``PILOT_DONE`` produces one update from the loop, computed from
that dump. The rates and the status word of the update computed from the dump
on sample ``n`` take effect on sample ``n + UPDATE_DELAY`` (84), that is, the
advance after that sample uses the new rates, and a capture on that sample
shows them. The secondary offsets, polarity, wipe and stage carried by the
update take effect together at the first dump with ``PILOT_DONE`` on or after
that sample. So the change of stage and the wipe-on or wipe-off always begin an
integration, whatever the secondary position, and a channel that falls back to
pull-in returns to one-epoch integration at its next pilot dump.

Each channel holds one update and uses the loop's sync result at its next pilot
dump, so its pilot dumps must not come too close together. A pilot dump breaks
the spacing rule when it comes less than ``DUMP_SPACING_MIN`` (100) samples
after the channel's previous pilot dump, a limit that covers ``UPDATE_DELAY``
and the loop latency. It also breaks it when it comes less than
``SYNC_SPACING_MIN`` (2,560) samples after the previous one while the status
word in force on the dump sample shows ladder state phase lock (1), in which
the loop's sync jobs run (Loop processor arithmetic, Secondary-code and bit
sync). The spacing is the difference of the two dump samples, and the status
word is the one in force with the rates of the dump record, before a restart on
that sample applies. The first pilot dump after a start or a restart apply
never counts. Each such dump sets ``DUMP_SPACING`` in ``INT_STATUS`` and adds
one to ``SPACING_COUNT``. The dump itself is posted as usual, but an update may
then slip into the next integration or be replaced by the next one.

Every primary code in use gives far more (1 ms is 56,250 samples, and a
1,023-chip test code at 10.23 Mcps gives 5,625). A 64-chip memory code at 1.9
chips per sample, on the other hand, dumps every 33 or 34 samples and breaks
the rule at every pilot dump after the first.

An update whose generation differs from the channel's is dropped and counted
as stale. An update that arrives in or after its apply sample is applied from
the next sample and counted as late, with an error event. The design never produces a late update
with 64 channels dumping on one sample.

Measurement epochs
~~~~~~~~~~~~~~~~~~

On an epoch sample every channel captures, before that sample is processed:
prompt chip and fraction, pilot effective secondary position, carrier phase,
cycles, both rates, status word, generation and state. An idle channel, or
an armed one before its start sample, captures zeros except its generation and
state, and its record carries its channel number.

Loop processor
--------------

The loop's arithmetic (discriminators, filters, lock detectors, C/N0, sync and
the ladder) is specified in ``doc/loop.rst``, which is part of this
specification and gives the bit-exact definitions the model follows, and the
profile registers.

Codeless monitor
----------------

The codeless monitor watches one signal component whose spreading code is
unknown, such as an encrypted BOC component, for quality and spoofing. It does
not track that component on its own. It follows an aiding channel, an
open-service channel on the same satellite, and derives the carrier, chip and
subcarrier timing of the monitored component from the aiding channel's NCOs
with programmed ratios. Its own codeless PLL and subcarrier lock loop (SLL)
correct that timing. The unknown code is removed by squaring: 21 delays each
integrate the wiped-off sample over one chip of the unknown code, square the
chip sum as a complex number and add the squares over the integration. The
mean of a delay's sum is proportional to the squared subcarrier correlation at
that delay, with twice the residual carrier phase as its angle ("Codeless
Processing of BOC Modulated Signals", sections III and III-A). At the end of
every integration the monitor updates its loops and writes a monitor record to
the symbol queue. In a build with ``CODELESS_EN`` = 0 the monitor is absent.

Registers are written in the window at 0x0900 (see the register map). Run
settings (``MON_CTRL`` to ``MON_SUBCARRIER``) are copied when a run starts and
stay in force for the whole run. Loop and alarm settings (``MON_PLL_K1`` to
``MON_ALARM_MASK``) are read when a loop update is computed. All arithmetic
below is on integers, with the conventions of ``doc/loop.rst`` (``>>>``,
``clamp``, two's complement). ``wrapN(x)`` reduces ``x`` modulo ``2^N`` into
the signed range. ``g(e, K, S) = (e * K) << S`` with ``K`` the signed 16-bit
gain field and ``S`` the 5-bit shift field of a gain register.

Aiding tap
~~~~~~~~~~

For every sample ``n`` the monitor takes the state of the aiding channel
``AID_CH`` at the start of that sample, as its engine processes it: carrier
phase ``phi_a`` (48 bits), carrier rate ``rate_a`` (48-bit signed, the rate
used for the advance after the sample), prompt chip ``c`` and code fraction
``f``, code rate, the new-epoch flag ``E`` (set on a sample whose prompt chip
is 0 after a wrap or a start), the channel state, the generation and the input
select. The monitored sample is the conditioned sample ``(si, sq)`` of sample
``n`` on the input that the aiding channel uses, or on ``AID_INPUT`` when
``OWN_INPUT`` is set, with its blanked flag. A channel at or above
``8*NUM_ENGINES`` has no tap and reads as idle.

Derived timing
~~~~~~~~~~~~~~

The monitored chip phase is a 32-bit fraction of a monitored chip. With
``CHIP_RATIO`` the monitored chip rate over the aiding chip rate (U4.12)::

    F[n]  = floor((c * 2^32 + f) * CHIP_RATIO / 2^12)  mod 2^32
    PP[n] = (F[n] + CODE_OFFSET + tau[n])             mod 2^32
    PK[n] = (PP[n] - (k - 10) * SPACING)              mod 2^32,  k = 0..20

``PP`` is the prompt phase, ``tau`` the SLL correction and ``PK`` the phase of
delay ``k``. Delays below 10 are early (their replica leads the prompt), delay
10 is the prompt and delays above 10 are late. Only the fraction of a chip is
derived, so the monitored code must start its chips on the aiding channel's
epochs, and ``CODE_LEN * CHIP_RATIO / 4096`` must be an integer, as it is for
components broadcast together (for example 2.5 for a 2.5575 Mcps component
aided by a 1.023 Mcps code of 4,092 chips). The monitored chip rate must stay
below one chip per sample.

A chip of delay ``k`` ends before sample ``n`` when ``PK[n] < PK[n-1]``
(unsigned), for every sample of a run after its first. A loop correction that
steps ``tau`` can therefore shorten or lengthen one chip, and that is part of
the definition.

The subcarrier value of delay ``k`` at sample ``n`` is ``v = +1`` or ``-1``.
With ``H`` = ``SC_HALF`` (subcarrier half periods per monitored chip, 0 read
as 1)::

    u = (PK[n] >> 20) * H + (COS ? 2048 : 0)
    v = 1 - 2 * u[12]

So ``H`` = 1 without ``COS`` is a BPSK component, ``H`` = 2 a sine-phased
BOC(1,1)-like subcarrier (the sign of the engine's BOC chip) and ``H`` = 12
with ``COS`` a BOCcos(15,2.5) component.

The monitor's carrier phase ``PHI`` (48 bits) starts a run at
``wrap48(phi_a + CARR_OFFSET * 2^16)`` of the start sample and then advances on
its own::

    RS[n]    = wrap48((rate_a[n] * CARR_RATIO) >>> 15)
    PHI[n+1] = wrap48(PHI[n] + RS[n] + PLL_RATE)

``CARR_RATIO`` is the monitored carrier frequency over the aiding one (U1.15,
0x8000 for the same carrier) and ``PLL_RATE`` is the codeless PLL's rate
correction in force. Because the rate is integrated, a ratio of exactly 1.0
keeps ``PHI - phi_a`` constant apart from the PLL's corrections.

Delays and squaring
~~~~~~~~~~~~~~~~~~~

For each sample the monitor wipes off the carrier as the correlators do, with
``j = PHI[n][47:43]`` and the table of the conditioning section::

    wi = si*C[j] + sq*S[j]
    wq = sq*C[j] - si*S[j]          (0 for a blanked sample)

Each delay ``k`` has a chip sum ``(AI, AQ)`` (24-bit signed, saturating at the
24-bit limits) and an integration sum ``(SR, SI)`` (48-bit signed, saturating
at the 48-bit limits). On sample ``n``, in this order:

1. If a chip of delay ``k`` ended before sample ``n`` and the delay is armed,
   the chip sum is squared and added to the integration sum of the integration
   that sample ``n`` belongs to::

       a  = clamp(AI >>> CHIP_SHIFT, -32767, 32767)
       b  = clamp(AQ >>> CHIP_SHIFT, -32767, 32767)
       SR = SR + (a*a - b*b)
       SI = SI + 2*a*b

   A chip that ends while the delay is not armed arms it and is not squared.
   The first chip of a run is partial, so it is dropped this way.
2. The chip sum restarts with the sample if a chip ended, and adds it
   otherwise: ``(AI, AQ) = (v*wi, v*wq)`` or ``(AI + v*wi, AQ + v*wq)``.

A delay's saturation flag is set for the integration when its chip sum
saturates, when ``a`` or ``b`` of a square that is added is clamped, or when
``SR`` or ``SI`` saturates. The monitor also counts the squares added to delay 10 in the
integration (24 bits, saturating).

A run starts with every chip sum and integration sum at 0 and every delay
not armed.

Integrations
~~~~~~~~~~~~

Integrations are counted in aiding epochs and aligned to them. A run begins on
a sample with ``E`` set, and so does its first integration. An integration
that begins on sample ``b`` ends on the ``INT_LEN``-th sample after ``b`` with
``E`` set (``INT_LEN`` 1 to 20, 0 read as 1 and values over 20 as 20). That
sample, ``n_end``, begins the next integration. The monitor takes the 21
integration sums, their saturation flags and the prompt chip count as they
stand before sample ``n_end`` is processed, clears them, and processes sample
``n_end`` into the new integration.

Every integration must be longer than ``MON_UPDATE_DELAY`` (256) samples. One
aiding epoch is already far longer for every code in use (5,625 samples for a
1,023-chip code at 10.23 Mcps).

Loop update and flags
~~~~~~~~~~~~~~~~~~~~~

From the sums ``(SR_k, SI_k)`` of an integration that ended on ``n_end``, the
monitor computes, with the CORDIC of ``doc/loop.rst`` (section CORDIC), which
it runs one iteration per cycle:

1. Normalization. ``A(x) = x`` for ``x >= 0`` and ``-x - 1`` otherwise.
   ``L`` is the bit length of the OR of ``A(SR_k)`` and ``A(SI_k)`` over all 21
   delays (0 when that OR is 0), and ``SH = max(0, L - 28)``. Then
   ``x_k = SR_k >>> SH`` and ``y_k = SI_k >>> SH`` lie in ``[-2^28, 2^28)``.
2. Magnitudes. ``M_k`` is the CORDIC magnitude of ``(x_k, y_k)``, below 2^30.
   ``angP`` is the CORDIC angle of ``(x_10, y_10)``.
3. Codeless PLL discriminator. Squaring doubles the carrier phase, so
   ``eP16 = angP >>> 17`` is the carrier phase error in 2^-16 cycle, in
   ``[-2^14, 2^14)``. When ``x_10 = y_10 = 0``, ``eP16 = 0``.
4. SLL discriminator. With ``d = SLL_TAP`` (0 read as 1, over 10 as 10), the
   early delay ``10 - d`` and the late delay ``10 + d``::

       xs = (M_(10-d) + M_(10+d)) >>> 2
       ys = (M_(10-d) - M_(10+d)) >>> 2
       eS16 = clamp(angS >>> 14, -32767, 32767)

   where ``angS`` is the CORDIC angle of ``(xs, ys)``, and ``eS16 = 0`` when
   ``xs = 0``. It is about ``(M_E - M_L) / (M_E + M_L)`` times ``2^18 / (2*pi)``,
   and negative when the replica leads the signal.
5. Filters. The codeless PLL is second order and the SLL first order. They
   update only with ``PLL_CLOSE`` and ``SLL_CLOSE`` set in the run settings,
   and hold at 0 otherwise, which gives open-loop (passive) monitoring::

       PLL_RATE  = wrap48(PLL_RATE + g(eP16, PLL_K2))
       STEP      = wrap48(g(eP16, PLL_K1))
       PLL_PHASE = wrap48(PLL_PHASE + STEP)
       tau       = wrap32(tau + g(eS16, SLL_K1))

   The new ``tau`` and ``PLL_RATE`` take effect on sample
   ``n_end + MON_UPDATE_DELAY``. On that sample, before it is processed,
   ``PHI`` also adds ``STEP``. So ``PLL_RATE`` is in units of the carrier rate
   (2^-48 cycle per sample), ``STEP`` and ``PLL_PHASE`` of the carrier phase
   (2^-48 cycle) and ``tau`` of ``PP`` (2^-32 chip). Positive gains close the
   loops.
6. Quality. ``M_P = M_10``, ``M_OFF = M_0 + M_20`` and
   ``ASYM = sum over j = 1..10 of (M_(10+j) - M_(10-j))``. The flags are:

   .. list-table::
      :header-rows: 1
      :widths: 8 20 72

      * - Bit
        - Flag
        - Set when
      * - 0
        - ``ABSENT``
        - ``32 * M_P < PRES_THR * M_OFF``: the prompt is not above the far delays, so the component is missing (the sign of a spoofer that sends only the open-service signal)
      * - 1
        - ``ASYMMETRY``
        - ``ASYM_THR != 0`` and ``16 * |ASYM| > ASYM_THR * M_P``: the squared correlation is skewed, as by a distorted or delayed copy
      * - 2
        - ``POWER_LOW``
        - ``M_P < floor(POWER_MIN * 2^16 / 2^SH)``: the prompt power is below the level that software expects from the aiding channel
      * - 3
        - ``SATURATED``
        - a delay's saturation flag is set
      * - 4
        - ``AID_LOCK_LOST``
        - the aiding channel lost lock during the integration (see below)

   A threshold of 0 disables its flag. ``ABSENT`` assumes that delays 0 and
   20 lie off the peak, best near the null of the squared subcarrier
   correlation at half a subcarrier half period (for ``H`` = 4, a
   ``SPACING`` of 1/80 chip). The squared correlation repeats every chip, so
   ten spacings of a whole chip would put delays 0 and 20 on the peak. The tap carries no correlation of the
   aiding channel, so the monitor cannot compare with the aiding channel's
   power itself: software sets ``POWER_MIN`` from the C/N0 in the aiding
   channel's status word, the power ratio of the two components and the
   monitor's settings.

The settings read for an update are those in the registers when its
computation starts, and a register write in the same cycles may or may not
be seen (order free). The monitor pulses ``mon_ev_alarm``, which sets
interrupt status bit 21 (``MONITOR_ALARM``), once for every record whose
flags AND ``MON_ALARM_MASK`` is not 0, in the cycle after the record's entry 0
is taken.

The discriminator statistics give the codeless PLL's phase jitter through
``sigma_phi = (sigma_d / G_d) * sqrt(2 * B_eq * T_c)`` ("Codeless Processing
of BOC Modulated Signals", section III-B), with ``T_c`` the integration time
and ``G_d`` = 1 for ``eP16`` in cycles.

Runs, breaks and reprogramming
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``m`` be the sample count in the cycle in which the monitor answers a
write to ``MON_CTRL`` or another run setting on the unit register bus, which is
the cycle before the host asserts ``bvalid``. If the write leaves ``ENABLE``
set, the monitor starts a
run on the first sample ``n >= m + 2`` on which the aiding tap shows the
channel active with ``E`` set. A run in progress is abandoned before sample
``m + 2``, so a write always restarts the monitor. If ``ENABLE`` is clear,
the run ends before sample ``m + 2`` and no new one starts. An abandoned
integration gives no record and its sums are discarded. An integration that
ended on or before ``m + 1`` still gives its record.

The new run uses the settings as written from its first sample on, and the
tap of the channel in ``AID_CH`` as written. This holds on sample ``m + 2``
itself. For example, when ``m + 2`` is the sample that would end an
integration, that integration gives no record, and if the channel as written
shows ``E`` on ``m + 2`` the new run starts there. A write is never a break,
so it leaves ``MON_BREAK_COUNT`` unchanged.

A run starts with ``PHI`` from the tap, ``tau``, ``PLL_RATE`` and
``PLL_PHASE`` at 0, the run settings copied, the aiding generation latched,
and a pending loop update discarded. The first record of a run has the
``FIRST`` bit set.

The aiding channel can change under a running monitor:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event on sample ``n``
     - Outcome
   * - the tap shows the channel not active (stopped, or never started)
     - the run is abandoned before ``n``, ``MON_BREAK_COUNT`` + 1, and a new run starts on the first sample on or after ``n`` with the channel active and ``E`` set
   * - the tap shows another generation (a restart apply, or a stop and a new start)
     - the same; the new run latches the new generation
   * - the loop reports a loss of lock of the aiding channel
     - the integration in progress is marked. At its end its record is written with ``AID_LOCK_LOST``, its update is computed but not applied, ``MON_BREAK_COUNT`` + 1, and a new run starts on ``n_end`` itself

The loop reports a loss of lock between about 11 and 80 samples after the
aiding channel's dump, and dumps fall on aiding epochs. With aiding epochs
longer than 80 samples the integration marked is therefore the one that
contains the dump sample. With shorter ones it can be a later one. A sample that breaks a run
can start the next one. A record and an update already computed from an
integration that ended before a break are still written, but the update is
not applied.

``rst_n`` stops the monitor, clears its registers and counters, and drops a
record in progress.

Monitor timing
~~~~~~~~~~~~~~

The monitor needs no more than one sample in eight cycles on all 21 delays,
so it never falls behind the sample grid. Entry 0 of a record is offered on
``mon_sym_valid`` within ``MON_RECORD_BOUND`` (2,048) cycles after the tick of
sample ``n_end``, and the 26 entries follow in order, one in each cycle in
which the symbol push is free. Entries wait while the loop pushes a symbol.

A record reaches memory whole or not at all. When entry 0 is pushed, the
symbol FIFO admits the record only if it has room for all 26 entries, counting
places that an earlier record still holds reserved (see "Queues"). An admitted
record keeps its remaining 25 places reserved until its last entry is pushed,
so those entries never meet a full FIFO. A record that is not admitted is
dropped whole. Entry 0 and the 25 entries after it are still offered, one in
each free push cycle as usual, and the FIFO discards them. The dropped record
adds 1 to queue 1's ``DROP_COUNT`` and to ``MON_DROP_COUNT`` and raises
``QUEUE_FULL`` once. Both counters show it by the second cycle after entry 0
is taken.

A dropped record still uses its sequence number, so software sees the gap in
the records it reads. It counts in ``MON_RECORD_COUNT``, updates the flags in
``MON_STATUS`` and raises ``MONITOR_ALARM`` like a record that was written, and
its loop update is applied as usual. The records in memory are therefore
``MON_RECORD_COUNT - MON_DROP_COUNT``, once the entries in flight have been
written.

Register map
------------

Addresses are byte offsets. All registers are 32 bits. "RW" registers read back
what was written, "RO" writes answer SLVERR, "W1C" bits clear when written with
1, and "WO" registers read as 0.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - ``0x4A4E4447``
   * - 0x0004
     - ``VERSION``
     - RO
     - ``0x00010000``
   * - 0x0008
     - ``CAPS``
     - RO
     - [3:0] engines, [4] notch, [5] codeless, [6] acquisition, [7] blanker, [8] loop, [9] DMA, [15:12] ``ACQ_LOG2N_MAX - 10``, [19:16] ``NUM_INPUTS``
   * - 0x000C
     - ``SCRATCH``
     - RW
     - free
   * - 0x0010
     - ``FE_DELAY``
     - RO
     - [7:0] ``FE_DELAY``, [15:8] ``UPDATE_DELAY``, [23:16] ``START_LEAD``
   * - 0x0020
     - ``INT_STATUS``
     - W1C
     - see below
   * - 0x0024
     - ``INT_ENABLE``
     - RW
     - same bits as ``INT_STATUS``
   * - 0x0030
     - ``LATE_COUNT``
     - RO
     - late loop updates
   * - 0x0034
     - ``STALE_COUNT``
     - RO
     - stale loop updates dropped
   * - 0x0038
     - ``REFUSED_COUNT``
     - RO
     - refused channel commands
   * - 0x003C
     - ``EPOCH_DROP_COUNT``
     - RO
     - measurement epochs dropped
   * - 0x0040
     - ``LOCK_LOSS_COUNT``
     - RO
     - loss-of-lock events
   * - 0x0044
     - ``LOCK_LOSS_CHANNEL``
     - RO
     - [5:0] channel of the last loss of lock
   * - 0x0048
     - ``SPACING_COUNT``
     - RO
     - pilot dumps that break the spacing rule (see Loop updates)
   * - 0x004C
     - ``DD_FALLBACK_COUNT``
     - RO
     - falls back from the double-delta code discriminator to early-minus-late
   * - 0x0050
     - ``DD_FALLBACK_CHANNEL``
     - RO
     - [5:0] channel of the last fall back from double-delta
   * - 0x0080
     - ``CH_CMD``
     - WO
     - [5:0] channel, [10:8] command (1 START, 2 STOP, 3 COMMIT, 4 RESTART)

Counters are 32 bits, saturate, and clear only at reset. ``LOCK_LOSS_CHANNEL``
and ``DD_FALLBACK_CHANNEL`` read 0 after reset until their first event.

Interrupt bits (``INT_STATUS``, ``INT_ENABLE``). Line ``irq[k]`` is the OR of
the enabled status bits of its group.

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 62

   * - Bit
     - Name
     - Line
     - Set when
   * - 0
     - ``MEAS``
     - 0
     - the measurement write index advances
   * - 1
     - ``SYMBOL``
     - 1
     - the symbol write index advances
   * - 2
     - ``ACQ``
     - 2
     - the acquisition write index advances
   * - 8
     - ``STROBE_PHASE``
     - 3
     - an input's strobe phase changes
   * - 9
     - ``STROBE_MISS``
     - 3
     - a strobe is missing
   * - 10
     - ``STROBE_DOUBLE``
     - 3
     - a second strobe comes in one period
   * - 11
     - ``CMD_REFUSED``
     - 3
     - a channel command is refused
   * - 12
     - ``LATE_UPDATE``
     - 3
     - a loop update is late
   * - 13
     - ``EPOCH_DROP``
     - 3
     - a measurement epoch is dropped
   * - 14
     - ``QUEUE_FULL``
     - 3
     - a symbol or acquisition record is refused by a full FIFO
   * - 15
     - ``AXI_ERROR``
     - 3
     - a write response is not OKAY and its queue halts
   * - 16
     - ``LOCK_LOSS``
     - 3
     - a channel drops back to pull-in from phase lock or above
   * - 17
     - ``TIME_MARK``
     - 3
     - a time mark is captured
   * - 18
     - ``SATURATION``
     - 3
     - a dump carries a saturation flag
   * - 19
     - ``DUMP_SPACING``
     - 3
     - a pilot dump breaks the spacing rule (see Loop updates)
   * - 20
     - ``BLANK_SATURATION``
     - 3
     - a blanker's ``BLANK_COUNT`` reaches ``2^32 - 1`` by counting
   * - 21
     - ``MONITOR_ALARM``
     - 3
     - the codeless monitor raises a quality or spoofing alarm
   * - 22
     - ``DD_FALLBACK``
     - 3
     - a channel falls back from the double-delta code discriminator to early-minus-late

Time base (0x0100)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0100
     - ``SAMPLE_LO``
     - RO
     - sample count [31:0]; the read latches [63:32] for ``SAMPLE_HI``
   * - 0x0104
     - ``SAMPLE_HI``
     - RO
     - latched sample count [63:32]
   * - 0x0108
     - ``CYCLE_LO``
     - RO
     - cycle count [31:0]; the read latches [63:32]
   * - 0x010C
     - ``CYCLE_HI``
     - RO
     - latched cycle count [63:32]
   * - 0x0110
     - ``EPOCH_START_LO``
     - RW
     - first epoch sample [31:0]
   * - 0x0114
     - ``EPOCH_START_HI``
     - RW
     - first epoch sample [63:32]
   * - 0x0118
     - ``EPOCH_PERIOD``
     - RW
     - samples between epochs, at least 4,096 (smaller values act as 4,096)
   * - 0x011C
     - ``EPOCH_CTRL``
     - RW
     - [0] enable. A write with the bit set arms the epochs (see below). Clearing it stops them at once.
   * - 0x0120
     - ``PPS_NEXT_LO``
     - RW
     - cycle count of the next PPS rising edge [31:0]
   * - 0x0124
     - ``PPS_NEXT_HI``
     - RW
     - [63:32]; after each edge the block adds ``PPS_PERIOD``
   * - 0x0128
     - ``PPS_PERIOD``
     - RW
     - cycles between edges
   * - 0x012C
     - ``PPS_WIDTH``
     - RW
     - cycles high (at least 1, less than ``PPS_PERIOD``)
   * - 0x0130
     - ``PPS_CTRL``
     - RW
     - [0] enable
   * - 0x0138
     - ``TMARK_LO``
     - RO
     - cycle count of the last time-mark edge [31:0]; the read latches [63:32]
   * - 0x013C
     - ``TMARK_HI``
     - RO
     - latched [63:32]
   * - 0x0140
     - ``TMARK_COUNT``
     - RO
     - time marks since reset

The measurement epoch falls on sample ``EPOCH_START + j*EPOCH_PERIOD``. With
``m`` the sample count when the ``EPOCH_CTRL`` write is answered, the first
epoch is ``EPOCH_START`` if that is at least ``m + 2``. A start already past is
carried forward to the first grid point after ``m + 24``, because the block
computes the remainder serially. Writing ``EPOCH_START`` or ``EPOCH_PERIOD``
acts only through the next ``EPOCH_CTRL`` write. Every ``EPOCH_CTRL`` write
ends the schedule in force after sample ``m``, so an epoch of that schedule due
on ``m + 1`` is dropped, whatever the cycle of the write within ``m``. PPS
rises on the cycle after the cycle count equals ``PPS_NEXT`` and stays high for
``PPS_WIDTH`` cycles. A ``PPS_WIDTH`` written during a pulse acts on that
pulse, which ends at once if it is already that long.
Software writes ``PPS_NEXT`` in the future. The time mark is synchronized by
two flops and its rising edge is detected one cycle later. ``TMARK`` is the
cycle count of that detection minus 3, which is the cycle in which the input
rose, or the next. A new mark is visible in the registers from cycle
``TMARK + 4``, so the header of epoch ``n`` holds the last mark with
``TMARK <= 8n - 4``. A mark already high when reset ends is not counted.

Conditioning (0x0200 + 0x40·k)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One block per input ``k``, so inputs 4 and 5 are at 0x0300 and 0x0340. In the
four-input build 0x0300 to 0x037F is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``COND_CTRL``
     - RW
     - [0] ``DC_EN``, [1] ``MIX_EN``, [7:4] ``DC_SHIFT`` (0 to 15), [12:8] ``AGC_WINDOW``
   * - 0x04
     - ``NCO_RATE``
     - RW
     - signed frequency-translation rate, cycles per sample times 2^32
   * - 0x08
     - ``STROBE``
     - RO
     - [2:0] strobe phase, [8] a strobe has been seen since reset
   * - 0x0C
     - ``MISS_COUNT``
     - RO
     - missing strobes (saturating)
   * - 0x10
     - ``DOUBLE_COUNT``
     - RO
     - double strobes (saturating)
   * - 0x14
     - ``DC_I``
     - RO
     - ``acc >>> DC_SHIFT`` of the I rail, signed, half-LSB units
   * - 0x18
     - ``DC_Q``
     - RO
     - same for Q
   * - 0x1C
     - ``AGC_SUM_I``
     - RO
     - sum of ``|xi|`` in the last window
   * - 0x20
     - ``AGC_SUM_Q``
     - RO
     - sum of ``|xq|`` in the last window
   * - 0x24
     - ``AGC_SEQ``
     - RO
     - completed windows
   * - 0x28
     - ``HIST_ADDR``
     - RW
     - [4:0] bin (0 to 15 I, 16 to 31 Q)
   * - 0x2C
     - ``HIST_DATA``
     - RO
     - count of that bin in the last window

``DC_I`` and ``DC_Q`` return the state itself, and are read as the state
registers of the blankers and notches are (Notches). ``acc`` takes the sample
of strobe period ``t`` during period ``t + 1``, so a read whose ``rvalid``
rises in period ``u`` shows ``acc`` after the sample of strobe period
``u - 2``, or of ``u - 1`` when the divider reads 7 in that cycle.

Channel commands and states
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write to ``CH_CMD`` answers after the engine has decided (within 64 cycles).
A refused command answers SLVERR, sets ``CMD_REFUSED`` and increments
``REFUSED_COUNT``. A command is refused when the channel does not exist in the
build, when its state does not allow it (``START`` needs idle, ``STOP`` armed or
active, ``COMMIT`` and ``RESTART`` active), when a start is inside the lead,
when the shadow ``CFG`` of a ``START``, ``COMMIT`` or ``RESTART`` names an
input that the build does not have, and when a handoff is loading the
channel. ``COMMIT`` over a pending ``COMMIT``
leaves one pending commit. ``RESTART`` over a pending ``COMMIT`` makes it a
restart. ``COMMIT`` over a pending ``RESTART`` leaves the restart.

The acquisition engine hands a found satellite to a channel with a handoff load
(``acq_ho_valid``, ``acq_ho_ch`` and the shadow words 0 to 23 in
``acq_ho_words``). The host takes a request in a cycle in which no load runs,
``acq_ho_valid`` is high and ``host_ho_done`` is low, and the channel and words
must hold until ``host_ho_done``. The load is one atomic restart. The host reads
the channel's ``STATE``, and only if the channel is idle with no commit or
restart pending it writes the 24 words and issues ``START``, as a host would.
``host_ho_result`` tells the outcome:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Result
     - Meaning
   * - 0
     - ``START`` accepted, the channel is armed with the handed words
   * - 1
     - the channel was armed or active, or had a commit or restart pending, and nothing was written
   * - 2
     - the channel does not exist in the build, and nothing was written, or the engine refused ``START`` (for example inside the lead), and the shadow holds the handed words

A ``START`` refused in a load is reported only in ``host_ho_result``, not in
``REFUSED_COUNT`` or ``CMD_REFUSED``. From the cycle after the host takes a
request until ``host_ho_done``, the channel's ``STATE`` bit 4 reads 1, and host
shadow writes and commands to that channel answer SLVERR and change nothing (a
command so refused counts as any refused command). Host reads of the channel
and host accesses to other channels go on during the load, within the bounds of
the AXI4-Lite slave, and a host command to another channel waits until the load
ends. A host access to the channel that reached the engines before the load was
taken is served first, and the load sees its outcome.

The ``START`` of a load acts as a host command whose ``bvalid`` is the cycle of
``host_ho_done``. ``host_ho_done`` follows the cycle in which the request is
taken within 290 cycles, or within 145 cycles when no host access to a channel
runs meanwhile. So a ``START_SAMPLE`` at least ``START_LEAD`` + 37 samples after
the sample count in that cycle is never refused for the lead.

Channel windows (0x2000 + 0x80·ch)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Word ``w`` of channel ``ch`` is at ``0x2000 + 0x80*ch + 4*w``. Words 0 to 23
are the shadow and read back all 32 bits as written. Words 28 to 30 are
read-only status. Other words are unmapped. A write to the shadow of a channel
with a commit or restart pending, or that a handoff is loading, answers SLVERR
and changes nothing. A write to the shadow of an active channel is otherwise
accepted and takes effect only through a command.

.. list-table::
   :header-rows: 1
   :widths: 6 20 74

   * - Word
     - Name
     - Fields
   * - 0
     - ``CFG``
     - [1:0] input bits 1 and 0, [4:2] loop profile, [5] ``DATA_EN``, [6] pilot ``BOC``, [7] data ``BOC``, [8] pilot is a memory code, [9] data is a memory code, [14:10] ``PILOT_LEN``, [19:15] ``DATA_LEN``, [20] ``BIT_SYNC`` (histogram bit sync on the data code), [21] input bit 2
   * - 1
     - ``CODE_LEN``
     - [24:0] primary code length in chips
   * - 2
     - ``PILOT_A_TAPS``
     - [24:0] register A taps (memory code: [11:0] ``BASE`` word)
   * - 3
     - ``PILOT_B_TAPS``
     - [24:0]
   * - 4
     - ``PILOT_A_INIT``
     - [24:0]
   * - 5
     - ``PILOT_B_INIT``
     - [24:0]
   * - 6
     - ``PILOT_GEN``
     - [4:0] ``N_A``, [12:8] ``N_B``, [16] reserved, [31:17] unused; ``A_SHORT`` is in word 15
   * - 7 to 11
     - ``DATA_A_TAPS`` ... ``DATA_GEN``
     - same as words 2 to 6 for the data code
   * - 12
     - ``SEC``
     - [5:0] pilot entry, [15:8] pilot ``SEC_LEN``, [21:16] data entry, [31:24] data ``SEC_LEN``
   * - 13
     - ``TAPS_LO``
     - tap offsets 0 to 3, 8 bits each, tap ``t`` in [8t+7:8t]
   * - 14
     - ``TAPS_HI``
     - [7:0] tap offset 4
   * - 15
     - ``A_SHORT``
     - [12:0] pilot ``A_SHORT``, [28:16] data ``A_SHORT`` (0 = none)
   * - 16
     - ``CARR_RATE_LO``
     - carrier rate [31:0] (signed 48-bit, cycles per sample times 2^48)
   * - 17
     - ``CARR_RATE_HI``
     - [15:0] carrier rate [47:32]
   * - 18
     - ``CODE_RATE``
     - code rate, U2.30 chips per sample
   * - 19
     - ``START_FRAC``
     - code fraction at the start
   * - 20
     - ``START_PHASE``
     - carrier phase [47:16] at the start
   * - 21
     - ``START_SAMPLE_LO``
     - start sample [31:0]
   * - 22
     - ``START_SAMPLE_HI``
     - start sample [63:32]
   * - 23
     - ``WARM``
     - [1:0] ladder state, [2] ``WARM_EN``, [9:3] pilot offset, [16:10] data offset, [17] polarity, [18] wipe, [19] long stage
   * - 28
     - ``STATE``
     - RO. [1:0] state (0 idle, 1 armed, 2 active), [2] commit pending, [3] restart pending, [4] handoff loading, [15:8] generation
   * - 29
     - ``LAST_DUMP``
     - RO. [6:0] saturation flags of the last pilot dump, [8] a pilot dump with the first-dump flag has been posted since the last start or restart
   * - 30
     - ``STATUS``
     - RO. [15:0] status word in force

Word 15 belongs to the host part. ``A_SHORT`` is limited to 13 bits, which
covers the short cycles in use (8,190 chips).

Other read-write registers keep only their named fields, and other bits read
0. Partial writes merge the enabled bytes, and ``INT_STATUS`` clears per byte
lane. An event in the same cycle as the clear of its bit leaves the bit set.
The ``irq`` lines follow the status bits by one cycle. An opcode outside 1 to 4
is refused like any other refused command.

Code RAM windows (0x0400)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0400
     - ``MCODE_ADDR``
     - RW
     - [11:0] memory-code word address (wraps from 4,095 to 0)
   * - 0x0404
     - ``MCODE_DATA_LO``
     - RW
     - a write stores ``{MCODE_DATA_HI, value}`` at ``MCODE_ADDR`` and increments it; a read fetches the word at ``MCODE_ADDR``, returns [31:0] and latches [63:32]
   * - 0x0408
     - ``MCODE_DATA_HI``
     - RW
     - a write holds [63:32] for every later low write until the next high write; a read returns the half latched by the last low read and increments ``MCODE_ADDR``
   * - 0x0410
     - ``SCODE_ADDR``
     - RW
     - [6:0] secondary-code word address (entry ``e`` is words ``2e`` and ``2e+1``)
   * - 0x0414
     - ``SCODE_DATA_LO``
     - RW
     - as ``MCODE_DATA_LO``
   * - 0x0418
     - ``SCODE_DATA_HI``
     - RW
     - as ``MCODE_DATA_HI``
   * - 0x0420
     - ``LOOP_DBG_ADDR``
     - RW
     - [5:0] channel, [15:8] 32-bit word of the loop state
   * - 0x0424
     - ``LOOP_DBG_DATA``
     - RO
     - that word, read in a spare loop cycle

Host access to the code RAMs shares the RAM port with the engines. A host write
and an engine fetch of the same word are served in arbiter order. A fetch
served before the write returns the old word. Software changes a code only
while no active channel uses it, and the outcome of doing otherwise is a chip
stream that mixes old and new words at word boundaries.

Queues (0x0500 + 0x20·q)
~~~~~~~~~~~~~~~~~~~~~~~~

Queue 0 carries measurements, 1 symbols (and monitor records), 2 acquisition
results. Their on-chip FIFOs hold 512 words (one record set and part of the
next, which waits whole in the measurement buffer), 64 entries of 2 words
(symbol records and monitor record entries) and 8 acquisition records.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``RING_BASE``
     - RW
     - byte address, 8-byte aligned ([2:0] read 0); SLVERR while enabled
   * - 0x04
     - ``RING_SIZE``
     - RW
     - bytes, multiple of 8, at most 2^24; SLVERR while enabled
   * - 0x08
     - ``READ_IDX``
     - RW
     - byte offset of the next record software will read
   * - 0x0C
     - ``WRITE_IDX``
     - RO
     - byte offset after the last record whose last B response has arrived
   * - 0x10
     - ``Q_CTRL``
     - RW
     - [0] enable; [1] write 1 to clear a halt (reads 0)
   * - 0x14
     - ``Q_STATUS``
     - RO
     - [0] halted, [2:1] the failing ``bresp``
   * - 0x18
     - ``DROP_COUNT``
     - RO
     - records refused because the FIFO was full (a monitor record counts once), 32 bits, saturating

The ring holds records whole or split across its end. A measurement record is
a whole set of 260 words, so ``WRITE_IDX`` and the ``MEAS`` interrupt advance
once per epoch. A record is written only when it fits, that is when the space
already used (from ``READ_IDX`` to the end of the last record started) plus the
record size is less than ``RING_SIZE``. Otherwise the queue waits, which is the
stall of a full ring. Enabling a stopped queue loads its base and size and sets
both indices to ``READ_IDX``. Disabling it finishes the record in progress and
stops at the record boundary, while records keep collecting in its FIFO.
The stop comes once the last burst of that record has been answered. The
queue reaches it even if it is enabled again first. Such an
enable takes effect at the stop, where the queue starts as any stopped queue
does, with the base and size written before the enable (``Q_CTRL`` reads the
enable as written, so later writes of both are refused) and the ``READ_IDX``
in force at the stop. A second disable before
the stop cancels it. Software can therefore write a new ring as soon as
``Q_CTRL`` reads 0, and the record being finished still goes to the old ring.
A queue halted in that record stops once its outstanding bursts are answered.
It keeps the failed record, and once it has started again and the halt is
cleared it writes that record from its start at ``READ_IDX``.
After a non-OKAY response later responses of the queue are ignored, and
``Q_STATUS`` keeps the first. Its ``bresp`` field holds that response until
the next halt or a reset, so it still reads the response after a clear. Clearing a halt resumes the queue with the record
that failed, written again from its start, once its outstanding bursts have
been answered. A clear without a halt is ignored. The measurement queue's
``DROP_COUNT`` stays 0, because dropped epochs are counted by
``EPOCH_DROP_COUNT``.

Records are written to memory whole or not at all. A symbol record (one entry
of 2 words) and an acquisition record (one entry of 4 words) are each pushed
in one cycle, so a full FIFO refuses them whole. The measurement set enters
its FIFO as a stream that waits while the FIFO is full, and an epoch is either
captured whole in the measurement buffer or dropped whole, so no part of a set
is ever lost. The monitor record is the only record that spans several pushes
(26 entries), and the symbol FIFO takes it whole or drops it whole by
reservation:

* A place of the symbol FIFO is held from the push of its entry until the
  OKAY response of the last burst that writes it, and is free again from the
  next cycle. A place neither held nor reserved is free.
* Entry 0 of a monitor record is admitted when at least 26 places are free.
  Admission reserves 25 places for the rest of the record, and each of its
  later entries takes one of them, so the reservation ends with entry 25.
* A monitor record that is not admitted is dropped whole and counted once
  (``DROP_COUNT`` and ``MON_DROP_COUNT``, ``QUEUE_FULL``). Its other entries
  are discarded without being counted.
* A channel symbol is pushed when at least one place is free. A symbol that
  finds only reserved places is dropped and counted as on a full FIFO.

For example, with 30 places held by entries waiting for the memory and no
reservation, a new monitor record finds 34 free places and is admitted. Its
reservation leaves 34 - 26 = 8 free places, so eight channel symbols can still
be pushed while the record goes in, and a ninth before any place is released
is dropped. The monitor offers one record at a time, so at most one
reservation is held.

An admitted record may still be seen in part between two updates of
``WRITE_IDX``, because its entries are written as they arrive, but all 26
entries follow without a gap of dropped entries.

Other units (0x0600 to 0x0BFF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The acquisition window (0x0600 to 0x06FF) and the codeless monitor (0x0900 to
0x09FF) are specified below, and the blankers (0x0700 + 0x20·k) and the
notches (0x0800 + 0x20·k) with their units. The host passes every access in
0x0600 to 0x09FF to the unit that owns its 256-byte window, and the unit
answers within ``UNIT_RSP_MAX`` (16) cycles with its data or with SLVERR. A
partial write to these windows answers SLVERR and reaches no unit. In a build
without a unit its whole window answers SLVERR, reads return 0, and ``CAPS``
says which units the build has. Addresses 0x0A00 to 0x0BFF are unmapped.
Within the blanker and notch windows, the slices of inputs 4 and 5 are at
offsets 0x80 and 0xA0. Offsets 0xC0 to 0xFF (0x80 to 0xFF in the four-input
build) and the offsets not listed below are unmapped, and their accesses
answer SLVERR.

Acquisition window (0x0600)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The acquisition engine searches one code at a time over a grid of Doppler cells
and code lags, reports every request in a result record on queue 2 and, when
asked, hands a found satellite to an idle channel. Software fills the staging
registers below and writes ``ACQ_PUSH``, which copies them into a request FIFO
of four entries. The engine takes requests from the FIFO one at a time, in
order. Writing a staging register never changes a request already pushed.

Offsets are from 0x0600. Partial writes to the window are refused by the host
(SLVERR) and never reach the engine. Offsets not listed are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``ACQ_CFG``
     - RW
     - [2:0] input, [6:4] ``QUANT_SHIFT`` (0 to 7), [11:8] ``LOG2N`` (12 to ``ACQ_LOG2N_MAX``), [21:16] ``SEGMENTS`` (1 to 63), [24] ``BOC``, [25] memory code
   * - 0x04
     - ``ACQ_RATE``
     - RW
     - resampling rate, points per sample, U1.31 (2^27 to 2^31)
   * - 0x08
     - ``ACQ_CODE_LEN``
     - RW
     - [24:0] primary code length in chips
   * - 0x0C
     - ``ACQ_A_TAPS``
     - RW
     - [24:0] register A taps (memory code: [11:0] ``BASE`` word)
   * - 0x10
     - ``ACQ_B_TAPS``
     - RW
     - [24:0]
   * - 0x14
     - ``ACQ_A_INIT``
     - RW
     - [24:0]
   * - 0x18
     - ``ACQ_B_INIT``
     - RW
     - [24:0]
   * - 0x1C
     - ``ACQ_CODE_GEN``
     - RW
     - [4:0] ``N_A``, [12:8] ``N_B``, [28:16] ``A_SHORT``
   * - 0x20
     - ``ACQ_CODE_RATE``
     - RW
     - replica chips per point, U2.30
   * - 0x24
     - ``ACQ_FINE_START``
     - RW
     - first fine frequency, signed, cycles per point times 2^32
   * - 0x28
     - ``ACQ_FINE_STEP``
     - RW
     - fine frequency step, same format
   * - 0x2C
     - ``ACQ_COARSE``
     - RW
     - [15:0] first coarse shift, [31:16] coarse step, signed, in bins
   * - 0x30
     - ``ACQ_CELLS``
     - RW
     - [7:0] fine count ``F`` (1 to 255), [23:16] coarse count ``C`` (1 to 255)
   * - 0x34
     - ``ACQ_PEAK``
     - RW
     - [15:0] ``THRESHOLD``, U4.12, [29:16] exclusion half-width ``Z`` in lags
   * - 0x38
     - ``ACQ_HO_CTRL``
     - RW
     - [5:0] handoff channel, [8] ``HO_EN``, [13:12] template
   * - 0x3C
     - ``ACQ_HO_MARGIN``
     - RW
     - handoff margin ``M``, samples after the stamp
   * - 0x40
     - ``ACQ_HO_SPP``
     - RW
     - samples per point, U8.24
   * - 0x44
     - ``ACQ_HO_OFFSET``
     - RW
     - signed time offset of the epoch estimate, samples times 2^24
   * - 0x48
     - ``ACQ_HO_PERIOD_LO``
     - RW
     - code period at zero code Doppler, samples, U24.24, bits [31:0]
   * - 0x4C
     - ``ACQ_HO_PERIOD_HI``
     - RW
     - [15:0] bits [47:32] of the same
   * - 0x50
     - ``ACQ_HO_PERIOD_K``
     - RW
     - signed change of the period with the carrier rate (below)
   * - 0x54
     - ``ACQ_HO_INV_PERIOD``
     - RW
     - 2^42 divided by the period in samples, rounded down
   * - 0x58
     - ``ACQ_HO_CODE_BASE``
     - RW
     - code rate at zero carrier rate, U2.30 chips per sample
   * - 0x5C
     - ``ACQ_HO_CODE_K``
     - RW
     - signed chip rate over carrier frequency, times 2^36
   * - 0x60
     - ``ACQ_PUSH``
     - WO
     - any write pushes the staging registers as one request
   * - 0x64
     - ``ACQ_CTRL``
     - WO
     - [0] abort the request being taken from the FIFO or in progress, [1] flush the FIFO, [2] empty the code-FFT cache
   * - 0x68
     - ``ACQ_TPL_ADDR``
     - RW
     - [5:0] template word address (template ``t``, word ``w`` at ``16t + w``)
   * - 0x6C
     - ``ACQ_TPL_DATA``
     - RW
     - a write stores the value at ``ACQ_TPL_ADDR``, a read returns the word there, and both increment ``ACQ_TPL_ADDR`` modulo 64 (a write to a guarded template is refused, see below)
   * - 0x70
     - ``ACQ_STATUS``
     - RO
     - [2:0] requests waiting in the FIFO, [3] busy (a request is in progress), [6:4] stage (0 idle, 1 snapshot, 2 search, 3 rerun, 4 handoff, 5 abort), [31:16] sequence number of the request in progress or of the last one
   * - 0x74
     - ``ACQ_NEXT_SEQ``
     - RO
     - [15:0] sequence number that the next accepted push gets
   * - 0x78
     - ``ACQ_DONE_COUNT``
     - RO
     - result records produced
   * - 0x7C
     - ``ACQ_REFUSED_COUNT``
     - RO
     - pushes refused
   * - 0x80
     - ``ACQ_TRANSFORM_COUNT``
     - RO
     - code transforms computed (cache misses)
   * - 0x84
     - ``ACQ_CACHE``
     - RO
     - [7:0] occupied 4,096-word regions of the code-FFT cache, [15:8] regions that hold a memory code, [16] a code transform is running

``ACQ_PUSH`` and ``ACQ_CTRL`` read as 0. Counters are 32 bits and saturate.
Sequence numbers count accepted pushes from 0 after reset, modulo 2^16. The
four handoff templates (64 words) are storage without reset. A template word
that has not been written since reset reads as 0 through ``ACQ_TPL_DATA``, and
a handoff copies it as 0.

A template is guarded while a request that names it in ``ACQ_HO_CTRL`` [13:12]
with ``HO_EN`` set waits in the FIFO, and while such a request is in progress
until its record has been pushed. A write to ``ACQ_TPL_DATA`` whose word
(``ACQ_TPL_ADDR`` [5:4] is the template) lies in a guarded template answers
SLVERR and changes nothing: the word, its written state and ``ACQ_TPL_ADDR``
keep their values. Reads of a guarded template and writes to the other
templates go ahead as usual. A request therefore hands off with the template
words that stood when it was pushed. The guard ends with the record of the
request, whatever its status, and a flush ends it at once for the requests it
removes. For example, with a request for template 2 and ``HO_EN`` set waiting
behind a search, software can rewrite templates 0, 1 and 3 but must wait for
that request's record before it rewrites template 2.

Requests
^^^^^^^^

A push is refused with SLVERR, and nothing is queued, ``ACQ_REFUSED_COUNT``
incremented and no record written, when any of these holds:

* the FIFO already holds four requests,
* eight requests are held between the FIFO and the flushed requests whose
  records have not been written yet (see Abort and reset),
* ``LOG2N`` is below 12 or above ``ACQ_LOG2N_MAX``,
* ``SEGMENTS`` is 0, or the snapshot ``(SEGMENTS + 1) * N/2`` points exceeds
  131,072 (so at most 63, 31, 15 and 7 segments at N = 4,096 to 32,768),
* ``ACQ_RATE`` is below 2^27 or above 2^31,
* ``F`` or ``C`` is 0,
* the input is one that the build does not have.

An accepted push answers OKAY and takes the next sequence number. The other
fields are not checked at the push. The code fields act as for a channel code
(``CODE_LEN`` of 0 or 1 acts as 2, stage counts of 0 or above 25 act as 25,
``ACQ_CODE_RATE`` of 2.0 or more acts as ``0x7FFFFFFF``). A request whose
first or last coarse shift lies outside ``-N/2`` to ``N/2 - 1`` is invalid: it
is not searched and gives a record with status invalid when it reaches the
head of the FIFO.

The control takes the request at the head of the FIFO (the pop) when no other
request is in progress and no flushed request waits for its record, that is,
after the previous record has been pushed. It reads the request in the next
cycle, checks its coarse range, and starts it six cycles after the pop. Its
snapshot starts two samples after the sample count of the cycle in which it
starts, and that sample is its stamp ``T0``. A request pushed to an idle engine
with an empty FIFO therefore has its stamp ``T0`` in ``m + 1`` to ``m + 3``,
where ``m`` is the sample count when the push's write response is given. The
record gives ``T0`` exactly.

Abort and reset
^^^^^^^^^^^^^^^

Writing ``ACQ_CTRL`` with bit 0 set aborts the request that the control is
taking from the FIFO as well as the request in progress. An aborted request
writes one record with status aborted within ``3N + 200`` cycles of the write
(the FFT pipelines are drained first). Bit 1 removes every request waiting in
the FIFO at once, so ``ACQ_STATUS`` [2:0] reads 0 after the write and the FIFO
takes four new pushes. Each removed request gets a record with status aborted
and stamp 0, in FIFO order, after the record of the request in progress and
before the record of any request pushed after the flush. Bit 2 empties the
code-FFT cache. The write always answers OKAY.

The engine sees the abort in the cycle in which it answers the write. Counted
from the pop of a request (cycle 0), the abort acts as the table gives. An
abort in the pop cycle or the next, while the control reads the request, is
held and acts in cycle 2, so no abort is lost. The stamp is fixed when the
request starts (cycle 6), so a request aborted before then has no stamp.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Abort seen
     - Record of the request
   * - no request taken or in progress (before cycle 0, or while the records
       of flushed requests are written)
     - none, the abort does nothing
   * - cycle 0 or 1
     - held until cycle 2, then as for cycle 2
   * - cycle 2 to 5
     - status aborted, stamp 0
   * - cycle 6 until the outcome is decided
     - status aborted, stamp ``T0``
   * - after the outcome was decided
     - none, the abort is ignored and the record gives the outcome

The outcome is decided in cycle 4 for an invalid request, so an abort seen up
to cycle 4 gives status aborted and one seen from cycle 5 on leaves the record
invalid. For a valid request the ratio test decides the outcome when it fails
or when ``HO_EN`` is clear, and the handoff load request decides it otherwise.
An abort seen up to the cycle of the test's result, or before the load request
is raised, aborts the request. One seen later is ignored, and the record gives
the search's or the handoff's outcome. An abort seen in the handoff stage
leaves ``ACQ_STATUS`` at stage 4 until the record, while one seen earlier
shows stage 5 until the record. An aborted record carries the request's own fields
of word 0 and, for an abort seen from cycle 6 on, its stamp. All later fields
are 0 (Result record).

A second flush while the records of an earlier one are still due removes the
requests waiting at that time too, and their records follow the earlier
ones. Flushed requests whose records are still due count toward the limit of
eight under Requests, so after a second flush during one request a push can
be refused with fewer than four requests waiting. A request that starts just as
the flush is written either runs as the request in progress or is removed with
the others, and its record tells which. With bits 0 and 1 set together, the
request in progress, or the one being taken, is aborted and its record comes
first, followed by those of the removed requests. A flush never ends a held
abort, which still acts on the request that was popped.

``rst_n`` empties the FIFO and the cache and ends the request in progress
without a record, drops a held abort, the records still due to flushed
requests and a held handoff load request (the host is reset with it), ends
every template guard, and clears the staging registers, counters and sequence
numbers. Every template word then reads as 0, and is copied as 0, until the
host writes it again.

Snapshot and resampler
^^^^^^^^^^^^^^^^^^^^^^

The snapshot holds ``P = (SEGMENTS + 1) * N/2`` points, where ``N`` is
``2^LOG2N``. Sample ``n`` of an input is the conditioned sample that the
channels process as sample ``n``, and a blanked sample counts as 0. The
resampler starts at the stamp ``T0`` with phase ``phi = 0`` and sums
``acc = 0`` per rail. For each sample from ``T0`` on, it adds the sample to
``acc`` and ``ACQ_RATE`` to ``phi``. When ``phi`` reaches 2^31, it subtracts
2^31 from ``phi``, stores the point ``q(acc)`` and clears ``acc``. So sample
``T0 + i`` belongs to point ``floor(i * ACQ_RATE / 2^31)``, and a point sums 1
to 16 samples. It stops after ``P`` points.

With ``s = QUANT_SHIFT``, each rail of a point is
``q(acc) = min(7, max(-8, floor((acc + h) / 2^s)))`` with ``h = 2^(s-1)``
(``h = 0`` for ``s = 0``), a 4-bit signed value. Point ``x[p]`` is the
complex value of point ``p``.

Code replica and cache
^^^^^^^^^^^^^^^^^^^^^^

The replica ``v[n]`` has ``N`` points. For ``n < N/2`` a code NCO runs as a
channel's prompt does, with chips per point in place of chips per sample:
point 0 is chip 0 with fraction 0, the fraction adds ``4 * ACQ_CODE_RATE`` per
point and its carry (0 to 2) advances the chip, which wraps to chip 0 after
chip ``CODE_LEN - 1``. The chip comes from the request's code (LFSR or memory
code, defined as for channels, including ``A_SHORT``), and
``v[n] = (1 - 2*bit)``, times ``(1 - 2*fraction[31])`` with ``BOC`` set. For
``n >= N/2``, ``v[n] = 0``. One primary period should span ``N/2`` points, so
software sets ``ACQ_CODE_RATE`` to about ``CODE_LEN / (N/2)`` and
``ACQ_RATE`` to match the code's chip rate.

The engine transforms the replica once and keeps the conjugated transform in a
code-FFT cache of ``2^ACQ_LOG2N_MAX`` words, in slots of ``N`` words (one code
at 32,768, up to eight at 4,096). An entry is tagged with ``LOG2N``, ``BOC``,
the memory-code bit and the code fields ``ACQ_CODE_LEN`` to
``ACQ_CODE_RATE``. A request whose tag matches a valid entry uses it without a
transform, and its record says so. Otherwise the engine computes a new entry
during the snapshot and increments ``ACQ_TRANSFORM_COUNT``. The new entry
takes the slot at or after the replacement pointer (in 4,096-word regions,
rounded up to a multiple of ``N/4,096`` and wrapped), every entry that overlaps
that slot is removed, and the pointer moves to the region after it. Any host
write to the memory-code RAM removes every entry that holds a memory code,
including one being computed, which is still used by its own request but not
kept. A change of any tagged field is a different tag, so a changed code
definition never hits an old entry.

Search
^^^^^^

The cells are taken fine index outer and coarse index inner: for
``i = 0 .. F-1`` and ``j = 0 .. C-1``, cell ``(i, j)`` has the fine frequency
``f_i = ACQ_FINE_START + i * ACQ_FINE_STEP`` (modulo 2^32, signed) and the
coarse shift ``s_j = first + j * step`` of ``ACQ_COARSE``. Segment ``g``
(``0 .. SEGMENTS-1``) holds points ``g*N/2`` to ``g*N/2 + N - 1``, so a
segment spans two primary periods and segments step by one period.

For cell ``(i, j)`` and segment ``g``, the fine NCO mixes each point with the
local-oscillator table of the conditioning, with phase 0 at the segment's
first point: for ``m = 0 .. N-1``, ``theta = (m * f_i) mod 2^32``,
``k = theta[31:27]`` and, with ``(xi, xq) = x[g*N/2 + m]``,
``w[m] = (xi*C[k] + xq*S[k]) + j*(xq*C[k] - xi*S[k])``. The correlation over
one period of lags is

``y[tau] = sum over n = 0 .. N/2-1 of w[n + tau] * v[n] * exp(-j*2*pi*s_j*n/N)``

for ``tau = 0 .. N/2-1``, which the engine computes as
``ifft(fft(w) * conj(fft(v))[(k - s_j) mod N])``, the rotation of the
cached transform giving the coarse shift. The surface of a cell is
``V[tau] = (sum over segments of |y[tau]|^2) / 2^(2*LOG2N - 19)``, computed to
within the rounding of the FFT pipelines (the SQNR floors are in
``doc/units/acq.rst``). A segment's term is below 2^32, and ``V`` is kept to
40 bits.

A cell's peak is its largest ``V`` and the lowest lag that has it. The winning
cell is the first cell, in search order, whose peak is larger than the peaks
of all cells before it. Its values are ``PEAK`` and ``tau_p``. After the last
cell the engine searches the winning cell again, and ``SECOND`` is its largest
``V`` over the lags whose circular distance from the peak,
``min(|tau - tau_p|, N/2 - |tau - tau_p|)``, is more than ``Z``, or 0 when there
is no such lag. The satellite is found when
``PEAK * 2^12 >= THRESHOLD * SECOND``. The comparison uses the full values.

From the end of the snapshot to the handoff request or the record, a search
takes at most ``((F*C + 1) * SEGMENTS + 6) * N + 2,000`` cycles. The figure
measured for one search is given by ``make figures``.

Handoff
^^^^^^^

A found request with ``HO_EN`` set hands the satellite to the handoff channel.
All arithmetic below is on integers, two's complement where signed, and
``floor`` rounds toward minus infinity. With ``L = LOG2N``, ``RATE`` =
``ACQ_RATE`` and the winning cell ``(i, s)`` at lag ``tau_p``:

1. Doppler in cycles per point times 2^32:
   ``D = s * 2^(32-L) + f_i``.
2. ``CARR_RATE = floor(D * RATE / 2^15)``, modulo 2^48.
3. ``CODE_RATE = (ACQ_HO_CODE_BASE + floor(CARR_RATE * ACQ_HO_CODE_K / 2^54))``
   modulo 2^32, with ``CARR_RATE`` signed.
4. Period in samples times 2^24:
   ``PER = ({ACQ_HO_PERIOD_HI, ACQ_HO_PERIOD_LO} + floor(CARR_RATE * ACQ_HO_PERIOD_K / 2^40))``
   modulo 2^48, unsigned.
5. Time of the code epoch found, from the stamp, in samples times 2^24:
   ``a = tau_p * ACQ_HO_SPP + ACQ_HO_OFFSET`` (signed).
6. ``MT = ACQ_HO_MARGIN * 2^24``. With ``DM = MT - a``, the estimate is
   ``k0 = 0`` when ``DM <= 0`` and otherwise
   ``k0 = floor(floor(DM / 2^24) * ACQ_HO_INV_PERIOD / 2^42)``.
7. ``k`` is the first of ``k0 - 1`` (only when ``k0 >= 1``), ``k0`` and
   ``k0 + 1`` for which ``t = a + k * PER`` is at least ``MT``, or ``k0 + 1``
   when none is.
8. ``START_SAMPLE = T0 + ceil(t / 2^24)`` (modulo 2^64), and the delay from the
   epoch to that sample is ``delta = ceil(t / 2^24) * 2^24 - t`` (0 to
   2^24 - 1).
9. ``START_FRAC = floor(delta * CODE_RATE / 2^22)`` modulo 2^32, so a start
   more than one chip after the epoch keeps only the fraction.

The handoff load request carries the channel and its shadow words: words 0 to
15 from the template named in ``ACQ_HO_CTRL`` (which the template guard keeps
as they stood at the push), word 16 ``CARR_RATE[31:0]``, word 17 ``CARR_RATE[47:32]`` in
[15:0], word 18 ``CODE_RATE``, word 19 ``START_FRAC``, word 20 (``START_PHASE``)
0, words 21 and 22 ``START_SAMPLE``, and word 23 (``WARM``) 0. The search keeps
no carrier phase, so the channel starts at phase 0 and its PLL pulls in. The
host starts the channel as a ``START`` command would (see the handoff load
port): an idle target starts, an armed or active target is left alone (target
busy), and a start inside the lead or on a channel that the build does not
have, or whose template ``CFG`` names an input that the build does not have,
is refused. The template must describe the same code as the request, and
normally the same input.

The margin counts from the stamp, so it must cover the snapshot
(``P * ACQ_HO_SPP`` samples), the search time above divided by 8 and the
start lead, or the start will be refused. For example, E5b (10,230 chips at
10.23 Mcps, 56.25 MS/s input) at ``N = 32,768`` uses ``ACQ_RATE`` 625,499,948,
``ACQ_CODE_RATE`` 670,433,280, ``ACQ_HO_SPP`` 57,600,000, a period of 56,250
samples (``0xDB_BA00_0000``), ``ACQ_HO_INV_PERIOD`` 78,187,493,
``ACQ_HO_CODE_K`` 582,368,447 (10.23 over 1,207.14) and ``ACQ_HO_PERIOD_K``
-171,777,921 (the period's change per cycle per sample of carrier rate,
times 2^16). A coarse bin is then 500 Hz.

Result record
^^^^^^^^^^^^^

Every request that was accepted gives one record of four words on queue 2,
pushed when the request ends. The DMA takes it or, with the queue's FIFO full,
drops it (``DROP_COUNT`` of queue 2 and ``QUEUE_FULL``). A dropped record
changes nothing else, and a handoff that was made stands.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Word
     - Fields
   * - 0
     - [7:0] type ``0x41``, [10:8] status, [11] input bit 2, [12] ``HO_EN``, [13] code transform taken from the cache, [15:14] input bits 1 and 0, [31:16] sequence number, [37:32] handoff channel, [43:40] value shift ``e``, [47:44] ``LOG2N``, [55:48] fine index ``i``, [61:56] ``SEGMENTS``
   * - 1
     - [47:0] stamp ``T0``, [63:48] coarse shift ``s`` (signed)
   * - 2
     - [31:0] ``PEAK >> e``, [63:32] ``SECOND >> e``
   * - 3
     - [47:0] ``START_SAMPLE``, [62:48] peak lag ``tau_p``

The value shift ``e`` is the smallest shift that brings ``PEAK`` below 2^32.
Other bits are 0.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Status
     - Name
     - Meaning
   * - 0
     - found
     - passed the threshold test, and the channel started when ``HO_EN`` is set
   * - 1
     - not found
     - failed the threshold test, no handoff
   * - 2
     - target busy
     - found, and the handoff target was armed or active and left alone
   * - 3
     - refused
     - found, and the handoff was refused
   * - 4
     - aborted
     - stopped by ``ACQ_CTRL``
   * - 5
     - invalid
     - coarse range outside the bins

``START_SAMPLE`` is the computed start whenever the handoff arithmetic ran
(found with ``HO_EN``, statuses 0, 2 and 3), and 0 otherwise. The cell, lag,
peak, second peak, value shift and cache bit are given for statuses 0 to 3.
An aborted or invalid record carries only the request's own fields of word 0
(``HO_EN``, input, sequence number, handoff channel, ``LOG2N`` and
``SEGMENTS``) and, for an abort seen from the request's start on (Abort and
reset), its stamp in word 1. All its other bits are 0.

Blankers (0x0700 + 0x20·k)
~~~~~~~~~~~~~~~~~~~~~~~~~~

One slice per input ``k`` (0 to 5). The blanker is described under "Front-end chain".

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``BLANK_CTRL``
     - RW
     - [0] ``EN`` (reset 0, a write that sets it while it is 0 starts training), [1] ``TRAIN`` (a write with it set starts training, reads 0), [7:4] ``FLOOR_SHIFT`` (0 to 15), [12:8] ``DUTY_WINDOW``
   * - 0x04
     - ``BLANK_THRESHOLD``
     - RW
     - [9:0] threshold multiple of the floor, unsigned with four fraction bits (0x080 is 8.0)
   * - 0x08
     - ``BLANK_GUARD``
     - RW
     - [6:0] ``PRE`` (0 to 127), [23:16] ``POST`` (0 to 255), in samples
   * - 0x0C
     - ``BLANK_FLOOR``
     - RW
     - [26:0] floor estimate ``S``. A read returns the estimate, a write replaces it.
   * - 0x10
     - ``BLANK_COUNT``
     - RW
     - samples blanked by this blanker, saturating. A write replaces the count.
   * - 0x14
     - ``BLANK_DUTY``
     - RO
     - [24:0] samples blanked in the last completed duty window
   * - 0x18
     - ``BLANK_DUTY_SEQ``
     - RO
     - completed duty windows
   * - 0x1C
     - ``BLANK_STATUS``
     - RO
     - [0] training

Notches (0x0800 + 0x20·k)
~~~~~~~~~~~~~~~~~~~~~~~~~

One slice per input ``k`` (0 to 5), present when ``NOTCH_EN`` is 1. The notch is
described under "Front-end chain".

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``NOTCH0_CTRL``
     - RW
     - section 0: [0] ``EN``, [7:4] ``RADIUS`` (``R``, 2 to 8, other values act as the nearer limit), [12:8] ``STEP``
   * - 0x04
     - ``NOTCH0_FREQ``
     - RW
     - section 0 frequency estimate ``F``, signed, cycles per sample times 2^32. A read returns the estimate, a write replaces it.
   * - 0x08
     - ``NOTCH1_CTRL``
     - RW
     - section 1, as ``NOTCH0_CTRL``
   * - 0x0C
     - ``NOTCH1_FREQ``
     - RW
     - section 1, as ``NOTCH0_FREQ``

Control registers read back the value last written, with the fields above and
other bits 0, from the cycle of the write response, although the write acts
two sample periods later. ``BLANK_FLOOR``, ``BLANK_COUNT``, ``BLANK_STATUS``
and the ``FREQ`` registers return the state itself, which can change with every
sample. A read returns the value that the state holds two cycles before
``rvalid`` rises. With ``u`` the sample count and ``p`` the divider in the
first cycle of ``rvalid``, a blanker register returns the state at the start
of period ``u`` when ``p`` is 2 or more and at the start of period ``u - 1``
when ``p`` is 0. When ``p`` is 1 it returns the state after the steps of period
``u - 1``, before a write that takes effect in period ``u``. A ``FREQ``
register returns ``F[u]`` when ``p`` is 2 or less and ``F[u + 1]`` when ``p``
is 3 or more, except that with ``p`` = 2 a write answered in period ``u - 1``
already shows as ``F[u + 1]``. ``BLANK_DUTY`` and ``BLANK_DUTY_SEQ`` change
only at the end of a window.

Codeless monitor (0x0900)
~~~~~~~~~~~~~~~~~~~~~~~~~

The monitor decodes its own window through the unit register bus and answers
every access two cycles after the host's request. Offsets not listed read 0
with SLVERR, and writes to them or to read-only registers answer SLVERR and
change nothing. The processing is specified in the section "Codeless monitor"
above.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``MON_CTRL``
     - RW
     - [0] ``ENABLE``, [1] ``PLL_CLOSE``, [2] ``SLL_CLOSE``, [12:8] ``INT_LEN`` in aiding epochs
   * - 0x04
     - ``MON_AID``
     - RW
     - [5:0] ``AID_CH`` aiding channel, [10:8] ``AID_INPUT``, [12] ``OWN_INPUT`` (use ``AID_INPUT`` instead of the aiding channel's input). A write with ``OWN_INPUT`` set and an absent ``AID_INPUT`` answers SLVERR and changes nothing
   * - 0x08
     - ``MON_CHIP_RATIO``
     - RW
     - [15:0] ``CHIP_RATIO``, monitored over aiding chip rate, U4.12
   * - 0x0C
     - ``MON_CARR_RATIO``
     - RW
     - [15:0] ``CARR_RATIO``, monitored over aiding carrier frequency, U1.15
   * - 0x10
     - ``MON_CODE_OFFSET``
     - RW
     - ``CODE_OFFSET``, added to the monitored chip phase, 2^-32 chip
   * - 0x14
     - ``MON_CARR_OFFSET``
     - RW
     - ``CARR_OFFSET``, added to the carrier phase at the start of a run, 2^-32 cycle
   * - 0x18
     - ``MON_SPACING``
     - RW
     - ``SPACING`` between adjacent delays, 2^-32 chip
   * - 0x1C
     - ``MON_SUBCARRIER``
     - RW
     - [5:0] ``SC_HALF``, [8] ``COS``, [19:16] ``CHIP_SHIFT``
   * - 0x20
     - ``MON_PLL_K1``
     - RW
     - [15:0] ``K`` signed, [20:16] ``S``: codeless PLL phase step
   * - 0x24
     - ``MON_PLL_K2``
     - RW
     - [15:0] ``K`` signed, [20:16] ``S``: codeless PLL rate
   * - 0x28
     - ``MON_SLL_K1``
     - RW
     - [15:0] ``K`` signed, [20:16] ``S``: SLL delay step
   * - 0x2C
     - ``MON_SLL_TAP``
     - RW
     - [3:0] early and late delays ``10 - d`` and ``10 + d``
   * - 0x30
     - ``MON_PRES_THR``
     - RW
     - [15:0] ``PRES_THR``
   * - 0x34
     - ``MON_ASYM_THR``
     - RW
     - [15:0] ``ASYM_THR``
   * - 0x38
     - ``MON_POWER_MIN``
     - RW
     - ``POWER_MIN``, in 2^16 units of the integration sums
   * - 0x3C
     - ``MON_ALARM_MASK``
     - RW
     - [4:0] flags that raise ``MONITOR_ALARM``
   * - 0x80
     - ``MON_STATUS``
     - RO
     - [0] a run is in progress, [1] waiting for the aiding channel (enabled, no run), [15:8] sequence number of the next record, [20:16] flags of the last record
   * - 0x84
     - ``MON_RECORD_COUNT``
     - RO
     - records whose entry 0 has been taken, written or dropped
   * - 0x88
     - ``MON_BREAK_COUNT``
     - RO
     - runs ended by the aiding channel (stop, generation change, loss of lock)
   * - 0x8C
     - ``MON_DROP_COUNT``
     - RO
     - records dropped whole because the symbol FIFO had no room for them
   * - 0x90
     - ``MON_REFUSED_COUNT``
     - RO
     - ``MON_AID`` writes refused for an absent input

Registers keep only their named fields, and other bits read 0. The counters
are 32 bits, saturate, and clear only at reset. Writes of the run settings
(0x00 to 0x1C) restart the monitor as described with it. Writes of the loop
and alarm settings (0x20 to 0x3C) never do.


Loop profiles (0x0C00 + 0x40·p)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Eight profiles of 16 words, defined in ``doc/loop.rst``. A profile write takes
effect at the next issue of a channel that uses it.

Records
-------

All records are sequences of little-endian 64-bit words.

Measurement record set
~~~~~~~~~~~~~~~~~~~~~~

One set per epoch: a header of 4 words and one record of 4 words for every
channel 0 to 63 in order (260 words, 2,080 bytes).

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Word
     - Header fields
   * - 0
     - [7:0] type ``0x4D``, [13:8] strobe phases of inputs 4 and 5 (input 4 in [10:8], input 5 in [13:11]), [27:16] strobe phases of inputs 0 to 3 (input ``k`` in [18+3k:16+3k]), each 0 before the input's first strobe and for an absent input, [28] at least one time mark captured since reset, [63:32] epoch sequence number (from 0 after reset, counting dropped epochs too)
   * - 1
     - epoch sample count
   * - 2
     - cycle count of the epoch sample
   * - 3
     - ``TMARK`` as it was on the epoch sample

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Word
     - Channel record fields
   * - 0
     - [31:0] code fraction, [56:32] prompt chip, [63:57] pilot effective secondary position
   * - 1
     - [47:0] carrier phase, [55:48] generation, [61:56] channel, [63:62] state
   * - 2
     - [31:0] carrier cycles, [63:32] code rate
   * - 3
     - [47:0] carrier rate, [63:48] status word

Symbol record
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Word
     - Fields
   * - 0
     - [47:0] dump sample count, [53:48] channel, [54] saturation, [55] polarity, [63:56] type ``0x53``
   * - 1
     - [31:0] data prompt I, [63:32] data prompt Q

A symbol is sent for each dump with ``DATA_DONE`` and ``DATA_FULL`` from a
channel whose ladder state, as the loop holds it, is locked.

Status word
~~~~~~~~~~~

[1:0] ladder state (0 pull-in, 1 phase lock, 2 sync, 3 locked), [2] PLL lock,
[3] FLL lock, [4] polarity (the reported carrier phase is half a cycle from
the signal's), [5] wipe on, [6] long stage, [7] secondary or bit sync found
and the code loop on early-minus-late, [15:8] C/N0 in 0.25 dB-Hz.

Bit 7 is set in ladder states 2 and 3, except while the double-delta code
discriminator is in use, which only a locked channel can do. So ladder state
3 with bit 7 clear means double-delta, and the sync-found fact stays readable
as ladder state 2 or 3. A channel that never uses double-delta reports the
same status words as before the discriminator was added. In a measurement
record this is bit 55 of word 3.

Monitor record
~~~~~~~~~~~~~~

Every integration of the codeless monitor gives one record of 26 entries of
two words, written to the symbol queue among the symbol records. Each entry is
self-describing: word 0 has [63:56] type ``0x43``, [55:48] the entry index and
[47:0] its first field, and word 1 has [63:56] the record's sequence number
(from 0 after reset, one more per record) and [55:0] its second field. Fields
that the table does not name are 0. Signed fields are sign-extended to the
width of their place.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Entry
     - Word 0 [47:0]
     - Word 1 [55:0]
   * - 0
     - ``n_end``, the sample that ended the integration [47:0]
     - [5:0] aiding channel, [13:6] its generation, [18:14] integration length in aiding epochs (``INT_LEN`` as read), [19] ``FIRST`` (first record of the run), [20] ``PLL_CLOSE``, [21] ``SLL_CLOSE``, [26:22] flags, [31:27] ``SH``, [55:32] squares added to delay 10
   * - 1 to 21
     - ``SR_k`` of delay ``k`` = entry - 1 (48-bit signed)
     - [47:0] ``SI_k`` (48-bit signed), [48] saturation flag of delay ``k``
   * - 22
     - ``PLL_RATE`` after the update (48-bit signed)
     - [47:0] ``PLL_PHASE`` after the update
   * - 23
     - ``tau`` after the update (32 bits, [47:32] 0)
     - [15:0] ``eP16``, [31:16] ``eS16``
   * - 24
     - ``M_P``
     - ``M_OFF``
   * - 25
     - ``ASYM`` (signed)
     - [47:0] ``PHI[n_end]``, the carrier phase that the run of this integration reached on ``n_end`` (before a restart on ``n_end`` sets it again)

The loop states in entries 22 and 23 are those computed from this integration,
which apply 256 samples after ``n_end``. Without ``PLL_CLOSE`` or
``SLL_CLOSE`` they stay 0.

A record is written whole or dropped whole, as described under "Monitor
timing". Between two records in memory, a jump of the sequence number by
``k + 1`` means ``k`` records were dropped.

Acquisition record
~~~~~~~~~~~~~~~~~~

The acquisition result (4 words, type ``0x41``) is specified with the
acquisition window.

Dump record
~~~~~~~~~~~

The dump record passes from an engine's mailbox to the loop and is internal.
It is listed here because the model and the loop bench use it. Its fields, in
the order of ``DR_*`` in ``jnd_defs.vh``: seven complex accumulators (I then Q,
32 bits each, index order above), dump sample count, generation, flags
``PILOT_DONE``, ``DATA_DONE``, ``DATA_FULL`` and first dump, blanked count,
saturation flags, pilot and data effective positions, pilot and data
integration lengths in force, wipe, long stage, polarity, profile, carrier and
code rates in force, pilot and data offsets, warm ladder state and warm flag
(meaningful with the first-dump flag), channel, and the ``CFG`` and ``SEC``
words in force.

Reset
-----

``rst_n`` resets all control state: every channel idle with generation 0, no
pending commit or update, the loop's valid flags, queues disabled with indices
0, counters, interrupt status and enables 0, sample and cycle counts 0, all
registers to 0 except ``ID``, ``VERSION``, ``CAPS`` and ``FE_DELAY``, the
blankers' estimates, counts and guards and the notches' states and frequency
estimates to 0, and the samples in the front-end chain are dropped (the first
``FE_DELAY`` samples after reset reach the correlators as blanked zeros). It
leaves the contents of the code RAMs, the loop-state RAM and the channel
shadows undefined (they are RAM or unreset storage). While ``rst_n`` is low,
and until the synchronized reset is released two cycles after ``rst_n`` rises,
the slave holds ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid``
low and the master holds ``awvalid`` and ``wvalid`` low. A transfer in progress
is lost, and software must reprogram the block. The block accepts an access in
the first cycle after reset ends. ``rst_n`` is the ARESETn of both AXI ports,
so the interconnect ports attached to them are reset with the block. A response
to a burst accepted before the reset is not allowed. The codeless monitor
leaves reset disabled, and a monitor record in progress is lost with the rest
of the symbol queue and its reservation.

Error cases
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - write to unmapped or read-only address
     - SLVERR, nothing changes
   * - partial write to a command, window or context
     - SLVERR, nothing changes
   * - access to the window of a unit that the build does not have
     - SLVERR, reads return 0, no unit sees it
   * - refused channel command
     - SLVERR, ``CMD_REFUSED``, ``REFUSED_COUNT`` + 1
   * - select of an absent input
     - refused where it is given, as in the table under "Ports"; never folded onto another input
   * - shadow write with a commit pending or during a handoff load
     - SLVERR, nothing changes
   * - ring base or size write while the queue is enabled
     - SLVERR, nothing changes
   * - missing or double strobe
     - counted, ``STROBE_MISS`` or ``STROBE_DOUBLE``; a missing sample is 0 and blanked
   * - strobe phase change
     - ``STROBE_PHASE``, register updated
   * - late loop update
     - applied at once, ``LATE_UPDATE``, ``LATE_COUNT`` + 1
   * - stale loop update (generation changed)
     - dropped, ``STALE_COUNT`` + 1, no event
   * - measurement epoch while the measurement buffer still holds the previous set (the DMA holds at most one more set waiting for its ring)
     - the new epoch is dropped whole, ``EPOCH_DROP``, ``EPOCH_DROP_COUNT`` + 1
   * - symbol record with no free place in its FIFO (reserved places are not free)
     - dropped, ``DROP_COUNT`` + 1, ``QUEUE_FULL``
   * - monitor record whose entry 0 finds fewer than 26 free places
     - the whole record is dropped, ``DROP_COUNT`` + 1, ``MON_DROP_COUNT`` + 1, ``QUEUE_FULL``, and its sequence number is used
   * - ring full
     - the queue waits; nothing is lost
   * - ``bresp`` not OKAY
     - the queue halts before advancing ``WRITE_IDX``, ``AXI_ERROR``, ``Q_STATUS`` holds the response
   * - accumulator saturation
     - sticky flag in the dump, ``SATURATION``
   * - acquisition push with the request FIFO full, a field out of range or an absent input
     - SLVERR, nothing queued, ``ACQ_REFUSED_COUNT`` + 1
   * - handoff template write to a template named, with ``HO_EN`` set, by a request waiting in the FIFO or by the request in progress before its record
     - SLVERR, nothing changes (``ACQ_TPL_ADDR`` included)
   * - acquisition request with a coarse shift outside the bins
     - record with status invalid
   * - acquisition record with the queue 2 FIFO full
     - dropped, ``DROP_COUNT`` + 1, ``QUEUE_FULL``
   * - codeless monitor sum saturation
     - saturation flag of the delay in the record, ``SATURATED``
   * - aiding channel stopped, restarted or lost lock under the monitor
     - as in the table of the codeless monitor, ``MON_BREAK_COUNT`` + 1

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - host shadow write and shadow apply
     - cannot meet: shadow writes are refused while an apply is pending
   * - handoff load and host shadow write or command to the loading channel
     - the host access answers SLVERR
   * - host code RAM write and engine fetch of the same word
     - arbiter order; a fetch served first returns the old word
   * - commit while a commit is pending
     - merged as stated under channel commands
   * - stop with an update held or a commit pending
     - both are discarded; a later update for the old generation is stale
   * - stop with a dump in the mailbox
     - the dump is still issued to the loop, and its update is stale
   * - loop update and host restart apply on one dump
     - the restart applies on the dump sample; the update for the older generation is stale
   * - epoch sample and a dump or an update apply on the same sample
     - the capture shows the state after the update apply and before the sample is processed
   * - loop profile write and an issue using it
     - order free: the issue uses the old or the new value, and never a mix of the two within one update
   * - loss of lock and a double-delta fall back from one update
     - both events: ``LOCK_LOSS`` and ``DD_FALLBACK``, and both counters count
   * - read of a last-channel register and its counter while an event is taken
     - the channel register takes the event one cycle before the counter, so a read in that cycle can show the new channel with the old count (``LOCK_LOSS_CHANNEL`` and ``LOCK_LOSS_COUNT``, ``DD_FALLBACK_CHANNEL`` and ``DD_FALLBACK_COUNT``)
   * - blanker setting write while a pulse is being blanked
     - marks already made stay and a running post-guard keeps its count; the new settings act on crossings from the period in which the write takes effect
   * - ``BLANK_FLOOR`` or ``BLANK_COUNT`` write and the update or increment of the same period
     - the write first, then the update or increment
   * - ``NOTCH_FREQ`` write and adaptation
     - the written value is used from period ``m + 2``, and the step from the sample before is dropped
   * - ``READ_IDX`` write and a record written
     - order free; the fit check uses the value in force at the record's first burst
   * - host memory-code write and an acquisition code transform
     - the transform uses the words as it reads them, and its cache entry is not kept
   * - host memory-code write and a search that found its transform in the cache
     - the search uses the transform it found, and the entry is removed
   * - handoff template write and a request that names the template with ``HO_EN`` set
     - from the push of the request to its record the write answers SLVERR and changes nothing, so the handoff copies the words that stood at the push. A write to another template goes ahead and can meet the copy on the template storage, where the host goes first and the copy waits a cycle
   * - acquisition abort and the pop of a request
     - the abort is held and aborts the popped request in cycle 2 after the pop, with status aborted and stamp 0
   * - acquisition abort and a handoff request already raised
     - the abort is ignored, and the record gives the handoff's outcome
   * - loop symbol and monitor entry in one cycle
     - the symbol goes first and takes a free place if there is one (else it is dropped and counted), and the entry waits for the next free cycle
   * - loop symbol while a monitor record holds a reservation
     - the symbol may take only a place that is neither held nor reserved, so the record's remaining entries always find room
   * - B response that frees places and entry 0 of a monitor record in one cycle
     - the freed places count from the next cycle, so the admission does not see them
   * - monitor run setting written mid-integration
     - the run is abandoned before sample ``m + 2`` without a record, and restarts on the first epoch on or after ``m + 2`` of the channel as written
   * - monitor run setting whose ``m + 2`` is the sample that ends an integration
     - no record for that integration, no break counted, and the new run can start on ``m + 2``
   * - monitor loop or alarm setting written while an update is computed
     - order free: the update uses the old or the new value
   * - aiding channel break on the sample that ends an integration
     - the integration is abandoned without a record, and the new run can start on that sample
