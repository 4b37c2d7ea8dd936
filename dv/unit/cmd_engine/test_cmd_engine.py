# ============================================================================
# test_cmd_engine.py : command engine against a stage A reference
# ============================================================================

import os
import random
from collections import defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

# ----------------------------------------------------------------------------
# Codes
# ----------------------------------------------------------------------------

CMD_CREATE, CMD_MODIFY, CMD_RETIRE, CMD_ABORT, CMD_SET_QUOTA = 1, 2, 3, 4, 5
CO_CREATE, CO_MODIFY, CO_RETIRE, CO_ABORT, CO_QUOTA, CO_FLIP, CO_FREE = range(7)
WALK_ABORT, WALK_CLEAR = 0, 1
OK_CMD, OK_WALK = 7, 8
ST_OK, ST_ABORTED, ST_BUSY, ST_BAD_GROUP, ST_BAD_STATE, ST_BAD_ARG = range(6)

FIRST_OP = {
    CMD_CREATE: CO_CREATE,
    CMD_MODIFY: CO_MODIFY,
    CMD_RETIRE: CO_RETIRE,
    CMD_ABORT: CO_ABORT,
    CMD_SET_QUOTA: CO_QUOTA,
}

MAX_WINDOW = int(os.environ.get("SBR_MAX_WINDOW", "16"))
GROUPS = int(os.environ.get("SBR_GROUPS", "1024"))
MAX_CHILDREN = int(os.environ.get("SBR_MAX_CHILDREN", "64"))
PARK_DEPTH = 8
COMPL_DEPTH = 32
QUEUE_DEPTH = 16
# Completion words carry the whole 16-bit group
GROUP_MASK = (1 << 16) - 1


class Command:
    """One software command and the completion it must get."""

    def __init__(self, opcode, group, tag, epoch=1, children=4, window_log2=1, quota=8,
                 child_order=0):
        self.opcode = opcode
        self.group = group
        self.tag = tag
        self.epoch = epoch
        self.children = children
        self.window_log2 = window_log2
        self.quota = quota
        self.child_order = child_order
        self.status = None
        self.pushed_at = None
        self.done_at = None

    def words(self):
        word0 = self.opcode | (self.tag << 8) | (self.group << 16)
        word1 = (self.epoch | (self.children << 16) | (self.window_log2 << 24) | (1 << 27) |
                 (self.child_order << 28))
        word4 = self.quota << 16
        return word0 | (word1 << 32) | (word4 << 128)

    def __repr__(self):
        return f"cmd(op={self.opcode} g={self.group} tag={self.tag} st={self.status})"


# ----------------------------------------------------------------------------
# Stage A reference
# ----------------------------------------------------------------------------


