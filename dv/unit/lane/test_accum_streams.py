# ============================================================================
# test_accum_streams.py : accumulator at two streams on double rows
# ============================================================================

import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from test_accum_lanes import fp32_add, sum_lane, widen

STREAM_BITS = 512
STREAMS = 2
SLOTS = 64
LANES = STREAM_BITS // 16
DP_LANES = LANES * STREAMS
DP_BITS = STREAM_BITS * STREAMS
ROWS = 8192 // STREAM_BITS
MASK32 = 0xFFFFFFFF
READ_LATENCY = 3
PACKET_CREDITS = 32
REPLAY_CREDITS = 4
TYPE_FP32, TYPE_BF16, TYPE_FP16 = 0, 1, 2
TYPE_FP8_E4M3, TYPE_FP8_E5M2 = 4, 5
FP8_TYPES = (TYPE_FP8_E4M3, TYPE_FP8_E5M2)
SEED = 0x2D51

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------


def element(rng, dtype):
    """One input code of mixed sign and nearby magnitude."""
    sign = rng.getrandbits(1)
    if dtype == TYPE_FP32:
        return sign << 31 | rng.randint(120, 134) << 23 | rng.getrandbits(23)
    if dtype == TYPE_BF16:
        return sign << 15 | rng.randint(120, 134) << 7 | rng.getrandbits(7)
    if dtype == TYPE_FP16:
        return sign << 15 | rng.randint(10, 20) << 10 | rng.getrandbits(10)
    if dtype == TYPE_FP8_E4M3:
        return sign << 7 | rng.randint(4, 10) << 3 | rng.getrandbits(3)
    return sign << 7 | rng.randint(12, 18) << 2 | rng.getrandbits(2)


