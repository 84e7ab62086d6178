#!/usr/bin/env bash
# Applies each mutant of the given units to a copy of rtl/ and runs its test
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
exec python3 "$here/mutants.py" run --build "${BUILD:-build}" --jobs "${JOBS:-$(nproc)}" "$@"
