Loop processor arithmetic
=========================

The loop processor turns every dump with ``PILOT_DONE`` into one update for
the engine, and every dump with ``DATA_DONE`` and ``DATA_FULL`` from a locked
channel into one symbol. For a pilot dump we read the channel's loop state,
measure the pilot prompt, the early and late taps (inner and outer) and the
frequency change since the last dump with one CORDIC, choose the code
discriminator, run the carrier and code filters, update
the lock statistics and the tracking ladder, and write the state back. This
document gives that arithmetic bit for bit, so that the model and the RTL agree
at every update and symbol. It is part of the interface specification.

All quantities are integers. Signed values are two's complement. ``x >>> k``
is an arithmetic shift right, which rounds towards minus infinity, and
``x << k`` a shift left with no loss. ``clamp(x, lo, hi)`` limits ``x`` to the
closed range. ``wrap64(x)`` reduces ``x`` modulo ``2^64`` into the signed range
``[-2^63, 2^63)``. No other rounding or saturation takes place than the one
written.

Dump record conventions
-----------------------

The fields are those of the dump record in the interface specification. The
loop reads them with these meanings:

* ``ACC[a]`` is the complex accumulator ``a`` (``I`` and ``Q``, 32-bit
  signed), with 0 to 4 the pilot taps, 5 the data prompt and 6 the pilot
  prompt.
* The wipe, long stage, polarity, offsets and integration lengths describe the
  integration that completed.
* The pilot and data positions are the effective secondary positions used by
  the last epoch of the completed integration. In the short stage an
  integration is one epoch, so consecutive pilot dumps carry consecutive
  positions.
* The carrier and code rates are those in force on the dump sample.
* ``Lp`` and ``Ld`` are the pilot and data ``SEC_LEN`` of the ``SEC`` word,
  with 0 and values over 128 read as 128. ``Ep`` is the pilot secondary entry.
* ``BIT_SYNC`` is ``CFG`` bit 20. The channel is the mailbox the dump was read
  from.

A pilot dump is a dump with ``PILOT_DONE``. A data-only dump has ``DATA_DONE``
without ``PILOT_DONE``.

Loop profiles
-------------

Each channel selects one of eight profiles with the profile field of its
``CFG`` word (the value in force is carried in the dump). A profile is 16
words at ``0x0C00 + 0x40*p + 4*w``. Every word is read-write and reads back
all 32 bits as written. Bits that the table does not name are ignored by the
loop. Reset leaves the profiles at 0.

.. list-table::
   :header-rows: 1
   :widths: 6 16 78

   * - Word
     - Name
     - Fields
   * - 0
     - ``PLL_K1``
     - [15:0] ``KP1`` signed, [20:16] ``SP1``. PLL proportional gain.
   * - 1
     - ``PLL_K2``
     - [15:0] ``KP2`` signed, [20:16] ``SP2``. PLL gain into the frequency integrator.
   * - 2
     - ``PLL_K3``
     - [15:0] ``KP3`` signed, [20:16] ``SP3``. PLL gain into the frequency-rate integrator.
   * - 3
     - ``FLL_K1``
     - [15:0] ``KF1`` signed, [20:16] ``SF1``. FLL gain into the frequency integrator.
   * - 4
     - ``FLL_K2``
     - [15:0] ``KF2`` signed, [20:16] ``SF2``. FLL gain into the frequency-rate integrator.
   * - 5
     - ``DLL_K1``
     - [15:0] ``KD1`` signed, [20:16] ``SD1``. DLL proportional gain.
   * - 6
     - ``DLL_K2``
     - [15:0] ``KD2`` signed, [20:16] ``SD2``. DLL integral gain (0 gives a first-order DLL).
   * - 7
     - ``AIDING``
     - [15:0] ``AID`` signed, [20:16] ``AID_SHIFT``. Carrier-to-code aiding ratio.
   * - 8
     - ``TAPS``
     - [2:0] early tap, [6:4] late tap (values over 4 select tap 4), [11:8] ``PROMPT_SHIFT``, [14:12] outer early tap, [18:16] outer late tap (values over 4 select tap 4), [24] ``DD_EN``.
   * - 9
     - ``PLL_LOCK``
     - [15:0] ``PLL_THR`` unsigned (threshold on cos 2φ, 1.0 = 65,536), [19:16] ``LOCK_K``.
   * - 10
     - ``FLL_LOCK``
     - [15:0] ``FLL_THR`` unsigned, in units of 2^-16 cycle.
   * - 11
     - ``LADDER``
     - [7:0] ``LOCK_COUNT``, [15:8] ``LOSS_COUNT`` (0 acts as 1), [23:16] ``DD_COUNT``, [31:24] ``CL_THR`` unsigned, in units of 1/256.
   * - 12
     - ``SYNC``
     - [7:0] ``SYNC_THR`` (values over 128 disable secondary sync), [15:8] ``BIT_THR``.
   * - 13
     - ``CN0``
     - [15:0] ``CN0_OFFSET`` signed, in 1/256 dB, [19:16] ``CN0_K``.
   * - 14
     - ``DD_K1``
     - [15:0] ``KDD1`` signed, [20:16] ``SDD1``. DLL proportional gain with double-delta.
   * - 15
     - ``DD_K2``
     - [15:0] ``KDD2`` signed, [20:16] ``SDD2``. DLL integral gain with double-delta.

