# ============================================================================
# tb_tracker.py : unit tests of the contribution tracker
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from tracker_bench import ISSUE_GAP, SEQ_MASK, SLOTS, SPAWN_LOOP, Bench
from tracker_model import TICKS, C


def reason(expect):
    return expect.events[0]["reason"]


def state(bench, group, seq):
    return bench.model.state(bench.stage_a.owner[(group, seq)])


def slot_of(bench, group, seq):
    return bench.stage_a.owner[(group, seq)]


async def complete_chunk(bench, group, seq, children):
    for child in range(children):
        last = await bench.hdr(group, seq, child)
    assert last.dec["complete"] == 1
    return last


def ready_spawns(bench, spawns):
    """Spawned ops that could have come round through op issue by the next edge."""
    return [i for i, (_, sample) in enumerate(spawns) if sample + SPAWN_LOOP <= bench.edge + 1]


async def issue_spawn(bench, spawns, index):
    spawn, sample = spawns.pop(index)
    return await bench.op(bench.stage_a.spawned(spawn), not_before=sample + SPAWN_LOOP)


async def send(bench, group, seq):
    return await bench.op(bench.stage_a.ref("OK_SENT", slot_of(bench, group, seq)))


# ============================================================================
# Receipt, copies and stale retransmissions
# ============================================================================

@cocotb.test()
async def copy_before_reuse_and_stale_after_release(dut):
    """Retransmissions after completion, during the release and after it."""
    bench = Bench(dut, seed=11)
    await bench.start()
    bench.configure(1, children=3, window_log2=2)

    done = await complete_chunk(bench, 1, 100, 3)
    assert done.dec["meta"]["kind"] == C["PK_DOWN_RESULT"]

    # right behind the last contribution the slot is COMPLETING
    behind = await bench.hdr(1, 100, 1, retransmit=1)
    assert reason(behind) == C["DROP_DUPLICATE"] and behind.copy is None
    assert len(behind.events) == 1 and behind.events[0]["retransmit"]

    await send(bench, 1, 100)
    assert state(bench, 1, 100) == "HOLD"

    answered = await bench.hdr(1, 100, 1, retransmit=1)
    assert reason(answered) == C["DROP_RETRANSMIT"]
    assert answered.copy["meta"]["kind"] == C["PK_COPY"]
    assert answered.copy["meta"]["dest"] == 0x41 and answered.copy["meta"]["child"] == 1

    # the T flag changes no decision
    # an answered retransmission counts once, through its drop reason
    untagged = await bench.hdr(1, 100, 0)
    assert untagged.copy is not None and len(untagged.events) == 1

    receipts = [await bench.hdr(1, 104, child) for child in range(3)]
    assert all(r.spawn["kind"] == C["OK_ACK"] for r in receipts)
    for receipt in receipts[:2]:
        assert (await bench.feed(receipt)).spawn is None

    proven = await bench.hdr(1, 100, 0, retransmit=1)
    assert reason(proven) == C["DROP_DUPLICATE"] and proven.copy is None
    waiting = await bench.hdr(1, 100, 2, retransmit=1)
    assert waiting.copy is not None

    last = await bench.feed(receipts[2])
    assert last.spawn["kind"] == C["OK_RELEASE"]
    assert last.spawn["target"]["mark"] == C["MARK_NONE"]
    assert last.dl["armed"] == 0

    # release decided, not yet executed by stage A
    racing = await bench.hdr(1, 100, 1, retransmit=1)
    assert reason(racing) == C["DROP_STALE_CHUNK"] and racing.copy is None

    await bench.feed(last)
    late = await bench.hdr(1, 100, 1, retransmit=1)
    assert reason(late) == C["DROP_STALE_CHUNK"] and late.notify is None
    await bench.settle()


@cocotb.test()
async def dropped_contribution_proves_receipt(dut):
    """S + W dropped for lack of a slot still clears the sender's bit in S."""
    bench = Bench(dut, seed=12)
    await bench.start()
    bench.configure(2, children=2, window_log2=3)

    await complete_chunk(bench, 2, 0, 2)
    await send(bench, 2, 0)

    no_slot = await bench.hdr(2, 8, 0, force="DROP_NO_SLOT")
    assert reason(no_slot) == C["DROP_NO_SLOT"] and no_slot.dec["accept"] == 0
    assert no_slot.spawn["kind"] == C["OK_ACK"]
    assert (await bench.feed(no_slot)).spawn is None

    # a header rejected before the window map proves nothing
    epoch = await bench.hdr(2, 8, 1, force="DROP_STALE_EPOCH")
    assert epoch.spawn is None

    draining = await bench.hdr(2, 8, 1, force="DROP_DRAINING")
    release = await bench.feed(draining)
    assert release.spawn["kind"] == C["OK_RELEASE"]
    await bench.feed(release)
    await bench.settle()


@cocotb.test()
async def single_child_completes_at_once(dut):
    """A group of one child completes on its first contribution."""
    bench = Bench(dut, seed=13)
    await bench.start()
    bench.configure(3, children=1, window_log2=1)

    first = await bench.hdr(3, 5, 0)
    assert first.dec["accept"] and first.dec["overwrite"] and first.dec["complete"]
    assert first.dl["armed"] == 0

    bench.now = 40
    sent = await send(bench, 3, 5)
    assert sent.dl["armed"] == 1 and sent.dl["deadline"] == 60

    copy = await bench.hdr(3, 5, 0, retransmit=1)
    assert copy.copy is not None

    nxt = await bench.hdr(3, 7, 0)
    assert nxt.dec["complete"] and nxt.spawn["kind"] == C["OK_ACK"]
    release = await bench.feed(nxt)
    assert release.spawn["kind"] == C["OK_RELEASE"]
    await bench.feed(release)
    await bench.settle()


# ============================================================================
# Inner node
# ============================================================================

