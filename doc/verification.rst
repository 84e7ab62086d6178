Jundiai-GNSS verification
=========================

We verify the block at two levels. The hardest units (code generator, engine,
loop, host and DMA, the front-end units, FFT, acquisition engine and codeless
monitor) have benches of their own under ``dv/bench``. The whole block runs
in one directed SystemVerilog testbench, ``dv/tb/tb_top.sv``, which plays
front-end sample files through a behavioral front end, answers the AXI4 master
with a memory model and drives the AXI4-Lite slave from a host program. After
the run, two checkers read what the testbench logged: our own case checks
(``dv/tb/check_case.py``), which take their expected values from the stimulus
and the interface specification, and the comparison with the Python NumPy
reference model (``python3 -m jndmodel.check``), which replays the same
stimulus and host log and compares every record in memory field by field.
Cases that name the ``dumps`` check also compare every dump that the loop
received with the model, bit for bit. Neither checker reads a value from the
design to decide what is right.

Top-level testbench
-------------------

``dv/tb/run_case.sh NAME [SEED]`` builds the case from
``dv/tests/cases/NAME.py`` into ``$BUILD/cases/NAME``, simulates through
``tools/sim.sh`` with the RTL of ``$RTL_DIR`` (default ``rtl``), the macro
models and the bound checkers, and then runs the case's checks. It exits 0
only if the simulation prints ``TEST PASSED`` and every check passes. Cases
differ only in their files, so every case of one build variant shares one
compiled bench.

.. csv-table::
   :header: "Part", "What it does"
   :widths: 22 78

   "``tb_top.sv``","Clock (2.222 ns), cycle counts, the DUT, interrupt and PPS logs, the cycle watchdog and the end of the run"
   "``tb_fe.sv``","Four front-end inputs strobing at their phases, missing and double strobes, random junk on the sample pins outside strobes, and the asynchronous time-mark pin"
   "``tb_axi_mem.sv``","AXI4 write memory with programmable latency, random AW, W and B stalls, error responses on chosen beats, up to eight bursts outstanding, and its own protocol checks"
   "``tb_axil_host.sv``","Runs ``host.txt``, owns ``rst_n``, checks every response and the slave's protocol, logs every access"
   "``tbcase.py``, ``gen_case.py``","Case builder used by the case definitions, and the generator"
   "``check_case.py``","Checks of the logs against the case's ``checks.json``"

Reset and timing
~~~~~~~~~~~~~~~~

A run begins with 16 power-up cycles with ``rst_n`` high before it falls.
Verilator applies an asynchronous reset only on an edge of the reset or the
clock, so a synchronizer that started low would otherwise give the flops
behind it no reset edge. The bound checkers are switched off
(``$assertoff``) until ``rst_n`` first falls, and the cycle counts, the memory
model and the bench's own checks start at the same moment. Every test has the
cycle watchdog (``watchdog``, by default twice the run length plus 20,000
cycles), and a time-out is a failure. Outputs are driven and sampled at the
falling clock edge, with 100 ps for combinational answers to settle, so the
same bench gives the same result in both simulators. Random choices (stalls,
handshake skew, junk samples) come from an xorshift generator seeded by the
case, never from ``randomize()``.

The bench counts cycles from the reset release as the interface
specification's sample timing defines them. Edge 0 is the first rising edge
that samples ``rst_n`` high, cycle ``c`` starts at edge ``c + 1``, and the
sample count in cycle ``c`` is ``floor(c/8)``. A second count, the front-end
timeline, starts at the first release and runs on through later resets, so a
reset that ends at another point of the eight-cycle period moves every input's
phase, as a real front end would. Input ``k`` with phase ``p`` strobes when
the timeline reads ``8j + p`` and carries line ``j`` of ``fe<k>.txt``. A
double strobe puts the extra strobe at phase ``p XOR 4`` of the same period,
with the first pair of the line on the earlier strobe.

Protocol checks of the bench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the bench's own and do not rely on the bound checkers.

* While ``rst_n`` is low and in cycle -1, ``awready``, ``wready``,
  ``arready``, ``bvalid`` and ``rvalid`` of the slave and ``awvalid`` and
  ``wvalid`` of the master are low.
* An access started in cycle 0 after any reset has its address (and data)
  accepted in cycle 0.
* A write response comes at least one cycle after both address and data were
  accepted, and a read response after the address, each within 300 cycles.
  ``bvalid`` and ``rvalid`` hold with their data until taken and never come
  unasked.
* The master's ``awid``, ``awsize``, ``awburst``, ``awcache``, ``awprot`` and
  ``wstrb`` are the fixed values of the specification. Bursts have at most 16
  beats, start 8-byte aligned and do not cross 4 KB, ``wlast`` marks the last
  beat exactly, and address and data hold until accepted.
* Handshake and data signals are known after reset, and so are ``irq`` and
  ``pps``.

Case files
~~~~~~~~~~

The model reads the same files. All are plain text with one item a line.

.. csv-table::
   :header: "File", "Lines"
   :widths: 18 82

   "``fe0.txt`` .. ``fe3.txt``","``N i q``, ``M 0 0`` or ``D i q i2 q2`` per front-end period, from period 0"
   "``params.txt``","``phase0`` .. ``phase3``, ``samples`` (run length on the front-end timeline), ``axi_latency``, ``axi_aw_stall``, ``axi_w_stall``, ``axi_b_stall`` (percent), ``axi_error_at`` (beat numbers from the start of the run), ``seed``, and optionally ``time_mark`` (rising edges in fractional cycles of the front-end timeline), ``time_mark_width``, ``time_mark_release`` (triples of reset period, rising edge in fractional cycles of that period's own count from -1 on, and width), ``time_mark_reset`` (triples of reset, counted from 0 for the first, cycles after ``rst_n`` falls, and the cycle of the following period in which the mark falls), ``reset_cycles``, ``host_skew``, ``watchdog``, ``drain``, ``stop_after_host`` (end the run with the host program), and for the model ``codeless`` (0 for a build without the monitor) and ``num_engines``"
   "``sim.json``","``build`` (the file list ``rtl/jnd_<build>.f``, default ``default``), ``engines`` (a smaller ``NUM_ENGINES`` for a long run), ``two_state`` (random initial state) and ``seed``"
   "``host.txt``","``W addr data [strb]``, ``WE addr data [strb]``, ``R addr expected mask``, ``RE addr``, ``RV addr``, ``WAIT sample``, ``RESET cycles [at_cycle]``, ``WV addr data`` (either answer, judged by the model), ``WR waddr wdata raddr expected mask`` (a write and a read offered together), ``WAITIRQ line sample`` (wait for ``irq[line]``, failing at the sample given), ``POLL addr expected mask sample`` (read until the value under the mask is the one given, failing at the sample given), ``END``, all numbers but samples and cycles in hex"
   "``host_log.txt``","``cmd addr data resp cycle sample [strb]`` per access, with the cycle in which ``bvalid`` or ``rvalid`` first rose and ``resp`` one of OKAY, SLVERR, DECERR, LOST (cut by a reset). A ``WV`` is logged as ``W`` or ``WE`` by its answer, a ``WR`` as a ``W`` and an ``R`` line, and every read of a ``POLL`` as an ``RP`` line, which the model does not judge. ``RESET 0000 cycles - cycle sample`` where ``rst_n`` fell, and ``RELEASE 0000 offset - 0 0`` giving the front-end cycle of the new cycle 0"
   "``axi_writes.txt``, ``axi_times.txt``","``awaddr bresp beat...`` per burst in response order, and ``awaddr awlen bresp aw_cycle last_beat_cycle b_cycle`` per burst, with ``# reset`` at every reset and ``# reset drops ...`` when a reset cut bursts in flight"
   "``irq_log.txt``, ``pps_log.txt``, ``run_end.txt``","``cycle value`` in cycle 0 after each reset and at every change, and the front-end cycle at which the run ended"

``RESET cycles at_cycle`` lowers ``rst_n`` during cycle ``at_cycle`` while the
host program goes on, so a reset can hit an access in flight. ``WAIT s``
directly followed by ``RESET n`` puts the new cycle 0 at front-end cycle
``8s + 3 + n``, which cases use to align a restart with the signal.

Decisions taken in the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface specification leaves these points open, so the testbench and
the model follow the choice below.

* The channel field of a measurement record holds the channel number for idle
  channels too, so an idle record is ``{0, ch << 56, 0, 0}`` after reset.
* ``INT_ENABLE`` reads back only the defined status bits.
* Whether a double strobe raises the phase-change event is left open, so no
  test checks that event around a double.
* The memory model is ready from cycle 0 after a reset, and the check is that
  the master stays quiet in reset.
* ``CAPS`` bits 4 to 9 report the units the build contains, so a unit enabled
  by its parameter but not built reads 0.
* A write to a plain RW register with ``wstrb`` of 0 answers OKAY and changes
  nothing, and a read offered with a write answers no earlier than the write.
* The model allows a flushed acquisition request's record 200 cycles after the
  record before it, so a flushed record missing at the end of a reset period
  is a fault only when the request in progress could have ended well before.
* A queue that was never enabled collects records in its FIFO as a stopped
  one does, so the model drops symbols past the 64th there too.

Unit benches
------------

Each unit document describes its bench and what every case checks. The benches
take their expected values from the model or from an independent
implementation (galois for the LFSRs, NumPy's FFT for transforms and
surfaces). The library benches drive the single-port and two-port RAM wrappers
over flop and tiled macro shapes against a reference array, run both
synchronizers, and check that every unsupported shape stops elaboration with
the wrapper's own message.

====================================  ==============================================================  ============================
Bench                                 Tests                                                           Described in
====================================  ==============================================================  ============================
Library wrappers                      ``lib_ram_sp_*``, ``lib_ram_1r1w_*``, ``lib_sync_s1``,          this section
                                      ``lib_shape_errors``
Model self-test                       ``model_selftest`` (pytest of ``dv/model/tests``)               ``doc/units/model.rst``
Loop                                  ``loop_*``                                                      ``doc/units/loop.rst``
Time base, conditioning, measurement  ``front_timebase_*``, ``front_cond_*``, ``front_meas_*``        ``doc/units/front.rst``
Blanker and notch                     ``front_blanker_*``, ``front_notch_*``                          ``doc/units/front.rst``
Engine                                ``engine_*``                                                    ``doc/units/engine.rst``
Code generator                        ``codegen_*``                                                   ``doc/units/code.rst``
Host interface and DMA                ``host_dma_*``, ``host_regs_*``, ``host_ram_idle_e8_s1``        ``doc/units/host.rst``
Codeless monitor                      ``codeless_*``                                                  ``doc/units/codeless.rst``
FFT and acquisition engine            ``fft_*``, ``acq_unit_*``                                       ``doc/units/acq.rst``
====================================  ==============================================================  ============================

Where each test runs
--------------------

Every test runs in the default simulator (``tools/README.rst`` names it) with
the bound checkers, unless ``SIM=verilator`` is set. Verilator runs the same
benches through ``tools/sim.sh``, and it is the only simulator that counts
line and branch coverage. It is two-state and starts every flop, memory and
testbench variable from random values drawn from the run's seed, so a case's
``two_state`` makes no difference there, and the checks for unknown values
(``$isunknown``) can fail only in the default simulator. A ``$error`` stops a
Verilator run at once, while the default simulator counts the errors and fails
the run at its end. The whole block's C++ is split into small functions and
compiled at ``-O0``, but for the code that runs every cycle, which gets
``-O1``.