A profile write takes effect at the next issue of a channel that uses it. The
profile is read once per issue, so one update never mixes old and new values.
Reset leaves ``DD_EN`` clear, and a profile with ``DD_EN`` clear gives exactly
the updates, status words and symbols that the loop gave before double-delta
was added, whatever the other new fields hold.

Loop state and pull-in defaults
-------------------------------

The loop state of a channel holds the carrier integrators ``F1`` and ``F2``
and the code integrator ``C`` (64-bit signed each, in units of 2^-16 of the
rate LSB), the carrier rate ``SEED`` at which the aiding was seeded (48-bit),
the lock filters ``LD``, ``LP``, ``CA`` and ``CW`` (32-bit signed), the
previous pilot prompt ``(PI, PQ)`` (16-bit signed) and its valid flag, the
ladder state, the lock count, the 128-sign pilot and data histories with their
fill count, the synchronized pilot offset, data offset and polarity
``(SYNC_POFF, SYNC_DOFF, SYNC_POL)``, the double-delta flag ``DDU`` and the
count of locked updates ``DN`` (8 bits).

A valid flag per channel says whether the state is live. Reset clears every
flag, and the first pilot dump after that sets it. When a pilot dump arrives
with the first-dump flag set, or for a channel whose flag is clear, the loop
starts from these pull-in defaults before the update below:

* ``F1 = 0``, ``F2 = CARR_RATE << 16``, ``C = CODE_RATE << 16`` and
  ``SEED = CARR_RATE``, from the rates in the dump.
* ``LD = LP = CA = CW = 0``, no previous prompt, empty histories, lock count 0,
  ``DDU = 0`` and ``DN = 0``.
* With the warm flag of the dump set, the ladder takes the warm ladder state of
  the dump, and ``SYNC_POFF``, ``SYNC_DOFF`` and ``SYNC_POL`` take the pilot
  and data offsets and the polarity of the dump. Without it, the ladder is
  pull-in and they take the offsets of the dump and polarity 0.
* Any pending secondary-sync result of the channel is discarded.

Because there is no previous prompt, the FLL is skipped on that dump. A
data-only dump of a channel whose flag is clear reads as pull-in and produces
nothing.

CORDIC
------

One CORDIC in vectoring mode serves every angle and magnitude. Its inputs
``x`` and ``y`` are signed and lie within ``[-2^29, 2^29]``. It computes, with
32-bit signed ``x``, ``y`` and 32-bit angle ``z`` (a full cycle is ``2^32``,
arithmetic modulo ``2^32``):

