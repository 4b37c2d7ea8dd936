# ============================================================================
# test_top.py : builds sbr_top under Verilator and runs the top-level tests
# ============================================================================

import os
import resource
import sys
import threading
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from xml.etree import ElementTree
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

DV = Path(__file__).resolve().parent
ROOT = DV.parent
BUILD = ROOT / "build" / "dv"

# ----------------------------------------------------------------------------
# Builds and the tests each one runs
# ----------------------------------------------------------------------------

def read_builds(path):
    """Build name to its defines, from the table that the Makefile also reads."""
    rows = [line.split() for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    defines = rows[0][1:]
    return {row[0]: {name: int(value) for name, value in zip(defines, row[1:]) if value != "-"}
            for row in rows[1:]}


BUILDS = read_builds(DV / "builds.txt")
ALL_MODULES = sorted(path.stem for path in (DV / "tests_top").glob("test_*.py"))

# Every build carries every operation and type at a root and an inner node, the four
# commands, loss with retransmissions and copies, timeouts, and its widest group.
EVERY_BUILD = {
    "test_datapath": ["OpsTypesRoot", "OpsTypesInner"],
    "test_commands": ["ModifyUnderTraffic", "QuotaCut", "AbortBound"],
    "test_reliability": ["RandomLoss", "RetransmitCopy", "Timeouts",
                         "RetireWithParentOutstanding"],
    "test_children": None,
}

# Corner cases of the requirements, also run at both 1,024-bit builds
CORNER_CASES = {
    "test_datapath": ["SpecialValues", "SameSlotFull", "SameSlotShort"],
    "test_commands": ["QuotaCut"],
    "test_reliability": ["RetransmitCopy", "RetireWithParentOutstanding", "EccErrors"],
}

# The performance targets are measured at the default build only
FULL_ONLY = ("test_traffic", "test_review_latency", "test_header_lag")
PERFORMANCE = {
    "test_traffic": None,
    "test_review_latency": None,
    "test_header_lag": None,
    "test_datapath": ["SameSlotFull"],
}


def merge(*plans):
    """Union of test plans; None stands for every test of the module."""
    merged = {}
    for plan in plans:
        for module, tests in plan.items():
            if (module in merged and merged[module] is None) or tests is None:
                merged[module] = None
            else:
                merged[module] = sorted(set(merged.get(module, [])) | set(tests))
    return merged


# The small build runs every test except those of the performance targets
PLANS = {name: EVERY_BUILD for name in BUILDS}
PLANS["full"] = merge(EVERY_BUILD, CORNER_CASES, PERFORMANCE)
PLANS["small"] = {m: None for m in ALL_MODULES if m not in FULL_ONLY}
PLANS["middle"] = merge(EVERY_BUILD, CORNER_CASES)

MODULES = {name: [m for m in ALL_MODULES if m in PLANS[name]] for name in BUILDS}

# SBR_ONLY=build-module[,build-module] limits a run to those cases (mutant runs)
ONLY = [case for case in os.environ.get("SBR_ONLY", "").split(",") if case]
if ONLY:
    MODULES = {name: [m for m in modules if f"{name}-{m}" in ONLY]
               for name, modules in MODULES.items()}


def pattern(name, module):
    tests = PLANS[name][module]
    return None if tests is None else r"\.(%s)$" % "|".join(tests)


SEEDS = {"full": 1201, "small": 3407}


def seed(name):
    return SEEDS.get(name, zlib.crc32(name.encode()) % 10000)


# ----------------------------------------------------------------------------
# Parallel builds
# ----------------------------------------------------------------------------

# Memory set aside per build. One compile process of the full size peaks near 0.5 GB,
# and a build runs a few of them beside its simulator.
BUILD_MEMORY_GB = 2


def available_memory_gb():
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) // (1 << 20)
    except OSError:
        pass
    return BUILD_MEMORY_GB


