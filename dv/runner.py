"""Builds the design and runs the cocotb test modules, one pytest case each.

Every module dv/tests/**/test_*.py runs on each simulator (Verilator and the
team simulator) and on each of its parameter sets: one pytest case per
(module, simulator, parameter set). A module may set at its top level, as
literals (they are read without importing the module):

    PARAMETER_SETS = [dict(NUM_PORTS=2, FLOWS_PER_PORT=256, WINDOW=64)]
    TIMEOUT_S = 300                  # wall clock of one simulation run
    TOPLEVEL = "jtg_prim_harness"    # HDL top; jtg_top when not set
    SOURCES = ["rtl/jtg_fifo.sv", "dv/tests/unit/jtg_prim_harness.sv"]
    INCLUDES = ["rtl"]
    DEFINES = {"JTG_ASAP7_MACROS": 1}
    FOUR_STATE = True    # the team simulator runs four-state, from X
    LONG_SETS = [1]      # parameter sets (by index, never the first) of make test-long

The design is the file list rtl/jtg_top.f, with SOURCES after it; if SOURCES
names a file under rtl/, SOURCES is the whole list instead, in its order.
Include folders are those of the file list and INCLUDES. Paths are relative
to the repository root, and those under rtl/ are taken from RTL_DIR.
Verilator gets rtl/lint.vlt and any .vlt of SOURCES; the team simulator gets
no .vlt.

For jtg_top each parameter set must be one of the Makefile's CONFIGS; a
parameter left out takes its default configuration's value. Other tops take
the sets as given ([{}] when not set). The design is built once per
simulator, top, parameter set and sources, in build/sim/<simulator>/<set>/
(jtg_top from the file list) or build/sim/<simulator>/<top>-<set>-<hash>/,
with assertions on and a random initial state drawn from the fixed seed. A
case passes only if the results file exists, names at least one test and no
test failed, and the simulator exited 0; a build error or a time-out fails
it. A cocotb test listed in dv/known_failing.txt (module, test name and
reason a line, for the failing tests of the known issues) that fails gives
the outcome known_failing, which pytest reports as an expected failure; a
listed test that passes fails its case, so the list never goes stale. A
module written as module[set] lists the test for that parameter set only.
A simulator that exits with an error after every test passed (a design
assertion, where the simulator does not stop on it) counts as a failure of
those tests, so it is known_failing only when every test that ran is listed. The
simulation sees JTG_TWO_STATE=1 when the design runs in two states
(always on Verilator; on the team simulator unless FOUR_STATE). Each run
leaves status.json (outcome: passed, failed, timeout,
build_error, no_results, sim_error) for scripts/run_mutants.py.

Environment (make sets it; defaults in brackets):
  RTL_DIR        the rtl/ folder to build, maybe a copy [rtl]
  JTG_SIMS       simulators to run, by name [all]
  JTG_TESTS      test modules to run, by name or path under dv/tests [all]
  JTG_SEED       seed of cocotb and of the random initial state [1]
  JTG_BUILD_DIR  where builds and runs go [build/sim]
  JTG_TESTS_DIR  where test modules are found [dv/tests]
  JTG_COVERAGE   1: Verilator only, with line and user coverage
  JTG_COVERAGE_OPT  C++ optimization level of the coverage builds (-O1) [-Os]
  JTG_FIRST_SET  1: only the first parameter set of each module
  JTG_FIRST_SET_SIMS  simulators that run only the first parameter set []
  JTG_LONG       skip: leave out the LONG_SETS, only: run nothing else []
  JTG_SIM_TEAM   wrapper of the team simulator [tools/sim_team.sh]
  JTG_NETLIST    file list of a netlist of the top with its cell and macro
                 models: the team simulator alone runs it in four states,
                 from X, in place of the RTL []
  JTG_NETLIST_CONFIG  the netlist's configuration, which every case takes
  JTG_TIMEOUT_S  wall clock of each run, in place of the modules' TIMEOUT_S []
  JTG_PREBUILD   builds that `python3 dv/runner.py --prebuild` runs at once
  JTG_CONFIGS, JTG_PARAM_NAMES  configurations [asked of make]
  WAVES          1: record waves
"""

