"""The file front end gives the same dumps as the engine API."""

import numpy as np

from jndmodel import codes, context, engine, engine_run
from jndmodel.codes import CodeMemory
from jndmodel.cond import CondSamples
from jndmodel.meas import ring_image, words_to_bytes


def test_files_round_trip(tmp_path):
    rng = np.random.default_rng(2)
    count = 12000
    i = rng.integers(-30, 31, (4, count))
    q = rng.integers(-30, 31, (4, count))
    blank = rng.random((4, count)) < 0.01
    with open(tmp_path / "samples.txt", "w") as handle:
        for n in range(count):
            handle.write(" ".join(f"{i[k, n]} {q[k, n]} {int(blank[k, n])}" for k in range(4)) + "\n")
    code = codes.e5b_like(0x11, 0x22, code_len=511)
    words = context.make_words(code, code_rate=1 << 30, start_sample=300)
    with open(tmp_path / "commands.txt", "w") as handle:
        handle.write("10 3 1 " + " ".join(f"{w:x}" for w in words) + "\n")
    (tmp_path / "captures.txt").write_text("5000\n")
    assert engine_run.run(str(tmp_path)) > 5
    direct = engine.ChannelSim(3, CondSamples(i, q, blank), CodeMemory()).run(
        count, [engine.Command(10, 1, words)], captures=[5000])
    lines = (tmp_path / "expected_dumps.txt").read_text().split("\n")
    assert lines[0] == f"3 {direct.dumps[0].sample} {direct.dumps[0].hex()}"
    assert len([line for line in lines if line]) == len(direct.dumps)
    assert (tmp_path / "expected_commands.txt").read_text() == "10 3 1 OKAY\n"


def test_ring_image_splits_at_the_ring_end():
    image = ring_image(0x1000, 64, 48, [[1, 2, 3]])
    assert image[0x1000 + 48] == 1 and image[0x1000 + 56] == 2 and image[0x1000] == 3
    assert len(image) == len(words_to_bytes([1, 2, 3]))
