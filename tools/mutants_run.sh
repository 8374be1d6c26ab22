#!/usr/bin/env bash
# Usage: tools/mutants_run.sh BUILD
# MUTANT_UNITS (space separated, or "all") replaces dv/mutants/units.txt and
# MUTANT_ROWS (space separated ids) keeps only those rows, for scratch runs.
set -euo pipefail

build=$(realpath -m "${1:?usage: tools/mutants_run.sh BUILD}")
timeout_s=${MUTANT_TIMEOUT:-900}
jobs=${MUTANT_JOBS:-$(nproc)}
proof_jobs=${MUTANT_PROOF_JOBS:-2}
# Runs on the repository that holds the current directory.
root=$(git rev-parse --show-toplevel)
cd "$root"

table=dv/mutants/table.tsv
units_file=dv/mutants/units.txt
waivers=dv/mutants/waivers.tsv
proofs=dv/mutants/proofs
work=$build/mutants

fail() {
  echo "mutants_run: $*" >&2
  exit 1
}

[ -f "$table" ] || fail "no $table"
if [ -n "${MUTANT_UNITS:-}" ]; then
  units=$(tr ' ' '\n' <<<"$MUTANT_UNITS" | awk 'NF')
else
  [ -f "$units_file" ] || fail "no $units_file, so no unit's mutants are listed to run"
  units=$(grep -v '^\s*#' "$units_file" | awk 'NF { print $1 }')
fi
[ -n "$units" ] || fail "no unit is listed"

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
rows=$(awk -F'\t' -v units="$units" -v only="${MUTANT_ROWS:-}" '
  BEGIN {
    split(units, list, "\n"); for (i in list) keep[list[i]] = 1
    n = split(only, ids, " "); for (i = 1; i <= n; i++) pick[ids[i]] = 1
  }
  $1 ~ /^M[0-9]+$/ && (keep["all"] || ($7 in keep)) && (n == 0 || ($1 in pick))' "$table")
[ -n "$rows" ] || fail "no rows of the listed units in $table"

# C++ CACHE
# Every copy compiles through the cache of this build folder, where the
# Makefile finds ccache, so a mutant compiles only the generated files its
# change touched.
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}

# SOURCE COPY
# Tracked and new files of the working tree, without ignored build output.
# The copies keep the file times, so make sees the stimulus seeded below as
# it sees it in this tree.
rm -rf "$work"
mkdir -p "$work/source"
git ls-files -z --cached --others --exclude-standard |
  while IFS= read -r -d '' file; do
    [ -e "$file" ] || [ -L "$file" ] && printf '%s\0' "$file"
  done | xargs -0 cp -P --preserve=timestamps --parents -t "$work/source"

# The models are compiled with the flags of make test, so the baselines take
# their objects from the cache that make test filled. At -O0 a top-level
# mutant recompiled more of the generated files and its tests ran about four
# times slower.
run_target() { # directory target log
  (cd "$1" && timeout "$timeout_s" make --no-print-directory "$2" BUILD="$1/build") >"$3" 2>&1
}

# BASELINE
# Each catching test must pass on the unchanged copy, or its kills mean
# nothing. The baselines run side by side, MUTANT_JOBS at a time. A passing
# baseline keeps its build folder, which seeds every mutant of that test.
# Make then rebuilds only what depends on the mutated file, which is newer
# than every output, so the stimulus and model vectors are made once. The folder stays in
# place until the end, because some case lists name their files by
# absolute path.
#
# Stimulus and case files already made in this build folder are copied
# into each baseline. Make still remakes any of them that is older than its
# sources, so a stale file is never used. Case lists that name their files
# by absolute path are left to make.
seeds="top/stim unit/fdts/cases"
baseline_one() { # target
  local seed begin
  cp -a "$work/source" "$work/baseline-$1"
  for seed in $seeds; do
    if [ -d "$build/$seed" ]; then
      mkdir -p "$work/baseline-$1/build/$(dirname "$seed")"
      cp -a "$build/$seed" "$work/baseline-$1/build/$seed"
    fi
  done
  begin=$(date +%s)
  if run_target "$work/baseline-$1" "$1" "$work/baseline-$1.log"; then
    echo pass >"$work/baseline-$1.part"
  else
    echo fail >"$work/baseline-$1.part"
  fi
  echo "mutants_run: baseline $1 $(cat "$work/baseline-$1.part") in $(($(date +%s) - begin)) s"
  mv "$work/baseline-$1.part" "$work/baseline-$1.result"
}
# A single top-level test uses the baseline of the whole top-level suite,
# which builds the same model and stimulus and runs that test among the rest.
baseline_of() { # target
  case $1 in
    test-top-*) echo test-top ;;
    *) echo "$1" ;;
  esac
}
targets=$(printf '%s\n' "$rows" | cut -f6 | grep -v '^-$' |
  while read -r target; do baseline_of "$target"; done | sort -u || true)
for target in $targets; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 2; done
  baseline_one "$target" &
done

