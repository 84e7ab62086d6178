Code generator and code RAMs
============================

Each correlator engine has its own code generator (``jnd_code_gen``) that holds
the pilot and data codes of its eight slots, 16 code streams in all. All engines
share one pair of code RAMs (``jnd_code_ram``), which also serve the host and
the loop's sync engine.

Code generator
--------------

For every stream the generator keeps a five-chip window around the prompt
(prompt minus two to prompt plus two) with one valid bit per chip, shared by the
two codes of a slot. The newest chip of the window is the head, and the LFSR
registers and the memory-code words are always positioned at the head. The
prompt chip count and the head chip count are kept separately, so a code of two
chips, whose window spans three epochs, needs no special case.

The engine sends one operation per cycle, and a slot comes back no sooner than
eight cycles later. We process an operation in two stages:

* Stage 0 picks the slot and copies its state into stage 1 registers: the
  chip counts, the wrap flags of the head, the windows, the LFSR and
  short-cycle registers and the code definition.
* Stage 1 reads the memory-code bits that the head can reach (the two chips
  after the head in the current word, the first two chips of the next word and
  of the first word), computes both codes for an advance of up to two chips and
  writes the slot back. The outputs are registered at the end of stage 1, so
  they appear exactly two cycles after the operation.

Stage 1 works on the copies because selecting the slot's state there, in the
same cycle as the two LFSR steps and the write-back, did not meet 450 MHz. For
the same reason the head is not compared with the last chip in stage 1. Each
slot keeps two wrap flags (head on chip ``CODE_LEN - 1``, head on chip
``CODE_LEN - 2``), and stage 1 works out the flags of the new head from
compares of the old head with ``CODE_LEN - 3`` and ``CODE_LEN - 4``, which run
beside the LFSR steps.

Whether the head enters a new memory-code word is also decided in stage 1
without the new head. An advance of one enters the next word from chip 63 of
a word, an advance of two from chip 62 or 63, and a wrap enters word 0 unless
the head is already in it. The fetch of the following word is decided the same
way, from the old word index plus one. Comparing the new head's word with the
old one put the head adders in front of the word buffer flags (``mw_ptr``),
which missed the clock in the full-size build. The step size and the update
flag get stage 1 registers of their own for the same reason, because decoding
them from the prepare flag put that flag's fan-out over the slot state on the
same path.

Stage 0 reads the slot's state even when stage 1 is writing the same slot
back, and there is no bypass. Under the interface rules such an operation never
changes anything: an operation that updates a slot comes at least eight cycles
after the last one of that slot, and the only update that can precede an
operation of its slot by one cycle is a prepare, after which the slot is still
loading for that cycle. The checker asserts that no updating operation meets an
update of its slot (``a_no_stale_copy``), and the ``prep_meets_op`` test makes
the harmless case happen.

A load kills an operation of its slot in stage 0, so a copy is never older than
a load.

The generator is split into the slot pipeline (``jnd_code_gen``), the code
definitions and their decode at the load (``jnd_code_defs``), the two-chip
advance of one stream (``jnd_code_step``, one per code), the memory-code word
buffers with the secondary-code cache (``jnd_code_words``) and the fetch logic
(``jnd_code_fetch``).

The outputs describe the sample before the advance. For example, a slot at
prompt chip 100 that gets an advance of 2 returns the window of chips 98 to 102
with ``cg_chip`` = 100, and the next operation of that slot returns chips 100 to
104. ``cg_epoch`` is set when the advance passes the end of chip
``CODE_LEN - 1``. A two-chip advance from chip ``CODE_LEN - 1`` lands on chip 1.

LFSR codes
~~~~~~~~~~

Each register is stored right-aligned, with ``s[0]`` in bit 0. A step shifts the
register right by one and writes the feedback into bit ``N - 1``, selected by a
one-hot mask that is decoded once at the load. Taps and initial state are
masked to their ``N`` stages at the load, so bits at and above ``N`` never
matter. Two steps are chained in stage 1, and each step decides on its own
whether register A reloads (its short cycle is due or the epoch ends) and
whether register B reloads (the epoch ends). That is how truncation and the
short cycle land correctly at either step of a two-chip advance. The short-cycle
count gives the chips since register A last loaded and restarts at every epoch.

