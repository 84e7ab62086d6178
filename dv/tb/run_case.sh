#!/usr/bin/env bash
# Top-level case: generate, simulate, check. Usage: dv/tb/run_case.sh NAME [SEED]
set -euo pipefail

name="$1"
seed="${2:-}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"
build="$(realpath -m "${BUILD:-build}")"
rtl="$(realpath -m "${RTL_DIR:-rtl}")"
run_name="$name${seed:+_$seed}"
[ "${SIM:-}" = verilator ] && run_name="${run_name}_verilator"
case_dir="$build/cases/$run_name"

rm -rf "$case_dir"
mkdir -p "$case_dir"
RTL_DIR="$rtl" python3 dv/tb/gen_case.py "$name" "$case_dir" $seed

# Build variant and random initial state come from the case
options="$(python3 -c 'import json,sys; o=json.load(open(sys.argv[1])); print(o.get("build","default"), o.get("two_state","-"), o.get("seed",1), o.get("engines","-"))' "$case_dir/sim.json")"
read -r variant two_state sim_seed engines <<<"$options"
for list in "jnd_$variant.f" jnd_macros.f jnd_checkers.f; do
  [ -f "$rtl/$list" ] || { echo "FAIL $name: $rtl/$list is missing"; exit 1; }
done

tb="$root/dv/tb"
sources=(
  -F "$rtl/jnd_$variant.f" -F "$rtl/jnd_macros.f" -F "$rtl/jnd_checkers.f"
  "$tb/tb_pkg.sv" "$tb/tb_fe.sv" "$tb/tb_axi_mem.sv" "$tb/tb_axil_host.sv" "$tb/tb_dump_probe.sv"
  "$tb/tb_top.sv"
)
# Builds with notches also bind the notch checkers
grep -q 'jnd_notch\.f' "$rtl/jnd_$variant.f" && sources+=(-F "$rtl/jnd_checkers_notch.f")
# The codeless monitor's checker comes with the builds that have the monitor
if grep -q 'jnd_codeless.f' "$rtl/jnd_$variant.f"; then
  sources+=(-F "$rtl/jnd_codeless_checkers.f")
fi
extra=()
[ "$two_state" != "-" ] && extra=(--two-state "$two_state")
# A long run may use fewer engines; the model reads the same number from params.txt
[ "$engines" != "-" ] && sources+=("-GNUM_ENGINES=$engines")

# The testbench reads and writes its files in the current directory. Cases differ
# only in those files, so every case of a build variant shares one compiled bench.
status=0
(cd "$case_dir" && "$root/tools/sim.sh" --top tb_top --seed "$sim_seed" --build "$build/sim_top" --large \
  "${extra[@]}" -- "${sources[@]}") >"$case_dir/sim.log" 2>&1 || status=$?
grep -E "ERROR|Error|FATAL|FIGURE|TEST (PASSED|FAILED)|watchdog|^case |^end at" "$case_dir/sim.log" | head -n 40 || true
if [ "$status" -ne 0 ] || ! grep -q "TEST PASSED" "$case_dir/sim.log"; then
  echo "FAIL $name: simulation (exit $status), log in $case_dir/sim.log"
  exit 1
fi

python3 dv/tb/check_case.py "$case_dir" || { echo "FAIL $name: checks"; exit 1; }
echo "PASS $name"
