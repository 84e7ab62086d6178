Reference model
===============

The reference model is the Python package ``jndmodel`` in ``dv/model``. It is
written from ``doc/interface.rst`` and ``doc/loop.rst`` alone, and every
expected value in the unit benches and the top-level tests comes from it. It
works on the sample grid and is bit-exact at dumps, updates, captures, symbols
and measurement records. Widths and record offsets are read from
``rtl/include/jnd_defs.vh`` and ``rtl/include/jnd_regs.vh`` at import, so the
model and the RTL share one definition of every field.

Only integer arithmetic is used on the bit-exact path. Between two events
(a command taking effect, an update applying, a capture, an epoch edge) the
rates and the context of a channel are constant, so we compute the carrier
phase, chip and fraction of every sample of that stretch in closed form with
NumPy and correlate the whole stretch at once. Accumulator saturation falls
back to a sample-by-sample loop only when a stretch could reach the limits.
Channels are independent apart from the loop, so each channel is run on its
own over the conditioned samples.

A case's ``params.txt`` gives the build's input count (``num_inputs``, 6 or
4). The model runs a conditioning, blanker and notch chain for each present
input, treats an input whose sample file is missing as one that never
strobes, and applies every refusal of an absent input that the interface
specification lists (channel commands, handoffs, acquisition pushes and
``MON_AID`` writes). ``dv/model/tests/test_six_inputs.py`` checks the header
layout, the windows and ``CAPS`` of both builds, the three-bit selects, the
refusals and the 4,096-word memory-code RAM with its 12-bit wrap.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Contents
   * - ``defs``, ``regs``
     - localparams of the two include files
   * - ``lo``
     - the 32-phase local-oscillator table
   * - ``cond``
     - sample files, strobe faults, DC removal, mixer, and the chain of conditioning, blanker and notch up to ``FE_DELAY``
   * - ``codes``
     - LFSR codes with ``A_SHORT`` and truncation, memory codes, secondary codes, E5b, E5a and L5-style codes
   * - ``context``
     - channel window words and their fields, ``make_words`` for benches
   * - ``engine``
     - ``ChannelSim``: correlation, integration, dumps, commands, updates, captures, and the codeless tap (``TapRecord``)
   * - ``records``
     - dump records, updates and captures as dicts and as packed vectors
   * - ``loop``
     - CORDIC, discriminators, filters, lock detectors, C/N0, sync jobs, ladder, updates and symbols
   * - ``meas``
     - measurement record sets, symbol records, ring streams, and the symbol FIFO of a stopped or waiting queue with the admission of monitor records
   * - ``queues``
     - each queue's halts, ``Q_STATUS`` and ``WRITE_IDX``, followed from the bursts in memory and the host's queue writes
   * - ``codeless``
     - the codeless monitor: runs, derived timing, the 21 squaring delays, the loop update, flags, monitor records and the reads of its window
   * - ``top``
     - ``replay(case_dir)``: a whole test case on the sample grid, per reset segment
   * - ``check``
     - ``python3 -m jndmodel.check DIR``: compares the records in memory with the replay
   * - ``siggen``
     - codes with Doppler, C/N0, noise, 4-bit quantization and strobe faults
   * - ``blanker``
     - the pulse blanker bit for bit with its recovery from a low estimate, the same blanker with a floating-point floor estimate (the SNR reference), DME X-mode pulse pairs and the pooled prompt SNR
   * - ``notch``
     - the two notch sections bit for bit, with their frequency estimates
   * - ``hostreads``
     - expected values of register reads that follow from the host's own writes
   * - ``cases``
     - ``python3 -m jndmodel.cases NAME DIR``: case builder
   * - ``engine_run``
     - ``python3 -m jndmodel.engine_run DIR``: file front end of the engine model
   * - ``acq``
     - acquisition requests, resampler and snapshot, code replica, search surfaces (floating point and on the bit-accurate snapshot), peak rules, handoff arithmetic and result records
   * - ``acqrun``
     - the acquisition requests of one reset segment replayed against the records in memory, the code-FFT cache and the handoffs

Using it
--------

A unit bench builds the conditioned samples (``CondSamples``), the shadow
words (``context.make_words``) and a list of ``Command`` and ``UpdateEvent``
objects, and runs ``ChannelSim(channel, samples, memory).run(end, commands,
updates, captures)``. A command carries ``m``, the sample count when its write
response was given. An update carries the dump sample it was computed from
and, for the late case, its arrival sample. The result holds the dumps (with
``pack()`` giving the ``DR_*`` vector), the captures (``pack()`` gives the
``MC_*`` vector) and the refused commands. The loop bench calls
``loop.step(dump, state, profile_words, scode_ram)`` for each dump.