Memory codes
~~~~~~~~~~~~

A memory-code stream keeps three words: the first word of the code (word
``BASE``), which stays for the whole run, and two buffers that hold the current
and the next word and swap as the head enters a word. When the head enters word
``k`` of the epoch, we fetch word ``k + 1`` into the free buffer, unless ``k`` is
the last word of the epoch, whose successor is the first word. Entering the
first word again at the epoch end fetches word 1.

``BASE`` is bits 11:0 of ``A_TAPS``, and the RAM address of word ``k`` is
``BASE + k`` in 12 bits, so a code runs from word 4,095 on into word 0 without
any special case. For example an E6 code of 5,115 chips (80 words) at ``BASE``
4,056 reads words 4,056 to 4,095 and then 0 to 39. Bits 24:12 of ``A_TAPS``
are ignored for a memory code. The acquisition engine's replica
(``jnd_acq_code``) forms its addresses the same way.

We keep the first word because the last word of an epoch can be as short as one
chip. A two-chip advance can then cross from word ``k - 1`` through the one-chip
last word into chip 0 of the next epoch, and with only two buffers word
``BASE`` would have had no time to arrive. A code of at most 64 chips reads the
first word alone and never fetches after its start.

Loads and starts
~~~~~~~~~~~~~~~~

A load registers the code definition of a slot, and in the next cycle resets
the slot to chip 0 and raises its fetches: the first two words of each memory code and the
two words of each secondary code. When they have all landed, the generator
prepares the slot. It injects one internal operation, in a cycle with no engine
operation or in the cycle of an engine operation for that slot, which fills the
window with chips 0 to 2 and moves the head to chip 2. ``cg_ready`` then rises.

The engine starts the slot with ``cg_op_first`` on its first sample. Operations
for a slot that is loading, or that has not started since its load, are
answered with ``cg_out_valid`` but change nothing and return zero windows and
valid bits. A new load of a slot throws away whatever the slot held, so the
window of a new code never shows chips of the previous one.

Secondary codes
~~~~~~~~~~~~~~~

The two 64-bit words of each secondary entry are copied into a 128-chip cache
per stream at the load, and ``cg_sec_pilot`` and ``cg_sec_data`` read the cache
at the positions given with the operation.

Code RAMs
---------

The memory-code RAM holds 4,096 words of 64 bits and the secondary RAM 128 words
of 64 bits. Each sits behind ``jnd_ram_sp`` with a round-robin arbiter
(``jnd_code_ram_bank``). The memory-code arbiter serves the eight engines, the
host and the acquisition engine's replica (ten requesters), and the secondary
arbiter serves the engines, the host and the sync engine (also ten). Neither RAM
is reset.

The wrapper tiles the memory-code RAM from four ``fakeram7_2048x39`` macros, two
rows of two, and picks the row with a registered row select after the macros.
We register the read data once more after that multiplexer, because the macro's
218 ps clock-to-output, the row multiplexer and the wire to eight generators,
the host and the acquisition engine would otherwise share one cycle. The
memory-code RAM therefore answers one cycle later than the secondary RAM, which
keeps its single macro and its release 1.0 timing:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - RAM
     - Shape
     - Macros
     - Response after the grant
   * - memory code
     - 4,096 x 64
     - 4 x ``fakeram7_2048x39``
     - 3 cycles
   * - secondary
     - 128 x 64
     - 1 x ``fakeram7_128x64``
     - 2 cycles

A request is granted in the cycle it is seen and the RAM is accessed in the
next cycle. A held request waits at most nine cycles for its grant, one for each
other requester, and one cycle more if it was already held in the first cycle
after reset, when the bank grants nothing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Behaviour
   * - ``mc_req_*``, ``sc_req_*`` (engine)
     - Valid and ready. The generator drives them from registers and holds the
       payload until the grant. ``mc_req_addr`` is ``MCODE_ADDR_W`` (12) bits
       per engine.
   * - ``mc_req_tag``, ``sc_req_tag``
     - ``{slot, data code, kind}``. The kind is 1 for the next word of a memory
       code and 0 for the first word. For the secondary RAM it is the upper half
       of the entry.
   * - ``mc_rsp_valid``, ``sc_rsp_valid``
     - One bit per engine, three cycles (memory code) or two cycles (secondary)
       after its grant. Tag and data are shared.
   * - ``host_mc_*``, ``host_sc_*``
     - Valid and ready, with a 12-bit ``host_mc_addr``. Reads answer with
       ``rsp_valid`` three cycles (memory code) or two cycles (secondary)
       after the grant. Writes give no response.
   * - ``acq_mc_*``
     - As the engine ports, with a 12-bit address, answered three cycles after
       the grant.
   * - ``mc_host_write_event``
     - One pulse in the cycle after each granted host write to the memory-code
       RAM, which is the cycle of the write itself.

