# ============================================================================
# top_row.py : one top-level mutant row on the small build
# ============================================================================

import argparse
import os
import sys
import traceback
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools import runner as cocotb_runner

# Exit codes read by run.sh
PASSED       = 0
CHECK_FAILED = 1
NOT_RUN      = 2


# Python ends an uncaught exception with status 1, which run.sh would read as a kill
def crashed(kind, value, trace):
    traceback.print_exception(kind, value, trace)
    sys.stdout.flush()
    sys.stderr.flush()
    os._exit(NOT_RUN)


sys.excepthook = crashed

parser = argparse.ArgumentParser()
parser.add_argument("root", type=Path)
parser.add_argument("module", nargs="?")
parser.add_argument("filter", nargs="?")
parser.add_argument("--run", default="run")
parser.add_argument("--prebuilt", action="store_true")
parser.add_argument("--opt", default=os.environ.get("SBR_MUTANT_OPT", "-O3"))
parser.add_argument("--cflags", default=os.environ.get("SBR_MUTANT_CFLAGS", ""))
parser.add_argument("--jobs", type=int, default=1)
args = parser.parse_args()

root = args.root.resolve()
sys.path[:0] = [str(root / "dv" / "tests_top"), str(root / "dv")]
import test_top  # noqa: E402  (the copy's own build settings)

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = args.jobs
build_dir = root / "build" / "row"
test_dir = build_dir / args.run
test_dir.mkdir(parents=True, exist_ok=True)
results = test_dir / "results.xml"
results.unlink(missing_ok=True)
defines = test_top.BUILDS["small"]
seed = test_top.SEEDS["small"]

# Same switches as the top-level suite; the optimization levels can be lowered
build_args = [arg for arg in test_top.BUILD_ARGS if not arg.startswith("-O")] + [args.opt]
if args.cflags:
    build_args += ["-CFLAGS", args.cflags]

# Without a module the build is made for later runs with --prebuilt
simulator = cocotb_runner.get_runner("verilator")
try:
    if not args.prebuilt:
        simulator.build(
            sources=test_top.sources(),
            hdl_toplevel=test_top.TOPLEVEL,
            defines=defines,
            includes=[str(root / "rtl")],
            build_args=build_args,
            build_dir=str(build_dir),
            timescale=("1ns", "1ps"),
            log_file=str(build_dir / "build.log"),
        )
except Exception as error:
    print(f"build failed: {error}")
    sys.exit(NOT_RUN)
if args.module is None:
    sys.exit(PASSED)

try:
    simulator.test(
        hdl_toplevel=test_top.TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module=args.module,
        build_dir=str(build_dir),
        test_dir=str(test_dir),
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={
            "SBR_DEFINES": " ".join(f"{key}={value}" for key, value in defines.items()),
            "SBR_BUILD": "small",
            "PYTHONWARNINGS": "ignore::DeprecationWarning",
        },
        timescale=("1ns", "1ps"),
        results_xml=str(results),
        log_file=str(test_dir / "sim.log"),
        test_filter=args.filter,
    )
except (SystemExit, RuntimeError) as error:
    # An assertion stops the simulator with a nonzero status; the results
    # file still names the failing cases
    print(f"simulator ended: {error}")

if not results.exists():
    print("no results file")
    sys.exit(NOT_RUN)
cases = list(ElementTree.parse(results).iter("testcase"))
failed = [case.get("name") for case in cases
          if case.find("failure") is not None or case.find("error") is not None]
print(f"{len(cases)} tests, {len(failed)} failed: {' '.join(failed)}")
if not cases:
    sys.exit(NOT_RUN)
sys.exit(CHECK_FAILED if failed else PASSED)