1. If ``x < 0``: ``x = -x``, ``y = -y``, ``z = 2^31``. Otherwise ``z = 0``.
2. For ``i`` from 0 to 15: if ``y >= 0``, ``x, y, z = x + (y >>> i),
   y - (x >>> i), z + A[i]``, otherwise ``x, y, z = x - (y >>> i),
   y + (x >>> i), z - A[i]``, with both right-hand sides taken from the
   values before the step.

``A[i] = round(atan(2^-i) * 2^32 / (2*pi))``, that is 536870912, 316933406,
167458907, 85004756, 42667331, 21354465, 10679838, 5340245, 2670163, 1335087,
667544, 333772, 166886, 83443, 41722 and 20861.

The outputs are the angle ``ang = z`` as a signed 32-bit value (about
``atan2(y, x)``) and the magnitude ``mag = x`` (about 1.6468 times
``sqrt(x^2 + y^2)``, below ``2^31``). The gain is not removed, because every
magnitude is used in a ratio with another one.

``fold(a)`` maps an angle to the half cycle around 0: ``a - 2^31`` when
``a >= 2^30``, ``a + 2^31`` when ``a < -2^30``, otherwise ``a``.

Per pilot dump the CORDIC runs on six vectors:

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Vector
     - ``(x, y)``
     - Used for
   * - prompt
     - ``(ACC[6].I >>> 2, ACC[6].Q >>> 2)``
     - PLL angle ``angP``
   * - early
     - ``(ACC[e].I >>> 2, ACC[e].Q >>> 2)``
     - magnitude ``magE``
   * - late
     - ``(ACC[l].I >>> 2, ACC[l].Q >>> 2)``
     - magnitude ``magL``
   * - frequency
     - ``(dot >>> 2, cross >>> 2)``
     - FLL angle ``angF``
   * - outer early
     - ``(ACC[e2].I >>> 2, ACC[e2].Q >>> 2)``
     - magnitude ``magE2``
   * - outer late
     - ``(ACC[l2].I >>> 2, ACC[l2].Q >>> 2)``
     - magnitude ``magL2``

Here ``e`` and ``l`` are the early and late taps of the profile, and ``e2``
and ``l2`` its outer early and late taps. The outer vectors run on every pilot
dump, whatever ``DD_EN`` says. The 16-bit
prompt is ``I16 = clamp(ACC[6].I >>> PROMPT_SHIFT, -32767, 32767)`` and the
same for ``Q16``. With the previous prompt ``(PI, PQ)``,
``dot = PI*I16 + PQ*Q16`` and ``cross = PI*Q16 - PQ*I16``. Without a previous
prompt the frequency vector is not used.

Discriminators
--------------

The PLL is four-quadrant when the dump has wipe on and the channel runs pilot
secondary sync (every channel except a ``BIT_SYNC`` channel with ``Lp`` = 1),
and two-quadrant otherwise::

    eP = angP                 four-quadrant
    eP = fold(angP)           two-quadrant
    eP16 = eP >>> 16          (2^-16 cycle)

Two-quadrant operation is insensitive to the secondary chips and to a
half-cycle error before sync. After wipe-on the engine has already multiplied
the prompts by the polarity, so a loop that locked half a cycle off sees a
prompt near zero phase and no transient.

The FLL runs while the ladder state read at the issue is pull-in and a
previous prompt exists (so never on a pull-in-default dump)::

    eF16 = fold(angF) >>> 16  when the FLL runs, else 0

The DLL uses the normalized early-minus-late magnitude in Q1.15::

    num = magL - magE
    den = magL + magE
    eC  = 0                                       if den = 0
    eC  = sign(num) * min(floor(|num| * 2^15 / den), 32767)   otherwise

It is positive when the replica lags the signal. The quotient comes from the
pipelined divider, which returns exactly this value.

