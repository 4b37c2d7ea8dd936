# ============================================================================
# test_streams.py : model of a two-stream build
# ============================================================================

import numpy as np
import pytest

from sbr_model import arith, regs
from sbr_model.config import Config
from sbr_model.engine import ModelError
from sbr_model.packet import Header, Ingress
from sbr_model.test_engine import Bench
from sbr_model.test_order import fold_in_child_order, random_payload

DUAL = Config(slots=64, groups=16, max_children=4, stream_bits=512, max_window=16, streams=2)
FP_TYPES = (arith.DT_FP32, arith.DT_BF16, arith.DT_FP16, arith.DT_FP8_E4M3,
            arith.DT_FP8_E5M2)


def packet(group, seq, child, payload, dtype):
    header = Header(opcode=arith.OP_SUM, dtype=dtype, group=group, epoch=0, seq=seq,
                    child=child)
    return Ingress(header, child, len(payload), payload)


def payloads_that_depend_on_order(dtype, seed):
    """Three contributions whose sum differs between the two orders of the last two.

    Three E4M3 values always sum exactly in FP32, whatever the order, so E4M3 gets
    random values only. E5M2 spans more than the FP32 significand, so a large pair
    that cancels and a small value show the order.
    """
    rng = np.random.default_rng(seed)
    if dtype == arith.DT_FP8_E4M3:
        return [random_payload(rng, dtype, 64) for _ in range(3)], False
    if dtype == arith.DT_FP8_E5M2:
        large, small = 0x78, 0x04
        return [bytes([large]) * 64, bytes([large | 0x80]) * 64, bytes([small]) * 64], True
    for _ in range(50):
        parts = [random_payload(rng, dtype, 64) for _ in range(3)]
        if fold_in_child_order(dtype, parts) != fold_in_child_order(dtype, [parts[0], parts[2],
                                                                               parts[1]]):
            return parts, True
    raise AssertionError("no payloads found whose sum depends on the order")


# ----------------------------------------------------------------------------
# Arrival order
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("dtype", FP_TYPES)
def test_same_cycle_headers_sum_in_given_order(dtype):
    """The bench gives stream 0 first; the sum follows the order the model is given."""
    bench = Bench(DUAL)
    bench.create(3, children=3)
    (first, zero, one), depends = payloads_that_depend_on_order(dtype, 40 + dtype)
    engine = bench.engine
    engine.ingress(bench.step(), packet(3, 0, 2, first, dtype), stream=1)
    now = bench.step()
    engine.ingress(now, packet(3, 0, 1, zero, dtype), stream=0)
    outcome = engine.ingress(now, packet(3, 0, 0, one, dtype), stream=1)
    assert outcome.completed
    (result,) = bench.drain()
    assert result.payload == fold_in_child_order(dtype, [first, zero, one])
    if depends:
        assert result.payload != fold_in_child_order(dtype, [first, one, zero])


# ----------------------------------------------------------------------------
# Counters and streams
# ----------------------------------------------------------------------------

def test_packets_counted_per_stream():
    bench = Bench(DUAL)
    bench.create(4, children=2)
    payload = bytes(64)
    engine = bench.engine
    engine.ingress(bench.step(), packet(4, 0, 0, payload, arith.DT_BF16), stream=0)
    engine.ingress(bench.step(), packet(4, 0, 1, payload, arith.DT_BF16), stream=1)
    engine.ingress(bench.step(), packet(4, 1, 1, payload, arith.DT_BF16), stream=1)
    (entry,) = engine.outstanding()
    # a result may leave on either stream
    engine.egress(bench.step(), entry.packet, stream=1)
    counters = engine.counters
    assert counters.bounds(("packets_in", 0)) == (1, 1)
    assert counters.bounds(("packets_in", 1)) == (2, 2)
    assert counters.bounds("packets_in") == (3, 3)
    assert counters.bounds(("packets_out", 0)) == (0, 0)
    assert counters.bounds(("packets_out", 1)) == (1, 1)
    assert counters.bounds("packets_out") == (1, 1)


def test_stream_outside_the_build_is_refused():
    bench = Bench(Config(slots=64, groups=16, max_children=4, stream_bits=512))
    bench.create(2, children=2)
    with pytest.raises(ModelError):
        bench.engine.ingress(bench.step(), packet(2, 0, 0, bytes(64), arith.DT_BF16),
                             stream=1)


def test_one_stream_counts_stream_zero():
    bench = Bench(Config(slots=64, groups=16, max_children=4, stream_bits=512))
    bench.create(2, children=1)
    bench.send(2, 0, 0, bytes(64))
    bench.drain()
    counters = bench.engine.counters
    assert counters.bounds(("packets_in", 0)) == counters.bounds("packets_in") == (1, 1)
    assert counters.bounds(("packets_out", 0)) == counters.bounds("packets_out") == (1, 1)
    assert regs.PACKETS_IN and regs.PACKETS_OUT


# ----------------------------------------------------------------------------
# Order of copies between streams
# ----------------------------------------------------------------------------

def two_copies(config):
    """A completed chunk and two retransmissions, each answered with a copy."""
    bench = Bench(config)
    bench.create(4, children=2)
    payload = bytes(64)
    bench.send(4, 0, 0, payload)
    bench.send(4, 0, 1, payload)
    bench.drain()
    bench.send(4, 0, 0, payload, retransmit=1, gap=100)
    bench.send(4, 0, 1, payload, retransmit=1, gap=100)
    copies = [entry.packet for entry in bench.engine.outstanding()]
    assert [packet.kind for packet in copies] == ["copy", "copy"]
    return bench, copies


def test_copies_may_pass_each_other_on_two_streams():
    bench, (older, newer) = two_copies(DUAL)
    bench.engine.egress(bench.step(), newer, stream=0)
    bench.engine.egress(bench.step(), older, stream=1)
    assert not bench.engine.outstanding()


def test_copies_keep_their_order_on_one_stream():
    bench, (older, newer) = two_copies(DUAL)
    bench.engine.egress(bench.step(), newer, stream=1)
    with pytest.raises(ModelError):
        bench.engine.egress(bench.step(), older, stream=1)
