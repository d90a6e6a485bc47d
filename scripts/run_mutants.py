#!/usr/bin/env python3
"""Runs the mutants of dv/mutants.tsv for the units named.

    scripts/run_mutants.py [--jobs N] [--sim NAME] [--baseline JUNIT] UNIT ..

Each mutant is applied to a copy of rtl/ in build/mutants/<id>/rtl (never in
place) and its test module (column "test", several parted by commas) runs on
one simulator (Verilator unless --sim names another), on the module's first
parameter set, through dv/runner.py with
RTL_DIR pointing at the copy. Before the mutants, each test runs once on the
unchanged RTL and must pass, unless the JUnit file of a run that had the
same cases (the coverage run) is given and shows them passed.

A mutant is killed when a test fails: a failed cocotb test, the testbench's
own watchdog, or an assertion of the design. A build error, a wall-clock
time-out, a missing results file, a line that is no longer in the RTL or an
empty test column is not a kill. A mutant whose tests ran and passed, and
that is listed in dv/mutant_waivers.tsv (id and reason, at most two rows), is
reported as waived. A survivor with an equivalence proof,
formal/mutants/<id>.eqy (eqy) or <id>.sby (SymbiYosys), is proved when the
proof passes with @GOLD@ and @GATE@ replaced by the unchanged repository
and the mutant copy. One listed
in dv/mutant_open.tsv still needs a test or a proof and is printed with its
reason, but it counts as a survivor. None of this excuses a mutant that
could not be run. The last line is "N killed, N survived, N waived, N proved";
the exit code is 1 if any mutant survived or anything could not run.
"""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
RTL_DIR = (REPO / os.environ.get("RTL_DIR", "rtl")).resolve()
ROOT = RTL_DIR.parent
TABLE = (REPO / os.environ.get("JTG_MUTANTS_TSV", "dv/mutants.tsv")).resolve()
WAIVERS = REPO / "dv" / "mutant_waivers.tsv"
OPEN = REPO / "dv" / "mutant_open.tsv"
PROOFS = REPO / "formal" / "mutants"
MAX_WAIVERS = 2
WORK = REPO / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
KILLS = ("failed", "sim_error")
# only tests listed in dv/known_failing.txt failed, as they do without a mutant
PASSES = ("passed", "known_failing")
RUN_LIMIT_S = 3600  # a whole pytest call: builds and all runs of one mutant
PROOF_LIMIT_S = 1800


def read_table():
    if not TABLE.is_file():
        sys.exit(f"run_mutants: no table {TABLE}")
    header, *rows = [line.split("\t") for line in TABLE.read_text().splitlines() if line]
    if header != COLUMNS:
        sys.exit(f"run_mutants: {TABLE} does not start with the columns {COLUMNS}")
    bad = [row[0] for row in rows if len(row) != len(COLUMNS)]
    if bad:
        sys.exit(f"run_mutants: rows without {len(COLUMNS)} columns: {' '.join(bad)}")
    return [dict(zip(COLUMNS, row)) for row in rows]


def read_reasons(path):
    if not path.is_file():
        return {}
    rows = [line.split("\t") for line in path.read_text().splitlines() if line.strip()]
    header, *rows = rows
    if header != ["id", "reason"] or any(len(row) != 2 or not row[1].strip() for row in rows):
        sys.exit(f"run_mutants: {path} needs the columns id and reason, a reason on every row")
    return dict(rows)


def read_waivers():
    waivers = read_reasons(WAIVERS)
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run_mutants: {WAIVERS} waives {len(waivers)} mutants, at most {MAX_WAIVERS} may be")
    return waivers


def tests_of(row):
    return row["test"].replace(",", " ").split()


