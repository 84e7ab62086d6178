#!/usr/bin/env bash
# Simulation front end used by every bench: sim.sh --top TB --seed N [--two-state SEED] [--] FILES/OPTIONS...
# SIM=poppy (default) or SIM=verilator.
set -euo pipefail
top=tb
seed=1
two_state=""
build="${BUILD:-build}/sim"
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --two-state) two_state="$2"; shift 2 ;;
    --build) build="$2"; shift 2 ;;
    --) shift; args+=("$@"); break ;;
    *) args+=("$1"); shift ;;
  esac
done
mkdir -p "$build"
case "${SIM:-poppy}" in
  poppy)
    extra=()
    if [ -n "$two_state" ]; then
      extra+=(--two-state="random:$two_state" --two-state-module "${TWO_STATE_MODULE:-jnd_top}")
    fi
    exec poppy sim --top "$top" --seed "$seed" "${extra[@]}" "${args[@]}"
    ;;
  verilator)
    # Verilator's own plus options go to the compiler, every other plusarg to
    # the simulation binary
    compile_args=()
    run_args=()
    for arg in ${args[@]+"${args[@]}"}; do
      case "$arg" in
        +incdir+* | +define+* | +libext+* | +librescan | +notimingchecks | +systemverilogext+* | \
          +verilog1995ext+* | +verilog2001ext+* | +1364-*ext+* | +1800-*ext+*)
          compile_args+=("$arg") ;;
        +*) run_args+=("$arg") ;;
        *) compile_args+=("$arg") ;;
      esac
    done
    obj="$build/obj_$top"
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --top-module "$top" -Mdir "$obj" -j "$(nproc)" ${compile_args[@]+"${compile_args[@]}"} \
      >"$build/verilator_$top.log" 2>&1 ||
      { cat "$build/verilator_$top.log"; exit 2; }
    exec "$obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 ${run_args[@]+"${run_args[@]}"}
    ;;
  *) echo "sim.sh: unknown SIM=$SIM" >&2; exit 2 ;;
esac