.. csv-table::
   :header: "Target", "Tests"
   :widths: 22 78

   "``make test``","Every line of ``dv/tests.list`` but those tagged ``figures``, in the default simulator, with the ten copies whose names end in ``_verilator`` under Verilator. With ``LEAVE_COVERED=1``, as in CI, only the tests that the coverage pass does not run under Verilator, the random-start tests and those tagged ``four_state``."
   "``make coverage``","Every test that ``COVERAGE_FILTER`` picks but those tagged ``figures``, under Verilator with assertions and coverage on, as ``NAME_coverage``. A copy that only sets ``SIM=verilator`` on another picked test runs as that test."
   "``make figures``","The tests of ``FIGURE_TESTS`` in the default simulator, those tagged ``figures`` among them, with their figures printed."
   "``make formal``, ``make mutants``","The SymbiYosys jobs of ``dv/formal``, and each mutant row's test on a changed copy of the RTL."

A line of ``dv/tests.list`` may end in ``| tags=NAME``. A test tagged
``figures`` runs in ``make figures`` alone, and one tagged ``four_state``
stays in CI's default-simulator run although the coverage pass runs it too.

In CI most tests run once, in one simulator. ``.ci/run`` runs ``make test``
with ``LEAVE_COVERED=1``, and ``dv/run_tests.py`` then works out the coverage
pass's list from ``COVERAGE_FILTER`` and leaves out every test on it, so
that those run only under Verilator, with assertions on, in the coverage
pass. Three kinds of test stay in the default simulator:

* The random-start tests. A test counts as one when its command passes
  ``--two-state`` or sets ``TWO_STATE`` or ``RANDOM_INIT``, when the recipe of
  its make target passes ``--two-state``, or when its top-level case
  definition sets ``two_state``. These also run in the coverage pass.
* The tests tagged ``four_state``: ``top_reg_smoke``, ``top_e5b_track``,
  ``top_64ch_epoch`` and ``top_acq_handoff``. Verilator is two-state, so the
  unknown-value assertions of the checkers and the testbench (AXI write data
  and strobes, AXI-Lite read data, the front-end chain, acquisition results
  and handoff words) can fail only in the default simulator, which starts
  every flop and RAM word at X. These four cases take every unit from
  power-up to the ports, and the first three are the cases that the list
  already runs in both simulators. They also run in the coverage pass.
* The tests that the coverage pass leaves out: ``model_selftest``,
  ``lib_shape_errors``, ``front_cond_first_window``, whose 2^27 cycles took
  124 s under Verilator without coverage, over its limit of 120 s, and
  ``fft_checker_probe``, which breaks the FFT's port rules on purpose.

Eight of the ``_verilator`` copies (``engine_basic_verilator``,
``codeless_echo_verilator``, the three ``fft_*_verilator`` and
``top_reg_smoke_verilator``, ``top_e5b_track_verilator`` and
``top_64ch_epoch_verilator``) repeat a test of the list, so CI runs them as
that test's coverage run. ``front_blanker_verilator`` and
``front_notch_verilator`` use seeds of their own and run in the coverage pass
under their own names.

.. csv-table::
   :header: "Where in CI", "Tests"
   :widths: 28 72

   "Default simulator and Verilator","The 18 random-start tests (``*_random_init``, ``*_random_start``, ``*_random`` of the front-end benches, ``loop_sched_rand``, ``codegen_start_reload_x``) and the four ``four_state`` cases"
   "Default simulator only","``model_selftest``, ``lib_shape_errors``, ``front_cond_first_window``, ``fft_checker_probe``"
   "Verilator only, in the coverage pass","Every other test, the ``_verilator`` copies included"
   "Not in CI, ``make figures`` only","``top_dme_snr``, ``top_dump_nco_dd``, ``loop_dd_envelope_sweep``"

The last line of ``.ci/run`` counts every test once. ``dv/run_tests.py
--tally`` gives a test that ran in both simulators the worse verdict of its
two runs, gives a copy the verdict of the run it stands for, and fails a test
that lacks a run in either place where it should have one. The coverage pass's other checks (totals, cover
points and exclusions) are counted apart from its runs.

``top_dme_snr`` measures the stated SNR target over the stated 10 ms and is
tagged ``figures``, because its 10 ms of signal did not end within its 900 s
limit under coverage and took 456 s in the default simulator.
``top_dme_snr_2ms`` runs the same channels, pulse statistics, blanker
settings and SNR rule over 20 epochs in ``make test`` and in the coverage
pass. The 10 ms case also checks two tones in the two sections of one notch
from estimates of 0, so in CI two tones are checked at the top level by
``top_notch_two_tones``, whose sections start near their tones (at +1 and -1
MHz) to converge within 1.8 ms, and by the notch bench
(``front_notch_tones``).

``top_acq_max_segments`` has the default wall-clock limit of 900 s. Its
coverage run took 570 s in the release's CI run and reached its earlier limit
of 600 s in a run beside layout jobs on the same machine, with no error in
its log when it was stopped. The limit bounds the time of CI and is not a check of the
design, which the case's own cycle watchdog does.

``.ci/run`` starts the coverage pass first, because it is the longest step.
Its build steps go two at a time with half the cores each, and each test's
run starts on any of the cores as soon as its own build is complete. The
proofs, lint with its four builds side by side, the elaboration check and
``make test`` on two cores start beside it, and the mutants (two at a time)
once lint and the elaboration check are done. ``dv/tests.list`` starts with
its longest cases and with one case of each of the four top-level builds,
followed by the acquisition bench, whose builds are the largest of the unit
benches, so that the long runs and the large builds start first.

Features and the tests that check them
--------------------------------------

The tables below set each feature of the requirements and each behaviour of
the interface specification against the top-level tests that check it, with
the point each test adds to the cover plan. The unit benches named in the
feature rows cover the same points below the top level. A point counts as
covered only where a test checks it.

Model and comparison
~~~~~~~~~~~~~~~~~~~~

The model is sample-based and bit-exact at dumps and measurements:
conditioning, codes, correlation, loop, update and apply timing, measurement
and symbol records, acquisition, blanker, notch and codeless monitor. The
``model`` check of every tracking case compares each record in memory field by
field (measurement sets, symbols, monitor and acquisition records). The
``dumps`` check compares every dump the loop received, bit for bit, in the
blanker, notch, ``top_units_*``, ``top_random_units``, ``top_trunc_two_chip``
and ``top_sec128_sync`` cases. Blankers and notches write no record, so they
are compared through the dumps and their register reads. A record due within
the last 9,000 cycles of a run may be missing without failing. The model drops
the symbols that the FIFO cannot hold while the symbol queue is stopped or
waits for ring space, and judges ``DROP_COUNT`` and ``QUEUE_FULL`` then. It
does not follow a FIFO that fills behind memory stalls alone, and it counts no
monitor entries in that FIFO or ring.

``dv/tb/tbcase.py`` builds E5b-register Gold codes, memory codes, secondary
codes and data bits, BOC, tones and DME pulse pairs for every case. Only
``top_e5b_doppler_rate`` takes its signals from ``jndmodel/siggen.py``, with a
Doppler rate and a C/N0. Its levels are 62 and 58 dB-Hz, because a 255-chip
epoch integrates 24.9 µs and a PLL at 45 dB-Hz needs integrations of a
millisecond or more, more than a top-level run of 2.5 ms can hold. Every other
case sets its level as an amplitude against the noise, with a constant
Doppler.

Registers and host access
~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_reg_smoke``","ID, VERSION, CAPS, FE_DELAY, SCRATCH with byte strobes, RO and unmapped SLVERR with nothing changed, partial writes refused on a command, a window and a context, W1C of ``INT_STATUS`` and ``irq[3]``, counters at reset, shadow read-back, strobe phase registers, the first access in cycle 0","every register group read once, strobe 0 write"
   "``top_smoke_random_init``","``top_reg_smoke`` from a random initial state of every flop and memory","random start state"
   "``top_caps_units``","CAPS names acquisition, blanker, loop and DMA in the default build",""
   "``top_random_host_s1`` .. ``s3``","500 random accesses per seed to RW registers, profiles and shadows with random byte strobes, RO writes and unmapped accesses, then a full read-back","partial write on every plain register kind"
   "``top_random_units_s1`` .. ``s3``","320 random accesses twice per seed to the unit windows 0x0600 to 0x0BFF against a register file kept from the register map: read-back, partial writes, read-only and unlisted offsets answered SLVERR, state registers judged by the model, a bounded push and two refused ones, every dump of two open-loop channels behind the random blanker and notch settings against the model","every unit register, random blanker and notch settings under traffic"
   "``top_host_collision``","A write and a read offered in the same cycle, to the same register and to different ones: the read answers no earlier than the write and sees its value","read and write together"
   "``top_template_unwritten``","A read of a template word never written answers OKAY with 0 and moves the address on, and a written word reads back",""

``top_random_units`` makes one acquisition push of bounded size per seed
instead of random pushes, names only idle channels in ``MON_AID``, writes
``ACQ_CTRL`` only to empty the cache, and reads only template words it has
written.

Front end, strobes, time base and measurements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_strobe_phase_reset``","Distinct phases 1, 6, 3 and 0, then a reset that moves every phase by one: phase registers, seen bits and both record sets' headers, no phase event (DR-6)","phase change across reset"
   "``top_strobe_errors``","Missing and double strobes counted per input with their events, and no count before an input's first strobe","missing, double, late first strobe"
   "``top_strobe_faults_track``","``top_e5b_track`` with missing and double strobes on the tracked input and a burst of missing strobes on another, under AXI stalls: blanked zeros and replaced samples against the model","faults inside integrations"
   "``top_cond_stats``","AGC sums and both histograms of every input over 256-sample windows, with inputs that repeat every 16 samples so that any window gives the same counts, and the window count","every histogram bin, full-scale values"
   "``top_cond_track``","DC offset and a 250 kHz offset removed by the conditioning (DC removal and mixer on) ahead of two tracked channels, records against the model","conditioning in the data path"
   "``top_time_mark_pps``","``TMARK`` and ``TMARK_COUNT`` for five asynchronous marks, the time-mark event and ``irq[3]``, PPS edges and width, and the time mark in two epoch headers, one landing exactly on the last cycle that an epoch may show and one a cycle too late, against the model","mark between edges, both header boundary cases, PPS over many periods"
   "``top_time_mark_first_cycle``","A mark rising in cycle 0 after the first reset and high for four cycles: ``TMARK_COUNT`` 1, ``TMARK`` 0, ``TIME_MARK`` and ``irq[3]``, and the header of the next epoch, whose record set a reset under host and master traffic then cuts. A mark held high through that reset is not counted and raises no event, and a later mark is counted in the registers and the next header. Expected values from the specification in the case and from the model","mark in cycle 0 after the first reset, mark held through a reset under traffic"
   "``top_time_mark_held``","A mark held high through the first reset and one rising between edge 0 and edge 1 of a later reset are not counted, and a mark after each is. A mark rising in cycle 0 after a reset under host and master traffic is counted with ``TMARK`` 0. Registers, ``irq[3]`` and the header of each reset period, from the specification in the case and against the model","mark held through the first reset, mark in cycle -1, mark in cycle 0 after a reset under traffic"
   "``top_meas_idle``","Two epochs with every channel idle: headers, idle records, write index, ``irq[0]``, no drops, and the model","two sets in one ring"
   "``top_epoch_past``","An epoch start already past when enabled is skipped to the next period, and a period of 1,000 acts as 4,096: two idle sets at the expected samples, against the model","``EPOCH_START`` in the past"
   "``top_meas_epoch``","Four channels active on noise on four inputs: records against the model","every input used"
   "``top_epoch_64_dump``","The epoch falls on the sample where all 64 channels dump: captures against the model (DR-3)","epoch on a dump sample"
   "``top_epoch_clear_phase``","``EPOCH_CTRL`` cleared in each of the eight phases of the sample before an epoch, in the epoch sample and two samples before it: no epoch after the clear's own sample, every set against the model","clear in phase 7 before an epoch"
   "``top_epoch_period_write``","``EPOCH_PERIOD`` and ``EPOCH_START`` rewritten between epochs and in an epoch's own sample, with no ``EPOCH_CTRL`` write: epochs keep the period and start of their arm, against the model","period written during the add"
   "``top_pps_width_write``","``PPS_WIDTH`` lowered to 100 cycles while a 400-cycle pulse has been high for 251: the pulse ends, every later edge rises on time with the new width (case checks), and the read-back and an epoch set against the model","width below the count of the pulse under way"

