#!/bin/bash
# =============================================================================
# run_models.sh : check the Murphi protocol models with rumur
# =============================================================================

set -u

out=${1:?usage: run_models.sh OUTPUT_DIR}
here=$(cd "$(dirname "$0")" && pwd)
parallel=${JOBS:-$(nproc)}

# Limits in processor seconds of each checker, and in wall seconds for a hang
limit=300
hang=3600

# Parts of the message model, each a range of start states and a range of
# classes of the first operation. Together they cover every start and class.
msg_parts="
  0-0 0-5
  1-2 0-5
  3-3 0-5
  4-5 0-5
  6-6 0-5
  7-7 0-5
  8-8 0-5
  9-9 0-1
  9-9 2-2
  9-9 3-3
  9-9 4-5
"

for tool in rumur cc timeout sed; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "run_models: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$out" || exit 1
rm -f "$out"/*.result

# -----------------------------------------------------------------------------
# One check: translate, build and search
# -----------------------------------------------------------------------------

check() {
  local name=$1 source=$2
  local log="$out/$name.log"

  # One thread, so that the processor time of the search is the time of the
  # search alone
  if ! rumur --threads 1 --deadlock-detection stuck --pack-state off \
      --symmetry-reduction heuristic --output "$out/$name.c" "$source" \
      >"$out/$name.rumur" 2>&1; then
    echo "$name: FAIL (rumur, see $out/$name.rumur)"
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "$name: FAIL (compile)"
    return 1
  fi

  # The shell's processor limit kills the checker, and the shell's count of
  # its children's time gives the time used, killed or not.
  local start rc seconds cpu explored
  start=$(date +%s)
  times >"$out/$name.times"
  (ulimit -t "$limit" && exec timeout "$hang" "$out/$name") >"$log" 2>&1
  rc=$?
  times >>"$out/$name.times"
  seconds=$(($(date +%s) - start))
  cpu=$(awk 'NR % 2 == 0 {
      split($1, user, /[ms]/); split($2, kernel, /[ms]/)
      used = user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] - used
    } END { printf "%.0f", used }' "$out/$name.times")
  explored=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 |
    sed -E 's/^[[:space:]]*([0-9]+) states, ([0-9]+) rules fired.*/\1 states, \2 rules/')

  # Pass only on a completed search with no error
  if [ "$rc" -eq 124 ]; then
    echo "$name: FAIL (over ${hang} s of wall time, see $log)"
    return 1
  elif [ "$rc" -gt 128 ]; then
    echo "$name: FAIL (signal $((rc - 128)) at the limit of ${limit} s of processor time," \
      "${cpu} s counted, see $log)"
    return 1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log" || [ -z "$explored" ]; then
    echo "$name: FAIL (exit $rc, see $log)"
    return 1
  fi
  echo "$name: pass, $explored, ${cpu} s of processor time, ${seconds} s"
}

# Run a check in the background, with at most $parallel at a time
launch() {
  local name=$1
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  names+=("$name")
  (check "$@" >"$out/$name.result" 2>&1) &
}

# -----------------------------------------------------------------------------
# Parts of the message model, and the pipeline model
# -----------------------------------------------------------------------------

status=0
names=()
launch bdz_pipe "$here/bdz_pipe.m"

while read -r starts classes; do
  [ -n "$starts" ] || continue
  name="bdz_msg.$starts.$classes"

  # Copy with the constants of the part set
  cp "$here/bdz_msg.m" "$out/$name.m" || exit 1
  set -- START_FIRST "${starts%-*}" START_LAST "${starts#*-}" \
    FIRST_OP_FIRST "${classes%-*}" FIRST_OP_LAST "${classes#*-}"
  set_ok=true
  while [ $# -ge 2 ]; do
    sed -i -E "s/^( *$1 *: *)[0-9]+;/\1$2;/" "$out/$name.m"
    grep -Eq "^ *$1 *: *$2;" "$out/$name.m" || set_ok=false
    shift 2
  done
  if ! $set_ok; then
    echo "$name: FAIL (search split not set)"
    status=1
    continue
  fi

  launch "$name" "$out/$name.m"
done <<<"$msg_parts"
wait

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

for name in "${names[@]}"; do
  if [ -s "$out/$name.result" ]; then
    cat "$out/$name.result"
  else
    echo "$name: FAIL (no result)"
  fi
  grep -q ': pass, ' "$out/$name.result" 2>/dev/null || status=1
done
cat "$out"/bdz_msg.*.result 2>/dev/null | awk '$1 ~ /^bdz_msg\./ { parts++ }
  /: pass, / { passed++; states += $3; cpu += $7 }
  END { printf "bdz_msg: %d of %d parts passed, %d states in sum, %d s of processor time\n",
    passed, parts, states, cpu }'

exit $status
