# ============================================================================
# engine.py : transaction-level model of the reduction engine
# ============================================================================

import heapq
import math
from collections import Counter, deque
from contextlib import contextmanager
from dataclasses import dataclass, field

from . import arith
from . import regs
from .config import Config, Timing
from .packet import Egress, Header, HDR_VERSION, max_payload, payload_beats, payload_rows

SEQ_MASK = 0xFFFFFFFF
SEQ_HALF = 1 << 31
LAP_MASK = 0xF
CMD_CONTEXTS = 16
CMD_PARK_DEPTH = 8
COPY_QUEUE_DEPTH = 16
COPY_GROUP_LIMIT = 2
NOTIFY_QUEUE_DEPTH = 32
EVENT_QUEUE_DEPTH = 32
CODEWORD_BITS = 39


class Ambiguous(Exception):
    """The stimulus landed inside a window where the outcome depends on cycle timing."""


class Fork(Ambiguous):
    """Two ops whose order the ports leave free and whose outcomes differ.

    A caller that keeps several engines can run one copy for each option, with the
    option entered in the copy's choices under key, and keep the copies that go on to
    explain what the ports show.
    """

    def __init__(self, message, key, options):
        super().__init__(message)
        self.key = key
        self.options = options


class ModelError(Exception):
    """What the engine did cannot be explained by the model."""


# ----------------------------------------------------------------------------
# State records
# ----------------------------------------------------------------------------

UNUSED, OWNED, RELEASED = "UNUSED", "OWNED", "RELEASED"

G_FREE, G_ACTIVE, G_DRAINING, G_ABORTING = "FREE", "ACTIVE", "DRAINING", "ABORTING"
GROUP_STATE_CODES = {G_FREE: 0, G_ACTIVE: 1, G_DRAINING: 2, G_ABORTING: 3}

S_ACCUM, S_COMPLETING, S_WAIT_PARENT, S_HOLD, S_RELEASED = (
    "ACCUM", "COMPLETING", "WAIT_PARENT", "HOLD", "RELEASED")

NOTIFY_KINDS = ("notify", "late", "copy_error")
COPY_KINDS = ("copy", "resend")


@dataclass
class MapCopy:
    state: str = UNUSED
    slot: object = None
    lap: int = 0
    # reason of an abort or expiry, 0 for a release after the last receipt
    mark: int = 0
    # cycle of the release
    since: int = 0
    # chunk aborted by a poisoned accumulation or a framing error, whose abort can follow
    # later headers
    poisoned: object = None


@dataclass(eq=False)
class Slot:
    ident: int
    group: int
    epoch: int
    seq: int
    pos: int
    copy: int
    lap: int
    opcode: int
    dtype: int
    length: int
    cfg: regs.GroupConfig
    state: str = S_ACCUM
    bitmap: int = 0
    order: list = field(default_factory=list)
    words: list = field(default_factory=list)
    downward: bool = False
    deadline: tuple = None
    resend_at: int = 0
    pending: object = None
    sent_at: int = None
    # headers decided in COMPLETING: (cycle, child, port, T flag)
    touches: list = field(default_factory=list)
    # corrupted words of row 0: lane -> uncorrectable
    corrupt: dict = field(default_factory=dict)
    # rows written with the poison code by a packet whose framing was cut
    cut_rows: int = 0
    # child-order chunk: lowest child not yet folded, parked contributions by child, and
    # the cycle by which each replay made so far has surely been accepted
    ordered: bool = False
    cursor: int = 0
    # latest cycle by which the engine's cursor has surely reached the model's
    cursor_due: int = 0
    parks: dict = field(default_factory=dict)
    replay_due: list = field(default_factory=list)

    @property
    def mask(self):
        return self.cfg.mask


@dataclass(eq=False)
class Park:
    """One contribution held in a parking slot, widened to FP32."""
    child: int
    words: list
    corrupt: dict = field(default_factory=dict)


def ordered_sum(opcode, dtype):
    """A chunk that a child-order group folds in child order."""
    return opcode == arith.OP_SUM and dtype != arith.DT_INT32


@dataclass(eq=False)
class Group:
    number: int
    state: str = G_FREE
    cfg: regs.GroupConfig = None
    pending_cfg: regs.GroupConfig = None
    quota: int = 0
    # child_order bit of the active configuration, kept once the group is FREE
    child_order: int = 0
    # created since reset, so that its GRP_STATUS is worth reading at quiesce
    created: bool = False
    used: int = 0
    map: list = None
    running: object = None
    parked: deque = field(default_factory=deque)
    # cycle at which the running drain or abort found the used count at zero
    drained_at: int = None
    # last command pushed to this group, settled once its completion is seen
    last_push: object = None
    # cycles of this group's recent releases, whose used-count decrement may lag
    releases: deque = field(default_factory=deque)
    # newest chunk allocated at each window position since the create or the last flip,
    # None where invalid
    newest: dict = field(default_factory=dict)


@dataclass(eq=False)
class Expected:
    packet: Egress
    slot: Slot = None
    new_result: bool = False
    optional: bool = False
    since: int = 0
    matched: bool = False
    # a notification the model holds as dropped, kept in case the queue had room
    dropped: bool = False
    # first and last cycle of the request, wider than one cycle for an expiry
    window: tuple = None


@dataclass(eq=False)
class EventRecord:
    """One event record, certain or possible, with the cycles between which it is pushed."""
    record: tuple
    certain: bool
    first: int
    last: float


def event_queue_problems(log, seen, depth=EVENT_QUEUE_DEPTH):
    """Records read from the event queue, as (code, group, seq), against the model's log.

    Nothing is popped before the read, so the queue holds the first `depth` records
    pushed. A certain record is kept when fewer than `depth` others can be pushed
    before it, and any record can be kept when fewer than `depth` certain ones are
    pushed before it for sure.
    """
    certain = [e for e in log if e.certain]
    kept, keepable = Counter(), Counter()
    for entry in log:
        ahead = sum(1 for other in log if other is not entry and other.first <= entry.last)
        if entry.certain and ahead < depth:
            kept[entry.record] += 1
        surely_ahead = sum(1 for other in certain
                           if other is not entry and other.last < entry.first)
        if surely_ahead < depth:
            keepable[entry.record] += 1

    problems = []
    low, high = min(depth, len(certain)), min(depth, len(log))
    if not low <= len(seen) <= high:
        problems.append(f"event queue holds {len(seen)} records, model {low} to {high}")
    read = Counter(seen)
    missing = kept - read
    if missing:
        problems.append(f"event records missing {sorted(missing.items())}")
    extra = read - keepable
    if extra:
        problems.append(f"event records not in the model's first {depth} {sorted(extra.items())}")
    return problems


@dataclass(eq=False)
class PendingCommand:
    command: regs.Command
    pushed_at: int
    status: int = None
    done: bool = False
    observed: bool = False
    # a create that found its group FREE
    created: bool = False
    # an abort's view of its group as it started: state, configuration, used count,
    # quota and the copy states of the map
    before: tuple = None


@dataclass
class Outcome:
    reason: int
    alternatives: frozenset = frozenset()
    slot: Slot = None
    completed: bool = False


class RangeCounter:
    """Counters with a lower and an upper bound where the model allows two outcomes."""

    def __init__(self):
        self.low = Counter()
        self.high = Counter()

    def add(self, key, certain=True):
        self.high[key] += 1
        if certain:
            self.low[key] += 1

    def either(self, counted, other=None):
        """A count already made under key counted may instead have gone to other."""
        self.low[counted] -= 1
        if other is not None:
            self.high[other] += 1

    def bounds(self, key):
        return self.low[key], self.high[key]

    def clear(self, predicate):
        for key in list(self.high):
            if predicate(key):
                del self.high[key]
                self.low.pop(key, None)


# ----------------------------------------------------------------------------
# Engine
# ----------------------------------------------------------------------------