@cocotb.test()
async def parent_result_path(dut):
    """Partial up, re-sends limited by the interval, parent's result down."""
    bench = Bench(dut, seed=14)
    await bench.start()
    bench.configure(4, children=2, window_log2=2, is_root=0, resend_interval=3, wait_timeout=30)
    bench.now = 1000

    await bench.hdr(4, 20, 0)
    early = await bench.hdr(4, 20, 0, result=1)
    assert reason(early) == C["DROP_RESULT_UNEXPECTED"]

    done = await bench.hdr(4, 20, 1)
    meta = done.dec["meta"]
    assert meta["kind"] == C["PK_UP_PARTIAL"] and meta["mcast"] == 0
    assert meta["dest"] == 9 and meta["child"] == 3

    completing = await bench.hdr(4, 20, 0, result=1)
    assert reason(completing) == C["DROP_RESULT_UNEXPECTED"]

    sent = await send(bench, 4, 20)
    assert state(bench, 4, 20) == "WAIT_PARENT" and sent.dl["deadline"] == 1030

    quick = await bench.hdr(4, 20, 0, retransmit=1)
    assert reason(quick) == C["DROP_RETRANSMIT"] and quick.copy is None
    bench.now = 1002
    assert (await bench.hdr(4, 20, 1, retransmit=1)).copy is None
    bench.now = 1003
    resend = await bench.hdr(4, 20, 1, retransmit=1)
    assert resend.copy["meta"]["kind"] == C["PK_UP_RESEND"]
    assert resend.copy["meta"]["dest"] == 9 and resend.copy["meta"]["child"] == 3
    assert (await bench.hdr(4, 20, 0)).copy is None

    wrong = await bench.hdr(4, 20, 0, result=1, length=512)
    assert reason(wrong) == C["DROP_MISMATCH"]

    result = await bench.hdr(4, 20, 0, result=1)
    assert result.dec["accept"] and result.dec["overwrite"] and result.dec["complete"]
    assert result.dec["meta"]["kind"] == C["PK_DOWN_RESULT"] and result.dl["armed"] == 0
    assert reason(await bench.hdr(4, 20, 1)) == C["DROP_DUPLICATE"]

    bench.now = 1010
    hold = await send(bench, 4, 20)
    assert state(bench, 4, 20) == "HOLD" and hold.dl["deadline"] == 1030

    receipts = [await bench.hdr(4, 24, child) for child in range(2)]
    await bench.feed(receipts[0])
    release = await bench.feed(receipts[1])
    assert release.spawn["kind"] == C["OK_RELEASE"]

    # an interval of 0 re-sends on every retransmission
    bench.configure(5, children=1, window_log2=1, is_root=0, resend_interval=0)
    await bench.hdr(5, 0, 0)
    await send(bench, 5, 0)
    for _ in range(3):
        assert (await bench.hdr(5, 0, 0, retransmit=1)).copy is not None
    await bench.settle()


@cocotb.test()
async def sent_into_empty_hold(dut):
    """Receipts that arrive in COMPLETING make the sent op release at once."""
    bench = Bench(dut, seed=15)
    await bench.start()
    bench.configure(6, children=2, window_log2=2)

    await complete_chunk(bench, 6, 0, 2)
    receipts = [await bench.hdr(6, 4, child) for child in range(2)]
    for receipt in receipts:
        assert (await bench.feed(receipt)).spawn is None
    assert state(bench, 6, 0) == "COMPLETING"

    sent = await send(bench, 6, 0)
    assert sent.spawn["kind"] == C["OK_RELEASE"] and sent.dl["armed"] == 0
    await bench.feed(sent)
    await bench.settle()


# ============================================================================
# Expiry and poison
# ============================================================================

@cocotb.test()
async def expiry_in_each_state(dut):
    """ACCUM and WAIT_PARENT abort, HOLD releases quietly, COMPLETING never expires."""
    bench = Bench(dut, seed=16)
    await bench.start()
    bench.configure(7, children=2, window_log2=2, acc_timeout=5)
    bench.configure(8, children=1, window_log2=2, is_root=0, wait_timeout=8)
    bench.configure(9, children=1, window_log2=2, acc_timeout=0)
    stage_a = bench.stage_a

    # ACCUM, across the wrap of the tick counter
    bench.now = TICKS - 3
    await bench.hdr(7, 0, 0)
    bench.now = TICKS - 1
    assert (await bench.op(stage_a.ref("OK_EXPIRE", slot_of(bench, 7, 0)))).spawn is None
    bench.now = 1
    assert (await bench.op(stage_a.ref("OK_EXPIRE", slot_of(bench, 7, 0)))).spawn is None
    bench.now = 2
    expired = await bench.op(stage_a.ref("OK_EXPIRE", slot_of(bench, 7, 0)))
    assert expired.notify["status"] == C["NT_TIMEOUT"] and expired.notify["mcast"] == 1
    assert expired.spawn["target"]["mark"] == C["MARK_TIMEOUT"]
    assert expired.events[0]["fault"] == C["EV_TIMEOUT"]
    slot = slot_of(bench, 7, 0)
    assert (await bench.op(stage_a.ref("OK_EXPIRE", slot))).spawn is None
    await bench.feed(expired)
    late = await bench.hdr(7, 0, 1, retransmit=1)
    assert late.notify["status"] == C["NT_TIMEOUT"] and late.notify["mcast"] == 0
    assert late.notify["dest"] == 0x41 and late.notify["child"] == 1

    # WAIT_PARENT
    bench.now = 100
    await bench.hdr(8, 0, 0)
    await send(bench, 8, 0)
    bench.now = 107
    assert (await bench.op(stage_a.ref("OK_EXPIRE", slot_of(bench, 8, 0)))).spawn is None
    bench.now = 108
    waited = await bench.op(stage_a.ref("OK_EXPIRE", slot_of(bench, 8, 0)))
    assert waited.notify["status"] == C["NT_TIMEOUT"]
    await bench.feed(waited)

    # HOLD
    bench.configure(7, children=2, window_log2=2, acc_timeout=5)
    await complete_chunk(bench, 7, 1, 2)
    bench.now = 200
    # COMPLETING never expires, however late
    assert (await bench.op(stage_a.ref("OK_EXPIRE", slot_of(bench, 7, 1)))).spawn is None
    await send(bench, 7, 1)
    bench.now = 205
    quiet = await bench.op(stage_a.ref("OK_EXPIRE", slot_of(bench, 7, 1)))
    assert quiet.notify is None and quiet.spawn["target"]["mark"] == C["MARK_EXPIRED"]
    assert quiet.events[0]["fault"] == C["EV_EXPIRED"]
    await bench.feed(quiet)
    late = await bench.hdr(7, 1, 0, retransmit=1)
    assert late.notify["status"] == C["NT_EXPIRED"]

    # a timeout of 0 never arms
    first = await bench.hdr(9, 0, 0)
    assert first.dl["armed"] == 0
    bench.now = 30000
    await send(bench, 9, 0)
    assert (await bench.op(stage_a.ref("OK_EXPIRE", slot_of(bench, 9, 0)))).spawn is None
    await bench.settle()


