# ============================================================================
# tracker_model.py : reference model of the contribution tracker
# ============================================================================

from dataclasses import dataclass, field

from pkg_layout import enum_codes, load

C = enum_codes()
TICKS = 1 << load()[0]["TICK_W"]
SEQ_MOD = 1 << load()[0]["SEQ_W"]
FP8 = (C["DT_FP8_E4M3"], C["DT_FP8_E5M2"])


def is_ordered_sum(opcode, dtype):
    return opcode == C["RED_SUM"] and dtype != C["DT_INT32"]


def last_row(dtype, length, stream_bits):
    """Rows of a packet less one: ceil(length / bytes per row) - 1."""
    per_row = stream_bits // 16 if dtype in FP8 else stream_bits // 8
    return (max(length, 1) + per_row - 1) // per_row - 1


def tick_reached(now, deadline):
    return (now - deadline) % TICKS < TICKS // 2


def ticks_since(now, then):
    return (now - then) % TICKS


# ----------------------------------------------------------------------------
# Expected outputs of one op
# ----------------------------------------------------------------------------

@dataclass
class Expect:
    dec: dict = None
    spawn: dict = None
    dl: dict = None
    copy: dict = None
    notify: dict = None
    events: list = field(default_factory=list)
    park_event: bool = False
    replay_event: bool = False


# ----------------------------------------------------------------------------
# One owned chunk
# ----------------------------------------------------------------------------

@dataclass
class Chunk:
    gen: int
    group: int
    epoch: int
    seq: int
    opcode: int
    dtype: int
    length: int
    cfg: dict
    state: str = "ACCUM"
    seen: set = field(default_factory=set)
    unproven: set = field(default_factory=set)
    has_parent_result: bool = False
    deadline: int = None
    resend_at: int = 0
    ordered: bool = False

    @property
    def children(self):
        return set(range(self.cfg["children"]))

    def chunk_fields(self):
        return dict(group=self.group, epoch=self.epoch, seq=self.seq, opcode=self.opcode,
                    dtype=self.dtype)


OWNED = ("ACCUM", "COMPLETING", "WAIT_PARENT", "HOLD")
CAN_EXPIRE = ("ACCUM", "WAIT_PARENT", "HOLD")


