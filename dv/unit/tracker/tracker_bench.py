# ============================================================================
# tracker_bench.py : driver, checker and stage A stand-in for sbr_tracker
# ============================================================================

import os
import random
from collections import Counter, defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

import pkg_layout
from tracker_model import C, TrackerModel, is_ordered_sum

PARAMS, STRUCTS = pkg_layout.load()
SLOTS = int(os.environ.get("SBR_SLOTS", "1024"))
GEN_MASK = (1 << PARAMS["GEN_W"]) - 1
SEQ_MASK = (1 << PARAMS["SEQ_W"]) - 1

# Cycles between issued ops: 1 is the one-op-per-cycle pipeline, 2 the release
ISSUE_GAP = int(os.environ.get("SBR_ISSUE_GAP", "2"))

# An op spawned by the tracker, or posted after one of its decisions, reaches
# stage T at least this many cycles after the op that caused it: the output
# register, the spawn FIFO, issue and the five cycles from issue to stage T
SPAWN_LOOP = 8

# Retransmission events the tracker can hold back

# Output port, its valid and its type
PORTS = (
    ("dec", "dec_valid", "decision_t"),
    ("spawn", "spawn_valid", "op_t"),
    ("dl_wr", "dl_wr_valid", "deadline_wr_t"),
    ("copy_req", "copy_req_valid", "copy_req_t"),
    ("notify_req", "notify_req_valid", "pkt_meta_t"),
    ("evt", "evt_valid", "cnt_evt_t"),
)

# Counter pulses, checked for presence only
PULSES = ("park_event", "replay_event")

# Drops taken before the window map; they prove no receipt
GROUP_LEVEL = ("DROP_GROUP_FREE", "DROP_GROUP_ABORTING", "DROP_STALE_EPOCH", "DROP_BAD_CHILD",
               "DROP_RESULT_AT_ROOT")


def group_cfg(**fields):
    cfg = dict(epoch=7, children=4, window_log2=2, is_root=1, parent_port=9, up_child=3,
               mcast_group=0x1234, acc_timeout=20, wait_timeout=30, resend_interval=4,
               child_order=0)
    cfg.update(fields)
    return cfg


def header(group, seq, child, cfg, **fields):
    hdr = dict(group=group, epoch=cfg["epoch"], seq=seq & SEQ_MASK, child=child,
               opcode=C["RED_SUM"], dtype=C["DT_BF16"], result=0, retransmit=0,
               src_port=0x40 + child, length=1024, last_row=7)
    hdr.update(fields)
    return hdr


def junk(rng, struct_name):
    """Random contents for fields the receiver must ignore."""
    return STRUCTS[struct_name].unpack(rng.getrandbits(STRUCTS[struct_name].width))


# ----------------------------------------------------------------------------
# Stage A stand-in
# ----------------------------------------------------------------------------

class Row:
    """Directory row of an ordered chunk: cursor and parked children."""

    def __init__(self, hdr, children):
        self.seq = hdr["seq"]
        self.shape = (hdr["opcode"], hdr["dtype"], hdr["length"])
        self.children = children
        self.cursor = 0
        self.parked = {}