class Packet:
    """One contribution: its stream rows, the entries a two-stream port carries, and the
    FP32 operand of every lane of every stream row."""

    def __init__(self, rng, stream, dtype, rows):
        self.stream = stream
        self.dtype = dtype
        self.rows = rows
        self.operands = {}
        if dtype in FP8_TYPES:
            beats = []
            for beat in range((rows + 1) // 2):
                codes = [element(rng, dtype) for _ in range(2 * LANES)]
                beats.append(codes)
            for row in range(rows):
                codes = beats[row // 2][(row % 2) * LANES:(row % 2 + 1) * LANES]
                self.operands[row] = [widen(dtype, code) for code in codes]
            # One beat in the low half of each entry; the high half is noise
            self.entries = [pack(codes, 8) | rng.getrandbits(STREAM_BITS) << STREAM_BITS
                            for codes in beats]
            if rows % 2:
                # The last beat's high half belongs to the unused row
                last = beats[-1]
                for lane in range(LANES, 2 * LANES):
                    last[lane] = rng.getrandbits(8)
                self.entries[-1] = (pack(last, 8) |
                                    rng.getrandbits(STREAM_BITS) << STREAM_BITS)
            return
        row_data = []
        for row in range(rows):
            if dtype == TYPE_FP32:
                words = [element(rng, dtype) for _ in range(LANES // 2)]
                row_data.append(pack(words, 32))
                self.operands[row] = words + [None] * (LANES // 2)
            else:
                codes = [element(rng, dtype) for _ in range(LANES)]
                row_data.append(pack(codes, 16))
                self.operands[row] = [widen(dtype, code) for code in codes]
        if rows % 2:
            # The unused high row of the last entry carries noise
            row_data.append(rng.getrandbits(STREAM_BITS))
        self.entries = [row_data[2 * k] | row_data[2 * k + 1] << STREAM_BITS
                        for k in range(len(row_data) // 2)]

    @property
    def last_row(self):
        return self.rows - 1


def pack(values, width):
    value = 0
    for index, item in enumerate(values):
        value |= item << (width * index)
    return value


class Model:
    """Slot contents in stream rows, applied in issue order per slot."""

    def __init__(self):
        self.rows = {}

    def apply(self, slot, packet, overwrite):
        if overwrite:
            # A new chunk owns only its own rows
            for row in range(packet.rows, ROWS):
                self.rows.pop((slot, row), None)
        for row in range(packet.rows):
            stored = self.rows.get((slot, row))
            result = []
            for lane in range(LANES):
                operand = packet.operands[row][lane]
                if operand is None:
                    operand = 0 if overwrite else 0x80000000
                if overwrite:
                    result.append(sum_lane(True, 0, operand))
                else:
                    assert stored is not None, f"slot {slot} row {row} summed before written"
                    result.append(fp32_add(stored[lane], operand))
            self.rows[(slot, row)] = result

    def replay(self, slot, park_slot, rows):
        for row in range(rows):
            stored = self.rows[(slot, row)]
            parked = self.rows[(park_slot, row)]
            self.rows[(slot, row)] = [fp32_add(a, b) for a, b in zip(stored, parked)]


# ----------------------------------------------------------------------------
# Traffic
# ----------------------------------------------------------------------------


def header(packet, slot, overwrite=1, complete=0, gen=0, accept=1):
    return dict(kind="dec", replay=0, stream=packet.stream, accept=accept, overwrite=overwrite,
                complete=complete, slot=slot, gen=gen, last_row=packet.last_row, park_slot=0,
                dtype=packet.dtype, packet=packet)


def replay(slot, park_slot, rows, complete=1, gen=0):
    return dict(kind="dec", replay=1, stream=0, accept=1, overwrite=0, complete=complete,
                slot=slot, gen=gen, last_row=rows - 1, park_slot=park_slot, dtype=TYPE_BF16,
                packet=None)


class Port:
    """A stream's payload queue: entries arrive in packet order at a random gap, and a held
    packet stops the arrivals behind it."""

    def __init__(self, rng, gap_choices):
        self.rng = rng
        self.gap_choices = gap_choices
        self.packets = deque()
        self.next_arrival = None

    def add(self, packet):
        packet.hold = getattr(packet, "hold", False)
        packet.arrived = 0
        packet.taken = 0
        self.packets.append(packet)

    def step(self, cycle):
        """Moves arrivals on by one cycle."""
        filling = next((packet for packet in self.packets
                        if packet.arrived < len(packet.entries)), None)
        if filling is None or filling.hold:
            return
        if self.next_arrival is None:
            self.next_arrival = cycle + self.rng.choice(self.gap_choices)
        if cycle >= self.next_arrival:
            filling.arrived += 1
            self.next_arrival = cycle + self.rng.choice(self.gap_choices)

    def head(self):
        if not self.packets or self.packets[0].arrived == self.packets[0].taken:
            return None
        return self.packets[0]

    def whole(self):
        return bool(self.packets) and self.packets[0].arrived == len(self.packets[0].entries)

    def take(self):
        self.packets[0].taken += 1
        if self.packets[0].taken == len(self.packets[0].entries):
            self.packets.popleft()


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("dec_valid", "dec_stream", "dec_accept", "dec_overwrite", "dec_complete",
                 "dec_replay", "dec_slot", "dec_gen", "dec_last_row", "dec_park_slot",
                 "gen_set_valid", "gen_set_slot", "gen_set_value", "row_valid", "row_data",
                 "row_last", "row_whole", "preset_valid", "preset_slot", "preset_row",
                 "preset_poison", "res_rd_valid", "res_rd_slot", "res_rd_row", "dec_group",
                 "bld_offset_held"):
        getattr(dut, name).value = 0
    dut.dec_dtype.value = TYPE_BF16
    dut.rend_ready.value = 1
    dut.rst_n.value = 0
    for _ in range(12):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


class Bench:
    def __init__(self, dut, rng, gap_choices=(1,)):
        self.dut = dut
        self.rng = rng
        self.ports = [Port(rng, gap_choices) for _ in range(STREAMS)]
        self.retired = [[] for _ in range(STREAMS)]
        self.pends = []
        self.ends = []
        self.low_only_reads = 0
        self.low_only_parks = 0
        self.cycle = 0
        self.headers_out = [0] * STREAMS
        self.replays_out = 0

    async def run(self, script, until=None, limit=20000):
        """Issues the script in order within credits and runs until every row is taken,
        or until the condition holds."""
        dut = self.dut
        pending = deque(script)
        headers_out = self.headers_out
        idle = 0
        start_cycle = self.cycle
        while True:
            await FallingEdge(dut.clk)
            dut.dec_valid.value = 0
            dut.gen_set_valid.value = 0
            if pending and pending[0]["kind"] == "gen":
                item = pending.popleft()
                dut.gen_set_valid.value = 1
                dut.gen_set_slot.value = item["slot"]
                dut.gen_set_value.value = item["gen"]
            elif pending and pending[0]["kind"] == "call":
                pending.popleft()["call"]()
            elif pending:
                item = pending[0]
                room = (self.replays_out < REPLAY_CREDITS if item["replay"]
                        else headers_out[item["stream"]] < PACKET_CREDITS)
                if room:
                    pending.popleft()
                    dut.dec_valid.value = 1
                    for field in ("stream", "accept", "overwrite", "complete", "replay", "slot",
                                  "gen", "last_row", "park_slot", "dtype"):
                        getattr(dut, f"dec_{field}").value = item[field]
                    if item["replay"]:
                        self.replays_out += 1
                    else:
                        headers_out[item["stream"]] += 1
                        self.ports[item["stream"]].add(item["packet"])
            for port in self.ports:
                port.step(self.cycle)
            valid = whole = last = 0
            data = 0
            for stream, port in enumerate(self.ports):
                head = port.head()
                if head is not None:
                    valid |= 1 << stream
                    entry = head.taken
                    data |= head.entries[entry] << (DP_BITS * stream)
                    if entry == len(head.entries) - 1:
                        last |= 1 << stream
                if port.whole():
                    whole |= 1 << stream
            dut.row_valid.value = valid
            dut.row_whole.value = whole
            dut.row_last.value = last
            dut.row_data.value = data

            await ReadOnly()
            ready = dut.row_ready.value.to_unsigned()
            for stream, port in enumerate(self.ports):
                if (valid & ready) >> stream & 1:
                    port.take()
            retire = dut.packet_retire.value.to_unsigned()
            for stream in range(STREAMS):
                if retire >> stream & 1:
                    self.retired[stream].append(self.cycle)
                    headers_out[stream] -= 1
            if dut.rend_valid.value == 1:
                self.ends.append((int(dut.rend_park_valid.value),
                                  dut.rend_slot.value.to_unsigned()))
                self.replays_out -= 1
            if dut.pend_valid.value == 1:
                self.pends.append(dut.pend_slot.value.to_unsigned())
            self.low_only_reads += int(dut.rmw_low_only.value)
            self.low_only_parks += int(dut.rep_low_only.value)
            assert dut.poison_valid.value == 0, f"cycle {self.cycle}: poison op"
            self.cycle += 1
            if until is not None:
                if until():
                    return
            else:
                busy = pending or any(port.packets for port in self.ports) or \
                    dut.rep_rd_valid.value == 1 or self.replays_out or any(headers_out)
                idle = 0 if busy else idle + 1
                if idle > 40:
                    return
            assert self.cycle - start_cycle < limit, (
                f"traffic never drained: {len(pending)} decisions left, "
                f"{[len(port.packets) for port in self.ports]} packets left")

    async def check(self, model, slots=None):
        dut = self.dut
        checked = 0
        for (slot, row), want in sorted(model.rows.items()):
            if slots is not None and slot not in slots:
                continue
            await FallingEdge(dut.clk)
            dut.res_rd_valid.value = 1
            dut.res_rd_slot.value = slot
            dut.res_rd_row.value = row // 2
            await FallingEdge(dut.clk)
            dut.res_rd_valid.value = 0
            for _ in range(READ_LATENCY - 1):
                await RisingEdge(dut.clk)
            await ReadOnly()
            data = dut.res_rd_data.value.to_unsigned()
            poison = dut.res_rd_ded.value.to_unsigned()
            base = (row % 2) * LANES
            for lane in range(LANES):
                got = (data >> (32 * (base + lane))) & MASK32
                assert got == want[lane], (f"slot {slot} row {row} lane {lane}: got {got:08x}, "
                                           f"expected {want[lane]:08x}")
                assert not poison >> (base + lane) & 1, f"slot {slot} row {row} lane {lane}: poison"
            checked += 1
        return checked


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def double_rows_of_every_type(dut):
    """Packets of every type and of odd and even row counts on both streams, folded into
    slots shared by the two streams, with rows arriving at random gaps."""
    await start(dut)
    rng = random.Random(SEED)
    bench = Bench(dut, rng, gap_choices=(1, 1, 1, 2, 3))
    model = Model()
    script = []
    slot_types = {}
    written = set()
    for _ in range(400):
        slot = rng.randrange(24)
        if slot not in slot_types:
            dtype = rng.choice([TYPE_FP32, TYPE_BF16, TYPE_FP16, TYPE_FP8_E4M3, TYPE_FP8_E5M2])
            slot_types[slot] = (dtype, rng.randint(1, ROWS))
        dtype, rows = slot_types[slot]
        packet = Packet(rng, rng.randrange(STREAMS), dtype, rows)
        overwrite = int(slot not in written or rng.random() < 0.1)
        written.add(slot)
        script.append(header(packet, slot, overwrite=overwrite))
        model.apply(slot, packet, overwrite)
    await bench.run(script)
    headers = [sum(1 for item in script if item["stream"] == s) for s in range(STREAMS)]
    assert [len(r) for r in bench.retired] == headers, "packet retires per stream"
    odd = sum(1 for rows in (r for _, r in slot_types.values()) if rows % 2)
    assert odd and bench.low_only_reads, "no odd packet read its last double row low only"
    checked = await bench.check(model)
    dut._log.info("stream rows checked: %d, low-only reads %d", checked, bench.low_only_reads)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def odd_packet_over_poisoned_high_rows(dut):
    """A slot whose words hold poison check codes takes an odd packet and a second one. The
    unused high row of the last double row is read low only, so it poisons nothing."""
    await start(dut)
    rng = random.Random(SEED + 1)
    bench = Bench(dut, rng)
    model = Model()
    for slot in range(8):
        for row in range(ROWS // 2):
            await FallingEdge(dut.clk)
            dut.preset_valid.value = 1
            dut.preset_slot.value = slot
            dut.preset_row.value = row
            dut.preset_poison.value = (1 << DP_LANES) - 1
    await FallingEdge(dut.clk)
    dut.preset_valid.value = 0
    script = []
    for slot in range(8):
        dtype = TYPE_BF16 if slot % 2 else TYPE_FP8_E5M2
        rows = 2 * rng.randint(0, ROWS // 2 - 1) + 1
        for index in range(3):
            packet = Packet(rng, (slot + index) % STREAMS, dtype, rows)
            script.append(header(packet, slot, overwrite=int(index == 0)))
            model.apply(slot, packet, index == 0)
    await bench.run(script)
    assert bench.low_only_reads >= 16, f"{bench.low_only_reads} low-only reads"
    await bench.check(model)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def replays_of_double_rows(dut):
    """Park, fold and replay on double rows, the park on either stream and paused at times,
    so a replay must wait for its park even on the other stream."""
    await start(dut)
    rng = random.Random(SEED + 2)
    bench = Bench(dut, rng, gap_choices=(1, 1, 2))
    model = Model()
    script = []
    slots = list(range(SLOTS))
    rng.shuffle(slots)
    chunks = []
    for index in range(24):
        chunk_slot, park_slot = slots[2 * (index % 16)], slots[2 * (index % 16) + 1]
        rows = rng.randint(1, ROWS)
        park = Packet(rng, rng.randrange(STREAMS), TYPE_BF16, rows)
        fold = Packet(rng, rng.randrange(STREAMS), TYPE_BF16, rows)
        park.hold = rng.random() < 0.3
        script.append(header(park, park_slot))
        script.append(header(fold, chunk_slot))
        model.apply(park_slot, park, True)
        model.apply(chunk_slot, fold, True)
        script.append(replay(chunk_slot, park_slot, rows))
        model.replay(chunk_slot, park_slot, rows)
        if park.hold:
            # The park's rows come 60 cycles after the replay is issued
            script.append(dict(kind="call", call=lambda packet=park: release_later(
                bench, packet, 60)))
        chunks.append(chunk_slot)
    await bench.run(script)
    assert len(bench.ends) == 24 and all(valid for valid, _ in bench.ends)
    assert bench.pends == chunks, "completions in issue order"
    assert bench.low_only_parks, "no replay read the last double row of an odd park"
    dut._log.info("low-only parking reads: %d", bench.low_only_parks)
    await bench.check(model, slots=set(chunks))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def mixed_traffic_with_pauses(dut):
    """Packets to shared slots and replay chains on both streams, with packets held for up to
    150 cycles on either stream, so decisions pass each other wherever the rules allow."""
    await start(dut)
    rng = random.Random(SEED + 5)
    bench = Bench(dut, rng, gap_choices=(1, 1, 2))
    model = Model()
    script = []
    shapes = {slot: (rng.choice([TYPE_BF16, TYPE_FP16, TYPE_FP8_E4M3]), rng.randint(1, ROWS))
              for slot in range(16)}
    written = set()
    pairs = [(32 + 2 * index, 33 + 2 * index) for index in range(16)]
    checked_slots = set(range(16))
    held = 0

    def maybe_hold(packet):
        nonlocal held
        if rng.random() < 0.15:
            packet.hold = True
            held += 1
            delay = rng.randint(20, 150)
            script.append(dict(kind="call", call=lambda: release_later(bench, packet, delay)))

    for round_index in range(80):
        if rng.random() < 0.3:
            chunk_slot, park_slot = pairs[round_index % len(pairs)]
            rows = rng.randint(1, ROWS)
            park = Packet(rng, rng.randrange(STREAMS), TYPE_BF16, rows)
            fold = Packet(rng, rng.randrange(STREAMS), TYPE_BF16, rows)
            script.append(header(park, park_slot))
            maybe_hold(park)
            script.append(header(fold, chunk_slot))
            maybe_hold(fold)
            script.append(replay(chunk_slot, park_slot, rows))
            model.apply(park_slot, park, True)
            model.apply(chunk_slot, fold, True)
            model.replay(chunk_slot, park_slot, rows)
            checked_slots.add(chunk_slot)
            continue
        for _ in range(rng.randint(2, 6)):
            slot = rng.randrange(16)
            dtype, rows = shapes[slot]
            packet = Packet(rng, rng.randrange(STREAMS), dtype, rows)
            overwrite = int(slot not in written)
            written.add(slot)
            script.append(header(packet, slot, overwrite=overwrite))
            maybe_hold(packet)
            model.apply(slot, packet, overwrite)
    await bench.run(script, limit=60000)
    assert held > 10, f"only {held} packets held"
    headers = [sum(1 for item in script if item["kind"] == "dec" and not item["replay"] and
                   item["stream"] == s) for s in range(STREAMS)]
    assert [len(r) for r in bench.retired] == headers, "packet retires per stream"
    checked = await bench.check(model, slots=checked_slots & {slot for slot, _ in model.rows})
    dut._log.info("stream rows checked: %d, packets held: %d", checked, held)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def start_rate_of_whole_packets(dut):
    """Whole packets start once every four cycles: three double rows back to back on one
    stream, and four double rows alternating between the streams."""
    await start(dut)
    rng = random.Random(SEED + 6)
    for streams, rows in ((1, 6), (2, 8)):
        bench = Bench(dut, rng)
        model = Model()
        script = []
        for index in range(40):
            packet = Packet(rng, index % streams, TYPE_BF16, rows)
            script.append(header(packet, index % 32))
            model.apply(index % 32, packet, True)
        await bench.run(script)
        starts = sorted(cycle for retired in bench.retired for cycle in retired)
        gaps = [later - earlier for earlier, later in zip(starts[8:], starts[9:])]
        assert gaps and max(gaps) == 4 == min(gaps), (
            f"{rows}-row packets on {streams} streams retire at gaps {sorted(set(gaps))}")
        await bench.check(model)


def release_later(bench, packet, delay):
    async def wait():
        for _ in range(delay):
            await RisingEdge(bench.dut.clk)
        packet.hold = False
    cocotb.start_soon(wait())


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def stale_decision_holds_nothing(dut):
    """A paused packet on stream 0 to slot 5 at generation 0. The slot moves to generation 1
    and takes packets on stream 1, which must start while stream 0 stays paused."""
    await start(dut)
    rng = random.Random(SEED + 3)
    bench = Bench(dut, rng)
    model = Model()
    paused = Packet(rng, 0, TYPE_BF16, ROWS)
    paused.hold = True
    script = [header(paused, 5, gen=0), dict(kind="gen", slot=5, gen=1)]
    later = []
    for index in range(6):
        packet = Packet(rng, 1, TYPE_BF16, ROWS)
        script.append(header(packet, 5, overwrite=int(index == 0), gen=1))
        model.apply(5, packet, index == 0)
        later.append(packet)
    await bench.run(script, until=lambda: len(bench.retired[1]) == 6, limit=600)
    assert not bench.retired[0], "the paused packet retired"
    paused.hold = False
    await bench.run([])
    assert len(bench.retired[0]) == 1, "the stale packet's rows were not consumed"
    await bench.check(model)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def live_chunk_holds_the_other_stream(dut):
    """A paused packet on stream 0 to slot 9. A stream 1 packet to another slot passes it,
    the next stream 1 packet to slot 9 at the same generation waits for it, and the sum
    follows issue order."""
    await start(dut)
    rng = random.Random(SEED + 4)
    bench = Bench(dut, rng)
    model = Model()
    paused = Packet(rng, 0, TYPE_FP16, 5)
    paused.hold = True
    other = Packet(rng, 1, TYPE_FP16, 5)
    same = Packet(rng, 1, TYPE_FP16, 5)
    script = [header(paused, 9), header(other, 12), header(same, 9, overwrite=0)]
    model.apply(9, paused, True)
    model.apply(12, other, True)
    model.apply(9, same, False)
    await bench.run(script, until=lambda: bench.cycle > 300, limit=600)
    assert len(bench.retired[1]) == 1, f"stream 1 retired {len(bench.retired[1])} packets"
    assert not bench.retired[0]
    paused.hold = False
    await bench.run([])
    assert len(bench.retired[0]) == 1 and len(bench.retired[1]) == 2
    assert bench.retired[0][0] < bench.retired[1][1], "slot 9 packets out of issue order"
    await bench.check(model)


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


def test_accum_streams():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / "accum_streams"
    rtl = root / "rtl"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[rtl / f"{name}.sv" for name in (
            "sbr_pkg", "sbr_ram_1p", "sbr_ram_1r1w", "sbr_fifo", "sbr_fifo_1r1w",
            "sbr_fp32_add", "sbr_widen", "sbr_lane", "sbr_accum_lanes", "sbr_replay_read",
            "sbr_accum_dispatch", "sbr_accum_take", "sbr_accum_outcome", "sbr_accum_ctrl",
            "sbr_accum", "sbr_secded_enc", "sbr_secded_dec", "sbr_agg_buffer")] +
        [here / "sbr_accum_buffer_model.sv", here / "sbr_accum_tb.sv"],
        hdl_toplevel="sbr_accum_tb",
        build_dir=build,
        defines={"SBR_STREAM_BITS": STREAM_BITS, "SBR_SLOTS": SLOTS, "SBR_STREAMS": STREAMS},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-Wno-fatal"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_accum_streams",
        hdl_toplevel="sbr_accum_tb",
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+19"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 7 and failed == 0