@cocotb.test()
async def poison_in_each_state(dut):
    """Poison aborts ACCUM, COMPLETING, WAIT_PARENT and HOLD, and nothing else."""
    bench = Bench(dut, seed=17)
    await bench.start()
    bench.configure(10, children=2, window_log2=2)
    bench.configure(11, children=1, window_log2=2, is_root=0)
    stage_a = bench.stage_a
    poison = C["NT_POISON"]

    async def hit(group, seq, why=poison):
        return await bench.op(stage_a.ref("OK_POISON", slot_of(bench, group, seq), reason=why))

    await bench.hdr(10, 0, 0)
    accum = await hit(10, 0)
    assert accum.notify["status"] == poison and accum.notify["dest"] == 0x1234
    assert accum.spawn["target"]["mark"] == C["MARK_POISON"]
    assert accum.events[0]["fault"] == C["EV_POISON_ABORT"]
    assert (await hit(10, 0)).spawn is None
    await bench.feed(accum)

    await complete_chunk(bench, 10, 1, 2)
    assert (await hit(10, 1)).notify is not None

    await bench.hdr(11, 0, 0)
    await send(bench, 11, 0)
    assert state(bench, 11, 0) == "WAIT_PARENT"
    assert (await hit(11, 0)).notify is not None

    await complete_chunk(bench, 10, 2, 2)
    await send(bench, 10, 2)
    assert (await hit(10, 2)).notify is not None

    # framing abort: notification and mark, no poison event
    await bench.hdr(10, 3, 1)
    framing = await hit(10, 3, C["NT_FRAMING"])
    assert framing.notify["status"] == C["NT_FRAMING"] and not framing.events
    assert framing.spawn["target"]["mark"] == C["MARK_FRAMING"]
    await bench.feed(framing)

    # a free slot
    free = next(s for s in range(SLOTS) if bench.model.state(s) == "FREE")
    ignored = await bench.op(stage_a.ref("OK_POISON", free, reason=poison))
    assert ignored.spawn is None and ignored.notify is None
    await bench.settle()


# ============================================================================
# Generation, walks and header drops
# ============================================================================

@cocotb.test()
async def stale_generation_ignored(dut):
    """Ops carrying an old generation change nothing."""
    bench = Bench(dut, seed=18)
    await bench.start()
    bench.configure(12, children=2, window_log2=2, is_root=0)
    stage_a = bench.stage_a

    await complete_chunk(bench, 12, 0, 2)
    slot = slot_of(bench, 12, 0)
    old = (stage_a.gen[slot] - 1) & 0xFF
    for kind in ("OK_SENT", "OK_POISON", "OK_EXPIRE", "OK_ACK"):
        expect = await bench.op(stage_a.ref(kind, slot, gen=old, reason=C["NT_POISON"]))
        assert expect.spawn is None and expect.dl is None and expect.notify is None
    assert state(bench, 12, 0) == "COMPLETING"

    await send(bench, 12, 0)
    hdr = stage_a.header(12, bench_header(bench, 12, 0, 1, retransmit=1))
    hdr["gen"] = old
    assert reason(await bench.op(hdr)) == C["DROP_STALE_CHUNK"]
    result = stage_a.header(12, bench_header(bench, 12, 0, 0, result=1))
    result["gen"] = old
    assert reason(await bench.op(result)) == C["DROP_RESULT_UNEXPECTED"]

    walk = stage_a.walk(12, 0)
    walk["gen"] = old
    assert (await bench.op(walk)).spawn is None

    release = stage_a.ref("OK_RELEASE", slot, gen=old)
    release.update(slot_valid=1, slot=slot, gen=old)
    await bench.op(release)
    assert state(bench, 12, 0) == "WAIT_PARENT"
    await bench.settle()


def bench_header(bench, group, seq, child, **fields):
    from tracker_bench import header
    return header(group, seq, child, bench.stage_a.cfgs[group], **fields)


@cocotb.test()
async def abort_walk(dut):
    """A walk releases any owned state without a notification."""
    bench = Bench(dut, seed=19)
    await bench.start()
    bench.configure(13, children=2, window_log2=3, is_root=0)

    await bench.hdr(13, 0, 0)
    await complete_chunk(bench, 13, 1, 2)
    await complete_chunk(bench, 13, 2, 2)
    await send(bench, 13, 2)
    await complete_chunk(bench, 13, 3, 2)
    await send(bench, 13, 3)
    await bench.hdr(13, 3, 0, result=1)
    await send(bench, 13, 3)
    states = [state(bench, 13, seq) for seq in range(4)]
    assert states == ["ACCUM", "COMPLETING", "WAIT_PARENT", "HOLD"]

    releases = []
    for seq in range(4):
        walked = await bench.op(bench.stage_a.walk(13, seq))
        assert walked.spawn["target"]["mark"] == C["MARK_NONE"]
        assert walked.notify is None and not walked.events
        releases.append(walked)
    again = await bench.op(bench.stage_a.walk(13, 0))
    assert again.spawn is None
    for walked in releases:
        await bench.feed(walked)
    await bench.settle()


@cocotb.test()
async def duplicates_and_mismatch(dut):
    """Duplicates in ACCUM and HOLD, and contributions that differ from the chunk."""
    bench = Bench(dut, seed=20)
    await bench.start()
    bench.configure(14, children=3, window_log2=2)

    await bench.hdr(14, 0, 0)
    assert reason(await bench.hdr(14, 0, 0)) == C["DROP_DUPLICATE"]
    assert reason(await bench.hdr(14, 0, 1, opcode=C["RED_MAX"])) == C["DROP_MISMATCH"]
    assert reason(await bench.hdr(14, 0, 1, dtype=C["DT_FP16"])) == C["DROP_MISMATCH"]
    assert reason(await bench.hdr(14, 0, 1, length=2)) == C["DROP_MISMATCH"]
    assert (await bench.hdr(14, 0, 1)).dec["accept"] == 1
    assert (await bench.hdr(14, 0, 2)).dec["complete"] == 1
    await send(bench, 14, 0)
    receipt = await bench.hdr(14, 4, 2)
    await bench.feed(receipt)
    assert reason(await bench.hdr(14, 0, 2, retransmit=1)) == C["DROP_DUPLICATE"]
    await bench.settle()


# ============================================================================
# Chunk identity
# ============================================================================

@cocotb.test()
async def lap_alias_is_stale(dut):
    """A header 16 laps away shares the copy and lap but not the chunk sequence."""
    bench = Bench(dut, seed=22)
    await bench.start()
    bench.configure(15, children=2, window_log2=0)
    bench.configure(16, children=1, window_log2=0, is_root=0)

    await bench.hdr(15, 5, 0)
    for seq in (5 - 32, 5 + 32, 5 - 64):
        late = await bench.hdr(15, seq, 1, alias=5)
        assert reason(late) == C["DROP_STALE_CHUNK"] and late.dec["accept"] == 0
        notice = late.notify
        assert notice["status"] == C["NT_STALE"] and notice["mcast"] == 0
        assert notice["dest"] == 0x41 and notice["seq"] == seq & SEQ_MASK
    # the real contribution of that child is still taken
    real = await bench.hdr(15, 5, 1)
    assert real.dec["accept"] == 1 and real.dec["complete"] == 1

    # a parent's result for another chunk
    await bench.hdr(16, 9, 0)
    await send(bench, 16, 9)
    wrong = await bench.hdr(16, 9 + 32, 0, result=1, alias=9)
    assert reason(wrong) == C["DROP_RESULT_UNEXPECTED"] and wrong.notify is None
    result = await bench.hdr(16, 9, 0, result=1)
    assert result.dec["accept"] == 1 and result.dec["overwrite"] == 1
    await bench.settle()


