#!/usr/bin/env bash
# Draw mutant rows: draw.sh [-e] [-c] COUNT SEED UNIT... (a unit is an RTL file or a name such as input_unit)
set -euo pipefail

# -e draws COUNT rows from every file on its own, -c from control lines only
each=0
control_only=0
while getopts ec option; do
  case $option in
  e) each=1 ;;
  c) control_only=1 ;;
  *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

if [ "$#" -lt 3 ]; then
  echo "usage: $0 [-e] [-c] COUNT SEED UNIT..." >&2
  exit 2
fi
count=$1
seed=$2
shift 2

here=$(dirname "${BASH_SOURCE[0]}")
table=${GX_MUTANT_TABLE:-$here/mutants.tsv}
operators=$here/operators.tsv
scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT

# Reproducible byte stream for shuf
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# Unit names to files
files=()
for unit in "$@"; do
  if [ -f "$unit" ]; then
    files+=("$unit")
    continue
  fi
  found=$(compgen -G "rtl/*/gx_$unit.sv" || true; compgen -G "rtl/*/gx_${unit}_*.sv" || true)
  if [ -z "$found" ]; then
    echo "draw: no RTL file for unit $unit" >&2
    exit 1
  fi
  mapfile -t -O "${#files[@]}" files <<<"$found"
done

# Candidate lines as CLASS FILE LINE OPERATORS, skipping lines already in the
# table, then the drawn ones: draw_group KEY FILE...
draw_group() {
  local key=$1
  shift
  perl - "$operators" "$table" "$@" >"$scratch/candidates" <<'PERL'
use strict;
use warnings;

my ($operators, $table, @files) = @ARGV;
my @ops;
open(my $op_file, '<', $operators) or die "draw: $operators: $!\n";
while (<$op_file>) {
  chomp;
  next if /^#/ || !/\S/;
  my ($name, $class, $pattern) = split /\t/;
  push @ops, [$name, $class, qr/$pattern/];
}

my %taken;
if (open(my $rows, '<', $table)) {
  while (<$rows>) {
    next if /^#/;
    my (undef, $file, $line) = split /\t/;
    $taken{"$file:$line"} = 1 if defined $line;
  }
}

my $control_names = qr/(?:_en|valid|ready|grant|req|credit|ptr|count|state)\w*\s*(?:\[[^\]]*\]\s*)*(?:<)?=/;

for my $file (@files) {
  open(my $source, '<', $file) or die "draw: $file: $!\n";
  my ($depth, $in_block, $in_assign, $in_checks) = (0, 0, 0, 0);
  while (my $text = <$source>) {
    chomp $text;
    my $code = $text;
    $code =~ s{//.*}{};

    # Assertions and other simulation-only text
    if ($code =~ /^\s*`ifndef\s+SYNTHESIS/) { $in_checks = 1; next; }
    if ($in_checks) { $in_checks = 0 if $code =~ /^\s*`endif/; next; }

    # Always blocks by begin and end, assigns up to their semicolon
    my $logic = $in_block || $in_assign;
    if (!$logic && $code =~ /^\s*always(?:_ff|_comb)?\b/) {
      $in_block = 1;
      $depth = 0;
      $logic = 1;
    }
    if (!$logic && $code =~ /^\s*assign\b/) {
      $in_assign = 1;
      $logic = 1;
    }
    if ($in_block) {
      my $opens = () = $code =~ /\b(?:begin|case|casez|unique\s+case)\b/g;
      my $closes = () = $code =~ /\b(?:end|endcase)\b/g;
      my $was = $depth;
      $depth += $opens - $closes;
      $in_block = 0 if $depth <= 0 && ($was > 0 || $code =~ /;/);
    }
    $in_assign = 0 if $in_assign && $code =~ /;/;
    next unless $logic;

    # Lines that hold no fault worth drawing, constant defaults, reset values and
    # lint sinks of unused signals among them
    next if $taken{"$file:$."};
    next if $text =~ /\t/ || $code =~ /\$|'x|^\s*for\b|if\s*\(\s*!rst_n\s*\)/;
    next if $code =~ /^\s*(?:logic|bit|int|localparam|typedef|automatic)\b/;
    next if $code =~ /^\s*assign\s+unused_/;
    next if $code =~ /^[^=]*<?=\s*(?:'[01]|\d*'[bdh][\da-fA-F_]+|\d+)\s*;\s*$/;

    my @apply = grep { $code =~ $_->[2] } @ops;
    next unless @apply;
    my $class = (grep { $_->[1] eq 'control' } @apply) || $code =~ $control_names
      ? 'control' : 'data';
    print join("\t", $class, $file, $., join(',', map { $_->[0] } @apply)), "\n";
  }
}
PERL

  for class in control data; do
    awk -F '\t' -v class=$class '$1 == class' "$scratch/candidates" >"$scratch/$class"
    want=${!class}
    have=$(wc -l <"$scratch/$class")
    if [ "$have" -lt "$want" ]; then
      echo "draw: $have $class lines to draw from in $*, $want wanted" >&2
      exit 1
    fi
    shuf -n "$want" --random-source=<(random_source "$key:$class") "$scratch/$class"
  done >>"$scratch/drawn"
}

if [ "$control_only" -eq 1 ]; then
  control=$count
else
  control=$((count / 2))
fi
data=$((count - control))
: >"$scratch/drawn"
if [ "$each" -eq 1 ]; then
  for file in "${files[@]}"; do
    draw_group "$seed:$file" "$file"
  done
else
  draw_group "$seed" "${files[@]}"
fi

# Next free id
last=0
if [ -f "$table" ]; then
  last=$(awk -F '\t' '/^m[0-9]+\t/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' \
    "$table")
else
  printf '# Deliberate one-line faults for mutation testing, applied to copies of the tree only\n' >"$table"
  printf '# id\tfile\tline\told\tnew\ttest\treason\tproof\n' >>"$table"
fi

# One operator per line, drawn from those that apply
while IFS=$'\t' read -r class file line names; do
  name=$(tr ',' '\n' <<<"$names" | shuf -n 1 --random-source=<(random_source "$seed:$file:$line"))
  last=$((last + 1))
  perl - "$operators" "$name" "$file" "$line" "m$(printf '%03d' "$last")" <<'PERL' >>"$table"
use strict;
use warnings;

my ($operators, $name, $file, $line, $id) = @ARGV;
my ($pattern, $replacement);
open(my $op_file, '<', $operators) or die "draw: $operators: $!\n";
while (<$op_file>) {
  chomp;
  my @field = split /\t/, $_, -1;
  ($pattern, $replacement) = @field[2, 3] if $field[0] eq $name;
}
open(my $source, '<', $file) or die "draw: $file: $!\n";
my $text;
while (<$source>) {
  if ($. == $line) { chomp; $text = $_; last; }
}
(my $old = $text) =~ s/^\s+|\s+$//g;
my $new = $old;
my $rule = qr/$pattern/;
$new =~ s/$rule/'"' . $replacement . '"'/ee or die "draw: $name does not apply to $file:$line\n";
die "draw: $name leaves $file:$line unchanged\n" if $new eq $old;
print join("\t", $id, $file, $line, $old, $new, '', ''), "\n";
PERL
done <"$scratch/drawn"

rows=$(wc -l <"$scratch/drawn")
echo "draw: $rows rows added to $table ($control control and $data data from each group)"