The generator's fetch logic tracks its grants for as many cycles as each RAM
takes (``MC_LATENCY`` 3 and ``SC_LATENCY`` 2 in ``jnd_code_fetch``), so a slot is
prepared only after its last word has landed. Nothing else in the generator
depends on the latency.

Fetch bounds
------------

Two bounds must hold with all 128 streams running memory codes at 2.0 chips per
sample and the host and acquisition ports requesting in every cycle. Both rest
on two grant bounds, each proved at small size (see Verification):

* The RAM grants an engine's held request within ten cycles, and the engine
  presents its next request in the cycle after a grant, so the ``n``-th grant
  of one engine after a cycle ``F`` comes no later than ``F + 10n``.
* Within an engine, next-word fetches of running slots go ahead of the start
  fetches of loading slots and are picked in round-robin order. A running
  stream's request therefore waits behind at most 15 grants of its engine's
  port (the request already waiting, then each other stream once) and is then
  granted next, as the 16th grant at the latest. It is 15 and not 16, because
  a start fetch in the request register belongs to a loading slot whose two
  streams are not running.

Running streams
~~~~~~~~~~~~~~~

A word lasts 64 chips, so a stream enters a new word at most once per 32
samples (256 cycles), and each stream has at most one fetch outstanding. When
the operation in stage 0 at cycle ``T`` moves the head into word ``k``, at its
chip 0 or 1, the fetch of word ``k + 1`` goes to the fetch logic at ``T + 2``
and its flag is set in ``T + 3``. The first operation that reads word
``k + 1`` is the one that moves the head past chip 63 of word ``k``, at least
32 operations later (stage 0 at ``T + 256``, stage 1 at ``T + 257``), because
the rate is below 2.0 chips per sample. So the response must come by
``T + 256``, which is 253 cycles after the flag.

With the bounds above the fetch is granted by ``T + 3 + 160 = T + 163`` and
answered by ``T + 166``, 90 cycles before it is needed. The host and the
acquisition engine take only their own turns however hard they drive their
ports, and they are already counted among the ten requesters.

Start preload
~~~~~~~~~~~~~

A load raises at most four memory-code fetches (the first two words of each
memory code) and four secondary fetches per slot. The generator reports ready
once they have all landed and it has prepared the slot, and the engine may
start the slot only then.

Take a start among running streams, as in the interface specification: the
slot is loaded in cycle ``L`` of a sample in which the other seven slots of its
engine (14 streams) and the 112 streams of the other engines enter new words.
The load's flags are set in ``L + 2``. In the worst case its engine's port
serves the 14 running next-word fetches (one of them may already be waiting in
the request register) and then the four start fetches, which is 18 grants, the
last by ``L + 2 + 180 = L + 182``. Its response lands by ``L + 185``, the slot is
idle in the next cycle, and the prepare follows within eight cycles (an idle
cycle or the slot's own operation) and one more of pipeline, so the slot is
ready by ``L + 195``. The secondary fetches need four grants of the secondary
RAM, answered by ``L + 44``. The
next wave of next-word fetches comes 256 cycles after the first, after the
start fetches have all been granted.

In general an engine with ``k`` slots loading and ``8 - k`` running asks for
``4k`` start fetches, and within the 512-cycle lead each running stream raises
at most two next-word fetches. That is at most ``1 + 4k + 4(8 - k) = 33``
grants, so every slot is ready within 2 + 330 + 3 + 10 = 345 cycles of its
load. Eight slots loaded together queue 32 secondary fetches, answered within
324 cycles.

The start lead of 64 samples (512 cycles) therefore stays as it is. The engine
checks a start in sample ``m`` and loads the generator when the latch of sample
``m + 1`` applies it, which leaves about 63 samples (some 500 cycles) between
the load and the slot's first operation, against the 195 cycles needed (345 in
the general case).