@cocotb.test()
async def receipt_of_another_chunk(dut):
    """A receipt clears a bit only in the chunk S - W that it names."""
    bench = Bench(dut, seed=23)
    await bench.start()
    bench.configure(17, children=2, window_log2=1)
    stage_a = bench.stage_a

    await complete_chunk(bench, 17, 0, 2)
    await send(bench, 17, 0)
    slot = slot_of(bench, 17, 0)
    for wrong in (-64, 2, 1 << 31):
        ack = stage_a.ref("OK_ACK", slot)
        ack["op"]["hdr"]["seq"] = wrong & SEQ_MASK
        assert (await bench.op(ack)).spawn is None
    copy = await bench.hdr(17, 0, 0, retransmit=1)
    assert copy.copy is not None, "a receipt for another chunk cleared the bit"

    receipts = [await bench.hdr(17, 2, child) for child in range(2)]
    assert receipts[0].spawn["hdr"]["seq"] == 0
    await bench.feed(receipts[0])
    release = await bench.feed(receipts[1])
    assert release.spawn["kind"] == C["OK_RELEASE"]
    await bench.feed(release)
    await bench.settle()


@cocotb.test()
async def resend_interval_across_wrap(dut):
    """The re-send interval holds across the wrap of the tick counter and at its largest."""
    bench = Bench(dut, seed=24)
    await bench.start()
    bench.configure(18, children=1, window_log2=0, is_root=0, resend_interval=3,
                    wait_timeout=0)
    bench.configure(19, children=1, window_log2=0, is_root=0, resend_interval=0xFFFF,
                    wait_timeout=0)

    async def resent(group, now):
        bench.now = now % TICKS
        return (await bench.hdr(group, 0, 0, retransmit=1)).copy is not None

    bench.now = TICKS - 2
    await bench.hdr(18, 0, 0)
    await send(bench, 18, 0)
    assert [await resent(18, now) for now in (TICKS - 1, 0, 1, 3, 4)] == \
        [False, False, True, False, True]

    bench.now = 100
    await bench.hdr(19, 0, 0)
    await send(bench, 19, 0)
    start = 100 + 0xFFFF
    assert [await resent(19, now) for now in (start - 1, start, start + 0xFFFE, start + 0xFFFF)] \
        == [False, True, False, True]
    # long after the last re-send, short of a full turn of the counter
    assert await resent(19, start + 0xFFFF + TICKS - 1)
    await bench.settle()


# ============================================================================
# Random traffic
# ============================================================================

@cocotb.test()
async def random_traffic(dut):
    """Mixed traffic on several groups against the model, fixed seed."""
    bench = Bench(dut, seed=21)
    await bench.start()
    rng = bench.rng
    stage_a = bench.stage_a
    groups = {
        20: dict(children=3, window_log2=2, is_root=1, acc_timeout=6),
        21: dict(children=2, window_log2=1, is_root=0, wait_timeout=5, resend_interval=1),
        22: dict(children=64, window_log2=3, is_root=1, acc_timeout=0),
        23: dict(children=1, window_log2=0, is_root=0, resend_interval=0),
        24: dict(children=5, window_log2=2, is_root=0, acc_timeout=3, wait_timeout=3),
    }
    for group, fields in groups.items():
        bench.configure(group, **fields)
    base = {group: 0 for group in groups}
    spawns = []

    async def issue(a2t):
        expect = await bench.op(a2t)
        if expect.spawn is not None:
            spawns.append((expect.spawn, expect.sample))
        return expect

    for _ in range(4000):
        bench.spacing = rng.choice((2, 2, 2, 3, 5) if ISSUE_GAP == 2 else (1, 1, 1, 1, 1))
        if rng.random() < 0.05:
            bench.now = (bench.now + rng.randrange(1, 4)) & 0xFFFF
        ready = ready_spawns(bench, spawns)
        if ready and rng.random() < 0.8:
            expect = await issue_spawn(bench, spawns, rng.choice(ready))
            if expect.spawn is not None:
                spawns.append((expect.spawn, expect.sample))
            continue

        group = rng.choice(list(groups))
        cfg = stage_a.cfgs[group]
        window = 1 << cfg["window_log2"]
        owned = [(key, slot) for key, slot in stage_a.owner.items() if key[0] == group]
        pick = rng.random()
        if pick < 0.03 and owned:
            # a lap alias of an owned chunk
            key, _ = rng.choice(owned)
            seq = key[1] + rng.choice((-1, 1)) * 32 * window
            hdr = bench_header(bench, group, seq, rng.randrange(cfg["children"]),
                               result=int(not cfg["is_root"] and rng.random() < 0.3))
            await issue(stage_a.header(group, hdr, alias=key[1]))
        elif pick < 0.55:
            seq = base[group] + rng.randrange(2 * window)
            if rng.random() < 0.1:
                base[group] += window
            child = rng.randrange(cfg["children"])
            extra = {}
            if rng.random() < 0.03:
                extra["length"] = 512
            force = None
            if rng.random() < 0.04:
                force = rng.choice(("DROP_NO_SLOT", "DROP_DRAINING", "DROP_STALE_EPOCH",
                                    "DROP_GROUP_ABORTING", "DROP_BAD_CHILD"))
            hdr = bench_header(bench, group, seq, child, retransmit=int(rng.random() < 0.2),
                               **extra)
            await issue(stage_a.header(group, hdr, force=force))
        elif pick < 0.65 and not cfg["is_root"] and owned:
            key, _ = rng.choice(owned)
            await issue(stage_a.header(group, bench_header(bench, group, key[1], 0, result=1)))
        elif pick < 0.8 and owned:
            completing = [slot for _, slot in owned if bench.model.state(slot) == "COMPLETING"]
            if completing:
                await issue(stage_a.ref("OK_SENT", rng.choice(completing)))
        elif pick < 0.9 and owned:
            _, slot = rng.choice(owned)
            await issue(stage_a.ref("OK_EXPIRE", slot))
        elif pick < 0.95 and owned:
            _, slot = rng.choice(owned)
            why = rng.choice((C["NT_POISON"], C["NT_FRAMING"]))
            gen = stage_a.gen[slot] if rng.random() < 0.8 else rng.getrandbits(8)
            await issue(stage_a.ref("OK_POISON", slot, gen=gen, reason=why))
        elif owned:
            key, _ = rng.choice(owned)
            await issue(stage_a.walk(group, key[1]))

    while spawns:
        expect = await issue_spawn(bench, spawns, len(spawns) - 1)
        if expect.spawn is not None:
            spawns.append((expect.spawn, expect.sample))
    await bench.settle()

    wanted = ["accept", "complete", "DROP_DUPLICATE", "DROP_RETRANSMIT", "DROP_STALE_CHUNK",
              "DROP_MISMATCH", "DROP_RESULT_UNEXPECTED", "DROP_NO_SLOT", "PK_COPY",
              "PK_UP_RESEND", "PK_UP_PARTIAL", "PK_DOWN_RESULT", "late notification",
              "STALE notification",
              "MARK_NONE", "MARK_TIMEOUT", "MARK_EXPIRED", "MARK_POISON", "MARK_FRAMING"]
    missing = [name for name in wanted if bench.tally[name] == 0]
    dut._log.info("random traffic: %d outputs checked, %s", bench.checked, dict(bench.tally))
    assert not missing, f"random traffic never reached {missing}"
    if ISSUE_GAP == 1:
        assert bench.tally["back to back"] > 3000, "too few ops issued in consecutive cycles"


