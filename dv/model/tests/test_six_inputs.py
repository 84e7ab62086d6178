"""Six inputs and the four-input build: selects, refusals, windows, header phases and the 4,096-word RAM."""

import os

import numpy as np
import pytest

from jndmodel import acq, acqrun, codeless, context, defs, engine, regs, top
from jndmodel.cases import Case
from jndmodel.codes import CodeDef, CodeMemory, memory_code
from jndmodel.cond import CondSamples
from jndmodel.hostreads import ReadModel
from jndmodel.meas import header_words

PHASES = [0, 5, 2, 7, 3, 6]


def write_case(directory, log, num_inputs=6, samples=3000, phases=PHASES):
    case = Case("six_inputs", samples=samples)
    case.params.update({f"phase{k}": phase for k, phase in enumerate(phases)})
    case.params["num_inputs"] = num_inputs
    case.write(directory)
    with open(os.path.join(directory, "host_log.txt"), "w") as handle:
        handle.write("\n".join(log) + "\n")


def access(cmd, addr, data, resp, sample, strb=None):
    line = f"{cmd} {addr:04x} {data & 0xFFFFFFFF:08x} {resp} {8 * sample + 3} {sample}"
    return line + (f" {strb:x}" if strb is not None else "")


def epoch_log():
    return [
        access("W", regs.queue(0, regs.Q_RING_BASE), 0x10000, "OKAY", 1),
        access("W", regs.queue(0, regs.Q_RING_SIZE), 0x10000, "OKAY", 2),
        access("W", regs.queue(0, regs.Q_CTRL), 1, "OKAY", 3),
        access("W", regs.REG_EPOCH_START_LO, 400, "OKAY", 5),
        access("W", regs.REG_EPOCH_PERIOD, 4096, "OKAY", 6),
        access("W", regs.REG_EPOCH_CTRL, 1, "OKAY", 7),
    ]


def random_samples(count, seed):
    rng = np.random.default_rng(seed)
    shape = (defs.MAX_INPUTS, count)
    return CondSamples(rng.integers(-32, 32, shape), rng.integers(-32, 32, shape), np.zeros(shape, dtype=bool))


def short_code():
    return CodeDef(code_len=255, a_taps=0x8E, a_init=0x3, a_stages=8, b_taps=0, b_init=0, b_stages=1)


def channel_words(fe_input, start_sample=300, profile=1):
    return context.make_words(short_code(), cfg=defs.cfg_input_bits(fe_input) | (profile << defs.CFG_PROFILE_LSB),
                              code_rate=1 << 30, start_sample=start_sample)


# Header phases
def test_header_places_inputs_4_and_5_below_inputs_0_to_3():
    word0 = header_words(0, 100, [1, 2, 3, 4, 5, 6], False, 0)[0]
    assert [(word0 >> (16 + 3 * k)) & 7 for k in range(4)] == [1, 2, 3, 4]
    assert (word0 >> 8) & 7 == 5 and (word0 >> 11) & 7 == 6
    assert word0 & 0xFF == defs.REC_TYPE_MEAS and (word0 >> 14) & 3 == 0


@pytest.mark.parametrize("num_inputs", [6, 4])
def test_replay_header_carries_the_phases_of_the_build(tmp_path, num_inputs):
    write_case(str(tmp_path), epoch_log(), num_inputs)
    expected = top.replay(str(tmp_path))
    assert expected.num_inputs == num_inputs
    header = expected.segments[0].record_sets[0].words()[0]
    seen = [(header >> defs.header_phase_lsb(k)) & 7 for k in range(6)]
    assert seen == PHASES[:num_inputs] + [0] * (6 - num_inputs)
    assert not expected.segments[0].problems


def test_a_case_without_files_for_inputs_4_and_5_has_them_silent(tmp_path):
    write_case(str(tmp_path), epoch_log())
    for k in (4, 5):
        os.remove(os.path.join(str(tmp_path), f"fe{k}.txt"))
    header = top.replay(str(tmp_path)).segments[0].record_sets[0].words()[0]
    assert (header >> 8) & 0x3F == 0


