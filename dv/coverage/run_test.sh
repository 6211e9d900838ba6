#!/usr/bin/env bash
# ============================================================================
# run_test.sh : runs one coverage-built test with its own data file
# ============================================================================
# Usage: run_test.sh DIR SEED ARGS...   (ARGS hold +TEST=NAME)
#        run_test.sh --built DIR ...    (fails unless the model in DIR exists)

set -u

if [ "$1" = --built ]; then
  [ -x "$2/tb" ] || { echo "no coverage model in $2" >&2; exit 1; }
  exit 0
fi

dir=$1
seed=$2
shift 2

test=unnamed
for arg in "$@"; do
  case "$arg" in +TEST=*) test=${arg#+TEST=} ;; esac
done

# The raw file names an instance and a parameter set at every point. It is
# summed over both before it is kept, which takes about a third off it.
mkdir -p "$dir/data"
raw=$dir/data/${test}_${seed}.raw
"$dir/tb" +verilator+seed+"$seed" +verilator+coverage+file+"$raw" "$@"
status=$?

if [ -f "$raw" ]; then
  "${PYTHON:-python3}" "$(dirname "$0")/compact.py" "$raw" "$dir/data/${test}_${seed}.dat" || status=1
  rm -f "$raw"
elif [ $status -eq 0 ]; then
  echo "no coverage data written to $raw"
  status=1
fi
exit $status
