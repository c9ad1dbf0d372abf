#!/usr/bin/env python3
# ============================================================================
# report.py : merge coverage data and check each build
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
KINDS = ("test", "file", "lines", "function", "point")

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


def read_known(path):
    labels = set()
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if text.startswith("coverage:"):
                labels.add(text.partition(":")[2].strip())
    return labels


def read_exclusions(path):
    """Rows are "kind target reason..."; a row without a reason is an error."""
    rows, errors = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            if len(words) < 3 or words[0] not in KINDS:
                errors.append(f"{path}:{number}: expected kind, target and reason")
                continue
            kind, target, reason = words
            rows.append({"kind": kind, "target": target, "reason": reason,
                         "where": f"{path}:{number}", "used": 0})
    return rows, errors


def module_files(path):
    """RTL files of a file list that hold a module, as rtl/... paths."""
    names = set()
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


def plan_points(path):
    """Cover points named in the test plan's cover point section."""
    points, level = {}, None
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, line in enumerate(lines, 1):
        underline = number < len(lines) and re.fullmatch(r"([=\-~^])\1{2,}", lines[number])
        if underline and line.strip() and not re.fullmatch(r"[=\-~^]+", line.strip()):
            if line.strip().lower() == "cover points":
                level = underline.group(1)
            elif level == underline.group(1):
                level = None
            continue
        if level:
            for name in re.findall(r"``(frc_\w+\.\w+)``", line):
                points.setdefault(name, number)
    return points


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


def statement_lines(name):
    """Lines of a file that assign or branch, for a file with no data at all."""
    found = set()
    with open(os.path.join(ROOT, name)) as handle:
        for number, line in enumerate(handle, 1):
            code = line.split("//", 1)[0]
            if re.search(r"<=|[^=!<>]=[^=]|\b(if|case|else)\b", code) and not re.match(
                    r"\s*(localparam|parameter|input|output|import|typedef)\b", code):
                found.add(number)
    return found