def test_num_inputs_other_than_4_or_6_is_refused(tmp_path):
    write_case(str(tmp_path), epoch_log(), num_inputs=5)
    with pytest.raises(ValueError):
        top.replay(str(tmp_path))


# Chains of inputs 4 and 5
def test_conditioning_blanker_and_notch_writes_reach_inputs_4_and_5():
    host = top.HostState()
    writes = [
        (regs.cond(4, regs.COND_CTRL), 0x31),
        (regs.cond(5, regs.COND_NCO_RATE), 0x1234_5678),
        (regs.BLANKER_WINDOW + 0x80 + regs.BLANK_CTRL, 0x0101),
        (regs.NOTCH_WINDOW + 0xA0 + regs.NOTCH0_CTRL, 0x0E61),
        (regs.NOTCH_WINDOW + 0xA0 + regs.NOTCH1_FREQ, 0x4000),
    ]
    for number, (addr, data) in enumerate(writes):
        host.apply(top.Access("W", addr, data, "OKAY", 80 * number, 10 * number))
    assert host.cond[4][-1].ctrl == 0x31 & regs.COND_CTRL_MASK
    assert host.cond[5][-1].nco_rate == 0x1234_5678
    assert [(w.offset, w.value) for w in host.blanker_writes[4]] == [(regs.BLANK_CTRL, 0x0101)]
    assert [(w.section, w.freq) for w in host.notch_writes[5]] == [(0, False), (1, True)]
    assert not any(host.blanker_writes[k] for k in (0, 1, 2, 3, 5))
    assert not any(host.notch_writes[k] for k in range(5))


def test_the_mixer_of_input_5_changes_only_input_5(tmp_path):
    plain = tmp_path / "plain"
    mixed = tmp_path / "mixed"
    plain.mkdir()
    mixed.mkdir()
    write_case(str(plain), epoch_log())
    write_case(str(mixed), epoch_log() + [access("W", regs.cond(5, regs.COND_NCO_RATE), 0x0800_0000, "OKAY", 9),
                                          access("W", regs.cond(5, regs.COND_CTRL), 0x2, "OKAY", 10)])
    before = top.replay(str(plain)).segments[0].samples
    after = top.replay(str(mixed)).segments[0].samples
    assert np.array_equal(before.i[:5], after.i[:5]) and np.array_equal(before.q[:5], after.q[:5])
    assert not np.array_equal(before.i[5], after.i[5])


def test_readback_of_the_windows_of_inputs_4_and_5():
    reads = ReadModel()
    addr = regs.BLANKER_WINDOW + 0xA0 + regs.BLANK_GUARD
    reads.write(top.Access("W", addr, 0xFFFF_FFFF, "OKAY", 10, 1))
    assert reads.expect(top.Access("R", addr, 0, "OKAY", 20, 2), None) == (regs.BLANK_GUARD_MASK,
                                                                        regs.BLANK_GUARD_MASK)
    addr = regs.cond(4, regs.COND_CTRL)
    reads.write(top.Access("W", addr, 0xFFFF_FFFF, "OKAY", 30, 3))
    assert reads.expect(top.Access("R", addr, 0, "OKAY", 40, 4), None)[0] == regs.COND_CTRL_MASK


# CAPS
@pytest.mark.parametrize("num_inputs", [6, 4])
def test_caps_reports_the_build_inputs(tmp_path, num_inputs):
    good = access("R", regs.REG_CAPS, (num_inputs << 16) | 0x3F8, "OKAY", 20)
    bad = access("R", regs.REG_CAPS, ((10 - num_inputs) << 16) | 0x3F8, "OKAY", 30)
    write_case(str(tmp_path), [good, bad], num_inputs)
    problems = top.replay(str(tmp_path)).segments[0].problems
    assert len(problems) == 1 and "line 2" in problems[0], problems


