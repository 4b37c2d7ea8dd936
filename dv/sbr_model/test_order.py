# ============================================================================
# test_order.py : model of child-order groups on directed cases
# ============================================================================

import itertools
import random

import ml_dtypes
import numpy as np
import pytest

from sbr_model import arith, regs
from sbr_model.config import Config
from sbr_model.engine import Ambiguous
from sbr_model.test_engine import SMALL, Bench, bf16_payload

FP_TYPES = (arith.DT_FP32, arith.DT_BF16, arith.DT_FP16, arith.DT_FP8_E4M3,
            arith.DT_FP8_E5M2)


def order_bench(config=Config(), group=5, **fields):
    bench = Bench(config)
    fields.setdefault("children", 4)
    fields.setdefault("quota", 16)
    bench.create(group, child_order=1, **fields)
    return bench


def parks_low(order):
    """Parks when every replay has run before the next arrival."""
    arrived, cursor, parks = set(), 0, 0
    for child in order:
        parks += child != cursor
        arrived.add(child)
        while cursor in arrived:
            cursor += 1
    return parks


def parks_high(order):
    """Parks when no replay has run yet: only a run of direct folds escapes parking."""
    cursor, parks = 0, 0
    for child in order:
        if child == cursor:
            cursor += 1
        else:
            parks += 1
    return parks


def random_payload(rng, dtype, count):
    if dtype in (arith.DT_FP8_E4M3, arith.DT_FP8_E5M2):
        fmt = ml_dtypes.float8_e4m3fn if dtype == arith.DT_FP8_E4M3 else ml_dtypes.float8_e5m2
        return rng.standard_normal(count).astype(fmt).tobytes()
    fmt = {arith.DT_FP32: np.float32, arith.DT_BF16: ml_dtypes.bfloat16,
           arith.DT_FP16: np.float16}[dtype]
    # spread of exponents so that the order of the adds changes the rounding
    values = rng.standard_normal(count) * np.exp2(rng.integers(-12, 12, count))
    return values.astype(np.float32).astype(fmt).tobytes()


def fold_in_child_order(dtype, payloads):
    """Child-order sum with NumPy FP32 adds, independent of the model's softfloat path."""
    widened = [np.array(arith.widen_all(dtype, arith.unpack(dtype, p)), dtype=np.uint32)
               .view(np.float32) for p in payloads]
    total = widened[0].copy()
    for part in widened[1:]:
        total = (total + part).astype(np.float32)
    return arith.result_payload(dtype, [int(w) for w in total.view(np.uint32)])


def result_of(bench):
    out = bench.drain()
    assert len(out) == 1
    return out[0]


# ----------------------------------------------------------------------------
# Command word and status
# ----------------------------------------------------------------------------

def test_child_order_bit_in_cmd1_and_group_status():
    command = regs.Command(regs.CMD_CREATE, 7, 3, regs.GroupConfig(children=4, child_order=1))
    assert command.words()[1] >> 28 & 1 == 1
    assert regs.Command.from_words(command.words()).config.child_order == 1
    assert regs.Command(regs.CMD_MODIFY, 7).words()[1] >> 28 & 1 == 0

    bench = order_bench(group=7)
    assert bench.engine.group_status(7) & regs.GRP_STATUS_CHILD_ORDER
    # the bit of the copy in force changes only at the flip
    p = bf16_payload([1.0])
    bench.send(7, 0, 0, p)
    modify = bench.command(regs.CMD_MODIFY, 7, epoch=1, children=4, quota=16)
    bench.step(200)
    assert bench.engine.group_status(7) & regs.GRP_STATUS_CHILD_ORDER
    for child in (1, 2, 3):
        bench.send(7, 0, child, p)
    bench.drain()
    # receipts through chunk 2 release chunk 0, so the drain ends
    for child in range(4):
        assert bench.send(7, 2, child, p).reason == regs.DRAINING
    bench.settle(modify)
    assert not bench.engine.group_status(7) & regs.GRP_STATUS_CHILD_ORDER


