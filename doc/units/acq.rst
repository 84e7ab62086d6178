Acquisition engine
==================

The acquisition engine (``jnd_acq``) takes requests from the host, searches
one code at a time over a grid of Doppler cells and code lags by FFT
correlation, writes one result record per request to DMA queue 2 and hands a
found satellite to an idle channel. What it does at its registers and records
is specified in ``doc/interface.rst`` (Acquisition window). This section
explains how we built it, and the FFT pipelines that it uses are described in
the next section.

Structure
---------

.. code-block:: text

   unit bus ─► regs ─► request FIFO ─► ctl ─────────────────────────────┐
   cond_* ───► snap (resampler, snapshot RAM) ──┐                       │
   code RAM ◄► code (replica) ──────────────────┤                       │
                                                ▼                       │
                     feed (fine NCO mix) ─► FFT DIF ─► prod ─► FFT DIT ─► accum
                                                 ▲ cache ◄─┘          (sums, peaks)
                                                                        │
   host handoff port ◄─ handoff (ratio test, serial multiply-add) ◄─────┤
   DMA queue 2 ◄─────── record ◄────────────────────────────────────────┘

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Module
     - Lines
     - Job
   * - ``jnd_acq``
     - 639
     - Top of the unit: request fields, instances and wiring
   * - ``jnd_acq_regs``
     - 512
     - Register decode, staging registers, push checks, request FIFO, flushed requests, templates, counters
   * - ``jnd_acq_ctl``
     - 389
     - Request sequencing, drains, abort and flush
   * - ``jnd_acq_snap``
     - 345
     - Resampler and snapshot RAM
   * - ``jnd_acq_code``
     - 311
     - Code replica with its own LFSR pair and memory-code fetch
   * - ``jnd_acq_cache``
     - 247
     - Code-FFT cache RAM, tags, lookup, allocation and invalidation
   * - ``jnd_acq_feed``
     - 329
     - Forward FFT input: replica frames, or the cell and segment walk with the fine NCO mixer
   * - ``jnd_acq_prod``
     - 317
     - Cache writes of a transform, and the product with the rotated cached transform
   * - ``jnd_acq_accum``
     - 428
     - Magnitudes, the noncoherent sums in the surface buffer, cell peaks, winner and second peak
   * - ``jnd_acq_handoff``
     - 381
     - Ratio test, handoff arithmetic, template copy and the load port
   * - ``jnd_acq_muladd``
     - 184
     - Serial signed multiply-add used by the handoff
   * - ``jnd_acq_record``
     - 95
     - Result record

The request FIFO's read register holds the request in progress, because the
control reads an entry again only after that request's record. So the
request's fields need no second copy. The search itself streams, but the
requests are sequential: a request starts when the previous one has pushed
its record, because there is one snapshot.

Sequence of a request
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Work
   * - Start
     - Pop and read the entry, then check the coarse range (one 8 x 16
       multiply, in cycles 2 to 4 after the pop). The snapshot is started
       and the cache looked up in the same cycle, cycle 6.
   * - Snapshot
     - ``STATUS`` stage 1. On a cache miss the replica frame goes through the
       forward FFT into the cache meanwhile, and the pipeline is drained by
       flush steps. The search starts when both are done.
   * - Search
     - Stage 2. Every cell and segment is one frame, fed back to back.
   * - Drain
     - Flush steps until both pipelines and the sums are empty, which takes
       about 2N + 170 cycles. The winner is then known.
   * - Rerun
     - Stage 3. The winning cell again, with the lags near its peak left out,
       then a second drain.
   * - Decide
     - Stage 4. Ratio test, handoff arithmetic and the load port.
   * - Record
     - One cycle on ``acq_valid``.

Resampler and snapshot
----------------------

The resampler latches the conditioned sample two cycles after the tick, as
the engines do, so its sample numbers are those of the channels. A sample
takes eight cycles, so the sum, the NCO step, the rounding and the packing
each get a cycle of their own. Four points (8 bits each, I in the low
nibble) fill a 32-bit word, and the snapshot RAM is ``jnd_ram_sp`` of
32,768 x 32, which maps to 16 ``fakeram7_2048x39`` macros. The snapshot is
written only while it is taken and read only during the search, so the one
port is never shared. The rate is copied into a register of the resampler at
the start, so that the NCO's 32-bit add begins at a flop and not behind the
request FIFO's read port.

Inputs
------

