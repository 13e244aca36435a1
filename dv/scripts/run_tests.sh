#!/usr/bin/env bash
# Run the tests listed in dv/**/tests.list, one run per test and seed
#
# usage: run_tests.sh -o OUTDIR [-j JOBS] [-t NAME[,NAME...]] [-x NAME[,NAME...]] [-f] [-c TIMES]
# The simulator comes from the environment: SIM_BUILD (once per top and file
# list, may be empty) and SIM_RUN are command templates with @FILELIST@, @TOP@,
# @SEED@ and @DIR@ in them. A test line may end in plusargs for its runs, so
# that tests sharing a top share its build. Builds that read the file list
# SIM_BUILD_SHARED wait for the first of them, so that they can take its
# objects from a compiler cache, and a first build whose log holds the text
# SIM_BUILD_UNSHARED hands that place over to the next. TEST_TIMEOUT is the
# wall-clock limit of each build or run. With -f only the first seed of each
# test runs. TIMES lists the seconds that runs (NAME SECONDS, the longest seed)
# and builds (_build/KEY SECONDS) took before, which set the order of the jobs.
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
  elif missed=$(grep -m 1 -o '^TEST MISSED [a-z-]*' "$log"); then
    verdict="MISSED ${missed#TEST MISSED }"
  elif ! grep -q 'TEST PASSED' "$log"; then
    verdict="FAIL no TEST PASSED line"
  else
    verdict=PASS
  fi
  echo "$verdict|$took" > "$result"
  exit 0
fi

out="" jobs=4 only="" skip="" first="" times=""
while getopts "o:j:t:x:fc:" opt; do
  case $opt in
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    t) only=$OPTARG ;;
    x) skip=$OPTARG ;;
    f) first=1 ;;
    c) times=$OPTARG ;;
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

