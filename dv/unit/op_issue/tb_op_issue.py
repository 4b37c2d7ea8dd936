# ============================================================================
# tb_op_issue.py : op issue against the issue-rule model
# ============================================================================

import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))

from issue_model import (  # noqa: E402
    BG_SHARE, HIGH_WATER, KIND_ACK, KIND_CMD, KIND_EXPIRE, KIND_HDR, KIND_POISON,
    KIND_PREL, KIND_RELEASE, KIND_REPLAY, KIND_SENT, KIND_WALK, SPAWN_DELAY, SPAWN_DEPTH,
    IssueModel, Item)

SPACING = int(os.environ.get("SBR_ISSUE_SPACING", "1"))
# A background op or a gap waits at most two background turns
BG_WAIT = 2 * BG_SHARE * SPACING
SIDES = ("sent", "dp_poison", "bld_poison")
# Slot ranges keep the three side sources apart at the op port
SIDE_BASE = {"sent": 0, "dp_poison": 300, "bld_poison": 600}

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------


class Source:
    """Requests of one port, each held until it is taken."""

    def __init__(self, name):
        self.name = name
        self.pending = deque()
        self.waited = 0
        self.most_waited = 0

    def head(self):
        return self.pending[0] if self.pending else None

    def taken(self, ready):
        if not self.pending:
            return
        if ready:
            self.pending.popleft()
            self.waited = 0
        else:
            self.waited += 1
            self.most_waited = max(self.most_waited, self.waited)


