#!/usr/bin/env python3
"""Build every listed testbench with Verilator and run each listed test once."""
import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import shutil
import sys
import time

from run_tests import (JobSlots, library_files, missing_models, read_list, run_command,
                       tb_file_list, top_of)

# Random initial state
RUN_OPTIONS = ["+verilator+rand+reset+2"]

# Code that runs every cycle is compiled at -O1, which runs the top-level
# tests about 3.5 times faster than -O0 for 2.4 times the compile time (-Og
# saves a third of the compile time and runs a third slower). Code that runs
# once (constructors, initial settling) stays at -O0. The runtime library
# holds the scheduler of the testbench processes and is small, so it takes -O2.
CXX_OPT = "-O1"
SLOW_OPT = "-O0"
RUNTIME_OPT = "-O2"

# gcc's time at -O1 grows much faster than the size of a function. The
# coroutines of tb_top, up to 26,000 lines, take up to 45 s each, while the
# 216,000-line one of tb_hm_gate, into which every task of the testbench is
# inlined, made its build take 2,442 CPU seconds against 253 s with that file
# at -O0. A file with a function past this many lines is compiled like the
# code that runs once.
LONG_FUNCTION_LINES = 50000

# The processes of a testbench with timing controls, its tests above all
# (functions that Verilator names __Vtiming and __Vfork), take a third of the
# C++ time of a top-level build at -O1 but little of the run time. In the
# build of the recovery tests their 13 files took 298 CPU s at -O1 and 93 s
# at -O0, and line_rate_seq ran in 46.0 CPU s against 41.7 s. A file of the
# top-level testbench whose lines are mostly such processes is compiled like
# the code that runs once. A unit testbench keeps them at -O1: the tests of
# tb_hm_gate took 595 CPU s against 347 s with its process file at -O0.
PROCESS_NAMES = re.compile(r"__Vtiming__|__Vfork_")

# Verilator's gate optimization stays on. It takes most of the verilation
# time of the top-level testbench, but without it that verilation needed
# about 20 GB and was stopped for want of memory on a 24 GB machine.
VERILATOR_OPT = []

# A build that runs longer than this has failed
BUILD_TIMEOUT = 7200

# Verilator inlines every test that the test selection of tb_top reaches into
# one model. Each inlined copy of a wait on a local variable used to be a
# trigger of its own, evaluated at every step, which made the verilation of
# all tests need more than 12 GB and ran a test two to three times slower in
# a build of 47 tests than in one of 13. With one trigger for all copies
# (host_request in dv/top/tb_top_host.svh), all 80 tests verilate in 52 CPU s
# and 1.0 GB. Every build compiles the C++ of the three instances of the
# design again (50 MB of C++ for one test, 120 MB for all 80), so a top-level
# testbench is built once for up to GROUP_TESTS of its tests, and in groups
# of that many at most, in list order, beyond.
GROUP_TESTS = 120

# Builds that run at once, each on one slot. The verilation of tb_top with
# every test reaches 1.0 GB and the compiler on a unit testbench 2.4 GB.
PARALLEL_BUILDS = 3

# Lint waivers for dv/ only, so the RTL keeps every warning. The model and
# the testbenches mix int, longint and narrow fields on purpose.
TESTBENCH_WAIVERS = ["WIDTHEXPAND", "WIDTHTRUNC"]


Build = collections.namedtuple("Build", "name tb tests defines")


