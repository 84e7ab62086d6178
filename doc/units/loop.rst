Loop processor
==============

The loop processor (``jnd_loop``) closes the carrier and code loops of all 64
channels. Its arithmetic is specified bit for bit in ``doc/loop.rst``, and this
section explains how we built it.

Structure
---------

.. code-block:: text

   mbox_full ──> jnd_loop_sched ──issue──> jnd_loop_dp ──> upd_*, sym_*, loss, fallback
                      │                     │  │  ├─ jnd_loop_disc   (discriminators)
                      │                     │  │  │   ├─ jnd_cordic  (shared, 1 vector/cycle)
                      │ frame phase         │  │  │   └─ jnd_divider (E-L or DD normalization)
                      ▼                     │  │  ├─ jnd_loop_lock   (lock filters, C/N0)
                 loop-state RAM <───────────┘  │  ├─ jnd_loop_filter (PLL/FLL, DLL, aiding)
                 (jnd_ram_sp 64 x 768) <────┐  │  ├─ jnd_loop_ladder (ladder, histories, sync)
                                            │  │  └─ jnd_loop_wb     (update, symbol, write-back)
                                            └──┴── jnd_sync_engine ── sync_sc_* (secondary RAM)

Time is cut into frames of eight cycles. The scheduler samples the 64
mailbox flags two cycles before a frame starts, picks the first full mailbox at
or after its rotation pointer, and issues it on frame phase 0. The channel
issued last is held out of the next pick, because its flag may still read full
for a few cycles after the read. With 64 dumps on one sample the last issue
comes 511 cycles after the dumps, against the bound of 528.

The loop-state RAM has one port, and a frame uses it like this:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Frame phase
     - Use
   * - 0
     - read of the issued channel's state
   * - 4
     - write-back of the issue from 100 cycles before (100 is a multiple of 8 plus 4)
   * - 1 to 3, 5 to 7
     - host debug reads first, then sync engine reads

So issue reads and writes never meet, and the debug window answers within a
few cycles.

Datapath
--------

Issues are at least eight cycles apart, so a plain register loaded at stage
``k`` still holds the value of its issue for the eight cycles after it. Most
values live no longer than that and sit in plain registers. A value read more
than eight cycles later (the dump fields for the ladder and the write-back, the
state snapshot for the filters, the profile gains) is also written into an
eight-entry array indexed by a three-bit issue tag, and it is fetched from that
array into a plain register one cycle before it is used, so no arithmetic
starts from an array read. Eight issues can start within 64 cycles, so a value
read more than 64 cycles after its write (the dump fields and the lock filters
for the write-back, the channel number, the code gains and integrator) has a
sixteen-entry array indexed by the whole four-bit tag.

``jnd_loop_dp`` runs the issue valid and tag pipelines, captures the state word
and the dump, and derives the issue's values after the pull-in defaults in
cycle 3. Each stage after that is a module of its own, which takes the valid
and tag vectors of all 100 cycles and keeps the arrays of the values that it
alone reads: ``jnd_loop_disc`` the CORDIC feed, the products, the
discriminators and the choice between them, ``jnd_loop_lock`` and
``jnd_loop_filter`` the lock statistics and the loop filters,
``jnd_loop_ladder`` the ladder decision of cycle 43, the double-delta state of
cycle 47 and its results until cycle 99, and ``jnd_loop_wb`` the outputs of
cycle 99. A
register is named ``lp_<value>_s<k>`` when it holds the issue's value from cycle
``k`` on, and a value that a stage computes in cycle ``k`` carries the stage's
prefix and ``_s<k>``. The schedule is fixed:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - 0
     - issue, mailbox and state reads
   * - 1, 2
     - state word and dump record arrive
   * - 3
     - pull-in defaults, profile snapshot, CORDIC feed of the pilot prompt
   * - 4, 5, 6, 7, 9
     - CORDIC feeds of the early tap, the late tap, the outer early tap, the outer late tap and the cross-dot vector
   * - 5 to 26
     - 16-bit prompt, lock filters, PLL lock test, C/N0 logarithms
   * - 36 to 42
     - PLL and FLL discriminators, early-minus-late numerator and denominator
   * - 37 to 62
     - carrier filter and aiding
   * - 39 to 47
     - double-delta numerator and denominator, code-lock test, choice of discriminator, divider operands
   * - 43
     - ladder, histories, sync result, requested stage
   * - 47
     - ``DDU``, ``DN``, fallback event and status bit 7
   * - 48 to 82
     - divider
   * - 82 to 94
     - code filter, with the gains chosen in cycle 47
   * - 99
     - update, symbol, state write, sync launch, loss and fallback events registered

