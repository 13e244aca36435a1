#!/usr/bin/env bash
# Run again the equivalence proof that each surviving row of the table names
#
# usage: reprove.sh [-t TABLE] [ID ...]
# A row's proof is the equiv.sh command of its last column, up to the reason in
# parentheses. Every row that claims a proof is run unless IDs are given. The
# run fails if any proof fails or does not run.
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
while getopts "t:" opt; do
  case $opt in
    t) table=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
export TABLE=$table

proved=0 failed=0
while IFS=$'\t' read -r id _ _ _ _ _ _ _ reason; do
  [[ $reason == "proved equivalent by dv/mutants/equiv.sh "* ]] || continue
  (($# == 0)) || [[ " $* " == *" $id "* ]] || continue
  command=${reason#proved equivalent by }
  command=${command%% (*}
  start=$(date +%s)
  if bash -c "$command" > /dev/null 2>&1; then
    verdict=proved
    proved=$((proved + 1))
  else
    verdict="NOT PROVED (see ${BUILD:-build}/mutants/equiv/$id)"
    failed=$((failed + 1))
  fi
  printf '%-4s %5d s  %s\n' "$id" $(($(date +%s) - start)) "$verdict"
done < <(grep -v '^#' "$table")
echo "reprove: $proved proved, $failed not proved"
((failed == 0))