# Unmapped windows
def unmapped_log(addresses):
    log = []
    for number, addr in enumerate(addresses):
        log.append(access("RE", addr, 0, "SLVERR", 10 + 2 * number))
        log.append(access("WE", addr, 0x5A5A_5A5A, "SLVERR", 11 + 2 * number))
    return log


def test_four_input_build_leaves_the_windows_of_inputs_4_and_5_unmapped(tmp_path):
    addresses = [0x0300, 0x0308, 0x0340, 0x037C, 0x0780, 0x07A8, 0x07FC, 0x0880, 0x08A4, 0x08C0]
    write_case(str(tmp_path), unmapped_log(addresses), num_inputs=4)
    assert not top.replay(str(tmp_path)).segments[0].problems
    log = [access("R", 0x0348, 0x101, "OKAY", 10), access("W", 0x0784, 7, "OKAY", 11),
           access("RE", 0x08A0, 5, "SLVERR", 12), access("W", 0x0200, 0, "OKAY", 13)]
    write_case(str(tmp_path), log, num_inputs=4)
    problems = top.replay(str(tmp_path)).segments[0].problems
    assert len(problems) == 3, problems
    assert [p.split(":")[0] for p in problems] == [f"host_log line {n}" for n in (1, 2, 3)]


def test_six_input_build_maps_slices_4_and_5_and_nothing_past_them(tmp_path):
    log = unmapped_log([0x07C0, 0x07FC, 0x08C0, 0x08E4])
    log += [access("W", 0x0780, 0x1, "OKAY", 40), access("W", 0x08A0, 0x1, "OKAY", 41),
            access("W", regs.cond(5, regs.COND_CTRL), 0, "OKAY", 42)]
    write_case(str(tmp_path), log)
    assert not top.replay(str(tmp_path)).segments[0].problems
    write_case(str(tmp_path), [access("W", 0x07C4, 1, "OKAY", 40)])
    assert len(top.replay(str(tmp_path)).segments[0].problems) == 1


# Channel selects and refusals
def test_cfg_input_bit_2_sits_in_bit_21():
    cfg = defs.cfg_input_bits(5) | (1 << defs.CFG_PROFILE_LSB)
    ctx = context.Context([cfg] + [0] * 23)
    assert ctx.input == 5 and ctx.profile == 1
    # profile bit 2 is not an input bit
    assert context.Context([4 << defs.CFG_PROFILE_LSB] + [0] * 23).input == 0
    assert defs.cfg_input_bits(3) == 3 and defs.cfg_input_bits(4) == 1 << 21


@pytest.mark.parametrize("fe_input", [4, 5])
def test_a_channel_on_input_4_or_5_correlates_that_input(fe_input):
    samples = random_samples(4000, 7)
    swapped = CondSamples(samples.i.copy(), samples.q.copy(), samples.blank.copy())
    for array in (swapped.i, swapped.q):
        array[[0, fe_input]] = array[[fe_input, 0]]
    high = engine.ChannelSim(2, samples).run(4000, [engine.Command(10, defs.CMD_START, channel_words(fe_input))])
    low = engine.ChannelSim(2, swapped).run(4000, [engine.Command(10, defs.CMD_START, channel_words(0))])
    assert len(high.dumps) > 5
    assert [d.acc for d in high.dumps] == [d.acc for d in low.dumps]


@pytest.mark.parametrize("num_inputs, absent", [(4, 4), (4, 5), (4, 7), (6, 6), (6, 7)])
def test_start_of_an_absent_input_is_refused(num_inputs, absent):
    sim = engine.ChannelSim(2, random_samples(1000, 1), num_inputs=num_inputs)
    refused = engine.Command(10, defs.CMD_START, channel_words(absent))
    result = sim.run(1000, [refused])
    assert result.refused == [refused] and not result.dumps and sim.state == defs.CH_IDLE and sim.gen == 0


