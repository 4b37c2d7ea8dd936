# ============================================================================
# test_top.py : builds sbr_top under Verilator and runs the top-level tests
# ============================================================================

import heapq
import itertools
import os
import sys
import threading
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from contextlib import contextmanager
from xml.etree import ElementTree
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

DV = Path(__file__).resolve().parent
ROOT = DV.parent

# SBR_COVERAGE=1 builds with line, branch and cover-point coverage into its own folder, so
# an instrumented build never replaces the plain one
COVERAGE = os.environ.get("SBR_COVERAGE", "") not in ("", "0")
BUILD = ROOT / "build" / ("cov" if COVERAGE else "dv")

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
    "test_reliability": ["RetransmitCopy", "RetireWithParentOutstanding", "EccErrors",
                         "UncorrectableBurst"],
    "test_schedule": None,
}

# The performance targets are measured at the default build only
FULL_ONLY = ("test_traffic", "test_review_latency", "test_header_lag")
PERFORMANCE = {
    "test_traffic": None,
    "test_review_latency": None,
    "test_header_lag": None,
    "test_datapath": ["SameSlotFull"],
}

# The latency figures, the FP8 rate and the child-order rates are also reported at the
# 512-bit width, where the targets do not apply
NARROW_LATENCY = {
    "test_traffic": ["IsolatedLatency", "FullRateFp8", "ChildOrderRate", "ReverseOrderRate",
                     "RandomOrderRate"],
    "test_review_latency": ["LastChildLatency", "ReplayRunLatency"],
}

# FP8 inputs in full at the default build; the small build runs every module anyway
FP8 = {
    "test_fp8": None,
}

# Child-order mode at the default build: its own module in full, the traffic variants
# and the review cases
CHILD_ORDER = {
    "test_child_order": None,
    "test_traffic": ["ChildOrderRate", "ReverseOrderRate", "RandomOrderRate"],
    "test_review": ["ReverseFoldBurst", "ReplaySlippedTakes", "FoldProvesReceipt",
                    "ParkedEntriesReleased", "ReplaysCutShort"],
}

# Ops of one group in consecutive issue slots, also at the default build
MEETINGS = {
    "test_commands": ["HeaderBehindCreate", "AllocationsBackToBack", "RetransmitBackToBack",
                      "CreateBehindClearWalk", "HeaderBehindModify"],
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


# Cases of two streams, which need a two-stream build. The rate, churn, header-lag and
# replay-latency cases size their groups and quotas for the default build, as their
# one-stream versions do, so the small two-stream build runs the others.
TWO_STREAMS_ONLY = ("test_streams",)
TWO_STREAMS = {"test_streams": None}
TWO_STREAMS_SMALL = {
    "test_streams": ["BurstLatency", "AbortTwoStreams", "SameCycle", "HeldEgress",
                     "PausedStaleSlot", "GenerationWrapPause", "IngressEnablePerStream",
                     "ResetMidPacket"],
}

# Resets of a few cycles in mid-accumulation, also at the default build
SHORT_RESETS = {
    "test_reset": ["ShortResets"],
}

# The small builds run every test except those of the performance targets
PLANS = {name: EVERY_BUILD for name in BUILDS}
PLANS["full"] = merge(EVERY_BUILD, CORNER_CASES, PERFORMANCE, FP8, CHILD_ORDER, MEETINGS,
                      SHORT_RESETS)
PLANS["small"] = {m: None for m in ALL_MODULES
                  if m not in FULL_ONLY and m not in TWO_STREAMS_ONLY}
PLANS["dual"] = merge(EVERY_BUILD, CORNER_CASES, PERFORMANCE, TWO_STREAMS)
PLANS["dual_small"] = merge({m: None for m in ALL_MODULES
                             if m not in FULL_ONLY and m not in TWO_STREAMS_ONLY},
                            TWO_STREAMS_SMALL)
PLANS["middle"] = merge(EVERY_BUILD, CORNER_CASES)
PLANS["narrow"] = merge(EVERY_BUILD, NARROW_LATENCY)

# Long cases run in simulations of their own, side by side with the rest of their module.
# Each group below is one simulation wherever a build's plan holds its cases, and the
# module's other cases stay together in one simulation. The groups start in this order,
# ahead of the whole modules, because each takes several minutes at the default build.
SPLITS = [
    ("test_traffic",     ["FullRate"]),
    ("test_fp8",         ["RandomFraming"]),
    ("test_traffic",     ["FullRateFp8"]),
    ("test_child_order", ["IntMinMax", "Duplicates", "NoSlot"]),
    ("test_child_order", ["FpOrdersRoot", "FpOrdersInner"]),
    ("test_fp8",         ["OpsFormatsRoot", "OpsFormatsInner", "Lengths"]),
    ("test_traffic",     ["ChildOrderRate"]),
    ("test_traffic",     ["ReverseOrderRate"]),
    ("test_traffic",     ["RandomOrderRate"]),
    ("test_traffic",     ["LastChildrenBurst"]),
    ("test_commands",    ["ExpiryBehindCompletion"]),
    ("test_streams",     ["FullRate"]),
    ("test_streams",     ["Fp8Rate"]),
    ("test_streams",     ["ReverseOrderRate"]),
    ("test_streams",     ["Churn"]),
    ("test_streams",     ["BurstLatency", "PausedStaleSlot"]),
    ("test_streams",     ["LagTwoStreams", "LagAloneTwoStreams", "LagReplaysTwoStreams",
                          "ReplayLatency"]),
]


class Run:
    """One simulation: a build, a module and the cases it runs.

    cases is None for every case of the module but those in excluded. A split group is
    named after its cases, and the rest of the module after the module.
    """

    def __init__(self, name, module, cases, excluded=(), group=False):
        self.name = name
        self.module = module
        self.cases = cases
        self.excluded = sorted(excluded)
        self.label = f"{module}-{'-'.join(cases)}" if group else module

    @property
    def id(self):
        return f"{self.name}-{self.label}"

    @property
    def directory(self):
        return BUILD / self.name / "runs" / self.label

    def pattern(self):
        if self.cases is not None:
            return r"\.(%s)$" % "|".join(self.cases)
        if self.excluded:
            return r"^(?!.*\.(%s)$)" % "|".join(self.excluded)
        return None


def module_runs(name, module):
    """The simulations of one module on one build: each split group, then the rest."""
    wanted = PLANS[name][module]
    groups = []
    for split_module, group in SPLITS:
        cases = [case for case in group if wanted is None or case in wanted]
        if split_module == module and cases:
            groups.append(cases)
    split = {case for group in groups for case in group}
    if wanted is None:
        rest = [Run(name, module, None, split)]
    else:
        cases = [case for case in wanted if case not in split]
        rest = [Run(name, module, cases, split)] if cases else []
    return rest + [Run(name, module, group, group=True) for group in groups]


MODULES = {name: [m for m in ALL_MODULES if m in PLANS[name]] for name in BUILDS}
RUNS = {name: [run for module in MODULES[name] for run in module_runs(name, module)]
        for name in BUILDS}

# SBR_ONLY=build-module[,build-module] limits a run to those modules, and
# build-module-Case to one split simulation
ONLY = [case for case in os.environ.get("SBR_ONLY", "").split(",") if case]
if ONLY:
    RUNS = {name: [run for run in runs if run.id in ONLY or f"{name}-{run.module}" in ONLY]
            for name, runs in RUNS.items()}


SEEDS = {"full": 1201, "small": 3407}


def seed(name):
    return SEEDS.get(name, zlib.crc32(name.encode()) % 10000)


# ----------------------------------------------------------------------------
# Parallel builds and simulations
# ----------------------------------------------------------------------------

# Memory set aside per build. One compile process of the full size peaks near 0.5 GB,
# and a build runs a few of them beside its simulations.
BUILD_MEMORY_GB = 2


def available_memory_gb():
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) // (1 << 20)
    except OSError:
        pass
    return BUILD_MEMORY_GB


