Correlator engine
=================

Each correlator engine (``jnd_corr_engine``) serves eight channel slots on one
pipeline. Once per sample the engine latches the sample count and the six
conditioned samples, and then the slots enter the pipeline one per cycle, so
every slot correlates the same sample and comes back exactly eight cycles
later. The per-slot state (NCOs, positions, counters, accumulators) lives in
eight-entry arrays, and each slot's read-modify-write loop closes inside those
eight cycles. The control (``jnd_engine_ctl``) and the slot pipeline
(``jnd_engine_pipe``) only connect the modules below them.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Work
   * - ``jnd_engine_cmd``
     - shadow RAM, host reads and writes, the command sequencer and the hold
       register of a decided command
   * - ``jnd_engine_intake``
     - the three-stage intake of loop updates, late and stale events
   * - ``jnd_engine_slots``
     - per-slot channel state, generation, pending commit, restart and stage
       change, held update and staged context
   * - ``jnd_engine_context``
     - stage 0: per-slot context and the applies of a sample
   * - ``jnd_engine_carry``
     - slot, channel state, generation, sample and status word of each stage
   * - ``jnd_engine_nco``
     - carrier and code NCOs
   * - ``jnd_engine_wipe``
     - local oscillator, wipe-off products and chip values
   * - ``jnd_engine_count``
     - secondary positions, integration counts and ends, dump spacing
   * - ``jnd_engine_acc``
     - the seven accumulators, saturation flags and blank count
   * - ``jnd_engine_dump``
     - dump record, measurement capture and codeless tap
   * - ``jnd_engine_mbox``
     - one dump mailbox and one measurement capture per slot
   * - ``jnd_code_gen``
     - chip windows and secondary chips (see the code generator section)

Signals carry the ``eng_`` prefix, and a signal that belongs to a pipeline
stage ends in its stage (``eng_phase_s1``). Per-slot arrays are named
``eng_slot_*``.

Sample timing
-------------

The engine counts the phase of the sample from ``tb_tick`` itself. In phase 2
of sample ``n`` it latches ``tb_sample_count``, ``tb_epoch`` and the
conditioned samples, and slot ``s`` enters stage 0 in phase ``3 + s`` (slots 5
to 7 in phases 0 to 2 of the next sample). The latch is also where a decided
command takes effect, so an event that the interface specification places on
a sample boundary happens between the last slot of one sample and the first
slot of the next. After a reset the engine latches no sample until a tick has
set its phase, because a reset of the engine alone can end anywhere in a sample.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 0
     - Read the slot's state. Apply, in this order, a due loop update (rates
       and status word), the stage fields of an update at a pilot dump, a
       commit or restart at a pilot dump, and a start on the start sample.
       Write the context fields back.
   * - 1
     - Effective secondary positions, code NCO add (carry 0 to 2 chips),
       carrier NCO low 24 bits, local-oscillator lookup and wipe-off
       products, tap window indexes.
   * - 2
     - Code generator operation. Carrier NCO high 24 bits, and the cycle
       count plus and minus one. Next positions. Code fraction written back.
   * - 3
     - Carrier cycle count, which moves up on a carry with a non-negative
       rate and down on a missing carry with a negative rate. Carrier phase
       written back.
   * - 4
     - Code generator answer: chip values of the five taps and two prompts,
       wipe-off products with their signs, epoch end, integration ends,
       ``DATA_FULL``. Capture written on an epoch sample and codeless tap on
       every sample. Cycles, positions, counts and the dump spacing count
       written back. The slot's accumulators are read, with those of a
       completed integration taken as zero.
   * - 5
     - Fourteen saturating adds, written back. Spacing compares.
   * - 6
     - Dump record, which reaches the mailbox a cycle later, and the spacing
       event.

Stage 0 holds no adder wider than 8 bits and no wide compare, and every later
stage holds at most one 32-bit add or a 6 by 5 bit multiply. The 48-bit
carrier add is split over stages 1 and 2. The accumulator add is a carry
select: the wipe-off product has 11 bits, so stage 4 prepares the upper 21
bits of each accumulator plus and minus one with their limit flags, and stage
5 adds only the low 11 bits and picks the upper part or the saturated value.

