Jundiai-GNSS verification
=========================

We verify the block at two levels. The hardest units (code generator, engine,
loop, DMA) have benches of their own under ``dv/bench``. The whole block runs
in one directed SystemVerilog testbench, ``dv/tb/tb_top.sv``, which plays
front-end sample files through a behavioral front end, answers the AXI4 master
with a memory model and drives the AXI4-Lite slave from a host program. After
the run, two checkers read what the testbench logged: our own case checks
(``dv/tb/check_case.py``), which take their expected values from the stimulus
and the interface specification, and the comparison with the Python NumPy
reference model (``python3 -m jndmodel.check``), which replays the same
stimulus and host log and compares every record in memory field by field.
Neither checker reads a value from the design to decide what is right.

Top-level testbench
-------------------

A run works on one case directory. ``dv/tb/run_case.sh NAME [SEED]`` builds the
case from ``dv/tests/cases/NAME.py`` into ``$BUILD/cases/NAME``, simulates
through ``tools/sim.sh`` with the RTL of ``$RTL_DIR`` (default ``rtl``), the
macro models and the bound checkers, and then runs the case's checks. It
exits 0 only if the simulation prints ``TEST PASSED`` and every check passes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - ``tb_top.sv``
     - Clock (2.222 ns), cycle counts, the DUT, interrupt and PPS logs, the cycle watchdog and the end of the run
   * - ``tb_fe.sv``
     - Four front-end inputs strobing at their phases, missing and double strobes, random junk on the sample pins outside strobes, and the asynchronous time-mark pin
   * - ``tb_axi_mem.sv``
     - AXI4 write memory with programmable latency, random AW, W and B stalls, error responses on chosen beats, up to eight bursts outstanding, and its own protocol checks
   * - ``tb_axil_host.sv``
     - Runs ``host.txt``, owns ``rst_n``, checks every response and the slave's protocol, logs every access
   * - ``tbcase.py``, ``gen_case.py``
     - Case builder used by the case definitions, and the generator
   * - ``check_case.py``
     - Checks of the logs against the case's ``checks.json``

A run begins with 16 power-up cycles in which ``rst_n`` is high, and then
``rst_n`` falls. We need them for Verilator, which applies an asynchronous
reset only on an edge of the reset or of the clock. From a random start, a reset
synchronizer whose output began low would give the flops behind it no reset
edge, and they would hold random values into the first clock edge in reset.
After the power-up cycles every synchronizer output is high, so it falls with
``rst_n``. Nothing is defined before the first reset, so the bound checkers
are switched off (``$assertoff``) until ``rst_n`` falls, and the cycle counts,
the memory model and the testbench's own checks start at the same moment.
Every test has the cycle watchdog (parameter ``watchdog``, by default
twice the run length plus 20,000 cycles), and a time-out is a failure. Outputs are driven
and sampled at the falling clock edge, with a 100 ps settling time for
combinational answers, so the same bench gives the same result in both
simulators. Random choices (stalls, handshake skew, junk samples) come from an
xorshift generator seeded by the case, never from ``randomize()``.

Cycle counting
~~~~~~~~~~~~~~

The testbench counts cycles itself from the reset release, as the interface
specification's sample timing defines them. Edge 0 is the first rising edge
that samples ``rst_n`` high, cycle ``c`` starts at edge ``c + 1``, and the
sample count in cycle ``c`` is ``floor(c/8)``. A second count, the front-end
timeline, starts at the first release and keeps running through later resets.
The front end strobes on that timeline, so a reset that ends at a different
point of the eight-cycle period moves every input's phase, as a real front end
would. Input ``k`` with phase ``p`` strobes in the cycle at which the timeline
reads ``8j + p``, carrying line ``j`` of ``fe<k>.txt``. A double strobe puts
the extra strobe at phase ``p XOR 4`` in the same period, with the first pair
of the line on the earlier strobe.