CORES = int(os.environ.get("SBR_CORES", "0")) or len(os.sched_getaffinity(0))


def parallel_builds(campaigns):
    """Builds side by side and compile jobs per build, from the cores and the memory.

    Every core can carry a build of its own while memory lasts, and cores left over
    become compile jobs within each build. SBR_CORES overrides the core count.
    """
    side_by_side = max(1, min(campaigns, CORES, available_memory_gb() // BUILD_MEMORY_GB))
    return side_by_side, max(1, CORES // side_by_side)


class CorePool:
    """Cores handed out in order of priority, lowest first.

    A build holds one core per compile job and a simulation holds one, so builds and
    simulations together never ask for more than CORES.
    """

    def __init__(self, cores):
        self.free = cores
        self.waiting = []
        self.tickets = itertools.count()
        self.condition = threading.Condition()

    @contextmanager
    def hold(self, priority, count=1):
        count = min(count, CORES)
        with self.condition:
            ticket = (priority, next(self.tickets))
            heapq.heappush(self.waiting, ticket)
            self.condition.wait_for(lambda: self.waiting[0] == ticket and self.free >= count)
            heapq.heappop(self.waiting)
            self.free -= count
            self.condition.notify_all()
        try:
            yield
        finally:
            with self.condition:
                self.free += count
                self.condition.notify_all()


_cores = CorePool(CORES)

BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-O3",
    "--output-split", "20000",
    # Without a split the settle functions run past 10,000 lines and take most of the build
    "--output-split-cfuncs", "2000",
]
if COVERAGE:
    BUILD_ARGS += ["--coverage-line", "--coverage-user"]

# The runner hands sys.path to the simulator as PYTHONPATH
for path in (str(DV / "tests_top"), str(DV)):
    if path not in sys.path:
        sys.path.insert(0, path)


# One bus per stream around sbr_top, in every build
TESTBENCH_TOP = DV / "tb" / "sbr_tb_top.sv"
TOPLEVEL = "sbr_tb_top"


def sources():
    listing = (ROOT / "rtl" / "sbr.f").read_text().split()
    files = [str(ROOT / name) for name in listing if not name.startswith("//")]
    if COVERAGE:
        files += [str(path) for path in sorted((DV / "cover").glob("*.sv"))]
    return [str(ROOT / "rtl" / "sbr_lint.vlt")] + files + [str(TESTBENCH_TOP)]


def build(name):
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel=TOPLEVEL,
        defines=BUILDS[name],
        includes=[str(ROOT / "rtl")],
        build_args=BUILD_ARGS,
        build_dir=str(BUILD / name),
        timescale=("1ns", "1ps"),
        log_file=str(BUILD / f"{name}_build.log"),
    )


def simulate(run):
    directory = BUILD / run.name
    defines = " ".join(f"{key}={value}" for key, value in BUILDS[run.name].items())
    test_dir = run.directory
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    for stale in (results, test_dir / "coverage.dat"):
        if stale.exists():
            stale.unlink()
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed(run.name)}"]
    if COVERAGE:
        plusargs.append(f"+verilator+coverage+file+{test_dir / 'coverage.dat'}")
    runner = get_runner("verilator")
    try:
        runner.test(
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            test_module=run.module,
            build_dir=str(directory),
            test_dir=str(test_dir),
            seed=seed(run.name),
            plusargs=plusargs,
            extra_env={
                "SBR_DEFINES": defines,
                "SBR_BUILD": run.name,
                "PYTHONWARNINGS": "ignore::DeprecationWarning",
            },
            timescale=("1ns", "1ps"),
            results_xml=str(results),
            log_file=str(test_dir / "sim.log"),
            test_filter=run.pattern(),
        )
    except SystemExit:
        # Under pytest the runner exits on a failing test; the results file tells which
        pass
    total, failed = get_results(results)
    names, failures = case_names(results)
    ran_excluded = sorted(set(run.excluded) & set(names))
    missing = sorted(set(run.cases) - set(names)) if run.cases is not None else []
    return total, failed, failures, missing, ran_excluded


