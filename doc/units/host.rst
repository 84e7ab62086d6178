Host interface and DMA
======================

The host interface (``jnd_host``) is the AXI4-Lite slave that software sees.
It holds the global, time-base, conditioning and queue registers, forwards
channel, code RAM, profile and debug accesses to the units that own them, and
drives the four interrupt lines. The DMA (``jnd_dma``) takes the measurement
stream and the symbol and acquisition pushes into on-chip FIFOs and writes
them to three ring buffers through the AXI4 write master.

Host interface
--------------

``jnd_host`` is a shell around five blocks, one file each:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Job
   * - ``jnd_host_axil``
     - AXI4-Lite front end, one access at a time
   * - ``jnd_host_regs``
     - address decode, the read value of every local register, and local writes
   * - ``jnd_host_seq``
     - the access sequencer, and the requests to the code RAMs, the loop and the unit register bus
   * - ``jnd_host_ctx``
     - the engines' context port, shared by host channel accesses and handoff loads
   * - ``jnd_host_events``
     - interrupt status, the saturating counters and the four interrupt lines

``jnd_host_axil`` holds at most one write address, one write data beat and
one read address, and hands the register block one access at a time. A write
starts once both halves are held. A read waits for a write whose address or
data was already held when the read address arrived, so a read issued
together with a write returns the written value. Since the front end takes a
second write only after the first one's response, and a second read only after
the first read's, a read never waits behind more than one write, and a write
never behind more than one read. We did not need an arbiter for fairness. The
readies are gated by the synchronized reset, which keeps them low in reset and
lets an access in the first cycle after it through.

The sequencer serves an access in two steps. In the cycle the access starts,
``jnd_host_regs`` classifies the address and gives the read value of every
local register, including the upper half of a 64-bit counter on a read of its
low half, and the sequencer latches them. In the next cycle (execute) local
writes take effect and the response goes back, so a local access answers two
cycles after it starts. Accesses that belong to another unit send their
request in the execute cycle and wait for the unit's answer:

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Access
     - Request
     - Answer
   * - channel window write or read
     - a request to ``jnd_host_ctx``, which sends ``ctx_wr_valid`` or ``ctx_rd_valid`` when the port is free
     - ``eng_ctx_wr_done`` (refused gives SLVERR) or ``eng_ctx_rd_done``
   * - ``CH_CMD`` write
     - the same, ``cmd_valid``
     - ``eng_cmd_done``, and ``bvalid`` rises in the next cycle
   * - ``MCODE_DATA_LO``, ``SCODE_DATA_LO``
     - ``host_mc_valid`` held until ``host_mc_ready``
     - the grant for a write, ``host_mc_rsp_valid`` for a read
   * - ``LOOP_DBG_DATA`` read
     - ``dbg_rd_valid`` with channel and word held until the answer
     - ``dbg_rd_done`` with ``dbg_rd_data``
   * - unit window (0x0600 to 0x09FF)
     - ``unit_req_valid`` for one cycle
     - ``unit_rsp_valid``, with ``unit_rsp_err`` for SLVERR
   * - loop profile write
     - ``prof_wr_valid`` with the bytes merged into ``prof_rdata``
     - none, the write is posted

An access that is still unanswered 255 cycles into its wait answers SLVERR.
A context access drops its port request in that cycle, because a grant there
would send its operation to the engines after the access was answered, and
the engine's answer would then be taken by the next context access.
With the two cycles before the wait and one for the response, every access
that finds the slave idle answers within 260 cycles, and a read or write that
waits behind one access of the other kind within 520. The host bench checks
the 520 with a stream of memory-code writes that time out behind a stalled
RAM and a debug read that times out, which answered after 518 cycles.
Commands and context accesses to channels at or above ``8*NUM_ENGINES`` never
reach the engines. A command to such a channel, or with an opcode other than 1
to 4, answers SLVERR and counts as refused.

The unit windows are decoded by page. A page whose unit the build does not
have, and a partial write to any unit page, answer SLVERR in the execute cycle
without a request, so a unit only ever sees full-word accesses of its own
window. A unit error answers SLVERR and its read data is replaced by 0.

Inputs and the code RAM address
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``jnd_host`` takes the build's ``NUM_INPUTS`` (6 or 4) as a parameter and
reports it in ``CAPS`` [19:16]. The conditioning buses to and from the front
end always carry ``MAX_INPUTS`` (6) slices, input ``k`` in slice ``k``, so
the ports are the same in both builds. The register file keeps the control,
NCO rate and histogram address registers of six inputs, but in the
four-input build the slices of inputs 4 and 5 are tied to 0 at the outputs
and their registers are never written, so synthesis removes them.