def builds_of(rows):
    """Builds in the order they start: the top-level testbenches, which take
    longest and run the longest tests, first, then the unit testbenches by
    their number of tests. A top-level testbench has one build per group of
    its tests, in list order, the groups differing in size by one at most,
    and its larger groups start first."""
    names = []
    for tb, _test, _seed in rows:
        if tb not in names:
            names.append(tb)
    count = {name: sum(1 for row in rows if row[0] == name) for name in names}
    ordered = sorted(names, key=lambda name: (top_of(name) != "tb_top", -count[name]))
    builds = []
    for tb in ordered:
        if top_of(tb) != "tb_top":
            builds.append(Build(tb, tb, None, ()))
            continue
        tests = []
        for row_tb, test, _seed in rows:
            if row_tb == tb and test not in tests:
                tests.append(test)
        groups = -(-len(tests) // GROUP_TESTS)
        group_builds = []
        for index in range(groups):
            chosen = tests[index * len(tests) // groups:(index + 1) * len(tests) // groups]
            defines = ["+define+TB_SELECT"] + [f"+define+TB_TEST_{test}" for test in chosen]
            group_builds.append(Build(f"{tb}.g{index + 1}", tb, tuple(chosen), tuple(defines)))
        builds += sorted(group_builds, key=lambda build: -len(build.tests))
    return builds


def write_control(path, extra=()):
    lines = ["`verilator_config"]
    for rule in TESTBENCH_WAIVERS:
        lines.append(f'lint_off -rule {rule} -file "dv/*"')
    lines += list(extra)
    path.write_text("\n".join(lines) + "\n")


def verilator_command(tb, rtl_f, obj_dir, control, extra_args=(), sram_models=""):
    # Same default timescale as the simulator template
    libraries = []
    for path in library_files(tb, sram_models):
        libraries += ["-v", path]
    return [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
        "--timescale", "1ns/1ps",
        "--x-assign", "unique", "--x-initial", "unique",
        "--top-module", top_of(tb),
        *VERILATOR_OPT,
        *extra_args,
        str(control),
        "-f", rtl_f, "-f", tb_file_list(tb), *libraries,
        "--Mdir", str(obj_dir),
        # One C++ file per class and size limit, compiled in parallel
        "--output-groups", "0",
    ]


def class_lists(obj_dir, prefix):
    """The file lists of a verilated build's make file, by name: FAST and SLOW
    for the class files, GLOBAL_FAST and GLOBAL_SLOW for the runtime."""
    lists = collections.defaultdict(list)
    current = None
    for line in (obj_dir / f"{prefix}_classes.mk").read_text().splitlines():
        match = re.match(r"VM_(CLASSES_|)(\w+) \+= \\$", line)
        if match:
            current = lists[match.group(2)]
        elif current is not None and line.startswith("  "):
            current.append(line.strip().rstrip("\\").strip())
        else:
            current = None
    return lists


def file_profile(path):
    """The longest function of a C++ file, in lines, and the share of the
    file's lines in functions of testbench processes."""
    longest = process_lines = 0
    start = None
    lines = path.read_text(errors="replace").splitlines()
    for number, line in enumerate(lines):
        if line.endswith(") {") and line[:1].isalpha():
            start, process = number, PROCESS_NAMES.search(line) is not None
        elif line == "}" and start is not None:
            longest = max(longest, number - start)
            process_lines += (number - start) if process else 0
            start = None
    return longest, process_lines / max(1, len(lines))


def runs_little(path, top_level):
    longest, process_share = file_profile(path)
    return longest > LONG_FUNCTION_LINES or (top_level and process_share > 0.5)


def compile_command(tb, obj_dir, slots, jobs, cxx_opt=CXX_OPT):
    """The C++ build of a verilated testbench, the environment it runs in, and
    the class files moved to the slow list. With ccache, the runtime library,
    the same in every build of one step, is compiled first through it, in a
    cache beside the builds, so that only the first build compiles it."""
    prefix = f"V{top_of(tb)}"
    lists = class_lists(obj_dir, prefix)
    fast, slow = lists["FAST"], lists["SLOW"]
    top_level = top_of(tb) == "tb_top"
    moved = [name for name in fast if runs_little(obj_dir / f"{name}.cpp", top_level)]
    fast = [name for name in fast if name not in moved]
    make = ["make", "-C", str(obj_dir), "-f", f"{prefix}.mk",
            f"OPT_FAST={cxx_opt}", f"OPT_SLOW={SLOW_OPT}", f"OPT_GLOBAL={RUNTIME_OPT}"]
    if moved:
        make += [f"VM_CLASSES_FAST={' '.join(fast)}", f"VM_CLASSES_SLOW={' '.join(slow + moved)}"]
    env = dict(os.environ)
    if slots.shared():
        env["MAKEFLAGS"] = slots.sub_make_flags()
    else:
        env.pop("MAKEFLAGS", None)
        make += ["-j", str(jobs)]
    env.pop("MFLAGS", None)
    env.pop("MAKELEVEL", None)
    commands = [make]
    if shutil.which("ccache"):
        env["CCACHE_DIR"] = str(obj_dir.parent.resolve() / "ccache")
        runtime = [f"{name}.o" for name in lists["GLOBAL_FAST"] + lists["GLOBAL_SLOW"]]
        commands.insert(0, make + ["OBJCACHE=ccache", *runtime])
    return commands, env, moved


def build(unit, rtl_f, out_dir, control, slots, jobs, extra_args=(), cxx_opt=CXX_OPT,
          sram_models=""):
    tb = unit.tb
    obj_dir = out_dir / unit.name
    obj_dir.mkdir(parents=True, exist_ok=True)
    log = out_dir / f"{unit.name}.build.log"
    binary = obj_dir / f"V{top_of(tb)}"
    problem = missing_models(tb, sram_models)
    if problem:
        log.write_text(problem + "\n")
        return False, 0.0, 0.0, log, binary, problem
    if binary.exists():
        binary.unlink()

    # Verilation runs on one core. The C++ build then takes further slots
    # from make's jobserver when there is one, or runs its own jobs.
    verilate = verilator_command(tb, rtl_f, obj_dir, control, [*extra_args, *unit.defines],
                                 sram_models)
    with slots.slot():
        code, text, seconds, cpu = run_command(verilate, BUILD_TIMEOUT)
    text = " ".join(verilate) + "\n" + text
    if code == 0:
        commands, compile_env, moved = compile_command(tb, obj_dir, slots, jobs, cxx_opt)
        if moved:
            text += (f"compiled at {SLOW_OPT} for testbench processes or a function past "
                     f"{LONG_FUNCTION_LINES} lines: ")
            text += " ".join(moved) + "\n"
        for compile_cmd in commands:
            if code != 0:
                break
            with slots.slot():
                code, compiled, compile_seconds, compile_cpu = run_command(
                    compile_cmd, BUILD_TIMEOUT, env=compile_env)
            text += " ".join(compile_cmd) + "\n" + compiled
            seconds += compile_seconds
            cpu += compile_cpu
    log.write_text(text)
    ok = code == 0 and binary.exists()
    return ok, seconds, cpu, log, binary, text


def warning_summary(text):
    counts = {}
    for match in re.finditer(r"^%Warning-(\w+): (\S+?):\d+", text, re.M):
        rule, path = match.groups()
        area = "rtl" if path.startswith("rtl/") else "other"
        counts[(area, rule)] = counts.get((area, rule), 0) + 1
    return counts


def run(slots, binary, tb, test, seed, log_dir, timeout, plusargs=()):
    log = log_dir / f"{tb}.{test}.{seed}.log"
    cmd = [str(binary), f"+TEST={test}", f"+verilator+seed+{seed}", *RUN_OPTIONS, *plusargs]
    with slots.slot():
        code, text, seconds, cpu = run_command(cmd, timeout)
    log.write_text(" ".join(cmd) + "\n" + text)
    passed = (code == 0 and re.search(rf"^TEST PASSED {re.escape(test)}\b", text, re.M) is not None
              and "TEST FAILED" not in text)
    return passed, seconds, cpu, log, text


def failure_lines(text, limit=12):
    keep = [line for line in text.splitlines()
            if re.search(r"%Error|%Warning|ERROR|Assertion|TEST FAILED|\$fatal|wall-clock", line)]
    if not keep:
        keep = text.splitlines()[-limit:]
    return keep[:limit]


def reference_result(ref_dir, tb, test, seed):
    log = pathlib.Path(ref_dir) / f"{tb}.{test}.{seed}.log"
    if not log.exists():
        return "no log of the simulator"
    text = log.read_text(errors="replace")
    stamp = time.strftime("%H:%M", time.localtime(log.stat().st_mtime))
    if f"TEST PASSED {test}" in text and "TEST FAILED" not in text:
        return f"passes in the simulator (its log of {stamp})"
    return f"fails in the simulator too (its log of {stamp})"


def report_build(tb, ok, seconds, cpu, log, text):
    warnings = warning_summary(text)
    rtl_warnings = sum(n for (area, _), n in warnings.items() if area == "rtl")
    state = "BUILT" if ok else "NO BUILD"
    print(f"{state:10} {tb} {seconds:6.1f}s cpu {cpu:6.1f}s {log} (RTL warnings: {rtl_warnings})")
    for (area, rule), count in sorted(warnings.items()):
        if area == "rtl":
            print(f"    %Warning-{rule} x{count} in rtl/")
    if not ok:
        for line in failure_lines(text, 20):
            print("    " + line)


def build_and_run(rows, rtl_f, out_dir, control, jobs, timeout, extra_args=(), plusargs_of=None,
                  ref_dir=None, cxx_opt=CXX_OPT, sram_models="", build_budget=None):
    """Build every testbench, or every group of a top-level one, and start
    its tests as soon as it is built."""
    log_dir = out_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    result = {"passed": 0, "failed": 0, "failures": [], "unbuilt": [], "build_seconds": {}}
    units = builds_of(rows)
    # Every build and run takes a slot. At most PARALLEL_BUILDS builds run at
    # a time, in the order of units, to bound their memory. Without a
    # jobserver their compilers share the build budget.
    slots = JobSlots(jobs)
    budget = build_budget or jobs
    parallel = min(len(units), jobs, PARALLEL_BUILDS)
    build_jobs = max(1, budget // parallel)
    builders = concurrent.futures.ThreadPoolExecutor(parallel)
    runners = concurrent.futures.ThreadPoolExecutor(jobs)
    pending = {builders.submit(build, unit, rtl_f, out_dir, control, slots, build_jobs, extra_args,
                               cxx_opt, sram_models): ("build", unit)
               for unit in units}
    while pending:
        done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for job in done:
            kind, item = pending.pop(job)
            if kind == "build":
                unit = item
                ok, seconds, cpu, log, binary, text = job.result()
                report_build(unit.name, ok, seconds, cpu, log, text)
                result["build_seconds"][unit.name] = seconds
                for tb, test, seed in rows:
                    if tb != unit.tb or (unit.tests is not None and test not in unit.tests):
                        continue
                    if not ok:
                        result["failed"] += 1
                        result["failures"].append((tb, test, seed, [f"{unit.name} did not build"]))
                        print(f"{'FAIL':10} {tb}.{test} seed={seed} (no build)")
                        continue
                    extra = plusargs_of(tb, test, seed) if plusargs_of else ()
                    pending[runners.submit(run, slots, binary, tb, test, seed, log_dir, timeout,
                                           extra)] = ("run", (tb, test, seed))
                if not ok:
                    result["unbuilt"].append(unit.name)
            else:
                tb, test, seed = item
                passed, seconds, cpu, log, text = job.result()
                result["passed" if passed else "failed"] += 1
                print(f"{'PASS' if passed else 'FAIL':10} {tb}.{test} seed={seed} {seconds:6.1f}s "
                      f"cpu {cpu:6.1f}s {log}")
                if not passed:
                    lines = failure_lines(text)
                    if ref_dir:
                        lines.insert(0, reference_result(ref_dir, tb, test, seed))
                    result["failures"].append((tb, test, seed, lines))
                    for line in lines:
                        print("    " + line)
            sys.stdout.flush()
    builders.shutdown()
    runners.shutdown()
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl/hm_psfp.f")
    parser.add_argument("--lists", nargs="+", required=True)
    parser.add_argument("--out", default="build/vlt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--reference", default="build/test",
                        help="folder of the simulator's test logs to compare failures with")
    parser.add_argument("--cxx-opt", default=CXX_OPT)
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compiler jobs shared by the builds (default: --jobs)")
    parser.add_argument("--sram-models", default="",
                        help="folder of the PDK's SRAM macro models, for the tiled builds")
    args = parser.parse_args()

    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    rows = []
    for path in args.lists:
        rows += read_list(path)
    if args.only:
        rows = [r for r in rows if args.only in f"{r[0]}.{r[1]}"]
    if not rows:
        print("no tests listed")
        return 1

    control = out_dir / "waivers.vlt"
    write_control(control)
    start = time.time()
    result = build_and_run(rows, args.rtl, out_dir, control, args.jobs, args.timeout,
                           ref_dir=args.reference, cxx_opt=args.cxx_opt,
                           sram_models=args.sram_models, build_budget=args.build_jobs)

    if result["failures"]:
        print("failing under Verilator:")
        for tb, test, seed, lines in sorted(result["failures"]):
            print(f"  {tb}.{test} seed={seed}: {lines[0] if lines else ''}")
    builds = ", ".join(f"{tb} {seconds:.0f} s" for tb, seconds in result["build_seconds"].items())
    times = os.times()
    print(f"builds: {builds}; {time.time() - start:.0f} s in all, "
          f"{times.children_user + times.children_system:.0f} s of CPU")
    print(f"{result['passed']} passed, {result['failed']} failed")
    return 1 if result["failed"] or result["unbuilt"] else 0


if __name__ == "__main__":
    sys.exit(main())
