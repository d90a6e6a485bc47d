"""Runs every task of every formal/*.sby and prints one row per task.

Usage: run.py BUILD_DIR. Exits 1 unless every task passed.
"""

import concurrent.futures
import os
import re
import resource
import signal
import subprocess
import sys
import time
from pathlib import Path

FORMAL = Path(__file__).resolve().parent
# Each process of a task (sby, yosys, a solver) may use this much processor
# time, so the limit does not move with the machine's load. The longest task
# needs about four fifths of it.
TASK_CPU_LIMIT_S = 900
# wall clock of one task, for a task that waits rather than computes
TASK_WALL_LIMIT_S = 2700


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        header = re.fullmatch(r"\[(\w+)\]", line.strip())
        if header:
            name = header.group(1)
            found[name] = []
        elif name and line.strip() and not line.lstrip().startswith("#"):
            found[name].append(line.strip())
    return found


def for_task(lines, task):
    """Lines of a section that apply to a task, without their task prefix."""
    kept = []
    for line in lines:
        prefix = re.match(r"(\w+):\s+(.*)", line)
        if prefix is None:
            kept.append(line)
        elif prefix.group(1) == task:
            kept.append(prefix.group(2))
    return kept


def tasks(path):
    found = sections(path.read_text())
    options = {}
    names = found.get("tasks") or [None]
    out = []
    for task in names:
        for line in for_task(found.get("options", []), task):
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        engine = " ".join(for_task(found.get("engines", []), task))
        label = path.stem if task is None else f"{path.stem} {task}"
        if options.get("mode") == "prove":
            depth = "full, k-induction" if engine.startswith("smtbmc") else "full"
        else:
            depth = f"{options.get('depth', '20')} cycles"
        out.append((path, task, label, engine, depth))
    return out


def limit_cpu():
    resource.setrlimit(resource.RLIMIT_CPU, (TASK_CPU_LIMIT_S, TASK_CPU_LIMIT_S + 30))


def wait(process, limit):
    """Waits for the process; returns its processor time, or None past the limit."""
    deadline = time.monotonic() + limit
    while time.monotonic() < deadline:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return usage.ru_utime + usage.ru_stime
        time.sleep(1)
    return None


def run(build, job):
    path, task, label, engine, depth = job
    workdir = build / label.replace(" ", "_")
    command = ["sby", "-f", "-d", str(workdir), path.name] + ([task] if task else [])
    started = time.monotonic()
    cpu = 0.0
    try:
        with open(build / f"{workdir.name}.log", "w") as log:
            process = subprocess.Popen(command, cwd=FORMAL, stdout=log, stderr=subprocess.STDOUT,
                                       preexec_fn=limit_cpu, env=dict(os.environ, TMPDIR="/tmp"))
            cpu = wait(process, TASK_WALL_LIMIT_S)
            if cpu is None:
                # sby stops its solvers on an interrupt, they outlive a kill
                process.send_signal(signal.SIGINT)
                if wait(process, 30) is None:
                    process.kill()
                    process.wait()
                raise subprocess.TimeoutExpired(command, TASK_WALL_LIMIT_S)
        status = (workdir / "status").read_text().split()
        result = status[0] if status else "ERROR"
        # a solver stopped by the processor time limit leaves sby with an error
        if result != "PASS" and cpu >= TASK_CPU_LIMIT_S:
            result = "CPU LIMIT"
    except subprocess.TimeoutExpired:
        result = "TIMEOUT"
    except OSError:
        result = "ERROR"
    took = time.monotonic() - started
    design = workdir / "model" / "design_prep.il"
    asserts = design.read_text().count("cell $assert ") if design.is_file() else 0
    return label, asserts, engine, result, depth, took, cpu or 0.0


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    build = Path(sys.argv[1]).resolve()
    build.mkdir(parents=True, exist_ok=True)
    # the jobs with the most tasks are the largest proofs, so they start first
    found = {path: tasks(path) for path in FORMAL.glob("*.sby")}
    files = sorted(found, key=lambda path: (-len(found[path]), path.name))
    jobs = [job for path in files for job in found[path]]
    if not jobs:
        sys.exit("formal: no .sby file in formal/")
    workers = len(os.sched_getaffinity(0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        rows = list(pool.map(lambda job: run(build, job), jobs))

    header = ("proof", "asserts", "engine", "result", "depth", "time", "processor")
    table = [header] + [(label, str(asserts), engine, result, depth, f"{took:.0f} s", f"{cpu:.0f} s")
                        for label, asserts, engine, result, depth, took, cpu in rows]
    widths = [max(len(row[column]) for row in table) for column in range(len(header))]
    for row in table:
        print("formal: " + "  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    failed = [row[0] for row in rows if row[3] != "PASS"]
    if failed:
        print(f"formal: FAILED: {', '.join(failed)} (logs in {build})")
        sys.exit(1)


if __name__ == "__main__":
    main()