import ast
import dataclasses
import fcntl
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
ROOT = DV.parent
TOP = os.environ.get("JTG_TOP", "jtg_top")
DEFAULT_TIMEOUT_S = 300
MODULE_SETTINGS = ("PARAMETER_SETS", "TIMEOUT_S", "TOPLEVEL", "SOURCES", "INCLUDES", "DEFINES",
                   "FOUR_STATE", "LONG_SETS")


def repo_path(value, base=ROOT):
    path = Path(value)
    return path if path.is_absolute() else base / path


def nproc():
    return len(os.sched_getaffinity(0))


def make_variable(name):
    out = subprocess.run(
        ["make", "-s", "--no-print-directory", "-C", str(ROOT), f"print-{name}"],
        capture_output=True, text=True, check=True)
    return out.stdout.strip()


def env_or_make(env_name, make_name):
    value = os.environ.get(env_name)
    return value if value is not None else make_variable(make_name)


PARAM_NAMES = env_or_make("JTG_PARAM_NAMES", "PARAM_NAMES").split()
CONFIGS = env_or_make("JTG_CONFIGS", "CONFIGS").split()
RTL_DIR = repo_path(os.environ.get("RTL_DIR") or "rtl").resolve()
TESTS_DIR = repo_path(os.environ.get("JTG_TESTS_DIR") or "dv/tests").resolve()
BUILD_DIR = repo_path(os.environ.get("JTG_BUILD_DIR") or "build/sim").resolve()
SIM_TEAM = repo_path(os.environ.get("JTG_SIM_TEAM") or "tools/sim_team.sh")
SEED = int(os.environ.get("JTG_SEED") or 1)
COVERAGE = os.environ.get("JTG_COVERAGE") == "1"
FIRST_SET = os.environ.get("JTG_FIRST_SET") == "1"
FIRST_SET_SIMS = os.environ.get("JTG_FIRST_SET_SIMS", "").replace(",", " ").split()
# one pytest run, shared by its xdist workers
SESSION = os.environ.get("PYTEST_XDIST_TESTRUNUID") or f"pid{os.getpid()}-{time.time()}"
WAVES = os.environ.get("WAVES") == "1"
NETLIST = os.environ.get("JTG_NETLIST") or None
NETLIST_CONFIG = os.environ.get("JTG_NETLIST_CONFIG") or None
LONG = os.environ.get("JTG_LONG", "")
COVERAGE_OPT = os.environ.get("JTG_COVERAGE_OPT") or None


class FlowError(Exception):
    """A setting or input that makes the runs impossible."""


def config_params(name):
    values = name.split("_")
    if len(values) != len(PARAM_NAMES):
        raise FlowError(f"configuration {name!r} does not give {PARAM_NAMES}")
    return {key: int(value) for key, value in zip(PARAM_NAMES, values)}


def config_name(params):
    return "_".join(str(params[key]) for key in PARAM_NAMES)


def team_sim_name():
    if not SIM_TEAM.is_file():
        raise FlowError(f"the team simulator's wrapper {SIM_TEAM} is missing")
    out = subprocess.run([str(SIM_TEAM), "name"], capture_output=True, text=True)
    if out.returncode != 0 or not out.stdout.strip():
        raise FlowError(f"{SIM_TEAM} name failed: {out.stderr.strip()}")
    return out.stdout.strip()


# --- test modules -------------------------------------------------------------

def module_settings(path):
    """The literal values of MODULE_SETTINGS at the module's top level."""
    tree = ast.parse(path.read_text(), str(path))
    found = {}
    for node in tree.body:
        if isinstance(node, ast.Assign):
            targets, value = node.targets, node.value
        elif isinstance(node, ast.AnnAssign) and node.value is not None:
            targets, value = [node.target], node.value
        else:
            continue
        for target in targets:
            if isinstance(target, ast.Name) and target.id in MODULE_SETTINGS:
                try:
                    code = compile(ast.Expression(value), str(path), "eval")
                    found[target.id] = eval(code, {"__builtins__": {}, "dict": dict})
                except Exception as exc:
                    raise FlowError(
                        f"{path}:{node.lineno}: {target.id} must be a literal "
                        f"(dict(...) allowed): {exc}") from None
    return found


@dataclasses.dataclass(frozen=True)
class Case:
    module: str        # importable name
    path: Path
    sim: str
    top: str
    params: tuple      # ((name, value), ..)
    set_name: str
    sources: tuple     # SOURCES of the module, as written
    includes: tuple
    defines: tuple     # ((name, value), ..)
    timeout_s: float
    four_state: bool

    @property
    def id(self):
        rel = self.path.relative_to(TESTS_DIR).with_suffix("").as_posix()
        return f"{rel}-{self.sim}-{self.set_name}"