Every 64-bit add is split over two cycles. The gain products of the filters,
the cross and dot products and the products of the lock test take three
cycles: four 16 by 4 nibble products, their sums per byte, and the sum of the
two bytes. The 32 by 16 aiding product takes the same steps on each half of
its 32-bit operand. So no stage holds more than one 16 by 4 multiply or one
32-bit add. We cut the products and the CORDIC and divider stages this finely
because synthesis at its default goal builds ripple adders right up to the
clock, and a 32-bit add or a 16 by 8 product behind a high-fanout register
then missed the slow corner.

The update leaves 100 cycles after its issue, inside the 110-cycle bound, so
the last of 64 simultaneous updates is out about 611 cycles after the dump.
The latency is the same for both code discriminators. Had only double-delta
issues taken the longer path, an early-minus-late update could meet a
double-delta one at the filter, the update port or the state write.
A data-only dump goes through the same pipeline but writes no state and sends
no update.

The CORDIC has 33 register stages, the half-plane rotation and two per
micro-rotation (the low 16 bits of the three sums with their carries, then the
high 16 bits), and takes one vector per cycle. The divider resolves one
quotient bit every two cycles with a 33-bit compare-subtract split the same
way, in 34 stages. The datapath counts both latencies itself.

Double-delta discriminator
--------------------------

The two outer magnitudes come from the same CORDIC, which is free in cycles 6
and 7 of every frame. One register pair takes the outer early accumulator in
cycle 5 and the outer late one in cycle 6, so the CORDIC input multiplexer
grows by one input. The outer vectors are measured on every issue, whatever
``DD_EN`` says, and their magnitudes arrive in cycles 39 and 40.

From the quarter magnitudes ``a`` to ``d`` we form ``b - a`` and ``b + a`` in
cycle 39, ``d - c`` and ``d + c`` in cycle 41, and in cycle 42 the numerator,
the denominator (both as split 32-bit adds) and ``|d - c|``. The code-lock
product ``CL_THR * (d + c)`` is 8 by 30 bits. We take it in the usual way:
four 16 by 4 nibble products of the low 16 and high 14 bits of the sum in
cycle 42, their sums per half in 43, and the 38-bit product in 44 as a 22-bit
add on the upper bits. In cycle 45 the scaled ``|d - c| << 8`` is compared
with it in two 19-bit halves, and cycle 46 combines the halves with the three
gates known since the issue (``DD_EN``, ladder locked, ``DN >= DD_COUNT``) into
the choice. Cycle 47 loads the divider operands, early-minus-late or
double-delta, and the divider starts in cycle 48. The divider itself is
unchanged. The triangle inequality keeps ``|numDD| <= denDD`` for every
input, and the bound checker asserts the divider's rule on every operand pair
that it takes.

The filter keeps the DLL words of both discriminators from cycle 4 and picks
one pair of gains in cycle 47, which goes to an eight-entry array until the
code filter reads it in cycle 82. This made the profile array of the filter
eight entries deep again, since no other profile field is read after cycle 55.

The ladder reads ``L'`` of cycle 43 and the choice in cycle 47, and works out
``DDU'``, ``DN'``, the fallback event and status bit 7 there. Bit 7 replaces
the one of cycle 43 when the update is assembled. The fallback event leaves
with the update in cycle 100 on ``loop_dd_fallback`` and
``loop_dd_fallback_ch``, in the same way as the loss-of-lock event, and only
for pilot dumps.

