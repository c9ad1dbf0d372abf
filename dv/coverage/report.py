#!/usr/bin/env python3
# ============================================================================
# report.py : merge coverage data and check the RTL figures
# ============================================================================
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


REPORT = []


def say(text):
    print(text)
    REPORT.append(text)


def fail(message):
    say(f"coverage: {message}")
    return 1


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_list(path):
    names = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words and not words[0].startswith("#"):
                names.append(words[0])
    return names


def read_exclusions(path):
    """Rows are "kind target reason..."; a row without a reason is an error."""
    rows, errors = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            if len(words) < 3 or words[0] not in ("test", "file", "lines", "function", "point"):
                errors.append(f"{path}:{number}: expected kind, target and reason")
                continue
            kind, target, reason = words
            rows.append({"kind": kind, "target": target, "reason": reason,
                         "where": f"{path}:{number}", "used": 0})
    return rows, errors


def module_files(lists):
    """RTL files of the file lists that hold a module, as rtl/... paths."""
    names = set()
    for path in lists:
        folder = os.path.relpath(os.path.dirname(os.path.abspath(path)), ROOT)
        with open(path) as handle:
            for line in handle:
                entry = line.split("#", 1)[0].strip()
                if not entry or entry.startswith("+") or entry.startswith("-"):
                    continue
                name = os.path.normpath(os.path.join(folder, entry))
                with open(os.path.join(ROOT, name)) as source:
                    if re.search(r"^\s*module\b", source.read(), re.M):
                        names.add(name)
    return names


def function_lines(target):
    """Lines of a named function, from its header to endfunction."""
    path, _, name = target.partition(":")
    try:
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().split("\n")
    except OSError:
        return None
    header = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    for first, line in enumerate(text, 1):
        if header.search(line):
            for last in range(first, len(text) + 1):
                if re.search(r"\bendfunction\b", text[last - 1]):
                    return path, first, last
    return None


def rtl_name(path):
    """Source path relative to the repository, or None outside rtl/."""
    path = path.replace("\\", "/")
    match = re.search(r"(?:^|/)(rtl/.*)$", path)
    return match.group(1) if match else None


