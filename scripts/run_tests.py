#!/usr/bin/env python3
"""Run the listed simulation tests in parallel and report each result."""
import argparse
import concurrent.futures
import contextlib
import os
import pathlib
import re
import select
import shlex
import signal
import subprocess
import sys
import threading
import time


def read_list(path):
    rows = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


# A testbench name that ends in the suffix of a variant is the same
# testbench built from a file list of its own, with defines. The tiled
# variant tiles the RAM wrappers from the PDK's SRAM macro models, and only
# it reads them as libraries. A round variant sizes the reduced unit so that
# its engine round takes the given number of cycles.
TILED_SUFFIX = "_tiles"
VARIANT_SUFFIX = re.compile(r"_(tiles|round\d+)$")
SRAM_MODEL_GLOB = "RM_IHPSG13_*bm_bist*.v"


def top_of(tb):
    return VARIANT_SUFFIX.sub("", tb)


def tiled(tb):
    return tb.endswith(TILED_SUFFIX)


def tb_file_list(tb):
    if top_of(tb) == "tb_top":
        return f"dv/top/{tb}.f"
    return f"dv/unit/{tb}.f"


# The RAM testbench holds instances of both wrappers, so the whole bench
# starts from a random state.
def dut_of(tb):
    top = top_of(tb)
    if top == "tb_top":
        return "hm_psfp"
    if top == "tb_hm_ram":
        return top
    return top[len("tb_"):]


def library_files(tb, sram_models):
    """Macro models a tiled build reads as libraries; an empty list is an error for it."""
    if not tiled(tb):
        return []
    if not sram_models:
        return []
    return sorted(str(path) for path in pathlib.Path(sram_models).glob(SRAM_MODEL_GLOB))


def library_options(files):
    return " ".join(f"-v {path}" for path in files)


def missing_models(tb, sram_models):
    if tiled(tb) and not library_files(tb, sram_models):
        return f"no SRAM macro models ({SRAM_MODEL_GLOB}) in '{sram_models or ''}'; is PDK_ROOT set?"
    return ""


# Exit codes of run_command for a command that it ended, apart from those
# of a signal (-N)
TIMED_OUT = -1000
STOPPED = -1001


# JOB SLOTS
class JobSlots:
    """At most jobs child processes at a time, and under make -jN no more than
    the slots that make's jobserver hands out, so that every step of make ci
    shares the same N."""

    POLL_SECONDS = 0.2

    def __init__(self, jobs):
        self.cap = threading.Semaphore(max(1, jobs))
        self.lock = threading.Lock()
        self.own_free = True
        self.fifo = None
        self.fifo_path = ""
        self.make_jobs = 0
        flags = os.environ.get("MAKEFLAGS", "").split(" -- ")[0]
        # Only the named pipe of make 4.4 and later is taken. The older pipe
        # descriptors are shared with make itself, which expects them blocking.
        auth = re.findall(r"--jobserver-auth=fifo:(\S+)", flags)
        width = re.findall(r"(?:^|\s)-j(\d+)", flags)
        if auth and width:
            try:
                self.fifo = os.open(auth[-1], os.O_RDWR | os.O_NONBLOCK)
                self.fifo_path = auth[-1]
                self.make_jobs = int(width[-1])
            except OSError:
                self.fifo = None

    def shared(self):
        return self.fifo is not None

    def sub_make_flags(self):
        """MAKEFLAGS under which a child make takes its jobs from the same slots."""
        return f" -j{self.make_jobs} --jobserver-auth=fifo:{self.fifo_path}"

    def acquire(self):
        self.cap.acquire()
        if self.fifo is None:
            return b""
        # The slot that make gave this script is taken first. The pipe is
        # waited on with a time limit, so that a waiting job also sees that
        # slot come free, and read without blocking, because make and other
        # scripts may take the token first.
        while True:
            with self.lock:
                if self.own_free:
                    self.own_free = False
                    return b""
            try:
                token = os.read(self.fifo, 1)
                if token:
                    return token
            except BlockingIOError:
                pass
            select.select([self.fifo], [], [], self.POLL_SECONDS)

    def release(self, token):
        if self.fifo is not None:
            if token:
                os.write(self.fifo, token)
            else:
                with self.lock:
                    self.own_free = True
        self.cap.release()

    @contextlib.contextmanager
    def slot(self):
        token = self.acquire()
        try:
            yield
        finally:
            self.release(token)