class TrackerModel:
    """Stage T as the specification states it, one op at a time."""

    def __init__(self, slots, stream_bits=1024):
        self.slots = [None] * slots
        self.stream_bits = stream_bits
        # Replays waiting for op issue: chunk slot to (group, generation)
        self.pending = {}
        # Pending replays withdrawn by a release: slot to the edge that sampled the release
        self.withdrawn = {}
        self.edge = 0

    # ------------------------------------------------------------- helpers

    def state(self, slot):
        chunk = self.slots[slot]
        return "FREE" if chunk is None else chunk.state

    def _arm(self, chunk, now, timeout):
        chunk.deadline = (now + timeout) % TICKS if timeout else None

    def _shadow(self, slot, chunk):
        armed = chunk.deadline is not None and chunk.state in CAN_EXPIRE
        entry = dict(slot=slot, gen=chunk.gen, armed=int(armed))
        if armed:
            entry["deadline"] = chunk.deadline
        return entry

    def _release(self, out, slot, chunk, mark):
        if slot in self.pending:
            self.withdrawn[slot] = (self.pending.pop(slot), self.edge)
        chunk.state = "RELEASING"
        chunk.deadline = None
        out.spawn = dict(kind=C["OK_RELEASE"], group=chunk.group,
                         hdr=dict(seq=chunk.seq),
                         target=dict(slot=slot, gen=chunk.gen, mark=mark))
        out.dl = self._shadow(slot, chunk)

    def _abort_notice(self, out, chunk, reason):
        out.notify = dict(kind=C["PK_NOTIFY"], **chunk.chunk_fields(), length=0, mcast=1,
                          dest=chunk.cfg["mcast_group"], child=0, status=reason)

    def _error_event(self, out, slot, chunk, code):
        out.events.append(dict(kind=C["CE_ERROR"], group_valid=1, group=chunk.group,
                               fault=code, slot=slot, seq=chunk.seq))

    def _result_meta(self, chunk):
        meta = dict(**chunk.chunk_fields(), length=chunk.length, status=0)
        if chunk.cfg["is_root"] or chunk.has_parent_result:
            meta.update(kind=C["PK_DOWN_RESULT"], mcast=1, dest=chunk.cfg["mcast_group"],
                        child=0)
        else:
            meta.update(kind=C["PK_UP_PARTIAL"], mcast=0, dest=chunk.cfg["parent_port"],
                        child=chunk.cfg["up_child"])
        return meta

    def _complete(self, out, slot, chunk):
        chunk.state = "COMPLETING"
        chunk.unproven = set(chunk.children)
        chunk.deadline = None
        out.dl = self._shadow(slot, chunk)

    # ------------------------------------------------------------------ ops

    def offered(self, request, edge, grace=1):
        """Whether the tracker may offer request in the cycle after edge. A request
        withdrawn by a release stays offered until the release has passed the tracker,
        up to the cycle after the edge behind the one that sampled the release."""
        slot = request["slot"]
        want = (request["group"], request["gen"])
        if self.pending.get(slot) == want:
            return True
        held, at = self.withdrawn.get(slot, (None, None))
        return held == want and edge - at <= grace

    def take_replay(self, request, edge):
        """Op issue takes an offered replay."""
        if not self.offered(request, edge):
            return False
        self.pending.pop(request["slot"], None)
        self.withdrawn.pop(request["slot"], None)
        return True

    def op(self, a2t, now):
        kind = a2t["op"]["kind"]
        out = Expect()
        handler = {
            C["OK_HDR"]: self._header,
            C["OK_ACK"]: self._ack,
            C["OK_SENT"]: self._sent,
            C["OK_POISON"]: self._poison,
            C["OK_EXPIRE"]: self._expire,
            C["OK_WALK"]: self._walk,
            C["OK_RELEASE"]: self._released,
            C["OK_REPLAY"]: self._replay,
        }.get(kind)
        if handler is not None:
            handler(a2t, now, out)
        return out

    def _owned_chunk(self, slot, gen):
        chunk = self.slots[slot]
        if chunk is None or chunk.gen != gen:
            return None
        return chunk

    def _header(self, a2t, now, out):
        h = a2t["op"]["hdr"]
        cfg = a2t["cfg"]
        child = h["child"]
        reason = a2t["drop"]
        accepted = overwrite = complete = parked = False
        verdict = a2t["co_verdict"]
        stale = False
        chunk = None
        slot = a2t["slot"]

        if reason == C["DROP_NONE"] and a2t["alloc_new"]:
            assert self.slots[slot] is None, "allocation of a slot that is not free"
            chunk = Chunk(gen=a2t["gen"], group=a2t["op"]["group"], epoch=cfg["epoch"],
                          seq=h["seq"], opcode=h["opcode"], dtype=h["dtype"],
                          length=h["length"], cfg=dict(cfg))
            self.slots[slot] = chunk
            chunk.ordered = bool(cfg.get("child_order")) and is_ordered_sum(h["opcode"], h["dtype"])
            chunk.seen = {child}
            self._arm(chunk, now, cfg["acc_timeout"])
            accepted = overwrite = True
            out.dl = self._shadow(slot, chunk)
            if verdict == C["CV_OPEN_PARK"]:
                parked = True
            elif chunk.seen == chunk.children:
                complete = True
                self._complete(out, slot, chunk)
        elif reason == C["DROP_NONE"]:
            chunk = self._owned_chunk(slot, a2t["gen"])
            same_chunk = chunk is not None and (h["opcode"], h["dtype"], h["length"]) == (
                chunk.opcode, chunk.dtype, chunk.length)
            if chunk is None:
                reason = C["DROP_RESULT_UNEXPECTED"] if h["result"] else C["DROP_STALE_CHUNK"]
            elif chunk.seq != h["seq"]:
                # another chunk whose lap number aliases this one
                reason = C["DROP_RESULT_UNEXPECTED"] if h["result"] else C["DROP_STALE_CHUNK"]
                stale = not h["result"]
            elif not same_chunk:
                reason = C["DROP_MISMATCH"]
            elif chunk.state not in OWNED:
                reason = C["DROP_RESULT_UNEXPECTED"] if h["result"] else C["DROP_STALE_CHUNK"]
            elif h["result"]:
                if chunk.state == "WAIT_PARENT":
                    accepted = overwrite = complete = True
                    chunk.has_parent_result = True
                    self._complete(out, slot, chunk)
                else:
                    reason = C["DROP_RESULT_UNEXPECTED"]
            elif chunk.state == "ACCUM" and chunk.ordered:
                # stage A decides every contribution to an ordered chunk in ACCUM
                if verdict == C["CV_FOLD"]:
                    assert child not in chunk.seen, "stage A folded a child seen before"
                    accepted = True
                    overwrite = bool(a2t["co_overwrite"])
                    chunk.seen.add(child)
                    if a2t["co_complete"]:
                        assert chunk.seen == chunk.children
                        complete = True
                        self._complete(out, slot, chunk)
                    elif a2t["co_replay_next"]:
                        self.pending[slot] = (chunk.group, chunk.gen)
                elif verdict == C["CV_PARK"]:
                    assert child not in chunk.seen, "stage A parked a child seen before"
                    accepted = overwrite = parked = True
                    chunk.seen.add(child)
                else:
                    raise AssertionError("ordered chunk in ACCUM without a fold or park verdict")
            elif chunk.state == "ACCUM":
                if child in chunk.seen:
                    reason = C["DROP_DUPLICATE"]
                else:
                    accepted = True
                    chunk.seen.add(child)
                    if chunk.seen == chunk.children:
                        complete = True
                        self._complete(out, slot, chunk)
            elif chunk.state == "COMPLETING":
                reason = C["DROP_DUPLICATE"]
            elif chunk.state == "HOLD":
                if child in chunk.unproven:
                    reason = C["DROP_RETRANSMIT"]
                    out.copy = dict(slot=slot, gen=chunk.gen,
                                    meta=dict(kind=C["PK_COPY"], **chunk.chunk_fields(),
                                              length=chunk.length, mcast=0,
                                              dest=h["src_port"], child=child, status=0))
                else:
                    reason = C["DROP_DUPLICATE"]
            else:
                reason = C["DROP_RETRANSMIT"]
                if ticks_since(now, chunk.resend_at) >= cfg["resend_interval"]:
                    chunk.resend_at = now
                    out.copy = dict(slot=slot, gen=chunk.gen,
                                    meta=dict(kind=C["PK_UP_RESEND"], **chunk.chunk_fields(),
                                              length=chunk.length, mcast=0,
                                              dest=cfg["parent_port"], child=cfg["up_child"],
                                              status=0))

        dec = dict(accept=int(accepted), overwrite=int(overwrite), complete=int(complete),
                   opcode=h["opcode"], dtype=h["dtype"], last_row=h["last_row"], replay=0,
                   park_valid=0)
        if parked:
            dec.update(slot=a2t["park_slot"], gen=a2t["park_gen"])
            out.park_event = True
        elif accepted:
            dec.update(slot=slot, gen=a2t["gen"])
        if complete:
            dec["meta"] = self._result_meta(chunk)
        out.dec = dec

        if a2t["late_mark"] != C["MARK_NONE"] or stale:
            out.notify = dict(kind=C["PK_NOTIFY"], group=h["group"], epoch=h["epoch"],
                              seq=h["seq"], opcode=h["opcode"], dtype=h["dtype"], length=0,
                              mcast=0, dest=h["src_port"], child=child,
                              status=C["NT_STALE"] if stale else a2t["late_mark"])
        if a2t["ack_valid"]:
            previous = (h["seq"] - (1 << cfg["window_log2"])) % SEQ_MOD
            out.spawn = dict(kind=C["OK_ACK"], group=a2t["op"]["group"],
                             hdr=dict(seq=previous),
                             target=dict(slot=a2t["ack_slot"], gen=a2t["ack_gen"],
                                         child=child))

        # An answered retransmission counts through its drop reason alone
        retransmit = int(bool(h["retransmit"]) and reason != C["DROP_RETRANSMIT"])
        out.events.append(dict(kind=C["CE_ACCEPTED"] if accepted else C["CE_DROP"], group_valid=1,
                               group=a2t["op"]["group"], reason=reason, fault=0, seq=h["seq"],
                               retransmit=retransmit))

    def _replay(self, a2t, now, out):
        target = a2t["op"]["target"]
        slot = target["slot"]
        chunk = self._owned_chunk(slot, target["gen"])
        taken = a2t["co_verdict"] == C["CV_REPLAY"]
        accepted = (taken and chunk is not None and chunk.ordered and chunk.state == "ACCUM")
        complete = accepted and bool(a2t["co_complete"])
        dec = dict(accept=int(accepted), overwrite=0, complete=int(complete), slot=slot,
                   gen=target["gen"], opcode=C["RED_SUM"], replay=1,
                   park_valid=a2t["park_valid"])
        if a2t["park_valid"]:
            dec.update(park_slot=a2t["park_slot"], park_gen=a2t["park_gen"])
        if chunk is not None:
            dec.update(dtype=chunk.dtype,
                       last_row=last_row(chunk.dtype, chunk.length, self.stream_bits))
        if complete:
            self._complete(out, slot, chunk)
            dec["meta"] = self._result_meta(chunk)
        elif accepted and a2t["co_replay_next"]:
            self.pending[slot] = (chunk.group, chunk.gen)
        out.dec = dec
        out.replay_event = taken

    def _ack(self, a2t, now, out):
        target = a2t["op"]["target"]
        chunk = self._owned_chunk(target["slot"], target["gen"])
        if chunk is None or chunk.state not in ("COMPLETING", "HOLD"):
            return
        if chunk.seq != a2t["op"]["hdr"]["seq"]:
            return
        chunk.unproven.discard(target["child"])
        if chunk.state == "HOLD" and not chunk.unproven:
            self._release(out, target["slot"], chunk, C["MARK_NONE"])

    def _sent(self, a2t, now, out):
        target = a2t["op"]["target"]
        slot = target["slot"]
        chunk = self._owned_chunk(slot, target["gen"])
        if chunk is None or chunk.state != "COMPLETING":
            return
        if chunk.cfg["is_root"] or chunk.has_parent_result:
            chunk.state = "HOLD"
            self._arm(chunk, now, chunk.cfg["acc_timeout"])
            if not chunk.unproven:
                self._release(out, slot, chunk, C["MARK_NONE"])
                return
        else:
            chunk.state = "WAIT_PARENT"
            chunk.resend_at = now
            self._arm(chunk, now, chunk.cfg["wait_timeout"])
        out.dl = self._shadow(slot, chunk)

    def _poison(self, a2t, now, out):
        target = a2t["op"]["target"]
        slot = target["slot"]
        chunk = self._owned_chunk(slot, target["gen"])
        if chunk is None or chunk.state not in OWNED:
            return
        reason = target["reason"]
        self._abort_notice(out, chunk, reason)
        if reason == C["NT_FRAMING"]:
            self._release(out, slot, chunk, C["MARK_FRAMING"])
        else:
            self._error_event(out, slot, chunk, C["EV_POISON_ABORT"])
            self._release(out, slot, chunk, C["MARK_POISON"])

    def _expire(self, a2t, now, out):
        target = a2t["op"]["target"]
        slot = target["slot"]
        chunk = self._owned_chunk(slot, target["gen"])
        if chunk is None or chunk.deadline is None or not tick_reached(now, chunk.deadline):
            return
        if chunk.state in ("ACCUM", "WAIT_PARENT"):
            self._abort_notice(out, chunk, C["NT_TIMEOUT"])
            self._error_event(out, slot, chunk, C["EV_TIMEOUT"])
            self._release(out, slot, chunk, C["MARK_TIMEOUT"])
        elif chunk.state == "HOLD":
            self._error_event(out, slot, chunk, C["EV_EXPIRED"])
            self._release(out, slot, chunk, C["MARK_EXPIRED"])

    def _walk(self, a2t, now, out):
        if not a2t["slot_valid"] or a2t["op"]["cmd"]["walk"] != C["WALK_ABORT"]:
            return
        chunk = self._owned_chunk(a2t["slot"], a2t["gen"])
        if chunk is not None and chunk.state in OWNED:
            self._release(out, a2t["slot"], chunk, C["MARK_NONE"])

    def _released(self, a2t, now, out):
        if not a2t["slot_valid"]:
            return
        target = a2t["op"]["target"]
        chunk = self._owned_chunk(target["slot"], target["gen"])
        if chunk is not None and chunk.state == "RELEASING":
            self.slots[target["slot"]] = None
