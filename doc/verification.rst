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
     - ``phase0`` .. ``phase3``, ``samples`` (run length on the front-end timeline), ``axi_latency``, ``axi_aw_stall``, ``axi_w_stall``, ``axi_b_stall`` (percent), ``axi_error_at`` (beat numbers from the start of the run), ``seed``, and optionally ``time_mark`` (rising edges, in fractional cycles of the front-end timeline), ``time_mark_width``, ``reset_cycles``, ``host_skew``, ``watchdog``, ``drain``, ``stop_after_host`` (end the run with the host program), and for the model ``codeless`` (0 for a build without the monitor) and ``num_engines``
   * - ``sim.json``
     - ``build`` (the file list ``rtl/jnd_<build>.f``, default ``default``), ``engines`` (a smaller ``NUM_ENGINES`` for a long run), ``two_state`` (random initial state) and ``seed``
   * - ``host.txt``
     - ``W addr data [strb]``, ``WE addr data [strb]``, ``R addr expected mask``, ``RE addr``, ``RV addr``, ``WAIT sample``, ``RESET cycles [at_cycle]``, ``WV addr data`` (either answer, judged by the model), ``WR waddr wdata raddr expected mask`` (a write and a read offered together), ``WAITIRQ line sample`` (wait for ``irq[line]``, failing at the sample given), ``POLL addr expected mask sample`` (read until the value under the mask is the one given, failing at the sample given), ``END``, all numbers but samples and cycles in hex
   * - ``host_log.txt``
     - ``cmd addr data resp cycle sample [strb]`` per access, with the cycle in which ``bvalid`` or ``rvalid`` first rose and ``resp`` one of OKAY, SLVERR, DECERR, LOST (cut by a reset). A ``WV`` is logged as ``W`` or ``WE`` by its answer, a ``WR`` as a ``W`` line and an ``R`` line, and every read of a ``POLL`` as an ``RP`` line, which the model does not judge. ``RESET 0000 cycles - cycle sample`` where ``rst_n`` fell, and ``RELEASE 0000 offset - 0 0`` giving the front-end cycle of the new cycle 0
   * - ``axi_writes.txt``
     - ``awaddr bresp beat...`` per burst in response order
   * - ``axi_times.txt``
     - ``awaddr awlen bresp aw_cycle last_beat_cycle b_cycle`` per burst in the same order, ``# reset`` at every reset (the first one included) and ``# reset drops ...`` when a reset cut bursts in flight
   * - ``irq_log.txt``, ``pps_log.txt``
     - ``cycle value`` in cycle 0 after each reset and at every change
   * - ``run_end.txt``
     - the front-end cycle at which the run ended, which the model takes as the end of the stimulus

``RESET cycles at_cycle`` lowers ``rst_n`` during cycle ``at_cycle`` while the
host program goes on, so a reset can hit an access in flight. ``WAIT s``
directly followed by ``RESET n`` always puts the new cycle 0 at front-end cycle
``8s + 3 + n``, which cases use to align a restart with the signal.

Simulators
----------

Every test runs in the default simulator unless ``SIM=verilator`` is set, in
which case the same benches run under Verilator through ``tools/sim.sh``
(``tools/README.rst`` names the default simulator). ``make test`` runs
three top-level cases under Verilator as well (``top_reg_smoke_verilator``,
``top_e5b_track_verilator`` and ``top_64ch_epoch_verilator``), beside the unit
bench copies that end in ``_verilator``. Before the blanker and notch were
merged, the three and ``engine_basic_verilator`` passed in 176 s of wall time
with their builds, two at a time with one compile job each.

The whole block's C++ takes too long to optimize at Verilator's default level,
so ``run_case.sh`` asks for a large build. It splits the C++ into small
functions and compiles it at ``-O0``, except for the code that runs every
cycle, which gets ``-O1``. That adds about a minute and a half to the build and
makes the runs about four times faster (``top_e5b_track`` ran in 10 s against
42 s at ``-O0``). The default build then took 2.5 to 4.5 minutes on 3 cores
while the machine carried a load of 25 to 45 from other jobs (56 s at ``-O0``
under a load of 6). All cases of one build variant share one build in
``$BUILD/sim_top``, named by a hash of its options and sources. Verilator skips
the build when no source has changed, and runs that share a build wait for it
under a lock. ``SIM_JOBS`` sets the compile jobs of one build (all cores by
default).

Verilator is two-state. It starts every flop, memory and testbench variable
from random values drawn from the run's seed, so a case's ``two_state`` makes
no difference there, and the checks for unknown values (``$isunknown``) can
fail only in the default simulator, which is four-state. A ``$error`` stops a
Verilator run at once, while the default simulator counts the errors and fails
the run at its end.

Two faults of the testbench showed up under Verilator only and were fixed in
the bench. The first was the reset edge described above. The second was in
the interrupt and PPS logs, which found the first value after a reset by
comparing it with an X. A two-state simulator has no X, so the first PPS
value was missing from the log and ``top_time_mark_pps`` failed. The first
values are now logged by a flag.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Tree
     - Top-level cases under Verilator
   * - Before the blanker, notch, codeless monitor and acquisition engine were merged
     - All 42 runs passed but ``top_caps_units``, which failed as it did in the default simulator because those units were missing. At ``-O0``, two at a time under a load of 15 to 55, a case took 4 to 294 s besides the build. At ``-O1`` with coverage on, two at a time, a case took 2.6 to 120 s, and all 42 runs 1,697 s with the build.
   * - With them, before the fix of the front-end checker
     - Every case stopped in cycle 1,058, where the front-end checker's ``a_sample_on_tick`` failed, while the same runs passed in the default simulator. The property took ``$stable`` of nets that the checker assigned itself, and Verilator saw them change in the cycle after each tick. The property now names the port slices.
   * - With them, after that fix
     - In the run of ``make coverage`` below, with coverage on, 88 of the 89 top-level runs passed. ``top_dme_snr`` reached its limit of 900 s on a machine loaded by other jobs. The others took 5.6 to 439 s each besides the build.

Tests
-----

