#!/usr/bin/env bash
# Usage: top_verdict.sh TEST LOG RESULT "KNOWN_FAILURES"
# Prints PASS, KNOWN with the failed check kinds, or FAIL with its reason.
# RESULT is PASS when the run ended with the test's PASS line. A failing test
# prints one CHECK line per failed check kind and then CHECK test END n. It
# is a known failure only when those lines parse and its failed kinds are
# exactly its listed kinds. A crash, a checker that fires or the watchdog
# leaves no END line or an %Error line, and a listed kind that passes fails
# too.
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

if [ "$result" = PASS ]; then
  if [ -z "$listed" ]; then echo PASS; else echo "FAIL passes but is listed for" $listed; fi
  exit 0
fi
if [ -z "$listed" ]; then echo FAIL; exit 0; fi
# The testbench's own $fatal comes after the END line. Each grep below
# counts rather than quits at its first match, because a reader that quits
# early can kill the writer with SIGPIPE, which pipefail makes the result.
errors=$(sed "/^CHECK $test END /q" "$log" | grep -c -e "%Error" -e "%Fatal")
if [ "${errors:-0}" -gt 0 ]; then
  echo "FAIL with a simulator or checker error"
  exit 0
fi
unparsed=$(grep "^CHECK " "$log" | grep -cv -e "^CHECK $test [a-z_]* FAIL$" -e "^CHECK $test END [0-9]*$")
if [ "${unparsed:-0}" -gt 0 ]; then
  echo "FAIL with an unparsed CHECK line"
  exit 0
fi

failed=$(sed -n "s/^CHECK $test \([a-z_]*\) FAIL$/\1/p" "$log" | sort -u)
count=$(sed -n "s/^CHECK $test END \([0-9]*\)$/\1/p" "$log")
if [ -z "$failed" ] || [ "$count" != "$(echo "$failed" | wc -l)" ]; then
  echo "FAIL without a complete list of failed checks"
  exit 0
fi
unlisted=$(comm -23 <(echo "$failed") <(echo "$listed"))
passed=$(comm -13 <(echo "$failed") <(echo "$listed"))
if [ -n "$unlisted" ]; then echo "FAIL on unlisted checks" $unlisted; exit 0; fi
if [ -n "$passed" ]; then echo "FAIL passes listed checks" $passed; exit 0; fi
echo KNOWN $failed
