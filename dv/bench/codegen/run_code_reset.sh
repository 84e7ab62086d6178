#!/usr/bin/env bash
# Code generator and code RAM reset bench: run_code_reset.sh SEED
set -euo pipefail
seed="${1:-1}"
rtl="${RTL_DIR:-rtl}"
work="${BUILD:-build}/codegen/code_reset_s$seed"
here="$(dirname "$0")"
mkdir -p "$work"

log="$work/sim.log"
status=0
"$here"/../../../tools/sim.sh --top tb_code_reset --seed "$seed" --build "$work/sim" -- \
  --timescale 1ns/1ps +incdir+"$rtl"/include -F "$rtl"/jnd_lib.f -F "$rtl"/jnd_macros.f \
  "$rtl"/checkers/jnd_ram_sp_chk.sv "$rtl"/checkers/jnd_ram_1r1w_chk.sv "$rtl"/checkers/jnd_lib_binds.sv \
  "$rtl"/code/jnd_code_rr.v "$rtl"/code/jnd_code_fetch.v "$rtl"/code/jnd_code_defs.v \
  "$rtl"/code/jnd_code_step.v "$rtl"/code/jnd_code_words.v "$rtl"/code/jnd_code_gen.v \
  "$rtl"/code/jnd_code_ram_bank.v "$rtl"/code/jnd_code_ram.v \
  "$here"/tb_code_reset.sv >"$log" 2>&1 || status=$?
cat "$log"
if [ "$status" -ne 0 ]; then
  echo "bench code_reset: simulator exit $status"
  exit 1
fi
grep -q '^TEST PASSED' "$log" || { echo "bench code_reset: no pass line"; exit 1; }
if grep -q '^ERROR' "$log"; then
  echo "bench code_reset: errors in the log"
  exit 1
fi
