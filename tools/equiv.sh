#!/usr/bin/env bash
# =============================================================================
# equiv.sh : eqcheck of a routed block against its RTL
# =============================================================================
set -euo pipefail

if [ $# -ne 8 ]; then
  echo "usage: equiv.sh FOLDER NETLIST TOP LIST PARAMS DEFINES LIBS STAGES" >&2
  exit 2
fi
folder=$1
netlist=$2
top=$3
list=$4
params=$5
defines=$6
libs=$7
stages=$8
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-2}

for path in "$netlist" "$list" "$stages"; do
  if [ ! -e "$path" ]; then
    echo "equiv.sh: $path is missing" >&2
    exit 1
  fi
done

# =============================================================================
# Inputs one folder below the working folder
# =============================================================================
# eqcheck refuses links and inputs in its own folder, so the work runs in the
# real path with copies in in/.
work=$(realpath -m "$folder")
rm -rf "$work"
mkdir -p "$work/in/lib"
cp -r "$stages" "$work/in/stages"
cp "$netlist" "$work/in/net.v"

lib_entries=()
for lib in $libs; do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gzip -dc "$lib" > "$work/in/lib/$name" ;;
    *)    cp "$lib" "$work/in/lib/$name" ;;
  esac
  lib_entries+=("'in/lib/$name'")
done

ref_args=(--top "$top" --ignore-assertions -f "$list" -o "$work/in/ref.v")
for define in $defines; do
  ref_args+=(-D "$define")
done
for param in $params; do
  ref_args+=(-G "$param")
done
for lib in "$work"/in/lib/*.lib; do
  ref_args+=(--lib "$lib")
done
gatesyn ref "${ref_args[@]}" --findings "$work/in/ref.findings" > "$work/ref.log" 2>&1 \
  || { tail -20 "$work/ref.log"; exit 1; }

# =============================================================================
# Job
# =============================================================================
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$work/in/ref.findings"; then
  golden_x=dont_care
fi
lib_list=$(IFS=,; echo "${lib_entries[*]}")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: $budget
threads: $threads
report_json: 'report.json'
EOF

# =============================================================================
# Proof
# =============================================================================
# Only exit 0 is a proof; 2 is no answer and fails like a difference.
cd "$work"
set +e
eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
set -e
tail -5 eqcheck.log
if [ $status -ne 0 ]; then
  echo "equiv.sh: $top is not proved equal (exit $status), see $work/eqcheck.log" >&2
  exit 1
fi
echo "equiv.sh: $top proved equal to its RTL"