The conditioning page spans 0x0200 to 0x03FF, and ``acc_addr`` [8:6] selects
the input block. A block is decoded only when its input is below
``NUM_INPUTS``. Every other block (0x0380 to 0x03FF always, and 0x0300 to
0x037F in the four-input build) falls through to the global decode, which
has no register there, so its reads and writes answer SLVERR with read data
0 and no control write reaches the front end. For example, a read of
``STROBE`` of input 5 at 0x0348 returns the strobe phase of input 5 in the
six-input build and SLVERR in the four-input build.

``MCODE_ADDR`` holds 12 bits (``MCODE_ADDR_W``) and ``host_mc_addr`` carries
them to the code RAM. The increment after a ``MCODE_DATA_LO`` write or a
``MCODE_DATA_HI`` read is a plain 12-bit add, so the address wraps from 4,095
to 0. Bits above 11 of a write are dropped and read 0.

The host modules declare their ports in the body, after ``jnd_defs.vh`` and
``jnd_regs.vh``, as the engine does, so that every bus width is one of the
named widths of those files (``MAX_INPUTS * DC_ACC_W`` for ``cond_dc_i``, for
example) rather than a number. A few local names cover the rest:
``AXIL_STRB_W`` for the write strobes, ``CTX_OP_W`` for the context port
operation and ``HO_WORDS_W`` (768) for the handoff template words.

Context port and handoff loads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engines take one context operation at a time: a shadow write, a context
read or a command, and the engine's command sequencer reads the shadow port
while it decides. ``jnd_host_ctx`` keeps it so. It grants the port to a host
request or to the next step of a handoff load, registers the request towards
the engines in the cycle after the grant, and frees the port in the cycle after
the answer, so a context read or write occupies it for three cycles.

A load reads the target's ``STATE`` word, and if the channel is idle with no
commit or restart pending it writes words 0 to 23 and issues ``START``, as
three kinds of step. While a load runs, a host context read or write and a load
step alternate when both wait, so a host access waits for one step at most,
and the longest step, the ``START``, takes 66 cycles. A host command waits until
the load ends instead, because each command can take 64 cycles in the engine
and would stretch the load by as much per step. A host shadow write or command
to the loading channel answers SLVERR at once, and a host read of its
``STATE`` gets bit 4 set. A load is taken whenever the handoff state machine is
idle. A host request that waits in that cycle gets the port first, since no
load step is ready yet, so back-to-back loads cannot hold the host off.

The load bound of the interface specification adds up as follows: up to 66
cycles for a host command already on the port when the load is taken, 3 for the
``STATE`` read, 72 for the 24 writes, up to 66 for ``START`` and its answer, and
up to 3 for each host context access that comes between two steps (25 at most),
which gives 282 cycles against the 290 specified. Without host traffic a load
takes at most 142 cycles. In the host bench, loads to an idle channel took 108
to 139 cycles with the stub engines' random command latency.

The acquisition engine must hold ``acq_ho_ch`` and ``acq_ho_words`` with
``acq_ho_valid`` until ``host_ho_done``, because the host reads the words from
the port as it writes them, and keeps only the channel number.

Interrupts and counters
~~~~~~~~~~~~~~~~~~~~~~~

Interrupt status bits are set by one-cycle event pulses from the units. A
write of ones clears them, byte lanes included, and an event in the same
cycle as its clear leaves the bit set. Every counter takes its event
registered once before the 32-bit saturating add, and ``LATE_COUNT``,
``STALE_COUNT`` and ``SPACING_COUNT`` add the number of engines that pulse in
a cycle. We register the single events too, because with the port budgets of
``syn/constraints.sdc`` a host synthesized alone missed the clock by 62 ps from
the ``loop_lock_loss`` input through the add.

The loop reports two events that carry a channel number, a loss of lock
(``loop_lock_loss``) and a fallback from the double-delta discriminator to
early-minus-late (``loop_dd_fallback``). Each has its own status bit (16 and
22), counter and channel register, built the same way, and one update can
raise both in the same cycle, in which case both are counted and both channels
kept. The channel register takes the channel at the clock edge that sees the
pulse, while the counter adds it one edge later, so a read that starts in
between finds the new channel with the old count.

Read-write registers store only the fields that the interface specification
names, and other bits read 0. ``SCRATCH``, ``NCO_RATE``, the epoch and PPS
registers store all 32 bits.

DMA
---