For the top level the testbench writes ``host_log.txt`` and
``axi_writes.txt`` (and ``axi_times.txt``, which marks the resets). The replay
splits the host log at every reset, maps each input's sample lines onto the
new sample grid from the release cycle and the input's strobe phase, rebuilds
the registers from the accepted writes, and runs every channel with the loop
closed. The check rebuilds each queue's records from the bursts in the order
of their responses, restarts a record when a burst failed and the record is
written again, and compares every record with the model field by field. It
also checks every channel command's answer against the model's own decision,
every shadow write answered SLVERR against a pending commit, and the reads of
read-write registers, shadows, ``STATE`` and ``STATUS`` words,
``REFUSED_COUNT``, ``LATE_COUNT`` (always 0), ``STALE_COUNT``,
``LOCK_LOSS_COUNT``, ``SPACING_COUNT``, the strobe status and counters,
``SAMPLE_LO``, ``CYCLE_LO``, ``TMARK_COUNT`` and the ``INT_STATUS`` bits of
events on the sample grid (missing and double strobes, refused commands, late
updates, saturation, loss of lock, pilot dumps that break the spacing rule and
time marks). A read that lands near a change is accepted
with any value the timing allows, which for an update means up to 88 samples
(700 cycles) after its dump. A read of a blanker or notch state register
answered in sample ``s`` is accepted with any value the state held at the end
of periods ``s - 5`` to ``s``, and for a notch frequency also the one of period
``s + 1``, a wider window than the specification's.

An epoch more than 1,133 samples (9,000 cycles) before the end of the run, and
after the queue was enabled, must be in memory, unless the last
``EPOCH_DROP_COUNT`` read of the reset segment accounts for it or the epochs
are the trailing ones that a full ring (at the last ``READ_IDX`` written) keeps
out. Missing
epochs, extra records, unknown bits, writes outside the enabled rings and
bursts that cross a ring end or a 4 KB line are all reported as mismatches.

Decisions the model makes
-------------------------

The specification leaves these points open, and the model takes the reading
below until the specification says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Model
   * - Dump record of a dump that completes only some accumulators
     - carries the running values of the others
   * - Integration lengths in the dump record in the short stage
     - 1 and 1
   * - ``N_A`` or ``N_B`` of 0
     - act as 25, as do values over 25
   * - ``CODE_LEN`` of 0 or 1
     - read as 2
   * - Conditioning register writes
     - apply from sample period ``m + 2``
   * - Mixer phase on a missing strobe
     - advances
   * - ``EPOCH_CTRL`` arm
     - first epoch at or after sample ``m + 2``
   * - Stop that takes effect on an epoch edge
     - no dump on that edge
   * - Late update arriving in sample ``a``
     - late when ``a`` is the apply sample or later (the capture on the apply sample must show the new rates), and applies from sample ``a + 1``
   * - Restart without ``WARM_EN``
     - offsets, polarity, wipe and stage 0, as for a start
   * - Status word after a start or restart
     - 0 until the first update applies
   * - Code rate in a capture
     - the value written, before saturation to ``0x7FFFFFFF``
   * - Data-only dump and the stage fields of an update
     - the stage fields wait for a pilot dump, and the data integration in progress continues
   * - Epoch sequence number
     - counts every epoch sample, dropped ones included
   * - Header bit 28
     - set once a time mark has been captured since reset
   * - ``TMARK``
     - the cycle in which the input rose (detection three cycles later), in the header once detected before the epoch tick
   * - Code RAM contents used by a start
     - those written before the start command's response
   * - Loop profile used by an issue
     - the words written before the dump sample
   * - Unknown command code in ``CH_CMD``
     - refused
   * - Sync job readiness
     - the result of a job is always ready at the next pilot dump
   * - ``SEC_LEN`` of 1 (no secondary code)
     - every epoch starts a secondary period, so every integration is one epoch long
   * - Blanked count of a long integration
     - saturates at ``2^21 - 1``
   * - Epochs before the measurement queue is enabled
     - need not be in memory
   * - Monitor header field "integration length (``INT_LEN`` as read)"
     - the length in force, with 0 read as 1 and values over 20 as 20
   * - Loop and alarm settings used by a monitor update
     - those written more than one sample before ``n_end``; a write from then until ``MON_RECORD_BOUND`` cycles after the tick of ``n_end`` is order free
   * - ``PLL_RATE`` in ``PHI[n+1] = PHI[n] + RS[n] + PLL_RATE``
     - the rate in force on sample ``n``, so the new rate first advances the apply sample itself
   * - ``STEP`` without ``PLL_CLOSE``
     - 0, so ``PHI`` gets no step
   * - A reported loss of lock on the sample that ends an integration
     - marks the integration that the sample begins
   * - Handoff channel and ``HO_EN`` in a found or not-found record
     - copied from the request whatever the status
   * - A code-FFT entry whose request was aborted
     - unknown, so the cached bit is not compared again until the cache is emptied
   * - Sequence number in ``ACQ_STATUS`` after an invalid or flushed request
     - not compared
   * - A refused handoff and ``REFUSED_COUNT``
     - not read by the cases
   * - Replacement pointer of the code-FFT cache after reset
     - region 0

