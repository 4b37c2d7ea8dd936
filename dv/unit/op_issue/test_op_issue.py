# ============================================================================
# test_op_issue.py : builds and runs the op issue testbench
# ============================================================================

import re
from pathlib import Path


def issue_spacing(source):
    """Issue spacing that the RTL is built with."""
    found = re.search(r"localparam\s+int\s+IssueSpacing\s*=\s*(\d+)\s*;", source.read_text())
    assert found, "IssueSpacing not found in op issue"
    return found.group(1)


def test_op_issue():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    rtl = root / "rtl"
    spacing = issue_spacing(rtl / "sbr_op_issue.sv")
    build = root / "build" / "op_issue" / f"spacing_{spacing}"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[rtl / "sbr_pkg.sv", rtl / "sbr_fifo.sv", rtl / "sbr_rr_arbiter.sv",
                 rtl / "sbr_op_issue.sv", here / "sbr_op_issue_tb.sv"],
        hdl_toplevel="sbr_op_issue_tb",
        build_dir=build,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="tb_op_issue",
        hdl_toplevel="sbr_op_issue_tb",
        build_dir=build,
        test_dir=here,
        extra_env={"SBR_ISSUE_SPACING": spacing},
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 6 and failed == 0, f"{failed} of {total} tests failed"