The engine takes all six inputs of the conditioned bus in every build, and
its parameter ``NUM_INPUTS`` (4 or 6, from ``jnd_top``) says which of them
exist. The push check in ``jnd_acq_regs`` refuses a request whose three-bit
``ACQ_CFG`` input is ``NUM_INPUTS`` or more, like any other refused push
(SLVERR, nothing queued, ``ACQ_REFUSED_COUNT`` + 1, no sequence number and
no record). The staging register itself keeps any value. So neither the
request in progress nor a flushed request ever names an absent input, and
the resampler's select needs no check of its own. Its six-way select is
padded with two blanked entries to eight, so that selects 6 and 7, which
the push refuses, would still read inside the bus.

The record carries the input as the specification lays it out, bits 1 and 0
in [15:14] of word 0 and bit 2 in [11]. Inputs 0 to 3 keep their release 1.0
encoding there. A flushed request takes its input from the small RAM of
flushed requests, which holds all three bits (see "Abort and reset").

Code replica
------------

We generate the replica with a small generator of our own rather than an
instance of ``jnd_code_gen``. That generator holds eight slots of two codes
(about 42,000 cells) and needs a port on the secondary-code RAM, while the
replica needs one code stream at one point per cycle or less, and no
secondary code. Ours steps one chip per cycle, and a point whose NCO carry is
one or two chips waits for its steps, so a replica frame takes about
N/2 (1 + chips per point) + N/2 cycles. It follows the channel code
definition exactly (the same truncation, short cycle, stage clamps and memory
words) and the bench compares its result through the surfaces. Memory codes
keep the current and the next word, the next one fetched through the arbiter
while the current one is used. ``BASE`` and ``acq_mc_req_addr`` are
``MCODE_ADDR_W`` (12) bits wide, and word addresses wrap modulo 4,096. The fetch of the next word can wait at most
one word time, which at up to two chips per point is 32 points, far more
than the arbiter's ten-requester round.

Code-FFT cache
--------------

The cache RAM holds 2^LOG2N_MAX words of 32 bits (16-bit real and
imaginary parts of the conjugated transform), 16 ``fakeram7_2048x39``
macros at the default size. It is cut into regions of 4,096 words. Each
region has a valid bit, a head bit, a memory-code bit, a size and, for a
head, the 195-bit tag (``LOG2N``, ``BOC``, the memory bit, the code words
and the code rate). A lookup compares all heads in one cycle and registers
the result, a second cycle picks the hit or allocates a slot, so there is no
loop over a RAM. The slot is the first one aligned to its size at or after
the replacement pointer, every entry that overlaps it is removed, and the
pointer moves past it. The new entry becomes valid at the commit after its
transform, unless a clear, or a memory-code write while it holds a memory
code, spoiled it in the meantime. An entry that a running search found stays
in the RAM until another transform overwrites it, so a code-RAM write during
a search changes nothing for that search.

Search pipeline
---------------

During a search both FFT pipelines take a step in every cycle, a point when
one is there and a flush step otherwise. So the inverse output, and with it
the magnitude stream, runs without gaps, which the surface buffer relies on
(the checker asserts it). After a replica frame or an abort the pipelines
drain with flush steps only when nothing else comes.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Stage
     - Cycles
     - Work
   * - Feed walk
     - 1
     - Point, segment and cell counters, snapshot word address, NCO phase
   * - Snapshot read
     - 3
     - RAM, its output register, then the lane and the LO table
   * - Mix
     - 2
     - ``(i + jq)(C[k] - jS[k])``, 9 bits per rail, into a register
   * - Forward FFT
     - N - 1 steps + 80
     - 10-bit input, 16-bit output, ``fft(x) * 2^-(log2 N - 6)``
   * - Product
     - 11
     - Cache read at ``(k - s) mod N`` and its register, a copy of the
       operands for each real product, 8 x 8 byte products, cross terms, the
       four real products, their sums with the rounding half in two halves,
       a register, and the saturation to 20 bits
   * - Inverse FFT
     - N - 1 steps + 80
     - 20-bit input, 29-bit output, ``N ifft(X) * 2^-(log2 N - 9)``
   * - Magnitude
     - 6
     - Magnitudes of the rails, limited to 16 bits with a flag, squares from
       8-bit halves, their sum in two halves, then the scale of the surface
   * - Sums
     - 4
     - Read, add, write of the surface buffer, and the pair's peak

Frame descriptors (pass, segment flags, cell) wait in a queue of four at the
forward output and another at the inverse output, popped by each frame's
first output point.

Scaling
~~~~~~~