class StageA:
    """Chunk-to-slot ownership and child-order verdicts as stage A reports them; laps
    and quotas are not modelled, and a group's parks can be refused by park_room."""

    def __init__(self, slots, rng):
        self.rng = rng
        self.gen = [0] * slots
        self.free = deque(range(slots))
        self.owner = {}
        self.chunk_of = {}
        self.marks = {}
        self.cfgs = {}
        self.rows = {}
        self.park_room = {}
        self.replay_owned = {}

    def _park_free(self, group, needed):
        room = self.park_room.get(group)
        return len(self.free) >= needed and (room is None or room >= 1)

    def _take_park(self, group):
        if not self._park_free(group, 1):
            return None
        if group in self.park_room:
            self.park_room[group] -= 1
        slot = self.free.popleft()
        self.gen[slot] = (self.gen[slot] + 1) & GEN_MASK
        return slot

    def _free_park(self, slot):
        self.gen[slot] = (self.gen[slot] + 1) & GEN_MASK
        self.free.append(slot)

    def _fold(self, a2t, row):
        """Move the cursor past a fold or replay."""
        row.cursor += 1
        a2t["co_complete"] = int(row.cursor == row.children)
        a2t["co_replay_next"] = int(row.cursor in row.parked)

    def _ordered(self, a2t, hdr, slot):
        row = self.rows.get(slot)
        if row is None or row.seq != hdr["seq"] or row.cursor >= row.children:
            return
        child = hdr["child"]
        if (hdr["opcode"], hdr["dtype"], hdr["length"]) != row.shape:
            a2t.update(co_verdict=C["CV_DROP"], drop=C["DROP_MISMATCH"])
        elif child < row.cursor or child in row.parked:
            a2t.update(co_verdict=C["CV_DROP"], drop=C["DROP_DUPLICATE"])
        elif child == row.cursor:
            a2t.update(co_verdict=C["CV_FOLD"], co_overwrite=int(child == 0))
            self._fold(a2t, row)
        else:
            park = self._take_park(a2t["op"]["group"])
            if park is None:
                a2t.update(co_verdict=C["CV_DROP"], drop=C["DROP_NO_SLOT"])
            else:
                row.parked[child] = park
                a2t.update(co_verdict=C["CV_PARK"], park_valid=1, park_slot=park,
                           park_gen=self.gen[park])

    def _a2t(self, op, cfg=None):
        a2t = dict(op=op, cfg=cfg if cfg is not None else junk(self.rng, "group_cfg_t"),
                   drop=C["DROP_NONE"], slot_valid=0, alloc_new=0,
                   slot=self.rng.randrange(SLOTS), gen=self.rng.getrandbits(8), ack_valid=0,
                   ack_slot=self.rng.randrange(SLOTS), ack_gen=self.rng.getrandbits(8),
                   late_mark=C["MARK_NONE"], co_verdict=C["CV_NONE"], co_overwrite=0,
                   co_complete=0, co_replay_next=0, park_valid=0,
                   park_slot=self.rng.randrange(SLOTS), park_gen=self.rng.getrandbits(8))
        return a2t

    def _op(self, kind, group=0, hdr=None, target=None, cmd=None):
        op = dict(kind=C[kind], group=group,
                  hdr=hdr if hdr is not None else junk(self.rng, "hdr_req_t"),
                  target=target if target is not None else junk(self.rng, "slot_ref_t"),
                  cmd=cmd if cmd is not None else junk(self.rng, "cmd_req_t"))
        return op

    def header(self, group, hdr, force=None, alias=None):
        """Stage A's answer; alias names an owned chunk whose copy and lap the header shares."""
        cfg = self.cfgs[group]
        a2t = self._a2t(self._op("OK_HDR", group, hdr=hdr), cfg=cfg)
        key = (group, hdr["seq"] if alias is None else alias & SEQ_MASK)
        if force is not None:
            a2t["drop"] = C[force]
        elif hdr["result"]:
            if key in self.owner:
                slot = self.owner[key]
                a2t.update(slot_valid=1, slot=slot, gen=self.gen[slot])
            else:
                a2t["drop"] = C["DROP_RESULT_UNEXPECTED"]
        elif key in self.owner:
            slot = self.owner[key]
            a2t.update(slot_valid=1, slot=slot, gen=self.gen[slot])
            self._ordered(a2t, hdr, slot)
        elif key in self.marks:
            a2t["drop"] = C["DROP_STALE_CHUNK"]
            a2t["late_mark"] = self.marks[key]
        else:
            ordered = cfg.get("child_order") and is_ordered_sum(hdr["opcode"], hdr["dtype"])
            opens_park = ordered and hdr["child"] != 0
            if opens_park and not self._park_free(group, 2):
                a2t.update(co_verdict=C["CV_DROP"], drop=C["DROP_NO_SLOT"])
            elif not self.free:
                a2t["drop"] = C["DROP_NO_SLOT"]
            else:
                slot = self.free.popleft()
                self.gen[slot] = (self.gen[slot] + 1) & GEN_MASK
                self.owner[key] = slot
                self.chunk_of[slot] = key
                a2t.update(slot_valid=1, alloc_new=1, slot=slot, gen=self.gen[slot])
                if ordered:
                    row = Row(hdr, cfg["children"])
                    self.rows[slot] = row
                    if not opens_park:
                        a2t.update(co_verdict=C["CV_FOLD"], co_overwrite=1)
                        self._fold(a2t, row)
                    else:
                        park = self._take_park(group)
                        row.parked[hdr["child"]] = park
                        a2t.update(co_verdict=C["CV_OPEN_PARK"], park_valid=1,
                                   park_slot=park, park_gen=self.gen[park])

        window = 1 << cfg["window_log2"]
        previous = (group, (hdr["seq"] - window) & SEQ_MASK)
        if not hdr["result"] and force not in GROUP_LEVEL and previous in self.owner:
            slot = self.owner[previous]
            a2t.update(ack_valid=1, ack_slot=slot, ack_gen=self.gen[slot])
        return a2t

    def spawned(self, spawn):
        """The op that a spawned ACK or RELEASE becomes when it reaches stage T."""
        target = dict(junk(self.rng, "slot_ref_t"), **spawn["target"])
        if spawn["kind"] == C["OK_ACK"]:
            hdr = dict(junk(self.rng, "hdr_req_t"), **spawn["hdr"])
            return self._a2t(self._op("OK_ACK", spawn["group"], hdr=hdr, target=target),
                             cfg=self.cfgs.get(spawn["group"]))
        slot = target["slot"]
        a2t = self._a2t(self._op("OK_RELEASE", spawn["group"], target=target),
                        cfg=self.cfgs.get(spawn["group"]))
        a2t.update(slot=slot, gen=target["gen"])
        if self.gen[slot] == target["gen"] and slot in self.chunk_of:
            key = self.chunk_of.pop(slot)
            del self.owner[key]
            self.marks[key] = target["mark"]
            self.gen[slot] = (self.gen[slot] + 1) & GEN_MASK
            self.free.append(slot)
            # the drainer releases every entry still parked
            row = self.rows.pop(slot, None)
            if row is not None:
                for park in row.parked.values():
                    self._free_park(park)
            a2t["slot_valid"] = 1
        return a2t

    def replay(self, request):
        """Stage A's answer to a replay op of the chunk in request."""
        target = dict(junk(self.rng, "slot_ref_t"), slot=request["slot"], gen=request["gen"])
        group = request["group"]
        a2t = self._a2t(self._op("OK_REPLAY", group, target=target), cfg=self.cfgs.get(group))
        a2t.update(co_verdict=C["CV_DROP"], slot_valid=0, park_valid=0)
        slot = request["slot"]
        row = self.rows.get(slot)
        if self.gen[slot] == request["gen"] and row is not None and row.cursor in row.parked:
            park = row.parked.pop(row.cursor)
            self.replay_owned[park] = self.gen[park]
            a2t.update(co_verdict=C["CV_REPLAY"], slot_valid=1, slot=slot, gen=request["gen"],
                       park_valid=1, park_slot=park, park_gen=self.gen[park])
            self._fold(a2t, row)
        return a2t

    def prel(self, slot, gen):
        """The parking release that the accumulator posts at the end of a replay."""
        target = dict(junk(self.rng, "slot_ref_t"), slot=slot, gen=gen)
        a2t = self._a2t(self._op("OK_PREL", self.rng.randrange(16), target=target))
        if self.replay_owned.get(slot) == gen:
            del self.replay_owned[slot]
            self._free_park(slot)
        return a2t

    def ref(self, kind, slot, gen=None, reason=0):
        target = dict(slot=slot, gen=self.gen[slot] if gen is None else gen, child=0,
                      mark=C["MARK_NONE"], reason=reason)
        return self._a2t(self._op(kind, self.rng.randrange(16), target=target))

    def walk(self, group, seq):
        cmd = dict(junk(self.rng, "cmd_req_t"), walk=C["WALK_ABORT"])
        a2t = self._a2t(self._op("OK_WALK", group, cmd=cmd), cfg=self.cfgs[group])
        key = (group, seq & SEQ_MASK)
        if key in self.owner:
            slot = self.owner[key]
            a2t.update(slot_valid=1, slot=slot, gen=self.gen[slot])
        return a2t


