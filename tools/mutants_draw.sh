#!/usr/bin/env bash
# Usage: tools/mutants_draw.sh [COUNT] [SEED] [UNITS]
# UNITS (space separated) limits the draw to those units' lines, for the
# share of a unit that joins later.
set -euo pipefail

count=${1:-30}
seed=${2:-crb-mutants-1}
# Runs on the repository that holds the current directory.
cd "$(git rev-parse --show-toplevel)"

table=dv/mutants/table.tsv
targets=dv/mutants/targets.txt
units="crb_sfe crb_eq crb_fdts crb_tr crb_vit crb_sync crb_frc crb_regs crb_itp"
draw_units=${3:-}

command -v openssl >/dev/null || { echo "mutants_draw: openssl is not on PATH" >&2; exit 1; }
compgen -G "rtl/*.v" >/dev/null || { echo "mutants_draw: no rtl/*.v" >&2; exit 1; }
if [ -f "$table" ] && grep -q "^# draw seed=$seed " "$table"; then
  echo "mutants_draw: seed $seed was drawn before; give a new seed" >&2
  exit 1
fi

# Fixed stream for shuf, so a seed always draws the same lines.
random_source() {
  openssl enc -aes-256-ctr -pass "pass:$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# CANDIDATE LINES
# A candidate is a logic line of rtl/*.v with at least one fault operator
# that applies. Comments, blank lines, includes, ports, parameters, plain
# declarations, generate loop headers and reset tests are skipped, because
# their faults only break elaboration or fail every test at once. So are
# constant resets of datapath registers, whose faults are mostly equivalent.
# Operators never touch index, width or replication-count expressions.
# A line is control when it names state, valid, enable, start or end of
# sector, reset, a counter, pointer, handshake or sequencer flag (the
# pattern below), and datapath otherwise. The fault is picked from the
# applicable operators, in list order, by the line number.
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in rtl/*.v; do
  base=$(basename "$file" .v)
  unit=crb_rdc
  for name in $units; do
    case "$base" in "$name" | "$name"_*) unit=$name ;; esac
  done
  UNIT=$unit FILE=$file perl -ne '
    chomp;
    my $line = $.;
    my $code = $_;
    $code =~ s{//.*$}{};
    next if $code =~ /\t/;
    $code =~ s/^\s+|\s+$//g;
    next if $code eq "";
    next if $code =~ /^(`|input\b|output\b|inout\b|localparam\b|parameter\b|module\b|endmodule\b|genvar\b|\.|\)|\()/;
    next if $code =~ /^(wire|reg|integer)\b/ && $code !~ /=/;
    next if $code =~ /^for\b/;
    next if $code =~ /^if \(!rst_n\)/;
    my @ops = (
      [q{ == }, q{ != }], [q{ != }, q{ == }], [q{ < }, q{ <= }], [q{ > }, q{ >= }],
      [q{ >= }, q{ > }], [q{ + }, q{ - }], [q{ - }, q{ + }], [q{ && }, q{ || }],
      [q{ || }, q{ && }], [q{ & }, q{ | }], [q{ | }, q{ & }], [q{1'\''b1}, q{1'\''b0}],
      [q{1'\''b0}, q{1'\''b1}],
    );
    my $class = $code =~ /(state|valid|vld|enable|_en\b|_en_|sos|eos|fsm|count|cnt|ptr|pending|lock|replay|commit|capture|drained|ready|first|last|abort|freeze|hold|gap|start|done|busy|tag|irq|err|rst)/i ? "control" : "datapath";
    next if $class eq "datapath" && $code =~ /^\w+(\[[^\]]*\])?\s*<?=\s*(\{\w+\{\d[\w\x27]*\}\}|\d[\w\x27]*);$/;
    my $mask = $code;
    $mask =~ s/\[[^\]]*\]/"#" x length($&)/ge;
    $mask =~ s/\{\([^{}]*?\)\s*\{/"#" x length($&)/ge;
    my @new;
    for my $op (@ops) {
      my ($from, $to) = @$op;
      my $index = index($mask, $from);
      next if $index < 0;
      my $text = $code;
      substr($text, $index, length $from) = $to;
      push @new, $text;
    }
    if ($mask =~ /^(.*?)(~|!)(?!=)(?=[\w(\$])/) { my $at = length $1; my $text = $code; substr($text, $at, 1) = ""; push @new, $text }
    if ($mask =~ /^(.*?\x27d)(\d+)/) { my $at = length $1; my $digits = $2; my $text = $code; substr($text, $at, length $digits) = $digits + 1; push @new, $text }
    if ($mask =~ /\?/ && $code =~ /^(.*\?\s*)([^?:;\[\]]+?)(\s*:\s*)([^?:;\[\]]+?)(\s*;)$/) { push @new, "$1$4$3$2$5" }
    next unless @new;
    my $text = $new[$line % @new];
    print join("\t", $ENV{FILE}, $line, $ENV{UNIT}, $class, $code, $text), "\n";
  ' "$file" >>"$candidates"
done

if [ -n "$draw_units" ]; then
  awk -F'\t' -v keep="$draw_units" 'BEGIN { n = split(keep, list, " "); for (i = 1; i <= n; i++) wanted[list[i]] = 1 }
              ($3 in wanted)' "$candidates" >"$candidates.new"
  mv "$candidates.new" "$candidates"
  [ -s "$candidates" ] || { echo "mutants_draw: no candidate lines in $draw_units" >&2; exit 1; }
fi

# Lines already in the table are not drawn again, by number or, for a row
# whose line has moved since its draw, by text.
if [ -f "$table" ]; then
  awk -F'\t' 'NR == FNR { if ($1 !~ /^#/ && $1 != "id") { seen[$2 FS $3] = 1; text[$2 FS $4] = 1 }; next }
              !(($1 FS $2) in seen) && !(($1 FS $5) in text)' "$table" "$candidates" >"$candidates.new"
  mv "$candidates.new" "$candidates"
fi

# DRAW
# shuf orders the candidates once. Each class then takes lines round robin
# over the units, in that order, until it has half of COUNT.
drawn=$(shuf --random-source=<(random_source "$seed") "$candidates" |
  awk -F'\t' -v half=$((count / 2)) -v rest=$((count - count / 2)) '
    {
      key = $4 SUBSEP $3
      queue[key, ++size[key]] = $0
      if (!(($4, $3) in known)) { known[$4, $3] = 1; order[$4, ++unit_count[$4]] = $3 }
    }
    END {
      quota["control"] = half
      quota["datapath"] = rest
      for (class in quota) {
        taken = 0
        progress = 1
        while (taken < quota[class] && progress) {
          progress = 0
          for (u = 1; u <= unit_count[class] && taken < quota[class]; u++) {
            key = class SUBSEP order[class, u]
            if (next_row[key] < size[key]) {
              print queue[key, ++next_row[key]]
              taken++
              progress = 1
            }
          }
        }
        if (taken < quota[class]) printf "mutants_draw: only %d %s lines\n", taken, class > "/dev/stderr"
      }
    }')

# TABLE
mkdir -p "$(dirname "$table")"
if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. tools/mutants_run.sh applies each row to its own copy of the"
    echo "# repository and runs the catching test there; the product RTL is never changed."
    echo "# Rows are added by tools/mutants_draw.sh, or by hand under a comment line that says"
    echo "# so, and are never rewritten by the tool. A row leaves only when its mutant does not"
    echo "# build or its line is gone."
    printf 'id\tfile\tline\told\tnew\ttest\tunit\tclass\n'
  } >"$table"
fi
last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
rows=$(printf '%s\n' "$drawn" | grep -c . || true)
echo "# draw seed=$seed rows=$rows" >>"$table"
printf '%s\n' "$drawn" | grep . | sort -t $'\t' -k1,1 -k2,2n |
  while IFS=$'\t' read -r file line unit class old new; do
    last=$((last + 1))
    test=-
    if [ -f "$targets" ]; then
      test=$(awk -v unit="$unit" '$1 == unit { print $2; exit }' "$targets")
      test=${test:--}
    fi
    printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$last" "$file" "$line" "$old" "$new" "$test" "$unit" "$class"
  done >>"$table"
echo "mutants_draw: added $rows rows to $table"
