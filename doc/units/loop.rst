Loop processor
==============

The loop processor (``jnd_loop``) closes the carrier and code loops of all 64
channels. Its arithmetic is specified bit for bit in ``doc/loop.rst``, and this
section explains how we built it.

Structure
---------

.. code-block:: text

   mbox_full ──> jnd_loop_sched ──issue──> jnd_loop_dp ──> upd_*, sym_*, loss
                      │                     │  │  ├─ jnd_loop_disc   (discriminators)
                      │                     │  │  │   ├─ jnd_cordic  (shared, 1 vector/cycle)
                      │ frame phase         │  │  │   └─ jnd_divider (E-L normalization)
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
     - write-back of the issue from 92 cycles before (92 is a multiple of 8 plus 4)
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
and tag vectors of all 92 cycles and keeps the arrays of the values that it
alone reads: ``jnd_loop_disc`` the CORDIC feed, the products and the
discriminators, ``jnd_loop_lock`` and ``jnd_loop_filter`` the lock statistics
and the loop filters, ``jnd_loop_ladder`` the ladder decision of cycle 43 and
its results until cycle 91, and ``jnd_loop_wb`` the outputs of cycle 91. A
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
   * - 4, 5, 9
     - CORDIC feeds of the early tap, the late tap and the cross-dot vector
   * - 5 to 26
     - 16-bit prompt, lock filters, PLL lock test, C/N0 logarithms
   * - 36 to 42
     - PLL and FLL discriminators, early-minus-late numerator and denominator
   * - 37 to 62
     - carrier filter and aiding
   * - 40 to 74
     - divider
   * - 43
     - ladder, histories, sync result, requested stage
   * - 74 to 86
     - code filter
   * - 91
     - update, symbol, state write, sync launch and loss event registered

Every 64-bit add is split over two cycles. The gain products of the filters,
the cross and dot products and the products of the lock test take three
cycles: four 16 by 4 nibble products, their sums per byte, and the sum of the
two bytes. The 32 by 16 aiding product takes the same steps on each half of
its 32-bit operand. So no stage holds more than one 16 by 4 multiply or one
32-bit add. We cut the products and the CORDIC and divider stages this finely
because synthesis at its default goal builds ripple adders right up to the
clock, and a 32-bit add or a 16 by 8 product behind a high-fanout register
then missed the slow corner.

The update leaves 92 cycles after its issue, inside the 110-cycle bound, so
the last of 64 simultaneous updates is out about 604 cycles after the dump.
A data-only dump goes through the same pipeline but writes no state and sends
no update.

The CORDIC has 33 register stages, the half-plane rotation and two per
micro-rotation (the low 16 bits of the three sums with their carries, then the
high 16 bits), and takes one vector per cycle. The divider resolves one
quotient bit every two cycles with a 33-bit compare-subtract split the same
way, in 34 stages. The datapath counts both latencies itself.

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
``jnd_loop_chk.sv`` watches the issue rules, the update latency and the RAM
port in every run, and ``dv/formal/loop_scheduler.sby`` proves the scheduler at
four channels.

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

Synthesis
---------

``jnd_loop`` was synthesized alone with the project's synthesis script at its
default goal, at the ASAP7 slow corner against the 2.22 ns clock of
``syn/constraints.sdc``, with the loop-state RAM as three 64 x 256 macros
(``make synth TOP=jnd_loop``). After the datapath was split into its stage
modules, the worst setup slack is 46 ps, at 160,000 cells (43,600 flops) and
28,800 square microns, on the cross and dot nibble products of cycle 5. The
same run's estimate of wires, clock tree and port buffers leaves 5 ps. Before
the split the run gave 60 ps at 160,200 cells. Before the CORDIC, the divider
and the products were cut as described above, it missed by 47 ps at 129,400
cells, and each fix moved the worst path to the next long add or product. The
slack is that of the timing report, which counts high-fanout nets without
buffers, and no layout has been run.

Known limits
------------

* The sync result is ready at the next pilot dump only if pilot dumps of a
  channel are at least 2,560 samples apart, which every code in use gives. The
  bench spaces its back-to-back dumps by the job time for that reason.
* About 43,600 of the cells are flops: the tag arrays of the issues in
  flight (some with sixteen entries since the latency grew to 92 cycles), the
  two history copies, the profile registers, the sync result table and the
  half-way registers of the CORDIC and the divider. Keeping the histories and
  the filter state in the RAM word alone would remove most of the tag arrays.
* The 46 ps of slack (5 ps by the layout estimate) is small against the
  spread between runs, so a later change elsewhere in the block can move a loop
  path over the edge again.
