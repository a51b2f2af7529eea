#!/usr/bin/env python3
"""Merge the line and branch coverage of the tests that ran and check it against the target."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET_PERCENT = 90.0
COVER_SECTION = "Cover point counters"
SOH = "\x01"
STX = "\x02"


# FILE LISTS
def read_flist(root, path, seen):
    files = []
    full = os.path.join(root, path)
    if path in seen:
        return files
    seen.add(path)
    with open(full) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                files += read_flist(root, line[3:].strip(), seen)
            elif not line.startswith(("+", "-")):
                files.append(os.path.normpath(line))
    return files


def rtl_files(root):
    """Synthesizable files: the shipped builds and every unit's rtl.f."""
    lists = ["rtl/common/common.f"]
    lists += sorted(f"rtl/{d}/rtl.f" for d in os.listdir(os.path.join(root, "rtl"))
                    if os.path.isfile(os.path.join(root, "rtl", d, "rtl.f")))
    lists += sorted(f"rtl/{f}" for f in os.listdir(os.path.join(root, "rtl"))
                    if re.fullmatch(r"mon\d\.f", f))
    files = set()
    for flist in lists:
        files.update(read_flist(root, flist, set()))
    return files


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def has_process(root, path):
    """True for a file with procedural code, which always carries coverage points once run."""
    with open(os.path.join(root, path)) as handle:
        text = re.sub(r"//.*", "", handle.read())
    return re.search(r"\b(always|always_ff|always_comb|initial)\b", text) is not None


# TESTS THAT RAN
def collect_inputs(build, tests, regress=()):
    """Coverage file of every passing test, and the problems found on the way. Tests of
    make regress are listed but not counted, so the figure is that of make test."""
    results_dir = os.path.join(build, "results")
    if not os.path.isdir(results_dir):
        return [], [], ["no test results in " + results_dir + ", run the tests first"]
    names = sorted(os.listdir(results_dir))
    if tests:
        missing = sorted(set(tests) - set(names))
        names = [n for n in names if n in tests]
        if missing:
            return [], [], ["no result for " + ", ".join(missing)]
    inputs, skipped, problems = [], [], []
    for name in names:
        if name in regress:
            skipped.append((name, "in make regress, not counted"))
            continue
        with open(os.path.join(results_dir, name)) as handle:
            result = handle.read().strip()
        test_dir = os.path.join(build, "tests", name)
        data = os.path.join(test_dir, "coverage.dat")
        # The Verilator runner leaves its build log in the test folder and the four-state
        # runner a status file, and only the first counts coverage. The Verilator runner
        # removes a status file left by an earlier four-state run of the same name.
        verilator_run = (os.path.isfile(os.path.join(test_dir, "build.log"))
                         and not os.path.isfile(os.path.join(test_dir, "status.txt")))
        if result != "PASS":
            skipped.append((name, "failed, not counted"))
        elif not verilator_run:
            kind = "four-state run" if os.path.isfile(os.path.join(test_dir, "status.txt")) else "not a Verilator run"
            skipped.append((name, kind + ", counts no coverage"))
        elif os.path.isfile(data):
            inputs.append(data)
        else:
            problems.append(f"{name} passed but wrote no coverage.dat")
    if not inputs and not problems:
        problems.append("no passing test wrote coverage")
    return inputs, skipped, problems


