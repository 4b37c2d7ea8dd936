# ============================================================================
# test_accum_lanes.py : accumulator lanes with parked replay words
# ============================================================================

import random
import struct
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np
import softfloatpy as sf
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

STREAM_BITS = 512
LANES = STREAM_BITS // 16
WIDE_LANES = LANES // 2
LANE_LATENCY = 4
QUIET_NAN = 0x7FC00000
MASK32 = 0xFFFFFFFF
SEED = 0x9A3C
OP_SUM = 0
TYPE_FP32, TYPE_BF16, TYPE_FP16 = 0, 1, 2
TYPE_FP8_E4M3, TYPE_FP8_E5M2 = 4, 5

# Cycles from the take to each stage of the row pipeline
TO_ISSUE, TO_MACRO, TO_DECODE, TO_X = 1, 2, 3, 4
TO_WRITE = TO_X + LANE_LATENCY

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def fp32_add(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    total = sf.f32_add(sf.Float32.from_bytes(a.to_bytes(4, "big")),
                       sf.Float32.from_bytes(b.to_bytes(4, "big")))
    bits = int.from_bytes(total.to_bytes(), "big")
    return QUIET_NAN if is_nan(bits) else bits


def sum_lane(overwrite, stored, operand):
    if overwrite:
        return QUIET_NAN if is_nan(operand) else operand
    return fp32_add(stored, operand)


def widen(dtype, code):
    """One element widened to FP32 bits by NumPy and ml-dtypes."""
    if dtype == TYPE_BF16:
        value = np.array([code], dtype=np.uint16).view(ml_dtypes.bfloat16)
    elif dtype == TYPE_FP16:
        value = np.array([code], dtype=np.uint16).view(np.float16)
    elif dtype == TYPE_FP8_E4M3:
        value = np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e4m3fn)
    else:
        value = np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e5m2)
    bits = int(value.astype(np.float32).view(np.uint32)[0])
    return QUIET_NAN if is_nan(bits) else bits


def packet_operands(dtype, overwrite, data):
    """Per-lane operands of an ingress row, as the lanes must widen them."""
    operands = []
    for lane in range(LANES):
        if dtype in (TYPE_FP8_E4M3, TYPE_FP8_E5M2):
            operands.append(widen(dtype, (data >> (8 * lane)) & 0xFF))
        elif dtype in (TYPE_BF16, TYPE_FP16):
            operands.append(widen(dtype, (data >> (16 * lane)) & 0xFFFF))
        elif lane < WIDE_LANES:
            operands.append((data >> (32 * lane)) & MASK32)
        else:
            operands.append(0 if overwrite else 0x80000000)
    return operands


def pick_word(rng):
    roll = rng.random()
    if roll < 0.1:
        return rng.choice([0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x00000001,
                           0x7F7FFFFF, 0x3F800000, 0xBF800000])
    if roll < 0.15:
        return 0x7F800001 | rng.getrandbits(22)
    return rng.getrandbits(1) << 31 | rng.randint(118, 137) << 23 | rng.getrandbits(23)


def pack(words):
    value = 0
    for lane, word in enumerate(words):
        value |= word << (32 * lane)
    return value


def flags(bits):
    return [(bits >> lane) & 1 for lane in range(LANES)]


# ----------------------------------------------------------------------------
# Schedule
# ----------------------------------------------------------------------------


class Row:
    """One row taken at a cycle: a packet row or a replay row."""

    def __init__(self, take, replay, late, dtype, overwrite, forward, pad, data, stored,
                 stored_ded, parked, park_sbe, park_ded):
        self.take = take
        self.replay = replay
        self.late = late
        self.dtype = dtype
        self.overwrite = overwrite
        self.forward = forward
        self.pad = pad
        self.data = data
        self.stored = stored
        self.stored_ded = stored_ded
        self.parked = parked
        self.park_sbe = park_sbe
        self.park_ded = park_ded
        self.result = None
        self.poison = None

    @property
    def park_at(self):
        # The parked word leaves the buffer BUF_READ_LATENCY after a read made
        # D cycles before the take, with D = 1 at offset A and 2 at offset B
        return self.take + 3 - (2 if self.late else 1)