Acquisition
-----------

The acquisition model follows the acquisition window of the interface
specification. The snapshot, the replica, the handoff arithmetic and every
record field except ``PEAK`` and ``SECOND`` are bit-exact. The surface is
computed from its definition with NumPy's FFT in double precision on the
bit-accurate snapshot, so ``PEAK`` and ``SECOND`` are compared within 0.5 dB,
and the cell and lag must be the model's. The model also reports how far the
runner-up cell, the runner-up lag and the threshold test are from the
decision. When any of them is within 0.5 dB the check fails, because the case
cannot decide the outcome, and the case has to be changed.

A request's stamp and the end of its search depend on cycles. The replay takes
each stamp from the request's record and checks it against the windows of the
specification: at least one sample after the push, at most three after it
when the engine was idle, and after the end of the previous request. A search
ends between the last sample of its snapshot and the bound of the
specification, or the cycle in which its record reached the master port if
that is earlier. A handoff is decided against the target channel's state at
both ends of that window, and a started handoff joins the channel's commands
as a ``START`` with the handoff's words. A read of that channel's ``STATE``
inside the window is not judged. Status and counter reads of the window are
judged only where no request can be in progress.

The pop of a request cannot be seen at the ports, so the replay knows it only
to within the eight cycles of a sample. An aborted record with stamp 0 needs
a flush that removed the request or an unused abort write that can have met
its pop, that is, from the pop to five cycles after it. A stamped record that
is not aborted must have no abort that surely came after its pop and before
its snapshot ended. Each abort write aborts one request at most. The replay
allows two cycles between the logged answer of a write and the cycle in which
the engine sees it. ``top_acq_abort_on_pop`` pins the pop down further by
sweeping the abort one cycle at a time over runs that are otherwise the same.

A template is guarded from the push of a request that names it with
``HO_EN`` set until that request's record, which the replay knows within the
request's end window, or until a flush removes the request. A write to
``ACQ_TPL_DATA`` that is answered OKAY while the template is surely guarded,
or SLVERR while no request can guard it, is a mismatch. A refused write
changes neither the word nor ``ACQ_TPL_ADDR``, and a handoff copies the
template as it stood at the push.

A code whose chips span hundreds of points (a code of two chips, for
example) has a correlation peak that falls by a few hundredths of a dB per
lag, so the FFT's rounding decides the lag. A case lists such requests by
sequence number in ``acq_flat_peak`` of ``params.txt``. For them the record's
lag is taken when the model's surface there is within 0.5 dB of its peak, and
the runner-up lag is not reported.

``acq.surface`` is the floating-point reference of the search (ideal mixing,
no fixed point). The self-tests compare it with the correlation written out
as a sum, and use it for the two-period case of the review (DR-15).

Codeless monitor
----------------

The monitor follows the aiding channel's tap, which ``ChannelSim`` keeps for
every sample when the replay names the channel in a ``MON_AID`` write (channel
0 always). The tap is the channel's state at the start of each sample, the same
moment as a capture, with the new-epoch flag on a start and after every code
wrap. A channel that the build does not have stays idle in its tap.

The replay takes the monitor's writes from the host log with ``m`` one cycle
before the write response, because the monitor answers in the cycle before
``bvalid``. Between two events (a write taking effect, an integration end, an
update apply, a break or a reported loss of lock) the loop corrections are
constant, so ``PHI``, the derived chip phases, the wipe-off and every delay's
chip ends are computed for the whole stretch with NumPy. A delay whose chip
sum or integration sum could reach its limit in the stretch is run sample by
sample. At an integration end the model normalizes, runs the CORDIC of the loop
model, updates the filters and the flags, and writes the record, whose
``words()`` are the 26 entries. Losses of lock come from the loop model's events
for the aiding channel, with the dump sample that caused them.

