#!/usr/bin/env bash
# Host and DMA unit benches: run.sh dma|host SEED [NUM_ENGINES [NUM_INPUTS]]
# NUM_INPUTS (6 or 4, default 6) sets the inputs of the host bench's build.
# TWO_STATE=N starts the unit under test from a random two-state value set by N.
# HOST_UNITS=MASK sets the units the host bench builds in (default 5: acquisition
# and notches).
set -euo pipefail
bench="${1:?bench name: dma or host}"
seed="${2:-1}"
engines="${3:-8}"
inputs="${4:-6}"
rtl="${RTL_DIR:-rtl}"
build="${BUILD:-build}"
here="$(dirname "$0")"
work="$build/bench_$bench"
mkdir -p "$work"

common=(+incdir+"$rtl"/include -F "$rtl"/jnd_lib.f -F "$rtl"/jnd_macros.f
  "$rtl"/checkers/jnd_ram_sp_chk.sv "$rtl"/checkers/jnd_ram_1r1w_chk.sv "$rtl"/checkers/jnd_lib_binds.sv)

case "$bench" in
  dma)
    top=tb_dma
    unit=jnd_dma
    files=("${common[@]}" "$rtl"/host/jnd_dma_queue.v "$rtl"/host/jnd_dma.v
      "$rtl"/checkers/jnd_axi_wr_chk.sv "$rtl"/checkers/jnd_dma_chk.sv
      "$here"/dma_binds.sv "$here"/tb_dma.sv)
    ;;
  host)
    top=tb_host
    unit=jnd_host
    files=(-GNUM_INPUTS="$inputs" -GNUM_ENGINES="$engines" -GUNIT_MASK="${HOST_UNITS:-5}" "${common[@]}" "$rtl"/host/jnd_host_counter.v "$rtl"/host/jnd_host_events.v
      "$rtl"/host/jnd_host_axil.v "$rtl"/host/jnd_host_regs.v "$rtl"/host/jnd_host_seq.v
      "$rtl"/host/jnd_host_ctx.v "$rtl"/host/jnd_host.v "$rtl"/checkers/jnd_axil_chk.sv "$rtl"/checkers/jnd_host_chk.sv
      "$here"/host_binds.sv "$here"/host_stubs.sv "$here"/tb_host.sv)
    ;;
  *)
    echo "run.sh: unknown bench $bench" >&2
    exit 2
    ;;
esac

random_start=()
if [ -n "${TWO_STATE:-}" ]; then
  random_start=(--two-state "$TWO_STATE")
  export TWO_STATE_MODULE="$unit"
fi

suffix=""
if [ "$bench" = host ] && [ "$inputs" != 6 ]; then
  suffix="_i$inputs"
fi
log="$work/run_s${seed}_e${engines}${suffix}${TWO_STATE:+_r$TWO_STATE}${HOST_UNITS:+_u$HOST_UNITS}.log"
status=0
BUILD="$work" "$here"/../../../tools/sim.sh --top "$top" --seed "$seed" "${random_start[@]}" -- "${files[@]}" \
  >"$log" 2>&1 || status=$?
cat "$log"
if [ "$status" -ne 0 ]; then
  echo "bench $bench: simulator exit $status"
  exit 1
fi
grep -q '^TEST PASSED' "$log" || { echo "bench $bench: no pass line"; exit 1; }
if grep -q '^ERROR' "$log"; then
  echo "bench $bench: errors in the log"
  exit 1
fi
