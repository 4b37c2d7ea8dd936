# ============================================================================
# test_engine.py : model behaviour on directed cases
# ============================================================================

import copy
import random

import ml_dtypes
import numpy as np
import pytest

from sbr_model import arith, regs
from sbr_model.config import Config
from sbr_model.engine import (Ambiguous, Engine, EventRecord, Fork, ModelError,
                               event_queue_problems)
from sbr_model.packet import Egress, Header, Ingress, beat_rows, split_rows

SMALL = Config(slots=64, groups=16, max_children=4, stream_bits=512, max_window=16)


class Bench:
    """Drives the model the way the testbench does, one event per call."""

    def __init__(self, config=Config()):
        self.engine = Engine(config)
        self.now = 1000
        self.tag = 0

    def step(self, cycles=100):
        self.now += cycles
        return self.now

    def command(self, opcode, group, **fields):
        self.tag = (self.tag + 1) & 0xFF
        command = regs.Command(opcode, group, self.tag, regs.GroupConfig(**fields))
        return self.engine.push_command(self.step(), command)

    def settle(self, pending):
        """Pop the completion of one command as the engine would report it."""
        status = regs.ST_OK if pending.status is None else pending.status
        word = regs.completion_word(pending.command.group, pending.command.tag,
                                    pending.command.opcode, status)
        self.engine.completion(self.step(), word)
        return status

    def create(self, group, **fields):
        fields.setdefault("children", 4)
        fields.setdefault("window_log2", 1)
        fields.setdefault("quota", 8)
        fields.setdefault("mcast_group", 0x100 + group)
        fields.setdefault("acc_timeout", 100)
        fields.setdefault("wait_timeout", 100)
        pending = self.command(regs.CMD_CREATE, group, **fields)
        assert self.settle(pending) == regs.ST_OK
        self.step(200)

    def send(self, group, seq, child, payload, dtype=arith.DT_BF16, opcode=arith.OP_SUM,
             epoch=0, port=None, gap=20, **flags):
        beats = flags.pop("beats", None)
        header = Header(opcode=opcode, dtype=dtype, group=group, epoch=epoch, seq=seq,
                        child=child, **flags)
        packet = Ingress(header, child if port is None else port, len(payload), payload,
                         beats=beats)
        return self.engine.ingress(self.step(gap), packet)

    def drain(self, gap=100):
        """Deliver every predicted packet in order; returns them."""
        out = []
        while self.engine.outstanding():
            entry = self.engine.outstanding()[0]
            self.engine.egress(self.step(gap), entry.packet)
            out.append(entry.packet)
        self.step(100)
        return out


def bf16_payload(values):
    return np.array(values, dtype=np.float32).astype(ml_dtypes.bfloat16).tobytes()


def bf16_values(payload):
    return np.frombuffer(payload, dtype=ml_dtypes.bfloat16).astype(np.float32)


# ----------------------------------------------------------------------------
# Normal reduction
# ----------------------------------------------------------------------------

def test_root_sum_bf16_in_arrival_order():
    bench = Bench()
    bench.create(3, children=4)
    rng = np.random.default_rng(1)
    inputs = [rng.standard_normal(512).astype(np.float32) for _ in range(4)]
    order = [2, 0, 3, 1]
    for child in order:
        outcome = bench.send(3, 0, child, bf16_payload(inputs[child]))
        assert outcome.reason == 0
    out = bench.drain()
    assert len(out) == 1
    packet = out[0]
    assert (packet.mcast, packet.dest, packet.length) == (1, 0x103, 1024)
    assert packet.header.result == 1 and packet.header.child == 0
    acc = inputs[order[0]].astype(ml_dtypes.bfloat16).astype(np.float32)
    for child in order[1:]:
        acc = acc + inputs[child].astype(ml_dtypes.bfloat16).astype(np.float32)
    expect = acc.astype(np.float32).astype(ml_dtypes.bfloat16).tobytes()
    assert packet.payload == expect


def test_receipt_releases_hold_and_reuses_copy():
    bench = Bench(SMALL)
    bench.create(1, children=2, window_log2=0, quota=2)
    for seq in range(6):
        for child in range(2):
            assert bench.send(1, seq, child, bf16_payload([seq, child] * 4)).reason == 0
        assert len(bench.drain()) == 1
    # window 1 holds chunks S and S+1 only
    # chunk 5 is held until both children send chunk 6
    assert bench.engine.groups[1].used == 1
    assert bench.send(1, 7, 0, bf16_payload([1] * 8)).reason == regs.NO_SLOT


def test_duplicate_and_copy_and_stale():
    bench = Bench()
    bench.create(2, children=2, window_log2=0)
    payload = bf16_payload([1.5] * 64)
    assert bench.send(2, 0, 0, payload).reason == 0
    assert bench.send(2, 0, 0, payload).reason == regs.DUPLICATE
    assert bench.send(2, 0, 1, payload).reason == 0
    assert bench.send(2, 0, 1, payload).reason == regs.DUPLICATE
    (result,) = bench.drain()
    # child 1 missed the result and retransmits: unicast copy
    outcome = bench.send(2, 0, 1, payload, port=77, retransmit=1)
    assert outcome.reason == regs.RETRANSMIT_ANSWERED
    (copy,) = bench.drain()
    assert (copy.mcast, copy.dest, copy.header.child) == (0, 77, 1)
    assert copy.header.retransmit == 1 and copy.header.result == 1
    assert copy.payload == result.payload
    # both children move on, so chunk 0 is released
    assert bench.send(2, 1, 0, payload).reason == 0
    assert bench.send(2, 1, 1, payload).reason == 0
    with pytest.raises(Ambiguous):
        bench.send(2, 0, 1, payload, retransmit=1)
    bench.step(100)
    assert bench.send(2, 0, 1, payload, retransmit=1).reason == regs.STALE_CHUNK
    bench.drain()


def test_counters_by_reason():
    bench = Bench()
    bench.create(5, children=2)
    p = bf16_payload([1.0] * 4)
    cases = [
        (dict(version=2), regs.BAD_VERSION),
        (dict(opcode=3), regs.BAD_OPCODE),
        (dict(dtype=6), regs.BAD_DTYPE),
        (dict(notify=1), regs.BAD_FLAGS),
        (dict(flag_reserved=1), regs.BAD_FLAGS),
        (dict(group=1024), regs.GROUP_RANGE),
        (dict(group=6), regs.GROUP_FREE),
        (dict(child=2), regs.BAD_CHILD),
        (dict(epoch=1), regs.STALE_EPOCH),
        (dict(result=1), regs.RESULT_AT_ROOT),
    ]
    for fields, reason in cases:
        header = Header(**{**dict(dtype=arith.DT_BF16, group=5), **fields})
        outcome = bench.engine.ingress(bench.step(), Ingress(header, 1, len(p), p))
        assert outcome.reason == reason, fields
        assert bench.engine.counters.bounds(("drop", reason))[0] >= 1
    for length in (0, 1025, 3):
        header = Header(dtype=arith.DT_BF16, group=5)
        outcome = bench.engine.ingress(bench.step(), Ingress(header, 1, length, b"\0" * length))
        assert outcome.reason == regs.BAD_LENGTH
    header = Header(dtype=arith.DT_FP32, group=5)
    outcome = bench.engine.ingress(bench.step(), Ingress(header, 1, 6, b"\0" * 6))
    assert outcome.reason == regs.BAD_LENGTH
    # BAD_VERSION, GROUP_RANGE and GROUP_FREE count in no group
    assert bench.engine.counters.bounds(("group", 5, "drops")) == (11, 11)
    assert bench.engine.counters.bounds(("group", 6, "drops")) == (0, 0)
    # epoch is checked before the child
    header = Header(dtype=arith.DT_BF16, group=5, epoch=3, child=9)
    assert bench.engine.ingress(bench.step(), Ingress(header, 1, 2, p[:2])).reason == \
        regs.STALE_EPOCH


