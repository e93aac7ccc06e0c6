#!/usr/bin/env bash
# Draws the mutant table: 15 control and 15 data lines of the RTL, one fault each.
#
# Candidates are the single-line statements of the committed rtl/dh_*.sv files other than the packages:
# continuous assignments, procedural assignments and if conditions, outside port lists, declarations,
# comments, instance connections and assertion macros. A line is control when one of its identifiers has
# an underscore-separated word from CONTROL_WORDS, and data otherwise. Each class is shuffled with shuf
# fed by a fixed seed word, and the first 15 lines that an operator changes are kept. The operator is the
# first of this list that applies to the assigned value or the tested condition:
#   1 swap == and !=        2 swap < and <=, > and >=   3 swap && and ||     4 swap binary & and |
#   5 swap binary + and -   6 invert an if condition    7 swap 1'b1 and 1'b0, '1 and '0
#   8 shift amount plus one 9 replace the assigned value with '0
# A row's test is the first random test (else the first test) of the unit's own testbench (dv/unit/NAME
# for rtl/dh_NAME.sv), else of the smallest unit testbench whose file list holds the row's file, else the
# top-level test default_k12_mixed (all modulations, K = 12, random backpressure).
#
# Usage: dv/mutants/draw.sh [--output FILE] [--seed WORD] [--append] [--control N] [--data N]
#                           [--block detector|estimator]
# --block picks the block's RTL files, its default table and its top-level test: the detector's rtl/dh_*.sv
# without rtl/dh_est_*.sv into mutants.tsv, or the channel estimator's rtl/dh_est_*.sv into est_mutants.tsv,
# whose top-level test is est_top/random_mix_a, with row IDs E01 on.
# The table is drawn once; --append adds rows for lines not yet in it, and nothing is ever redrawn.
# New rows are numbered after the highest ID ever committed in the table, so retired IDs stay retired.
# --control and --data set how many lines of each class a draw adds (15 each by default), so that a
# later draw can bring the live rows back to 15 of each.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

output=""
block=detector
seed=dunhuang
append=0
count_control=15
count_data=15
top_test=default_k12_mixed
# Whole words only: re and im name the halves of complex values here
CONTROL_WORDS="valid ready state count ptr credit bank last busy start end alloc pending en done full empty
  pop push issue accept commit rst"

while [ $# -gt 0 ]; do
  case "$1" in
    --output) output=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --append) append=1; shift ;;
    --control) count_control=$2; shift 2 ;;
    --data) count_data=$2; shift 2 ;;
    --block) block=$2; shift 2 ;;
    *) echo "usage: $0 [--output FILE] [--seed WORD] [--append] [--control N] [--data N] [--block B]" >&2
       exit 2 ;;
  esac
done

case "$block" in
  detector) default_output=dv/mutants/mutants.tsv; file_filter='^rtl/dh_est_'; id_prefix=M ;;
  estimator) default_output=dv/mutants/est_mutants.tsv; file_filter='^rtl/dh_(?!est_)'; top_test=random_mix_a; id_prefix=E ;;
  *) echo "ERROR: unknown block $block" >&2; exit 2 ;;
esac
[ -n "$output" ] || output=$default_output

