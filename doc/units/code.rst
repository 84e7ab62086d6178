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

The memory-code RAM (1,024 x 64) and the secondary RAM (128 x 64) each sit
behind ``jnd_ram_sp`` with a round-robin arbiter. The memory-code arbiter serves
the engines, the host and the acquisition engine's replica, and the secondary
arbiter serves the engines, the host and the sync engine. A request is granted in the cycle it is seen, the RAM is
accessed in the next cycle, and the response comes two cycles after the grant.
Neither RAM is reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Behaviour
   * - ``mc_req_*``, ``sc_req_*`` (engine)
     - Valid and ready. The generator drives them from registers and holds the
       payload until the grant.
   * - ``mc_req_tag``, ``sc_req_tag``
     - ``{slot, data code, kind}``. The kind is 1 for the next word of a memory
       code and 0 for the first word. For the secondary RAM it is the upper half
       of the entry.
   * - ``mc_rsp_valid``, ``sc_rsp_valid``
     - One bit per engine, two cycles after its grant. Tag and data are shared.
   * - ``host_mc_*``, ``host_sc_*``
     - Valid and ready. Reads answer with ``rsp_valid`` two cycles after the
       grant. Writes give no response.
   * - ``mc_host_write_event``
     - One pulse in the cycle after each granted host write to the memory-code
       RAM, which is the cycle of the write itself.

Fetch bound
-----------

The requirement is that no memory-code word is late with all 128 streams
running at 2.0 chips per sample (DR-9). A word lasts 64 chips, so a stream
enters a new word at most once per 32 samples, which is 256 cycles.

When the head enters word ``k`` at its chip 0 or 1, word ``k + 1`` is first
needed by the operation that moves the head past chip 63 of word ``k``. At
fewer than two chips per sample that operation comes at least 32 operations
later, 256 cycles after the one that raised the fetch. The fetch flag is set
three cycles after that operation (the request is registered once on its way
to the flags), so the word must land within 252 cycles of the flag.

On the RAM side, the memory-code arbiter has ten requesters, so a held request
is granted within ten cycles. Within an engine, next-word fetches of running
slots go ahead of the start fetches of loading slots, and each stream has at
most one fetch outstanding. In the worst case all 16 streams of an engine raise
their fetches together, behind one start fetch already waiting in the request
register. The last of them is then granted within 17 x 10 = 170 cycles, and its
word lands within 173 cycles of its flag, which leaves 79 cycles in hand. The
host and the acquisition engine cannot take more than their own turns, however
hard they drive their ports.

Starts use the same argument. A load raises at most four fetches per RAM, so
eight slots loaded together queue 32 fetches per engine. On the secondary RAM,
with ten requesters, they are served within 33 x 10 = 330 cycles, and the slot
is prepared within a further 12 cycles, well inside the 64-sample start lead
(512 cycles).

The bound checker asserts that no chip is ever taken from a next word that has
not arrived, and reports the worst wait from a fetch flag to its word, and from
a load to ``cg_ready``.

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

Verification
------------

The bench in ``dv/bench/codegen`` drives eight generators and the code RAMs from
a script, the way the engines would, and logs every window. A Python reference
written from the interface specification computes the expected windows, valid
bits, prompt chips, epoch flags and secondary chips. galois runs Berlekamp-Massey
on the prompt chips that the RTL produced.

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
     - pass
   * - ``mc_streams``
     - 128 memory-code streams at 2.0 chips per sample, all crossing words in
       the same samples, with the host ports, the acquisition port and the
       sync port busy
     - pass, worst wait 135 cycles
   * - ``mc_reload_storm``
     - One running slot per engine at 2.0 chips per sample while the other
       seven are loaded again every 250 to 252 cycles
     - pass, worst wait 32 cycles
   * - ``reload_running``
     - Slots running memory codes are loaded with a new code in the cycle of
       their own operation, so that the last operation of the old code raises
       a fetch as the load lands (24 such cases at seed 1)
     - pass, worst wait 146 cycles
   * - ``load_storm``
     - 16 rounds in which all 64 slots are loaded in random order and spacing,
       started after the lead and checked over their first 40 operations
     - pass, worst load to ready 317 cycles
   * - ``start_reload``
     - Taps before chip 0 read invalid, and slots reloaded with a new code
       (LFSR and memory in every order, reloads while fetching). One run
       starts the generators from a random state.
     - pass
   * - ``prep_meets_op``
     - 12 rounds of loads with idle operations on random cycles, so that an
       operation lands on its slot in the cycle after the prepare (40 such
       cases at seed 1), then every slot started and checked
     - pass
   * - ``reset_traffic``
     - Reset during running codes and host traffic, host writes from the first
       cycle after it, then fresh starts
     - pass

All tests also pass under Verilator at seed 1. Line and branch coverage was not
measured, and no formal proof of the arbiter or the fetch bound was written.
The outcome of a host write that meets an engine fetch of the same word is not
tested with changing data, because the bench rewrites every word with its own
value.

Synthesized alone for the slow corner with the block's port budgets
(``make synth TOP=jnd_code_gen``), one generator has 42,244 cells, of which
11,669 are flops, and meets the 450 MHz clock with 220 ps of setup slack after
area recovery (the synthesis estimate for a build for speed is about 1.15 ns).
The worst paths are the window write-back from the slot number in stage 1. The
word buffer flags (``mw_ptr``) have 1,215 ps, against 388 ps before their
entry decision was taken from the old head. In ``make synth
TOP=jnd_corr_engine`` they have 1,358 ps (420 ps before), and no path runs
from the prepare flag to them any more. The code RAMs (``make synth
TOP=jnd_code_ram``) have 1,281 cells, five of them RAM macros, and 214 ps of
setup slack. All figures are estimates before layout, and the full-size build
was not synthesized again after the change.