class StageA:
    """Group state, used counts and walk rules of the slot allocator.

    It answers every command and walk op, releases slots on abort walks, and
    raises an idle event when a draining or aborting group reaches zero.
    """

    def __init__(self, rng):
        self.rng = rng
        self.state = defaultdict(lambda: "FREE")
        self.epoch = {}
        self.pending = {}
        self.drain_kind = {}
        self.used = defaultdict(int)
        self.cleared = defaultdict(bool)
        self.walk = None
        self.responses = deque()
        self.idles = deque()
        self.releases = []
        self.answers = defaultdict(list)
        self.ops = []
        self.errors = []
        self.last_ready = 0
        self.early_release = set()
        self.fixed_delay = None

    def fail(self, text):
        self.errors.append(text)

    def respond(self, cycle, rsp):
        # A fixed delay answers ops taken in consecutive cycles in consecutive cycles
        if self.fixed_delay is not None:
            ready = cycle + self.fixed_delay
        else:
            ready = max(self.last_ready + 1, cycle + self.rng.randint(3, 7))
        self.last_ready = ready
        self.responses.append((ready, rsp))

    def release(self, group):
        if self.used[group] == 0:
            return
        self.used[group] -= 1
        if self.used[group] == 0 and self.state[group] in ("DRAINING", "ABORTING"):
            self.idles.append(group)

    def allocate(self, group, count=1):
        if self.state[group] == "ACTIVE":
            self.used[group] = min(self.used[group] + count, 2 * MAX_WINDOW)

    def command(self, cycle, op):
        group, co, tag = op["group"], op["cmd"], op["tag"]
        state = self.state[group]
        status = ST_OK
        args_ok = (1 <= op["children"] <= MAX_CHILDREN and
                   (1 << op["window_log2"]) <= MAX_WINDOW)
        if co == CO_CREATE:
            if state != "FREE":
                status = ST_BAD_STATE
            elif not args_ok:
                status = ST_BAD_ARG
            else:
                self.state[group] = "ACTIVE"
                self.epoch[group] = op["epoch"]
                self.used[group] = 0
        elif co == CO_QUOTA:
            if state == "FREE":
                status = ST_BAD_STATE
        elif co in (CO_MODIFY, CO_RETIRE):
            if state != "ACTIVE":
                status = ST_BAD_STATE
            elif co == CO_MODIFY and (not args_ok or op["epoch"] == self.epoch[group]):
                status = ST_BAD_ARG
            else:
                self.state[group] = "DRAINING"
                self.drain_kind[group] = co
                self.pending[group] = op["epoch"]
                self.cleared[group] = False
        elif co == CO_ABORT:
            if state == "FREE":
                status = ST_BAD_STATE
            else:
                self.state[group] = "ABORTING"
                self.cleared[group] = False
        elif co == CO_FLIP:
            if state != "DRAINING" or self.drain_kind[group] != CO_MODIFY:
                self.fail(f"flip of group {group} in state {state}")
            if not self.cleared[group]:
                self.fail(f"flip of group {group} before its clear walk")
            self.state[group] = "ACTIVE"
            self.epoch[group] = self.pending[group]
        elif co == CO_FREE:
            retiring = state == "DRAINING" and self.drain_kind[group] == CO_RETIRE
            if not (retiring or state == "ABORTING"):
                self.fail(f"free of group {group} in state {state}")
            if not self.cleared[group]:
                self.fail(f"free of group {group} before its clear walk")
            self.state[group] = "FREE"
        else:
            self.fail(f"unknown command op {co}")
        if co not in (CO_FLIP, CO_FREE):
            self.answers[(group, tag)].append((co, status))
        self.respond(cycle, dict(group=group, cmd=co, tag=tag, status=status,
                                 used_zero=int(self.used[group] == 0), walk=0,
                                 walk_last=0, is_walk=0))
        self.release_early(group, co)

    def release_early(self, group, point):
        # The idle event then overtakes the response that reported slots in use
        if (group, point) in self.early_release:
            self.early_release.discard((group, point))
            while self.used[group]:
                self.release(group)

    def walk_op(self, cycle, op):
        group, kind = op["group"], op["walk"]
        if self.walk is None:
            if op["pos"] != 0 or op["copy"] != 0:
                self.fail(f"walk of group {group} starts at {op['pos']}/{op['copy']}")
            if kind == WALK_CLEAR:
                if self.used[group] != 0:
                    self.fail(f"clear walk of group {group} with {self.used[group]} slots")
                if self.state[group] not in ("DRAINING", "ABORTING"):
                    self.fail(f"clear walk of group {group} in state {self.state[group]}")
            elif self.state[group] != "ABORTING":
                self.fail(f"abort walk of group {group} in state {self.state[group]}")
            self.walk = dict(group=group, kind=kind, index=0, owned=self.used[group])
        walk = self.walk
        if group != walk["group"] or kind != walk["kind"]:
            self.fail(f"walk of group {group} interleaved with group {walk['group']}")
        index = walk["index"]
        if kind == WALK_ABORT:
            expected = (index // 2, index % 2)
            total = 2 * MAX_WINDOW
        else:
            expected = (index, 0)
            total = MAX_WINDOW
        if (op["pos"], op["copy"]) != expected:
            self.fail(f"walk of group {group} op {index} at {op['pos']}/{op['copy']}")
        last = index == total - 1
        if op["last"] != int(last):
            self.fail(f"walk of group {group} op {index} last flag {op['last']}")
        late = (group, "abort_last") in self.early_release
        if kind == WALK_ABORT and index < walk["owned"] and not late:
            self.releases.append((cycle + self.rng.randint(4, 30), group))
        walk["index"] += 1
        if last:
            self.walk = None
            if kind == WALK_CLEAR:
                self.cleared[group] = True
        self.respond(cycle, dict(group=group, cmd=op["cmd"], tag=op["tag"], status=ST_OK,
                                 used_zero=int(self.used[group] == 0), walk=kind,
                                 walk_last=int(last), is_walk=1))
        if last and kind == WALK_ABORT:
            self.release_early(group, "abort_last")

    def accept(self, cycle, op):
        self.ops.append((cycle, op))
        if op["kind"] == OK_CMD:
            if self.walk is not None and self.walk["group"] == op["group"]:
                self.fail(f"command op for group {op['group']} inside its own walk")
            self.command(cycle, op)
        elif op["kind"] == OK_WALK:
            self.walk_op(cycle, op)
        else:
            self.fail(f"op kind {op['kind']}")


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class Bench:
    """Drives every port once per cycle at the falling edge."""

    def __init__(self, dut, seed, op_ready_rate=0.7, pop_rate=0.8, idle_rate=0.8,
                 rsp_delay=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.stage_a = StageA(self.rng)
        self.stage_a.fixed_delay = rsp_delay
        self.idle_rate = idle_rate
        self.port_cycles = []
        self.to_push = deque()
        self.pushed = []
        self.completions = []
        self.op_ready_rate = op_ready_rate
        self.pop_rate = pop_rate
        self.cycle = 0
        self.pushed_pulses = 0
        self.traffic = None
        self.errors = self.stage_a.errors
        self.max_compl_count = 0
        self.config_checked = 0

    async def reset(self):
        dut = self.dut
        # Clock and reset are written before the simulator's first evaluation,
        # because a clock that starts from a random 1 gives a rising edge that
        # samples random state
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(0)
        dut.init_done.value = 0
        dut.push_valid.value = 0
        dut.push_words.value = 0
        dut.op_ready.value = 0
        dut.rsp_valid.value = 0
        dut.rsp_group.value = 0
        dut.rsp_cmd.value = 0
        dut.rsp_tag.value = 0
        dut.rsp_status.value = 0
        dut.rsp_used_zero.value = 0
        dut.rsp_walk.value = 0
        dut.rsp_walk_last.value = 0
        dut.rsp_is_walk.value = 0
        dut.idle_valid.value = 0
        dut.idle_group.value = 0
        dut.compl_pop.value = 0
        # Reset is low before the first clock edge, so assertions start disabled
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        assert int(dut.push_ready.value) == 0, "push ready in reset"
        dut.rst_n.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert int(dut.push_ready.value) == 0, "push ready before init done"
        dut.init_done.value = 1
        await FallingEdge(dut.clk)

    def push(self, command):
        self.to_push.append(command)
        return command

    async def step(self):
        dut = self.dut
        model = self.stage_a
        cycle = self.cycle

        # Slot releases and allocations
        due = [item for item in model.releases if item[0] <= cycle]
        model.releases = [item for item in model.releases if item[0] > cycle]
        for _, group in due:
            model.release(group)
        if self.traffic:
            self.traffic(self)

        # Op port
        ready = int(self.rng.random() < self.op_ready_rate)
        dut.op_ready.value = ready
        if ready and int(dut.op_valid.value):
            op = dict(kind=int(dut.op_kind.value), group=int(dut.op_group.value),
                      cmd=int(dut.op_cmd.value), tag=int(dut.op_tag.value),
                      epoch=int(dut.op_epoch.value), walk=int(dut.op_walk.value),
                      children=int(dut.op_children.value),
                      window_log2=int(dut.op_window_log2.value),
                      child_order=int(dut.op_child_order.value),
                      pos=int(dut.op_pos.value), copy=int(dut.op_copy.value),
                      last=int(dut.op_last.value))
            self.check_config(op)
            model.accept(cycle, op)

        # Responses and idle events
        rsp_now = bool(model.responses) and model.responses[0][0] <= cycle
        idle_now = bool(model.idles) and self.rng.random() < self.idle_rate
        if rsp_now:
            _, rsp = model.responses.popleft()
            dut.rsp_valid.value = 1
            dut.rsp_group.value = rsp["group"]
            dut.rsp_cmd.value = rsp["cmd"]
            dut.rsp_tag.value = rsp["tag"]
            dut.rsp_status.value = rsp["status"]
            dut.rsp_used_zero.value = rsp["used_zero"]
            dut.rsp_walk.value = rsp["walk"]
            dut.rsp_walk_last.value = rsp["walk_last"]
            dut.rsp_is_walk.value = rsp["is_walk"]
        else:
            dut.rsp_valid.value = 0
        if idle_now:
            dut.idle_valid.value = 1
            dut.idle_group.value = model.idles.popleft()
        else:
            dut.idle_valid.value = 0
        self.port_cycles.append((ready and int(dut.op_valid.value), int(rsp_now), int(idle_now)))

        # Command push
        if self.to_push and int(dut.push_ready.value):
            command = self.to_push.popleft()
            dut.push_valid.value = 1
            dut.push_words.value = command.words()
            command.pushed_at = cycle
            self.pushed.append(command)
        else:
            dut.push_valid.value = 0

        # Completion pop
        count = int(dut.compl_count.value)
        self.max_compl_count = max(self.max_compl_count, count)
        if int(dut.compl_valid.value) and self.rng.random() < self.pop_rate:
            dut.compl_pop.value = 1
            self.completions.append(dict(
                group=int(dut.compl_group.value), tag=int(dut.compl_tag.value),
                opcode=int(dut.compl_opcode.value), status=int(dut.compl_status.value),
                cycle=cycle))
        else:
            dut.compl_pop.value = 0
        self.pushed_pulses += int(dut.compl_pushed.value)

        await FallingEdge(dut.clk)
        self.cycle += 1

    def check_config(self, op):
        """A create or modify op carries the configuration of its command words."""
        if op["kind"] != OK_CMD or op["cmd"] not in (CO_CREATE, CO_MODIFY):
            return
        key = (op["group"], op["tag"])
        sources = [c for c in self.pushed if (c.group & GROUP_MASK, c.tag) == key]
        if len(sources) != 1:
            self.errors.append(f"op {op} matches {len(sources)} commands")
            return
        command = sources[0]
        for field in ("epoch", "children", "window_log2", "child_order"):
            if op[field] != getattr(command, field):
                self.errors.append(f"op {op} {field} differs from {command}")
        self.config_checked += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit=20000):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        done = {(c["group"], c["tag"]) for c in self.completions}
        waiting = [c for c in self.pushed if (c.group & GROUP_MASK, c.tag) not in done]
        engine = self.dut.u_dut
        for i in range(16):
            raw = engine.u_contexts.ctx_q[i].value
            width = len(raw)
            value = raw.to_unsigned()
            if value >> (width - 3):
                self.dut._log.info("ctx %d phase %d raw %x", i, value >> (width - 3), value)
        self.dut._log.info("park count %s owed %s compl %s op_valid %s", engine.park_count.value,
                           engine.u_queue.owed_q.value, engine.compl_count.value, self.dut.op_valid.value)
        raise AssertionError(f"timeout; waiting {waiting[:6]}, to push {len(self.to_push)}, "
                             f"used {dict(self.stage_a.used)}, state {dict(self.stage_a.state)}")

    def settled(self):
        return (not self.to_push and len(self.completions) == len(self.pushed) and
                not self.stage_a.responses and not self.stage_a.releases and
                not self.stage_a.idles and int(self.dut.compl_valid.value) == 0)

    async def drain(self, limit=40000):
        await self.run_until(self.settled, limit)
        await self.run(20)
        assert int(self.dut.op_valid.value) == 0, "op left after every command completed"

    def match(self):
        """Pairs completions with pushed commands; every command exactly once."""
        assert not self.errors, self.errors[:5]
        pending = {(c.group & GROUP_MASK, c.tag): c for c in self.pushed}
        assert len(pending) == len(self.pushed), "tags must be unique per group"
        for done in self.completions:
            key = (done["group"], done["tag"])
            assert key in pending, f"completion for no command: {done}"
            command = pending.pop(key)
            assert done["opcode"] == command.opcode, f"{done} for {command}"
            command.status = done["status"]
            command.done_at = done["cycle"]
        assert not pending, f"commands never completed: {list(pending.values())[:5]}"

    def ops_of(self, group):
        return [op for _, op in self.stage_a.ops if op["group"] == group]


def op_names(ops):
    names = []
    for op in ops:
        if op["kind"] == OK_CMD:
            names.append(("cmd", op["cmd"]))
        elif not names or names[-1] != ("walk", op["walk"]):
            names.append(("walk", op["walk"]))
    return names


# ----------------------------------------------------------------------------
# Directed tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def test_create_quota_and_errors(dut):
    bench = Bench(dut, seed=1)
    await bench.reset()
    create = bench.push(Command(CMD_CREATE, 3, tag=1, epoch=5))
    again = bench.push(Command(CMD_CREATE, 3, tag=2, epoch=5))
    quota = bench.push(Command(CMD_SET_QUOTA, 3, tag=3, quota=2))
    free_modify = bench.push(Command(CMD_MODIFY, 9, tag=4, epoch=2))
    same_epoch = bench.push(Command(CMD_MODIFY, 3, tag=5, epoch=5))
    free_abort = bench.push(Command(CMD_ABORT, 10, tag=6))
    wide = MAX_WINDOW.bit_length()
    bad_group = bench.push(Command(CMD_CREATE, GROUPS, tag=7))
    errors = [
        (bench.push(Command(CMD_CREATE, 11, tag=8, children=0)), ST_BAD_ARG),
        (bench.push(Command(CMD_CREATE, 11, tag=9, children=MAX_CHILDREN + 1)), ST_BAD_ARG),
        (bench.push(Command(CMD_MODIFY, 3, tag=10, epoch=6, window_log2=wide)), ST_BAD_ARG),
        (bench.push(Command(CMD_MODIFY, 11, tag=11, window_log2=wide)), ST_BAD_STATE),
        (bench.push(Command(CMD_CREATE, 3, tag=12, children=0)), ST_BAD_STATE),
    ]
    await bench.drain()
    bench.match()
    assert create.status == ST_OK
    assert again.status == ST_BAD_STATE
    assert quota.status == ST_OK
    assert free_modify.status == ST_BAD_STATE
    assert same_epoch.status == ST_BAD_ARG
    assert free_abort.status == ST_BAD_STATE
    for command, status in errors:
        assert command.status == status, command
    # A bad group never reaches stage A; the other checks are stage A's
    assert bad_group.status == ST_BAD_GROUP
    assert (bad_group.group & GROUP_MASK, bad_group.tag) not in bench.stage_a.answers
    assert op_names(bench.ops_of(3)) == [("cmd", CO_CREATE), ("cmd", CO_CREATE),
                                         ("cmd", CO_QUOTA), ("cmd", CO_MODIFY),
                                         ("cmd", CO_MODIFY), ("cmd", CO_CREATE)]
    assert bench.stage_a.epoch[3] == 5
    assert bench.pushed_pulses == len(bench.pushed)


@cocotb.test()
async def test_child_order_bit(dut):
    bench = Bench(dut, seed=13)
    await bench.reset()
    ordered, plain = 2, 5
    bench.push(Command(CMD_CREATE, ordered, tag=1, epoch=1, child_order=1))
    bench.push(Command(CMD_CREATE, plain, tag=2, epoch=1, children=3, window_log2=1))
    await bench.run_until(lambda: len(bench.completions) == 2)
    bench.stage_a.allocate(ordered, 2)
    # Only the bit changes, and only create and modify carry it
    bench.push(Command(CMD_MODIFY, ordered, tag=3, epoch=2, child_order=0))
    bench.push(Command(CMD_MODIFY, plain, tag=4, epoch=2, children=3, window_log2=1,
                       child_order=1))
    bench.push(Command(CMD_SET_QUOTA, plain, tag=5, quota=3, child_order=1))
    bench.push(Command(CMD_MODIFY, plain, tag=6, epoch=3, children=3, window_log2=1))
    await bench.run(100)
    bench.stage_a.release(ordered)
    bench.stage_a.release(ordered)
    await bench.drain()
    bench.match()
    assert all(c.status == ST_OK for c in bench.pushed), bench.pushed
    carried = [(op["group"], op["tag"], op["child_order"]) for _, op in bench.stage_a.ops
               if op["kind"] == OK_CMD and op["cmd"] in (CO_CREATE, CO_MODIFY)]
    assert sorted(carried) == [(ordered, 1, 1), (ordered, 3, 0), (plain, 2, 0), (plain, 4, 1),
                               (plain, 6, 0)], carried
    assert bench.config_checked == 5


@cocotb.test()
async def test_modify_waits_for_drain(dut):
    bench = Bench(dut, seed=2)
    await bench.reset()
    group = 7
    bench.push(Command(CMD_CREATE, group, tag=1, epoch=1))
    await bench.run_until(lambda: len(bench.completions) == 1)
    bench.stage_a.allocate(group, 3)
    modify = bench.push(Command(CMD_MODIFY, group, tag=2, epoch=2))
    await bench.run(150)
    assert modify.pushed_at is not None and len(bench.completions) == 1
    assert op_names(bench.ops_of(group))[-1] == ("cmd", CO_MODIFY), "walk before drain"
    for _ in range(3):
        bench.stage_a.release(group)
        await bench.run(10)
    await bench.drain()
    bench.match()
    assert modify.status == ST_OK
    assert op_names(bench.ops_of(group)) == [("cmd", CO_CREATE), ("cmd", CO_MODIFY),
                                             ("walk", WALK_CLEAR), ("cmd", CO_FLIP)]
    assert bench.stage_a.epoch[group] == 2 and bench.stage_a.state[group] == "ACTIVE"


@cocotb.test()
async def test_retire_of_idle_group(dut):
    bench = Bench(dut, seed=3)
    await bench.reset()
    group = 4
    bench.push(Command(CMD_CREATE, group, tag=1))
    retire = bench.push(Command(CMD_RETIRE, group, tag=2))
    await bench.drain()
    bench.match()
    assert retire.status == ST_OK
    assert op_names(bench.ops_of(group)) == [("cmd", CO_CREATE), ("cmd", CO_RETIRE),
                                             ("walk", WALK_CLEAR), ("cmd", CO_FREE)]
    assert bench.stage_a.state[group] == "FREE"


@cocotb.test()
async def test_abort_walk(dut):
    bench = Bench(dut, seed=4)
    await bench.reset()
    busy, quiet_group = 5, 6
    bench.push(Command(CMD_CREATE, busy, tag=1))
    bench.push(Command(CMD_CREATE, quiet_group, tag=2))
    await bench.run_until(lambda: len(bench.completions) == 2)
    bench.stage_a.allocate(busy, 5)
    abort_busy = bench.push(Command(CMD_ABORT, busy, tag=3))
    abort_quiet = bench.push(Command(CMD_ABORT, quiet_group, tag=4))
    await bench.drain()
    bench.match()
    assert abort_busy.status == ST_OK and abort_quiet.status == ST_OK
    for group in (busy, quiet_group):
        assert op_names(bench.ops_of(group)) == [("cmd", CO_CREATE), ("cmd", CO_ABORT),
                                                 ("walk", WALK_ABORT), ("walk", WALK_CLEAR),
                                                 ("cmd", CO_FREE)]
        assert bench.stage_a.state[group] == "FREE"
    assert bench.stage_a.used[busy] == 0


@cocotb.test()
async def test_idle_before_response(dut):
    bench = Bench(dut, seed=9)
    await bench.reset()
    drained, aborted = 2, 3
    bench.push(Command(CMD_CREATE, drained, tag=1, epoch=1))
    bench.push(Command(CMD_CREATE, aborted, tag=2, epoch=1))
    await bench.run_until(lambda: len(bench.completions) == 2)
    bench.stage_a.allocate(drained, 2)
    bench.stage_a.allocate(aborted, 3)
    bench.stage_a.early_release.add((drained, CO_MODIFY))
    bench.stage_a.early_release.add((aborted, "abort_last"))
    modify = bench.push(Command(CMD_MODIFY, drained, tag=3, epoch=2))
    abort = bench.push(Command(CMD_ABORT, aborted, tag=4))
    await bench.drain(limit=3000)
    bench.match()
    assert not bench.stage_a.early_release, "early releases did not happen"
    assert modify.status == ST_OK and abort.status == ST_OK
    assert op_names(bench.ops_of(drained))[-2:] == [("walk", WALK_CLEAR), ("cmd", CO_FLIP)]
    assert op_names(bench.ops_of(aborted))[-3:] == [("walk", WALK_ABORT), ("walk", WALK_CLEAR),
                                                    ("cmd", CO_FREE)]


@cocotb.test()
async def test_parking_in_order(dut):
    bench = Bench(dut, seed=5)
    await bench.reset()
    group, other = 8, 9
    bench.push(Command(CMD_CREATE, group, tag=1, epoch=1))
    await bench.run_until(lambda: len(bench.completions) == 1)
    bench.stage_a.allocate(group, 2)
    first = bench.push(Command(CMD_MODIFY, group, tag=2, epoch=2))
    parked = [
        bench.push(Command(CMD_SET_QUOTA, group, tag=3, quota=4)),
        bench.push(Command(CMD_MODIFY, group, tag=4, epoch=3)),
        bench.push(Command(CMD_SET_QUOTA, group, tag=5, quota=6)),
        bench.push(Command(CMD_RETIRE, group, tag=6)),
    ]
    unrelated = bench.push(Command(CMD_CREATE, other, tag=7))
    await bench.run(200)
    assert unrelated.pushed_at is not None
    assert [c["tag"] for c in bench.completions] == [1, 7], "parked group must not block"
    bench.stage_a.release(group)
    bench.stage_a.release(group)
    await bench.drain()
    bench.match()
    order = [c["tag"] for c in bench.completions if c["group"] == group]
    assert order == [1, 2, 3, 4, 5, 6]
    assert all(c.status == ST_OK for c in [first] + parked)
    assert op_names(bench.ops_of(group)) == [
        ("cmd", CO_CREATE), ("cmd", CO_MODIFY), ("walk", WALK_CLEAR), ("cmd", CO_FLIP),
        ("cmd", CO_QUOTA), ("cmd", CO_MODIFY), ("walk", WALK_CLEAR), ("cmd", CO_FLIP),
        ("cmd", CO_QUOTA), ("cmd", CO_RETIRE), ("walk", WALK_CLEAR), ("cmd", CO_FREE)]


@cocotb.test()
async def test_busy_when_parking_full(dut):
    bench = Bench(dut, seed=6)
    await bench.reset()
    group, other = 12, 13
    bench.push(Command(CMD_CREATE, group, tag=1, epoch=1))
    await bench.run_until(lambda: len(bench.completions) == 1)
    bench.stage_a.allocate(group, 1)
    bench.push(Command(CMD_MODIFY, group, tag=2, epoch=2))
    parked = [bench.push(Command(CMD_SET_QUOTA, group, tag=10 + k, quota=k))
              for k in range(PARK_DEPTH)]
    refused = bench.push(Command(CMD_SET_QUOTA, group, tag=30))
    after = bench.push(Command(CMD_CREATE, other, tag=31))
    await bench.run(300)
    tags = [c["tag"] for c in bench.completions]
    assert tags == [1, 30, 31], tags
    assert bench.completions[1]["status"] == ST_BUSY
    bench.stage_a.release(group)
    await bench.drain()
    bench.match()
    assert refused.status == ST_BUSY and after.status == ST_OK
    assert all(c.status == ST_OK for c in parked)
    order = [c["tag"] for c in bench.completions if c["group"] == group]
    assert order == [1, 30, 2] + [10 + k for k in range(PARK_DEPTH)]


@cocotb.test()
async def test_burst_of_quick_commands(dut):
    bench = Bench(dut, seed=12, op_ready_rate=0.3)
    await bench.reset()
    group, other = 6, 7
    burst = [bench.push(Command(CMD_CREATE, group, tag=1, epoch=1))]
    burst += [bench.push(Command(CMD_SET_QUOTA, group, tag=2 + k, quota=k))
              for k in range(PARK_DEPTH + 2)]
    again = bench.push(Command(CMD_CREATE, group, tag=20, epoch=1))
    same_epoch = bench.push(Command(CMD_MODIFY, group, tag=21, epoch=1))
    last_quota = bench.push(Command(CMD_SET_QUOTA, group, tag=22, quota=5))
    unrelated = bench.push(Command(CMD_CREATE, other, tag=23))
    most_parked = 0
    while not bench.settled():
        await bench.step()
        most_parked = max(most_parked, int(dut.u_dut.park_count.value))
        assert bench.cycle < 20000, "burst did not finish"
    await bench.drain()
    bench.match()
    # Each command would complete at once alone, so none parks or is BUSY
    assert most_parked == 0, most_parked
    assert all(c.status == ST_OK for c in burst), burst
    assert again.status == ST_BAD_STATE and same_epoch.status == ST_BAD_ARG
    assert last_quota.status == ST_OK and unrelated.status == ST_OK
    order = [c["tag"] for c in bench.completions if c["group"] == group]
    assert order == list(range(1, 2 + PARK_DEPTH + 2)) + [20, 21, 22], order
    assert op_names(bench.ops_of(group)) == ([("cmd", CO_CREATE)] +
                                             [("cmd", CO_QUOTA)] * (PARK_DEPTH + 2) +
                                             [("cmd", CO_CREATE), ("cmd", CO_MODIFY),
                                              ("cmd", CO_QUOTA)])


@cocotb.test()
async def test_abort_bypasses_parked(dut):
    bench = Bench(dut, seed=7)
    await bench.reset()
    group = 11
    bench.push(Command(CMD_CREATE, group, tag=1, epoch=1))
    await bench.run_until(lambda: len(bench.completions) == 1)
    bench.stage_a.allocate(group, 4)
    modify = bench.push(Command(CMD_MODIFY, group, tag=2, epoch=2))
    quota = bench.push(Command(CMD_SET_QUOTA, group, tag=3))
    retire = bench.push(Command(CMD_RETIRE, group, tag=4))
    await bench.run(100)
    bench.op_ready_rate = 1.0
    abort = bench.push(Command(CMD_ABORT, group, tag=5))
    second_abort = bench.push(Command(CMD_ABORT, group, tag=6))
    recreate = bench.push(Command(CMD_CREATE, group, tag=7, epoch=9))
    await bench.run(60)
    done = {c["tag"]: c["status"] for c in bench.completions}
    assert done.get(2) == ST_ABORTED and done.get(3) == ST_ABORTED and done.get(4) == ST_ABORTED
    assert done.get(6) == ST_BAD_STATE
    # The abort op leaves a few cycles after the push, whatever is parked
    abort_op = [cycle for cycle, op in bench.stage_a.ops
                if op["kind"] == OK_CMD and op["cmd"] == CO_ABORT and op["group"] == group]
    assert abort_op and abort_op[0] - abort.pushed_at <= 6, (abort_op, abort.pushed_at)
    await bench.drain()
    bench.match()
    assert modify.status == quota.status == retire.status == ST_ABORTED
    assert abort.status == ST_OK and second_abort.status == ST_BAD_STATE
    assert recreate.status == ST_OK
    order = [c["tag"] for c in bench.completions if c["group"] == group and c["tag"] != 6]
    assert order == [1, 2, 3, 4, 5, 7]
    assert op_names(bench.ops_of(group)) == [
        ("cmd", CO_CREATE), ("cmd", CO_MODIFY), ("cmd", CO_ABORT), ("walk", WALK_ABORT),
        ("walk", WALK_CLEAR), ("cmd", CO_FREE), ("cmd", CO_CREATE)]
    assert bench.stage_a.epoch[group] == 9


@cocotb.test()
async def test_abort_after_running_create(dut):
    bench = Bench(dut, seed=10, op_ready_rate=0.2)
    await bench.reset()
    group = 14
    create = bench.push(Command(CMD_CREATE, group, tag=1))
    quota = bench.push(Command(CMD_SET_QUOTA, group, tag=2))
    abort = bench.push(Command(CMD_ABORT, group, tag=3))
    await bench.drain()
    bench.match()
    # The quota waits at the head for the create, so both run to their ends
    # before the abort takes the context over
    assert create.status == ST_OK and quota.status == ST_OK and abort.status == ST_OK
    assert [c["tag"] for c in bench.completions] == [1, 2, 3]
    assert op_names(bench.ops_of(group)) == [("cmd", CO_CREATE), ("cmd", CO_QUOTA),
                                             ("cmd", CO_ABORT), ("walk", WALK_ABORT),
                                             ("walk", WALK_CLEAR), ("cmd", CO_FREE)]


@cocotb.test()
async def test_completion_backpressure(dut):
    bench = Bench(dut, seed=8, pop_rate=0.0)
    await bench.reset()
    commands = [bench.push(Command(CMD_CREATE if k < 16 else CMD_SET_QUOTA, k % 16, tag=k))
                for k in range(COMPL_DEPTH)]
    await bench.run(600)
    assert int(dut.compl_count.value) == COMPL_DEPTH
    extra = [bench.push(Command(CMD_SET_QUOTA, k % 16, tag=100 + k))
             for k in range(QUEUE_DEPTH + 2)]
    await bench.run(200)
    assert int(dut.compl_count.value) == COMPL_DEPTH
    assert int(dut.cmd_free.value) == 0 and int(dut.push_ready.value) == 0
    assert len(bench.to_push) == 2, "queue must hold exactly its depth"
    bench.pop_rate = 0.5
    await bench.drain()
    bench.match()
    assert all(c.status == ST_OK for c in commands + extra)
    assert bench.max_compl_count == COMPL_DEPTH


# ----------------------------------------------------------------------------
# Consecutive responses and idle reports
# ----------------------------------------------------------------------------


def back_to_back(bench):
    """Cycles whose op, response or idle report follows one in the cycle before."""
    streaks = defaultdict(int)
    for before, now in zip(bench.port_cycles, bench.port_cycles[1:]):
        for index, name in enumerate(("op", "rsp", "idle")):
            streaks[name] += int(before[index] and now[index])
        streaks["rsp_idle"] += int(now[1] and now[2])
    return dict(streaks)


def release_near_answer(offsets):
    """Frees a drained group's slots a set number of cycles from its answer."""
    def hook(bench):
        model = bench.stage_a
        for cycle, op in model.ops[hook.seen:]:
            group = op["group"]
            if op["kind"] == OK_CMD and op["cmd"] in (CO_MODIFY, CO_RETIRE) and model.used[group]:
                due = cycle + model.fixed_delay + offsets[group % len(offsets)]
                model.releases.extend((due, group) for _ in range(model.used[group]))
        hook.seen = len(model.ops)
    hook.seen = 0
    return hook


@cocotb.test()
async def test_responses_back_to_back(dut):
    """Ops in every cycle, answers in consecutive cycles, idle reports back to back."""
    bench = Bench(dut, seed=21, op_ready_rate=1.0, pop_rate=1.0, idle_rate=1.0, rsp_delay=4)
    await bench.reset()
    model = bench.stage_a
    groups = list(range(1, 9))
    for group in groups:
        bench.push(Command(CMD_CREATE, group, tag=1, epoch=1))
    for group in groups:
        bench.push(Command(CMD_SET_QUOTA, group, tag=2, quota=4))
    await bench.run_until(lambda: len(bench.completions) == 2 * len(groups))

    # Drains that end together, so the idle reports come one per cycle
    for group in groups:
        model.allocate(group, 2)
    modifies = [bench.push(Command(CMD_MODIFY, group, tag=3, epoch=2)) for group in groups]
    await bench.run_until(lambda: all(model.state[g] == "DRAINING" for g in groups))
    await bench.run(10)
    assert len(bench.completions) == 2 * len(groups), "modify completed before its drain"
    for group in groups:
        model.release(group)
        model.release(group)
    await bench.run_until(lambda: len(bench.completions) == 3 * len(groups))

    # Drains that end one cycle before, in the cycle of, and one cycle after the answer
    bench.traffic = release_near_answer([-1, 0, 1])
    for group in groups:
        model.allocate(group, 1 + group % 3)
    retires = [bench.push(Command(CMD_RETIRE, group, tag=4)) for group in groups[:6]]
    aborts = [bench.push(Command(CMD_ABORT, group, tag=5)) for group in groups[6:]]
    await bench.drain()
    bench.match()
    streaks = back_to_back(bench)
    dut._log.info("back to back: %s", streaks)

    assert all(c.status == ST_OK for c in modifies + retires + aborts), bench.pushed
    for group in groups[:6]:
        assert op_names(bench.ops_of(group)) == [
            ("cmd", CO_CREATE), ("cmd", CO_QUOTA), ("cmd", CO_MODIFY), ("walk", WALK_CLEAR),
            ("cmd", CO_FLIP), ("cmd", CO_RETIRE), ("walk", WALK_CLEAR), ("cmd", CO_FREE)]
        assert model.state[group] == "FREE"
    for group in groups[6:]:
        assert op_names(bench.ops_of(group)) == [
            ("cmd", CO_CREATE), ("cmd", CO_QUOTA), ("cmd", CO_MODIFY), ("walk", WALK_CLEAR),
            ("cmd", CO_FLIP), ("cmd", CO_ABORT), ("walk", WALK_ABORT), ("walk", WALK_CLEAR),
            ("cmd", CO_FREE)]
        assert model.state[group] == "FREE"
    assert streaks.get("idle", 0) >= len(groups) - 1, streaks
    assert streaks.get("rsp", 0) >= 4 * MAX_WINDOW and streaks.get("op", 0) >= 4 * MAX_WINDOW
    assert streaks.get("rsp_idle", 0) >= 1, streaks


# ----------------------------------------------------------------------------
# Random test
# ----------------------------------------------------------------------------


def random_traffic(bench):
    rng = bench.rng
    model = bench.stage_a
    if rng.random() < 0.05:
        model.allocate(rng.choice(RANDOM_GROUPS), rng.randint(1, 3))
    if rng.random() < 0.06:
        busy = [g for g in RANDOM_GROUPS if model.used[g]]
        if busy:
            model.release(rng.choice(busy))


RANDOM_GROUPS = [1, 2, 3, 4, 5, 6]


async def random_mix(bench, ready_rates):
    bench.traffic = random_traffic
    rng = bench.rng
    tags = defaultdict(int)
    epochs = defaultdict(lambda: 1)
    weights = [(CMD_CREATE, 3), (CMD_MODIFY, 3), (CMD_RETIRE, 2), (CMD_ABORT, 2),
               (CMD_SET_QUOTA, 2)]
    opcodes = [op for op, weight in weights for _ in range(weight)]
    for burst in range(12):
        bench.pop_rate = 0.0 if burst % 4 == 3 else 0.8
        bench.op_ready_rate = rng.choice(ready_rates)
        for _ in range(rng.randint(10, 25)):
            group = rng.choice(RANDOM_GROUPS)
            opcode = rng.choice(opcodes)
            tags[group] += 1
            epochs[group] += rng.choice([0, 1, 1, 1])
            bench.push(Command(opcode, group, tag=tags[group], epoch=epochs[group],
                               child_order=rng.randint(0, 1)))
        await bench.run(rng.randint(50, 400))
    bench.pop_rate = 0.8
    await bench.drain(limit=100000)
    # Let every slot go so that walks and aborts can finish
    bench.traffic = None
    bench.match()
    check_random(bench)
    assert bench.config_checked > 20, bench.config_checked


@cocotb.test()
async def test_random_mix(dut):
    bench = Bench(dut, seed=0x5A17)
    await bench.reset()
    await random_mix(bench, [0.3, 0.7, 1.0])


@cocotb.test()
async def test_random_mix_full_rate(dut):
    """The random mix with an op taken in every cycle and answered at a fixed delay."""
    bench = Bench(dut, seed=0x5A18, op_ready_rate=1.0, idle_rate=1.0, rsp_delay=3)
    await bench.reset()
    await random_mix(bench, [1.0])
    streaks = back_to_back(bench)
    assert streaks["rsp"] > 50 and streaks["op"] > 50 and streaks["rsp_idle"] > 0, streaks


def check_random(bench):
    statuses = defaultdict(int)
    for command in bench.pushed:
        statuses[command.status] += 1
    by_group = defaultdict(list)
    for command in bench.pushed:
        by_group[command.group].append(command)
    for group, commands in by_group.items():
        # Completion order equals push order, except answers given at once
        ordered = [c for c in commands if c.status != ST_BUSY and
                   (c.group & GROUP_MASK, c.tag) in bench.stage_a.answers]
        done = sorted(ordered, key=lambda c: c.done_at)
        assert [c.tag for c in done] == [c.tag for c in ordered], f"group {group} order"
        for index, command in enumerate(commands):
            answers = bench.stage_a.answers.get((group, command.tag), [])
            if command.status == ST_ABORTED:
                later = [c for c in commands[index + 1:] if c.opcode == CMD_ABORT and
                         c.status != ST_BUSY]
                assert later, f"{command} aborted with no abort behind it"
                assert command.opcode != CMD_ABORT
            elif command.status == ST_BUSY:
                assert not answers, f"{command} busy after reaching stage A"
            elif not answers:
                # Only an abort behind a running abort is answered at once
                assert command.opcode == CMD_ABORT and command.status == ST_BAD_STATE, command
                earlier = [c for c in commands[:index] if c.opcode == CMD_ABORT and
                           c.done_at is not None and c.done_at > command.pushed_at]
                assert earlier, f"{command} answered at once with no abort running"
            else:
                assert answers, f"{command} completed without stage A"
                co, status = answers[0]
                assert co == FIRST_OP[command.opcode]
                if status != ST_OK:
                    assert command.status == status, f"{command} vs stage A {status}"
                else:
                    assert command.status == ST_OK, f"{command} vs stage A OK"
    cocotb.log.info("random mix: %d commands, statuses %s", len(bench.pushed), dict(statuses))
    assert statuses[ST_OK] > 20 and statuses[ST_ABORTED] > 0 and statuses[ST_BAD_STATE] > 0


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

BUILDS = {
    "default": {},
    "small": {"SBR_GROUPS": "16", "SBR_MAX_WINDOW": "4", "SBR_MAX_CHILDREN": "4"},
}


def run_build(name):
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "ctrl" / f"cmd_engine_{name}"
    defines = BUILDS[name]
    sources = [root / "rtl" / f for f in ("sbr_pkg.sv", "sbr_fifo.sv", "sbr_rr_arbiter.sv",
                                          "sbr_cmd_park.sv", "sbr_cmd_walker.sv",
                                          "sbr_cmd_queue.sv", "sbr_cmd_contexts.sv",
                                          "sbr_cmd_compl.sv", "sbr_cmd_engine.sv")]
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=sources + [here / "sbr_cmd_engine_tb.sv"],
        hdl_toplevel="sbr_cmd_engine_tb",
        build_dir=build,
        defines={name: int(value) for name, value in defines.items()},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_cmd_engine",
        hdl_toplevel="sbr_cmd_engine_tb",
        build_dir=build,
        test_dir=here,
        extra_env=defines,
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+11"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 15 and failed == 0


def test_cmd_engine_default():
    run_build("default")


def test_cmd_engine_small():
    run_build("small")
