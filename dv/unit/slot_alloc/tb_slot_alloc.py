# ============================================================================
# tb_slot_alloc.py : stage A against the reference allocator
# ============================================================================

import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

import layout  # noqa: E402
from alloc_model import (  # noqa: E402
    CO_ABORT, CO_CREATE, CO_FLIP, CO_FREE, CO_MODIFY, CO_QUOTA, CO_RETIRE, DROP,
    GS_ACTIVE, GS_FREE, MARK_EXPIRED, MARK_FRAMING, MARK_NONE, MARK_POISON, MARK_STALE,
    MARK_TIMEOUT,
    OK_ACK, OK_CMD, OK_HDR, OK_PREL, OK_RELEASE, OK_REPLAY, OK_SENT, OK_WALK, SEQ_MOD,
    CV_DROP, CV_FOLD, CV_NONE, CV_OPEN_PARK, CV_PARK, CV_REPLAY, DT_BF16, DT_FP32, DT_INT32,
    RED_MAX, RED_SUM,
    ST_BAD_ARG, ST_BAD_STATE, ST_OK, WALK_ABORT, WALK_CLEAR, AllocModel, GroupCfg)

QUARANTINE_CYCLES = 16
# Group table read and write cycles, then stage A read, directory and decide cycles
LATENCY = 5
# Group table read and decide cycles
TABLE_LATENCY = 2
GEN_W = 8
SEED = 0x51A7
# Op issue leaves an issue slot empty for the drainer on every fourth slot
# while it waits, and grants within two background turns
GAP_SHARE = 4
GAP_WAIT = 4 * GAP_SHARE

# ----------------------------------------------------------------------------
# Ops
# ----------------------------------------------------------------------------


def cfg_fields(cfg):
    return {"epoch": cfg.epoch, "children": cfg.children, "window_log2": cfg.window_log2,
            "is_root": cfg.is_root, "mcast_group": 0x2A, "acc_timeout": 7,
            "child_order": cfg.child_order}


def hdr_op(group, seq, epoch, child=0, result=0, opcode=RED_SUM, dtype=DT_BF16, length=64):
    return {"kind": OK_HDR, "group": group, "seq": seq % SEQ_MOD, "epoch": epoch,
            "child": child, "result": result, "opcode": opcode, "dtype": dtype,
            "length": length}


def replay_op(group, slot, gen):
    return {"kind": OK_REPLAY, "group": group, "slot": slot, "gen": gen, "mark": 0}


def prel_op(group, slot, gen):
    return {"kind": OK_PREL, "group": group, "slot": slot, "gen": gen, "mark": 0}


def release_op(group, seq, slot, gen, mark=MARK_NONE):
    return {"kind": OK_RELEASE, "group": group, "seq": seq % SEQ_MOD, "slot": slot,
            "gen": gen, "mark": mark}


def cmd_op(group, cmd, cfg=None, quota=0, tag=0):
    return {"kind": OK_CMD, "group": group, "cmd": cmd, "cfg": cfg or GroupCfg(),
            "quota": quota, "tag": tag}


def walk_op(group, walk, pos, copy, last=0):
    return {"kind": OK_WALK, "group": group, "cmd": CO_ABORT, "walk": walk, "pos": pos,
            "copy": copy, "last": last}


def op_fields(op):
    fields = {"kind": op["kind"], "group": op["group"]}
    if op["kind"] in (OK_HDR, OK_RELEASE):
        fields["hdr"] = {"group": op["group"], "epoch": op.get("epoch", 0), "seq": op["seq"],
                         "child": op.get("child", 0), "result": op.get("result", 0),
                         "opcode": op.get("opcode", RED_SUM), "dtype": op.get("dtype", DT_BF16),
                         "length": op.get("length", 64), "src_port": 3}
    if op["kind"] in (OK_RELEASE, OK_REPLAY, OK_PREL):
        fields["target"] = {"slot": op["slot"], "gen": op["gen"], "mark": op["mark"]}
    if op["kind"] in (OK_CMD, OK_WALK):
        fields["cmd"] = {"cmd": op["cmd"], "tag": op.get("tag", 0),
                         "cfg": cfg_fields(op.get("cfg", GroupCfg())),
                         "quota": op.get("quota", 0), "walk": op.get("walk", 0),
                         "pos": op.get("pos", 0), "copy": op.get("copy", 0),
                         "last": op.get("last", 0)}
    return fields


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