Each queue (``jnd_dma_queue``) keeps its records in a FIFO behind
``jnd_ram_1r1w`` with three word pointers: written, sent and committed. Words
stay in the FIFO until the B response of their record's last burst, so a
queue that halts on an error response can rewind the sent pointer to the
committed one and write the failed record again from its start.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - Queue
     - Record
     - FIFO
     - Input
   * - measurement
     - one set, 260 words
     - 512 words
     - stream, ``meas_ready`` low when full
   * - symbol
     - 2 words, or a monitor record of 26 such entries
     - 64 entries
     - push, dropped and counted when no place is free, monitor records taken or dropped whole
   * - acquisition
     - 4 words
     - 8 records
     - push, dropped and counted when full

The measurement queue treats one record set as one record, so its write
index and its interrupt advance once per epoch. A record is started only when
the ring has room for all of it.

Each queue keeps its FIFO full flag and its data flag (enough unsent words
for the burst in the descriptor) in registers, computed from the next pointer
values, so neither ``meas_ready`` nor a burst offer waits on a pointer
subtract. The data flag is only used once the descriptor pipeline has
settled, and a take or rewind restarts that pipeline, so the flag does not
follow them.

The symbol queue takes monitor records whole (``SPAN_ENTRIES`` of
``jnd_dma_queue``, set from ``MON_SPAN``). Besides the write pointer it keeps a
claim pointer, which runs ahead of the write pointer by the places reserved for
the monitor record being pushed. A symbol is taken when the claim pointer is at
least one entry short of the commit pointer plus the FIFO depth, and entry 0 of
a record when it is 26 entries short. An admitted entry 0 moves the claim
pointer by the whole record, and the 25 entries after it then only move the
write pointer, so the two meet again at the last entry. A refused entry 0 is
counted in ``DROP_COUNT`` and pulses ``dma_mon_drop``, and the entries after it
are discarded by count. Both room flags are registered from the next pointer
values, like the full flag of the other queues. For example, with 40 entries
held the symbol FIFO has 24 free places, so the next monitor record is dropped
whole, while symbols are still taken until the FIFO is full.

The ``ACQ_STORAGE`` parameter of ``jnd_dma`` leaves out the acquisition FIFO
when it is 0. A push is then dropped and counted as on a full FIFO, and the
queue registers read as those of an empty queue. ``jnd_top`` sets it to 1, and
the queue has its FIFO of 8 records whether or not acquisition is built.

Every queue offers one burst at a time. A three-stage pipeline computes the
burst's address, its length (at most 16 beats, the rest of the record, the
words to the next 4 KB boundary and the words to the ring end) and the ring
index after it, and a second three-stage pipeline checks that the record
fits. Both restart whenever the issue position moves, so a queue can offer a
new burst four cycles after its last one. The issue stage in ``jnd_dma`` takes
the highest-priority offer when the address register is free, the previous
burst's beats have all been read from its FIFO and fewer than eight bursts
wait for their B responses. A queue that is preparing its next burst with
unsent words raises ``burst_pending``, which keeps the lower queues from
slipping a burst into those four cycles, so a backlog of a higher queue goes
out before any burst of a lower one. The beats go through a four-entry FIFO to the W
channel, so data can be sent before its address is accepted. B responses are
matched in order to a FIFO of the outstanding bursts, which carries each
burst's queue, whether it ends a record, and the write index and FIFO pointer
that the record's commit sets.

An error response halts its queue. Later responses for that queue are
ignored, and once they have all arrived the queue rewinds. A clear request
releases the halt after the rewind, so clearing while bursts are still
outstanding takes effect when they have been answered. ``Q_STATUS`` keeps the
first failing response of a halt.

Enabling a queue loads the ring base and size and sets both indices to
``READ_IDX``. Disabling it lets the record in progress finish and stops the
queue before the next record. Records that arrive meanwhile wait in the FIFO,
so nothing that was accepted is lost. Base and size are taken only when the
queue starts, so they can be changed while it is disabled. A stopping flag
holds a disable until the queue has stopped, even when the queue is enabled
again first, because a running queue would otherwise take the second enable
as a cancelled disable and go on with the old ring. The held enable then
starts the queue in the cycle after the stop, with the base and size written
in between.

The fit check counts the records that have been started but not yet
committed as used space, because their bursts may already be in memory.

Verification
------------

Two benches in ``dv/bench/dma`` and four proof jobs cover the unit. The DMA bench
drives all three queues against an AXI4 memory with programmable latency,
random backpressure on all three channels and error responses. Software
models read every record back from its ring and compare it with what was
accepted, check that no burst writes into data that has not been read, and
check each dropped push against the FIFO occupancy. Monitor records of 26
entries share the symbol push, and the bench admits or refuses each one from
its own count of held and reserved places, checks the drop count and the
``dma_mon_drop`` pulse of every push, and checks that the entries read back
from the ring form whole records in index order. Phases cover a full
measurement set at 200-cycle write latency, backpressure, errors with halt
and clear, full rings and full FIFOs, a monitor record that meets a FIFO
without free places before each of its 26 entries, monitor records in light
traffic with long write latency and errors, the record queues disabled in
traffic and enabled again at a new read index, and a reset in mid-traffic
followed by pushes in the first cycle after it.