The bound checker asserts that no running stream ever takes a chip from a next
word that has not arrived (``a_no_late_word``), that a next-word fetch lands
within one word time (``a_next_within_word_time``), that at most 15 grants of
the port go ahead of it (``a_next_grants_ahead``), that a slot is ready within
the lead after its load (``a_load_within_lead``) and that a start finds no
fetch of its slot outstanding (``a_start_has_words``). It reports the worst wait
from a fetch flag to its word, the worst load to ready, and the least margin
from ready to start and from load to start, and the most grants that went
ahead of a next-word fetch.

Decisions
---------

These rules complete the interface specification for values it leaves open.

* ``CODE_LEN`` of 0 or 1 acts as 2.
* A stage count ``N_A`` or ``N_B`` of 0 or above 25 acts as 25.
* ``TAPS`` and ``INIT`` bits at and above the stage count are ignored.
* ``cg_op_first`` is only allowed on a slot that is ready and has not started
  since its load, and it starts the slot at chip 0 as prepared. Restarting a
  running slot at chip 0 needs a new load.
* ``cg_ready`` stays low after reset until the slot's first load.
* Window chips that are not valid read 0. The engine must still use the valid
  bits, because chip 0 correlates as +1.
* An advance of 3 acts as 2 (the checker flags it).
* The code RAMs grant nothing in reset, and their first grant can come in the
  second cycle after it.
* For a memory code, bits 24:12 of ``A_TAPS`` are ignored.
* The memory-code RAM's read data register loads on reads only, so
  ``mc_rsp_data`` holds the last word read, as a macro would.

Verification
------------

The bench in ``dv/bench/codegen`` drives eight generators and the code RAMs from
a script, the way the engines would, and logs every window. A Python reference
written from the interface specification computes the expected windows, valid
bits, prompt chips, epoch flags and secondary chips, with memory-code words at
``(BASE + floor(c/64)) mod 4096``. galois runs Berlekamp-Massey on the prompt
chips that the RTL produced. The bench fills all 4,096 memory-code words with
random data, and its host, acquisition and sync ports check every read they
make, three cycles after the grant on the memory-code RAM and two on the
secondary RAM.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Test
     - What it checks
     - Result (seed 1)
   * - ``lfsr_galois``
     - E5b pair over a 10,230-chip epoch (recurrence of order 28, factors
       x^14+x^13+x^11+x^4+1 and x^14+x^12+x^9+x^8+x^5+x^2+1), a pair of
       primitive degree-25 polynomials (order 50), and 13-stage registers with
       an 8,190-chip short cycle as in GPS L5
     - pass
   * - ``trunc_two_chip``
     - 32 slots with short LFSR and memory codes at random rates. Epoch ends and
       short cycles at both steps of a two-chip advance, thousands of each.
     - pass (seeds 1 and 2)
   * - ``mc_streams``
     - 128 memory-code streams at 2.0 chips per sample, all crossing words in
       the same samples, some from ``BASE`` 4,072 so that they wrap at the end
       of the RAM, with the host ports, the acquisition port and the sync port
       busy
     - pass, worst wait 136 cycles
   * - ``e6_wrap``
     - 64 slots with E6-like pilot and data memory codes (5,115 chips, 80
       words, a 100-chip secondary on the pilot), both placed so that they run
       past word 4,095 into word 0 (among them ``BASE`` 4,056, 4,095 and
       4,017, whose last word is word 0). 56 slots run at 2.0 chips per sample
       over two epochs, eight at the E6 rate from bases in the last seven
       words. ``A_TAPS`` bits 24:12 carry random values, which must be ignored.
     - pass, every pilot and data code wrapped, worst wait 139 cycles
   * - ``start_preload``
     - The start-preload worst case: 63 slots at 2.0 chips per sample, started
       in one sample so that all 126 streams enter a new word in the same
       samples. In one of those samples the idle last slot of engine 0 is
       loaded, after its seven neighbours have raised their fetches, and it is
       started exactly 512 cycles after the load. Host, acquisition and sync
       ports busy.
     - pass, 126 streams crossing, ready 170 cycles after the load (342 before
       its start), worst wait 156 cycles, 15 grants ahead of a next-word fetch
       (the proved bound)
   * - ``mc_reload_storm``
     - One running slot per engine at 2.0 chips per sample while the other
       seven are loaded again every 250 to 252 cycles
     - pass, worst wait 33 cycles
   * - ``reload_running``
     - Slots running memory codes are loaded with a new code in the cycle of
       their own operation, so that the last operation of the old code raises
       a fetch as the load lands (31 such cases at seed 1)
     - pass, worst wait 143 cycles
   * - ``load_storm``
     - 16 rounds in which all 64 slots are loaded in random order and spacing,
       started after the lead and checked over their first 40 operations
     - pass, worst load to ready 322 cycles
   * - ``start_reload``
     - Taps before chip 0 read invalid, and slots reloaded with a new code
       (LFSR and memory in every order, reloads while fetching). One run
       starts the generators from a random state.
     - pass
   * - ``prep_meets_op``
     - 12 rounds of loads with idle operations on random cycles, so that an
       operation lands on its slot in the cycle after the prepare (41 such
       cases at seed 1), then every slot started and checked
     - pass
   * - ``reset_traffic``
     - Reset during running codes and host traffic, host writes from the first
       cycle after it, then fresh starts
     - pass
   * - ``code_reset``
     - RAMs and a generator held in reset under requests, then a host write
       and read in each of the two macro rows (words 517 and 3,589)
     - pass

