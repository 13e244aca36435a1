#!/usr/bin/env bash
# Draw mutant rows for one unit and append them to the mutant table
#
# usage: draw.sh UNIT N SEED TEST [TABLE]
# UNIT is a folder under rtl/ with a files.f, or LIST names a list of some of
# its files to draw from instead. Lines are drawn with shuf from a
# stream seeded by SEED, skipping blank, comment, declaration and assertion
# lines and lines already in the table. Each line gets one fault from a fixed
# list of operators. Control and datapath faults alternate, and a line that
# cannot take the kind due next is passed over; FIRST_KIND=datapath starts
# with a datapath fault. TEST is the test that must catch the rows.
set -euo pipefail

cd "$(dirname "$0")/../.."
unit=$1 count=$2 seed=$3 test=$4 table=${5:-dv/mutants/mutants.tsv}
list=${LIST:-rtl/$unit/files.f}
[[ -f $list ]] || { echo "draw.sh: no file list $list" >&2; exit 2; }
[[ -f $table ]] || { echo "draw.sh: no table $table" >&2; exit 2; }

# Candidate lines as FILE:LINE. The assertion section is cut off at its first
# assertion, together with the comments and generate loop headers just above it.
candidates=$(grep -v '^[[:space:]]*-' "$list" | grep '\.sv$' | while read -r file; do
  awk -v f="$file" '
    NR == FNR {
      if (!first && /assert property|^ *a_[a-z0-9_]+ *:/) first = FNR
      text[FNR] = $0
      next
    }
    FNR == 1 && first {
      cut = first
      while (cut > 1 && text[cut - 1] ~ /^[[:space:]]*(\/\/.*|for \(genvar .*begin.*|generate)?$/) cut--
    }
    (cut && FNR >= cut) || /^[[:space:]]*$/ || /^[[:space:]]*\/\// || /\$(error|fatal|warning|info|display)/ { next }
    /^[[:space:]]*['"'"'{}0-9, ]+;?$/ { next }
    /^[[:space:]]*(input|output|logic|wire|bit|int|longint|genvar|localparam|parameter|typedef|import|module|endmodule|end|begin|else|endcase|endfunction|endpackage|package|function|\) *;|\)|#\()/ { next }
    { print f ":" FNR }' "$file" "$file"
done)

stream() { python3 -c "import random,sys; sys.stdout.buffer.write(random.Random($seed).randbytes(1 << 20))"; }

DRAWN=$(echo "$candidates" | shuf --random-source=<(stream)) \
  python3 - "$unit" "$count" "$seed" "$test" "$table" <<'EOF'
import os
import random, re, sys

unit, count, seed, test, table = sys.argv[1], int(sys.argv[2]), int(sys.argv[3]), sys.argv[4], sys.argv[5]
rows = [l.rstrip("\n").split("\t") for l in open(table) if l.strip() and not l.startswith("#")]
taken = {(r[2], r[3]) for r in rows}
next_id = max([int(r[0][1:]) for r in rows] + [0]) + 1
rng = random.Random(seed)
first = 1 if os.environ.get("FIRST_KIND") == "datapath" else 0

def sub(pattern, repl):
    return lambda s: re.sub(pattern, repl, s, count=1) if re.search(pattern, s) else None

def invert_if(s):
    m = re.search(r"\bif \((.*)\) begin$", s)
    return s[:m.start(1)] + "!(" + m.group(1) + ")" + s[m.end(1):] if m else None

def constant(delta):
    def apply(s):
        m = re.search(r"(?<![\w'.])(\d+)(?![\w'.])", s)
        if not m or int(m.group(1)) + delta < 0:
            return None
        return s[:m.start()] + str(int(m.group(1)) + delta) + s[m.end():]
    return apply

def reset_value(s):
    flips = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
    m = re.search(r"<= ('0|'1|1'b0|1'b1);", s)
    return s[:m.start(1)] + flips[m.group(1)] + s[m.end(1):] if m else None

operand = r"(\d*'[sS]?[bdhoBDHO][\w]+|'[01]|[\w.]+(?:\[[^\]]*\])?)"
operators = [
    ("control", "invert a condition", invert_if),
    ("control", "swap == and !=", lambda s: sub(r" == ", " != ")(s) or sub(r" != ", " == ")(s)),
    ("control", "swap < and <=", lambda s: sub(r" < ", " <= ")(s) or sub(r" > ", " >= ")(s)
        or (sub(r" <= ", " < ")(s) if re.match(r"\s*(assign|if|else if)\b", s) else None)),
    ("control", "swap && and ||", lambda s: sub(r" && ", " || ")(s) or sub(r" \|\| ", " && ")(s)),
    ("control", "replace a reset value", reset_value),
    ("datapath", "add 1 to a constant", constant(1)),
    ("datapath", "subtract 1 from a constant", constant(-1)),
    ("datapath", "swap & and |", lambda s: sub(r" & ", " | ")(s) or sub(r" \| ", " & ")(s)),
    ("datapath", "swap the operands of -", sub(operand + r" - " + operand, r"\2 - \1")),
    ("datapath", "drop a term", sub(r" [-+^|&] " + operand, "")),
]

added = 0
for entry in os.environ["DRAWN"].split():
    if added == count:
        break
    path, line = entry.strip().rsplit(":", 1)
    if (path, line) in taken:
        continue
    old = open(path).read().split("\n")[int(line) - 1]
    if "\t" in old:
        continue
    want = ("control", "datapath")[(added + first) % 2]
    faults = [(k, n, f(old)) for k, n, f in operators]
    faults = [x for x in faults if x[2] and x[2] != old]
    if not faults:
        continue
    # Kinds alternate strictly, so that half the rows are control faults
    preferred = [x for x in faults if x[0] == want]
    if not preferred:
        continue
    kind, name, new = rng.choice(preferred)
    with open(table, "a") as out:
        out.write("\t".join([f"M{next_id:02d}", unit, path, line, old, new, test, kind, ""]) + "\n")
    print(f"M{next_id:02d} {kind:8} {name:28} {path}:{line}")
    next_id += 1
    added += 1
if added < count:
    sys.exit(f"draw.sh: only {added} of {count} lines could be drawn")
EOF