if [ -e "$output" ] && [ "$append" = 0 ]; then
  echo "ERROR: $output exists; the table is drawn once (use --append to add rows)" >&2
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Candidate lines: file, line, class, trimmed text
mapfile -t rtl_files < <(git ls-files 'rtl/dh_*.sv' | grep -v -E '_pkg\.sv$' | grep -v -P "$file_filter" | sort)
if [ ${#rtl_files[@]} -eq 0 ]; then
  echo "ERROR: no RTL files found" >&2
  exit 1
fi

for file in "${rtl_files[@]}"; do
  awk -v file="$file" -v words="$CONTROL_WORDS" '
    BEGIN {
      n = split(words, list, /[ \n]+/)
      for (i = 1; i <= n; i++) if (list[i] != "") control[list[i]] = 1
      header = 0; macro_depth = 0; in_struct = 0; in_function = 0
    }
    function depth(text,    i, c, d) {
      d = 0
      for (i = 1; i <= length(text); i++) {
        c = substr(text, i, 1)
        if (c == "(") d++
        else if (c == ")") d--
      }
      return d
    }
    function is_control(text,    ids, n, i, parts, m, j) {
      n = split(text, ids, /[^A-Za-z0-9_]+/)
      for (i = 1; i <= n; i++) {
        m = split(ids[i], parts, "_")
        for (j = 1; j <= m; j++) if (parts[j] in control) return 1
      }
      return 0
    }
    {
      text = $0
      sub(/\/\/.*$/, "", text)
      gsub(/^[ \t]+|[ \t]+$/, "", text)
      if (macro_depth > 0) { macro_depth += depth(text); next }
      if (text ~ /^`/) { macro_depth = depth(text); if (macro_depth < 0) macro_depth = 0; next }
      if (text ~ /^module[ \t]/) { header = 1 }
      if (header) { if (text ~ /^\)[ \t]*;/) header = 0; next }
      if (text ~ /^typedef[ \t]+struct/) { in_struct = 1; next }
      if (in_struct) { if (text ~ /^}/) in_struct = 0; next }
      if (text ~ /^(function|task)[ \t]/) { in_function = 1 }
      if (in_function) { if (text ~ /^end(function|task)/) in_function = 0; next }
      if (text == "" || text ~ /^(\/\*|\*)/) next
      if (text ~ /^\./) next
      if (text ~ /^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar|input|output|inout|import|for|while|repeat|case|unique|priority|default|begin|end|endcase|endmodule|endgenerate|generate|always|initial|module)([ \t(:;]|$)/) next
      if (text ~ /^[A-Za-z_][A-Za-z0-9_:]*(_t|_e)[ \t]/) next
      kind = ""
      if (text ~ /^assign[ \t].*;$/) kind = "assign"
      else if (text ~ /^(end[ \t]+)?(else[ \t]+)?if[ \t]*\(/ && depth(text) == 0 && text ~ /(\)|begin)$/) kind = "if"
      else if (text ~ /^[A-Za-z_][A-Za-z0-9_.\[\]:+\-\x27() ]*[ \t](<=|=)[ \t].*;$/) kind = "assign"
      if (kind == "") next
      class = is_control(text) ? "control" : "data"
      printf "%s\t%d\t%s\t%s\t%s\n", file, FNR, class, kind, text
    }
  ' "$file"
done > "$work/candidates.tsv"

# Fault per line, first operator that changes it; prints the new text or nothing
cat > "$work/mutate.pl" <<'PERL'
use strict;
use warnings;
sub mutate_expr {
  my ($e) = @_;
  my $m = $e;
  return $m if $m =~ s/(?<![=!<>])(==|!=)(?!=)/$1 eq "==" ? "!=" : "=="/e;
  $m = $e;
  return $m if $m =~ s/(?<![<>=!\-])(<=|>=|<|>)(?![<>=])/{"<"=>"<=","<="=>"<",">"=>">=",">="=>">"}->{$1}/e;
  $m = $e;
  return $m if $m =~ s/(&&|\|\|)/$1 eq "&&" ? "||" : "&&"/e;
  $m = $e;
  return $m if $m =~ s/(?<=\s)([&|])(?=\s)/$1 eq "&" ? "|" : "&"/e;
  $m = $e;
  return $m if $m =~ s/(?<=\s)([+-])(?=\s)/$1 eq "+" ? "-" : "+"/e;
  return undef;
}
sub mutate_const {
  my ($e) = @_;
  my $m = $e;
  return $m if $m =~ s/1'b([01])/"1'b" . (1 - $1)/e;
  $m = $e;
  return $m if $m =~ s/(?<![\w'])'([01])(?![\w])/"'" . (1 - $1)/e;
  $m = $e;
  return $m if $m =~ s/(<<<|>>>|<<|>>)(\s*)(\d+)\b/$1 . $2 . ($3 + 1)/e;
  return undef;
}
while (my $row = <STDIN>) {
  chomp $row;
  my ($kind, $text) = split /\t/, $row, 2;
  my $new;
  if ($kind eq "if") {
    my $start = index($text, "if");
    my $open = index($text, "(", $start);
    my ($depth, $close) = (0, -1);
    for my $i ($open .. length($text) - 1) {
      my $c = substr($text, $i, 1);
      $depth++ if $c eq "(";
      if ($c eq ")") { $depth--; if ($depth == 0) { $close = $i; last; } }
    }
    if ($close > $open) {
      my $cond = substr($text, $open + 1, $close - $open - 1);
      my $m = mutate_expr($cond);
      $m = "!($cond)" unless defined $m;
      $new = substr($text, 0, $open + 1) . $m . substr($text, $close);
    }
  } elsif ($text =~ /^(.*?\s(?:<=|=)\s)(.*);$/) {
    my ($lhs, $value) = ($1, $2);
    my $m = mutate_expr($value);
    $m = mutate_const($value) unless defined $m;
    $m = "'0" if !defined $m && $value ne "'0";
    $new = $lhs . $m . ";" if defined $m;
  }
  print defined $new && $new ne $text ? "$new\n" : "\n";
}
PERL

cut -f4,5 "$work/candidates.tsv" | perl "$work/mutate.pl" > "$work/new.txt"
paste "$work/candidates.tsv" "$work/new.txt" | awk -F'\t' '$6 != ""' > "$work/mutable.tsv"

# Test of a file: smallest unit testbench listing it, else the top level
test_of() {
  local file=$1 best="" best_size=0 list size tests own test
  own=dv/unit/$(basename "$file" .sv | sed 's/^dh_//')
  if [ -f "$own/tests.txt" ] && grep -q -x "$file" "$own/files.f"; then
    best=$own
  else
    for list in dv/unit/*/files.f; do
      [ -f "$(dirname "$list")/tests.txt" ] || continue
      if grep -q -x "$file" "$list"; then
        size=$(grep -c -v -e '^[[:space:]]*$' -e '^[[:space:]]*//' "$list")
        if [ -z "$best" ] || [ "$size" -lt "$best_size" ]; then
          best=$(dirname "$list")
          best_size=$size
        fi
      fi
    done
  fi
  if [ -z "$best" ] && [ "$block" = estimator ]; then
    printf 'est_top\test_top/%s\n' "$top_test"
    return
  fi
  if [ -z "$best" ]; then
    printf 'top\ttop/%s\n' "$top_test"
    return
  fi
  tests=$(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$best/tests.txt" | grep -v '^@' | awk '{print $1}')
  test=$(echo "$tests" | grep -m 1 random || true)
  [ -n "$test" ] || test=$(echo "$tests" | head -n 1)
  printf '%s\t%s/%s\n' "$(basename "$best")" "$(basename "$best")" "$test"
}

# Lines already in the table stay out of a later draw
: > "$work/taken.txt"
if [ -e "$output" ]; then
  # A row's line by number, and by its text in case the line has moved since it was drawn
  awk -F'\t' 'NR > 1 { t = $6; gsub(/[ \t]+/, " ", t); print $3 ":" $4; print $3 ":" t }' "$output" \
    > "$work/taken.txt"
fi
# A retired row's line stays out too, by its text alone, as its number belongs to an older version
git log -p --format= -- "$output" 2>/dev/null | sed -n -E "s/^[-+](${id_prefix}[0-9]+\t.*)/\1/p" \
  | awk -F'\t' '{ t = $6; gsub(/[ \t]+/, " ", t); print $3 ":" t }' >> "$work/taken.txt"
# A new row is numbered after every row ever drawn, so that a retired ID is never reused: the highest ID
# in the table, in the waivers and in any committed version of the table
{
  [ ! -e "$output" ] || awk -F'\t' 'NR > 1 { print $1 }' "$output"
  [ ! -e dv/mutants/waivers.tsv ] || cut -f1 dv/mutants/waivers.tsv
  git log -p --format= -- "$output" 2>/dev/null | sed -n -E "s/^[-+](${id_prefix}[0-9]+)\t.*/\1/p"
} > "$work/ids.txt"
next_id=$(awk -v prefix="$id_prefix" '$1 ~ "^" prefix "[0-9]+$" { n = substr($1, 2) + 0; if (n > max) max = n }
  END { print max + 1 }' "$work/ids.txt")

: > "$work/rows.tsv"
for class in control data; do
  per_class=$count_control
  [ "$class" = control ] || per_class=$count_data
  awk -F'\t' -v class="$class" '$3 == class' "$work/mutable.tsv" \
    | shuf --random-source=<(yes "$seed") \
    | awk -F'\t' -v taken_file="$work/taken.txt" -v limit="$per_class" '
        BEGIN { while ((getline key < taken_file) > 0) taken[key] = 1 }
        { t = $5; gsub(/[ \t]+/, " ", t) }
        !(($1 ":" $2) in taken) && !(($1 ":" t) in taken) && kept < limit { print; kept++ }' > "$work/$class.tsv"
  count=$(wc -l < "$work/$class.tsv")
  if [ "$count" -lt "$per_class" ]; then
    echo "ERROR: only $count $class lines can be drawn" >&2
    exit 1
  fi
  cat "$work/$class.tsv" >> "$work/rows.tsv"
done

header=1
[ ! -e "$output" ] || header=0
{
  [ "$header" = 0 ] || printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n'
  id=$next_id
  while IFS=$'\t' read -r file line class _ old new; do
    IFS=$'\t' read -r unit test < <(test_of "$file")
    printf '%s%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id_prefix" "$id" "$unit" "$file" "$line" "$class" "$old" "$new" "$test"
    id=$((id + 1))
  done < "$work/rows.tsv"
} >> "$output"

echo "$(wc -l < "$work/candidates.tsv") candidate lines, $(wc -l < "$work/mutable.tsv") with a fault," \
  "$((count_control + count_data)) rows written to $output"