# ============================================================================
# Child order
# ============================================================================

def ordered(bench, group, **fields):
    return bench.configure(group, child_order=1, **fields)


@cocotb.test()
async def ordered_folds_in_child_order(dut):
    """Folds in child order, duplicates and mismatches from stage A, normal chunks of the group."""
    bench = Bench(dut, seed=31)
    await bench.start()
    ordered(bench, 30, children=3, window_log2=2)

    first = await bench.hdr(30, 0, 0)
    assert first.dec["accept"] and first.dec["overwrite"] and not first.dec["complete"]
    assert first.dec["slot"] == slot_of(bench, 30, 0) and not first.park_event
    assert reason(await bench.hdr(30, 0, 0, retransmit=1)) == C["DROP_DUPLICATE"]
    assert reason(await bench.hdr(30, 0, 1, length=512)) == C["DROP_MISMATCH"]
    second = await bench.hdr(30, 0, 1)
    assert second.dec["accept"] and not second.dec["overwrite"]
    last = await bench.hdr(30, 0, 2)
    assert last.dec["complete"] and last.dec["meta"]["kind"] == C["PK_DOWN_RESULT"]
    assert state(bench, 30, 0) == "COMPLETING"
    assert reason(await bench.hdr(30, 0, 1, retransmit=1)) == C["DROP_DUPLICATE"]
    await send(bench, 30, 0)
    copy = await bench.hdr(30, 0, 2, retransmit=1)
    assert reason(copy) == C["DROP_RETRANSMIT"] and copy.copy is not None

    # INT32 sums and max chunks of the group complete on their last arrival
    for seq, fields in ((1, dict(dtype=C["DT_INT32"])), (2, dict(opcode=C["RED_MAX"]))):
        for child in (2, 0):
            assert (await bench.hdr(30, seq, child, **fields)).dec["accept"]
        done = await bench.hdr(30, seq, 1, **fields)
        assert done.dec["complete"] and not bench.model.pending
    await bench.settle()


@cocotb.test()
async def reverse_order_parks_and_replays(dut):
    """Children 3, 2 and 1 park, child 0 folds, and three replays complete the chunk."""
    bench = Bench(dut, seed=32)
    await bench.start()
    ordered(bench, 31, children=4, window_log2=2)

    opened = await bench.hdr(31, 8, 3)
    chunk = slot_of(bench, 31, 8)
    assert opened.park_event and opened.dec["accept"] and opened.dec["overwrite"]
    assert opened.dec["slot"] != chunk and not opened.dec["complete"]
    assert state(bench, 31, 8) == "ACCUM"
    parks = [opened.dec["slot"]]
    for child in (1, 2):
        parked = await bench.hdr(31, 8, child)
        assert parked.park_event and parked.dec["slot"] not in parks + [chunk]
        parks.append(parked.dec["slot"])
    assert reason(await bench.hdr(31, 8, 2, retransmit=1)) == C["DROP_DUPLICATE"]
    assert reason(await bench.hdr(31, 8, 3, dtype=C["DT_FP16"])) == C["DROP_MISMATCH"]

    fold = await bench.hdr(31, 8, 0)
    assert fold.dec["accept"] and fold.dec["overwrite"] and not fold.dec["complete"]
    assert bench.model.pending == {chunk: (31, bench.stage_a.gen[chunk])}

    # each replay folds the next parked child and sets the bit again
    for child in (1, 2, 3):
        replayed = await bench.replay()
        dec = replayed.dec
        assert dec["replay"] and dec["accept"] and dec["slot"] == chunk and replayed.replay_event
        assert dec["park_valid"] and dec["last_row"] == 7 and dec["dtype"] == C["DT_BF16"]
        assert dec["complete"] == (child == 3)
        assert (await bench.prel(replayed)).dec is None
    assert dec["meta"]["kind"] == C["PK_DOWN_RESULT"] and not bench.model.pending
    assert state(bench, 31, 8) == "COMPLETING"
    assert not bench.taken
    assert reason(await bench.hdr(31, 8, 2, retransmit=1)) == C["DROP_DUPLICATE"]
    await bench.settle()


@cocotb.test()
async def replay_rejected_and_withdrawn(dut):
    """Stale replays, a replay whose chunk is released on its way, and the pending bit cleared
    by the release."""
    bench = Bench(dut, seed=33)
    await bench.start()
    ordered(bench, 32, children=3, window_log2=2, is_root=0)
    stage_a = bench.stage_a

    await bench.hdr(32, 0, 1)
    await bench.hdr(32, 0, 0)
    chunk = slot_of(bench, 32, 0)
    request = await bench.take_replay()
    assert request == dict(group=32, slot=chunk, gen=stage_a.gen[chunk])

    # a copy of the request under an older generation, and one with no child parked
    stale = await bench.op(stage_a.replay(dict(request, gen=(request["gen"] - 1) & 0xFF)))
    assert stale.dec["replay"] and not stale.dec["accept"] and not stale.dec["park_valid"]
    assert not stale.replay_event and stale.spawn is None and not stale.events
    taken = await bench.replay(request)
    assert taken.dec["accept"] and taken.dec["park_valid"] and not taken.dec["complete"]
    await bench.prel(taken)
    again = await bench.op(stage_a.replay(request))
    assert not again.dec["accept"] and not again.dec["park_valid"]
    last = await bench.hdr(32, 0, 2)
    assert last.dec["complete"] and last.dec["meta"]["kind"] == C["PK_UP_PARTIAL"]
    await bench.settle()

    # the release of a chunk withdraws its waiting replay
    bench.take_replays = False
    await bench.hdr(32, 1, 1)
    await bench.hdr(32, 1, 2)
    await bench.hdr(32, 1, 0)
    chunk = slot_of(bench, 32, 1)
    for _ in range(6):
        await RisingEdge(dut.clk)
    assert int(dut.replay_valid.value) == 1
    poison = await bench.op(stage_a.ref("OK_POISON", chunk, reason=C["NT_POISON"]))
    assert poison.spawn["kind"] == C["OK_RELEASE"] and not bench.model.pending
    for _ in range(6):
        await RisingEdge(dut.clk)
    assert int(dut.replay_valid.value) == 0, "replay still offered after its chunk's release"

    # a replay taken just before the release: stage A takes it, the tracker does not
    late = await bench.op(stage_a.replay(dict(group=32, slot=chunk, gen=stage_a.gen[chunk])))
    assert late.replay_event and late.dec["park_valid"] and not late.dec["accept"]
    assert not late.dec["complete"]
    await bench.prel(late)
    await bench.feed(poison)
    bench.take_replays = True
    await bench.settle(cycles=16)
    assert not bench.taken