@pytest.mark.parametrize("opcode", [regs.CMD_RETIRE, regs.CMD_ABORT])
def test_free_group_keeps_its_child_order_bit_and_quota(opcode):
    bench = order_bench(group=7, quota=9)
    bench.create(8, children=4, quota=5)
    for group in (7, 8):
        assert bench.settle(bench.command(opcode, group)) == regs.ST_OK
        bench.step(200)
    ordered, plain = bench.engine.group_status(7), bench.engine.group_status(8)
    assert ordered == regs.GRP_STATUS_CHILD_ORDER | 9 << 16
    assert plain == 5 << 16
    assert bench.engine.groups[7].created and not bench.engine.groups[9].created


# ----------------------------------------------------------------------------
# Fold order
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("dtype", FP_TYPES)
@pytest.mark.parametrize("gap", [20, 1000])
def test_every_arrival_order_gives_the_child_order_bits(dtype, gap):
    rng = np.random.default_rng(dtype)
    payloads = [random_payload(rng, dtype, 64) for _ in range(4)]
    want = fold_in_child_order(dtype, payloads)
    seen = set()
    for order in itertools.permutations(range(4)):
        bench = order_bench()
        for child in order:
            assert bench.send(5, 0, child, payloads[child], dtype=dtype, gap=gap).reason == 0
        packet = result_of(bench)
        assert packet.payload == want, order
        seen.add(packet.payload)
        # close arrivals can meet a cursor that a replay has not moved on yet
        low = parks_low(order)
        high = low if gap > 3 * 128 else parks_high(order)
        assert bench.engine.counters.bounds("parks") == (low, high), order
        assert bench.engine.counters.bounds("replays") == (low, high), order
        assert bench.engine.free_slots() == bench.engine.config.slots - 1
        assert bench.engine.groups[5].used == 1
    assert seen == {want}


def test_arrival_order_changes_a_normal_sum_but_not_a_child_order_one():
    values = [[1.0], [2.0 ** 24], [-(2.0 ** 24)], [1.0]]
    payloads = [np.array(v, dtype=np.float32).tobytes() for v in values]
    results = {}
    for child_order in (0, 1):
        for order in ([0, 1, 2, 3], [1, 2, 3, 0]):
            bench = Bench()
            bench.create(2, children=4, quota=8, child_order=child_order)
            for child in order:
                bench.send(2, 0, child, payloads[child], dtype=arith.DT_FP32)
            results[child_order, tuple(order)] = result_of(bench).payload
    assert results[0, (0, 1, 2, 3)] != results[0, (1, 2, 3, 0)]
    assert results[1, (0, 1, 2, 3)] == results[1, (1, 2, 3, 0)] == results[0, (0, 1, 2, 3)]


@pytest.mark.parametrize("opcode,dtype", [(arith.OP_SUM, arith.DT_INT32),
                                          (arith.OP_MIN, arith.DT_BF16),
                                          (arith.OP_MAX, arith.DT_FP32),
                                          (arith.OP_MIN, arith.DT_INT32)])
def test_int32_sums_and_min_max_accumulate_on_arrival(opcode, dtype):
    rng = np.random.default_rng(4)
    payloads = [random_payload(rng, dtype, 16) if dtype != arith.DT_INT32
                else rng.integers(0, 2 ** 32, 16, dtype=np.uint32).tobytes() for _ in range(4)]
    order = [3, 1, 0, 2]
    bench = order_bench()
    plain = Bench()
    plain.create(5, children=4, quota=16)
    for child in order:
        assert bench.send(5, 0, child, payloads[child], dtype=dtype, opcode=opcode).reason == 0
        plain.send(5, 0, child, payloads[child], dtype=dtype, opcode=opcode)
        assert bench.engine.groups[5].used == 1
    assert result_of(bench).payload == result_of(plain).payload
    assert bench.engine.counters.bounds("parks") == (0, 0)