# Known failures: NAME MISSES REASON, where MISSES lists the words of the
# TEST MISSED lines that the test may end on
declare -A known=()
if [[ -f $known_list ]]; then
  while read -r name misses reason; do
    [[ -z $name || $name == \#* ]] && continue
    [[ $misses =~ ^[a-z-]+(,[a-z-]+)*$ && -n $reason ]] ||
      { echo "$known_list: bad line for $name (want NAME MISSES REASON)" >&2; exit 2; }
    known[$name]=$misses
  done < "$known_list"
fi

# Builds, one per top and file list, and runs
#
# A job starts as soon as a slot is free, the longest first by the times of
# the -c table, and a build's runs join the queue when it ends. A job's
# priority is its own time, and a build's is its time and that of its longest
# run. Jobs missing from the table rank above every job of their kind.
declare -A cost=()
max_build=0 max_run=0
if [[ -n $times ]]; then
  while read -r key seconds _; do
    [[ -z $key || $key == \#* ]] && continue
    seconds=${seconds%.*}
    cost[$key]=$seconds
    if [[ $key == _build/* ]]; then
      ((seconds < max_build)) || max_build=$((seconds + 1))
    else
      ((seconds < max_run)) || max_run=$((seconds + 1))
    fi
  done < "$times"
fi

# Each file list that a file list reads, itself included
expand_list() {
  echo "$1"
  local word path
  while read -r word path _; do
    [[ $word != -f && $word != -F ]] || expand_list "$path"
  done < "$1"
}

job_cmd=() job_rank=()
declare -A key_job=() key_runs=() key_rank=() key_size=() shared=()
for t in "${tests[@]}"; do
  read -r name top filelist seeds args <<< "$t"
  rm -rf "$out/$name"/seed_* "$out/$name"/build.*
  mkdir -p "$out/$name"
  key=${top}_$(echo "$filelist" | tr '/.' '__')
  if [[ -n ${SIM_BUILD:-} && -z ${key_job[$key]:-} ]]; then
    rm -f "$out/_build/$key/build.result"
    mkdir -p "$out/_build/$key"
    key_job[$key]=${#job_cmd[@]}
    job_cmd+=("--build"$'\x1f'"$out"$'\x1f'"$name"$'\x1f'"$top"$'\x1f'"$filelist")
    rank=${cost[_build/$key]:-$max_build}
    job_rank+=("$rank")
    key_rank[$key]=0
    key_runs[$key]=""
    # Builds that read SIM_BUILD_SHARED share its objects through the
    # compiler cache, so the plainest of them, with the fewest lines in its
    # file lists, is built before the others start
    if [[ -n ${SIM_BUILD_SHARED:-} ]]; then
      mapfile -t lists_read < <(expand_list "$filelist")
      if [[ " ${lists_read[*]} " == *" $SIM_BUILD_SHARED "* ]]; then
        shared[$key]=1
        key_size[$key]=$(cat "${lists_read[@]}" | wc -l)
      fi
    fi
  fi
  for seed in ${seeds//,/ }; do
    id=${#job_cmd[@]}
    job_cmd+=("--run"$'\x1f'"$out"$'\x1f'"$name"$'\x1f'"$top"$'\x1f'"$filelist"$'\x1f'"$seed"$'\x1f'"${args:-}")
    rank=${cost[$name]:-$max_run}
    job_rank+=("$rank")
    if [[ -n ${SIM_BUILD:-} ]]; then
      key_runs[$key]+=" $id"
      ((rank <= ${key_rank[$key]})) || key_rank[$key]=$rank
    fi
  done
done

declare -A build_key=()
for key in "${!key_job[@]}"; do
  build_key[${key_job[$key]}]=$key
done

# The first of the shared builds: the plainest, then the highest ranked
choose_first() { # build job ids
  local id key size first_size=0 first_rank=0 first_id=0
  first_shared=""
  for id in "$@"; do
    key=${build_key[$id]} size=${key_size[${build_key[$id]}]}
    if [[ -z $first_shared ]] || ((size < first_size || (size == first_size &&
      (job_rank[id] > first_rank || (job_rank[id] == first_rank && id < first_id))))); then
      first_shared=$key first_size=$size first_rank=${job_rank[id]} first_id=$id
    fi
  done
}

# The queue: runs at once without builds, else the builds, with the shared
# builds held back behind the first of them
ready=() held=() first_shared=""
if [[ -z ${SIM_BUILD:-} ]]; then
  ready=("${!job_cmd[@]}")
else
  shared_ids=()
  for key in "${!key_job[@]}"; do
    id=${key_job[$key]}
    job_rank[id]=$((job_rank[id] + ${key_rank[$key]}))
    [[ -z ${shared[$key]:-} ]] || shared_ids+=("$id")
  done
  choose_first "${shared_ids[@]}"
  for key in "${!key_job[@]}"; do
    if [[ -n ${shared[$key]:-} && $key != "$first_shared" ]]; then
      held+=("${key_job[$key]}")
    else
      ready+=("${key_job[$key]}")
    fi
  done
fi

# CI_SLOTS names a FIFO of job tokens shared with the steps that run beside
# this one. A job takes a token before it starts and gives it back as it ends.
slots=""
if [[ -n ${CI_SLOTS:-} ]]; then
  [[ -p $CI_SLOTS ]] || { echo "run_tests.sh: CI_SLOTS $CI_SLOTS is not a FIFO" >&2; exit 2; }
  exec 9<> "$CI_SLOTS"
  slots=1
fi

declare -A running=()
pick() { # the ready job of the highest rank, first listed on a tie
  local best=-1 at=-1 i
  for i in "${!ready[@]}"; do
    if ((best < 0 || job_rank[ready[i]] > job_rank[best] ||
      (job_rank[ready[i]] == job_rank[best] && ready[i] < best))); then
      best=${ready[i]} at=$i
    fi
  done
  unset 'ready[at]'
  ready=("${ready[@]}")
  picked=$best
}
sweep() { # take ended jobs off the running list and queue what they free
  local id key i
  for id in "${!running[@]}"; do
    kill -0 "${running[$id]}" 2> /dev/null && continue
    unset 'running[$id]'
    key=${build_key[$id]:-}
    [[ -n $key ]] || continue
    read -r -a more <<< "${key_runs[$key]}"
    ready+=("${more[@]}")
    [[ $key == "${first_shared:-}" ]] || continue
    # A first build that could not share, by its log, hands over to the next
    if [[ -n ${SIM_BUILD_UNSHARED:-} && ${#held[@]} -gt 0 ]] &&
      grep -qF "$SIM_BUILD_UNSHARED" "$out/_build/$key/build.log"; then
      choose_first "${held[@]}"
      for i in "${!held[@]}"; do
        [[ ${held[i]} != "${key_job[$first_shared]}" ]] || unset 'held[i]'
      done
      held=("${held[@]}")
      ready+=("${key_job[$first_shared]}")
    else
      ready+=("${held[@]}")
      held=()
    fi
  done
}
while :; do
  sweep
  if ((${#ready[@]} > 0 && ${#running[@]} < jobs)); then
    [[ -z $slots ]] || read -r -n 1 -u 9 _
    pick
    IFS=$'\x1f' read -r -a fields <<< "${job_cmd[picked]}"
    (
      "$0" "${fields[@]}" || true
      [[ -z $slots ]] || printf . >&9
    ) &
    running[$picked]=$!
  elif ((${#running[@]} > 0)); then
    wait -n 2> /dev/null || true
  elif ((${#held[@]} > 0)); then
    echo "run_tests.sh: builds held back with nothing running" >&2
    exit 2
  else
    break
  fi
done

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
      [[ $verdict == MISSED\ * && ,${known[$name]:-}, == *,${verdict#MISSED },* ]] && label=KNOWN-FAIL ||
        unexpected=$((unexpected + 1))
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
