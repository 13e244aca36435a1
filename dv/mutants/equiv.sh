#!/usr/bin/env bash
# Prove a surviving mutant row equivalent to the design with eqy
#
# usage: equiv.sh ID [PARAM=VALUE ...]
# The row's file is mutated in a copy and compared with the original as its own
# top module, at the parameters given (small sizes keep the proof short). RAM
# macros are black boxes on both sides. The file is copied first, so that an
# edit of the tree during a proof does not reach it. Exit 0 only when eqy
# proves every partition equivalent.
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
id=$1
shift
IFS=$'\t' read -r _ _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[[ -n ${file:-} ]] || { echo "equiv.sh: no row $id" >&2; exit 2; }
[[ $(sed -n "${line}p" "$file") == "$old" ]] || { echo "equiv.sh: $id: line $line of $file has moved" >&2; exit 2; }
top=$(basename "$file" .sv)
work=$root/${BUILD:-build}/mutants/equiv/$id
rm -rf "$work"
mkdir -p "$work"
cp "$file" "$work/gold.sv"
NEW=$new LINE=$line perl -pe '$_ = "$ENV{NEW}\n" if $. == $ENV{LINE}' "$work/gold.sv" > "$work/gate.sv"

sources=$(grep -h '\.sv$' rtl/grd_gnss_small.f rtl/*/files.f rtl/sim_macros.f | sort -u |
  grep -v -e "^$file\$" -e '^rtl/top/' | sed "s#^#$root/#" | tr '\n' ' ')
params=""
for p in "$@"; do params+=" -G $p"; done
read_side() { # extra file
  echo "read_slang -D SYNTHESIS $sources $1 --top $top$params --ignore-assertions"
  echo "blackbox fakeram_* fakeram7_* fakeregfile_*"
  echo "prep -top $top"
}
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
} > "$work/proof.eqy"

cd "$work"
eqy -j "${JOBS:-4}" -f proof.eqy > eqy.log 2>&1 || { tail -n 5 eqy.log; echo "equiv.sh: $id not proved"; exit 1; }
grep -q "Successfully proved designs equivalent" eqy.log || { tail -n 5 eqy.log; echo "equiv.sh: $id not proved"; exit 1; }
echo "equiv.sh: $id proved equivalent ($top$params)"