The replica enters the forward pipeline as plus or minus 256, so a bin of
the code transform keeps about 6 bits at N = 32,768 and its magnitude stays
below 2^13 at every size. A mixed point is below 170 in magnitude, so a bin
of a snapshot frame stays below 64 x 170 = 10,880. The product of the two
16-bit spectra is formed exactly, 33 bits per rail, with the cache word as
stored (its imaginary part already negated, with -32,768 saturated to
32,767). Each rail is then shifted right by 8 bits with round half up,
``floor((p + 128) / 256)``, and saturated to the 20 bits of the inverse input
(-2^19 to 2^19 - 1). The shift is 8 at every size. After it a product stays
below 2^18.5 in magnitude, so nothing that the feed and the cache can give
is clipped, and the saturation only guards that bound. Noise-like products
of 4-bit snapshots sit at some 20 to 40 levels rms per rail at 4,096 points
and 3 to 5 at 32,768, because each spectrum loses half a bit per doubling of
N to the forward scaling.

The inverse pipeline keeps every bit in its first 9 stages and halves in the
rest, so its output is ``y * 2^(21 - 2 log2 N)``, where ``y`` is the
correlation of the specification. Noise then sits at about 300 levels at
4,096 points and 15 at 32,768, and the strongest peak there can be (every
mixed point at 170) is ``170 * 2^(20 - log2 N)``, which is 43,520 at 4,096
points. The surface term ``|y|^2 / 2^(2 log2 N - 19)`` is the sum of the
squared rails shifted left by ``2 log2 N - 23`` bits, that is 1, 3, 5 and 7
bits at N = 4,096 to 32,768, clipped to 2^32 - 1. A rail of magnitude 2^16 or
more always gives a clipped term, so the magnitude stage limits each rail to
16 bits and sets the term to 2^32 - 1 when either rail was limited. The sums
are 40 bits, which 63 segments cannot overflow.

As an example, a code of two chips has a line spectrum, and a strong signal
of it gives bins of both spectra near their bounds. Their product is about
2^26, which the shift brings to 2^18 and the inverse input takes whole.

Surface buffer
~~~~~~~~~~~~~~

The sums of N/2 lags sit in ``jnd_ram_sp`` with two lags per 80-bit word
(8,192 x 80, 12 ``fakeram7_2048x39`` macros). The even lag reads its word,
the odd one follows a cycle later, the RAM output is registered, the two sums
are formed, and the word is written three cycles after its read. With lags
arriving one per cycle, reads fall on one parity of cycles and writes on the
other, so the one port does both. The first segment of a cell writes without
reading.

Peaks
~~~~~

In the last segment of a cell each written pair gives its larger lag (the
even one on a tie), and a running maximum keeps the first largest lag of the
cell. At the cell's end its peak replaces the winner only when it is larger,
so the first cell with the largest peak wins. The rerun computes the same
sums again for the winning cell, and its maximum leaves out the lags within
the exclusion zone, circular over N/2.

Handoff arithmetic
------------------

All steps of the specification run on one serial multiply-add,
``R = C + A * B`` with 80-bit ``A``, 48-bit ``B`` and 128-bit ``C``. It sums
17 x 17 signed partial products column by column, 16 result bits per
column. Each partial product is built from four byte products in three
cycles, and the accumulator adds in two halves of 20 bits, so no stage holds
more than a 9 x 9 multiply or a 27-bit add. An operation takes about 100
cycles, and the ratio test and the 13 handoff steps take about 1,400 cycles. Subtractions and comparisons are multiply-adds with
``B`` = -1, and the choice between ``k0 - 1``, ``k0`` and ``k0 + 1`` needs
only the signs of ``t0 - MT`` and ``t0 - PER - MT``. The 16 template words
are then read from the template RAM, where host accesses go first, and the
load request is held until the host decides.

The template RAM (64 x 32 bits, in flops) has no reset, so a word that the
host has not written since reset would read as unknown data. We keep a
written flag per word beside it, cleared by reset and set by the host's
write of that word. The flag of the word read is registered with the read,
and the read data is forced to 0 when it is clear, so the host and the
handoff copy both see 0. A host write and a handoff read never share the
port, since the host goes first, so the flag a read picks up always matches
the RAM word it reads.

Writes to a template that a request still needs are refused in the register
block. Beside the FIFO RAM, every slot keeps the ``HO_EN`` bit and template
number of its entry in flops, written with the entry. The request in progress
keeps its own copy, taken at the pop and cleared when its record is pushed. A
template is guarded when a slot between the read and write pointers or the
copy names it with ``HO_EN`` set. The copy is taken while the popped slot still counts in the FIFO,
so the guard has no gap at the pop, and a flush frees the removed slots at
once because it moves the read pointer. A refused write answers SLVERR and
leaves the word, its written flag and ``ACQ_TPL_ADDR`` alone.

Abort and reset
---------------

