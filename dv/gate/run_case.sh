#!/usr/bin/env bash
# Top-level case on the synthesized netlist: dv/gate/run_case.sh NAME NETLIST
set -euo pipefail

name="$1"
netlist="$2"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"
build="$(realpath -m "${BUILD:-build}")"
rtl="$(realpath -m "${RTL_DIR:-rtl}")"
case_dir="$build/gate/cases/$name"
gate="$root/dv/gate"
tb="$root/dv/tb"

[ -f "$netlist" ] || { echo "FAIL $name: netlist $netlist is missing"; exit 1; }
[ -n "${GATE_CELL_MODELS:-}" ] || { echo "FAIL $name: GATE_CELL_MODELS names no cell models"; exit 1; }
for model in $GATE_CELL_MODELS; do
  [ -f "$model" ] || { echo "FAIL $name: cell model $model is missing"; exit 1; }
done

rm -rf "$case_dir"
mkdir -p "$case_dir"
RTL_DIR="$rtl" python3 dv/tb/gen_case.py "$name" "$case_dir"

# The netlist is the default build at full size, so cases of other builds or sizes are refused
read -r variant two_state sim_seed engines <<<"$(python3 -c 'import json,sys; o=json.load(open(sys.argv[1])); print(o.get("build","default"), o.get("two_state","-"), o.get("seed",1), o.get("engines","-"))' "$case_dir/sim.json")"
if [ "$variant" != default ] || [ "$engines" != "-" ]; then
  echo "FAIL $name: the case needs build $variant with engines $engines, the netlist is the default build"
  exit 1
fi

# The dump log comes from a probe bound inside the loop processor, which the
# flattened netlist no longer has, so a dumps check cannot run here and is named
python3 - "$case_dir/checks.json" <<'PYTHON'
import json, sys
path = sys.argv[1]
checks = json.load(open(path))
kept = [check for check in checks if check["kind"] != "dumps"]
for check in checks:
    if check["kind"] == "dumps":
        print("left out at gate level: dumps (needs the probe inside jnd_loop)")
json.dump(kept, open(path, "w"))
PYTHON

# The netlist's top is renamed on its way into the simulator, so that the shell
# can stand as jnd_top with its parameters. A named pipe carries the renamed
# text, so the netlist is read where it lies and no copy of it is kept.
grep -q '^module jnd_top(' "$netlist" || { echo "FAIL $name: no module jnd_top in $netlist"; exit 1; }
pipe="$case_dir/jnd_top_netlist.v"
mkfifo "$pipe"
sed '0,/^module jnd_top(/s//module jnd_top_netlist(/' "$netlist" >"$pipe" &
rename_pid=$!

sources=(
  $GATE_CELL_MODELS -F "$rtl/jnd_macros.f" "$pipe" "$gate/jnd_top_netlist_shell.sv"
  "$rtl/checkers/jnd_axil_chk.sv"
  "$tb/tb_pkg.sv" "$tb/tb_fe.sv" "$tb/tb_axi_mem.sv" "$tb/tb_axil_host.sv" "$tb/tb_top.sv"
)
extra=()
if [ "$two_state" != "-" ]; then
  extra=(--two-state "$two_state")
  export TWO_STATE_MODULE=jnd_top_netlist
fi

status=0
start=$(date +%s)
(cd "$case_dir" && "$root/tools/sim.sh" --top tb_top --seed "$sim_seed" --gate --build "$build/gate/sim" \
  ${extra[@]+"${extra[@]}"} -- "${sources[@]}") >"$case_dir/sim.log" 2>&1 || status=$?
# A simulator that stopped before it read the pipe leaves the rename waiting
kill "$rename_pid" 2>/dev/null || true
rm -f "$pipe"
echo "simulation: $(($(date +%s) - start)) s, exit $status"
grep -E "ERROR|Error|FATAL|TEST (PASSED|FAILED)|watchdog|^case |^end at" "$case_dir/sim.log" | head -n 40 || true
if [ "$status" -ne 0 ] || ! grep -q "TEST PASSED" "$case_dir/sim.log"; then
  echo "FAIL $name: simulation (exit $status), log in $case_dir/sim.log"
  exit 1
fi

python3 dv/tb/check_case.py "$case_dir" || { echo "FAIL $name: checks"; exit 1; }
echo "PASS $name"