The double-delta discriminator combines the inner pair (spacing ``d``) with the
outer pair (normally ``2d``), so that the part of a rounded correlation peak
that a reflection bends cancels out. The magnitudes are first scaled down by
four, which keeps the denominator inside 32 bits::

    a = magE >>> 2    b = magL >>> 2    c = magE2 >>> 2    d = magL2 >>> 2
    numDD = 2*(b - a) - (d - c)
    denDD = 2*(b + a) + (d + c)
    eDD   = 0                                            if denDD = 0
    eDD   = sign(numDD) * min(floor(|numDD| * 2^15 / denDD), 32767)   otherwise

``|numDD| <= denDD`` for every input, so the same divider serves both
discriminators, and ``eDD`` has the sign convention of ``eC``. Each of ``a``
to ``d`` is below ``2^29``, so ``denDD`` is below ``3*2^30``. The taps are not
checked: an outer tap equal to an inner one, outer taps on the centre tap and
taps that are not symmetric about the prompt all go through the same
arithmetic. With the outer taps equal to the inner ones, for example,
``numDD = b - a`` and ``denDD = 3*(b + a)``, a third of the early-minus-late
value.

The code-lock test checks that the outer pair is balanced, so that the error
lies inside the double-delta linear range::

    CL = (|d - c| << 8) < CL_THR * (d + c)

It is false when ``d + c = 0`` or ``CL_THR = 0``.

Carrier filter
--------------

The carrier filter is a third-order PLL with a second-order FLL assist. With
``g(e, K, S) = (e * K) << S`` (a 16 by 16 product, shifted), it updates::

    F1 = wrap64(F1 + g(eP16, KP3, SP3) + g(eF16, KF2, SF2))
    F2 = wrap64(F2 + F1 + g(eP16, KP2, SP2) + g(eF16, KF1, SF1))
    CARR_OUT = wrap64(F2 + g(eP16, KP1, SP1)) >>> 16

``F1`` on the second line is the value just updated. ``CARR_OUT`` is the
48-bit signed carrier rate of the update.

As an example, a 10 Hz third-order loop at 1 ms (``w0 = Bn/0.7845``,
``a3 = 1.1``, ``b3 = 2.4``) has per-update gains of ``b3*w0``,
``a3*w0^2*T`` and ``w0^3*T^2`` in Hz per cycle. One unit of ``eP16`` times
one unit of the integrators is ``2^48/fs`` (5.0039e6 at 56.25 MS/s) times the
gain in Hz per cycle, which gives ``KP1 = 18685, SP1 = 13``,
``KP2 = 27950, SP2 = 5`` and ``KP3 = 10365, SP3 = 0``.

Code filter
-----------

The DLL is carrier-aided. The aiding follows the change of the carrier rate
since the seed::

    dcarr = clamp((CARR_OUT - SEED) >>> 8, -2^31, 2^31 - 1)
    aid   = (dcarr * AID) >>> AID_SHIFT
    C     = wrap64(C + g(eC, KD2, SD2))
    CODE_OUT = clamp((wrap64(C + g(eC, KD1, SD1)) >>> 16) + aid, 0, 0x7FFFFFFF)

When the ladder chooses double-delta for the update (next section), ``eDD``
takes the place of ``eC`` and ``KDD1``, ``SDD1``, ``KDD2`` and ``SDD2`` take
the place of ``KD1``, ``SD1``, ``KD2`` and ``SD2``. The integrator ``C`` is the
same for both, so a switch leaves the code rate continuous.

``AID`` is the ratio of code rate to carrier rate times
``2^(AID_SHIFT - 10)``. For E5b (10.23 Mcps on 1,207.14 MHz) with
``AID_SHIFT = 30`` it is 8,886. A negative ``AID`` serves a front end with
spectral inversion.

Lock detectors and C/N0
-----------------------

The lock statistics use the 16-bit prompt. With ``f(s, x, k) = s + ((x - s) >>> k)``::

    NBD = I16^2 - Q16^2
    NBP = I16^2 + Q16^2
    LD  = f(LD, NBD, LOCK_K)
    LP  = f(LP, NBP, LOCK_K)
    CA  = f(CA, |I16| << 8, CN0_K)
    CW  = f(CW, NBP, CN0_K)