``DDU`` and ``DN`` need nine bits of loop state. The top nine bits of state
word 7 were spare (``SEED`` takes [15:0] and the job's ``OFFd`` [22:16]), so
``DDU`` is bit 247 of the state word and ``DN`` bits 255 to 248. The RAM stays
768 bits wide. The debug window masks these bits out of word 7, which reads as
in release 1.0, and shows them in word 25.

Note that the quotient can only saturate on double-delta when
``|numDD| = denDD``, which needs ``a = d = 0`` or ``b = c = 0``. One outer
magnitude is then zero, so ``|d - c| = d + c`` and the code-lock test is false
for every ``CL_THR`` below 256. A saturating double-delta quotient therefore
never reaches the divider, and the checker covers that case where the ratio is
formed, in cycle 43.

Tag arrays after the longer pipeline
------------------------------------

A value in an eight-entry array survives 64 cycles, and in a sixteen-entry
array 128 cycles, because eight (or sixteen) later issues need that long to
come round to the same tag. With the write-back now in cycle 99, the longest
holds are these:

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 28

   * - Values
     - Written
     - Read
     - Entries
     - Hold (cycles)
   * - channel number
     - 0
     - 99
     - 16
     - 99
   * - dump fields of the write-back, ladder fields of the update
     - 4
     - 98
     - 16
     - 94
   * - code integrator ``C``
     - 4
     - 86
     - 16
     - 82
   * - lock filters ``LD``, ``LP``, ``CA``, ``CW``
     - 12
     - 98
     - 16
     - 86
   * - profile words 0 to 7 and 14, 15 of the filter
     - 4
     - 55 (47 for the DLL gains)
     - 8
     - 51
   * - double-delta gates
     - 5
     - 45
     - 8
     - 40
   * - ``DDU``, ``DN`` at the issue
     - 4
     - 46
     - 8
     - 42
   * - ladder results, ``DDU'``, ``DN'``, fallback, bit 7
     - 44, 48
     - 98
     - 8
     - 54, 50
   * - chosen DLL gains
     - 48
     - 82
     - 8
     - 34
   * - carrier filter results
     - 49 to 53
     - 98
     - 8
     - 49 at most
   * - aiding seed
     - 4
     - 52
     - 8
     - 48
   * - aiding term
     - 62
     - 90
     - 8
     - 28
   * - updated ``C``
     - 89
     - 98
     - 8
     - 9

Every other array of the loop holds its value for fewer than 40 cycles, as in
release 1.0.

Sync engine
-----------

A channel in phase lock with a full history raises a job bit. The engine takes
jobs in rotating order, one at a time. It reads the channel's state word in a
spare RAM cycle, reads the two secondary-code words, fills a 128-chip replica
and a one-hot bit mask two chips per cycle, and then evaluates one rotation
per cycle: the pilot correlation as a popcount of the history XOR the replica,
and the bit transitions as a popcount of transitions AND mask. The best
rotation is turned into an offset by a nine-step restoring modulo. A job takes
about 250 cycles, and the result waits in a per-channel table until the next
pilot dump of that channel reads it. A clear at every pilot dump discards a
result that was not used, and marks a job still running so that its result is
dropped.

Verification
------------

The loop bench (``dv/bench/loop``) drives ``jnd_loop`` through a command
stream and checks every update, symbol, loss event and debug word bit for bit
against the model's loop (``jndmodel.loop``), which was written from
``doc/loop.rst`` without the RTL. The bound checker
``jnd_loop_chk.sv`` watches the issue rules, the update latency (exactly 100
cycles, for the issued channel) and the RAM port in every run, and
``dv/formal/loop_scheduler.sby`` proves the scheduler at four channels.

For double-delta the checker asserts the divider's rule ``|num| <= den`` on
every operand pair that enters the divider and on every double-delta pair as
it is formed, that ``DDU`` is only ever written in the locked state, that status
bit 7 agrees with the ladder state and ``DDU'`` of the same update, and that a
fallback event comes with its own update. It reaches the datapath signals by
hierarchical name, so the bench's own bind of the checker gets these checks
without new ports. Its cover points are: double-delta chosen,
early-minus-late chosen with ``DD_EN`` set for each of the three reasons
(ladder not locked, ``DN < DD_COUNT``, code-lock test false), ``denDD = 0``,
``|numDD| = denDD``, ``d + c = 0``, a fallback event, and a fallback in the
same update as a loss of lock.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``loop_sched``
     - 64 dumps on one sample, three rounds, then a reset with a round in flight and dumps in the first cycle after it. Each channel issued exactly once, last issue within 528 cycles, every update within 110 cycles, debug window words, updates bit-exact.
   * - ``loop_sched_rand``
     - the same from a random two-state start of ``jnd_loop``
   * - ``loop_sync``
     - secondary sync on 4, 20, 100 and 128-chip codes (offset, polarity, wipe and long stage requested, then locked) and bit sync on 20-epoch bits with a 128-chip pilot code that wraps during the history
   * - ``loop_cases``
     - half-cycle lock before sync (polarity 1, no carrier step at wipe-on), loss of lock (pull-in, short stage and wipe off requested, one event), symbols only on full data dumps while locked, no update from a data-only dump
   * - ``loop_jitter``
     - PLL jitter at 45 dB-Hz, 10 Hz and 1 ms over 2,000 updates on eight seeds, in lockstep with the rates the RTL sends back
   * - ``loop_dd_rand``
     - random dumps on 16 channels over eight random double-delta profiles (outer taps equal to the inner ones, on the centre tap and swapped among them, random ``CL_THR``, ``DD_COUNT`` and gains, warm starts into locked), every update, symbol, loss and fallback event and debug words 13, 24 and 25 bit-exact; dumps are drawn so that ``denDD = 0``, ``|numDD| = denDD`` and both sides of the code-lock edge occur
   * - ``loop_dd_mixed``
     - 64 coincident dumps per round over five rounds on two double-delta and two early-minus-late profiles, every update bit-exact and exactly 100 cycles after its issue, issues eight cycles apart, last update within 628 cycles of the dumps
   * - ``loop_dd_bandwidth``
     - closed-loop noise bandwidth of a second-order DLL on double-delta, designed for 1 Hz from the model's slope at 12/64 and 24/64 chip, measured from the step response against twin channels with the same noise; within 10% of the design value
   * - ``loop_dd_envelope``
     - multipath bias closed loop, in lockstep with the rates the RTL sends back, reflection at half amplitude at 0.25, 0.75 and 1.25 chip, in phase and anti-phase, on both discriminators, against the model's envelope within 0.012 chip (double-delta) and 0.008 chip (early-minus-late)
   * - ``loop_prof_race``
     - one profile word (tap selection, DLL gain, PLL gain) rewritten at each of the cycles 0 to 23 after a dump and written back once the update is out, one channel for each cycle: every update equals the model's with the old word or with the new one, writes up to some cycle give the new word's update and all later ones the old word's
   * - ``loop_dd_envelope_sweep``
     - the same at every delay from 0 to 1.5 chip in 1/16-chip steps (``make figures``)
   * - ``loop_e6_sync``
     - two E6-structured channels (5,115-chip memory codes at 1 ms epochs, one pilot placed across the end of the 4,096-word code RAM) with 100-chip secondary codes and data bits of random values of the bench's own, dumps computed closed loop by the model's engine from the rates the RTL sends back, 800 cycles apart: pilot lock, sync on the first full history at the true offsets with both polarities, wipe-on and the long stage, then locked, with all 337 updates, 186 symbols and debug words 13 and 24 bit-exact. The channels start with 1.0 and -0.8 Hz of frequency error, so pull-in from an acquisition's error is not covered here

The jitter bound is ``(σd/Gd)·sqrt(2·Beq·Tc)``. ``Gd`` is measured open loop
on the bit-exact discriminator at the test C/N0, ``σd`` from the
discriminator outputs of the run itself, and ``2·Beq·Tc`` is the summed squared
response of the loop as built (its gains, the 84-sample apply delay inside the
integration and the integrate-and-dump averaging), 0.0202 for the 10 Hz
profile. Results of the last run:

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Seed
     - σφ (cycles)
     - σd (cycles)
     - bound (cycles)
     - ratio
   * - 11
     - 0.002823
     - 0.020472
     - 0.002890
     - 0.977
   * - 23
     - 0.002947
     - 0.020553
     - 0.002902
     - 1.015
   * - 37
     - 0.003146
     - 0.020321
     - 0.002869
     - 1.097
   * - 41
     - 0.002775
     - 0.020778
     - 0.002933
     - 0.946
   * - 53
     - 0.003030
     - 0.020390
     - 0.002879
     - 1.053
   * - 67
     - 0.003276
     - 0.021197
     - 0.002993
     - 1.095
   * - 79
     - 0.003208
     - 0.020186
     - 0.002850
     - 1.126
   * - 97
     - 0.003007
     - 0.021091
     - 0.002978
     - 1.010

The aggregate ratio is 1.041, inside the 15% of the target. The C/N0 readings at
the end of the runs were 43.5 to 46.0 dB-Hz for 45 dB-Hz.

Synthesis and layout
--------------------

``jnd_loop`` was synthesized alone with the project's synthesis script at its
default goal, at the ASAP7 slow corner against the 2.22 ns clock of
``syn/constraints.sdc``, with the loop-state RAM as three 64 x 256 macros
(``make synth TOP=jnd_loop``). With double-delta in, the run gives 163,400
cells (44,050 flops) and 29,250 square microns, and a worst setup slack of
7 ps on the cross and dot nibble products of cycle 5, which double-delta does
not touch. The same run's estimate of wires, clock tree and port buffers
leaves 21 ps. The first run with double-delta had the denominator's plain
32-bit add of cycle 42 at 73 ps, behind the fanout of ``d + c`` into the
code-lock products, so we split it and the numerator into carry-selected
halves, after which every double-delta path has more than 180 ps. The slack of
the nibble products moved from 57 ps to 7 ps between those two runs with no
change to their logic, which shows the spread between runs.

The layout of the unit (``make pnr PNR_TOP=jnd_loop``, ``make lec
PNR_TOP=jnd_loop``, ``make pnr_report``) gave, on the extracted parasitics of
the routed design:

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 12 12 12 12 14

   * - Cells
     - Area (um2)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Unrouted nets, DRC
     - Equivalence
   * - 195,618
     - 31,870
     - +75.3
     - +43.8
     - +479.4
     - +5.3
     - 0, 0
     - pass

The worst routed setup path is the profile read-back from ``prof_addr`` to
``prof_rdata``, a port-to-port path timed against the port budgets, and not a
datapath stage. The layout took 892 s and the equivalence check 137 s, with
other layouts sharing the machine.

Known limits
------------

* The sync result is ready at the next pilot dump only if pilot dumps of a
  channel are at least 2,560 samples apart, which every code in use gives. The
  bench spaces its back-to-back dumps by the job time for that reason. With
  closer dumps the jobs of many channels can be late at every dump, so those
  channels stay in phase lock. The engine counts each such dump in phase lock
  in ``SPACING_COUNT``.
* About 44,000 of the cells are flops: the tag arrays of the issues in
  flight (some with sixteen entries since the latency grew past 64 cycles), the
  two history copies, the profile registers, the sync result table and the
  half-way registers of the CORDIC and the divider. Keeping the histories and
  the filter state in the RAM word alone would remove most of the tag arrays.
* The 7 ps of synthesis slack (21 ps by the layout estimate, 75 ps routed) is
  small against the spread between runs, so a later change elsewhere in the
  block can move a loop path over the edge again.
* A saturating double-delta quotient cannot reach the divider (see
  Double-delta discriminator), so the divider's clamp is only ever exercised
  by early-minus-late operands.