def parameter_sets(path, top, given):
    if given is not None and (not isinstance(given, (list, tuple)) or not given):
        raise FlowError(f"{path}: PARAMETER_SETS must be a list of at least one dict")
    if top != TOP:
        sets = given if given is not None else [{}]
        out = []
        for params in sets:
            if not isinstance(params, dict):
                raise FlowError(f"{path}: each parameter set must be a dict")
            name = "_".join(f"{k}{v}" for k, v in sorted(params.items())) or "default"
            out.append((dict(params), name))
        return out
    sets = given if given is not None else [config_params(CONFIGS[0])]
    out = []
    for params in sets:
        if not isinstance(params, dict) or not set(params) <= set(PARAM_NAMES):
            raise FlowError(f"{path}: a parameter set of {TOP} is a dict of {PARAM_NAMES}: {params!r}")
        full = {**config_params(CONFIGS[0]), **params}
        name = config_name(full)
        if name not in CONFIGS:
            raise FlowError(
                f"{path}: parameter set {name} ({'_'.join(PARAM_NAMES)}) is not one of the "
                f"Makefile's CONFIGS: {' '.join(CONFIGS)}")
        out.append((full, name))
    return out


def long_sets(path, settings, count):
    given = settings.get("LONG_SETS", [])
    # the first set always stays, so every module keeps a case in the short runs
    if (not isinstance(given, (list, tuple))
            or any(not isinstance(i, int) or not 0 < i < count for i in given)):
        raise FlowError(f"{path}: LONG_SETS lists indices of PARAMETER_SETS other than 0")
    return set(given)


def discover():
    if LONG not in ("", "skip", "only"):
        raise FlowError(f"JTG_LONG is skip, only or empty, not {LONG!r}")
    if not TESTS_DIR.is_dir():
        raise FlowError(f"no test folder {TESTS_DIR}")
    paths = sorted(TESTS_DIR.rglob("test_*.py"))
    names = {}
    for path in paths:
        if path.stem in names:
            raise FlowError(f"two test modules named {path.stem}: {names[path.stem]} and {path}")
        names[path.stem] = path
    wanted = os.environ.get("JTG_TESTS", "").replace(",", " ").split()
    if wanted:
        chosen = []
        for want in wanted:
            want = want.removesuffix(".py")
            hits = [p for p in paths
                    if want in (p.stem, p.relative_to(TESTS_DIR).with_suffix("").as_posix())]
            if not hits:
                raise FlowError(f"JTG_TESTS names {want!r}, which is no test module in {TESTS_DIR}")
            chosen += [p for p in hits if p not in chosen]
        paths = chosen
    sims = ["verilator"] if COVERAGE else ["verilator", team_sim_name()]
    if NETLIST:
        if COVERAGE or not NETLIST_CONFIG:
            raise FlowError("JTG_NETLIST needs JTG_NETLIST_CONFIG and no coverage")
        sims = sims[1:]
    wanted_sims = os.environ.get("JTG_SIMS", "").replace(",", " ").split()
    for sim in wanted_sims:
        if sim not in sims:
            raise FlowError(f"JTG_SIMS names {sim!r}; the simulators are {sims}")
    if wanted_sims:
        sims = [sim for sim in sims if sim in wanted_sims]
    cases = []
    for path in paths:
        settings = module_settings(path)
        top = settings.get("TOPLEVEL", TOP)
        sources = tuple(settings.get("SOURCES", ()))
        includes = tuple(settings.get("INCLUDES", ()))
        defines = settings.get("DEFINES", {})
        if not isinstance(defines, dict):
            raise FlowError(f"{path}: DEFINES must be a dict")
        timeout_s = float(os.environ.get("JTG_TIMEOUT_S") or settings.get("TIMEOUT_S", DEFAULT_TIMEOUT_S))
        sets = parameter_sets(path, top, settings.get("PARAMETER_SETS"))
        long = long_sets(path, settings, len(sets))
        # a netlist is one configuration of the top
        if NETLIST:
            if top != TOP:
                continue
            sets = [(config_params(NETLIST_CONFIG), NETLIST_CONFIG)]
            long = set()
        if FIRST_SET:
            sets = sets[:1]
        for number, (params, set_name) in enumerate(sets):
            if (LONG == "skip" and number in long) or (LONG == "only" and number not in long):
                continue
            for sim in sims:
                if number and sim in FIRST_SET_SIMS:
                    continue
                cases.append(Case(path.stem, path, sim, top, tuple(sorted(params.items())),
                                  set_name, sources, includes, tuple(sorted(defines.items())),
                                  timeout_s, bool(settings.get("FOUR_STATE", False)) or bool(NETLIST)))
    if not cases:
        raise FlowError(f"no case to run in {TESTS_DIR}" + (" (JTG_LONG=only)" if LONG else ""))
    return cases