def test_commit_and_restart_naming_an_absent_input_change_nothing():
    samples = random_samples(6000, 2)
    start = engine.Command(10, defs.CMD_START, channel_words(1))
    commit = engine.Command(600, defs.CMD_COMMIT, channel_words(3, profile=2))
    absent_commit = engine.Command(700, defs.CMD_COMMIT, channel_words(5, profile=4))
    absent_restart = engine.Command(800, defs.CMD_RESTART, channel_words(4))
    sim = engine.ChannelSim(2, samples, num_inputs=4)
    result = sim.run(6000, [start, commit, absent_commit, absent_restart])
    assert result.refused == [absent_commit, absent_restart]
    # the pending commit stays the one that was accepted, and the generation stays that of the start
    assert sim.ctx.input == 3 and sim.ctx.profile == 2 and sim.gen == 1 and not sim.restart_pending
    reference = engine.ChannelSim(2, samples, num_inputs=4).run(6000, [start, commit])
    assert [(d.sample, d.acc, d.gen) for d in result.dumps] == [(d.sample, d.acc, d.gen) for d in reference.dumps]


def test_input_5_is_a_select_of_the_six_input_build():
    sim = engine.ChannelSim(2, random_samples(3000, 3), num_inputs=6)
    start = engine.Command(10, defs.CMD_START, channel_words(5))
    restart = engine.Command(900, defs.CMD_RESTART, channel_words(4))
    result = sim.run(3000, [start, restart])
    assert result.accepted == [start, restart] and not result.refused and sim.ctx.input == 4


def test_replay_expects_slverr_and_counts_a_refused_start(tmp_path):
    words = channel_words(4, start_sample=2000)
    log = [access("W", regs.channel_word(3, word), value, "OKAY", 10 + word) for word, value in enumerate(words)]
    log += [access("WE", regs.REG_CH_CMD, regs.command(3, defs.CMD_START), "SLVERR", 40),
            access("R", regs.REG_REFUSED_COUNT, 1, "OKAY", 42),
            access("R", regs.channel_word(3, defs.CTX_STATE), 0, "OKAY", 44)]
    write_case(str(tmp_path), log, num_inputs=4)
    assert not top.replay(str(tmp_path)).segments[0].problems
    write_case(str(tmp_path), log, num_inputs=6)
    problems = top.replay(str(tmp_path)).segments[0].problems
    assert any("model expects OKAY" in p for p in problems)
    assert any("REFUSED_COUNT 1" in p for p in problems)


# Acquisition
def request(fe_input):
    cfg = ((fe_input << defs.ACFG_INPUT_LSB) | (12 << defs.ACFG_LOG2N_LSB) | (1 << defs.ACFG_SEGMENTS_LSB))
    return {regs.ACQ_CFG: cfg, regs.ACQ_RATE: 1 << 31, regs.ACQ_CODE_LEN: 1023, regs.ACQ_CELLS: 1 | (1 << 16)}


def test_acq_cfg_takes_a_three_bit_input():
    assert acq.Request(request(5)).input == 5
    assert regs.ACQ_CFG_MASK & 0x7 == 0x7
    assert acq.Request(request(5)).refusal(0, 15, 6) is None
    assert acq.Request(request(3)).refusal(0, 15, 4) is None
    for fe_input, num_inputs in ((4, 4), (5, 4), (6, 6), (7, 6)):
        assert "absent" in acq.Request(request(fe_input)).refusal(0, 15, num_inputs)


def push_log(fe_input, push_resp):
    accesses = [top.Access("W", regs.ACQ_WINDOW + offset, value, "OKAY", 8 * n, n, 0xF, n + 1)
                for n, (offset, value) in enumerate(sorted(request(fe_input).items()))]
    accesses.append(top.Access("W", regs.ACQ_WINDOW + regs.ACQ_PUSH, 1, push_resp, 80, 10, 0xF, 10))
    accesses.append(top.Access("R", regs.ACQ_WINDOW + regs.ACQ_REFUSED_COUNT, 1, "OKAY", 96, 12, 0xF, 11))
    accesses.append(top.Access("R", regs.ACQ_WINDOW + regs.ACQ_NEXT_SEQ, 0, "OKAY", 104, 13, 0xF, 12))
    return accesses


