#!/usr/bin/env bash
# ============================================================================
# run_test.sh : runs one coverage-built test with its own data file
# ============================================================================
# Usage: run_test.sh DIR SEED ARGS...   (ARGS hold +TEST=NAME)

set -u
dir=$1
seed=$2
shift 2

test=unnamed
for arg in "$@"; do
  case "$arg" in +TEST=*) test=${arg#+TEST=} ;; esac
done

mkdir -p "$dir/data"
exec "$dir/tb" +verilator+seed+"$seed" +verilator+coverage+file+"$dir/data/${test}_${seed}.dat" "$@"
