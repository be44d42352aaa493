#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run every proof and fail unless all pass
# =============================================================================
set -u

out=$(realpath -m "${1:?usage: run_formal.sh OUTPUT_DIR}")
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
jobs=${FORMAL_JOBS:-2}
mkdir -p "$out"

# abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp

# =============================================================================
# Task list
# =============================================================================

# one line per task: proof file and task name
list="$out/tasks.txt"
: >"$list"
cd "$here" || exit 1
for sby_file in *.sby; do
  awk -v file="$sby_file" '
    /^\[/ { in_tasks = ($0 == "[tasks]"); next }
    in_tasks && NF { print file, $1 }
  ' "$sby_file" >>"$list"
done

# Longest first by the times of the last run in this folder, so that no long
# task starts last. A task without a time goes first.
order="$out/order.txt"
while read -r sby_file task; do
  last=$(cat "$out/${sby_file%.sby}_$task.time" 2>/dev/null)
  echo "${last:-100000} $sby_file $task"
done <"$list" | sort -s -k1,1nr | cut -d' ' -f2- >"$order"

# A task waived in the README's known issues may fail without failing the
# run, but only on the assertions that its waiver names
waivers=$(python3 -c 'import sys; sys.path.insert(0, sys.argv[1]); import run_tests
print("\n".join(run_tests.known_issues()))' "$root/dv") || exit 1

waived() {
  python3 -c 'import sys; sys.path.insert(0, sys.argv[1]); import run_tests
name, log = sys.argv[2], sys.argv[3]
waivers = run_tests.known_issues()
sys.exit(0 if name in waivers and run_tests.waived_proof(log, waivers[name]) else 1)' \
    "$root/dv" "$1" "$2"
}

# =============================================================================
# Runs
# =============================================================================

run_task() {
  local sby_file=$1 task=$2 name=${1%.sby}
  local start=$SECONDS
  # Each task gets a folder of its own. With a shared prefix, tasks of one
  # file share a status database that a task starting with -f may delete
  # under one already running.
  rm -rf "$out/${name}_$task"
  # 1200 s of processor time per process, so a loaded machine stretches a
  # task without ending it, and an hour of wall time against a hang. The
  # 74-cycle bound of the channel scheduler takes about 600 s in its solver
  # alone, so a lower limit ends it on a slower machine.
  (ulimit -t 1200; timeout 3600 sby -f -j 1 -d "$out/${name}_$task" "$sby_file" "$task") \
    >"$out/${name}_$task.log" 2>&1
  echo "$((SECONDS - start))" >"$out/${name}_$task.time"
}
export -f run_task
export out

start=$SECONDS
xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"' <"$order"

# =============================================================================
# Results
# =============================================================================

status=0
failed=()
while read -r sby_file task; do
  name=${sby_file%.sby}_$task
  dir="$out/$name"
  result=$(awk '{print $1; exit}' "$dir/status" 2>/dev/null)
  result=${result:-NONE}
  mode=$(awk '$1 == "mode" {print $2}' "$dir/config.sby" 2>/dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "$dir/config.sby" 2>/dev/null)
  case "$mode" in
    bmc) kind="bounded at ${depth} cycles" ;;
    prove) kind="proved" ;;
    cover) kind="cover, ${depth} cycles" ;;
    *) kind="unknown mode" ;;
  esac
  note=""
  if [ "$result" = "PASS" ]; then
    grep -qx "$name" <<<"$waivers" && note="known issue now passes"
  elif [ "$result" = "FAIL" ] && waived "$name" "$out/$name.log"; then
    note="known issue"
  else
    status=1
    note="see ${name}.log"
    failed+=("$name")
  fi
  [ "$mode" = "bmc" ] || [ "$mode" = "prove" ] || [ "$mode" = "cover" ] || status=1
  printf '%-32s %-6s %-24s %5ss  %s\n' "$name" "$result" "$kind" \
    "$(cat "$out/$name.time" 2>/dev/null)" "$note"
done <"$list"

# tails of failed logs last, where a cut-off report still shows them
for name in "${failed[@]}"; do
  echo "--- $name.log (last lines)"
  tail -n 8 "$out/$name.log" 2>/dev/null
done

echo "formal: $((SECONDS - start)) s on $jobs jobs"
if [ "$status" -ne 0 ]; then
  echo "formal: FAIL"
else
  echo "formal: PASS"
fi
exit "$status"