Every case uses distinct strobe phases, and ``top_blank_invariant`` adds
strobe faults under blanking. Epochs closer than 4,096 samples are not tested
at the top level.

Tracking, codes and channel commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_e5b_track``","Two E5b-like satellites with 255-chip codes tracked from a programmed start through conditioning, engines, loop, measurement and DMA, a third channel on noise, records against the model and phase lock on the tracked channels","phase lock reached"
   "``top_track_random_init``","``top_e5b_track`` from a random initial state, so the loop-state RAM, shadows and code RAMs start with junk (DR-2)","random start state under tracking"
   "``top_e5b_doppler_rate``","Two satellites from the model's signal generator at 62 and 58 dB-Hz, Doppler ramps of +600 and -600 kHz/s over 2.5 ms, tracked by a 2 kHz third-order PLL. After 20 updates every record shows phase lock with the PLL lock indicator set and no loss of lock is counted. Carrier rates against the ramp less the lag of a floating-point copy of the specification's carrier filter, then the rates' slope and the carrier phase against the signal, each bound five standard deviations of that filter's noise response. Records against the model","Doppler rate, signal level as a C/N0"
   "``top_memory_code``","A 255-chip pilot memory code written through the code RAM window at words 1,022 to 1,025, read back word by word with the address increments, and tracked to phase lock, against the model. It crossed the end of the 1,024-word RAM of release 1.0, and ``top_e6_mcode_wrap`` now crosses the end of the 4,096-word RAM","memory code over a word boundary"
   "``top_boc_taps``","A BOC(1,1) satellite tracked by channels with pilot and data BOC on and off and with wide (plus or minus 127) and odd tap offsets, against the model","BOC on both codes, extreme offsets"
   "``top_lock_loss``","A tracked satellite disappears: pull-in, ``LOCK_LOSS_COUNT``, ``LOCK_LOSS_CHANNEL``, the event and ``irq[3]``, while the other channel keeps phase lock, against the model","loss of lock"
   "``top_trunc_two_chip``","Five truncated LFSR codes (with and without register-A short cycles, 5 to 25 stages) at 1.5 to 2.0 chips per sample, open loop on signals from the case's own LFSRs: every dump against the model, each prompt far above the noise, epoch ends and A reloads inside two-chip advances counted","truncation and A reload inside a two-chip advance"
   "``top_doppler_wrap``","Seven channels whose carrier phase wraps on the dump sample where a restart changes the rate's sign (or to 0, or between the largest rates): phase, cycles and rate on the epoch sample as the specification's NCO gives them, and the model","sign change at a wrap, both directions"
   "``top_mcode_128``","64 channels with memory codes on pilot and data at 1.99 chips per sample, 128 streams reading 16 codes from the code RAM at once, records against the model (a late word would change the accumulations and so the rates) (DR-9)","code RAM arbiter at full load"
   "``top_channel_commands``","Refused commands on idle and armed channels, starts inside the lead and in the past, stop of an armed channel, shadow writes refused while a commit is pending and accepted after the apply, commit over commit, stop and restart of a channel with a zero code rate, and the model (DR-5, DR-7, DR-13)","every refusal rule"
   "``top_random_commands_s1`` .. ``s3``","Random starts (some inside the lead), stops, commits with tap changes and restarts with new rates on six channels of noise every 20 to 260 samples under AXI stalls: each answer, the refusals and both record sets judged by the model","about 40 commands per seed, a third refused"
   "``top_commit_locked``","Tap changes committed on two tracking channels, one while its dump waits in the mailbox: generation unchanged, no commit left pending, no loss of lock, phase lock in the last set, records against the model (DR-1)","commit with a dump pending"
   "``top_commit_locked_long``","New tap offsets committed on a channel locked in the long stage while its pilot integration runs: phases continue and lock holds, against the model (DR-1)","commit in the long stage"
   "``top_collisions``","A stop on a channel's dump sample (stale update), a stop while an update is held for its apply sample (discarded, not counted), a restart pending at a dump (stale update, the restart applies on the dump sample): ``STALE_COUNT`` is 2, no late update, records against the model","three collision rows of the specification"
   "``top_stop_start_mailbox``","64 open-loop channels dump on one sample, and one is stopped and started on a new code while its dump waits for the loop: one stale update, the new generation, every dump and both record sets against the model","stop and start with a dump in the mailbox"
   "``top_symbols_warm``","Two channels warm-started in the locked stage with four-epoch pilot and two-epoch data integration on signals with secondary codes and data bits: data-only dumps, symbols in order, ``irq[1]``, records and symbols against the model (DR-4)","symbol queue beside the measurement queue"
   "``top_symbols_e5b``, ``top_symbols_l5``","Warm starts in the locked stage with 20-epoch pilot and 4-epoch (E5b) or 10-epoch (L5) data integration at secondary positions off a boundary: symbol cadence, symbols and records against the model (DR-14)","shortened first integrations"
   "``top_sec128_sync``","Four channels warm-started in phase lock on pilots with a 128-chip secondary code, sync launched at positions 127, 0, 126 and 99, two with bit sync: every dump against the model, locked on the signal's secondary position, symbols on bit edges with the bits sent, and 128 spacing breaks per channel in ``SPACING_COUNT`` (the pilot dumps in phase lock after the first, 170 samples apart)","128-chip wrap during sync"
   "``top_spacing_phase_lock``","Eight channels on noise, codes at one chip per sample, every gain 0 and the ladder held by the profile. Pilot dumps in phase lock count in ``SPACING_COUNT`` and raise ``DUMP_SPACING`` at 105 and 2,559 samples apart, but not at 2,560, and after a restart apply only from the second dump on. Dumps in sync at 105 and 150 samples, and locked or pull-in at 105, do not count, and pull-in at 99 does. Counts and the interrupt against the rule applied to the stimulus and the model","spacing rule in each ladder state, at 2,559 and 2,560 samples"
   "``top_reset_restart``","Reset in mid-tracking, then both channels restarted on the other satellite: records of both reset periods against the model (DR-2)","restart after reset on a new satellite"

The Doppler sign changes of ``top_doppler_wrap`` come from restarts. A sign
change by the loop itself is not placed on a wrap.

Double-delta code discriminator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The double-delta profiles of these cases put the five pilot taps at -24,
-12, 0, +12 and +24 (1/64 chip), with the inner pair on taps 1 and 3 and the
outer pair on taps 0 and 4, the smallest usable spacing of the loop
arithmetic document. Only ``top_dd_multipath`` renders its signals through the
testbench's front-end filter. The ladder cases use unfiltered chips, whose
sharper peak gives double-delta about three times the slope, because with the
filter the double-delta noise per record (0.03 to 0.06 chip) hides
convergence in a run of CI length.

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_dd_multipath``","A 1,023-chip code at 10.23 Mcps through the front-end filter, warm-started locked, with a reflection at half amplitude (0.875 chip in phase on one input, 0.5 chip in anti-phase on the other), tracked by one early-minus-late and one double-delta channel each: records against the model, status bit 7 with ladder state 3 only on the double-delta channels, and the settled code phase against the model's envelope (each record within 0.06 chip, the mean within 0.025 chip)","one reflection per mode and phase"
   "``top_dd_handoff``","A 127-chip code started 0.15 chip behind the signal on a double-delta profile: pull-in and lock on early-minus-late, double-delta exactly ``DD_COUNT`` locked updates later, converged on the peak, debug word 25 read four times, against the model (DR-27). The start is a host start with the error of a 32,768-point handoff, because a handoff's error cannot be set to 0.15 chip on the sample grid","start far outside the double-delta range"
   "``top_dd_lock_loss``","Two locked double-delta channels lose their signals: one falls back and loses lock on one update (both events), the other falls back on the code-lock test first. ``DD_FALLBACK_COUNT``, ``DD_FALLBACK_CHANNEL``, ``LOCK_LOSS_COUNT``, ``LOCK_LOSS_CHANNEL``, ``INT_STATUS`` and ``irq[3]`` against the model, and double-delta again once the signals return (DR-27)","fall back with and without loss of lock"
   "``top_dd_biased_switch``","A channel held 6/64 chip off the peak by asymmetric early-minus-late taps is switched to a double-delta profile by a profile rewrite and converges, while a control channel keeps its bias, against the model (DR-27)","switch from a biased profile"
   "``top_dd_profile_rewrite``","``DD_EN`` cleared while 63 coincident dumps wait for their issues (each channel matches the model with the write on one side of its issue, and the count on the old side is bounded by the issue rate), and on one channel between two issues: new gains, ``DD_EN`` cleared and set, ``DD_COUNT`` raised above ``DN``, and a commit to a profile without ``DD_EN`` and back, with the fall-back counts, bit 22 and ``irq[3]`` against the model","profile rewrite with a dump pending"

Six inputs and the 4,096-word memory-code RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The default build has six inputs. Every released top-level case runs on it
with inputs 4 and 5 fed noise from a generator of their own, so the stimulus
of inputs 0 to 3 is that of release 1.0. The four-input build has its own
top-level build, lint and elaboration and one short case.

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_six_inputs``","All six inputs at phases 0, 5, 2, 7, 3 and 6 with an E5b-like satellite tracked on each: strobe registers read back, the six phases in both headers, records and every dump against the model, phase lock on all six channels","every input at its own phase"
   "``top_absent_inputs``","Every select of inputs 6 and 7 refused where it is given: ``START``, ``COMMIT`` and ``RESTART`` (SLVERR, ``CMD_REFUSED``, ``REFUSED_COUNT``, state, generation and pending flags kept, legal commands after), pushes (no sequence number, no record), a handoff whose template names input 6 (status refused, channel idle with the handed words, no refusal counted), ``MON_AID`` with ``OWN_INPUT`` (register kept, ``MON_REFUSED_COUNT``, no restart) and accepted with ``OWN_INPUT`` clear. A channel on input 5 with the signal on input 5 alone tracks against the model","select of an absent input"
   "``top_four_input``","The four-input build: ``CAPS`` with four inputs, the windows of inputs 4 and 5 answer SLVERR and read 0 and fold no write onto another input, ``START``, ``COMMIT``, ``ACQ_PUSH`` and ``MON_AID`` on inputs 4 and 5 refused, header phases of inputs 4 and 5 at 0, two channels on inputs 0 and 3 tracked against the model","four-input build"
   "``top_e6_mcode_wrap``","E6-structured memory codes of random chips (5,115 chips at 5.115 Mchip/s, data and a pilot with a 100-chip secondary code) at ``BASE`` 3,976 and 4,056, so that the pilot runs from word 4,095 to word 0, written through the address wrap, on channels on inputs 4 and 5 warm-started near the end of the secondary code: a pilot integration cut by the secondary wrap, a data-only dump and a full dump, every dump, record and symbol against the model (one engine)","memory code across the end of the 4,096-word RAM"
   "``top_start_lead_126``","63 channels on memory codes at 2.0 chips per sample whose 126 streams enter new words on the same sample every 32 samples, and a 64th started through a ladder of attempts one sample apart: the start one sample inside ``START_LEAD`` refused, the start at exactly ``START_LEAD`` accepted, its first dump bit-exact against the model on codes whose first words straddle the end of the RAM (DR-33)","start preload under 126 fetching streams"
   "``top_acq_ho_input5``","A search on input 5 at N = 4,096 with handoff to a channel on input 5 while input 1 carries noise alone: the record's input (bits 15:14 and 11), cell and lag, and the channel's first five dumps against the model, phase lock reached","acquisition and handoff on input 5"
   "``top_codeless_input4``","The monitor on input 4, aided by a channel on input 0 with ``OWN_INPUT`` and by a channel on input 4 itself, with a refused ``MON_AID`` write (SLVERR, register kept, ``MON_REFUSED_COUNT`` of 1, no restart): 18 monitor records against the model, the monitored peak present only on input 4","monitor on input 4"

