#!/usr/bin/env bash
# Draws mutant lines with shuf and appends their rows to dv/mutants/mutants.tsv
set -euo pipefail

usage() {
  echo "usage: dv/mutants/draw.sh [-s SEED] [-c REVISION] control|datapath COUNT TEST UNIT..." >&2
  echo "A unit is a folder of rtl/ or one module, as in rtl/*/jnd_<unit>.v." >&2
  echo "With -c, only lines added or changed since REVISION are drawn." >&2
  exit 2
}

seed=jundiai
since=
while getopts "s:c:" option; do
  case $option in
    s) seed=$OPTARG ;;
    c) since=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ $# -ge 4 ] || usage
class=$1
count=$2
test_name=$3
shift 3

here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../.." && pwd)
cd "$repo"

if ! python3 dv/run_tests.py --print-command "$test_name" >/dev/null; then
  echo "draw: $test_name is not a test of dv/tests.list" >&2
  exit 1
fi

# shuf reads its randomness from a byte stream seeded by the draw's seed, so a
# draw repeats exactly on any machine
seeded_bytes() {
  python3 -c 'import random, sys
generator = random.Random(sys.argv[1])
out = sys.stdout.buffer
for _ in range(256):
    out.write(generator.randbytes(4096))' "$1" 2>/dev/null
}

candidates=$(python3 "$here/mutants.py" candidates --class "$class" ${since:+--changed-since "$since"} "$@")
available=$(printf '%s' "$candidates" | grep -c . || true)
if [ "$available" -lt "$count" ]; then
  echo "draw: only $available $class lines left in $*, $count asked for" >&2
  exit 1
fi

printf '%s\n' "$candidates" \
  | shuf -n "$count" --random-source=<(seeded_bytes "$seed:$class:$*") \
  | python3 "$here/mutants.py" add --class "$class" --test "$test_name" --seed "$seed"