# --- sources and builds -------------------------------------------------------

def read_filelist():
    """Sources and include folders of rtl/<top>.f, relative to RTL_DIR's parent."""
    flist = repo_path(NETLIST) if NETLIST else RTL_DIR / f"{TOP}.f"
    if not flist.is_file():
        raise FlowError(f"no file list {flist}")
    base = flist.parent if NETLIST else RTL_DIR.parent
    sources, incdirs = [], []
    for number, line in enumerate(flist.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            incdirs += [base / d for d in line[len("+incdir+"):].split("+") if d]
        elif line.startswith(("+", "-", "//", "#")):
            raise FlowError(f"{flist}:{number}: only +incdir+ and one path a line: {line}")
        else:
            sources.append(base / line)
    for path in sources + incdirs:
        if not path.exists():
            raise FlowError(f"{flist}: {path} does not exist")
    return sources, incdirs


def design_path(value):
    """A path of a test module: under rtl/ from RTL_DIR, else from the repository."""
    parts = Path(value).parts
    if parts and parts[0] == "rtl":
        return RTL_DIR.joinpath(*parts[1:])
    return repo_path(value)


def case_sources(case):
    """(sources, include folders, control files) of the case's design."""
    listed, incdirs = read_filelist()
    extra = [design_path(s) for s in case.sources]
    if any(Path(s).parts[:1] == ("rtl",) for s in case.sources):
        paths = extra
    else:
        paths = listed + [p for p in extra if p not in listed]
    incdirs += [d for d in map(design_path, case.includes) if d not in incdirs]
    for path in paths + incdirs:
        if not path.exists():
            raise FlowError(f"{case.path.name}: {path} does not exist")
    sources = [p for p in paths if p.suffix != ".vlt"]
    controls = [RTL_DIR / "lint.vlt"] + [p for p in paths if p.suffix == ".vlt"]
    return sources, incdirs, controls


def build_dir(case):
    sim = f"{case.sim}-coverage" if COVERAGE else case.sim
    if NETLIST:
        return BUILD_DIR / sim / f"netlist-{case.set_name}"
    if case.top == TOP and not (case.sources or case.defines):
        return BUILD_DIR / sim / case.set_name
    key = hashlib.sha256(repr((case.sources, case.includes, case.defines)).encode()).hexdigest()
    return BUILD_DIR / sim / f"{case.top}-{case.set_name}-{key[:8]}"


def digest(parts, files):
    sha = hashlib.sha256()
    for part in parts:
        sha.update(repr(part).encode())
    for path in files:
        sha.update(str(path).encode())
        sha.update(Path(path).read_bytes())
    return sha.hexdigest()


def verilator_build_args():
    # C++ at Verilator's own optimisation levels (-Os for the model's fast
    # path) unless a coverage level is given; never -march=native, the
    # binaries stay portable
    args = ["--assert", "--x-assign", "unique", "--x-initial", "unique",
            "--verilate-jobs", str(nproc())]
    if COVERAGE:
        args += ["--coverage-line", "--coverage-user"]
    return args


def verilator_runner():
    from cocotb_tools import runner as cocotb_runner

    if not (COVERAGE and COVERAGE_OPT):
        return cocotb_runner.Verilator()

    class LeveledVerilator(cocotb_runner.Verilator):
        # The level goes to make as OPT_FAST, the fast files' own variable:
        # given in CFLAGS it would reach the large slow files as well, which
        # build fastest unoptimized. The make call is the second command of
        # cocotb 2.1.0's build.
        def _build_command(self):
            commands = super()._build_command()
            if commands[1][:1] != ["make"]:
                raise FlowError(f"cocotb's Verilator build changed: {commands[1][:1]} is not make")
            commands[1].append(f"OPT_FAST={COVERAGE_OPT}")
            return commands

    return LeveledVerilator()


_BUILT = {}  # build folder -> None (built) or the error text


def build(case):
    """Builds the case's design once; later cases of the same build reuse it."""
    bdir = build_dir(case)
    if bdir in _BUILT:
        if _BUILT[bdir] is not None:
            raise FlowError(f"the build in {bdir} failed before: {_BUILT[bdir]}")
        return bdir
    bdir.mkdir(parents=True, exist_ok=True)
    failed = bdir / "build.failed"
    with open(bdir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        # another worker of this pytest run failed this build already
        if failed.is_file() and failed.read_text().split("\n", 1)[0] == SESSION:
            _BUILT[bdir] = failed.read_text().split("\n", 2)[1]
            raise FlowError(f"the build in {bdir} failed before: {_BUILT[bdir]}")
        failed.unlink(missing_ok=True)
        try:
            _build_locked(case, bdir)
        except Exception as exc:
            _BUILT[bdir] = str(exc).splitlines()[0] if str(exc) else type(exc).__name__
            failed.write_text(f"{SESSION}\n{_BUILT[bdir]}\n{exc}\n")
            raise
    _BUILT[bdir] = None
    return bdir


def _build_locked(case, bdir):
    sources, incdirs, controls = case_sources(case)
    includes = sorted(p for d in incdirs for p in d.iterdir() if p.suffix in (".svh", ".vh"))
    params = dict(case.params)
    defines = dict(case.defines)
    team = case.sim != "verilator"
    tool_files = [SIM_TEAM] if team else controls
    key = digest([case.sim, case.top, params, defines, COVERAGE, WAVES, verilator_build_args(),
                  COVERAGE and COVERAGE_OPT,
                  [str(d) for d in incdirs]],
                 sources + includes + tool_files)
    stamp = bdir / "build.stamp"
    if stamp.is_file() and stamp.read_text() == key:
        return
    stamp.unlink(missing_ok=True)
    flist = bdir / "files.f"
    flist.write_text("".join(f"+incdir+{d}\n" for d in incdirs)
                     + "".join(f"{s}\n" for s in sources))
    log = bdir / "build.log"
    started = time.monotonic()
    if team:
        with open(log, "w") as out:
            result = subprocess.run(
                [str(SIM_TEAM), "build", str(bdir), str(flist), case.top] + team_words(case),
                cwd=bdir, stdout=out, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            raise FlowError(f"build failed (exit {result.returncode}), log {log}:\n{tail(log)}")
    else:
        from cocotb_tools import runner as cocotb_runner
        if not controls[0].is_file():
            raise FlowError(f"no lint waivers {controls[0]}")
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = nproc()
        if shutil.which("ccache"):
            os.environ.setdefault("OBJCACHE", "ccache")
            os.environ.setdefault("CCACHE_DIR", str(BUILD_DIR / "ccache"))
        try:
            verilator_runner().build(
                sources=[cocotb_runner.VerilatorControlFile(c) for c in controls] + sources,
                includes=incdirs, parameters=params, defines=defines,
                build_args=verilator_build_args(),
                hdl_toplevel=case.top, build_dir=bdir, always=True, waves=WAVES,
                timescale=("1ns", "1ps"), log_file=log)
        except Exception as exc:
            raise FlowError(f"build failed ({exc}), log {log}:\n{tail(log)}") from None
    print(f"built {bdir.relative_to(ROOT) if bdir.is_relative_to(ROOT) else bdir} "
          f"in {time.monotonic() - started:.0f} s")
    stamp.write_text(key)


# --- runs -----------------------------------------------------------------

def tail(path, lines=40):
    try:
        text = Path(path).read_text(errors="replace").splitlines()
    except OSError:
        return f"({path} missing)"
    return "\n".join(text[-lines:])


def read_results(path):
    """(names of the tests that ran, names of those that failed), or raises FlowError."""
    if not path.is_file():
        raise FlowError(f"no results file {path}")
    try:
        root = ET.parse(path).getroot()
    except ET.ParseError as exc:
        raise FlowError(f"results file {path} unreadable: {exc}") from None
    ran, failed = [], []
    for testcase in root.iter("testcase"):
        ran.append(testcase.get("name"))
        if testcase.find("failure") is not None or testcase.find("error") is not None:
            failed.append(testcase.get("name"))
    return ran, failed


def team_words(case):
    if NETLIST:
        return []
    return ([f"-G{k}={v}" for k, v in case.params]
            + [f"-D{k}={v}" for k, v in case.defines])


def python_path(case):
    dirs = [str(case.path.parent), str(TESTS_DIR), str(DV), str(ROOT)]
    return dirs + [p for p in sys.path if p and p not in dirs]


def run_verilator(case, bdir, tdir, results, log):
    from cocotb_tools import runner as cocotb_runner

    class TimedVerilator(cocotb_runner.Verilator):
        def _get_sim_cmd_prefix(self):
            return ["timeout", "-k", "10", str(case.timeout_s)] + super()._get_sim_cmd_prefix()

    plusargs = [f"+verilator+seed+{SEED}", "+verilator+rand+reset+2"]
    if COVERAGE:
        plusargs.append(f"+verilator+coverage+file+{tdir / 'coverage.dat'}")
    saved_path = list(sys.path)
    sys.path[:] = python_path(case)
    os.environ["JTG_TWO_STATE"] = "1"
    try:
        TimedVerilator().test(
            test_module=case.module, hdl_toplevel=case.top, hdl_toplevel_lang="verilog",
            build_dir=bdir, test_dir=tdir, results_xml=str(results), seed=SEED,
            plusargs=plusargs, waves=WAVES, timescale=("1ns", "1ps"), log_file=log)
        return 0
    except RuntimeError as exc:  # the simulator's exit code was not 0
        found = re.search(r"return code: (-?\d+)", str(exc))
        return int(found.group(1)) if found else 1
    except SystemExit as exc:    # cocotb's own check of the results under pytest
        return exc.code if isinstance(exc.code, int) and exc.code else 0
    finally:
        sys.path[:] = saved_path


def run_team(case, bdir, tdir, results, log):
    import find_libpython
    from cocotb_tools import config as cocotb_config

    libpython = find_libpython.find_libpython()
    if libpython is None:
        raise FlowError("libpython not found")
    env = dict(os.environ,
               COCOTB_TEST_MODULES=case.module, COCOTB_TOPLEVEL=case.top,
               TOPLEVEL_LANG="verilog", COCOTB_RESULTS_FILE=str(results),
               COCOTB_RANDOM_SEED=str(SEED), PYGPI_PYTHON_BIN=sys.executable,
               JTG_TWO_STATE="0" if case.four_state else "1",
               GPI_USERS=f"{libpython};{cocotb_config.pygpi_entry_point()}",
               PYTHONPATH=os.pathsep.join(python_path(case)))
    cmd = [str(SIM_TEAM), "run", str(bdir), str(bdir / "files.f"), case.top, str(SEED)]
    cmd += team_words(case)
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=tdir, env=env, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=case.timeout_s)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return 124


def known_failing():
    """{module name or module[set]: {cocotb test name}} of dv/known_failing.txt."""
    listed = {}
    path = DV / "known_failing.txt"
    if not path.is_file():
        return listed
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split(None, 2)
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 3:
            raise FlowError(f"{path}:{number}: want module, test name and reason")
        listed.setdefault(words[0], set()).add(words[1])
    return listed


def run_case(case):
    """Runs one case; returns (outcome, detail, log)."""
    bdir = build_dir(case)
    tdir = bdir / "run" / case.module
    log = tdir / "sim.log"
    status = tdir / "status.json"
    if tdir.exists():
        shutil.rmtree(tdir)
    tdir.mkdir(parents=True)

    def finish(outcome, detail):
        status.write_text(json.dumps({"case": case.id, "outcome": outcome, "detail": detail}) + "\n")
        return outcome, detail, log

    try:
        build(case)
    except FlowError as exc:
        return finish("build_error", str(exc))
    results = tdir / "results.xml"
    run = run_team if case.sim != "verilator" else run_verilator
    started = time.monotonic()
    code = run(case, bdir, tdir, results, log)
    elapsed = time.monotonic() - started
    if code in (124, 137) or elapsed >= case.timeout_s:
        return finish("timeout", f"no end within {case.timeout_s:.0f} s wall clock")
    try:
        names, failed = read_results(results)
    except FlowError as exc:
        return finish("no_results", f"{exc} (simulator exit {code})")
    tests, ran = len(names), set(names)
    if tests == 0:
        return finish("no_results", f"{results} names no test (simulator exit {code})")
    module = case.module.rsplit(".", 1)[-1]
    entries = known_failing()
    listed = entries.get(module, set()) | entries.get(f"{module}[{case.set_name}]", set())
    unknown = [name for name in failed if name not in listed]
    if unknown:
        return finish("failed", f"{len(unknown)} of {tests} failed: {', '.join(unknown)}")
    if code != 0 and not failed:
        if ran and ran <= listed:
            return finish("known_failing", f"all {tests} passed as listed but the simulator exited {code}")
        return finish("sim_error", f"all {tests} passed but the simulator exited {code}")
    fixed = sorted((listed & ran) - set(failed))
    if fixed:
        return finish("failed", f"listed in dv/known_failing.txt but passed: {', '.join(fixed)}")
    if failed:
        return finish("known_failing", f"{len(failed)} of {tests} failed as listed: {', '.join(failed)}")
    return finish("passed", f"{tests} passed in {elapsed:.0f} s")


# --- order of the work ------------------------------------------------------

def design_weight(case):
    """Rough size of a case's design: the product of the top's parameters."""
    if case.top != TOP:
        return 0
    weight = 1
    for _, value in case.params:
        weight *= value
    return weight


def build_order(cases):
    """One case for each build, the largest designs first."""
    firsts, runs = {}, {}
    for case in cases:
        bdir = build_dir(case)
        firsts.setdefault(bdir, case)
        runs[bdir] = runs.get(bdir, 0) + case.timeout_s
    return sorted(firsts.values(),
                  key=lambda case: (-design_weight(case), -runs[build_dir(case)]))


def run_order(cases, workers):
    """Unit cases, then top-level ones, each longest first by their time limits.

    The unit designs are small and build in the workers, while the top-level
    builds run beside them (--prebuild). Each worker is handed two cases at the
    start and runs the second only after the first, so the longest cases are
    paired with the shortest ones.
    """
    ranked = sorted(cases, key=lambda case: (design_weight(case) > 0, -case.timeout_s,
                                             -design_weight(case)))
    if workers < 2 or len(ranked) < 2 * workers:
        return ranked
    heads = ranked[:workers]
    tails = ranked[::-1][:workers]
    paired = [case for pair in zip(heads, tails) for case in pair]
    return paired + ranked[workers:-workers]


def prebuild(jobs):
    """Builds every design of the cases, the largest first, JOBS at a time.

    It runs beside a pytest run of the same cases, whose workers then find the
    builds made, or wait on the build lock. A build that fails here is built
    again by the case that needs it, which reports the error.
    """
    from concurrent.futures import ThreadPoolExecutor

    def one(case):
        try:
            build(case)
            return None
        except FlowError as exc:
            return f"{build_dir(case)}: {str(exc).splitlines()[0]}"

    with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for error in pool.map(one, build_order(discover())):
            if error:
                print(f"prebuild: {error}", flush=True)


# --- pytest -------------------------------------------------------------------

def pytest_generate_tests(metafunc):
    if "case" in metafunc.fixturenames:
        try:
            cases = discover()
        except FlowError as exc:
            raise pytest.UsageError(f"dv/runner.py: {exc}") from None
        workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT") or 1)
        # under pytest-xdist the cases of one build go to one worker (--dist loadgroup)
        params = [pytest.param(case, id=case.id,
                               marks=pytest.mark.xdist_group(build_dir(case).relative_to(BUILD_DIR).as_posix()))
                  for case in run_order(cases, workers)]
        metafunc.parametrize("case", params)


def test_cocotb(case):
    outcome, detail, log = run_case(case)
    if outcome == "known_failing":
        pytest.xfail(f"{case.id}: {detail}")
    if outcome != "passed":
        pytest.fail(f"{case.id}: {outcome}: {detail}\nlog {log}:\n{tail(log)}", pytrace=False)


if __name__ == "__main__":
    if len(sys.argv) != 2 or sys.argv[1] != "--prebuild":
        sys.exit("usage: runner.py --prebuild (builds JTG_PREBUILD at a time)")
    try:
        prebuild(int(os.environ.get("JTG_PREBUILD") or 1))
    except FlowError as exc:
        sys.exit(f"runner.py: {exc}")