def test_mismatch_is_never_mixed():
    bench = Bench()
    bench.create(4, children=2)
    assert bench.send(4, 0, 0, bf16_payload([1.0] * 64)).reason == 0
    assert bench.send(4, 0, 1, bf16_payload([1.0] * 32)).reason == regs.MISMATCH
    assert bench.send(4, 0, 1, bf16_payload([1.0] * 64), opcode=1).reason == regs.MISMATCH
    assert bench.send(4, 0, 1, bf16_payload([2.0] * 64)).reason == 0
    (result,) = bench.drain()
    assert np.all(bf16_values(result.payload) == 3.0)


def test_special_values_min_max_int():
    bench = Bench()
    bench.create(6, children=2)
    nan, inf = float("nan"), float("inf")
    a = np.array([nan, inf, -inf, 0.0, -0.0, 1.0, -0.0, 3e38], dtype=np.float32)
    b = np.array([1.0, -inf, -inf, -0.0, -0.0, nan, 0.0, 3e38], dtype=np.float32)
    bench.send(6, 0, 0, a.tobytes(), dtype=arith.DT_FP32)
    bench.send(6, 0, 1, b.tobytes(), dtype=arith.DT_FP32)
    (result,) = bench.drain()
    words = list(np.frombuffer(result.payload, dtype="<u4"))
    assert words == [0x7FC00000, 0x7FC00000, 0xFF800000, 0x00000000, 0x80000000,
                     0x7FC00000, 0x00000000, 0x7F800000]
    bench.send(6, 1, 0, a.tobytes(), dtype=arith.DT_FP32, opcode=arith.OP_MIN)
    bench.send(6, 1, 1, b.tobytes(), dtype=arith.DT_FP32, opcode=arith.OP_MIN)
    (result,) = bench.drain()
    words = list(np.frombuffer(result.payload, dtype="<u4"))
    assert words[:7] == [0x7FC00000, 0xFF800000, 0xFF800000, 0x80000000, 0x80000000,
                         0x7FC00000, 0x80000000]
    ints = np.array([0x7FFFFFFF, -5, 7, -(1 << 31)], dtype=np.int32)
    more = np.array([1, -5, -9, -1], dtype=np.int32)
    bench.send(6, 2, 0, ints.tobytes(), dtype=arith.DT_INT32)
    bench.send(6, 2, 1, more.tobytes(), dtype=arith.DT_INT32)
    (result,) = bench.drain()
    assert list(np.frombuffer(result.payload, dtype="<i4")) == [-(1 << 31), -10, -2, 0x7FFFFFFF]


# ----------------------------------------------------------------------------
# Window and laps
# ----------------------------------------------------------------------------

def test_unused_copy_accepts_any_lap_and_released_only_newer():
    bench = Bench()
    bench.create(7, children=1, window_log2=1)
    # first chunks after create may start anywhere
    assert bench.send(7, 1000, 0, bf16_payload([1.0])).completed
    bench.drain()
    bench.step(200)
    assert bench.send(7, 1000, 0, bf16_payload([1.0]), retransmit=1).reason == \
        regs.RETRANSMIT_ANSWERED
    bench.drain()
    # chunk 1002 acks 1000, which is released; a later retransmission of 1000 is stale
    bench.step(200)
    assert bench.send(7, 1002, 0, bf16_payload([1.0])).completed
    bench.drain()
    bench.step(200)
    assert bench.send(7, 1000, 0, bf16_payload([1.0]), retransmit=1).reason == regs.STALE_CHUNK
    # chunk 1004 reuses the released copy one lap later
    assert bench.send(7, 1004, 0, bf16_payload([1.0])).completed
    bench.drain()
    # chunk 1006 proves receipt of 1004, and 1012 opens the copy two laps later
    bench.step(200)
    assert bench.send(7, 1006, 0, bf16_payload([1.0])).completed
    bench.drain()
    bench.step(200)
    assert bench.send(7, 1012, 0, bf16_payload([1.0])).completed
    bench.drain()
    # an older lap is stale and told so
    bench.step(200)
    assert bench.send(7, 1004, 0, bf16_payload([1.0]), port=44).reason == regs.STALE_CHUNK
    (late,) = bench.drain()
    assert (late.header.status, late.dest, late.length) == (regs.NT_STALE, 44, 0)


def test_previous_chunk_still_held_is_no_slot():
    bench = Bench()
    bench.create(8, children=2, window_log2=1)
    p = bf16_payload([1.0])
    assert bench.send(8, 0, 0, p).reason == 0
    # chunk 4 shares position and copy with chunk 0 one lap later
    assert bench.send(8, 4, 0, p).reason == regs.NO_SLOT
    # chunk 2 is copy 1 of position 0 and acks nothing yet
    assert bench.send(8, 2, 0, p).reason == 0


def test_quota_cut_below_use_blocks_only_new_slots():
    bench = Bench()
    bench.create(9, children=2, window_log2=2, quota=4)
    p = bf16_payload([1.0])
    for seq in range(4):
        assert bench.send(9, seq, 0, p).reason == 0
    pending = bench.command(regs.CMD_SET_QUOTA, 9, quota=1)
    assert bench.settle(pending) == regs.ST_OK
    bench.step(200)
    assert bench.send(9, 4, 0, p).reason == regs.NO_SLOT
    # live slots keep running
    for seq in range(4):
        assert bench.send(9, seq, 1, p).completed
    assert len(bench.drain()) == 4


# ----------------------------------------------------------------------------
# Inner node
# ----------------------------------------------------------------------------

def test_inner_node_partial_up_result_down_and_resend():
    bench = Bench()
    bench.create(10, children=2, is_root=0, parent_port=9, up_child=5, window_log2=0,
                 resend_interval=4)
    p = bf16_payload([2.0] * 8)
    bench.send(10, 0, 0, p)
    bench.send(10, 0, 1, p)
    (up,) = bench.drain()
    assert (up.mcast, up.dest, up.header.child, up.header.result) == (0, 9, 5, 0)
    assert np.all(bf16_values(up.payload) == 4.0)
    # retransmission soon after: no re-send inside the interval
    bench.step(300)
    assert bench.send(10, 0, 1, p, retransmit=1).reason == regs.RETRANSMIT_ANSWERED
    assert bench.drain() == []
    bench.step(2000)
    bench.send(10, 0, 1, p, retransmit=1)
    (resend,) = bench.drain()
    assert resend.header.retransmit == 1 and resend.payload == up.payload
    down = bf16_payload([10.0] * 8)
    assert bench.send(10, 0, 0, down, port=9, result=1).reason == 0
    (result,) = bench.drain()
    assert (result.mcast, result.dest, result.header.result) == (1, 0x10A, 1)
    assert result.payload == down
    assert bench.send(10, 0, 0, down, port=9, result=1).reason == regs.RESULT_UNEXPECTED


# ----------------------------------------------------------------------------
# Timeouts and framing
# ----------------------------------------------------------------------------

