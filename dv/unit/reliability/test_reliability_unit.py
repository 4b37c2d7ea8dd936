# ============================================================================
# test_reliability_unit.py : expiries and drop events at one request per cycle
# ============================================================================

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

SLOTS = 64
TICK_CYCLES = 256
TICK_MASK = (1 << 17) - 1
NOTIFY_DEPTH = 32
COPY_DROPPED, NOTIFY_DROPPED = 7, 8
BUILDER_SEQ = 1 << 31
SEED = 0x4E11

# ----------------------------------------------------------------------------
# Harness
# ----------------------------------------------------------------------------

INPUTS = ("dl_wr_valid", "dl_slot", "dl_gen", "dl_armed", "dl_deadline", "expire_ready",
          "copy_req_valid", "copy_req_slot", "copy_req_group", "copy_req_seq",
          "notify_req_valid", "notify_req_group", "notify_req_seq", "bld_notify_valid",
          "bld_notify_group", "bld_notify_seq", "copy_ready", "copy_done", "notify_ready",
          "notify_credit")


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4 * SLOTS):
        await RisingEdge(dut.clk)
        if dut.init_done.value == 1:
            break
    assert dut.init_done.value == 1, "initialization sweep never finished"


def ticks_later(now, ticks):
    return (now + ticks) & TICK_MASK


# ----------------------------------------------------------------------------
# Expiries
# ----------------------------------------------------------------------------


async def expiry_traffic(dut, rng, arms, cycles, ready_rate):
    """Writes a deadline in every cycle: the armed slots of arms once each at the start,
    and far deadlines on the other slots after that. Returns the expiries taken."""
    others = [slot for slot in range(SLOTS) if slot not in arms]
    writes = list(arms.items())
    taken = []
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        now = dut.now_tick.value.to_unsigned()
        if writes:
            slot, (gen, ticks) = writes.pop(0)
        else:
            slot, gen, ticks = rng.choice(others), rng.getrandbits(8), 100
        dut.dl_wr_valid.value = 1
        dut.dl_slot.value = slot
        dut.dl_gen.value = gen
        dut.dl_armed.value = 1
        dut.dl_deadline.value = ticks_later(now, ticks)
        dut.expire_ready.value = int(rng.random() < ready_rate)
        await ReadOnly()
        if dut.expire_valid.value == 1 and dut.expire_ready.value == 1:
            taken.append((dut.expire_slot.value.to_unsigned(),
                          dut.expire_gen.value.to_unsigned(), cycle))
    await FallingEdge(dut.clk)
    dut.dl_wr_valid.value = 0
    dut.expire_ready.value = 0
    return taken


@cocotb.test()
async def expiries_among_deadline_writes(dut):
    """The tracker writes a deadline in every cycle. Every armed slot past its deadline
    is posted exactly once, and once more after the tracker arms it again."""
    await start(dut)
    rng = random.Random(SEED)
    targets = rng.sample(range(SLOTS), 16)
    arms = {slot: (rng.getrandbits(8), 1) for slot in targets}
    # Two ticks cover the deadline and a lap at any ready rate of one in four
    cycles = 3 * TICK_CYCLES + 8 * SLOTS
    taken = await expiry_traffic(dut, rng, arms, cycles, ready_rate=0.25)
    want = sorted((slot, gen) for slot, (gen, _) in arms.items())
    got = sorted((slot, gen) for slot, gen, _ in taken)
    assert got == want, f"expiries {got}, expected each of {want} once"

    # Armed again: each expires once more, and the others stay quiet
    again = {slot: (rng.getrandbits(8), 1) for slot in rng.sample(targets, 6)}
    taken = await expiry_traffic(dut, rng, again, cycles, ready_rate=0.5)
    want = sorted((slot, gen) for slot, (gen, _) in again.items())
    got = sorted((slot, gen) for slot, gen, _ in taken)
    assert got == want, f"second round expiries {got}, expected {want}"


