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

(OK_NOP, OK_HDR, OK_ACK, OK_RELEASE, OK_SENT, OK_POISON, OK_EXPIRE, OK_CMD, OK_WALK,
 OK_REPLAY, OK_PREL) = range(11)
CV_NONE, CV_FOLD, CV_PARK, CV_OPEN_PARK, CV_REPLAY, CV_DROP = range(6)
RED_SUM, RED_MIN, RED_MAX = range(3)
DT_FP32, DT_BF16, DT_FP16, DT_INT32 = range(4)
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
    "DUPLICATE": 13,
    "MISMATCH": 17,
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
    child_order: int = 0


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
    verdict: int = CV_NONE
    overwrite: bool = False
    complete: bool = False
    replay_next: bool = False
    park_valid: bool = False
    park_slot: int = 0
    park_gen: int = 0


@dataclass
class DirRow:
    """Parking directory row of one chunk slot."""

    ordered: bool
    cursor: int
    count: int
    opcode: int
    dtype: int
    length: int
    seq: int
    parked: dict = field(default_factory=dict)

    def live(self):
        return self.ordered and self.cursor < self.count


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
        # Parking directory, parked and replay-held slots, drain FIFO and drainer
        self.dir = {}
        self.parked = set()
        self.replay_held = set()
        self.drain_fifo = deque()
        self.drain_current = None
        self.drain_loaded = False
        self.drain_reading = False
        self.drain_left = []
        self.draining = set()
        self.op_cycles = set()
        self.dir_read_cycles = set()
        self.drain_idle = {}
        self.drained = 0
        self.drain_log = []
        self.advanced = -1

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

    # --------------------------------------------------------------- drainer

    def advance(self, until):
        """Runs the drainer through read cycle `until` (ops enter the read
        cycle two cycles after issue). A drainer release entering the read
        cycle at x acts as an op issued at x - 2 and frees the first two
        parked entries of the row, lowest child first. The row is read in a
        cycle in which no op reads the directory, and the next chunk is taken
        in the step that frees the last one."""
        while self.advanced < until:
            x = self.advanced + 1
            self.advanced = x
            op_here = x in self.op_cycles
            dir_busy = x in self.dir_read_cycles
            visible = bool(self.drain_fifo) and self.drain_fifo[0][0] <= x
            current = self.drain_current
            read = (current is not None and not self.drain_loaded
                    and not self.drain_reading and not dir_busy)
            issue = current is not None and self.drain_loaded and not op_here
            done = False
            if issue:
                chunk, group = current
                if self.drain_left:
                    for _, slot in self.drain_left[:2]:
                        self.drain_release(x, slot, group)
                    del self.drain_left[:2]
                else:
                    self.settle(x - 2)
                    self.held.append((x - 2 + self.quarantine, chunk))
                    self.draining.remove(chunk)
                    done = True
            if self.drain_reading:
                self.drain_loaded = True
                self.drain_left = sorted(self.dir[current[0]].parked.items())
            self.drain_reading = read
            if done:
                self.drain_current = None
            if visible and self.drain_current is None:
                _, chunk, group = self.drain_fifo.popleft()
                self.drain_current = (chunk, group)
                self.drain_loaded = False

    def drain_release(self, x, slot, group):
        self.settle(x - 2)
        entry = self.groups[group]
        assert slot in self.parked
        self.parked.remove(slot)
        self.gen[slot] = (self.gen[slot] + 1) % GEN_MOD
        self.held.append((x - 2 + self.quarantine, slot))
        entry.used -= 1
        assert entry.used >= 0
        self.drained += 1
        self.drain_log.append((x, slot))
        if entry.used == 0 and entry.state in (GS_DRAINING, GS_ABORTING):
            self.drain_idle[x + 3] = group

    def drain_busy(self):
        return bool(self.drain_fifo) or self.drain_current is not None

    # ------------------------------------------------------------------ ops

    def apply(self, cycle, op):
        self.advance(cycle + 1)
        self.op_cycles.add(cycle + 2)
        if op["kind"] in (OK_HDR, OK_RELEASE, OK_REPLAY):
            self.dir_read_cycles.add(cycle + 3)
        self.settle(cycle)
        self.cycle_now = cycle
        kind = op["kind"]
        if kind == OK_HDR:
            return self.header(op)
        if kind == OK_RELEASE:
            return self.release(cycle, op)
        if kind == OK_WALK:
            return self.walk(op)
        if kind == OK_CMD:
            return self.command(op)
        if kind == OK_REPLAY:
            return self.replay(op)
        if kind == OK_PREL:
            return self.park_release(op)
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
            self.ordered_contribution(out, op, own.slot)
        elif 1 <= step <= 7:
            out.drop = DROP["NO_SLOT"]
        else:
            out.drop = DROP["STALE_CHUNK"]
            out.late_mark = MARK_STALE

        if want:
            ordered = (cfg.child_order and op.get("opcode", RED_SUM) == RED_SUM
                       and op.get("dtype", DT_FP32) != DT_INT32)
            open_park = ordered and op["child"] != 0
            need = 2 if open_park else 1
            if entry.state == GS_DRAINING:
                out.drop = DROP["DRAINING"]
            elif entry.used + need > entry.quota or len(self.free) < need:
                out.drop = DROP["NO_SLOT"]
                if open_park:
                    out.verdict = CV_DROP
            else:
                slot = self.take()
                own.state, own.slot, own.lap, own.mark = OWNED, slot, lap, MARK_NONE
                entry.used += need
                if newest is None or 1 <= (seq - newest) % SEQ_MOD < SEQ_MOD // 2:
                    entry.newest[pos] = seq
                self.owner[slot] = (group, seq)
                out.slot_valid = out.alloc_new = True
                out.slot = slot
                out.gen = self.gen[slot]
                row = DirRow(ordered=bool(ordered), cursor=0, count=cfg.children,
                             opcode=op.get("opcode", RED_SUM), dtype=op.get("dtype", DT_FP32),
                             length=op.get("length", 64), seq=seq)
                self.dir[slot] = row
                if ordered and not open_park:
                    row.cursor = 1
                    out.verdict = CV_FOLD
                    out.overwrite = True
                    out.complete = cfg.children == 1
                elif open_park:
                    park = self.take()
                    self.parked.add(park)
                    row.parked[op["child"]] = park
                    out.verdict = CV_OPEN_PARK
                    out.park_valid = True
                    out.park_slot = park
                    out.park_gen = self.gen[park]
        return out

    def take(self):
        slot = self.free.popleft()
        assert slot not in self.owner and slot not in self.parked
        self.gen[slot] = (self.gen[slot] + 1) % GEN_MOD
        return slot

    def ordered_contribution(self, out, op, slot):
        """Fold, park or drop of a contribution to an ordered chunk."""
        row = self.dir.get(slot)
        if op["result"] or row is None or not row.live() or row.seq != op["seq"]:
            return
        child = op["child"]
        entry = self.groups[op["group"]]
        if (row.opcode, row.dtype, row.length) != (op.get("opcode", RED_SUM),
                                                    op.get("dtype", DT_FP32),
                                                    op.get("length", 64)):
            out.verdict, out.drop = CV_DROP, DROP["MISMATCH"]
        elif child < row.cursor or child in row.parked:
            out.verdict, out.drop = CV_DROP, DROP["DUPLICATE"]
        elif child == row.cursor:
            out.verdict = CV_FOLD
            out.overwrite = child == 0
            row.cursor = child + 1
            out.complete = row.cursor == row.count
            out.replay_next = row.cursor in row.parked
        elif entry.used < entry.quota and self.free:
            park = self.take()
            self.parked.add(park)
            row.parked[child] = park
            entry.used += 1
            out.verdict = CV_PARK
            out.park_valid = True
            out.park_slot = park
            out.park_gen = self.gen[park]
        else:
            out.verdict, out.drop = CV_DROP, DROP["NO_SLOT"]

    def replay(self, op):
        out = Expect(kind=OK_REPLAY, verdict=CV_DROP)
        slot, gen = op["slot"], op["gen"]
        row = self.dir.get(slot)
        if gen != self.gen[slot] or row is None or not row.live() or row.cursor not in row.parked:
            return out
        assert slot in self.owner
        park = row.parked.pop(row.cursor)
        self.parked.remove(park)
        self.replay_held.add(park)
        row.cursor += 1
        out.verdict = CV_REPLAY
        out.slot_valid = True
        out.slot, out.gen = slot, gen
        out.complete = row.cursor == row.count
        out.replay_next = row.cursor in row.parked
        out.park_valid = True
        out.park_slot = park
        out.park_gen = self.gen[park]
        return out

    def park_release(self, op):
        out = Expect(kind=OK_PREL)
        slot, gen = op["slot"], op["gen"]
        if gen != self.gen[slot]:
            return out
        assert slot in self.replay_held, "parking slot released twice"
        self.replay_held.remove(slot)
        entry = self.groups[op["group"]]
        self.gen[slot] = (self.gen[slot] + 1) % GEN_MOD
        self.held.append((self.cycle_now + self.quarantine, slot))
        entry.used -= 1
        assert entry.used >= 0
        if entry.used == 0 and entry.state in (GS_DRAINING, GS_ABORTING):
            out.idle = op["group"]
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
        row = self.dir.get(slot)
        if row is not None and row.ordered and row.parked:
            # Visible to the drainer a cycle after the decide cycle
            self.drain_fifo.append((cycle + 5, slot, group))
            self.draining.add(slot)
        else:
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

    def holdings(self):
        """Slots held as parked entries, by replays and as draining chunks."""
        return len(self.parked), len(self.replay_held), len(self.draining)
