#!/usr/bin/env bash
# Usage: tools/mutants_run.sh BUILD
set -euo pipefail

build=$(realpath -m "${1:?usage: tools/mutants_run.sh BUILD}")
timeout_s=${MUTANT_TIMEOUT:-900}
jobs=${MUTANT_JOBS:-4}
# Runs on the repository that holds the current directory.
root=$(git rev-parse --show-toplevel)
cd "$root"

table=dv/mutants/table.tsv
units_file=dv/mutants/units.txt
waivers=dv/mutants/waivers.tsv
work=$build/mutants

fail() {
  echo "mutants_run: $*" >&2
  exit 1
}

[ -f "$table" ] || fail "no $table"
[ -f "$units_file" ] || fail "no $units_file, so no unit's mutants are listed to run"
units=$(grep -v '^\s*#' "$units_file" | awk 'NF { print $1 }')
[ -n "$units" ] || fail "$units_file lists no unit"

# WAIVERS
# At most two survivors may be waived, each with its reason.
declare -A waived=()
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    [[ -z "$id" || "$id" == \#* ]] && continue
    [ -n "${reason// /}" ] || fail "waiver $id has no reason"
    waived[$id]=$reason
  done <"$waivers"
fi
[ "${#waived[@]}" -le 2 ] || fail "${#waived[@]} waivers, at most 2 are allowed"

# ROWS
rows=$(awk -F'\t' -v units="$units" '
  BEGIN { split(units, list, "\n"); for (i in list) keep[list[i]] = 1 }
  $1 ~ /^M[0-9]+$/ && ($7 in keep)' "$table")
[ -n "$rows" ] || fail "no rows of the listed units in $table"

# SOURCE COPY
# Tracked and new files of the working tree, without ignored build output.
rm -rf "$work"
mkdir -p "$work/source"
git ls-files -z --cached --others --exclude-standard |
  while IFS= read -r -d '' file; do
    [ -e "$file" ] || [ -L "$file" ] && printf '%s\0' "$file"
  done | xargs -0 cp -P --parents -t "$work/source"

run_target() { # directory target log
  (cd "$1" && timeout "$timeout_s" make --no-print-directory "$2" BUILD="$1/build") >"$3" 2>&1
}

# BASELINE
# Each catching test must pass on the unchanged copy, or its kills mean
# nothing. The baselines run side by side.
baseline_one() { # target
  cp -a "$work/source" "$work/baseline-$1"
  if run_target "$work/baseline-$1" "$1" "$work/baseline-$1.log"; then
    echo pass >"$work/baseline-$1.result"
  else
    echo fail >"$work/baseline-$1.result"
  fi
  rm -rf "$work/baseline-$1"
}
declare -A baseline=()
targets=$(printf '%s\n' "$rows" | cut -f6 | sort -u | grep -v '^-$' || true)
for target in $targets; do
  baseline_one "$target" &
done
wait
for target in $targets; do
  baseline[$target]=$(cat "$work/baseline-$target.result")
  if [ "${baseline[$target]}" != pass ]; then
    echo "mutants_run: $target fails without a mutant, see $work/baseline-$target.log" >&2
  fi
done

# MUTANTS
# Each mutant runs in its own copy, MUTANT_JOBS at a time, and writes its
# result line to its own file.
mutant_one() { # id file line old new target unit
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6 unit=$7
  local copy=$work/$id result rc
  cp -a "$work/source" "$copy"
  result=
  if [ "$target" = "-" ]; then
    result=no-test
  elif [ "${baseline[$target]:-}" != pass ]; then
    result=baseline-fail
  elif ! OLD=$old NEW=$new LINE=$line perl -e '
      # The row names its line by number and text. Edits above it move the
      # text, so a row whose number no longer matches takes the line nearest
      # to that number that still holds exactly the text, and is gone if no
      # line does.
      my $path = $ARGV[0];
      open(my $in, "<", $path) or die "$path: $!";
      my @lines = <$in>;
      close $in;
      my @hits;
      for my $i (0 .. $#lines) {
        my ($code) = $lines[$i] =~ /^\s*(.*?)\s*$/;
        $code =~ s{\s*//.*$}{};
        push @hits, $i if $code eq $ENV{OLD};
      }
      my @near = sort { abs($a - $ENV{LINE} + 1) <=> abs($b - $ENV{LINE} + 1) } @hits;
      my $at = @near ? $near[0] : -1;
      if ($at >= 0) {
        my ($indent) = $lines[$at] =~ /^(\s*)/;
        $lines[$at] = $indent . $ENV{NEW} . "\n";
      }
      open(my $out, ">", $path) or die "$path: $!";
      print $out @lines;
      close $out;
      exit($at >= 0 ? 0 : 1);' "$copy/$file"; then
    result=line-gone
  elif ! (cd "$copy" && make --no-print-directory lint-verilator-sim BUILD="$copy/build") \
    >"$copy/build.log" 2>&1; then
    result=no-build
  else
    rc=0
    run_target "$copy" "$target" "$copy/test.log" || rc=$?
    case $rc in
      0) result=survived ;;
      124) result=timeout ;;
      *) result=killed ;;
    esac
  fi
  if [ "$result" = survived ] && [ -n "${waived[$id]:-}" ]; then
    result="survived (waived: ${waived[$id]})"
  fi
  [ "$result" = killed ] && rm -rf "$copy"
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$target" "$result" >"$work/$id.result"
}

while IFS=$'\t' read -r id file line old new target unit class; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  mutant_one "$id" "$file" "$line" "$old" "$new" "$target" "$unit" &
done <<<"$rows"
wait

results=$work/results.tsv
printf 'id\tunit\ttest\tresult\n' >"$results"
status=0
while IFS=$'\t' read -r id rest; do
  if [ ! -f "$work/$id.result" ]; then
    printf '%s\t-\t-\tno-result\n' "$id" | tee -a "$results"
    status=1
    continue
  fi
  tee -a "$results" <"$work/$id.result"
  case $(cut -f4 "$work/$id.result") in
    killed | "survived (waived:"*) ;;
    *) status=1 ;;
  esac
done <<<"$rows"

# SUMMARY
echo
echo "mutants summary ($results)"
cut -f4 "$results" | tail -n +2 | sed 's/ (waived.*//' | sort | uniq -c
exit "$status"
