#!/usr/bin/env bash
# First AGC window after reset: run_cond_first_window.sh SEED
set -euo pipefail
seed="${1:-1}"
rtl="${RTL_DIR:-rtl}"
work="${BUILD:-build}/sim/front_cond_first_window_s$seed"
here="$(dirname "$0")"
mkdir -p "$work"

log="$work/run.log"
status=0
"$here"/../../../tools/sim.sh --top tb_cond_first_window --seed "$seed" --build "$work" -- \
  --timescale 1ns/1ps +incdir+"$rtl"/include -F "$rtl"/jnd_lib.f "$rtl"/front/jnd_cond.v \
  "$rtl"/checkers/jnd_cond_chk.sv "$here"/cond_binds.sv "$here"/tb_cond_first_window.sv >"$log" 2>&1 || status=$?
cat "$log"
if [ "$status" -ne 0 ]; then
  echo "bench cond_first_window: simulator exit $status"
  exit 1
fi
grep -q '^TEST PASSED' "$log" || { echo "bench cond_first_window: no pass line"; exit 1; }
if grep -q '^ERROR' "$log"; then
  echo "bench cond_first_window: errors in the log"
  exit 1
fi
