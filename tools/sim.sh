#!/usr/bin/env bash
# Run one test in Poppy
# Usage: tools/sim.sh [--compile-only] FILELIST TOP SEED [PLUSARGS...], in the test's own folder
set -euo pipefail
mode=run
if [[ $1 == --compile-only ]]; then
  mode=compile
  shift
fi
filelist=$1
top=$2
seed=$3
shift 3

# Compile only, to tell a build error from a failing test
if [[ $mode == compile ]]; then
  exec poppy sim --lint-only -f "$filelist" --top "$top"
fi

# Compile and run with assertions on
exec poppy sim --threads 1 --build-threads 1 -f "$filelist" --top "$top" --seed "$seed" "$@"