The unit benches check the same points below the top level: the whole front
end on inputs 4 and 5 and on the four-input build (``front_cond_chain_*``,
``front_blanker_window_i4``, ``_i5``, ``front_notch_window_i4``, ``_i5``),
the engine's multiplexer and refusals (``engine_inputs_4_5``,
``engine_absent_input``, ``engine_absent_input_four``), the host's conditioning
windows, ``CAPS`` and 12-bit code address on both builds (``host_regs_*``,
``host_regs_i4_e8_s5``), refused pushes, a search on input 5 and a code across
the RAM's end (``acq_unit_inputs``, ``acq_unit_inputs_four``,
``acq_unit_regs_four``, ``acq_unit_mcode_wrap``), the monitor's own input
(``codeless_own_input``, ``codeless_own_input_four``) and the generator's
fetches (``codegen_e6_wrap``, ``codegen_start_preload``). Sync through the
100-chip secondary code of an E6-structured pilot runs on the loop bench
(``loop_e6_sync``), since at the top level it would take about 100 ms of
signal (DR-34).

64 channels and the stated latencies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_64ch_epoch``","64 channels active with a 200-cycle write latency: the record set in memory within 9,000 cycles of the epoch sample (the figure is printed), records against the model","64 active channels"
   "``top_64ch_stress``","64 channels warm-started in the locked stage on eight satellites, 192 symbols and an epoch set through one master with 30% stalls and 200-cycle latency: no drop, no halt, every symbol and record against the model","both queues busy together"
   "``top_dump_nco``","64 channels dump on one sample and the epoch falls on dump + 84: every channel shows its updated rates, no late or stale update, and the model","64 coincident dumps"
   "``top_dump_nco_before``","As ``top_dump_nco`` with the epoch one sample earlier: every channel still shows its start rates, so no update takes effect early",""
   "``top_dump_nco_dd``","As ``top_dump_nco`` with every channel warm-started locked on a double-delta profile: every update in force on dump + 84, none late or stale, all 64 on double-delta (``make figures``, DR-28)","64 coincident double-delta updates"

Queues and the AXI master
~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_queue_backpressure``","A 6,000-byte ring under 50% stalls: two sets fit, the third waits in the DMA and the fourth in the measurement buffer, the fifth epoch is dropped whole with ``EPOCH_DROP``, and once the reader frees space both held sets are written, the first split across the ring end","ring full, both buffers full, set split at the ring end"
   "``top_ring_edges``","A measurement ring that starts 16 bytes below a 4 KB boundary and wraps on the second set: every burst inside the ring and off the boundary, the wrapped set whole, against the model","burst split at 4 KB and at the ring end"
   "``top_axi_error``","An error response halts the measurement queue before the write index moves, ``Q_STATUS`` holds the response, ``AXI_ERROR`` and ``irq[3]``, and clearing the halt rewrites the whole set, against the model","error response on queue 0, halt and resume"
   "``top_dma_error_symbols``","An error response on the third symbol record halts the symbol queue with ``WRITE_IDX`` on that record, ``Q_STATUS``, ``AXI_ERROR``, ``irq[3]``. Clearing the halt rewrites the record from its start, and a second clear without a halt changes nothing, symbols against the model","error response on queue 1, clear without a halt"
   "``top_dma_error_acq``","The same on the acquisition queue: six records, the third answered SLVERR, the rest waiting in the FIFO without a drop, all six in order after the clear, the failed record written again","error response on queue 2"
   "``top_sym_fifo_full``","Five channels warm-started in the locked stage while the symbol queue is stopped: the FIFO keeps 64 symbols and drops the rest with ``DROP_COUNT``, ``QUEUE_FULL`` and ``irq[3]`` judged by the model, and once enabled the 64 held symbols come first in the ring, every record against the model","full symbol FIFO, queue stopped and enabled again"
   "``top_sym_ring_full``","Three locked channels and a 256-byte symbol ring that holds 15 records: the queue waits with ``WRITE_IDX`` at 240 and no halt, the FIFO fills behind it and drops, and two ``READ_IDX`` writes let 15 records out each, none started before its room, every record against the model","ring full with the FIFO full behind it"
   "``top_acq_queue_priority``","Eight acquisition records and a measurement set held with both queues stopped, under 200-cycle latency and 30% stalls, then both queues enabled, the measurement queue first and, after a reset, last: no acquisition burst starts between the set's first and last bursts, and records are left after the set, against the model","acquisition bursts before and after a set"

The memory model answers SLVERR only, so DECERR is not tested, and no test
fills the symbol FIFO by memory stalls alone.

Acquisition and handoff
~~~~~~~~~~~~~~~~~~~~~~~

Every acquisition record is compared with the model, and surfaces with
NumPy's FFT within 0.5 dB. The cases marked (1) run on the build with one
engine, to keep them short.

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_acq_handoff``","A satellite found at N = 4,096, handed to a channel and tracked on the signal's code phase at two epochs","handoff without a gap"
   "``top_acq_surface_16k``","A search at N = 16,384 over three cells, its surface against NumPy's FFT",""
   "``top_acq_dr15_32k``","L5-I with its 10-chip secondary code at N = 32,768, the snapshot starting halfway through chip 5 (DR-15), and the search time (a stated figure)",""
   "``top_acq_resampler``","BOC(1,1) on a conditioned input at 0.75 points per sample over three segments",""
   "``top_acq_invalid``","Acquisition window access rules, refused pushes, and requests whose coarse range leaves the bins","every refusal rule"
   "``top_acq_random_init``","``top_acq_invalid`` from a random initial state, cache and snapshot included",""
   "``top_acq_queue_full``","A full result FIFO drops records and a full request FIFO refuses the push","both FIFOs full"
   "``top_acq_abort``","An abort in mid-search, an abort with a flush during the next snapshot, and a search after both","abort and flush"
   "``top_acq_abort_after_load`` (1)","An abort written once the handoff channel's ``STATE`` shows the load (bit 4): ``ACQ_STATUS`` still shows the handoff stage, the record is found and the channel armed with the handed words","abort after the load request"
   "``top_acq_flush_waiting`` (1)","A flush during a search with three requests waiting: ``ACQ_STATUS`` shows none waiting, four pushes fit and a fifth is refused, and the records come in order","flush with a search in progress"
   "``top_acq_flush_twice`` (1)","Two flushes during one search (three flushed, then seven, eight held), an abort written with a third flush, an abort right after a flush, and a reset with seven flushed records due and one request waiting, the window read in the first cycle after it. ``ACQ_STATUS``, every push's answer and every record (status, sequence number, word 0 fields, order) against the model","second flush, eight held, abort with and after a flush, reset with flushed records due"
   "``top_acq_max_segments`` (1)","63 segments at N = 4,096, which fill the 131,072-point snapshot, on a signal strong enough that the sum passes 2^32: found at the satellite's lag with a value shift, peaks against the model, search within its bound (printed). At N = 8,192 to 32,768 the largest segment count is accepted and one more refused, and the accepted requests are flushed","largest snapshot, sums past 32 bits"
   "``top_acq_mcode_write_transform`` (1)","A memory-code write while a request's code transform runs: the satellite is still found, the entry is not kept and the same request transforms again, keeping it. A write during the snapshot of a request that hit the cache: the search uses its transform, the entry goes and the next request transforms. Records, counts and ``ACQ_CACHE`` against the model","both memory-code collision rows"
   "``top_acq_ho_absent_channel`` (1)","A found satellite handed to channels 7, 8 and 63: channel 7 starts (active, generation 1), the two that the build lacks give status refused with the start sample computed, and neither counts in ``REFUSED_COUNT`` or sets ``CMD_REFUSED``","handoff to the first missing channel and to channel 63"
   "``top_ho_host_access``","Shadow writes, ``COMMIT`` commands and ``STATE`` reads to a channel from the handoff stage on, with reads of another channel between them: ``STATE`` bit 4 reads 1 over one run of reads, writes inside it answer SLVERR and outside OKAY, reads of the other channel OKAY, every refused command counted, shadow and record against the model","host access during a handoff load"
   "``top_acq_dr5``","Handoffs to an armed and to an active channel answered busy, and one inside the lead refused (DR-5)",""
   "``top_acq_dr10``","The winning cell is the first one searched, and its second peak comes from its rerun (DR-10)",""
   "``top_acq_dr12``","A memory-code write between two requests for one code forces a new transform (DR-12)",""
   "``top_acq_reset``","Reset in mid-search: no record, every acquisition register cleared, a clean search after it","first access to the acquisition window after reset"

A code of two chips (``CODE_LEN`` of 1) gives the largest spectrum products.
Its peak is checked against the model at the top level
(``top_acq_two_chips``) and on the unit bench (``acq_unit_two_chips``).

Blanker and notch
~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_dme_snr``","Prompt SNR of 16 channels under DME pulse pairs 20 dB above the noise at 3% duty over 10 ms, against the model's floating-point blanker on the same file, with the same channels on an unblanked copy of input 0 that must miss the limit. Two tones on input 3 found by a notch section each from sample 250,000 on and suppressed by 20 dB (a stated target)","the stated DME conditions, two tones in one notch"
   "``top_dme_snr_2ms``","The channels, pulse statistics, blanker settings and SNR rule of ``top_dme_snr`` over 20 epochs (2 ms), for the coverage stage",""
   "``top_blank_dump_straddle``","Bursts centred on a channel's first dump on every input, with different guards: the blanked counts split between the two integrations as the model says","blanking window across a dump"
   "``top_blank_invariant``","Pulse trains at 10% duty on all inputs, strobe faults and settings rewritten in the run, channels in both stages: every dump bit for bit, so every sample is in each accumulator once or counted blanked","blanking on every input"
   "``top_blank_recover_reset``","Blankers enabled from reset with no floor written: blanking stops by itself through the excess count","recovery from an estimate of 0"
   "``top_blank_recover_step``","A 12 dB noise step and a ``FLOOR_SHIFT`` change without a floor write: the blankers recover by themselves","recovery after a step"
   "``top_blank_reset_pulse``","Reset inside a blanked burst, the blanker registers read as reset in the first cycle after it, and the rest of the burst blanked in the new period","first access to the blanker window after reset"
   "``top_blank_write_pulse``","Guard, enable, threshold and floor writes while a pulse is blanked, and the saturation event of ``BLANK_COUNT``","write while blanking, count saturation"
   "``top_notch_track``","One tone, a swept tone, a tone between blanked pulses, and eight satellites under a tone: convergence from the frequency registers, suppression and the SNR gain against the model","notch sweep, notch behind the blanker"
   "``top_notch_two_tones``","Tones at 7.5 MHz and -4.0 MHz on one input over 1.8 ms, with the sections started at +1 and -1 MHz: one section within 20 kHz of each tone from sample 50,000 on and each tone suppressed by 20 dB, with the frequency reads, the tone channels and a satellite channel under the tones against the model","two tones in one notch"
   "``top_notch_build_e5b``","``top_e5b_track`` on the build without notches: ``CAPS``, the notch window unmapped, ``FE_DELAY`` unchanged",""
   "``top_notch_build_cond``","``top_cond_track`` on the build without notches",""