For the entry positions the bench holds the symbol ring, so nothing commits,
and fills the FIFO until 25 + p places are free. It then sends the record
with one symbol between each pair of entries. For p = 0 the record is refused
and the 25 symbols are taken. For p from 1 to 25 the record is admitted, the
first p - 1 symbols are taken, and the 26 - p symbols from the one before
entry p on are dropped, while every entry of the record goes in.

The host bench checks every register class against a reference of the
register map, with stub models of the units: reset values, read-write and
partial writes, read-only and unmapped accesses, W1C and the interrupt lines
with all 23 status bits, counter saturation, the 64-bit read latches across a
2^32 boundary, commands with the ``bvalid`` timing, channel windows, code RAM
windows, profiles, the debug window, a silent unit, a read together with a
write, and a reset in mid-access with a read in the first cycle after it.

The double-delta fallback gets cases of its own: one fallback with only its
interrupt enabled, a loss of lock alone (the fallback registers stay), both
events from one update on the same channel and on two channels, fallbacks in
consecutive cycles, and the counter preset to ``2^32 - 2`` and stepped past
saturation. Across a reset, a fallback held through it is not counted, a read
of ``DD_FALLBACK_COUNT`` offered in the first cycle after it is accepted and
returns 0, and a fallback in that first cycle is counted.

The bound checker ``jnd_host_chk`` asserts that an access to the conditioning
block of an absent input answers SLVERR (``a_cond_absent_error``) and that no
control write ever goes to an absent input (``a_cond_absent_write``). The
host bench takes ``NUM_INPUTS`` as a parameter (6 by default, 4 in
``host_regs_i4_e8_s5``). Its stubs give absent inputs non-zero status, unlike
the real front end, so that a leaky decode would show. It checks the
conditioning blocks of present inputs as registers and every word of an
absent block, and of 0x0380 to 0x03FF, as unmapped, ``CAPS`` [19:16], the
control pulses of inputs 4 and 5, the strobe and blanker events of every
present input, the 12-bit ``MCODE_ADDR`` across 2,047, 3,071 and its wrap
from 4,095 to 0 against a 4,096-word reference answering three cycles after
the grant, and the refusal of every command and handoff whose ``CFG`` names
an absent input. Seeds 1 to 12 on both input counts and on six and eight
engines passed, with 2,913 to 3,001 checks a run.

The unit windows are checked against a responder model that answers after a
latency set from 1 to 16 cycles and with an error on some offsets, with
partial writes and absent windows, which must not reach it. Each run builds
two units in and leaves two out (``HOST_UNITS``, acquisition and notches by
default, blankers and codeless monitor in ``host_regs_units_e8_s4``).

For fairness the bench offers a read into a stream of writes (local
registers, channel commands, unit writes at the longest latency, and
memory-code writes that time out) and a write into a stream of reads, with the
stream's valid and ready held high. It checks the answer against the 520-cycle
bound and that no access of the stream that arrived later was answered first.
The slowest case answered after 518 cycles.

For handoff loads the engine stubs keep each channel's state. The bench loads
an idle channel (armed with the handed words, the port operations in order:
``STATE`` read, the 24 writes, ``START``), an armed and an active one (busy,
nothing written), one whose ``START`` the engine refuses, a channel beyond
``8*NUM_ENGINES`` in the six-engine run, a load overlapped by a host shadow
write, command and ``STATE`` read to the same channel (SLVERR, refused count,
bit 4), and loads overlapped by a host command and by host shadow accesses to
another channel. Every load is checked against the 290-cycle bound.