def run_tests(tests, rtl, folder, sim):
    """Runs the test modules on the simulator sim; returns the outcomes of the cases."""
    sim_dir = folder / "sim"
    if sim_dir.exists():
        shutil.rmtree(sim_dir)
    # one compiler cache for every copy, since most of each model is unchanged
    env = dict(os.environ, RTL_DIR=str(rtl), JTG_SIMS=sim, JTG_TESTS=" ".join(tests),
               JTG_BUILD_DIR=str(sim_dir), JTG_FIRST_SET="1",
               CCACHE_DIR=os.environ.get("CCACHE_DIR", str(WORK / "ccache")))
    env.pop("JTG_COVERAGE", None)
    cmd = [sys.executable, "-m", "pytest", str(REPO / "dv" / "runner.py"), "-q", "--show-capture=no",
           "-p", "no:cacheprovider"]
    with open(folder / "pytest.log", "w") as log:
        try:
            subprocess.run(cmd, cwd=REPO, env=env, stdout=log, stderr=subprocess.STDOUT,
                           timeout=RUN_LIMIT_S)
        except subprocess.TimeoutExpired:
            return ["timeout"]
    outcomes = [json.loads(path.read_text())["outcome"] for path in sim_dir.rglob("status.json")]
    return outcomes or ["no_results"]


def apply(row, folder):
    """Copies rtl/ into folder and puts the fault in; returns an error or None."""
    rtl = folder / "rtl"
    if rtl.exists():
        shutil.rmtree(rtl)
    shutil.copytree(RTL_DIR, rtl)
    target = folder / row["file"]
    if not target.is_file():
        return f"{row['file']} is not in {RTL_DIR.name}/"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if number - 1 in hits:
        index = number - 1
    elif len(hits) == 1:
        index = hits[0]
    else:
        return f"the line {row['old']!r} is no longer at {row['file']}:{number} (found {len(hits)} times)"
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def passed_cases(junit, sim):
    """Test modules whose cases on the simulator sim in a JUnit file all passed."""
    import xml.etree.ElementTree as ET
    outcomes = {}
    for case in ET.parse(junit).getroot().iter("testcase"):
        found = re.search(rf"\[(?:\w+/)*(test_\w+)-{re.escape(sim)}-", case.get("name", ""))
        if found:
            skipped = case.find("skipped")
            # an expected failure is a case whose only failures are listed ones
            good = case.find("failure") is None and case.find("error") is None \
                and (skipped is None or skipped.get("type") == "pytest.xfail")
            outcomes[found.group(1)] = outcomes.get(found.group(1), True) and good
    return {test for test, good in outcomes.items() if good}


def prove(row, folder):
    """Runs the row's equivalence proof; returns (proved, detail) or None without one."""
    scripts = [PROOFS / f"{row['id']}.{kind}" for kind in ("eqy", "sby")]
    script = next((path for path in scripts if path.is_file()), None)
    if script is None:
        return None
    work = folder / "proof"
    work.mkdir(parents=True, exist_ok=True)
    text = script.read_text().replace("@GOLD@", str(ROOT)).replace("@GATE@", str(folder))
    (work / f"proof{script.suffix}").write_text(text)
    tool = "eqy" if script.suffix == ".eqy" else "sby"
    with open(work / "proof.log", "w") as log:
        try:
            result = subprocess.run([tool, "-f", f"proof{script.suffix}"], cwd=work,
                                    stdout=log, stderr=subprocess.STDOUT, timeout=PROOF_LIMIT_S,
                                    env=dict(os.environ, TMPDIR="/tmp"))
        except subprocess.TimeoutExpired:
            return False, f"{tool} timed out after {PROOF_LIMIT_S} s"
    # both tools end with this line, and only a pass counts
    done = re.findall(r"DONE \((\w+), rc=\d+\)", (work / "proof.log").read_text())
    name = script.relative_to(REPO)
    if result.returncode == 0 and done[-1:] == ["PASS"]:
        return True, f"proved equivalent by {name}"
    return False, f"{name} not proved ({done[-1] if done else 'no result'}, log {work / 'proof.log'})"


def weight(test):
    """(builds the whole top, time limit) of a test module, to start the long mutants first."""
    paths = list((REPO / "dv" / "tests").rglob(f"{test}.py"))
    if not paths:
        return (False, 0)
    text = paths[0].read_text()
    limit = re.search(r"^TIMEOUT_S\s*=\s*(\d+)", text, re.M)
    return (not re.search(r"^TOPLEVEL\s*=", text, re.M), int(limit.group(1)) if limit else 0)


