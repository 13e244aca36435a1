#!/usr/bin/env bash
# Run every SymbiYosys task of dv/formal/*.sby and print one line per task
#
# usage: run.sh -o OUTDIR [-j JOBS] [-t FILE[,FILE...]]
# A task passes only when SymbiYosys reports PASS. A failed, undecided or
# timed-out task, or a missing tool, fails the run. FORMAL_TIMEOUT is the
# wall-clock limit of each task in seconds.
set -euo pipefail

cd "$(dirname "$0")/../.."
timeout_s=${FORMAL_TIMEOUT:-1200}

# One task, called back through xargs
if [[ ${1:-} == --task ]]; then
  out=$2 sby_file=$3 task=$4
  name=$(basename "$sby_file" .sby)_$task
  dir=$out/$name
  cfg=$(sby --dumpcfg "$sby_file" "$task")
  mode=$(awk '$1 == "mode" { print $2 }' <<< "$cfg")
  depth=$(awk '$1 == "depth" { print $2 }' <<< "$cfg")
  engine=$(awk '/^\[engines\]/ { getline; print; exit }' <<< "$cfg")
  case $mode in
    prove) [[ $engine == "abc pdr" ]] && kind=full || kind="full, induction ${depth:-20}" ;;
    bmc) kind="bounded ${depth:-20}" ;;
    cover) kind="cover ${depth:-20}" ;;
    *) kind=$mode ;;
  esac
  start=$(date +%s)
  rc=0
  timeout -k 10 "$timeout_s" sby -f "$sby_file" -d "$dir" "$task" > "$out/$name.log" 2>&1 || rc=$?
  took=$(($(date +%s) - start))
  status=$(cut -d' ' -f1 "$dir/status" 2> /dev/null || true)
  if ((rc == 124 || rc == 137)); then
    verdict="FAIL timed out"
  elif [[ $status == PASS && $rc == 0 ]]; then
    verdict=PASS
  else
    verdict="FAIL ${status:-ERROR}"
  fi
  printf '%-6s %-32s %-20s %-16s %5s s\n' "${verdict%% *}" "$name" "$kind" "$engine" "$took" > "$out/$name.result"
  [[ $verdict == PASS ]] || echo "       ${verdict#FAIL } (see $out/$name.log)" >> "$out/$name.result"
  exit 0
fi

out="" jobs=2 only=""
while getopts "o:j:t:" opt; do
  case $opt in
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    t) only=$OPTARG ;;
    *) exit 2 ;;
  esac
done
[[ -n $out ]] || { echo "run.sh: needs -o OUTDIR" >&2; exit 2; }

for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 boolector; do
  command -v "$tool" > /dev/null || { echo "formal: $tool is not on PATH" >&2; exit 1; }
done

mkdir -p "$out"
jobs_list=()
for sby_file in dv/formal/*.sby; do
  base=$(basename "$sby_file" .sby)
  [[ -z $only || ,$only, == *,$base,* ]] || continue
  for task in $(sby --dumptasks "$sby_file"); do
    rm -f "$out/${base}_$task.result"
    jobs_list+=("$out" "$sby_file" "$task")
  done
done
((${#jobs_list[@]} > 0)) || { echo "run.sh: no proof found" >&2; exit 2; }
printf '%s\n' "${jobs_list[@]}" | xargs -d '\n' -n 3 -P "$jobs" "$0" --task

# Report in file order
failed=0 passed=0
for ((i = 0; i < ${#jobs_list[@]}; i += 3)); do
  name=$(basename "${jobs_list[i + 1]}" .sby)_${jobs_list[i + 2]}
  if [[ -f $out/$name.result ]]; then
    cat "$out/$name.result"
    [[ $(head -c 4 "$out/$name.result") == PASS ]] && passed=$((passed + 1)) || failed=$((failed + 1))
  else
    echo "FAIL   $name: no result"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
((failed == 0))