Four SymbiYosys jobs in ``dv/formal`` share the harness ``dma_queues.sv``,
which runs ``jnd_dma`` at small size: 2-word measurement records in a 4-word
FIFO, a 2-entry symbol FIFO, two bursts outstanding, rings of 48 and 40 bytes
at 0x0FE8 and 0x2FE8, so that the second record of each ring crosses a 4 KB
boundary and the third symbol record wraps at the ring end, and the
acquisition queue disabled. Under any AXI backpressure, error responses,
clears and software read index, every beat carries the next accepted word of
its queue in order and nothing that was not accepted, the queue goes back only
to the first uncommitted word after a cleared halt, every burst starts at the
ring offset of its first word, the write index moves by whole records on done
pulses, and a symbol push is dropped exactly when its FIFO is full.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Job
     - Engine
     - What it runs
   * - ``dma_queues.sby``
     - abc bmc3
     - both queues sharing the DMA, bounded proof of 21 cycles
   * - ``dma_queues_meas.sby``
     - abc bmc3
     - the measurement queue alone, bounded proof of 24 cycles
   * - ``dma_queues_sym.sby``
     - abc bmc3
     - the symbol queue alone, bounded proof of 24 cycles
   * - ``dma_queues_reach.sby``
     - smtbmc, yices
     - cover of the commit of a record written again after an error response and a cleared halt, for each queue

The earliest commit of a replayed record falls in cycle 23 for both queues:
the first burst, its error response, the halt and its clear, four cycles of
burst preparation and the second write take that long. The bases were chosen
so that the first records do not cross 4 KB, because a split first record
needs a second burst and pushed the commit to cycle 25. The two single-queue
proofs therefore take in that commit, while the shared proof stops at 21
cycles. A run of both queues towards 27 cycles was stopped in its cycle 18
after two minutes, with every cycle taking about twice as long as the one
before, so what the two queues do to each other (grant order, B responses
routed to the right queue) is proved to 21 cycles only.

The symbol FIFO of the harness has no monitor records (``MON_SPAN`` is 2 and
the long-record inputs are held low), so the reservation is checked by the
DMA bench and the bound checker, not by the proofs.

``jnd_axil_chk`` checks the AXI4-Lite handshakes and the 520-cycle bound of
every request, leaving out the cycles that the master holds up.
``jnd_host_chk`` checks the unit register bus (one request at a time, an answer
within ``UNIT_RSP_MAX``, no request to an absent window or with a partial
write), the handoff port (request held until the decision, result codes, the
290-cycle bound, no refused shadow write in a load) and the context port (one
operation at a time, only after a grant, no host write or command to the
loading channel and no host command during a load), and that every access is
answered within 258 cycles of its start. For the two loop events it checks
that each counter adds every pulse two cycles later and stops at
``2^32 - 1``, and that the channel register and the status bit follow the
pulse. The bench turns the counter assertions off while it presets a count.
Both checkers run in the host bench and in every top-level case.

The bound checker ``jnd_dma_chk`` carries the FIFO occupancy, offer, fit and
index properties as concurrent assertions, which run in the DMA bench and in
every top-level case.
For monitor records it keeps its own reservation and asserts that long-record
entries arrive only at the symbol queue, one record at a time with exactly 26
entries (``a_span_first``, ``a_span_later``), that the reservation never
exceeds the free places (``a_reserve_room``), that every entry of an admitted
record enters the FIFO and no entry of a refused one does (``a_span_enter``),
and that ``dma_mon_drop`` follows exactly the refused records
(``a_span_drop``).
Its assertions ``a_write_position``, ``a_commit_position``, ``a_drop_full``
and ``a_ready_space`` (nothing lost or duplicated), ``a_take_in_order`` and
``a_read_in_order`` (order, with a replay from the first uncommitted word after
a cleared halt), ``a_burst_place`` and ``a_write_index`` (ring offsets), and
``a_commit_once`` and ``a_commit_read`` (one commit per record, after the good
B response of its last burst) mirror the proof, using the checker's own
counts of words accepted, sent, read and committed rather than tagged data.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Result
     - Value
   * - measurement set in memory, first word to write index, 200-cycle latency
     - 672 cycles (target 9,000)
   * - bursts outstanding at once
     - 8
   * - proof of both queues, 21 cycles
     - pass, 225 s (406 s with the machine loaded)
   * - proofs of each queue alone, 24 cycles, machine loaded
     - pass, 207 s each
   * - cover of the commit after a replay, both queues
     - reached in cycle 23, 122 s (249 s with the machine loaded)
   * - read offered into time-out writes, address to ``rvalid`` (``host_regs_e8_s1``)
     - 518 cycles (bound 520)
   * - handoff load to an idle channel, without host traffic (``host_regs_e8_s1``)
     - 108 cycles (bound 145)
   * - ``jnd_host`` synthesized alone, slow corner, 450 MHz (``make synth TOP=jnd_host``), four inputs
     - 7,948 cells, worst setup slack +382 ps, before layout
   * - the same with six inputs and the 12-bit ``MCODE_ADDR``
     - 8,781 cells, worst setup slack +203.8 ps at bit 11 of ``MCODE_ADDR``, before layout (the synthesis estimate of layout leaves 101 ps)