The PLL lock indicator compares the filtered narrow-band difference with the
power by multiplication::

    pll_ind = ((LD >>> 15) << 16) > PLL_THR * (LP >>> 15)

so it is set when the filtered cos 2φ exceeds ``PLL_THR / 65536``. The FLL
lock indicator is ``|eF16| < FLL_THR`` on a dump where the FLL runs, and 0
otherwise.

C/N0 is the ratio of the signal power estimated from the mean amplitude to the
remaining noise power, over the integration time::

    PS   = (CA >>> 8)^2
    PN   = max(CW - PS, 1)
    len  = 1 in the short stage, else the pilot integration length of the dump (0 read as 1, over 20 as 20)
    c256 = DB(max(PS, 1)) - DB(PN) - LENDB[len] + CN0_OFFSET
    CN0  = clamp((c256 + 32) >>> 6, 0, 255)            (0.25 dB-Hz)

``DB(x)`` is 256 times ``10*log10(x)`` by table. For ``x >= 1`` with its top
set bit at ``e``, let ``m`` be the five bits below that bit (zeros fill in
when ``e < 5``), so ``m = floor(x * 32 / 2^e) - 32``. Then
``DB(x) = 771*e + TDB[m]`` with ``TDB[m] = round(2560*log10(1 + (2m+1)/64))``::

    TDB  = 17 51 84 115 146 176 206 234 262 289 315 341 367 391 415 439
           462 485 507 529 550 571 592 612 632 652 671 690 708 726 744 762
    LENDB[n] = round(2560*log10(n)), n = 1..20:
           0 771 1221 1541 1789 1992 2163 2312 2443 2560
           2666 2763 2852 2934 3011 3083 3150 3213 3274 3331

``CN0_OFFSET`` is ``-2560*log10(Tepoch)``, for example 7,680 for 1 ms epochs.
We use logarithms rather than the divider here, because the status word only
needs a quarter decibel. The estimate is biased low by the noise in ``|I16|``
below about 30 dB-Hz at 1 ms, and the 16-bit prompt limits it above about
60 dB-Hz. ``PROMPT_SHIFT`` should place ``|I16|`` between about 256 and 16,384
for the weakest and strongest signals expected. Once ``CA`` and ``CW`` have
settled (about ``4 * 2^CN0_K`` updates), the reading at 45 dB-Hz and 1 ms is
within 1.5 dB of the true value, which the loop bench checks.

Tracking ladder
---------------

The ladder is pull-in (0), phase lock (1), sync (2) and locked (3). Let
``L`` be the state read at the issue (after pull-in defaults) and ``n`` the
lock count. The new state ``L'`` follows from the lock indicator of this
update:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Rule
   * - pull-in
     - ``n`` counts consecutive updates with ``pll_ind`` set (0 on a clear one, at most 255). When ``n`` reaches ``LOCK_COUNT`` the state becomes phase lock, ``n`` = 0 and the histories are emptied.
   * - phase lock, sync, locked
     - ``n`` counts consecutive updates with ``pll_ind`` clear (0 on a set one). When ``n`` reaches ``LOSS_COUNT`` the channel loses lock: the state becomes pull-in, ``n`` = 0, the histories are emptied, the previous prompt's valid flag is cleared, a pending sync result is discarded, ``SYNC_POL`` = 0, and a loss-of-lock event is raised for the channel.
   * - phase lock (no loss)
     - The signs are pushed into the histories (next section). If a sync result for this channel is ready and found, the state becomes sync and ``SYNC_POFF``, ``SYNC_DOFF``, ``SYNC_POL`` take its values.
   * - sync (no loss)
     - When the dump has both wipe and long stage set, the state becomes locked.
   * - locked (no loss)
     - stays

``LOCK_COUNT`` and ``LOSS_COUNT`` of 0 act as 1. The previous prompt is
replaced by ``(I16, Q16)`` on every pilot dump, and a dump that loses lock
clears its valid flag.