def test_sixty_four_children_in_reverse_order():
    rng = np.random.default_rng(64)
    payloads = [random_payload(rng, arith.DT_BF16, 512) for _ in range(64)]
    bench = order_bench(children=64, quota=64)
    for child in reversed(range(64)):
        assert bench.send(5, 0, child, payloads[child]).reason == 0
        assert bench.engine.groups[5].used == (65 - child if child else 1)
    assert result_of(bench).payload == fold_in_child_order(arith.DT_BF16, payloads)
    assert bench.engine.counters.bounds("parks") == (63, 63)
    assert bench.engine.counters.bounds("replays") == (63, 63)


def test_inner_node_sends_the_child_order_partial_up():
    rng = np.random.default_rng(9)
    payloads = [random_payload(rng, arith.DT_FP16, 32) for _ in range(3)]
    bench = order_bench(children=3, is_root=0, parent_port=40, up_child=2)
    for child in (2, 0, 1):
        bench.send(5, 0, child, payloads[child], dtype=arith.DT_FP16)
    packet = result_of(bench)
    assert packet.kind == "up" and packet.dest == 40 and packet.header.child == 2
    assert packet.payload == fold_in_child_order(arith.DT_FP16, payloads)


# ----------------------------------------------------------------------------
# Slots for parking
# ----------------------------------------------------------------------------

def test_parks_count_against_the_quota():
    p = bf16_payload([1.0])
    bench = order_bench(quota=3)
    assert bench.send(5, 0, 3, p).reason == 0          # chunk slot and parking slot
    assert bench.engine.groups[5].used == 2
    assert bench.send(5, 0, 2, p).reason == 0
    assert bench.engine.groups[5].used == 3
    assert bench.send(5, 0, 1, p).reason == regs.NO_SLOT
    assert bench.engine.counters.bounds(("drop", regs.NO_SLOT)) == (1, 1)
    # child 0 folds, child 1 is still missing so nothing replays
    assert bench.send(5, 0, 0, p).reason == 0
    assert bench.engine.counters.bounds("replays") == (0, 0)
    bench.step(300)
    outcome = bench.send(5, 0, 1, p, retransmit=1)
    assert outcome.reason == 0 and outcome.completed
    assert bench.engine.groups[5].used == 1
    assert bench.engine.counters.bounds("parks") == (2, 2)
    assert bench.engine.counters.bounds("replays") == (2, 2)
    assert bench.engine.counters.bounds(("group", 5, "drops")) == (1, 1)
    (packet,) = bench.drain()
    assert packet.payload == bf16_payload([4.0])


def test_opening_park_needs_two_slots():
    p = bf16_payload([1.0])
    bench = order_bench(quota=1)
    assert bench.send(5, 0, 3, p).reason == regs.NO_SLOT
    assert bench.engine.groups[5].used == 0
    assert bench.send(5, 0, 0, p).reason == 0
    assert bench.send(5, 0, 2, p).reason == regs.NO_SLOT
    assert bench.send(5, 0, 1, p).reason == 0


def test_opening_park_with_one_slot_left_in_the_pool():
    p = bf16_payload([1.0])
    bench = Bench(SMALL)
    bench.create(0, children=2, window_log2=4, quota=63)
    for seq in range(31):
        assert bench.send(0, seq, 0, p).reason == 0
    bench.create(1, children=2, window_log2=4, quota=63)
    for seq in range(32):
        assert bench.send(1, seq, 0, p).reason == 0
    bench.create(2, children=4, quota=8, child_order=1)
    assert bench.engine.free_slots() == 1
    assert bench.send(2, 0, 3, p).reason == regs.NO_SLOT
    assert bench.engine.free_slots() == 1
    # child 0 opens with the last slot, and the pool is then empty for a park
    assert bench.send(2, 0, 0, p).reason == 0
    assert bench.send(2, 0, 2, p).reason == regs.NO_SLOT
    # an abort elsewhere returns slots to the pool
    bench.settle(bench.command(regs.CMD_ABORT, 1))
    bench.step(300)
    assert bench.send(2, 0, 2, p).reason == 0
    assert bench.send(2, 0, 1, p).reason == 0
    assert bench.send(2, 0, 3, p).completed