def test_accum_timeout_notifies_and_late_packet_gets_unicast_notice():
    bench = Bench()
    bench.create(11, children=2, acc_timeout=4)
    p = bf16_payload([1.0])
    bench.send(11, 0, 0, p)
    bench.step(4 * 256 + 256 + 1024 + 200)
    bench.engine.advance(bench.now)
    (notice,) = bench.drain()
    assert notice.header.notify == 1 and notice.header.status == regs.NT_TIMEOUT
    assert bench.send(11, 0, 1, p, port=33).reason == regs.STALE_CHUNK
    (late,) = bench.drain()
    assert (late.mcast, late.dest, late.header.child) == (0, 33, 1)


def test_touching_a_slot_inside_its_expiry_window_is_ambiguous():
    bench = Bench()
    bench.create(12, children=2, acc_timeout=4)
    p = bf16_payload([1.0])
    bench.send(12, 0, 0, p)
    bench.step(4 * 256)
    with pytest.raises(Ambiguous):
        bench.send(12, 0, 1, p)


def test_framing_error_aborts_chunk():
    bench = Bench(SMALL)
    bench.create(2, children=2)
    p = bf16_payload([1.0] * 64)     # two beats at 512 bits
    bench.send(2, 0, 0, p)
    outcome = bench.send(2, 0, 1, p, beats=1)
    assert outcome.reason == 0
    (notice,) = bench.drain()
    assert notice.header.status == regs.NT_FRAMING
    assert bench.engine.counters.bounds("framing") == (1, 1)


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------

def test_modify_drains_then_flips():
    bench = Bench()
    bench.create(13, children=2, window_log2=0)
    p = bf16_payload([1.0])
    bench.send(13, 0, 0, p)
    modify = bench.command(regs.CMD_MODIFY, 13, epoch=1, children=2, window_log2=0, quota=8)
    bench.step(200)
    assert bench.send(13, 1, 0, p).reason == regs.DRAINING
    assert bench.send(13, 0, 1, p).completed
    bench.drain()
    with pytest.raises(ModelError):
        bench.settle(modify)
    # receipts from both children release chunk 0, so the drain ends
    bench.send(13, 1, 0, p)
    assert bench.send(13, 1, 1, p).reason == regs.DRAINING
    outcome = bench.send(13, 1, 1, p)
    assert outcome.alternatives == {regs.DRAINING, regs.STALE_EPOCH}
    bench.settle(modify)
    bench.step(200)
    assert bench.send(13, 1, 0, p).reason == regs.STALE_EPOCH
    assert bench.send(13, 7, 0, p, epoch=1).reason == 0


def test_parking_busy_and_abort():
    bench = Bench()
    p = bf16_payload([1.0])
    for group in range(2):
        bench.create(group, children=2)
        bench.send(group, 0, 0, p)
    bench.command(regs.CMD_MODIFY, 0, epoch=1, children=2, quota=8)
    parked = [bench.command(regs.CMD_SET_QUOTA, 0, quota=3) for _ in range(8)]
    busy = bench.command(regs.CMD_SET_QUOTA, 0, quota=3)
    assert busy.status == regs.ST_BUSY
    assert bench.settle(busy) == regs.ST_BUSY
    # other groups are not held up
    other = bench.command(regs.CMD_SET_QUOTA, 1, quota=2)
    assert bench.settle(other) == regs.ST_OK
    abort = bench.command(regs.CMD_ABORT, 0)
    statuses = [bench.engine.completions[0][i].status for i in range(9)]
    assert statuses == [regs.ST_ABORTED] * 9
    for pending in bench.engine.completions[0].copy():
        bench.settle(pending)
    bench.settle(abort)
    assert bench.engine.groups[0].state == "FREE"
    assert bench.engine.groups[0].used == 0
    assert all(p.status == regs.ST_ABORTED for p in parked)


def test_bad_commands():
    bench = Bench(SMALL)
    assert bench.settle(bench.command(regs.CMD_CREATE, 16, children=2)) == regs.ST_BAD_GROUP
    assert bench.settle(bench.command(regs.CMD_MODIFY, 3, children=2)) == regs.ST_BAD_STATE
    assert bench.settle(bench.command(regs.CMD_CREATE, 3, children=5)) == regs.ST_BAD_ARG
    assert bench.settle(bench.command(regs.CMD_CREATE, 3, children=0)) == regs.ST_BAD_ARG
    assert bench.settle(bench.command(regs.CMD_CREATE, 3, children=4,
                                      window_log2=5)) == regs.ST_BAD_ARG
    bench.create(3, children=4)
    assert bench.settle(bench.command(regs.CMD_CREATE, 3, children=4)) == regs.ST_BAD_STATE
    assert bench.settle(bench.command(regs.CMD_MODIFY, 3, children=4,
                                      epoch=0)) == regs.ST_BAD_ARG


def test_retire_idle_group_acts_at_once():
    bench = Bench()
    bench.create(14, children=2)
    retire = bench.command(regs.CMD_RETIRE, 14)
    bench.settle(retire)
    bench.step(200)
    assert bench.send(14, 0, 0, bf16_payload([1.0])).reason == regs.GROUP_FREE


# ----------------------------------------------------------------------------
# Closed loop with many groups
# ----------------------------------------------------------------------------

def test_closed_loop_many_groups_every_result_is_one_per_child():
    bench = Bench()
    rng = random.Random(4)
    groups = list(range(20, 28))
    for g in groups:
        bench.create(g, children=4, window_log2=1, quota=4)
    expected = {}
    seen = []
    for seq in range(8):
        for g in groups:
            payloads = {c: arith.pack(arith.DT_INT32, [1 << c, seq, g]) for c in range(4)}
            order = list(range(4))
            rng.shuffle(order)
            for c in order:
                bench.engine.ingress(bench.step(10), Ingress(
                    Header(dtype=arith.DT_INT32, group=g, seq=seq, child=c), c, 12, payloads[c]))
            expected[(g, seq)] = [15, 4 * seq, 4 * g]
        seen += bench.drain(gap=12)
        bench.step(100)
    assert len(seen) == len(expected)
    for packet in seen:
        values = arith.unpack(arith.DT_INT32, packet.payload)
        assert values == expected[(packet.header.group, packet.header.seq)]


# ----------------------------------------------------------------------------
# Cases added from the specification
# ----------------------------------------------------------------------------

def test_copy_request_merged_while_waiting():
    bench = Bench()
    bench.create(15, children=2, window_log2=0)
    p = bf16_payload([1.0])
    bench.send(15, 0, 0, p)
    bench.send(15, 0, 1, p)
    bench.drain()
    assert bench.send(15, 0, 1, p, port=5, retransmit=1, gap=4).reason == \
        regs.RETRANSMIT_ANSWERED
    assert bench.send(15, 0, 1, p, port=5, retransmit=1, gap=4).reason == \
        regs.RETRANSMIT_ANSWERED
    # the second request is merged unless the first has left the queue
    assert len(bench.engine.outstanding()) == 1
    assert len(bench.engine.expected) == 2
    bench.send(15, 0, 0, p, port=6, retransmit=1, gap=4)
    assert bench.send(15, 0, 0, p, port=7, retransmit=1, gap=4).reason == \
        regs.RETRANSMIT_ANSWERED
    assert bench.engine.counters.bounds("copy_drops") == (0, 2)
    assert len(bench.drain()) == 1
    assert bench.engine.counters.bounds(("group", 15, "retransmits")) == (4, 4)


def test_result_header_proves_no_receipt():
    bench = Bench()
    bench.create(16, children=1, window_log2=0, is_root=0, parent_port=3)
    p = bf16_payload([1.0])
    bench.send(16, 0, 0, p)
    bench.drain()
    bench.send(16, 0, 0, p, port=3, result=1)
    bench.drain()
    # chunk 1 from the parent proves nothing about chunk 0
    assert bench.send(16, 1, 0, p, port=3, result=1).reason == regs.RESULT_UNEXPECTED
    assert bench.engine.groups[16].used == 1
    assert bench.send(16, 1, 0, p).completed
    assert bench.engine.groups[16].used == 1


