#!/usr/bin/env python3
"""Merges Verilator line and branch coverage of the RTL over the unit and top-level tests."""
import argparse
import fnmatch
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
DATA_HEADER = "# SystemC::Coverage"
MEASURED_PAGES = ("v_line", "v_branch")
BRANCH_KINDS = ("if", "else", "elsif", "case", "cond_then", "cond_else")
LINE_KINDS = ("block",)
DIRECTIVE_OPEN = re.compile(r"^\s*`(ifdef|ifndef)\b")
DIRECTIVE_SPLIT = re.compile(r"^\s*`(else|elsif)\b")
DIRECTIVE_CLOSE = re.compile(r"^\s*`endif\b")
PROCEDURAL = re.compile(r"\b(always|always_ff|always_comb|always_latch|initial|final)\b|\?")
MODULE = re.compile(r"^\s*module\b", re.M)
COMMENT = re.compile(r'//.*?$|/\*.*?\*/|"(?:[^"\\]|\\.)*"', re.M | re.S)
EXCLUSION = re.compile(r'^(\S+)\s+(\S+)\s+("(?:[^"\\]|\\.)*"|\S+)\s+(\S.*)$')


class Point:
    __slots__ = ("file", "line", "column", "kind", "lines", "count", "runs")

    def __init__(self, file, line, column, kind):
        self.file = file
        self.line = line
        self.column = column
        self.kind = kind
        self.lines = set()
        self.count = 0
        self.runs = set()


class Problems:
    def __init__(self):
        self.items = []

    def add(self, text):
        self.items.append(text)


