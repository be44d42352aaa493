#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove a mutated module equal to the design
# =============================================================================
# Usage: equiv.sh OUTPUT_DIR ROW_ID [TABLE]
# The row's module is read twice at default parameters, once from rtl/ and
# once with the row's line changed, and flattened. Two netlists that are
# equal once source locations are dropped and private names are numbered
# need no further proof. Otherwise nets and registers are matched by name,
# structurally equal cells are merged, and every remaining match is proved
# by SAT, with temporal induction for registers. The proof passes only when
# every match is proved. Names listed for the row in unmatched.tsv are left
# out of the matching, so that their values may differ between the designs.
set -u

out=$(realpath -m "${1:?usage: equiv.sh OUTPUT_DIR ROW_ID [TABLE]}")
id=${2:?usage: equiv.sh OUTPUT_DIR ROW_ID [TABLE]}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${3:-$here/mutants.tsv}
cd "$root" || exit 1

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table" | head -n 1)
if [ -z "$row" ]; then
  echo "$id: no row in $table"
  exit 1
fi
file=$(printf '%s' "$row" | cut -f2)
line=$(printf '%s' "$row" | cut -f3)
old=$(printf '%s' "$row" | cut -f5)
new=$(printf '%s' "$row" | cut -f6)
module=$(basename "$file" .sv)

# Mutant copy, at the nearest line that holds the row's old text
work="$out/$id"
rm -rf "$work"
mkdir -p "$work"
place=$(awk -v n="$line" -v text="$old" '
  $0 == text { d = NR - n; if (d < 0) d = -d; if (best == "" || d < bd) { best = NR; bd = d } }
  END { print best }' "$file")
if [ -z "$place" ]; then
  echo "$id: line gone from $file"
  exit 1
fi
awk -v n="$place" -v text="$new" 'NR == n { print text; next } { print }' "$file" \
  >"$work/$(basename "$file")"
awk -v from="$file" -v to="$work/$(basename "$file")" '$0 == from { print to; next } { print }' \
  rtl/top.f >"$work/gate.f"
if ! grep -qx "$work/$(basename "$file")" "$work/gate.f"; then
  echo "$id: $file is not in rtl/top.f"
  exit 1
fi

# Names left out of the matching
awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$here/unmatched.tsv" >"$work/unmatched.txt"
blacklist=""
[ -s "$work/unmatched.txt" ] && blacklist="-blacklist $work/unmatched.txt"

# Both netlists after elaboration, with source locations dropped and private
# names numbered in order
for side in gold gate; do
  list=rtl/top.f
  [ "$side" = gate ] && list="$work/gate.f"
  cat >"$work/$side.ys" <<EOF
read_slang -D SYNTHESIS --unroll-limit=1000000 -f $list --top $module
prep -flatten -top $module
memory_map
opt -full
clean -purge
setattr -unset src
setattr -mod -unset src
rename -enumerate
write_rtlil $work/$side.il
EOF
done

cat >"$work/equiv.ys" <<EOF
read_slang -D SYNTHESIS --unroll-limit=1000000 -f rtl/top.f --top $module
prep -flatten -top $module
memory_map
opt -full
rename $module gold
design -stash gold
read_slang -D SYNTHESIS --unroll-limit=1000000 -f $work/gate.f --top $module
prep -flatten -top $module
memory_map
opt -full
rename $module gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make $blacklist gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
EOF

start=$SECONDS

# Equal netlists need no further proof
if timeout 600 yosys -q -l "$work/gold.log" "$work/gold.ys" >/dev/null 2>&1 &&
  timeout 600 yosys -q -l "$work/gate.log" "$work/gate.ys" >/dev/null 2>&1 &&
  cmp -s "$work/gold.il" "$work/gate.il"; then
  printf '%-6s PASS     %s, line %s, netlists equal, %ss\n' "$id" "$module" "$place" \
    "$((SECONDS - start))"
  exit 0
fi

timeout "${EQUIV_TIMEOUT:-900}" yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null 2>&1
status=$?
cells=$(grep -o 'Found [0-9]* \$equiv cells in equiv' "$work/equiv.log" | tail -n 1 | cut -d' ' -f2)
if [ "$status" -eq 0 ] && [ -n "$cells" ]; then
  printf '%-6s PASS     %s, line %s, %s matches proved, %ss\n' "$id" "$module" "$place" "$cells" \
    "$((SECONDS - start))"
  exit 0
fi
reason="not proved"
[ "$status" -eq 124 ] && reason="time-out"
printf '%-6s FAIL     %s, line %s, %s after %ss, see %s\n' "$id" "$module" "$place" "$reason" \
  "$((SECONDS - start))" "$work/equiv.log"
exit 1
