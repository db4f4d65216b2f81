#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them on copies."""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import tempfile

from run_tests import STOPPED, TIMED_OUT, JobSlots, dut_of, run_command, tb_file_list, top_of

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|valid|ready|req|gnt|busy|pending|state|latch|hit|"
    r"done|en|wen|ren|we|pass|drop|clear|sel|fwd|match)\w*", re.IGNORECASE)

# A line that the testbenches or the simulator print only when a test fails
# at run time. Every error line of a testbench counts towards its final
# TEST FAILED, so the run is stopped there.
FAILURE_LINE = r"^(ERROR[: ]|TEST FAILED )"

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "in_ci", "note"]

HEADER = ("# Deliberate test bugs: each row is a one-line fault applied to a copy\n"
          "# of the RTL by scripts/mutants.py and run against its test, which\n"
          "# must fail. The product RTL never contains them.\n"
          "# in_ci: yes = must be caught; listed = run, a survivor is a known issue;\n"
          "# proved = shown equivalent by the formal task named in test (make formal);\n"
          "# waived = argued equivalent (note); no = unit not yet in CI.\n")


def unit_of(path):
    name = pathlib.Path(path).stem
    return name[len("hm_"):].split("_")[0]


def parse_ranges(specs):
    """FILE or FILE:FIRST-LAST[,FIRST-LAST...] to a map of file to line ranges."""
    ranges = {}
    for spec in specs:
        path, _, lines = spec.partition(":")
        spans = ranges.setdefault(path, [])
        if not lines:
            spans.append((1, float("inf")))
            continue
        for span in lines.split(","):
            first, _, last = span.partition("-")
            spans.append((int(first), int(last or first)))
    return ranges


def in_ranges(ranges, path, number):
    return any(first <= number <= last for first, last in ranges.get(path, []))


def candidates(rtl_files):
    rows = []
    for path in rtl_files:
        if re.search(r"hm_ram_\w+_tile", path):
            continue  # macro instances only, never simulated
        skip = False
        in_ports = False
        for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
            stripped = text.strip()
            # Conditional regions hold assertions or synthesis-only logic
            if stripped.startswith(("`ifdef", "`ifndef")) or ": g_macro" in stripped:
                skip = True
            if stripped.startswith("`endif") or ": g_array" in stripped:
                skip = False
                continue
            if stripped.startswith("module "):
                in_ports = True
            if stripped.startswith(");"):
                in_ports = False
            code = stripped.split("//", 1)[0]
            if skip or in_ports or not code:
                continue
            if re.match(r"^(localparam|parameter|logic|input|output|typedef|import|`)", code):
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((path, number, kind, text))
    return rows