def test_second_abort_is_bad_state_and_timeout_zero_never_expires():
    bench = Bench()
    bench.create(17, children=2, acc_timeout=0)
    bench.send(17, 0, 0, bf16_payload([1.0]))
    bench.step(1 << 22)
    bench.engine.advance(bench.now)
    assert bench.engine.groups[17].used == 1
    first = bench.command(regs.CMD_ABORT, 17)
    second = bench.command(regs.CMD_ABORT, 17)
    assert second.status == regs.ST_BAD_STATE
    bench.settle(second)
    bench.settle(first)
    assert bench.engine.groups[17].state == "FREE"


def test_header_beside_create_and_abort():
    bench = Bench(SMALL)
    bench.create(5, children=2, epoch=3)
    first = bench.command(regs.CMD_ABORT, 5)
    bench.settle(first)
    # headers inside the command window of a create: dropped in either order
    create = bench.command(regs.CMD_CREATE, 5, children=2, epoch=4, window_log2=1, quota=4,
                           acc_timeout=100, wait_timeout=100)
    outcome = bench.send(5, 0, 0, bf16_payload([1.0]), epoch=3, gap=2)
    assert outcome.reason == regs.STALE_EPOCH
    assert outcome.alternatives == {regs.GROUP_FREE, regs.STALE_EPOCH}
    with pytest.raises(Ambiguous):
        bench.send(5, 0, 0, bf16_payload([1.0]), epoch=4, gap=2)
    bench.settle(create)
    low, high = bench.engine.counters.bounds(("drop", regs.STALE_EPOCH))
    assert (low, high) == (0, 1)
    # a first contribution beside an abort is refused or released with the group
    assert bench.send(5, 0, 0, bf16_payload([1.0]), epoch=4).reason == 0
    abort = bench.command(regs.CMD_ABORT, 5)
    outcome = bench.send(5, 1, 1, bf16_payload([1.0]), epoch=4, gap=2)
    assert outcome.alternatives == {0, regs.GROUP_ABORTING}
    # the chunk already opened is no first contribution
    with pytest.raises(Ambiguous):
        bench.send(5, 0, 1, bf16_payload([1.0]), epoch=4, gap=2)
    bench.settle(abort)
    assert bench.engine.groups[5].state == "FREE"
    assert bench.engine.free_slots() == SMALL.slots


def every_order(engine, now, packet):
    """Engines after the packet for every order its Forks allow, with the choices made."""
    work, done = [(copy.deepcopy(engine), {})], []
    while work:
        start, choices = work.pop(0)
        trial = copy.deepcopy(start)
        trial.choices.update(choices)
        try:
            outcome = trial.ingress(now, packet)
        except Fork as fork:
            for option in fork.options:
                work.append((start, {**choices, fork.key: option}))
            continue
        done.append((choices, outcome, trial))
    return done


def test_fork_of_a_header_beside_a_modify():
    bench = Bench(SMALL)
    bench.create(6, children=2, epoch=3, window_log2=1, quota=4)
    bench.command(regs.CMD_MODIFY, 6, children=2, epoch=4, window_log2=1, quota=4,
                  acc_timeout=100, wait_timeout=100)
    header = Header(dtype=arith.DT_BF16, group=6, epoch=3, seq=0, child=0)
    packet = Ingress(header, 0, 2, bf16_payload([1.0]))
    now = bench.step(2)
    with pytest.raises(Fork):
        copy.deepcopy(bench.engine).ingress(now, packet)
    found = {tuple(choices.values()): (outcome.reason, engine.groups[6].used)
             for choices, outcome, engine in every_order(bench.engine, now, packet)}
    assert found == {("command first",): (regs.DRAINING, 0), ("header first",): (0, 1)}


def test_fork_of_a_header_inside_its_expiry_window():
    bench = Bench(SMALL)
    bench.create(7, children=2, window_log2=1, quota=4, acc_timeout=2)
    bench.send(7, 0, 0, bf16_payload([1.0]))
    header = Header(dtype=arith.DT_BF16, group=7, epoch=0, seq=0, child=1)
    packet = Ingress(header, 1, 2, bf16_payload([2.0]))
    now = bench.step(300)
    found = {tuple(choices.values()): (outcome.reason,
                                       sorted(e.packet.kind for e in engine.outstanding()))
             for choices, outcome, engine in every_order(bench.engine, now, packet)}
    assert found == {
        ("header first",): (0, ["down"]),
        ("expiry first", "release first"): (regs.STALE_CHUNK, ["late", "notify"]),
        ("expiry first", "releasing"): (regs.STALE_CHUNK, ["notify"]),
    }


def test_header_after_the_release_of_its_copy_at_the_quota():
    bench = Bench(SMALL)
    bench.create(8, children=1, window_log2=0, quota=2)
    p = bf16_payload([1.0])
    bench.send(8, 0, 0, p)
    bench.drain()
    # chunk 1 proves receipt of chunk 0, whose release frees the copy of chunk 2
    bench.send(8, 1, 0, p)
    header = Header(dtype=arith.DT_BF16, group=8, epoch=0, seq=2, child=0)
    packet = Ingress(header, 0, len(p), p)
    now = bench.step(4)
    found = {tuple(choices.values()): (outcome.reason, engine.groups[8].used)
             for choices, outcome, engine in every_order(bench.engine, now, packet)}
    # once the release has executed, the used count no longer holds chunk 0
    assert found == {("release first",): (0, 2), ("releasing",): (regs.NO_SLOT, 1)}


def test_ecc_injection_single_and_double():
    bench = Bench()
    bench.create(18, children=2)
    p = bf16_payload([1.0] * 64)
    # single bit in lane 3: corrected on the accumulation read and written back
    bench.engine.arm_inject(1 | (5 << 2) | (3 << 14))
    bench.send(18, 0, 0, p)
    bench.send(18, 0, 1, p)
    (result,) = bench.drain()
    assert bench.engine.counters.bounds("ecc_corrected") == (1, 1)
    assert np.all(bf16_values(result.payload) == 2.0)
    # double bit: the accumulation poisons the chunk
    bench.engine.arm_inject(1 | 2 | (5 << 2) | (9 << 8) | (3 << 14))
    bench.send(18, 1, 0, p)
    bench.send(18, 1, 1, p)
    (notice,) = bench.drain()
    assert notice.header.status == regs.NT_POISON
    assert bench.engine.counters.bounds("ecc_uncorrectable") == (1, 1)
    assert bench.engine.counters.bounds(("group", 18, "errors")) == (3, 3)
    codes = [e[0] for e in bench.engine.events]
    assert codes == [regs.EV_ECC_CORRECTED, regs.EV_ECC_UNCORRECTABLE, regs.EV_POISON_ABORT]
    # a lane past LANES corrupts nothing but uses the arm
    bench.engine.arm_inject(1 | (70 << 14))
    bench.send(18, 2, 0, p)
    assert bench.engine.inject is None