def source_name(path):
    """Source path relative to the repository, or None outside rtl/ and dv/."""
    path = path.replace("\\", "/")
    match = re.search(r"(?:^|/)((?:rtl|dv)/.*)$", path)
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
# Counts of one data file
# ----------------------------------------------------------------------------
class Counts:
    def __init__(self):
        self.lines = collections.defaultdict(int)
        self.branches = collections.defaultdict(int)
        self.covers = collections.defaultdict(int)
        self.cover_line = {}

    def add_file(self, path):
        for keys, count in parse_data(path):
            name = source_name(keys.get("f", ""))
            if name is None:
                continue
            page = keys.get("page", "")
            if page.startswith("v_user") and (name.startswith("rtl/")
                                               or name.startswith("dv/tb/")):
                module = os.path.splitext(os.path.basename(name))[0]
                label = keys.get("o", "").split(".")[-1] or keys.get("l", "")
                point = f"{module}.{label}"
                self.covers[point] += count
                self.cover_line[point] = f"{name}:{keys.get('l', '')}"
                continue
            if not name.startswith("rtl/"):
                continue
            if page.startswith("v_line") or page.startswith("v_branch"):
                for line in span_lines(keys):
                    self.lines[(name, line)] += count
            if page.startswith("v_branch"):
                key = (name, keys.get("l", ""), keys.get("n", ""), keys.get("o", ""))
                self.branches[key] += count

    def merge(self, other):
        for mine, theirs in ((self.lines, other.lines), (self.branches, other.branches),
                             (self.covers, other.covers)):
            for key, count in theirs.items():
                mine[key] += count
        self.cover_line.update(other.cover_line)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", action="append", default=[], metavar="NAME=FILELIST")
    parser.add_argument("--no-annotate", action="store_true")
    parser.add_argument("--known", help="known-failures list, whose coverage: lines name checks")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    errors = 0

    builds = []
    for entry in args.build:
        name, _, filelist = entry.partition("=")
        if not name or not filelist:
            return fail(f"--build {entry}: expected NAME=FILELIST")
        builds.append((name, filelist))
    if not builds:
        return fail("no build given")

    exclusions, problems = read_exclusions(args.exclude)
    for problem in problems:
        errors += fail(problem)
    for row in exclusions:
        if row["kind"] == "function":
            row["span"] = function_lines(row["target"])
            if row["span"] is None:
                errors += fail(f"{row['where']}: function {row['target']} not found")

    # Data files are TEST.BUILD.PID.RANDOM.dat, BUILD being unit, tv or gaming.
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not files:
        return fail(f"no coverage data in {args.data}")
    by_test = collections.Counter()
    by_build = collections.defaultdict(list)
    known_tags = {"unit"} | {name for name, _ in builds}
    for path in files:
        parts = os.path.basename(path).split(".")
        if len(parts) != 5 or parts[1] not in known_tags:
            errors += fail(f"{path}: data of no known build")
            continue
        by_test[parts[0]] += 1
        by_build[parts[1]].append(path)

    # Every listed test leaves data unless it runs no RTL.
    skipped = {row["target"]: row for row in exclusions if row["kind"] == "test"}
    for name in read_list(args.list):
        if name in skipped:
            skipped[name]["used"] += 1
            if by_test[name]:
                errors += fail(f"{name} is excluded as running no RTL but left data")
        elif not by_test[name]:
            errors += fail(f"no coverage data from {name}, which may have been stopped"
                           " or may have reused a build made without coverage")

    counts = {}
    for tag in sorted(known_tags):
        counts[tag] = Counts()
        for path in by_build[tag]:
            counts[tag].add_file(path)

    # One merged file of all data for reading the misses line by line
    if not args.no_annotate:
        merged = os.path.join(args.out, "merged.dat")
        result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                                capture_output=True, text=True)
        if result.returncode != 0 or not os.path.isfile(merged):
            print(result.stdout + result.stderr)
            errors += fail("verilator_coverage could not merge the data")
        else:
            subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                            "--annotate-min", "1", merged], capture_output=True, text=True)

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
                hit = target == label
            if hit:
                row["used"] += 1
                return True
        return False

    # ------------------------------------------------------------------------
    # Lines and branches, one build at a time
    # ------------------------------------------------------------------------
    # A build counts the unit tests and its own top-level runs, over the
    # files of its own file list.
    everything = Counts()
    for tag in counts:
        everything.merge(counts[tag])

    checks = []
    for build, filelist in builds:
        data = Counts()
        data.merge(counts["unit"])
        data.merge(counts[build])
        wanted = module_files(filelist)
        stats = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
        for (name, line), count in data.lines.items():
            if name not in wanted:
                continue
            entry = stats[name]
            if excluded(name, line=line):
                entry[4] += 1
                continue
            entry[1] += 1
            entry[0] += count > 0
        for (name, line, _, _), count in data.branches.items():
            if name not in wanted:
                continue
            entry = stats[name]
            if excluded(name, line=int(line or 0)):
                entry[4] += 1
                continue
            entry[3] += 1
            entry[2] += count > 0
        # A file that no run of this build reached counts as wholly missed,
        # with the points that other builds give it or, failing those, with
        # its statement lines.
        for name in sorted(wanted - set(stats)):
            if excluded(name):
                continue
            errors += fail(f"{build}: no coverage data from {name}, which no test reached")
            lines = {line for (file, line) in everything.lines if file == name}
            branches = {key for key in everything.branches if key[0] == name}
            if not lines:
                lines = statement_lines(name)
            entry = stats[name]
            for line in lines:
                if excluded(name, line=line):
                    entry[4] += 1
                else:
                    entry[1] += 1
            for key in branches:
                if excluded(name, line=int(key[1] or 0)):
                    entry[4] += 1
                else:
                    entry[3] += 1

        say("")
        say(f"build {build} ({filelist}): {len(by_build[build])} top-level and"
            f" {len(by_build['unit'])} unit data files")
        say(f"{'file':52} {'lines':>17} {'branches':>17} {'excl':>5}")
        totals = [0] * 5
        for name in sorted(stats):
            entry = stats[name]
            totals = [a + b for a, b in zip(totals, entry)]
            low = min(percent(entry[0], entry[1]), percent(entry[2], entry[3])) < TARGET
            say(f"{name:52} {entry[0]:5}/{entry[1]:<5} {percent(entry[0], entry[1]):5.1f}"
                f" {entry[2]:5}/{entry[3]:<5} {percent(entry[2], entry[3]):5.1f}"
                f" {entry[4]:5}{'  under 90%' if low else ''}")
        line_pct = percent(totals[0], totals[1])
        branch_pct = percent(totals[2], totals[3])
        say(f"{'total':52} {totals[0]:5}/{totals[1]:<5} {line_pct:5.1f}"
            f" {totals[2]:5}/{totals[3]:<5} {branch_pct:5.1f} {totals[4]:5}")
        # An empty total is a failure, never a full score.
        checks.append((f"{build} line coverage", totals[1] > 0 and line_pct >= TARGET,
                       f"{line_pct:.1f}% of {totals[1]} lines against {TARGET:.0f}%"))
        checks.append((f"{build} branch coverage", totals[3] > 0 and branch_pct >= TARGET,
                       f"{branch_pct:.1f}% of {totals[3]} branches against {TARGET:.0f}%"))

    # ------------------------------------------------------------------------
    # Cover points of the test plan, over every build
    # ------------------------------------------------------------------------
    planned = plan_points(args.plan)
    say("")
    missed, unplanned, absent = [], [], []
    for point in sorted(everything.covers):
        if point not in planned:
            unplanned.append(point)
    for point in sorted(planned):
        if excluded(None, label=point):
            continue
        if point not in everything.covers:
            absent.append(point)
        elif everything.covers[point] == 0:
            missed.append(point)
    hit = sum(1 for point in planned if everything.covers.get(point, 0) > 0)
    for point in missed:
        say(f"cover point not reached: {point} ({everything.cover_line[point]})")
    for point in absent:
        say(f"cover point of the plan not in the data: {point}")
    for point in unplanned:
        say(f"cover point not named in the plan: {point} ({everything.cover_line[point]})")
    checks.append(("cover points", planned and not missed and not absent and not unplanned,
                   f"{hit} of {len(planned)} named in the plan reached, every one required"))

    for row in exclusions:
        if row["kind"] != "test" and not row["used"]:
            errors += fail(f"{row['where']}: exclusion {row['target']} matches nothing")
    checks.append(("data and exclusions", errors == 0, f"{errors} problems"))
    say(f"data: {len(files)} files from {len(by_test)} tests")

    # A check listed as "coverage: LABEL" in the known-failures list is
    # reported and counted apart. The data check is never listed, because a
    # run that left no data has not been measured.
    known = read_known(args.known) if args.known else set()
    passed = failed = listed = 0
    for label, good, text in checks:
        if good:
            verdict = "PASS"
            passed += 1
        elif label in known and label != "data and exclusions":
            verdict = "KNOWN"
            listed += 1
        else:
            verdict = "FAIL"
            failed += 1
        say(f"{label}: {verdict} {text}")
    say(f"coverage: {passed} passed, {failed} failed, {listed} known")
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write("\n".join(REPORT) + "\n")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
