#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove a mutated module equal to the design
# =============================================================================
# Usage: equiv.sh OUTPUT_DIR ROW_ID [TABLE]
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

# Both modules, flattened, side by side for the two proofs below
cat >"$work/pair.ys" <<EOF
read_slang -D SYNTHESIS --unroll-limit=1000000 -f rtl/top.f --top $module
prep -flatten -top $module
rename $module gold
design -stash gold
read_slang -D SYNTHESIS --unroll-limit=1000000 -f $work/gate.f --top $module
prep -flatten -top $module
rename $module gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
EOF

# Both modules with their registers paired. A flip-flop that drives an
# internal signal is cut into an input and an output named after it, and any
# other is merged with its twin when both have the same inputs.
# With no flip-flop left, equal outputs and next states over the same inputs
# and register values make the two modules equal from any common state.
cat >"$work/cut.ys" <<EOF
script $work/pair.ys
memory_map
opt -full
setundef -zero
async2sync
dffunmap
opt_clean -purge
select -assert-none t:\$dlatch* t:\$sr* t:\$mem*
expose -evert-dff -dff
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt -fast
techmap
dffunmap
aigmap
opt_clean
write_aiger -zinit $work/cut.aig
EOF

# Sequential miter of the two modules. Both copies start in the same state,
# with every register zero, and share every input, reset included. Undefined
# constants of the elaboration read as zero on both sides.
cat >"$work/miter.ys" <<EOF
script $work/pair.ys
miter -equiv -flatten gold gate miter
hierarchy -top miter
memory_map
opt -full
setundef -zero
techmap
opt -fast
dffunmap
async2sync
dffunmap
aigmap
opt_clean
setundef -init -zero
write_aiger -zinit $work/miter.aig
EOF

start=$SECONDS

# Equal netlists need no further proof. The two sides run at once.
timeout 600 yosys -q -l "$work/gold.log" "$work/gold.ys" >/dev/null 2>&1 &
gold_job=$!
timeout 600 yosys -q -l "$work/gate.log" "$work/gate.ys" >/dev/null 2>&1
gate_status=$?
wait "$gold_job"
gold_status=$?
if [ "$gold_status" -eq 0 ] && [ "$gate_status" -eq 0 ] &&
  cmp -s "$work/gold.il" "$work/gate.il"; then
  printf '%-6s PASS     %s, line %s, netlists equal, %ss\n' "$id" "$module" "$place" \
    "$((SECONDS - start))"
  exit 0
fi

# A copy that adds, drops or renames a register, or whose next state differs
# only in states that never occur, is left to the sequential miter.
if timeout 900 yosys -q -l "$work/cut.log" "$work/cut.ys" >/dev/null 2>&1; then
  timeout 900 yosys-abc -c "read_aiger $work/cut.aig; print_stats; dprove" \
    >"$work/cut_abc.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && grep -q 'lat = *0 ' "$work/cut_abc.log" &&
    grep -q '^UNSATISFIABLE' "$work/cut_abc.log"; then
    inputs=$(grep -o 'i/o = *[0-9]*' "$work/cut_abc.log" | head -n 1 | grep -o '[0-9]*$')
    printf '%-6s PASS     %s, line %s, registers paired (%s inputs), %ss\n' "$id" "$module" \
      "$place" "$inputs" "$((SECONDS - start))"
    exit 0
  fi
  echo "$id: registers not all paired or not proved, see $work/cut_abc.log; trying the miter"
else
  echo "$id: no paired netlist, see $work/cut.log; trying the miter"
fi

# The miter's output must never rise. Signal correspondence first merges the
# signals that induction proves equal in both copies, then dprove runs a
# bounded check and its own induction on what is left.
if ! timeout 900 yosys -q -l "$work/miter.log" "$work/miter.ys" >/dev/null 2>&1; then
  printf '%-6s FAIL     %s, line %s, no miter after %ss, see %s\n' "$id" "$module" "$place" \
    "$((SECONDS - start))" "$work/miter.log"
  exit 1
fi
steps="read_aiger $work/miter.aig; strash; print_stats; &get -n; &scorr; &put; print_stats; dprove"
timeout "${EQUIV_TIMEOUT:-900}" yosys-abc -c "$steps" >"$work/dprove.log" 2>&1
status=$?
size=$(grep -o 'lat = *[0-9]*' "$work/dprove.log" | head -n 1 | tr -s ' ')
if [ "$status" -eq 0 ] && grep -q '^Networks are equivalent\.' "$work/dprove.log"; then
  printf '%-6s PASS     %s, line %s, miter proved (%s), %ss\n' "$id" "$module" "$place" \
    "$size" "$((SECONDS - start))"
  exit 0
fi
reason="not proved"
[ "$status" -eq 124 ] && reason="time-out"
grep -q '^Networks are not equivalent' "$work/dprove.log" && reason="not equal"
printf '%-6s FAIL     %s, line %s, %s after %ss, see %s\n' "$id" "$module" "$place" "$reason" \
  "$((SECONDS - start))" "$work/dprove.log"
exit 1