def test_headers_behind_a_poisoned_accumulation_allow_either_order():
    bench = Bench()
    bench.create(19, children=4)
    p = bf16_payload([1.0] * 64)
    bench.engine.arm_inject(1 | 2 | (5 << 2) | (9 << 8) | (3 << 14))
    bench.send(19, 0, 0, p)
    bench.send(19, 0, 1, p)
    # decided before or after the poison op of child 1
    second = bench.send(19, 0, 2, p, gap=4)
    third = bench.send(19, 0, 2, p, gap=4, port=0x44)
    last = bench.send(19, 0, 3, p, gap=4, port=0x45)
    assert second.alternatives == {0, regs.STALE_CHUNK}
    assert third.alternatives == {regs.DUPLICATE, regs.STALE_CHUNK}
    assert last.alternatives == {0, regs.STALE_CHUNK}
    (notice,) = bench.drain()
    assert notice.header.status == regs.NT_POISON and notice.mcast
    late = [e.packet for e in bench.engine.expected if e.packet.kind == "late"]
    assert sorted(p.dest for p in late) == [2, 0x44, 0x45]
    assert all(e.optional for e in bench.engine.expected)
    engine = bench.engine
    assert engine.counters.bounds("ecc_uncorrectable") == (1, 3)
    assert engine.counters.bounds(("group", 19, "packets")) == (2, 4)
    assert engine.counters.bounds(("drop", regs.STALE_CHUNK)) == (0, 3)
    assert engine.counters.bounds(("drop", regs.DUPLICATE)) == (0, 1)
    # long after, the released copy answers with its mark
    late = bench.send(19, 0, 1, p, gap=400, port=0x46)
    assert late.reason == regs.STALE_CHUNK and not late.alternatives
    (notice,) = bench.drain()
    assert (notice.dest, notice.header.status) == (0x46, regs.NT_POISON)


@pytest.mark.parametrize("beats, poisoned", [(1, 7), (3, 5), (11, 1)])
def test_headers_behind_a_framing_abort_allow_either_order(beats, poisoned):
    bench = Bench()
    bench.create(20, children=3)
    fp32 = arith.DT_FP32
    p = np.ones(256, dtype=np.float32).tobytes()
    bench.send(20, 0, 0, p, dtype=fp32)
    bench.send(20, 0, 1, p, dtype=fp32, beats=beats)
    # decided before the abort, child 2 reads every word of the rows left poisoned
    behind = bench.send(20, 0, 2, p, dtype=fp32, gap=1, port=0x47)
    assert behind.alternatives == {0, regs.STALE_CHUNK}
    (notice,) = bench.drain()
    assert notice.header.status == regs.NT_FRAMING and notice.mcast
    late = [e for e in bench.engine.expected if e.packet.kind == "late"]
    assert [(e.packet.dest, e.packet.header.status, e.optional) for e in late] == \
        [(0x47, regs.NT_FRAMING, True)]
    words = poisoned * bench.engine.config.lanes
    counts = bench.engine.counters
    assert counts.bounds("ecc_uncorrectable") == (0, words)
    assert counts.bounds(("group", 20, "errors")) == (1, 1 + words)
    assert counts.bounds("framing") == (1, 1)
    # long after, the released copy answers with its mark
    later = bench.send(20, 0, 2, p, dtype=fp32, gap=400, port=0x48)
    assert later.reason == regs.STALE_CHUNK and not later.alternatives
    (notice,) = bench.drain()
    assert (notice.dest, notice.header.status) == (0x48, regs.NT_FRAMING)


def test_resend_interval_edges():
    bench = Bench()
    bench.create(19, children=1, is_root=0, parent_port=4, window_log2=0, resend_interval=8)
    p = bf16_payload([1.0])
    bench.send(19, 0, 0, p)
    bench.drain()
    bench.step(6 * 256)
    bench.send(19, 0, 0, p, retransmit=1)
    assert bench.drain() == []
    bench.step(256)
    with pytest.raises(Ambiguous):
        bench.send(19, 0, 0, p, retransmit=1)
    bench.step(256)
    bench.send(19, 0, 0, p, retransmit=1)
    (resend,) = bench.drain()
    assert resend.kind == "resend" and resend.dest == 4


def test_retransmission_next_to_the_result_allows_either_outcome():
    bench = Bench()
    bench.create(20, children=2, window_log2=0)
    p = bf16_payload([1.0])
    bench.send(20, 0, 0, p)
    bench.send(20, 0, 1, p)
    # decided in COMPLETING, but the result leaves 10 cycles later
    assert bench.send(20, 0, 1, p, port=9, retransmit=1).reason == regs.DUPLICATE
    (result,) = [e.packet for e in bench.engine.outstanding()]
    bench.engine.egress(bench.step(10), result)
    assert bench.engine.outstanding() == []
    assert len(bench.engine.expected) == 1 and bench.engine.expected[0].optional
    assert bench.engine.counters.bounds(("drop", regs.DUPLICATE)) == (0, 1)
    assert bench.engine.counters.bounds(("drop", regs.RETRANSMIT_ANSWERED)) == (0, 1)


# ----------------------------------------------------------------------------
# Chunk identity
# ----------------------------------------------------------------------------

def run_chunks(bench, group, first, last, children=2):
    """Chunks first to last-1 complete and are proved received, one at a time."""
    p = bf16_payload([1.0])
    for seq in range(first, last):
        for child in range(children):
            assert bench.send(group, seq, child, p).reason == 0
        bench.drain()


@pytest.mark.parametrize("window_log2", [0, 1])
def test_sixteen_laps_late_at_accumulating_copy_is_stale(window_log2):
    window = 1 << window_log2
    bench = Bench(SMALL)
    bench.create(4, children=2, window_log2=window_log2, quota=2 * window)
    run_chunks(bench, 4, 0, 32 * window)
    current = 32 * window
    old = current - 32 * window
    real = bf16_payload([2.0])
    assert bench.send(4, current, 0, bf16_payload([1.0])).reason == 0
    # the same lap of the same copy, 32W chunks older
    assert bench.send(4, old, 1, bf16_payload([100.0]), port=51).reason == regs.STALE_CHUNK
    assert bench.send(4, current, 1, real).completed
    late, result = sorted(bench.drain(), key=lambda p: p.header.result)
    assert (late.header.status, late.header.seq, late.dest, late.mcast) == \
        (regs.NT_STALE, old, 51, 0)
    assert np.all(bf16_values(result.payload) == 3.0)


def test_sixteen_and_twentythree_laps_late_at_released_copy():
    bench = Bench(SMALL)
    bench.create(5, children=2, window_log2=0, quota=2)
    run_chunks(bench, 5, 0, 47)
    # chunk 45 is released, chunk 46 held; chunk 47 goes to the released copy
    bench.step(200)
    for lag in (32, 46):
        outcome = bench.send(5, 47 - lag, 0, bf16_payload([9.0]), port=60 + lag)
        assert outcome.reason == regs.STALE_CHUNK
    notices = bench.drain()
    assert [(n.header.seq, n.header.status, n.dest) for n in notices] == \
        [(15, regs.NT_STALE, 92), (1, regs.NT_STALE, 106)]
    assert bench.engine.groups[5].used == 1
    assert bench.send(5, 47, 0, bf16_payload([1.0])).reason == 0
    assert bench.send(5, 47, 1, bf16_payload([1.0])).completed


def test_result_for_another_chunk_of_the_lap_is_unexpected():
    bench = Bench(SMALL)
    bench.create(6, children=1, is_root=0, parent_port=9, window_log2=0, quota=2,
                 resend_interval=0)
    p = bf16_payload([1.0])
    for seq in range(34):
        assert bench.send(6, seq, 0, p).completed
        bench.drain()
        assert bench.send(6, seq, 0, p, port=9, result=1).reason == 0
        bench.drain()
    assert bench.send(6, 34, 0, p).completed
    bench.drain()
    # chunk 34 waits for its parent; a result for chunk 2 names the same lap and copy
    assert bench.send(6, 2, 0, p, port=9, result=1).reason == regs.RESULT_UNEXPECTED
    assert bench.send(6, 34, 0, p, port=9, result=1).reason == 0


