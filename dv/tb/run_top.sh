#!/usr/bin/env bash
# Usage: run_top.sh SIM STIM_DIR OUT_DIR SEED JOBS "KNOWN_FAILURES" COVERAGE TEST...
# KNOWN_FAILURES holds test:kind entries, one per check kind that a listed
# test fails. COVERAGE is yes for an instrumented build, whose counters of
# passing runs and of known failures are kept in OUT_DIR/dat, and no
# otherwise. OUT_DIR/times gets each test's run time in milliseconds.
set -u -o pipefail
sim=$1
stim=$2
out=$3
seed=$4
jobs=$5
known=$6
coverage=$7
shift 7
if [ $# -eq 0 ]; then
  echo "run_top: no tests listed"
  exit 1
fi

rm -rf "$out/dat" "$out/run" "$out/log" "$out/times"
mkdir -p "$out/dat" "$out/run" "$out/log"

# RUNS
run_one() {
  local test=$1
  local log=$out/log/$test.log
  local counters=()
  local begin result
  [ "$coverage" = yes ] && counters=("+verilator+coverage+file+$out/run/$test.dat" +keep_counters)
  # A test listed for a checker that fires runs on past it to its END line.
  case " $known " in
    *" $test:sva."*) counters+=(+verilator+error+limit+100000) ;;
  esac
  begin=$(date +%s%3N)
  if "$sim" +verilator+rand+reset+2 "+verilator+seed+$seed" "+test=$test" "+stim=$stim/$test.stim" \
      "${counters[@]}" >"$log" 2>&1 &&
      grep -q "^TEST $test PASS" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  echo "$test $result $(($(date +%s%3N) - begin))"
}
export -f run_one
export sim stim out seed coverage known
printf '%s\n' "$@" | xargs -P "$jobs" -n 1 bash -c 'run_one "$0"' >"$out/results" || exit 1

# RESULTS
# dv/tb/top_verdict.sh judges each run against its test:kind entries.
for entry in $known; do
  case " $* " in
    *" ${entry%%:*} "*) ;;
    *) echo "  FAIL known-failure entry '$entry' names no test of this run"; exit 1 ;;
  esac
done

status=0
for test in "$@"; do
  result=$(sed -n "s/^$test \(PASS\|FAIL\) [0-9]*$/\1/p" "$out/results")
  sed -n "s/^$test \(PASS\|FAIL\) \([0-9]*\)$/$test \2/p" "$out/results" >>"$out/times"
  log=$out/log/$test.log
  outcome=$("$(dirname "$0")/top_verdict.sh" "$test" "$log" "$result" "$known")
  case $outcome in
    PASS | KNOWN*)
      if [ "$coverage" = yes ] && ! mv "$out/run/$test.dat" "$out/dat/"; then
        echo "  FAIL $test wrote no counters"; status=1
      elif [ "$outcome" = PASS ]; then
        echo "  PASS $test"
      else
        echo "  KNOWN FAIL $test on ${outcome#KNOWN } (log $log)"
      fi ;;
    *)
      rm -f "$out/run/$test.dat"; echo "  FAIL $test${outcome#FAIL} (log $log)"; status=1 ;;
  esac
done
exit $status