Codeless monitor
~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_codeless_smoke``","The monitor aided by a tracked channel whose pilot it squares away: the window, the framing of every record entry in the symbol ring, the record cadence and the shape peaking at the prompt",""
   "``top_codeless_shape``","Passive monitoring of a BOC component with a random code (half the aiding chip rate, four subcarrier half periods a chip) on a carrier 1.0625 times the aiding one, aided by channel 13 warm-started locked: every monitor record and symbol against the model, the records among the symbols, FIRST, the mean 21-delay shape peaking at the prompt and a steady carrier phase","blanked samples in a run, loop symbols and monitor entries in one queue"
   "``top_codeless_pullin``","Codeless PLL and SLL closed from a replica 0.05 monitored chip ahead and a carrier 0.1 cycle behind, with an aiding channel on exact rates: over the last 10 of 32 records the carrier error within 0.04 cycle (0.02 on average) and the replica within 0.02 chip (0.01 on average), records against the model",""
   "``top_codeless_spoof``","A clean component, then a copy 0.08 chip late, then neither: no flag while clean, ASYMMETRY alone with the copy, POWER_LOW always and ABSENT on most records without the component, ``MONITOR_ALARM`` clear before and set after, records against the model",""
   "``top_codeless_jitter``","Phase jitter of the codeless PLL against ``(sigma_d/G_d)*sqrt(2*B_eq*T_c)`` over 400 updates on the build with one engine, ``PHI`` rebuilt from the records reaching the next record's value, 426 records against the model",""
   "``top_codeless_events``","Under a running monitor: a run setting in mid-integration, a loop gain between updates, the aiding channel stopped and started again, a restart apply and a loss of lock (``AID_LOCK_LOST``): runs, generations, ``MON_STATUS``, ``MON_BREAK_COUNT`` and ``MON_RECORD_COUNT`` against the model","break on a generation change, loss of lock mid-run"
   "``top_codeless_reset``","Reset 70 samples after an integration ends, the window read as reset in the first access after it, the monitor programmed again with ``OWN_INPUT``: sequence numbers from 0 in both reset periods, records against the model","reset in mid-integration, first access after reset"
   "``top_codeless_aid_switch``","``MON_AID`` written to an idle channel (on the sample that ends an integration), to a channel the one-engine build lacks and back: no break, waiting until the new channel runs, records against the model","write on an integration end, channel without a tap"
   "``top_codeless_absent_build``","``top_e5b_track`` on the build without the monitor: CAPS without it, every access to 0x0900 SLVERR with reads of 0, tracking and records against the model",""

Reset and random start
~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Test", "What it checks", "Cover point"
   :widths: 24 52 24

   "``top_reset_traffic``","A reset while master bursts are outstanding and a host read is in flight, quiet ports in reset, the first access after release in cycle 0, reset values, and a clean record set after reprogramming","reset with bursts dropped, access lost"
   "``top_units_reset``","Two resets with the blanker, both notch sections, an acquisition request (in the search, then in the snapshot) and the monitor all busy and master bursts in flight: a notch read and an acquisition write cut, each unit's window as the first access after a release, then everything set up again, records, monitor and acquisition records and dumps of all three periods against the model","all units busy at a reset"
   "``top_units_random_init``","From a random initial state: a blanker, the two notches of one input, an acquisition search without handoff, the monitor, tracking and measurements, all against the model","random start with the blanker, notch, acquisition and monitor at work"

The bench's protocol checks test quiet ports in reset and an access in the
first cycle after every reset of every case. The first access to each unit
window after a reset is tested for the blanker (``top_blank_reset_pulse``),
the monitor (``top_codeless_reset``), acquisition (``top_acq_reset``, and a
write in ``top_units_reset``) and the notch (``top_units_reset``). ``rst_n``
is the block's only reset, so there is no reset of one domain alone to test.

The random-start cases (``top_smoke_random_init``, ``top_track_random_init``,
``top_acq_random_init``, ``top_units_random_init``,
``top_sec128_sync_random_init``, and on the unit benches
the cases named ``*_random_start``, ``*_random_init``, ``*_rand``,
``front_timebase_random``, ``front_cond_random``, ``front_meas_random`` and
``codegen_start_reload_x``) run in the default simulator with every flop and
memory of the unit or block under test started from a random two-state value,
and must pass the same checks as a start from a known state.

The top-level random-start cases leave some features idle. None of them
checks the conditioning's DC removal or mixer, a memory code, a handoff, the
time mark or PPS at work, so those start from a random state only on their
unit benches (``front_cond_random``, ``codegen_start_reload_x``,
``acq_unit_search_random_init`` and ``front_timebase_random``).
Secondary-code and bit synchronization start from a random state in
``top_sec128_sync_random_init``, which is ``top_sec128_sync`` with every flop
and memory of the block started from random values. Under Verilator every flop and
memory starts from random values drawn from the case's seed, and the coverage
stage runs the top-level cases that way.

Invariants and corner cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Requirement", "Tests"
   :widths: 36 64

   "Every sample enters each active accumulator once or is flagged blanked","``top_blank_invariant``, and the ``dumps`` check wherever it runs"
   "Code phase continuous through NCO wraps and handoff","``top_acq_handoff`` (handoff), ``top_trunc_two_chip`` (code NCO), ``top_doppler_wrap`` (carrier NCO)"
   "All channels of one epoch on one sample","``top_epoch_64_dump``, ``top_64ch_epoch``, the header sample of every record set"
   "LFSR truncation with a two-chip NCO advance","``top_trunc_two_chip``, ``codegen_trunc_two_chip_s1`` and ``_s2``"
   "A blanking window straddling a dump","``top_blank_dump_straddle``"
   "Doppler sign change at an NCO wrap","``top_doppler_wrap``, ``engine_doppler_wrap``"
   "A channel reprogrammed with a dump pending","``top_commit_locked``, ``top_collisions``, ``top_stop_start_mailbox``, ``engine_commit_pending_dump``"
   "A 128-chip secondary-code wrap during bit sync","``top_sec128_sync``, ``loop_sync``"
   "The codes against galois's LFSR and Berlekamp-Massey","``codegen_lfsr_galois``"
   "Cycle watchdog in every test, a time-out fails","``tb_top.sv`` in every case"

Review findings from the RTL and new top-level points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: "Feature", "Check", "Test"
   :widths: 26 50 24

   "Acquisition unit","An abort at every cycle from one before a pop to past the first snapshot sample, 112 requests each with one record by the abort table, and the template guard on every template around waits, runs, copies and flushes","``acq_unit_abort_sweep``, ``acq_unit_template_guard``"
   "Acquisition unit","An abort at every cycle from three before to three after the start of the handoff stage, on a found request with ``HO_EN`` set and clear, placed from the rerun time of a first request. By the abort table each gives status aborted with its stamp and no load request.","``acq_unit_abort_handoff_go``, ``acq_unit_abort_handoff_go_test``"
   "Acquisition unit","An abort swept from the handoff stage start past the record: aborted up to the cycle before the load request and the handoff's outcome from it with ``HO_EN`` set, aborted up to the ratio test's result and found after it with ``HO_EN`` clear, one switch each. Aborts two cycles either side of the snapshot-to-search and search-to-rerun changes","``acq_unit_abort_outcome``, ``acq_unit_abort_outcome_test``, ``acq_unit_abort_stages``"
   "Host interface","A context access waiting for the port behind a command that timed out, with the port freed in each cycle from three before to two after its own time-out: a later shadow read gets its own answer. A ``START`` of the handoff target at every offset around the load's take and end reaches the engine first or is refused","``host_regs_*`` (unit bench)"
   "Queues","Each queue disabled with records in flight, given a new ring and ``READ_IDX`` and enabled again from 40 cycles before to 10 after its stop, with a second disable before the stop and a halt in the stopping record: records in flight end on the old ring and every later one on the new ring from ``READ_IDX``","``host_dma_*`` (unit bench)"
   "Engine","A stop whose channel gets its update in the last phase of the stop's sample, and another a sample earlier: both discarded without a stale count. An update in the sample after the stop is counted stale","``engine_stop_meets_update``, ``engine_stop_then_update``"
   "Codeless monitor","A loss of lock in the decision cycle of a run's first sample marks that run, after the enable and after a ``MON_AID`` write. A marked integration that ends before a run setting's restart still gives its record","``codeless_loss_on_start``, ``codeless_loss_end_write``"
   "Loop processor","A profile word rewritten at each cycle from 0 to 23 after a dump: every update is the model's with the old or the new word, with one switch","``loop_prof_race``"
   "Acquisition unit","A strong Gold-code signal at every size from 4,096 to 32,768 points, peak and second peak against NumPy within 0.5 dB (worst 0.041 dB in ``make test``), and a two-chip code","``acq_unit_strong_sizes``, ``acq_unit_two_chips``"
   "Acquisition at the top level","A second abort placed one cycle further along in each of 12 runs, from 3 cycles before a pop to 2 after its start, each run against the model and all 12 against the abort table","``top_acq_abort_on_pop``"
   "Acquisition at the top level","Template rewrites while a request waits and runs answer SLVERR and keep the word and the address, another template is written, the channel starts from the old words","``top_acq_template_rewrite``"
   "Acquisition at the top level","A two-chip code with a strong signal at N = 4,096 over two segments, peak and second peak against the model","``top_acq_two_chips``"
   "Blanker","Enable after reset with pulses and noise on the unit bench, and at the top level all four blankers enabled in the first writes after reset with DME pairs and a tracked channel on each: nothing outside a pulse's guard window blanked after training","``front_blanker_enable_trains``, ``top_blanker_enable_untrained``"
   "Queues","The symbol FIFO filled by memory stalls alone (600-cycle latency, 50% B stalls) with 63 locked channels and the monitor: every monitor record in memory whole, drops counted in ``DROP_COUNT`` and ``MON_DROP_COUNT``","``top_symbol_fifo_stalls``, ``codeless_record_drops``"
   "Queues","DECERR on one burst of each queue with all three busy","``top_decerr_queues``"
   "Queues","Acquisition records behind 34 waiting symbol and monitor entries","``top_acq_priority_symbols``"
   "Host interface","66 reads into a stream of 1,500 back-to-back writes, each within the specification's 520 cycles, then 11 reads into the idle slave within 260","``top_read_under_writes``"

Design review findings
----------------------

``doc/design_review.rst`` gives each finding's failing case and fix. At the
top level they are checked as follows.