def test_a_push_of_an_absent_input_is_refused_and_counted():
    run = acqrun.AcqReplay(push_log(4, "SLVERR"), None, None, [], 0, num_inputs=4).run()
    run.check_reads()
    assert not run.pushed and len(run.refused) == 1 and "absent" in run.refused[0][1]
    assert not run.problems, run.problems
    run = acqrun.AcqReplay(push_log(4, "OKAY"), None, None, [], 0, num_inputs=4).run()
    assert any("model refuses it (input 4 absent)" in p for p in run.problems)
    run = acqrun.AcqReplay(push_log(5, "OKAY"), None, None, [], 0, num_inputs=6).run()
    assert len(run.pushed) == 1 and not run.problems


def test_acquisition_record_keeps_input_bit_2_in_bit_11():
    fields = acq.expected_record(acq.Request(request(5)), 3, defs.ACQ_NOT_FOUND).fields
    words = acq.pack_record(acq.Expected(fields))
    assert (words[0] >> 11) & 1 == 1 and (words[0] >> 14) & 3 == 1
    unpacked = acq.unpack_record(words)
    assert unpacked["input"] == 5 and unpacked["other bits"] == 0
    diffs, _ = acq.compare_record(acq.Expected(fields), words)
    assert not diffs
    words[0] ^= 1 << 11
    diffs, _ = acq.compare_record(acq.Expected(fields), words)
    assert any(d.startswith("input") for d in diffs)


@pytest.mark.parametrize("template_input, state, outcome", [
    (4, defs.CH_IDLE, defs.ACQ_REFUSED), (5, defs.CH_IDLE, defs.ACQ_REFUSED),
    (3, defs.CH_IDLE, defs.ACQ_FOUND), (4, defs.CH_ACTIVE, defs.ACQ_TARGET_BUSY)])
def test_a_handoff_whose_template_names_an_absent_input_is_refused(template_input, state, outcome):
    run = acqrun.AcqReplay([], None, None, [], 0, num_inputs=4)
    pushed = acqrun.Pushed(0, acq.Request(request(0)), 0, 1)
    words = channel_words(template_input, start_sample=5000)
    attempt = acqrun.Attempt(pushed, 7, 100, 120, words, 5000)
    assert run.decide(attempt, state, state, True) == {outcome}


# Monitor
def monitor_log(values, responses, read_count):
    accesses = [top.Access("W", regs.CODELESS_WINDOW + regs.MON_AID, value, resp, 8 * n + 9, n + 1, 0xF, n + 1)
                for n, (value, resp) in enumerate(zip(values, responses))]
    accesses.append(top.Access("R", regs.CODELESS_WINDOW + regs.MON_REFUSED_COUNT, read_count, "OKAY", 200, 25,
                               0xF, len(values) + 1))
    return accesses


def aid(channel, fe_input, own):
    return channel | (fe_input << regs.MON_AID_INPUT_LSB) | (int(own) << regs.MON_AID_OWN_INPUT)


def test_mon_aid_selects_with_three_bits_and_refuses_absent_inputs():
    values = [aid(3, 5, True), aid(3, 4, True), aid(3, 6, False), aid(3, 7, True), aid(4, 2, True)]
    writes, aiding, problems = codeless.monitor_writes(
        monitor_log(values, ["SLVERR", "SLVERR", "OKAY", "SLVERR", "OKAY"], 3), True, num_inputs=4)
    assert not problems, problems
    # an AID_INPUT with OWN_INPUT clear is no select, so it is taken
    assert [w.data for w in writes] == [values[2], values[4]]
    assert aiding == {0, 3, 4}
    writes, _, problems = codeless.monitor_writes(
        monitor_log(values, ["OKAY", "OKAY", "OKAY", "SLVERR", "OKAY"], 1), True, num_inputs=6)
    assert not problems and len(writes) == 4
    settings = codeless.Settings()
    settings.write(regs.MON_AID, values[0])
    assert settings.aid_input == 5 and settings.own_input == 1 and settings.aid_ch == 3