@cocotb.test()
async def deadline_already_passed(dut):
    """A slot armed again after its expiry, with a deadline already reached, is posted
    once more on the next lap and then stays quiet."""
    await start(dut)
    rng = random.Random(SEED + 1)
    slot = 9
    taken = await expiry_traffic(dut, rng, {slot: (5, 1)}, 2 * TICK_CYCLES + 2 * SLOTS, 1.0)
    assert [(s, g) for s, g, _ in taken] == [(slot, 5)], f"first expiry {taken}"
    taken = await expiry_traffic(dut, rng, {slot: (6, 0)}, 2 * SLOTS, 1.0)
    assert [(s, g) for s, g, _ in taken] == [(slot, 6)], \
        f"a deadline already passed is posted once: {taken}"


# ----------------------------------------------------------------------------
# Drop events
# ----------------------------------------------------------------------------


@cocotb.test()
async def drop_events_at_one_request_per_cycle(dut):
    """A copy or notification request in every cycle with the notification queue held
    full, and a builder notification for every copy read. Every request that is not
    queued leaves exactly one drop event, in request order."""
    await start(dut)
    rng = random.Random(SEED + 2)
    requests = []
    copy_seq_of_slot = {}
    copies_taken = set()
    events = []
    held = None
    builder_due = []
    for cycle in range(700):
        await FallingEdge(dut.clk)
        sending = cycle < 500
        is_copy = sending and rng.random() < 0.5
        dut.copy_req_valid.value = int(is_copy)
        dut.notify_req_valid.value = int(sending and not is_copy)
        seq = cycle + 1
        if is_copy:
            slot = cycle % 1024
            copy_seq_of_slot[slot] = seq
            dut.copy_req_slot.value = slot
            dut.copy_req_group.value = rng.randrange(12)
            dut.copy_req_seq.value = seq
            requests.append((COPY_DROPPED, seq))
        elif sending:
            dut.notify_req_group.value = rng.randrange(12)
            dut.notify_req_seq.value = seq
            requests.append((NOTIFY_DROPPED, seq))

        # The builder holds one copy for a few cycles and reports an error on each
        done = bool(builder_due) and builder_due[0] == cycle
        dut.copy_done.value = int(done)
        dut.bld_notify_valid.value = int(done)
        if done:
            builder_due.pop(0)
            dut.bld_notify_group.value = 3
            dut.bld_notify_seq.value = BUILDER_SEQ | held
            requests.append((NOTIFY_DROPPED, BUILDER_SEQ | held))
            held = None
        dut.copy_ready.value = int(held is None and not builder_due)
        await ReadOnly()
        if dut.copy_valid.value == 1 and dut.copy_ready.value == 1:
            held = copy_seq_of_slot[dut.copy_slot.value.to_unsigned()]
            copies_taken.add(held)
            builder_due.append(cycle + rng.randint(2, 5))
        if dut.evt_valid.value == 1:
            events.append((dut.evt_fault.value.to_unsigned(), dut.evt_seq.value.to_unsigned()))
    for _ in range(60):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.evt_valid.value == 1:
            events.append((dut.evt_fault.value.to_unsigned(), dut.evt_seq.value.to_unsigned()))

    # The held notification queue takes the first NOTIFY_DEPTH notifications
    notifications = [r for r in requests if r[0] == NOTIFY_DROPPED]
    queued = set(notifications[:NOTIFY_DEPTH])
    want = [r for r in requests
            if r not in queued and not (r[0] == COPY_DROPPED and r[1] in copies_taken)]
    assert len(copies_taken) > 50, f"only {len(copies_taken)} copies read"
    assert len(events) == len(want), f"{len(events)} drop events for {len(want)} drops"
    assert events == want, "drop events differ from the dropped requests"


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


def test_reliability_unit():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / "reliability"
    rtl = root / "rtl"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[rtl / f"{name}.sv" for name in (
            "sbr_pkg", "sbr_ram_1p", "sbr_ram_1r1w", "sbr_fifo", "sbr_copy_queue",
            "sbr_notify_queue", "sbr_reliability")] + [here / "sbr_reliability_tb.sv"],
        hdl_toplevel="sbr_reliability_tb",
        build_dir=build,
        defines={"SBR_SLOTS": SLOTS},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_reliability_unit",
        hdl_toplevel="sbr_reliability_tb",
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+31"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 3 and failed == 0
