#!/bin/sh
# Equivalence of a routed unit with its RTL: pnr_eq.sh UNIT SIZE DIR
#
# gatesyn writes the unit's RTL as the reference (same file list and
# parameters as synthesis), and eqcheck proves the flow's routed netlist
# (6_final.v) against it, guided by the stages of the unit's synthesis. Only a
# proof passes: exit 1 (a difference), 2 (no answer, a time-out among them) and
# every other status fail. The result line goes to DIR/eq/result.txt.
set -u
unit=$1
size=$2
dir=$3
tag="pnr $unit ($size)"
eq=$dir/eq
synth=build/synth/$unit/$size
routed=$dir/results/asap7/${unit}_$size/base/6_final.v
budget=${PNR_EQ_BUDGET:-3600}

fail() {
  echo "$tag: equivalence FAILED ($1)" | tee "$eq/result.txt"
  exit 1
}

rm -rf "$eq"
mkdir -p "$eq/in"
[ -s "$routed" ] || fail "no routed netlist"
[ -d "$synth/stages" ] || fail "no synthesis stages in $synth"

# Parameters and libraries, as synthesis took them
parameters=$(awk -v unit="$unit" -v size="$size" \
  '$1 == unit && $2 == size { for (i = 3; i <= NF; i++) printf " -G %s", $i }' syn/units.list)
libraries=$(sed -n 's/^WC_LIB_FILES: *//p' "$synth/flow_vars.txt")
[ -n "$libraries" ] || fail "no libraries in $synth/flow_vars.txt"
lib_options=
lib_list=
for lib in $libraries; do
  lib_options="$lib_options --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

# Reference, netlist and hints one folder below the checker's own
# shellcheck disable=SC2086
gatesyn ref --top "$unit" $parameters $lib_options --ignore-assertions \
  --findings "$eq/in/findings.txt" -o "$eq/in/ref.v" -f "rtl/grd_gnss_$size.f" \
  > "$eq/ref.log" 2>&1 || fail "gatesyn ref, see $eq/ref.log"
cp "$routed" "$eq/in/net.v"
cp -r "$synth/stages" "$eq/in/stages"

# Clocks: the core clock and each sample clock of the unit
clocks="'i_clk'"
ports=$(sed -n 's/^ *input  *\(wire  *\)\{0,1\}\[\([0-9]*\):0\] *i_smp_clk *;.*/\2/p' "$eq/in/net.v" | head -n 1)
if [ -n "$ports" ]; then
  port=0
  while [ "$port" -le "$ports" ]; do
    clocks="$clocks, 'i_smp_clk[$port]'"
    port=$((port + 1))
  done
elif grep -q '^ *input  *\(wire  *\)\{0,1\}i_smp_clk *;' "$eq/in/net.v"; then
  clocks="$clocks, 'i_smp_clk'"
fi

# An x that the reference holds (findings x, undriven, full_case,
# parallel_case) may take any value in the netlist only where the findings say
# so; the file is kept beside the report.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$eq/in/findings.txt"; then
  golden_x=dont_care
fi
control_rule=
case "$clocks" in
  *,*) control_rule="control_rule: off" ;;
esac

cat > "$eq/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clocks]
hints: ['in/stages']
threads: ${PNR_CORES:-3}
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
$control_rule
JOB

start=$(date +%s)
(cd "$eq" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
seconds=$(($(date +%s) - start))
case $status in
  0) echo "$tag: equivalence proved in $seconds s (eqcheck exit 0, golden_x $golden_x)" | tee "$eq/result.txt" ;;
  1) fail "not equivalent, see $eq/run.log" ;;
  2) fail "no answer after $seconds s, see $eq/run.log" ;;
  *) fail "eqcheck exit $status, see $eq/run.log" ;;
esac