Choice of code discriminator
----------------------------

Double-delta has a small slope and a narrow pull-in range, and its output is
zero for errors beyond the outer taps. So a channel pulls in and locks on
early-minus-late, and the ladder switches it to double-delta only after a
programmed number of locked updates and only while the code-lock test holds.
With ``L`` and ``DN`` as read at the issue (after pull-in defaults)::

    sel  = DD_EN and L = locked and DN >= DD_COUNT and CL
    DN'  = min(DN + 1, 255)    if L' = locked, else 0
    DDU' = sel and L' = locked

The update uses ``eDD`` and the double-delta gains when ``sel`` is set, and
``eC`` with the early-minus-late gains otherwise. ``DN`` counts whatever
``DD_EN`` says. When ``DDU`` is set and ``DDU'`` is clear, the channel falls
back to early-minus-late and the loop raises a fall-back event for it
(``DD_FALLBACK`` in the interface specification). That happens on a failed
code-lock test, on a loss of lock (which raises its own event as well), on a
profile write that clears ``DD_EN`` or raises ``DD_COUNT`` above ``DN``, and on
a change of the channel's profile to one on which ``sel`` is clear. A switch to
double-delta raises no event, and neither does a start or a restart, whose
pull-in defaults clear ``DDU``. A stopped channel keeps its ``DDU`` and ``DN``
in the debug window until its next start. Note that an update that loses lock
still uses the discriminator chosen at its issue.

The status word shows the choice in bit 7 (next section). As an example, a
channel started warm in the locked state with ``DD_COUNT = 20`` runs 20
updates on early-minus-late (``DN`` 0 to 19 at their issues) and uses
double-delta from the 21st, if ``CL`` holds then.

Double-delta with the testbench front end
-----------------------------------------

The slope of double-delta depends on how round the correlation peak is, so we
state it for the front end that the testbench models and derive it from the
filtered peak, never from a triangle. The testbench shapes each chip with an
ideal low-pass at half the sample rate followed by a 31-tap linear-phase FIR at
56.25 MS/s, a Hamming-windowed sinc with a cutoff of 12 MHz and unit gain at
DC::

    h[k] = w[k] * (2*fc/fs) * sinc(2*fc*k/fs) / S,    k = -15 .. 15
    w[k] = 0.54 + 0.46*cos(2*pi*k/30),   fc = 12 MHz,   fs = 56.25 MHz

where ``S`` is the sum of the taps before scaling. The FIR is 0.85 dB down at
10.23 MHz and 45 dB down at 15 MHz, and the noise goes through it too. The
filtered peak is 0.907 of the triangle's at zero offset.

With the inner taps at ``-d`` and ``+d`` and the outer ones at ``-2d`` and
``+2d``, the quadratic part of this peak cancels in double-delta, and what
remains scales as ``d^3``. At ``d`` = 3/64 chip the slope is 153 times below
the triangle's. We call a spacing usable when double-delta's open-loop code
noise per update is at most 1.5 times that of early-minus-late at the same
inner spacing and its linear range covers at least ``d/2``. The smallest usable
spacing with this front end is ``d`` = 12/64 chip (outer pair at 24/64), where
the noise ratio is 1.28 (4.1 at 8/64). The figures at that spacing, in units of
``eC`` per chip and with the linear range taken where the curve stays within
10% of its slope line:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Discriminator
     - Slope at 0
     - Linear range (chip)
     - Taps (1/64 chip)
   * - early-minus-late, ``d`` = 12/64
     - 28,969
     - +-0.875
     - -12, +12
   * - double-delta, ``d`` = 12/64
     - 4,500
     - +-0.210
     - -12, +12 and -24, +24

So the double-delta gains must be about 6.4 times the early-minus-late gains
for the same loop bandwidth, and double-delta loses its slope past about
0.2 chip of code error, which is why the ladder chooses it only in lock. The
model computes the slope, the range and the multipath envelope from the same
filtered peak.

