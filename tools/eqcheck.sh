#!/usr/bin/env bash
# eqcheck of a routed netlist against the RTL reference of gatesyn
# Usage: eqcheck.sh DIR REFERENCE NETLIST STAGES LIBERTY...
set -euo pipefail

dir=$1
reference=$2
netlist=$3
stages=$4
shift 4

# eqcheck refuses links and inputs in its own folder, so the inputs are copied one below
rm -rf "$dir"
mkdir -p "$dir/in/lib"
dir=$(realpath "$dir")
cp "$reference" "$dir/in/ref.v"
cp "$reference.boxes" "$dir/in/ref.v.boxes"
cp "$netlist" "$dir/in/net.v"
cp -r "$stages" "$dir/in/stages"
libraries=()
for library in "$@"; do
  name=$(basename "$library" .gz)
  case $library in
    *.gz) gzip -dc "$library" > "$dir/in/lib/$name" ;;
    *) cp "$library" "$dir/in/lib/$name" ;;
  esac
  libraries+=("'in/lib/$name'")
done

cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'ltm_top'
verilog_design2_top: 'ltm_top'
liberty_files: [$(IFS=,; echo "${libraries[*]}")]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${NUM_CORES:-4}
budget_wall_s: ${EQCHECK_WALL_S:-5400}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$dir"
status=0
${EQCHECK:-eqcheck} --config job.yaml > run.log 2>&1 || status=$?
tail -5 run.log
case $status in
  0) echo "eqcheck: equivalent" ;;
  1) echo "eqcheck: not equivalent" ;;
  2) echo "eqcheck: no answer" ;;
  *) echo "eqcheck: exit $status, no proof" ;;
esac
exit $status