# MUTANTS
# Each mutant runs in its own copy and writes its result line to its own
# file. A mutant starts once its test's baseline has finished.
mutant_one() { # id file line old new target unit
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6 unit=$7
  local copy=$work/$id result rc run_name baseline= base begin build_s=- run_s=-
  base=$(baseline_of "$target")
  cp -a "$work/source" "$copy"
  result=
  [ "$target" != "-" ] && baseline=$(cat "$work/baseline-$base.result")
  if [ "$target" = "-" ]; then
    result=no-test
  elif [ "$baseline" != pass ]; then
    result=baseline-fail
  elif [[ $target == test-top-* ]] &&
    ! grep -q "^TEST ${target#test-top-} PASS" \
      "$work/baseline-$base/build/top/log/${target#test-top-}.log" 2>/dev/null; then
    # The suite's baseline passes with its listed known failures, but a
    # test that fails without the mutant cannot catch one.
    result=baseline-fail
  elif ! OLD=$old NEW=$new LINE=$line perl -e '
      # The row names its line by number and text. Edits above it move the
      # text, so a row whose number no longer matches takes the line that
      # still holds exactly that text. Where several do, the one nearest the
      # recorded number is taken, and a tie counts as gone.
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
      my $want = $ENV{LINE} - 1;
      my @near = sort { abs($a - $want) <=> abs($b - $want) } @hits;
      my $at = -1;
      if (@near == 1 || (@near > 1 && abs($near[0] - $want) < abs($near[1] - $want))) {
        $at = $near[0];
      }
      if ($at >= 0) {
        my ($indent) = $lines[$at] =~ /^(\s*)/;
        $lines[$at] = $indent . $ENV{NEW} . "\n";
      }
      open(my $out, ">", $path) or die "$path: $!";
      print $out @lines;
      close $out;
      exit($at >= 0 ? 0 : 1);' "$copy/$file"; then
    result=line-gone
  else
    # Build on its own first, because a build that fails is no kill.
    rm -rf "$copy/build"
    cp -a "$work/baseline-$base/build" "$copy/build"
    begin=$(date +%s)
    rc=0
    run_target "$copy" "mutant-build-$target" "$copy/build.log" || rc=$?
    build_s=$(($(date +%s) - begin))
    if [ "$rc" = 124 ]; then
      result=timeout
    elif [ "$rc" != 0 ]; then
      result=no-build
    else
      # test-top stops at its first failure here, see dv/tb/mutants.mk
      run_name=$target
      [ "$target" = test-top ] && run_name=mutant-test-top
      begin=$(date +%s)
      rc=0
      run_target "$copy" "$run_name" "$copy/test.log" || rc=$?
      run_s=$(($(date +%s) - begin))
      case $rc in
        0) result=survived ;;
        124) result=timeout ;;
        *) result=killed ;;
      esac
    fi
  fi

  # A survivor with a committed eqy proof is equivalent only if the proof
  # runs and passes on this copy against the unchanged source.
  if [ "$result" = survived ] && [ -f "$proofs/$id.eqy" ]; then
    mkdir -p "$copy/eqy"
    sed -e "s|@GOLD@|$work/source|g" -e "s|@GATE@|$copy|g" "$proofs/$id.eqy" >"$copy/eqy/$id.eqy"
    rc=0
    (cd "$copy/eqy" && timeout "$timeout_s" eqy -f -j "$proof_jobs" "$id.eqy") >"$copy/eqy.log" 2>&1 || rc=$?
    if [ "$rc" = 0 ] && grep -q 'DONE (PASS, rc=0)' "$copy/eqy.log"; then
      result="equivalent (eqy)"
    else
      result="survived (eqy proof failed, rc $rc)"
    fi
  fi
  if [ "$result" = survived ] && [ -n "${waived[$id]:-}" ]; then
    result="survived (waived: ${waived[$id]})"
  fi
  if [ "$result" = killed ]; then
    grep -m 1 -E '^(  )?FAIL|%Error|Assertion failed|FAIL' "$copy/test.log" >"$work/$id.why" || true
    rm -rf "$copy"
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$target" "$result" "$build_s" "$run_s" >"$work/$id.result"
}

# Rows with a proof go first, because the proof is the longest step.
pending=()
while IFS=$'\t' read -r id file line old new target unit class; do
  if [ -f "$proofs/$id.eqy" ]; then
    pending=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$target"$'\t'"$unit" "${pending[@]}")
  else
    pending+=("$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$target"$'\t'"$unit")
  fi
done <<<"$rows"

while [ "${#pending[@]}" -gt 0 ]; do
  started=no
  waiting=()
  for entry in "${pending[@]}"; do
    IFS=$'\t' read -r id file line old new target unit <<<"$entry"
    if [ "$started" = no ] && [ "$(jobs -rp | wc -l)" -lt "$jobs" ] &&
      { [ "$target" = "-" ] || [ -f "$work/baseline-$(baseline_of "$target").result" ]; }; then
      mutant_one "$id" "$file" "$line" "$old" "$new" "$target" "$unit" &
      started=yes
    else
      waiting+=("$entry")
    fi
  done
  pending=("${waiting[@]+"${waiting[@]}"}")
  [ "$started" = yes ] || sleep 2
done
wait

for target in $targets; do
  if [ "$(cat "$work/baseline-$target.result")" != pass ]; then
    echo "mutants_run: $target fails without a mutant, see $work/baseline-$target.log" >&2
  fi
done

results=$work/results.tsv
printf 'id\tunit\ttest\tresult\tbuild_s\trun_s\n' >"$results"
status=0
while IFS=$'\t' read -r id rest; do
  if [ ! -f "$work/$id.result" ]; then
    printf '%s\t-\t-\tno-result\t-\t-\n' "$id" | tee -a "$results"
    status=1
    continue
  fi
  tee -a "$results" <"$work/$id.result"
  case $(cut -f4 "$work/$id.result") in
    killed | "equivalent (eqy)" | "survived (waived:"*) ;;
    *) status=1 ;;
  esac
done <<<"$rows"
rm -rf "$work"/baseline-*/

# SUMMARY
echo
echo "mutants summary ($results)"
cut -f4 "$results" | tail -n +2 | sed 's/ (.*//' | sort | uniq -c
exit "$status"
