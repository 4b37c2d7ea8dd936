# ============================================================================
# test_slot_alloc.py : builds and runs the stage A testbench
# ============================================================================

import os
from pathlib import Path

import pytest

# Two builds cover both ends of the window and slot ranges
BUILDS = {
    "small": {"SBR_SLOTS": 64, "SBR_GROUPS": 16, "SBR_MAX_WINDOW": 8, "SBR_MAX_CHILDREN": 16,
              "SBR_STREAM_BITS": 512},
    "wide": {"SBR_SLOTS": 128, "SBR_GROUPS": 32, "SBR_MAX_WINDOW": 16, "SBR_MAX_CHILDREN": 64,
             "SBR_STREAM_BITS": 1024},
}


# Tests named cycle_ drive an op in every cycle themselves and run with the
# others at one op per cycle on the small build
ONE_PER_TWO = r"^(?!(.*\.)?cycle_)"


def run(name, module, spacing, test_filter=None):
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    rtl = root / "rtl"
    build = root / "build" / "alloc" / name
    defines = BUILDS[name]
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[rtl / "sbr_pkg.sv", rtl / "sbr_ram_1p.sv", rtl / "sbr_ram_1r1w.sv",
                 rtl / "sbr_fifo_1r1w.sv", rtl / "sbr_free_list.sv", rtl / "sbr_park_dir.sv",
                 rtl / "sbr_group_table.sv", rtl / "sbr_alloc_lookup.sv", rtl / "sbr_alloc_decide.sv",
                 rtl / "sbr_alloc_pool.sv", rtl / "sbr_slot_alloc.sv", here / "tb_slot_alloc.sv"],
        hdl_toplevel="tb_slot_alloc",
        build_dir=build,
        defines=defines,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    params = ",".join(str(defines[key]) for key in
                      ("SBR_SLOTS", "SBR_GROUPS", "SBR_MAX_WINDOW", "SBR_MAX_CHILDREN"))
    results = sim.test(
        test_module=module,
        hdl_toplevel="tb_slot_alloc",
        build_dir=build,
        test_dir=here,
        extra_env={"SBR_ALLOC_PARAMS": params, "SBR_ALLOC_SPACING": str(spacing)},
        results_xml=str(build / f"results_{module}_{spacing}.xml"),
        test_filter=os.environ.get("SBR_ALLOC_FILTER", test_filter),
    )
    total, failed = cocotb_runner.get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} tests failed"


@pytest.mark.parametrize("name", sorted(BUILDS))
def test_slot_alloc(name):
    run(name, "tb_slot_alloc", 2, ONE_PER_TWO)


def test_slot_alloc_cycle():
    run("small", "tb_slot_alloc", 1)


# Child-order cases of the pipeline model at one op per cycle
@pytest.mark.parametrize("name", sorted(BUILDS))
def test_slot_alloc_child_cycle(name):
    run(name, "tb_slot_alloc_cycle", 1)
