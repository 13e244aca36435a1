#!/usr/bin/env bash
# Run the tests listed in dv/**/tests.list, one run per test and seed
#
# usage: run_tests.sh -o OUTDIR [-j JOBS] [-t NAME[,NAME...]] [-x NAME[,NAME...]] [-f]
# The simulator comes from the environment: SIM_BUILD (once per top and file
# list, may be empty) and SIM_RUN are command templates with @FILELIST@, @TOP@,
# @SEED@ and @DIR@ in them. A test line may end in plusargs for its runs, so
# that tests sharing a top share its build. TEST_TIMEOUT is the wall-clock
# limit of each build or run. With -f only the first seed of each test runs.
set -euo pipefail

cd "$(dirname "$0")/../.."
known_list=dv/known_failing.list
timeout_s=${TEST_TIMEOUT:-900}

fill() { # template dir filelist top seed
  local cmd=${1//@DIR@/$2}
  cmd=${cmd//@FILELIST@/$3}
  cmd=${cmd//@TOP@/$4}
  echo "${cmd//@SEED@/$5}"
}

# One build or run, called back through xargs
if [[ ${1:-} == --build || ${1:-} == --run ]]; then
  mode=$1 out=$2 name=$3 top=$4 filelist=$5 seed=${6:-0} args=${7:-}
  dir=$out/$name
  bdir=$dir
  [[ -z ${SIM_BUILD:-} ]] || bdir=$out/_build/${top}_$(echo "$filelist" | tr '/.' '__')
  start=$(date +%s%N)
  if [[ $mode == --run && -n ${SIM_BUILD:-} && $(cut -d'|' -f1 "$bdir/build.result") != PASS ]]; then
    echo "FAIL build failed, see $bdir/build.log|0.0" > "$dir/seed_$seed.result"
    exit 0
  fi
  if [[ $mode == --build ]]; then
    log=$bdir/build.log result=$bdir/build.result
    cmd=$(fill "$SIM_BUILD" "$bdir" "$filelist" "$top" 0)
  else
    log=$dir/seed_$seed.log result=$dir/seed_$seed.result
    cmd="$(fill "$SIM_RUN" "$bdir" "$filelist" "$top" "$seed") ${args//,/ }"
  fi
  rc=0
  timeout -k 10 "$timeout_s" bash -c "$cmd" > "$log" 2>&1 < /dev/null || rc=$?
  tenths=$((($(date +%s%N) - start) / 100000000))
  took=$((tenths / 10)).$((tenths % 10))
  if ((rc == 124 || rc == 137)); then
    verdict="FAIL timed out after ${timeout_s} s"
  elif [[ $mode == --build ]]; then
    ((rc == 0)) && verdict=PASS || verdict="FAIL build exit $rc"
  elif ((rc != 0)); then
    verdict="FAIL exit $rc"
  elif grep -q 'TEST FAILED' "$log"; then
    verdict="FAIL printed TEST FAILED"
  elif ! grep -q 'TEST PASSED' "$log"; then
    verdict="FAIL no TEST PASSED line"
  else
    verdict=PASS
  fi
  echo "$verdict|$took" > "$result"
  exit 0
fi

out="" jobs=4 only="" skip="" first=""
while getopts "o:j:t:x:f" opt; do
  case $opt in
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    t) only=$OPTARG ;;
    x) skip=$OPTARG ;;
    f) first=1 ;;
    *) exit 2 ;;
  esac
done
[[ -n $out && -n ${SIM_RUN:-} ]] || { echo "run_tests.sh: needs -o OUTDIR and SIM_RUN" >&2; exit 2; }

# Test lines: NAME TOP FILELIST SEEDS
mapfile -t lists < <(find dv -name tests.list | sort)
declare -A seen=()
tests=()
for list in "${lists[@]}"; do
  while read -r name top filelist seeds args extra; do
    [[ -z $name || $name == \#* ]] && continue
    [[ -z $only || ,$only, == *,$name,* ]] || { seen[$name]=1; continue; }
    [[ ,$skip, != *,$name,* ]] || { seen[$name]=1; continue; }
    if [[ -z $seeds || -n $extra || ! $seeds =~ ^[1-9][0-9]*(,[1-9][0-9]*)*$ ||
      ! ${args:-+} =~ ^\+[^[:space:]]*$ ]]; then
      echo "$list: bad line for $name (want NAME TOP FILELIST SEEDS [+PLUSARGS], seeds positive)" >&2
      exit 2
    fi
    [[ -f $filelist ]] || { echo "$list: $name: no file list $filelist" >&2; exit 2; }
    [[ -z ${seen[$name]:-} ]] || { echo "$list: test $name listed twice" >&2; exit 2; }
    seen[$name]=1
    [[ -z $first ]] || seeds=${seeds%%,*}
    tests+=("$name $top $filelist $seeds ${args:-}")
  done < "$list"
done
for name in ${only//,/ }; do
  [[ -n ${seen[$name]:-} ]] || { echo "run_tests.sh: no test named $name" >&2; exit 2; }
done
((${#tests[@]} > 0)) || { echo "run_tests.sh: no test listed" >&2; exit 2; }

declare -A known=()
if [[ -f $known_list ]]; then
  while read -r name _; do
    [[ -z $name || $name == \#* ]] || known[$name]=1
  done < "$known_list"
fi

# Builds, one per top and file list, then runs
builds=() runs=()
declare -A built=()
for t in "${tests[@]}"; do
  read -r name top filelist seeds args <<< "$t"
  rm -rf "$out/$name"/seed_* "$out/$name"/build.*
  mkdir -p "$out/$name"
  key=${top}_$(echo "$filelist" | tr '/.' '__')
  if [[ -n ${SIM_BUILD:-} && -z ${built[$key]:-} ]]; then
    built[$key]=1
    rm -f "$out/_build/$key/build.result"
    mkdir -p "$out/_build/$key"
    builds+=("$out" "$name" "$top" "$filelist")
  fi
  for seed in ${seeds//,/ }; do
    runs+=("$out" "$name" "$top" "$filelist" "$seed" "${args:-}")
  done
done
if [[ -n ${SIM_BUILD:-} ]]; then
  printf '%s\n' "${builds[@]}" | xargs -d '\n' -n 4 -P "$jobs" "$0" --build
fi
printf '%s\n' "${runs[@]}" | xargs -d '\n' -n 6 -P "$jobs" "$0" --run

# Report
passed=0 failed=0 unexpected=0
for t in "${tests[@]}"; do
  read -r name top filelist seeds _ <<< "$t"
  for seed in ${seeds//,/ }; do
    IFS='|' read -r verdict took < "$out/$name/seed_$seed.result"
    if [[ $verdict == PASS ]]; then
      passed=$((passed + 1))
      printf 'PASS        %-32s seed %-6s %6s s\n' "$name" "$seed" "$took"
    else
      failed=$((failed + 1))
      label=FAIL
      [[ -n ${known[$name]:-} ]] && label=KNOWN-FAIL || unexpected=$((unexpected + 1))
      printf '%-11s %-32s seed %-6s %6s s  %s (%s)\n' "$label" "$name" "$seed" "$took" \
        "${verdict#FAIL }" "$out/$name/seed_$seed.log"
    fi
  done
done
summary="$passed passed, $failed failed"
echo "$summary" > "$out/summary.txt"
((failed == 0 || unexpected > 0)) || echo "all $failed failures are listed in $known_list"
echo "$summary"
((unexpected == 0))
