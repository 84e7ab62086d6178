#!/usr/bin/env bash
# Run one case of engine_hold_cases.py through the engine bench
set -euo pipefail
case_name=$1
seed=${SEED:-1}
rtl=${RTL_DIR:-rtl}
work=$(mkdir -p "${BUILD:-build}/engine/$case_name" && cd "${BUILD:-build}/engine/$case_name" && pwd)
bench=dv/bench/engine

python3 "$bench/engine_hold_cases.py" gen "$case_name" "$work"
rm -f "$work/log.txt"

tools/sim.sh --top tb_engine --seed "$seed" --build "${BUILD:-build}/engine/sim" -- \
  --timescale 1ns/1ps \
  +incdir+"$rtl/include" -F "$rtl/jnd_lib.f" -F "$rtl/jnd_macros.f" \
  "$rtl"/code/jnd_code_*.v "$rtl"/engine/jnd_*.v \
  "$rtl/checkers/jnd_corr_engine_chk.sv" "$bench/engine_binds.sv" "$bench/tb_engine.sv" \
  +ENGINE_CASE="$work" 2>&1 | tee "$work/sim.log"

grep -q '^SIM DONE' "$work/sim.log" || { echo "engine $case_name: simulation did not finish"; exit 1; }
python3 "$bench/engine_hold_cases.py" check "$case_name" "$work"
