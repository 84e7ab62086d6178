#!/usr/bin/env python3
"""Writes the files of one top-level case: gen_case.py NAME DIR [SEED]."""

import importlib.util
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

from tbcase import REPO, Case  # noqa: E402


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: gen_case.py NAME DIR [SEED]")
    name, directory = sys.argv[1], sys.argv[2]
    definition = REPO / "dv" / "tests" / "cases" / f"{name}.py"
    sys.path.insert(0, str(definition.parent))
    if not definition.exists():
        sys.exit(f"no case definition {definition}")
    spec = importlib.util.spec_from_file_location(f"case_{name}", definition)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    seed = int(sys.argv[3]) if len(sys.argv) > 3 else getattr(module, "SEED", 1)
    case = Case(name, seed=seed, samples=getattr(module, "SAMPLES", 2000))
    module.build(case)
    case.write(directory)
    print(f"case {name}: {len(case.host)} host lines, {case.params['samples']} samples, "
          f"{len(case.checks)} checks, written to {directory}")


if __name__ == "__main__":
    main()