Protocol checks of the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the bench's own and do not rely on the design's bound checkers.

* While ``rst_n`` is low and in cycle -1, ``awready``, ``wready``,
  ``arready``, ``bvalid`` and ``rvalid`` of the slave and ``awvalid`` and
  ``wvalid`` of the master are low.
* An access started in cycle 0 after any reset has its address (and data) accepted in cycle 0.
* A write response comes at least one cycle after both address and data were
  accepted, and a read response after the address. Each comes within 300 cycles.
  ``bvalid`` and ``rvalid`` hold, with their data, until taken, and never come unasked.
* The master's ``awid``, ``awsize``, ``awburst``, ``awcache``, ``awprot`` and
  ``wstrb`` are the fixed values of the specification, bursts have at most 16
  beats, start 8-byte aligned and do not cross 4 KB, ``wlast`` marks the last
  beat exactly, and address and data hold until accepted.
* Handshake and data signals are known after reset, and ``irq`` and ``pps`` are known.

File formats
~~~~~~~~~~~~

The model uses the same files. All are plain text with one item a line.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - File
     - Lines
   * - ``fe0.txt`` .. ``fe3.txt``
     - ``N i q``, ``M 0 0`` or ``D i q i2 q2`` per front-end period, from period 0
   * - ``params.txt``
     - ``phase0`` .. ``phase3``, ``samples`` (run length on the front-end timeline), ``axi_latency``, ``axi_aw_stall``, ``axi_w_stall``, ``axi_b_stall`` (percent), ``axi_error_at`` (beat numbers from the start of the run), ``seed``, and optionally ``time_mark`` (rising edges, in fractional cycles of the front-end timeline), ``time_mark_width``, ``reset_cycles``, ``host_skew``, ``watchdog``, ``drain``
   * - ``host.txt``
     - ``W addr data [strb]``, ``WE addr data [strb]``, ``R addr expected mask``, ``RE addr``, ``RV addr``, ``WAIT sample``, ``RESET cycles [at_cycle]``, ``WV addr data`` (either answer, judged by the model), ``WR waddr wdata raddr expected mask`` (a write and a read offered together), ``END``, all numbers but samples and cycles in hex
   * - ``host_log.txt``
     - ``cmd addr data resp cycle sample [strb]`` per access, with the cycle in which ``bvalid`` or ``rvalid`` first rose and ``resp`` one of OKAY, SLVERR, DECERR, LOST (cut by a reset). A ``WV`` is logged as ``W`` or ``WE`` by its answer, and a ``WR`` as a ``W`` line and an ``R`` line. ``RESET 0000 cycles - cycle sample`` where ``rst_n`` fell, and ``RELEASE 0000 offset - 0 0`` giving the front-end cycle of the new cycle 0
   * - ``axi_writes.txt``
     - ``awaddr bresp beat...`` per burst in response order
   * - ``axi_times.txt``
     - ``awaddr awlen bresp aw_cycle last_beat_cycle b_cycle`` per burst in the same order, ``# reset`` at every reset (the first one included) and ``# reset drops ...`` when a reset cut bursts in flight
   * - ``irq_log.txt``, ``pps_log.txt``
     - ``cycle value`` at every change

``RESET cycles at_cycle`` lowers ``rst_n`` during cycle ``at_cycle`` while the
host program goes on, so a reset can hit an access in flight. ``WAIT s``
directly followed by ``RESET n`` always puts the new cycle 0 at front-end cycle
``8s + 3 + n``, which cases use to align a restart with the signal.

Tests
-----

The tests below run with ``dv/tb/run_case.sh`` on the shipped file lists,
with the bound checkers. The run times are wall-clock times of one run of the
whole list, two tests at a time, on a machine that was busy with other jobs
(load about 22 on 8 cores), so they are upper figures. The 39 runs took 606
seconds together, about 5 minutes of wall time two at a time.

