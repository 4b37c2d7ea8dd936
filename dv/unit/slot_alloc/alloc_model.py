# ============================================================================
# alloc_model.py : reference slot allocator (stage A)
# ============================================================================

from collections import deque
from dataclasses import dataclass, field

SEQ_MOD = 1 << 32
LAP_MOD = 16
GEN_MOD = 256

# ----------------------------------------------------------------------------
# Codes
# ----------------------------------------------------------------------------

OK_NOP, OK_HDR, OK_ACK, OK_RELEASE, OK_SENT, OK_POISON, OK_EXPIRE, OK_CMD, OK_WALK = range(9)
CO_CREATE, CO_MODIFY, CO_RETIRE, CO_ABORT, CO_QUOTA, CO_FLIP, CO_FREE = range(7)
WALK_ABORT, WALK_CLEAR = 0, 1
GS_FREE, GS_ACTIVE, GS_DRAINING, GS_ABORTING = range(4)
UNUSED, OWNED, RELEASED = range(3)
MARK_NONE, MARK_TIMEOUT, MARK_POISON, MARK_FRAMING, MARK_EXPIRED = range(5)
MARK_STALE = 6
ST_OK, ST_ABORTED, ST_BUSY, ST_BAD_GROUP, ST_BAD_STATE, ST_BAD_ARG = range(6)

DROP = {
    "NONE": 0,
    "GROUP_FREE": 7,
    "BAD_CHILD": 8,
    "STALE_EPOCH": 9,
    "NO_SLOT": 10,
    "DRAINING": 11,
    "GROUP_ABORTING": 12,
    "STALE_CHUNK": 14,
    "RESULT_AT_ROOT": 15,
    "RESULT_UNEXPECTED": 16,
}

# ----------------------------------------------------------------------------
# State
# ----------------------------------------------------------------------------


@dataclass
class GroupCfg:
    epoch: int = 0
    children: int = 1
    window_log2: int = 0
    is_root: int = 1


@dataclass
class Copy:
    state: int = UNUSED
    slot: int = 0
    lap: int = 0
    mark: int = MARK_NONE


@dataclass
class Group:
    state: int = GS_FREE
    ptr: int = 0
    cfg: list = field(default_factory=lambda: [GroupCfg(), GroupCfg()])
    used: int = 0
    quota: int = 0
    newest: dict = field(default_factory=dict)


@dataclass
class Expect:
    """What stage A must produce for one op, two cycles after it enters."""

    kind: int
    drop: int = 0
    slot_valid: bool = False
    alloc_new: bool = False
    slot: int = 0
    gen: int = 0
    ack_valid: bool = False
    ack_slot: int = 0
    ack_gen: int = 0
    late_mark: int = MARK_NONE
    aged: bool = False
    release: int | None = None
    idle: int | None = None
    rsp: dict | None = None