def test_park_in_a_draining_group_goes_on():
    p = bf16_payload([1.0])
    bench = order_bench(window_log2=1)
    assert bench.send(5, 0, 2, p).reason == 0
    retire = bench.command(regs.CMD_RETIRE, 5)
    bench.step(200)
    assert bench.send(5, 0, 1, p).reason == 0
    assert bench.send(5, 1, 1, p).reason == regs.DRAINING
    assert bench.send(5, 1, 0, p).reason == regs.DRAINING
    bench.send(5, 0, 3, p)
    assert bench.send(5, 0, 0, p).completed
    bench.drain()
    for child in range(4):
        bench.send(5, 2, child, p)
    bench.settle(retire)
    assert bench.engine.groups[5].state == "FREE"
    assert bench.engine.free_slots() == bench.engine.config.slots


# ----------------------------------------------------------------------------
# Duplicates, mismatches and late copies
# ----------------------------------------------------------------------------

def test_duplicates_of_folded_and_parked_children_and_mismatch():
    p = bf16_payload([1.0, 2.0])
    bench = order_bench()
    bench.send(5, 0, 0, p)
    bench.send(5, 0, 2, p)
    assert bench.send(5, 0, 0, p).reason == regs.DUPLICATE
    assert bench.send(5, 0, 2, p, retransmit=1).reason == regs.DUPLICATE
    assert bench.send(5, 0, 3, bf16_payload([1.0])).reason == regs.MISMATCH
    assert bench.send(5, 0, 3, p, dtype=arith.DT_FP16).reason == regs.MISMATCH
    assert bench.send(5, 0, 3, p, opcode=arith.OP_MAX).reason == regs.MISMATCH
    assert bench.engine.groups[5].used == 2
    assert bench.send(5, 0, 1, p).reason == 0
    assert bench.send(5, 0, 3, p).completed
    (packet,) = bench.drain()
    assert packet.payload == bf16_payload([4.0, 8.0])
    counts = bench.engine.counters
    assert counts.bounds(("drop", regs.DUPLICATE)) == (2, 2)
    assert counts.bounds(("drop", regs.MISMATCH)) == (3, 3)
    # child 3 comes 20 cycles after the replay of child 2 was asked for
    assert counts.bounds("parks") == (1, 2) and counts.bounds("replays") == (1, 2)
    # retransmission after completion gets a copy while the chunk is held
    assert bench.send(5, 0, 1, p, port=21, retransmit=1).reason == regs.RETRANSMIT_ANSWERED
    (copy,) = bench.drain()
    assert (copy.kind, copy.dest, copy.payload) == ("copy", 21, packet.payload)


# ----------------------------------------------------------------------------
# Releases with parked slots
# ----------------------------------------------------------------------------

def parked_chunks(bench, group, chunks, children=(3, 2, 1)):
    p = bf16_payload([1.0] * 32)
    for seq in range(chunks):
        for child in children:
            assert bench.send(group, seq, child, p).reason == 0


def test_abort_releases_chunks_with_parked_slots():
    bench = order_bench(window_log2=1, quota=16)
    parked_chunks(bench, 5, 2)
    assert bench.engine.groups[5].used == 8
    assert bench.engine.free_slots() == bench.engine.config.slots - 8
    abort = bench.command(regs.CMD_ABORT, 5)
    assert bench.engine.groups[5].used == 0
    bench.settle(abort)
    assert bench.engine.free_slots() == bench.engine.config.slots
    assert bench.engine.counters.bounds("replays") == (0, 0)