# ----------------------------------------------------------------------------
# Driver and checker
# ----------------------------------------------------------------------------

class Issued:
    def __init__(self, a2t, not_before=0):
        self.a2t = a2t
        self.not_before = not_before
        self.sample = None
        self.expect = None
        self.done = Event()


class Bench:
    """Issues ops at most one per ISSUE_GAP cycles and checks every output against the model."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        # Op issue's answers draw from their own stream, so the traffic of a
        # seed is the same at every issue gap
        self.offer_rng = random.Random(seed + 1000)
        self.model = TrackerModel(SLOTS)
        self.stage_a = StageA(SLOTS, self.rng)
        self.queue = deque()
        self.expected = defaultdict(dict)
        self.errors = []
        self.edge = 0
        self.last_issue = -10
        self.now = 0
        self.spacing = ISSUE_GAP
        self.checked = 0
        self.tally = Counter()
        # Op issue's side of the replay handshake
        self.take_replays = True
        self.take_chance = 1.0
        self.taken = deque()
        self.offer_wait = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.a2t_valid.value = 0
        dut.a2t.value = 0
        dut.now_tick.value = 0
        dut.replay_ready.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cycles = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycles += 1
            if dut.init_done.value:
                break
            assert cycles <= SLOTS + 4, "init_done did not rise after the slot sweep"
        assert cycles >= SLOTS, f"init_done after {cycles} cycles, before every slot was cleared"
        cocotb.start_soon(self._run())

    def configure(self, group, **fields):
        self.stage_a.cfgs[group] = group_cfg(**fields)
        return self.stage_a.cfgs[group]

    # -------------------------------------------------------------- issue

    def submit(self, a2t, not_before=0):
        issued = Issued(a2t, not_before)
        self.queue.append(issued)
        return issued

    async def op(self, a2t, not_before=0):
        issued = self.submit(a2t, not_before)
        await issued.done.wait()
        return issued.expect

    async def hdr(self, group, seq, child, force=None, alias=None, **fields):
        cfg = self.stage_a.cfgs[group]
        return await self.op(self.stage_a.header(group, header(group, seq, child, cfg, **fields),
                                                 force=force, alias=alias))

    async def feed(self, expect):
        """Send a spawned op back through the pipeline, as the issue stage would."""
        if expect is not None and expect.spawn is not None:
            return await self.op(self.stage_a.spawned(expect.spawn),
                                 not_before=expect.sample + SPAWN_LOOP)
        return None

    async def take_replay(self, cycles=40):
        """The next replay that op issue takes."""
        self.take_replays = True
        for _ in range(cycles):
            if self.taken:
                return self.taken.popleft()
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"no replay offered in {cycles} cycles, model has "
                             f"{self.model.pending}")

    async def replay(self, request=None):
        """Take a replay and send it through stage A to the tracker."""
        if request is None:
            request = await self.take_replay()
        return await self.op(self.stage_a.replay(request))

    async def prel(self, expect):
        """The parking release that ends a replay decision that owned its parking slot."""
        dec = expect.dec
        if not dec["park_valid"]:
            return None
        return await self.op(self.stage_a.prel(dec["park_slot"], dec["park_gen"]),
                             not_before=expect.sample + SPAWN_LOOP)

    async def settle(self, cycles=4):
        while self.queue:
            await RisingEdge(self.dut.clk)
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.finish()

    def finish(self):
        if self.errors:
            raise AssertionError("\n".join(self.errors[:20]))

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.a2t_valid.value = 0
            dut.now_tick.value = self.now
            self._offer(self.edge)
            sample = self.edge + 1
            if (self.queue and sample - self.last_issue >= self.spacing and
                    sample >= self.queue[0].not_before):
                issued = self.queue.popleft()
                if sample - self.last_issue == 1:
                    self.tally["back to back"] += 1
                self.last_issue = sample
                self.model.edge = sample
                issued.sample = sample
                issued.expect = self.model.op(issued.a2t, self.now)
                issued.expect.sample = sample
                self._expect(sample, issued.expect)
                self._count(issued.expect)
                dut.a2t.value = STRUCTS["a2t_t"].pack(issued.a2t)
                dut.a2t_valid.value = 1
                issued.done.set()
            await RisingEdge(dut.clk)
            self.edge += 1
            await ReadOnly()
            self._check(self.edge)

    def _expect(self, sample, expect):
        due = self.expected[sample + 1]
        for port, value in (("dec", expect.dec), ("spawn", expect.spawn), ("dl_wr", expect.dl),
                            ("copy_req", expect.copy), ("notify_req", expect.notify)):
            if value is not None:
                due[port] = value
        if expect.events:
            due["evt"] = expect.events[0]
        for pulse in PULSES:
            if getattr(expect, pulse):
                due[pulse] = True

    def _count(self, expect):
        if expect.park_event:
            self.tally["park"] += 1
        if expect.dec is not None and expect.dec["replay"]:
            self.tally["replay accepted" if expect.dec["accept"] else "replay rejected"] += 1
            if expect.dec["park_valid"] and not expect.dec["accept"]:
                self.tally["replay rejected owning its parking slot"] += 1
            if expect.dec["complete"]:
                self.tally["completed by a replay"] += 1
        elif expect.dec is not None:
            if expect.dec["accept"]:
                self.tally["accept"] += 1
            else:
                self.tally[self._name("DROP_", expect.events[0]["reason"])] += 1
            if expect.dec["complete"]:
                self.tally["complete"] += 1
                self.tally[self._name("PK_", expect.dec["meta"]["kind"])] += 1
        if expect.copy is not None:
            self.tally[self._name("PK_", expect.copy["meta"]["kind"])] += 1
        if expect.notify is not None and expect.notify["mcast"] == 0:
            self.tally["late notification"] += 1
            if expect.notify["status"] == C["NT_STALE"]:
                self.tally["STALE notification"] += 1
        if expect.spawn is not None and expect.spawn["kind"] == C["OK_RELEASE"]:
            self.tally[self._name("MARK_", expect.spawn["target"]["mark"])] += 1

    def _offer(self, edge):
        """Op issue's answer to the offer made after edge, which transfers at the next edge.
        Every offer names a pending replay, and a pending replay is offered soon."""
        dut = self.dut
        ready = int(self.take_replays and self.offer_rng.random() < self.take_chance)
        dut.replay_ready.value = ready
        offered = int(dut.replay_valid.value)
        if offered:
            request = STRUCTS["replay_req_t"].unpack(dut.replay_req.value.to_unsigned())
            if not self.model.offered(request, edge):
                self.errors.append(f"edge {edge}: replay {request} offered but not pending, "
                                   f"model has {self.model.pending}")
            elif ready:
                self.model.take_replay(request, edge)
                self.taken.append(request)
                self.tally["replay taken"] += 1
        # The picker needs a few cycles per pick; twelve without an offer is a lost bit
        self.offer_wait = self.offer_wait + 1 if self.model.pending and not offered else 0
        if self.offer_wait == 12:
            self.errors.append(f"edge {edge}: replays {self.model.pending} never offered")

    @staticmethod
    def _name(prefix, value):
        return next(name for name, code in C.items() if name.startswith(prefix) and code == value)

    def _check(self, edge):
        due = self.expected.pop(edge, {})
        for port, valid, type_name in PORTS:
            shown = int(getattr(self.dut, valid).value)
            want = due.get(port)
            if shown and want is None:
                value = STRUCTS[type_name].unpack(getattr(self.dut, port).value.to_unsigned())
                self.errors.append(f"edge {edge}: unexpected {port} {value}")
            elif want is not None and not shown:
                self.errors.append(f"edge {edge}: missing {port} {want}")
            elif shown:
                value = STRUCTS[type_name].unpack(getattr(self.dut, port).value.to_unsigned())
                diff = compare(want, value)
                if diff:
                    self.errors.append(f"edge {edge}: {port} differs: {diff}")
                self.checked += 1
        for pulse in PULSES:
            shown = int(getattr(self.dut, pulse).value)
            if shown != int(due.get(pulse, False)):
                self.errors.append(f"edge {edge}: {pulse} is {shown}")
            self.checked += shown


def compare(want, seen, path=""):
    """Fields of want that differ in seen; fields want leaves out are free."""
    diffs = []
    for key, value in want.items():
        if isinstance(value, dict):
            diffs += compare(value, seen[key], f"{path}{key}.")
        elif seen[key] != value:
            diffs.append(f"{path}{key} expected {value} seen {seen[key]}")
    return diffs
