# ============================================================================
# run.py : gate-level simulation of sbr_top under Icarus
# ============================================================================

import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

GATE = Path(__file__).resolve().parent
DV = GATE.parent
ROOT = DV.parent

# The runner hands sys.path to the simulator as PYTHONPATH
for path in (str(GATE), str(DV / "tests_top"), str(DV)):
    if path not in sys.path:
        sys.path.insert(0, path)


def cell_models():
    """ASAP7 RVT cell models and the empty physical-only cells."""
    stdcell = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(stdcell.glob("*RVT*.v")) + [stdcell / "empty.v"]
    if len(models) < 2:
        sys.exit(f"gate: no ASAP7 cell models in {stdcell}")
    return [str(model) for model in models]


def smallest_build():
    """Defines of the small build, from the table that the Makefile also reads."""
    rows = [line.split() for line in (DV / "builds.txt").read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    names = rows[0][1:]
    values = next(row[1:] for row in rows[1:] if row[0] == "small")
    return " ".join(f"{name}={value}" for name, value in zip(names, values) if value != "-")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "gate" / "sim"))
    parser.add_argument("--seed", type=int, default=3407)
    # The testbench and the model size themselves from these defines, which must be
    # those the netlist was synthesized with
    parser.add_argument("--defines", default=os.environ.get("SBR_DEFINES") or smallest_build())
    args = parser.parse_args()
    print(f"gate: testbench sizes {args.defines}")

    build_dir = Path(args.build_dir)
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    runner = get_runner("icarus")
    runner.build(
        sources=[args.netlist, str(ROOT / "syn" / "macros_sim.sv")] + cell_models(),
        hdl_toplevel="sbr_top",
        build_dir=str(build_dir),
        timescale=("1ns", "1ps"),
        log_file=str(build_dir / "build.log"),
    )
    try:
        runner.test(
            hdl_toplevel="sbr_top",
            test_module="gate_top",
            build_dir=str(build_dir),
            test_dir=str(build_dir),
            seed=args.seed,
            extra_env={
                "SBR_DEFINES": args.defines,
                "PYTHONWARNINGS": "ignore::DeprecationWarning",
            },
            timescale=("1ns", "1ps"),
            results_xml=str(results),
            log_file=str(build_dir / "sim.log"),
        )
    except SystemExit:
        pass
    if not results.exists():
        sys.exit(f"gate: no results from the simulation; see {build_dir / 'sim.log'}")
    total, failed = get_results(results)
    print(f"gate: {total - failed} of {total} tests passed; see {build_dir / 'sim.log'}")
    if total < 2 or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
