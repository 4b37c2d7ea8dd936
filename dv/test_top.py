# ============================================================================
# test_top.py : builds sbr_top under Verilator and runs the top-level tests
# ============================================================================

import os
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from xml.etree import ElementTree
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

DV = Path(__file__).resolve().parent
ROOT = DV.parent
BUILD = ROOT / "build" / "dv"

# Two compile jobs at most; the two builds and their tests run side by side
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

BUILDS = {
    "full": {},
    "small": {
        "SBR_STREAM_BITS": 512,
        "SBR_SLOTS": 64,
        "SBR_GROUPS": 16,
        "SBR_MAX_CHILDREN": 4,
    },
}

# The full build carries the performance targets and the 1,024-bit datapath; every other
# module runs on the small build, where the initialization sweep is short.
FULL_ONLY = ["test_traffic", "test_review_latency", "test_header_lag"]
ALL_MODULES = sorted(path.stem for path in (DV / "tests_top").glob("test_*.py"))
MODULES = {
    "full": [m for m in FULL_ONLY if m in ALL_MODULES] + ["test_datapath"],
    "small": [m for m in ALL_MODULES if m not in FULL_ONLY],
}

# SBR_ONLY=build-module[,build-module] limits a run to those cases (mutant runs)
ONLY = [case for case in os.environ.get("SBR_ONLY", "").split(",") if case]
if ONLY:
    MODULES = {name: [m for m in modules if f"{name}-{m}" in ONLY]
               for name, modules in MODULES.items()}

# Tests of a module that a build runs, as a regular expression; None runs them all
FILTERS = {("full", "test_datapath"): "OpsTypesRoot|SameSlotFull"}

SEEDS = {"full": 1201, "small": 3407}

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
            seed=SEEDS[name],
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEEDS[name]}"],
            extra_env={
                "SBR_DEFINES": defines,
                "SBR_BUILD": name,
                "PYTHONWARNINGS": "ignore::DeprecationWarning",
            },
            timescale=("1ns", "1ps"),
            results_xml=str(results),
            log_file=str(test_dir / "sim.log"),
            test_filter=FILTERS.get((name, module)),
        )
    except SystemExit:
        # Under pytest the runner exits on a failing test; the results file tells which
        pass
    total, failed = get_results(results)
    return total, failed, failed_names(results)


def failed_names(results):
    tree = ElementTree.parse(results)
    return [case.get("name") for case in tree.iter("testcase")
            if case.find("failure") is not None or case.find("error") is not None]


def campaign(name):
    """Build once, then run every module of the build in turn."""
    outcome = {}
    try:
        runner = build(name)
    except Exception as error:
        return {module: error for module in MODULES[name]}
    for module in MODULES[name]:
        try:
            outcome[module] = run(runner, name, module)
        except Exception as error:
            outcome[module] = error
    return outcome


_lock = threading.Lock()
_futures = {}
_executor = ThreadPoolExecutor(max_workers=len(BUILDS))


def result(name, module):
    with _lock:
        if not _futures:
            for build_name in BUILDS:
                if MODULES[build_name]:
                    _futures[build_name] = _executor.submit(campaign, build_name)
    return _futures[name].result()[module]


CASES = [(name, module) for name in BUILDS for module in MODULES[name]]


@pytest.mark.parametrize("name, module", CASES, ids=[f"{n}-{m}" for n, m in CASES])
def test_top(name, module):
    outcome = result(name, module)
    log = BUILD / name / "runs" / module / "sim.log"
    if isinstance(outcome, Exception):
        raise AssertionError(f"{module} ({name} build) did not run: {outcome}; see {log}")
    total, failed, names = outcome
    assert total > 0, f"{module} ran no test"
    assert failed == 0, (f"{failed} of {total} tests failed in {module} ({name} build): "
                         f"{', '.join(names)}; see {log}")
