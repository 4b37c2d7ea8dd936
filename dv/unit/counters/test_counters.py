# ============================================================================
# test_counters.py : counter events from every source against a model
# ============================================================================

import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

GROUPS = 64
SEED = 0xC0C7
MASK32 = 0xFFFFFFFF

# Event kinds, drop reasons and record codes of the interface specification
KIND_NONE, KIND_PACKET_IN, KIND_ACCEPTED, KIND_DROP = range(4)
KIND_ERROR, KIND_PACKET_OUT = 5, 6
DROP_BAD_VERSION, DROP_GROUP_RANGE, DROP_GROUP_FREE, DROP_RETRANSMIT = 1, 6, 7, 18
DROP_REASONS = 19
ECC_CORRECTED, ECC_UNCORRECTABLE, FRAMING, TIMEOUT, EXPIRED, POISON_ABORT, \
    COPY_DROPPED, NOTIFY_DROPPED = range(1, 9)
GROUP_ERROR_CODES = (ECC_CORRECTED, ECC_UNCORRECTABLE, FRAMING, TIMEOUT, EXPIRED,
                     POISON_ABORT)

# Register spaces and indices
SPACE_GROUP, SPACE_DROP, SPACE_GLOBAL = 0, 1, 2
GRP_PACKETS, GRP_DROPS, GRP_RETRANSMITS, GRP_ERRORS = range(4)
G_ECC_CORRECTED, G_ECC_UNCORRECTABLE, G_FRAMING, G_COPY_DROPS, G_NOTIFY_DROPS, \
    G_PACKETS_IN, G_PACKETS_OUT, G_PARKS, G_REPLAYS, G_PACKETS_IN1, G_PACKETS_OUT1 = range(11)
GLOBALS = 11
PACKETS_IN = (G_PACKETS_IN, G_PACKETS_IN1)
PACKETS_OUT = (G_PACKETS_OUT, G_PACKETS_OUT1)
GLOBAL_OF_CODE = {ECC_CORRECTED: G_ECC_CORRECTED, ECC_UNCORRECTABLE: G_ECC_UNCORRECTABLE,
                  FRAMING: G_FRAMING, COPY_DROPPED: G_COPY_DROPS,
                  NOTIFY_DROPPED: G_NOTIFY_DROPS}

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------


class CounterModel:
    """Counters as the interface specification states them, one event at a time."""

    def __init__(self):
        self.group = [[0] * 4 for _ in range(GROUPS)]
        self.live = [False] * GROUPS
        self.drops = [0] * DROP_REASONS
        self.globals = [0] * GLOBALS

    def create(self, group):
        self.group[group] = [0] * 4
        self.live[group] = True

    def free(self, group):
        self.live[group] = False

    def bump(self, event, index):
        group = event["group"]
        if event["group_valid"] and group < GROUPS and self.live[group]:
            self.group[group][index] = (self.group[group][index] + 1) & MASK32

    def apply(self, event):
        kind, reason, code = event["kind"], event["reason"], event["fault"]
        if kind == KIND_PACKET_IN:
            self.globals[PACKETS_IN[event["stream"]]] += 1
        if kind == KIND_PACKET_OUT:
            self.globals[PACKETS_OUT[event["stream"]]] += 1
        if code in GLOBAL_OF_CODE:
            self.globals[GLOBAL_OF_CODE[code]] += 1
        retransmission = False
        if kind == KIND_ACCEPTED:
            self.bump(event, GRP_PACKETS)
            retransmission = event["retransmit"]
        elif kind == KIND_DROP:
            self.drops[reason] += 1
            if reason in (DROP_BAD_VERSION, DROP_GROUP_RANGE, DROP_GROUP_FREE):
                return
            if reason != DROP_RETRANSMIT:
                self.bump(event, GRP_DROPS)
            retransmission = event["retransmit"] or reason == DROP_RETRANSMIT
        elif code in GROUP_ERROR_CODES:
            self.bump(event, GRP_ERRORS)
        # once per header, whether T is set, the drop answers it, or both
        if retransmission:
            self.bump(event, GRP_RETRANSMITS)


