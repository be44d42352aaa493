#!/usr/bin/env bash
# =============================================================================
# run_eqy.sh : equivalence of surviving mutants against the RTL
# =============================================================================
set -u

out=$(realpath -m "${1:?usage: run_eqy.sh OUTPUT_DIR [MUTANT_ID...]}")
shift
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
ids=("$@")
if [ "${#ids[@]}" -eq 0 ]; then
  ids=($(cd "$here" && ls *.eqy | sed 's/\.eqy$//'))
fi

status=0
cd "$root" || exit 1
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  file=$(printf '%s' "$row" | cut -f2)
  line=$(printf '%s' "$row" | cut -f3)
  old=$(printf '%s' "$row" | cut -f5)
  new=$(printf '%s' "$row" | cut -f6)

  # Mutant copy
  work="$out/$id"
  rm -rf "$work"
  mkdir -p "$work"
  # A line that moved since the draw is taken at the nearest copy of its text,
  # as the mutant runner does.
  place=$(awk -v n="$line" -v text="$old" '
    $0 == text { d = NR - n; if (d < 0) d = -d; if (best == "" || d < bd) { best = NR; bd = d } }
    END { print best }' "$file" 2>/dev/null)
  if [ -z "$row" ] || [ -z "$place" ]; then
    printf '%-6s %-8s %s\n' "$id" "ERROR" "row missing or line gone"
    status=1
    continue
  fi
  awk -v n="$place" -v text="$new" 'NR == n { print text; next } { print }' \
    "$file" >"$work/$(basename "$file")"

  # Gate files are read from the build folder
  sed "s|build/eqy/$id/|$work/|" "$here/$id.eqy" >"$work/$id.eqy"
  start=$SECONDS
  timeout "${EQY_TIMEOUT:-1500}" eqy -j "${EQY_JOBS:-2}" -f "$work/$id.eqy" -d "$work/run" >"$work/eqy.log" 2>&1
  result=$(cat "$work/run/status" 2>/dev/null || echo NONE)
  [ -f "$work/run/PASS" ] && result=PASS
  printf '%-6s %-8s %ss\n' "$id" "$result" "$((SECONDS - start))"
  [ "$result" = "PASS" ] || status=1
done

if [ "$status" -ne 0 ]; then
  echo "eqy: FAIL"
else
  echo "eqy: PASS"
fi
exit "$status"