def test_receipt_needs_the_exact_sequence():
    bench = Bench(SMALL)
    bench.create(7, children=2, window_log2=1, quota=4)
    p = bf16_payload([1.0])
    bench.send(7, 0, 0, p)
    bench.send(7, 0, 1, p)
    bench.drain()
    held = bench.engine.groups[7].map[0][0].slot
    # chunk 66 follows chunk 64, which has the lap of chunk 0
    assert bench.send(7, 66, 0, p).reason == 0
    assert held.bitmap == 0b11
    # chunk 2 is stale now but still proves receipt of chunk 0
    assert bench.send(7, 2, 1, p, port=40).reason == regs.STALE_CHUNK
    assert held.bitmap == 0b01
    (late,) = bench.drain()
    assert (late.header.status, late.dest) == (regs.NT_STALE, 40)


def test_newest_chunk_cleared_by_flip():
    bench = Bench(SMALL)
    bench.create(8, children=1, window_log2=0, quota=2, acc_timeout=0)
    run_chunks(bench, 8, 100, 110, children=1)
    assert bench.engine.groups[8].newest == {0: 109}
    bench.send(8, 110, 0, bf16_payload([1.0]))
    bench.drain()
    modify = bench.command(regs.CMD_MODIFY, 8, epoch=1, children=1, window_log2=0, quota=2)
    bench.step(100)
    bench.send(8, 111, 0, bf16_payload([1.0]))
    bench.settle(modify)
    assert bench.engine.groups[8].newest == {}
    # any chunk opens the new epoch, including one far below the old newest chunk
    assert bench.send(8, 3, 0, bf16_payload([1.0]), epoch=1).completed
    bench.drain()


def test_age_window_is_kept_per_position():
    bench = Bench(SMALL)
    bench.create(13, children=2, window_log2=1, quota=4, acc_timeout=0)
    p = bf16_payload([1.0])
    assert bench.send(13, 0, 0, p).reason == 0
    # position 1 runs three chunks ahead while chunk 0 waits for child 1
    for seq in (1, 3, 5):
        for child in range(2):
            assert bench.send(13, seq, child, p).reason == 0
        bench.drain()
    assert bench.engine.groups[13].newest == {0: 0, 1: 5}
    assert bench.send(13, 0, 1, p, retransmit=1).completed
    # position 1 itself is stale two steps back
    assert bench.send(13, 1, 0, p, port=70).reason == regs.STALE_CHUNK
    assert [(n.header.seq, n.header.status) for n in bench.drain() if n.header.notify] == \
        [(1, regs.NT_STALE)]


def test_resend_discarded_once_parent_result_taken():
    bench = Bench(SMALL)
    bench.create(9, children=2, is_root=0, parent_port=9, up_child=3, window_log2=0,
                 resend_interval=0)
    p = bf16_payload([2.0] * 8)
    bench.send(9, 0, 0, p)
    bench.send(9, 0, 1, p)
    (up,) = bench.drain()
    bench.step(200)
    assert bench.send(9, 0, 1, p, retransmit=1).reason == regs.RETRANSMIT_ANSWERED
    resend = bench.engine.outstanding()[0]
    assert resend.packet.kind == "resend"
    down = bf16_payload([7.0] * 8)
    assert bench.send(9, 0, 0, down, port=9, result=1).reason == 0
    assert resend.optional
    (result,) = bench.drain()
    assert result.payload == down and result.header.result == 1
    # a re-send read before the result still carries the partial alone
    assert bench.engine._match(resend.packet) is resend


def expired_chunk(group):
    """Chunk 0 of a two-child group times out; its TIMEOUT notification waits."""
    bench = Bench(SMALL)
    bench.create(group, children=2, window_log2=0, quota=2, acc_timeout=1)
    p = bf16_payload([1.0])
    bench.send(group, 0, 0, p)
    bench.step(256 + 64 + 64 + 32 + 100)
    bench.engine.advance(bench.now)
    return bench, p


def test_notification_queue_keeps_32_and_records_the_rest():
    bench, p = expired_chunk(10)
    # 40 late notifications follow the TIMEOUT one
    for index in range(40):
        assert bench.send(10, 0, 1, p, port=100 + index, gap=4).reason == regs.STALE_CHUNK
    assert bench.engine.counters.bounds("notify_drops") == (9, 9)
    assert bench.engine.notify_records == [(10, 0, 0, 100 + i) for i in range(31, 40)]
    dropped = [e for e in bench.engine.events if e[0] == regs.EV_NOTIFY_DROPPED]
    assert dropped == [(regs.EV_NOTIFY_DROPPED, 10, 0)] * 9
    bench.step(500)
    out = bench.drain()
    assert len(out) == 32
    assert [n.dest for n in out[1:]] == [100 + i for i in range(31)]
    assert bench.engine.counters.bounds("notify_drops") == (9, 9)


def test_notification_drop_next_to_a_departure_is_uncertain():
    bench, p = expired_chunk(11)
    for index in range(32):
        bench.send(11, 0, 1, p, port=100 + index, gap=4)
    first = bench.engine.outstanding()[0]
    bench.engine.egress(bench.step(10), first.packet)
    assert bench.engine.counters.bounds("notify_drops") == (0, 1)
    assert bench.engine.notify_records == []


def expiries_into_a_held_queue(gap):
    """Forty chunks of two groups time out with egress held, `gap` cycles apart."""
    bench = Bench(SMALL)
    for group in (11, 12):
        bench.create(group, children=2, window_log2=4, quota=20, acc_timeout=1)
    p = bf16_payload([1.0])
    for group in (11, 12):
        for seq in range(20):
            bench.send(group, seq, 0, p, gap=gap)
    bench.step(2000)
    bench.engine.advance(bench.now)
    notices = [e for e in bench.engine.expected if e.packet.kind == "notify"]
    assert len(notices) == 40
    return bench, notices


def test_expiries_in_overlapping_windows_keep_any_32():
    bench, notices = expiries_into_a_held_queue(gap=4)
    # every deadline window overlaps the others, so the engine may request them in any
    # order and keep any 32 of them
    assert [e for e in notices if not e.optional] == []
    low, high = bench.engine.counters.bounds("notify_drops")
    assert low == 0 and high >= 8


def test_expiries_in_separate_windows_keep_the_first_32():
    bench, notices = expiries_into_a_held_queue(gap=600)
    kept = [(e.packet.header.group, e.packet.header.seq) for e in notices if not e.optional]
    assert kept == [(11, seq) for seq in range(20)] + [(12, seq) for seq in range(12)]
    assert bench.engine.counters.bounds("notify_drops")[1] == 8


def test_command_burst_to_one_group_completes_in_order():
    bench = Bench(SMALL)
    bench.create(12, children=2)
    burst = [bench.command(regs.CMD_SET_QUOTA, 12, quota=2 + i) for i in range(5)]
    burst.append(bench.command(regs.CMD_CREATE, 12, children=2))
    assert [p.status for p in burst] == [regs.ST_OK] * 5 + [regs.ST_BAD_STATE]
    for pending in burst:
        bench.settle(pending)
    assert bench.engine.groups[12].quota == 6


# ----------------------------------------------------------------------------
# Event queue
# ----------------------------------------------------------------------------

