#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines from unit RTL into the table
# =============================================================================

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
table=${MUTANTS_TABLE:-$here/mutants.tsv}
operators=$here/operators.txt

die() {
  echo "draw.sh: $*" >&2
  exit 1
}

[[ $# -ge 3 ]] || die "usage: draw.sh COUNT \"BUILD TEST SEED\" UNIT_OR_FILE..."
count=$1
test_line=$2
shift 2
[[ $count =~ ^[0-9]+$ ]] || die "COUNT must be a number"
[[ $(wc -w <<< "$test_line") -ge 3 ]] || die "the test must read \"BUILD TEST SEED\""
command -v openssl > /dev/null || die "openssl is needed for the seeded random stream"

# -----------------------------------------------------------------------------
# Files and table
# -----------------------------------------------------------------------------
# A unit name stands for rtl/bvr_<unit>.v and rtl/bvr_<unit>_*.v.
files=()
for unit in "$@"; do
  if [[ -f $unit ]]; then
    files+=("$unit")
    continue
  fi
  found=0
  for file in rtl/bvr_"$unit".v rtl/bvr_"$unit"_*.v; do
    if [[ -f $file ]]; then
      files+=("$file")
      found=1
    fi
  done
  [[ $found -eq 1 ]] || die "no RTL file for unit '$unit'"
done

if [[ ! -f $table ]]; then
  grep -v '^M[0-9]' "$here/mutants.tsv" > "$table"
fi
rows=$(grep -c '^M[0-9]' "$table" || true)
# The default seed is the row count, so a later draw does not retrace an earlier one.
seed=${DRAW_SEED:-$rows}
next_id=$(awk -F'\t' '/^M[0-9]/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")

seeded_stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

# -----------------------------------------------------------------------------
# Candidate lines as file, line, class and text
# -----------------------------------------------------------------------------
# Lines inside an "if (!rst_n)" branch are reset lines and count as control.
candidates=$(perl -e '
  for my $file (@ARGV) {
    open(my $handle, "<", $file) or die "$file: $!";
    my $in_reset = 0;
    while (my $text = <$handle>) {
      chomp $text;
      next if $text =~ /\t/ || $text =~ m{^\s*(//|$)};
      if ($text =~ /^\s*if\s*\(\s*!\s*rst_n\s*\)/) { $in_reset = 1; next; }
      if ($in_reset && $text =~ /^\s*end\b/) { $in_reset = 0; next; }
      next if $text =~ /^\s*(module|endmodule|input|output|inout|wire|reg|integer|genvar|localparam|parameter|begin|end|endcase|generate|endgenerate|function|endfunction|always|initial|for\b|else\s*(begin)?\s*$|[`.()])/;
      my $class = "";
      if ($in_reset) {
        $class = "reset" if $text =~ /<=.*;/;
      } elsif ($text =~ /\b(if|case)\b|==|!=|&&|\|\||\?| < | > | >= |_state|_en\b|_vld|_req|_valid|_done/) {
        $class = "control";
      } elsif ($text =~ /^\s*(assign\s+)?[\w\[\]:+\-]+\s*<?=/) {
        $class = "datapath";
      }
      print join("\t", $file, $., $class, $text), "\n" if $class;
    }
    close($handle);
  }' "${files[@]}")

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
mutate() {
  OLD=$1 SUBSTITUTION=$2 perl -e '
    $_ = $ENV{OLD};
    eval $ENV{SUBSTITUTION};
    die $@ if $@;
    print;'
}

draw_class() {
  local pattern=$1 wanted=$2 drawn=0
  local file line class text name classes substitution new

  while IFS=$'\t' read -r file line class text; do
    [[ $drawn -lt $wanted ]] || break
    if awk -F'\t' -v file="$file" -v line="$line" \
         '$2 == file && $3 == line { found = 1 } END { exit !found }' "$table"; then
      continue
    fi

    while read -r name classes substitution; do
      [[ ,$classes, == *,$class,* ]] || continue
      new=$(mutate "$text" "$substitution")
      [[ $new != "$text" ]] || continue
      printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" \
        "$class" "$name" "$text" "$new" "$test_line" >> "$table"
      echo "M$(printf %03d "$next_id") $file:$line $name"
      next_id=$((next_id + 1))
      drawn=$((drawn + 1))
      break
    done < <(grep -v '^#' "$operators" | grep . |
               shuf --random-source=<(seeded_stream "$seed-$file-$line"))
  done < <(grep -P "^[^\t]*\t[^\t]*\t($pattern)\t" <<< "$candidates" |
             shuf --random-source=<(seeded_stream "$seed-$pattern"))

  [[ $drawn -eq $wanted ]] || echo "draw.sh: only $drawn of $wanted $pattern lines could be mutated" >&2
}

control_count=$(((count + 1) / 2))
draw_class "control|reset" "$control_count"
draw_class "datapath" "$((count - control_count))"