@cocotb.test()
async def fold_proves_receipt_and_replays(dut):
    """A fold that proves receipt of chunk S spawns the ack and keeps the replay."""
    bench = Bench(dut, seed=34)
    await bench.start()
    ordered(bench, 33, children=2, window_log2=1)

    await complete_chunk(bench, 33, 4, 2)
    await send(bench, 33, 4)
    assert state(bench, 33, 4) == "HOLD"

    opened = await bench.hdr(33, 6, 1)
    assert opened.park_event and opened.spawn["kind"] == C["OK_ACK"]
    fold = await bench.hdr(33, 6, 0)
    assert fold.spawn["kind"] == C["OK_ACK"] and fold.spawn["hdr"]["seq"] == 4
    assert fold.dec["accept"] and bench.model.pending

    # acks of S are queued behind the replay; S is released once both arrive
    request = await bench.take_replay()
    assert request["slot"] == slot_of(bench, 33, 6)
    assert (await bench.feed(opened)).spawn is None
    release = await bench.feed(fold)
    assert release.spawn["kind"] == C["OK_RELEASE"]
    replayed = await bench.replay(request)
    assert replayed.dec["accept"] and replayed.dec["complete"]
    await bench.prel(replayed)
    await bench.feed(release)
    await bench.settle()


@cocotb.test()
async def parks_without_room(dut):
    """A park or an opening park without room is a NO_SLOT drop with no park."""
    bench = Bench(dut, seed=35)
    await bench.start()
    ordered(bench, 34, children=3, window_log2=2)
    bench.stage_a.park_room[34] = 0

    opened = await bench.hdr(34, 0, 2)
    assert reason(opened) == C["DROP_NO_SLOT"] and not opened.park_event
    await bench.hdr(34, 0, 0)
    refused = await bench.hdr(34, 0, 2)
    assert reason(refused) == C["DROP_NO_SLOT"] and not refused.park_event
    bench.stage_a.park_room[34] = 1
    parked = await bench.hdr(34, 0, 2)
    assert parked.park_event
    fold = await bench.hdr(34, 0, 1)
    assert fold.dec["accept"] and not fold.dec["complete"]
    replayed = await bench.replay()
    assert replayed.dec["complete"]
    await bench.prel(replayed)
    await bench.settle()


@cocotb.test()
async def replays_picked_in_rotation(dut):
    """Many chunks with a waiting replay are each offered once, whatever their slots."""
    bench = Bench(dut, seed=36)
    await bench.start()
    bench.take_replays = False
    groups = range(40, 48)
    for group in groups:
        ordered(bench, group, children=3, window_log2=3)
    for group in groups:
        for seq in range(2):
            await bench.hdr(group, seq, 2)
            await bench.hdr(group, seq, 1)
            await bench.hdr(group, seq, 0)
    waiting = dict(bench.model.pending)
    assert len(waiting) == 16

    bench.take_replays = True
    bench.take_chance = 0.5
    seen = []
    for _ in waiting:
        request = await bench.take_replay(cycles=100)
        seen.append(request["slot"])
        replayed = await bench.replay(request)
        assert replayed.dec["accept"] and not replayed.dec["complete"]
        await bench.prel(replayed)
    assert sorted(seen) == sorted(waiting)

    # the second replays complete every chunk
    for _ in waiting:
        replayed = await bench.replay(await bench.take_replay(cycles=100))
        assert replayed.dec["complete"]
        await bench.prel(replayed)
    await bench.settle()


