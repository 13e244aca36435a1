#!/bin/sh
# Summary of one gatesyn run: synth_summary.sh DIR UNIT BUILD
#
# Prints the cell count, the worst setup slack of the netlist (report_checks:
# ideal clocks, wires by fan-out) over all paths and over data paths alone
# (reset inputs cut), that of gatesyn's layout estimate (FLOW-040), and the
# failing endpoints. Exits 1 if a report is missing or a line cannot be read.
set -u
dir=$1
unit=$2
build=$3

fail() {
  echo "synth $unit: FAILED ($1)" >&2
  exit 1
}

# slack_of FILE: the figure of a report_worst_slack report
slack_of() {
  [ -s "$1" ] || fail "no $(basename "$1")"
  value=$(sed -n 's/^worst slack \(-\{0,1\}[0-9][0-9.]*\)$/\1/p' "$1")
  [ -n "$value" ] || fail "worst slack not found in $(basename "$1")"
  echo "$value"
}

# failing_of FILE: endpoints with negative slack of a report_checks -format end
# report, which says "no path is found" where there are none
failing_of() {
  [ -f "$1" ] || fail "no $(basename "$1")"
  if grep -v -e '^Endpoint .*, slack -\{0,1\}[0-9][0-9.]*\(, from .*\)\{0,1\}$' \
    -e '^[Nn]o path is found$' "$1" | grep -q .; then
    fail "unparsed line in $(basename "$1")"
  fi
  grep -c '^Endpoint .*, slack -' "$1" || true
}

[ -s "$dir/netlist.v" ] || fail "no netlist"
[ -s "$dir/results.txt" ] || fail "no results.txt"

cells=$(sed -n 's/^cells \([0-9][0-9]*\)$/\1/p' "$dir/results.txt")
registers=$(sed -n 's/^registers \([0-9][0-9]*\)$/\1/p' "$dir/results.txt")
area=$(sed -n 's/^area \([0-9][0-9.]*\)$/\1/p' "$dir/results.txt")
estimate=$(grep -o 'FLOW-040\].*' "$dir/synth.log" | head -n 1)
[ -n "$cells" ] || fail "cell count not found in results.txt"
[ -n "$registers" ] || fail "register count not found in results.txt"
[ -n "$area" ] || fail "area not found in results.txt"
[ -n "$estimate" ] || fail "FLOW-040 not found in synth.log"

slack=$(slack_of "$dir/worst_slack.txt") || exit 1
data_slack=$(slack_of "$dir/data_worst_slack.txt") || exit 1
failing=$(failing_of "$dir/endpoints.txt") || exit 1
data_failing=$(failing_of "$dir/data_endpoints.txt") || exit 1
grep '^Endpoint .*, slack -' "$dir/data_endpoints.txt" > "$dir/failing.txt" || true

echo "synth $unit ($build build): $cells cells ($registers registers), area $area um2"
echo "synth $unit: worst setup slack $slack ps, $failing failing endpoints (all paths, 2500 ps core clock)"
echo "synth $unit: worst setup slack $data_slack ps, $data_failing failing endpoints (data paths, reset inputs cut)"
echo "synth $unit: layout estimate: ${estimate#FLOW-040] }"
if [ "$data_failing" -gt 0 ]; then
  head -n 10 "$dir/failing.txt" | sed "s/^/synth $unit:   /"
  echo "synth $unit: all failing data endpoints in $dir/failing.txt, paths in $dir/data_timing.txt"
fi