def test_mon_aid_answers_and_refused_count_are_judged():
    values = [aid(3, 4, True), aid(3, 5, True)]
    _, _, problems = codeless.monitor_writes(monitor_log(values, ["OKAY", "OKAY"], 0), True, num_inputs=6)
    assert not problems
    _, _, problems = codeless.monitor_writes(monitor_log(values, ["OKAY", "OKAY"], 0), True, num_inputs=4)
    assert len(problems) == 3 and "MON_REFUSED_COUNT read 0, model expects 2" in problems[-1]
    _, _, problems = codeless.monitor_writes(monitor_log(values, ["SLVERR", "SLVERR"], 2), True, num_inputs=4)
    assert not problems


def test_a_refused_mon_aid_write_keeps_the_register():
    reads = ReadModel(num_inputs=4)
    addr = regs.CODELESS_WINDOW + regs.MON_AID
    reads.write(top.Access("W", addr, aid(9, 2, True), "OKAY", 10, 1))
    reads.write(top.Access("W", addr, aid(3, 5, True), "SLVERR", 20, 2))
    assert reads.expect(top.Access("R", addr, 0, "OKAY", 30, 3), None) == (aid(9, 2, True), regs.MON_AID_MASK)
    assert regs.MON_AID_MASK & (7 << regs.MON_AID_INPUT_LSB) == 7 << regs.MON_AID_INPUT_LSB


# Memory-code RAM
def test_memory_code_ram_has_4096_words_and_12_bit_bases():
    assert defs.MCODE_DEPTH == 4096
    rng = np.random.default_rng(11)
    chips = rng.integers(0, 2, 5115)
    memory = CodeMemory()
    memory.set_memory_code(4056, chips)
    code = CodeDef(code_len=5115, a_taps=4056, memory=True)
    assert np.array_equal(memory_code(code, memory.mcode), chips)
    # words 4,056 to 4,095 and 0 to 39
    assert memory.mcode[39] != 0 and memory.mcode[40] == 0 and memory.mcode[4055] == 0
    # BASE is bits 11:0 of A_TAPS
    code = CodeDef(code_len=5115, a_taps=(1 << 12) | 4056, memory=True)
    assert np.array_equal(memory_code(code, memory.mcode), chips)


def test_mcode_addr_wraps_from_4095_to_0():
    host = top.HostState()
    reads = ReadModel()
    log = [("W", regs.REG_MCODE_ADDR, 0xF000 | 4095), ("W", regs.REG_MCODE_DATA_HI, 0x1),
           ("W", regs.REG_MCODE_DATA_LO, 0x2), ("W", regs.REG_MCODE_DATA_HI, 0x3),
           ("W", regs.REG_MCODE_DATA_LO, 0x4)]
    for number, (cmd, addr, data) in enumerate(log):
        entry = top.Access(cmd, addr, data, "OKAY", 10 * number, number)
        host.apply(entry)
        reads.write(entry)
    assert host.memory.mcode[4095] == (1 << 32) | 2 and host.memory.mcode[0] == (3 << 32) | 4
    assert host.mcode_addr == 1
    assert reads.expect(top.Access("R", regs.REG_MCODE_ADDR, 0, "OKAY", 90, 9), None) == (1, 0xFFF)
    reads.write(top.Access("W", regs.REG_MCODE_ADDR, 4095, "OKAY", 100, 10))
    reads.read(top.Access("R", regs.REG_MCODE_DATA_HI, 0, "OKAY", 110, 11))
    assert reads.expect(top.Access("R", regs.REG_MCODE_ADDR, 0, "OKAY", 120, 12), None) == (0, 0xFFF)