@cocotb.test()
async def random_child_order(dut):
    """Child-order and normal groups in random arrival order with replays and their
    parking releases in flight, against the model, fixed seed."""
    bench = Bench(dut, seed=37)
    await bench.start()
    rng = bench.rng
    stage_a = bench.stage_a
    groups = {
        50: dict(children=4, window_log2=1, is_root=1, acc_timeout=0),
        51: dict(children=3, window_log2=2, is_root=0, wait_timeout=6, resend_interval=1),
        52: dict(children=1, window_log2=0, is_root=1),
        53: dict(children=6, window_log2=1, is_root=1, acc_timeout=4),
        54: dict(children=3, window_log2=1, is_root=1, child_order=0),
    }
    for group, fields in groups.items():
        bench.configure(group, **dict(dict(child_order=1), **fields))
    base = {group: 0 for group in groups}
    spawns = []
    ends = []
    bench.take_chance = 0.6

    async def issue(a2t):
        expect = await bench.op(a2t)
        if expect.spawn is not None:
            spawns.append((expect.spawn, expect.sample))
        if expect.dec is not None and expect.dec["replay"] and expect.dec["park_valid"]:
            ends.append(expect)
        return expect

    def shape(group, seq):
        # every chunk has one shape, and one in eight is an INT32 sum or a max
        pick = (seq * 7 + group) % 8
        if pick == 3:
            return dict(dtype=C["DT_INT32"])
        if pick == 5:
            return dict(opcode=C["RED_MAX"])
        if pick == 6:
            return dict(dtype=C["DT_FP32"], length=200, last_row=1)
        return {}

    for _ in range(5000):
        bench.spacing = rng.choice((2, 2, 2, 3, 4) if ISSUE_GAP == 2 else (1, 1, 1, 1, 1))
        if rng.random() < 0.04:
            bench.now = (bench.now + 1) & 0xFFFF
        roll = rng.random()
        ready = ready_spawns(bench, spawns)
        if ready and roll < 0.3:
            expect = await issue_spawn(bench, spawns, rng.choice(ready))
            if expect.spawn is not None:
                spawns.append((expect.spawn, expect.sample))
            continue
        # taken replays wait a while, so that releases can overtake them
        if bench.taken and roll < 0.5 and rng.random() < 0.3:
            await issue(stage_a.replay(bench.taken.popleft()))
            continue
        if ends and roll < 0.6:
            await bench.prel(ends.pop(rng.randrange(len(ends))))
            continue

        group = rng.choice(list(groups))
        cfg = stage_a.cfgs[group]
        window = 1 << cfg["window_log2"]
        owned = [(key, slot) for key, slot in stage_a.owner.items() if key[0] == group]
        pick = rng.random()
        if pick < 0.65:
            seq = base[group] + rng.randrange(2 * window)
            if rng.random() < 0.08:
                base[group] += window
            fields = shape(group, seq)
            if rng.random() < 0.03:
                fields = dict(fields, length=512, last_row=3)
            force = "DROP_NO_SLOT" if rng.random() < 0.02 else None
            hdr = bench_header(bench, group, seq, rng.randrange(cfg["children"]),
                               retransmit=int(rng.random() < 0.2), **fields)
            await issue(stage_a.header(group, hdr, force=force))
        elif pick < 0.72 and not cfg["is_root"] and owned:
            key, _ = rng.choice(owned)
            await issue(stage_a.header(group, bench_header(bench, group, key[1], 0, result=1,
                                                           **shape(group, key[1]))))
        elif pick < 0.85 and owned:
            completing = [slot for _, slot in owned if bench.model.state(slot) == "COMPLETING"]
            if completing:
                await issue(stage_a.ref("OK_SENT", rng.choice(completing)))
        elif pick < 0.9 and owned:
            _, slot = rng.choice(owned)
            await issue(stage_a.ref("OK_EXPIRE", slot))
        elif pick < 0.95 and owned:
            _, slot = rng.choice(owned)
            await issue(stage_a.ref("OK_POISON", slot, reason=C["NT_POISON"]))
        elif pick < 0.97 and owned:
            key, _ = rng.choice(owned)
            await issue(stage_a.walk(group, key[1]))
        elif owned:
            # a replay copy under a random generation
            _, slot = rng.choice(owned)
            await issue(stage_a.replay(dict(group=group, slot=slot, gen=rng.getrandbits(8))))

    bench.take_chance = 1.0
    for _ in range(200):
        if spawns:
            expect = await issue_spawn(bench, spawns, len(spawns) - 1)
            if expect.spawn is not None:
                spawns.append((expect.spawn, expect.sample))
        elif bench.taken:
            await issue(stage_a.replay(bench.taken.popleft()))
        elif ends:
            await bench.prel(ends.pop())
        else:
            await bench.settle(cycles=16)
            if not (spawns or bench.taken or ends or bench.model.pending):
                break
    await bench.settle()

    # A replay that stage A takes and the tracker refuses is reached by
    # replay_rejected_and_withdrawn; random order makes it too rare to ask for here
    wanted = ["accept", "complete", "park", "replay accepted", "replay rejected",
              "completed by a replay",
              "replay taken", "DROP_DUPLICATE", "DROP_MISMATCH", "DROP_NO_SLOT",
              "DROP_STALE_CHUNK", "PK_UP_PARTIAL", "PK_DOWN_RESULT", "MARK_POISON",
              "MARK_TIMEOUT", "MARK_NONE"]
    missing = [name for name in wanted if bench.tally[name] == 0]
    dut._log.info("random child order: %d outputs checked, %s", bench.checked,
                  dict(bench.tally))
    assert not missing, f"random child order never reached {missing}"
    if ISSUE_GAP == 1:
        assert bench.tally["back to back"] > 3000, "too few ops issued in consecutive cycles"
    assert not bench.model.pending


# ============================================================================
# One op per cycle on one slot
# ============================================================================

def hdr_op(bench, group, seq, child, force=None, **fields):
    return bench.stage_a.header(group, bench_header(bench, group, seq, child, **fields),
                                force=force)


def ack_op(bench, group, seq, slot, child):
    spawn = dict(kind=C["OK_ACK"], group=group, hdr=dict(seq=seq & SEQ_MASK),
                 target=dict(slot=slot, gen=bench.stage_a.gen[slot], child=child,
                             mark=C["MARK_NONE"], reason=C["NT_NONE"]))
    return bench.stage_a.spawned(spawn)


async def back_to_back(bench, ops):
    """Issue ops in consecutive cycles and return their expectations."""
    bench.spacing = 1
    issued = [bench.submit(a2t) for a2t in ops]
    await issued[-1].done.wait()
    samples = [i.sample for i in issued]
    assert samples == list(range(samples[0], samples[0] + len(ops))), \
        f"ops issued at edges {samples}, not back to back"
    return [i.expect for i in issued]


@cocotb.test()
async def expiry_behind_completing_contribution(dut):
    """An expiry one cycle behind the contribution that completes the chunk finds the
    slot COMPLETING and does nothing."""
    bench = Bench(dut, seed=61)
    await bench.start()
    bench.configure(60, children=2, window_log2=2, acc_timeout=5)
    bench.now = 100

    opened = await bench.hdr(60, 1, 0)
    chunk = slot_of(bench, 60, 1)
    assert opened.dec["accept"] and opened.dl["armed"] and opened.dl["deadline"] == 105
    assert state(bench, 60, 1) == "ACCUM"
    for _ in range(4):
        await RisingEdge(dut.clk)

    # the sweep found the deadline passed while the slot was in ACCUM
    bench.now = 106
    last, expiry = await back_to_back(bench, [hdr_op(bench, 60, 1, 1),
                                              bench.stage_a.ref("OK_EXPIRE", chunk)])
    assert last.dec["accept"] and last.dec["complete"]
    assert expiry.dec is None and expiry.spawn is None and expiry.notify is None
    assert expiry.dl is None and not expiry.events
    assert state(bench, 60, 1) == "COMPLETING"

    # a second expiry right behind the first, then the sent op
    again, sent = await back_to_back(bench, [bench.stage_a.ref("OK_EXPIRE", chunk),
                                             bench.stage_a.ref("OK_SENT", chunk)])
    assert again.spawn is None and again.dl is None
    assert sent.dl["armed"] == 1 and state(bench, 60, 1) == "HOLD"
    await bench.settle()


