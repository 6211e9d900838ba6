#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : runs the top-level tests of tests.list
# ============================================================================
#
# The simulator comes from the environment, in one of two forms:
#   SIM_CMD        compiles and runs in one call, with SIM_TOP_FLAG and
#                  SIM_SEED_FLAG
#   SIM_BUILD      compiles into the folder @DIR@, once per build, and
#   SIM_RUN        runs the program in @DIR@ with the seed @SEED@
# SIM_RANDOM_INIT holds the options of a random initial state (@SEED@ is
# replaced) and is added for random_init only. SIM_LABEL names the log folder.
# TEST_JOBS, or else JOBS, tests run at once. They start in the order of
# TEST_TIMES, longest first, so that no long test is left to run alone at the
# end.

set -u
cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
JOBS=${TEST_JOBS:-${JOBS:-$(nproc)}}
LABEL=${SIM_LABEL:-sim}
LIST=${TESTS_LIST:-dv/tb/tests.list}
FILTER=${TESTS:-}
TIMEOUT=${TEST_TIMEOUT:-5400}
TIMES=${TEST_TIMES:-dv/tb/test_times.txt}
LOGS=$BUILD/tb/$LABEL
ENDCAP_DEFINE=${SIM_ENDCAP_DEFINE:-+define+LUL_ENDCAP}

mkdir -p "$LOGS"

if [ -z "${SIM_CMD:-}" ] && [ -z "${SIM_BUILD:-}" ]; then
  echo "run_tests.sh: set SIM_CMD, or SIM_BUILD and SIM_RUN" >&2
  exit 2
fi

fill() {
  local text=$1
  text=${text//@DIR@/$2}
  text=${text//@SEED@/$3}
  printf '%s' "$text"
}

# ----------------------------------------------------------------------------
# Compile once per build for a two-step simulator
# ----------------------------------------------------------------------------

define_of() {
  [ "$1" = endcap ] && printf '%s' "$ENDCAP_DEFINE"
}

# Both builds compile at once, because most of a compile runs on one core.
if [ -n "${SIM_BUILD:-}" ]; then
  builds=()
  for build in barrel endcap; do
    grep -Eq "^[^#]*[[:space:]]$build[[:space:]]" "$LIST" || continue
    dir=$LOGS/$build
    mkdir -p "$dir"
    # shellcheck disable=SC2046
    $(fill "$SIM_BUILD" "$dir" 0) -f dv/tb/files.f $(define_of $build) \
      > "$LOGS/build_$build.log" 2>&1 &
    builds+=("$build:$!")
  done
  broken=0
  for entry in "${builds[@]}"; do
    if ! wait "${entry#*:}"; then
      tail -30 "$LOGS/build_${entry%%:*}.log"
      broken=1
    fi
  done
  if [ $broken -ne 0 ]; then
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

# ----------------------------------------------------------------------------
# One test
# ----------------------------------------------------------------------------

run_one() {
  local test=$1 build=$2 seed=$3 expect=$4
  local log=$LOGS/${test}_${build}_${seed}.log
  local extra=""
  local status spent
  local TIMEFORMAT='%R %U %S'

  if [ "$test" = random_init ]; then
    extra=$(fill "${SIM_RANDOM_INIT:-}" "" "$seed")
  fi

  # shellcheck disable=SC2086
  if [ -n "${SIM_BUILD:-}" ]; then
    { time timeout "$TIMEOUT" $(fill "$SIM_RUN" "$LOGS/$build" "$seed") $extra +TEST="$test" \
        > "$log" 2>&1; } 2> "$log.time"
  else
    { time timeout "$TIMEOUT" $SIM_CMD -f dv/tb/files.f $(define_of "$build") \
        "${SIM_TOP_FLAG:---top}" tb_top "${SIM_SEED_FLAG:---seed}" "$seed" $extra \
        +TEST="$test" > "$log" 2>&1; } 2> "$log.time"
  fi
  status=$?

  # wall and CPU seconds
  spent=$(awk '{ printf "%.0f %.0f", $1, $2 + $3 }' "$log.time")
  rm -f "$log.time"
  echo "$test $build $seed $spent" >> "$LOGS/times.raw"

  if [ $status -eq 0 ] && grep -q "^TEST $test PASSED" "$log"; then
    [ "$expect" = known ] && echo "PASS   $test $build $seed (listed as known)" || \
      echo "PASS   $test $build $seed"
  elif [ "$expect" = known ]; then
    echo "KNOWN  $test $build $seed"
  elif [ $status -eq 124 ]; then
    echo "FAIL   $test $build $seed  timed out after $TIMEOUT s ($log)"
  else
    echo "FAIL   $test $build $seed  ($log)"
  fi
}

# ----------------------------------------------------------------------------
# Every line of the list, JOBS at a time
# ----------------------------------------------------------------------------

# Lines missing from the times file start first, since they may be long.
ordered() {
  awk 'FILENAME == ARGV[1] { if ($1 !~ /^#/ && NF >= 5) cpu[$1 " " $2 " " $3] = $5; next }
       /^[[:space:]]*(#|$)/ { next }
       { key = $1 " " $2 " " $3
         printf "%d %d %s\n", (key in cpu) ? cpu[key] : 1000000, FNR, $0 }' \
    "$1" "$LIST" | sort -s -k1,1nr -k2,2n | cut -d' ' -f3-
}

[ -f "$TIMES" ] || TIMES=/dev/null
results=$LOGS/results.txt
: > "$results"
: > "$LOGS/times.raw"
while read -r test build seed expect _; do
  if [ -n "$FILTER" ] && ! grep -qw -- "$test" <<< "$FILTER"; then continue; fi
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
  run_one "$test" "$build" "$seed" "$expect" | tee -a "$results" &
done < <(ordered "$TIMES")
wait

# Seconds of this run, in the form of the times file
{
  echo "# test build seed wall_s cpu_s, written by dv/tb/run_tests.sh ($LABEL, JOBS=$JOBS)"
  sort -k5,5nr "$LOGS/times.raw"
} > "$LOGS/times.txt"
rm -f "$LOGS/times.raw"

passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
known=$(grep -c '^KNOWN' "$results")
[ "$known" -gt 0 ] && echo "$known known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ $((passed + known)) -gt 0 ]