def run_mutant(row, sim):
    """Returns killed, survived (its tests ran and passed) or error, and a detail."""
    folder = WORK / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    tests = tests_of(row)
    if not tests:
        return "error", "no test named in dv/mutants.tsv"
    error = apply(row, folder)
    if error:
        return "error", error
    outcomes = run_tests(tests, folder / "rtl", folder, sim)
    if any(outcome in KILLS for outcome in outcomes):
        return "killed", f"killed by {' '.join(tests)}"
    detail = f"{' '.join(tests)}: {', '.join(sorted(set(outcomes)))} (log {folder / 'pytest.log'})"
    if not all(outcome in PASSES for outcome in outcomes):
        return "error", detail
    proof = prove(row, folder)
    if proof is None:
        return "survived", detail
    return ("proved" if proof[0] else "survived"), f"{detail}; {proof[1]}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    # simulations run on one core each, so one mutant a core keeps them busy
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="mutants run at once (one a core)")
    parser.add_argument("--sim", default="verilator", help="simulator of the test runs")
    parser.add_argument("--baseline", type=Path,
                        help="JUnit file of a run of the same tests on that simulator")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    if not args.units:
        print("run_mutants: no unit named")
        print("0 killed, 0 survived, 0 waived, 0 proved")
        return 0
    rows = read_table()
    waivers = read_waivers()
    still_open = read_reasons(OPEN)
    failed = False
    chosen = []
    for unit in args.units:
        unit_rows = [row for row in rows if row["unit"] == unit]
        if not unit_rows:
            print(f"run_mutants: unit {unit} has no mutants in {TABLE}")
            failed = True
        chosen += unit_rows
    WORK.mkdir(parents=True, exist_ok=True)

    # the tests must pass on the RTL as it is
    def baseline(test):
        folder = WORK / "baseline" / test
        folder.mkdir(parents=True, exist_ok=True)
        return test, folder, run_tests([test], RTL_DIR, folder, args.sim)

    good_tests = set()
    tests = sorted({test for row in chosen for test in tests_of(row)})
    if args.baseline:
        if not args.baseline.is_file():
            print(f"run_mutants: no baseline results {args.baseline}")
            return 1
        good_tests = passed_cases(args.baseline, args.sim) & set(tests)
        tests = [test for test in tests if test not in good_tests]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, folder, outcomes in pool.map(baseline, tests):
            if outcomes and all(outcome in PASSES for outcome in outcomes):
                good_tests.add(test)
            else:
                print(f"run_mutants: {test} does not pass without a mutant "
                      f"({', '.join(sorted(set(outcomes)))}; log {folder / 'pytest.log'})")
                failed = True

    def one(row):
        tests = set(tests_of(row))
        if tests - good_tests:
            return row, "error", f"{' '.join(sorted(tests - good_tests))} fails without a mutant"
        return (row, *run_mutant(row, args.sim))

    # mutants whose tests build the whole top or run long start first
    ordered = sorted(chosen, key=lambda row: max(map(weight, tests_of(row)), default=(False, 0)),
                     reverse=True)
    killed = survived = waived = proved = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, status, detail in pool.map(one, ordered):
            if status == "killed":
                verdict = "killed"
                killed += 1
            elif status == "proved":
                verdict = "proved equivalent"
                proved += 1
            elif status == "survived" and row["id"] in waivers:
                verdict = f"waived ({waivers[row['id']]})"
                waived += 1
            elif status == "survived" and row["id"] in still_open:
                verdict = f"SURVIVED, open ({still_open[row['id']]})"
                survived += 1
            else:
                verdict = "SURVIVED"
                survived += 1
            print(f"mutant {row['id']} {row['file']}:{row['line']} [{row['kind']}] "
                  f"{row['old']!r} -> {row['new']!r}: {verdict}: {detail}", flush=True)
    print(f"{killed} killed, {survived} survived, {waived} waived, {proved} proved")
    return 1 if failed or survived else 0


if __name__ == "__main__":
    sys.exit(main())