.. list-table::
   :header-rows: 1
   :widths: 22 46 22 10

   * - Test
     - What it checks
     - Cover points
     - Run time
   * - ``top_reg_smoke``
     - ID, VERSION, CAPS, FE_DELAY, SCRATCH with byte strobes, RO and unmapped SLVERR with nothing changed, partial writes refused on a command, a window and a context, W1C of ``INT_STATUS`` and ``irq[3]``, counters at reset, shadow read-back, strobe phase registers, the first access in cycle 0
     - every register group read once, strobe 0 write
     - 9 s
   * - ``top_smoke_random_init``
     - ``top_reg_smoke`` from a random initial state of every flop and memory
     - random start state
     - 9 s
   * - ``top_caps_units``
     - CAPS names acquisition, blanker, loop and DMA in the default build
     - 
     - 7 s
   * - ``top_random_host_s1`` .. ``s3``
     - 500 random accesses per seed to RW registers, profiles and shadows with random byte strobes, RO writes and unmapped accesses, then a full read-back
     - partial write on every plain register kind
     - 14 s each
   * - ``top_host_collision``
     - A write and a read offered in the same cycle, to the same register and to different ones: the read answers no earlier than the write and sees its value
     - read and write together
     - 10 s
   * - ``top_random_commands_s1`` .. ``s3``
     - Random starts (some inside the lead), stops, commits with tap changes and restarts with new rates on six channels of noise, every 20 to 260 samples under AXI stalls: each command's answer, the refusals and both record sets are judged by the model
     - about 40 commands per seed, a third refused
     - 24 s each
   * - ``top_reset_traffic``
     - A reset while master bursts are outstanding and a host read is in flight, quiet ports in reset, the first access after release in cycle 0, reset values, and a clean record set after reprogramming
     - reset with bursts dropped, access lost
     - 10 s
   * - ``top_strobe_phase_reset``
     - Distinct phases 1, 6, 3 and 0, then a reset that moves every phase by one: phase registers, seen bits and both record sets' headers, no phase event (DR-6)
     - phase change across reset
     - 10 s
   * - ``top_strobe_errors``
     - Missing and double strobes counted per input with their events, and no count before an input's first strobe
     - missing, double, late first strobe
     - 9 s
   * - ``top_cond_stats``
     - AGC sums and both histograms of every input over 256-sample windows, with inputs that repeat every 16 samples so that any window gives the same counts, and the window count
     - every histogram bin, full-scale values
     - 12 s
   * - ``top_cond_track``
     - DC offset and a 250 kHz offset removed by the conditioning (DC removal and mixer on) ahead of two tracked channels, records against the model
     - conditioning in the data path
     - 19 s
   * - ``top_time_mark_pps``
     - ``TMARK`` and ``TMARK_COUNT`` for five asynchronous marks, the time-mark event and ``irq[3]``, PPS edges and width, and the time mark in two epoch headers, one mark landing exactly on the last cycle that an epoch may show and one a cycle too late, against the model
     - mark between edges, both header boundary cases, PPS over many periods
     - 12 s
   * - ``top_meas_idle``
     - Two epochs with every channel idle: headers, idle records, write index, ``irq[0]``, no drops, and the model
     - two sets in one ring
     - 14 s
   * - ``top_epoch_past``
     - An epoch start already past when enabled is skipped to the next period, and a period of 1,000 acts as 4,096: two idle sets at the expected samples, against the model
     - ``EPOCH_START`` in the past
     - 15 s
   * - ``top_meas_epoch``
     - Four channels active on noise on four inputs: records against the model
     - every input used
     - 15 s
   * - ``top_track_random_init``
     - ``top_e5b_track`` from a random initial state, so the loop-state RAM, shadows and code RAMs start with junk (DR-2)
     - random start state under tracking
     - 12 s
   * - ``top_e5b_track``
     - Two E5b-like satellites with 255-chip codes tracked from a programmed start through conditioning, engines, loop, measurement and DMA, a third channel on noise, records against the model and phase lock on the tracked channels
     - phase lock reached
     - 17 s
   * - ``top_memory_code``
     - A 255-chip pilot memory code written through the code RAM window across the end of the RAM, read back word by word with the address increments, and tracked to phase lock, against the model
     - memory code wrapping the RAM end
     - 13 s
   * - ``top_boc_taps``
     - A BOC(1,1) satellite tracked by channels with pilot and data BOC on and off and with wide (plus or minus 127) and odd tap offsets, against the model
     - BOC on both codes, extreme offsets
     - 17 s
   * - ``top_lock_loss``
     - A tracked satellite disappears: the channel drops to pull-in, ``LOCK_LOSS_COUNT``, ``LOCK_LOSS_CHANNEL``, the event and ``irq[3]``, while the other channel keeps phase lock, against the model
     - loss of lock
     - 18 s
   * - ``top_channel_commands``
     - Refused commands on idle and armed channels, starts inside the lead and in the past, stop of an armed channel, shadow writes refused while a commit is pending and accepted after the apply, commit over commit, stop and restart of a channel with a zero code rate, and the model (DR-5, DR-7, DR-13)
     - every refusal rule
     - 13 s
   * - ``top_commit_locked``
     - Tap changes committed on two tracking channels, one while its dump waits in the mailbox: generation unchanged, no commit left pending, no loss of lock, phase lock in the last record set, records against the model (DR-1)
     - commit with a dump pending
     - 15 s
   * - ``top_axi_error``
     - An error response halts the measurement queue before the write index moves, ``Q_STATUS`` holds the response, ``AXI_ERROR`` and ``irq[3]``, and clearing the halt rewrites the whole set, against the model
     - error response, halt and resume
     - 8 s
   * - ``top_strobe_faults_track``
     - ``top_e5b_track`` with missing and double strobes on the tracked input and a burst of missing strobes on another, under AXI stalls: blanked zeros and replaced samples against the model
     - faults inside integrations
     - 17 s
   * - ``top_symbols_warm``
     - Two channels warm-started in the locked stage with four-epoch pilot and two-epoch data integration on signals with secondary codes and data bits: data-only dumps, symbols in the symbol ring in order, ``irq[1]``, records and symbols against the model (DR-4)
     - symbol queue beside the measurement queue
     - 16 s
   * - ``top_queue_backpressure``
     - A 6,000-byte ring under 50% stalls on every channel: two sets fit, the third waits in the DMA and the fourth in the measurement buffer, the fifth epoch is dropped whole with ``EPOCH_DROP``, and once the reader frees space both held sets are written, the first split across the ring end
     - ring full, both buffers full, set split at the ring end
     - 16 s
   * - ``top_ring_edges``
     - A measurement ring that starts 16 bytes below a 4 KB boundary and is sized so the second set wraps: every burst stays inside the ring and off the boundary, the wrapped set is whole, against the model
     - burst split at 4 KB and at the ring end
     - 12 s
   * - ``top_mcode_128``
     - 64 channels with memory codes on pilot and data at 1.99 chips per sample, 128 streams reading 16 codes from the code RAM at once, records against the model (a late word would change the accumulations and so the loop's rates) (DR-9)
     - code RAM arbiter at full load
     - 16 s
   * - ``top_64ch_epoch``
     - 64 channels active with a 200-cycle write latency: the record set must be in memory within 9,000 cycles of the epoch sample (the figure is printed), records against the model
     - 64 active channels
     - 14 s
   * - ``top_dump_nco``
     - 64 channels dump on one sample and the epoch falls on dump + 84: every channel shows its updated rates, no late or stale update, and the model. The dump-to-NCO figure follows from the documented apply timing (at most 679 cycles)
     - 64 coincident dumps
     - 17 s
   * - ``top_epoch_64_dump``
     - The epoch falls on the sample where all 64 channels dump: captures against the model (DR-3)
     - epoch on a dump sample
     - 17 s
   * - ``top_collisions``
     - A stop on a channel's dump sample (its update is stale), a stop while an update is held for its apply sample (discarded, not counted), a restart pending when a dump comes (the dump's update is stale and the restart applies on the dump sample): ``STALE_COUNT`` is 2, no late update, records against the model
     - three collision rows of the specification
     - 12 s
   * - ``top_64ch_stress``
     - 64 channels warm-started in the locked stage on eight satellites, 192 symbols and an epoch set through one master with 30% stalls on every channel and 200-cycle latency: no drop, no halt, every symbol and record against the model
     - both queues busy together
     - 49 s
   * - ``top_dump_nco_before``
     - As ``top_dump_nco`` with the epoch one sample earlier: every channel still shows its start rates, so no update takes effect early
     - 
     - 35 s
   * - ``top_reset_restart``
     - Reset in mid-tracking, then both channels restarted on the other satellite: records of both reset periods against the model (DR-2)
     - restart after reset on a new satellite
     - 18 s

