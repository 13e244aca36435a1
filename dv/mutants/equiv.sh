#!/usr/bin/env bash
# Prove a surviving mutant row equivalent to the design
#
# usage: equiv.sh ID [-t TOP] [-b] [-k MODULE]... [-m] [-s] [-d REG:COND]... [PARAM=VALUE ...]
# The row's file is mutated in a copy and compared with the original at the
# parameters given (small sizes keep the proof short). RAM macros are black
# boxes on both sides. The file is copied first, so that an edit of the tree
# during a proof does not reach it. Exit 0 only on a full proof.
#   -t TOP  compare at module TOP, which contains the row's module (default:
#           the row's module itself)
#   -b      every other module below TOP is a black box on both sides, except
#           those named by -k. The boxes are the same on both sides, so their
#           outputs are shared and only their inputs need to be equal.
#   -m      map unpacked arrays to registers before the nets are matched.
#           Their read and write nets are otherwise matched by generated
#           names, which a mutant that adds or drops an array access
#           renumbers, so that unrelated nets are paired and the proof fails.
#           The sequential proof always maps them.
#   -s      sequential proof from reset, for a changed reset value, which eqy
#           cannot show: SymbiYosys proves by a one-step induction that a
#           miter of the two copies, reset in its first cycle and started in
#           one state, keeps every output, box input and register equal
#           (dv/mutants/miter.py)
#   -d REG:COND
#           with -s, register REG (its name after flattening) may differ while
#           COND, over the gold copy's registers, is true
# TABLE names another mutant table (default dv/mutants/mutants.tsv).
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=${TABLE:-dv/mutants/mutants.tsv}
id=$1
shift
top="" boxes="" keep="" memories="" sequential="" differ=()
while getopts "t:bk:msd:" opt; do
  case $opt in
    t) top=$OPTARG ;;
    b) boxes=1 ;;
    k) keep+=" $OPTARG" ;;
    m) memories=1 ;;
    s) sequential=1 ;;
    d) differ+=("$OPTARG") ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

IFS=$'\t' read -r _ _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n ${file:-} ]] || { echo "equiv.sh: no row $id" >&2; exit 2; }
[[ $(sed -n "${line}p" "$file") == "$old" ]] || { echo "equiv.sh: $id: line $line of $file has moved" >&2; exit 2; }
unit=$(basename "$file" .sv)
top=${top:-$unit}
work=$root/${BUILD:-build}/mutants/equiv/$id
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gold.sv"
NEW=$new LINE=$line perl -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{LINE}' "$work/gold.sv" > "$work/gate.sv"

files=$(grep -h '\.sv$' rtl/grd_gnss_small.f rtl/*/files.f rtl/sim_macros.f | sort -u |
  grep -v -e "^$file\$" -e '^rtl/top/')
[[ $top == "$unit" || ! -f rtl/top/$top.sv ]] || files+=$'\n'rtl/top/$top.sv
sources=$(echo "$files" | sed "s#^#$root/#" | tr '\n' ' ')
params=""
for p in "$@"; do params+=" -G $p"; done
blackboxed=""
if [[ -n $boxes ]]; then
  for m in $(grep -h '^module ' $files "$file" | awk '{ print $2 }' | tr -d '(;#'); do
    [[ " $top $unit $keep " == *" $m "* ]] || blackboxed+=" --blackboxed-module $m"
  done
fi
read_side() { # extra file
  echo "read_slang -D SYNTHESIS $sources $1 --top $top$params --ignore-assertions$blackboxed"
  echo "blackbox fakeram_* fakeram7_* fakeregfile_*"
  echo "prep -top $top"
  [[ -z $memories ]] || printf 'memory_map\nopt_clean\n'
}
cd "$work"
export TMPDIR=/tmp

if [[ -z $sequential ]]; then
  {
    echo "[gold]"
    read_side "$work/gold.sv"
    echo
    echo "[gate]"
    read_side "$work/gate.sv"
    echo
    # Every net is proved whole. Partitions of single bits run to thousands of
    # solver calls on a datapath module such as the carrier loop.
    echo "[collect *]"
    echo "join *"
    echo
    echo "[strategy sby]"
    echo "use sby"
    echo "depth 2"
    echo "engine smtbmc bitwuzla"
  } > proof.eqy
  eqy -j "${JOBS:-4}" -f proof.eqy > eqy.log 2>&1 || { tail -n 5 eqy.log; echo "equiv.sh: $id not proved"; exit 1; }
  grep -q "Successfully proved designs equivalent" eqy.log || { tail -n 5 eqy.log; echo "equiv.sh: $id not proved"; exit 1; }
  echo "equiv.sh: $id proved equivalent ($top$params)"
  exit 0
fi

# Sequential proof: each copy is flattened, and its black boxes and registers
# become ports of the module that the miter compares
for side in gold gate; do
  {
    read_side "$work/$side.sv"
    echo "flatten"
    echo "memory_map"
    echo "opt_clean"
    # Undriven bits become inputs shared by the two copies, and x constants
    # are zero on both sides
    echo "setundef -undriven -expose"
    echo "setundef -zero"
    [[ $side == gate ]] || echo "write_json ports.json"
    echo "expose -evert -dff"
    # Bits of an exposed register that no cell drives are read by nothing
    echo "setundef -undriven -zero"
    echo "rename $top $side"
    echo "select $side"
    echo "write_json -selected $side.json"
    echo "write_rtlil -selected $side.il"
  } > "$side.ys"
  yosys -q -l "$side.log" "$side.ys" > /dev/null 2>&1 || { tail -n 5 "$side.log"; echo "equiv.sh: $id: $side copy does not build"; exit 2; }
done
python3 "$root/dv/mutants/miter.py" "$work" "${differ[@]}" || exit 2
# A one-step induction with every register among the miter's checks. When it
# fails, a bounded search from reset looks for a difference at the outputs.
for task in proof search; do
  if [[ $task == proof ]]; then
    mode=prove depth=1 define=""
  else
    mode=bmc depth=${SEARCH_DEPTH:-20} define="-D OUTPUTS_ONLY"
  fi
  cat > $task.sby << EOF
[options]
mode $mode
depth $depth

[engines]
smtbmc bitwuzla

[script]
read_rtlil gold.il
read_rtlil gate.il
read_verilog -formal $define miter.v
prep -top equiv_miter

[files]
gold.il
gate.il
miter.v
EOF
done
if sby -f proof.sby > proof.log 2>&1 && grep -q "DONE (PASS" proof.log; then
  echo "equiv.sh: $id proved equivalent from reset ($top$params)"
  exit 0
fi
grep "DONE" proof.log || tail -n 3 proof.log
sby -f search.sby > search.log 2>&1 || true
if grep -q "DONE (FAIL" search.log; then
  grep "failed assertion" search.log | head -n 3
  echo "equiv.sh: $id not equivalent, the outputs differ ($work/search/engine_0/trace.vcd)"
elif grep -q "DONE (PASS" search.log; then
  echo "equiv.sh: $id not proved, and no output difference within ${SEARCH_DEPTH:-20} cycles of reset"
else
  echo "equiv.sh: $id not proved, and the search did not finish (search.log)"
fi
exit 1
