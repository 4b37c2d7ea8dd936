# ============================================================================
# tb_slot_alloc_cycle.py : stage A child-order cases at one op per cycle
# ============================================================================

import sys
from collections import deque
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))

import layout  # noqa: E402
import tb_slot_alloc as base  # noqa: E402
from alloc_model import (  # noqa: E402
    CO_ABORT, CO_FREE, CO_QUOTA, CV_FOLD, CV_OPEN_PARK, CV_PARK, CV_REPLAY, GS_ABORTING,
    OK_RELEASE, OK_WALK, WALK_ABORT, WALK_CLEAR)

# Op issue gives a waiting background op or gap one issue slot in four
BG_SHARE = 4
# Tracker turnaround from a walk's result to its release op
SPAWN_DELAY = 2

# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class CycleBench(base.Bench):
    """Drives one op in any cycle, as op issue does at one op per cycle."""

    def drive(self, op):
        group = op["group"]
        entry = self.model.groups[group]
        word = layout.pack(layout.G2A, {
            "op": base.op_fields(op),
            "cfg0": base.cfg_fields(entry.cfg[0]),
            "cfg1": base.cfg_fields(entry.cfg[1]),
        })
        active = base.cfg_fields(self.model.active(group))
        self.dut.g2a_bits.value = word
        self.dut.g2a_valid.value = 1
        expect = self.model.apply(self.cycle, op)
        self.pending[self.cycle + base.LATENCY] = (op, expect, active)
        self.history.append((self.cycle, op, expect))
        self.last_issue = self.cycle
        return expect

    async def now(self, op):
        """Issues op in this cycle, with no gap asked for."""
        assert int(self.dut.gap_valid.value) == 0, f"cycle {self.cycle}: gap asked for"
        expect = self.drive(op)
        await self.tick()
        return expect


async def cycle_start(dut):
    bench = CycleBench(dut)
    await bench.reset()
    return bench


async def quiesce(bench):
    """Free plus quarantined plus owned slots equal SLOTS, every parking slot
    taken was released once, and every used count equals its owned copies."""
    await bench.settle()
    bench.check_counts()
    parked, held, draining = bench.model.holdings()
    assert (parked, held, draining) == (0, 0, 0), f"holdings {parked}/{held}/{draining}"
    pool = bench.dut.u_alloc.u_pool
    for name in ("parked_count", "replay_count", "drain_count"):
        assert int(getattr(pool, name).value) == 0, f"{name} not zero at quiesce"
    owners = {}
    for _, group, _ in bench.model.owned_chunks():
        owners[group] = owners.get(group, 0) + 1
    for number, entry in enumerate(bench.model.groups):
        assert entry.used == owners.get(number, 0), f"group {number} used {entry.used}"
    await bench.check_status()


def sample_drains(bench, log):
    """Records the parked slots that stage A releases in this decide cycle."""
    alloc = bench.dut.u_alloc
    if int(alloc.drain_release.value):
        log.append((bench.cycle, int(alloc.dec_drain_slot.value)))
        if int(alloc.drain_second_release.value):
            log.append((bench.cycle, int(alloc.dec_drain_second_slot.value)))


def check_drains(seen, expected):
    """Stage A releases the model's parked slots in its order, with the model's
    spacing between steps and the same pairs in one step."""
    assert [slot for _, slot in seen] == [slot for _, slot in expected], \
        f"drained slots {seen}, model {expected}"
    offsets = {cycle - model for (cycle, _), (model, _) in zip(seen, expected)}
    assert len(offsets) == 1, f"drain cycles {seen}, model {expected}"


async def retire_chunks(bench, group):
    """Releases every chunk of the group at one op every two cycles. Parked
    entries of a chunk go to the drainer."""
    for slot, _, chunk in list(bench.model.owned_chunks(group)):
        await bench.issue(base.release_op(group, chunk, slot, bench.model.gen[slot]))


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------


@cocotb.test()
async def c6_header_behind_replay(dut):
    """A header one cycle behind a replay of its chunk folds on the replay's cursor."""
    bench = await cycle_start(dut)
    group = 3
    cfg = await bench.create(group, epoch=6, window_log2=1, children=3, quota=6, child_order=1)
    exp = await bench.issue(base.hdr_op(group, 0, cfg.epoch, child=1))
    assert exp.verdict == CV_OPEN_PARK and exp.alloc_new
    chunk, chunk_gen, parking = exp.slot, exp.gen, exp.park_slot
    exp = await bench.issue(base.hdr_op(group, 0, cfg.epoch, child=0))
    assert exp.verdict == CV_FOLD and exp.replay_next

    # Cycle 0 and cycle 1
    for _ in range(4):
        await bench.tick()
    replay = await bench.now(base.replay_op(group, chunk, chunk_gen))
    header = await bench.now(base.hdr_op(group, 0, cfg.epoch, child=2))
    assert replay.verdict == CV_REPLAY and replay.park_slot == parking
    assert replay.slot == chunk and not replay.complete
    assert header.verdict == CV_FOLD and header.slot == chunk and header.complete
    assert not header.park_valid

    # The parking slot is released once, by the replay's parking release
    await bench.issue(base.prel_op(group, parking, replay.park_gen))
    await bench.release_chunk(group, 0)
    await quiesce(bench)


