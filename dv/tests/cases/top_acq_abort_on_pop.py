"""A second acquisition abort placed across the pop of a request that waited behind an aborted search."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

ENGINES = 1
LOG2N = 12
SIZE = 1 << LOG2N
CODE = e5b_code(0x2A6B, 0x11C4)
CODE_LEN = 1023
PERIOD = 2048
DOPPLER_HZ = 1700.0
PUSH = 300
STAMP = PUSH + 3
FIRST_ABORT = STAMP + 3 * SIZE // 2 + 300
# Answer cycles from the first abort to the pop of request 1, as the sweep below found it
POP_AFTER_ABORT = 6141
# Without the host's skew an access to the acquisition window is answered 7 cycles after its wait or 8
# after the access before it, and a queue register read 5 after it. With k such reads after a wait for
# sample s the second abort is answered in cycle 8s + 7 + 5k, which reaches every cycle.
FILLER_CYCLES = 5
# Seed n puts the second abort n - 4 cycles from the pop, so the sweep runs from three cycles before the
# pop to two after the start and leaves room for a pop that moves by two cycles.
SEEDS = range(1, 13)
PLACEMENT_BASE = -4
# Every seed plays the same samples, so that the runs are the same cycle for cycle up to the second abort
NOISE_SEED = 5


def satellite():
    return AcqSatellite(3, CODE, CODE_LEN, CODE_LEN / PERIOD, 900, DOPPLER_HZ, amplitude=0.5)


def words():
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, input=3, code_len=CODE_LEN, code=CODE,
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, SIZE, acqcase.RATE_ONE), zone=4,
                                 threshold=2 << 12)


ONE = acqcase.bound_samples(words())
SAMPLES = FIRST_ABORT + (3 * SIZE + 200) // 8 + 3 * ONE + 800


def build(case):
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    # without the host's random skew an access is answered a fixed number of cycles after its wait
    case.params["host_skew"] = 0
    case.rng = acqcase.np.random.default_rng(NOISE_SEED)
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    for _ in range(3):
        host.push()

    case.comment("abort request 0 in its search")
    case.wait(FIRST_ABORT)
    host.ctrl(abort=True)

    case.comment("second abort across the pop of request 1")
    target = 8 * FIRST_ABORT + POP_AFTER_ABORT + PLACEMENT_BASE + case.seed
    fillers = 5 * (target % 8) % 8
    case.wait((target - FILLER_CYCLES * fillers) // 8)
    for _ in range(fillers):
        case.r(case.queue_reg(defs.Q_ACQ, case.reg.Q_RING_BASE), acqcase.ACQ_RING_BASE)
    host.ctrl(abort=True)

    case.comment("request 2 runs to its end")
    acqcase.poll(case, acqcase.window(regs.ACQ_DONE_COUNT), 3, 0xFFFFFFFF, SAMPLES - 200)
    host.read(regs.ACQ_STATUS, 2 << regs.ASTAT_SEQ_LSB, (0xFFFF << regs.ASTAT_SEQ_LSB) | 0x7F)
    case.wait(SAMPLES - 150)
    case.r(case.queue_reg(defs.Q_ACQ, case.reg.Q_WRITE_IDX), 3 * defs.ACQ_WORDS * 8)

    case.check("host_log")
    case.check("case", module="top_acq_abort_on_pop", function="check_records")
    case.check("model")


def check_records(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        sequences = [fields["sequence"] for fields, _, _ in records]
        acqcase.require(sequences == [0, 1, 2], f"records carry sequence numbers {sequences}, expected 0, 1 and 2")
        first, second, last = (fields for fields, _, _ in records)
        acqcase.require(first["status"] == defs.ACQ_ABORTED and first["stamp"] != 0,
                        f"request 0: status {first['status']} stamp {first['stamp']}, expected aborted in its search")
        lag = satellite().lag_at(last["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(last, 0, 0, round(lag), what="request 2")

        # where the second abort fell, from request 1's record and the model's pop window
        aborts = [a for a in acqcase.host_accesses(directory)
                  if a.addr == acqcase.window(regs.ACQ_CTRL) and a.data >> regs.ACTRL_ABORT & 1]
        acqcase.require(len(aborts) == 2, f"{len(aborts)} abort writes in the host log")
        cycle = aborts[1].cycle
        if second["status"] == defs.ACQ_ABORTED and second["stamp"] == 0:
            where = "between the pop and the start, so request 1 has no stamp"
        elif second["status"] == defs.ACQ_ABORTED:
            start = 8 * (second["stamp"] - defs.ACQ_START_LEAD)
            where = f"{cycle - start - 7} to {cycle - start} cycles after the start of request 1"
        else:
            acqcase.require(second["status"] == defs.ACQ_FOUND, f"request 1: status {second['status']}")
            pop = 8 * (second["stamp"] - defs.ACQ_START_LEAD) - 6
            where = f"{pop - cycle} to {pop + 7 - cycle} cycles before the pop of request 1, which was found"
        return f"second abort at cycle {cycle}, {where}"
    return acqcase.run_check(lib, run)


# Sweep over the seeds
def outcome(directory):
    """(cycle of the second abort, status of request 1, its stamp) of one seed's run."""
    records = acqcase.case_records(directory)
    aborts = [a for a in acqcase.host_accesses(directory)
              if a.addr == acqcase.window(regs.ACQ_CTRL) and a.data >> regs.ACTRL_ABORT & 1]
    second = [fields for fields, _, _ in records if fields["sequence"] == 1]
    if len(aborts) != 2 or len(second) != 1:
        raise acqcase.CheckFailure(f"{directory}: {len(aborts)} aborts and {len(second)} records of request 1")
    return aborts[1].cycle, second[0]["status"], second[0]["stamp"]