An abort stops the snapshot, lets the replica generator and the feed finish
their frames with zero points (a partial frame would leave the FFT framing
out of step), discards every output, and drains both pipelines with flush
steps. An entry being built in the cache is dropped. The record follows the
drain, within ``3N + 200`` cycles. Reset clears all control state, the FIFO
pointers, the flushed count, the cache tags' valid bits and the template
words' written flags. The RAMs keep their contents. Nothing reads a RAM word
that was not written after the reset, except the host and the handoff reading
a template word, which get 0 through its written flag.

The control can act on an abort from the check cycle on (cycle 2 after the
pop). An abort that comes in the pop cycle or the read cycle sets a held flag
instead, because the request's sequence number and fields are not in the
read register yet, and the flag acts in the check cycle like a fresh abort.
Only that action or reset clears it, so a flush in between leaves it alone.
An abort in the check cycles leaves no stamp, because the snapshot has not
been started, and from cycle 6 on the record carries the stamp.

In the handoff stage the control no longer acts on an abort itself. From the
cycle in which it raises the go it passes the abort to the handoff unit,
which latches it. The unit is still idle in that first cycle, so it loads the
latch from the abort as it takes the go rather than clearing it. Every step
up to the ratio test's result, and with ``HO_EN`` every step up to the load
request, checks the latch and ends the request as aborted.

A flush empties the FIFO in one cycle. It moves the read pointer to the write
pointer, sets the level to 0 and adds the requests it removed to a flushed
count, so the host can push four new requests at once. The records of the
flushed requests need only the fields of word 0, and those sit in a second
small RAM (``jnd_ram_1r1w``, 8 x 36 bits in flops) that every accepted push
writes at its sequence number modulo 8. The control takes one flushed request
whenever it is idle, ahead of any pop, and writes its aborted record from
that RAM, which takes four cycles a record. Until the flushed count is 0, no
request starts.

This works because no request starts while flushed ones wait. The requests
not yet recorded, other than the one in progress, therefore have consecutive
sequence numbers, the flushed ones first and the waiting ones after them, and
the oldest flushed one is ``ACQ_NEXT_SEQ - level - count``. A second flush
simply adds to the count. For example, three requests flushed behind a search
and four pushed after it, then flushed again, give a count of 7, and then a
single push fills the RAM. The push check therefore refuses a push once the
level and the count add up to 8, which the specification states as a refusal
rule. A pop in the cycle of the flush takes the head as the request in
progress, and the flush moves only the others. A push cannot meet the flush in
one cycle on the unit bus, because the flush acts in the cycle of its write's
answer. Should one meet it, the push is judged on the levels before the flush
and stays queued after it.

Timing of a search
------------------

From the end of the snapshot, a search of ``F x C`` cells and ``S``
segments takes ``(F C S + S) N`` cycles of frames, two drains of about
``2N + 170`` cycles, and about 1,400 cycles for the decision, or less than the
bound of the specification, ``((F C + 1) S + 6) N + 2,000``. Measured on the
unit bench:

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Search
     - Cycles after the snapshot
     - Bound
     - Test
   * - N = 4,096, 14 cells, 2 segments
     - 140,785
     - 149,456
     - ``acq_unit_search``
   * - N = 16,384, 2 cells, 2 segments
     - 165,403
     - 198,608
     - ``acq_unit_16k``
   * - N = 32,768, 2 cells, 1 segment
     - 230,979
     - 296,912
     - ``acq_unit_32k``

The snapshot itself takes ``P / ACQ_RATE`` samples, eight cycles each: at
32,768 points on the E5b rates of the specification that is 112,500 samples,
900,000 cycles, so the search is a fifth of the whole request there.

Synthesis
---------

Synthesized alone for the slow corner at the block's port budgets (``make
synth TOP=jnd_acq``), the engine at ``LOG2N_MAX`` = 15 has about 212,000 cells
besides its 104 RAM macros, and its worst setup slack before layout is
+109 ps, on the feed's next fine frequency. The sums of the surface buffer
follow with +146 ps, the code replica and the resampler with +160 ps or more,
and the FFT pipelines with +230 ps or more. The RAM macros are 16 for the
snapshot, 16 for the cache, 12 for the surface buffer, 22 in the forward FFT
and 38 in the inverse one.

The paths that missed on the way were wide ripple adds (split into halves of
16 or 20 bits), 16 x 16 and 17 x 17 products (built from byte products), the
29-bit butterflies of the inverse FFT with their turn (an input register in
odd stages and a carry-select add) and the twiddle sums (carry-save adders
over two stages). Note that synthesis gives each path only the time it
estimates the path needs, so the slack of paths far from the limit moves
between runs. In two runs with an earlier state of the FFT the request
control's coarse range product (``coarse_span``) came out at +25 ps and
+41 ps, and +299 ps in the run above. The full-size synthesis of the block
(``make synth``) has not been run with these changes.