class Traffic:
    """Rates of new requests per cycle, and the spawn rule of the tracker."""

    def __init__(self, hdr=0.0, side=0.0, expire=0.0, cmd=0.0, replay=0.0, park=0.5,
                 gap=0.0, spawn=0.0, rend_delay=(6, 20)):
        self.hdr = hdr
        self.side = side
        self.expire = expire
        self.cmd = cmd
        self.replay = replay
        self.park = park
        self.gap = gap
        self.spawn = spawn
        self.rend_delay = rend_delay


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class Bench:
    """Drives every port once per cycle at the falling edge and checks the model."""

    def __init__(self, dut, seed, traffic):
        self.dut = dut
        self.rng = random.Random(seed)
        self.traffic = traffic
        self.model = IssueModel(SPACING)
        self.sources = {name: Source(name) for name in
                        ("hdr", "expire", "cmd", "replay", "rend", "gap") + SIDES}
        self.spawns = {}
        self.rends = []
        self.expected = None
        self.cycle = 0
        self.serial = 0
        self.errors = []
        self.picks = Counter()
        self.side_wins = Counter()
        self.side_skips = {name: 0 for name in SIDES}
        self.gap_cycles = []
        self.issued = []

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def next_id(self):
        self.serial += 1
        return self.serial

    async def reset(self):
        dut = self.dut
        for name in ("hdr_valid", "spawn_valid", "sent_valid", "dp_poison_valid",
                     "bld_poison_valid", "expire_valid", "cmd_op_valid", "replay_valid",
                     "rend_valid", "gap_valid"):
            getattr(dut, name).value = 0
        for name in ("hdr_group", "hdr_seq", "spawn_release", "spawn_group", "spawn_seq",
                     "sent_slot", "dp_poison_slot", "bld_poison_slot", "expire_slot",
                     "cmd_op_walk", "cmd_op_group", "cmd_op_tag", "replay_group",
                     "replay_slot", "rend_park", "rend_group", "rend_slot"):
            getattr(dut, name).value = 0
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(0)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    # New requests of the cycle
    def generate(self):
        rng = self.rng
        traffic = self.traffic
        src = self.sources
        if rng.random() < traffic.hdr and len(src["hdr"].pending) < 8:
            src["hdr"].pending.append(Item(KIND_HDR, self.next_id(), rng.randrange(16)))
        for name in SIDES:
            if rng.random() < traffic.side and len(src[name].pending) < 2:
                kind = KIND_SENT if name == "sent" else KIND_POISON
                slot = SIDE_BASE[name] + self.next_id() % 300
                src[name].pending.append(Item(kind, slot, side=name))
        if rng.random() < traffic.expire and not src["expire"].pending:
            src["expire"].pending.append(Item(KIND_EXPIRE, self.next_id() % 1024))
        if rng.random() < traffic.cmd and not src["cmd"].pending:
            kind = KIND_WALK if rng.random() < 0.5 else KIND_CMD
            src["cmd"].pending.append(Item(kind, self.next_id() % 256, rng.randrange(16)))
        if rng.random() < traffic.replay and not src["replay"].pending:
            src["replay"].pending.append(Item(KIND_REPLAY, self.next_id() % 1024,
                                              rng.randrange(16),
                                              park=rng.random() < traffic.park))
        if rng.random() < traffic.gap and not src["gap"].pending:
            src["gap"].pending.append(Item(0, self.next_id()))
        due = [item for cycle, item in self.rends if cycle <= self.cycle]
        self.rends = [(cycle, item) for cycle, item in self.rends if cycle > self.cycle]
        src["rend"].pending.extend(due)

    def drive(self, spawn):
        dut = self.dut
        src = self.sources
        hdr = src["hdr"].head()
        dut.hdr_valid.value = int(hdr is not None)
        if hdr is not None:
            dut.hdr_group.value = hdr.group
            dut.hdr_seq.value = hdr.ident
        dut.spawn_valid.value = int(spawn is not None)
        if spawn is not None:
            dut.spawn_release.value = int(spawn.kind == KIND_RELEASE)
            dut.spawn_group.value = spawn.group
            dut.spawn_seq.value = spawn.ident
        for name in SIDES:
            item = src[name].head()
            getattr(dut, f"{name}_valid").value = int(item is not None)
            if item is not None:
                getattr(dut, f"{name}_slot").value = item.ident
        expire = src["expire"].head()
        dut.expire_valid.value = int(expire is not None)
        if expire is not None:
            dut.expire_slot.value = expire.ident
        cmd = src["cmd"].head()
        dut.cmd_op_valid.value = int(cmd is not None)
        if cmd is not None:
            dut.cmd_op_walk.value = int(cmd.kind == KIND_WALK)
            dut.cmd_op_group.value = cmd.group
            dut.cmd_op_tag.value = cmd.ident
        replay = src["replay"].head()
        dut.replay_valid.value = int(replay is not None)
        if replay is not None:
            dut.replay_group.value = replay.group
            dut.replay_slot.value = replay.ident
        rend = src["rend"].head()
        dut.rend_valid.value = int(rend is not None)
        if rend is not None:
            dut.rend_park.value = int(rend.park)
            dut.rend_group.value = rend.group
            dut.rend_slot.value = rend.ident
        dut.gap_valid.value = int(src["gap"].head() is not None)

    def check_op(self):
        """The op register against the op the model chose one cycle earlier."""
        dut = self.dut
        valid = int(dut.op_valid.value)
        expected = self.expected
        if expected is None:
            if valid:
                self.fail(f"op kind {int(dut.op_kind.value)} issued, model expected none")
            return None
        if not valid:
            self.fail(f"no op issued, model expected {expected}")
            return None
        kind = int(dut.op_kind.value)
        if kind in (KIND_HDR, KIND_ACK, KIND_RELEASE):
            ident = int(dut.op_seq.value)
        elif kind in (KIND_CMD, KIND_WALK):
            ident = int(dut.op_tag.value)
        else:
            ident = int(dut.op_slot.value)
        if (kind, ident) != expected.key():
            self.fail(f"op ({kind}, {ident}) issued, model expected {expected}")
        return expected

    def tracker(self, op):
        """Schedules the spawn of an issued op, at most one per op."""
        rng = self.rng
        if op is None or rng.random() >= self.traffic.spawn:
            return
        if op.kind == KIND_HDR:
            kind = KIND_ACK if rng.random() < 0.7 else KIND_RELEASE
        elif op.kind in (KIND_ACK, KIND_SENT, KIND_POISON, KIND_EXPIRE, KIND_WALK):
            kind = KIND_RELEASE
        else:
            return
        self.spawns[self.cycle + SPAWN_DELAY] = Item(kind, self.next_id(), op.group)

    async def step(self):
        dut = self.dut
        model = self.model
        src = self.sources

        issued = self.check_op()
        if issued is not None:
            self.issued.append((self.cycle, issued))
        self.tracker(issued)
        self.generate()
        spawn = self.spawns.pop(self.cycle, None)
        self.drive(spawn)
        await Timer(1, unit="ns")

        heads = dict(hdr=src["hdr"].head(), spawn=spawn, expire=src["expire"].head(),
                     cmd=src["cmd"].head(), replay=src["replay"].head(),
                     rend=src["rend"].head(), gap=src["gap"].head() is not None)
        grant = model.decide(**heads)
        choice = grant["choice"]

        # Grants of the cycle
        seen = {name: int(getattr(dut, f"{port}_ready").value) for name, port in
                (("hdr", "hdr"), ("expire", "expire"), ("cmd", "cmd_op"),
                 ("replay", "replay"), ("rend", "rend"), ("gap", "gap"))}
        wanted = {"hdr": choice == "hdr", "expire": choice == "expire", "cmd": choice == "cmd",
                  "replay": choice == "replay", "rend": grant["rend_pop"], "gap": choice == "gap"}
        for name, ready in seen.items():
            if src[name].head() is not None and ready != int(wanted[name]):
                self.fail(f"{name} ready {ready}, model {int(wanted[name])} ({choice})")

        # Side sources: one valid side is taken exactly when the queue is open
        side_ready = {name: int(getattr(dut, f"{name}_ready").value) for name in SIDES}
        side_valid = [name for name in SIDES if src[name].head() is not None]
        taken = [name for name in side_valid if side_ready[name]]
        side_item = None
        if grant["side_open"] and side_valid:
            if len(taken) != 1:
                self.fail(f"side grants {taken} of {side_valid} with the queue open")
            else:
                side_item = src[taken[0]].head()
                self.side_wins[taken[0]] += 1
                for name in side_valid:
                    if name == taken[0]:
                        self.side_skips[name] = 0
                    else:
                        self.side_skips[name] += 1
                        if self.side_skips[name] >= len(SIDES):
                            self.fail(f"{name} passed over {self.side_skips[name]} times")
        elif taken:
            self.fail(f"side grants {taken} with the queue closed")

        if choice == "gap":
            self.gap_cycles.append(self.cycle)
        if choice is not None:
            self.picks[choice] += 1
        self.expected = model.commit(grant, heads["hdr"], spawn, heads["expire"], heads["cmd"],
                                     heads["replay"], heads["rend"], side_item)
        if len(model.queue) > SPAWN_DEPTH:
            self.fail(f"spawn queue holds {len(model.queue)} entries")
        if choice == "replay":
            replay = heads["replay"]
            delay = self.rng.randint(*self.traffic.rend_delay)
            self.rends.append((self.cycle + delay, Item(KIND_PREL, replay.ident, replay.group,
                                                        park=replay.park)))

        for name in ("hdr", "expire", "cmd", "replay", "rend", "gap"):
            src[name].taken(seen[name])
        for name in SIDES:
            src[name].taken(side_ready[name])

        # Wait bounds of the background share
        for name in ("cmd", "gap"):
            if src[name].waited >= BG_WAIT:
                self.fail(f"{name} waited {src[name].waited} cycles")

        await FallingEdge(dut.clk)
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def quiesce(self):
        self.traffic = Traffic()
        for _ in range(400):
            await self.step()
        left = {name: len(s.pending) for name, s in self.sources.items() if s.pending}
        assert not left and not self.model.queue and not self.spawns, (left, self.model.queue)
        assert self.model.credits == 0, self.model.credits

    def finish(self):
        assert not self.errors, "\n".join(self.errors)
        dut = self.dut
        self.dut._log.info("picks %s, sides %s, most queued %d", dict(self.picks),
                           dict(self.side_wins), self.model.most_queued)
        # Each gap leaves the cycle after its grant without an op
        issued_cycles = {cycle for cycle, _ in self.issued}
        for cycle in self.gap_cycles:
            assert cycle + 1 not in issued_cycles, f"op in the gap after cycle {cycle}"
        assert int(dut.op_valid.value) == 0


