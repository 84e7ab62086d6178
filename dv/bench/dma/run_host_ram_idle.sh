#!/usr/bin/env bash
# Host register bench with the code RAM idle checker bound in: run_host_ram_idle.sh SEED [NUM_ENGINES [NUM_INPUTS]]
set -euo pipefail
seed="${1:-1}"
engines="${2:-8}"
inputs="${3:-6}"
rtl="${RTL_DIR:-rtl}"
build="${BUILD:-build}"
here="$(dirname "$0")"
work="$build/bench_host_ram_idle"
mkdir -p "$work"

files=(-GNUM_INPUTS="$inputs" -GNUM_ENGINES="$engines" +incdir+"$rtl"/include -F "$rtl"/jnd_lib.f -F "$rtl"/jnd_macros.f
  "$rtl"/checkers/jnd_ram_sp_chk.sv "$rtl"/checkers/jnd_ram_1r1w_chk.sv "$rtl"/checkers/jnd_lib_binds.sv
  "$rtl"/host/jnd_host_counter.v "$rtl"/host/jnd_host_events.v "$rtl"/host/jnd_host_axil.v
  "$rtl"/host/jnd_host_regs.v "$rtl"/host/jnd_host_seq.v "$rtl"/host/jnd_host_ctx.v "$rtl"/host/jnd_host.v
  "$rtl"/checkers/jnd_axil_chk.sv "$rtl"/checkers/jnd_host_chk.sv "$here"/host_binds.sv "$here"/host_ram_idle_chk.sv
  "$here"/host_stubs.sv "$here"/tb_host.sv)

suffix=""
if [ "$inputs" != 6 ]; then
  suffix="_i$inputs"
fi
log="$work/run_s${seed}_e${engines}${suffix}.log"
status=0
BUILD="$work" "$here"/../../../tools/sim.sh --top tb_host --seed "$seed" -- "${files[@]}" >"$log" 2>&1 || status=$?
cat "$log"
if [ "$status" -ne 0 ]; then
  echo "bench host_ram_idle: simulator exit $status"
  exit 1
fi
grep -q '^TEST PASSED' "$log" || { echo "bench host_ram_idle: no pass line"; exit 1; }
if grep -q '^ERROR' "$log"; then
  echo "bench host_ram_idle: errors in the log"
  exit 1
fi