For the six inputs we synthesized the changed parts alone, at the same port
budgets, rather than the whole engine again:

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Part
     - Worst setup slack
     - Path
   * - ``jnd_acq_regs``
     - +56 ps
     - ``ctl_fifo_pop`` port to ``ACQ_REFUSED_COUNT``
   * - ``jnd_acq_snap``
     - +115 ps
     - ``ctl_snap_quant`` port through the rounding to the point register
   * - ``jnd_acq_record``
     - +557 ps
     - the peak's value shift into the record

Before the rate copy the resampler alone missed by 93 ps, from the
``ctl_snap_rate`` port through the NCO add, and the release 1.0 resampler
alone misses by 90 ps on the same path. Inside the engine that port is a
register, which is why the engine as a whole met timing, but we moved the
add behind a flop of its own so that the part meets timing on its own too.

Verification
------------

The unit has its own bench in ``dv/bench/acq`` (tests ``acq_unit_*``). It
plays conditioned samples on the sample grid, runs a register script on the
unit bus, answers the memory-code port with random grants (each word three
cycles after its grant, as the banked code RAM answers) and the handoff
port with scripted outcomes, and logs every answer, record and handoff
request. It plays all six inputs of the conditioned bus, and with
``--inputs 4`` it builds the engine with ``NUM_INPUTS`` = 4 and drives
inputs 4 and 5 as blanked zeros, as ``jnd_front`` does in that build. ``run_acq.py`` checks the log against ``acq_ref.py``, which follows
the interface specification: the resampler bit for bit from the samples, the
replica from the channel code definition (the code generator bench's
reference), the surfaces in floating point with ``numpy.fft``, and the
handoff arithmetic on Python integers. Every full record must have the
model's cell and lag, a peak and second peak within 0.5 dB, and the model's
start sample and handoff words bit for bit. The checker
``rtl/checkers/jnd_acq_chk.sv`` runs in every test.

