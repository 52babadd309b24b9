#!/usr/bin/env bash
# Draws mutant lines and appends them to the table
#   dv/mutants/draw.sh COUNT FILE...
set -euo pipefail

count=$1
shift
for file in "$@"; do
  [[ $file == rtl/*.v ]] || {
    echo "draw: $file is not RTL under rtl/" >&2
    exit 1
  }
done
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
list=${TEST_LIST:-dv/tests/cases/regress.list}
operators=12

# Operator K (or any) applied to the first place it fits, or nothing printed
mutate() {
  perl -e '
    my ($op, $text) = @ARGV;
    my @rules = (
      sub { $_[0] =~ s/ == / != / },
      sub { $_[0] =~ s/ != / == / },
      sub { $_[0] =~ s/ && / || / },
      sub { $_[0] =~ s/ \|\| / && / },
      sub { $_[0] =~ s/ & / | / },
      sub { $_[0] =~ s/ \| / & / },
      sub { $_[0] =~ s/\bif \((.*)\)( begin)?$/if (!($1))$2/ },
      sub { $_[0] =~ s/1\x27b([01])/"1\x27b" . (1 - $1)/e },
      sub { $_[0] =~ s/([-+]) (\d+)\b(?!\x27)/"$1 " . ($2 + 1)/e },
      sub { $_[0] =~ s/ ([<>]) / $1= / },
      sub { $_[0] =~ s/\? ([^?:;]+?) : ([^?:;]+?)(;|\)*$)/? $2 : $1$3/ },
      sub { $_[0] =~ s/(?<![!~=])[~!](?!=)// },
    );
    for my $rule ($op eq "any" ? @rules : $rules[$op]) {
      my $new = $text;
      if ($rule->($new) && $new ne $text) {
        print $new;
        last;
      }
    }
  ' "$1" "$2"
}

# Candidate lines: class, file, line number, text. An always block runs
# until the next line that is indented no deeper than its own first line.
candidates() {
  awk '
    FNR == 1 { inside = 0 }
    /[^[:space:]]/ {
      match($0, /^ */)
      if (inside && RLENGTH <= indent) inside = 0
      if ($0 ~ /^ *always(_ff|_comb|_latch)?[ @(]/) { inside = 1; indent = RLENGTH }
    }
    {
      text = $0
      word = "(^|[^[:alnum:]_])(if|else|case|casez)([^[:alnum:]_]|$)"
      target = "(valid|ready|state)[[:alnum:]_]*(\\[[^]]*\\])? *<?="
      control = (inside && (text ~ word || text ~ target)) ||
                text ~ /^[[:space:]]*assign[[:space:]]+[[:alnum:]_]*(valid|ready|state)/
      skip = text ~ /^[[:space:]]*(\/\/|for |localparam|parameter|input|output|`)/
      if (!skip && text !~ /\t/) print (control ? "control" : "other") "\t" FILENAME "\t" FNR "\t" text
    }' "$@"
}

# Files a test reads, through nested lists
expand() {
  local word rest
  while read -r word rest; do
    case $word in
    -f | -F) expand "$rest" ;;
    "" | "#"* | +* | -*) ;;
    *) echo "$word" ;;
    esac
  done <"$1"
}

test_for() {
  local name files top
  while read -r name files top _; do
    case $name in "" | "#"*) continue ;; esac
    if [ -f "$files" ] && grep -qxF "$1" <(expand "$files"); then
      echo "$name"
      return
    fi
  done <"$list"
  echo "no test in $list reads $1" >&2
  exit 1
}

# Lines with at least one fitting operator, minus those drawn before
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
cut -f2,3 "$table" | tail -n +2 >"$work/taken"
candidates "$@" | while IFS=$'\t' read -r class file line text; do
  grep -qxF "$file"$'\t'"$line" "$work/taken" && continue
  if [ -n "$(mutate any "$text")" ]; then
    printf '%s\t%s\n' "$file" "$line" >>"$work/$class"
  fi
done
touch "$work/control" "$work/other"

# Half from control logic, the rest from the others, each drawn once
control_count=$(((count + 1) / 2))
shuf --random-source=<(yes) "$work/control" | head -n "$control_count" >"$work/drawn"
shuf --random-source=<(yes) "$work/other" | head -n $((count - $(wc -l <"$work/drawn"))) >>"$work/drawn"
if [ "$(wc -l <"$work/drawn")" -lt "$count" ]; then
  shuf --random-source=<(yes) "$work/control" | grep -vxFf "$work/drawn" |
    head -n $((count - $(wc -l <"$work/drawn"))) >>"$work/drawn" || true
fi

# Rows, with the operator rotating from row to row
next=$(awk -F'\t' 'NR > 1 { sub(/^M/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 1 }' "$table")
while IFS=$'\t' read -r file line; do
  text=$(sed -n "${line}p" "$file")
  for step in $(seq 0 $((operators - 1))); do
    new=$(mutate $(((next + step) % operators)) "$text")
    [ -n "$new" ] && break
  done
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$text" "$new" "$(test_for "$file")" >>"$table"
  echo "M$(printf %03d "$next") $file:$line"
  next=$((next + 1))
done <"$work/drawn"
