#!/usr/bin/env python3
"""Line and branch coverage of the RTL over every listed test, with waivers."""
import argparse
import collections
import fnmatch
import os
import pathlib
import re
import subprocess
import sys
import time

import vlt_build
from run_tests import read_list

COVER_OPTIONS = ["--coverage-line", "--coverage-user"]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Coverage is counted on the RTL only. Turning it off in dv/ also keeps the
# counters out of the top-level test coroutine, which is large enough already.
# Cover groups of the testbenches are still recorded.
CONTROL_EXTRA = ['coverage_off -file "dv/*"']


# DATA FILE
def read_points(path, unparsed):
    points = []
    for number, line in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            if line.strip() and not line.startswith("#"):
                unparsed.append(f"{path}:{number}: {line[:80]}")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


# WAIVERS
class Waiver:
    def __init__(self, number, files, where, reason):
        self.number = number
        self.files = files
        self.where = where
        self.reason = reason
        self.hits = 0

    def plain_pattern(self):
        return not re.fullmatch(r"\d+(-\d+)?", self.where) and not re.fullmatch(r"/(.+)/\.\./(.+)/", self.where)

    def covers_bin(self, source, line, name):
        if self.plain_pattern():
            return re.search(self.where[1:-1], name) is not None
        return line in self.lines(source)

    def lines(self, source):
        where = self.where
        if re.fullmatch(r"\d+(-\d+)?", where):
            low, _, high = where.partition("-")
            return set(range(int(low), int(high or low) + 1))
        region = re.fullmatch(r"/(.+)/\.\./(.+)/", where)
        if region:
            start, end = re.compile(region.group(1)), re.compile(region.group(2))
            lines, inside = set(), False
            for number, text in enumerate(source, 1):
                if not inside and start.search(text):
                    inside = True
                if inside:
                    lines.add(number)
                    if end.search(text) and not start.search(text):
                        inside = False
            return lines
        pattern = re.compile(where[1:-1])
        return {number for number, text in enumerate(source, 1) if pattern.search(text)}


def read_waivers(path):
    waivers, errors = [], []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or not parts[2].strip():
            errors.append(f"{path}:{number}: waiver without a reason")
            continue
        files, where, reason = parts
        if not (re.fullmatch(r"\d+(-\d+)?", where) or re.fullmatch(r"/.+/", where)):
            errors.append(f"{path}:{number}: '{where}' is neither a line range nor a /pattern/")
            continue
        waivers.append(Waiver(number, files, where, reason.strip()))
    return waivers, errors


def rtl_modules(rtl_f):
    names = []
    for line in pathlib.Path(rtl_f).read_text().splitlines():
        line = line.strip()
        if line.endswith(".sv") and re.search(r"^\s*module\b", pathlib.Path(line).read_text(), re.M):
            names.append(line)
    return names


# ELABORATION
def instances_of(module, sources):
    """(parent file, instance name) of every instantiation of module in the RTL."""
    found = []
    for path, text in sources.items():
        for match in re.finditer(rf"^\s*{module}\b\s*", text, re.M):
            index = match.end()
            if text.startswith("#", index):
                index = text.index("(", index)
                depth = 0
                while True:
                    depth += {"(": 1, ")": -1}.get(text[index], 0)
                    index += 1
                    if depth == 0:
                        break
            name = re.match(r"\s*(\w+)\s*\(", text[index:])
            if name:
                found.append((path, name.group(1)))
    return found


def countable_code(text):
    """Whether a source holds anything Verilator counts: a procedural block, a
    function or task, or a conditional operator."""
    code = re.sub(r"//[^\n]*|/\*.*?\*/|\"[^\"\n]*\"", "", text, flags=re.S)
    return re.search(r"\b(always\w*|initial|final|function|task)\b|\?", code) is not None


def elaborated_without_points(module_path, points, sources):
    """A module whose statements no build compiles (a macro tile) still shows
    in the hierarchy of the points below it. Verilator merges the hierarchy of
    instances of one module with '*', so only the instance name is matched: a
    point outside rtl/ and dv/ whose hierarchy passes through an instance of
    the module, in a parent that has points of its own."""
    module = pathlib.Path(module_path).stem
    files = {point.get("f", "") for point in points if point.get("t") in ("line", "branch")}
    below = {point.get("h", "") for point in points
             if point.get("t") in ("line", "branch")
             and not point.get("f", "").startswith(("rtl/", "dv/"))}
    for parent, instance in instances_of(module, sources):
        if parent not in files:
            continue
        pattern = re.compile(rf"\.{instance}\.")
        if any(pattern.search(h) for h in below):
            return True
    return False