def random_event(rng, source, streams=1):
    kind = rng.choice(SOURCE_KINDS[source])
    stream = SOURCE_STREAMS[source] if streams > 1 else 0
    if stream is None:
        stream = rng.randrange(streams)
    event = dict(kind=kind, stream=stream, group_valid=1, group=rng.randrange(GROUPS),
                 reason=0, fault=0, retransmit=0)
    if rng.random() < 0.05:
        event["group"] = rng.randrange(GROUPS, 1 << 10)
    if rng.random() < 0.03:
        event["group_valid"] = 0
    if kind in (KIND_ACCEPTED, KIND_DROP):
        event["retransmit"] = int(rng.random() < 0.3)
    if kind == KIND_DROP:
        event["reason"] = rng.randrange(1, DROP_REASONS)
    if kind == KIND_ERROR:
        event["fault"] = rng.choice(GROUP_ERROR_CODES)
    if kind == KIND_NONE:
        event["fault"] = rng.choice((COPY_DROPPED, NOTIFY_DROPPED))
    return event


# What each source of the engine sends, by source index: ingress, tracker,
# accumulator, builder, reliability, egress, then ingress and egress of stream 1
SOURCE_KINDS = [
    [KIND_PACKET_IN, KIND_DROP],
    [KIND_ACCEPTED, KIND_DROP, KIND_ERROR],
    [KIND_ERROR],
    [KIND_ERROR],
    [KIND_NONE],
    [KIND_PACKET_OUT],
    [KIND_PACKET_IN, KIND_DROP],
    [KIND_PACKET_OUT],
]

# Stream of each source's events at two streams; None for the header's stream
SOURCE_STREAMS = [0, None, None, 0, 0, 0, 1, 1]

# ----------------------------------------------------------------------------
# Harness
# ----------------------------------------------------------------------------


