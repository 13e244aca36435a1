#!/usr/bin/env bash
# Print the run and build times of a test run, for run_tests.sh -c
#
# usage: times.sh TEST_DIR
# Each test gets the time of its longest seed and each build its own time, in
# whole seconds, the longest first.
set -euo pipefail

dir=${1:?usage: times.sh TEST_DIR}
echo "# Seconds of each run and build of a full test run, written by dv/scripts/times.sh (make times)"
for result in "$dir"/*/seed_*.result "$dir"/_build/*/build.result; do
  [[ -f $result ]] || continue
  name=${result#"$dir"/}
  IFS='|' read -r _ seconds < "$result"
  echo "${name%/*} ${seconds%.*}"
done | awk '!($1 in t) || $2 > t[$1] { t[$1] = $2 } END { for (n in t) print n, t[n] }' |
  sort -k2,2nr -k1,1