The closed-loop envelope check runs the loop with a reflection at half
amplitude, in phase and in anti-phase, at 50 dB-Hz of the direct path and
1 ms, with a second-order code filter of at most 2 Hz noise bandwidth and
``CL_THR`` at 255, so that noise never sends the channel back. After
1,000 updates of settling, the code error averaged over 2,000 updates must lie
within 0.008 chip of the model's envelope for early-minus-late and within
0.012 chip for double-delta. The tolerance is 4.5 standard deviations of that
mean (0.0016 and 0.0020 chip at the worst delay), plus the shift of the mean
zero crossing by noisy magnitudes (up to 0.0022 chip for double-delta in
anti-phase) and the rounding of the arithmetic. A first-order code filter
would leave up to 0.013 chip of bias from the code rate's resolution at 1 Hz,
so the check needs the integrator.

Secondary-code and bit sync
---------------------------

In phase lock, each pilot dump pushes the sign bit of ``ACC[6].I`` (1 when
negative) into the pilot history and the sign bit of ``ACC[5].I`` into the
data history, with entry 0 the newest, and increments the fill count up to
128. A dump on which the state changes pushes nothing. When the count is 128
after the push, the dump launches a sync job for the channel, with ``q0p``
and ``q0d`` the pilot and data positions of the dump and ``OFFp`` and
``OFFd`` its offsets. The job runs in the sync engine, off the update path,
and its result is used at the channel's next pilot dump. If that result is not
found, the same dump launches the next job. A channel in phase lock with a
full history therefore tries once per dump until it syncs, as long as its pilot
dumps are far enough apart (see below).

Pilot sync correlates the history ``h`` with the secondary code ``c`` of
entry ``Ep`` (chip ``j`` is bit ``j`` of ``{word 2Ep+1, word 2Ep}``) at
every rotation::

    for t = 128 .. 127 + Lp:
        V_t[j] = c[(t - 1 - j) mod Lp],             j = 0..127
        Cp(t)  = 128 - 2 * popcount(h XOR V_t)

The best ``t`` is the first one with the largest ``|Cp(t)|``. The pilot sync is
found when ``|Cp| >= SYNC_THR``, with polarity 1 when ``Cp < 0`` and offset
``(OFFp + t - 1 - q0p) mod Lp``. The hardware evaluates one rotation per
cycle.

Bit sync, for ``BIT_SYNC`` channels, builds the transition histogram of the
data history over the bit period ``Ld``. It reads the in-phase data prompt, so
it serves signals whose data rides on the tracked carrier phase, such as a
data-only signal tracked on its own code. A data component in quadrature with
the pilot, as on E5 and L5, is synchronized through its secondary code
instead. With ``tr[j] = hd[j] XOR hd[j+1]``
for ``j = 0..126``::

    for t = 128 .. 127 + Ld:
        B(t) = sum of tr[j] over j = 0..126 with (t - 1 - j) mod Ld = 0

The best ``t`` is the first one with the largest ``B(t)``. Bit sync is found
when ``B >= BIT_THR``, with data offset ``(OFFd + t - 1 - q0d) mod Ld``, which
puts data position 0 on the epoch that begins a bit.

The job reads ``SYNC_THR`` and ``BIT_THR`` from the channel's profile when it
runs. The job result is found when every sync that runs is found. Pilot sync runs
unless the channel is ``BIT_SYNC`` with ``Lp`` = 1, and then the pilot offset
stays ``OFFp`` with polarity 0. Bit sync runs for ``BIT_SYNC`` channels. For
other channels the data offset is ``new pilot offset mod Ld``, which assumes
that the data secondary period divides the pilot one and both start together,
as on E5a and E5b.

A job takes at most 300 cycles, and jobs are served in rotating order, so with
all 64 channels launching on one sample every job completes within 19,200
cycles (2,400 samples). The result is therefore ready at the next pilot dump as
long as pilot dumps of a channel are at least 2,560 samples apart, which every
code in use gives (a 1,023-chip code at 10.23 Mcps is 5,625 samples). A
result that is not ready then is not used, no new job is launched on that
dump, and the late result is discarded when it arrives. With closer pilot
dumps the jobs of many channels can be late at every dump, so a channel can
stay in phase lock. Such dumps break the spacing rule of the interface
specification (Loop updates).

