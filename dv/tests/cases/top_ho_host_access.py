"""Host shadow writes, commands and reads to a channel while a handoff loads it, and reads of another channel."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqHost, defs, regs  # noqa: E402
from tbcase import e5b_code, load_localparams, plain_secondary  # noqa: E402
from top_acq_handoff import CHANNEL, CODE_LEN, PILOT, DATA, PUSH_WAIT, predicted_start, request, satellite  # noqa: E402

OTHER = 40
# WARM without WARM_EN, so the value has no effect once the channel runs
MARKER = 0x5
STREAM = 60


def build(case):
    words = request(case)
    start = predicted_start(words)
    sat = satellite(satellite().phase_for(start, -0.25))
    limit = PUSH_WAIT + 3 + acqcase.bound_samples(words)
    samples = limit + 1500
    case.params["samples"] = samples
    case.params["stop_after_host"] = 1
    case.noise(samples + 64)
    sat.render(case)

    sec = plain_secondary(case)
    acquisition = AcqHost(case)
    acquisition.ring()
    template = case.channel_words(CODE_LEN, e5b_code(*PILOT), e5b_code(*DATA), data_en=True, sec=sec)[:16]
    acquisition.template(1, template)
    acquisition.stage(words)
    case.wait(PUSH_WAIT)
    acquisition.push()

    # From the handoff stage on, writes, reads and commands to the target interleaved with reads of an idle
    # channel. COMMIT is refused before the load (idle), during it and after it (armed), so every one counts.
    acqcase.poll(case, acqcase.window(regs.ACQ_STATUS), defs.ACQ_STAGE_HANDOFF << regs.ASTAT_STAGE_LSB,
                 4 << regs.ASTAT_STAGE_LSB, limit)
    warm = case.channel_reg(CHANNEL, defs.CTX_WARM)
    state = case.channel_reg(CHANNEL, defs.CTX_STATE)
    for _ in range(STREAM):
        case.wv(warm, MARKER)
        case.rv(state)
        case.command(CHANNEL, defs.CMD_COMMIT, refused=True)
        case.rv(case.channel_reg(OTHER, defs.CTX_STATE))
    case.wait(limit + 200)
    case.rv(warm)
    case.rv(case.channel_reg(CHANNEL, defs.CTX_CODE_LEN))
    case.rv(case.reg.REG_REFUSED_COUNT)
    case.rv(case.reg.REG_INT_STATUS)
    acquisition.read(regs.ACQ_DONE_COUNT, 1)

    case.check("host_log")
    case.check("case", module="top_ho_host_access", function="check_load_window")
    case.check("model")


def check_load_window(directory, check, lib):
    """Shadow writes answer SLVERR exactly while STATE bit 4 reads 1, and change nothing."""
    reg = load_localparams("jnd_regs.vh")
    d = load_localparams("jnd_defs.vh")
    base = reg.CH_BASE + reg.CH_STRIDE * CHANNEL
    warm, state = base + 4 * d.CTX_WARM, base + 4 * d.CTX_STATE
    other = reg.CH_BASE + reg.CH_STRIDE * OTHER + 4 * d.CTX_STATE
    log = [e for e in lib.host_log(directory) if e["command"] in ("W", "WE", "RV")]
    stream = [e for e in log if e["addr"] in (warm, state, other)
              or (e["addr"] == reg.REG_CH_CMD and e["data"] & 0x3F == CHANNEL)]
    loading = [k for k, e in enumerate(stream) if e["addr"] == state and e["command"] == "RV" and e["data"] >> 4 & 1]
    if not loading:
        raise lib.Failure("no STATE read of the target shows a load, so the stream missed the handoff")
    first, last = loading[0], loading[-1]
    gaps = [k for k in range(first, last) if stream[k]["addr"] == state and not stream[k]["data"] >> 4 & 1]
    if gaps:
        raise lib.Failure(f"STATE bit 4 drops between reads {first} and {last} of the stream")
    before = max([k for k in range(first) if stream[k]["addr"] == state], default=-1)
    after = min([k for k in range(last + 1, len(stream)) if stream[k]["addr"] == state], default=len(stream))
    refused = 0
    commands_inside = 0
    for k, entry in enumerate(stream):
        if entry["addr"] == other and entry["resp"] != "OKAY":
            raise lib.Failure(f"read of another channel answered {entry['resp']} at cycle {entry['cycle']}")
        if entry["addr"] == reg.REG_CH_CMD:
            commands_inside += first < k < last
            continue
        if entry["addr"] != warm or entry["command"] == "RV":
            continue
        inside = first < k < last
        outside = k < before or k > after
        if inside and entry["command"] != "WE":
            raise lib.Failure(f"shadow write at cycle {entry['cycle']} answered OKAY inside the load")
        if outside and entry["command"] != "W":
            raise lib.Failure(f"shadow write at cycle {entry['cycle']} answered SLVERR outside the load")
        refused += entry["command"] == "WE"
    if refused == 0 or commands_inside == 0:
        raise lib.Failure(f"{refused} shadow writes and {commands_inside} commands inside the load")
    if not any(e["command"] == "W" and e["addr"] == warm for e in stream[after:]):
        raise lib.Failure("no shadow write accepted after the load")
    final = [e for e in log if e["command"] == "RV" and e["addr"] == warm][-1]
    if final["data"] != MARKER:
        raise lib.Failure(f"WARM reads {final['data']:#x} after the stream, the last accepted write gave {MARKER:#x}")
    code_len = [e for e in log if e["command"] == "RV" and e["addr"] == base + 4 * d.CTX_CODE_LEN][-1]
    if code_len["data"] != CODE_LEN:
        raise lib.Failure(f"CODE_LEN reads {code_len['data']} after the load, the template gives {CODE_LEN}")
    return (f"{len(loading)} STATE reads inside the load, {refused} shadow writes refused there, "
            f"{commands_inside} commands answered there")