def make_rows(rng, count):
    """Rows at random cycles, offsets switched only after a gap as the reader does."""
    rows = []
    by_take = {}
    cycle = 10
    late = False
    for _ in range(count):
        gap = rng.choice([1, 1, 1, 1, 2, 3, 4, 5])
        if rng.random() < 0.05:
            late = not late
            gap = max(gap, 3)
        cycle += gap
        replay = rng.random() < 0.6
        dtype = rng.choice([TYPE_FP32, TYPE_BF16, TYPE_FP16, TYPE_FP8_E4M3, TYPE_FP8_E5M2])
        overwrite = 0 if replay else int(rng.random() < 0.2)
        forward = int(cycle - 4 in by_take and rng.random() < 0.5)
        pad = int(not replay and rng.random() < 0.03)
        rows.append(
            Row(take=cycle, replay=replay, late=late, dtype=dtype, overwrite=overwrite,
                forward=forward, pad=pad, data=rng.getrandbits(STREAM_BITS),
                stored=[pick_word(rng) for _ in range(LANES)],
                stored_ded=rng.getrandbits(LANES) if rng.random() < 0.05 else 0,
                parked=[pick_word(rng) for _ in range(LANES)],
                park_sbe=rng.getrandbits(LANES) if rng.random() < 0.1 else 0,
                park_ded=rng.getrandbits(LANES) if rng.random() < 0.05 else 0))
        by_take[cycle] = rows[-1]
    return rows


def expect(rows):
    """Lane results and poison from the reference, forwarding from the row four cycles ahead."""
    by_take = {}
    for row in rows:
        earlier = by_take.get(row.take - 4)
        if row.forward:
            stored = earlier.result
            stored_poison = earlier.poison
        else:
            stored = row.stored
            stored_poison = flags(row.stored_ded)
        if row.replay:
            operands = row.parked
        else:
            operands = packet_operands(row.dtype, row.overwrite, row.data)
        park_ded = flags(row.park_ded) if row.replay else [0] * LANES
        row.result = [sum_lane(row.overwrite, stored[lane], operands[lane])
                      for lane in range(LANES)]
        row.poison = [int(row.pad or park_ded[lane] or
                          (not row.overwrite and stored_poison[lane]))
                      for lane in range(LANES)]
        by_take[row.take] = row


# ----------------------------------------------------------------------------
# Harness
# ----------------------------------------------------------------------------


