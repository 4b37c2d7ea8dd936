# ============================================================================
# test_arrival.py : order in which monitor items reach the model
# ============================================================================

from tb.bench import ArrivalOrder


def header(start, end, stream, name):
    return ("ingress", start, name, end, stream)


def drain(order, now):
    return [item[2] for item in order.ready(now)]


def test_stream_zero_first_in_one_cycle():
    order = ArrivalOrder()
    order.start(100, 0)
    order.start(100, 1)
    # the stream-1 packet is shorter, so its last beat is seen first
    order.push(header(100, 102, 1, "b"))
    assert drain(order, 103) == []
    order.push(header(100, 108, 0, "a"))
    assert drain(order, 109) == ["a", "b"]


def test_earlier_header_on_stream_one_goes_first():
    order = ArrivalOrder()
    order.start(99, 1)
    order.start(100, 0)
    order.push(header(100, 101, 0, "a"))
    # stream 1 started a cycle earlier and is still arriving
    assert drain(order, 102) == []
    order.push(header(99, 107, 1, "b"))
    assert drain(order, 108) == ["b", "a"]


def test_packet_in_progress_holds_later_items_only():
    order = ArrivalOrder()
    order.push(("egress", 95, "early"))
    order.start(100, 1)
    order.push(("egress", 100, "same cycle"))
    order.push(("egress", 104, "later"))
    assert drain(order, 105) == ["early", "same cycle"]
    order.push(header(100, 108, 1, "a"))
    assert drain(order, 109) == ["a", "later"]


def test_one_stream_keeps_arrival_of_items():
    order = ArrivalOrder()
    order.start(200, 0)
    order.push(("command", 200, "command"))
    assert drain(order, 201) == ["command"]
    order.push(("egress", 203, "egress"))
    order.push(header(200, 209, 0, "a"))
    assert drain(order, 210) == ["a", "egress"]
    assert order.in_progress is None
