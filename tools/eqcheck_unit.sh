#!/usr/bin/env bash
# Equivalence of one routed unit with its RTL
#
# Usage: eqcheck_unit.sh TOP FILE_LIST STAGES NETLIST WORK_DIR LIBERTY...
set -euo pipefail

if [ $# -lt 6 ]; then
  echo "eqcheck_unit: usage: TOP FILE_LIST STAGES NETLIST WORK_DIR LIBERTY..." >&2
  exit 2
fi
top=$1
file_list=$2
stages=$3
netlist=$4
work=$5
shift 5
threads=${EQCHECK_THREADS:-4}
budget=${EQCHECK_BUDGET_S:-1800}

for input in "$file_list" "$netlist"; do
  test -f "$input" || { echo "eqcheck_unit: no file $input" >&2; exit 2; }
done
test -d "$stages" || { echo "eqcheck_unit: no synthesis stages in $stages" >&2; exit 2; }

# Lay out the inputs one folder below the job, in a folder of its own
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
echo "eqcheck_unit: $top, reference from $file_list"
gatesyn ref --top "$top" --ignore-assertions --findings "$work/in/findings.txt" \
  -o "$work/in/ref.v" -f "$file_list" > "$work/ref.log" 2>&1 \
  || { tail -20 "$work/ref.log"; exit 2; }
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# Take an unknown of the RTL as free only where the findings name one
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
  echo "eqcheck_unit: the reference holds unknowns, so they are don't-cares:"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt" | sed 's/^/  /'
fi

# Write the job
libs=""
for lib in "$@"; do
  libs="$libs${libs:+, }'$(realpath "$lib")'"
done
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
JOB

# Prove, and pass on exit 0 alone
cd "$work"
status=0
start=$(date +%s)
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
echo "eqcheck_unit: $top checked in $(( $(date +%s) - start )) s"
tail -5 eqcheck.log
case $status in
  0) echo "eqcheck_unit: $top equivalent" ;;
  1) echo "eqcheck_unit: $top NOT equivalent (log $work/eqcheck.log)" ;;
  *) echo "eqcheck_unit: $top no verdict, exit $status (log $work/eqcheck.log)" ;;
esac
exit $status
