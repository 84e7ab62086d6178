Jundiai-GNSS design description
===============================

Jundiai-GNSS tracks up to 64 GNSS channels on six front-end inputs (four in the
build with the ports of release 1.0) with one 450 MHz clock. Each input
delivers a 4-bit complex sample every eight cycles. We condition the inputs,
hand every sample to eight correlator engines that
each serve eight channels in turn, close the carrier and code loops in a shared
loop processor, and write measurements and symbols to memory through one AXI4
write master. Software talks to the block through an AXI4-Lite slave. What is
visible at the ports is specified in ``doc/interface.rst``; this document
explains how we built it.

.. code-block:: text

     fe_* ──> cond x6 ──> engines x8 (8 slots each) ──> dump mailboxes ──> loop
                 │            │    ▲  code_gen, code RAM      │               │
                 │            │    └──── updates (dump + 84 samples) ─────────┘
     time_mark ─ timebase ── epoch ──> captures ──> meas ──> DMA ──> m_axi
     pps <──────┘                                  loop symbols ──┘
     s_axil ──> host (registers, contexts, commands, code RAM, profiles, irq)

Clock, reset and the sample grid
--------------------------------

The time base divides the clock by eight, and every unit works on that sample
grid. Engine ``e`` processes slot ``s`` (channel ``8e+s``) once per sample, one
slot per cycle, so a slot's read-modify-write loop has eight cycles to close.
Conditioned samples change on the tick and hold for the eight cycles of their
sample, which keeps all 64 channels on the same sample index.

Reset enters through ``jnd_reset_sync``. Control state is reset
asynchronously, RAM contents are not, and nothing relies on initial values.
The one asynchronous input, ``time_mark``, passes ``jnd_sync``, whose first
flop has no reset. It keeps sampling the pin while reset is held, so the time
base knows the pin's level at the edge where reset ends and counts a mark that
rises in the cycle after it. The two edges that ``jnd_reset_sync`` needs
before it releases fill that flop.

Unit interfaces
---------------

Units connect by name in ``jnd_top``. Vectors over engines or inputs are flat,
with element ``k`` at ``[W*k +: W]``. All handshakes are valid and ready unless
noted, and every response has the fixed latency given.

The top-level parameter ``NUM_INPUTS`` (6 or 4, any other value stops
elaboration) sets the width of the pins ``fe_strobe``, ``fe_i`` and ``fe_q``.
Every bus over inputs between units carries ``MAX_INPUTS`` (6) inputs in both
builds, so the port widths of the units never change with the build.
``jnd_top`` passes ``NUM_INPUTS`` to ``jnd_front``, ``jnd_host``, every
``jnd_corr_engine``, ``jnd_acq`` and ``jnd_codeless``. The front end holds the
slices of absent inputs at constants, and the other units use the parameter
only to refuse selects of absent inputs and, in the host, to map the
conditioning windows of present inputs.