def spacing_gaps(issued):
    cycles = [cycle for cycle, _ in issued]
    return Counter(later - earlier for earlier, later in zip(cycles, cycles[1:]))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def test_headers_back_to_back(dut):
    """Headers alone take every issue slot."""
    bench = Bench(dut, seed=1, traffic=Traffic(hdr=1.0))
    await bench.reset()
    await bench.run(200)
    await bench.quiesce()
    bench.finish()
    gaps = spacing_gaps(bench.issued)
    assert bench.picks["hdr"] >= 190 // SPACING, bench.picks
    assert set(gaps) == {SPACING}, gaps


@cocotb.test()
async def test_priorities_random(dut):
    """Every source at random rates, spawns by the tracker rule."""
    traffic = Traffic(hdr=0.6, side=0.1, expire=0.1, cmd=0.1, replay=0.08, gap=0.03,
                      spawn=0.6)
    bench = Bench(dut, seed=2, traffic=traffic)
    await bench.reset()
    await bench.run(4000)
    await bench.quiesce()
    bench.finish()
    for choice in ("hdr", "spawn", "cmd", "expire", "replay", "prel", "gap"):
        assert bench.picks[choice] > 10, bench.picks
    assert all(bench.side_wins[name] > 10 for name in SIDES), bench.side_wins