Update, status and symbol
-------------------------

Every pilot dump gives one update with the issued channel, the dump's
generation, ``CARR_OUT``, ``CODE_OUT`` and the status word. The stage fields
requested are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - New state
     - Pilot offset, data offset, polarity, wipe, long stage
   * - sync or locked
     - ``SYNC_POFF``, ``SYNC_DOFF``, ``SYNC_POL``, 1, 1
   * - pull-in or phase lock
     - offsets of the dump, 0, 0, 0

``UP_STAGE_VALID`` is set when any requested stage field differs from the one
in the dump. So the update that follows sync carries the offsets, polarity and
wipe-on together, and the update of a loss of lock requests the short stage and
wipe off, which the engine applies at the next pilot dump.

The status word of the update is: [1:0] ``L'``, [2] ``pll_ind``, [3] the FLL
lock indicator, [4] requested polarity, [5] requested wipe, [6] requested long
stage, [7] set when ``L'`` is sync, or locked with ``DDU'`` clear, [15:8]
``CN0``. Bit 7 clear with ``L'`` locked therefore means double-delta.

A dump with ``DATA_DONE`` and ``DATA_FULL`` produces a symbol when ``L'`` is
locked. For a data-only dump ``L'`` is the stored state, and the dump changes
no loop state and produces no update. The symbol record has the dump sample
count, the channel, the data prompt's saturation flag (bit 5 of the dump's
saturation flags), the dump's polarity and the data prompt ``ACC[5]``.

Timing
------

The scheduler issues one channel with a full mailbox every eight cycles in
rotating order, starting after the last channel issued. With all 64 mailboxes
filled on one sample, the last one is issued within ``8*64 + 16`` cycles, and
every update leaves exactly 100 cycles after its issue, inside the bound of
110. The latency is the same for both discriminators, because the two outer
vectors take the CORDIC's free cycles 6 and 7 of the issue's frame and the
longer numerator needs more stages, and updates of both kinds must not meet at
the update port or at the loop-state write. The last of 64 coincident updates
therefore leaves at most 628 cycles after the mailboxes filled, before the
apply at 672. A channel is issued again only after its mailbox has been emptied
and filled by a new dump.

Loop-state debug window
-----------------------

``LOOP_DBG_DATA`` returns word ``w`` of a channel's loop state, read in a cycle
that no issue uses. Words not listed read 0.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Fields
   * - 0, 1
     - ``F1`` [31:0], [63:32]
   * - 2, 3
     - ``F2``
   * - 4, 5
     - ``C``
   * - 6, 7
     - ``SEED`` [31:0], [47:32] in word 7 [15:0]. Word 7 [22:16] holds the job's ``OFFd``.
   * - 8 to 11
     - ``LD``, ``LP``, ``CA``, ``CW``
   * - 12
     - [15:0] ``PI``, [31:16] ``PQ``
   * - 13
     - [1:0] ladder, [2] previous prompt valid, [3] ``SYNC_POL``, [10:4] ``SYNC_POFF``, [17:11] ``SYNC_DOFF``, [25:18] lock count
   * - 14
     - [7:0] history fill count, [15:8] generation of the last pilot dump, [22:16] ``q0p``, [29:23] ``q0d``, [30] ``BIT_SYNC``
   * - 15
     - [6:0] pilot ``SEC_LEN`` field, [13:7] data ``SEC_LEN`` field (7 bits, 0 is 128), [19:14] ``Ep``, [26:20] ``OFFp``, [29:27] profile
   * - 16 to 19
     - pilot history, entry 0 in bit 0 of word 16
   * - 20 to 23
     - data history
   * - 24
     - [0] valid flag
   * - 25
     - [0] ``DDU``, [15:8] ``DN``