def parallel_builds(campaigns):
    """Builds side by side and compile jobs per build, from the cores and the memory.

    A simulation runs on one thread, so every core can carry a build of its own while
    memory lasts. Cores left over become compile jobs within each build. SBR_CORES
    overrides the core count on a shared machine.
    """
    cores = int(os.environ.get("SBR_CORES", os.cpu_count() or 1))
    side_by_side = max(1, min(campaigns, cores, available_memory_gb() // BUILD_MEMORY_GB))
    return side_by_side, max(1, cores // side_by_side)


BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O3",
    "--output-split", "20000",
]

# The runner hands sys.path to the simulator as PYTHONPATH
for path in (str(DV / "tests_top"), str(DV)):
    if path not in sys.path:
        sys.path.insert(0, path)


def sources():
    listing = (ROOT / "rtl" / "sbr.f").read_text().split()
    files = [str(ROOT / name) for name in listing if not name.startswith("//")]
    return [str(ROOT / "rtl" / "sbr_lint.vlt")] + files


def build(name):
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="sbr_top",
        defines=BUILDS[name],
        includes=[str(ROOT / "rtl")],
        build_args=BUILD_ARGS,
        build_dir=str(BUILD / name),
        timescale=("1ns", "1ps"),
        log_file=str(BUILD / f"{name}_build.log"),
    )
    return runner


def run(runner, name, module):
    directory = BUILD / name
    defines = " ".join(f"{key}={value}" for key, value in BUILDS[name].items())
    test_dir = directory / "runs" / module
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    try:
        runner.test(
            hdl_toplevel="sbr_top",
            test_module=module,
            build_dir=str(directory),
            test_dir=str(test_dir),
            seed=seed(name),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed(name)}"],
            extra_env={
                "SBR_DEFINES": defines,
                "SBR_BUILD": name,
                "PYTHONWARNINGS": "ignore::DeprecationWarning",
            },
            timescale=("1ns", "1ps"),
            results_xml=str(results),
            log_file=str(test_dir / "sim.log"),
            test_filter=pattern(name, module),
        )
    except SystemExit:
        # Under pytest the runner exits on a failing test; the results file tells which
        pass
    total, failed = get_results(results)
    names, failures = case_names(results)
    wanted = PLANS[name][module]
    missing = sorted(set(wanted) - set(names)) if wanted is not None else []
    return total, failed, failures, missing


def case_names(results):
    tree = ElementTree.parse(results)
    cases = list(tree.iter("testcase"))
    failures = [case.get("name") for case in cases
                if case.find("failure") is not None or case.find("error") is not None]
    return [case.get("name") for case in cases], failures


def child_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def campaign(name, jobs):
    """Build once, then run every module of the build in turn, timing each step.

    The processor time of a step counts every child process that ended meanwhile, so it
    belongs to this build only when the build runs alone (SBR_ONLY).
    """
    outcome = {}
    lines = [f"cores\t{os.environ.get('SBR_CORES', os.cpu_count())}",
             f"compile jobs\t{jobs}", "step\twall s\tcpu s"]
    wall, cpu = time.monotonic(), child_seconds()
    try:
        runner = build(name)
    except Exception as error:
        return {module: error for module in MODULES[name]}
    lines.append(f"build\t{time.monotonic() - wall:.0f}\t{child_seconds() - cpu:.0f}")
    for module in MODULES[name]:
        wall, cpu = time.monotonic(), child_seconds()
        try:
            outcome[module] = run(runner, name, module)
        except Exception as error:
            outcome[module] = error
        lines.append(f"{module}\t{time.monotonic() - wall:.0f}\t{child_seconds() - cpu:.0f}")
    (BUILD / name / "times.tsv").write_text("\n".join(lines) + "\n")
    return outcome


_lock = threading.Lock()
_futures = {}


def result(name, module):
    with _lock:
        if not _futures:
            # Builds start in table order, so the longest campaigns head the table
            names = [build_name for build_name in BUILDS if MODULES[build_name]]
            side_by_side, jobs = parallel_builds(len(names))
            cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
            executor = ThreadPoolExecutor(max_workers=side_by_side)
            for build_name in names:
                _futures[build_name] = executor.submit(campaign, build_name, jobs)
    return _futures[name].result()[module]


CASES = [(name, module) for name in BUILDS for module in MODULES[name]]


@pytest.mark.parametrize("name, module", CASES, ids=[f"{n}-{m}" for n, m in CASES])
def test_top(name, module):
    outcome = result(name, module)
    log = BUILD / name / "runs" / module / "sim.log"
    if isinstance(outcome, Exception):
        raise AssertionError(f"{module} ({name} build) did not run: {outcome}; see {log}")
    total, failed, names, missing = outcome
    assert total > 0, f"{module} ran no test"
    assert not missing, f"{module} ({name} build) has no test {', '.join(missing)}"
    assert failed == 0, (f"{failed} of {total} tests failed in {module} ({name} build): "
                         f"{', '.join(names)}; see {log}")
