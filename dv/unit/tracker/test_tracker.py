# ============================================================================
# test_tracker.py : sbr_tracker unit tests under pytest
# ============================================================================

from pathlib import Path

import pytest

# Slot counts at the smallest and the default build
BUILDS = {"slots64": 64, "slots1024": 1024}

# One op per cycle, and one op every two cycles as op issue sends them today
GAPS = (1, 2)


@pytest.mark.parametrize("gap", GAPS)
@pytest.mark.parametrize("name", sorted(BUILDS))
def test_tracker(name, gap):
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    rtl = here.parents[2] / "rtl"
    build = here.parents[2] / "build" / "tracker" / name
    slots = BUILDS[name]
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[rtl / "sbr_pkg.sv", rtl / "sbr_ram_1p.sv", rtl / "sbr_ram_1r1w.sv",
                 rtl / "sbr_fifo.sv", rtl / "sbr_replay_pick.sv",
                 rtl / "sbr_tracker_output.sv",
                 rtl / "sbr_tracker.sv"],
        hdl_toplevel="sbr_tracker",
        build_dir=build,
        defines={"SBR_SLOTS": slots},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    # The slot RAM starts from random contents, which the initialization sweep must clear
    results = sim.test(
        test_module="tb_tracker",
        hdl_toplevel="sbr_tracker",
        build_dir=build,
        test_dir=here,
        extra_env={"SBR_SLOTS": str(slots), "SBR_ISSUE_GAP": str(gap)},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        results_xml=str(build / f"results_gap{gap}.xml"),
    )
    total, failed = cocotb_runner.get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} tests failed"
