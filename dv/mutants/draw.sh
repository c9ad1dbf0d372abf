#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one-line RTL faults for a unit
# ============================================================================
# Usage: dv/mutants/draw.sh UNIT COUNT TEST [SEED]
# Draws COUNT lines with shuf from the unit's RTL, half from control logic
# and half from datapath lines, picks each line's fault from the fixed
# operator list below, and appends the rows to dv/mutants/mutants.tsv. Rows
# are only ever added; the table is committed before any mutant is run.
set -euo pipefail
top=$(cd "$(dirname "$0")/../.." && pwd)
unit=${1:?unit}
count=${2:?count}
test=${3:?test}
seed=${4:-$unit}
table=$top/dv/mutants/mutants.tsv
units=$top/dv/mutants/units.txt

files=$(awk -v u="$unit" '$1 == u { for (i = 2; i <= NF; i++) print $i }' "$units")
[[ -n "$files" ]] || { echo "unknown unit $unit" >&2; exit 1; }

cd "$top"
candidates=$(mktemp)
python3 - "$candidates" $files <<'PY'
import re, sys
out = open(sys.argv[1], "w")
skip = re.compile(r"^\s*(//|`|import|input|output|logic|typedef|localparam|parameter|"
                  r"module|endmodule|end|begin|else\s*begin|case|endcase|default|assign\s+\w+\s*=\s*'0;)")
control = re.compile(r"\b(if|valid|ready|state|count|busy|pending|take|flush|full|empty|"
                     r"last|first|start|done|live|retire|stall|grant|req)\w*")
operators = ["==", "!=", "&&", "||", " + ", " - ", "1'b1", "1'b0", " < ", " > ",
             " & ", " | ", "~", "!"]
for path in sys.argv[2:]:
    for number, text in enumerate(open(path), 1):
        code = text.split("//")[0]
        if skip.match(code) or "FRC_" in code or not code.strip():
            continue
        if not any(op in code for op in operators):
            continue
        kind = "control" if control.search(code) else "data"
        out.write(f"{kind}\t{path}\t{number}\n")
PY
half=$(( (count + 1) / 2 ))
rest=$(( count - half ))
random_source() { yes "$seed" | head -c 65536; }
picked=$( (grep -P '^control\t' "$candidates" | shuf -n "$half" --random-source=<(random_source);
           grep -P '^data\t' "$candidates" | shuf -n "$rest" --random-source=<(random_source)) )
rm -f "$candidates"

[[ -f "$table" ]] || printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\n' >"$table"
next=$(( $(tail -n +2 "$table" | wc -l) + 1 ))
while IFS=$'\t' read -r kind path number; do
  python3 - "$table" "$next" "$unit" "$kind" "$path" "$number" "$test" "$seed" <<'PY'
import random, sys
table, ident, unit, kind, path, number, test, seed = sys.argv[1:]
line = open(path).read().split("\n")[int(number) - 1]
code = line.split("//")[0]
swaps = [("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (" + ", " - "),
         (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" < ", " <= "),
         (" > ", " >= "), (" & ", " | "), (" | ", " & "), ("~", ""), ("!", "")]
usable = [(old, new) for old, new in swaps
          if old in code and not (old == "!" and "!=" in code)]
random.seed(f"{seed}:{path}:{number}")
old, new = random.choice(usable)
mutated = code.replace(old, new, 1) + line[len(code):]
with open(table, "a") as handle:
    handle.write(f"M{int(ident):02d}\t{unit}\t{kind}\t{path}\t{number}\t{line.strip()}\t"
                 f"{mutated.strip()}\t{test}\n")
PY
  next=$((next + 1))
done <<<"$picked"