@cocotb.test()
async def c8_open_parks_back_to_back(dut):
    """Two opening parks in consecutive cycles each take two slots, from four free, and
    four more in consecutive cycles take eight from a pool refilling from its RAM."""
    bench = await cycle_start(dut)
    slots = bench.p["slots"]
    group = 1
    cfg = await bench.create(group, epoch=3, window_log2=2, children=3, quota=4, child_order=1)

    # Pool down to four free slots, nothing in quarantine
    wlog = bench.p["max_window"].bit_length() - 1
    fillers = []
    while len(bench.model.free) > 4:
        filler_group = 6 + len(fillers)
        filler = await bench.create(filler_group, epoch=3, window_log2=wlog, quota=slots)
        fillers.append(filler_group)
        for seq in range(2 << wlog):
            if len(bench.model.free) > 4:
                exp = await bench.issue(base.hdr_op(filler_group, seq, filler.epoch))
                assert exp.alloc_new
    await bench.settle()
    assert bench.model.counts()[:2] == (4, 0)

    first = await bench.now(base.hdr_op(group, 0, cfg.epoch, child=1))
    second = await bench.now(base.hdr_op(group, 1, cfg.epoch, child=1))
    for exp in (first, second):
        assert exp.drop == 0 and exp.verdict == CV_OPEN_PARK and exp.alloc_new
        assert exp.park_valid and exp.park_slot != exp.slot
    taken = {first.slot, first.park_slot, second.slot, second.park_slot}
    assert len(taken) == 4 and bench.model.groups[group].used == 4

    # Hand the pool back, then take two slots in each of four cycles
    await retire_chunks(bench, group)
    for filler_group in fillers:
        await retire_chunks(bench, filler_group)
    await bench.settle()
    await bench.issue(base.cmd_op(group, CO_QUOTA, quota=slots))
    for _ in range(4):
        await bench.tick()
    opened = [await bench.now(base.hdr_op(group, seq, cfg.epoch, child=2)) for seq in range(4, 8)]
    taken = set()
    for exp in opened:
        assert exp.drop == 0 and exp.verdict == CV_OPEN_PARK, f"open-park {exp}"
        taken |= {exp.slot, exp.park_slot}
    assert len(taken) == 8
    await retire_chunks(bench, group)
    await quiesce(bench)


class OpIssue:
    """Op issue at one op per cycle: spawned ops, then headers, then background
    ops and drainer gaps, which take turns and get every fourth issue slot while
    they wait."""

    def __init__(self, bench):
        self.bench = bench
        self.spawn = deque()
        self.background = deque()
        self.header = None
        self.skipped = 0
        self.gap_turn = False
        self.next_op = None
        self.granted = 0
        self.results = []

    async def cycle(self):
        bench = self.bench
        dut = bench.dut
        if self.next_op is not None:
            op, source = self.next_op
            exp = bench.drive(op)
            self.results.append((bench.cycle, op, exp, source))
        gap_valid = int(dut.gap_valid.value) == 1
        spawn_ready = bool(self.spawn) and self.spawn[0][0] <= bench.cycle
        waiting = bool(self.background) or gap_valid
        force = waiting and self.skipped == BG_SHARE - 1
        self.next_op = None
        grant = False
        if waiting and (force or (not spawn_ready and self.header is None)):
            if gap_valid and (self.gap_turn or not self.background):
                grant = True
                self.granted += 1
            else:
                self.next_op = (self.background.popleft(), "background")
            self.gap_turn = not grant
            self.skipped = 0
        else:
            if spawn_ready:
                self.next_op = (self.spawn.popleft()[1], "spawn")
            elif self.header is not None:
                self.next_op = (self.header(), "header")
            if waiting:
                self.skipped += 1
            else:
                self.skipped = 0
        dut.gap_ready.value = int(grant)
        await bench.tick()