The tests below run in the default simulator with ``dv/tb/run_case.sh`` on
the shipped file lists, with the bound checkers. The run times are wall-clock times, so they are upper
figures. The rows down to ``top_codeless_absent_build`` come from one run of
those cases, two tests at a time, on a machine that was busy with other jobs
(load about 22 on 8 cores), in which the 39 runs took 606 seconds together.
The rows from ``top_codeless_smoke`` to ``top_acq_handoff`` come from the full
run under "Run times of every test", eight tests at a time. The last nine
rows come from one run of every top-level case (``make test FILTER='^top_'
JOBS=2``) under a load of 60 to 85 from other jobs, and
``top_template_unwritten`` from its own run. The six rows from
``top_sym_fifo_full`` on come from one run of ``make test
FILTER='^top_(reg|e5b|sym|dma|ho|stop|lock_loss|acq_queue_full|sec128)'
JOBS=2`` under a load of 30 to 60 from other jobs. In an earlier run of the
same list under a lighter load the five cases before ``top_sym_ring_full``
took 6 to 22 s, ``top_sym_fifo_full`` 18.7 s of them.
The rows of ``top_acq_abort_on_pop``, ``top_acq_template_rewrite`` and
``top_acq_two_chips`` come from a run of ``make test FILTER='^top_acq_'
JOBS=2`` under a load of 30 to 45, in which all 22 acquisition cases passed in
23 minutes 57 seconds. ``top_acq_abort_on_pop`` runs its twelve placements
one after another, about 30 s each. In an earlier run on a more loaded machine,
before the latest changes to the FFT pipelines, all 22 passed as well and the
three took 923 s, 50 s and 84 s.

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
   * - ``top_codeless_shape``
     - Passive codeless monitoring of a BOC component with a random code (half the aiding chip rate, four subcarrier half periods a chip) on a carrier 1.0625 times the aiding one, aided by channel 13 warm-started locked: every monitor record and symbol against the model, the records among the symbols, FIRST, the mean 21-delay shape peaking at the prompt and a steady carrier phase
     - blanked samples in a run, loop symbols and monitor entries in one queue
     - 31 s
   * - ``top_codeless_pullin``
     - Codeless PLL and SLL closed from a replica 0.05 monitored chip ahead and a carrier 0.1 cycle behind, with an aiding channel that holds exact rates: over the last 10 of 32 records the carrier error stays within 0.04 cycle (0.02 on average) and the replica within 0.02 chip (0.01 on average), records against the model
     - 
     - 29 s
   * - ``top_codeless_spoof``
     - A clean component, then a copy 0.08 chip late, then neither: no flag while clean, ASYMMETRY alone with the copy, POWER_LOW always and ABSENT on most records without the component, ``MONITOR_ALARM`` clear before and set after, records against the model
     - 
     - 25 s
   * - ``top_codeless_jitter``
     - Phase jitter of the codeless PLL against ``(sigma_d/G_d)*sqrt(2*B_eq*T_c)`` over 400 updates, with the conditions in the case's docstring, on the build with one engine; ``PHI`` rebuilt from the records must reach the next record's value; 426 records against the model
     - 
     - 42 s
   * - ``top_codeless_events``
     - Under a running monitor: a run setting in mid-integration, a loop gain between updates, the aiding channel stopped and started again, a restart apply and a loss of lock (``AID_LOCK_LOST``): runs, generations, ``MON_STATUS``, ``MON_BREAK_COUNT`` and ``MON_RECORD_COUNT`` against the model
     - break on a generation change, loss of lock mid-run
     - 20 s
   * - ``top_codeless_reset``
     - Reset 70 samples after an integration ends, the window read as reset in the first access after it, the monitor programmed again with ``OWN_INPUT``: sequence numbers from 0 in both reset periods, records against the model
     - reset in mid-integration, first access after reset
     - 20 s
   * - ``top_codeless_aid_switch``
     - ``MON_AID`` written to an idle channel (on the sample that ends an integration), to a channel the one-engine build lacks and back: no break, waiting until the new channel runs, records against the model
     - write on an integration end, channel without a tap
     - 10 s
   * - ``top_codeless_absent_build``
     - ``top_e5b_track`` on the build without the monitor: CAPS without it, every access to 0x0900 SLVERR with reads of 0, tracking and records against the model
     - 
     - 19 s
   * - ``top_acq_ho_absent_channel``
     - On the one-engine build, a found satellite handed to channels 7, 8 and 63: channel 7 starts (active, generation 1), the two that the build lacks give status refused with the start sample computed, and neither counts in ``REFUSED_COUNT`` or sets ``CMD_REFUSED``, against the model
     - handoff to the first missing channel and to channel 63
     - 62 s
   * - ``top_acq_mcode_write_transform``
     - A memory-code write while a request's code transform runs (``ACQ_CACHE`` bit 16 set before and after it): the satellite is still found, the entry is not kept and the same request transforms again, this time keeping it. A write during the snapshot of a request that hit the cache: the search uses its transform, the entry goes and the next request transforms. Records, counts and ``ACQ_CACHE`` against the model
     - both memory-code collision rows
     - 47 s
   * - ``top_acq_abort_after_load``
     - An abort written once the handoff channel's ``STATE`` shows the load (bit 4): ``ACQ_STATUS`` read with it still shows the handoff stage, the record is found and the channel armed with the handed words, against the model
     - abort after the load request
     - 36 s
   * - ``top_acq_max_segments``
     - 63 segments at N = 4,096, which fill the 131,072-point snapshot, on a signal strong enough that the sum passes 2^32: found at the satellite's lag with a value shift, peaks against the model, search within its bound (the figure is printed). At N = 8,192 to 32,768 the largest segment count is accepted and one more is refused, and the accepted requests are flushed
     - largest snapshot, sums past 32 bits
     - 147 s
   * - ``top_acq_flush_waiting``
     - A flush during a search with three requests waiting: ``ACQ_STATUS`` shows none waiting, four pushes fit and a fifth is refused, and the records come in order
     - flush with a search in progress
     - 23 s
   * - ``top_acq_flush_twice``
     - Two flushes during one search: three flushed, four pushed and a fifth refused for a full FIFO, then seven flushed, one push taken and the next refused with one waiting (eight held). An abort written with a third flush gives the aborted record and then the eight flushed ones. An abort right after a flush gives the aborted record, the two flushed ones and then an invalid request pushed after them. A reset with seven flushed records due and one request waiting, the window read in the first cycle after it, and a search with four waiting requests after it. ``ACQ_STATUS``, every push's answer and every record (status, sequence number, word 0 fields, order) against the model
     - second flush, eight held, abort with and after a flush, reset with flushed records due
     - 31 s
   * - ``top_acq_queue_priority``
     - Eight acquisition records and a measurement set held with both queues stopped, under 200-cycle latency and 30% stalls, then both queues enabled, the measurement queue first and, after a reset, last: no acquisition burst starts between the set's first and last bursts, and records are left after the set, against the model
     - acquisition bursts before and after a set
     - 24 s
   * - ``top_acq_abort_on_pop``
     - On the one-engine build, request 0 aborted in its search with two requests waiting, and a second abort placed across the pop of request 1, one cycle further in each of twelve runs that are otherwise the same cycle for cycle. Before the pop request 1 is found, from the pop to five cycles after it its record is aborted with stamp 0, and from its start on it is aborted with its stamp. Every record against the model in each run, and the twelve outcomes against the abort table, with exactly six placements giving stamp 0. On the RTL before the abort was held, the aborts in the pop cycle and the next were lost, every run passed on its own, and the sweep failed with four placements giving stamp 0
     - abort and the pop of a request
     - 355 s
   * - ``top_acq_template_rewrite``
     - On the one-engine build, a search without handoff and behind it a request that hands off to channel 5 with template 1. Writes to template 1 while that request waits and while it runs answer SLVERR and keep the word and ``ACQ_TPL_ADDR``, a write to template 2 goes ahead, the channel starts from the words that stood at the push (shadow words read back), and template 1 takes a write after the record, against the model. The RTL before the guard failed it at the first rewrite
     - template write and a request that names the template
     - 41 s
   * - ``top_acq_two_chips``
     - ``CODE_LEN`` of 1 (two chips, 1,024 points a chip) and a strong signal of the same code at N = 4,096 over two segments, whose line spectrum gives the largest products: found on a chip edge of the signal, with peak and second peak within 0.5 dB of the model. The peak is flat over tens of lags, so the model takes any lag within 0.5 dB of its peak. Before the spectrum product and inverse FFT were widened, the peak was 16.0 dB below the model's
     - largest spectrum products
     - 56 s
   * - ``top_codeless_smoke``
     - The monitor aided by a tracked channel whose pilot it squares away: the window, the framing of every record entry in the symbol ring, the record cadence and the shape peaking at the prompt
     - 
     - 33 s
   * - ``top_commit_locked_long``
     - New tap offsets committed on a channel locked in the long stage while its pilot integration runs: phases continue and lock holds, against the model (DR-1)
     - commit in the long stage
     - 90 s
   * - ``top_symbols_e5b``
     - Warm starts in the locked stage with 20-epoch pilot and 4-epoch data integration at secondary positions off a boundary: symbol cadence, symbols and records against the model
     - shortened first integrations
     - 80 s
   * - ``top_symbols_l5``
     - As ``top_symbols_e5b`` with 20-epoch pilot and 10-epoch data integration
     - 
     - 76 s
   * - ``top_blank_dump_straddle``
     - Bursts centred on a channel's first dump on every input, with different guards: the blanked counts split between the two integrations as the model says
     - blanking window across a dump
     - 48 s
   * - ``top_blank_invariant``
     - Pulse trains at 10% duty on all inputs, strobe faults and settings rewritten in the run, channels in both stages: every dump bit for bit, so every sample is in each accumulator once or counted blanked
     - blanking on every input
     - 97 s
   * - ``top_blank_recover_reset``
     - Blankers enabled from reset with no floor written: blanking stops by itself through the excess count
     - recovery from an estimate of 0
     - 59 s
   * - ``top_blank_recover_step``
     - A 12 dB noise step and a ``FLOOR_SHIFT`` change without a floor write: the blankers recover by themselves
     - recovery after a step
     - 74 s
   * - ``top_blank_reset_pulse``
     - Reset inside a blanked burst, the blanker registers read as reset in the first cycle after it, and the rest of the burst blanked in the new period
     - first access to the blanker window after reset
     - 55 s
   * - ``top_blank_write_pulse``
     - Guard, enable, threshold and floor writes while a pulse is blanked, and the saturation event of ``BLANK_COUNT``
     - write while blanking, count saturation
     - 53 s
   * - ``top_dme_snr``
     - Prompt SNR under DME pulse pairs 20 dB above the noise at 3% duty over 10 ms against the model's floating-point blanker, and two tones in a notch (a stated target)
     - 
     - 368 s
   * - ``top_notch_track``
     - One tone, a swept tone, a tone between blanked pulses, and eight satellites under a tone: convergence from the frequency registers, suppression and the SNR gain against the model
     - notch sweep, notch behind the blanker
     - 145 s
   * - ``top_notch_build_e5b``
     - ``top_e5b_track`` on the build without notches: ``CAPS``, the notch window unmapped, ``FE_DELAY`` unchanged
     - 
     - 41 s
   * - ``top_notch_build_cond``
     - ``top_cond_track`` on the build without notches
     - 
     - 45 s
   * - ``top_acq_invalid``
     - Acquisition window access rules, refused pushes, and requests whose coarse range leaves the bins
     - every refusal rule
     - 44 s
   * - ``top_acq_random_init``
     - ``top_acq_invalid`` from a random initial state, cache and snapshot included
     - 
     - 25 s
   * - ``top_acq_queue_full``
     - A full result FIFO drops records and a full request FIFO refuses the push
     - both FIFOs full
     - 30 s
   * - ``top_acq_abort``
     - An abort in mid-search, an abort with a flush during the next snapshot, and a search after both
     - abort and flush
     - 45 s
   * - ``top_acq_reset``
     - Reset in mid-search: no record, every acquisition register cleared, a clean search after it
     - first access to the acquisition window after reset
     - 48 s
   * - ``top_acq_resampler``
     - BOC(1,1) on a conditioned input at 0.75 points per sample over three segments
     - 
     - 44 s
   * - ``top_acq_surface_16k``
     - A search at N = 16,384 over three cells, its surface against NumPy's FFT
     - 
     - 54 s
   * - ``top_acq_dr10``
     - The winning cell is the first one searched, and its second peak comes from its rerun (DR-10)
     - 
     - 46 s
   * - ``top_acq_dr12``
     - A memory-code write between two requests for one code forces a new transform (DR-12)
     - 
     - 62 s
   * - ``top_acq_dr15_32k``
     - L5-I with its 10-chip secondary code at N = 32,768, the snapshot starting halfway through chip 5 (DR-15), and the search time (a stated figure)
     - 
     - 71 s
   * - ``top_acq_dr5``
     - Handoffs to an armed and to an active channel answered busy, and one inside the lead refused (DR-5)
     - 
     - 83 s
   * - ``top_acq_handoff``
     - A satellite found at N = 4,096, handed to a channel and tracked on the signal's code phase
     - handoff without a gap
     - 62 s
   * - ``top_random_units_s1`` .. ``s3``
     - 320 random accesses twice per seed to the unit windows 0x0600 to 0x0BFF, with a register file kept from the register map: read-back, partial writes and read-only and unlisted offsets answered SLVERR, state registers judged by the model, a bounded push and two refused ones, every dump of two open-loop channels behind the random blanker and notch settings against the model
     - every unit register, random blanker and notch settings under traffic
     - 61, 93 and 77 s
   * - ``top_units_reset``
     - Two resets with the blanker, both notch sections, an acquisition request (in the search, then in the snapshot) and the monitor all busy and master bursts in flight: a notch read and an acquisition write cut, each unit's window as the first access after a release, then everything set up again; records, monitor and acquisition records and dumps of all three periods against the model
     - all units busy at a reset
     - 123 s
   * - ``top_units_random_init``
     - Every unit at work from a random initial state: blanker, notches, acquisition, monitor, tracking and measurements against the model
     - random start with every unit
     - 48 s
   * - ``top_trunc_two_chip``
     - Five truncated LFSR codes (with and without register-A short cycles, 5 to 25 stages) at 1.5 to 2.0 chips per sample, open loop on signals made from the case's own LFSRs: every dump against the model, each prompt far above the noise, and the epoch ends and A reloads met inside two-chip advances counted
     - truncation and A reload inside a two-chip advance
     - 77 s
   * - ``top_doppler_wrap``
     - Seven channels whose carrier phase wraps on the dump sample where a restart changes the rate's sign (or to 0, or between the largest rates): phase, cycles and rate on the epoch sample as the specification's NCO gives them, and the model
     - sign change at a wrap, both directions
     - 86 s
   * - ``top_sec128_sync``
     - Four channels warm-started in phase lock on pilots with a 128-chip secondary code, with the sync job launched at positions 127, 0, 126 and 99, two with bit sync: every dump against the model, locked on the signal's secondary position, symbols on bit edges with the bits sent, one spacing break per channel in ``SPACING_COUNT``
     - 128-chip wrap during sync
     - 72 s
   * - ``top_template_unwritten``
     - A read of a template word never written answers OKAY with 0 and moves the address on, and a word written then reads back.
     - 
     - 26 s
   * - ``top_sym_fifo_full``
     - Five channels warm-started in the locked stage while the symbol queue is stopped: the FIFO keeps 64 symbols and drops the rest, with ``DROP_COUNT``, ``QUEUE_FULL`` and ``irq[3]`` judged by the model, and once the queue is enabled again the 64 held symbols come first in the ring, followed by the new ones, every record against the model
     - full symbol FIFO, queue stopped and enabled again
     - 209 s
   * - ``top_sym_ring_full``
     - Three locked channels and a 256-byte symbol ring that holds 15 records: the queue waits with ``WRITE_IDX`` at 240 and no halt, the FIFO fills behind it and drops, with ``DROP_COUNT``, ``QUEUE_FULL`` and ``irq[3]`` judged by the model, and two ``READ_IDX`` writes let 15 records out each, none started before its room, every record against the model
     - ring full with the FIFO full behind it
     - 43 s
   * - ``top_dma_error_symbols``
     - An error response on the third symbol record halts the symbol queue with ``WRITE_IDX`` on that record's start, ``Q_STATUS``, ``AXI_ERROR`` and ``irq[3]``. Clearing the halt rewrites the record from its start, and a second clear without a halt changes nothing. Symbols against the model
     - error response on queue 1, clear without a halt
     - 38 s
   * - ``top_dma_error_acq``
     - The same on the acquisition queue: six records, the third answered with SLVERR, the rest waiting in the FIFO without a drop, all six in order after the clear, and the failed record written again after the error
     - error response on queue 2
     - 17 s
   * - ``top_ho_host_access``
     - Shadow writes, ``COMMIT`` commands and ``STATE`` reads to a channel from the handoff stage on, with reads of another channel between them: ``STATE`` bit 4 reads 1 over one run of reads, writes inside it answer SLVERR and writes outside OKAY, reads of the other channel answer OKAY, every refused command counted, and the shadow and the acquisition record against the model
     - host access during a handoff load
     - 39 s
   * - ``top_stop_start_mailbox``
     - 64 open-loop channels dump on one sample, and one of them is stopped and started on a new code while its dump still waits for the loop (the loop reads it after the ``START`` is answered): one stale update, the new generation, every dump and both record sets against the model
     - stop and start with a dump in the mailbox
     - 59 s
   * - ``top_e5b_doppler_rate``
     - Two E5b-like satellites from the model's signal generator at 62 and 58 dB-Hz, whose Doppler ramps at +600 and -600 kHz/s over 2.5 ms, tracked from a programmed start by a 2 kHz third-order PLL. After 20 updates every record must show phase lock with the PLL lock indicator set, and no loss of lock is counted. Each carrier rate is judged against the ramp less the lag that a floating-point copy of the specification's carrier filter gives, then the rates' slope and the carrier phase against the signal, every bound five standard deviations of that filter's noise response. Records against the model
     - Doppler rate, signal level as a C/N0
     - 35 s

