#!/usr/bin/env bash
# Run one engine bench case: engine_bench.py gen, the simulation, engine_bench.py check
set -euo pipefail
case_name=$1
seed=${SEED:-1}
rtl=${RTL_DIR:-rtl}
run_name=$case_name${RANDOM_INIT:+_init$RANDOM_INIT}${SIM:+_$SIM}
work=$(mkdir -p "${BUILD:-build}/engine/$run_name" && cd "${BUILD:-build}/engine/$run_name" && pwd)
bench=dv/bench/engine

python3 "$bench/engine_bench.py" gen "$case_name" "$work"
rm -f "$work/log.txt"
num_inputs=$(awk '$1 == "num_inputs" { print $2 }' "$work/params.txt")

# RANDOM_INIT=N starts the engine from a random state drawn with seed N
random_init=()
if [ -n "${RANDOM_INIT:-}" ]; then
  random_init=(--two-state "$RANDOM_INIT")
  export TWO_STATE_MODULE=jnd_corr_engine
fi

tools/sim.sh --top tb_engine --seed "$seed" --build "${BUILD:-build}/engine/sim" "${random_init[@]}" -- \
  --timescale 1ns/1ps -GNUM_INPUTS="$num_inputs" \
  +incdir+"$rtl/include" -F "$rtl/jnd_lib.f" -F "$rtl/jnd_macros.f" \
  "$rtl"/code/jnd_code_*.v "$rtl"/engine/jnd_*.v \
  "$rtl/checkers/jnd_corr_engine_chk.sv" "$bench/engine_binds.sv" "$bench/tb_engine.sv" \
  +ENGINE_CASE="$work" 2>&1 | tee "$work/sim.log"

grep -q '^SIM DONE' "$work/sim.log" || { echo "engine $case_name: simulation did not finish"; exit 1; }
python3 "$bench/engine_bench.py" check "$case_name" "$work"