.. csv-table::
   :header: "ID", "Tests"
   :widths: 8 92

   "DR-1","``top_commit_locked`` on channels in phase lock, and ``top_commit_locked_long`` on a channel locked in the long stage, committed while its pilot integration runs"
   "DR-2","``top_reset_restart``, ``top_track_random_init``"
   "DR-3","``top_epoch_64_dump``, ``top_dump_nco``"
   "DR-4","``top_symbols_warm``, with a data integration shorter than the pilot one"
   "DR-5","``top_channel_commands`` for the host side, ``top_acq_dr5`` for handoffs to an armed and an active channel and one inside the lead, ``top_ho_host_access`` for host access while a handoff loads a channel, and the ``host_regs`` runs of the host bench"
   "DR-6","``top_strobe_phase_reset``"
   "DR-7","``top_channel_commands`` (start inside the lead refused, start on a new code after a stop)"
   "DR-8","``top_sec128_sync`` (sync and bit sync reached by the loop over a 128-chip code), ``top_symbols_e5b`` and ``top_symbols_l5`` with warm starts"
   "DR-9","``top_mcode_128``"
   "DR-10","``top_acq_dr10``"
   "DR-11","``loop_jitter`` on the loop bench, not at the top level"
   "DR-12","``top_acq_dr12``"
   "DR-13","``top_channel_commands``"
   "DR-14","``engine_warm_sec3``, and at the top level ``top_symbols_e5b``, whose warm starts at secondary positions 88 and 53 of 100 with 20-epoch integration shorten the first integrations"
   "DR-15","``top_acq_dr15_32k``"
   "DR-16 to DR-18","``loop_cases``, ``engine_pilot_in_data`` and ``engine_commit_in_data`` on the unit benches"
   "DR-19","``top_acq_two_chips``, ``top_acq_dr10``, and ``acq_unit_strong_sizes`` on the unit bench"
   "DR-20","``top_acq_abort_on_pop``"
   "DR-21","``top_acq_template_rewrite``"
   "DR-22","``top_symbol_fifo_stalls``"
   "DR-23","``top_blanker_enable_untrained``"
   "DR-24","``make formal``, not a test"
   "DR-25","``top_acq_priority_symbols``"
   "DR-26 to DR-30","the double-delta cases above and their loop bench runs"
   "DR-33","``top_start_lead_126``, and on the code generator bench ``codegen_start_preload`` and ``codegen_mc_streams``"
   "DR-34","``top_four_input`` as the four-input build's one case, ``loop_e6_sync`` on the loop bench, and the CI times under Run times"

Stated targets
--------------

``make figures`` runs the tests that measure the stated targets and prints
their figures. The README gives the figures of the last run of ``make
figures`` on this tree. The measurement epoch figure is the cycle of the last
B response of the set minus eight times the epoch sample, failed above 9,000.
The dump-to-NCO latency is not visible at the ports, so ``top_dump_nco``
checks that every one of 64 coincident updates is in force on the apply
sample and none was late, which bounds the latency by 84 samples plus the
slot offset, 679 cycles.

.. csv-table::
   :header: "Target", "Limit", "Test"
   :widths: 50 22 28

   "Measurement epoch in memory, 64 channels, 200-cycle write latency","9,000 cycles","``top_64ch_epoch``, ``top_64ch_stress``"
   "Dump to NCO update, 64 channels on one sample","700 cycles","``top_dump_nco``, ``top_dump_nco_dd`` (every channel on double-delta), ``loop_sched``, ``loop_dd_mixed``"
   "Multipath bias against the model's envelope, closed loop","0.008 chip (early-minus-late), 0.012 chip (double-delta), from the loop arithmetic","``loop_dd_envelope`` (12 points), ``loop_dd_envelope_sweep`` (100 points)"
   "PLL jitter against the linear bound, 45 dB-Hz, 10 Hz, 1 ms, 2,000 updates","within 15%","``loop_jitter``"
   "Prompt SNR against the floating-point blanker, 10 ms, DME pairs 20 dB above noise at 3% duty","within 0.5 dB","``top_dme_snr``"
   "Codeless PLL jitter against the same bound, 400 updates","within 15% (no stated target)","``top_codeless_jitter``"
   "Memory-code fetch wait, 128 streams at 2.0 chips per sample","256 cycles","``codegen_mc_streams``"
   "Acquisition search time at N = 32,768","the specification's bound","``acq_unit_32k``, ``top_acq_dr15_32k``"

The codeless jitter ratio depends on the noise over 400 updates. Model runs of
the case on seeds 1 to 5 gave 0.90, 0.93, 0.98, 1.02 and 1.07, and the
simulation on seed 1 matched the model's records bit for bit.

Proofs
------

``make formal`` runs the SymbiYosys jobs of ``dv/formal`` side by side. A job
passes only when SymbiYosys ends with PASS, and one still running after
``FORMAL_TIMEOUT`` seconds (3,600 by default) is stopped and fails. Each job
takes one unit at a small size, with the parts it does not need cut out and
their outputs left free. The proof tools read immediate assertions only, so a
harness keeps its bookkeeping (served flags, wait counts, expected ring
offsets) in plain logic beside the unit. Every property is written again as
concurrent assertions in a bound checker at the size of the block, and those
run in every test that builds the unit.

.. csv-table::
   :header: "Property", "Job and size", "Depth", "Concurrent assertions", "Test"
   :widths: 24 20 12 28 16

   "The scheduler serves each dumping channel exactly once within the bound","``loop_scheduler``, 4 channels, bound 48 cycles","unbounded (PDR)","``jnd_loop_chk``: ``a_served_sva`` (528 cycles at 64 channels), ``a_issue_once_sva``, ``a_issue_full``, ``a_issue_interval``","``loop_sched``"
   "Context swaps lose or duplicate no sample","``engine_context``, one engine","unbounded (PDR)","``jnd_corr_engine_chk``: ``a_slot_each_sample``, ``a_once``, ``a_no_extra``","``engine_basic``"
   "Shadow contexts apply only at dump boundaries","``engine_context``","unbounded (PDR)","``jnd_corr_engine_chk``: ``a_apply_at_dump``","``engine_commit_pending_dump``"
   "The queues lose nothing under AXI backpressure","``dma_queues``: 2-word measurement records in a 4-word FIFO, a 2-entry symbol FIFO, two bursts outstanding, rings of 48 and 40 bytes at 0x0FE8 and 0x2FE8. ``dma_queues_meas`` and ``dma_queues_sym``: the same harness with one queue. ``dma_queues_reach``: cover of the rewrite commits","both queues 21 cycles, each queue alone 24 cycles (bounded, abc bmc3). The rewrite commit is reached in cycle 23","``jnd_dma_chk``: ``a_write_position``, ``a_commit_position``, ``a_ready_space``, ``a_drop_full``, ``a_take_in_order``, ``a_read_in_order``, ``a_burst_place``, ``a_write_index``, ``a_commit_once``, ``a_commit_read``","``host_dma_s1``, ``top_queue_backpressure``"
   "The resampler adds to its point sums only after a start since reset (mutant M045)","``acq_snap_sums``","unbounded (PDR)","``jnd_acq_chk``: ``a_sums_after_start``","``acq_unit_search``"
   "No active slot selects an input that the build does not have","``engine_context``, one engine at six inputs (so inputs 6 and 7 are absent), with the shadow RAM's simulation model","unbounded (PDR)","``jnd_corr_engine_chk``: the absent-input assertions","``engine_absent_input``, ``engine_absent_input_four``"
   "The code RAM grants a held request within the requester count, one grant a cycle, and answers each read three cycles after its grant","``code_ram_grant``, one bank at 4 requesters, depth 4","unbounded (PDR)","``jnd_code_ram_chk``: ``a_wait_bound``, ``a_one_grant``, ``a_grant_requested``, ``a_grant_when_requested``, ``a_response``, ``a_response_tag``, ``a_write_event``","``codegen_mc_streams``"
   "A running stream's next-word fetch waits for at most 15 grants of its generator's port","``code_fetch_next``, one generator's fetch logic (16 streams)","unbounded (PDR)","``jnd_code_gen_chk``: ``a_next_grants_ahead``","``codegen_start_preload``"
   "A snapshot starts only on an idle resampler, and no request is popped while one is busy (mutant M065)","``dv/mutants/proofs/M065.sby``, register window, control and resampler, run by ``make mutants``","unbounded (k = 4)","``jnd_acq_chk``: ``a_snap_start_idle``, ``a_snap_no_pop``","``acq_unit_inputs``, ``acq_unit_flush``"

The proofs and their twins do not watch quite the same signals. The shadow
proof ties an apply to the pilot dump record that the channel posted to its
mailbox, while ``a_apply_at_dump`` ties it to the dump flag of the slot's
stage 0. ``jnd_dma_chk`` compares against its own counts of words accepted,
sent, read and committed, where the queue harness numbers the data words. The
harness rings start where the first record no longer crosses 4 KB, so that a
record written again after an error response and a cleared halt commits in
cycle 23 at the earliest (``dma_queues_reach`` reaches it for both queues).
The proofs of each queue alone, to 24 cycles, take that commit in. The two
queues together, and so their grant order and the routing of B responses
between them, are proved to 21 cycles only, and ``abc pdr`` did not decide the
unbounded proof. The harness has no monitor records, so the reservation of a
monitor record in the symbol FIFO is checked by the bound checkers and
simulation alone. The harness also holds every queue enabled, so the stop
of a disabled queue and an enable before the stop are checked by
``a_stop_at_boundary`` and ``a_no_record_after_disable`` in simulation alone.

The absent-input property of ``engine_context`` failed on a 44-step trace
while the shadow RAM was cut out with its output left free, because the
command logic and the slot's staged copy then read different values from one
shadow word, so the harness now uses the RAM's simulation model. The property
has not been seen to fail on a fault: a run with the refusal removed needs
about 520 cycles to reach a start and was stopped unfinished after 15
minutes. Its concurrent twins in ``jnd_corr_engine_chk`` did fire on that
fault in ``engine_absent_input``. Both code RAM proofs fail when their bound
is lowered by one, and ``code_fetch_next`` also fails when running streams
lose their priority over loads.

``a_slot_each_sample``, ``a_issue_once_sva`` and ``a_sums_after_start`` were
added as twins of the proofs, and each was run once against a fault on a copy
of the RTL. With the engine's sample phase made to skip phase 6,
``engine_basic`` stopped at ``a_slot_each_sample``. With the resampler's add
flag set in reset, ``acq_unit_search`` stopped at ``a_sums_after_start``. A
fault in the scheduler that samples the mailboxes a cycle after an issue
stopped ``loop_sched`` at the bench's own check for a read of an empty
mailbox, and ``top_64ch_epoch`` passed with it, so ``a_issue_once_sva`` was
seen to fire only on a small harness that drives the checker alone.

Line and branch coverage
------------------------

``make coverage`` runs the tests of ``COVERAGE_FILTER`` under Verilator with
``--coverage-line --coverage-user``. Every test has a build step, which makes
its bench's build and stops, and a run, which waits for that build alone and
then runs against it, so a test's wall-clock limit covers its run and not its
build. The top-level cases share five builds (the default build with eight
engines and with one, and the builds without notches, without the monitor
and with four inputs). The engine, code generator, acquisition and FFT benches take their
case's files and cycle limits as plusargs, so their cases share one build per
set of build parameters (for example one code generator build and eight FFT
builds, and for the engine, acquisition and monitor benches a four-input build
beside the six-input ones). The loop bench still names its files in defines and builds
once per case. The unit
benches' coverage builds split their C++ functions, as the top-level build
does, which changes no coverage point but more than halves the build of the
acquisition bench (``tools/README.rst`` gives the figures). A build is made
once, and a build step that finds its build under way elsewhere stops
at once. ``COVERAGE_BUILD_JOBS`` build steps go at a time, each with
``COVERAGE_SIM_JOBS`` compile jobs, beside ``JOBS`` runs, so the runs of the
first benches go ahead while the others still build. ``make coverage_builds``
and ``make coverage_runs`` do the two halves one after the other. Each run
writes its data into a folder of its own. ``loop_jitter`` and the
closed-loop double-delta cases (``loop_dd_bandwidth``, ``loop_dd_envelope``)
build within their own runs, because they feed the simulation through named
pipes and would wait forever on a simulation that stops after its build. The target then merges
the data with ``verilator_coverage``, writes annotated sources to
``$BUILD/coverage/annotated`` and the missed points to
``$BUILD/coverage/missed.txt``, and prints the summary of
``dv/coverage/coverage_summary.py``.

