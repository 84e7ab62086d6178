Acquisition engine
==================

FFT pipelines
-------------

The acquisition engine correlates by FFT through two pipelines. The forward
pipeline (``jnd_acq_fft_dif``) takes a frame in natural order and gives its
spectrum in bit-reversed order. The inverse pipeline (``jnd_acq_fft_dit``)
takes a spectrum in bit-reversed order and gives its transform in natural
order, so the product of the two spectra never needs reordering. Both are
radix-2^2 single-path delay feedback (SDF) pipelines of N = 4,096 to 32,768
points. They take one point per cycle and run frame after frame with no gap,
so the only drain is the pipeline fill after the last frame.

Ports
~~~~~

Both pipelines have the same ports.

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Signal
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Core clock, active-low asynchronous reset.
   * - ``fft_log2n[3:0]``
     - in
     - log2 N of the frames, 12 to ``LOG2N_MAX``. Taken while ``fft_busy``
       is low and must not change while it is high. Values outside the range
       are clamped to it.
   * - ``fft_in_valid``
     - in
     - One input point. N valid points make a frame, with gaps of any length.
   * - ``fft_in_re``, ``fft_in_im``
     - in
     - The point, ``IN_W`` bits per rail, two's complement.
   * - ``fft_flush``
     - in
     - One zero step without a frame, to drain after the last frame. Allowed
       only between frames and never with ``fft_in_valid``. Otherwise it is
       ignored.
   * - ``fft_out_valid``
     - out
     - An output point of a frame. Flush steps never give one.
   * - ``fft_out_re``, ``fft_out_im``
     - out
     - The point, ``OUT_W`` bits per rail.
   * - ``fft_out_index[LOG2N_MAX-1:0]``
     - out
     - Natural index of the point: bin k (forward) or time n (inverse).
   * - ``fft_out_first``, ``fft_out_last``
     - out
     - First and last point of an output frame.
   * - ``fft_busy``
     - out
     - A point of a frame is in the pipeline, from the cycle after its first
       point enters to the cycle in which its last point leaves.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Parameter
     - Default
     - Meaning
   * - ``LOG2N_MAX``
     - 15
     - Largest frame, 12 to 15. It sets the stages and the RAMs.
   * - ``IN_W``
     - 10 (forward), 12 (inverse)
     - Input bits per rail.
   * - ``OUT_W``
     - 16
     - Output bits per rail, and the width of the whole datapath. The twiddle
       products are ``OUT_W`` by 16 bits. ``OUT_W - IN_W`` must lie between
       0 and 12.

Frames, flush and latency
~~~~~~~~~~~~~~~~~~~~~~~~~

Every valid point and every flush step moves the pipeline one step. A point
takes N - 1 steps to become an output, because the delays of the stages add
up to N - 1. On top of that come a fixed number of cycles,
``2 + LOG2N_MAX + 9 * floor((LOG2N_MAX - 1) / 2)``, which is 80 at the
default size. If the point that makes step s is on the input in cycle t, the
output point of step s is on the output in cycle t + 80. Output point j of a
frame belongs to step f + N - 1 + j, where f is the step of its first input
point. So the first output point of a frame leaves 80 cycles after its own
last input point, and frames follow each other at the output as closely as
they did at the input.

For example, at N = 4,096 with frames back to back, the spectrum of frame k
comes out while frame k + 1 goes in. After the last frame the engine asserts
``fft_flush`` until ``fft_busy`` falls. With a flush in every cycle after the
last point, the last output point leaves 4,095 + 80 cycles after that point
and ``fft_busy`` falls one cycle later. A gap at the input holds the delay lines
but lets the registers between them drain, so the output shows the same gaps
80 cycles later.

``fft_log2n`` is sampled in every cycle in which ``fft_busy`` is low, so the
value in the cycle of a frame's first point sets the size. The outputs of a
frame never depend on the frame before it, so frames of one size may follow
frames of another once ``fft_busy`` has fallen. A reset ends every frame in
flight, and the first point after the reset starts a new frame.

Structure
~~~~~~~~~