@cocotb.test()
async def c9_abort_drains_under_full_traffic(dut):
    """An abort of a child-order group with parked entries completes within the
    one-cycle bound while another group's headers fill every issue slot."""
    bench = await cycle_start(dut)
    max_window = bench.p["max_window"]
    group, other = 2, 5
    cfg = await bench.create(group, epoch=4, window_log2=1, children=4, quota=8, child_order=1)
    busy = await bench.create(other, epoch=8, window_log2=1, children=4, quota=4)

    # Two chunks with two parked entries each
    for seq in (10, 11):
        exp = await bench.issue(base.hdr_op(group, seq, cfg.epoch, child=3))
        assert exp.verdict == CV_OPEN_PARK
        exp = await bench.issue(base.hdr_op(group, seq, cfg.epoch, child=2))
        assert exp.verdict == CV_PARK
    parked = 4
    chunks = 2
    assert bench.model.groups[group].used == chunks + parked
    await bench.settle()

    issue = OpIssue(bench)
    count = [0]

    def next_header():
        count[0] += 1
        return base.hdr_op(other, count[0] // 4 % 2, busy.epoch, child=count[0] % 4)

    issue.header = next_header
    issue.next_op = (base.cmd_op(group, CO_ABORT, tag=9), "command")
    walks = [base.walk_op(group, WALK_ABORT, pos, copy, last=int(pos == max_window - 1
                                                                   and copy == 1))
             for pos in range(max_window) for copy in (0, 1)]
    issue.background.extend(walks)
    start_cycle = bench.cycle
    bound = 14 * max_window + 44 + 2 * parked + 10 * chunks
    idle = None
    drains = []
    chunk_of = {slot: seq for slot, _, seq in bench.model.owned_chunks(group)}
    # The abort is done when its last walk has decided and the group is idle
    while idle is None or issue.background or issue.spawn or \
            (issue.next_op is not None and issue.next_op[1] == "background"):
        assert bench.cycle - start_cycle <= bound, \
            f"abort not done {bench.cycle - start_cycle} cycles after it was issued"
        await issue.cycle()
        # Walks that find a slot come back from the tracker as releases
        for cycle, op, exp, _ in issue.results:
            if cycle + base.LATENCY == bench.cycle and op["kind"] == OK_WALK and exp.slot_valid:
                release = base.release_op(group, chunk_of[exp.slot], exp.slot, exp.gen)
                issue.spawn.append((bench.cycle + SPAWN_DELAY, release))
        if int(dut.idle_valid.value) and int(dut.idle_group.value) == group:
            idle = bench.cycle
        while bench.model.drained > len(drains):
            drains.append(bench.cycle)
        assert bench.model.groups[group].state == GS_ABORTING
    elapsed = bench.cycle - start_cycle
    dut._log.info("abort with %d parked entries in %d chunks: %d cycles, idle after %d, "
                  "bound %d, %d gaps", parked, chunks, elapsed, idle - start_cycle, bound,
                  issue.granted)
    releases = [cycle - start_cycle for cycle, op, *_ in issue.results if op["kind"] == OK_RELEASE]
    dut._log.info("chunk releases issued at %s, parked entries released at %s", releases,
                  [cycle - start_cycle for cycle in drains])
    assert bench.model.drained == parked
    assert issue.granted > 0, "the drainer never asked for a gap"

    # Every header of the other group was taken
    headers = [exp for _, op, exp, source in issue.results if source == "header"]
    assert headers and all(exp.drop == 0 and exp.slot_valid for exp in headers), \
        "a header of the other group was dropped"
    busy = [cycle for cycle, _, _, source in issue.results if source == "header"]
    assert len(issue.results) + issue.granted >= busy[-1] - start_cycle, \
        "an issue slot was left empty while headers waited"

    # Clear, free, and hand back the other group's slots
    issue.header = None
    await issue.cycle()
    await bench.settle()
    await bench.walk_rows(group, WALK_CLEAR)
    await bench.issue(base.cmd_op(group, CO_FREE, tag=9))
    await retire_chunks(bench, other)
    await quiesce(bench)


@cocotb.test()
async def c9_drain_rate_under_full_traffic(dut):
    """Parked entries of released chunks drain at the one-cycle rates while another
    group's headers fill every issue slot and no other background op waits."""
    bench = await cycle_start(dut)
    group, other = 2, 5
    cfg = await bench.create(group, epoch=4, window_log2=1, children=4, quota=12, child_order=1)
    busy = await bench.create(other, epoch=8, window_log2=1, children=4, quota=4)
    chunks = (10, 11, 12)
    for seq in chunks:
        exp = await bench.issue(base.hdr_op(group, seq, cfg.epoch, child=3))
        assert exp.verdict == CV_OPEN_PARK
        exp = await bench.issue(base.hdr_op(group, seq, cfg.epoch, child=2))
        assert exp.verdict == CV_PARK
    await bench.settle()

    issue = OpIssue(bench)
    count = [0]

    def next_header():
        count[0] += 1
        return base.hdr_op(other, count[0] // 4 % 2, busy.epoch, child=count[0] % 4)

    issue.header = next_header
    # Expiry releases of every chunk, spawned back to back
    start_cycle = bench.cycle
    for slot, _, seq in list(bench.model.owned_chunks(group)):
        issue.spawn.append((start_cycle, base.release_op(group, seq, slot,
                                                         bench.model.gen[slot])))
    drains = []
    seen = []
    logged = len(bench.model.drain_log)
    limit = 200
    while bench.model.drain_busy() or issue.spawn:
        assert bench.cycle - start_cycle <= limit, "drain not done"
        await issue.cycle()
        sample_drains(bench, seen)
        while bench.model.drained > len(drains):
            drains.append(bench.cycle)
    for _ in range(4):
        await issue.cycle()
        sample_drains(bench, seen)
    check_drains(seen, bench.model.drain_log[logged:])
    releases = [cycle for cycle, op, *_ in issue.results if op["kind"] == OK_RELEASE]
    steps = [b - a for a, b in zip(drains, drains[1:])]
    dut._log.info("chunk releases issued at %s, entries released at %s, %d gaps",
                  [c - start_cycle for c in releases], [c - start_cycle for c in drains],
                  issue.granted)
    assert len(drains) == 2 * len(chunks)
    # First entry: release decided four cycles after issue, FIFO pop, then
    # the row read within eight cycles and the entry within four more
    assert drains[0] - releases[0] <= 4 + 1 + 8 + 4, f"first entry after {drains[0] - releases[0]}"
    # Two entries of one chunk in each step, steps four cycles apart, and one
    # more step for the chunk slot between chunks, so entries come two cycles
    # apart on average
    assert all(step <= 8 for step in steps), f"drainer steps {steps}"
    assert steps.count(0) == len(chunks), f"drainer steps {steps}"
    assert sum(steps) <= 2 * (len(drains) - 1) + 4 * (len(chunks) - 1), f"drainer steps {steps}"
    headers = [exp for _, op, exp, source in issue.results if source == "header"]
    assert headers and all(exp.drop == 0 and exp.slot_valid for exp in headers)
    issue.header = None
    await issue.cycle()
    await bench.settle()
    await retire_chunks(bench, other)
    await quiesce(bench)


@cocotb.test()
async def c9_drain_odd_entries(dut):
    """Chunks with three parked entries and with one drain two entries in a step
    and one in the chunk's last step, under full header traffic."""
    bench = await cycle_start(dut)
    group, other = 2, 5
    cfg = await bench.create(group, epoch=4, window_log2=1, children=4, quota=8, child_order=1)
    busy = await bench.create(other, epoch=8, window_log2=1, children=4, quota=4)
    exp = await bench.issue(base.hdr_op(group, 10, cfg.epoch, child=3))
    assert exp.verdict == CV_OPEN_PARK
    for child in (2, 1):
        exp = await bench.issue(base.hdr_op(group, 10, cfg.epoch, child=child))
        assert exp.verdict == CV_PARK
    exp = await bench.issue(base.hdr_op(group, 11, cfg.epoch, child=2))
    assert exp.verdict == CV_OPEN_PARK
    assert bench.model.groups[group].used == 2 + 4
    await bench.settle()

    issue = OpIssue(bench)
    count = [0]

    def next_header():
        count[0] += 1
        return base.hdr_op(other, count[0] // 4 % 2, busy.epoch, child=count[0] % 4)

    issue.header = next_header
    start_cycle = bench.cycle
    for slot, _, seq in list(bench.model.owned_chunks(group)):
        issue.spawn.append((start_cycle, base.release_op(group, seq, slot,
                                                         bench.model.gen[slot])))
    logged = len(bench.model.drain_log)
    seen = []
    limit = 200
    while bench.model.drain_busy() or issue.spawn:
        assert bench.cycle - start_cycle <= limit, "drain not done"
        await issue.cycle()
        sample_drains(bench, seen)
    for _ in range(4):
        await issue.cycle()
        sample_drains(bench, seen)
    expected = bench.model.drain_log[logged:]
    check_drains(seen, expected)
    per_step = {}
    for cycle, _ in seen:
        per_step[cycle] = per_step.get(cycle, 0) + 1
    dut._log.info("entries released per step: %s", sorted(per_step.items()))
    assert len(seen) == 4
    assert sorted(per_step.values(), reverse=True) == [2, 1, 1], f"steps {per_step}"
    headers = [exp for _, op, exp, source in issue.results if source == "header"]
    assert headers and all(exp.drop == 0 and exp.slot_valid for exp in headers)
    issue.header = None
    await issue.cycle()
    await bench.settle()
    await retire_chunks(bench, other)
    await quiesce(bench)
