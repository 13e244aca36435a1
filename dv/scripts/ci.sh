#!/usr/bin/env bash
# Run the CI steps side by side on one pool of job slots
#
# usage: ci.sh -o OUTDIR -j JOBS
# The two test steps start at once and take each build and run from the
# shared slots, the longest first, because the coverage builds and the longest
# runs of both simulators make the longest chains. Beside them the other steps
# follow one another: lint, synthesis lint, the formal proofs and the mutants,
# where the last two hold a third of the slots while they run. Each step's
# output is printed when it ends, with the time from its start (once it holds
# its slots) to its end, and the run fails if any step did. The logs stay in
# OUTDIR.
set -euo pipefail

cd "$(dirname "$0")/../.."
out="" jobs=4
while getopts "o:j:" opt; do
  case $opt in
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    *) exit 2 ;;
  esac
done
[[ -n $out ]] || { echo "ci.sh: needs -o OUTDIR" >&2; exit 2; }
make=${MAKE:-make}
start_all=$(date +%s)

rm -rf "$out"
mkdir -p "$out"
export CI_SLOTS=$(cd "$out" && pwd)/slots
mkfifo "$CI_SLOTS"
exec 9<> "$CI_SLOTS"
printf "%${jobs}s" "" | tr ' ' . >&9
third=$(((jobs + 2) / 3))

# One step, its log printed whole when it ends. A step that holds slots runs
# that many jobs and keeps its inner test runs off the pool.
step() {
  local name=$1 held=$2 start status=ok took i
  for ((i = 0; i < held; i++)); do read -r -n 1 -u 9 _; done
  start=$(date +%s)
  if ((held > 0)); then
    env -u CI_SLOTS $make --no-print-directory "$name" SLIM=1 J="$held" > "$out/$name.log" 2>&1 || status=failed
  else
    $make --no-print-directory "$name" SLIM=1 J="$jobs" > "$out/$name.log" 2>&1 || status=failed
  fi
  for ((i = 0; i < held; i++)); do printf . >&9; done
  took=$(($(date +%s) - start))
  printf 'ci: %-9s %6d s  %3d:%02d  %s\n' "$name" "$took" $((took / 60)) $((took % 60)) "$status" > "$out/$name.time"
  (
    flock 8
    cat "$out/$name.log" "$out/$name.time"
  ) 8> "$out/print.lock"
  [[ $status == ok ]]
}

status=0
step coverage 0 &
coverage_pid=$!
step test 0 &
test_pid=$!
for name in lint elab; do step "$name" 0 || status=1; done
step formal "$third" || status=1
step mutants "$third" || status=1
wait "$coverage_pid" || status=1
wait "$test_pid" || status=1

took=$(($(date +%s) - start_all))
for name in lint test coverage elab formal mutants; do
  cat "$out/$name.time"
done
printf 'ci: %-9s %6d s  %3d:%02d\n' total "$took" $((took / 60)) $((took % 60))
exit $status