Targets measured at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The measurement epoch figure is the cycle of the last B response of the record
set minus eight times the epoch sample, measured by ``top_64ch_epoch`` and
failed above 9,000. The dump-to-NCO figure is not visible at the ports
directly. We check that every one of 64 coincident updates is in force on the
apply sample (its capture on that sample shows the new rates) and that no
update was late, which bounds the latency by 84 samples plus the slot offset,
679 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - Target
     - Last run
     - Test
   * - Measurement epoch in memory, 64 channels, 200-cycle write latency
     - 9,000 cycles
     - 678 cycles
     - ``top_64ch_epoch``
   * - Dump to NCO update, 64 channels on one sample
     - 700 cycles
     - at most 679 cycles (no late update, all applied on dump + 84)
     - ``top_dump_nco``

Design review coverage
----------------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - ID
     - Top-level coverage
   * - DR-1
     - ``top_commit_locked`` on channels in phase lock. The short top-level runs do not reach the locked stage with long integration, which stays with the engine bench.
   * - DR-2
     - ``top_reset_restart``, ``top_track_random_init``
   * - DR-3
     - ``top_epoch_64_dump`` and ``top_dump_nco``
   * - DR-4
     - ``top_symbols_warm`` with warm starts in the locked stage and a data integration shorter than the pilot one
   * - DR-5
     - ``top_channel_commands`` for the host side. Handoff is not covered here.
   * - DR-6
     - ``top_strobe_phase_reset``
   * - DR-7
     - ``top_channel_commands`` (start inside the lead refused, start on a new code after a stop)
   * - DR-8
     - The run times in this document
   * - DR-9
     - ``top_mcode_128``
   * - DR-10
     - Not at the top level (acquisition)
   * - DR-11
     - Not at the top level (loop bench)
   * - DR-12
     - Not at the top level (acquisition)
   * - DR-13
     - ``top_channel_commands``