def spaced_log(certain, start=0, spacing=1000, width=300):
    return [EventRecord((regs.EV_FRAMING, 1, seq), flag, start + seq * spacing,
                        start + seq * spacing + width)
            for seq, flag in enumerate(certain)]


def test_event_queue_keeps_the_first_32_records():
    log = spaced_log([True] * 40)
    records = [e.record for e in log]
    assert event_queue_problems(log, records[:32]) == []
    assert event_queue_problems(log, records[1:33])
    assert event_queue_problems(log, records[:31])
    assert event_queue_problems(log, records[:31] + [records[31]] * 2)


def test_event_queue_boundary_inside_one_window():
    log = spaced_log([True] * 40)
    log[32].first = log[31].first
    records = [e.record for e in log]
    assert event_queue_problems(log, records[:32]) == []
    assert event_queue_problems(log, records[:31] + [records[32]]) == []
    assert event_queue_problems(log, records[:30] + records[32:34])


def test_event_queue_with_possible_records():
    # possible records at even places, so the queue keeps 20 to 32 records
    log = spaced_log([seq % 2 == 1 for seq in range(40)])
    certain = [e.record for e in log if e.certain]
    every = [e.record for e in log]
    assert event_queue_problems(log, certain) == []
    assert event_queue_problems(log, every[:32]) == []
    assert event_queue_problems(log, every[:33])
    assert event_queue_problems(log, certain[:19])

    # a certain record at place 31 or earlier is kept whatever the possible ones did
    assert event_queue_problems(log, [r for r in every[:33] if r != every[29]])
    assert event_queue_problems(log, every[:31] + [every[33]])


def test_framing_aborts_fill_the_event_queue():
    bench = Bench(SMALL)
    bench.create(2, children=2, window_log2=0, quota=1, acc_timeout=0)
    for seq in range(40):
        bench.send(2, seq, 0, bytes(256), dtype=arith.DT_INT32, beats=1, gap=1000)
    log = bench.engine.event_log
    framing = [e.record for e in log if e.record[0] == regs.EV_FRAMING]
    dropped = [e.record for e in log if e.record[0] == regs.EV_NOTIFY_DROPPED]
    assert len(framing) == 40 and len(dropped) == 8
    assert event_queue_problems(log, framing[:32]) == []
    assert event_queue_problems(log, framing[:31] + dropped[:1])
    assert event_queue_problems(log, framing[1:33])


# ----------------------------------------------------------------------------
# FP8
# ----------------------------------------------------------------------------

E4M3, E5M2 = arith.DT_FP8_E4M3, arith.DT_FP8_E5M2
FP8_NUMPY = {E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2}


def fp8_payload(dtype, values):
    return np.array(values, dtype=np.float32).astype(FP8_NUMPY[dtype]).tobytes()


@pytest.mark.parametrize("dtype", [E4M3, E5M2], ids=["e4m3", "e5m2"])
def test_fp8_length_rule(dtype):
    bench = Bench()
    bench.create(5, children=2, quota=16, window_log2=3)
    for seq, length in enumerate((1, 2, 63, 64, 65, 129, 511, 512)):
        payload = bytes([0x38]) * length
        assert bench.send(5, seq, 0, payload, dtype=dtype).reason == 0, length
    for length in (0, 513, 514, 640, 1024):
        payload = bytes([0x38]) * length
        assert bench.send(5, 0, 1, payload, dtype=dtype).reason == regs.BAD_LENGTH, length
    assert bench.engine.counters.bounds(("drop", regs.BAD_LENGTH)) == (5, 5)
    # a 16-bit type keeps its 1,024-byte limit
    assert bench.send(5, 9, 0, bf16_payload([1.0] * 512)).reason == 0


def test_fp8_dtype_codes_above_five_are_bad():
    bench = Bench()
    bench.create(5, children=2)
    for dtype in (6, 7, 8, 15):
        assert bench.send(5, 0, 0, bytes(4), dtype=dtype).reason == regs.BAD_DTYPE, dtype
    assert bench.engine.counters.bounds(("drop", regs.BAD_DTYPE)) == (4, 4)
    for dtype in (E4M3, E5M2):
        assert bench.send(5, dtype, 0, bytes(4), dtype=dtype).reason == 0


def test_fp8_mismatch_against_the_first_type():
    bench = Bench()
    bench.create(4, children=2)
    first = fp8_payload(E4M3, [1.0] * 128)
    assert bench.send(4, 0, 0, first, dtype=E4M3).reason == 0
    assert bench.send(4, 0, 1, fp8_payload(E5M2, [1.0] * 128), dtype=E5M2).reason == \
        regs.MISMATCH
    # same bytes as a 16-bit type, and FP8 with another length
    assert bench.send(4, 0, 1, first, dtype=arith.DT_BF16).reason == regs.MISMATCH
    assert bench.send(4, 0, 1, first[:64], dtype=E4M3).reason == regs.MISMATCH
    assert bench.send(4, 0, 1, first, dtype=E4M3, opcode=arith.OP_MAX).reason == regs.MISMATCH
    assert bench.engine.counters.bounds(("drop", regs.MISMATCH)) == (4, 4)
    assert bench.send(4, 0, 1, fp8_payload(E4M3, [2.0] * 128), dtype=E4M3).reason == 0
    (result,) = bench.drain()
    assert result.length == 128 and result.header.dtype == E4M3
    assert result.payload == fp8_payload(E4M3, [3.0] * 128)
    # and an E5M2 chunk rejects E4M3
    bench.create(6, children=2)
    assert bench.send(6, 0, 0, fp8_payload(E5M2, [1.0] * 8), dtype=E5M2).reason == 0
    assert bench.send(6, 0, 1, fp8_payload(E4M3, [1.0] * 8), dtype=E4M3).reason == \
        regs.MISMATCH