def parse_span(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(path):
    if os.path.isabs(path):
        path = os.path.relpath(path, ROOT)
    return os.path.normpath(path)


def is_data_file(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.readline().startswith(DATA_HEADER)
    except OSError:
        return False


def data_files(folder):
    found = []
    for directory, _, names in os.walk(folder):
        for name in names:
            path = os.path.join(directory, name)
            if name.endswith(".dat") and is_data_file(path):
                found.append(path)
    return sorted(found)


def newest_source(paths):
    newest = 0.0
    for path in paths:
        if os.path.isfile(path):
            newest = max(newest, os.path.getmtime(path))
            continue
        for directory, _, names in os.walk(path):
            for name in names:
                newest = max(newest, os.path.getmtime(os.path.join(directory, name)))
    return newest


# test runs

class Run:
    def __init__(self, text, build):
        fields = text.split(":")
        if len(fields) != 4:
            raise SystemExit("run %r is not NAME:TARGET:DATA:SOURCES" % text)
        self.name, self.target, data, sources = fields
        self.data_dir = os.path.join(build, data)
        self.sources = [path for path in sources.split(",") if path]
        self.files = []
        self.state = ""

    def fresh(self):
        files = data_files(self.data_dir)
        if not files:
            return False
        oldest = min(os.path.getmtime(path) for path in files)
        return oldest > newest_source(self.sources)


def run_tests(runs, arguments, problems):
    log_dir = os.path.join(arguments.out, "runs")
    os.makedirs(log_dir, exist_ok=True)
    for run in runs:
        status_path = os.path.join(log_dir, run.name + ".status")
        fresh = run.fresh()
        if arguments.no_run or fresh:
            run.files = data_files(run.data_dir)
            run.state = "reused" if fresh or not run.files else "stale"
            if run.state == "stale":
                problems.add("%s: the data is older than its sources" % run.name)
            if fresh and os.path.exists(status_path):
                newest = max(os.path.getmtime(path) for path in run.files)
                if os.path.getmtime(status_path) >= newest:
                    with open(status_path) as handle:
                        run.state = "reused, " + handle.read().strip()
            if not run.files:
                run.state = "no data"
                problems.add("%s: no coverage data under %s" % (run.name, run.data_dir))
            elif run.state.endswith("failed"):
                problems.add("%s: the test failed when this data was written" % run.name)
            print("%-18s %s (%d files)" % (run.name, run.state, len(run.files)), flush=True)
            continue

        for path in data_files(run.data_dir):
            os.remove(path)
        command = arguments.make + ["--no-print-directory", "-C", ROOT,
                                    "BUILD=" + arguments.build, run.target]
        log_path = os.path.join(log_dir, run.name + ".log")
        start = time.time()
        with open(log_path, "w") as log:
            status = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
        run.files = data_files(run.data_dir)
        run.state = "passed" if status == 0 else "failed"
        if newest_source(run.sources) > start:
            problems.add("%s: a source changed while the test ran, run again" % run.name)
        with open(status_path, "w") as handle:
            handle.write(run.state + "\n")
        if status != 0:
            problems.add("%s: make %s exited with %d, see %s" % (run.name, run.target, status,
                                                                 log_path))
        if not run.files:
            problems.add("%s: make %s wrote no coverage data under %s" % (run.name, run.target,
                                                                         run.data_dir))
        print("%-18s ran %s, %s in %.0f s (%d files)" % (run.name, run.target, run.state,
                                                          time.time() - start, len(run.files)),
              flush=True)


# merge

def load_points(runs, measured):
    points = {}
    kinds = set()
    for run in runs:
        for path in run.files:
            with open(path, encoding="utf-8", errors="replace") as handle:
                for raw in handle:
                    if not raw.startswith("C '"):
                        continue
                    key, _, count = raw[3:].rstrip("\n").rpartition("' ")
                    fields = {}
                    for item in key.split("\x01")[1:]:
                        name, _, value = item.partition("\x02")
                        fields[name] = value
                    if fields.get("page", "").split("/")[0] not in MEASURED_PAGES:
                        continue
                    file = relative(fields.get("f", ""))
                    if not measured(file):
                        continue
                    kind = fields.get("o", "")
                    kinds.add(kind)
                    identity = (file, int(fields.get("l", "0")), fields.get("n", ""), kind)
                    point = points.get(identity)
                    if point is None:
                        point = points[identity] = Point(*identity)
                    point.lines |= parse_span(fields.get("S", ""))
                    point.count += int(count)
                    point.runs.add(run.name)
    unknown = kinds - set(BRANCH_KINDS) - set(LINE_KINDS)
    return points, unknown


# exclusions

def directive_regions(source, opening):
    selected = set()
    for start, text in enumerate(source, 1):
        if text.strip() != opening:
            continue
        depth = 0
        for number in range(start, len(source) + 1):
            line = source[number - 1]
            if DIRECTIVE_OPEN.match(line):
                depth += 1
            elif DIRECTIVE_CLOSE.match(line):
                depth -= 1
            elif DIRECTIVE_SPLIT.match(line) and depth == 1:
                selected.add(number)
                break
            selected.add(number)
            if depth == 0:
                break
    return selected


def function_lines(source, name):
    selected = set()
    opening = re.compile(r"\bfunction\b.*\b%s\s*\(" % re.escape(name))
    start = None
    for number, text in enumerate(source, 1):
        if start is None and opening.search(text):
            start = number
        if start is not None:
            selected.add(number)
            if re.search(r"\bendfunction\b", text):
                start = None
    return selected


def match_lines(source, match):
    if match.startswith('"'):
        text = match[1:-1].replace('\\"', '"').replace("\\\\", "\\")
        return {number for number, line in enumerate(source, 1) if text in line}
    first, _, last = match.partition("-")
    if not first.isdigit() or (last and not last.isdigit()):
        return None
    return set(range(int(first), int(last or first) + 1)) & set(range(1, len(source) + 1))


def apply_exclusions(path, sources, points, problems):
    excluded_lines = {file: set() for file in sources}
    excluded_points = set()
    listing = []
    with open(path) as handle:
        entries = handle.read().splitlines()
    for number, text in enumerate(entries, 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        found = EXCLUSION.match(text.strip())
        where = "%s:%d" % (relative(path), number)
        if not found:
            problems.add("%s: not FILE KIND MATCH REASON" % where)
            continue
        pattern, kind, match, reason = found.groups()
        files = [file for file in sources if fnmatch.fnmatch(file, pattern)]
        if not files:
            problems.add("%s: %s names no measured RTL file" % (where, pattern))
            continue
        if kind not in ("region", "function", "lines") + BRANCH_KINDS:
            problems.add("%s: kind %s is not region, function, lines or a branch kind" % (where,
                                                                                       kind))
            continue
        matched = 0
        for file in files:
            source = sources[file]
            if kind == "region":
                lines = directive_regions(source, match.strip('"'))
            elif kind == "function":
                lines = function_lines(source, match.strip('"'))
            else:
                lines = match_lines(source, match)
                if lines is None:
                    problems.add("%s: %s is neither a line, a range nor a quoted text" % (where,
                                                                                       match))
                    break
            if not lines:
                continue
            chosen = [identity for identity, point in points.items()
                      if point.file == file and point.line in lines
                      and (kind not in BRANCH_KINDS or point.kind == kind)]
            if kind in BRANCH_KINDS and not chosen:
                continue
            matched += 1
            if kind != "region":
                hit = [points[identity] for identity in chosen if points[identity].count]
                if hit:
                    problems.add("%s: excluded %s at %s:%d was reached %d times" % (
                        where, hit[0].kind, file, hit[0].line, hit[0].count))
            excluded_points.update(chosen)
            if kind in BRANCH_KINDS:
                for identity in chosen:
                    excluded_lines[file] |= points[identity].lines
            else:
                excluded_lines[file] |= lines
            listing.append((file, kind, sorted(lines), reason))
        if not matched:
            problems.add("%s: %s %s matches nothing in %s" % (where, kind, match, pattern))
    return excluded_lines, excluded_points, listing


# figures

class Figure:
    def __init__(self):
        self.lines = 0
        self.lines_hit = 0
        self.branches = 0
        self.branches_hit = 0

    def add(self, other):
        self.lines += other.lines
        self.lines_hit += other.lines_hit
        self.branches += other.branches
        self.branches_hit += other.branches_hit

    @staticmethod
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def line_percent(self):
        return self.percent(self.lines_hit, self.lines)

    def branch_percent(self):
        return self.percent(self.branches_hit, self.branches)

    def text(self):
        return "%5d/%-5d %6.2f%%  %5d/%-5d %6.2f%%" % (
            self.lines_hit, self.lines, self.line_percent(),
            self.branches_hit, self.branches, self.branch_percent())


def file_figures(points, excluded_lines, excluded_points):
    figures = {}
    uncovered = {}
    for identity, point in points.items():
        if identity in excluded_points:
            continue
        entry = uncovered.setdefault(point.file, {"lines": {}, "branches": []})
        for line in point.lines - excluded_lines.get(point.file, set()):
            entry["lines"][line] = entry["lines"].get(line, False) or point.count > 0
        if point.kind in BRANCH_KINDS:
            entry["branches"].append(point)
    for file, entry in uncovered.items():
        figure = Figure()
        figure.lines = len(entry["lines"])
        figure.lines_hit = sum(1 for hit in entry["lines"].values() if hit)
        figure.branches = len(entry["branches"])
        figure.branches_hit = sum(1 for point in entry["branches"] if point.count)
        figures[file] = figure
        entry["lines"] = sorted(line for line, hit in entry["lines"].items() if not hit)
        entry["branches"] = sorted((point for point in entry["branches"] if not point.count),
                                   key=lambda point: (point.line, point.column))
    return figures, uncovered


def ranges(numbers):
    parts = []
    for number in numbers:
        if parts and number == parts[-1][1] + 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return ", ".join(str(first) if first == last else "%d-%d" % (first, last)
                     for first, last in parts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="the build folder of the tests")
    parser.add_argument("--out", required=True, help="folder for the merged results")
    parser.add_argument("--make", default="make")
    parser.add_argument("--run", action="append", default=[],
                        help="NAME:TARGET:DATA:SOURCES, DATA under the build folder")
    parser.add_argument("--unit", action="append", default=[],
                        help="NAME:PATH,PATH with RTL folders or files")
    parser.add_argument("--rtl", action="append", default=[], help="measured RTL folder")
    parser.add_argument("--skip", action="append", default=[], help="RTL folder not measured")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--no-run", action="store_true", help="merge the data already there")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    arguments = parser.parse_args()
    arguments.make = arguments.make.split()
    arguments.rtl = [os.path.normpath(path) for path in arguments.rtl]
    skipped = [os.path.normpath(path) + os.sep for path in arguments.skip]
    os.makedirs(arguments.out, exist_ok=True)
    problems = Problems()

    def measured(file):
        return (any(file.startswith(folder + os.sep) for folder in arguments.rtl)
                and not any(file.startswith(folder) for folder in skipped))

    units = []
    for text in arguments.unit:
        name, _, paths = text.partition(":")
        units.append((name, [os.path.normpath(path) for path in paths.split(",") if path]))

    def unit_of(file):
        for name, paths in units:
            if any(file == path or file.startswith(path + os.sep) for path in paths):
                return name
        return None

    # tests
    runs = [Run(text, arguments.build) for text in arguments.run]
    run_tests(runs, arguments, problems)

    # sources
    sources = {}
    for folder in arguments.rtl:
        for directory, _, names in os.walk(os.path.join(ROOT, folder)):
            for name in names:
                file = relative(os.path.join(directory, name))
                if name.endswith(".sv") and measured(file):
                    with open(os.path.join(ROOT, file), encoding="utf-8") as handle:
                        sources[file] = handle.read().splitlines()

    points, unknown = load_points(runs, measured)
    for kind in sorted(unknown):
        problems.add("coverage point kind %r is neither a line nor a branch kind" % kind)
    for file in sorted({point.file for point in points.values()} - set(sources)):
        problems.add("%s has coverage points but is not among the measured sources" % file)
        for identity in [identity for identity, point in points.items() if point.file == file]:
            del points[identity]

    excluded_lines, excluded_points, listing = apply_exclusions(
        arguments.exclusions, sources, points, problems)
    figures, uncovered = file_figures(points, excluded_lines, excluded_points)

    # per file and per unit
    report = []
    unit_figures = {name: Figure() for name, _ in units}
    unit_gaps = {name: [] for name, _ in units}
    total = Figure()
    report.append("%-44s %-26s %-26s" % ("file", "lines", "branches"))
    for file in sorted(sources):
        unit = unit_of(file)
        if unit is None:
            problems.add("%s belongs to no unit" % file)
            continue
        figure = figures.get(file)
        if figure is None:
            has_points = any(point.file == file for point in points.values())
            if has_points:
                report.append("%-44s %s" % (file, "every point excluded"))
            elif not MODULE.search("\n".join(sources[file])):
                report.append("%-44s %s" % (file, "package, not instrumented"))
            elif PROCEDURAL.search(COMMENT.sub("", "\n".join(
                    text for number, text in enumerate(sources[file], 1)
                    if number not in excluded_lines[file]))):
                report.append("%-44s %s" % (file, "not measured"))
                unit_gaps[unit].append("%s is not measured by any test" % file)
            else:
                report.append("%-44s %s" % (file, "no coverage points"))
            continue
        report.append("%-44s %s" % (file, figure.text()))
        unit_figures[unit].add(figure)
        total.add(figure)

    report.append("")
    report.append("%-44s %-26s %-26s" % ("unit", "lines", "branches"))
    for name, _ in units:
        figure = unit_figures[name]
        if figure.line_percent() < arguments.goal or figure.branch_percent() < arguments.goal:
            unit_gaps[name].append("%s is below %.0f%%" % (name, arguments.goal))
        if not figure.lines:
            unit_gaps[name].append("%s has no measured lines" % name)
        verdict = "fails" if unit_gaps[name] else "ok"
        report.append("%-44s %s  %s" % (name, figure.text(), verdict))
        for gap in unit_gaps[name]:
            problems.add(gap)
    verdict = "ok"
    if total.line_percent() < arguments.goal or total.branch_percent() < arguments.goal:
        verdict = "fails"
        problems.add("the total is below %.0f%%" % arguments.goal)
    report.append("%-44s %s  %s" % ("total", total.text(), verdict))

    # uncovered lines and branches
    details = []
    brief = ["", "uncovered lines and branches"]
    for file in sorted(uncovered):
        entry = uncovered[file]
        if not entry["lines"] and not entry["branches"]:
            continue
        arms = ", ".join("%d %s" % (point.line, point.kind) for point in entry["branches"])
        brief.append("%s: lines %s; branches %s" % (file, ranges(entry["lines"]) or "none",
                                                    arms or "none"))
        details.append("%s" % file)
        for line in entry["lines"]:
            details.append("  %5d line      %s" % (line, sources[file][line - 1].strip()))
        for point in entry["branches"]:
            details.append("  %5d %-9s %s" % (point.line, point.kind,
                                               sources[file][point.line - 1].strip()))
        details.append("")

    measured_by = {}
    for point in points.values():
        measured_by.setdefault(point.file, set()).update(point.runs)
    runs_of_files = ["", "runs with points in each file"]
    runs_of_files += ["%-44s %s" % (file, " ".join(sorted(names)))
                      for file, names in sorted(measured_by.items())]

    excluded = ["%s %s %s: %s" % (file, kind, ranges(lines), reason)
                for file, kind, lines, reason in listing]
    runs_text = ["%-18s %-40s %s" % (run.name, run.state, run.data_dir) for run in runs]
    for name, lines in (("summary.txt", runs_text + [""] + report + brief + runs_of_files),
                        ("uncovered.txt", details), ("excluded.txt", excluded)):
        with open(os.path.join(arguments.out, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")

    # merged data for annotation and lcov
    every_file = [path for run in runs for path in run.files]
    if every_file:
        merged = os.path.join(arguments.out, "merged.dat")
        status = subprocess.call([arguments.verilator_coverage, "--write", merged] + every_file,
                                 stdout=subprocess.DEVNULL)
        status = status or subprocess.call(
            [arguments.verilator_coverage, "--write-info",
             os.path.join(arguments.out, "merged.info"), merged], stdout=subprocess.DEVNULL)
        if status:
            problems.add("verilator_coverage could not merge the data")

    print("\n".join([""] + report + brief))
    print("\nfull listing in %s" % os.path.join(arguments.out, "uncovered.txt"))
    if problems.items:
        print("\ncoverage failed:")
        for item in problems.items:
            print("  " + item)
        return 1
    print("\ncoverage passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
