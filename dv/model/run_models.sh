#!/bin/bash
# =============================================================================
# run_models.sh : check the Murphi protocol models with rumur
# =============================================================================

set -u

out=${1:?usage: run_models.sh OUTPUT_DIR}
here=$(cd "$(dirname "$0")" && pwd)

# Limits in processor seconds of the checker, and in wall seconds for a hang
limit=300
hang=3600

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "run_models: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$out" || exit 1

status=0
for model in bdz_msg bdz_pipe; do
  log="$out/$model.log"

  # Translate and build. One thread, so that the processor time of the
  # search is the time of the search alone.
  if ! rumur --threads 1 --deadlock-detection stuck --pack-state off \
      --symmetry-reduction heuristic --output "$out/$model.c" "$here/$model.m"; then
    echo "$model: FAIL (rumur)"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread; then
    echo "$model: FAIL (compile)"
    status=1
    continue
  fi

  # Check. The shell's processor limit kills the checker, and the shell's
  # count of its children's time gives the time used, killed or not.
  start=$(date +%s)
  times >"$out/$model.times"
  (ulimit -t "$limit" && exec timeout "$hang" "$out/$model") >"$log" 2>&1
  rc=$?
  times >>"$out/$model.times"
  seconds=$(($(date +%s) - start))
  cpu=$(awk 'NR % 2 == 0 {
      split($1, user, /[ms]/); split($2, kernel, /[ms]/)
      used = user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] - used
    } END { printf "%.0f", used }' "$out/$model.times")
  explored=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 |
    sed -E 's/^[[:space:]]*([0-9]+) states, ([0-9]+) rules fired.*/\1 states, \2 rules/')

  # Pass only on a completed search with no error
  if [ "$rc" -eq 124 ]; then
    echo "$model: FAIL (over ${hang} s of wall time, see $log)"
    status=1
  elif [ "$rc" -gt 128 ]; then
    echo "$model: FAIL (signal $((rc - 128)) at the limit of ${limit} s of processor time," \
      "${cpu} s counted, see $log)"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log" || [ -z "$explored" ]; then
    echo "$model: FAIL (exit $rc, see $log)"
    status=1
  else
    echo "$model: pass, $explored, ${cpu} s of processor time, ${seconds} s"
  fi
done

exit $status