@cocotb.test()
async def ops_on_one_slot_back_to_back(dut):
    """Contributions, the sent op, copies, acks and the release of one chunk, each one
    cycle behind the other."""
    bench = Bench(dut, seed=62)
    await bench.start()
    bench.configure(61, children=3, window_log2=2, acc_timeout=20)
    bench.now = 50

    # every child in consecutive cycles, a duplicate and a mismatch among them
    first, duplicate, second, mismatch, third = await back_to_back(bench, [
        hdr_op(bench, 61, 4, 0), hdr_op(bench, 61, 4, 0, retransmit=1),
        hdr_op(bench, 61, 4, 2), hdr_op(bench, 61, 4, 1, length=512),
        hdr_op(bench, 61, 4, 1)])
    chunk = slot_of(bench, 61, 4)
    assert first.dec["accept"] and first.dec["overwrite"]
    assert reason(duplicate) == C["DROP_DUPLICATE"] and duplicate.events[0]["retransmit"]
    assert second.dec["accept"] and not second.dec["overwrite"] and not second.dec["complete"]
    assert reason(mismatch) == C["DROP_MISMATCH"]
    assert third.dec["complete"] and state(bench, 61, 4) == "COMPLETING"

    # the sent op right behind the completion, a copy right behind the sent op
    sent, copy, proven, late_ack = await back_to_back(bench, [
        bench.stage_a.ref("OK_SENT", chunk), hdr_op(bench, 61, 4, 2, retransmit=1),
        ack_op(bench, 61, 4, chunk, 2), ack_op(bench, 61, 4, chunk, 0)])
    assert state(bench, 61, 4) == "HOLD" and sent.dl["armed"]
    assert reason(copy) == C["DROP_RETRANSMIT"] and copy.copy is not None
    assert proven.spawn is None and late_ack.spawn is None

    # the last receipt releases the slot, and the ops behind it see RELEASING
    last_ack, racing, sent_again = await back_to_back(bench, [
        ack_op(bench, 61, 4, chunk, 1), hdr_op(bench, 61, 4, 1, retransmit=1),
        bench.stage_a.ref("OK_SENT", chunk)])
    assert last_ack.spawn["kind"] == C["OK_RELEASE"] and last_ack.dl["armed"] == 0
    assert reason(racing) == C["DROP_STALE_CHUNK"] and racing.copy is None
    assert sent_again.dl is None and state(bench, 61, 4) == "RELEASING"

    # the release executes one cycle behind another header of the chunk, and the
    # header behind the release finds the slot free
    release = bench.submit(bench.stage_a.spawned(last_ack.spawn),
                           not_before=last_ack.sample + 8)
    await release.done.wait()
    behind, = await back_to_back(bench, [hdr_op(bench, 61, 4, 0, retransmit=1)])
    assert behind.sample == release.sample + 1
    assert reason(behind) == C["DROP_STALE_CHUNK"]
    assert bench.model.state(chunk) == "FREE"
    await bench.settle()


@cocotb.test()
async def inner_node_ops_back_to_back(dut):
    """Partial, sent op, parent's result and the second sent op in consecutive cycles."""
    bench = Bench(dut, seed=63)
    await bench.start()
    bench.configure(62, children=2, window_log2=1, is_root=0, resend_interval=0,
                    wait_timeout=9)
    bench.now = 300

    opened, partial, sent, resend, result, duplicate, down = await back_to_back(bench, [
        hdr_op(bench, 62, 6, 1), hdr_op(bench, 62, 6, 0),
        bench.stage_a.ref("OK_SENT", bench.stage_a.owner.get((62, 6), 0)),
        hdr_op(bench, 62, 6, 0, retransmit=1), hdr_op(bench, 62, 6, 0, result=1),
        hdr_op(bench, 62, 6, 1, retransmit=1),
        bench.stage_a.ref("OK_SENT", bench.stage_a.owner.get((62, 6), 0))])
    assert opened.dec["accept"] and partial.dec["complete"]
    assert partial.dec["meta"]["kind"] == C["PK_UP_PARTIAL"]
    assert sent.dl["deadline"] == 309
    assert resend.copy["meta"]["kind"] == C["PK_UP_RESEND"]
    assert result.dec["complete"] and result.dec["meta"]["kind"] == C["PK_DOWN_RESULT"]
    assert reason(duplicate) == C["DROP_DUPLICATE"]
    assert state(bench, 62, 6) == "HOLD" and down.dl["armed"] == 1
    await bench.settle()


@cocotb.test()
async def parks_replays_and_parking_releases_back_to_back(dut):
    """Parks of one chunk in consecutive cycles, then replays with the parking release
    of the replay before them and a park of another chunk in the cycles behind."""
    bench = Bench(dut, seed=64)
    await bench.start()
    ordered(bench, 63, children=4, window_log2=2)

    opened, park_two, park_one, fold = await back_to_back(bench, [
        hdr_op(bench, 63, 0, 3), hdr_op(bench, 63, 0, 2), hdr_op(bench, 63, 0, 1),
        hdr_op(bench, 63, 0, 0)])
    chunk = slot_of(bench, 63, 0)
    assert opened.park_event and park_two.park_event and park_one.park_event
    assert fold.dec["accept"] and not fold.dec["complete"]
    assert bench.model.pending == {chunk: (63, bench.stage_a.gen[chunk])}

    first = await bench.replay()
    assert first.dec["accept"] and first.dec["park_valid"] and not first.dec["complete"]
    request = await bench.take_replay()
    for _ in range(8):
        await RisingEdge(dut.clk)
    second, end_first, other = await back_to_back(bench, [
        bench.stage_a.replay(request),
        bench.stage_a.prel(first.dec["park_slot"], first.dec["park_gen"]),
        hdr_op(bench, 63, 1, 2)])
    assert second.dec["accept"] and second.replay_event and not second.dec["complete"]
    assert end_first.dec is None and other.park_event

    request = await bench.take_replay()
    for _ in range(8):
        await RisingEdge(dut.clk)
    third, end_second, duplicate = await back_to_back(bench, [
        bench.stage_a.replay(request),
        bench.stage_a.prel(second.dec["park_slot"], second.dec["park_gen"]),
        hdr_op(bench, 63, 0, 3, retransmit=1)])
    assert third.dec["complete"] and state(bench, 63, 0) == "COMPLETING"
    assert end_second.dec is None and reason(duplicate) == C["DROP_DUPLICATE"]
    await bench.prel(third)
    await bench.settle(cycles=16)
    assert not bench.model.pending


@cocotb.test()
async def retransmissions_back_to_back(dut):
    """Headers with T set in consecutive cycles, each counted as a retransmission in
    its own counter event, and fault events among them."""
    bench = Bench(dut, seed=65)
    await bench.start()
    bench.configure(64, children=4, window_log2=2, acc_timeout=3)
    bench.configure(65, children=2, window_log2=1, acc_timeout=3)
    bench.now = 10

    burst = [hdr_op(bench, 64, seq, child, retransmit=1)
             for seq in range(3) for child in range(4)]
    burst += [hdr_op(bench, 65, 0, 0, retransmit=1), hdr_op(bench, 65, 0, 0, retransmit=1)]
    expects = await back_to_back(bench, burst)
    assert all(len(e.events) == 1 and e.events[0]["retransmit"] for e in expects)
    assert all(e.dec["complete"] for e in expects[3:12:4])
    assert reason(expects[-1]) == C["DROP_DUPLICATE"]

    # an expiry and a poison in the cycles behind
    bench.now = 20
    chunk = slot_of(bench, 65, 0)
    tail = await back_to_back(bench, [
        bench.stage_a.ref("OK_EXPIRE", chunk), hdr_op(bench, 64, 3, 0, retransmit=1),
        bench.stage_a.ref("OK_POISON", slot_of(bench, 64, 3), reason=C["NT_POISON"])])
    assert tail[0].events[0]["kind"] == C["CE_ERROR"] and tail[1].events[0]["retransmit"]
    assert tail[2].events[0]["kind"] == C["CE_ERROR"]
    await bench.settle()