.. list-table::
   :header-rows: 1
   :widths: 24 58 18

   * - Test
     - What it checks
     - Run time
   * - ``acq_unit_search``
     - A Gold code at N = 4,096, two segments, 2 x 7 cells, the winner an
       early cell (DR-10), the handoff started and its words, then the same
       request from the cache, the counters and the search time bound
     - 58 s
   * - ``acq_unit_search_random_init``
     - The same from a random initial state of the unit
     - 27 s
   * - ``acq_unit_cache``
     - On a two-region build: a memory code of 16 words from word 1,000
       found again in the cache, a code-RAM write between two requests for it
       forcing a new transform whose surface matches the new code (DR-12),
       eviction by the pointer and by an 8,192-point transform, a write while
       a memory code is transformed, a Gold code over two segments and two
       coarse cells with no lag outside the zone, a clear, and ``ACQ_CACHE``
       after each
     - 78 s
   * - ``acq_unit_regs``
     - Staging masks, each push refusal, read-only and unmapped addresses,
       the template window, a full FIFO, abort with flush, an abort in each
       stage and one after the handoff request, both invalid coarse ranges,
       target busy and refused outcomes, a failed ratio test, a reset in
       mid-search and the registers after it
     - 49 s
   * - ``acq_unit_rotate``
     - A BOC(1,1) signal at coarse shifts near -N/2 and +N/2, so the cache
       is read across its wrap
     - 37 s
   * - ``acq_unit_flush``
     - Three requests flushed behind a search and four pushes taken at once
       after the flush, a second flush in the same search (seven flushed, one
       push taken and the next refused), a push and a third flush while the
       flushed records go out, flushes swept over 14 delays across the pops
       of three invalid requests (two of them meet a pop in the same cycle),
       and a reset with flushed requests held. Every record is checked for its
       own request's fields in sequence order
     - 25 s
   * - ``acq_unit_templates``
     - Template words never written read 0, and seven handoffs copy them as 0.
       In six of them the host rewrites the first word every six cycles,
       started one cycle later each time, so one refused write meets the
       copy's read of that word in the same cycle (seen by a bench monitor).
       The last copies under a stream of writes and reads over the whole
       template. Every answer follows the template guard, replayed over the
       log, and every copy must give the words of its push. After a reset
       the written words read 0 until one is rewritten
     - 13 s
   * - ``acq_unit_16k``, ``acq_unit_32k``
     - An E5b-like code at N = 16,384 (two segments) and 32,768 on builds of
       those sizes, with the specification's E5b constants and the handoff.
       Then the register tour (below) and requests of 4,096 points: one that
       evicts the larger entry, the same from the cache, a cache clear during
       a code transform, and an abort in the search
     - 68 s, 68 s
   * - ``acq_unit_corners``
     - On a 4,096-point build: the register tour, a snapshot without
       rounding and with blanked samples, a cell with no lag outside the zone
       (second peak 0), a handoff whose margin lies behind the epoch found,
       aborts in the two steps of the template copy and in the search, a
       cache clear during a code transform, register A shortened to 700
       chips, and a code rate of 2.0 chips per point, which acts as
       ``0x7FFFFFFF``
     - 24 s
   * - ``acq_unit_strong``
     - A signal that clips the 4-bit points, over 4 and 8 segments, so that
       the records carry value shifts of 1 and 2
     - 31 s
   * - ``acq_unit_two_chips``
     - ``CODE_LEN`` of 1, which acts as 2, against a signal of the same two
       chips, whose line spectrum gives the largest products
     - 14 s
   * - ``acq_unit_abort_sweep``
     - An abort swept over every cycle from the one before a pop to past the
       first snapshot sample (-1 to 32), behind an invalid request whose pop
       the script waits for, plus aborts at cycles 3 to 5 of the invalid
       request. Each of the 112 requests gives one record, whose status and
       stamp follow the abort table of the specification
     - 14 s
   * - ``acq_unit_abort_handoff_go``, ``acq_unit_abort_handoff_go_test``
     - An abort at every cycle from three before to three after the start of
       the handoff stage, with ``HO_EN`` set and clear, placed from the
       rerun-to-handoff time of a first request. Every one gives status
       aborted with its stamp and no load request
     - 6 s, 6 s
   * - ``acq_unit_abort_outcome``, ``acq_unit_abort_outcome_test``
     - An abort swept from the handoff stage start past the record, dense
       where the outcome switches: aborted up to the cycle before the load
       request and the handoff's outcome from it (``HO_EN`` set), aborted up
       to the test's result and found after it (``HO_EN`` clear), with one
       switch in each
     - 13 s, 14 s
   * - ``acq_unit_abort_stages``
     - Aborts from two cycles before to two after the snapshot-to-search and
       search-to-rerun changes, each with status aborted, its stamp and no
       load request
     - 8 s
   * - ``acq_unit_template_guard``
     - Writes to every template while a request runs with template 2, one
       waits with template 3 and ``HO_EN``, and one waits with template 0
       without it, then under the template copy, after the records, and
       around a flush of a waiting request. Every answer, ``ACQ_TPL_ADDR``
       and word follows the guard, and the handoff gives the words of its
       push
     - 16 s
   * - ``acq_unit_inputs``, ``acq_unit_inputs_four``
     - Pushes on every absent input (6 and 7, or 4 to 7 in the four-input
       build) answer SLVERR, count in ``ACQ_REFUSED_COUNT``, take no
       sequence number and leave no record, while ``ACQ_CFG`` reads back
       what was written. Then a search on the highest input (5, or 3) and the
       same request from the cache, against the model, and two requests on
       the two highest inputs flushed behind the second, whose aborted
       records carry their inputs (bit 2 included in the six-input build)
     - 8 s, 7 s
   * - ``acq_unit_mcode_wrap``
     - An E6-size memory code (5,115 chips, 80 words) at word 4,056, so that
       it runs across the end of the 4,096-word code RAM into words 0 to 39,
       searched at N = 8,192 and again from the cache
     - 13 s
   * - ``acq_unit_regs_four``
     - ``acq_unit_regs`` in the four-input build
     - 11 s
   * - ``acq_unit_strong_sizes``
     - A strong Gold-code signal at every size from 4,096 to 32,768 points on
       a full-size build, one input per size. It prints the worst difference
       of peak and second peak from the model as a figure
     - 63 s

The register tour reads every read-only register, a template word, an
unmapped offset and a counter written, and makes a refused push at each
size of the segment check, all against the values of the specification. The
corner requests are aimed with the script's waits. An abort in the template
copy, for example, waits for the handoff's state in the bench, because the
host cannot see that step. Run times are from one run of ``make test
FILTER='^(acq_unit_|fft_)' JOBS=2`` on a machine that also ran synthesis,
and those of the cases added with the six inputs from single runs of
``run_acq.py``, two at a time, and those of the handoff abort cases from one
run of ``make test`` with three jobs beside a layout. The abort cases read the
stage and the pop from the control's outputs in the bench, not through
``ACQ_STATUS``. The bench also checks that every output toward
the block is low and known while the unit is in reset.

A strong signal gives peaks and second peaks within 0.05 dB of the model at
every size (``acq_unit_strong_sizes``), and the two-chip code's peak is
0.007 dB above the model's.