Stage 0 reads two flags per slot in place of the compares behind them. Each is
made a cycle ahead, from the values that stage 0 will see:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Flag
     - Set when
   * - ``eng_start_due_q``
     - the staged start sample equals the sample being latched. It is made at
       every latch, from the staged sample that a decided command writes in
       that cycle or else the one held.
   * - ``eng_held_ready_q``
     - the due sample of the held update is not later than the processed
       sample, by the sign of their 16-bit difference. It is made every
       cycle, from the next processed sample and an intake write.

The stage 0 slot is also a register of its own, equal to the phase minus 3.
Synthesis merges the phase registers of the eight engines into one, so a slot
decoded from it drives logic in every engine. With the 64-bit start compare in
stage 0 behind it, that path missed 450 MHz before layout at the pending flags
of the slots.

Inputs
------

The engine takes the build's ``NUM_INPUTS`` (6 or 4) as a parameter, while
``cond_i``, ``cond_q`` and ``cond_blank`` always carry ``MAX_INPUTS`` (6)
inputs. The channel's input select is three bits, ``{CFG[21], CFG[1:0]}``, so
inputs 0 to 3 keep their release 1.0 encoding and bit 2 of ``CFG`` stays the
loop profile's low bit. Stage 0 forms the select from the context that the
slot runs with after its applies, and the multiplexer in front of the stage 1
registers picks the input's I, Q and blanked flag. It is an AND-OR over the
``NUM_INPUTS`` present inputs, so in the four-input build it has four legs,
and a select of an absent input gives a blanked zero, never another input.
That case never arises, because the commands refuse it (below), and the
checker asserts that no active slot selects an absent input.

For example, ``CFG`` = 0x0020_0001 selects input 5 (bit 21 and bit 0), and
``CFG`` = 0x0000_0005 selects input 1 with loop profile 1.

Integration and dumps
---------------------

An integration ends on the epoch edge at which its count reaches its length
or its effective secondary position returns to 0. The engine finds this while
it processes the last sample of the epoch and posts the dump at once, labelled
with the next sample count, which is the dump sample. The record therefore
carries the sums up to and including the last sample, and the context of that
sample: generation, lengths, wipe, long stage, polarity, offsets, profile,
``CFG`` and ``SEC``, and the effective positions of the last epoch. The rates
are those in force on the dump sample, so an update due on the dump sample
shows its rates in the record. A stop that takes effect on the dump sample
cancels the dump, because the channel no longer exists on that sample.

For example, with ``PILOT_LEN`` = 10, ``DATA_LEN`` = 20 and a data offset of 7
on a 20-chip data secondary code, the first data dump comes after 13 epochs
with ``DATA_FULL`` clear, and later ones every 20 epochs with ``DATA_FULL``
set. The pilot dumps every 10 epochs in between restart only the taps and the
pilot prompt.

A dump that finds its mailbox still full overwrites it and pulses
``eng_mbox_overrun``, which the checker flags as an error. A mailbox read in
the same cycle as a new dump empties the mailbox first.

Each slot counts the samples since its last pilot dump in 12 bits, which
saturate above ``SYNC_SPACING_MIN``. Stage 4 adds the sample, and a pilot dump
takes the count and restarts it at 0. Stage 5 compares the count with
``DUMP_SPACING_MIN`` and ``SYNC_SPACING_MIN``, and stage 6 picks the ladder
state of the status word in the same way as the record's rates, from an update
due on the dump sample or else from the context. ``eng_spacing`` then pulses
with the mailbox write of a posted pilot dump that is not the first after a
start or restart and breaks the spacing rule of the interface specification.
A dump breaks it when the count is below ``DUMP_SPACING_MIN``, or below
``SYNC_SPACING_MIN`` while that ladder state is phase lock (1), because that
is where the loop runs its sync jobs. For example, a 1,023-chip code at one
chip per sample dumps every 1,023 samples in the short stage, which counts in
phase lock but not in pull-in, sync or locked. A start or restart apply clears
the count as well.

Codeless tap
------------