def idle_inputs(dut):
    for name in ("take_issue", "take_high", "i_valid", "m_valid", "d_valid", "d_overwrite",
                 "d_forward", "d_pad", "d_replay", "d_park_late"):
        getattr(dut, name).value = 0
    dut.d_opcode.value = OP_SUM
    dut.d_dtype.value = TYPE_FP32


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    idle_inputs(dut)
    dut.row_data.value = 0
    dut.rd_data.value = 0
    dut.rd_ded.value = 0
    dut.park_data.value = 0
    dut.park_sbe.value = 0
    dut.park_ded.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_rows(dut, rows, rng):
    """Drives every stage of each row at its cycle; the parked port carries noise elsewhere."""
    at_stage = {}
    for row in rows:
        for stage in ("take", "issue", "macro", "decode", "x", "write", "park"):
            at_stage.setdefault(stage, {})
        at_stage["take"][row.take] = row
        at_stage["issue"][row.take + TO_ISSUE] = row
        at_stage["macro"][row.take + TO_MACRO] = row
        at_stage["decode"][row.take + TO_DECODE] = row
        at_stage["x"][row.take + TO_X] = row
        at_stage["write"][row.take + TO_WRITE] = row
        if row.replay:
            assert row.park_at not in at_stage["park"], "two parked words due in one cycle"
            at_stage["park"][row.park_at] = row
    last = max(row.take for row in rows) + TO_WRITE + 2
    checked = 0
    parked_used = 0
    for cycle in range(last):
        await FallingEdge(dut.clk)
        idle_inputs(dut)
        row = at_stage["take"].get(cycle)
        dut.row_data.value = row.data if row else rng.getrandbits(STREAM_BITS)
        if row:
            dut.take_issue.value = 1
        dut.i_valid.value = int(cycle in at_stage["issue"])
        dut.m_valid.value = int(cycle in at_stage["macro"])
        row = at_stage["decode"].get(cycle)
        if row:
            dut.d_valid.value = 1
            dut.d_dtype.value = row.dtype
            dut.d_overwrite.value = row.overwrite
            dut.d_forward.value = row.forward
            dut.d_pad.value = row.pad
            dut.d_replay.value = int(row.replay)
            dut.d_park_late.value = int(row.late)
        row = at_stage["x"].get(cycle)
        dut.rd_data.value = pack(row.stored) if row else rng.getrandbits(32 * LANES)
        dut.rd_ded.value = row.stored_ded if row else 0
        row = at_stage["park"].get(cycle)
        if row:
            dut.park_data.value = pack(row.parked)
            dut.park_sbe.value = row.park_sbe
            dut.park_ded.value = row.park_ded
        else:
            dut.park_data.value = rng.getrandbits(32 * LANES)
            dut.park_sbe.value = rng.getrandbits(LANES)
            dut.park_ded.value = rng.getrandbits(LANES)

        await ReadOnly()
        row = at_stage["x"].get(cycle)
        want_sbe = row.park_sbe if row and row.replay else 0
        want_ded = row.park_ded if row and row.replay else 0
        assert dut.x_park_sbe.value.to_unsigned() == want_sbe, f"cycle {cycle}: parked sbe"
        assert dut.x_park_ded.value.to_unsigned() == want_ded, f"cycle {cycle}: parked ded"
        row = at_stage["write"].get(cycle)
        assert int(dut.w_valid.value) == int(row is not None), f"cycle {cycle}: write valid"
        if row:
            data = dut.w_data.value.to_unsigned()
            poison = dut.w_poison.value.to_unsigned()
            for lane in range(LANES):
                got = (data >> (32 * lane)) & MASK32
                assert got == row.result[lane], (
                    f"row taken at {row.take} replay {row.replay} late {row.late} type "
                    f"{row.dtype} lane {lane}: got {got:08x}, expected {row.result[lane]:08x}")
                assert (poison >> lane) & 1 == row.poison[lane], (
                    f"row taken at {row.take} lane {lane}: poison")
            checked += 1
            parked_used += int(row.replay)
    return checked, parked_used


@cocotb.test()
async def parked_and_packet_rows(dut):
    await start(dut)
    rng = random.Random(SEED)
    rows = make_rows(rng, 3000)
    expect(rows)
    checked, parked_used = await run_rows(dut, rows, rng)
    assert checked == len(rows)
    assert parked_used > 1000
    dut._log.info("rows checked: %d, with parked words: %d", checked, parked_used)


@cocotb.test()
async def back_to_back_replay_rows(dut):
    """Replay rows every cycle at each offset, with forwarding from four rows ahead."""
    await start(dut)
    rng = random.Random(SEED + 1)
    rows = []
    cycle = 10
    for late in (False, True, False):
        for index in range(400):
            earlier = index >= 4
            rows.append(
                Row(take=cycle, replay=True, late=late, dtype=TYPE_BF16, overwrite=0,
                    forward=int(earlier and rng.random() < 0.7), pad=0,
                    data=rng.getrandbits(STREAM_BITS),
                    stored=[pick_word(rng) for _ in range(LANES)], stored_ded=0,
                    parked=[pick_word(rng) for _ in range(LANES)],
                    park_sbe=rng.getrandbits(LANES) if index % 17 == 0 else 0,
                    park_ded=rng.getrandbits(LANES) if index % 53 == 0 else 0))
            cycle += 1
        cycle += 6
    expect(rows)
    checked, parked_used = await run_rows(dut, rows, rng)
    assert checked == parked_used == len(rows)


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


def test_accum_lanes():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / "accum_lanes"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[
            root / "rtl" / "sbr_pkg.sv",
            root / "rtl" / "sbr_fp32_add.sv",
            root / "rtl" / "sbr_widen.sv",
            root / "rtl" / "sbr_lane.sv",
            root / "rtl" / "sbr_accum_lanes.sv",
        ],
        hdl_toplevel="sbr_accum_lanes",
        build_dir=build,
        defines={"SBR_STREAM_BITS": STREAM_BITS},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_accum_lanes",
        hdl_toplevel="sbr_accum_lanes",
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+13"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 2 and failed == 0