Line and branch coverage of the unit is measured by ``make coverage`` with
the rest of the block, and its figures are in ``doc/verification.rst``. The
summary counts a source point once over every parameter set, so the side of a
selection on a parameter (forward or inverse, growth or halving, odd or even
stage) counts as reached when any stage build takes it. The unit's exclusions
are the record's value shifts of 7 and 8, the product's guard against
-32,768 and the default arm of the handoff state case, which no stimulus can
reach in any build, each with its reason in ``dv/coverage/exclusions.txt``.

``dv/formal/acq_snap_sums.sby`` proves by PDR, with the snapshot macros cut
out, that the resampler adds a sample to its point sums only after a start
since reset, which clears them. The unit's mutant rows are M041 to M046 in
``dv/mutants/mutants.tsv`` (``doc/verification.rst``, Mutants). The checker
holds the handoff to its abort: an abort given to the handoff unit from the
go to the outcome sets its latch, and no load request, found status or found
record follows it.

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
     - 10 (forward), 20 (inverse)
     - Input bits per rail.
   * - ``OUT_W``
     - 16 (forward), 29 (inverse)
     - Output bits per rail, and the width of the whole datapath. The twiddle
       products are ``OUT_W`` by 16 bits. ``OUT_W - IN_W`` must lie between
       0 and 12.

Frames, flush and latency
~~~~~~~~~~~~~~~~~~~~~~~~~

Every valid point and every flush step moves the pipeline one step. A point
takes N - 1 steps to become an output, because the delays of the stages add
up to N - 1. On top of that come a fixed number of cycles,
``2 + LOG2N_MAX + floor(LOG2N_MAX / 2) + 8 * floor((LOG2N_MAX - 1) / 2)``,
which is 80 at the default size (one cycle per stage and one more per odd
stage, eight per twiddle multiplier, and the input and output registers). If the point that makes step s is on the input in cycle t, the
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
width. The first ``OUT_W - IN_W`` stages (6 forward, 9 inverse at the
defaults) keep every bit and saturate their sums. Each later stage halves its
sums and differences with round half to even and saturates the one sum,
2^OUT_W - 1, that rounds past the largest value. So the outputs are

* forward: ``numpy.fft.fft(x) * 2^-SF``, with SF = log2 N - (``OUT_W`` - ``IN_W``), 6 to 9 at the defaults,
* inverse: ``N * numpy.fft.ifft(X) * 2^-SI``, with SI = log2 N - (``OUT_W`` - ``IN_W``), 3 to 6 at the defaults,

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
  impulse,
* product: the spectrum product of the engine, described below the table.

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
   * - Inverse, product
     - 45
     - 38
     - 31
     - 23

Noise-like inputs of the forward pipeline lose about 3 dB per doubling of N,
because the scaling leaves room for a tone at every stage. The measured SQNR
of the forward pipeline lies about 2 dB above each floor (``make test
FILTER='^fft_(fwd|inv)_[0-9]+k$'``), for example 30.2 dB for the mixed input
at 32,768 points. Each bit more of ``OUT_W`` adds about 6 dB.

The inverse pipeline is far wider than its full-scale, correlation and
impulse inputs need, and measures 81 to 93 dB on them. The product input
shows it as the engine uses it: the forward spectra of a 4-bit snapshot
holding a weak code and of the replica, multiplied and rounded to the 20-bit
input exactly as in the engine (the Scaling section above). Its rms falls
from about 30 levels at 4,096 points to 4 at 32,768, and the output noise
from about 300 levels to 15, so the SQNR falls by 7 dB per doubling, from
47.4 dB to 25.3 dB. The rounding of the last stages then adds less than
0.02 dB to the noise of a surface.

Delay lines and RAMs
~~~~~~~~~~~~~~~~~~~~

A delay line of up to 4,096 bits is a shift register. Its output comes from a
register that is loaded one push ahead from the tap of the current L. A
larger line sits in ``jnd_ram_sp`` with two points per word. Even pushes write
the last two points, and odd pushes read the word needed three pushes later,
so one port does both and the read data passes two registers before use.
This needs L >= 8, which every RAM line meets with L >= 32. A point is 32 bits
in the forward pipeline and 58 bits in the inverse one, so the forward lines
up to 128 points and the inverse ones up to 64 points are shift registers.

