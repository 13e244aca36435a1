#!/usr/bin/env bash
# Run the mutant rows of the enabled units, each in its own copy of the repository
#
# usage: run.sh -o OUTDIR [-j JOBS] [-t TABLE] [-u UNITS]
# A row is killed when its test fails (its watchdog included) and survives when
# the test passes. A row whose copy does not build, whose line is gone or whose
# test runs out of wall-clock time is reported as such, never as killed, and so
# is a test whose log reaches its size limit before any check fails. The run
# fails on any of these and on a survivor that the table does not waive.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

# One row, called back through xargs
if [[ ${1:-} == --row ]]; then
  out=$2 id=$3
  IFS=$'\t' read -r _ unit file line old new test kind waiver < <(awk -F'\t' -v id="$id" '$1 == id' "$TABLE")
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv tools "$copy"/
  # Each copy keeps only its logs, because the copies of every row with their
  # builds would fill several gigabytes
  report() {
    for log in "$copy"/build/test/"$test"/seed_*.log; do
      [[ -f $log ]] || continue
      if (($(stat -c %s "$log") > 2097152)); then
        { head -c 1048576 "$log"; printf '\n[... cut to its first and last megabyte ...]\n'; tail -c 1048576 "$log"; } > "$copy/${log##*/}"
      else
        cp "$log" "$copy"/
      fi
    done
    find "$copy" -mindepth 1 -maxdepth 1 ! -name '*.log' -exec rm -rf {} +
    echo "$1|$unit|$file:$line|$test|$waiver" > "$out/$id.result"
    exit 0
  }

  # The line must still read as the table says
  current=$(sed -n "${line}p" "$copy/$file" 2> /dev/null || true)
  [[ $current == "$old" ]] || report "line gone"
  NEW=$new LINE=$line perl -i -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{LINE}' "$copy/$file"

  read -r top filelist _ < <(awk -v t="$test" '$1 == t { print $2, $3, $4 }' $(find dv -name tests.list))
  [[ -n ${top:-} ]] || report "no test $test"
  ! grep -q "^$test\b" dv/known_failing.list || report "test is known to fail"
  check=${SIM_BUILD:-$SIM_ELAB}
  check=${check//@DIR@/build/test/$test}
  check=${check//@FILELIST@/$filelist}
  check=${check//@TOP@/$top}
  mkdir -p "$copy/build/test/$test"
  (cd "$copy" && timeout -k 10 "${TEST_TIMEOUT:-900}" bash -c "$check") > "$copy/build.log" 2>&1 ||
    report "does not build"

  # A seed log is stopped at LOG_LIMIT_MB, because a fault that fails an
  # assertion in every cycle writes tens of gigabytes. A run stopped there
  # counts as killed only if a check had failed before it.
  limit_kb=$((${LOG_LIMIT_MB:-1024} * 1024))
  (cd "$copy" && ulimit -f "$limit_kb" && dv/scripts/run_tests.sh -o build/test -j 1 -t "$test") > "$copy/test.log" 2>&1 || true
  for log in "$copy"/build/test/"$test"/seed_*.log; do
    [[ -f $log ]] && (($(stat -c %s "$log") >= limit_kb * 1024)) || continue
    if grep -q -m 1 -E '^(\[[0-9]+\] )?ERROR:' "$log"; then report killed; fi
    report "log limit"
  done
  if grep -q 'timed out' "$copy/test.log"; then report "timed out"; fi
  if grep -q '^FAIL' "$copy/test.log"; then report killed; fi
  if grep -q ' passed, 0 failed$' "$copy/test.log"; then report survived; fi
  report "test did not run"
fi

out="" jobs=4 units_file=dv/mutants/units.enabled
export TABLE=dv/mutants/mutants.tsv
while getopts "o:j:t:u:" opt; do
  case $opt in
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    t) TABLE=$OPTARG ;;
    u) units_file=$OPTARG ;;
    *) exit 2 ;;
  esac
done
[[ -n $out && -n ${SIM_RUN:-} ]] || { echo "run.sh: needs -o OUTDIR and SIM_RUN" >&2; exit 2; }
mkdir -p "$out"
out=$(cd "$out" && pwd)

units=$(awk '!/^[[:space:]]*#/ && NF { print $1 }' "$units_file")
ids=$(awk -F'\t' -v units=" $(echo $units) " '!/^#/ && NF && index(units, " " $2 " ") { print $1 }' "$TABLE")
if [[ -z $ids ]]; then
  echo "mutants: no rows to run (units enabled: ${units:-none})"
  exit 0
fi
rm -f "$out"/*.result
echo "$ids" | xargs -P "$jobs" -I{} "$0" --row "$out" {}

# A survivor passes only if the table proves it equivalent (dv/mutants/equiv.sh)
# or waives it with a reason, and at most two rows may be waived. A survivor
# marked "known:" is listed in doc/known_issues.rst and still fails the run.
killed=0 proved=0 waived=0 survived=0 not_run=0
for id in $ids; do
  IFS='|' read -r verdict unit where test waiver < "$out/$id.result"
  if [[ $verdict == killed ]]; then
    killed=$((killed + 1))
  elif [[ $verdict == survived && $waiver == known:* ]]; then
    survived=$((survived + 1))
    verdict="survived, $waiver"
  elif [[ $verdict == survived && $waiver == "proved equivalent"* ]]; then
    proved=$((proved + 1))
    verdict="survived, $waiver"
  elif [[ $verdict == survived && -n $waiver ]]; then
    waived=$((waived + 1))
    verdict="survived, waived: $waiver"
  elif [[ $verdict == survived ]]; then
    survived=$((survived + 1))
  else
    not_run=$((not_run + 1))
  fi
  printf '%-4s %-10s %-40s %-20s %s\n' "$id" "$unit" "$where" "$test" "$verdict"
done
rows=$(awk -F'\t' '!/^#/ && NF' "$TABLE" | wc -l)
left=$((rows - $(echo "$ids" | wc -l)))
echo "mutants: $rows rows in $TABLE, $left of them in units not enabled"
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $survived survived, $not_run not run"
((survived == 0 && not_run == 0 && waived <= 2))
