#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run every proof and fail unless all pass
# =============================================================================
set -u

out=$(realpath -m "${1:?usage: run_formal.sh OUTPUT_DIR}")
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

# abc hangs with a long TMPDIR or a dumb terminal
export TMPDIR=/tmp

status=0
cd "$here" || exit 1
for sby_file in *.sby; do
  name=${sby_file%.sby}
  rm -rf "$out/$name"_*
  start=$SECONDS
  timeout 600 sby -f --prefix "$out/$name" "$sby_file" >"$out/$name.log" 2>&1
  rc=$?
  for task_dir in "$out/$name"_*; do
    [ -d "$task_dir" ] || continue
    result=$(cat "$task_dir/status" 2>/dev/null | awk '{print $1}')
    printf '%-28s %-6s\n' "$(basename "$task_dir")" "${result:-NONE}"
    [ "$result" = "PASS" ] || status=1
  done
  printf '%-28s %ss\n' "$name" "$((SECONDS - start))"
  [ "$rc" -eq 0 ] || status=1
done

if [ "$status" -ne 0 ]; then
  echo "formal: FAIL"
else
  echo "formal: PASS"
fi
exit "$status"
