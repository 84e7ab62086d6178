Codeless monitor
================

The codeless monitor (``jnd_codeless``) squares 21 delays of a signal
component whose code it does not know, timed by an aiding channel on the same
satellite, and writes one record per integration into the symbol queue. What
it computes is specified in ``doc/interface.rst`` (section "Codeless
monitor"). This section explains how we built it and why it keeps up with the
sample rate. The method follows "Codeless Processing of BOC Modulated
Signals", sections III and III-A, with the aiding of section III-A.

Structure
---------

.. code-block:: text

   eng_tap_* ──> jnd_codeless_front ──sample──> jnd_codeless_bank ──dump──> jnd_codeless_loop ──> jnd_codeless_rec ──> mon_sym_*
   cond_*    ──┘  run control,                   3 x jnd_codeless_lane        sequential CORDIC        26 entries,
                  pending update <────────┐      (7 delays each)              (jnd_codeless_cordic),   alarm
                  jnd_codeless_phase:     └─ update (tau, rate, step) ──────── filters, flags
                  F, PHI, wipe-off
   unit_req_* ──> jnd_codeless_regs ──> settings, mon_rsp_*

Every part works on the sample window of eight cycles. The front end spends
one window on a sample, the bank the next one, and the loop update runs once
per integration off that path, so nothing in the per-sample path waits for it.

Front end
---------

The front end picks the aiding channel's tap from the engine that owns it and
holds it in a register. The tap of slot ``s`` for sample ``n`` arrives
``TAP_LATENCY + s`` cycles after tick ``n`` (8 to 15 cycles) and is in the
hold register two cycles later, so we take a snapshot ``TAP_LATENCY + 9``
cycles after the tick. At that point the hold register has sample ``n``'s tap
for every slot, and slot 0 of sample ``n + 1``, picked in the same cycle,
lands only after it. The conditioned samples are captured two cycles after each tick (as
the engines do) into a two-deep history, and the snapshot takes the entry of
the same sample. A fresh bit tells whether a tap came in since the last
snapshot, so a channel with no tap reads as idle.

The rest of the window is a fixed schedule of steps after the snapshot. The
decisions stay in ``jnd_codeless_front``, and the products, the phase adds and
the wipe-off are in ``jnd_codeless_phase``, which it instantiates. The phase
unit takes the snapshot registers, the decisions of step 2 and the settings
in force, and returns ``PP``, the wiped-off sample and the next sample's
``PHI``:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Step
     - Work
   * - 1
     - 16 by 4 parts (one ratio nibble each) of the products of the chip ratio with the code phase and of the carrier ratio with the aiding rate; the sample index against the restart, start and update points; tap state and generation
   * - 2
     - start, break, abort, integration end and update apply decided; header of an ending integration taken; pairs of parts added
   * - 3
     - the pairs added into 16 by 16 products; ``PHI`` of this sample starts (low half)
   * - 4 to 7
     - ``F``, ``PP`` and the scaled rate ``RS``, each 48-bit add in two 24-bit halves; local-oscillator lookup, wipe-off products and sums
   * - 0
     - ``PHI`` of the next sample finished, while the results go to the bank's input registers

A write of a run setting sets an abort point and a start point at
``m + 2``, where ``m`` is the sample count in the answer cycle. The abort
point is the first pending one and the start point the last, so a burst of
writes ends the run at the first write and starts again only after the last.
Both points are taken in step 1, and a write answered in that same cycle sets
the next abort point, so it is never lost.

A loss of lock that the loop reports before step 2 marks the integration in
progress before the sample, and one reported in step 2 itself marks the run
that goes on after the sample, which may be a new run on another channel. Step
2 decides whether the run continues or starts, so the mark is matched against
that decision rather than the run of the previous sample. An integration that
ends while a write's start point is still ahead cannot restart, but it still
passes its last sample on to the bank, so its sums dump and its record is
written.

The run settings reach a sample through three copies, because the work on one
sample spans three sample windows and overlaps its neighbours':

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Copy
     - Loaded
     - Used for
   * - pick channel
     - the cycle before slot 0 of sample ``n`` is compared
     - the tap pick of sample ``n``
   * - snapshot settings
     - step 2 of sample ``n - 1``
     - the ratios and the input select at the snapshot of ``n``
   * - settings in force
     - step 2 of sample ``n``, from the snapshot settings
     - the decisions and header, the offsets, and the bank

Each copy loads from the registers (or the one before) only for a sample that
the run in progress does not go on into: no run, a break, or the abort point
of a write. So every sample of a run, including the one that starts it, sees
one set of settings, and a run that starts on the abort point itself (a write
landing on an aiding epoch) already takes the new channel's tap there. The
pick channel of sample ``n`` is loaded before sample ``n - 1`` has been
decided. That is safe because a sample that starts a run comes at least two
samples after the last write, so both samples see the same registers. The bank can still be visiting the last sample before an abort
when the settings in force change, which touches only the integration that
the abort discards.

The monitored sample comes from the input that the aiding channel's tap
names (three bits, as in the channel's ``CFG``), or from ``AID_INPUT`` when
``OWN_INPUT`` is set. The history captures all six inputs of the
conditioned bus whatever the build, because ``jnd_front`` drives the slices
of absent inputs as blanked zeros. The select is taken at the snapshot
together with the other snapshot settings.

A select of an absent input cannot reach the snapshot. The engines refuse a
channel whose ``CFG`` names one, and ``jnd_codeless_regs`` refuses a
``MON_AID`` write with ``OWN_INPUT`` set and ``AID_INPUT`` at or above the
build's ``NUM_INPUTS``. The refused write answers SLVERR, leaves ``MON_AID``
as it was, raises no ``mon_run_write`` (so the run goes on untouched) and
increments ``MON_REFUSED_COUNT``. A write with ``OWN_INPUT`` clear is not a
select, so any ``AID_INPUT`` is accepted with it. The front end still treats
a select at or above ``NUM_INPUTS`` as a blanked sample, and the captured
sample is padded with blanked entries up to select 7, so that no read falls
outside the vectors. The checker asserts that no run ever uses such a
sample.

A loop update arrives from the loop with the run tag of its integration and
its apply sample. It is applied only if the tag still matches when that sample
is decided, so an update of a run that has since been broken or restarted is
dropped without any bookkeeping in the loop.

Delay bank
----------

The 21 delays sit in three lanes of seven (``jnd_codeless_lane``). In each
window a lane visits one delay per cycle, in cycles 0 to 6, and cycle 7 is
free. A visit is an eight-stage read-modify-write:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 0
     - phase of the delay (``PP`` plus the lane's running offset, one 32-bit add); state read
   * - 1
     - chip end (phase below the last one), subcarrier sign (12 by 6 product), dump of the old sums on an integration end; last phase and armed bit written
   * - 2
     - sign applied to the sample; chip sums shifted and clamped for the square
   * - 3
     - chip sums added and saturated, written; ``a + b`` and ``a - b``
   * - 4, 5
     - ``(a + b)(a - b)`` and ``a*b``, each as four products with the nibbles of one operand, then their sum
   * - 6, 7
     - integration sums added in 24-bit halves, saturated and written

The last write of a delay lands in the cycle before its next read, so a lane
needs no bypass. The offsets of the lanes' first delays are 10, 3 and -4
spacings, formed with shifts and one add from the spacing in force, and each
cycle subtracts one spacing. Squaring as ``(a + b)(a - b)`` costs two
multipliers per lane instead of three. The worst case, every delay ending a
chip in one sample, still takes only the seven visits, so the bank keeps up
with any chip rate below one chip per sample.

On an integration end the lanes write the old sums into the dump buffer (21
by 97 bits) in stage 1, and the bank forms the OR of ``A(x)`` over all of them
as they pass. The buffer holds until the next end, which comes at least 256
samples later.

Loop update
-----------

``jnd_codeless_loop`` starts when the last delay has been dumped. It takes the
normalization shift from the OR, then for each delay reads the buffer, shifts
both sums (one barrel shift each) and runs the sequential CORDIC, which does
one micro-rotation in three cycles (shift, low half, high half of the adds)
and is done after 49 cycles. The magnitudes feed two running sums for
``ASYM`` and the registers that the flags and the SLL need, so no table of 21
magnitudes is kept. A 22nd CORDIC
run gives the SLL angle. The filters and the three flag products share one
17 by 17 multiplier over eleven steps, each product in two cycles (four
products with the nibbles of one operand, then their sum). In the
unit bench the record's entry 0 left at most 1,217 cycles after the tick of
``n_end``, against the bound of 2,048, and the update's apply sample is
decided 2,066 cycles after that tick.

The loop settings are read once, in the cycle the update starts. The filter
state starts from 0 when the integration is the first of its run (the header's
``FIRST`` bit), so a restart needs no reset of the loop.

Record writer
-------------

``jnd_codeless_rec`` builds each entry from its index in one cycle, reading
entries 1 to 21 straight from the dump buffer, and registers it on
``mon_sym_valid``. It loads the next entry in the cycle the current one is
taken, so the 26 entries go out back to back whenever the symbol push is free.
The sequence number of a record is latched when it starts, and ``MONITOR_ALARM``
pulses in the cycle after entry 0 is taken.

The writer does not know whether the symbol FIFO keeps a record. It marks
entry 0 on ``mon_sym_first``, and the DMA decides at that entry whether the
whole record fits (see the host unit). When it does not, the DMA pulses
``dma_mon_drop`` in the next cycle and discards the other 25 entries, which the
writer still sends as usual. The pulse increments ``MON_DROP_COUNT`` in
``jnd_codeless_regs``. The sequence number, ``MON_RECORD_COUNT``, the flags in
``MON_STATUS`` and the alarm all move on as for a record that was kept, so
software sees a dropped record as a gap in the sequence numbers.

In the block
------------

``jnd_top`` instantiates the monitor in a generate block under
``CODELESS_EN``, so a build without it keeps none of its logic and reports it
absent in ``CAPS``. The monitor's answers are OR-ed into the unit register bus
without a register, because the host registers them itself. Record entries
join the DMA's symbol push in cycles in which the loop pushes no symbol
(``mon_sym_ready = !sym_valid``), and the DMA sees the loop's data whenever
the loop pushes. In the cycles in which an entry is pushed, ``jnd_top`` tells
the DMA that it is entry 0 of a monitor record (``sym_mon_start``) or a later
entry (``sym_mon_rest``).

``jnd_top`` passes its ``NUM_INPUTS`` to the monitor, and the conditioned
bus always carries six inputs.

Synthesis
---------

Synthesized alone for the slow corner at the block's port budgets (``make
synth TOP=jnd_codeless``), the monitor with six inputs has about 59,900 cells,
15,880 of them registers, and a worst setup slack of +111 ps before layout,
on the loop's ``loop_tau``. The ratio products of the phase unit follow with
+129 ps. Synthesis's own estimate of the layout leaves 13 ps on the phase
unit's ``PHI`` add, and that estimate moved between 2 and 21 ps over three
runs during this change.

Checker
-------

``jnd_codeless_chk`` asserts: every request of the window answered two cycles
later and no answer without one; entries of type ``0x43``, held while waiting,
in index order with one sequence number per record, and a record that starts
with entry 0; ``mon_sym_first`` on entry 0 alone; a refusal only in the cycle
after an entry 0 is taken, and ``MON_DROP_COUNT`` moving by one on each
refusal and on nothing else; the alarm only after an entry 0; ``MON_AID`` never holding an absent input
with ``OWN_INPUT`` set, a refused ``MON_AID`` write answered with SLVERR
without changing the register or restarting the run, and
``MON_REFUSED_COUNT`` moving by one on each refusal and on nothing else; no
sample that a run keeps or starts on taken from an absent input; exactly one tap of the aiding
channel in every sample that a run keeps, starts or breaks on (checked after
the sample's decision, so the sample on which a write abandons the run, whose
tap already comes from the new channel, is not checked); an integration end
only when the last update and record are done; one loop update per integration end, within 1,500 cycles;
and every update ahead of its apply sample.

Unit bench
----------

``dv/bench/codeless`` plays a generated signal through ``tb_codeless``: an
aiding channel whose taps follow its NCOs sample by sample, with random taps in
every other slot of all eight engines, and a monitored BOC component with a
random code at 2.5 times the aiding chip rate. ``codeless_ref.py`` is a NumPy
reference written from the specification, and ``run_codeless.py`` compares
every entry of every record, every alarm and every register answer with it.
The symbol push is busy one cycle in eight at random. The aiding channel is
channel 13 (engine 1, slot 5), or 63, 15 and 0 in the ``long``,
``aiding_events`` and ``reset`` cases, so the first and last slot and engine
are covered. The ``end_writes`` case adds channel 42 as a second aiding
channel, on the first one's code timing with its own carrier, generation and
input, and its reference follows the channel that each run started on. The
bench plays all six inputs of the conditioned bus. With ``--inputs 4`` it
builds the monitor with ``NUM_INPUTS`` = 4 and drives inputs 4 and 5 as
blanked zeros, as ``jnd_front`` does in that build. Every case reads
``MON_REFUSED_COUNT`` with the other counters. The cases are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - What it shows
   * - ``basic``
     - pull-in of the SLL and codeless PLL from 0.04 chip and 0.07 cycle, no quality flag once pulled in
   * - ``long``
     - three-epoch integrations, cosine subcarrier with six half periods, a chip shift, a carrier ratio off 1.0, a carrier offset and blanked samples
   * - ``spoof_absent``
     - the component missing raises ``ABSENT`` and the alarm on every record
   * - ``spoof_echo``
     - a copy delayed by 0.06 chip raises ``ASYMMETRY`` and not ``ABSENT``
   * - ``aiding_events``
     - the aiding channel stopped and started again, a restart with a new generation, a loss of lock (``AID_LOCK_LOST``), a run setting written mid-integration and a loop gain written without a restart
   * - ``reset``
     - reset in mid-integration, programming again, and the sequence numbers from 0
   * - ``saturation``
     - chip sums clamped before squaring raise ``SATURATED``
   * - ``end_writes``
     - every run setting written three times, so that ``m + 2`` is one sample before, on and one sample after an integration end, with ``MON_AID`` switching between two channels with the same epochs: no break is counted, only the write after the end leaves its record, and a write on or before the end restarts the run on the end sample. A last write is answered in the cycle that takes the abort of the write before it, and must still abandon the run restarted on that end sample
   * - ``record_drops``
     - the bench refuses records 0, 3, 4 and 6 as a symbol FIFO without room would. Every entry is still offered, each refusal comes in the cycle after the entry 0 was taken, ``MON_DROP_COUNT`` reads the refusals so far and the sequence numbers and ``MON_RECORD_COUNT`` go on as if the records had been kept
   * - ``own_input``
     - the component only on input 4 (input 3 with ``--inputs 4``), named by ``OWN_INPUT``, while the aiding channel's own input carries noise: the loops pull in and no record is ``ABSENT``. Before the enable, a write with ``OWN_INPUT`` clear and ``AID_INPUT`` 7 is accepted and one with ``OWN_INPUT`` set and input 7 refused. During the run every absent input (6 and 7, or 4 to 7) is written with ``OWN_INPUT`` set: each write answers SLVERR, ``MON_AID`` reads back unchanged, ``MON_REFUSED_COUNT`` counts it and the run is neither abandoned nor broken
   * - ``loss_on_start``
     - a loss of lock reported in the step-2 cycle of a run's first sample, once on a run started after the enable and once on a run moved to another channel by a ``MON_AID`` write: the new run's first integration is marked
   * - ``loss_end_write``
     - a marked integration that ends one sample before or on the ``m + 1`` of a run setting write: its record is still written with ``AID_LOCK_LOST`` and the break counted, and the new run waits for ``m + 2``
   * - ``basic_random_init``
     - ``basic`` from a random initial state
   * - ``echo_verilator``
     - ``spoof_echo`` under Verilator

The bench does not test the tap of an absent engine or reads of loop settings
written in the cycles of an update (order free).

At the top level, ``top_codeless_smoke`` aids the monitor with a tracked
channel through the real engine taps and host, and checks the register window,
the framing of every entry in the symbol ring, one record per aiding epoch and
the peak of the shape at the prompt. Its satellite sends the pilot alone: with
data and pilot of equal power in quadrature, as the other top-level cases
render them, the complex square of each chip is ``2j*d*p``, whose sign changes
from chip to chip, and the sums average to nothing. The same holds for any
other component of similar power in quadrature that shares the monitored
component's chip timing and subcarrier. A component with another subcarrier
mostly cancels in the chip sums already ("Codeless Processing of BOC Modulated
Signals", section II).
