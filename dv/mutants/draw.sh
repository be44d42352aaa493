#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines across the units and pick their faults
# =============================================================================
# Usage: [EXCLUDE=TABLE] draw.sh COUNT SEED FILE... > rows.tsv
# Prints one row per mutant: file, line, kind (control or data), old text,
# new text. Half the rows are drawn from control lines and half from data lines.
# With EXCLUDE, a line whose file and text a row of that table already holds
# is not drawn again.
set -euo pipefail

count=$1
seed=$2
shift 2
random_source=$(mktemp)
trap 'rm -f "$random_source"' EXIT
head -c 1048576 < <(yes "bdz-mutant-$seed") > "$random_source"

# eligible lines: logic statements outside assertions, with one operator that
# the fixed list can change
candidates() {
  local file
  for file in "$@"; do
    awk -v file="$file" '
      /^`ifndef SYNTHESIS/ { skip = 1 }
      /^`endif/            { skip = 0 }
      skip                 { next }
      /^[[:space:]]*\/\//  { next }
      /assert|cover|assume|\$error|\$fatal|\$display/ { next }
      /i_rst_n|localparam|parameter|^[[:space:]]*(input|output|logic|typedef)/ { next }
      /(==|!=|<=|>=|&&|\|\||[^<>=!]<[^<=]|[^-]>[^>=]|\+|-|1'\''b[01]|!|~)/ {
        kind = ($0 ~ /(if \(|case|state|valid|ready|_en\b|grant|full|empty|busy|done|count|credit)/) ? "control" : "data"
        printf "%s\t%d\t%s\t%s\n", file, NR, kind, $0
      }' "$file"
  done
}

# fixed operator list, the first that applies
mutate() {
  python3 -c '
import re, sys
text = sys.stdin.read().rstrip("\n")
rules = [
    (r"&&", "||"), (r"\|\|", "&&"), (r"==", "!="), (r"!=", "=="),
    (r" < (?![<=])", " <= "), (r"(?<![-=>]) > (?![>=])", " >= "),
    (r"1\x27b1", "1\x27b0"), (r"1\x27b0", "1\x27b1"),
    (r" \+ ", " - "), (r" - ", " + "),
    (r"!(?=[a-z_(])", ""), (r"~(?=[a-z_(])", ""),
]
for old, new in rules:
    changed = re.sub(old, new, text, count=1)
    if changed != text:
        print(changed)
        break
else:
    print(text)
'
}

all=$(mktemp)
candidates "$@" > "$all"
if [ -n "${EXCLUDE:-}" ]; then
  kept=$(mktemp)
  awk -F'\t' 'NR == FNR { if ($0 !~ /^#/) taken[$2 "\t" $5] = 1; next }
               !(($1 "\t" $4) in taken)' "$EXCLUDE" "$all" > "$kept"
  mv "$kept" "$all"
fi
half=$((count / 2))
for kind in control data; do
  taken=0
  while IFS=$'\t' read -r file line kind text; do
    [ "$taken" -lt "$half" ] || break
    new=$(printf '%s\n' "$text" | mutate)
    if [ "$new" != "$text" ]; then
      printf '%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$kind" "$text" "$new"
      taken=$((taken + 1))
    fi
  done < <(grep -P "\t${kind}\t" "$all" | shuf --random-source="$random_source")
done
rm -f "$all"