The summary judges named checks, and the target fails when any of them fails:

* every run, named after its test with ``_coverage`` added, which fails when
  the test fails or when it passed without writing data,
* ``coverage_line_total`` and ``coverage_branch_total``, which fail below 90%,
* every cover point of the bound checkers (``cover property``), named
  ``cover.MODULE.LABEL``, which fails when no run hit it,
* every line of ``dv/coverage/exclusions.txt``, which fails when it matches no
  point.

A failing check named in ``dv/known_issues.txt`` is reported as XFAIL and
counted neither as passed nor as failed.

A line point of Verilator is a block of statements, so every arm of an ``if``
or a ``case`` is one point. Its branch points are the two sides of each
conditional operator and the implied ``else`` of an ``if`` that has none. A
continuous assignment has no line point, so a file of instances and
assignments has none, and the summary names such files. A point counts once,
as hit when any run hit it, in any instance, parameter set or bench. Only the
Verilog files under ``rtl/`` count, one unit per folder, with the front end's
modules (timebase, conditioning, blanker, notch) counted apart. The units are
judged by the totals, and the summary names every unit below 90% as well.

``dv/coverage/exclusions.txt`` leaves out the following, each with its reason
in the file.

The saturating arms of the notch state are no longer excluded. With ``R``
clamped to 2 to 8 the state stays within about 2^22 after reset, which
``jnd_notch_chk`` asserts on every update (``a_state_in_range``). The
coverage runs of ``top_acq_abort_on_pop`` still reach both arms, because its
Verilator runs start every flop from a random value and the unreset notch
datapath clocks those values through the state's saturation while ``rst_n``
is low. Those counts come from reset alone, not from a state in use.

.. csv-table::
   :header: "Place", "Reason"
   :widths: 34 66

   "``rtl/lib/sim/*.v``","Simulation models of the PDK's RAM macros, which are not taped out"
   "``jnd_acq_record.v`` lines 36 and 37","Value shifts of 8 and 7 need a peak of 2^38 or more, but a surface value is the sum of at most 63 terms below 2^32"
   "``jnd_acq_prod.v`` line 110","The code transform never holds -32,768"
   "``jnd_acq_handoff.v`` line 327","Default arm of a reset state register that only takes named states"

The figures below come from the coverage pass of the run of ``.ci/run`` given
under Run times, on the RTL of this tree.

====================================  ====================  ====================
Unit                                  Line                  Branch
====================================  ====================  ====================
acquisition (``acq``)                 99.9% (2,423/2,425)   100.0% (570/570)
blanker                               100.0% (36/36)        100.0% (82/82)
code generator (``code``)             100.0% (73/73)        99.4% (173/174)
codeless monitor                      99.6% (224/225)       97.7% (291/298)
conditioning (``cond``)               100.0% (69/69)        100.0% (68/68)
engine                                99.4% (166/167)       98.9% (273/276)
front-end chain (``jnd_front``)       100.0% (7/7)          100.0% (4/4)
host and DMA (``host``)               98.6% (209/212)       99.2% (240/242)
wrappers (``lib``)                    100.0% (8/8)          100.0% (16/16)
loop                                  94.6% (193/204)       99.1% (549/554)
measurement (``meas``)                100.0% (9/9)          100.0% (40/40)
notch                                 100.0% (45/45)        100.0% (60/60)
timebase                              100.0% (11/11)        99.0% (95/96)
top                                   100.0% (3/3)          100.0% (4/4)
total                                 99.5% (3,476/3,494)   99.2% (2,465/2,484)
====================================  ====================  ====================

Both totals pass, and no unit is below 90%. The loop is lowest in lines,
because 11 arms of the lock detector's ``case`` in ``jnd_loop_lock.v`` were
never reached, with a few branches of the sync engine. Every cover point of
the checkers was hit (46, the engine's ``c_absent_refused`` and the DMA's
``c_enable_before_stop`` among them), and every exclusion was used. All 286
runs passed. The time base's one missed
branch is the saturation of ``TMARK_COUNT``. The cover
points of the feature tables are checked by each case's own checks, not
counted by this target.

Mutants
-------

The mutants are one-line faults that show whether the tests notice a broken
line. ``dv/mutants/mutants.tsv`` holds every row with its old text, new text
and catching test. ``dv/mutants/draw.sh`` drew the rows with ``shuf`` on the
seed ``jundiai``, one draw per unit and class, half in control logic and half
in the datapath: M001 to M030 over the time base, conditioning, measurement,
code generator, engine, loop and host units, then M031 to M034 over the
codeless monitor, M035 to M040 over the blanker and notch sections and M041
to M046 over the acquisition engine's modules. M047 to M054 were drawn on the
seed ``double-delta`` with ``-c`` over only the loop and host lines that the
double-delta discriminator added or changed, six in the loop and two in the
host, and committed before their first run. M055 to M067 were drawn the same
way on the seed ``six-inputs`` over the lines that the six inputs and the
4,096-word RAM added or changed (front-end chain, measurement, code RAM and
generator, engine, host, acquisition registers and resampler, codeless
monitor), and committed before their first run. M068 to M070 were drawn on
the seed ``time-mark-and-spacing`` over the control lines that the mends of
the time-mark detector, the sync spacing check and the synchronizer changed,
and committed before their first run. M071 to M075 were drawn on the seed
``handover-mends`` over the control lines that the mends of the time base,
DMA queue, engine intake, host sequencer and codeless front end changed, one
row each, and committed before their first run. No line of the acquisition
handoff's mend is mutable by the operator list. ``make mutants`` applies each
row of ``MUTANT_UNITS`` to a copy of ``rtl/`` in the build folder and runs its
test, and a row passes only when the test fails on the mutant and passes on
the unchanged RTL. A row whose line moved is found through
``dv/mutants/renames.tsv``, and ``python3 dv/mutants/mutants.py locate
--elaborate UNIT`` shows where each row applies.

A survivor gets a new test, is proved equivalent, or is waived with a reason
in ``dv/mutants/verdicts.tsv`` (at most two). An equivalent row has one proof
job in ``dv/mutants/proofs``, which ``make mutants`` runs in place of the
row's test. The runner applies the row to a copy and renames the module that
holds the line (``jnd_meas`` becomes ``jnd_meas_mutant``). A failed or
undecided proof, a tool error and a job still running after 10 minutes all
fail. Where only combinational logic changed, eqy compares the two modules
with registers matched by name. Where a reset value changed, a SymbiYosys
miter of the two modules is proved by k-induction from reset, with every
output and register pair equal but the changed register, which an invariant
ties to its twin. The jobs of M001 to M027 were each run once with a killed
row of the same module in place of their own, and every one ended in FAIL or
an undecided induction. M020's module holds no other row, so its job was not
tried this way.

======  ==============  ========  ============================================  ==============================
Row     Unit            Class     Outcome                                       Catching test
======  ==============  ========  ============================================  ==============================
M001    timebase        control   equivalent (k = 4 miter)                      ``front_timebase_s1``
M002    timebase        control   killed                                        ``front_timebase_s1``
M003    timebase        datapath  killed                                        ``front_timebase_s1``
M004    cond            control   killed                                        ``front_cond_s1``
M005    cond            datapath  equivalent (eqy)                              ``front_cond_s1``
M006    cond            datapath  killed by a new test                          ``front_cond_first_window``
M007    meas            control   killed                                        ``front_meas_s1``
M008    meas            control   equivalent (k = 2 miter)                      ``front_meas_s1``
M009    meas            datapath  equivalent (k = 2 miter)                      ``front_meas_s1``
M010    code            control   killed                                        ``codegen_reset_traffic``
M011    code            control   killed                                        ``codegen_reset_traffic``
M012    code            control   killed by a new test                          ``codegen_code_reset``
M013    code            datapath  killed by a new test                          ``codegen_code_reset``
M014    code            datapath  waived                                        ``codegen_reset_traffic``
M015    code            datapath  equivalent (k = 2 miter, both bank shapes)    ``codegen_reset_traffic``
M016    code            datapath  killed                                        ``codegen_trunc_two_chip_s1``
M017    engine          control   killed                                        ``engine_basic``
M018    engine          control   killed by a new test                          ``engine_write_during_hold``
M019    engine          datapath  killed                                        ``engine_warm_sec3``
M020    engine          datapath  equivalent (eqy)                              ``engine_basic``
M021    loop            control   killed (unknown value in the log)             ``loop_cases``
M022    loop            control   killed                                        ``loop_sync``
M023    loop            datapath  equivalent (k = 1, registers matched)         ``loop_cases``
M024    loop            datapath  killed                                        ``loop_sync``
M025    host            control   killed                                        ``host_dma_s1``
M026    host            control   killed (watchdog)                             ``host_dma_s1``
M027    host            control   equivalent (k = 2 miter, three queue shapes)  ``host_dma_s1``
M028    host            datapath  killed                                        ``host_dma_s1``
M029    host            datapath  killed by a new test                          ``host_ram_idle_e8_s1``
M030    host            datapath  killed                                        ``host_dma_s1``
M031    codeless        control   killed                                        ``codeless_aiding_events``
M032    codeless        control   killed                                        ``codeless_aiding_events``
M033    codeless        datapath  killed                                        ``codeless_basic``
M034    codeless        datapath  killed                                        ``codeless_basic``
M035    blanker         control   killed by a new checker property              ``front_blanker_random_s1``
M036    blanker         control   killed                                        ``front_blanker_random_s1``
M037    blanker         datapath  killed                                        ``front_blanker_pulses_s1``
M038    blanker         datapath  killed by a new checker property              ``front_blanker_pulses_s1``
M039    notch_section   control   killed by a new checker property              ``front_notch_settings_s1``
M040    notch_section   datapath  killed                                        ``front_notch_tones``
M041    acq_regs        control   killed (watchdog)                             ``acq_unit_regs``
M042    acq_regs        control   killed by a new check                         ``acq_unit_regs``
M043    acq_cache       control   killed                                        ``acq_unit_cache``
M044    acq_prod        datapath  killed                                        ``acq_unit_search``
M045    acq_snap        datapath  equivalent (PDR, ``acq_snap_sums``)           ``acq_unit_search``
M046    acq_code        datapath  killed by a changed bench start               ``acq_unit_cache``
M047    loop            control   killed                                        ``loop_dd_rand``
M048    loop            control   killed                                        ``loop_dd_rand``
M049    loop            control   killed (unknown control output)               ``loop_dd_rand``
M050    loop            datapath  killed                                        ``loop_dd_rand``
M051    loop            datapath  killed                                        ``loop_dd_rand``
M052    loop            datapath  killed                                        ``loop_dd_rand``
M053    host            control   killed                                        ``host_regs_e8_s1``
M054    host            datapath  killed                                        ``host_regs_e8_s1``
M055    front           control   killed                                        ``front_cond_chain_i4``
M056    front           datapath  killed                                        ``front_cond_chain_four_input``
M057    meas            datapath  killed                                        ``front_meas_s1``
M058    code            control   killed                                        ``codegen_mc_streams``
M059    code            datapath  killed                                        ``codegen_e6_wrap``
M060    engine          control   killed                                        ``engine_absent_input``
M061    engine          datapath  equivalent (k = 2 miter, both builds)         ``engine_inputs_4_5``
M062    host            control   killed                                        ``host_regs_e8_s1``
M063    host            datapath  killed                                        ``host_regs_e8_s1``
M064    acq_regs        control   killed                                        ``acq_unit_inputs``
M065    acq_snap        control   equivalent (k = 4 miter with the control)     ``acq_unit_inputs``
M066    codeless        control   killed                                        ``codeless_own_input``
M067    codeless        datapath  equivalent (eqy, both builds)                 ``codeless_own_input``
M068    timebase        control   killed                                        ``front_timebase_s1``
M069    engine          control   killed                                        ``engine_spacing_short``
M070    lib             control   killed                                        ``lib_sync_s1``
M071    timebase        control   killed                                        ``front_timebase_s1``
M072    dma_queue       control   equivalent (k = 2 miter of the three queues)  ``host_dma_s1``
M073    engine_intake   control   killed                                        ``engine_stop_meets_update``
M074    host_seq        control   killed                                        ``host_regs_e8_s1``
M075    codeless_front  control   killed                                        ``codeless_loss_end_write``
======  ==============  ========  ============================================  ==============================