def run_command(cmd, timeout, env=None, stop_at=None):
    """Exit code, output, wall seconds and CPU seconds of one command.

    With stop_at, a regular expression, the command is stopped at the first
    line of output that matches it, and the exit code is STOPPED.
    """
    # A process group of its own, so that a time-out also stops every
    # process that the command started. Commands run without a shell, so
    # that the CPU time of a stopped command is still counted.
    start = time.time()
    proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            start_new_session=True, env=env)
    expired = threading.Event()

    def stop():
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    def expire():
        expired.set()
        stop()

    timer = threading.Timer(timeout, expire)
    timer.start()
    lines = []
    stopped = ""
    for raw in proc.stdout:
        line = raw.decode(errors="replace")
        lines.append(line)
        if stop_at and not stopped and re.search(stop_at, line):
            stopped = line.strip()
            stop()
    proc.stdout.close()
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    text = "".join(lines)
    code = proc.returncode
    if expired.is_set():
        text += f"\nwall-clock limit of {timeout} s reached\n"
        code = TIMED_OUT
    elif stopped:
        text += f"\nstopped at the first line that shows a failure: {stopped}\n"
        code = STOPPED
    return code, text, time.time() - start, usage.ru_utime + usage.ru_stime


def run_one(slots, template, rtl_f, tb, test, seed, out_dir, timeout, sram_models=""):
    log = out_dir / f"{tb}.{test}.{seed}.log"
    problem = missing_models(tb, sram_models)
    if problem:
        log.write_text(problem + "\n")
        return False, 0.0, 0.0, log, problem
    cmd = template.format(rtl_f=rtl_f, tb_f=tb_file_list(tb), tb=tb, top=top_of(tb),
                          libs=library_options(library_files(tb, sram_models)),
                          dut=dut_of(tb), seed=seed, test=test)
    with slots.slot():
        code, text, seconds, cpu = run_command(shlex.split(cmd), timeout)
    log.write_text(cmd + "\n" + text)
    passed = (code == 0 and f"TEST PASSED {test}" in text
              and "TEST FAILED" not in text)
    return passed, seconds, cpu, log, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--template", required=True)
    parser.add_argument("--rtl", default="rtl/hm_psfp.f")
    parser.add_argument("--lists", nargs="+", required=True)
    parser.add_argument("--known", default="dv/known_failing.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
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
    known = set()
    if pathlib.Path(args.known).exists():
        known = {f"{r[0]}.{r[1]}" for r in read_list(args.known)}
    if not rows:
        print("no tests listed")
        return 1
    # The tiled top-level tests are the longest, so they start first
    rows.sort(key=lambda row: top_of(row[0]) != "tb_top")

    counts = {"passed": 0, "failed": 0, "known": 0}
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = {pool.submit(run_one, slots, args.template, args.rtl, tb, test, seed,
                            out_dir, args.timeout, args.sram_models): (tb, test, seed)
                for tb, test, seed in rows}
        for job in concurrent.futures.as_completed(jobs):
            tb, test, seed = jobs[job]
            passed, seconds, cpu, log, text = job.result()
            name = f"{tb}.{test}"
            if passed:
                state = "PASS" if name not in known else "PASS (listed as known failing)"
                counts["passed"] += 1
            elif name in known:
                state = "KNOWN FAIL"
                counts["known"] += 1
            else:
                state = "FAIL"
                counts["failed"] += 1
            print(f"{state:10} {name} seed={seed} {seconds:6.1f}s cpu {cpu:6.1f}s {log}")
            for line in text.splitlines():
                if line.startswith("MEASURE"):
                    print("    " + line)
            sys.stdout.flush()

    print(f"known failures: {counts['known']} (see doc/known_issues.rst)")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    (out_dir / "counts").write_text(f"{counts['passed']} {counts['failed']}\n")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
