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
     - ``cycle value`` at every change
   * - ``run_end.txt``
     - the front-end cycle at which the run ended, which the model takes as the end of the stimulus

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
     - A flush during a search with three requests waiting: ``ACQ_STATUS`` shows none waiting, four pushes fit and a fifth is refused, and the records come in order (fails, see ``dv/known_issues.txt``)
     - flush with a search in progress
     - 36 s
   * - ``top_acq_queue_priority``
     - Eight acquisition records and a measurement set held with both queues stopped, under 200-cycle latency and 30% stalls, then both queues enabled, the measurement queue first and, after a reset, last: no acquisition burst starts between the set's first and last bursts, and records are left after the set, against the model
     - acquisition bursts before and after a set
     - 24 s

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

These cases are fixed now so that the units are built against them. The
acquisition engine is built and has a bench of its own (``doc/units/acq.rst``,
Verification), which covers DR-10 and DR-12 at the unit and reports a busy or
refused handoff target. The top-level cases below still wait for the engine
in the top.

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
blanker and the notch (not built), secondary and bit sync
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
added up. The three top-level cases under Verilator failed in that run and are
now listed as known issues.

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
     - fail (known issue)
     - 35.5
   * - ``top_acq_queue_priority``
     - pass
     - 23.5
   * - ``top_reg_smoke_verilator``
     - fail
     - 111.3
   * - ``top_e5b_track_verilator``
     - fail
     - 94.0
   * - ``top_64ch_epoch_verilator``
     - fail
     - 84.1

The six rows from ``top_acq_ho_absent_channel`` to ``top_acq_queue_priority``
come from a later run of ``make test FILTER='^top_acq' JOBS=2``, in which the
18 acquisition cases took 13 minutes 39 seconds of wall time.