The check gathers the monitor's entries from the symbol ring (type ``0x43``)
into records of 26 entries with one sequence number, and compares each record
with the model's record of the same ``n_end``, entry by entry. A record that
ends within the end margin of a segment may be missing or cut short.
``MON_STATUS``, ``MON_RECORD_COUNT`` and ``MON_BREAK_COUNT`` reads are checked
where the timing leaves no doubt, the read-write registers of the window read
back as written, and every access to the window must answer as its register
map says (SLVERR for all of them when ``params.txt`` has ``codeless 0``).

What is not modelled
--------------------

AGC statistics and the histogram, PPS, the ``irq`` lines, the queue-driven
interrupt bits (``MONITOR_ALARM`` among them, which the codeless cases check
themselves), ``LAST_DUMP`` and the loop debug window are not modelled. Records
of a queue enabled more than once in one reset segment are compared only for
the last configuration.

The symbol FIFO is followed while its queue is stopped or waits for ring
space. There a symbol takes a free place, and a monitor record is admitted
whole when at least 26 places are free at its entry 0 and dropped whole
otherwise, so the model gives ``DROP_COUNT`` and ``MON_DROP_COUNT``. A push
whose fate depends on timing the model does not follow (close to a queue
write, or a record meeting symbols with about 26 places free) is reported as a
problem of the case. Behind memory stalls alone the model cannot tell which
pushes find the FIFO full, because places are held until the memory answers.
A case then sets ``memory_drops``, stops its channels and the monitor, and
reads both counters once the FIFO has drained. Every record in memory must
still be whole and equal to the model, and the counters must equal the
symbols and monitor records that are missing from memory. A loop or alarm setting written
while an update may be computed (order free) is reported as a problem of the
case. An
LFSR code is generated chip by chip at about two million chips a second, so a
code near the 2^25-chip limit takes about 40 s to prepare.

Self-tests
----------

``python3 -m pytest dv/model/tests`` checks the model against independent
references: the E5b polynomials are primitive and Berlekamp-Massey (galois)
recovers their product from the generated chips, truncation and ``A_SHORT``
follow the register sequences, dumps and accumulators match a scalar
sample-by-sample reading of the correlation rules (BOC, wipe, long stage,
two-chip advances, blanked samples), the codeless monitor's records match a
scalar sample-by-sample reading of its specification (random settings, rate
steps, blanked samples, clamped squares, saturated chip sums, breaks,
restarts, a loss of lock and writes in mid-run), a noise-free component gives
the squared subcarrier correlation across the 21 delays, the discriminators
read a known carrier error and code lead, the tap equals a capture on every
sample, the record entries follow the field layout, dump samples follow the code NCO in
closed form, carrier cycles follow the Doppler, the conditioning matches a
scalar reading, the CORDIC and the dB table follow ``atan2`` and
``10*log10``, secondary and bit sync find a known offset, the prompt SNR of the
signal generator is ``2*C/N0*T``, the blanker blanks from ``PRE`` before to
``POST`` after a crossing with windows that merge and survive a guard write,
compares by multiplication, trains for ``4*2^k`` periods and settles its
estimate where the fixed-point update says, never tests upstream-blanked
samples, saturates its count with one event and counts duty per window, trains
on every write that sets ``EN`` from clear (once when ``TRAIN`` comes with it),
recovers from a low estimate after a training on a silent input, after a ``FLOOR_SHIFT`` change and after a
step up in noise exactly when the excess count fills (missing strobes outside a
window holding it), follows a literal sample-by-sample reading of the steps on
random input with writes, never fills the excess count with one DME pair or
with pairs at 3% duty and guards up to their largest, the
floating-point blanker follows the same rules and restores the prompt SNR
under 3% DME duty, the notch coefficients follow the exponential, a section
follows a floating-point filter with the same frequencies, a frequency write
sets two periods, blanked samples freeze adaptation, disabled sections and
the build without notches delay by two samples, the chain with nothing
enabled is the plain ``FE_DELAY``, and the four performance rows of the
specification (one tone, two tones, a swept tone and a tone with blanked
pulses) hold at the stated input, a reset moves every strobe phase by the release
cycle, and the check fails on a flipped bit, a
missing record and an empty memory while it accepts a record written again
after an error response, and fails on a flipped bit, a lost entry and a missing
monitor record. For acquisition, the surface matches the
correlation written out as a sum, the snapshot and the replica follow scalar
readings of the resampler and the code NCO, the handoff puts the code epoch on
the signal, two-period segments find the true Doppler where one-period
segments do not (DR-15), and the replay of a handoff case passes on a stand-in
of the testbench and fails on a flipped lag bit.