# COVERAGE DATA
def parse_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for raw in handle:
            match = pattern.match(raw.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split(SOH):
                if STX in item:
                    key, value = item.split(STX, 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def expand_lines(spec, fallback):
    lines = set()
    for part in (spec or "").split(","):
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines or {fallback}


# EXCLUSIONS
class Exclusion:
    """One line of the exclusion list: a whole file, a line range, one line found by a regular
    expression, the body of a named function, or a cover property of a checker."""

    def __init__(self, number, path, selector, reason, lines):
        self.number = number
        self.path = path
        self.selector = selector
        self.reason = reason
        self.used = False
        self.whole = selector == "file"
        self.lines = set()
        self.cover = None
        function = re.fullmatch(r"function (\w+)", selector)
        cover = re.fullmatch(r"cover (\w+)", selector)
        if self.whole:
            pass
        elif cover:
            # the label must stand on its own line ahead of its cover property
            label = re.compile(r"^\s*" + cover.group(1) + r"\s*:\s*$")
            found = [n for n, text in enumerate(lines, 1) if label.search(text)]
            if len(found) != 1 or "cover property" not in " ".join(lines[found[0]:found[0] + 2]):
                raise ValueError(f"line {number}: no single cover property {cover.group(1)} in {path}")
            module = os.path.splitext(os.path.basename(path))[0]
            self.cover = (module, cover.group(1))
        elif selector.startswith("/") and selector.endswith("/") and len(selector) > 2:
            pattern = re.compile(selector[1:-1])
            found = [n for n, text in enumerate(lines, 1) if pattern.search(text)]
            if len(found) != 1:
                raise ValueError(f"line {number}: {selector} matches {len(found)} lines of {path}")
            self.lines = set(found)
        elif function:
            start = [n for n, text in enumerate(lines, 1)
                     if re.search(r"\bfunction\b.*\b" + function.group(1) + r"\s*\(", text)]
            if len(start) != 1:
                raise ValueError(f"line {number}: no single function {function.group(1)} in {path}")
            end = next((n for n in range(start[0], len(lines) + 1)
                        if re.search(r"\bendfunction\b", lines[n - 1])), None)
            if end is None:
                raise ValueError(f"line {number}: function {function.group(1)} has no end")
            self.lines = set(range(start[0], end + 1))
        elif re.fullmatch(r"\d+(-\d+)?", selector):
            low, _, high = selector.partition("-")
            self.lines = set(range(int(low), int(high or low) + 1))
        else:
            raise ValueError(f"line {number}: selector {selector!r} is not file, N, N-M, "
                             "/regex/, function NAME or cover NAME")

    def matches(self, path, line, span):
        """A point is excluded by its own line, or when every line it counts is excluded."""
        if path != self.path or self.cover:
            return False
        return self.whole or line in self.lines or span <= self.lines


def read_exclusions(path, root):
    exclusions, problems = [], []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = [f.strip() for f in line.split("|")]
            if len(fields) != 3 or not all(fields):
                problems.append(f"{path}:{number}: want 'file | selector | reason'")
                continue
            if not os.path.isfile(os.path.join(root, fields[0])):
                problems.append(f"{path}:{number}: {fields[0]} does not exist")
                continue
            with open(os.path.join(root, fields[0]), errors="replace") as source:
                lines = source.read().split("\n")
            try:
                exclusions.append(Exclusion(number, *fields, lines))
            except ValueError as error:
                problems.append(f"{path}: {error}")
    return exclusions, problems


# COVER POINTS OF THE TEST PLAN
def read_cover_table(path, section):
    """Rows of the list-table under the given section title."""
    with open(path) as handle:
        text = handle.read().splitlines()
    try:
        start = text.index(section)
    except ValueError:
        return None
    rows, row = [], None
    for line in text[start + 2:]:
        if re.match(r"^[A-Za-z].*$", line) and rows:
            break
        cell = re.match(r"^\s*(\*)?\s*- (.*)$", line)
        if not cell:
            continue
        if cell.group(1):
            row = [cell.group(2).strip()]
            rows.append(row)
        elif row is not None:
            row.append(cell.group(2).strip())
    header, body = rows[0], rows[1:]
    if len(header) < 2:
        return []
    return [r for r in body if len(r) >= 2]


def cover_status(counter, user_points):
    """Hits of every SVA cover property named in one table cell, as module.name. A row with
    several names is hit only when each of them is."""
    names = re.findall(r"``([^`]+)``", counter)
    if not names:
        return None, "no cover property"
    absent, missed = [], []
    for name in names:
        module, _, cover = name.rpartition(".")
        counts = [count for key, count in user_points.items()
                  if key[1] == cover and (not module or key[0] == module)]
        if not counts:
            absent.append(name)
        elif sum(counts) == 0:
            missed.append(name)
    if absent:
        return None, "not in the coverage data: " + ", ".join(absent)
    if missed:
        return 0, ("missed " + ", ".join(missed)) if len(names) > 1 else ""
    return 1, ""


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=os.environ.get("ROOT", "."))
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--test-plan", default="doc/test_plan.rst")
    parser.add_argument("--tests", nargs="*", default=None)
    parser.add_argument("--regress", nargs="*", default=[])
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    out_dir = os.path.join(args.build, "coverage")
    os.makedirs(out_dir, exist_ok=True)
    problems = []

    # inputs
    inputs, skipped, found = collect_inputs(args.build, args.tests, set(args.regress))
    problems += found
    exclusion_path = os.path.join(root, args.exclusions)
    if not os.path.isfile(exclusion_path):
        problems.append(f"{args.exclusions} is missing")
        exclusions = []
    else:
        exclusions, found = read_exclusions(exclusion_path, root)
        problems += found
    if problems:
        for problem in problems:
            print(f"FAILED: {problem}")
        print(f"coverage: 0 passed, {len(problems)} failed")
        return 1

    # merge
    merged = os.path.join(out_dir, "merged.dat")
    if os.path.isfile(merged):
        os.remove(merged)
    command = ["verilator_coverage", "--write", merged] + inputs
    try:
        run = subprocess.run(command, capture_output=True, text=True)
    except FileNotFoundError:
        run = subprocess.CompletedProcess(command, 127, "", "verilator_coverage is not installed\n")
    if run.returncode != 0 or not os.path.isfile(merged):
        print(run.stdout + run.stderr, file=sys.stderr)
        print("FAILED: verilator_coverage could not merge the inputs")
        print("coverage: 0 passed, 1 failed")
        return 1
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(out_dir, "annotated"),
                    "--annotate-min", "1", merged], capture_output=True, text=True, cwd=root)

    # points of the rtl, summed over instances and tests
    rtl = rtl_files(root)
    line_hits = {}
    branch_points = defaultdict(int)
    user_points = defaultdict(int)
    reached = set()
    for point in parse_points(merged):
        path = os.path.normpath(point.get("f", ""))
        page = point.get("page", "")
        kind = page.split("/")[0]
        if kind == "v_user":
            module = page.split("/", 1)[1].split("__")[0] if "/" in page else ""
            user_points[(module, point.get("o", ""))] += point["count"]
            continue
        if kind not in ("v_line", "v_branch"):
            continue
        if path not in rtl:
            continue
        line = int(point.get("l", "0"))
        span = expand_lines(point.get("S"), line)
        reached.add(path)
        matching = [e for e in exclusions if e.matches(path, line, span)]
        if matching:
            for e in matching:
                e.used = True
            continue
        for number in span:
            key = (path, number)
            line_hits[key] = line_hits.get(key, 0) + point["count"]
        if kind == "v_branch":
            branch_points[(path, line, point.get("n", ""), point.get("o", ""))] += point["count"]

    # Every file with procedural code must be reached by some counted test. A file with only
    # instances and continuous assignments has no point of its own, so it is only listed.
    counted = {path for path, _ in line_hits} | {key[0] for key in branch_points} | reached
    whole = {e.path for e in exclusions if e.whole}
    for e in exclusions:
        if e.whole:
            e.used = True
    pointless = sorted(p for p in rtl if p not in counted and p not in whole)
    unreached = [p for p in pointless if has_process(root, p)]
    structural = [p for p in pointless if not has_process(root, p)]
    # An entry is stale only when its file was counted and the entry matched none of its points.
    stale = [e for e in exclusions if not e.used and e.path in reached and not e.cover]

    # per unit and per file
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in line_hits.items():
        per_file[path][1] += 1
        per_file[path][0] += count > 0
    for key, count in branch_points.items():
        per_file[key[0]][3] += 1
        per_file[key[0]][2] += count > 0
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for path, figures in per_file.items():
        for i in range(4):
            per_unit[unit_of(path)][i] += figures[i]
    total = [sum(f[i] for f in per_unit.values()) for i in range(4)]

    report = []
    report.append(f"tests counted: {len(inputs)}")
    for name, why in skipped:
        report.append(f"  not counted: {name} ({why})")
    report.append("")
    report.append(f"{'unit':<14}{'lines':>16}{'':>9}{'branches':>16}")
    for unit in sorted(per_unit):
        f = per_unit[unit]
        report.append(f"{unit:<14}{f[0]:>7}/{f[1]:<7}{percent(f[0], f[1]):>7.1f} %"
                      f"{f[2]:>7}/{f[3]:<7}{percent(f[2], f[3]):>7.1f} %")
    report.append(f"{'total':<14}{total[0]:>7}/{total[1]:<7}{percent(total[0], total[1]):>7.1f} %"
                  f"{total[2]:>7}/{total[3]:<7}{percent(total[2], total[3]):>7.1f} %")
    report.append("")
    report.append("weakest files (by missed lines and branches)")
    ranked = sorted(per_file.items(),
                    key=lambda item: -((item[1][1] - item[1][0]) + (item[1][3] - item[1][2])))
    for path, f in ranked[:12]:
        if f[1] == f[0] and f[3] == f[2]:
            break
        report.append(f"  {path:<46} lines {percent(f[0], f[1]):5.1f} %"
                      f" ({f[1] - f[0]} missed), branches {percent(f[2], f[3]):5.1f} %"
                      f" ({f[3] - f[2]} missed)")

    report.append("")
    report.append("files without points of their own (packages, instances and assignments only)")
    for path in structural:
        report.append(f"  {path}")

    # cover points
    report.append("")
    report.append("cover points of the test plan")
    table = read_cover_table(os.path.join(root, args.test_plan), COVER_SECTION)
    covers_hit = 0
    if not table:
        problems.append(f"the test plan has no table under '{COVER_SECTION}'")
    else:
        cover_exclusions = {e.cover: e for e in exclusions if e.cover}
        for row in table:
            names = [n.rpartition(".")[::2] for n in re.findall(r"``([^`]+)``", row[1])]
            excluded = [cover_exclusions[n] for n in names if n in cover_exclusions]
            if excluded and len(excluded) == len(names):
                # An excluded point is still counted, and a hit shows the exclusion is wrong.
                for e in excluded:
                    e.used = True
                if any(user_points.get(e.cover, 0) for e in excluded):
                    problems.append(f"excluded cover point was hit: {row[0]}")
                    report.append(f"  {'hit':<9} {row[0]} (excluded as unreachable)")
                else:
                    covers_hit += 1
                    report.append(f"  {'excluded':<9} {row[0]} ({excluded[0].reason})")
                continue
            hits, why = cover_status(row[1], user_points)
            state = "hit" if hits else "not hit"
            if hits:
                covers_hit += 1
            else:
                problems.append(f"cover point not hit: {row[0]}" + (f" ({why})" if why else ""))
            report.append(f"  {state:<9} {row[0]}" + (f" ({why})" if why else ""))

    # uncovered points, for the designers
    with open(os.path.join(out_dir, "uncovered.txt"), "w") as handle:
        for key, count in sorted(branch_points.items()):
            if count == 0:
                handle.write(f"{key[0]}:{key[1]} branch {key[3]}\n")
        for key, count in sorted(line_hits.items()):
            if count == 0:
                handle.write(f"{key[0]}:{key[1]} line\n")

    for path in unreached:
        problems.append(f"no counted test reaches {path}")
    for e in stale:
        problems.append(f"exclusion on line {e.number} of {args.exclusions} matches nothing")
    for e in exclusions:
        if e.cover and not e.used:
            problems.append(f"exclusion on line {e.number} of {args.exclusions} names a cover "
                            "property that no row of the test plan counts")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    if total[1] == 0:
        problems.append("no rtl line was counted")
    if line_percent < TARGET_PERCENT:
        problems.append(f"line coverage {line_percent:.1f} % is below {TARGET_PERCENT:.0f} %")
    if branch_percent < TARGET_PERCENT:
        problems.append(f"branch coverage {branch_percent:.1f} % is below {TARGET_PERCENT:.0f} %")
    passed = covers_hit + (line_percent >= TARGET_PERCENT) + (branch_percent >= TARGET_PERCENT)

    text = "\n".join(report) + "\n\n"
    text += "".join(f"FAILED: {p}\n" for p in problems)
    text += f"coverage: {passed} passed, {len(problems)} failed\n"
    with open(os.path.join(out_dir, "report.txt"), "w") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