def check_sweep(outcomes):
    """The outcomes of request 1 against the abort table, over placements one cycle apart.

    The runs differ only from the second abort on, so request 1 is popped in the same cycle P in all of
    them. An abort seen before P leaves the request found, one seen in P to P + 5 gives stamp 0, and one
    from P + 6 on gives its stamp. So the placements with stamp 0 must be exactly six consecutive
    cycles, the found ones before them and the stamped ones after, and P must agree with the stamps.
    """
    outcomes = sorted(outcomes)
    cycles = [cycle for cycle, _, _ in outcomes]
    acqcase.require(cycles == list(range(cycles[0], cycles[0] + len(cycles))),
                    f"the second aborts fell in cycles {cycles}, not one cycle apart")
    kinds = []
    for cycle, status, stamp in outcomes:
        if status == defs.ACQ_FOUND:
            kinds.append("found")
        elif status == defs.ACQ_ABORTED:
            kinds.append("stamped" if stamp else "no stamp")
        else:
            raise acqcase.CheckFailure(f"abort in cycle {cycle}: request 1 has status {status}")
    text = ", ".join(f"{cycle} {kind}" for cycle, kind in zip(cycles, kinds))
    order = {"found": 0, "no stamp": 1, "stamped": 2}
    acqcase.require(all(order[a] <= order[b] for a, b in zip(kinds, kinds[1:])),
                    f"outcomes do not follow the cycle of the abort: {text}")
    acqcase.require("found" in kinds and "stamped" in kinds and "no stamp" in kinds,
                    f"the sweep does not reach both sides of the pop and the start: {text}")
    unstamped = [cycle for cycle, kind in zip(cycles, kinds) if kind == "no stamp"]
    acqcase.require(len(unstamped) == 6, f"{len(unstamped)} placements gave stamp 0, the table gives six "
                                         f"(pop to start - 1): {text}")

    # The first placement with stamp 0 is P plus the fixed delay from the logged answer to the engine
    stamps = {stamp for _, _, stamp in outcomes if stamp}
    acqcase.require(len(stamps) <= 2, f"request 1 has stamps {sorted(stamps)} over the sweep")
    pop = unstamped[0]
    for stamp in stamps:
        start = 8 * (stamp - defs.ACQ_START_LEAD)
        acqcase.require(start <= pop + 6 + 2 and pop + 6 - 2 <= start + 7,
                        f"stamp {stamp} puts the start in cycles {start} to {start + 7}, but the aborts put the "
                        f"pop in cycle {pop} (answer cycle): {text}")
    return f"pop in answer cycle {pop}: {text}"


def run_seed(root, seed):
    import subprocess
    result = subprocess.run([str(root / "dv" / "tb" / "run_case.sh"), "top_acq_abort_on_pop", str(seed)],
                            cwd=root, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return result.returncode, result.stdout


def main():
    import concurrent.futures
    import os
    root = Path(__file__).resolve().parents[3]
    build = Path(os.environ.get("BUILD", "build"))
    if not build.is_absolute():
        build = root / build
    # Under Verilator run_case.sh writes each seed's folder with a _verilator suffix, and the sweep must
    # read those, not folders a run of the default simulator may have left in the same build
    suffix = "_verilator" if os.environ.get("SIM") == "verilator" else ""
    jobs = max(1, int(os.environ.get("ABORT_ON_POP_JOBS", "3")))

    # seeds side by side, their output in seed order
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = pool.map(lambda seed: run_seed(root, seed), SEEDS)
        for seed, (returncode, output) in zip(SEEDS, runs):
            print(output, end="", flush=True)
            if returncode:
                failed.append(seed)

    try:
        outcomes = [outcome(build / "cases" / f"top_acq_abort_on_pop_{seed}{suffix}") for seed in SEEDS]
        print("PASS sweep: " + check_sweep(outcomes))
    except (acqcase.CheckFailure, OSError) as failure:
        print(f"FAIL sweep: {failure}")
        failed.append("sweep")
    if failed:
        print(f"FAIL top_acq_abort_on_pop: {failed}")
        sys.exit(1)
    print("PASS top_acq_abort_on_pop")


if __name__ == "__main__":
    main()