def build_params():
    text = os.environ.get("SBR_ALLOC_PARAMS", "64,16,8,16")
    slots, groups, max_window, max_children = (int(x) for x in text.split(","))
    return {"slots": slots, "groups": groups, "max_window": max_window,
            "max_children": max_children}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.p = build_params()
        self.cycle = 0
        self.last_issue = -100
        self.pending = {}
        self.history = deque(maxlen=24)
        self.full_history = []
        self.debug_log = deque(maxlen=6)
        self.checked = 0
        self.seen = Counter()
        self.model = None
        self.clock_started = False
        self.gap_skipped = 0
        self.gaps = 0
        # Cycles between issues unless a test asks for more
        self.spacing = int(os.environ.get("SBR_ALLOC_SPACING", "2"))
        self.gen_cycle = {}
        self.table_pending = {}

    async def watch_generations(self):
        """A slot's generation changes exactly in the cycles whose generation writes name it."""
        dut = self.dut
        writes = len(dut.gen_write_valid)
        slot_bits = len(dut.gen_write_slots) // writes
        before = None
        named = set()
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not dut.rst_n.value.is_resolvable or not int(dut.rst_n.value):
                before = None
                continue
            now = dut.gens.value.to_unsigned()
            if before is not None:
                diff = now ^ before
                changed = {slot for slot in range(self.p["slots"])
                           if (diff >> (slot * GEN_W)) & 0xFF}
                assert changed == named, \
                    f"generations changed in slots {sorted(changed)}, writes named {sorted(named)}"
            before = now
            valid = int(dut.gen_write_valid.value)
            slots = dut.gen_write_slots.value.to_unsigned()
            named = {(slots >> (w * slot_bits)) & ((1 << slot_bits) - 1)
                     for w in range(writes) if (valid >> w) & 1}

    def new_model(self):
        self.model = AllocModel(self.p["slots"], self.p["groups"], self.p["max_window"],
                                self.p["max_children"], QUARANTINE_CYCLES)

    async def reset(self, cycles=3):
        dut = self.dut
        if not self.clock_started:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
            cocotb.start_soon(self.watch_generations())
            self.clock_started = True
        dut.rst_n.value = 0
        dut.g2a_valid.value = 0
        dut.g2a_bits.value = 0
        dut.gap_ready.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            assert dut.a2t_valid.value == 0
            assert dut.init_done.value == 0
        self.pending.clear()
        self.gen_cycle.clear()
        self.table_pending.clear()
        self.new_model()
        dut.rst_n.value = 1
        sweep = max(self.p["groups"] * self.p["max_window"], self.p["slots"])
        waited = 0
        while dut.init_done.value == 0:
            await FallingEdge(dut.clk)
            waited += 1
            assert waited <= sweep + 2, "initialization sweep too long"
        assert waited >= sweep, f"init_done after {waited} cycles, sweep needs {sweep}"
        self.cycle = 0
        self.last_issue = -100
        self.gap_skipped = 0
        self.check_counts()

    # -------------------------------------------------------------- cycles

    async def tick(self):
        if os.environ.get("SBR_ALLOC_DEBUG") and (self.cycle + 1) in self.pending:
            u = self.dut.u_alloc.u_lookup
            values = {"age_stale": int(self.dut.u_alloc.u_decide.age_stale.value)}
            values.update({name: int(getattr(u, name).value) for name in (
                "newest_valid", "newest_age", "lap_q", "copy_q", "map_addr_q")})
            self.debug_log.append((self.cycle, values))
        self.model.advance(self.cycle + 1)
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.dut.g2a_valid.value = 0
        self.dut.gap_ready.value = 0
        self.check_outputs()

    async def serve_gap(self):
        """Op issue's share for the drainer: a waiting gap takes every fourth
        issue slot, leaving this cycle and the next without an op."""
        if int(self.dut.gap_valid.value) == 0:
            self.gap_skipped = 0
            return
        if self.gap_skipped < GAP_SHARE - 1:
            self.gap_skipped += 1
            return
        self.gap_skipped = 0
        self.gaps += 1
        self.dut.gap_ready.value = 1
        await self.tick()
        await self.tick()

    async def issue(self, op, gap=None):
        gap = self.spacing if gap is None else gap
        while self.cycle - self.last_issue < gap:
            await self.tick()
        # A slot op is spawned from the outcome that gave the slot its
        # generation, so it never follows that op by one cycle
        if op["kind"] in (OK_RELEASE, OK_REPLAY, OK_PREL):
            while self.cycle - self.gen_cycle.get(op["slot"], -100) < 2:
                await self.tick()
        await self.serve_gap()
        group = op["group"]
        entry = self.model.groups[group]
        word = layout.pack(layout.G2A, {
            "op": op_fields(op),
            "cfg0": cfg_fields(entry.cfg[0]),
            "cfg1": cfg_fields(entry.cfg[1]),
        })
        active = cfg_fields(self.model.active(group))
        self.dut.g2a_bits.value = word
        self.dut.g2a_valid.value = 1
        live = entry.state != GS_FREE
        self.table_pending[self.cycle + TABLE_LATENCY] = (op, entry.ptr, active if live else None)
        gens = list(self.model.gen)
        expect = self.model.apply(self.cycle, op)
        for slot, gen in enumerate(self.model.gen):
            if gen != gens[slot]:
                self.gen_cycle[slot] = self.cycle
        self.pending[self.cycle + LATENCY] = (op, expect, active)
        self.history.append((self.cycle, op, expect))
        if os.environ.get("SBR_ALLOC_DEBUG"):
            self.full_history.append((self.cycle, op, expect))
        self.last_issue = self.cycle
        await self.tick()
        return expect

    async def settle(self):
        while self.pending or self.model.drain_busy() or self.model.drain_idle:
            await self.tick()
        # The drainer's last release reaches the free list in its decide cycle
        for _ in range(4):
            await self.tick()

    # ------------------------------------------------------------- checks

    def check_outputs(self):
        try:
            self.compare_outputs()
        except AssertionError:
            for cycle, op, expect in self.history:
                self.dut._log.error("issued at %d: %s -> %s", cycle, op, expect)
            if os.environ.get("SBR_ALLOC_DEBUG"):
                group = int(os.environ["SBR_ALLOC_DEBUG"])
                self.dut._log.error("group %s: %s", group, self.model.groups[group])
                for item in self.debug_log:
                    self.dut._log.error("internal %s", item)
                for key, row in self.model.map.items():
                    if key[0] == group:
                        self.dut._log.error("map %s: %s", key, row)
                for item in self.full_history:
                    if item[1]["group"] == group:
                        self.dut._log.error("op %s", item)
            raise

    def compare_table(self):
        """Active configuration of a live group as the group table passes it on."""
        dut = self.dut
        entry = self.table_pending.pop(self.cycle, None)
        if entry is None:
            return
        op, ptr, active = entry
        assert int(dut.table_valid.value) == 1, f"cycle {self.cycle}: group table output missing"
        if active is None:
            return
        got = layout.unpack(layout.G2A, dut.table_bits.value.to_unsigned())
        want = layout.unpack(layout.GROUP_CFG, layout.pack(layout.GROUP_CFG, active))
        assert got["cfg1" if ptr else "cfg0"] == want, \
            f"cycle {self.cycle} op {op}: group table configuration {got} want {want}"

    def compare_outputs(self):
        dut = self.dut
        self.compare_table()
        entry = self.pending.pop(self.cycle, None)
        drain_idle = self.model.drain_idle.pop(self.cycle, None)
        if drain_idle is not None:
            assert int(dut.idle_valid.value) == 1, f"cycle {self.cycle}: idle after drain"
            assert int(dut.idle_group.value) == drain_idle, f"cycle {self.cycle}: idle group"
            self.seen["drain_idle"] += 1
        a2t_valid = int(dut.a2t_valid.value)
        release_valid = int(dut.release_valid.value)
        rsp_valid = int(dut.cmd_rsp_valid.value)
        idle_valid = int(dut.idle_valid.value)
        if drain_idle is not None:
            idle_valid = 0
        if entry is None:
            assert (a2t_valid, release_valid, rsp_valid, idle_valid) == (0, 0, 0, 0), \
                f"cycle {self.cycle}: output with no op due"
            return
        op, exp, active = entry
        where = f"cycle {self.cycle} op {op}"
        assert a2t_valid == 1, f"{where}: a2t_valid missing"
        got = layout.unpack(layout.A2T, dut.a2t_bits.value.to_unsigned())
        want_op = layout.unpack(layout.OP, layout.pack(layout.OP, op_fields(op)))
        assert got["op"] == want_op, f"{where}: op not passed through"
        if op["kind"] in (OK_HDR, OK_RELEASE):
            assert got["cfg"] == layout.unpack(layout.GROUP_CFG,
                                               layout.pack(layout.GROUP_CFG, active)), \
                f"{where}: active configuration"
        assert got["drop"] == exp.drop, f"{where}: drop {got['drop']} want {exp.drop}, got {got}"
        assert got["slot_valid"] == int(exp.slot_valid), f"{where}: slot_valid"
        assert got["alloc_new"] == int(exp.alloc_new), f"{where}: alloc_new"
        if exp.slot_valid:
            assert got["slot"] == exp.slot, f"{where}: slot {got['slot']} want {exp.slot}"
            assert got["gen"] == exp.gen, f"{where}: gen {got['gen']} want {exp.gen}"
        assert got["ack_valid"] == int(exp.ack_valid), f"{where}: ack_valid"
        if exp.ack_valid:
            assert (got["ack_slot"], got["ack_gen"]) == (exp.ack_slot, exp.ack_gen), \
                f"{where}: ack {got['ack_slot']}/{got['ack_gen']}"
        assert got["late_mark"] == exp.late_mark, f"{where}: late mark"
        assert got["co_verdict"] == exp.verdict, \
            f"{where}: verdict {got['co_verdict']} want {exp.verdict}"
        if exp.verdict in (CV_FOLD, CV_REPLAY):
            assert (got["co_overwrite"], got["co_complete"], got["co_replay_next"]) == \
                (int(exp.overwrite), int(exp.complete), int(exp.replay_next)), \
                f"{where}: fold flags {got}"
        assert got["park_valid"] == int(exp.park_valid), f"{where}: park_valid"
        if exp.park_valid:
            assert (got["park_slot"], got["park_gen"]) == (exp.park_slot, exp.park_gen), \
                f"{where}: park {got['park_slot']}/{got['park_gen']}"

        assert release_valid == int(exp.release is not None), f"{where}: release_valid"
        if exp.release is not None:
            assert int(dut.release_slot.value) == exp.release, f"{where}: release_slot"
        assert idle_valid == int(exp.idle is not None), f"{where}: idle_valid"
        if exp.idle is not None:
            assert int(dut.idle_group.value) == exp.idle, f"{where}: idle_group"
        assert rsp_valid == int(exp.rsp is not None), f"{where}: cmd_rsp_valid"
        if exp.rsp is not None:
            rsp = layout.unpack(layout.CMD_RSP, dut.cmd_rsp_bits.value.to_unsigned())
            assert rsp == exp.rsp, f"{where}: cmd_rsp {rsp} want {exp.rsp}"
        self.checked += 1
        self.tally(op, exp)

    def tally(self, op, exp):
        kind = op["kind"]
        self.seen[("verdict", kind, exp.verdict)] += 1
        if kind == OK_HDR:
            self.seen[("drop", exp.drop)] += 1
            self.seen["alloc"] += exp.alloc_new
            self.seen["existing"] += exp.slot_valid and not exp.alloc_new
            self.seen["ack"] += exp.ack_valid
            self.seen["ack_dropped"] += exp.ack_valid and exp.drop != 0
            self.seen["late"] += exp.late_mark != MARK_NONE
            self.seen["aged"] += exp.aged
            self.seen["aged_result"] += exp.aged and op["result"]
        elif kind == OK_RELEASE:
            self.seen["release" if exp.release is not None else "release_ignored"] += 1
            self.seen["idle"] += exp.idle is not None
        elif kind == OK_WALK:
            self.seen["walk_owned"] += exp.slot_valid
            self.seen[("walk", op["walk"])] += 1
        elif kind == OK_CMD:
            self.seen[("cmd", op["cmd"], exp.rsp["status"])] += 1

    def check_counts(self):
        """Free and quarantined slots plus owned slots against the model and the total."""
        dut = self.dut
        free = int(dut.free_slots.value)
        owned = int(dut.owned_count.value)
        model_free, model_held, model_owned = self.model.counts()
        parked, held, draining = self.model.holdings()
        used = sum(entry.used for entry in self.model.groups)
        assert draining == 0, "check only with the drainer idle"
        assert free + used == self.p["slots"], f"FREE_SLOTS {free} + used {used}"
        assert owned == model_owned == used - parked - held, f"owned {owned}, model {model_owned}"
        assert free == model_free + model_held, f"FREE_SLOTS {free}"
        gens = dut.gens.value.to_unsigned()
        for slot in range(self.p["slots"]):
            got = (gens >> (slot * GEN_W)) & 0xFF
            assert got == self.model.gen[slot], f"slot {slot} generation {got}"

    async def check_status(self):
        """Software view of every group: used count, quota and state from the shadow copy."""
        dut = self.dut
        for number, entry in enumerate(self.model.groups):
            dut.status_group.value = number
            await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
            used = int(dut.status_used.value)
            quota = int(dut.status_quota.value)
            state = int(dut.status_state.value)
            assert used == entry.used, f"group {number} status used {used}, model {entry.used}"
            assert state == entry.state, f"group {number} status state {state}, model {entry.state}"
            if entry.state != GS_FREE:
                assert quota == entry.quota, f"group {number} status quota {quota}"

    # ------------------------------------------------------------ helpers

    async def create(self, group, epoch, window_log2, children=4, quota=None, is_root=1,
                     child_order=0):
        cfg = GroupCfg(epoch=epoch, children=children, window_log2=window_log2,
                       is_root=is_root, child_order=child_order)
        quota = 2 << window_log2 if quota is None else quota
        exp = await self.issue(cmd_op(group, CO_CREATE, cfg, quota, tag=group))
        assert exp.rsp["status"] == ST_OK
        return cfg

    async def release_chunk(self, group, seq, mark=MARK_NONE):
        """Releases the slot that the model says holds chunk seq."""
        for slot, owner, chunk in self.model.owned_chunks(group):
            if chunk == seq % SEQ_MOD:
                return await self.issue(release_op(group, seq, slot, self.model.gen[slot], mark))
        raise AssertionError(f"chunk {seq} of group {group} owns no slot")

    async def walk_rows(self, group, walk):
        copies = [0, 1] if walk == WALK_ABORT else [0]
        total = self.p["max_window"] * len(copies)
        results = []
        index = 0
        for pos in range(self.p["max_window"]):
            for copy in copies:
                index += 1
                results.append(await self.issue(walk_op(group, walk, pos, copy,
                                                        last=int(index == total))))
        return results


