#!/usr/bin/env bash
# Run the CI steps side by side on one pool of job slots
#
# usage: ci.sh -o OUTDIR -j JOBS
# The two test steps start at once and take each build and run from the
# shared slots, the longest first, because the coverage builds and the longest
# runs of both simulators make the longest chains. Lint and synthesis lint run
# beside them, and the formal proofs and the mutants follow. Each step's
# output is printed when it ends, with its wall-clock time, and the run fails
# if any step did. The logs stay in OUTDIR.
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

# One step, its log printed whole when it ends. A step on the pool takes each
# of its builds and runs from the shared slots, and any other step runs its own
# J jobs.
step() {
  local name=$1 pool=$2 start status=ok took
  start=$(date +%s)
  if [[ $pool == pool ]]; then
    $make --no-print-directory "$name" SLIM=1 J="$jobs" > "$out/$name.log" 2>&1 || status=failed
  else
    env -u CI_SLOTS $make --no-print-directory "$name" SLIM=1 J="$jobs" > "$out/$name.log" 2>&1 || status=failed
  fi
  took=$(($(date +%s) - start))
  printf 'ci: %-9s %6d s  %3d:%02d  %s\n' "$name" "$took" $((took / 60)) $((took % 60)) "$status" > "$out/$name.time"
  (
    flock 8
    cat "$out/$name.log" "$out/$name.time"
  ) 8> "$out/print.lock"
  [[ $status == ok ]]
}

# The formal proofs and the mutants hold many jobs each for minutes, so they
# follow the test steps with every job to themselves rather than starve them.
status=0
step coverage pool &
coverage_pid=$!
step test pool &
test_pid=$!
for name in lint elab; do step "$name" own || status=1; done
wait "$coverage_pid" || status=1
wait "$test_pid" || status=1
step formal own || status=1
step mutants own || status=1

took=$(($(date +%s) - start_all))
for name in lint test coverage elab formal mutants; do
  cat "$out/$name.time"
done
printf 'ci: %-9s %6d s  %3d:%02d\n' total "$took" $((took / 60)) $((took % 60))
exit $status