Decisions taken in the testbench
--------------------------------

These points are not settled by the interface specification, so the testbench
and the model follow the choice below.

* The channel field of a measurement record holds the channel number for idle
  channels too, so an idle record is ``{0, ch << 56, 0, 0}`` after reset.
* ``INT_ENABLE`` reads back only the defined status bits.
* A double strobe's extra strobe is at another phase. Whether it raises the
  phase-change event is left open, so no test checks that event around a double.
* An access at the master port in the first cycle after reset can only be a
  slave readiness question, so the memory model is ready from cycle 0 and the
  check is that the master stays quiet in reset.
* ``CAPS`` bits 4 to 9 report the units the build contains, so a unit that is
  enabled by its parameter but not built reads 0.
* A write to a plain RW register with ``wstrb`` of 0 answers OKAY and changes nothing.
* A read offered in the same cycle as a write answers no earlier than the write.

Planned tests for units not built yet
-------------------------------------

These cases are fixed now so that the units are built against them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Finding
     - Test
   * - DR-10
     - An acquisition whose winning cell is an early one: peak, index and second peak against NumPy's FFT within 0.5 dB.
   * - DR-12
     - Rewrite a memory code and repeat the request: the new surface matches NumPy, so the code-FFT cache was invalidated.
   * - DR-15
     - L5-I with N = 32,768 and a snapshot that starts halfway through secondary chip 5, so every one-period segment would hold a reversal at its midpoint: the peak is at the true Doppler and code phase, and the handoff starts within the FLL's pull-in range.
   * - DR-5
     - Two handoffs to one channel, and a host commit inside the arm window: the second handoff reports the channel busy and the host access answers SLVERR.