# COUNTING
def statement_point(point):
    return point.get("o") not in ("cond_then", "cond_else")


def branch_point(point):
    return point["t"] == "branch" or (point["t"] == "line" and point.get("o") != "block")


def collect(points):
    """Merge instances and tests into per-file line and branch tables."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    users = {}
    groups = {}
    for point in points:
        path = point.get("f", "")
        kind = point.get("t")
        if kind == "covergroup":
            key = (path, point.get("h", ""))
            count, _line = groups.get(key, (0, 0))
            groups[key] = (count + point["count"], int(point.get("l", 0)))
            continue
        if not path.startswith("rtl/"):
            continue
        if kind == "user":
            key = (path, int(point["l"]), point.get("o", ""))
            users[key] = users.get(key, 0) + point["count"]
            continue
        if kind not in ("line", "branch"):
            continue
        first = int(point["l"])
        if statement_point(point):
            for number in span_lines(point.get("S"), first):
                lines[path][number] = lines[path].get(number, 0) + point["count"]
        if branch_point(point):
            key = (first, int(point.get("n", 0)), point.get("o", ""))
            branches[path][key] = branches[path].get(key, 0) + point["count"]
    return lines, branches, users, groups


def apply_waivers(lines, branches, waivers, root):
    waived_lines = collections.defaultdict(dict)
    waived_branches = collections.defaultdict(dict)
    waived_hit = []
    for path in sorted(set(lines) | set(branches)):
        source = (root / path).read_text(errors="replace").splitlines()
        for waiver in waivers:
            if not fnmatch.fnmatch(path, waiver.files):
                continue
            chosen = waiver.lines(source)
            for number in sorted(chosen & set(lines[path])):
                count = lines[path].pop(number)
                waived_lines[path][number] = waiver
                waiver.hits += 1
                if count:
                    waived_hit.append((path, number, "line", count, waiver))
            for key in [k for k in branches[path] if k[0] in chosen]:
                count = branches[path].pop(key)
                waived_branches[path][key] = waiver
                waiver.hits += 1
                if count:
                    waived_hit.append((path, key[0], key[2], count, waiver))
    return waived_lines, waived_branches, waived_hit


def waive_bins(groups, waivers, root):
    """Cover group bins that cannot occur. A /pattern/ is matched to the bin's name."""
    waived = {}
    sources = {}
    for (path, name), (count, line) in list(groups.items()):
        if path not in sources:
            sources[path] = (root / path).read_text(errors="replace").splitlines()
        for waiver in waivers:
            if fnmatch.fnmatch(path, waiver.files) and waiver.covers_bin(sources[path], line, name):
                waived[(path, name)] = (count, waiver)
                del groups[(path, name)]
                waiver.hits += 1
                break
    return waived


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def read_units(specs):
    units, errors = [], []
    for spec in specs:
        name, _, pattern = spec.partition("=")
        if not name or not pattern:
            errors.append(f"--unit '{spec}' is not NAME=FILE_PATTERN")
            continue
        units.append((name, pattern))
    return units, errors


def unit_rows(table, units):
    """Figures of each unit, summed over the files that match one of its
    comma-separated patterns."""
    rows = []
    for name, pattern in units:
        files = [row for row in table
                 if any(fnmatch.fnmatch(row[0], one) for one in pattern.split(","))]
        sums = [sum(row[index] for row in files) for index in range(1, 6)]
        rows.append((name, pattern, len(files), *sums))
    return rows