The codeless monitor follows an aiding channel through ``eng_tap_*``. Stage 4
registers the tap of every slot on every sample, whether the slot is active or
not, so the tap of slot ``s`` for sample ``n`` is valid 8 + ``s`` cycles after
the tick of sample ``n``. The fields hold the slot's state at the start of the
sample, after the applies of stage 0 and before the sample's advance, the same
moment as a measurement capture.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Meaning
   * - ``TAP_CARR_PHASE``
     - 48
     - carrier phase
   * - ``TAP_CARR_RATE``
     - 48
     - carrier rate in force
   * - ``TAP_CHIP``
     - 25
     - prompt chip
   * - ``TAP_CODE_FRAC``
     - 32
     - code phase fraction
   * - ``TAP_CODE_RATE``
     - 32
     - code rate in force, held at ``CODE_RATE_MAX`` as the code NCO uses it
   * - ``TAP_EPOCH``
     - 1
     - the sample begins a primary epoch: the channel starts on it, or the
       advance of the sample before it reached the code length
   * - ``TAP_STATE``
     - 2
     - channel state
   * - ``TAP_GEN``
     - 8
     - generation
   * - ``TAP_INPUT``
     - 3
     - input select of ``CFG``, ``{CFG[21], CFG[1:0]}``

The fields lie in this order from bit 0, at the offsets ``TAP_*_LSB`` of
``jnd_defs.vh``, in ``TAP_W`` (199) bits. A slot that is not active shows only
its state and generation, and zero elsewhere. For example, a channel that
starts at fraction 0 on a 100-chip code at exactly one chip per sample shows
``TAP_EPOCH`` on its start sample and then on every 100th sample, each time
with the prompt chip at 0.

Commands
--------

A command reads the 24 shadow words of its channel (24 cycles), reduces the
warm offsets modulo their secondary lengths (8 cycles), and waits for phase 4.
It is decided there against the channel state as of that sample, with an
armed channel whose start sample has come counted as active, and
``eng_cmd_done`` follows in phase 5. The host's ``bvalid`` is then in phase 6,
in the same sample ``m``, and the latch of sample ``m + 1`` applies the
command. A command is answered within about 50 cycles. The start lead is
checked as ``START_SAMPLE >= m + 64``.

``START``, ``COMMIT`` and ``RESTART`` are also refused when the input of the
shadow ``CFG`` is not below ``NUM_INPUTS`` (6 or 7, and 4 or 5 as well in the
four-input build). The flag is registered in the check cycle from the ``CFG``
word that the command read into its buffer, and it joins the state and lead
conditions of the decision, so the refusal takes the same path as any other.
A refused command never reaches the hold register, which is the only way a
command changes a slot, so the channel state, a pending commit or restart,
the staged context and the active context stay as they were. ``STOP`` reads
no shadow and is not checked, so a channel can be stopped whatever its
shadow names. The host answers a refusal with SLVERR, ``CMD_REFUSED`` and
``REFUSED_COUNT``, and a handoff load whose template names an absent input
ends with ``host_ho_result`` = 2 from the refused ``START``.

A start loads the code definition into the code generator at that latch and
stages the rest of the shadow per slot. A commit or restart stages the
committable part and the restart fields, and stage 0 applies them at the next
dump sample with ``PILOT_DONE``. The host sees a decided command in the
``STATE`` word at once.

Loop updates
------------

An update passes a three-stage intake. Stage 1 compares the sample count at
arrival, ``m``, with the last pilot dump sample ``d`` of the slot. The update
is due at ``d + 84`` when ``m < d + 84``, and otherwise it is late and due at
``m + 1``. Stages 1 to 3 reduce the secondary offsets modulo ``SEC_LEN``, and
stage 3 drops the update as stale if the generation differs or the channel is
not active. The intake ends in time for the first slot of sample ``m + 1``
even for an update that arrives in phase 7.

The engine keeps only the last pilot dump sample of each slot, so this needs
pilot dumps at least ``DUMP_SPACING_MIN`` samples apart, and ``eng_spacing``
flags a dump that comes closer. Every real code (1 ms epochs and more) meets
that by far. The bench cases that send updates use epochs of 84 samples or
more.

A held update is overtaken by a restart apply of its slot and then counts as
stale. A stop discards it without counting.

Measurement captures
--------------------

Stage 4 writes the capture of every slot on an epoch sample, whether the
channel is active or not. It holds the state after the applies of stage 0 and
before the sample is processed, with the prompt chip from the code generator.
The capture of sample ``n`` is complete from the tick of sample ``n + 2`` and
stays until the next epoch sample, so the measurement unit must not read it
earlier.

Verification
------------