def test_expiry_releases_parked_slots():
    bench = order_bench(acc_timeout=4)
    parked_chunks(bench, 5, 1)
    bench.step(4 * 256 + 256 + 1024 + 200)
    bench.engine.advance(bench.now)
    (notice,) = bench.drain()
    assert notice.header.status == regs.NT_TIMEOUT
    assert bench.engine.groups[5].used == 0
    assert bench.engine.free_slots() == bench.engine.config.slots


def test_abort_right_after_the_fold_leaves_the_replays_uncertain():
    bench = order_bench(window_log2=1)
    parked_chunks(bench, 5, 1)
    bench.send(5, 0, 0, bf16_payload([1.0] * 32))
    bench.command(regs.CMD_ABORT, 5)
    assert bench.engine.counters.bounds("replays") == (0, 3)
    assert bench.engine.free_slots() == bench.engine.config.slots
    # with time to run, every replay is certain
    bench = order_bench(window_log2=1)
    parked_chunks(bench, 5, 1)
    bench.send(5, 0, 0, bf16_payload([1.0] * 32))
    bench.step(1000)
    bench.command(regs.CMD_ABORT, 5)
    assert bench.engine.counters.bounds("replays") == (3, 3)
    assert bench.engine.free_slots() == bench.engine.config.slots


def test_park_right_after_replays_is_ambiguous_at_the_quota():
    p = bf16_payload([1.0])
    bench = order_bench(window_log2=1, quota=4)
    for child in (3, 2, 1, 0):
        bench.send(5, 0, child, p, gap=4)
    # the three parking slots are released by replays that may not have run yet
    with pytest.raises(Ambiguous):
        bench.send(5, 1, 3, p, gap=4)


# ----------------------------------------------------------------------------
# Errors in parked rows
# ----------------------------------------------------------------------------

def test_corrected_error_in_a_parked_row_counts_on_its_replay():
    p = bf16_payload([1.0] * 64)
    bench = order_bench(children=2)
    bench.engine.arm_inject(1 | (5 << 2) | (3 << 14))
    bench.send(5, 0, 1, p)
    assert bench.engine.counters.bounds("ecc_corrected") == (0, 0)
    bench.send(5, 0, 0, p)
    (packet,) = bench.drain()
    assert packet.payload == bf16_payload([2.0] * 64)
    assert bench.engine.counters.bounds("ecc_corrected") == (1, 1)
    assert bench.engine.events == [(regs.EV_ECC_CORRECTED, 5, 0)]


def test_uncorrectable_error_in_a_parked_row_poisons_the_chunk():
    p = bf16_payload([1.0] * 64)
    bench = order_bench()
    bench.send(5, 0, 2, p)
    bench.engine.arm_inject(1 | 2 | (5 << 2) | (9 << 8) | (3 << 14))
    bench.send(5, 0, 1, p)
    bench.send(5, 0, 3, p)
    bench.send(5, 0, 0, p)
    (notice,) = bench.drain()
    assert notice.header.notify and notice.header.status == regs.NT_POISON
    counts = bench.engine.counters
    assert counts.bounds("ecc_uncorrectable") == (1, 3)
    assert counts.bounds("replays") == (1, 3)
    assert bench.engine.events == [(regs.EV_ECC_UNCORRECTABLE, 5, 0),
                                   (regs.EV_POISON_ABORT, 5, 0)]
    assert bench.engine.groups[5].used == 0
    assert bench.engine.free_slots() == bench.engine.config.slots


def test_parked_error_never_read_is_never_counted():
    p = bf16_payload([1.0] * 64)
    bench = order_bench(window_log2=1)
    bench.engine.arm_inject(1 | 2 | (5 << 2) | (9 << 8) | (3 << 14))
    bench.send(5, 0, 2, p)
    bench.settle(bench.command(regs.CMD_ABORT, 5))
    assert bench.engine.counters.bounds("ecc_uncorrectable") == (0, 0)