Time base (``jnd_timebase``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``tb_tick``
     - out
     - one-cycle pulse, divider at 0
   * - ``tb_phase[2:0]``
     - out
     - divider value
   * - ``tb_sample_count[63:0]``
     - out
     - receiver sample count, increments on the tick
   * - ``tb_cycle_count[63:0]``
     - out
     - cycles since reset
   * - ``tb_epoch``
     - out
     - high for the eight cycles of a measurement epoch sample
   * - ``tb_epoch_tick``
     - out
     - pulse on the tick of an epoch sample
   * - ``tb_tmark_cycle[63:0]``, ``tb_tmark_count[31:0]``, ``tb_tmark_event``
     - out
     - last time mark (latency removed), count, pulse
   * - ``tb_pps_next[63:0]``
     - out
     - current ``PPS_NEXT`` for read-back
   * - ``time_mark``, ``pps``
     - in, out
     - top-level pins
   * - ``host_epoch_start[63:0]``, ``host_epoch_period[31:0]``, ``host_epoch_enable``, ``host_epoch_arm``
     - in
     - epoch registers; ``arm`` pulses when ``EPOCH_CTRL`` is written
   * - ``host_pps_next_wr[1:0]``, ``host_pps_wdata[31:0]``, ``host_pps_period[31:0]``, ``host_pps_width[31:0]``, ``host_pps_enable``
     - in
     - PPS registers; ``next_wr`` bit 0 writes the low half, bit 1 the high half

Conditioning (``jnd_cond``, one per input)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``tb_tick``, ``tb_phase[2:0]``
     - in
     - sample grid
   * - ``fe_strobe``, ``fe_i[3:0]``, ``fe_q[3:0]``
     - in
     - this input's pins
   * - ``host_cond_ctrl[31:0]``, ``host_cond_ctrl_wr``, ``host_nco_rate[31:0]``, ``host_hist_addr[4:0]``
     - in
     - registers
   * - ``cond_i[5:0]``, ``cond_q[5:0]``, ``cond_blank``
     - out
     - conditioned sample, changes on the tick, ``COND_DELAY`` samples after capture
   * - ``cond_strobe_phase[2:0]``, ``cond_strobe_seen``, ``cond_miss_count[15:0]``, ``cond_double_count[15:0]``
     - out
     - strobe status
   * - ``cond_dc_i[23:0]``, ``cond_dc_q[23:0]``, ``cond_agc_sum_i[31:0]``, ``cond_agc_sum_q[31:0]``, ``cond_agc_seq[31:0]``, ``cond_hist_data[31:0]``
     - out
     - statistics
   * - ``cond_ev_phase``, ``cond_ev_miss``, ``cond_ev_double``
     - out
     - event pulses

Code generator (``jnd_code_gen``, one per engine)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The code generator owns the code state of its engine's eight slots: both LFSR
registers, the register-A short-cycle count, the chip count, a five-chip window
(prompt minus two to prompt plus two) with valid bits, the current and next
memory-code words, and a 128-chip copy of each secondary code. The code
definition is loaded at ``START``, and the memory words and secondary codes are
fetched during the start lead.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``cg_load_valid``, ``cg_load_slot[2:0]``, ``cg_load_code[...]``
     - in
     - load the code definition of a slot (both codes: ``CFG`` bits, ``CODE_LEN``, taps, inits, stages, ``A_SHORT``, ``SEC``); starts the fetches
   * - ``cg_ready[7:0]``
     - out
     - per slot, all fetches after the last load are done
   * - ``cg_op_valid``, ``cg_op_slot[2:0]``, ``cg_op_first``, ``cg_op_advance[1:0]``, ``cg_op_pilot_pos[6:0]``, ``cg_op_data_pos[6:0]``
     - in
     - one slot operation per cycle: produce the window for this sample (``first`` resets the slot to chip 0), then advance
   * - ``cg_win_pilot[4:0]``, ``cg_win_pilot_valid[4:0]``, ``cg_win_data[4:0]``, ``cg_win_data_valid[4:0]``, ``cg_sec_pilot``, ``cg_sec_data``, ``cg_chip[24:0]``, ``cg_epoch``
     - out
     - ``CG_LATENCY`` cycles after the operation: windows (index 2 is the prompt), secondary chips at the given positions, prompt chip, and whether the advance ends the epoch
   * - ``mc_req_valid``, ``mc_req_addr[11:0]``, ``mc_req_tag[4:0]``, ``mc_req_ready``
     - out, in
     - memory-code word fetch
   * - ``mc_rsp_valid``, ``mc_rsp_tag[4:0]``, ``mc_rsp_data[63:0]``
     - in
     - response
   * - ``sc_req_*``, ``sc_rsp_*``
     - 
     - the same for the secondary-code RAM (address 7 bits)

Code RAMs (``jnd_code_ram``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two one-port RAMs behind ``jnd_ram_sp``: 4,096 x 64 memory-code words (four
2,048-word macros in two rows) and 128 x 64 secondary-code words. Each has a
round-robin arbiter over the engines' request ports, the host and the
acquisition engine (memory-code RAM) or the loop's sync engine (secondary
RAM). A grant is given the cycle the request is seen, one per cycle, and the
response comes with the requester's tag three cycles after the grant from the
memory-code RAM, whose read data is registered after the row multiplexer, and
two cycles after it from the secondary RAM.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``mc_req_valid[E]``, ``mc_req_addr[12E]``, ``mc_req_tag[5E]``, ``mc_req_ready[E]``
     - in, out
     - engine requests
   * - ``mc_rsp_valid[E]``, ``mc_rsp_tag[4:0]``, ``mc_rsp_data[63:0]``
     - out
     - responses, data and tag shared, valid per engine
   * - ``sc_req_*[E]``, ``sc_rsp_*``
     - 
     - the same for the secondary RAM
   * - ``sync_sc_req_valid``, ``sync_sc_req_addr[6:0]``, ``sync_sc_req_ready``, ``sync_sc_rsp_valid``, ``sync_sc_rsp_data[63:0]``
     - 
     - loop sync engine read port
   * - ``host_mc_valid``, ``host_mc_write``, ``host_mc_addr[11:0]``, ``host_mc_wdata[63:0]``, ``host_mc_ready``, ``host_mc_rsp_valid``, ``host_mc_rdata[63:0]``
     - 
     - host window (``host_sc_*`` the same for the secondary RAM)
   * - ``mc_host_write_event``
     - out
     - pulse on every host write to the memory-code RAM

Correlator engine (``jnd_corr_engine``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Parameter ``ENGINE`` (0 to 7) sets the channel numbers ``8*ENGINE + slot``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``tb_tick``, ``tb_sample_count[63:0]``, ``tb_epoch``
     - in
     - sample grid
   * - ``cond_i[35:0]``, ``cond_q[35:0]``, ``cond_blank[5:0]``
     - in
     - the six conditioned samples of the current sample (those of absent inputs are blanked zeros)
   * - ``ctx_wr_valid``, ``ctx_wr_ch[5:0]``, ``ctx_wr_word[4:0]``, ``ctx_wr_data[31:0]``
     - in
     - shadow write (every engine sees it, the addressed one answers)
   * - ``eng_ctx_wr_done``, ``eng_ctx_wr_refused``
     - out
     - one cycle after the write; refused while a commit is pending
   * - ``ctx_rd_valid``, ``ctx_rd_ch[5:0]``, ``ctx_rd_word[4:0]``, ``eng_ctx_rd_done``, ``eng_ctx_rd_data[31:0]``
     - in, out
     - shadow and status read, answered one cycle later (data 0 from engines not addressed)
   * - ``cmd_valid``, ``cmd_ch[5:0]``, ``cmd_op[2:0]``, ``eng_cmd_done``, ``eng_cmd_refused``
     - in, out
     - channel command, answered within 64 cycles. The host raises ``bvalid`` in the cycle after ``eng_cmd_done``, and the engine makes the command take effect from the first tick after that cycle.
   * - ``eng_mbox_full[7:0]``
     - out
     - per slot, a dump waits in the mailbox
   * - ``mbox_rd_valid``, ``mbox_rd_slot[2:0]``, ``eng_mbox_rd_data[DR_W-1:0]``
     - in, out
     - read and clear a mailbox; data one cycle later
   * - ``upd_valid``, ``upd_data[UP_W-1:0]``
     - in
     - loop update (the engine takes those for its channels)
   * - ``cap_rd_valid``, ``cap_rd_slot[2:0]``, ``eng_cap_rd_data[MC_W-1:0]``
     - in, out
     - measurement capture read, data one cycle later
   * - ``eng_late``, ``eng_stale``, ``eng_sat``
     - out
     - event pulses
   * - ``eng_spacing``
     - out
     - one cycle for each pilot dump that breaks the spacing rule of the interface specification, in the cycle in which the dump enters the mailbox
   * - ``eng_tap_valid``, ``eng_tap_slot[2:0]``, ``eng_tap_data[TAP_W-1:0]``
     - out
     - codeless tap, one per slot and sample. The tap of slot ``s`` for sample ``n`` is valid 8 + ``s`` cycles after the tick of sample ``n`` (phase ``s`` of sample ``n + 1``). It holds the slot's state at the start of the sample, before its advance, in the fields listed under Codeless tap in ``doc/units/engine.rst``.
   * - ``mc_*``, ``sc_*``
     - 
     - code RAM ports of its code generator

Loop processor (``jnd_loop``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``mbox_full[63:0]``
     - in
     - all mailboxes
   * - ``mbox_rd_valid``, ``mbox_rd_ch[5:0]``, ``mbox_rd_data[DR_W-1:0]``
     - out, in
     - mailbox read; data two cycles after the request (one register in the top)
   * - ``upd_valid``, ``upd_data[UP_W-1:0]``
     - out
     - update to the engines
   * - ``sym_valid``, ``sym_data[127:0]``
     - out
     - symbol record (word 0 in [63:0]); the DMA takes it or drops it
   * - ``loop_lock_loss``, ``loop_lock_loss_ch[5:0]``
     - out
     - loss-of-lock event
   * - ``prof_wr_valid``, ``prof_addr[6:0]``, ``prof_wdata[31:0]``, ``prof_rdata[31:0]``
     - in, out
     - profile registers (profile in [6:4], word in [3:0]); read data is combinational on ``prof_addr``
   * - ``dbg_rd_valid``, ``dbg_rd_ch[5:0]``, ``dbg_rd_word[7:0]``, ``dbg_rd_done``, ``dbg_rd_data[31:0]``
     - in, out
     - loop-state debug read
   * - ``sync_sc_*``
     - 
     - secondary RAM read port

Measurement (``jnd_meas``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``tb_epoch_tick``, ``tb_sample_count``, ``tb_cycle_count``, ``tb_tmark_cycle``, ``tb_tmark_count``
     - in
     - epoch and header inputs
   * - ``cond_strobe_phase[17:0]``
     - in
     - the six strobe phases, input ``k`` at ``[3k+2:3k]``
   * - ``cap_rd_valid``, ``cap_rd_ch[5:0]``, ``cap_rd_data[MC_W-1:0]``
     - out, in
     - capture read, data two cycles after the request
   * - ``meas_valid``, ``meas_data[63:0]``, ``meas_last``, ``meas_ready``
     - out, in
     - record-set stream to the DMA
   * - ``meas_drop``
     - out
     - epoch dropped pulse

Host interface (``jnd_host``) and DMA (``jnd_dma``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host holds the global, time-base, conditioning and queue registers and
drives the other units' request ports listed above. It passes every access in
0x0600 to 0x09FF to the unit that owns the window over the unit register bus.
The parameters ``ACQ_EN``, ``BLANKER_EN``, ``NOTCH_EN`` and ``CODELESS_EN`` of
``jnd_host`` say which units are present. They set ``CAPS`` bits 6, 7, 4 and 5,
and the host answers the window of an absent unit, and any partial write to a
unit window, with SLVERR and no request.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``unit_req_valid``
     - out
     - one-cycle request
   * - ``unit_req_sel[1:0]``
     - out
     - window: 0 acquisition (0x0600-0x06FF), 1 blankers (0x0700-0x07FF), 2 notches (0x0800-0x08FF), 3 codeless monitor (0x0900-0x09FF)
   * - ``unit_req_write``
     - out
     - 1 write, 0 read
   * - ``unit_req_addr[7:0]``
     - out
     - byte offset inside the window (bits 1:0 are 0)
   * - ``unit_req_wdata[31:0]``
     - out
     - write data
   * - ``unit_rsp_valid``
     - in
     - one-cycle response of the addressed unit, 1 to ``UNIT_RSP_MAX`` (16) cycles after the request; the top ORs the units' responses
   * - ``unit_rsp_err``
     - in
     - answer SLVERR (read data is then replaced by 0)
   * - ``unit_rsp_rdata[31:0]``
     - in
     - read data

The acquisition engine loads a found satellite into a channel through the
handoff port. The host carries the load out on the context port that host
channel accesses use, as ``doc/interface.rst`` describes under channel
commands.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``acq_ho_valid``
     - in
     - held high until ``host_ho_done``
   * - ``acq_ho_ch[5:0]``
     - in
     - target channel, held with the request
   * - ``acq_ho_words[767:0]``
     - in
     - shadow words 0 to 23 for the target (word ``w`` in ``[32w+:32]``), including ``START_SAMPLE``, held with the request
   * - ``host_ho_done``
     - out
     - one-cycle pulse when decided
   * - ``host_ho_result[1:0]``
     - out
     - 0 started (the channel is armed), 1 target busy (armed or active, or a commit or restart pending) and nothing written, 2 refused (channel not in the build, or ``START`` refused by the engine)

Three more event inputs set interrupt status bits. A pulse on any bit of
``eng_spacing[NUM_ENGINES-1:0]`` sets bit 19, and ``SPACING_COUNT`` adds every
engine that pulses. A pulse on any bit of ``blank_ev_sat[5:0]`` (one per input)
sets bit 20, and ``mon_ev_alarm`` sets bit 21.

The DMA takes the measurement stream and the symbol and acquisition pushes,
keeps the rings, and drives the AXI4 master. Between them:

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``host_q_base[96]``, ``host_q_size[96]``, ``host_q_read_idx[96]``, ``host_q_enable[3]``, ``host_q_clear[3]``
     - host to DMA
     - ring registers of the three queues
   * - ``dma_q_write_idx[96]``, ``dma_q_halted[3]``, ``dma_q_bresp[6]``, ``dma_q_drop_count[96]``
     - DMA to host
     - ring status
   * - ``dma_q_done[3]``, ``dma_q_full_event``, ``dma_axi_error``
     - DMA to host
     - interrupt pulses

Interfaces of the units being added
-----------------------------------

The acquisition engine, the pulse blankers, the adaptive notches and the
codeless monitor join the block through the buses below. Until a unit lands,
``CAPS`` reports it absent and its register window answers SLVERR. The
acquisition rules already fixed stand: each N-point segment spans two primary
code periods, with the code replica zero-padded over the second period, only
one period of lags is searched, and segments step by one period. Because of
this a secondary-code reversal inside a snapshot cannot cancel the true peak,
which it can do when a segment is exactly one period long and the reversal
falls in its middle. The winning cell is rerun to find its second peak, and any
host write to the memory-code RAM invalidates the code-FFT cache.

Front-end chain
~~~~~~~~~~~~~~~

Each input runs ``jnd_cond``, then ``jnd_blanker``, then ``jnd_notch`` (or, in
a build without notches, a delay of the same length). ``jnd_cond`` keeps its
sample stream on the tick grid, and each later unit adds a fixed number of
samples, so ``FE_DELAY`` is the sum of the three delays and never depends on
settings or on the build. Between the units a sample is ``CS_W``-bit I and Q
and a blanked flag, changing on the tick. The blanker also passes its own
blanked flag on, so the engines count every sample that any unit blanked.

The chains of all inputs sit in one module, ``jnd_front`` (parameters
``NUM_INPUTS`` and ``NOTCH_EN``), which ``jnd_top`` instantiates once. A
generate loop builds a full chain for each input below ``NUM_INPUTS``, all on
the one tick, and ties the outputs of the others to constants: a blanked zero
sample, strobe phase and seen flag 0, and counters, sums, histogram data and
events 0. We chose one instance for all inputs rather than one per input
because the blanker and notch register windows belong to the front end as a
whole: the inputs share them in slices of 0x20 bytes (inputs 4 and 5 at 0x80
and 0xA0), and the slices from ``NUM_INPUTS`` up belong to no input (0xC0 to
0xFF, or 0x80 to 0xFF in the four-input build). ``jnd_front`` answers those
slices itself with SLVERR and ORs the answers of its units (two per present
input, one when the build has no notches) into one response, so ``jnd_top``
sees the front end as one unit on the register bus. The conditioning ports
are those of ``jnd_cond`` above, ``MAX_INPUTS`` wide, with input ``k`` at
``[W*k +: W]``, except the pins, which are ``NUM_INPUTS`` wide. The others
are:

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``tb_tick``, ``tb_phase[2:0]``
     - in
     - sample grid
   * - ``unit_req_*``
     - in
     - unit register bus; the blankers answer window 1 and the notches window 2
   * - ``front_rsp_valid``, ``front_rsp_err``, ``front_rsp_rdata[31:0]``
     - out
     - OR of the blanker and notch answers and of the answer to the slices of absent inputs in both windows
   * - ``blank_ev_sat[5:0]``
     - out
     - blanker saturation events, one per input
   * - ``blank_out_i[35:0]``, ``blank_out_q[35:0]``, ``blank_out_flag[5:0]``
     - out
     - the blankers' outputs, read outside the chain only by ``jnd_front_chk``
   * - ``front_i[35:0]``, ``front_q[35:0]``, ``front_blank[5:0]``
     - out
     - the chain's output to the engines, the acquisition engine and the codeless monitor, ``FE_DELAY`` samples after capture

Unit register bus and handoff
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host forwards every access in the windows 0x0600 to 0x09FF to the unit
that owns it over the unit register bus, and each unit decodes its own
registers. The responses of all units are OR-ed, since only the addressed
unit answers: the blankers' and notches' in ``jnd_front``, and the front end's,
the acquisition engine's and the codeless monitor's in ``jnd_top``. The
blankers and notches share their windows by input, in slices of 0x20 bytes.
The acquisition engine hands a found satellite to an idle channel through the
host's handoff port, so a handoff and host traffic can never interleave words
of one channel. Both are listed with the host above.

Acquisition ports
~~~~~~~~~~~~~~~~~

The acquisition engine reads the six conditioned inputs on the same tick grid
as the engines, so its snapshot stamp is a sample index that a channel
understands. It has its own request port on the memory-code RAM arbiter
(``acq_mc_req_*`` and ``acq_mc_rsp_*``, as an engine's), takes
``mc_host_write_event`` to invalidate its code-FFT cache, and pushes each
4-word result record on ``acq_valid`` and ``acq_data[255:0]``, which the DMA
takes or drops.

Codeless tap and monitor records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every engine shows, once per slot and sample, the NCO state of the slot that it
is processing on ``eng_tap_valid``, ``eng_tap_slot`` and ``eng_tap_data``
(fields ``TAP_*`` in ``jnd_defs.vh``). The codeless monitor picks its aiding
channel from these. It writes its records into the symbol queue as entries of
two words, the size of a symbol record, through ``mon_sym_valid``,
``mon_sym_data[127:0]`` and ``mon_sym_ready``. The loop's symbols have
priority, so ``mon_sym_ready`` is low in a cycle in which the loop pushes.

The monitor (``jnd_codeless``, parameter ``NUM_ENGINES``) has these ports:

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Meaning
   * - ``tb_tick``, ``tb_sample_count[63:0]``
     - in
     - sample grid
   * - ``cond_i[35:0]``, ``cond_q[35:0]``, ``cond_blank[5:0]``
     - in
     - the six conditioned samples, as the engines see them
   * - ``eng_tap_valid[E]``, ``eng_tap_slot[3E]``, ``eng_tap_data[TAP_W*E]``
     - in
     - the engines' taps, slot ``s`` of sample ``n`` at ``TAP_LATENCY + s`` cycles after tick ``n``
   * - ``loop_lock_loss``, ``loop_lock_loss_ch[5:0]``
     - in
     - the loop's loss-of-lock event, which marks the integration in progress when it is the aiding channel
   * - ``unit_req_*``
     - in
     - unit register bus; the monitor answers window 3 two cycles after the request
   * - ``mon_rsp_valid``, ``mon_rsp_err``, ``mon_rsp_rdata[31:0]``
     - out
     - answer, 0 in every other cycle
   * - ``mon_sym_valid``, ``mon_sym_data[127:0]``, ``mon_sym_ready``
     - out, in
     - record entries (word 0 in [63:0]), held until taken
   * - ``mon_ev_alarm``
     - out
     - one-cycle pulse, the cycle after entry 0 of a record with an enabled flag is taken

In ``jnd_top`` the entries join the loop's symbol push:
``mon_sym_ready = !sym_valid``, and the DMA sees ``sym_valid || mon_sym_valid``
with the loop's data when it pushes and the monitor's otherwise.

Events
~~~~~~

``eng_spacing`` (one per engine) reports a pilot dump closer to the previous
one than the loop can serve, ``blank_ev_sat`` (one per input) a saturated
blanker estimate or counter, and ``mon_ev_alarm`` a quality or spoofing flag of
the codeless monitor. The host turns them into interrupt status bits 19, 20
and 21.

Unit designs
------------

Each unit's design is described in its own file, written for a colleague who
will change that unit:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Units
   * - ``doc/units/front.rst``
     - time base, front-end chain (conditioning, blanker, notch), measurement
   * - ``doc/units/code.rst``
     - code generator and code RAMs, with the fetch-wait bound
   * - ``doc/units/engine.rst``
     - correlator engine
   * - ``doc/units/loop.rst``
     - loop processor (its arithmetic is specified in ``doc/loop.rst``)
   * - ``doc/units/host.rst``
     - host interface and DMA
   * - ``doc/units/codeless.rst``
     - codeless monitor
   * - ``doc/units/model.rst``
     - the Python reference model used by the tests