A pipeline is a chain of ``LOG2N_MAX`` radix-2 SDF stages (``jnd_acq_fft_bf``)
in pairs, with a twiddle multiplier (``jnd_acq_fft_tw``) between pairs and
the framing (``jnd_acq_fft_frame``) at both ends. A stage with delay L takes
the first L points of every block of 2L into its delay line and passes out
what the line returns. For the second L points it sends on the sum of the
input and the stored point and stores their difference. The second stage of
a pair first turns one quarter of its inputs by -j (forward) or +j (inverse),
which only swaps the rails and picks add or subtract.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * -
     - Forward (decimation in frequency)
     - Inverse (decimation in time)
   * - Delay of stage i
     - N / 2^(i+1), so it follows N
     - 2^i for every N
   * - Stages not used for N < 2^LOG2N_MAX
     - i >= log2 N, passed through
     - i >= log2 N, passed through
   * - Turned quarter in stage i odd
     - position bits log2 L + 1 and log2 L both set
     - position bits log2 L and log2 L - 1 both set
   * - Twiddle multipliers
     - after each pair k with LOG2N_MAX - 2k >= 3, used while log2 N - 2k >= 3
     - before each pair t >= 1, used while 2t < log2 N
   * - Twiddle of position p
     - W_M^(n3 (k1 + 2 k2)) with M = N / 4^k and p = k1 M/2 + k2 M/4 + n3
     - conj(W_4P^(r q)) with P = 4^t, p = b P + q and r = 0, 2, 1, 3 for b = 0 to 3

For odd log2 N the last used stage of the forward pipeline is a lone radix-2
stage with no twiddle after it. In the inverse pipeline the last used pair is
then only its first stage, and the twiddle before it reduces to the radix-2
one on its own, because bit log2 N of a position is always 0. So both
pipelines handle every size with one structure and without changing the
role of any stage.

Each stage and twiddle multiplier counts the position of its points from the
frame start that travels with the first point. A stage passes the start on
when its input position reaches L, because its output frame begins L steps
after its input frame. Points between frames carry no start, so flush steps
never open an output frame.

Arithmetic
~~~~~~~~~~

The input is sign-extended to ``OUT_W`` bits, and every stage keeps that
width. The first ``OUT_W - IN_W`` stages (6 forward, 4 inverse at the
defaults) keep every bit and saturate their sums. Each later stage halves its
sums and differences with round half to even and saturates the one sum,
2^OUT_W - 1, that rounds past the largest value. So the outputs are

* forward: ``numpy.fft.fft(x) * 2^-SF``, with SF = log2 N - (``OUT_W`` - ``IN_W``), 6 to 9 at the defaults,
* inverse: ``N * numpy.fft.ifft(X) * 2^-SI``, with SI = log2 N - (``OUT_W`` - ``IN_W``), 8 to 11 at the defaults,

up to rounding. Saturation needs an input whose complex magnitude comes close
to 2^(IN_W-1), because no stage more than doubles a magnitude and a twiddle
changes it only by its rounding. The mixed snapshot of 4-bit samples and a LO
of amplitude 15 stays below 170, well inside the forward input. The engine should feed the code
replica as plus or minus 256 rather than 1, so that its spectrum keeps
enough bits after the scaling.

Twiddles are 16-bit Q1.15, rounded to nearest, with 1.0 clamped to 32767.
A point whose twiddle exponent is 0, and every point of a multiplier that is
not used at this N, passes the multiplier exactly. The products of the
other points are summed at full precision and rounded half up to ``OUT_W``
bits, with saturation.

The bench holds a fixed-point reference of exactly this arithmetic
(``dv/bench/fft/fft_ref.py``) and requires the outputs to match it bit for
bit.

Quantization noise
~~~~~~~~~~~~~~~~~~

The SQNR is measured against NumPy's transform with the scaling above. These
are the floors that every frame of the bench must meet at the defaults. The
inputs are drawn as follows:

* full scale: rails uniform over the disc of radius 2^(IN_W-1) - 1,
* mixed: 4-bit Gaussian samples (sigma 3 levels, clipped to -8 to 7) times a
  32-entry LO of amplitude 15 at a random rate,
* code: plus or minus 256 over the first half of the frame, zero after,
* tone: amplitude 500 on a bin, the largest forward output,
* correlation: the spectrum of a code delayed in noise times the conjugate
  code spectrum, rms 1/8 of full scale per rail,
* impulse: a linear-phase spectrum of amplitude 2,000, whose transform is one
  impulse, the largest inverse output.

.. list-table::
   :header-rows: 1
   :widths: 30 17 17 18 18

   * - Input (floor, dB)
     - N = 4,096
     - 8,192
     - 16,384
     - 32,768
   * - Forward, full scale
     - 52
     - 49
     - 46
     - 43
   * - Forward, mixed 4-bit
     - 37
     - 34
     - 31
     - 28
   * - Forward, code
     - 46
     - 43
     - 40
     - 37
   * - Forward, tone
     - 60
     - 60
     - 60
     - 60
   * - Inverse, full scale
     - 52
     - 49
     - 46
     - 43
   * - Inverse, correlation
     - 40
     - 37
     - 34
     - 31
   * - Inverse, impulse
     - 70
     - 70
     - 70
     - 70