# REPORT
def write_report(path, table, lines, branches, waived_lines, waived_branches, waived_hit,
                 users, groups, waived_bins, root, totals, units=()):
    out = []
    out.append(f"{'file':32} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6} {'waived':>7}")
    for name, line_hit, line_total, branch_hit, branch_total, waived in table:
        out.append(f"{name:32} {line_hit:6}/{line_total:<7} {percent(line_hit, line_total):6.1f}"
                   f" {branch_hit:6}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f} {waived:7}")
    line_hit, line_total, branch_hit, branch_total = totals
    out.append(f"{'total':32} {line_hit:6}/{line_total:<7} {percent(line_hit, line_total):6.1f}"
               f" {branch_hit:6}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f}")
    out.append("")

    if units:
        out.append("UNITS")
        out.append(f"{'unit':20} {'files':>5} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6} {'waived':>7}")
        for name, pattern, count, line_hit, line_total, branch_hit, branch_total, waived in units:
            out.append(f"{name:20} {count:5} {line_hit:6}/{line_total:<7} {percent(line_hit, line_total):6.1f}"
                       f" {branch_hit:6}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f} {waived:7}"
                       f"  {pattern}")
        out.append("")

    out.append("UNCOVERED LINES AND BRANCHES")
    for name in sorted(set(lines) | set(branches)):
        source = (root / name).read_text(errors="replace").splitlines()
        missed_lines = {n for n, c in lines[name].items() if c == 0}
        missed_branches = collections.defaultdict(list)
        for (number, _column, comment), count in branches[name].items():
            if count == 0:
                missed_branches[number].append(comment)
        numbers = sorted(missed_lines | set(missed_branches))
        if not numbers:
            continue
        out.append(f"{name}")
        for number in numbers:
            tags = []
            if number in missed_lines:
                tags.append("line")
            tags += [f"arm {c}" for c in sorted(missed_branches.get(number, []))]
            text = source[number - 1].strip() if number <= len(source) else ""
            out.append(f"  {number:5} [{', '.join(tags)}] {text}")
    out.append("")

    out.append("WAIVED")
    for name in sorted(set(waived_lines) | set(waived_branches)):
        per_waiver = collections.Counter()
        for waiver in waived_lines[name].values():
            per_waiver[waiver.number] += 1
        for waiver in waived_branches[name].values():
            per_waiver[waiver.number] += 1
        if not per_waiver:
            continue
        out.append(f"{name}: " + ", ".join(f"waiver line {n} ({c} points)" for n, c in sorted(per_waiver.items())))
    if waived_hit:
        out.append("waived points that were hit:")
        for name, number, what, count, waiver in waived_hit:
            out.append(f"  {name}:{number} {what} count {count} (waiver line {waiver.number})")
    out.append("")

    out.append("RTL COVER PROPERTIES")
    for (name, number, label), count in sorted(users.items()):
        out.append(f"  {count:10} {name}:{number} {label}")
    out.append("")

    out.append("TEST PLAN COVER GROUPS")
    for (name, bin_name), (count, _line) in sorted(groups.items()):
        out.append(f"  {count:10} {name} {bin_name}")
    for (name, bin_name), (count, waiver) in sorted(waived_bins.items()):
        out.append(f"  {count:10} {name} {bin_name} (waived, line {waiver.number})")
    pathlib.Path(path).write_text("\n".join(out) + "\n")
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl/hm_psfp.f")
    parser.add_argument("--lists", nargs="+", required=True)
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--known", default="dv/known_failing.list",
                        help="tests listed as failing on the product, whose failure is reported only")
    parser.add_argument("--reference", default="build/test",
                        help="folder of the simulator's test logs to compare failures with")
    parser.add_argument("--reuse", action="store_true",
                        help="merge the data files already in the output folder, without building or running")
    parser.add_argument("--only", default="",
                        help="build and run only the tests whose tb.test holds this text, and merge them "
                             "with the data files of the other tests from the last run")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compiler jobs shared by the builds (default: --jobs)")
    parser.add_argument("--sram-models", default="",
                        help="folder of the PDK's SRAM macro models, for the tiled builds")
    parser.add_argument("--unit", action="append", default=[], metavar="NAME=FILE_PATTERN",
                        help="a group of RTL files whose sum must meet the targets by itself")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    out_dir = pathlib.Path(args.out)
    data_dir = out_dir / "data"
    out_dir.mkdir(parents=True, exist_ok=True)
    problems = []

    rows = []
    for path in args.lists:
        rows += read_list(path)
    if not rows:
        print("no tests listed")
        return 1
    known = set()
    if pathlib.Path(args.known).exists():
        known = {(r[0], r[1], r[2]) for r in read_list(args.known)}
    waivers, waiver_errors = read_waivers(args.waivers)
    problems += waiver_errors
    units, unit_errors = read_units(args.unit)
    problems += unit_errors

    # BUILD AND RUN
    start = time.time()
    if not args.reuse:
        chosen = [row for row in rows if args.only in f"{row[0]}.{row[1]}"]
        if not chosen:
            print(f"no listed test matches '{args.only}'")
            return 1
        if args.only:
            print(f"building and running {len(chosen)} of {len(rows)} tests, "
                  f"the data of the other {len(rows) - len(chosen)} is taken from the last run")
            stale = [data_dir / f"{tb}.{test}.{seed}.dat" for tb, test, seed in chosen]
        else:
            stale = list(data_dir.glob("*.dat"))
        for old in stale:
            if old.exists():
                old.unlink()
        data_dir.mkdir(parents=True, exist_ok=True)
        control = out_dir / "waivers.vlt"
        vlt_build.write_control(control, CONTROL_EXTRA)

        def data_option(tb, test, seed):
            return [f"+verilator+coverage+file+{data_dir / f'{tb}.{test}.{seed}.dat'}"]

        result = vlt_build.build_and_run(chosen, args.rtl, out_dir, control, args.jobs, args.timeout,
                                         COVER_OPTIONS, data_option, args.reference,
                                         sram_models=args.sram_models,
                                         build_budget=args.build_jobs)
        problems += [f"{tb} did not build" for tb in result["unbuilt"]]
        known_failures = 0
        for tb, test, seed, _ in result["failures"]:
            if (tb, test, str(seed)) in known:
                print(f"{tb}.{test} seed={seed} failed, listed as known failing; its data is left out")
                known_failures += 1
            else:
                problems.append(f"{tb}.{test} seed={seed} failed")
        failed = result["failed"] - known_failures
        builds = ", ".join(f"{tb} {seconds:.0f} s" for tb, seconds in result["build_seconds"].items())
        print(f"builds: {builds}; builds and runs {time.time() - start:.0f} s, "
              f"{result['passed']} passed, {failed} failed, {known_failures} known failures")
        (out_dir / "counts").write_text(f"{result['passed']} {failed}\n")

    data_files = []
    for tb, test, seed in rows:
        data = data_dir / f"{tb}.{test}.{seed}.dat"
        if data.exists() and data.stat().st_size:
            data_files.append(str(data))
        elif (tb, test, seed) in known:
            print(f"no coverage data from {tb}.{test} seed={seed}, listed as known failing")
        else:
            problems.append(f"no coverage data from {tb}.{test} seed={seed}")
    if not data_files:
        print("no coverage data")
        return 1

    # MERGE AND ANNOTATE
    merged = out_dir / "merged.dat"
    steps = [
        ["verilator_coverage", "--write", str(merged), *data_files],
        ["verilator_coverage", "--write-info", str(out_dir / "merged.info"), str(merged)],
        ["verilator_coverage", "--annotate", str(out_dir / "annotated"), "--annotate-all",
         "--annotate-points", str(merged)],
    ]
    tool_log = []
    for step in steps:
        proc = subprocess.run(step, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        tool_log.append(" ".join(step[:3]) + "\n" + proc.stdout)
        if proc.returncode != 0:
            problems.append(f"{step[0]} {step[1]} failed: {proc.stdout.strip().splitlines()[-1:]}")

    (out_dir / "verilator_coverage.log").write_text("\n".join(tool_log))

    unparsed = []
    points = read_points(merged, unparsed)
    lines, branches, users, groups = collect(points)
    problems += [f"unparsed line in the merged data: {item}" for item in unparsed[:10]]
    if len(unparsed) > 10:
        problems.append(f"{len(unparsed) - 10} more unparsed lines in the merged data")
    if not lines:
        problems.append("no RTL coverage points in the merged data")
    sources = {name: (root / name).read_text(errors="replace") for name in rtl_modules(args.rtl)}
    for name in sources:
        if name in lines or name in branches:
            continue
        if not countable_code(sources[name]):
            print(f"{name} holds only continuous assignments and instances, so it has no points")
        elif elaborated_without_points(name, points, sources):
            print(f"{name} has no statements in any build, and its instances are seen below it")
        else:
            problems.append(f"{name} has no coverage points, so no testbench instantiates it")
    waived_lines, waived_branches, waived_hit = apply_waivers(lines, branches, waivers, root)
    waived_bins = waive_bins(groups, waivers, root)
    waived_hit += [(path, name, "bin", count, waiver)
                   for (path, name), (count, waiver) in sorted(waived_bins.items()) if count]
    for waiver in waivers:
        if waiver.hits == 0:
            problems.append(f"{args.waivers}:{waiver.number}: waiver matches no coverage point")

    # FIGURES
    table = []
    totals = [0, 0, 0, 0]
    for name in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for c in lines[name].values() if c)
        branch_hit = sum(1 for c in branches[name].values() if c)
        waived = len(waived_lines[name]) + len(waived_branches[name])
        row = (name, line_hit, len(lines[name]), branch_hit, len(branches[name]), waived)
        table.append(row)
        for index, value in enumerate(row[1:5]):
            totals[index] += value
    unit_table = unit_rows(table, units)
    write_report(out_dir / "report.txt", table, lines, branches, waived_lines, waived_branches,
                 waived_hit, users, groups, waived_bins, root, totals, unit_table)

    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    for name, line_hit, line_total, branch_hit, branch_total, _ in sorted(
            table, key=lambda r: percent(r[1], r[2]) + percent(r[3], r[4])):
        print(f"{name:32} lines {percent(line_hit, line_total):5.1f}% ({line_hit}/{line_total})"
              f"  branches {percent(branch_hit, branch_total):5.1f}% ({branch_hit}/{branch_total})")
    print(f"total lines {line_pct:.1f}% ({totals[0]}/{totals[1]}), "
          f"branches {branch_pct:.1f}% ({totals[2]}/{totals[3]})")
    for name, pattern, count, line_hit, line_total, branch_hit, branch_total, _ in unit_table:
        print(f"unit {name} ({count} files) lines {percent(line_hit, line_total):.1f}% ({line_hit}/{line_total}), "
              f"branches {percent(branch_hit, branch_total):.1f}% ({branch_hit}/{branch_total})")
        if count == 0:
            problems.append(f"unit {name}: no file with coverage points matches {pattern}")
            continue
        if percent(line_hit, line_total) < LINE_TARGET:
            problems.append(f"unit {name}: line coverage {percent(line_hit, line_total):.1f}% "
                            f"is below {LINE_TARGET:.0f}%")
        if percent(branch_hit, branch_total) < BRANCH_TARGET:
            problems.append(f"unit {name}: branch coverage {percent(branch_hit, branch_total):.1f}% "
                            f"is below {BRANCH_TARGET:.0f}%")

    missed_bins = [f"{name} {bin_name}" for (name, bin_name), (count, _) in sorted(groups.items()) if count == 0]
    print(f"cover group bins: {len(groups) - len(missed_bins)} of {len(groups)} hit, {len(waived_bins)} waived")
    for item in missed_bins:
        print(f"    not hit: {item}")
    missed_users = [f"{name}:{number} {label}" for (name, number, label), count in sorted(users.items())
                    if count == 0]
    print(f"RTL cover properties: {len(users) - len(missed_users)} of {len(users)} hit")
    for item in missed_users:
        print(f"    not hit: {item}")
    if waived_hit:
        print(f"{len(waived_hit)} waived points were hit, see {out_dir / 'report.txt'}")

    if line_pct < LINE_TARGET:
        problems.append(f"line coverage {line_pct:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_pct < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% is below {BRANCH_TARGET:.0f}%")
    if not groups:
        problems.append("no cover group data")
    if missed_bins:
        problems.append(f"{len(missed_bins)} cover group bins not hit")
    if missed_users:
        problems.append(f"{len(missed_users)} RTL cover properties not hit")
    times = os.times()
    print(f"report {out_dir / 'report.txt'}, annotated sources {out_dir / 'annotated'}, "
          f"{time.time() - start:.0f} s in all, {times.children_user + times.children_system:.0f} s of CPU")
    for problem in problems:
        print(f"COVERAGE FAIL: {problem}")
    print("coverage " + ("failed" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