@pytest.mark.parametrize("stream_bits", [1024, 512])
def test_fp8_rows_and_beats(stream_bits):
    config = Config(slots=64, groups=16, max_children=4, stream_bits=stream_bits)
    engine = Engine(config)
    lanes = stream_bits // 16
    beat = stream_bits // 8
    for length in (1, lanes - 1, lanes, lanes + 1, beat, beat + 1, 3 * lanes, 511, 512):
        packet = Ingress(Header(dtype=E5M2), 0, length, bytes(length))
        assert engine.rows(packet) == -(-length // lanes) == packet.declared_rows(beat)
        assert engine.beats(packet) == -(-length // beat) == packet.declared_beats(beat)
        rows = split_rows(E5M2, packet.payload, beat)
        assert len(rows) == engine.rows(packet)
        assert b"".join(rows) == packet.payload
    packet = Ingress(Header(dtype=E4M3), 0, 512, bytes(512))
    assert (engine.rows(packet), engine.beats(packet)) == (8, 4) if stream_bits == 1024 \
        else (16, 8)
    # 16-bit and 32-bit types have one row per beat
    for dtype in (arith.DT_BF16, arith.DT_FP32):
        packet = Ingress(Header(dtype=dtype), 0, 1024, bytes(1024))
        assert engine.rows(packet) == engine.beats(packet) == 1024 // beat
    assert beat_rows(E4M3, 3) == (6, 7)
    assert beat_rows(arith.DT_BF16, 3) == (3,)
    # element e of an FP8 payload sits in row e / LANES, lane e mod LANES
    payload = bytes(i & 0xFF for i in range(512))
    rows = split_rows(E4M3, payload, beat)
    for element in (0, lanes - 1, lanes, 2 * lanes + 5, 511):
        assert rows[element // lanes][element % lanes] == payload[element]
    # payload beat k carries rows 2k (low half) and 2k + 1 (high half)
    beats = Ingress(Header(dtype=E4M3), 0, 512, payload).beat_list(beat)[1:]
    for k, data in enumerate(beats):
        low, high = beat_rows(E4M3, k)
        assert data[:lanes] == rows[low] and data[lanes:] == rows[high]


@pytest.mark.parametrize("dtype, declared, sent", [(E5M2, 512, 1), (E4M3, 320, 1),
                                                   (E4M3, 100, 0)])
def test_fp8_early_end_is_a_framing_abort(dtype, declared, sent):
    bench = Bench(SMALL)
    bench.create(2, children=2)
    payload = fp8_payload(dtype, [1.0] * declared)
    assert bench.send(2, 0, 0, payload, dtype=dtype).reason == 0
    assert bench.send(2, 0, 1, payload, dtype=dtype, beats=sent).reason == 0
    (notice,) = bench.drain()
    assert notice.header.status == regs.NT_FRAMING and notice.header.dtype == dtype
    assert bench.engine.counters.bounds("framing") == (1, 1)
    # the next chunk of another type completes
    bf16 = bf16_payload([1.0] * 64)
    assert bench.send(2, 1, 0, bf16).reason == 0
    assert bench.send(2, 1, 1, bf16).reason == 0
    (result,) = bench.drain()
    assert result.payload == bf16_payload([2.0] * 64)


def test_fp8_root_sum_overflow_and_canonical_nan():
    bench = Bench()
    bench.create(3, children=2)
    # 448 + 448, -448 - 448, -inf input as NaN, 448 - 448, two smallest subnormals
    first = bytes([0x7E, 0xFE, 0xFF, 0x7E, 0x01] * 4)
    second = bytes([0x7E, 0xFE, 0x38, 0xFE, 0x01] * 4)
    bench.send(3, 0, 1, first, dtype=E4M3)
    bench.send(3, 0, 0, second, dtype=E4M3)
    (result,) = bench.drain()
    assert result.payload == bytes([0x7F, 0x7F, 0x7F, 0x00, 0x02] * 4)
    # E5M2 keeps the sign of an overflow as an infinity
    first = bytes([0x7B, 0xFB, 0x7C, 0x7A, 0x7D])
    second = bytes([0x7B, 0xFB, 0xFC, 0x3C, 0x3C])
    bench.send(3, 1, 0, first, dtype=E5M2)
    bench.send(3, 1, 1, second, dtype=E5M2)
    (result,) = bench.drain()
    assert result.payload == bytes([0x7C, 0xFC, 0x7E, 0x7A, 0x7E])


def test_fp8_inner_node_sends_the_root_bytes_down():
    bench = Bench()
    bench.create(10, children=2, is_root=0, parent_port=9, up_child=5, window_log2=0,
                 resend_interval=4)
    # a sum below -464 overflows in the partial
    p = fp8_payload(E4M3, [-320.0, 1.5, 0.0625, 448.0])
    bench.send(10, 0, 0, p, dtype=E4M3)
    bench.send(10, 0, 1, p, dtype=E4M3)
    (up,) = bench.drain()
    assert up.header.dtype == E4M3 and up.length == 4
    assert up.payload == bytes([0x7F, 0x44, 0x20, 0x7F])     # NaN, 3.0, 0.125, NaN
    bench.step(2000)
    bench.send(10, 0, 1, p, dtype=E4M3, retransmit=1)
    (resend,) = bench.drain()
    assert resend.header.retransmit == 1 and resend.payload == up.payload
    # a parent result with an E4M3 NaN of either sign goes down as 0x7F
    down = bytes([0xFF, 0x40, 0x80, 0x01])
    assert bench.send(10, 0, 0, down, dtype=E4M3, port=9, result=1).reason == 0
    (result,) = bench.drain()
    assert result.header.result == 1 and result.payload == bytes([0x7F, 0x40, 0x80, 0x01])
    # a copy for a child that missed it is narrowed from the slot the same way
    assert bench.send(10, 0, 1, p, dtype=E4M3, port=44, retransmit=1).reason == \
        regs.RETRANSMIT_ANSWERED
    (copy,) = bench.drain()
    assert (copy.dest, copy.header.child) == (44, 1) and copy.payload == result.payload


def test_fp8_special_payloads_from_the_generator():
    from tb.traffic import fp8_codes, make_payload
    rng = np.random.default_rng(4)
    for dtype in (E4M3, E5M2):
        codes = fp8_codes(rng, dtype, 4096, special=0.5)
        kinds = {"nan": 0, "inf": 0, "subnormal": 0, "zero": 0, "largest": 0}
        for code in codes.tolist():
            magnitude = code & 0x7F
            if arith.is_nan8(code, dtype):
                kinds["nan"] += 1
            elif arith.is_inf8(code, dtype):
                kinds["inf"] += 1
            elif magnitude == 0:
                kinds["zero"] += code >> 7 | 1
            elif magnitude >> arith.FP8_FORMATS[dtype].mantissa_bits == 0:
                kinds["subnormal"] += 1
            elif magnitude == (0x7E if dtype == E4M3 else 0x7B):
                kinds["largest"] += 1
        assert all(kinds[k] for k in ("nan", "subnormal", "zero", "largest")), kinds
        assert kinds["inf"] > 0 if dtype == E5M2 else kinds["inf"] == 0
        plain = make_payload(rng, dtype, 512)
        assert len(plain) == 512
        assert not any(arith.is_nan8(c, dtype) for c in plain)
        # every generated payload takes the model's checked conversions
        words = arith.reduce_payloads(arith.OP_SUM, dtype,
                                      [codes[:512].tobytes(), codes[512:1024].tobytes(), plain])
        assert len(arith.result_payload(dtype, words)) == 512


def test_fp8_wrong_result_byte_is_named():
    bench = Bench()
    bench.create(3, children=2)
    p = fp8_payload(E5M2, [1.0] * 40)
    bench.send(3, 0, 0, p, dtype=E5M2)
    bench.send(3, 0, 1, p, dtype=E5M2)
    (entry,) = bench.engine.outstanding()
    wrong = bytearray(entry.packet.payload)
    wrong[17] = 0x7E
    seen = Egress(entry.packet.header, entry.packet.mcast, entry.packet.dest,
                  entry.packet.length, bytes(wrong))
    with pytest.raises(ModelError, match="element 17 is 0x7e, model 0x40"):
        bench.engine.egress(bench.step(), seen)


@pytest.mark.parametrize("stream_bits", [1024, 512])
def test_fp8_beat_halves_at_both_widths(stream_bits):
    from tb.traffic import beat_halves, fp8_bytes, fp8_values, join_halves
    beat = stream_bits // 8
    lanes = stream_bits // 16
    for length in (1, lanes, lanes + 3, beat, 300, 512):
        payload = bytes((7 * i + 1) & 0xFF for i in range(length))
        halves = beat_halves(payload, beat)
        assert len(halves) == -(-length // beat)
        rows = split_rows(E4M3, payload, beat)
        for k, (low, high) in enumerate(halves):
            assert len(low) == len(high) == lanes
            first, second = beat_rows(E4M3, k)
            assert low.startswith(rows[first])
            if second < len(rows):
                assert high.startswith(rows[second])
            else:
                assert high == bytes(lanes)
        assert join_halves(halves, length) == payload
    values = [0.5, -3.0, 448.0, -0.0]
    assert list(fp8_values(E4M3, fp8_bytes(E4M3, values))) == values
    assert fp8_bytes(E5M2, [65536.0, -1.0]) == bytes([0x7C, 0xBC])