class Engine:
    def __init__(self, config=Config(), timing=Timing()):
        self.config = config
        self.timing = timing
        self.reset(0)

    # ------------------------------------------------------------------ reset

    def reset(self, now):
        self.now = now
        self.groups = [self._new_group(g) for g in range(self.config.groups)]
        self.owned = set()
        self.deadlines = []
        self.recent_releases = deque()
        self.next_slot = 0
        self.expected = []
        self.counters = RangeCounter()
        # event records in the order the model decided them, certain and possible
        self.event_log = []
        self.record_span = None
        # NOTIFY_DROPPED records as (group, seq, mcast, dest), certain ones only
        self.notify_records = []
        # notification drops decided while the queue was full: (cycle, entry, record)
        self.notify_full = deque()
        self.commands = deque()
        self.contexts = 0
        self.park_count = 0
        # parking slots held by parked contributions
        self.parking = 0
        # a child-order group has been configured since reset
        self.child_order_seen = False
        self.completions = {}
        self.inject = None
        self.packet_end = now
        self.release_at = now
        # orders taken at a Fork, by its key
        self.choices = {}
        # stream of the packet being decided
        self.stream = 0
        # newest copy or notification request that has left, by stream and class
        self.left_on_stream = {}

    def _new_group(self, number):
        group = Group(number)
        group.map = self._empty_map()
        return group

    def _empty_map(self):
        return [[MapCopy(), MapCopy()] for _ in range(self.config.max_window)]

    # -------------------------------------------------------------- registers

    def free_slots(self):
        return self.config.slots - len(self.owned) - self.parking

    def group_status(self, number):
        group = self.groups[number]
        order = group.cfg.child_order if group.cfg is not None else group.child_order
        return (group.used & 0x7FF) | (GROUP_STATE_CODES[group.state] << 12) | \
            (regs.GRP_STATUS_CHILD_ORDER if order else 0) | ((group.quota & 0x7FF) << 16)

    # ------------------------------------------------------------- accounting

    def _count(self, key, certain=True):
        self.counters.add(key, certain)

    def _group_counted(self, h):
        return (h.version == HDR_VERSION and h.group < self.config.groups
                and self.groups[h.group].state != G_FREE)

    def _count_header(self, h, reasons, counted=True, certain=True):
        """Counters of one header decided with one of the given reasons (0: accepted)."""
        reasons = set(reasons)
        only = len(reasons) == 1
        for reason in reasons:
            if reason:
                self._count(("drop", reason), certain and only)
        if not counted:
            return
        group = h.group
        drop = reasons - {0, regs.RETRANSMIT_ANSWERED}
        if drop:
            self._count(("group", group, "drops"), certain and drop == reasons)
        if 0 in reasons:
            self._count(("group", group, "packets"), certain and only)
        if h.retransmit or regs.RETRANSMIT_ANSWERED in reasons:
            self._count(("group", group, "retransmits"),
                        certain and (h.retransmit or only))

    @property
    def events(self):
        return [e.record for e in self.event_log if e.certain]

    @contextmanager
    def _span(self, first, last):
        """Event records made inside are pushed by the engine between these cycles."""
        saved = self.record_span
        self.record_span = (first, last)
        try:
            yield
        finally:
            self.record_span = saved

    def _record(self, record, certain=True):
        if self.record_span is None:
            slack = self.timing.decision_lag + self.timing.queue_window
            first, last = self.now - slack, self.now + slack
        else:
            first, last = self.record_span
        entry = EventRecord(record, certain, first, last)
        self.event_log.append(entry)
        return entry

    def _event(self, code, group, seq, count_group=True):
        self._record((code, group, seq))
        if count_group:
            self._count(("group", group, "errors"))

    # ------------------------------------------------------------ predictions

    def _expect(self, packet, slot=None, new_result=False, optional=False):
        entry = Expected(packet, slot, new_result, optional, self.now)
        self.expected.append(entry)
        if slot is not None and new_result:
            slot.pending = entry
        return entry

    def _chunk_header(self, slot, **flags):
        return Header(version=HDR_VERSION, opcode=slot.opcode, dtype=slot.dtype,
                      group=slot.group, epoch=slot.epoch, seq=slot.seq, **flags)

    def _payload(self, slot):
        return arith.result_payload(slot.dtype, slot.words)

    def _predict_result(self, slot):
        cfg = slot.cfg
        if cfg.is_root or slot.downward:
            header = self._chunk_header(slot, result=1, child=0)
            packet = Egress(header, 1, cfg.mcast_group, slot.length, self._payload(slot),
                            kind="down")
        else:
            header = self._chunk_header(slot, child=cfg.up_child)
            packet = Egress(header, 0, cfg.parent_port, slot.length, self._payload(slot),
                            kind="up")
        self._expect(packet, slot, new_result=True)

    def _waiting(self, kinds):
        return [e for e in self.expected
                if not e.matched and not e.dropped and e.packet.kind in kinds]

    def _queue_notice(self, packet, expiry=None):
        """Notification class packet through the bounded notification queue.

        An entry counts against the queue until its beat has left m_axis, so a request
        that finds 32 entries waiting is dropped. The drop is only certain when no expiry
        can have moved a request across this one. An expiry passes its deadline window,
        from (timeout - 1) x 256 to timeout x 256 + SLOTS + 64 cycles after the event
        that set the deadline, and the engine may request it at any cycle of it.
        """
        window = expiry or (self.now, self.now)
        waiting = self._waiting(NOTIFY_KINDS)
        certain = [e for e in waiting if not e.optional]
        h = packet.header
        record = (regs.EV_NOTIFY_DROPPED, h.group, h.seq)
        if len(waiting) < NOTIFY_QUEUE_DEPTH:
            # Expiries still open can be requested ahead of this one and fill the queue
            ahead = len(self._expiring(lambda s: s.state in (S_ACCUM, S_WAIT_PARENT)))
            full = len(waiting) + ahead >= NOTIFY_QUEUE_DEPTH
            self._expect(packet, optional=full).window = window
            if full:
                self._count("notify_drops", certain=False)
                self._record(record, certain=False)
            return
        exact = (len(certain) >= NOTIFY_QUEUE_DEPTH and not expiry
                 and not self._expiring(lambda s: True))
        if not exact:
            if expiry:
                # A waiting request whose window reaches past the start of this one may
                # have come after it and been the one dropped
                for entry in certain:
                    if (entry.window or (entry.since, entry.since))[1] >= window[0]:
                        entry.optional = True
                        other = entry.packet.header
                        self._record((regs.EV_NOTIFY_DROPPED, other.group, other.seq),
                                     certain=False)
            self._expect(packet, optional=True).window = window
            self._count("notify_drops", certain=False)
            self._record(record, certain=False)
            return
        self._count("notify_drops")
        logged = self._record(record)
        self.notify_records.append((h.group, h.seq, packet.mcast, packet.dest))
        entry = self._expect(packet, optional=True)
        entry.window = window
        entry.dropped = True
        self.notify_full.append((self.now, entry, logged))

    def _notice_left(self):
        """A notification beat left; recent drops may have found room in the engine."""
        while self.notify_full and self.now - self.notify_full[0][0] > self.timing.decision_lag:
            _when, entry, _logged = self.notify_full.popleft()
            if not entry.matched and entry in self.expected:
                self.expected.remove(entry)
        for _when, entry, logged in self.notify_full:
            self.counters.low["notify_drops"] -= 1
            logged.certain = False
            _code, group, seq = logged.record
            self.notify_records = [r for r in self.notify_records if (r[0], r[1]) != (group, seq)]
            entry.dropped = False
        self.notify_full.clear()

    def _predict_notify(self, slot, reason, expiry=None):
        header = self._chunk_header(slot, notify=1, status=reason, child=0)
        self._queue_notice(Egress(header, 1, slot.cfg.mcast_group, 0, b"", kind="notify"),
                          expiry)

    def _copy_request(self, slot, port, child, resend, optional=False):
        """Copy or re-send through the bounded copy queue."""
        if resend:
            header = self._chunk_header(slot, retransmit=1, child=slot.cfg.up_child)
            packet = Egress(header, 0, port, slot.length, self._payload(slot), kind="resend")
        else:
            header = self._chunk_header(slot, result=1, retransmit=1, child=child)
            packet = Egress(header, 0, port, slot.length, self._payload(slot), kind="copy")
        waiting = self._waiting(COPY_KINDS)
        group_waiting = [e for e in waiting if e.packet.header.group == slot.group]
        same = [e for e in group_waiting if e.slot is slot and e.packet.dest == port]
        # The builder takes entries off the queue at its own pace, so a request that meets
        # waiting ones may be merged, dropped or queued.
        if same:
            self._expect(packet, slot, optional=True)
            return
        if len(waiting) >= COPY_QUEUE_DEPTH or len(group_waiting) >= COPY_GROUP_LIMIT:
            self._count("copy_drops", certain=False)
            self._record((regs.EV_COPY_DROPPED, slot.group, slot.seq), certain=False)
            with self._span(self.now, math.inf):
                if self._ecc_read(slot, builder=True):
                    raise Ambiguous("copy read with an uncorrectable word while the queue may "
                                    "be full")
            self._expect(packet, slot, optional=True)
            return

        # The builder reads the rows when egress lets it, however late, so what the read
        # records can follow any later record.
        with self._span(self.now, math.inf):
            if self._ecc_read(slot, builder=True):
                if resend:
                    return
                notice = Header(version=HDR_VERSION, opcode=slot.opcode, dtype=slot.dtype,
                                notify=1, group=slot.group, epoch=slot.epoch, seq=slot.seq,
                                child=child, status=regs.NT_ECC_COPY)
                self._queue_notice(Egress(notice, 0, port, 0, b"", kind="copy_error"))
                return
        self._expect(packet, slot, optional=optional)

    # ------------------------------------------------------------------- time

    def advance(self, now):
        """Apply every expiry whose latest cycle has passed."""
        if now <= self.now:
            # events of one cycle can reach the model in either order
            return
        while self.deadlines and self.deadlines[0][0] < now:
            high, _ident, slot, deadline = heapq.heappop(self.deadlines)
            if slot.deadline is deadline and slot in self.owned:
                # the expiry happened by its latest cycle
                self.now = self.release_at = max(self.now, high)
                self._expire(slot)
        self.now = self.release_at = now
        # parking releases are entered at the latest cycle they can execute, so the
        # queue is not in order
        self.recent_releases = deque(
            when for when in self.recent_releases
            if now - when <= self.timing.quarantine_window)

    def _arm(self, slot, ticks):
        if ticks == 0:
            slot.deadline = None
            return
        tick = self.timing.tick
        low = self.now + (ticks - 1) * tick
        high = self.now + ticks * tick + self.config.slots + 64 + self.timing.expiry_extra
        slot.deadline = (low, high)
        heapq.heappush(self.deadlines, (high, slot.ident, slot, slot.deadline))

    def _touch(self, slot):
        """A header decided against this slot now; its expiry must be settled."""
        if slot.deadline is not None and slot.deadline[0] <= self.now:
            key = ("expiry", slot.group, slot.seq, slot.ident)
            if self.choices.get(key) == "header first":
                return
            raise Fork(f"g{slot.group} s{slot.seq}: touched inside its expiry window", key,
                       ("expiry first", "header first"))

    def _expire(self, slot):
        low, high = slot.deadline
        slot.deadline = None
        with self._span(low, high + self.timing.queue_window):
            if slot.state in (S_ACCUM, S_WAIT_PARENT):
                self._abort_chunk(slot, regs.NT_TIMEOUT, regs.EV_TIMEOUT, expiry=(low, high))
            elif slot.state == S_HOLD:
                self._event(regs.EV_EXPIRED, slot.group, slot.seq)
                self._release(slot, regs.NT_EXPIRED)

    def _match(self, seen):
        for entry in self.expected:
            if not entry.matched and not entry.dropped and entry.packet.same(seen):
                return entry
        for entry in self.expected:
            if entry.dropped and entry.packet.same(seen):
                raise ModelError(f"{seen.describe()} left although 32 notifications were "
                                 "waiting when it was requested")
        return None

    def _expiring(self, predicate):
        return sorted([s for s in self.owned if s.deadline is not None
                       and s.deadline[0] <= self.now and predicate(s)],
                      key=lambda s: s.deadline[0])

    # ------------------------------------------------------------------ slots

    def _allocate(self, group, h, length, pos, copy, lap):
        cfg = group.cfg
        slot = Slot(self.next_slot, group.number, cfg.epoch, h.seq, pos, copy, lap,
                    h.opcode, h.dtype, length, cfg)
        self.next_slot += 1
        self.owned.add(slot)
        group.used += 1
        newest = group.newest.get(pos)
        if newest is None or 0 < ((h.seq - newest) & SEQ_MASK) < SEQ_HALF:
            group.newest[pos] = h.seq
        group.map[pos][copy] = MapCopy(OWNED, slot, lap)
        self._arm(slot, cfg.acc_timeout)
        return slot

    def _release(self, slot, mark=0):
        if slot.state == S_RELEASED:
            return
        group = self.groups[slot.group]
        if slot.pending is not None and not slot.pending.matched:
            # a result whose last row was read before the release still leaves
            slot.pending.optional = True
        for entry in self.expected:
            if entry.slot is slot and not entry.matched:
                entry.optional = True
        slot.state = S_RELEASED
        slot.deadline = None
        self.owned.discard(slot)
        self.recent_releases.append(self.now)
        group.releases.append(self.release_at)
        group.used -= 1
        self._drain_parks(slot)
        entry = group.map[slot.pos][slot.copy]
        if entry.state == OWNED and entry.slot is slot:
            group.map[slot.pos][slot.copy] = MapCopy(RELEASED, None, slot.lap, mark,
                                                     self.release_at)
        if group.used == 0 and group.state in (G_DRAINING, G_ABORTING):
            group.drained_at = self.now

    def _abort_chunk(self, slot, reason, event, expiry=None):
        """Timeout, poison or framing: notification and a release with the reason as mark."""
        if slot.state == S_RELEASED:
            return
        self._predict_notify(slot, reason, expiry)
        self._event(event, slot.group, slot.seq)
        self._release(slot, reason)

    # ------------------------------------------------------------ ECC effects

    def arm_inject(self, value):
        """ERR_INJECT written with the arm bit: the next row written is corrupted."""
        two = (value >> 1) & 1
        bit_a = (value >> 2) & 0x3F
        bit_b = (value >> 8) & 0x3F
        lane = (value >> 14) & 0x7F
        bits = {bit_a} | ({bit_b} if two else set())
        bits = {b for b in bits if b < CODEWORD_BITS}
        if lane >= self.config.dp_lanes or not bits:
            self.inject = "used"
        else:
            self.inject = (lane, len(bits) > 1)

    def _write_rows(self, slot):
        if self.inject is None:
            return
        if self.inject != "used":
            lane, two = self.inject
            slot.corrupt[lane] = two
        self.inject = None

    def _ecc_read(self, slot, builder):
        """One read of the slot's rows; True if an uncorrectable word was read."""
        bad = False
        for lane, two in list(slot.corrupt.items()):
            if two:
                self._count("ecc_uncorrectable")
                self._event(regs.EV_ECC_UNCORRECTABLE, slot.group, slot.seq)
                bad = True
            else:
                self._count("ecc_corrected")
                self._event(regs.EV_ECC_CORRECTED, slot.group, slot.seq)
                if not builder:
                    del slot.corrupt[lane]
        return bad

    # ---------------------------------------------------------------- ingress

    def lap_of(self, seq, window_log2):
        return (seq >> (window_log2 + 1)) & LAP_MASK

    def place(self, seq, window_log2):
        window = 1 << window_log2
        return seq % window, (seq >> window_log2) & 1, self.lap_of(seq, window_log2)

    def _static_check(self, h, length):
        if h.version != HDR_VERSION:
            return regs.BAD_VERSION
        if h.opcode not in (arith.OP_SUM, arith.OP_MIN, arith.OP_MAX):
            return regs.BAD_OPCODE
        if h.dtype not in arith.ELEMENT_BYTES:
            return regs.BAD_DTYPE
        if (length == 0 or length > max_payload(h.dtype)
                or length % arith.ELEMENT_BYTES[h.dtype]):
            return regs.BAD_LENGTH
        if h.notify or h.flag_reserved:
            return regs.BAD_FLAGS
        if h.group >= self.config.groups:
            return regs.GROUP_RANGE
        return 0

    def rows(self, packet):
        """Datapath rows of a packet as declared by its length."""
        return payload_rows(packet.header.dtype, packet.length, self.config.beat_bytes)

    def beats(self, packet):
        """Payload beats declared by a packet's length."""
        return payload_beats(packet.length, self.config.beat_bytes)

    def ingress(self, now, packet, end=None, stream=0):
        """One packet accepted on s_axis; now is the cycle of its header beat.

        At two streams packets are given in the order of their header beats, by cycle
        and stream 0 first within a cycle, which is the order of their decisions.
        """
        self._check_stream(stream)
        self.stream = stream
        self.advance(now)
        self.packet_end = now if end is None else end
        self.release_at = now
        # what the header and its rows record follows the header beat
        last = max(now, self.packet_end) + self.timing.decision_lag + self.timing.queue_window
        with self._span(now, last):
            self._expiries_first(packet.header)
            return self._ingress(now, packet)

    def _expiries_first(self, h):
        """Expiries that a choice put ahead of this header."""
        for slot in sorted(self.owned, key=lambda s: s.ident):
            key = ("expiry", slot.group, slot.seq, slot.ident)
            if (slot.group, slot.seq) == (h.group, h.seq) and slot.deadline is not None \
                    and self.choices.get(key) == "expiry first":
                self._expire(slot)

    def _check_stream(self, stream):
        if not 0 <= stream < self.config.streams:
            raise ModelError(f"stream {stream} in a {self.config.streams}-stream build")

    def _ingress(self, now, packet):
        h = packet.header
        self._count("packets_in")
        self._count(("packets_in", self.stream))
        reason = self._static_check(h, packet.length)
        if reason:
            self._count_header(h, {reason}, counted=self._group_counted(h))
            return Outcome(reason)

        group = self.groups[h.group]
        last = group.last_push
        if (last is not None and not last.observed
                and now - last.pushed_at < self.timing.command_window):
            outcome = self._beside_command(group, packet, last)
            if outcome is not None:
                return outcome
            key = ("command", group.number, h.seq, h.child, now)
            choice = self.choices.get(key)
            if choice == "header first":
                return self._before_drain(group, packet, last)
            if choice != "command first":
                message = f"g{group.number}: packet {now - last.pushed_at} cycles after a command"
                if self._drain_started(group, last):
                    raise Fork(message, key, ("command first", "header first"))
                raise Ambiguous(message)
        if group.drained_at is not None and group.running is not None:
            return self._ingress_in_flip(group, packet)
        return self._decide(group, packet)

    def _beside_command(self, group, packet, pending):
        """A header that its group's command op may meet on either side.

        Only headers that leave the same state in both orders are answered: a header
        that a create drops, and a first contribution that an abort either refuses or
        releases again with the rest of the group. Anything else returns None.
        """
        h = packet.header
        opcode = pending.command.opcode
        if opcode == regs.CMD_CREATE and pending.created and group.state == G_ACTIVE:
            after = self._decide(group, packet, dry=True)
            if after.reason == 0:
                return None
            reasons = {regs.GROUP_FREE, after.reason}
            decided = after.reason
        elif opcode == regs.CMD_ABORT and pending.before is not None \
                and group.running is pending:
            state, cfg, used, quota, copies = pending.before
            if (state not in (G_ACTIVE, G_DRAINING) or h.result or h.epoch != cfg.epoch
                    or h.child >= cfg.children or cfg.child_order):
                return None
            pos, copy, _lap = self.place(h.seq, cfg.window_log2)
            if copies[pos] != (UNUSED, UNUSED):
                return None
            if state == G_DRAINING:
                earlier = regs.DRAINING
            elif used + 1 > quota or self.free_slots() < 1 + len(self.recent_releases):
                return None
            else:
                earlier = 0
            reasons = {earlier, regs.GROUP_ABORTING}
            decided = regs.GROUP_ABORTING
        else:
            return None
        self._count_header(h, reasons, counted=True, certain=False)
        return Outcome(decided, frozenset(reasons))

    def _drain_started(self, group, pending):
        return (pending.command.opcode in (regs.CMD_MODIFY, regs.CMD_RETIRE)
                and group.running is pending and pending.before is not None
                and pending.before[0] == G_ACTIVE)

    def _before_drain(self, group, packet, pending):
        """Decide a header as if the modify or retire had not yet made its group DRAINING."""
        group.state = G_ACTIVE
        try:
            outcome = self._decide(group, packet)
        finally:
            group.state = G_DRAINING
        group.drained_at = self.now if group.used == 0 else None
        return outcome

    def _framing_bad(self, packet):
        beat_bytes = self.config.beat_bytes
        return packet.sent_beats(beat_bytes) != packet.declared_beats(beat_bytes)

    def _ingress_in_flip(self, group, packet):
        """The drain is done; the flip or free may land on either side of this packet."""
        h = packet.header
        before = self._decide(group, packet, dry=True)
        after = self._after_flip_reason(group, h)
        if before.reason == 0 or after == 0:
            raise Ambiguous(f"g{group.number}: packet inside the flip window could be accepted")
        reasons = {before.reason, after}
        counted_after = after != regs.GROUP_FREE
        self._count_header(h, reasons, counted=True, certain=counted_after)
        return Outcome(before.reason, frozenset(reasons))

    def _after_flip_reason(self, group, h):
        command = group.running.command
        if command.opcode in (regs.CMD_RETIRE, regs.CMD_ABORT):
            return regs.GROUP_FREE
        cfg = group.pending_cfg
        if h.epoch != cfg.epoch:
            return regs.STALE_EPOCH
        if not h.result and h.child >= cfg.children:
            return regs.BAD_CHILD
        if h.result and cfg.is_root:
            return regs.RESULT_AT_ROOT
        return 0

    def _group_check(self, group, h):
        if group.state == G_FREE:
            return regs.GROUP_FREE
        if group.state == G_ABORTING:
            return regs.GROUP_ABORTING
        cfg = group.cfg
        if h.epoch != cfg.epoch:
            return regs.STALE_EPOCH
        if not h.result and h.child >= cfg.children:
            return regs.BAD_CHILD
        if h.result and cfg.is_root:
            return regs.RESULT_AT_ROOT
        return 0

    def _decide(self, group, packet, dry=False):
        h = packet.header
        counted = group.state != G_FREE
        reason = self._group_check(group, h)
        if reason:
            if not dry:
                self._count_header(h, {reason}, counted=counted)
            return Outcome(reason)

        cfg = group.cfg
        pos, copy, lap = self.place(h.seq, cfg.window_log2)
        own = group.map[pos][copy]
        ack_slot = None
        if not h.result:
            other = group.map[pos][1 - copy]
            previous = (h.seq - cfg.window) & SEQ_MASK
            if other.state == OWNED and other.slot.seq == previous:
                ack_slot = other.slot

        # window map
        slot = None
        allocate = False
        reason = 0
        late_mark = 0
        distance = (lap - own.lap) & LAP_MASK
        behind = own.poisoned
        window = self.timing.poison_window
        if own.mark == regs.NT_FRAMING:
            window = self.timing.framing_window
        if (own.state == RELEASED and behind is not None and distance == 0
                and behind.seq == h.seq and self.now - own.since < window):
            if behind.ordered:
                raise Ambiguous(f"g{group.number} s{h.seq}: header behind the abort of a "
                                "child-order chunk")
            if dry:
                raise Ambiguous(f"g{group.number} s{h.seq}: header behind an abort in the "
                                "flip window")
            outcome = self._behind_poison(behind, packet, own.mark)
            if ack_slot is not None:
                self._ack(ack_slot, h.child)
            return outcome
        releasing = False
        if own.state == RELEASED and self.now - own.since < self.timing.release_window:
            # the release op may still be behind this header
            key = ("release", group.number, h.seq, h.child, self.now)
            choice = self.choices.get(key)
            if choice is None or dry:
                raise Fork(f"g{group.number} s{h.seq}: header right after its chunk was "
                           "released", key, ("release first", "releasing"))
            releasing = choice == "releasing"
            if not releasing and own.since in group.releases:
                # the release op that freed this copy also took its slot off the used count
                group.releases.remove(own.since)
        if releasing:
            # the copy still owns the RELEASING slot
            if h.result:
                reason = regs.RESULT_UNEXPECTED
            else:
                reason = regs.STALE_CHUNK if distance == 0 else regs.NO_SLOT
        elif self._too_old(group, h.seq):
            # age window first, whatever the lap
            reason = regs.RESULT_UNEXPECTED if h.result else regs.STALE_CHUNK
            late_mark = 0 if h.result else regs.NT_STALE
        elif own.state == OWNED and distance == 0 and own.slot.seq != h.seq:
            # same lap, another chunk: the slot holds the full sequence
            reason = regs.RESULT_UNEXPECTED if h.result else regs.STALE_CHUNK
            late_mark = 0 if h.result else regs.NT_STALE
        elif own.state == OWNED and distance == 0:
            slot = own.slot
        elif h.result:
            reason = regs.RESULT_UNEXPECTED
        elif own.state == UNUSED or (own.state == RELEASED and 1 <= distance < 8):
            reason = self._allocation_check(group, 2 if self._opens_park(group, h) else 1)
            allocate = reason == 0
        elif own.state == OWNED and distance < 8:
            reason = regs.NO_SLOT
        else:
            # an older lap is answered STALE; the same lap gets the copy's mark
            reason = regs.STALE_CHUNK
            if distance >= 8:
                late_mark = regs.NT_STALE
            elif own.mark:
                late_mark = own.mark

        if dry:
            if slot is not None:
                return self._slot_decision(slot, packet)[0]
            return Outcome(reason)

        outcome = Outcome(reason)
        if late_mark:
            self._late_notify(h, packet.src_port, late_mark)
        if allocate:
            slot = self._allocate(group, h, packet.length, pos, copy, lap)
            outcome = self._first(slot, packet)
            self._count_header(h, {0})
        elif slot is not None:
            outcome = self._track(slot, packet)
        else:
            self._count_header(h, {reason})

        # receipt of chunk S - W
        if ack_slot is not None:
            self._ack(ack_slot, h.child)
        return outcome

    def _too_old(self, group, seq):
        """Chunk 2W or more below the newest chunk allocated at its position."""
        newest = group.newest.get(seq % group.cfg.window)
        if newest is None:
            return False
        age = (newest - seq) & SEQ_MASK
        return 2 * group.cfg.window <= age < SEQ_HALF

    def _allocation_check(self, group, need=1, park=False):
        """Room for `need` new slots; a park into an existing chunk ignores DRAINING."""
        if group.state == G_DRAINING and not park:
            return regs.DRAINING
        if group.used + need > group.quota:
            return regs.NO_SLOT
        group.releases = deque(when for when in group.releases
                               if self.now - when < self.timing.release_window)
        if group.used + len(group.releases) + need > group.quota:
            raise Ambiguous(f"g{group.number}: quota reached unless a release just before "
                            "this header has executed")
        free = self.free_slots()
        if free < need:
            return regs.NO_SLOT
        if free < need + len(self.recent_releases):
            raise Ambiguous(f"g{group.number}: pool nearly empty while released slots "
                            "are still in quarantine")
        return 0

    def _opens_park(self, group, h):
        return (group.cfg.child_order and ordered_sum(h.opcode, h.dtype) and not h.result
                and h.child != 0)

    def _late_notify(self, h, port, mark):
        header = Header(version=HDR_VERSION, opcode=h.opcode, dtype=h.dtype, notify=1,
                        group=h.group, epoch=h.epoch, seq=h.seq, child=h.child, status=mark)
        self._queue_notice(Egress(header, 0, port, 0, b"", kind="late"))

    # ------------------------------------------------------------- tracker

    def _slot_decision(self, slot, packet):
        """Decision of a header at its own OWNED slot: (outcome, action)."""
        h = packet.header
        if (packet.length, h.opcode, h.dtype) != (slot.length, slot.opcode, slot.dtype):
            return Outcome(regs.MISMATCH, slot=slot), None
        bit = slot.bitmap >> h.child & 1
        state = slot.state
        if h.result:
            if state == S_WAIT_PARENT:
                return Outcome(0, slot=slot), "result"
            return Outcome(regs.RESULT_UNEXPECTED, slot=slot), None
        if state == S_ACCUM:
            if bit:
                return Outcome(regs.DUPLICATE, slot=slot), None
            return Outcome(0, slot=slot), "accumulate"
        if state == S_COMPLETING:
            return Outcome(regs.DUPLICATE, slot=slot), None
        if state == S_WAIT_PARENT:
            return Outcome(regs.RETRANSMIT_ANSWERED, slot=slot), "resend"
        if state == S_HOLD:
            if bit:
                return Outcome(regs.RETRANSMIT_ANSWERED, slot=slot), "copy"
            return Outcome(regs.DUPLICATE, slot=slot), None
        return Outcome(regs.STALE_CHUNK, slot=slot), None

    def _near_sent(self, slot):
        return slot.sent_at is not None and self.now - slot.sent_at < self.timing.sent_window

    def _either_duplicate(self, h):
        """Answered retransmission that may have been decided in COMPLETING instead."""
        self.counters.either(("drop", regs.RETRANSMIT_ANSWERED), ("drop", regs.DUPLICATE))
        self.counters.high[("group", h.group, "drops")] += 1
        if not h.retransmit:
            self.counters.low[("group", h.group, "retransmits")] -= 1

    def _first(self, slot, packet):
        h = packet.header
        if slot.cfg.child_order and ordered_sum(h.opcode, h.dtype):
            slot.ordered = True
            if h.child != 0:
                slot.bitmap = 1 << h.child
                self._park_contribution(slot, packet)
                if self._framing_bad(packet):
                    self._framing_abort(slot)
                return Outcome(0, slot=slot)
            slot.cursor = 1
        slot.bitmap = 1 << h.child
        slot.order = [h.child]
        slot.words = arith.widen_all(h.dtype, arith.unpack(h.dtype, packet.payload))
        self._write_rows(slot)
        if slot.ordered:
            return self._after_fold(slot, packet)
        return self._after_write(slot, packet)

    def _track(self, slot, packet):
        h = packet.header
        self._touch(slot)
        outcome, action = self._slot_decision(slot, packet)
        if slot.ordered and action == "accumulate" and h.child != slot.cursor:
            reason = self._allocation_check(self.groups[slot.group], park=True)
            if reason:
                outcome, action = Outcome(reason, slot=slot), None
        self._count_header(h, {outcome.reason})
        if slot.state == S_COMPLETING and not h.result:
            slot.touches.append((self.now, h.child, packet.src_port, h.retransmit))
        near = self._near_sent(slot)
        if near and (slot.state == S_WAIT_PARENT or h.result):
            raise Ambiguous(f"g{slot.group} s{slot.seq}: header right after its partial left")
        if action == "copy":
            self._copy_request(slot, packet.src_port, h.child, resend=False, optional=near)
            if near:
                self._either_duplicate(h)
        elif action == "resend":
            self._resend(slot)
        elif action == "result":
            # a re-send whose rows were not all read yet is discarded without a count
            for entry in self.expected:
                if entry.slot is slot and not entry.matched and entry.packet.kind == "resend":
                    entry.optional = True
            slot.words = arith.widen_all(h.dtype, arith.unpack(h.dtype, packet.payload))
            slot.corrupt.clear()
            self._write_rows(slot)
            slot.downward = True
            slot.bitmap = slot.mask
            slot.deadline = None
            slot.state = S_COMPLETING
            return self._after_write(slot, packet, complete=True)
        elif action == "accumulate" and slot.ordered:
            return self._ordered(slot, packet, outcome)
        elif action == "accumulate":
            incoming = arith.widen_all(h.dtype, arith.unpack(h.dtype, packet.payload))
            slot.bitmap |= 1 << h.child
            slot.order.append(h.child)
            if self._ecc_read(slot, builder=False):
                self._write_rows(slot)
                # the poison op follows the read of the packet's rows
                self.release_at = self.packet_end
                self._abort_chunk(slot, regs.NT_POISON, regs.EV_POISON_ABORT)
                released = self.groups[slot.group].map[slot.pos][slot.copy]
                if released.state == RELEASED:
                    released.poisoned = slot
                return outcome
            slot.words = [arith.combine(slot.opcode, slot.dtype, w, e)
                          for w, e in zip(slot.words, incoming)]
            self._write_rows(slot)
            return self._after_write(slot, packet)
        return outcome

    # ---------------------------------------------------------- child order

    def _take_inject(self):
        """The armed ERR_INJECT word meets a row write: (lane, uncorrectable) or None."""
        armed, self.inject = self.inject, None
        if armed is None or armed == "used":
            return None
        return armed

    def _park_contribution(self, slot, packet):
        h = packet.header
        group = self.groups[slot.group]
        park = Park(h.child, arith.widen_all(h.dtype, arith.unpack(h.dtype, packet.payload)))
        corrupt = self._take_inject()
        if corrupt is not None:
            park.corrupt[corrupt[0]] = corrupt[1]
        slot.parks[h.child] = park
        self.parking += 1
        group.used += 1
        self._count("parks")

    def _ordered(self, slot, packet, outcome):
        """Accepted contribution to a child-order chunk in ACCUM: park or fold."""
        h = packet.header
        slot.bitmap |= 1 << h.child
        if h.child != slot.cursor:
            self._park_contribution(slot, packet)
            if self._framing_bad(packet):
                self._framing_abort(slot)
            return outcome

        if slot.cursor_due > self.now:
            self._fold_or_park(slot)
        incoming = arith.widen_all(h.dtype, arith.unpack(h.dtype, packet.payload))
        slot.order.append(h.child)
        if h.child == 0:
            # fold of child 0 into a chunk opened by a park overwrites the rows
            slot.words = incoming
        else:
            if self._ecc_read(slot, builder=False):
                self._write_rows(slot)
                self._poison_ordered(slot, h.child + 1)
                return outcome
            slot.words = [arith.combine(slot.opcode, slot.dtype, w, e)
                          for w, e in zip(slot.words, incoming)]
        self._write_rows(slot)
        slot.cursor = h.child + 1
        return self._after_fold(slot, packet)

    def _fold_or_park(self, slot):
        """The cursor reached this child by a replay that may not be accepted yet.

        The engine then parks the contribution and replays it behind the others, which
        gives the same sum but one more park, one more replay and a parking slot held
        for a while.
        """
        group = self.groups[slot.group]
        if self.inject is not None or slot.corrupt:
            raise Ambiguous(f"g{slot.group} s{slot.seq}: fold or park with an ECC error "
                            "involved")
        if self._allocation_check(group, park=True):
            raise Ambiguous(f"g{slot.group} s{slot.seq}: fold, or a park that finds no slot")
        self._count("parks", certain=False)
        self._count("replays", certain=False)
        due = slot.cursor_due + self.timing.replay_window
        group.releases.append(due)
        self.recent_releases.append(due)
        slot.cursor_due = due

    def _after_fold(self, slot, packet):
        if self._framing_bad(packet):
            if slot.cursor in slot.parks:
                raise Ambiguous(f"g{slot.group} s{slot.seq}: framing error on a fold that "
                                "starts a replay")
        elif not self._replay(slot):
            return Outcome(0, slot=slot)
        return self._after_write(slot, packet, complete=slot.cursor == slot.cfg.children)

    def _replay(self, slot):
        """Replays of the parked children next to the cursor; False if one poisoned it."""
        group = self.groups[slot.group]
        # the fold that asks for the first replay is decided up to a header lag late
        start = max(self.now + self.timing.decision_lag, slot.cursor_due)
        step = 0
        while slot.cursor < slot.cfg.children and slot.cursor in slot.parks:
            if slot.corrupt:
                raise Ambiguous(f"g{slot.group} s{slot.seq}: corrupted chunk row read by a "
                                "replay that may take its operand from the adder")
            park = slot.parks.pop(slot.cursor)
            step += 1
            due = start + step * self.timing.replay_window
            slot.replay_due.append(due)
            slot.cursor_due = due
            self._count("replays")
            self.parking -= 1
            group.used -= 1
            group.releases.append(due)
            self.recent_releases.append(due)

            bad = False
            for two in park.corrupt.values():
                if two:
                    self._count("ecc_uncorrectable")
                    self._event(regs.EV_ECC_UNCORRECTABLE, slot.group, slot.seq)
                    bad = True
                else:
                    self._count("ecc_corrected")
                    self._event(regs.EV_ECC_CORRECTED, slot.group, slot.seq)
            if bad:
                self._write_rows(slot)
                self._poison_ordered(slot, park.child + 1)
                return False

            slot.words = [arith.combine(slot.opcode, slot.dtype, w, p)
                          for w, p in zip(slot.words, park.words)]
            slot.order.append(park.child)
            slot.cursor += 1
            self._write_rows(slot)
        if step and slot.deadline is not None and slot.deadline[0] <= slot.replay_due[-1]:
            raise Ambiguous(f"g{slot.group} s{slot.seq}: replays may still run when the "
                            "chunk's deadline passes")
        return True

    def _poison_ordered(self, slot, following):
        """Poisoned fold or replay, then the chunk's abort.

        Replays already asked for may still be accepted before the abort, and each may
        read the poison code written back to the chunk's rows or be discarded at issue.
        """
        child = following
        while child in slot.parks:
            self._count("replays", certain=False)
            lanes = [True] + list(slot.parks[child].corrupt.values())
            for two in lanes:
                self._count("ecc_uncorrectable" if two else "ecc_corrected", certain=False)
                self._count(("group", slot.group, "errors"), certain=False)
                code = regs.EV_ECC_UNCORRECTABLE if two else regs.EV_ECC_CORRECTED
                self._record((code, slot.group, slot.seq), certain=False)
            child += 1
        # every replay before the poisoned read has run
        slot.replay_due = []
        self.release_at = self.packet_end
        self._abort_chunk(slot, regs.NT_POISON, regs.EV_POISON_ABORT)
        released = self.groups[slot.group].map[slot.pos][slot.copy]
        if released.state == RELEASED:
            released.poisoned = slot

    def _drain_parks(self, slot):
        """Chunk release: replays not surely accepted, and the parked entries drained."""
        for due in slot.replay_due:
            if due > self.now:
                self.counters.low["replays"] -= 1
        slot.replay_due = []
        if not slot.parks:
            return
        # the drainer starts once the release op reaches the chunk, then frees one a cycle
        group = self.groups[slot.group]
        for index in range(len(slot.parks)):
            when = self.release_at + self.timing.command_window + index + 1
            group.releases.append(when)
            self.recent_releases.append(when)
        self.parking -= len(slot.parks)
        group.used -= len(slot.parks)
        slot.parks.clear()

    def _behind_poison(self, slot, packet, mark):
        """Header of a chunk whose poison or framing abort may still be behind it.

        Decided first, the header meets the chunk in ACCUM, and an accepted contribution
        reads the poisoned words again unless its operand is forwarded or its rows are
        discarded at issue. Every word of a row that a cut packet left poisoned counts.
        Decided after the abort, it finds the copy released with the abort's mark. Either
        way the chunk sends no result and one notification.
        """
        h = packet.header
        if self._framing_bad(packet):
            raise Ambiguous(f"g{slot.group} s{slot.seq}: framing error behind a poison op")
        if (packet.length, h.opcode, h.dtype) != (slot.length, slot.opcode, slot.dtype):
            before = regs.MISMATCH
        elif h.result:
            before = regs.RESULT_UNEXPECTED
        elif slot.bitmap >> h.child & 1:
            before = regs.DUPLICATE
        else:
            before = 0
            slot.bitmap |= 1 << h.child
            slot.order.append(h.child)
            words = sum(slot.corrupt.values()) + slot.cut_rows * self.config.lanes
            for _ in range(words):
                self._count("ecc_uncorrectable", certain=False)
                self._count(("group", slot.group, "errors"), certain=False)
                self._record((regs.EV_ECC_UNCORRECTABLE, slot.group, slot.seq),
                             certain=False)
        after = regs.RESULT_UNEXPECTED if h.result else regs.STALE_CHUNK
        self._count_header(h, {before, after})
        if not h.result:
            header = Header(version=HDR_VERSION, opcode=h.opcode, dtype=h.dtype, notify=1,
                            group=h.group, epoch=h.epoch, seq=h.seq, child=h.child,
                            status=mark)
            self._expect(Egress(header, 0, packet.src_port, 0, b"", kind="late"),
                         optional=True)
        return Outcome(before, frozenset({before, after}), slot=slot)

    def _framing_abort(self, slot, cut_rows=0):
        """Framing error of an accepted packet; a parked packet poisons no chunk row."""
        self._count("framing")
        # the abort follows the framing check on the packet's last beat
        self.release_at = self.packet_end
        self._abort_chunk(slot, regs.NT_FRAMING, regs.EV_FRAMING)
        released = self.groups[slot.group].map[slot.pos][slot.copy]
        if released.state == RELEASED:
            slot.cut_rows = cut_rows
            released.poisoned = slot

    def _cut_rows(self, packet):
        """Rows of a packet with a framing error that are written with the poison code."""
        beat_bytes = self.config.beat_bytes
        good = min(packet.sent_beats(beat_bytes), packet.declared_beats(beat_bytes) - 1)
        return self.rows(packet) - payload_rows(packet.header.dtype, good * beat_bytes,
                                                beat_bytes)

    def _after_write(self, slot, packet, complete=False):
        if self._framing_bad(packet):
            self._framing_abort(slot, self._cut_rows(packet))
            return Outcome(0, slot=slot)
        if complete or (not slot.ordered and slot.bitmap == slot.mask):
            if slot.ordered and not slot.downward and slot.order != list(range(slot.cfg.children)):
                raise ModelError(f"g{slot.group} s{slot.seq}: folded children {slot.order}")
            if not slot.downward and sorted(slot.order) != list(range(slot.cfg.children)):
                raise ModelError(f"g{slot.group} s{slot.seq}: completed with children "
                                 f"{slot.order}")
            slot.state = S_COMPLETING
            slot.deadline = None
            with self._span(self.now, math.inf):
                if self._ecc_read(slot, builder=True):
                    self._abort_chunk(slot, regs.NT_POISON, regs.EV_POISON_ABORT)
                    return Outcome(0, slot=slot, completed=True)
            self._predict_result(slot)
            return Outcome(0, slot=slot, completed=True)
        return Outcome(0, slot=slot)

    def _resend(self, slot):
        tick = self.timing.tick
        interval = slot.cfg.resend_interval
        since = self.now - slot.resend_at
        if interval == 0 or since > interval * tick + self.timing.sent_window:
            slot.resend_at = self.now
            self._copy_request(slot, slot.cfg.parent_port, slot.cfg.up_child, resend=True)
        elif since >= (interval - 1) * tick:
            raise Ambiguous(f"g{slot.group} s{slot.seq}: retransmission at the re-send interval")

    def _ack(self, slot, child):
        if slot.state not in (S_COMPLETING, S_HOLD):
            return
        slot.bitmap &= ~(1 << child)
        if slot.state == S_HOLD and slot.bitmap == 0:
            self._release(slot)

    # ------------------------------------------------------------------ egress

    def egress(self, now, seen, stream=0):
        """A packet left on m_axis; now is the cycle of its last beat.

        Any packet may leave on either egress stream, so the stream only selects the
        counter.
        """
        self._check_stream(stream)
        self.advance(now)
        self.packet_end = self.release_at = self.now
        entry = self._match(seen)
        if entry is None and seen.header.notify:
            # an expiry the model had left for the end of its window
            for slot in self._expiring(lambda s: s.group == seen.header.group
                                       and s.seq == seen.header.seq):
                self._expire(slot)
                entry = self._match(seen)
                if entry is not None:
                    break
        if entry is None:
            raise ModelError(f"unexpected egress packet: {seen.describe()}"
                             f"{self._payload_difference(seen)}")
        # copies and notifications leave in the order of their requests, at two streams
        # on each stream only
        for kinds in (COPY_KINDS, NOTIFY_KINDS):
            if entry.packet.kind not in kinds:
                continue
            if self.config.streams > 1:
                self._stream_order(entry, kinds, stream)
                continue
            for older in self.expected:
                if older is entry:
                    break
                timed = regs.NT_TIMEOUT in (older.packet.header.status, entry.packet.header.status)
                if (older.packet.kind in kinds and not older.optional and not entry.optional
                        and not timed and older.since + self.timing.queue_window < entry.since):
                    raise ModelError(f"{seen.describe()} left before the older request "
                                     f"{older.packet.describe()}")
        entry.matched = True
        self.expected.remove(entry)
        self._count("packets_out")
        self._count(("packets_out", stream))
        if entry.packet.kind in NOTIFY_KINDS:
            self._notice_left()
        if entry.new_result and entry.slot is not None:
            self._sent(entry.slot)
        return entry

    def _stream_order(self, entry, kinds, stream):
        """A request must not leave behind a newer one of its class on its own stream."""
        key = (stream, kinds)
        newest = self.left_on_stream.get(key)
        timed = newest is not None and regs.NT_TIMEOUT in (newest.packet.header.status,
                                                           entry.packet.header.status)
        if (newest is not None and not newest.optional and not entry.optional and not timed
                and entry.since + self.timing.queue_window < newest.since):
            raise ModelError(f"{entry.packet.describe()} left on stream {stream} after the "
                             f"newer request {newest.packet.describe()}")
        if newest is None or entry.since > newest.since:
            self.left_on_stream[key] = entry

    def _payload_difference(self, seen):
        """First differing element against a waiting packet that differs only in payload."""
        for entry in self.expected:
            packet = entry.packet
            if (entry.matched or packet.header != seen.header or packet.mcast != seen.mcast
                    or packet.dest != seen.dest or packet.length != seen.length):
                continue
            dtype = seen.header.dtype
            size = arith.ELEMENT_BYTES.get(dtype, 1)
            for index in range(0, seen.length, size):
                want = packet.payload[index:index + size]
                got = seen.payload[index:index + size]
                if want != got:
                    return (f"; element {index // size} is 0x{got[::-1].hex()}, model "
                            f"0x{want[::-1].hex()}")
        return ""

    def _sent(self, slot):
        if slot.state != S_COMPLETING:
            return
        slot.sent_at = self.now
        slot.pending = None
        upward = not slot.cfg.is_root and not slot.downward
        for when, child, port, retransmit in slot.touches:
            if self.now - when >= self.timing.decision_lag:
                continue
            if upward:
                raise Ambiguous(f"g{slot.group} s{slot.seq}: header decided just before its "
                                "partial left")
            if slot.bitmap >> child & 1:
                # decided in HOLD instead, the header would have been answered with a copy
                self._copy_request(slot, port, child, resend=False, optional=True)
                self.counters.either(("drop", regs.DUPLICATE), ("drop", regs.RETRANSMIT_ANSWERED))
                self.counters.low[("group", slot.group, "drops")] -= 1
                if not retransmit:
                    self.counters.high[("group", slot.group, "retransmits")] += 1
        slot.touches = []
        if upward:
            slot.state = S_WAIT_PARENT
            slot.resend_at = self.now
            self._arm(slot, slot.cfg.wait_timeout)
        else:
            slot.state = S_HOLD
            self._arm(slot, slot.cfg.acc_timeout)
            if slot.bitmap == 0:
                self._release(slot)

    def outstanding(self):
        return [e for e in self.expected if not e.matched and not e.optional]

    # ---------------------------------------------------------------- commands

    def push_command(self, now, command):
        """A CMD_PUSH write that the engine accepted."""
        self.advance(now)
        self.packet_end = self.release_at = self.now
        pending = PendingCommand(command, now)
        self.commands.append(pending)
        if command.group < self.config.groups:
            self.groups[command.group].last_push = pending
        self._run_commands()
        return pending

    def _valid_args(self, cfg):
        return (1 <= cfg.children <= self.config.max_children
                and cfg.window <= self.config.max_window)

    def _complete(self, pending, status):
        pending.status = status
        pending.done = True
        self.completions.setdefault(pending.command.group, deque()).append(pending)

    def _park(self, group, pending):
        if self.park_count >= CMD_PARK_DEPTH:
            self._complete(pending, regs.ST_BUSY)
        else:
            group.parked.append(pending)
            self.park_count += 1

    def _run_commands(self):
        while self.commands:
            pending = self.commands[0]
            command = pending.command
            if command.group >= self.config.groups:
                self.commands.popleft()
                self._complete(pending, regs.ST_BAD_GROUP)
                continue
            group = self.groups[command.group]
            if command.opcode == regs.CMD_ABORT:
                if group.state == G_ABORTING or group.state == G_FREE:
                    self.commands.popleft()
                    self._complete(pending, regs.ST_BAD_STATE)
                    continue
                if self.contexts >= CMD_CONTEXTS and group.running is None:
                    return
                self.commands.popleft()
                self._start_abort(group, pending)
                continue
            if group.running is not None or group.parked:
                self.commands.popleft()
                self._park(group, pending)
                continue
            if self.contexts >= CMD_CONTEXTS:
                return
            self.commands.popleft()
            self._start(group, pending)

    def _start(self, group, pending):
        command = pending.command
        cfg = command.config
        if cfg.child_order and command.opcode in (regs.CMD_CREATE, regs.CMD_MODIFY):
            self.child_order_seen = True
        opcode = command.opcode
        if opcode == regs.CMD_CREATE:
            if group.state != G_FREE:
                self._complete(pending, regs.ST_BAD_STATE)
            elif not self._valid_args(cfg):
                self._complete(pending, regs.ST_BAD_ARG)
            else:
                group.state = G_ACTIVE
                group.cfg = cfg
                group.pending_cfg = None
                group.quota = cfg.quota
                group.created = True
                group.used = 0
                group.map = self._empty_map()
                group.newest = {}
                pending.created = True
                self.counters.clear(lambda key: isinstance(key, tuple) and key[0] == "group"
                                    and key[1] == group.number)
                self._complete(pending, regs.ST_OK)
            return
        if group.state == G_FREE:
            self._complete(pending, regs.ST_BAD_STATE)
            return
        if opcode == regs.CMD_SET_QUOTA:
            group.quota = cfg.quota
            self._complete(pending, regs.ST_OK)
            return
        if opcode == regs.CMD_MODIFY:
            if not self._valid_args(cfg) or cfg.epoch == group.cfg.epoch:
                self._complete(pending, regs.ST_BAD_ARG)
                return
            group.pending_cfg = cfg
        copies = [(pair[0].state, pair[1].state) for pair in group.map]
        pending.before = (group.state, group.cfg, group.used, group.quota, copies)
        group.state = G_DRAINING
        group.running = pending
        self.contexts += 1
        group.drained_at = self.now if group.used == 0 else None

    def _start_abort(self, group, pending):
        if group.running is not None:
            self._complete(group.running, regs.ST_ABORTED)
            group.running = None
            self.contexts -= 1
        while group.parked:
            self._complete(group.parked.popleft(), regs.ST_ABORTED)
            self.park_count -= 1
        copies = [(pair[0].state, pair[1].state) for pair in group.map]
        pending.before = (group.state, group.cfg, group.used, group.quota, copies)
        group.state = G_ABORTING
        group.running = pending
        self.contexts += 1
        for slot in sorted([s for s in self.owned if s.group == group.number],
                           key=lambda s: s.ident):
            self._release(slot, regs.NT_TIMEOUT)
        group.drained_at = self.now if group.used == 0 else None

    def completion(self, now, word):
        """A completion word popped from COMPL."""
        self.advance(now)
        self.packet_end = self.release_at = self.now
        number, tag, opcode, status = regs.split_completion(word)
        queue = self.completions.get(number)
        if queue:
            head = queue[0]
            command = head.command
            if (command.tag, command.opcode, head.status) == (tag, opcode, status):
                queue.popleft()
                head.observed = True
                return head
        group = self.groups[number] if number < self.config.groups else None
        if group is not None and group.running is not None and group.drained_at is None:
            # expiries the model had left for the end of their window
            for slot in self._expiring(lambda s: s.group == number):
                self._expire(slot)
                if group.drained_at is not None:
                    break
        if group is not None and group.running is not None and group.drained_at is not None:
            command = group.running.command
            if (command.tag, command.opcode, status) == (tag, opcode, regs.ST_OK) and not queue:
                pending = group.running
                pending.status = regs.ST_OK
                pending.done = True
                pending.observed = True
                self._finish(group)
                return pending
        held = [(s.seq, s.state, bin(s.bitmap)) for s in self.owned if s.group == number]
        raise ModelError(f"unexpected completion g{number} tag {tag} "
                         f"{regs.CMD_NAMES.get(opcode, opcode)} "
                         f"{regs.STATUS_NAMES.get(status, status)}; model holds {held}")

    def _finish(self, group):
        command = group.running.command
        if command.opcode == regs.CMD_MODIFY:
            group.cfg = group.pending_cfg
            group.state = G_ACTIVE
        else:
            group.state = G_FREE
            group.child_order = group.cfg.child_order
            group.cfg = None
        group.pending_cfg = None
        group.map = self._empty_map()
        group.newest = {}
        group.running = None
        group.drained_at = None
        self.contexts -= 1
        while group.parked and group.running is None:
            pending = group.parked.popleft()
            self.park_count -= 1
            pending.pushed_at = self.now
            group.last_push = pending
            if pending.command.opcode == regs.CMD_ABORT:
                if group.state == G_FREE:
                    self._complete(pending, regs.ST_BAD_STATE)
                else:
                    self._start_abort(group, pending)
            else:
                self._start(group, pending)
        self._run_commands()

    def pending_completions(self):
        return [p for queue in self.completions.values() for p in queue]