The worst next-word wait is counted from the cycle in which the fetch reaches
the fetch logic to its response, so by the bound above it can be at most 164
cycles, and it must stay below 254 for the word to be in time. The worst load
to ready, 331 cycles, is that of ``mc_reload_storm``, where seven slots of an
engine are loaded together.

Two SymbiYosys proofs in ``dv/formal`` carry the grant bounds that the fetch
bounds rest on. Both are unbounded proofs by PDR, and each property also runs
as a concurrent assertion in the bound checkers (``jnd_code_ram_chk`` and
``a_next_grants_ahead`` of ``jnd_code_gen_chk``).

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - Proof
     - What it proves
     - Result
   * - ``code_ram_grant``
     - ``jnd_code_ram_bank`` at four requesters, depth 4 and with the response
       register, requesters free but holding their payload until the grant:
       one grant a cycle and only to a requester, no idle cycle with a request
       waiting, a held request waits at most three cycles (four when it was
       held as the bank left reset), and every read answers exactly three
       cycles after its grant with its tag and the last word written
     - pass, about 1 s
   * - ``code_fetch_next``
     - ``jnd_code_fetch`` at full size (16 streams) with loads, next-word
       requests, the RAM's ready and the slots' loading flags free (a flag
       drops only when its slot has nothing outstanding): a running stream's
       next-word request waits for at most 15 grants of the port and is the
       next request granted once it leaves its flag
     - pass, about 30 s

Both proofs fail when their bound is lowered by one, and ``code_fetch_next``
fails when the next-word fetches of running slots lose their priority. The
response-data part of ``code_ram_grant`` holds the RAM at a depth that stays in
flops, so the macro rows and their multiplexer are covered by simulation only
(``code_reset`` and every bench test, which read all 4,096 words).

All tests also pass under Verilator at seed 1. Line and branch coverage was not
measured. The outcome of a host write that meets an engine fetch of the same
word is not tested with changing data, because the bench rewrites every word
with its own value.

Synthesized alone for the slow corner with the block's port budgets, the code
RAMs (``make synth TOP=jnd_code_ram``) have 1,391 cells, 311 of them flops,
and five RAM macros (four ``fakeram7_2048x39`` and one ``fakeram7_128x64``),
with 181 ps of setup slack (201 ps by the estimate with layout loads). The
worst paths run from the engines' request valids to the host's ready through
the round-robin pick, as before, and the read data register after the row
multiplexer is not among the 100 worst endpoints. One generator (``make synth
TOP=jnd_code_gen``) has 42,292 cells, of which 11,741 are flops, and 248 ps of
setup slack (66 ps by the estimate with layout loads), its worst paths being
the window write-back from the slot number in stage 1. All figures are
estimates before layout.
