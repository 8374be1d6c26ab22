#!/usr/bin/env bash
# Usage: top_verdict.sh TEST LOG RESULT "KNOWN_FAILURES"
# Prints PASS, KNOWN with the failed check kinds, or FAIL with its reason.
# RESULT is PASS when the run ended with the test's PASS line. A failing test
# prints one CHECK line per failed check kind and then CHECK test END n. It
# is a known failure only when those lines parse and its failed kinds are
# exactly its listed kinds. A crash or the watchdog leaves no END line or an
# %Error line, and a listed kind that passes fails too.
set -u -o pipefail
test=$1
log=$2
result=$3
known=$4

for entry in $known; do
  case $entry in
    *?:?*) ;;
    *) echo "FAIL known-failure entry '$entry' is not test:kind"; exit 0 ;;
  esac
done
listed=$(printf '%s\n' $known | sed -n "s/^$test:\(.*\)$/\1/p" | sort -u)

# A bound checker that fires is a kind of its own, sva.NAME, so a known
# firing can be listed. Such a test runs with a raised error limit (see
# run_top.sh), so that its other checks still run to its END line. The
# testbench's own $fatal comes after that line. Each grep below counts
# rather than quits at its first match, because a reader that quits early
# can kill the writer with SIGPIPE, which pipefail makes the result.
firing="%Error: .*Assertion failed in [^ ]*\.\([A-Za-z0-9_]*\): 'assert' failed"
judged=$(sed "/^CHECK $test END /q" "$log")
others=$(echo "$judged" | grep -e "%Error" -e "%Fatal" | grep -cv "$firing")
if [ "${others:-0}" -gt 0 ]; then
  echo "FAIL with a simulator or checker error"
  exit 0
fi
fired=$(echo "$judged" | sed -n "s/.*$firing.*/sva.\1/p" | sort -u)

if [ "$result" = PASS ] && [ -z "$fired" ]; then
  if [ -z "$listed" ]; then echo PASS; else echo "FAIL passes but is listed for" $listed; fi
  exit 0
fi
if [ -z "$listed" ]; then echo FAIL $fired; exit 0; fi
unparsed=$(grep "^CHECK " "$log" | grep -cv -e "^CHECK $test [a-z_]* FAIL$" -e "^CHECK $test END [0-9]*$")
if [ "${unparsed:-0}" -gt 0 ]; then
  echo "FAIL with an unparsed CHECK line"
  exit 0
fi

checks=$(sed -n "s/^CHECK $test \([a-z_]*\) FAIL$/\1/p" "$log" | sort -u)
count=$(sed -n "s/^CHECK $test END \([0-9]*\)$/\1/p" "$log")
if [ "$result" = PASS ]; then
  if [ -n "$checks" ] || [ -n "$count" ]; then echo "FAIL with check lines after its PASS line"; exit 0; fi
elif [ -z "$checks" ] || [ "$count" != "$(echo "$checks" | wc -l)" ]; then
  echo "FAIL without a complete list of failed checks"
  exit 0
fi
failed=$(printf '%s\n' $checks $fired | sort -u)
unlisted=$(comm -23 <(echo "$failed") <(echo "$listed"))
passed=$(comm -13 <(echo "$failed") <(echo "$listed"))
if [ -n "$unlisted" ]; then echo "FAIL on unlisted checks" $unlisted; exit 0; fi
if [ -n "$passed" ]; then echo "FAIL passes listed checks" $passed; exit 0; fi
echo KNOWN $failed
