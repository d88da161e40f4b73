#!/usr/bin/env bash
# Run one test in Poppy
# Usage: tools/sim.sh FILELIST TOP SEED [PLUSARGS...], in the test's own folder
set -euo pipefail
filelist=$1
top=$2
seed=$3
shift 3

# Compile and run with assertions on
exec poppy sim -f "$filelist" --top "$top" --seed "$seed" "$@"