def case_names(results):
    tree = ElementTree.parse(results)
    cases = list(tree.iter("testcase"))
    failures = [case.get("name") for case in cases
                if case.find("failure") is not None or case.find("error") is not None]
    return [case.get("name") for case in cases], failures


# Split groups start in the order of the table, then whole modules in build table order
def priority(run):
    rank = len(SPLITS)
    if run.label != run.module:
        rank = next(index for index, (module, group) in enumerate(SPLITS)
                    if module == run.module and set(run.cases) <= set(group))
    return (1, rank, list(BUILDS).index(run.name))


def timed_run(run, times):
    with _cores.hold(priority(run)):
        start = time.monotonic()
        outcome = simulate(run)
        times.append(f"{run.label}\t{time.monotonic() - start:.0f}")
        return outcome


def campaign(name, jobs, memory):
    """Build once, then run the simulations of the build side by side, timing each step."""
    lines = [f"cores\t{CORES}", f"compile jobs\t{jobs}", "step\twall s"]
    try:
        with memory, _cores.hold((0, list(BUILDS).index(name)), jobs):
            start = time.monotonic()
            build(name)
    except Exception as error:
        return {run.id: error for run in RUNS[name]}
    lines.append(f"build\t{time.monotonic() - start:.0f}")
    with ThreadPoolExecutor(max_workers=len(RUNS[name])) as pool:
        futures = {run.id: pool.submit(timed_run, run, lines) for run in RUNS[name]}
    outcome = {}
    for key, future in futures.items():
        try:
            outcome[key] = future.result()
        except Exception as error:
            outcome[key] = error
    (BUILD / name / "times.tsv").write_text("\n".join(lines) + "\n")
    return outcome


_lock = threading.Lock()
_futures = {}


def result(run):
    with _lock:
        if not _futures:
            names = [build_name for build_name in BUILDS if RUNS[build_name]]
            side_by_side, jobs = parallel_builds(len(names))
            cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
            memory = threading.BoundedSemaphore(side_by_side)
            executor = ThreadPoolExecutor(max_workers=len(names))
            for build_name in names:
                _futures[build_name] = executor.submit(campaign, build_name, jobs, memory)
    return _futures[run.name].result()[run.id]


CASES = [run for name in BUILDS for run in RUNS[name]]


@pytest.mark.parametrize("run", CASES, ids=[run.id for run in CASES])
def test_top(run):
    outcome = result(run)
    log = run.directory / "sim.log"
    where = f"{run.label} ({run.name} build)"
    if isinstance(outcome, Exception):
        raise AssertionError(f"{where} did not run: {outcome}; see {log}")
    total, failed, names, missing, ran_excluded = outcome
    assert total > 0, f"{where} ran no test"
    assert not missing, f"{where} has no test {', '.join(missing)}"
    assert not ran_excluded, f"{where} ran {', '.join(ran_excluded)}, which run on their own"
    assert failed == 0, (f"{failed} of {total} tests failed in {where}: "
                         f"{', '.join(names)}; see {log}")


def test_plan_modules():
    """Every module that a plan names exists, so no planned run drops out unseen."""
    named = {module for plan in PLANS.values() for module in plan}
    missing = sorted(named - set(ALL_MODULES))
    assert not missing, f"test plan names modules with no file in tests_top: {', '.join(missing)}"