The engine bench (``dv/bench/engine``) drives one engine with random
conditioned samples, shadow writes, commands, scripted loop updates and
epochs, and compares every dump, capture, command refusal, shadow read and
late or stale count with the reference model. In every case it also applies
the spacing rule to the pilot dumps of the model, with the model's status word
at each dump, and compares the result with the dumps that ``eng_spacing``
marked. The two spacing cases also require a number of pilot dumps between
the two limits in phase lock, where they count, and in sync, where they do
not. Where a case sets a tap window, it compares every tap of the window with
the model's state of that slot and sample, and checks that slot ``s`` comes in
phase ``s``. The bound checker
``jnd_corr_engine_chk`` asserts the slot rotation, one accumulation per active
slot and sample, the blanked-sample count, a continuous prompt chip through
every advance, one sample for all captures of an epoch, applies only on pilot
dump samples, readiness of the code at a start, no mailbox overrun, one tap
per slot read five cycles after it with only state and generation for a slot
that is not active, and a spacing event only with a posted pilot dump that is
not the first. For the inputs it asserts that an active slot's select is
``{CFG[21], CFG[1:0]}`` of its context (``a_input_select``), that no active
slot and no tap of an active slot names an absent input
(``a_active_input_present``, ``a_tap_input_present``), and that a ``START``,
``COMMIT`` or ``RESTART`` decided on a shadow ``CFG`` with an absent input is
answered refused and leaves the hold register empty
(``a_absent_input_refused``). The bench builds the engine at the case's
``NUM_INPUTS`` and drives the slices of absent inputs as blanked zeros, as the
front end does.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - What it checks
   * - ``basic``
     - eight slots at once with different codes, inputs, taps, BOC, stages
       and warm fields
   * - ``doppler_wrap``
     - Doppler sign change at a carrier NCO wrap, in both directions
   * - ``commit_pending_dump``
     - a tap commit on a long-stage channel while a dump waits in the
       mailbox, a refused shadow write, commit over commit
   * - ``new_prn``
     - a start on a new code after another, early taps zero before chip 0
   * - ``stop_zero_rate``
     - stop of a channel that never dumps and a new start, a stop on a dump
       sample (no dump), a stop with a dump waiting in the mailbox (still
       read)
   * - ``start_lead``
     - starts inside and outside the lead, refusals by state and operation
   * - ``pilot_in_data``
     - 10-epoch pilot inside 20-epoch data, ``DATA_FULL`` on whole symbols
   * - ``commit_in_data``
     - a commit one epoch into the integration applies at the pilot dump and
       restarts the data prompt, then restart and commit over restart
   * - ``warm_sec3``
     - warm start at secondary position 3 of 100 with 20-epoch integrations,
       then stage updates to the short stage and back
   * - ``updates``
     - late and stale updates, an update on a dump sample, a restart on the
       sample of a held update
   * - ``update_at_due``
     - an update that arrives in its own apply sample
   * - ``reset_traffic``
     - engine reset with channels running, a read and a shadow write in the
       first cycle after each reset, starts after it
   * - ``saturation``
     - accumulators driven to both 32-bit limits through a deposited value,
       sticky flags in the dump, a clean restart after it
   * - ``tap``
     - every tap of all eight slots over 1,510 samples, through starts, rate
       and status updates, a restart, a stop and a new start, a code rate of 0
       and one above ``CODE_RATE_MAX``, an idle and an armed slot
   * - ``spacing_short``
     - a 64-chip memory code at 1.9 chips per sample, pilot dumps 99, 100,
       200, 2,559 and 2,560 samples apart in phase lock, the 200-sample dumps
       again in sync and locked, where they no longer count, the ladder state
       set by late updates on dump samples, a restart and a new start
   * - ``spacing_long``
     - 1,023-chip codes near one chip per sample: short-stage dumps about
       1,000 samples apart that count in phase lock, the update that brings
       sync with wipe and the long stage, whose short dump in sync does not
       count, long-stage dumps at sync and locked with no event, a restart and
       a stop and start
   * - ``absent_input``
     - six inputs: ``START`` with input 6 and with 7 refused and the channel
       still idle, a start on input 5, ``COMMIT`` and ``RESTART`` with inputs
       6 and 7 refused with no pending commit or restart and the dumps still
       on the old taps and input, a commit onto input 0 taken, ``STOP`` with an
       absent input in the shadow taken, while another channel runs on input 1
   * - ``absent_input_four``
     - the same in the four-input build with inputs 4, 5, 6 and 7, the start on
       input 3
   * - ``inputs_4_5``
     - channels on inputs 4 and 5 beside channels on inputs 0 to 3, one of
       them on a memory code at word 3,000, a commit from input 2 onto input
       5 and a restart from input 3 onto input 4, with every tap of all eight
       slots compared over 1,110 samples
   * - ``stop_meets_update``
     - a stop whose channel gets an update in the last phase of the sample
       of the stop's write response, and another a sample earlier, both
       discarded by the stop without a stale count
   * - ``stop_then_update``
     - an update that arrives in the sample after the stop's write response,
       dropped and counted stale