class Bench:

    def __init__(self, dut):
        self.dut = dut
        self.model = CounterModel()
        self.sources = len(dut.evt_valid)
        self.streams = 2 if self.sources > len(SOURCE_KINDS) - 2 else 1
        self.ecc_cycles = [0, 0]
        self.ecc_pulses = [0, 0]

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("evt_valid", "evt_stream", "evt_kind", "evt_group_valid", "evt_group", "evt_reason",
                     "evt_fault", "evt_retransmit", "park_event", "replay_event",
                     "clear_valid", "clear_group", "free_valid", "free_group", "rd_valid",
                     "rd_space", "rd_group", "rd_index"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.watch_pulses())
        for _ in range(4 * GROUPS):
            await RisingEdge(dut.clk)
            if dut.init_done.value == 1:
                break
        assert dut.init_done.value == 1, "initialization sweep never finished"

    async def watch_pulses(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.ecc_pulses[0] += int(self.dut.ecc_corrected_pulse.value)
            self.ecc_pulses[1] += int(self.dut.ecc_uncorrectable_pulse.value)

    async def cycle(self, events, park=0, replay=0):
        """Drives one cycle of events, a dict from source to event."""
        dut = self.dut
        await FallingEdge(dut.clk)
        fields = {name: 0 for name in ("valid", "stream", "kind", "group_valid", "group",
                                       "reason", "fault", "retransmit")}
        for source, event in events.items():
            fields["valid"] |= 1 << source
            fields["stream"] |= event["stream"] << source
            fields["kind"] |= event["kind"] << (3 * source)
            fields["group_valid"] |= event["group_valid"] << source
            fields["group"] |= event["group"] << (10 * source)
            fields["reason"] |= event["reason"] << (5 * source)
            fields["fault"] |= event["fault"] << (8 * source)
            fields["retransmit"] |= event["retransmit"] << source
            self.model.apply(event)
        for name, value in fields.items():
            getattr(dut, f"evt_{name}").value = value
        codes = [event["fault"] for event in events.values()]
        self.ecc_cycles[0] += int(ECC_CORRECTED in codes)
        self.ecc_cycles[1] += int(ECC_UNCORRECTABLE in codes)
        dut.park_event.value = park
        dut.replay_event.value = replay
        self.model.globals[G_PARKS] += park
        self.model.globals[G_REPLAYS] += replay

    async def idle(self, cycles):
        await self.cycle({})
        for _ in range(cycles - 1):
            await RisingEdge(self.dut.clk)

    async def command(self, group, free=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.evt_valid.value = 0
        dut.park_event.value = 0
        dut.replay_event.value = 0
        dut.clear_valid.value = int(not free)
        dut.free_valid.value = int(free)
        dut.clear_group.value = group
        dut.free_group.value = group
        if group < GROUPS:
            if free:
                self.model.free(group)
            else:
                self.model.create(group)
        await FallingEdge(dut.clk)
        dut.clear_valid.value = 0
        dut.free_valid.value = 0

    async def read(self, space, index, group=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rd_valid.value = 1
        dut.rd_space.value = space
        dut.rd_group.value = group
        dut.rd_index.value = index
        await FallingEdge(dut.clk)
        dut.rd_valid.value = 0
        for _ in range(20):
            await ReadOnly()
            if dut.rd_rsp_valid.value == 1:
                return dut.rd_rsp_data.value.to_unsigned()
            await RisingEdge(dut.clk)
        raise AssertionError(f"no read response for space {space} index {index}")

    async def check_all(self, label):
        await self.idle(120)
        for group in range(GROUPS):
            for index in range(4):
                got = await self.read(SPACE_GROUP, index, group)
                want = self.model.group[group][index]
                assert got == want, f"{label}: group {group} counter {index}: {got} != {want}"
        for reason in range(1, DROP_REASONS):
            got = await self.read(SPACE_DROP, reason)
            want = self.model.drops[reason] & MASK32
            assert got == want, f"{label}: drop reason {reason}: {got} != {want}"
        for index in range(GLOBALS):
            got = await self.read(SPACE_GLOBAL, index)
            want = self.model.globals[index] & MASK32
            assert got == want, f"{label}: global counter {index}: {got} != {want}"
        assert self.ecc_pulses == self.ecc_cycles, \
            f"{label}: ECC pulses {self.ecc_pulses}, cycles with ECC events {self.ecc_cycles}"

    async def create_groups(self, rng):
        """Creates every group but a few, in consecutive cycles."""
        left_free = set(rng.sample(range(GROUPS), 4))
        for group in range(GROUPS):
            if group not in left_free:
                await self.command(group)
        await self.idle(10)
        return left_free


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def every_source_every_cycle(dut):
    """Bursts with an event from every source in every cycle, then a drain."""
    rng = random.Random(SEED)
    bench = Bench(dut)
    await bench.start()
    await bench.create_groups(rng)
    for _ in range(12):
        for _ in range(rng.randint(4, 12)):
            events = {s: random_event(rng, s, bench.streams) for s in range(bench.sources)}
            await bench.cycle(events, park=rng.getrandbits(1), replay=rng.getrandbits(1))
        await bench.idle(rng.randint(60, 90))
    await bench.check_all("bursts")


@cocotb.test()
async def one_group_back_to_back(dut):
    """Every source bumps one group in consecutive cycles, so each RMW forwards."""
    rng = random.Random(SEED + 1)
    bench = Bench(dut)
    await bench.start()
    await bench.create_groups(rng)
    group = next(g for g in range(GROUPS) if bench.model.live[g])
    for _ in range(10):
        events = {}
        for s in range(bench.sources):
            event = random_event(rng, s, bench.streams)
            event.update(group=group, group_valid=1)
            events[s] = event
        await bench.cycle(events)
    await bench.idle(80)
    await bench.check_all("one group")


@cocotb.test()
async def retransmissions_in_one_event(dut):
    """A retransmitted header counts once in GRP_RETRANSMITS, also when answered."""
    bench = Bench(dut)
    await bench.start()
    await bench.command(3)
    header = dict(kind=KIND_ACCEPTED, stream=0, group_valid=1, group=3, reason=0, fault=0, retransmit=1)
    answered = dict(header, kind=KIND_DROP, reason=DROP_RETRANSMIT)
    duplicate = dict(header, kind=KIND_DROP, reason=13)
    for events in ({1: header}, {1: answered}, {1: duplicate},
                   {0: dict(duplicate, retransmit=0), 1: header}):
        await bench.cycle(events)
    await bench.idle(40)
    assert bench.model.group[3] == [2, 2, 4, 0]
    await bench.check_all("retransmissions")


@cocotb.test()
async def tracker_at_one_op_per_cycle(dut):
    """Tracker bursts of eight decisions in consecutive cycles, headers every other cycle."""
    rng = random.Random(SEED + 3)
    bench = Bench(dut)
    await bench.start()
    await bench.create_groups(rng)
    for cycle in range(3000):
        events = {}
        if cycle % 16 < 8:
            events[1] = random_event(rng, 1, bench.streams)
        if cycle % 2 == 0 and rng.random() < 0.5:
            events[0] = random_event(rng, 0, bench.streams)
        for s in range(2, bench.sources):
            if rng.random() < 0.03:
                events[s] = random_event(rng, s, bench.streams)
        await bench.cycle(events)
    await bench.check_all("tracker rate")


@cocotb.test()
async def free_and_create_between_bursts(dut):
    """A freed group keeps its counts and stops, and a create starts it from zero."""
    rng = random.Random(SEED + 4)
    bench = Bench(dut)
    await bench.start()
    await bench.create_groups(rng)
    for round_index in range(4):
        for _ in range(8):
            events = {s: random_event(rng, s, bench.streams) for s in range(bench.sources)}
            await bench.cycle(events)
        await bench.idle(70)
        victims = rng.sample(range(GROUPS), 6)
        for group in victims:
            await bench.command(group, free=rng.random() < 0.5)
        await bench.idle(10)
    await bench.check_all("free and create")


async def two_stream_bench(dut, seed):
    """A started bench of a two-stream build with most groups created."""
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start()
    assert bench.streams == 2, f"{bench.sources} event sources, not a two-stream build"
    await bench.create_groups(rng)
    return rng, bench


@cocotb.test()
async def streams_counted_apart(dut):
    """Stream-1 packets count in PACKETS_IN1 and PACKETS_OUT1, also beside stream 0."""
    rng, bench = await two_stream_bench(dut, SEED + 5)
    group = next(g for g in range(GROUPS) if bench.model.live[g])

    def packet(kind, stream):
        return dict(kind=kind, stream=stream, group_valid=1, group=group, reason=0, fault=0,
                    retransmit=0)

    # stream 1 alone, then both streams in one cycle
    for _ in range(7):
        await bench.cycle({6: packet(KIND_PACKET_IN, 1), 7: packet(KIND_PACKET_OUT, 1)})
    for _ in range(4):
        await bench.cycle({0: packet(KIND_PACKET_IN, 0), 5: packet(KIND_PACKET_OUT, 0),
                           6: packet(KIND_PACKET_IN, 1), 7: packet(KIND_PACKET_OUT, 1)})

    # stream-1 headers decided by the tracker and dropped at stream-1 ingress
    await bench.cycle({1: packet(KIND_ACCEPTED, 1),
                       6: dict(packet(KIND_DROP, 1), reason=DROP_RETRANSMIT, retransmit=1)})
    await bench.idle(40)
    for index, want in ((G_PACKETS_IN, 4), (G_PACKETS_OUT, 4), (G_PACKETS_IN1, 11),
                        (G_PACKETS_OUT1, 11)):
        got = await bench.read(SPACE_GLOBAL, index)
        assert got == want, f"global counter {index}: {got} != {want}"
    assert await bench.read(SPACE_DROP, DROP_RETRANSMIT) == 1
    assert await bench.read(SPACE_GROUP, GRP_PACKETS, group) == 1
    assert await bench.read(SPACE_GROUP, GRP_RETRANSMITS, group) == 1
    await bench.check_all("directed")

    for _ in range(10):
        for _ in range(rng.randint(4, 12)):
            events = {s: random_event(rng, s, bench.streams) for s in range(bench.sources)}
            await bench.cycle(events)
        await bench.idle(rng.randint(60, 90))
    await bench.check_all("two-stream bursts")


@cocotb.test()
async def header_flood_two_streams(dut):
    """Drops at ingress on both streams fill every cycle, beside errors and software reads."""
    rng, bench = await two_stream_bench(dut, SEED + 6)
    flood_cycles = 3000

    async def reader():
        # values read in the flood may be before or after any update; the load matters
        for _ in range(flood_cycles // 60):
            await bench.read(SPACE_GROUP, rng.randrange(4), rng.randrange(GROUPS))
            for _ in range(50):
                await RisingEdge(dut.clk)

    reads = cocotb.start_soon(reader())
    for cycle in range(flood_cycles):
        stream = cycle % 2
        drop = dict(kind=KIND_DROP, stream=stream, group_valid=1, group=rng.randrange(GROUPS),
                    reason=rng.randrange(2, 6), fault=0, retransmit=int(rng.random() < 0.2))
        events = {6 * stream: drop}
        if cycle % 40 == 7:
            events[3] = dict(random_event(rng, 3, bench.streams), fault=FRAMING)
        await bench.cycle(events)
    await reads
    await bench.check_all("header flood")


@cocotb.test()
async def word_sources_wait_for_room(dut):
    """Error words of the accumulator and the builder in every cycle their room allows.

    Each source sends one event per word of a row, as its drain does, and steps only
    where it saw room in the cycle before. Tracker decisions and back-to-back group
    reads share the per-group pipeline meanwhile. No count may be lost, so the
    sources must have been held at some point.
    """
    rng = random.Random(SEED + 7)
    bench = Bench(dut)
    await bench.start()
    await bench.create_groups(rng)
    live = [group for group in range(GROUPS) if bench.model.live[group]]
    word_sources = (2, 3)
    reading = [True]

    async def reader():
        while reading[0]:
            await bench.read(SPACE_GROUP, rng.choice((GRP_ERRORS, GRP_PACKETS)), rng.choice(live))

    reads = cocotb.start_soon(reader())
    room_seen = {source: 0 for source in word_sources}
    rows = {source: [] for source in word_sources}
    held = 0
    for cycle in range(4000):
        events = {}
        for source in word_sources:
            if not rows[source]:
                group = rng.choice(live)
                words = rng.randint(1, 128)
                code = rng.choice((ECC_UNCORRECTABLE, ECC_CORRECTED))
                rows[source] = [dict(kind=KIND_ERROR, stream=0, group_valid=1, group=group,
                                     reason=0, fault=code, retransmit=0)] * words
            if room_seen[source]:
                events[source] = rows[source].pop()
            elif cycle > 0:
                held += 1
        if cycle % 4 == 0:
            events[1] = random_event(rng, 1, bench.streams)
        await bench.cycle(events)
        room = int(dut.evt_room.value)
        for source in word_sources:
            room_seen[source] = (room >> source) & 1
    await bench.idle(1)
    reading[0] = False
    await reads
    assert held > 0, "the word sources never waited for room"
    await bench.check_all("word sources")


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

ONE_STREAM_TESTS = ["every_source_every_cycle", "one_group_back_to_back",
                    "retransmissions_in_one_event", "tracker_at_one_op_per_cycle",
                    "free_and_create_between_bursts", "word_sources_wait_for_room"]
TWO_STREAM_TESTS = ["every_source_every_cycle", "tracker_at_one_op_per_cycle",
                    "streams_counted_apart", "header_flood_two_streams",
                    "word_sources_wait_for_room"]



def run(streams, tests):
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / ("counters" if streams == 1 else f"counters_s{streams}")
    rtl = root / "rtl"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[rtl / f"{name}.sv" for name in (
            "sbr_pkg", "sbr_ram_1p", "sbr_ram_1r1w", "sbr_fifo", "sbr_rr_arbiter",
            "sbr_counters")] + [here / "sbr_counters_tb.sv"],
        hdl_toplevel="sbr_counters_tb",
        build_dir=build,
        defines={"SBR_GROUPS": GROUPS, "SBR_STREAMS": streams},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_counters",
        hdl_toplevel="sbr_counters_tb",
        testcase=tests,
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+29"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == len(tests) and failed == 0


def test_counters():
    run(1, ONE_STREAM_TESTS)


def test_counters_two_streams():
    run(2, TWO_STREAM_TESTS)