class AllocModel:
    """Stage A of the slot-op pipeline, one op at a time, in issue cycles.

    A slot released by the op entering at cycle c can be allocated by an op
    entering at cycle c + quarantine or later, in release order behind every
    slot already free.
    """

    def __init__(self, slots, groups, max_window, max_children, quarantine):
        self.slots = slots
        self.groups_count = groups
        self.max_window = max_window
        self.max_children = max_children
        self.quarantine = quarantine
        self.groups = [Group() for _ in range(groups)]
        self.map = {}
        self.free = deque(range(slots))
        self.held = deque()
        self.gen = [0] * slots
        self.owner = {}

    # ------------------------------------------------------------------ map

    def row(self, group, pos):
        return self.map.setdefault((group, pos), [Copy(), Copy()])

    @staticmethod
    def locate(seq, window_log2):
        width = 1 << window_log2
        pos = seq % width
        copy = (seq // width) % 2
        lap = (seq // (2 * width)) % LAP_MOD
        return pos, copy, lap

    def active(self, group):
        entry = self.groups[group]
        return entry.cfg[entry.ptr]

    def settle(self, cycle):
        while self.held and self.held[0][0] <= cycle:
            self.free.append(self.held.popleft()[1])

    # ------------------------------------------------------------------ ops

    def apply(self, cycle, op):
        self.settle(cycle)
        kind = op["kind"]
        if kind == OK_HDR:
            return self.header(op)
        if kind == OK_RELEASE:
            return self.release(cycle, op)
        if kind == OK_WALK:
            return self.walk(op)
        if kind == OK_CMD:
            return self.command(op)
        return Expect(kind=kind)

    def header(self, op):
        out = Expect(kind=OK_HDR)
        group = op["group"]
        entry = self.groups[group]
        cfg = self.active(group)
        if entry.state == GS_FREE:
            out.drop = DROP["GROUP_FREE"]
            return out
        if entry.state == GS_ABORTING:
            out.drop = DROP["GROUP_ABORTING"]
            return out
        if op["epoch"] != cfg.epoch:
            out.drop = DROP["STALE_EPOCH"]
            return out
        if not op["result"] and op["child"] >= cfg.children:
            out.drop = DROP["BAD_CHILD"]
            return out
        if op["result"] and cfg.is_root:
            out.drop = DROP["RESULT_AT_ROOT"]
            return out

        seq = op["seq"]
        pos, copy, lap = self.locate(seq, cfg.window_log2)
        copies = self.row(group, pos)
        own = copies[copy]

        # Receipt of chunk S - W, whatever happens to S itself
        _, prev_copy, prev_lap = self.locate((seq - (1 << cfg.window_log2)) % SEQ_MOD,
                                             cfg.window_log2)
        prev = copies[prev_copy]
        if not op["result"] and prev.state == OWNED and prev.lap == prev_lap:
            out.ack_valid = True
            out.ack_slot = prev.slot
            out.ack_gen = self.gen[prev.slot]

        # Far behind the newest allocated chunk of its position, whatever the
        # copy holds
        width = 1 << cfg.window_log2
        newest = entry.newest.get(pos)
        if newest is not None:
            age = (newest - seq) % SEQ_MOD
            if 2 * width <= age < SEQ_MOD // 2:
                out.aged = True
                if op["result"]:
                    out.drop = DROP["RESULT_UNEXPECTED"]
                else:
                    out.drop = DROP["STALE_CHUNK"]
                    out.late_mark = MARK_STALE
                return out

        step = (lap - own.lap) % LAP_MOD
        want = False
        if op["result"]:
            if own.state == OWNED and step == 0:
                self.use_existing(out, own.slot)
            else:
                out.drop = DROP["RESULT_UNEXPECTED"]
            return out
        if own.state == UNUSED:
            want = True
        elif own.state == RELEASED:
            if 1 <= step <= 7:
                want = True
            else:
                out.drop = DROP["STALE_CHUNK"]
                out.late_mark = own.mark if step == 0 else MARK_STALE
        elif step == 0:
            self.use_existing(out, own.slot)
        elif 1 <= step <= 7:
            out.drop = DROP["NO_SLOT"]
        else:
            out.drop = DROP["STALE_CHUNK"]
            out.late_mark = MARK_STALE

        if want:
            if entry.state == GS_DRAINING:
                out.drop = DROP["DRAINING"]
            elif entry.used >= entry.quota or not self.free:
                out.drop = DROP["NO_SLOT"]
            else:
                slot = self.free.popleft()
                assert slot not in self.owner
                self.gen[slot] = (self.gen[slot] + 1) % GEN_MOD
                own.state, own.slot, own.lap, own.mark = OWNED, slot, lap, MARK_NONE
                entry.used += 1
                if newest is None or 1 <= (seq - newest) % SEQ_MOD < SEQ_MOD // 2:
                    entry.newest[pos] = seq
                self.owner[slot] = (group, seq)
                out.slot_valid = out.alloc_new = True
                out.slot = slot
                out.gen = self.gen[slot]
        return out

    def use_existing(self, out, slot):
        out.slot_valid = True
        out.slot = slot
        out.gen = self.gen[slot]

    def release(self, cycle, op):
        out = Expect(kind=OK_RELEASE)
        group = op["group"]
        cfg = self.active(group)
        slot, gen = op["slot"], op["gen"]
        pos, copy, _ = self.locate(op["seq"], cfg.window_log2)
        own = self.row(group, pos)[copy]
        if gen != self.gen[slot] or own.state != OWNED or own.slot != slot:
            return out
        entry = self.groups[group]
        own.state, own.mark = RELEASED, op["mark"]
        entry.used -= 1
        assert entry.used >= 0
        self.gen[slot] = (self.gen[slot] + 1) % GEN_MOD
        self.held.append((cycle + self.quarantine, slot))
        del self.owner[slot]
        out.slot_valid = True
        out.slot = slot
        out.gen = gen
        out.release = slot
        if entry.used == 0 and entry.state in (GS_DRAINING, GS_ABORTING):
            out.idle = group
        return out

    def walk(self, op):
        out = Expect(kind=OK_WALK)
        group = op["group"]
        copies = self.row(group, op["pos"])
        if op["walk"] == WALK_ABORT:
            target = copies[op["copy"]]
            if target.state == OWNED:
                out.slot_valid = True
                out.slot = target.slot
                out.gen = self.gen[target.slot]
        else:
            assert all(c.state != OWNED for c in copies), "clear walk over an owned copy"
            copies[0], copies[1] = Copy(), Copy()
        out.rsp = self.response(op, ST_OK, walk=True)
        return out

    def command(self, op):
        out = Expect(kind=OK_CMD)
        group = op["group"]
        entry = self.groups[group]
        cmd = op["cmd"]
        new_cfg = op.get("cfg")
        status = ST_OK

        def args_ok():
            return (1 <= new_cfg.children <= self.max_children
                    and (1 << new_cfg.window_log2) <= self.max_window)

        if cmd == CO_CREATE:
            if entry.state != GS_FREE:
                status = ST_BAD_STATE
            elif not args_ok():
                status = ST_BAD_ARG
            else:
                entry.cfg[0] = new_cfg
                entry.ptr = 0
                entry.state = GS_ACTIVE
                entry.used = 0
                entry.quota = op["quota"]
                entry.newest = {}
        elif cmd == CO_MODIFY:
            if entry.state != GS_ACTIVE:
                status = ST_BAD_STATE
            elif not args_ok() or new_cfg.epoch == self.active(group).epoch:
                status = ST_BAD_ARG
            else:
                entry.cfg[1 - entry.ptr] = new_cfg
                entry.state = GS_DRAINING
        elif cmd == CO_RETIRE:
            if entry.state != GS_ACTIVE:
                status = ST_BAD_STATE
            else:
                entry.state = GS_DRAINING
        elif cmd == CO_ABORT:
            if entry.state in (GS_FREE, GS_ABORTING):
                status = ST_BAD_STATE
            else:
                entry.state = GS_ABORTING
        elif cmd == CO_QUOTA:
            if entry.state == GS_FREE:
                status = ST_BAD_STATE
            else:
                entry.quota = op["quota"]
        elif cmd == CO_FLIP:
            assert entry.used == 0
            entry.ptr = 1 - entry.ptr
            entry.state = GS_ACTIVE
            entry.newest = {}
        elif cmd == CO_FREE:
            assert entry.used == 0
            entry.state = GS_FREE
            entry.ptr = 0
        out.rsp = self.response(op, status, walk=False)
        return out

    def response(self, op, status, walk):
        return {
            "group": op["group"],
            "cmd": op["cmd"],
            "tag": op.get("tag", 0),
            "status": status,
            "used_zero": int(self.groups[op["group"]].used == 0),
            "walk": op.get("walk", 0),
            "walk_last": op.get("last", 0),
            "is_walk": int(walk),
        }

    # ------------------------------------------------------------- queries

    def owned_chunks(self, group=None):
        return [(slot, g, seq) for slot, (g, seq) in self.owner.items()
                if group is None or g == group]

    def counts(self):
        return len(self.free), len(self.held), len(self.owner)
