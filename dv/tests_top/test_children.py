# ============================================================================
# test_children.py : groups of MAX_CHILDREN children
# ============================================================================

import numpy as np
import pyuvm

from sbr_model import arith, regs
from tb.base import SEED, SbrTest
from tb.bench import TestFailure
from tb.traffic import Job, make_payload

GROUP = 5
COPY_PORT = 0x5F
OTHER_PORT = 0x50


def int_sum(payloads):
    total = np.zeros(len(payloads[0]) // 4, dtype=np.int64)
    for payload in payloads:
        total += np.frombuffer(payload, dtype="<i4")
    return (total & 0xFFFFFFFF).astype("<u4").tobytes()


async def used_slots(test, group):
    await test.csr.write32(regs.COUNTER_GROUP, group)
    return await test.csr.read32(regs.GRP_STATUS)


@pyuvm.test()
class WidestGroup(SbrTest):
    """Child MAX_CHILDREN - 1 and child 0 as last contributors, duplicates, copies and receipts."""

    async def body(self):
        last = self.config.max_children - 1
        children = last + 1
        rng = np.random.default_rng(61 + SEED)
        await self.create(GROUP, children=children, window_log2=1, quota=4)

        # Chunk 0 completes on child 0
        sums = [make_payload(rng, arith.DT_INT32, 1024) for _ in range(children)]
        for child in range(1, children):
            self.send(GROUP, 0, child, sums[child], dtype=arith.DT_INT32)
        self.send(GROUP, 0, last, make_payload(rng, arith.DT_INT32, 1024), dtype=arith.DT_INT32)
        self.send(GROUP, 0, children, make_payload(rng, arith.DT_INT32, 1024),
                  dtype=arith.DT_INT32)
        self.send(GROUP, 0, 0, sums[0], dtype=arith.DT_INT32)
        await self.drained(300)
        self.expect_reason(GROUP, 0, last, regs.DUPLICATE)
        self.expect_reason(GROUP, 0, children, regs.BAD_CHILD)
        result = self.completed_by(0, 0)
        if result.payload != int_sum(sums):
            raise TestFailure("chunk 0 is not the INT32 sum of one contribution per child")

        # Chunk 1 completes on the last child
        for child in range(last):
            self.send(GROUP, 1, child, make_payload(rng, arith.DT_BF16, 256))
        self.send(GROUP, 1, 0, make_payload(rng, arith.DT_BF16, 256))
        self.send(GROUP, 1, last, make_payload(rng, arith.DT_BF16, 256))
        await self.drained(300)
        self.expect_reason(GROUP, 1, 0, regs.DUPLICATE)
        self.completed_by(1, last)

        # Receipts of chunk 0 from all but the last child keep its slot
        for child in range(last):
            self.send(GROUP, 2, child, make_payload(rng, arith.DT_INT32, 128),
                      dtype=arith.DT_INT32)
        await self.drained(300)
        self.send(GROUP, 0, last, sums[last], dtype=arith.DT_INT32, retransmit=1,
                  port=COPY_PORT)
        self.send(GROUP, 0, 0, sums[0], dtype=arith.DT_INT32, retransmit=1, port=OTHER_PORT)
        await self.drained(300)
        self.expect_reason(GROUP, 0, 0, regs.DUPLICATE)
        copies = self.seen(GROUP, 0, "copy")
        if len(copies) != 1:
            raise TestFailure(f"{len(copies)} copies of chunk 0, expected one for child {last}")
        copy = copies[0]
        if (copy.mcast, copy.dest, copy.header.child, copy.header.result,
                copy.header.retransmit) != (0, COPY_PORT, last, 1, 1):
            raise TestFailure(f"copy header {copy.describe()}")
        if copy.payload != result.payload:
            raise TestFailure("copy payload differs from the result")
        await self.check_used(3)

        # The last child's receipt releases chunk 0 and completes chunk 2
        self.send(GROUP, 2, last, make_payload(rng, arith.DT_INT32, 128), dtype=arith.DT_INT32)
        await self.drained(300)
        self.completed_by(2, last)
        await self.check_used(2)
        self.send(GROUP, 0, last, sums[last], dtype=arith.DT_INT32, retransmit=1,
                  port=COPY_PORT)
        await self.drained(300)
        await self.settle()
        if len(self.seen(GROUP, 0, "copy")) != 1:
            raise TestFailure("a retransmission after the release was answered")
        self.expect_reason(GROUP, 0, last, regs.STALE_CHUNK)

    def completed_by(self, seq, child):
        """The one result of a chunk, which must follow the given child's contribution."""
        results = self.seen(GROUP, seq, "down")
        if len(results) != 1:
            raise TestFailure(f"chunk {seq}: {len(results)} results")
        accepted = [when for when, packet, _o in self.env.scoreboard.outcomes
                    if (packet.header.group, packet.header.seq, packet.header.child)
                    == (GROUP, seq, child)]
        if not self.outcome(GROUP, seq, child).completed:
            raise TestFailure(f"chunk {seq}: child {child} was not the last contributor")
        if results[0].note["start"] <= accepted[-1]:
            raise TestFailure(f"chunk {seq}: result began at cycle {results[0].note['start']}, "
                              f"before child {child} was accepted at {accepted[-1]}")
        return results[0]

    async def check_used(self, expect):
        status = await used_slots(self, GROUP)
        if status & 0x7FF != expect or status != self.model.group_status(GROUP):
            raise TestFailure(f"GRP_STATUS 0x{status:08x}, expected {expect} slots used, "
                              f"model 0x{self.model.group_status(GROUP):08x}")


@pyuvm.test()
class WidestGroupLoss(SbrTest):
    """Closed-loop INT32 sums over MAX_CHILDREN children with loss and duplicates."""

    timeout_cycles = 400_000

    async def body(self):
        children = self.config.max_children
        cfg = await self.create(GROUP, children=children, window_log2=1, quota=4,
                                acc_timeout=0x4000)
        job = Job(self.traffic, GROUP, cfg, chunks=8, dtype=arith.DT_INT32, length=256,
                  seed=70 + 1000 * SEED, loss=0.03, duplicate=0.03, result_loss=0.03,
                  retransmit_after=4000, respond=(0, 40))
        self.env.ingress.gaps(0.1, seed=71 + SEED)
        self.env.egress.backpressure(0.2, seed=72 + SEED)
        await self.run_jobs([job], limit=300_000)
        job.stopped = True
        job.check_sums()
        self.report("copies", len(self.traffic.copies))
