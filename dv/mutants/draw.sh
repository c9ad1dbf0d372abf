#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one-line RTL faults for a unit
# ============================================================================
# Usage: dv/mutants/draw.sh UNIT COUNT TEST [SEED]
# A % in TEST is replaced by the folder of each drawn file (unit_% gives
# unit_regs for a line of rtl/regs), for a unit that spans two tests, and
# a+b names two tests that both run.
# Lines come from shuf with a fixed random source, so a draw can be repeated.
# Assertion code and reset branches are never drawn. Control lines are drawn
# until they make up half of the whole table, rounded up.
set -euo pipefail
top=$(cd "$(dirname "$0")/../.." && pwd)
unit=${1:?unit}
count=${2:?count}
test=${3:?test}
seed=${4:-$unit}
table=$top/dv/mutants/mutants.tsv
units=$top/dv/mutants/units.txt

# Fixed operator list, one "old<TAB>new" per line. A line is a candidate when
# it holds an old text, and its fault is one of the swaps that apply to it.
export FRC_MUTANT_SWAPS=$'==\t!=\n!=\t==\n&&\t||\n||\t&&\n + \t - \n - \t + \n1\'b1\t1\'b0\n1\'b0\t1\'b1\n < \t <= \n > \t >= \n & \t | \n | \t & \n ^ \t | \n << \t >> \n >> \t << \n~\t\n!\t'

files=$(awk -v u="$unit" '$1 == u { for (i = 2; i <= NF; i++) print $i }' "$units")
[[ -n "$files" ]] || { echo "unknown unit $unit" >&2; exit 1; }

cd "$top"
[[ -f "$table" ]] || printf '# Deliberate test bugs: each row is a fault applied only to a copy of rtl/ by run.sh.\nid\tunit\tkind\tfile\tline\told\tnew\ttest\n' >"$table"

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
candidates=$(mktemp)
python3 - "$candidates" "$table" $files <<'PY'
import os, re, sys
out = open(sys.argv[1], "w")
taken = {tuple(row.split("\t")[3:5]) for row in open(sys.argv[2]) if row.startswith("M")}
skip = re.compile(r"^\s*(`|import|input|output|logic|wire|typedef|localparam|parameter|"
                  r"module|endmodule|end|begin|case|unique|endcase|default|for\b|"
                  r"always|initial|\$)")
control = re.compile(r"\bif\s*\(|\?|\w*(valid|ready|state|count|busy|pending|take|flush|"
                     r"full|empty|last|first|start|done|live|retire|stall|grant|req|ack|"
                     r"abort|stop|drop|kill|hit|miss|free|wait|sof|eol|push|pop|accept|"
                     r"block|clear|error|hazard)")
operators = [pair.split("\t")[0] for pair in os.environ["FRC_MUTANT_SWAPS"].split("\n")]
for path in sys.argv[3:]:
    guard = []
    depth = 0
    comment = False
    reset = False
    for number, text in enumerate(open(path), 1):
        code = text.split("//")[0]
        if comment or code.lstrip().startswith("/*"):
            comment = "*/" not in code
            continue
        # Assertion-only blocks and multi-line assertion macros
        word = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if word:
            if word.group(1) in ("ifdef", "ifndef"):
                guard.append(word.group(2) in ("FRC_ASSERT_ON", "SYNTHESIS"))
            elif word.group(1) == "endif" and guard:
                guard.pop()
            continue
        if depth or "`FRC_" in code:
            depth += code.count("(") - code.count(")")
            continue
        # Reset branches
        if re.search(r"rst_ni?\b", code):
            reset = "!" in code
            continue
        if reset:
            reset = not re.match(r"\s*end\b", code)
            continue
        if any(guard) or skip.match(code) or not code.strip():
            continue
        if not any(op in code for op in operators) or (path, str(number)) in taken:
            continue
        kind = "control" if control.search(code) else "data"
        out.write(f"{kind}\t{path}\t{number}\n")
PY

# ----------------------------------------------------------------------------
# Draw and append
# ----------------------------------------------------------------------------
rows=$(grep -c '^M' "$table" || true)
have=$(awk -F'\t' '$1 ~ /^M/ && $3 == "control"' "$table" | wc -l)
half=$(( (rows + count + 1) / 2 - have ))
(( half < 0 )) && half=0
(( half > count )) && half=$count
rest=$(( count - half ))
random_source() { yes "$seed" | head -c 65536; }
picked=$( (grep -P '^control\t' "$candidates" | shuf -n "$half" --random-source=<(random_source)
           grep -P '^data\t' "$candidates" | shuf -n "$rest" --random-source=<(random_source)) || true)
rm -f "$candidates"

# Identifiers of rows that left the table are never given again.
last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
next=$(( last + 1 ))
while IFS=$'\t' read -r kind path number; do
  [[ -n "$kind" ]] || continue
  row_test=${test//%/$(basename "$(dirname "$path")")}
  for part in ${row_test//+/ }; do
    grep -qE "^$part[[:space:]]" dv/tests.list || { echo "unknown test $part" >&2; exit 1; }
  done
  python3 - "$table" "$next" "$unit" "$kind" "$path" "$number" "$row_test" "$seed" <<'PY'
import os, random, sys
table, ident, unit, kind, path, number, test, seed = sys.argv[1:]
line = open(path).read().split("\n")[int(number) - 1]
code = line.split("//")[0]
swaps = [tuple(pair.split("\t")) for pair in os.environ["FRC_MUTANT_SWAPS"].split("\n")]
usable = [(old, new) for old, new in swaps
          if old in code and not (old == "!" and "!=" in code)]
random.seed(f"{seed}:{path}:{number}")
old, new = random.choice(usable)
mutated = code.replace(old, new, 1) + line[len(code):]
with open(table, "a") as handle:
    handle.write(f"M{int(ident):02d}\t{unit}\t{kind}\t{path}\t{number}\t{line.strip()}\t"
                 f"{mutated.strip()}\t{test}\n")
PY
  echo "drew M$(printf '%02d' "$next") $kind $path:$number"
  next=$((next + 1))
done <<<"$picked"
