#!/usr/bin/env bash
# Simulation front end used by every bench: sim.sh --top TB --seed N [--two-state SEED] [--large] [--gate] [--] FILES/OPTIONS...
# SIM=poppy (default) or SIM=verilator. SIM_JOBS=N limits Verilator's compile jobs,
# SIM_COVERAGE_DIR=DIR builds with line and user coverage and writes one file per run there.
# SIM_COVERAGE_BUILD=DIR shares one build per key in DIR, and SIM_BUILD_ONLY=1 only builds.
set -euo pipefail
top=tb
seed=1
two_state=""
large=""
gate=""
build="${BUILD:-build}/sim"
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --two-state) two_state="$2"; shift 2 ;;
    --large) large=1; shift ;;
    --gate) gate=1; shift ;;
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

    # The whole block takes Poppy longer to compile than a short case takes to run,
    # so a large bench keeps its compiled image in the build folder for the next
    # run of the same sources. The cache is keyed by the sources' contents.
    if [ -n "$large" ]; then
      extra+=(--cache "$build/cache")
    fi
    # A netlist runs on the cells' functional models, with their specify blocks
    # and timing checks off, from X
    if [ -n "$gate" ]; then
      extra+=(-nospecify --threads "${SIM_JOBS:-2}" --build-threads "${SIM_JOBS:-2}")
    fi
    exec poppy sim --top "$top" --seed "$seed" "${extra[@]}" "${args[@]}"
    ;;
  verilator)
    if [ -n "$gate" ]; then
      echo "sim.sh: netlist runs need the four-state simulator, SIM=poppy" >&2
      exit 2
    fi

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
    options=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module "$top")

    # The whole block's C++ takes too long to optimize at the default level, so a
    # large build compiles it in small functions, at -O0 but for the per-cycle code.
    # That code at -O1 adds about a minute to the build and runs four times faster.
    if [ -n "$large" ]; then
      options+=(--output-split-cfuncs 300 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
    elif [ -n "${SIM_COVERAGE_BUILD:-}" ]; then
      # A coverage build of a unit bench splits its functions too, which keeps the
      # same coverage points. The acquisition bench then took 195 s of processor
      # time to build instead of 485 s, and its run 10% longer.
      options+=(--output-split-cfuncs 2000)
    fi
    coverage_run=()
    if [ -n "${SIM_COVERAGE_DIR:-}" ]; then
      options+=(--coverage-line --coverage-user)
      mkdir -p "$SIM_COVERAGE_DIR"
      coverage_file="$(mktemp --suffix=.dat -p "$(realpath "$SIM_COVERAGE_DIR")" "${top}_XXXXXXXX")"
      coverage_run=(+verilator+coverage+file+"$coverage_file")
    fi

    # Verilator's makefile compiles through ccache where it is installed. Cases of
    # a unit bench differ in a few file names, and every build compiles the same
    # runtime library, so most objects come from the cache.
    if command -v ccache >/dev/null; then
      export OBJCACHE=ccache
    fi

    # One build per set of options and sources. A build takes the lock alone and a
    # run holds it shared, so no binary is replaced under a run. Verilator skips the
    # build when no source has changed.
    # A coverage run (SIM_COVERAGE_BUILD) builds each key once into one folder and
    # runs without the lock. Otherwise the next run's build, which waits for the
    # lock alone, would hold back every run of the bench until the others end.
    # In the build pass a run whose build is already under way has nothing to do,
    # so it ends at once and frees its slot for the next build.
    key="$(printf '%s\n' "${options[@]}" ${compile_args[@]+"${compile_args[@]}"} | sha1sum | cut -c1-12)"
    obj="${SIM_COVERAGE_BUILD:-$build}/obj_${top}_$key"
    mkdir -p "$obj"

    # The test list's scheduler starts the coverage run of a test once every
    # build named in its build step's note is complete
    if [ -n "${SIM_COVERAGE_BUILD:-}" ] && [ -n "${SIM_BUILD_NOTE:-}" ]; then
      echo "$obj" >>"$SIM_BUILD_NOTE"
    fi
    exec 9>"$obj.lock"
    if [ -n "${SIM_BUILD_ONLY:-}" ] && [ -n "${SIM_COVERAGE_BUILD:-}" ]; then
      flock -n 9 || { echo "sim.sh: $obj is being built by another run"; exit 3; }
    else
      flock 9
    fi
    if [ -z "${SIM_COVERAGE_BUILD:-}" ] || [ ! -f "$obj.built" ]; then
      verilator "${options[@]}" -j "${SIM_JOBS:-$(nproc)}" -Mdir "$obj" ${compile_args[@]+"${compile_args[@]}"} >"$obj.log" 2>&1 ||
        { cat "$obj.log"; exit 2; }

      # A coverage build is never rebuilt, so only its binary is kept. The
      # precompiled headers alone take over 200 MB a build.
      if [ -n "${SIM_COVERAGE_BUILD:-}" ]; then
        find "$obj" -mindepth 1 ! -name "V$top" -delete
        touch "$obj.built"
      fi
    fi
    if [ -n "${SIM_COVERAGE_BUILD:-}" ]; then flock -u 9; else flock -s 9; fi

    # The build pass of a coverage run stops here, with an exit code that cuts
    # the bench script short
    if [ -n "${SIM_BUILD_ONLY:-}" ]; then
      echo "sim.sh: built $obj, not run"
      exit 3
    fi
    exec "$obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 ${coverage_run[@]+"${coverage_run[@]}"} \
      ${run_args[@]+"${run_args[@]}"}
    ;;
  *) echo "sim.sh: unknown SIM=$SIM" >&2; exit 2 ;;
esac