.. list-table::
   :header-rows: 1
   :widths: 14 14 18 18 22 14

   * - Stage (forward / inverse)
     - Largest delay
     - Forward words
     - Inverse words
     - Macro
     - Macros (forward / inverse)
   * - 0 / 14
     - 16,384
     - 8,192 x 64
     - 8,192 x 116
     - ``fakeram7_2048x39``
     - 8 / 12
   * - 1 / 13
     - 8,192
     - 4,096 x 64
     - 4,096 x 116
     - ``fakeram7_2048x39``
     - 4 / 6
   * - 2 / 12
     - 4,096
     - 2,048 x 64
     - 2,048 x 116
     - ``fakeram7_2048x39``
     - 2 / 3
   * - 3 / 11
     - 2,048
     - 1,024 x 64
     - 1,024 x 116
     - ``fakeram_256x64``
     - 4 / 8
   * - 4 / 10
     - 1,024
     - 512 x 64
     - 512 x 116
     - ``fakeram_256x64``
     - 2 / 4
   * - 5 / 9
     - 512
     - 256 x 64
     - 256 x 116
     - ``fakeram_256x64``
     - 1 / 2
   * - 6 / 8
     - 256
     - 128 x 64
     - 128 x 116
     - ``fakeram7_128x64``
     - 1 / 2
   * - 7 / 7
     - 128
     - flops
     - 64 x 116
     - ``fakeram7_64x256``
     - 0 / 1
   * - 8 to 14 / 6 to 0
     - 64 to 1
     - flops
     - flops
     -
     - 0

That is 22 macros in the forward pipeline and 38 in the inverse one at
``LOG2N_MAX`` = 15.

Twiddle ROM and the multiplier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The twiddle ROM (``jnd_acq_twiddle``) holds the first eighth of the circle at
2^15 points per turn, 4,097 entries of cosine and sine. It is generated by
``rtl/acq/gen_twiddle.py``. It reads both halves of the table at once and
picks one after the register. Each multiplier folds its angle into the eighth
and unfolds the result by octant. A multiplier whose angles are coarser than
2^15 per turn ties the unused low address bits to zero, so synthesis keeps
only the entries it can reach.

The multiplier takes eight cycles. It forms each output rail as one sum of
two products, with the sign of the sine folded into the coefficient, so the
real part is ``re * cos + im * (-sin)`` and the imaginary part
``re * sin + im * cos`` (the forward pipeline uses the negated sine
throughout). A coefficient is cut into eight 2-bit digits, of which the top
one is signed (-2 to 1), and each digit picks 0, 1, 2 or 3 times the data,
or the complement of 1 or 2 times it for a negative top digit. The sixteen
rows of an output rail, a correction row that adds 2^14 for each complemented
row and the rounding half 2^14, go through carry-save adders to a sum and a
carry, and a carry-propagate add of those two in three parts gives the
rounded product.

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
     - Cosine and sine with their signs, the two coefficients of each output
       rail, its digits decoded, and 3 times the data, with a copy of the
       data for each product.
   * - 5
     - The 17 rows of each output rail, taken by carry-save adders to four.
   * - 6
     - The last two carry-save steps, and the low part of the
       carry-propagate add, kept only for its carry.
   * - 7
     - Middle part.
   * - 8
     - High part and the saturation, or the exact point.

An even butterfly stage takes one cycle and an odd one two. Its block half,
turn and frame-start test for the next point are registered a point ahead,
and its delay line output is a register. An odd stage first turns its input
and inverts the rail that the sum subtracts, in an input register of its
own, so that its butterfly cycle holds no more than an even stage's. Its halving adds the upper bits of both operands with a carry of
0 to 2 made from the two low bits. That add is a carry-select add: the upper
half is added for each of the three carries and the lower half's carry picks
one. The upper adds are written as full adders, because synthesis folded a
choice between written sums back into one carry chain of 30 bits.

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
The inverse run adds the product frame before the overloaded one.
Every output frame is checked against NumPy (the floors above) and bit for
bit against the fixed-point reference, and so are its index order, framing
and the cycle of every output point. The two copies of the repeated frame
must match. Further tests reset in the middle of a frame from a random
initial state, change the size while idle (once to a size below the range,
which is clamped) and in the first cycle after the reset, overload a frame of
8,192 points, run builds with ``LOG2N_MAX`` of 12, 13 and 14, run one size and
two of the reset cases in Verilator, and break the port rules to see the checker
(``rtl/checkers/jnd_acq_fft_chk.sv``) fire. The checker watches the size
rules, flush placement, output framing and the index sequence.

Not yet done: the pipelines have not been laid out. In the synthesis of the
engine they meet the clock with 230 ps or more to spare, but a synthesis of
each pipeline on its own (``make synth TOP=jnd_acq_fft_dif``, and the same
for ``jnd_acq_fft_dit``) misses 450 MHz by about 200 ps on the twiddle ROM
lookups, which synthesis there builds as deeper logic. A ROM in four banks
with the bank picked after the register missed by as much, so we kept the
single table.