Known issues
------------

The known-issues list of the block is kept in ``README.rst``, and the failing
tests that it names are listed in ``dv/known_issues.txt``. Two points concern
the testbench alone. No test has run under Verilator with the whole design,
because its C++ build did not finish within 45 minutes on this machine, so the
bench was run under Verilator only against a stand-in of the top outside the
repository. Not covered at the top level are acquisition and handoff, the
blanker, the notch and the codeless monitor (not built), secondary and bit sync
reached by the loop itself (covered on the loop bench), accumulator saturation
(covered on the engine bench), the loop debug window, a full symbol FIFO, and
epochs closer than 4,096 samples.

Mutants
-------

The mutants are deliberate one-line faults in the RTL that show whether the
tests notice a broken line. Each one is applied to a copy of ``rtl/`` in the
build folder and never to the RTL of the repository. The table is
``dv/mutants/mutants.tsv``, with the old text, the new text and the catching
test of every row. ``dv/mutants/draw.sh`` drew its 30 rows with ``shuf`` on the
seed ``jundiai``, one draw per unit and class, 15 in control logic and 15 in
the datapath. The units are the modules ``timebase`` and ``cond`` and the
folders ``meas``, ``code``, ``engine``, ``loop`` and ``host`` (the last one
holds the DMA as well). ``make mutants MUTANT_UNITS="..."`` runs the rows of
the named units through ``dv/mutants/run.sh``. A row passes only when its test
fails on the mutant and passes on the unchanged RTL. When a row's line has
moved to another module of its unit or its signals were renamed, the row
applies to the one line of the unit's folder that reads its old text with the
names of ``dv/mutants/renames.tsv`` replaced.
``python3 dv/mutants/mutants.py locate --elaborate UNIT`` shows where each row
applies and that the RTL still elaborates with the fault in place.

A survivor got a new test, was proved equivalent or, once, was waived. We proved a mutant
equivalent with eqy where only combinational logic changed. For M023 the eqy
run did not finish within 15 minutes over its 38,848 partitions, so the same
check ran as one Yosys ``equiv_simple`` job on the loop datapath. Where a reset
value changed, we ran a k-induction proof of the unchanged module against the
mutant in SymbiYosys. It starts in reset and compares every output and every
register pair, except the changed register, which is tied to its twin by an
invariant (for M001, the next epoch agrees whenever an epoch is armed or due).
Storage without a reset starts with the same value in both copies.
RAM instances are cut out of both copies, so their inputs are compared and
their read data is one free input. ``make mutants`` does not rerun these proofs.
The equivalent rows and the waived one are listed in
``dv/mutants/verdicts.tsv``, and ``make mutants`` prints them as not run
instead of applying them. The proof jobs were one-off files outside the
repository, so they are not yet reproducible from it, which is a known issue.

One row is waived. M014 sets the started flags of the code generator to ones
in reset. A flag is read only together with the slot's ready bit, and the load
that raises the ready bit clears the flag in the same cycle, so we expect no
test to see it. The base case of its k-induction proof passed, but the
induction step was still undecided after 18 minutes, so the row stays a
survivor.