Expected values come from the reference model, except in ``saturation``, where
the deposited accumulators must read exactly the limits. In the refusal cases
the script also states which commands must be refused and what each
``STATE`` read returns, so the case fails if the engine and the model agree on
a wrong outcome. The bench's memory-code RAM answers three cycles after the
request, as the 4,096-word RAM does, and ``basic`` places one of its memory
codes at word 4,094 so that it wraps past the end of the RAM. The tap and spacing
checks read the model's status word at each epoch edge and its input select
and code length at each capture, through a subclass of the model's channel in
the bench script. The epoch flag is worked out from the model's chip, fraction
and rate of the sample before. The bench runs under
both simulators and with a random initial state of the engine.

The SymbiYosys job ``dv/formal/engine_context.sby`` proves three properties on
one engine with the code generator and the mailbox RAM macros cut out, for any
commands, updates and mailbox reads: every slot reaches stage 0 exactly eight cycles
after its last visit with one sample latch in between, and an active slot
accumulates five cycles later (context swaps lose or duplicate no sample), and
a commit, restart or stage change applies only at the first stage 0 after the
channel posted a pilot dump (shadow contexts apply only at dump boundaries),
and no active slot selects input 6 or 7 of the six-input engine. The proof is
unbounded. After the split into modules the job passed in 7
minutes 47 seconds of processor time, run alone as ``make formal`` runs it.
With six conditioned inputs and the 12-bit memory-code address in the harness
it passed in 93 s of wall time, run alone with SymbiYosys while other jobs
shared the machine, and with the input property added in 83 s.

The shadow RAM is not cut out but read from its simulation model. With its
output left free, the input property failed on a 44-step trace in which a
``START`` checked as present applied a staged ``CFG`` that names input 6, and
registers added for the purpose showed the command sequencer and the slot's
staging register taking different values from the same shadow word, which no
circuit does. With the model in place a bounded check to depth 46 and the unbounded
proof both pass.

The engine was synthesized within the full-size top (``make synth``, one run
of this tree) at the slow corner for 450 MHz. Before layout its tightest
endpoints have +99 ps of setup slack, in the reduced offsets of the update
intake, and the start-lead check has +101 ps. No endpoint of stage 0, the code
generator, the tap or the spacing logic is among the 100 worst of the block,
which reach +131.5 ps. The carrier
cycle count plus and minus one are both registered in stage 2, and stage 3 only
selects one by the sign of the rate. The start-lead check works on a copy of
``m`` taken in the cycle before phase 4, because synthesis merges the engines'
equal sample count registers into one that drives all eight, and it compares
the high half of ``START_SAMPLE`` minus one, formed in that same cycle, with
the high half of ``m``. The engine is laid out alone, and its layout figures
are in the README (Layout).

With six inputs, the three-bit select and the absent-input refusal, the
engine synthesized alone (``make synth TOP=jnd_corr_engine``, slow corner,
450 MHz, with the code generator of this tree) has 110,882 cells and a worst
setup slack of +169.8 ps before layout, at the accumulator carry select of
stage 5. The synthesis estimate of layout leaves 13 ps, on the code NCO
advance in stage 2. The four-input engine of the tree before this feature,
synthesized the same way, gave 111,833 cells, +125.9 ps at the held update's
reduced offsets and a layout estimate of 40 ps. Neither the input multiplexer
nor the refusal flag is among the 100 worst endpoints.

Known limits
------------

* Pilot dumps must be at least ``DUMP_SPACING_MIN`` samples apart, because a
  slot keeps only its last pilot dump sample. The engine flags a closer dump
  with ``eng_spacing`` but handles its update no differently.
* The clear of the spacing count at a start or restart apply cannot be seen
  at ``eng_spacing``, because the first pilot dump after either never counts
  and restarts the count. A fault there would go unnoticed by any test.
* Only one loop update is held per slot. A second one for the same slot
  before the first applies replaces it, which the loop never does.
* A mailbox overrun is only flagged by the checker and by
  ``eng_mbox_overrun``. No test produces one.