async def start(dut):
    bench = Bench(dut)
    await bench.reset()
    return bench


# ----------------------------------------------------------------------------
# Directed tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def first_chunks_any_start(dut):
    """After a create every copy is unused, so the first chunks open slots at any sequence."""
    bench = await start(dut)
    rng = random.Random(SEED)
    starts = [0, 0xFFFFFFFA, 0x7FFFFFFD, rng.getrandbits(32), 5]
    for group, first in enumerate(starts):
        cfg = await bench.create(group, epoch=0x100 + group, window_log2=2, quota=8)
        for seq in range(first, first + 8):
            exp = await bench.issue(hdr_op(group, seq, cfg.epoch, child=seq % 4))
            assert exp.alloc_new and exp.drop == 0, f"group {group} seq {seq:#x}"
        # Chunks S + 2W must wait until S is released
        exp = await bench.issue(hdr_op(group, first + 8, cfg.epoch))
        assert exp.drop == DROP["NO_SLOT"]
        # Contributions to open chunks find their slots
        exp = await bench.issue(hdr_op(group, first + 3, cfg.epoch, child=1))
        assert exp.slot_valid and not exp.alloc_new
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def released_copy_takes_next_lap(dut):
    """A released copy accepts any newer lap; the same lap is stale, an older one STALE."""
    bench = await start(dut)
    wlog = 1
    width = 1 << wlog
    cfg = await bench.create(3, epoch=7, window_log2=wlog, quota=8)
    base = 0x40
    await bench.issue(hdr_op(3, base, cfg.epoch))
    await bench.release_chunk(3, base)
    exp = await bench.issue(hdr_op(3, base, cfg.epoch, child=2))
    assert exp.drop == DROP["STALE_CHUNK"] and not exp.slot_valid
    assert exp.late_mark == MARK_NONE
    exp = await bench.issue(hdr_op(3, base - 2 * width, cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
    # a chunk two laps on opens the copy, as one that an engine below skipped
    exp = await bench.issue(hdr_op(3, base + 4 * width, cfg.epoch))
    assert exp.alloc_new
    # Owned copy: a lap ahead waits, far behind is stale and answered
    exp = await bench.issue(hdr_op(3, base + 6 * width, cfg.epoch))
    assert exp.drop == DROP["NO_SLOT"]
    exp = await bench.issue(hdr_op(3, base - 4 * width, cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def age_window_stale_chunks(dut):
    """Headers 2W or more behind the newest allocated chunk are stale, whatever their lap."""
    bench = await start(dut)
    cfg = await bench.create(2, epoch=5, window_log2=0, quota=4, is_root=0)
    newest = 0x200
    for seq in (newest - 1, newest):
        assert (await bench.issue(hdr_op(2, seq, cfg.epoch))).alloc_new
    for seq in (newest - 1, newest):
        await bench.release_chunk(2, seq)
    # 16 and 23 laps late would open the released copies
    for late in (32, 46):
        exp = await bench.issue(hdr_op(2, newest - late, cfg.epoch, child=1))
        assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
        assert not exp.slot_valid
        exp = await bench.issue(hdr_op(2, newest - late, cfg.epoch, result=1))
        assert exp.drop == DROP["RESULT_UNEXPECTED"] and exp.late_mark == MARK_NONE
    # 2W - 1 behind goes to the copy, 2W behind is stale
    exp = await bench.issue(hdr_op(2, newest - 1, cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_NONE
    exp = await bench.issue(hdr_op(2, newest - 2, cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
    # Exactly half the sequence space away is not older, so the copy decides
    exp = await bench.issue(hdr_op(2, newest + (1 << 31), cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_NONE
    exp = await bench.issue(hdr_op(2, newest + (1 << 31) + 2, cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
    assert (await bench.issue(hdr_op(2, newest + 2, cfg.epoch))).alloc_new
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def age_window_newest_and_wrap(dut):
    """The newest chunk of a position only moves forward, across the wrap, and the op
    right behind the allocation sees it."""
    bench = await start(dut)
    wlog = 2
    width = 1 << wlog
    cfg = await bench.create(3, epoch=6, window_log2=wlog, quota=8)
    top = 0x3
    # A chunk allocated out of order leaves the newest chunk alone
    assert (await bench.issue(hdr_op(3, top + width, cfg.epoch))).alloc_new
    assert (await bench.issue(hdr_op(3, top, cfg.epoch))).alloc_new
    exp = await bench.issue(hdr_op(3, top - width, cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
    # Across the wrap of the sequence
    exp = await bench.issue(hdr_op(3, (top - 3 * width) % SEQ_MOD, cfg.epoch))
    assert exp.late_mark == MARK_STALE
    await bench.release_chunk(3, top)
    top += width
    # The op right behind an allocation sees the new value, at each spacing
    for gap in (2, 3, 4):
        top += width
        assert (await bench.issue(hdr_op(3, top, cfg.epoch))).alloc_new
        exp = await bench.issue(hdr_op(3, top - 2 * width, cfg.epoch), gap=gap)
        assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE, gap
        await bench.release_chunk(3, top - width)
    # A create clears it
    await bench.release_chunk(3, top)
    exp = await bench.issue(cmd_op(3, CO_ABORT, tag=1))
    await bench.walk_rows(3, WALK_CLEAR)
    await bench.issue(cmd_op(3, CO_FREE, tag=1))
    cfg = await bench.create(3, epoch=7, window_log2=wlog, quota=8)
    assert (await bench.issue(hdr_op(3, 0x1000, cfg.epoch))).alloc_new
    exp = await bench.issue(hdr_op(3, 0x10, cfg.epoch), gap=2)
    assert exp.late_mark == MARK_STALE
    # So does a flip, even right behind the op that set it
    new_cfg = GroupCfg(epoch=8, children=4, window_log2=wlog, is_root=1)
    await bench.issue(cmd_op(3, CO_MODIFY, new_cfg, tag=2))
    await bench.release_chunk(3, 0x1000)
    await bench.walk_rows(3, WALK_CLEAR)
    await bench.issue(cmd_op(3, CO_FLIP, tag=2))
    exp = await bench.issue(hdr_op(3, 0x10, new_cfg.epoch), gap=2)
    assert exp.alloc_new
    exp = await bench.issue(hdr_op(3, 0x10 + width, new_cfg.epoch), gap=2)
    assert exp.alloc_new
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def age_window_per_position(dut):
    """One position of the window may run far ahead while another still waits for a child."""
    bench = await start(dut)
    cfg = await bench.create(4, epoch=3, window_log2=1, quota=4)
    # chunk 0 waits for a lost contribution while position 1 runs on
    assert (await bench.issue(hdr_op(4, 0, cfg.epoch))).alloc_new
    assert (await bench.issue(hdr_op(4, 1, cfg.epoch))).alloc_new
    for seq in range(3, 41, 2):
        assert (await bench.issue(hdr_op(4, seq, cfg.epoch))).alloc_new, seq
        await bench.release_chunk(4, seq - 2)
    exp = await bench.issue(hdr_op(4, 0, cfg.epoch, child=2))
    assert exp.slot_valid and exp.drop == 0
    assert (await bench.issue(hdr_op(4, 2, cfg.epoch))).alloc_new
    # while position 1 is stale 2W behind its own newest chunk
    exp = await bench.issue(hdr_op(4, 35, cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def late_packet_for_released_chunk(dut):
    """A late contribution for an aborted or expired chunk is stale, marked, and takes no slot."""
    bench = await start(dut)
    cfg = await bench.create(1, epoch=9, window_log2=2, quota=8)
    marks = [(10, MARK_TIMEOUT), (11, MARK_EXPIRED), (12, MARK_NONE), (13, MARK_POISON),
             (14, MARK_FRAMING)]
    for seq, mark in marks:
        await bench.issue(hdr_op(1, seq, cfg.epoch))
        await bench.release_chunk(1, seq, mark)
    def pooled():
        free, held, owned = bench.model.counts()
        return free + held, owned

    before = pooled()
    for seq, mark in marks:
        exp = await bench.issue(hdr_op(1, seq, cfg.epoch, child=3))
        assert exp.drop == DROP["STALE_CHUNK"]
        assert exp.late_mark == mark
        assert not exp.slot_valid
    assert pooled() == before
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def quota_cut_below_use(dut):
    """A quota cut blocks allocation until enough slots return, and takes no live slot."""
    bench = await start(dut)
    cfg = await bench.create(5, epoch=1, window_log2=3, quota=6)
    for seq in range(6):
        assert (await bench.issue(hdr_op(5, seq, cfg.epoch))).alloc_new
    assert (await bench.issue(hdr_op(5, 6, cfg.epoch))).drop == DROP["NO_SLOT"]
    exp = await bench.issue(cmd_op(5, CO_QUOTA, quota=2, tag=0x33))
    assert exp.rsp["status"] == ST_OK
    exp = await bench.issue(hdr_op(5, 7, cfg.epoch))
    assert exp.drop == DROP["NO_SLOT"]
    for seq in range(6):
        exp = await bench.issue(hdr_op(5, seq, cfg.epoch, child=1))
        assert exp.slot_valid and exp.drop == 0, "a live slot was taken"
    for seq in range(4):
        await bench.release_chunk(5, seq)
        exp = await bench.issue(hdr_op(5, 6, cfg.epoch))
        assert exp.drop == DROP["NO_SLOT"]
    await bench.release_chunk(5, 4)
    for _ in range(QUARANTINE_CYCLES):
        await bench.tick()
    assert (await bench.issue(hdr_op(5, 6, cfg.epoch))).alloc_new
    await bench.settle()
    bench.check_counts()
    await bench.check_status()


@cocotb.test()
async def quarantine_delay(dut):
    """A released slot returns to an empty pool exactly QUARANTINE_CYCLES after its release."""
    bench = await start(dut)
    slots = bench.p["slots"]
    wlog = bench.p["max_window"].bit_length() - 1
    width = 1 << wlog
    groups = -(-slots // (2 * width))
    cfgs = [await bench.create(g, epoch=1, window_log2=wlog, quota=slots) for g in range(groups)]
    for group, cfg in enumerate(cfgs):
        for seq in range(2 * width):
            if bench.model.free:
                await bench.issue(hdr_op(group, seq, cfg.epoch))
    assert not bench.model.free
    # One cycle early the pool is still empty
    await bench.release_chunk(0, 0)
    exp = await bench.issue(hdr_op(0, 2 * width, cfgs[0].epoch), gap=QUARANTINE_CYCLES - 1)
    assert exp.drop == DROP["NO_SLOT"]
    # On time the released slot is taken
    released = (await bench.release_chunk(0, 1)).release
    exp = await bench.issue(hdr_op(0, 2 * width, cfgs[0].epoch), gap=QUARANTINE_CYCLES)
    assert exp.alloc_new
    exp = await bench.issue(hdr_op(0, 2 * width + 1, cfgs[0].epoch), gap=QUARANTINE_CYCLES)
    assert exp.alloc_new and exp.slot == released
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def stale_release_ignored(dut):
    """A release whose generation or map copy no longer matches changes nothing."""
    bench = await start(dut)
    cfg = await bench.create(2, epoch=4, window_log2=2, quota=8)
    exp = await bench.issue(hdr_op(2, 100, cfg.epoch))
    slot, gen = exp.slot, exp.gen
    for wrong in ((gen - 1) % 256, (gen + 1) % 256):
        exp = await bench.issue(release_op(2, 100, slot, wrong))
        assert not exp.slot_valid and exp.release is None
    other = (slot + 1) % bench.p["slots"]
    exp = await bench.issue(release_op(2, 100, other, bench.model.gen[other]))
    assert not exp.slot_valid
    exp = await bench.issue(release_op(2, 101, slot, gen))
    assert not exp.slot_valid, "release through the wrong map copy"
    exp = await bench.issue(hdr_op(2, 100, cfg.epoch, child=1))
    assert exp.slot_valid and exp.slot == slot
    exp = await bench.issue(release_op(2, 100, slot, gen))
    assert exp.release == slot
    exp = await bench.issue(release_op(2, 100, slot, gen))
    assert exp.release is None, "double release executed"
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def ack_without_slot(dut):
    """Chunk S + W acknowledges S even when S + W itself gets no slot."""
    bench = await start(dut)
    wlog = 2
    width = 1 << wlog
    cfg = await bench.create(4, epoch=2, window_log2=wlog, quota=width)
    base = 0xFFFFFFFE
    slots = {}
    for seq in range(base, base + width):
        slots[seq % SEQ_MOD] = (await bench.issue(hdr_op(4, seq, cfg.epoch))).slot
    # Quota full
    exp = await bench.issue(hdr_op(4, base + width, cfg.epoch, child=2))
    assert exp.drop == DROP["NO_SLOT"] and exp.ack_valid
    assert exp.ack_slot == slots[base % SEQ_MOD]
    # Results and stale epochs acknowledge nothing
    exp = await bench.issue(hdr_op(4, base + width, cfg.epoch + 1, child=2))
    assert exp.drop == DROP["STALE_EPOCH"] and not exp.ack_valid
    exp = await bench.issue(hdr_op(4, base + width, cfg.epoch, child=9))
    assert exp.drop == DROP["BAD_CHILD"] and not exp.ack_valid
    # Draining
    new_cfg = GroupCfg(epoch=3, children=4, window_log2=wlog, is_root=1)
    exp = await bench.issue(cmd_op(4, CO_MODIFY, new_cfg, tag=1))
    assert exp.rsp["status"] == ST_OK and exp.rsp["used_zero"] == 0
    exp = await bench.issue(hdr_op(4, base + width + 1, cfg.epoch, child=1))
    assert exp.drop == DROP["DRAINING"] and exp.ack_valid
    assert exp.ack_slot == slots[(base + 1) % SEQ_MOD]
    exp = await bench.issue(hdr_op(4, base + 2, cfg.epoch, child=1))
    assert exp.slot_valid, "draining group must finish chunks in flight"
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def ack_with_empty_pool(dut):
    """The ack also travels when the shared pool, not the quota, refuses S + W."""
    bench = await start(dut)
    slots = bench.p["slots"]
    wlog = bench.p["max_window"].bit_length() - 1
    width = 1 << wlog
    cfg = await bench.create(0, epoch=1, window_log2=wlog, quota=slots)
    first = (await bench.issue(hdr_op(0, 0, cfg.epoch))).slot
    group = 1
    while bench.model.free:
        filler = await bench.create(group, epoch=1, window_log2=wlog, quota=slots)
        for seq in range(2 * width):
            if bench.model.free:
                assert (await bench.issue(hdr_op(group, seq, filler.epoch))).alloc_new
        group += 1
    exp = await bench.issue(hdr_op(0, width, cfg.epoch, child=3))
    assert exp.drop == DROP["NO_SLOT"] and exp.ack_valid and exp.ack_slot == first
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def abort_and_clear_walk(dut):
    """Abort blocks the group, the walk hands over owned slots, the clear walk resets the map."""
    bench = await start(dut)
    group = 6
    cfg = await bench.create(group, epoch=0x55, window_log2=2, quota=8)
    base = 0x1234
    for seq in range(base, base + 8):
        await bench.issue(hdr_op(group, seq, cfg.epoch))
    await bench.release_chunk(group, base + 1)
    exp = await bench.issue(cmd_op(group, CO_ABORT, tag=9))
    assert exp.rsp == {"group": group, "cmd": CO_ABORT, "tag": 9, "status": ST_OK,
                       "used_zero": 0, "walk": 0, "walk_last": 0, "is_walk": 0}
    exp = await bench.issue(hdr_op(group, base + 9, cfg.epoch))
    assert exp.drop == DROP["GROUP_ABORTING"] and not exp.ack_valid
    exp = await bench.issue(hdr_op(group, base + 2, cfg.epoch))
    assert exp.drop == DROP["GROUP_ABORTING"] and not exp.slot_valid

    walk = await bench.walk_rows(group, WALK_ABORT)
    assert [r.rsp["walk_last"] for r in walk] == [0] * (len(walk) - 1) + [1]
    walked = [r for r in walk if r.slot_valid]
    assert len(walked) == 7
    owned = {slot: chunk for slot, _, chunk in bench.model.owned_chunks(group)}
    assert sorted(r.slot for r in walked) == sorted(owned)
    idle = None
    for result in walked:
        exp = await bench.issue(release_op(group, owned[result.slot], result.slot, result.gen))
        assert exp.release == result.slot
        idle = exp.idle
    assert idle == group and bench.model.groups[group].used == 0

    clear = await bench.walk_rows(group, WALK_CLEAR)
    assert clear[-1].rsp["walk_last"] == 1 and clear[-1].rsp["used_zero"] == 1
    exp = await bench.issue(cmd_op(group, CO_FREE, tag=9))
    assert exp.rsp["status"] == ST_OK
    exp = await bench.issue(hdr_op(group, base, cfg.epoch))
    assert exp.drop == DROP["GROUP_FREE"]

    # Re-created group starts from unused copies at any sequence
    cfg = await bench.create(group, epoch=0x56, window_log2=1, quota=4)
    for seq in (base + 1, base + 2):
        assert (await bench.issue(hdr_op(group, seq, cfg.epoch))).alloc_new
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def modify_flip_and_retire(dut):
    """Modify drains, the clear walk and flip start the new epoch, retire frees the group."""
    bench = await start(dut)
    group = 7
    cfg = await bench.create(group, epoch=20, window_log2=2, quota=8, is_root=0)
    for seq in range(30, 34):
        await bench.issue(hdr_op(group, seq, cfg.epoch))
    new_cfg = GroupCfg(epoch=21, children=2, window_log2=1, is_root=1)
    exp = await bench.issue(cmd_op(group, CO_MODIFY, GroupCfg(epoch=20, children=2), tag=1))
    assert exp.rsp["status"] == ST_BAD_ARG
    exp = await bench.issue(cmd_op(group, CO_MODIFY, new_cfg, tag=2))
    assert exp.rsp["status"] == ST_OK
    exp = await bench.issue(cmd_op(group, CO_RETIRE, tag=3))
    assert exp.rsp["status"] == ST_BAD_STATE
    exp = await bench.issue(hdr_op(group, 31, cfg.epoch, child=1, result=1))
    assert exp.slot_valid, "parent's result for a chunk in flight"
    exp = await bench.issue(hdr_op(group, 36, new_cfg.epoch))
    assert exp.drop == DROP["STALE_EPOCH"]
    idle = None
    for seq in range(30, 34):
        idle = (await bench.release_chunk(group, seq)).idle
    assert idle == group
    await bench.walk_rows(group, WALK_CLEAR)
    exp = await bench.issue(cmd_op(group, CO_FLIP, tag=2))
    assert exp.rsp["status"] == ST_OK
    exp = await bench.issue(hdr_op(group, 31, cfg.epoch))
    assert exp.drop == DROP["STALE_EPOCH"]
    exp = await bench.issue(hdr_op(group, 31, new_cfg.epoch, child=1, result=1))
    assert exp.drop == DROP["RESULT_AT_ROOT"]
    exp = await bench.issue(hdr_op(group, 31, new_cfg.epoch, child=1))
    assert exp.alloc_new, "new epoch opens slots at any sequence"
    exp = await bench.issue(hdr_op(group, 31, new_cfg.epoch, child=2))
    assert exp.drop == DROP["BAD_CHILD"]

    exp = await bench.issue(cmd_op(group, CO_RETIRE, tag=4))
    assert exp.rsp["status"] == ST_OK and exp.rsp["used_zero"] == 0
    idle = (await bench.release_chunk(group, 31)).idle
    assert idle == group
    await bench.walk_rows(group, WALK_CLEAR)
    await bench.issue(cmd_op(group, CO_FREE, tag=4))
    exp = await bench.issue(cmd_op(group, CO_QUOTA, quota=3))
    assert exp.rsp["status"] == ST_BAD_STATE
    exp = await bench.issue(cmd_op(group, CO_CREATE, GroupCfg(epoch=1, children=0), 2))
    assert exp.rsp["status"] == ST_BAD_ARG
    wide = GroupCfg(epoch=1, children=1, window_log2=bench.p["max_window"].bit_length())
    exp = await bench.issue(cmd_op(group, CO_CREATE, wide, 2))
    assert exp.rsp["status"] == ST_BAD_ARG
    await bench.create(group, epoch=1, window_log2=0, children=1)
    exp = await bench.issue(cmd_op(group, CO_CREATE, GroupCfg(epoch=2, children=1), 2))
    assert exp.rsp["status"] == ST_BAD_STATE
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def other_kinds_pass_through(dut):
    """ACK, SENT and the other slot ops leave the allocator state alone."""
    bench = await start(dut)
    cfg = await bench.create(0, epoch=3, window_log2=2)
    await bench.issue(hdr_op(0, 1, cfg.epoch))
    before = bench.model.counts()
    for kind in (OK_ACK, OK_SENT):
        exp = await bench.issue({"kind": kind, "group": 0})
        assert not exp.slot_valid and exp.drop == 0
    assert bench.model.counts()[2] == before[2]
    await bench.settle()
    bench.check_counts()


# ----------------------------------------------------------------------------
# Child order
# ----------------------------------------------------------------------------


async def replay_chain(bench, group, slot):
    """Replays the chunk's parked children in order, releasing each parking slot."""
    results = []
    while True:
        exp = await bench.issue(replay_op(group, slot, bench.model.gen[slot]))
        if exp.verdict != CV_REPLAY:
            return results
        results.append(exp)
        rel = await bench.issue(prel_op(group, exp.park_slot, exp.park_gen))
        assert rel.idle is None or bench.model.groups[group].state != GS_ACTIVE


@cocotb.test()
async def co_fold_in_order(dut):
    """Children in order fold on arrival, later copies are duplicates, other shapes mismatch."""
    bench = await start(dut)
    cfg = await bench.create(2, epoch=5, window_log2=2, children=4, quota=8, child_order=1)
    exp = await bench.issue(hdr_op(2, 40, cfg.epoch, child=0))
    assert exp.alloc_new and exp.verdict == CV_FOLD and exp.overwrite and not exp.complete
    chunk = exp.slot
    for child in (1, 2, 3):
        exp = await bench.issue(hdr_op(2, 40, cfg.epoch, child=child))
        assert exp.verdict == CV_FOLD and exp.slot == chunk and not exp.overwrite
        assert exp.complete == (child == 3)
    # A complete chunk leaves every later contribution to the tracker
    exp = await bench.issue(hdr_op(2, 40, cfg.epoch, child=2))
    assert exp.verdict == CV_NONE and exp.slot_valid
    exp = await bench.issue(hdr_op(2, 41, cfg.epoch, child=0))
    chunk = exp.slot
    exp = await bench.issue(hdr_op(2, 41, cfg.epoch, child=0))
    assert exp.verdict == CV_DROP and exp.drop == DROP["DUPLICATE"]
    exp = await bench.issue(hdr_op(2, 41, cfg.epoch, child=1, length=128))
    assert exp.verdict == CV_DROP and exp.drop == DROP["MISMATCH"]
    exp = await bench.issue(hdr_op(2, 41, cfg.epoch, child=1, dtype=DT_FP32))
    assert exp.drop == DROP["MISMATCH"]
    # Results, INT32 sums and min or max chunks keep the normal rules
    exp = await bench.issue(hdr_op(2, 41, cfg.epoch, child=1, result=1))
    assert exp.verdict == CV_NONE
    exp = await bench.issue(hdr_op(2, 42, cfg.epoch, child=3, dtype=DT_INT32))
    assert exp.alloc_new and exp.verdict == CV_NONE
    exp = await bench.issue(hdr_op(2, 42, cfg.epoch, child=1, dtype=DT_INT32))
    assert exp.verdict == CV_NONE and exp.slot_valid
    exp = await bench.issue(hdr_op(2, 43, cfg.epoch, child=2, opcode=RED_MAX))
    assert exp.alloc_new and exp.verdict == CV_NONE
    # A normal group never parks
    plain = await bench.create(3, epoch=5, window_log2=2, children=4, quota=8)
    exp = await bench.issue(hdr_op(3, 7, plain.epoch, child=3))
    assert exp.alloc_new and exp.verdict == CV_NONE and not exp.park_valid
    for seq, group in ((40, 2), (41, 2), (42, 2), (43, 2), (7, 3)):
        await bench.release_chunk(group, seq)
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def co_park_and_replay(dut):
    """Reverse order parks, child 0 folds, replays drain the parked children in order."""
    bench = await start(dut)
    cfg = await bench.create(4, epoch=9, window_log2=1, children=5, quota=8, child_order=1)
    exp = await bench.issue(hdr_op(4, 100, cfg.epoch, child=4))
    assert exp.verdict == CV_OPEN_PARK and exp.alloc_new and exp.park_valid
    assert exp.park_slot != exp.slot
    chunk, chunk_gen = exp.slot, exp.gen
    for child in (2, 3):
        exp = await bench.issue(hdr_op(4, 100, cfg.epoch, child=child))
        assert exp.verdict == CV_PARK and exp.slot == chunk and exp.park_valid
    exp = await bench.issue(hdr_op(4, 100, cfg.epoch, child=3))
    assert exp.verdict == CV_DROP and exp.drop == DROP["DUPLICATE"], "parked child sent again"
    assert bench.model.groups[4].used == 4
    # Nothing parked at the cursor yet
    exp = await bench.issue(replay_op(4, chunk, chunk_gen))
    assert exp.verdict == CV_DROP and not exp.slot_valid
    exp = await bench.issue(hdr_op(4, 100, cfg.epoch, child=0))
    assert exp.verdict == CV_FOLD and exp.overwrite and not exp.replay_next
    exp = await bench.issue(hdr_op(4, 100, cfg.epoch, child=1))
    assert exp.verdict == CV_FOLD and exp.replay_next
    # A replay with an old generation is refused
    exp = await bench.issue(replay_op(4, chunk, (chunk_gen - 1) % 256))
    assert exp.verdict == CV_DROP
    replays = await replay_chain(bench, 4, chunk)
    assert [r.complete for r in replays] == [False, False, True]
    assert [r.replay_next for r in replays] == [True, True, False]
    assert bench.model.groups[4].used == 1
    exp = await bench.issue(hdr_op(4, 100, cfg.epoch, child=2))
    assert exp.verdict == CV_NONE, "complete chunk"
    await bench.release_chunk(4, 100)
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def co_open_park_room(dut):
    """An open-park needs two slots of quota and pool, a park one."""
    bench = await start(dut)
    slots = bench.p["slots"]
    cfg = await bench.create(1, epoch=3, window_log2=2, children=4, quota=1, child_order=1)
    exp = await bench.issue(hdr_op(1, 10, cfg.epoch, child=2))
    assert exp.verdict == CV_DROP and exp.drop == DROP["NO_SLOT"] and not exp.slot_valid
    exp = await bench.issue(hdr_op(1, 10, cfg.epoch, child=0))
    assert exp.verdict == CV_FOLD and exp.alloc_new
    exp = await bench.issue(hdr_op(1, 10, cfg.epoch, child=2))
    assert exp.verdict == CV_DROP and exp.drop == DROP["NO_SLOT"] and exp.slot_valid
    await bench.issue(cmd_op(1, CO_QUOTA, quota=slots))
    # Fill the pool from other groups until one slot is left
    wlog = bench.p["max_window"].bit_length() - 1
    fillers = []
    while len(bench.model.free) > 1:
        group = 6 + len(fillers)
        filler = await bench.create(group, epoch=3, window_log2=wlog, quota=slots)
        fillers.append(group)
        for seq in range(2 << wlog):
            if len(bench.model.free) > 1:
                assert (await bench.issue(hdr_op(group, seq, filler.epoch))).alloc_new
    await bench.settle()
    exp = await bench.issue(hdr_op(1, 11, cfg.epoch, child=3))
    assert exp.verdict == CV_DROP and exp.drop == DROP["NO_SLOT"], "one free slot"
    exp = await bench.issue(hdr_op(1, 10, cfg.epoch, child=3))
    assert exp.verdict == CV_PARK, "a park needs one"
    exp = await bench.issue(hdr_op(1, 10, cfg.epoch, child=2))
    assert exp.verdict == CV_DROP and exp.drop == DROP["NO_SLOT"], "pool empty"
    # Two released slots come back past quarantine, and the open-park takes both
    await bench.release_chunk(6, 0)
    await bench.release_chunk(6, 1)
    for _ in range(2):
        await bench.tick()
    for _ in range(QUARANTINE_CYCLES):
        await bench.tick()
    exp = await bench.issue(hdr_op(1, 11, cfg.epoch, child=3))
    assert exp.verdict == CV_OPEN_PARK
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def co_open_park_heads_refill(dut):
    """Three open-parks take two slots each while one free slot waits behind the heads and
    released slots return between them, and a fourth open-park still finds both slots."""
    bench = await start(dut)
    # The issue times below are those of two cycles between ops
    bench.spacing = 2
    slots = bench.p["slots"]
    cfg = await bench.create(1, epoch=3, window_log2=2, children=4, quota=slots, child_order=1)

    # Pool down to five free slots, nothing in quarantine
    wlog = bench.p["max_window"].bit_length() - 1
    fillers = []
    while len(bench.model.free) > 5:
        group = 6 + len(fillers)
        filler = await bench.create(group, epoch=3, window_log2=wlog, quota=slots)
        fillers.append(group)
        for seq in range(2 << wlog):
            if len(bench.model.free) > 5:
                assert (await bench.issue(hdr_op(group, seq, filler.epoch))).alloc_new
    await bench.settle()
    assert bench.model.counts()[:2] == (5, 0)

    # Three releases two cycles apart leave quarantine one cycle after the
    # decide cycles of the first three open-parks, so each returns between two
    # double takes
    released = []
    for seq in range(3):
        exp = await bench.release_chunk(fillers[0], seq)
        released.append(bench.last_issue)
        assert exp.release is not None
    issued = []
    for seq in range(10, 13):
        gap = 10 if seq == 10 else 2
        exp = await bench.issue(hdr_op(1, seq, cfg.epoch, child=3), gap=gap)
        issued.append(bench.last_issue)
        assert exp.verdict == CV_OPEN_PARK and exp.alloc_new and exp.park_valid
    assert [cycle - released[0] for cycle in released + issued] == [0, 2, 4, 14, 16, 18]

    # One slot left and the third release joining it, so two are free past
    # quarantine in the next decide cycle and child 3 opens its chunk and parks
    assert len(bench.model.free) == 1 and len(bench.model.held) == 1
    used = bench.model.groups[1].used
    exp = await bench.issue(hdr_op(1, 13, cfg.epoch, child=3), gap=2)
    assert bench.last_issue - released[0] == 20
    assert exp.drop == 0 and exp.verdict == CV_OPEN_PARK
    assert exp.alloc_new and exp.park_valid and exp.park_slot != exp.slot
    assert bench.model.groups[1].used == used + 2 and not bench.model.free
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def co_release_drains(dut):
    """Aborted chunks with parked entries drain one entry per cycle, then the group goes idle."""
    bench = await start(dut)
    slots = bench.p["slots"]
    children = min(bench.p["max_children"], 12)
    cfg = await bench.create(5, epoch=2, window_log2=2, children=children, quota=slots,
                             child_order=1)
    for seq in (20, 21, 22):
        for child in range(children - 1, 0, -1):
            exp = await bench.issue(hdr_op(5, seq, cfg.epoch, child=child))
            assert exp.verdict in (CV_OPEN_PARK, CV_PARK)
    # One replay held when the abort comes, released afterwards
    exp = await bench.issue(hdr_op(5, 22, cfg.epoch, child=0))
    assert exp.replay_next
    held = await bench.issue(replay_op(5, exp.slot, exp.gen))
    assert held.verdict == CV_REPLAY
    await bench.issue(cmd_op(5, CO_ABORT, tag=1))
    walked = [r for r in await bench.walk_rows(5, WALK_ABORT) if r.slot_valid]
    chunks = {slot: chunk for slot, _, chunk in bench.model.owned_chunks(5)}
    for result in walked:
        exp = await bench.issue(release_op(5, chunks[result.slot], result.slot, result.gen),
                                gap=2)
        assert exp.release == result.slot and exp.idle is None
    assert bench.model.drain_busy()
    exp = await bench.issue(prel_op(5, held.park_slot, held.park_gen))
    # A parking release of a slot already released is refused by its generation
    while bench.model.drain_busy():
        await bench.tick()
    await bench.settle()
    assert bench.model.groups[5].used == 0
    assert bench.seen["drain_idle"] + int(exp.idle is not None) == 1
    assert bench.model.drained == 3 * (children - 1) - 1
    await bench.walk_rows(5, WALK_CLEAR)
    await bench.issue(cmd_op(5, CO_FREE, tag=1))
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def co_back_to_back(dut):
    """Ops two cycles apart on one row and group, with the drainer taking the gaps."""
    bench = await start(dut)
    cfg = await bench.create(0, epoch=1, window_log2=0, children=4, quota=12, child_order=1)
    other = await bench.create(1, epoch=1, window_log2=0, children=4, quota=12, child_order=1)
    order = [3, 1, 2, 0]
    for seq in range(3):
        for child in order:
            await bench.issue(hdr_op(0, seq, cfg.epoch, child=child), gap=2)
            await bench.issue(hdr_op(1, seq, other.epoch, child=child), gap=2)
        if seq < 2:
            # Release the chunk of group 1 with entries parked, draining under traffic
            slot = [s for s, _, c in bench.model.owned_chunks(1) if c == seq][0]
            await bench.issue(release_op(1, seq, slot, bench.model.gen[slot]), gap=2)
            await bench.issue(hdr_op(0, seq, cfg.epoch, child=1), gap=2)
            await bench.issue(hdr_op(0, seq, cfg.epoch, child=3), gap=3)
    await bench.settle()
    for group in (0, 1):
        for slot, _, seq in list(bench.model.owned_chunks(group)):
            await replay_chain(bench, group, slot)
            await bench.issue(release_op(group, seq, slot, bench.model.gen[slot]))
    await bench.settle()
    bench.check_counts()


@cocotb.test()
async def co_drain_at_full_rate(dut):
    """An abort drains parked chunks while another group sends one op every two cycles."""
    bench = await start(dut)
    slots = bench.p["slots"]
    children = min(bench.p["max_children"], 8)
    chunks = 3
    cfg = await bench.create(5, epoch=2, window_log2=2, children=children, quota=slots,
                             child_order=1)
    busy = await bench.create(6, epoch=4, window_log2=2, children=4, quota=4, child_order=1)
    rng = random.Random(SEED + 7)

    def traffic():
        # Folds, parks and duplicates on four chunks of the busy group, so the
        # directory is read and written on every op
        return hdr_op(6, rng.randrange(4), busy.epoch, child=rng.randrange(4))

    for seq in range(20, 20 + chunks):
        for child in range(children - 1, 0, -1):
            exp = await bench.issue(hdr_op(5, seq, cfg.epoch, child=child))
            assert exp.verdict in (CV_OPEN_PARK, CV_PARK)
    await bench.issue(cmd_op(5, CO_ABORT, tag=1))
    owned = {slot: chunk for slot, _, chunk in bench.model.owned_chunks(5)}
    assert len(owned) == chunks
    start_cycle = bench.cycle
    gaps_before = bench.gaps
    for slot, chunk in owned.items():
        await bench.issue(traffic())
        exp = await bench.issue(release_op(5, chunk, slot, bench.model.gen[slot]))
        assert exp.release == slot and exp.idle is None
    # One op every two cycles from here on until the group goes idle
    entries = children - 1
    # First release and its FIFO push, each chunk's pop, row read, entries and
    # own release, then the idle output
    bound = 12 + chunks * (2 + GAP_WAIT + 6 + 2 * (entries + 1))
    while bench.seen["drain_idle"] == 0:
        assert bench.cycle - start_cycle <= bound, \
            f"drain not done {bench.cycle - start_cycle} cycles after the first release"
        await bench.issue(traffic(), gap=2)
    elapsed = bench.cycle - start_cycle
    dut._log.info("drain of %d chunks with %d entries each: %d cycles, bound %d, %d gaps",
                  chunks, entries, elapsed, bound, bench.gaps - gaps_before)
    # The directory read port is free in every other cycle at two cycles
    # between ops, so the drainer asks for no gap
    if getattr(bench, "spacing", 2) == 2:
        assert bench.gaps == gaps_before, "a gap was asked for at one op every two cycles"
    assert bench.model.drained == chunks * entries
    assert bench.model.groups[5].used == 0
    await bench.settle()
    await bench.walk_rows(5, WALK_CLEAR)
    await bench.issue(cmd_op(5, CO_FREE, tag=1))
    for slot, _, chunk in list(bench.model.owned_chunks(6)):
        await bench.issue(release_op(6, chunk, slot, bench.model.gen[slot]))
    await bench.settle()
    dut._log.info("free %d model %s parked %s", int(dut.free_slots.value), bench.model.counts(),
                  bench.model.holdings())
    bench.check_counts()


# ----------------------------------------------------------------------------
# Random traffic
# ----------------------------------------------------------------------------


class Traffic:
    """Random headers, releases, quota changes, reconfigurations and aborts."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.groups = min(bench.p["groups"], 8)
        self.base = {}
        self.script = {}
        self.epoch = {}
        self.tags = 0

    def random_cfg(self, epoch):
        rng = self.rng
        max_log = self.bench.p["max_window"].bit_length() - 1
        return GroupCfg(epoch=epoch, children=rng.randint(1, self.bench.p["max_children"]),
                        window_log2=rng.randint(0, max_log), is_root=rng.getrandbits(1))

    async def create(self, group):
        rng = self.rng
        epoch = rng.getrandbits(16)
        cfg = self.random_cfg(epoch)
        quota = rng.randint(1, 3 << cfg.window_log2)
        self.epoch[group] = epoch
        self.base[group] = rng.getrandbits(32)
        await self.bench.issue(cmd_op(group, CO_CREATE, cfg, quota, tag=group))

    def pick_header(self, group):
        """Mostly the current window and the one before it, sometimes far off."""
        rng = self.rng
        cfg = self.bench.model.active(group)
        width = 1 << cfg.window_log2
        roll = rng.random()
        if roll < 0.65:
            offset = rng.randrange(width)
        elif roll < 0.85:
            offset = -rng.randint(1, width)
        else:
            offset = rng.randint(-8 * width, 8 * width)
        seq = (self.base[group] + offset) % SEQ_MOD
        epoch = cfg.epoch if rng.random() < 0.95 else rng.getrandbits(16)
        child = rng.randrange(cfg.children) if rng.random() < 0.97 else cfg.children
        result = int(rng.random() < 0.05)
        if rng.random() < 0.08:
            self.base[group] = (self.base[group] + 1) % SEQ_MOD
        return hdr_op(group, seq, epoch, child, result)

    def pick_release(self):
        """Mostly chunks behind the window, as their last receipts would release them."""
        rng = self.rng
        model = self.bench.model
        owned = model.owned_chunks()
        if not owned:
            return None
        def behind(entry):
            width = 1 << model.active(entry[1]).window_log2
            return (self.base[entry[1]] - width - 1 - entry[2]) % SEQ_MOD < SEQ_MOD // 2

        old = [entry for entry in owned if behind(entry)]
        slot, group, seq = rng.choice(old if old and rng.random() < 0.95 else owned)
        gen = model.gen[slot]
        if rng.random() < 0.1:
            gen = (gen + rng.choice((-1, 1, 2))) % 256
        if rng.random() < 0.05:
            seq = (seq + 1) % SEQ_MOD
        mark = rng.choice((MARK_NONE, MARK_NONE, MARK_TIMEOUT, MARK_POISON, MARK_FRAMING,
                           MARK_EXPIRED))
        return release_op(group, seq, slot, gen, mark)

    def start_change(self, group):
        rng = self.rng
        model = self.bench.model
        state = model.groups[group].state
        if state != GS_ACTIVE or group in self.script:
            return None
        self.tags = (self.tags + 1) % 256
        choice = rng.random()
        if choice < 0.4:
            epoch = (self.epoch[group] + 1) % 65536
            self.epoch[group] = epoch
            self.script[group] = "modify"
            return cmd_op(group, CO_MODIFY, self.random_cfg(epoch), tag=self.tags)
        if choice < 0.7:
            self.script[group] = "abort"
            return cmd_op(group, CO_ABORT, tag=self.tags)
        if choice < 0.8:
            self.script[group] = "retire"
            return cmd_op(group, CO_RETIRE, tag=self.tags)
        return cmd_op(group, CO_QUOTA, quota=rng.randint(0, 12), tag=self.tags)

    async def advance_script(self, group):
        """Next step of a running change once the group has no owned slot."""
        bench = self.bench
        model = bench.model
        kind = self.script[group]
        entry = model.groups[group]
        if kind == "abort" and entry.used:
            # Walk results come back as releases, as the tracker would spawn them
            walked = [r for r in await bench.walk_rows(group, WALK_ABORT) if r.slot_valid]
            chunks = {slot: chunk for slot, _, chunk in model.owned_chunks(group)}
            for result in walked:
                await bench.issue(release_op(group, chunks[result.slot], result.slot,
                                             result.gen), gap=self.gap())
            return
        if entry.used:
            return
        await bench.walk_rows(group, WALK_CLEAR)
        if kind == "modify":
            await bench.issue(cmd_op(group, CO_FLIP, tag=self.tags))
        else:
            await bench.issue(cmd_op(group, CO_FREE, tag=self.tags))
        del self.script[group]

    def gap(self):
        spacing = self.bench.spacing
        return spacing if self.rng.random() < 0.8 else self.rng.randint(spacing + 1, 5)

    async def run(self, ops):
        bench = self.bench
        rng = self.rng
        for group in range(self.groups):
            await self.create(group)
        for count in range(ops):
            group = rng.randrange(self.groups)
            state = bench.model.groups[group].state
            roll = rng.random()
            if state == GS_FREE:
                if roll < 0.2:
                    await self.create(group)
                elif roll < 0.3:
                    await bench.issue(hdr_op(group, rng.getrandbits(32), rng.getrandbits(16)))
                continue
            if group in self.script and roll < 0.05:
                await self.advance_script(group)
                continue
            if roll < 0.72:
                await bench.issue(self.pick_header(group), gap=self.gap())
            elif roll < 0.9:
                op = self.pick_release()
                if op is not None:
                    await bench.issue(op, gap=self.gap())
            elif roll < 0.92:
                op = self.start_change(group)
                if op is not None:
                    await bench.issue(op, gap=self.gap())
                    if self.script.get(group) == "abort":
                        await self.advance_script(group)
            else:
                await bench.issue({"kind": rng.choice((OK_ACK, OK_SENT)), "group": group})
            if count % 500 == 499:
                await bench.settle()
                bench.check_counts()
        await bench.settle()
        bench.check_counts()


@cocotb.test()
async def random_traffic(dut):
    """Random mixed ops on several groups, every output and the slot totals checked."""
    bench = await start(dut)
    traffic = Traffic(bench, random.Random(SEED + 1))
    await traffic.run(12000)
    dut._log.info("ops checked: %d", bench.checked)
    for key, count in sorted(bench.seen.items(), key=str):
        dut._log.info("  %-40s %d", key, count)
    assert bench.checked > 10000
    # The traffic must have reached every outcome it is meant to check
    for name in ("GROUP_FREE", "GROUP_ABORTING", "STALE_EPOCH", "BAD_CHILD", "NO_SLOT",
                 "DRAINING", "STALE_CHUNK", "RESULT_UNEXPECTED", "NONE"):
        assert bench.seen[("drop", DROP[name])] > 0, f"no header dropped as {name}"
    for name in ("alloc", "existing", "ack", "ack_dropped", "late", "aged", "aged_result",
                 "release",
                 "release_ignored", "idle", "walk_owned"):
        assert bench.seen[name] > 0, f"no {name} outcome"
    for cmd in (CO_CREATE, CO_MODIFY, CO_RETIRE, CO_ABORT, CO_QUOTA, CO_FLIP, CO_FREE):
        assert bench.seen[("cmd", cmd, ST_OK)] > 0, f"command {cmd} never completed"
    assert bench.seen[("walk", WALK_CLEAR)] > 0
    await bench.check_status()


@cocotb.test()
async def reset_under_traffic(dut):
    """A reset in mid-traffic clears every owner, and the first op after init is exact."""
    bench = await start(dut)
    traffic = Traffic(bench, random.Random(SEED + 2))
    await traffic.run(600)
    await bench.issue(hdr_op(0, 1, bench.model.active(0).epoch))
    dut.g2a_valid.value = 0
    await bench.reset(cycles=2)
    exp = await bench.issue(hdr_op(0, 1, 0))
    assert exp.drop == DROP["GROUP_FREE"]
    cfg = await bench.create(0, epoch=8, window_log2=2)
    exp = await bench.issue(hdr_op(0, 1, cfg.epoch))
    assert exp.alloc_new and exp.slot == 0 and exp.gen == 1
    await bench.settle()
    bench.check_counts()


# ----------------------------------------------------------------------------
# One op per cycle
# ----------------------------------------------------------------------------


async def cycle_start(dut):
    bench = await start(dut)
    bench.spacing = 1
    return bench


async def abort_group(bench, group, tag=0x77):
    """Abort, hand back every owned slot, clear the rows and free the group."""
    exp = await bench.issue(cmd_op(group, CO_ABORT, tag=tag))
    assert exp.rsp["status"] == ST_OK
    if bench.model.groups[group].used:
        walked = [r for r in await bench.walk_rows(group, WALK_ABORT) if r.slot_valid]
        chunks = {slot: chunk for slot, _, chunk in bench.model.owned_chunks(group)}
        idle = None
        for result in walked:
            idle = (await bench.issue(release_op(group, chunks[result.slot], result.slot,
                                                 result.gen))).idle
        assert idle == group
    assert bench.model.groups[group].used == 0
    await bench.walk_rows(group, WALK_CLEAR)
    exp = await bench.issue(cmd_op(group, CO_FREE, tag=tag))
    assert exp.rsp["status"] == ST_OK


async def quiesce(bench):
    await bench.settle()
    bench.check_counts()
    await bench.check_status()


@cocotb.test()
async def cycle_header_behind_create(dut):
    """The group table passes the row of a create to the header one cycle behind it,
    so a header of the last epoch is stale (case C1, as far as the table goes)."""
    bench = await cycle_start(dut)
    group = 3
    cfg = await bench.create(group, epoch=0x10, window_log2=1, quota=4)
    assert (await bench.issue(hdr_op(group, 0, cfg.epoch))).alloc_new
    await abort_group(bench, group, tag=1)
    new_cfg = GroupCfg(epoch=0x11, children=4, window_log2=1, is_root=1)
    exp = await bench.issue(cmd_op(group, CO_CREATE, new_cfg, 4, tag=1))
    assert exp.rsp["status"] == ST_OK
    exp = await bench.issue(hdr_op(group, 0, cfg.epoch), gap=1)
    assert exp.drop == DROP["STALE_EPOCH"] and not exp.slot_valid
    exp = await bench.issue(hdr_op(group, 0, new_cfg.epoch), gap=1)
    assert exp.alloc_new
    # A modify right behind the create writes the pending copy of that row
    other = GroupCfg(epoch=0x12, children=2, window_log2=0, is_root=1)
    exp = await bench.issue(cmd_op(5, CO_CREATE, cfg, 4, tag=2))
    exp = await bench.issue(cmd_op(5, CO_MODIFY, other, tag=2), gap=1)
    assert exp.rsp["status"] == ST_OK
    await bench.walk_rows(5, WALK_CLEAR)
    exp = await bench.issue(cmd_op(5, CO_FLIP, tag=2))
    exp = await bench.issue(hdr_op(5, 0, other.epoch, child=1), gap=1)
    assert exp.alloc_new
    await abort_group(bench, group, tag=3)
    await abort_group(bench, 5, tag=4)
    await quiesce(bench)


@cocotb.test()
async def cycle_header_behind_modify(dut):
    """A first arrival one or two cycles behind a modify finds the group draining, so
    the drain sees zero use and the flip goes ahead (case C2)."""
    bench = await cycle_start(dut)
    group = 4
    for distance in (2, 1):
        cfg = await bench.create(group, epoch=0x30 + distance, window_log2=1, children=2,
                                 quota=4)
        new_cfg = GroupCfg(epoch=0x40 + distance, children=2, window_log2=1)
        exp = await bench.issue(cmd_op(group, CO_MODIFY, new_cfg, tag=distance))
        assert exp.rsp["status"] == ST_OK and exp.rsp["used_zero"] == 1
        exp = await bench.issue(hdr_op(group, 0, cfg.epoch, child=1), gap=distance)
        assert exp.drop == DROP["DRAINING"] and not exp.slot_valid
        assert bench.model.groups[group].used == 0
        await bench.walk_rows(group, WALK_CLEAR)
        exp = await bench.issue(cmd_op(group, CO_FLIP, tag=distance))
        assert exp.rsp["status"] == ST_OK
        exp = await bench.issue(hdr_op(group, 0, cfg.epoch, child=1))
        assert exp.drop == DROP["STALE_EPOCH"]
        exp = await bench.issue(hdr_op(group, 0, new_cfg.epoch, child=1))
        assert exp.alloc_new
        await abort_group(bench, group, tag=distance)
        await quiesce(bench)


@cocotb.test()
async def cycle_allocations_share_count(dut):
    """Allocations one and two cycles apart both count, a quota change is seen by the
    next op, and an abort right behind an allocation finds the slot in use (case C3)."""
    bench = await cycle_start(dut)
    group = 5
    for distance in (2, 1):
        cfg = await bench.create(group, epoch=0x50 + distance, window_log2=2, quota=8)
        first = await bench.issue(hdr_op(group, 0, cfg.epoch))
        second = await bench.issue(hdr_op(group, 1, cfg.epoch), gap=distance)
        assert first.alloc_new and second.alloc_new and first.slot != second.slot
        assert bench.model.groups[group].used == 2
        # Quota cut to the use, then raised, each right ahead of a first arrival
        exp = await bench.issue(cmd_op(group, CO_QUOTA, quota=2, tag=1))
        assert exp.rsp["status"] == ST_OK
        exp = await bench.issue(hdr_op(group, 2, cfg.epoch), gap=distance)
        assert exp.drop == DROP["NO_SLOT"]
        exp = await bench.issue(cmd_op(group, CO_QUOTA, quota=3, tag=2))
        exp = await bench.issue(hdr_op(group, 2, cfg.epoch), gap=distance)
        assert exp.alloc_new
        await bench.settle()
        await bench.check_status()
        await abort_group(bench, group, tag=distance)
        await quiesce(bench)

    # Abort one cycle behind an allocation
    cfg = await bench.create(group, epoch=0x5F, window_log2=2, quota=8)
    exp = await bench.issue(hdr_op(group, 1, cfg.epoch, child=1))
    assert exp.alloc_new
    exp = await bench.issue(cmd_op(group, CO_ABORT, tag=9), gap=1)
    assert exp.rsp["status"] == ST_OK and exp.rsp["used_zero"] == 0
    walked = [r for r in await bench.walk_rows(group, WALK_ABORT) if r.slot_valid]
    assert [r.slot for r in walked] == [exp_slot for exp_slot, _, _ in
                                         bench.model.owned_chunks(group)]
    release = await bench.issue(release_op(group, 1, walked[0].slot, walked[0].gen))
    assert release.idle == group
    await bench.walk_rows(group, WALK_CLEAR)
    exp = await bench.issue(cmd_op(group, CO_FREE, tag=9))
    assert exp.rsp["status"] == ST_OK
    await quiesce(bench)


@cocotb.test()
async def cycle_retransmitted_first(dut):
    """A first contribution sent again one or two cycles later finds the slot that the
    first one opened and takes no second slot (case C4)."""
    bench = await cycle_start(dut)
    group = 2
    for distance in (2, 1):
        cfg = await bench.create(group, epoch=0x20 + distance, window_log2=1, quota=4)
        first = await bench.issue(hdr_op(group, 0, cfg.epoch))
        again = await bench.issue(hdr_op(group, 0, cfg.epoch), gap=distance)
        assert first.alloc_new
        assert again.slot_valid and not again.alloc_new and again.slot == first.slot
        assert bench.model.groups[group].used == 1
        # A release one cycle ahead of a late copy leaves the copy released
        await bench.release_chunk(group, 0)
        exp = await bench.issue(hdr_op(group, 0, cfg.epoch), gap=distance)
        assert exp.drop == DROP["STALE_CHUNK"] and not exp.slot_valid
        await abort_group(bench, group, tag=distance)
        await quiesce(bench)


@cocotb.test()
async def cycle_clear_free_create(dut):
    """The last clear-walk op, a free and a create in consecutive cycles, then first
    arrivals of the new epoch far behind the old newest chunks (case C5)."""
    bench = await cycle_start(dut)
    group = 6
    wlog = bench.p["max_window"].bit_length() - 1
    width = 1 << wlog
    base = 0x4000
    cfg = await bench.create(group, epoch=0x60, window_log2=wlog, quota=4)
    # Copy 0 and copy 1 of the last position, then copy 1 released
    for seq in (base + width - 1, base + 2 * width - 1):
        assert (await bench.issue(hdr_op(group, seq, cfg.epoch))).alloc_new
    await bench.release_chunk(group, base + 2 * width - 1)
    exp = await bench.issue(cmd_op(group, CO_ABORT, tag=3))
    walked = [r for r in await bench.walk_rows(group, WALK_ABORT) if r.slot_valid]
    assert len(walked) == 1
    exp = await bench.issue(release_op(group, base + width - 1, walked[0].slot, walked[0].gen))
    assert exp.idle == group
    # The clear walk ends on the last position
    clear = await bench.walk_rows(group, WALK_CLEAR)
    assert clear[-1].rsp["walk_last"] == 1
    exp = await bench.issue(cmd_op(group, CO_FREE, tag=3), gap=1)
    assert exp.rsp["status"] == ST_OK
    new_cfg = GroupCfg(epoch=0x61, children=4, window_log2=wlog, is_root=1)
    exp = await bench.issue(cmd_op(group, CO_CREATE, new_cfg, 4, tag=3), gap=1)
    assert exp.rsp["status"] == ST_OK
    for seq in (2 * width - 1, width - 1):
        exp = await bench.issue(hdr_op(group, seq, new_cfg.epoch), gap=1)
        assert exp.alloc_new, f"chunk {seq} after the create"
    await abort_group(bench, group, tag=4)
    await quiesce(bench)


@cocotb.test()
async def cycle_age_window_writes(dut):
    """A header one to five cycles behind an allocation at its position is judged
    against that allocation, whichever of the four unseen writes it is."""
    bench = await cycle_start(dut)
    base = 0x900
    for distance in range(1, 6):
        group = distance
        cfg = await bench.create(group, epoch=0x70 + distance, window_log2=0, quota=4)
        assert (await bench.issue(hdr_op(group, base, cfg.epoch))).alloc_new
        # Copy 1 is unused, so only the age makes this chunk stale
        exp = await bench.issue(hdr_op(group, base - 3, cfg.epoch), gap=distance)
        assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
        assert (await bench.issue(hdr_op(group, base - 1, cfg.epoch))).alloc_new
    # Writes of other positions in between are passed over
    cfg = await bench.create(0, epoch=0x7F, window_log2=2, quota=8)
    assert (await bench.issue(hdr_op(0, base + 8, cfg.epoch))).alloc_new
    for seq in (base + 1, base + 2, base + 3):
        assert (await bench.issue(hdr_op(0, seq, cfg.epoch))).alloc_new
    exp = await bench.issue(hdr_op(0, base - 4, cfg.epoch))
    assert exp.drop == DROP["STALE_CHUNK"] and exp.late_mark == MARK_STALE
    await bench.settle()
    bench.check_counts()


class CycleTraffic(Traffic):
    """The random mix with an op in nearly every cycle."""

    def gap(self):
        return 1 if self.rng.random() < 0.9 else self.rng.randint(2, 4)


@cocotb.test()
async def cycle_random_traffic(dut):
    """Random mixed ops at one op per cycle against the reference allocator."""
    bench = await cycle_start(dut)
    traffic = CycleTraffic(bench, random.Random(SEED + 3))
    await traffic.run(8000)
    dut._log.info("ops checked: %d", bench.checked)
    assert bench.checked > 6000
    for name in ("STALE_EPOCH", "NO_SLOT", "DRAINING", "STALE_CHUNK", "NONE"):
        assert bench.seen[("drop", DROP[name])] > 0, f"no header dropped as {name}"
    for name in ("alloc", "existing", "ack", "late", "aged", "release", "idle", "walk_owned"):
        assert bench.seen[name] > 0, f"no {name} outcome"
    await bench.check_status()