@cocotb.test()
async def test_background_share(dut):
    """Under a full header and spawn load a waiting background op takes one slot in four."""
    traffic = Traffic(hdr=1.0, expire=1.0, cmd=1.0, gap=0.3, spawn=1.0)
    bench = Bench(dut, seed=3, traffic=traffic)
    await bench.reset()
    await bench.run(2000)
    slots = sum(bench.picks.values())
    background = bench.picks["cmd"] + bench.picks["expire"] + bench.picks["gap"]
    await bench.quiesce()
    bench.finish()
    # Every fourth issue slot goes to the background while it waits
    assert slots >= 1990 // SPACING, (slots, bench.picks)
    assert abs(background - slots // BG_SHARE) <= 4, (background, slots, bench.picks)
    assert bench.picks["gap"] > 20 and bench.picks["cmd"] > 20, bench.picks
    for name in ("cmd", "gap"):
        assert bench.sources[name].most_waited < BG_WAIT, (name, bench.sources[name].most_waited)
    # Gaps and command ops take turns, so expiries wait for a pause of both
    assert bench.sources["gap"].most_waited >= BG_SHARE * SPACING, bench.sources["gap"].most_waited


@cocotb.test()
async def test_spawn_queue_bound(dut):
    """Spawns at the tracker's rate, with the side sources and the background in bursts."""
    phases = [Traffic(hdr=1.0, expire=1.0, cmd=1.0, spawn=1.0),
              Traffic(hdr=1.0, side=1.0, expire=0.5, cmd=0.5, spawn=1.0),
              Traffic(hdr=1.0, side=0.2, expire=1.0, cmd=1.0, spawn=1.0),
              Traffic(hdr=1.0, side=1.0, replay=0.3, park=1.0, spawn=1.0, rend_delay=(1, 3)),
              Traffic(hdr=0.5, side=0.5, expire=0.3, gap=0.3, spawn=1.0)]
    bench = Bench(dut, seed=4, traffic=phases[0])
    await bench.reset()
    for round_index in range(3):
        for traffic in phases:
            bench.traffic = traffic
            await bench.run(bench.rng.randint(150, 400))
    await bench.quiesce()
    bench.finish()
    most = bench.model.most_queued
    dut._log.info("spawn queue peak %d of %d", most, SPAWN_DEPTH)
    assert HIGH_WATER < most <= SPAWN_DEPTH, most
    assert bench.picks["spawn"] > 500 // SPACING and bench.picks["hdr"] > 100 // SPACING, bench.picks


@cocotb.test()
async def test_replays_and_releases(dut):
    """Replays and parking releases go ahead of spawns and yield to headers."""
    traffic = Traffic(hdr=0.7, replay=0.5, park=0.7, spawn=0.5, side=0.1,
                      rend_delay=(2, 6))
    bench = Bench(dut, seed=5, traffic=traffic)
    await bench.reset()
    await bench.run(3000)
    await bench.quiesce()
    bench.finish()
    assert bench.picks["replay"] > 100 and bench.picks["prel"] > 50, bench.picks
    # A header follows a replay-class op when it waits
    kinds = [item.kind for _, item in bench.issued]
    assert any(a in (KIND_REPLAY, KIND_PREL) and b == KIND_HDR for a, b in zip(kinds, kinds[1:]))


@cocotb.test()
async def test_gap_under_full_load(dut):
    """The drainer's gaps are granted within the wait bound and leave their cycle empty."""
    traffic = Traffic(hdr=1.0, side=0.3, cmd=0.5, gap=1.0, spawn=0.8)
    bench = Bench(dut, seed=6, traffic=traffic)
    await bench.reset()
    await bench.run(2000)
    await bench.quiesce()
    bench.finish()
    assert len(bench.gap_cycles) > 2000 // (2 * BG_SHARE * SPACING) - 10, len(bench.gap_cycles)
