# ============================================================================
# test_accum_replay.py : replays through the accumulator and buffer
# ============================================================================

import random
from collections import deque
from pathlib import Path

import cocotb
import softfloatpy as sf
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

STREAM_BITS = 512
SLOTS = 64
LANES = STREAM_BITS // 16
ROWS = 8192 // STREAM_BITS
QUIET_NAN = 0x7FC00000
MASK32 = 0xFFFFFFFF
TYPE_BF16 = 1
SEED = 0x51A7
READ_LATENCY = 3
OFFSET_A, OFFSET_B = 2, 3
OFFSET_WAIT_MAX = 6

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


def bf16_row(rng):
    """A row of BF16 values of mixed sign and nearby magnitude, and their FP32 widening."""
    codes = [rng.getrandbits(1) << 15 | rng.randint(120, 134) << 7 | rng.getrandbits(7)
             for _ in range(LANES)]
    data = 0
    for lane, code in enumerate(codes):
        data |= code << (16 * lane)
    return data, [code << 16 for code in codes]


# ----------------------------------------------------------------------------
# Traffic
# ----------------------------------------------------------------------------


class Chunk:
    """A chunk slot folded from child 0 and then from one parked child."""

    def __init__(self, rng, chunk_slot, park_slot):
        self.slot = chunk_slot
        self.park_slot = park_slot
        self.last_row = rng.randrange(ROWS // 2)
        first = [bf16_row(rng) for _ in range(self.last_row + 1)]
        parked = [bf16_row(rng) for _ in range(self.last_row + 1)]
        self.first_rows = [data for data, _ in first]
        self.parked_rows = [data for data, _ in parked]
        self.expected = [[fp32_add(a, b) for a, b in zip(first[row][1], parked[row][1])]
                         for row in range(self.last_row + 1)]


def decisions_of(chunk, park_first):
    """Park, fold of child 0 and the replay; the park may also come right before the replay."""
    park = dict(accept=1, overwrite=1, complete=0, replay=0, slot=chunk.park_slot,
                last_row=chunk.last_row, park_slot=0, rows=chunk.parked_rows)
    fold = dict(accept=1, overwrite=1, complete=0, replay=0, slot=chunk.slot,
                last_row=chunk.last_row, park_slot=0, rows=chunk.first_rows)
    replay = dict(accept=1, overwrite=0, complete=1, replay=1, slot=chunk.slot,
                  last_row=chunk.last_row, park_slot=chunk.park_slot, rows=[])
    return [park, fold, replay] if park_first else [fold, park, replay]


def refused_replay(slot):
    return dict(accept=0, overwrite=0, complete=0, replay=1, slot=slot, last_row=0,
                park_slot=slot, rows=[])


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("dec_valid", "dec_accept", "dec_overwrite", "dec_complete", "dec_replay",
                 "dec_slot", "dec_last_row", "dec_park_slot", "dec_group", "row_valid",
                 "row_data", "row_last", "row_whole", "res_rd_valid", "res_rd_slot",
                 "res_rd_row", "bld_offset_held", "dec_stream", "dec_gen", "gen_set_valid",
                 "gen_set_slot", "gen_set_value", "preset_valid", "preset_slot", "preset_row",
                 "preset_poison"):
        getattr(dut, name).value = 0
    dut.dec_dtype.value = TYPE_BF16
    dut.rend_ready.value = 1
    dut.rst_n.value = 0
    for _ in range(12):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_traffic(dut, rng, decisions, pause, replays_held=2, rate=0.5, credits=None):
    """Sends decisions with their rows, pausing rows at random, and counts the outcomes.
    With credits set, headers wait for a packet credit as ingress makes them."""
    pending = deque(decisions)
    rows = deque()
    replay_out = 0
    headers_out = 0
    held_most = 0
    ends = []
    pends = []
    retired = 0
    cycle = 0
    idle = 0
    while pending or rows or idle < 40:
        await FallingEdge(dut.clk)
        dut.dec_valid.value = 0
        # decisions run ahead of the rows, replays only within their credits
        header_room = credits is None or headers_out < credits
        if pending and (header_room if not pending[0]["replay"] else replay_out < replays_held) \
                and rng.random() < rate:
            decision = pending.popleft()
            replay_out += decision["replay"]
            headers_out += 1 - decision["replay"]
            dut.dec_valid.value = 1
            for field in ("accept", "overwrite", "complete", "replay", "last_row"):
                getattr(dut, f"dec_{field}").value = decision[field]
            dut.dec_slot.value = decision["slot"]
            dut.dec_park_slot.value = decision["park_slot"]
            for index, data in enumerate(decision["rows"]):
                rows.append((data, index == len(decision["rows"]) - 1))
        show = bool(rows) and rng.random() >= pause
        dut.row_valid.value = int(show)
        if show:
            dut.row_data.value, dut.row_last.value = rows[0]
        await ReadOnly()
        if show and dut.row_ready.value == 1:
            rows.popleft()
        if dut.rend_valid.value == 1:
            ends.append((int(dut.rend_park_valid.value), dut.rend_slot.value.to_unsigned()))
            replay_out -= 1
        if dut.pend_valid.value == 1:
            pends.append(dut.pend_slot.value.to_unsigned())
        retired += int(dut.packet_retire.value)
        headers_out -= int(dut.packet_retire.value)
        held_most = max(held_most, dut.u_accum.u_ctrl.u_take.g_one_queue.dec_count.value.to_unsigned())
        assert dut.poison_valid.value == 0, f"cycle {cycle}: poison op"
        busy = pending or rows or dut.rep_rd_valid.value == 1
        idle = 0 if busy else idle + 1
        cycle += 1
        if cycle >= 20000:
            take = dut.u_accum.u_ctrl.u_take
            raise AssertionError(
                f"traffic never drained: {len(pending)} decisions, {len(rows)} rows left, "
                f"{replay_out} replays out, current valid {take.cur_valid.value}, "
                f"row {take.cur_row.value}, "
                f"offset {dut.rep_offset_held.value}, bound {take.bound_valid.value}")
    dut._log.info("decision queue held at most %d", held_most)
    return ends, pends, retired


async def read_row(dut, slot, row):
    """Reads one row on the spare bank the builder would use, at offset A."""
    # The phase flop has settled by the falling edge, and a read driven there
    # is sampled at the next rising edge in this phase. Each try is one cycle,
    # so every phase is seen.
    while True:
        await FallingEdge(dut.clk)
        if row % 4 == (dut.phase.value.to_unsigned() + OFFSET_A) % 4:
            break
    dut.res_rd_valid.value = 1
    dut.res_rd_slot.value = slot
    dut.res_rd_row.value = row
    await FallingEdge(dut.clk)
    dut.res_rd_valid.value = 0
    for _ in range(READ_LATENCY - 1):
        await RisingEdge(dut.clk)
    await ReadOnly()
    data = dut.res_rd_data.value.to_unsigned()
    return [(data >> (32 * lane)) & MASK32 for lane in range(LANES)]


async def check_chunks(dut, chunks):
    await FallingEdge(dut.clk)
    dut.bld_offset_held.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    for chunk in chunks:
        for row in range(chunk.last_row + 1):
            got = await read_row(dut, chunk.slot, row)
            for lane in range(LANES):
                want = chunk.expected[row][lane]
                assert got[lane] == want, (f"slot {chunk.slot} row {row} lane {lane}: got "
                                           f"{got[lane]:08x}, expected {want:08x}")
    await FallingEdge(dut.clk)
    dut.bld_offset_held.value = 0


def make_chunks(rng, count):
    """Chunks on distinct slots, each with its own parking slot, reused round by round."""
    slots = list(range(SLOTS))
    rng.shuffle(slots)
    pairs = [(slots[2 * i], slots[2 * i + 1]) for i in range(SLOTS // 2)]
    return [Chunk(rng, *pairs[i % len(pairs)]) for i in range(count)]


async def replay_round(dut, rng, pause, count):
    chunks = make_chunks(rng, count)
    decisions = []
    for chunk in chunks:
        decisions += decisions_of(chunk, park_first=rng.random() < 0.5)
        if rng.random() < 0.2:
            decisions.append(refused_replay(rng.randrange(SLOTS)))
    replays = [d for d in decisions if d["replay"]]
    ends, pends, retired = await run_traffic(dut, rng, decisions, pause)
    assert len(ends) == len(replays), f"{len(ends)} replay ends for {len(replays)} replays"
    want_ends = [(d["accept"], d["park_slot"]) for d in replays]
    assert ends == want_ends, "replay ends out of order or with the wrong slot"
    assert pends == [chunk.slot for chunk in chunks], "completions"
    assert retired == 2 * len(chunks), "packet retires counted replays"
    await check_chunks(dut, chunks)
    return len(chunks)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def replays_behind_steady_rows(dut):
    await start(dut)
    rng = random.Random(SEED)
    done = await replay_round(dut, rng, pause=0.0, count=32)
    dut._log.info("chunks replayed: %d", done)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def replays_behind_paused_rows(dut):
    """Rows pause at random, so prefetches for a queued replay slip and are read again."""
    await start(dut)
    rng = random.Random(SEED + 1)
    done = 0
    for pause in (0.1, 0.3, 0.6):
        done += await replay_round(dut, rng, pause=pause, count=32)
    dut._log.info("chunks replayed: %d", done)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def replays_with_builder_holding_offsets(dut):
    """The builder holds one offset or the other, so the reader must wait and take the free one."""
    await start(dut)
    rng = random.Random(SEED + 2)

    builder_held = set()
    reader_held = set()

    async def builder():
        while True:
            await FallingEdge(dut.clk)
            phase = dut.phase.value.to_unsigned()
            held = dut.rep_offset_held.value.to_unsigned()
            current = dut.bld_offset_held.value.to_unsigned()
            want = dut.rep_offset_want.value == 1
            builder_held.add(current)
            reader_held.add(held)
            if current and rng.random() < 0.05:
                dut.bld_offset_held.value = 0
            elif not current and rng.random() < 0.1:
                # The builder's mask leaves a flop, so a start on B at phase 0
                # shows from phase 1 and a start on A at phase 1 from phase 2
                if phase == 1 and not held & 2 and not want:
                    dut.bld_offset_held.value = 2
                elif phase == 2 and not held & 1:
                    dut.bld_offset_held.value = 1

    task = cocotb.start_soon(builder())
    chunks = make_chunks(rng, 24)
    decisions = []
    for chunk in chunks:
        decisions += decisions_of(chunk, park_first=True)
    ends, pends, _retired = await run_traffic(dut, rng, decisions, pause=0.1)
    task.cancel()
    assert len(ends) == len(chunks) and pends == [chunk.slot for chunk in chunks]
    assert {1, 2} <= builder_held, f"builder held only {sorted(builder_held)}"
    assert {1, 2} <= reader_held, f"reader held only {sorted(reader_held)}"
    await check_chunks(dut, chunks)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def replays_with_builder_back_to_back(dut):
    """The builder alternates offsets back to back, holding B over every phase 1 and A over
    every phase 2, which would shut the reader out if B kept starting while it waits."""
    await start(dut)
    rng = random.Random(SEED + 3)
    starts = {1: 0, 2: 0}
    waits = []

    async def builder():
        current, left, wait = 0, 0, 0
        while True:
            await FallingEdge(dut.clk)
            phase = dut.phase.value.to_unsigned()
            held = dut.rep_offset_held.value.to_unsigned()
            want = dut.rep_offset_want.value == 1
            wait = wait + 1 if want else 0
            waits.append(wait)
            if current:
                left -= 1
                if left == 0:
                    current = 0
            # B packets span 4k + 1 cycles and A packets 4k + 3, so each ends
            # in the cycle where the other offset's start shows
            if not current and phase == 1 and not held & 2 and not want:
                current, left = 2, 4 * rng.randint(1, 4) + 1
                starts[2] += 1
            elif not current and phase == 2 and not held & 1:
                current, left = 1, 4 * rng.randint(0, 4) + 3
                starts[1] += 1
            dut.bld_offset_held.value = current

    task = cocotb.start_soon(builder())
    chunks = make_chunks(rng, 24)
    decisions = []
    for chunk in chunks:
        decisions += decisions_of(chunk, park_first=True)
    ends, pends, _retired = await run_traffic(dut, rng, decisions, pause=0.1)
    task.cancel()
    assert len(ends) == len(chunks) and pends == [chunk.slot for chunk in chunks]
    assert starts[1] and starts[2], f"builder starts {starts}"
    assert max(waits) > 0, "the reader never waited for an offset"
    assert max(waits) <= OFFSET_WAIT_MAX, f"reader waited {max(waits)} cycles for an offset"
    dut._log.info("builder starts %s, longest offset wait %d cycles", starts, max(waits))
    await FallingEdge(dut.clk)
    dut.bld_offset_held.value = 0
    await check_chunks(dut, chunks)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def decisions_in_consecutive_cycles(dut):
    """Decisions arrive in every cycle that credits allow, as the tracker sends them at one
    op per cycle, while rows pause, so the queue fills to every packet credit."""
    await start(dut)
    rng = random.Random(SEED + 4)
    for pause in (0.0, 0.5, 0.8):
        chunks = make_chunks(rng, 24)
        # Every park and fold first, then the replays, so headers alone fill the queue
        headers, replays = [], []
        for chunk in chunks:
            *first, replay = decisions_of(chunk, park_first=rng.random() < 0.5)
            headers += first
            replays.append(replay)
        ends, pends, retired = await run_traffic(dut, rng, headers + replays, pause,
                                                 replays_held=4, rate=1.0, credits=32)
        assert len(ends) == len(chunks), f"{len(ends)} replay ends for {len(chunks)} replays"
        assert pends == [chunk.slot for chunk in chunks], "completions"
        assert retired == 2 * len(chunks), "packet retires"
        await check_chunks(dut, chunks)


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


def test_accum_replay():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / "accum_replay"
    rtl = root / "rtl"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[rtl / f"{name}.sv" for name in (
            "sbr_pkg", "sbr_ram_1p", "sbr_ram_1r1w", "sbr_fifo", "sbr_fifo_1r1w",
            "sbr_fp32_add", "sbr_widen", "sbr_lane", "sbr_secded_enc", "sbr_secded_dec",
            "sbr_accum_lanes", "sbr_replay_read", "sbr_accum_dispatch", "sbr_accum_take", "sbr_accum_outcome",
            "sbr_accum_ctrl", "sbr_accum",
            "sbr_agg_buffer")] + [here / "sbr_accum_buffer_model.sv", here / "sbr_accum_tb.sv"],
        hdl_toplevel="sbr_accum_tb",
        build_dir=build,
        defines={"SBR_STREAM_BITS": STREAM_BITS, "SBR_SLOTS": SLOTS},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_accum_replay",
        hdl_toplevel="sbr_accum_tb",
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+17"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 5 and failed == 0