Noise-like inputs lose about 3 dB per doubling of N, because the scaling
leaves room for a tone at every stage. The measured SQNR lies about 2 dB
above each floor (``make test FILTER='^fft_(fwd|inv)_[0-9]+k$'``), for
example 30.2 dB for the mixed input and 33.0 dB for the correlation at
32,768 points. Each bit more of ``OUT_W`` adds about 6 dB.

Delay lines and RAMs
~~~~~~~~~~~~~~~~~~~~

A delay line of up to 4,096 bits is a shift register. Its output comes from a
register that is loaded one push ahead from the tap of the current L. A
larger line sits in ``jnd_ram_sp`` with two points per word. Even pushes write
the last two points, and odd pushes read the word needed three pushes later,
so one port does both and the read data passes two registers before use.
This needs L >= 8, which every RAM line meets with L >= 32.

.. list-table::
   :header-rows: 1
   :widths: 22 18 18 28 14

   * - Stage (forward / inverse)
     - Largest delay
     - Words
     - Macro
     - Macros
   * - 0 / 14
     - 16,384
     - 8,192 x 64
     - ``fakeram7_2048x39``
     - 8
   * - 1 / 13
     - 8,192
     - 4,096 x 64
     - ``fakeram7_2048x39``
     - 4
   * - 2 / 12
     - 4,096
     - 2,048 x 64
     - ``fakeram7_2048x39``
     - 2
   * - 3 / 11
     - 2,048
     - 1,024 x 64
     - ``fakeram_256x64``
     - 4
   * - 4 / 10
     - 1,024
     - 512 x 64
     - ``fakeram_256x64``
     - 2
   * - 5 / 9
     - 512
     - 256 x 64
     - ``fakeram_256x64``
     - 1
   * - 6 / 8
     - 256
     - 128 x 64
     - ``fakeram7_128x64``
     - 1
   * - 7 to 14 / 7 to 0
     - 128 to 1
     - flops
     -
     - 0

That is 22 macros in each pipeline at ``LOG2N_MAX`` = 15.

Twiddle ROM and the multiplier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The twiddle ROM (``jnd_acq_twiddle``) holds the first eighth of the circle at
2^15 points per turn, 4,097 entries of cosine and sine. It is generated by
``rtl/acq/gen_twiddle.py``. It reads both halves of the table at once and
picks one after the register. Each multiplier folds its angle into the eighth
and unfolds the result by octant. A multiplier whose angles are coarser than
2^15 per turn ties the unused low address bits to zero, so synthesis keeps
only the entries it can reach.

The multiplier takes nine cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Position, exponent and angle.
   * - 2
     - Octant and ROM address.
   * - 3
     - ROM read.
   * - 4
     - Cosine and sine with their signs, and 3 times the data.
   * - 5
     - Sixteen data-by-nibble products, each the sum of two multiples of the
       data picked by two coefficient bits.
   * - 6
     - Byte products.
   * - 7
     - Byte sums of the real and imaginary parts.
   * - 8
     - Whole sums.
   * - 9
     - Rounding, saturation, or the exact point.

A butterfly stage takes one cycle. Its block half, turn and frame-start test
for the next point are registered a point ahead, its delay line output is a
register, and its halving rounds with one carry chain, adding a carry of 0 to
2 made from the two low bits.

The frame size reaches the stages through a register in each of them, a cycle
after the framing takes it. Only the first point of a frame can meet the old
size, in stage 0, and at position 0 the stage only passes out a point of no
frame and stores its input, so the old size touches nothing of the new frame.

Verification
~~~~~~~~~~~~

The pipelines have their own bench in ``dv/bench/fft`` (tests ``fft_*``).
For each N it plays six frames back to back, with short gaps in two of them
and a gap of 300 cycles in one, an overloaded frame that saturates, and a
repeat of the second frame after a different one, then flushes until idle.
Every output frame is checked against NumPy (the floors above) and bit for
bit against the fixed-point reference, and so are its index order, framing
and the cycle of every output point. The two copies of the repeated frame
must match. Further tests reset in the middle of a frame from a random
initial state, change the size while idle and in the first cycle after the
reset, run builds with ``LOG2N_MAX`` of 12, 13 and 14, run one size in
Verilator, and break the port rules to see the checker
(``rtl/checkers/jnd_acq_fft_chk.sv``) fire. The checker watches the size
rules, flush placement, output framing and the index sequence.

Not yet done: the pipelines have not been laid out, and their synthesis has
not met the clock on every path. A synthesis of each pipeline on its own
missed 450 MHz before layout on a few twiddle ROM lookups and twiddle
products, while the synthesis tool's own estimate of the layout met it.