Targets measured at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The measurement epoch figure is the cycle of the last B response of the record
set minus eight times the epoch sample, measured by ``top_64ch_epoch`` and
failed above 9,000. The dump-to-NCO figure is not visible at the ports
directly. We check that every one of 64 coincident updates is in force on the
apply sample (its capture on that sample shows the new rates) and that no
update was late, which bounds the latency by 84 samples plus the slot offset,
679 cycles.

The codeless PLL's jitter figure is the ratio of the measured phase jitter to
``(sigma_d/G_d)*sqrt(2*B_eq*T_c)`` ("Codeless Processing of BOC Modulated
Signals", section III-B), with ``sigma_d`` and the phase error taken from the
records and the stimulus and ``2*B_eq*T_c`` from the loop as built. The
specification sets no target for it, so the case holds it to the 15% of the
PLL jitter target. With 400 updates the ratio depends on the noise: model runs
of the case on seeds 1 to 5 gave 0.90, 0.93, 0.98, 1.02 and 1.07, and the
simulation on seed 1 matched the model's records bit for bit.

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
   * - Codeless PLL phase jitter against the linear bound, 400 updates
     - within 15%
     - ratio 0.901
     - ``top_codeless_jitter``
   * - Dump to NCO update, 64 channels on one sample
     - 700 cycles
     - at most 679 cycles (no late update, all applied on dump + 84)
     - ``top_dump_nco``

Proofs
------

``make formal`` runs the SymbiYosys jobs of ``dv/formal`` side by side. A job
passes only when SymbiYosys ends with PASS, and one still running after
``FORMAL_TIMEOUT`` seconds (1,800 by default) is stopped and fails. Each job
takes one unit at a small size, with the parts it does not need cut out and
their outputs left free. The proof tools read immediate assertions only, so a
harness keeps its bookkeeping (served flags, wait counts, expected ring
offsets) in plain logic beside the unit. Every property is written again as
concurrent assertions in a bound checker, at the size of the block, and those
run in the default simulator in the test named in the table and in every
top-level case.

.. list-table::
   :header-rows: 1
   :widths: 24 18 12 30 16

   * - Property
     - Job
     - Depth
     - Concurrent assertions
     - Test
   * - The scheduler serves each dumping channel exactly once within the bound
     - ``loop_scheduler``, 4 channels, bound 48 cycles
     - unbounded
     - ``jnd_loop_chk``: ``a_served_sva`` (bound 528 cycles at 64 channels), ``a_issue_once_sva``, ``a_issue_full``, ``a_issue_interval``
     - ``loop_sched``
   * - Context swaps lose or duplicate no sample
     - ``engine_context``, one engine
     - unbounded
     - ``jnd_corr_engine_chk``: ``a_slot_each_sample``, ``a_once``, ``a_no_extra``
     - ``engine_basic``
   * - Shadow contexts apply only at dump boundaries
     - ``engine_context``
     - unbounded
     - ``jnd_corr_engine_chk``: ``a_apply_at_dump``
     - ``engine_commit_pending_dump``
   * - The queues lose nothing under AXI backpressure
     - ``dma_queues``, 4-word measurement and 2-record symbol FIFOs, two bursts outstanding
     - 21 cycles
     - ``jnd_dma_chk``: ``a_write_position``, ``a_commit_position``, ``a_ready_space``, ``a_drop_full``, ``a_take_in_order``, ``a_read_in_order``, ``a_burst_place``, ``a_write_index``, ``a_commit_once``, ``a_commit_read``
     - ``host_dma_s1``, ``top_queue_backpressure``
   * - The resampler adds to its point sums only after a start since reset (mutant M045)
     - ``acq_snap_sums``
     - unbounded
     - ``jnd_acq_chk``: ``a_sums_after_start``
     - ``acq_unit_search``

The unbounded jobs use ABC's PDR and the queue job ABC's bounded model check.
The proofs and their twins do not watch quite the same signals. The shadow
proof ties an apply to the pilot dump record that the channel posted to its
mailbox, while ``a_apply_at_dump`` ties it to the dump flag of the slot's
stage 0. ``jnd_dma_chk`` compares against its own counts of words accepted,
sent, read and committed, where the queue harness numbers the data words. The
queue proof stops at 21 cycles, because a run to 24 cycles had spent over
three minutes on cycle 22 alone. A cover run of its harness writes a record again after a cleared halt in cycle
19 but commits it only in cycle 25, so that commit is checked by the DMA bench
and ``jnd_dma_chk`` alone.

``a_slot_each_sample``, ``a_issue_once_sva`` and ``a_sums_after_start`` were
added as twins of the proofs. To see that they can fail, we ran each once
against a fault on a copy of the RTL. With the engine's sample phase made to
skip phase 6, ``engine_basic`` stopped at ``a_slot_each_sample``. With the
resampler's add flag set in reset, ``acq_unit_search`` stopped at
``a_sums_after_start``. For the scheduler, a fault that samples the mailboxes
one cycle after an issue and no longer holds the last channel out stopped
``loop_sched`` at the bench's own check for a read of an empty mailbox, and
``top_64ch_epoch`` passed with it. So ``a_issue_once_sva`` was only seen to
fire on a small harness that drives the checker alone with a second issue to a
channel whose mailbox stayed full.

The four jobs took 11 minutes of wall time in one run of ``make formal``,
with the machine under a load of 65 to 77 from other jobs: ``engine_context``
660 s, ``dma_queues`` 460 s, ``loop_scheduler`` 200 s and ``acq_snap_sums``
10 s. In an earlier run of the same jobs one after the other, under a load of
about 30, they needed 432, 89, 96 and 1 s of wall time and 257, 81, 45 and 1 s
of processor time, so on an idle machine the target ends in about the time of
``engine_context`` alone.

Line and branch coverage
------------------------

``make coverage`` measures line and branch coverage under Verilator over every
top-level case and the unit benches picked by ``COVERAGE_FILTER`` in the
``Makefile``. It goes through that list twice. The first pass only builds,
with ``--coverage-line --coverage-user``, and each bench stops right after its
build. Every distinct build is made once and shared by the runs that use it.
The second pass runs the tests, so a test's wall-clock limit covers its run
and not a build that can take several minutes. Each run writes its data into a
folder of its own under ``$BUILD/coverage/data``. The target then merges the
data with ``verilator_coverage``, writes annotated sources to
``$BUILD/coverage/annotated`` and the missed points to
``$BUILD/coverage/missed.txt``, and prints the summary of
``dv/coverage/coverage_summary.py``. ``loop_jitter`` builds within its own run
instead, because it feeds the simulation through named pipes and would wait
forever on a simulation that stops after its build.

The summary judges named checks, and the target fails when any of them fails:

* every run, named after its test with ``_coverage`` added, which fails when
  the test fails or when it passed without writing data,
* ``coverage_line_total`` and ``coverage_branch_total``, which fail below 90%,
* every cover point of the bound checkers (``cover property``), named
  ``cover.MODULE.LABEL``, which fails when no run hit it,
* every line of ``dv/coverage/exclusions.txt``, which fails when it matches no
  point.

A failing check that is named in ``dv/known_issues.txt`` is reported as XFAIL
and counted neither as passed nor as failed, as ``make test`` does with tests.
The target ends with the line of passed and failed counts that CI reads.

A line point of Verilator is a block of statements, so every arm of an ``if``
or a ``case`` is one point. Its branch points are the two sides of each
conditional operator and the implied ``else`` of an ``if`` that has none. A
continuous assignment has no line point, so a file of instances and
assignments has no point at all, and the summary names such files. A point
counts once, as hit when any run hit it, in any instance, parameter set or
bench. Only the Verilog files under ``rtl/`` count, one unit per folder, with
the front end's modules (timebase, conditioning, blanker, notch) counted
apart. ``dv/coverage/exclusions.txt`` lists what is left out, with the reason.
Today that is only the simulation models of the RAM macros. The units are
judged by the totals, and the summary names every unit below 90% as well.

Left out of the coverage runs are the copies of tests that already run under
Verilator, ``fft_checker_probe``, which breaks the FFT's port rules on
purpose, and ``front_cond_first_window``. Its 2^27 cycles took 124 s of
simulation under Verilator without coverage, over the test's limit of 120 s.

The figures below come from the run of ``make coverage`` in one run of
``.ci/run`` in a fresh clone with an empty ``HOME``, on the tree of this
document but for the later case ``top_e5b_doppler_rate``. With ``JOBS`` equal to the 8 cores and nothing else
running, the target took 2,222 s of wall time, 1,210 s of it in the build
pass. The engine, code generator, acquisition, FFT and loop benches name
their case's files in defines, so they compile a bench of their own for every
case, and the build pass makes over 70 builds. The top-level cases share
three.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Line
     - Branch
   * - acquisition (``acq``)
     - 99.9% (2,390/2,393)
     - 100.0% (546/546)
   * - blanker
     - 100.0% (36/36)
     - 100.0% (82/82)
   * - code generator (``code``)
     - 100.0% (68/68)
     - 99.4% (165/166)
   * - codeless monitor
     - 99.6% (222/223)
     - 96.9% (281/290)
   * - conditioning (``cond``)
     - 100.0% (69/69)
     - 100.0% (68/68)
   * - engine
     - 99.4% (163/164)
     - 98.9% (259/262)
   * - front-end chain (``jnd_front``)
     - 100.0% (7/7)
     - 100.0% (4/4)
   * - host and DMA (``host``)
     - 98.5% (198/201)
     - 98.7% (229/232)
   * - wrappers (``lib``)
     - 100.0% (7/7)
     - 100.0% (16/16)
   * - loop
     - 92.8% (181/195)
     - 98.0% (492/502)
   * - measurement (``meas``)
     - 100.0% (8/8)
     - 100.0% (40/40)
   * - notch
     - 100.0% (35/35)
     - 100.0% (52/52)
   * - timebase
     - 100.0% (11/11)
     - 98.0% (96/98)
   * - top
     - 100.0% (3/3)
     - 100.0% (4/4)
   * - total
     - 99.4% (3,398/3,420)
     - 98.8% (2,334/2,362)

Both totals pass, and no unit is below 90%. The loop is lowest in lines,
because 13 arms of the lock detector's ``case`` in ``jnd_loop_lock.v`` and a
few states of the sync engine were never reached. All cover points of the
checkers were hit, and the target passed 251 checks with none failed. Two
runs failed as listed in ``dv/known_issues.txt``: ``acq_unit_two_chips``,
which fails in the default simulator too, and ``top_dme_snr``, which reached
its 900 s limit with coverage on. The test plan's cover points in the tables
above are checked by each case's own checks, not counted by this target.

An earlier run, before the latest acquisition and top-level cases were
merged, had its summary counting every parameter set of a module apart. That
gave 94.9% of lines and 91.3% of branches, with the host at 74.6% of lines,
because a point that the default build hit still counted as missed in the
one-engine build or in another queue shape. The summary now counts each source
point once, as described above. In that run ``loop_jitter`` hung in the build
pass until it was stopped by hand, which is why it now builds within its own
run.

Design review coverage
----------------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - ID
     - Top-level coverage
   * - DR-1
     - ``top_commit_locked`` on channels in phase lock, and ``top_commit_locked_long`` on a channel locked in the long stage, committed while its pilot integration runs
   * - DR-2
     - ``top_reset_restart``, ``top_track_random_init``
   * - DR-3
     - ``top_epoch_64_dump`` and ``top_dump_nco``
   * - DR-4
     - ``top_symbols_warm`` with warm starts in the locked stage and a data integration shorter than the pilot one
   * - DR-5
     - ``top_channel_commands`` for the host side, and ``top_acq_dr5`` for handoffs to an armed and an active channel and one inside the lead. ``top_ho_host_access`` makes host shadow writes, commands and reads to a channel while a handoff loads it, and the host bench checks the same (``host_regs_e8_s1`` and the other ``host_regs`` runs).
   * - DR-6
     - ``top_strobe_phase_reset``
   * - DR-7
     - ``top_channel_commands`` (start inside the lead refused, start on a new code after a stop)
   * - DR-8
     - ``top_sec128_sync`` (secondary and bit sync reached by the loop itself over a 128-chip code), ``top_symbols_e5b`` and ``top_symbols_l5`` with warm starts, and the run times in this document
   * - DR-9
     - ``top_mcode_128``
   * - DR-10
     - ``top_acq_dr10``
   * - DR-11
     - Not at the top level (loop bench)
   * - DR-12
     - ``top_acq_dr12``
   * - DR-13
     - ``top_channel_commands``
   * - DR-14
     - ``engine_warm_sec3`` on the engine bench. At the top level ``top_symbols_e5b`` warm-starts two channels at secondary positions 88 and 53 of 100 with 20-epoch pilot integration, so their first integrations are shortened and the rest line up, and its symbol cadence check follows that.
   * - DR-15
     - ``top_acq_dr15_32k``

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
* The specification gives no time for the record of a flushed acquisition
  request. The model allows each one 200 cycles after the record before it, so a
  flushed record missing from memory at the end of a reset period is a fault
  only when the request in progress could have ended well before.
* A queue that was never enabled collects records in its FIFO as a stopped
  one does, so the model drops symbols past the 64th there too.

Top-level coverage
------------------

The table sets each point that the top-level environment must cover against
the tests that check it. A point counts as covered only where a test checks
it, and the last column says what is still open. The unit benches named in
the table cover the same point below the top level.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Point
     - Tests that check it
     - Open
   * - One NumPy model, sample-based and bit-exact at dumps and measurements: conditioning, codes, correlation, loop, update and apply timing, measurement and symbol records
     - The ``model`` check of every tracking case compares each record in memory field by field. The ``dumps`` check compares every dump the loop received, bit for bit, in the blanker, notch, ``top_units_*``, ``top_random_units``, ``top_trunc_two_chip`` and ``top_sec128_sync`` cases. ``model_selftest`` checks the model's own parts.
     - 
   * - Acquisition, blanker, notch and codeless monitor in the model and compared at the top level
     - Acquisition records in ``top_acq_*`` (surfaces against NumPy's FFT within 0.5 dB), blankers in ``top_blank_*`` and ``top_dme_snr``, notches in ``top_notch_*``, monitor records in ``top_codeless_*``. All four busy together in ``top_units_reset`` and ``top_units_random_init``.
     - Blankers and notches write no record, so they are compared through the dumps and their register reads.
   * - Signal generator: codes from the documents' polynomials, secondary codes, Doppler, signal level, four inputs with their own strobe phases
     - ``dv/tb/tbcase.py`` builds E5b-register Gold codes, memory codes, secondary codes and data bits, BOC, tones and DME pulse pairs for every case. L5-style timing in ``top_symbols_l5`` and ``top_acq_dr15_32k``. A Doppler ramp and a C/N0 in ``top_e5b_doppler_rate``.
     - Only ``top_e5b_doppler_rate`` takes its signals from ``jndmodel/siggen.py``, with a Doppler rate and a C/N0. Its levels are 60 and 56 dB-Hz, because a 255-chip epoch integrates 24.9 µs, and a PLL at 45 dB-Hz needs integrations of a millisecond or more, more than a top-level run of 2.5 ms of signal can hold. Every other case sets its level as an amplitude against the noise, with a constant Doppler.
   * - Front end with four inputs, strobe phases, missing and double strobes
     - ``top_strobe_errors``, ``top_strobe_faults_track``, ``top_strobe_phase_reset``, ``top_blank_invariant``, distinct phases in every case
     - 
   * - Memory model with 200-cycle latency, random AW, W and B stalls and error responses
     - ``top_64ch_epoch``, ``top_64ch_stress`` and ``top_units_reset`` at 200 cycles, stalls in most cases, ``top_queue_backpressure``, error responses on each queue in ``top_axi_error``, ``top_dma_error_symbols`` and ``top_dma_error_acq``
     - The memory model answers SLVERR only, so DECERR is not tested.
   * - Every record in memory compared with the model
     - ``python3 -m jndmodel.check`` in every ``model`` check: measurement sets, symbols, monitor records and acquisition records. The model drops the symbols that the FIFO cannot hold while the symbol queue is stopped or waits for ring space, and judges that queue's ``DROP_COUNT`` and the ``QUEUE_FULL`` event (``top_sym_fifo_full``, ``top_sym_ring_full``).
     - A record due within the last 9,000 cycles of a run may be missing without failing. The model follows symbol drops only while the symbol queue is stopped or waits for ring space, not a FIFO that fills behind memory stalls alone, and it counts no monitor entries in that FIFO or ring.
   * - Default simulator and Verilator, assertions on, fixed seeds
     - Every case in the default simulator with the bound checkers. ``top_reg_smoke_verilator``, ``top_e5b_track_verilator`` and ``top_64ch_epoch_verilator`` under Verilator.
     - Only three top-level cases run under Verilator in ``make test``. The others run under Verilator in ``make coverage``.
   * - Random initial state for the smoke test
     - ``top_smoke_random_init`` (registers), ``top_track_random_init``, ``top_acq_random_init``, and ``top_units_random_init`` with every unit at work
     - 
   * - E5b channels tracked from a programmed start to memory, measurements and symbols against the model
     - ``top_e5b_track``, ``top_cond_track``, ``top_boc_taps``, ``top_memory_code``, ``top_symbols_warm``, ``top_symbols_e5b``, ``top_symbols_l5``, ``top_e5b_doppler_rate``
     - 
   * - 64 channels active
     - ``top_64ch_epoch``, ``top_64ch_stress``, ``top_mcode_128``, ``top_dump_nco``, ``top_dump_nco_before``, ``top_epoch_64_dump``
     - 
   * - Reset in mid-traffic and restart
     - ``top_reset_traffic``, ``top_reset_restart``, ``top_blank_reset_pulse``, ``top_codeless_reset``, ``top_acq_reset``, and ``top_units_reset`` with the blanker, notch, acquisition engine and monitor all busy and master bursts and a host access cut
     - 
   * - No port takes a transfer in reset, and an access in the first cycle after each reset
     - The bench's protocol checks in every case. A unit window as the first access: blanker (``top_blank_reset_pulse``), monitor (``top_codeless_reset``), acquisition (``top_acq_reset``, and a write in ``top_units_reset``), notch (``top_units_reset``).
     - ``rst_n`` is the block's only reset, so there is no reset of one domain alone to test.
   * - Random host programming on fixed seeds
     - ``top_random_host_s1`` to ``s3`` (global, time base, conditioning, code RAM address, loop debug address, profiles, shadows), ``top_random_commands_s1`` to ``s3`` (channel commands), ``top_random_units_s1`` to ``s3`` (0x0600 to 0x0BFF against a register file kept from the register map)
     - ``top_random_units`` makes one acquisition push of bounded size per seed instead of random pushes, names only idle channels in ``MON_AID``, writes ``ACQ_CTRL`` only to empty the cache, and reads only template words it has written.
   * - Cycle watchdog in every test, a time-out fails
     - ``tb_top.sv`` in every case
     - 
   * - Every sample enters each active accumulator once or is flagged blanked
     - ``top_blank_invariant``, and the ``dumps`` check wherever it runs
     - 
   * - Code phase continuous through NCO wraps and handoff
     - ``top_acq_handoff`` (the handed channel on the signal's code phase at two epochs), ``top_trunc_two_chip`` (code NCO), ``top_doppler_wrap`` (carrier NCO)
     - 
   * - All channels of one epoch on one sample
     - ``top_epoch_64_dump``, ``top_64ch_epoch``, the header sample of every record set
     - 
   * - Corner: LFSR truncation with a two-chip advance
     - ``top_trunc_two_chip``, ``codegen_trunc_two_chip_s1`` and ``s2``
     - 
   * - Corner: a blanking window straddling a dump
     - ``top_blank_dump_straddle``
     - 
   * - Corner: Doppler sign change at an NCO wrap
     - ``top_doppler_wrap``, ``engine_doppler_wrap``
     - The sign changes come from restarts. A sign change by the loop itself is not placed on a wrap.
   * - Corner: a channel reprogrammed with a dump pending
     - ``top_commit_locked`` (commit with the dump in the mailbox), ``top_collisions`` (restart pending at the dump, stop on the dump sample, stop with the update held), ``top_stop_start_mailbox`` (stop and a new start while the old dump waits behind 63 others), ``engine_commit_pending_dump``
     - 
   * - Corner: a 128-chip secondary-code wrap during bit sync
     - ``top_sec128_sync``, ``loop_sync``
     - 
   * - Stated targets
     - ``make figures``: ``top_64ch_epoch``, ``top_64ch_stress``, ``top_dump_nco``, ``top_dme_snr``, ``loop_jitter``
     - 

Known issues
------------

The known-issues list of the block is kept in ``README.rst``, and the failing
tests that it names are listed in ``dv/known_issues.txt``. The longest
case, ``top_dme_snr``, took 368 s in the full run and reached its 900 s limit
under a load of about 80, so on a busy machine it can fail by time alone. Not
covered at the top level are accumulator saturation (covered on the engine
bench), the loop debug data word, a symbol FIFO filled by memory stalls alone,
DECERR responses, and epochs closer than 4,096 samples. The open points of the
table above apply as well. Under Verilator with coverage on, ``top_dme_snr``
ran past its time limit (see Line and branch coverage), so that run adds
nothing to the coverage figures.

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

A survivor got a new test, was proved equivalent or, once, was waived. Every
equivalent row has one proof job in ``dv/mutants/proofs``, named after the row,
and ``make mutants`` runs it in place of the row's test. The runner copies
``rtl/``, applies the row to a second copy and renames the module that holds
the line there, so that ``jnd_meas`` becomes ``jnd_meas_mutant`` in
``jnd_meas_mutant.v`` beside the job. The row passes only when the job ends
with the status PASS. A failed or undecided proof, a tool error, a missing file
and a job still running after 10 minutes all count as failures.
``python3 dv/mutants/mutants.py prove [ROW...]`` runs the jobs alone, and
``dv/mutants/verdicts.tsv`` names the job of every equivalent row.

Where only combinational logic changed (M005 and M020), eqy compares the
unchanged module with the mutant, with registers matched by name and each
matched wire in a partition of its own. M023 clears a valid flag of the loop
discriminator that drives nothing. Its job first removes the logic that
reaches no output from both copies, which takes the flag and the CORDIC's
valid pipeline with it. Then it cuts every register of both copies, matches it
by name and checks in one induction step that the outputs and next register
values agree from every shared state.

Where a reset value changed (M001, M008, M009, M015 and M027), the job is a
miter of the unchanged module and the mutant in SymbiYosys, proved by
k-induction. It starts in reset and may reset again in any later cycle. It
asserts that every output and every register pair agree, except the changed
register, which is tied to its twin by an invariant whose reason is given in
the miter. Where the induction also needs a fact of the design, the miter
asserts that too, so it is proved along with the rest (for M001, the arm
sequence of the time base is one-hot, and no epoch is armed while it runs).
Storage without a reset starts with the same value in both copies. RAM
instances are cut out of both copies, so their inputs are compared and their
read data is one free input. M015 compares the response tag only while a
response is valid, because the mutant's tag differs in the first cycle after a
reset, when no response is valid, and the code generators take the tag only
with its valid. M027 covers the three queue shapes of the block. The reader of
the proof tools leaves the drop count of the streaming queue undriven, because
only its reset writes it, so its two free copies are tied together.

.. list-table::
   :header-rows: 1
   :widths: 10 20 50 20

   * - Row
     - Job
     - Method
     - Run time
   * - M001
     - ``M001.sby``, ``M001.sv``
     - miter, k-induction with k = 4
     - 39.6 s
   * - M005
     - ``M005.eqy``
     - eqy, registers matched by name
     - 147.4 s
   * - M008
     - ``M008.sby``, ``M008.sv``
     - miter, k-induction with k = 2
     - 17.2 s
   * - M009
     - ``M009.sby``, ``M009.sv``
     - miter, k-induction with k = 2
     - 11.4 s
   * - M015
     - ``M015.sby``, ``M015.sv``
     - miter of both bank shapes, k-induction with k = 2
     - 10.2 s
   * - M020
     - ``M020.eqy``
     - eqy, registers matched by name
     - 137.6 s
   * - M023
     - ``M023.sby``, ``M023.sv``
     - registers cut and matched by name, induction with k = 1
     - 19.3 s
   * - M027
     - ``M027.sby``, ``M027.sv``
     - miter of the three queue shapes, k-induction with k = 2
     - 29.0 s

The run times come from one run of ``make mutants`` with ``JOBS=2``, in which
the tests of the other rows shared the machine. The whole run of the seven
units took 6 minutes 16 seconds.

To see that the jobs can fail, we ran each of them once with a row of the same
module that a test kills in place of its own row, for example
``python3 dv/mutants/mutants.py prove --fault M002 M001``. We used M002 and
M003 for M001, M004 and M006 for M005, M007 for M008 and M009, M010 and M013
for M015, M021 for M023, and M025, M026 and M028 for M027. Every one of them
ended in FAIL or in an undecided induction, and none passed. The module of
M020 holds no other row, so its job was not tried this way.

One row is waived. M014 sets the started flags of the code generator to ones
in reset. A flag is read only together with the slot's ready bit, and the load
that raises the ready bit clears the flag in the same cycle, so we expect no
test to see it. The base case of its k-induction proof passed, but the
induction step was still undecided after 18 minutes, so the row stays a
survivor. That proof job is not in the repository, and it was not tried again.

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
     - equivalent, registers matched by name (the valid flag it changes drives nothing)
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
   * - M035
     - blanker
     - control
     - killed by a new checker property (answer and commit registers known out of reset)
     - ``front_blanker_random_s1``
   * - M036
     - blanker
     - control
     - killed
     - ``front_blanker_random_s1``
   * - M037
     - blanker
     - datapath
     - killed
     - ``front_blanker_pulses_s1``
   * - M038
     - blanker
     - datapath
     - killed by a new checker property (a write is taken only with its answer)
     - ``front_blanker_pulses_s1``
   * - M039
     - notch_section
     - control
     - killed by a new checker property (gradient known out of reset)
     - ``front_notch_settings_s1``
   * - M040
     - notch_section
     - datapath
     - killed
     - ``front_notch_tones``
   * - M041
     - acq_regs
     - control
     - killed (watchdog)
     - ``acq_unit_regs``
   * - M042
     - acq_regs
     - control
     - killed by a new check (outputs low and known in reset)
     - ``acq_unit_regs``
   * - M043
     - acq_cache
     - control
     - killed
     - ``acq_unit_cache``
   * - M044
     - acq_prod
     - datapath
     - killed
     - ``acq_unit_search``
   * - M045
     - acq_snap
     - datapath
     - equivalent, PDR proof that the point sums are read only after a start clears them (``dv/formal/acq_snap_sums.sby``)
     - ``acq_unit_search`` (survives)
   * - M046
     - acq_code
     - datapath
     - killed after the bench's Gold code took a register-B start that is not all ones
     - ``acq_unit_cache``

Rows M041 to M046 were drawn later, after the codeless, blanker and notch rows, for the acquisition engine's own modules,
with ``draw.sh`` and the same seed, two control rows from the control and
register modules, one from the cache, two datapath rows from the datapath
modules and one from the code replica, each with the unit bench test that
exercises its module. Two survived their first run: M042 (a reset value of
the unit bus answer) is now caught by a check that every output is low and
known in reset, and M046 (a wrong stage mask on register B's start) by a
start of register B that is not all ones. M045 is equivalent, and its proof
is a job of ``make formal``.

The four new tests check points that the older ones left open. The first AGC
window after a reset, with ``COND_CTRL`` never written, must count from empty
bins, and it runs the full default window of 2^24 samples. The code
generator and the code RAMs are held in reset under requests from every port,
and must grant and answer nothing and keep every output known. A shadow write
to one channel must not be refused while a command of another channel waits
for its apply sample. The host interface must not request the code RAMs in
reset or before the first host access.

The rows M035 to M040 were drawn later over the blanker (module ``blanker``)
and the notch sections (module ``notch_section``), two control and two
datapath rows for the blanker and one of each for the notch. Three of them
survived their tests at first. M035 leaves the blanker's answer word without a
reset value and M039 the notch's first gradient product, and both registers
are written again before anything reads them. So we added checker properties
that every register of the blanker's answer and commit path and both
gradient registers are known from the first cycle out of reset. M038 resets
the blanker's write flag to one, which commits a write of zeros to
``BLANK_CTRL`` after reset and shifts the first duty window by two periods.
Every bench writes ``BLANK_CTRL`` before it reads a window, so the checker
now also asserts that a write is taken only together with its own answer.

M021 is killed because the loop bench stops on an unknown value in its log,
not by a compared field. M026 is killed by the watchdog of the DMA bench.

Run times of every test
-----------------------

The times below are wall-clock seconds of each test in one run of ``make test``
in a fresh clone, with ``JOBS`` equal to the 8 cores of the machine, so tests
shared the cores with seven others. The 193 tests took 4719 seconds together,
added up. The three top-level cases under Verilator failed in that run at the
front-end checker, whose property Verilator evaluated differently, and were
timed again after that was changed (rows marked below). The eight register-window cases of the blanker and
the notch (``front_blanker_window_i0`` to ``_i3`` and ``front_notch_window_i0``
to ``_i3``) came later and were timed in a run of the front-end unit tests
alone, two at a time on a busy machine. The six acquisition rows from
``top_acq_ho_absent_channel`` to ``top_acq_queue_priority`` come from a run of
``make test FILTER='^top_acq' JOBS=2``, in which the 18 acquisition cases took
13 minutes 39 seconds of wall time. The last nine rows were added later, from the run
of every top-level case with ``JOBS=2`` under a load of 60 to 85, in which the
81 top-level tests took 61 minutes of wall time. ``top_dme_snr`` reached its
900 s limit in that run and so failed, and the other top-level cases took
1.0 to 3.3 times their time below, 1.8 times at the median. The last six
rows come from the run named with them in the "Tests" table, in which the 17
tests chosen passed.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Test
     - Result
     - Seconds
   * - ``lib_ram_sp_s1``
     - pass
     - 0.8
   * - ``lib_ram_sp_s2``
     - pass
     - 0.7
   * - ``lib_ram_1r1w_s1``
     - pass
     - 0.5
   * - ``lib_ram_1r1w_s2``
     - pass
     - 0.5
   * - ``lib_sync_s1``
     - pass
     - 0.1
   * - ``lib_shape_errors``
     - pass
     - 0.3
   * - ``model_selftest``
     - pass
     - 67.0
   * - ``loop_sched``
     - pass
     - 2.6
   * - ``loop_sched_rand``
     - pass
     - 2.5
   * - ``loop_sync``
     - pass
     - 8.3
   * - ``loop_cases``
     - pass
     - 3.9
   * - ``loop_jitter``
     - pass
     - 17.0
   * - ``front_timebase_s1``
     - pass
     - 0.9
   * - ``front_timebase_s2``
     - pass
     - 0.7
   * - ``front_cond_s1``
     - pass
     - 0.7
   * - ``front_cond_s2``
     - pass
     - 0.4
   * - ``front_meas_s1``
     - pass
     - 0.4
   * - ``front_meas_s2``
     - pass
     - 0.6
   * - ``front_timebase_random``
     - pass
     - 1.0
   * - ``front_cond_random``
     - pass
     - 1.0
   * - ``front_meas_random``
     - pass
     - 0.3
   * - ``front_cond_model``
     - pass
     - 1.3
   * - ``front_blanker_pulses_s1``
     - pass
     - 2.8
   * - ``front_blanker_pulses_s2``
     - pass
     - 3.1
   * - ``front_blanker_mid_pulse_write``
     - pass
     - 3.0
   * - ``front_blanker_reset_mid_pulse``
     - pass
     - 2.4
   * - ``front_blanker_random_s1``
     - pass
     - 2.8
   * - ``front_blanker_random_s2``
     - pass
     - 2.4
   * - ``front_blanker_random_start``
     - pass
     - 1.8
   * - ``front_blanker_verilator``
     - pass
     - 30.0
   * - ``front_blanker_recover_reset``
     - pass
     - 1.7
   * - ``front_blanker_recover_step``
     - pass
     - 2.7
   * - ``front_blanker_recover_shift``
     - pass
     - 4.0
   * - ``front_blanker_dme_recovery_s1``
     - pass
     - 17.2
   * - ``front_blanker_dme_recovery_s2``
     - pass
     - 21.6
   * - ``front_notch_tones``
     - pass
     - 3.1
   * - ``front_notch_settings_s1``
     - pass
     - 2.4
   * - ``front_notch_settings_s2``
     - pass
     - 2.7
   * - ``front_notch_reset``
     - pass
     - 2.4
   * - ``front_notch_full_scale``
     - pass
     - 1.9
   * - ``front_notch_random_start``
     - pass
     - 2.0
   * - ``front_notch_verilator``
     - pass
     - 29.9
   * - ``front_blanker_window_i0``
     - pass
     - 6.3
   * - ``front_blanker_window_i1``
     - pass
     - 4.7
   * - ``front_blanker_window_i2``
     - pass
     - 4.9
   * - ``front_blanker_window_i3``
     - pass
     - 4.0
   * - ``front_notch_window_i0``
     - pass
     - 3.5
   * - ``front_notch_window_i1``
     - pass
     - 3.5
   * - ``front_notch_window_i2``
     - pass
     - 3.4
   * - ``front_notch_window_i3``
     - pass
     - 3.8
   * - ``engine_basic``
     - pass
     - 4.9
   * - ``engine_doppler_wrap``
     - pass
     - 4.8
   * - ``engine_commit_pending_dump``
     - pass
     - 4.5
   * - ``engine_new_prn``
     - pass
     - 4.4
   * - ``engine_stop_zero_rate``
     - pass
     - 4.4
   * - ``engine_start_lead``
     - pass
     - 2.9
   * - ``engine_pilot_in_data``
     - pass
     - 4.8
   * - ``engine_commit_in_data``
     - pass
     - 4.7
   * - ``engine_warm_sec3``
     - pass
     - 4.8
   * - ``engine_updates``
     - pass
     - 4.8
   * - ``engine_update_at_due``
     - pass
     - 3.0
   * - ``engine_reset_traffic``
     - pass
     - 4.5
   * - ``engine_saturation``
     - pass
     - 3.4
   * - ``engine_tap``
     - pass
     - 6.4
   * - ``engine_spacing_short``
     - pass
     - 7.4
   * - ``engine_spacing_long``
     - pass
     - 6.0
   * - ``engine_basic_random_init``
     - pass
     - 4.2
   * - ``engine_basic_verilator``
     - pass
     - 57.4
   * - ``codegen_lfsr_galois``
     - pass
     - 11.0
   * - ``codegen_trunc_two_chip_s1``
     - pass
     - 9.1
   * - ``codegen_trunc_two_chip_s2``
     - pass
     - 9.8
   * - ``codegen_mc_streams``
     - pass
     - 15.3
   * - ``codegen_mc_reload_storm``
     - pass
     - 10.0
   * - ``codegen_load_storm``
     - pass
     - 10.9
   * - ``codegen_reload_running``
     - pass
     - 10.6
   * - ``codegen_start_reload``
     - pass
     - 7.0
   * - ``codegen_start_reload_x``
     - pass
     - 5.7
   * - ``codegen_reset_traffic``
     - pass
     - 8.1
   * - ``codegen_prep_meets_op``
     - pass
     - 10.1
   * - ``host_dma_s1``
     - pass
     - 1.0
   * - ``host_dma_s2_random_start``
     - pass
     - 1.2
   * - ``host_regs_e8_s1``
     - pass
     - 0.6
   * - ``host_regs_e6_s2``
     - pass
     - 0.6
   * - ``host_regs_e8_s3_random_start``
     - pass
     - 0.7
   * - ``host_regs_units_e8_s4``
     - pass
     - 0.6
   * - ``codeless_basic``
     - pass
     - 13.7
   * - ``codeless_long``
     - pass
     - 11.2
   * - ``codeless_spoof_absent``
     - pass
     - 13.2
   * - ``codeless_spoof_echo``
     - pass
     - 11.8
   * - ``codeless_aiding_events``
     - pass
     - 17.8
   * - ``codeless_reset``
     - pass
     - 11.1
   * - ``codeless_saturation``
     - pass
     - 21.9
   * - ``codeless_end_writes``
     - pass
     - 11.6
   * - ``codeless_basic_random_init``
     - pass
     - 14.5
   * - ``codeless_echo_verilator``
     - pass
     - 57.1
   * - ``top_reg_smoke``
     - pass
     - 11.2
   * - ``top_smoke_random_init``
     - pass
     - 11.4
   * - ``top_caps_units``
     - pass
     - 7.0
   * - ``top_codeless_smoke``
     - pass
     - 33.0
   * - ``top_host_collision``
     - pass
     - 8.6
   * - ``top_random_host_s1``
     - pass
     - 18.8
   * - ``top_random_host_s2``
     - pass
     - 18.6
   * - ``top_random_host_s3``
     - pass
     - 18.2
   * - ``top_random_commands_s1``
     - pass
     - 39.5
   * - ``top_random_commands_s2``
     - pass
     - 33.5
   * - ``top_random_commands_s3``
     - pass
     - 34.2
   * - ``top_reset_traffic``
     - pass
     - 17.1
   * - ``top_strobe_phase_reset``
     - pass
     - 18.4
   * - ``top_strobe_errors``
     - pass
     - 15.9
   * - ``top_cond_stats``
     - pass
     - 17.9
   * - ``top_cond_track``
     - pass
     - 30.2
   * - ``top_time_mark_pps``
     - pass
     - 24.1
   * - ``top_meas_idle``
     - pass
     - 20.7
   * - ``top_epoch_past``
     - pass
     - 25.3
   * - ``top_meas_epoch``
     - pass
     - 24.1
   * - ``top_e5b_track``
     - pass
     - 33.7
   * - ``top_track_random_init``
     - pass
     - 22.3
   * - ``top_strobe_faults_track``
     - pass
     - 29.5
   * - ``top_memory_code``
     - pass
     - 29.6
   * - ``top_boc_taps``
     - pass
     - 32.0
   * - ``top_lock_loss``
     - pass
     - 35.0
   * - ``top_channel_commands``
     - pass
     - 32.4
   * - ``top_collisions``
     - pass
     - 29.9
   * - ``top_commit_locked``
     - pass
     - 34.0
   * - ``top_symbols_warm``
     - pass
     - 58.3
   * - ``top_axi_error``
     - pass
     - 19.7
   * - ``top_queue_backpressure``
     - pass
     - 39.8
   * - ``top_ring_edges``
     - pass
     - 32.2
   * - ``top_mcode_128``
     - pass
     - 51.7
   * - ``top_64ch_epoch``
     - pass
     - 47.1
   * - ``top_64ch_stress``
     - pass
     - 93.3
   * - ``top_dump_nco``
     - pass
     - 44.5
   * - ``top_dump_nco_before``
     - pass
     - 53.2
   * - ``top_epoch_64_dump``
     - pass
     - 45.5
   * - ``top_reset_restart``
     - pass
     - 59.7
   * - ``top_symbols_e5b``
     - pass
     - 80.4
   * - ``top_symbols_l5``
     - pass
     - 75.6
   * - ``top_commit_locked_long``
     - pass
     - 90.0
   * - ``front_cond_first_window``
     - pass
     - 11.0
   * - ``codegen_code_reset``
     - pass
     - 0.3
   * - ``engine_write_during_hold``
     - pass
     - 4.0
   * - ``host_ram_idle_e8_s1``
     - pass
     - 1.2
   * - ``host_dma_s2``
     - pass
     - 2.0
   * - ``fft_fwd_4k``
     - pass
     - 5.3
   * - ``fft_fwd_8k``
     - pass
     - 6.1
   * - ``fft_fwd_16k``
     - pass
     - 7.2
   * - ``fft_fwd_32k``
     - pass
     - 11.0
   * - ``fft_inv_4k``
     - pass
     - 3.6
   * - ``fft_inv_8k``
     - pass
     - 4.3
   * - ``fft_inv_16k``
     - pass
     - 7.0
   * - ``fft_inv_32k``
     - pass
     - 11.6
   * - ``fft_fwd_reset_random_init``
     - pass
     - 3.5
   * - ``fft_inv_reset_random_init``
     - pass
     - 3.8
   * - ``fft_fwd_max12_4k``
     - pass
     - 2.3
   * - ``fft_inv_max12_4k``
     - pass
     - 2.8
   * - ``fft_fwd_max13_reset``
     - pass
     - 3.8
   * - ``fft_inv_max13_reset``
     - pass
     - 3.8
   * - ``fft_fwd_max14_8k``
     - pass
     - 3.9
   * - ``fft_inv_max14_16k``
     - pass
     - 5.1
   * - ``fft_fwd_4k_verilator``
     - pass
     - 68.5
   * - ``fft_checker_probe``
     - pass
     - 8.8
   * - ``acq_unit_search``
     - pass
     - 14.8
   * - ``acq_unit_search_random_init``
     - pass
     - 9.6
   * - ``acq_unit_cache``
     - pass
     - 17.7
   * - ``acq_unit_regs``
     - pass
     - 16.6
   * - ``acq_unit_rotate``
     - pass
     - 12.2
   * - ``acq_unit_flush``
     - pass
     - 19
   * - ``acq_unit_16k``
     - pass
     - 26.3
   * - ``acq_unit_32k``
     - pass
     - 25.4
   * - ``top_dme_snr``
     - pass
     - 368.2
   * - ``top_blank_dump_straddle``
     - pass
     - 47.8
   * - ``top_blank_invariant``
     - pass
     - 97.3
   * - ``top_blank_reset_pulse``
     - pass
     - 54.8
   * - ``top_blank_write_pulse``
     - pass
     - 53.1
   * - ``top_blank_recover_reset``
     - pass
     - 59.0
   * - ``top_blank_recover_step``
     - pass
     - 74.2
   * - ``top_notch_track``
     - pass
     - 145.1
   * - ``top_notch_build_e5b``
     - pass
     - 40.9
   * - ``top_notch_build_cond``
     - pass
     - 45.2
   * - ``top_codeless_shape``
     - pass
     - 44.6
   * - ``top_codeless_pullin``
     - pass
     - 46.0
   * - ``top_codeless_spoof``
     - pass
     - 42.4
   * - ``top_codeless_jitter``
     - pass
     - 64.3
   * - ``top_codeless_events``
     - pass
     - 43.8
   * - ``top_codeless_reset``
     - pass
     - 41.2
   * - ``top_codeless_absent_build``
     - pass
     - 39.5
   * - ``top_codeless_aid_switch``
     - pass
     - 22.8
   * - ``top_acq_invalid``
     - pass
     - 44.1
   * - ``top_acq_queue_full``
     - pass
     - 29.9
   * - ``top_acq_abort``
     - pass
     - 45.2
   * - ``top_acq_reset``
     - pass
     - 47.7
   * - ``top_acq_resampler``
     - pass
     - 44.3
   * - ``top_acq_dr10``
     - pass
     - 45.8
   * - ``top_acq_dr12``
     - pass
     - 62.3
   * - ``top_acq_dr5``
     - pass
     - 82.7
   * - ``top_acq_handoff``
     - pass
     - 62.2
   * - ``top_acq_surface_16k``
     - pass
     - 53.6
   * - ``top_acq_dr15_32k``
     - pass
     - 70.7
   * - ``top_acq_random_init``
     - pass
     - 25.4
   * - ``top_acq_ho_absent_channel``
     - pass
     - 61.7
   * - ``top_acq_mcode_write_transform``
     - pass
     - 47.2
   * - ``top_acq_abort_after_load``
     - pass
     - 35.8
   * - ``top_acq_max_segments``
     - pass
     - 146.5
   * - ``top_acq_flush_waiting``
     - pass
     - 23.3
   * - ``top_acq_flush_twice``
     - pass
     - 31.1
   * - ``top_acq_queue_priority``
     - pass
     - 23.5
   * - ``top_acq_abort_on_pop``
     - pass (added later, see below)
     - 355.3
   * - ``top_acq_template_rewrite``
     - pass (added later, see below)
     - 41.1
   * - ``top_acq_two_chips``
     - pass (added later, see below)
     - 55.6
   * - ``top_reg_smoke_verilator``
     - pass (timed again, with the build, three at a time under a load of about 70)
     - 409
   * - ``top_e5b_track_verilator``
     - pass (timed again, as above)
     - 385
   * - ``top_64ch_epoch_verilator``
     - pass (timed again, as above)
     - 397
   * - ``top_random_units_s1``
     - pass
     - 60.5
   * - ``top_random_units_s2``
     - pass
     - 93.1
   * - ``top_random_units_s3``
     - pass
     - 77.1
   * - ``top_units_random_init``
     - pass
     - 47.5
   * - ``top_units_reset``
     - pass
     - 123.1
   * - ``top_trunc_two_chip``
     - pass
     - 76.6
   * - ``top_doppler_wrap``
     - pass
     - 86.0
   * - ``top_sec128_sync``
     - pass
     - 71.6
   * - ``top_template_unwritten``
     - pass
     - 25.8
   * - ``top_sym_fifo_full``
     - pass
     - 208.6
   * - ``top_sym_ring_full``
     - pass
     - 42.5
   * - ``top_dma_error_symbols``
     - pass
     - 38.0
   * - ``top_dma_error_acq``
     - pass
     - 16.8
   * - ``top_ho_host_access``
     - pass
     - 38.7
   * - ``top_stop_start_mailbox``
     - pass
     - 58.8
   * - ``top_e5b_doppler_rate``
     - pass
     - 35.3

The rows of ``top_acq_flush_waiting`` and ``top_acq_flush_twice`` come from a
later run of ``make test FILTER='^top_acq' JOBS=2`` on a busy machine, in which
all 19 acquisition cases passed in 10 minutes 18 seconds. The time of
``acq_unit_flush`` is the one given in ``doc/units/acq.rst``, from a run of the
list two at a time, and the bench passed again when run alone. The time of
``top_template_unwritten`` comes from a run of that case alone, with its build,
after unwritten template words were given the value 0.
The rows of ``top_acq_abort_on_pop``, ``top_acq_template_rewrite`` and
``top_acq_two_chips`` come from the run named under Tests, in which the 19
earlier acquisition cases passed as well.
The six rows from ``top_sym_fifo_full`` to ``top_stop_start_mailbox`` come
from a run of the symbol, DMA and handoff cases with ``JOBS=2`` under a load
of 30 to 60. The time of ``top_e5b_doppler_rate`` comes from ``make test
FILTER='^top_e5b_doppler_rate$' JOBS=2`` under a load of about 10. An earlier
run of the case alone under a load of about 50, beside a Verilator build, took
163 s. Under Verilator, with its build
already made, the same case passed in 178 s (158 s of processor time) under a
load of 10 to 30.