def mutate(text):
    code = text.split("//", 1)[0]
    for old, new in OPERATORS:
        start = 0
        while True:
            place = code.find(old, start)
            if place < 0:
                break
            start = place + 1
            # A nonblocking assignment is not a compare
            if old in ("<=", " <= ") and re.match(r"^\s*[\w.\[\]:+\-' ]*$", code[:place]):
                continue
            return text[:place] + new + text[place + len(old):]
    return None


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 100000"],
                            stdout=subprocess.PIPE, check=True).stdout
    with tempfile.TemporaryDirectory() as tmp:
        seed_file = pathlib.Path(tmp) / "seed"
        seed_file.write_bytes(source)
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                             input="\n".join(lines) + "\n", stdout=subprocess.PIPE,
                             text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def read_table(path):
    lines = [l for l in pathlib.Path(path).read_text().splitlines() if not l.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t"))
    for row in rows:
        row["note"] = row.get("note") or ""
    return rows


def draw(args):
    table = pathlib.Path(args.table)
    existing = read_table(table) if table.exists() else []
    taken = {(r["file"], r["line"]) for r in existing}
    files = [l.strip() for l in pathlib.Path(args.rtl).read_text().splitlines()
             if l.strip().endswith(".sv") and "hm_pkg" not in l and "hm_psfp.sv" not in l]
    # A restricted draw takes the named files only, the top level included
    ranges = parse_ranges(args.files)
    if ranges:
        missing = [f for f in ranges if not pathlib.Path(f).is_file()]
        if missing:
            sys.exit(f"no such file: {' '.join(missing)}")
        files = list(ranges)
    pool = [c for c in candidates(files) if (c[0], str(c[1])) not in taken]
    if ranges:
        pool = [c for c in pool if in_ranges(ranges, c[0], c[1])]
    keys = {f"{c[0]}:{c[1]}": c for c in pool}
    rows = list(existing)
    # Ids continue after the highest one, because rows whose line is gone leave
    next_id = max([int(r["id"][1:]) for r in existing] or [0]) + 1
    kinds = (args.kind,) if args.kind else ("control", "data")
    for kind in kinds:
        names = sorted(k for k, c in keys.items() if c[2] == kind)
        for key in shuf(names, args.count // len(kinds), args.seed):
            path, number, _, text = keys[key]
            new = mutate(text)
            rows.append({"id": f"m{next_id:02d}", "unit": unit_of(path), "file": path,
                         "line": str(number), "class": kind, "old": text.strip(),
                         "new": new.strip(), "test": args.default_test, "in_ci": "no",
                         "note": ""})
            next_id += 1
    write_table(table, rows)


def write_table(table, rows):
    with open(table, "w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def listed_tests(lists):
    tests = set()
    for name in lists:
        for line in pathlib.Path(name).read_text().splitlines():
            fields = line.split()
            if len(fields) == 3 and not line.startswith("#"):
                tests.add(":".join(fields))
    return tests


def apply_row(row, work):
    """Copy rtl/ to work/rtl with the row's fault in it; False when its line is gone."""
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree("rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved since the draw; take it only where it is unique
        found = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(found) != 1:
            return False
        index = found[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return True


def apply(args):
    """Faulty and clean copies of rtl/ side by side, for an equivalence proof."""
    rows = [r for r in read_table(args.table) if r["id"] == args.id]
    if not rows:
        sys.exit(f"unknown mutant id {args.id}")
    out = pathlib.Path(args.out)
    if not apply_row(rows[0], out / "gate"):
        sys.exit(f"{args.id}: line gone")
    if (out / "gold").exists():
        shutil.rmtree(out / "gold")
    shutil.copytree("rtl", out / "gold" / "rtl")
    # File lists relative to the output folder, where the proof runs
    for side in ("gold", "gate"):
        (out / side / "files.f").write_text(
            "".join(f"{side}/{l}" if l.strip().endswith(".sv") else l
                    for l in pathlib.Path(args.rtl).read_text().splitlines(True)))
    return 0


def run_row(slots, row, template, rtl_f, out, timeout, tests):
    # A test that is not in the lists may not exist, and its failure kills nothing
    if row["test"] not in tests:
        return row, "unlisted test", "", 0.0, 0.0
    work = out / row["id"]
    if not apply_row(row, work):
        return row, "line gone", "", 0.0, 0.0
    mutated_f = work / "hm_psfp.f"
    mutated_f.write_text("".join(f"{work}/{l}" if l.strip().endswith(".sv") else l
                                 for l in pathlib.Path(rtl_f).read_text().splitlines(True)))
    tb, test, seed = row["test"].split(":")
    cmd = template.format(rtl_f=mutated_f, tb_f=tb_file_list(tb), tb=tb, top=top_of(tb), libs="",
                          dut=dut_of(tb), seed=seed, test=test)
    with slots.slot():
        code, text, seconds, cpu = run_command(shlex.split(cmd), timeout, stop_at=FAILURE_LINE)
    (work / "run.log").write_text(cmd + "\n" + text)
    if code == TIMED_OUT:
        return row, "wall-clock limit", "", seconds, cpu
    if code == 0 and f"TEST PASSED {test}" in text:
        return row, "survived", text, seconds, cpu
    if code == STOPPED or "TEST FAILED" in text or "Time:" in text:
        return row, "killed", text, seconds, cpu
    return row, "no build", text, seconds, cpu


def run(args):
    if args.ids:
        rows = [r for r in read_table(args.table) if r["id"] in args.ids]
        if len(rows) != len(set(args.ids)):
            sys.exit("unknown mutant id")
        if args.test:
            rows = [dict(r, test=t) for r in rows for t in args.test]
        if any(not r["test"] for r in rows):
            sys.exit("a row without a test needs --test")
        return try_rows(args, rows)
    rows = [r for r in read_table(args.table) if r["in_ci"] in ("yes", "listed")]
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    if not rows:
        print("no mutant rows have joined")
        return 1
    failed = 0
    counts = {}
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        tests = listed_tests(args.lists)
        for row, state, _, seconds, cpu in pool.map(
                lambda r: run_row(slots, r, args.template, args.rtl, out, args.timeout, tests),
                rows):
            counts[state] = counts.get(state, 0) + 1
            if state != "killed" and row["in_ci"] == "yes":
                failed += 1
            mark = "" if state == "killed" or row["in_ci"] == "yes" else " (listed known issue)"
            print(f"{row['id']} {row['unit']:8} {state:16} {row['test']:34} "
                  f"{row['file']}:{row['line']} {seconds:.1f}s cpu {cpu:.1f}s{mark}")
    # Rows shown equivalent are not simulated
    for row in read_table(args.table):
        if row["in_ci"] in ("proved", "waived"):
            counts[row["in_ci"]] = counts.get(row["in_ci"], 0) + 1
            print(f"{row['id']} {row['unit']:8} {row['in_ci']:16} {row['test']:34} "
                  f"{row['file']}:{row['line']}")
    print("mutants: " + ", ".join(f"{n} {s}" for s, n in sorted(counts.items())))
    print(f"{failed} required mutants not caught")
    return 1 if failed else 0


def try_rows(args, rows):
    """Run chosen rows against their own or the given tests; a survivor is no failure here."""
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    jobs = []
    for row in rows:
        # One work folder per mutant and test
        tag = row["test"].replace(":", "_")
        jobs.append((dict(row, id=f"{row['id']}_{tag}"), row["id"]))
    broken = 0
    tests = listed_tests(args.lists)
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = pool.map(lambda job: run_row(slots, job[0], args.template, args.rtl, out,
                                               args.timeout, tests), jobs)
        for (job, ident), (row, state, _, _, _) in zip(jobs, results):
            if state in ("no build", "line gone", "unlisted test"):
                broken += 1
            print(f"{ident} {row['unit']:8} {state:16} {row['test']:34} "
                  f"{row['file']}:{row['line']}")
    return 1 if broken else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="verb", required=True)
    draw_p = sub.add_parser("draw")
    draw_p.add_argument("--table", required=True)
    draw_p.add_argument("--rtl", default="rtl/hm_psfp.f")
    draw_p.add_argument("--count", type=int, default=30)
    draw_p.add_argument("--seed", default="homam")
    draw_p.add_argument("--default-test", default="tb_top:smoke:1")
    draw_p.add_argument("--kind", choices=("control", "data"), default="")
    draw_p.add_argument("--files", nargs="+", default=[], metavar="FILE[:FIRST-LAST,...]",
                        help="draw only from these files and line ranges")
    run_p = sub.add_parser("run")
    run_p.add_argument("--table", required=True)
    run_p.add_argument("--template", required=True)
    run_p.add_argument("--rtl", default="rtl/hm_psfp.f")
    run_p.add_argument("--out", default="build/mutants")
    run_p.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_p.add_argument("--timeout", type=int, default=900)
    run_p.add_argument("--lists", nargs="+", metavar="LIST",
                       default=["dv/tests_unit.list", "dv/tests_top.list", "dv/tests_tiles.list"],
                       help="test lists that every row's test must be in")
    run_p.add_argument("--ids", nargs="+", default=[], help="run only these rows")
    run_p.add_argument("--test", nargs="+", default=[], metavar="TB:TEST:SEED",
                       help="with --ids, run each row against these tests instead of its own")
    apply_p = sub.add_parser("apply")
    apply_p.add_argument("--table", required=True)
    apply_p.add_argument("--id", required=True)
    apply_p.add_argument("--rtl", default="rtl/hm_psfp.f")
    apply_p.add_argument("--out", required=True, help="gets gold/rtl and gate/rtl")
    args = parser.parse_args()
    verbs = {"draw": draw, "run": run, "apply": apply}
    return verbs[args.verb](args)


if __name__ == "__main__":
    sys.exit(main() or 0)