# ----------------------------------------------------------------------------
# Framing errors on parks
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("beats", [2, 11])
def test_opening_park_cut_short_aborts_its_chunk(beats):
    p = bf16_payload([1.0] * 512)
    bench = order_bench(children=2, window_log2=0, quota=8)
    assert bench.send(5, 0, 1, p, port=31, beats=beats).reason == 0
    (notice,) = bench.drain()
    assert (notice.kind, notice.header.status) == ("notify", regs.NT_FRAMING)
    assert (notice.mcast, notice.dest) == (1, 0x105)
    engine = bench.engine
    assert engine.groups[5].used == 0
    assert engine.free_slots() == engine.config.slots
    assert engine.events == [(regs.EV_FRAMING, 5, 0)]

    # child 0 finds the chunk released with the FRAMING mark
    bench.step(2000)
    assert bench.send(5, 0, 0, p, port=32).reason == regs.STALE_CHUNK
    (late,) = bench.drain()
    assert (late.kind, late.dest, late.header.child) == ("late", 32, 0)
    assert late.header.status == regs.NT_FRAMING
    counts = engine.counters
    assert counts.bounds("framing") == (1, 1)
    assert counts.bounds(("group", 5, "errors")) == (1, 1)
    assert counts.bounds("ecc_uncorrectable") == (0, 0)
    assert counts.bounds("parks") == (1, 1) and counts.bounds("replays") == (0, 0)


def test_later_park_cut_short_releases_every_parked_slot():
    p = bf16_payload([1.0] * 512)
    bench = order_bench(children=4, window_log2=0, quota=8)
    assert bench.send(5, 0, 3, p).reason == 0
    assert bench.send(5, 0, 2, p, beats=5).reason == 0
    (notice,) = bench.drain()
    assert notice.header.status == regs.NT_FRAMING
    assert bench.engine.groups[5].used == 0
    assert bench.engine.free_slots() == bench.engine.config.slots
    assert bench.send(5, 0, 0, p, gap=2000).reason == regs.STALE_CHUNK
    (late,) = bench.drain()
    assert late.header.status == regs.NT_FRAMING
    assert bench.engine.counters.bounds("parks") == (2, 2)


# ----------------------------------------------------------------------------
# Random orders against an independent fold
# ----------------------------------------------------------------------------

def test_random_orders_with_duplicates_over_many_chunks():
    rng = np.random.default_rng(11)
    shuffle = random.Random(11)
    bench = order_bench(children=8, window_log2=2, quota=64)
    for seq in range(12):
        payloads = [random_payload(rng, arith.DT_BF16, 256) for _ in range(8)]
        order = list(range(8))
        shuffle.shuffle(order)
        for index, child in enumerate(order):
            assert bench.send(5, seq, child, payloads[child]).reason == 0
            if index < 7:
                again = shuffle.choice(order[:index + 1])
                assert bench.send(5, seq, again, payloads[again]).reason == regs.DUPLICATE
        (packet,) = bench.drain()
        assert packet.payload == fold_in_child_order(arith.DT_BF16, payloads)
        bench.step(1000)
    assert bench.engine.groups[5].used <= 8


def test_replays_running_into_the_deadline_are_ambiguous():
    p = bf16_payload([1.0])
    bench = order_bench(acc_timeout=2)
    for child in (3, 2, 1):
        bench.send(5, 0, child, p)
    bench.step(200)
    with pytest.raises(Ambiguous):
        bench.send(5, 0, 0, p)


def test_fold_behind_a_replay_may_be_a_park_that_needs_a_slot():
    p = bf16_payload([1.0])
    bench = order_bench(quota=4)
    for child in (2, 0, 1):
        bench.send(5, 0, child, p)
    # the cursor is at 3 only once the replay of child 2 is accepted
    assert bench.send(5, 0, 3, p).completed
    assert bench.engine.counters.bounds("parks") == (1, 2)
    bench.drain()
    bench = order_bench(quota=2)
    for child in (2, 0, 1):
        bench.send(5, 0, child, p)
    with pytest.raises(Ambiguous):
        bench.send(5, 0, 3, p)