def parse_data(path):
    """Yields (keys, count) for every point of a Verilator coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            keys = {}
            for field in body[3:].split("\x01"):
                if "\x02" in field:
                    key, value = field.split("\x02", 1)
                    keys[key] = value
            yield keys, int(count)


def span_lines(keys):
    lines = set()
    for part in keys.get("S", keys.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part.isdigit():
            lines.add(int(part))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--filelist", action="append", default=[])
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    errors = 0

    exclusions, problems = read_exclusions(args.exclude)
    for problem in problems:
        errors += fail(problem)

    # Every listed test leaves data unless it runs no RTL.
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    by_test = collections.Counter(os.path.basename(f).split(".", 1)[0] for f in files)
    skipped = {row["target"]: row for row in exclusions if row["kind"] == "test"}
    for name in read_list(args.list):
        if name in skipped:
            skipped[name]["used"] += 1
            if by_test[name]:
                errors += fail(f"{name} is excluded as running no RTL but left data")
        elif not by_test[name]:
            errors += fail(f"no coverage data from {name}, which may have reused a build"
                           " made without coverage")
    if not files:
        return fail(f"no coverage data in {args.data}")

    # Merge
    merged = os.path.join(args.out, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        print(result.stdout + result.stderr)
        return fail("verilator_coverage could not merge the data")
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], capture_output=True, text=True)

    # Points summed over instances
    line_count = collections.defaultdict(int)
    branch_count = collections.defaultdict(int)
    cover_count = collections.defaultdict(int)
    for keys, count in parse_data(merged):
        name = rtl_name(keys.get("f", ""))
        if name is None:
            continue
        page = keys.get("page", "")
        if page.startswith("v_line") or page.startswith("v_branch"):
            for line in span_lines(keys):
                line_count[(name, line)] += count
        if page.startswith("v_branch"):
            key = (name, keys.get("l", ""), keys.get("n", ""), keys.get("o", ""))
            branch_count[key] += count
        elif page.startswith("v_user"):
            label = keys.get("o", "").split(".")[-1] or keys.get("l", "")
            cover_count[(name, keys.get("l", ""), label)] += count

    # Exclusions
    for row in exclusions:
        if row["kind"] == "function":
            row["span"] = function_lines(row["target"])
            if row["span"] is None:
                errors += fail(f"{row['where']}: function {row['target']} not found")

    def excluded(name, line=None, label=None):
        for row in exclusions:
            kind, target = row["kind"], row["target"]
            hit = False
            if kind == "file":
                hit = target == name
            elif kind == "lines" and line is not None and ":" in target:
                path, _, lines = target.partition(":")
                first, _, last = lines.partition("-")
                hit = path == name and int(first) <= int(line) <= int(last or first)
            elif kind == "function" and line is not None and row["span"]:
                path, first, last = row["span"]
                hit = path == name and first <= int(line) <= last
            elif kind == "point" and label is not None:
                hit = target == f"{name}:{label}"
            if hit:
                row["used"] += 1
                return True
        return False

    stats = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0, 0])
    for (name, line), count in line_count.items():
        entry = stats[name]
        if excluded(name, line=line):
            entry[6] += 1
            continue
        entry[1] += 1
        entry[0] += count > 0
    for (name, line, _, _), count in branch_count.items():
        entry = stats[name]
        if excluded(name, line=int(line or 0)):
            entry[6] += 1
            continue
        entry[3] += 1
        entry[2] += count > 0
    missed_points = []
    for (name, line, label), count in sorted(cover_count.items()):
        entry = stats[name]
        if excluded(name, label=label):
            entry[6] += 1
            continue
        entry[5] += 1
        entry[4] += count > 0
        if count == 0:
            missed_points.append(f"{name}:{line} {label}")
    for name in sorted(module_files(args.filelist) - set(stats)):
        if not excluded(name):
            errors += fail(f"no coverage data from {name}, which no test reached")
    for row in exclusions:
        if row["kind"] != "test" and not row["used"]:
            errors += fail(f"{row['where']}: exclusion {row['target']} matches nothing")

    # Report
    say(f"{'file':56} {'lines':>17} {'branches':>17} {'cover':>9} {'excl':>5}")
    totals = [0] * 7
    for name in sorted(stats):
        entry = stats[name]
        totals = [a + b for a, b in zip(totals, entry)]
        low = min(percent(entry[0], entry[1]), percent(entry[2], entry[3])) < TARGET
        say(f"{name:56} {entry[0]:5}/{entry[1]:<5} {percent(entry[0], entry[1]):5.1f}"
            f" {entry[2]:5}/{entry[3]:<5} {percent(entry[2], entry[3]):5.1f}"
            f" {entry[4]:4}/{entry[5]:<4} {entry[6]:5}{'  under 90%' if low else ''}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    say(f"{'total':56} {totals[0]:5}/{totals[1]:<5} {line_pct:5.1f}"
        f" {totals[2]:5}/{totals[3]:<5} {branch_pct:5.1f}"
        f" {totals[4]:4}/{totals[5]:<4} {totals[6]:5}")
    for point in missed_points:
        say(f"cover point not reached: {point}")
    say(f"data: {len(files)} files from {len(by_test)} tests, merged into {merged}")

    # An empty total is a failure, never a full score.
    checks = [
        ("line coverage", totals[1] > 0 and line_pct >= TARGET,
         f"{line_pct:.1f}% of {totals[1]} lines against {TARGET:.0f}%"),
        ("branch coverage", totals[3] > 0 and branch_pct >= TARGET,
         f"{branch_pct:.1f}% of {totals[3]} branches against {TARGET:.0f}%"),
        ("cover points", totals[5] > 0 and not missed_points,
         f"{totals[4]} of {totals[5]} reached, every one required"),
        ("data and exclusions", errors == 0, f"{errors} problems"),
    ]
    passed = 0
    for label, good, text in checks:
        say(f"{label}: {'PASS' if good else 'FAIL'} {text}")
        passed += good
    say(f"coverage: {passed} passed, {len(checks) - passed} failed")
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(REPORT) + "\n")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
