Design review
=============

The plan was reviewed before design work against the requirements and the plan
alone. Concrete cases were worked through it, and only faults that could be
shown were reported. A second reading of the plan
against the requirements added DR-14 to DR-18, and a reading of the finished
RTL added DR-19 to DR-25. The double-delta code discriminator changed the
loop's architecture, so its section of the plan was reviewed the same way
before its RTL was written, which added DR-26 to DR-30. The section of the
plan on two more inputs, for E6 and L2, was reviewed the same way before its
RTL was written. Its findings on the memory-code RAM and on CI time are DR-33
and DR-34 below. Its two findings on L2C codes (a 2 ms epoch with codes of
several epochs, and commits at a named epoch) will be DR-31 and DR-32 when the
L2C codes are built, which they are not in this tree. Each row gives the failing case,
its severity, the fix now in the specification, and the test or run that covers
it. Test names are those of ``dv/tests.list``, and a row whose test does not
exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 28 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A commit copied the whole context over loop-owned fields. A locked 20 ms channel given a new tap spacing got its start rates, 1 ms integration and wipe-off back, and lost lock.
     - high
     - Host-owned and loop-owned fields. A plain commit copies only the committable host part, and only start, stop and restart change the generation.
     - ``engine_commit_pending_dump`` (engine bench), ``top_commit_locked`` on channels in phase lock, and ``top_commit_locked_long`` on a channel in the locked long-integration stage.
   * - DR-2
     - Loop state lived in an unreset RAM, so a channel restarted on another satellite inherited the old ladder state, histories and previous prompt.
     - high
     - 64 valid flops cleared by reset and by the first-dump flag, and pull-in defaults seeded from the dump.
     - ``top_reset_restart``, ``top_track_random_init``
   * - DR-3
     - Loop status in a measurement record depended on the cycle it was gathered, which a sample-based model cannot follow.
     - medium
     - The status word travels with the update, is applied at dump + 84 samples and captured on the epoch sample. The time mark is latched on the epoch sample.
     - ``top_epoch_64_dump``, ``top_dump_nco``
   * - DR-4
     - The data prompt shared the pilot's long integration, so a 20 ms E5b channel summed five 4 ms symbols.
     - high
     - The data prompt has its own integration and posts data-only dumps.
     - ``engine_pilot_in_data`` (engine bench), ``loop_cases``, ``top_symbols_warm`` (four-epoch pilot and two-epoch data integration), and ``top_symbols_e5b`` and ``top_symbols_l5``, which keep the E5b and L5 ratios of 20 pilot epochs to 4 and 10 data epochs on 255-chip codes.
   * - DR-5
     - An armed channel counted as idle, so a second handoff or a host start overwrote it.
     - medium
     - Idle, armed and active states. Armed is busy, and host shadow writes during a handoff load answer SLVERR.
     - ``engine_start_lead``, ``top_channel_commands`` for the host side. At the acquisition unit, ``acq_unit_regs`` checks that a busy or refused target is reported in the record, and ``top_acq_dr5`` hands off through the host to an idle, an armed and an active channel and inside the lead, with host commands to the armed channel answered SLVERR. ``top_ho_host_access`` makes shadow writes, commands and reads to a channel while a handoff loads it.
   * - DR-6
     - Strobe phases changed at every reset without trace.
     - medium
     - Phases are measured, reported in a register and every measurement header, and a change raises an event.
     - ``top_strobe_phase_reset``
   * - DR-7
     - A start had no chips before chip 0 and no memory-code preload, so early taps used the previous occupant's chips.
     - low
     - Taps before chip 0 read zero, and a start needs a lead (now 64 samples) for the preloads.
     - ``codegen_start_reload``, ``engine_new_prn``, ``engine_start_lead``, ``top_channel_commands``
   * - DR-8
     - Sync and lock could not be reached at the top level in CI time.
     - high
     - Sync corner cases on the loop bench with back-to-back dumps, short codes or warm starts at the top level.
     - ``loop_sync`` (4-, 20-, 100- and 128-chip codes, bit sync and a 128-chip wrap during bit sync), ``top_sec128_sync`` (sync and bit sync reached by the loop at the top level over a 128-chip secondary code), ``top_symbols_e5b`` and ``top_symbols_l5`` (warm starts), and the run times in ``doc/verification.rst``
   * - DR-9
     - The code-RAM arbiter was oversubscribed at 2 chips per sample.
     - medium
     - Separate secondary-code RAM, 64-bit words with current and next buffered, and the wait bound stated against the word time.
     - ``codegen_mc_streams`` with the no-late-word assertion, ``top_mcode_128``
   * - DR-10
     - One N-word buffer could not give the second peak of an early winning cell.
     - medium
     - Per-cell peak and a rerun of the winning cell.
     - ``acq_unit_search`` (the winner is the second cell of fourteen, and its peak and second peak match NumPy within 0.5 dB) and ``top_acq_dr10`` (an 8k search whose winner is the first cell, with a second peak well below the last cell's peak).
   * - DR-11
     - The jitter test's own sampling error was about 8% of a 15% window.
     - medium
     - A fixed seed set chosen before the first run, 2,000 updates each, dumps computed in lockstep from the RTL's rates.
     - ``loop_jitter``
   * - DR-12
     - The code-FFT cache stayed valid after the memory-code RAM was rewritten.
     - low
     - Any host write to the memory-code RAM invalidates the cache.
     - ``acq_unit_cache`` (a code-RAM write between two requests for one memory code forces a new transform, whose surface matches the new code) and ``top_acq_dr12`` (the same through the host, then a cache hit, then a transform after the cache is emptied).
   * - DR-13
     - A channel that never dumps could never be reprogrammed.
     - low
     - A stop takes effect on the next sample.
     - ``engine_stop_zero_rate``, ``top_channel_commands``
   * - DR-14
     - A warm start at secondary position 3 of 100 with 20-epoch integrations dumps at 23, 43 and so on, never on a secondary boundary. A stage change that waits for such a boundary never comes, and the data sums straddle symbols.
     - high
     - An integration also ends when its code's secondary position returns to 0, so the first ones are shortened and the rest align. Stage and wipe changes apply at the next pilot dump, whatever the position.
     - ``engine_warm_sec3``, loss of lock in ``loop_cases``, and ``top_symbols_e5b``, whose warm starts at secondary positions 88 and 53 of 100 with 20-epoch integrations shorten the first ones
   * - DR-15
     - A 32,768-point acquisition of L5-I whose snapshot starts halfway through secondary chip 5 has a reversal in the middle of every segment. The true peak cancels and side peaks about 740 Hz away pass the test.
     - high
     - Each segment spans two primary periods with the replica zero-padded over the second, only one period of lags is searched, and segments step by one period.
     - ``top_acq_dr15_32k`` (L5-I with its 10-chip secondary code and the snapshot starting halfway through secondary chip 5: the true Doppler and lag are found, while one-period segments on the same points pick another cell, 9.1 dB lower in the model, as the case's check printed in the ``make figures`` run of this tree).
   * - DR-16
     - A two-quadrant PLL that locked at 180 degrees reads about plus or minus pi after wipe-on, and the loop is kicked half a cycle as integration lengthens.
     - high
     - Sync returns the correlation polarity with the offset. The engine applies it to the wiped codes from the wipe-on dump, and the status word reports it.
     - ``loop_cases`` (a 180-degree lock gives polarity 1 and no phase step at wipe-on)
   * - DR-17
     - A 10 ms pilot integration with 20 ms data symbols gave a full dump halfway through each symbol, so software received two half symbols.
     - medium
     - Separate pilot-done and data-done flags, and a data-full flag. Only completed accumulators restart, and a symbol needs data-done with data-full.
     - ``engine_pilot_in_data``, ``loop_cases``
   * - DR-18
     - A commit 1 ms into a 20 ms pilot integration applied at the 4 ms data-only dump, so the next pilot dump mixed two configurations.
     - high
     - Commits apply only at pilot dumps, which restart all seven accumulators, and the first-dump flag goes to the first pilot dump.
     - ``engine_commit_in_data``
   * - DR-19
     - The spectrum product was shifted by a fixed amount per size and clipped to a 12-bit inverse FFT input. A code of two chips, whose line spectrum gives the largest products, came out with its peak 12.9 dB below the model's, and the second peak of an 8k search sat 0.35 dB from NumPy.
     - high
     - The product is exact, rounded by 8 bits at every size and saturated to 20 bits, and the inverse FFT keeps 29 bits. The twiddle multipliers and butterflies were pipelined to hold the clock.
     - ``acq_unit_two_chips``, ``acq_unit_strong_sizes`` (every size from 4,096 to 32,768), ``top_acq_two_chips``, ``top_acq_dr10``, and the ``fft_*`` bench with the engine's own product as inverse input
   * - DR-20
     - An abort written in the two cycles in which the control pops and reads a request was ignored, so that request ran to its record.
     - medium
     - The abort is held until the control can act on it. The specification gives the record for every cycle of the abort counted from the pop, and a request aborted before it starts carries stamp 0.
     - ``acq_unit_abort_sweep`` (every cycle from one before the pop to past the first snapshot sample), ``top_acq_abort_on_pop``
   * - DR-21
     - A handoff template could be rewritten while a request that names it waited in the FIFO, so a channel started from words that the request never saw.
     - medium
     - A write to a template named by a waiting or running request with ``HO_EN`` answers SLVERR and changes nothing until that request's record is pushed.
     - ``acq_unit_template_guard``, ``acq_unit_templates``, ``top_acq_template_rewrite``
   * - DR-22
     - A monitor record spans 26 symbol-queue entries, and an entry that met a full symbol FIFO was dropped on its own, so memory could hold a record with holes.
     - medium
     - A record is admitted only with room for all 26 entries, counting places already reserved, and holds the rest as a reservation. A record that does not fit is dropped whole and counted in ``DROP_COUNT`` and ``MON_DROP_COUNT``.
     - ``top_symbol_fifo_stalls`` (the FIFO filled by memory stalls alone), ``codeless_record_drops``, and the DMA bench with a full FIFO before every entry position
   * - DR-23
     - The blanker's floor estimate resets to 0, so an enabled blanker zeroed every sample for at least 8,192 samples unless software trained it first.
     - medium
     - A ``BLANK_CTRL`` write that sets ``EN`` from clear starts a training period of ``4 * 2^k`` samples in which nothing is blanked and the floor is learned.
     - ``front_blanker_enable_trains``, ``top_blanker_enable_untrained``
   * - DR-24
     - The queue proof stopped at depth 21, while the commit of a record written again after an error response comes in cycle 25, so that commit was checked by simulation alone.
     - low
     - The harness rings start where the first record no longer crosses 4 KB, so the commit comes in cycle 23. Each queue alone is proved to 24 cycles, a cover shows both commits reached, and the two queues together stay proved to 21.
     - ``make formal`` (``dma_queues_meas``, ``dma_queues_sym``, ``dma_queues_reach``, ``dma_queues``)
   * - DR-25
     - With symbol and monitor entries waiting, acquisition bursts went out in the cycles in which the symbol queue was preparing its next burst, against the stated priority.
     - medium
     - A queue that prepares a burst with data waiting holds the lower queues off, as the AXI4 master section now states.
     - ``top_acq_priority_symbols``
   * - DR-26
     - The double-delta slope cannot come from the spacing alone. Through a main-lobe front-end filter with taps at 3/64 and 6/64 chip the quadratic part of the rounded peak cancels, and the slope is two orders of magnitude below a triangle-peak formula, so gains set from that formula leave the DLL almost open.
     - high
     - The model derives slope, linear range and envelope from the filtered peak at the programmed offsets. The loop arithmetic states the testbench's filter and the smallest usable spacing (12/64 chip inner, 24/64 outer), and every profile carries gains for each discriminator.
     - ``loop_dd_bandwidth`` (closed-loop DLL bandwidth on double-delta against the profile's design value), ``model_selftest`` (``test_multipath.py``: the filtered peak against a rendered and correlated code)
   * - DR-27
     - Double-delta has no slope beyond its linear range. A 32,768-point handoff leaves up to 0.156 chip of error, and a loss of lock or a switch from a biased profile can do the same, so the PLL locks while the code holds a bias with nothing in the status.
     - high
     - The ladder chooses the discriminator: early-minus-late in pull-in, phase lock and a programmed number of locked updates, double-delta only while the code-lock test holds, and a fall-back event when it stops. The choice is in status bit 7 and the debug window.
     - ``top_dd_handoff``, ``top_dd_lock_loss``, ``top_dd_biased_switch``, ``top_dd_profile_rewrite``, ``loop_dd_rand``
   * - DR-28
     - The outer vectors can only enter the CORDIC in cycles 6 and 7, and the longer numerator needs more stages. Delaying only the double-delta issues makes two updates meet at the filter, the update port and the one-port state RAM, and a delay of four cycles puts the state write on a later issue's read cycle.
     - medium
     - Every issue gets the same eight added cycles, so updates leave exactly 100 cycles after their issue and the state write stays on frame phase 4. Early-minus-late updates stay bit-identical.
     - ``loop_dd_mixed`` (double-delta and early-minus-late issues back to back, every update bit-exact and 100 cycles after its issue), the checker's ``a_update_exact``, ``top_dump_nco_dd`` in ``make figures``
   * - DR-29
     - The divider needs ``|num| <= den``. With the outer taps on the prompt and a large pull-in error, or with random dumps, a sum of the inner magnitudes alone is smaller than the double-delta numerator, so the quotient is wrong instead of saturating.
     - medium
     - The denominator ``2(|E1| + |L1|) + |E2| + |L2|`` bounds the numerator for every input, on quarter magnitudes so that it fits in 32 bits.
     - ``loop_dd_rand`` (random dumps bit-exact against the model, with cover points on a zero denominator and on a numerator equal to it), the checker's ``a_divider_input`` and ``a_dd_ratio_bound``
   * - DR-30
     - A closed-loop multipath sweep cannot run at the top level in CI, because one E5b epoch is 450,000 cycles and a DLL needs hundreds of epochs to settle.
     - medium
     - The envelope is checked closed loop on the loop bench with model dumps computed in lockstep from the RTL's rates. The top level runs one reflection per mode on a 1,023-chip code with a warm start, and the full sweep runs in ``make figures``.
     - ``loop_dd_envelope``, ``top_dd_multipath``, ``loop_dd_envelope_sweep`` in ``make figures``, and the CI time in the test plan
   * - DR-33
     - The 16-sample start lead of the plan does not cover a start's preload once the memory-code RAM has 4,096 words. With 126 streams raising fetches on one sample, a start armed at the lead is served last, and the two 2,048-word banks add read latency, so its first word arrives after its first sample and the first dump is wrong.
     - high
     - The lead has been 64 samples since release 1.0, because 64 channels started together must all fetch their first words. The interface specification states both fetch bounds at the new read latency (a running stream's next word, and a start's preload at ``START_LEAD`` with 126 other streams fetching), and the lead stays 64 samples. A start inside the lead stays refused.
     - ``top_start_lead_126`` (a start at exactly ``START_LEAD`` while 126 streams cross words on the same sample, first dump bit-exact, and a start one sample inside the lead refused), the code generator bench's fetch-bound cases and checker assertions (``doc/units/code.rst``), and ``codegen_mc_streams`` in ``make figures``
   * - DR-34
     - CI would grow past its aim. It takes 31 to 40 minutes against an aim of 30, and the feature adds a fifth build and cases as long as the DME case (sync through a 100-chip secondary code is millions of cycles at the top level).
     - lesser
     - The four-input build gets lint, elaboration and one short case. Sync through the 100-chip secondary code runs on the loop bench, and the top-level E6 case tracks a few epochs. The run still grew from 1,131 s to 1,531 s on one machine, because every released top-level case now simulates six front-end chains, so the finding is open.
     - ``.ci/run`` time before and after the feature in the test plan, ``top_four_input``, ``loop_e6_sync``, ``top_e6_mcode_wrap``