Of the 75 rows, 61 are killed, 13 proved equivalent and one waived. M056
lies in the generate branch of absent inputs, which no six-input build has,
so its drawn test could not see it, and it now names the four-input run of
the conditioning bench, which kills it. M061, M065 and M067 change logic that
no reachable state reads: the multiplexer default and the padding for a
select of an absent input, which the refusals keep out of every active slot
and monitor run, and the resampler's rate copy, whose input holds for the
whole snapshot. M072 drops the reset of the queue's stopping flag, which
every cycle out of reset loads from the running flag, and no read of it
matters while the queue is stopped. Its job failed with the faults of M025
and M028 in place of its own, and M027's job now pairs the new flag too.
Each proof states in its header what it takes from other
proofs and checkers, and each failed on a planted fault that matters (the rate
copy mixed with the tick, an absent select reading a nonzero sample, the
refusal term cut to select 7). M065's job holds the register window and the
control and proves that a snapshot starts only on an idle resampler and that
no request is popped while one is busy, so it assumes only that both copies
start from one state. M061 takes from the ``engine_context`` proof that no
active slot selects an absent input in the six-input build, and from the
engine checker's assertions (simulation only) the same fact in the four-input
build and that stage 5 is active exactly five cycles after an active stage 0.
M061 runs on the bitwuzla solver, because yices did not finish in several
minutes. The new checker assertions are ``a_snap_start_idle`` and
``a_snap_no_pop`` in ``jnd_acq_chk`` and ``a_post_active`` in
``jnd_corr_engine_chk``. The reasons of the
equivalent and waived rows are in ``dv/mutants/verdicts.tsv``. M014 sets the code generator's started flags to
ones in reset. A flag is read only with the slot's ready bit, and the load
that raises ready clears the flag, so we expect no test to see it. The
induction step of its proof was still undecided after 18 minutes, so the row
stays a waived survivor.

The new tests and checks behind the "killed by" rows check points that the
older tests left open. The first AGC window after a reset must count from
empty bins over the full default window of 2^24 samples (M006). The code
generator and code RAMs held in reset under requests from every port must
grant and answer nothing and keep every output known (M012, M013). A shadow
write to one channel must not be refused while another channel's command
waits for its apply sample (M018). The host must not request the code RAMs in
reset or before the first host access (M029). Every register of the blanker's
answer and commit path and both notch gradient registers must be known from
the first cycle out of reset, and a blanker write is taken only with its own
answer (M035, M038, M039). The acquisition unit's outputs are low and known in
reset (M042), and the bench's Gold code takes a register-B start that is not
all ones (M046).

Gate-level checks
-----------------

``make gate_test`` and ``make gate_reset`` run a synthesized netlist of the
whole default build in the default simulator, four-state from X, with the
PDK's cell models without timing and our own RAM models. The netlist is the
one that ``make synth`` writes unless ``GATE_NETLIST`` names another, and it
is read where it lies. Neither target starts synthesis, so a missing netlist
fails them, and both need ``TEST PASSED`` in the log.

``make gate_test`` plays ``top_e5b_track`` (``GATE_CASE``) on the netlist
with every check of the case, the comparison with the model included. The
bound checkers are left out, because they bind to modules and nets that the
flat netlist no longer has (the two bound to ``jnd_top`` use internal nets
too). The AXI4-Lite checker sees only ports and stays on, and so do the
testbench's own protocol checks on both AXI ports. A case with a ``dumps``
check would lose it, since the dump probe binds inside the loop processor,
but ``top_e5b_track`` has none. The testbench instantiates ``jnd_top`` with
parameters, so ``dv/gate/jnd_top_netlist_shell.sv`` takes that name and the
netlist's own top is renamed as the simulator reads it, through a named pipe
rather than a copy of the file.

``make gate_reset`` runs ``dv/gate/tb_gate_reset.sv``. Inputs and ``rst_n``
are X for 4 cycles, then ``rst_n`` is low for 16 cycles, and the outputs are
checked from the first cycle of reset to cycle 2,000 by the rules of
``dv/gate/outputs.txt``. Every valid and ready, ``m_axi_bready``, ``pps`` and
``irq`` must be known from cycle 0, the slave's readies and responses and the
master's valids low in reset, and the fixed AXI fields at their specified
values. The bench fails unless some output bits were unknown before reset, so
a run that did not start from X cannot pass. A write and a read of ``ID`` are
issued as ``rst_n`` rises and must be answered as the specification says.
``m_axi_wlast`` comes from the DMA's beat buffer, which has no reset, so it is
judged as data, known only while ``wvalid`` is high.

The netlist of this tree comes from one ``make synth`` run on its RTL. The
rows of earlier RTL ran on the tree before the last engine, notch and
codeless timing changes, and their netlist is that of the ``make synth`` row.
Every run shared the 8-core machine with other work, so the times are only a
guide. Memory is the peak resident size of the largest process of the run.

.. csv-table::
   :header: "Target", "Netlist", "Result", "Wall time", "Peak memory"
   :widths: 16 36 24 12 12

   "``make synth``","this tree","1,555,545 cells, setup met with 5.3 ps to spare (the codeless monitor's loop, not a changed line)","about 100 s (file times)","not measured"
   "``make gate_test``","``make synth`` of this tree","passed, 4 of 4 checks","221 s","2.9 GB"
   "``make gate_reset``","``make synth`` of this tree","passed, 146 output bits unknown before reset","16 s","3.0 GB"
   "``make synth``","earlier RTL","1,466,888 cells written, setup missed by 68.7 ps","575 s","4.4 GB"
   "``make gate_test``","earlier RTL","passed, 4 of 4 checks","1,057 s","2.8 GB"
   "``make gate_reset``","earlier RTL","passed, 146 output bits unknown before reset","119 s","2.5 GB"

Known gaps
----------

The known-issues list of the block is in ``README.rst``, and the failing tests
it names are in ``dv/known_issues.txt``. Besides the open points noted under
each feature, no top-level test checks accumulator saturation (the engine
bench does), the loop debug data word or epochs closer than 4,096 samples.

Run times
---------

The figures come from one run of ``.ci/run`` in a fresh clone of this tree
(before its last documentation commits) with an empty ``HOME``, on 8 cores
with nothing else running, which ended with 435 passed and 0 failed.

.. csv-table::
   :header: "Step", "Jobs", "Starts", "Done after"
   :widths: 40 20 20 20

   "``make coverage``","2 build steps of half the cores each, runs on every core","at once","1,408 s, 286 runs passed"
   "``make formal``","9 jobs, one core each","at once","302 s, 9 passed"
   "``make lint``, ``make elab``","5 builds side by side, and 2 builds one after the other","at once","140 s and 32 s"
   "``make test`` with ``LEAVE_COVERED=1``","2","at once","119 s, 27 passed"
   "``make mutants``","2","after lint and elab","722 s, 74 passed (M014 waived, not run)"
   "Whole run","","","1,410 s (24 minutes)"
   "Longest runs of the coverage pass","","","``top_acq_abort_on_pop`` 745 s (12 seeds, three at a time), ``top_notch_track`` 470 s, ``top_dme_snr_2ms`` 389 s, ``top_acq_max_segments`` 347 s, ``top_dd_multipath`` 313 s"

The cases added with the hand-over mends ran 0.2 to 36 s each in that
coverage pass: the acquisition abort sweeps 11 to 36 s (106 s in all), the
time-base cases 7 to 32 s (50 s), and the engine, monitor, loop, host and DMA
bench cases under 2 s each, with the new phases of the host and DMA benches
inside their runs. The five new mutant rows took a few seconds each and the
M072 proof 14 s. The same script on the tree before the mends took 1,312 s
(416 passed) on the same kind of machine with nothing else running, so the
run grew by 98 s, of which the new cases explain about 30 s on eight cores.

The cases added with the mends of the time-mark detector and the sync spacing
check took 4 to 14 s each in the coverage pass of the 1,312 s run (``top_time_mark_first_cycle``
4 s, ``top_time_mark_held`` 5 s, ``top_spacing_phase_lock`` 14 s,
``acq_unit_abort_handoff_go`` 11 s), and the three new mutant rows a few
seconds each. The same script on the tree before them took 1,531 s (410
passed) on the same kind of machine with nothing else running, so the mends
did not make CI longer. The two runs differ by more than the new cases, which
shows how much the machine alone moves these times.

The six inputs were to leave CI no longer than before (DR-34), and they did
not meet that. The same script on the tree before them (the double-delta
tree), in a fresh clone on the same machine with nothing else running, ended
with 365 passed and 0 failed in 1,131 s (19 minutes): coverage 1,131 s,
mutants 499 s, formal 234 s, lint 145 s, test 127 s, elab 10 s. So the whole
run grew by 400 s (35%), both runs staying under the 30-minute aim. The
coverage pass, which sets the time, took 11,022 s of processor time against
8,950 s: 1,207 s more for the new cases (below), and 848 s more (14%) for the
released top-level cases, which now simulate six front-end chains instead of
four. Its longest run, ``top_acq_abort_on_pop``, went from 617 to 751 s. No
change was made to win the time back.
The earlier figures of this plan (2,399 s for the double-delta tree beside the
acquisition engine's equivalence jobs, 2,103 s for release 1.0) were taken
on other machines and under other loads, so they do not compare with these.

The new cases took about 1,210 s of processor time in the coverage pass of
the run above: the four-input top-level build (286 s) and its case (26 s),
``top_e6_mcode_wrap`` (210 s, one engine), ``top_acq_ho_input5`` (66 s), the
other four top-level cases (15 to 25 s each), the four-input builds of the
host, acquisition and engine benches (64 to 104 s each) and the front-end,
code generator, loop, engine, acquisition and monitor bench cases (under 15 s
each, with their builds under 75 s). Every released top-level case also
simulates two more front-end chains. The 13 new mutant rows take a few seconds
each, and the two new proofs 8 and 153 s.
