#!/usr/bin/env bash
# Follow mutant rows whose line moved: a row whose old text is no longer at its
# line but appears exactly once in its file gets that line number. Rows whose
# text is gone or repeated are left for run.sh to report.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=${1:-dv/mutants/mutants.tsv}
python3 - "$table" <<'PY'
import sys
table = sys.argv[1]
out = []
for row in open(table):
    f = row.rstrip("\n").split("\t")
    if row.startswith("#") or len(f) < 6:
        out.append(row)
        continue
    lines = open(f[2]).read().split("\n")
    n = int(f[3])
    if not (n <= len(lines) and lines[n - 1] == f[4]):
        hits = [i + 1 for i, l in enumerate(lines) if l == f[4]]
        if len(hits) == 1:
            print(f"{f[0]}: {f[2]} line {n} -> {hits[0]}")
            f[3] = str(hits[0])
    out.append("\t".join(f) + "\n")
open(table, "w").write("".join(out))
PY