.. list-table::
   :header-rows: 1
   :widths: 8 12 12 40 28

   * - Row
     - Unit
     - Class
     - Outcome
     - Catching test
   * - M001
     - timebase
     - control
     - equivalent, k-induction (next epoch read only while armed)
     - ``front_timebase_s1`` (survives)
   * - M002
     - timebase
     - control
     - killed
     - ``front_timebase_s1``
   * - M003
     - timebase
     - datapath
     - killed
     - ``front_timebase_s1``
   * - M004
     - cond
     - control
     - killed
     - ``front_cond_s1``
   * - M005
     - cond
     - datapath
     - equivalent, eqy (wider zero fill is cut off)
     - ``front_cond_s1`` (survives)
   * - M006
     - cond
     - datapath
     - killed by a new test
     - ``front_cond_first_window``
   * - M007
     - meas
     - control
     - killed
     - ``front_meas_s1``
   * - M008
     - meas
     - control
     - equivalent, k-induction (skid word read only while valid)
     - ``front_meas_s1`` (survives)
   * - M009
     - meas
     - datapath
     - equivalent, k-induction (count cleared when a set starts)
     - ``front_meas_s1`` (survives)
   * - M010
     - code
     - control
     - killed
     - ``codegen_reset_traffic``
   * - M011
     - code
     - control
     - killed
     - ``codegen_reset_traffic``
   * - M012
     - code
     - control
     - killed by a new test
     - ``codegen_code_reset``
   * - M013
     - code
     - datapath
     - killed by a new test
     - ``codegen_code_reset``
   * - M014
     - code
     - datapath
     - waived (reason below)
     - ``codegen_reset_traffic`` (survives)
   * - M015
     - code
     - datapath
     - equivalent, k-induction, with the response tag compared only while its valid is high
     - ``codegen_reset_traffic`` (survives)
   * - M016
     - code
     - datapath
     - killed
     - ``codegen_trunc_two_chip_s1``
   * - M017
     - engine
     - control
     - killed
     - ``engine_basic``
   * - M018
     - engine
     - control
     - killed by a new test
     - ``engine_write_during_hold``
   * - M019
     - engine
     - datapath
     - killed
     - ``engine_warm_sec3``
   * - M020
     - engine
     - datapath
     - equivalent, eqy (default overwritten in every path)
     - ``engine_basic`` (survives)
   * - M021
     - loop
     - control
     - killed
     - ``loop_cases``
   * - M022
     - loop
     - control
     - killed
     - ``loop_sync``
   * - M023
     - loop
     - datapath
     - equivalent, Yosys equiv_simple with matched registers (the valid flag it changes drives nothing)
     - ``loop_cases`` (survives)
   * - M024
     - loop
     - datapath
     - killed
     - ``loop_sync``
   * - M025
     - host
     - control
     - killed
     - ``host_dma_s1``
   * - M026
     - host
     - control
     - killed (watchdog)
     - ``host_dma_s1``
   * - M027
     - host
     - control
     - equivalent, k-induction (ring-fit pipeline settles before any burst is offered)
     - ``host_dma_s1`` (survives)
   * - M028
     - host
     - datapath
     - killed
     - ``host_dma_s1``
   * - M029
     - host
     - datapath
     - killed by a new test
     - ``host_ram_idle_e8_s1``
   * - M030
     - host
     - datapath
     - killed
     - ``host_dma_s1``

The four new tests check points that the older ones left open. The first AGC
window after a reset, with ``COND_CTRL`` never written, must count from empty
bins, and it runs the full default window of 2^24 samples. The code
generator and the code RAMs are held in reset under requests from every port,
and must grant and answer nothing and keep every output known. A shadow write
to one channel must not be refused while a command of another channel waits
for its apply sample. The host interface must not request the code RAMs in
reset or before the first host access.

M021 is killed because the loop bench stops on an unknown value in its log,
not by a compared field. M026 is killed by the watchdog of the DMA bench.
