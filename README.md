# Sambalpur-INR

Sambalpur-INR is an in-network reduction engine for the back-end switch of an
AI training cluster. It takes one AXI4-Stream of gradient packets, reduces one
chunk from every child of a reduction group (sum, min or max over FP32, BF16,
FP16, FP8 E4M3, FP8 E5M2 or INT32) in a 2 MiB SECDED-protected buffer, and sends the result up to
a parent engine or down to the group's multicast group. Groups are created,
modified, retired and aborted by commands while other groups run, and a group
can sum its floating-point chunks in child order whatever the arrival order.

The block is synthesizable SystemVerilog with a cocotb 2.1 and pyuvm
testbench. Its behaviour at the ports and registers is specified in
`doc/interface.rst`.

## Release 1.0

Release 1.0 is the RTL of revision 1d8e059 with the tests of revision
712bcb9. Its figures were measured on the revisions that each section below
names: the `.ci/run` of 712bcb9 (and of 1dff367 on eight cores), `make model`
on 712bcb9, `make synth` and `make gate` on 1d8e059, and each layout on the
revision of its row. Every check of the release passes but one layout check:
the aggregation buffer laid out alone misses hold at BC by 30.0 ps (revision
e1dce0e) against the port budget of `syn/constraints.sdc` (known issues).
Features added after 1.0 give their figures with their own revisions, in
their own sections (FP8 inputs, child-order mode).

## Block diagram

```
 s_axis --> ingress --> op issue --> G group table --> A slot allocator --> T tracker
 (1024b)    parser       ^  ^                          (window map,          |
            checker      |  +-- spawned ops (acks,      free list, quotas)   | decision
               |         |      releases, sent, poison)                      v
               +--> payload FIFO --------------------------> accumulator (LANES lanes,
                                                              4-phase RMW, forwarding)
                 command engine --> background ops               |   ^
                 reliability unit --> expiries                   v   |
                                                       aggregation buffer (4 banks, SECDED)
                                                                 |
                 reliability unit (copies, notifications) --> result builder (3 or 5 buffers)
                                                                 |
                                                   egress WRR --> m_axis
 s_axil <--> register block <--> command engine, counters, event queue --> irq
```

## Features

- One 1,024-bit (or 512-bit) ingress stream with `tkeep` and a `tuser` of
  source port and length; one egress stream tagged with a unicast port or a
  multicast group.
- A second ingress and egress stream at `SBR_STREAMS=2`, for 786 Gb/s at
  1,024 bits, over a double-row datapath (second stream).
- 1,024 slots of 2 KiB, 1,024 groups of up to 64 children, windows of up to
  16 chunks per group, per-group quotas over a shared pool.
- One ordered slot-op pipeline (group table, slot allocator, tracker) at one
  op per cycle, with three issue priorities.
- FP32 adders of four pipeline stages with round to nearest even and
  subnormals, INT32 wrap, FP and INT32 min and max, exact BF16/FP16 widening
  and RNE narrowing.
- FP8 inputs in the OCP E4M3 and E5M2 formats, accumulated in FP32 and
  narrowed back with round to nearest even and no saturation (FP8 inputs).
- Child-order mode: floating-point sums folded in child order whatever the
  arrival order, with out-of-order contributions parked in the shared slot
  pool and replayed (child-order mode).
- A read-modify-write accumulator on a 4-phase bank schedule with a
  seven-cycle loop and forwarding, so beats of two children to one slot in
  consecutive cycles never stall.
- SECDED on every word; an uncorrectable error poisons and aborts the chunk.
  Every macro pin of the buffer is driven from a flop, and both read ports
  return their decoded words from flops.
- Receipt tracking, unicast copies for late retransmissions, upward re-sends,
  three timeouts, aborted and expired marks with late notifications.
- Epoch reconfiguration: create, modify, retire, abort and set quota, with
  parking, per-group order and completions with status.
- Per-group and global counters, fault records and one interrupt.

## Build sizes

A build is chosen by defines; without them the build is full size.

| Define | Default | Range |
|---|---|---|
| `SBR_SLOTS` | 1024 | 64 to 1024 |
| `SBR_GROUPS` | 1024 | 16 to 1024 |
| `SBR_MAX_CHILDREN` | 64 | 4 to 64 |
| `SBR_STREAM_BITS` | 1024 | 512 or 1024 |
| `SBR_MAX_WINDOW` | 16 | 2 to 16 |
| `SBR_STREAMS` | 1 | 1 or 2 |

The builds below are listed once in `dv/builds.txt`, which the Makefile and
the top-level runner both read. Every build is linted, elaborated and tested
in CI. `SBR_ONLY=<build>-<module>` runs one module on one build.

| Build | Slots | Groups | Children | Bits | Streams | Top-level tests |
|---|---|---|---|---|---|---|
| `full` | 1024 | 1024 | 64 | 1024 | 1 | common set, corner cases, `test_fp8`, `test_child_order`, the child-order cases of `test_review`, `test_reset` ShortResets, `test_traffic`, `test_review_latency`, `test_header_lag` |
| `small` | 64 | 16 | 4 | 512 | 1 | every module except the three performance modules and `test_streams` |
| `sparse` | 64 | 1024 | 32 | 512 | 1 | common set |
| `dense` | 1024 | 16 | 64 | 1024 | 1 | common set |
| `layout` | 128 | 128 | 64 | 1024 | 1 | common set |
| `middle` | 256 | 64 | 16 | 1024 | 1 | common set, corner cases |
| `narrow` | 1024 | 256 | 48 | 512 | 1 | common set, the latency figures of `test_traffic` IsolatedLatency and `test_review_latency` LastChildLatency and ReplayRunLatency, the FP8 figures of `test_traffic` FullRateFp8, and the child-order figures of `test_traffic` ChildOrderRate, ReverseOrderRate and RandomOrderRate |
| `dual` | 1024 | 1024 | 64 | 1024 | 2 | common set, corner cases, `test_traffic`, `test_review_latency`, `test_header_lag`, `test_streams` |
| `dual_small` | 64 | 16 | 4 | 512 | 2 | the modules of `small`, and the `test_streams` cases that fit 64 slots (all but the rate, churn, header-lag and replay-latency cases) |

The common set carries every operation and data type at a root and an inner
node, the four group commands, loss with retransmissions and copies, timeouts
and the build's widest group (`test_datapath` OpsTypesRoot and OpsTypesInner,
`test_commands` ModifyUnderTraffic, QuotaCut and AbortBound,
`test_reliability` RandomLoss, RetransmitCopy, Timeouts and
RetireWithParentOutstanding, and all of `test_children`). The corner cases of
the requirements (`test_datapath` SpecialValues, SameSlotFull and
SameSlotShort, `test_commands` QuotaCut, `test_reliability` RetransmitCopy,
RetireWithParentOutstanding, EccErrors and UncorrectableBurst), with all of
`test_schedule` (forwarded reads over stale and poisoned rows, poison through
the forward and at the macro, the builder's earliest read), run at 512 and
1,024 bits. The 64-child group is exercised at the default build by
`test_children` WidestGroup and WidestGroupLoss.

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make test` | unit and top-level cocotb tests (`python3 -m pytest dv/test_top.py`, with the unit and model tests of `dv` in a second pytest run beside it) |
| `make coverage` | `make test` with the top level built for line, branch and cover-point coverage; fails below 90% line or branch coverage of `rtl/`, on a missed cover point or on a failing test |
| `make elab` | Yosys reads the whole design on every build and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs and the same properties as SVA in Verilator, side by side |
| `make mutants` | every mutant row against its own test, side by side, once each test has passed on the unchanged tree (`make mutants-all` is the same) |
| `make model` | the Murphi protocol models under rumur (outside CI) |
| `make synth` | full-size ORFS synthesis on ASAP7 and a slow-corner timing check (outside CI) |
| `make pnr` | ORFS layout of every unit of `sbr_top`, with sign-off checks and one report (outside CI) |
| `make gate` | the synthesized netlist of the smallest build in Icarus: reset from unknown state and one main-path test (outside CI) |

CI runs `.ci/run`, which installs the Python packages of
`dv/requirements.txt` and runs `make lint` and `make elab` in one parallel
make, then `make coverage` (which runs `make test` once, with coverage on),
and then `make formal` beside `make mutants`. The mutant rows run at a lower
priority, because the proofs have wall-clock limits of their own. The
top-level runner builds side by side as many builds as the cores and memory
allow (2 GB each), and a build holds one core per compile job and a
simulation one core, so the two never ask for more than the core count. The
longest cases run in simulations of their own and start first (`SPLITS` in
`dv/test_top.py`). `SBR_CORES` overrides the core count of the runner and of
`make formal`.

The `.ci/run` of revision 5df679d passed on a clean clone with an empty HOME
on six cores (`taskset -c 0-5`, `nproc` gives 6) in 39 minutes (2,360 s):
lint and elab in 55 s, `make coverage` in 1,132 s, and `make formal` beside
`make mutants` in 1,172 s. The machine's other two cores ran the same
`.ci/run` restricted to them at the same time, and two full-size synthesis
runs and a gate-level simulation shared it at lower priority, so the figures
are upper bounds for an idle machine. No run on all eight cores was made.
The same revision's `.ci/run`, restricted to two cores (`taskset -c 6,7`,
`nproc` gives 2) on that shared machine, passed lint and elab in 129 s and
`make coverage` in 3,109 s, and the mutant baseline in 826 s beside
`make formal`. It was stopped at the end of the working session while the
mutant rows ran. From the 4,520 row-seconds that the 40 rows took in the
six-core run, the whole two-core run comes to about 110 minutes on that
machine (known issues).

## Measured results

The figures below were measured by `make test`, run by `make coverage` in the
`.ci/run` of revision 712bcb9, whose RTL and tests are those of release 1.0,
at the default build unless the row names another, with no egress
backpressure. Each test prints its figure as a `FIGURE` line in its simulation
log (`build/cov/<build>/runs/<module>/sim.log`, or `build/dv/...` without
coverage). A case that runs in a simulation of its own logs to
`runs/<module>-<case>/sim.log` (for example
`build/cov/full/runs/test_traffic-FullRate/sim.log`).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Ingress acceptance, 1 KiB BF16, 16 children, 64 groups, window 4 | at least 97% | 100.0% of 69,000 cycles, no drop | `test_traffic` FullRate |
| Last beat of the last contribution to the first result beat, in that run | at most 48 cycles | 35 worst, 33.2 mean | `test_traffic` FullRate |
| The same for an isolated chunk | at most 48 cycles | 35 | `test_traffic` IsolatedLatency |
| The same when the last child of 64 groups sends back to back | at most 48 cycles | 34 | `test_review_latency` LastChildLatency |
| The same two figures at the 512-bit `narrow` build, where a result has 16 rows | reported, not held to 48 | 39 isolated, 42 for 64 groups | the same two tests on `narrow` |
| Throughput of 32 running groups while 100 commands run on others | at least 98% of the rate before | 100.05%, no drop | `test_traffic` ReconfigChurn |
| Abort completion, one-row headers on every issue slot | 492 cycles (specification bound) | 436 on `small` | `test_review` AbortBoundUnderHeaders |
| Header beat to its decision, one-row packets back to back | 7 cycles alone, 104 with spawned ops (specification bound) | 7 alone, 77 worst with receipt acks | `test_header_lag` |
| Ingress rate of one-row packets | one per 4 cycles alone, one per 5 with acks (specification) | 3.40 and 4.71 cycles per packet | `test_header_lag` |
| `m_axis` beats with `m_axis_tready` held high | one per cycle | 102 beats in 102 cycles on `small` | `test_reliability` HeldResultsLeaveAtFullRate |

Other checks and their results:

| Check | Result | Command |
|---|---|---|
| Unit testbenches (FP32 adder against softfloatpy, lane, widening and narrowing against ml-dtypes, SECDED, slot allocator, tracker, command engine) | pass | `make test` |
| Top-level tests, `full` and `small` builds | 82 pytest cases pass (with the unit and model tests) | `make test` |
| Top-level tests, the other five builds | pass, 105 pytest cases in all with the unit and model tests | `make test` |
| Line and branch coverage of `rtl/`, all builds merged, exclusions with reasons in `dv/cover/waivers.tsv` | line 98.65% (584 of 592 points), branch 97.93% (901 of 920) (target 90%) | `make coverage` |
| Test plan cover points (drop reasons, commands in every group state, slot-state transitions, each egress class granted while the other two wait, corner cases) | 76 of 76 hit | `make coverage` |
| Slot ownership and tracker completion at 8 slots, 4 children | proved (k-induction), covers reached | `make formal` |
| Message protocol (root and inner node) and slot-op pipeline models | 4 runs pass, about 6 minutes; what they leave out is in `model/README.rst` | `make model` |
| Mutants | see below | `make mutants` |
| Lint, Verilator `-Wall` and slang, every build | clean | `make lint` |
| Yosys structure check, every build | no latch, loop, undriven or multiply driven net | `make elab` |

Of the 32 mutant rows in `dv/mutants/table.tsv` (deliberate test bugs, see
`dv/mutants/README.rst`), 30 drawn and 2 placed by hand on the identity
compare of the result builder, 28 are killed by their tests and M03 by a
SymbiYosys check that leaves undefined values free. M07 and M23 are proved
equivalent by eqy (`dv/mutants/equiv.sh`), and M08 is waived with the reason
in `dv/mutants/waivers.tsv`. M20 left the table when its line went with the
accumulator's flag register, and M33 was drawn in its place.

Every check above but `make model` is from the same `.ci/run` of revision
712bcb9, and `make model` was run on that revision outside CI. The `.ci/run`
passed on a clean clone with an empty HOME on two cores (`taskset -c 6,7`,
`nproc` gives 2) in 47 minutes (2,840 s), while layouts and other builds ran
on the other six cores. On eight cores, the CI run of revision 1dff367, whose
RTL and tests are also those of this release, passed in 24 minutes (1,425 s).

Synthesis, layout and the gate-level run are described in `syn/README.rst`.
The release RTL is that of revision 1d8e059. `make synth` at full size passed
on it with 953.6 ps of worst setup slack at the slow corner, and every path
group has at least 953.6 ps (803,354 cells and macros before buffering). The
worst register-to-register stage, 1,646.4 ps, runs from a lane's select copy
to its own first adder stage (known issues). Every unit changed in the
release before this one was synthesized alone at 128 slots and 128 groups
(`syn/synth.sh MODULE` with `SBR_UNIT_IO=1`), and each one's worst stage is
at most 1,388.1 ps (`syn/README.rst` section 5.2). The buffer alone has no
path from a port to a macro pin or from a macro pin to a port. `make gate`
synthesized the smallest build of the release RTL (468,196 cells), took it out
of reset from unknown state with every control output known, and passed the
main-path test.

`make pnr` has not been run as one target. Each unit was laid out by
`syn/pnr.sh`, unit by unit as the target runs it, on the revision listed below.
A unit laid out on an earlier revision elaborates to the same RTLIL there as
on the release RTL (`syn/same_rtl.sh`), because its files differ only by
constants added to `sbr_pkg` or not at all. `sbr_ingress` was laid out on
revision d639ec8, which has the release's `rtl/` files and places the payload
RAM's macros by a script of its own (`syn/macros_ingress.tcl`).
`sbr_agg_buffer` takes its minimum input delays from its own clock tree, from
the clock at one of its port flops less that flop's lead over the tree's
earliest sink, and is given one clock tree over its macros and flops
(`syn/README.rst` sections 3 and 5.3). Every other unit keeps the fixed port
budgets. A routed unit has no router violation or unrouted net and positive
setup and hold slack at both corners.

| Unit | Build | Revision | Result |
|---|---|---|---|
| `sbr_lane` | 128 slots, 128 groups | 1d8e059 | routed |
| `sbr_accum_ctrl` | 128 slots, 128 groups | 5fc5971 | routed |
| `sbr_tracker` | 128 slots, 128 groups | b313a2b | routed |
| `sbr_egress_sched` | 128 slots, 128 groups | c8ab0e6 | routed |
| `sbr_op_issue` | 128 slots, 128 groups | a0ad0a3 | routed |
| `sbr_group_table` | 128 slots, 128 groups | 45b7914 | routed |
| `sbr_regs` | 128 slots, 128 groups | 80867b8 | routed |
| `sbr_counters` | 128 slots, 128 groups | ade16a5 | routed |
| `sbr_event_queue` | 128 slots, 128 groups | ade16a5 | routed |
| `sbr_slot_alloc` | smallest | ade16a5 | routed |
| `sbr_cmd_engine` | smallest | d4fdd23 | routed |
| `sbr_result_builder` | smallest | 1d8e059 | routed |
| `sbr_reliability` | smallest | 1d8e059 | routed |
| `sbr_ingress` | 128 slots, 128 groups | d639ec8 | routed |
| `sbr_agg_buffer` | smallest | 712bcb9, e1dce0e, 4cf8c25 | stopped in clock tree synthesis on hold (712bcb9); routed with no router violation, but -30.0 ps of hold slack at BC (e1dce0e); stopped after global routing, before detailed routing (4cf8c25) (known issues) |

Every unit but the aggregation buffer is routed on the RTL of release 1.0
or on a revision that elaborates to it. The buffer's best layout misses hold
at BC by 30.0 ps (known issues).

## FP8 inputs

Header data type codes 4 and 5 carry FP8 in the OCP E4M3 and E5M2 formats.
An FP8 payload is 1 to 512 bytes, and element *e* of a chunk goes to row
`e / LANES` and lane `e mod LANES`, so payload beat *k* feeds rows `2k` (low
half) and `2k + 1` (high half). Ingress admits payload beats by row credits,
two for an FP8 beat, and the accumulator takes the two rows of an FP8 beat on
consecutive cycles. The lanes widen FP8 to FP32 exactly and accumulate in
FP32 as for BF16 and FP16. The result builder narrows each FP32 word with
round to nearest even and packs two rows into a payload beat. Narrowing does
not saturate: an E4M3 value that rounds above 448 and every infinity become
NaN, and an E5M2 value that rounds above 57,344 becomes an infinity of its
sign. Every NaN sent is the canonical 0x7F (E4M3) or 0x7E (E5M2). The rules
are specified in `doc/interface.rst`.

SoftFloat has no 8-bit formats, so the reference model converts FP8 with its
own exact rounding code and checks every conversion it makes against
ml-dtypes (`float8_e4m3fn`, `float8_e5m2`), comparing NaN with NaN. The
widening and narrowing unit tests check all 256 codes of each format and every
rounding boundary, tie, subnormal and overflow against ml-dtypes and an exact
integer rounding. softfloatpy checks every FP32 add as before.

The figures below were measured by `make test`, run by `make coverage` in the
`.ci/run` of revision 4e2b8c3 on eight cores, at the default build unless the
row names another. Acceptance is given as an element rate, because a 512-byte
FP8 packet is five stream beats but eight datapath rows at 1,024 bits.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Elements taken, 512-byte E4M3 contributions, 16 children, 64 groups | at least 97% of the BF16 element rate (one 512-element packet per nine cycles) | 64.0 elements per cycle, 112.5% of that rate (`s_axis_tready` high on 62.5% of 61,000 cycles), no drop | `test_traffic` FullRateFp8 |
| Last beat of the last contribution to the first result beat, in that run | at most 48 cycles | 38 worst, 38.0 mean, 576 results matched with the model | `test_traffic` FullRateFp8 |
| The same two figures at the 512-bit `narrow` build | reported, not held to the targets | 32.0 elements per cycle (106.2% of the 512-bit BF16 rate), 46 worst | `test_traffic` FullRateFp8 on `narrow` |
| BF16 acceptance and latency of `test_traffic` FullRate with the row credits | unchanged targets | 100.0%, 35 worst and 33.2 mean | `test_traffic` FullRate |
| Ingress rate of one-row packets alone, with the 16 row credits | one per 4 cycles (specification) | 3.717 cycles per packet (3.40 on release 1.0), 4.706 with acks | `test_header_lag` |

That run passed on a clean clone with an empty HOME in 23 minutes (1,401 s),
beside layouts and synthesis. It passed 140 pytest cases, among them the 13
tests of `test_fp8` at the `full` and `small` builds. Line coverage of `rtl/`
is 98.75% (634 of 642) and branch coverage 97.91% (938 of 958), and 102 of
102 cover points are hit, among them each FP8 format with each operation,
narrowing overflow, subnormal inputs and outputs, NaN, the E5M2 infinity, an
FP8 packet's odd last row and the FP8 pad beat. `make formal` passed, and of
the 36 mutant rows 33 are killed, and M07 and M23 are proved equivalent and
M08 waived as on the release. The four rows drawn on the feature (M34 to
M37) are killed.

`make synth` at the default size passed on revision c65b1a6 with 948.4 ps of
worst setup slack at the slow corner, and every path group keeps at least
that (819,534 cells and macros before buffering). The worst stage is again
the lane's select copy to its first adder stage, 1,651.6 ps against the
1,500 ps set for it (known issues), and `sbr_accum_lanes` synthesized alone at
full size keeps 1,417.0 ps (revision cf0c07f, whose lane files are those of
c65b1a6). `make gate` passed on c65b1a6 (475,194 cells), and the main-path
test with two FP8 groups added passed on the same netlist at revision
6d0bd16. Revision c65b1a6 and the later ones elaborate `sbr_top` to the same
RTLIL (`syn/same_rtl.sh`). The details are in `syn/README.rst` section 6.

The FP8 feature changes the RTL of four laid-out units, and the wider data
type field changes the RTLIL of seven more. Each was laid out again by
`syn/pnr.sh` on the revision below, and each passed every check of
`syn/pnr_report.sh`.

| Unit | Build | Revision | Result |
|---|---|---|---|
| `sbr_tracker` | 128 slots, 128 groups | 05f49ba | routed |
| `sbr_op_issue` | 128 slots, 128 groups | 05f49ba | routed |
| `sbr_group_table` | 128 slots, 128 groups | 05f49ba | routed |
| `sbr_slot_alloc` | smallest | 05f49ba | routed |
| `sbr_lane` | 128 slots, 128 groups | 4e2b8c3 | routed |
| `sbr_ingress` | 128 slots, 128 groups | 4e2b8c3 | routed |
| `sbr_result_builder` | smallest | c65b1a6 | routed |
| `sbr_accum_ctrl` | 128 slots, 128 groups | 7f1a5f5 | routed |
| `sbr_egress_sched` | 128 slots, 128 groups | 4e2b8c3 | routed |
| `sbr_cmd_engine` | smallest | 2bb684f | routed (61,599 cells, 489.2 ps WC setup, 81.1 ps WC hold, 995.8 ps BC setup, 35.3 ps BC hold, 128 minutes, 18.9 GB) |
| `sbr_reliability` | smallest | 2bb684f | routed (43,150 cells, 537.7 ps WC setup, 81.3 ps WC hold, 1,122.9 ps BC setup, 36.8 ps BC hold, 116 minutes, 13.7 GB) |

## Child-order mode

A group created or modified with the child-order bit (CMD1 bit 28, returned
in `GRP_STATUS` bit 14) sums every floating-point chunk in child order,
`r_0 = x_0` and `r_k = r_(k-1) + x_k`, whatever the order in which the
contributions arrive, so the same inputs give the same bits on every run and
at every engine. INT32 sums and every min and max of such a group accumulate
on arrival as in a normal group, with the same bits.

Stage A keeps a parking directory row per chunk slot, read after the window
map, which adds one cycle to stage A. A contribution from the child at the
chunk's cursor is folded into the chunk slot, and one from a later child is
parked, widened to FP32, in a slot of the shared pool counted against the
group's quota. When the cursor reaches a parked child, a replay folds the
parked rows into the chunk slot through the normal read-modify-write path. The
buffer's third read port reads parked rows on the bank that the result
builder leaves spare, each read bound to one take of the accumulator. At most
`REPLAY_CREDITS` (4) replays are outstanding, each holding a decision-queue
entry reserved for replays, and a replay or parking release yields the next
issue slot to a waiting header. A released chunk with parked entries passes
through a drain FIFO, whose drainer releases the entries and then the chunk
slot. Global counters `PARKS` and `REPLAYS` count the mode's events. The rules,
the slot use and the latency, header-lag and abort bounds are specified in
`doc/interface.rst` section 19, and DR-22 to DR-26 of
`doc/design_review.rst` give the cases reviewed.

The reference model folds child-order chunks in child order with the same
FP32 adds, counts parking slots in the pool and the quota, and gives a range
where the outcome depends on timing the specification leaves free (a
contribution decided before the replay ahead of it is parked and replayed
rather than folded, with the same result bits). `test_child_order` checks
every FP type at a root and an inner node in child, reverse and random
orders bit for bit against the model and against a NumPy child-order sum,
INT32, min and max, duplicates, parks refused by quota and pool, aborts,
expiries, retires and poison with parked slots, ECC errors in parked rows, a
park cut short by an early or a late `tlast`, a park followed at once by its
replay, a modify between modes under traffic, and the widest group in reverse
order, at the `full` and `small` builds. `test_review` holds the DR-22 to
DR-26 cases at both builds, and `test_review_latency` ReplayRunLatency times
runs of replays.

The figures below were measured by `make test`, run by `make coverage` in the
`.ci/run` of revision 5df679d, at the default build unless the row names another, with 1 KiB BF16 contributions
from 16 children in child-order groups.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Acceptance, child order, 64 groups, window 4 | at least 97% | 100.0% of 69,000 cycles, no park, no drop | `test_traffic` ChildOrderRate |
| Last beat of the last contribution to the first result beat, in that run | at most 48 cycles | 35 worst, 35.0 mean, 576 results matched | `test_traffic` ChildOrderRate |
| Contribution beats per cycle, reverse order, 60 groups (quota 17) | at least 97% of the datapath bound of 0.5806 | 0.5748 over the whole run, 99.0% of the bound, 5,400 parks and replays, no drop | `test_traffic` ReverseOrderRate |
| Latency in that run | specification bound (section 19.6) | 252 worst, 249.9 mean | `test_traffic` ReverseOrderRate |
| Random order, 60 groups | reported | 0.5997 beats per cycle, 306 worst and 204.8 mean latency | `test_traffic` RandomOrderRate |
| Latency of an isolated chunk with *k* replays after its last contribution | `80 + 20 k` cycles (specification) | 34, 46, 54, 70, 106 and 170 for *k* = 0, 1, 2, 4, 8 and 15 (9.07 cycles per replay) | `test_review_latency` ReplayRunLatency |
| Child 0 of 64 reverse-order groups back to back (DR-22) | matched with the model | 7,510 worst latency, 960 parks and replays | `test_review` ReverseFoldBurst |
| Abort of a group with 120 parked entries in 8 chunks (DR-25) | `492 + 2 P + 18 C` (specification) | 344 cycles against 1,340 | `test_review` ParkedEntriesReleased |
| Header lag, one-row packets with acks, normal groups | 105 cycles (specification, one more than release 1.0 for stage A's extra cycle) | 86 worst, 8 alone | `test_header_lag` |
| The same traffic at the 512-bit `narrow` build | reported, not held to the targets | child order 43 worst latency; reverse order 0.5438 beats per cycle (99.2% of its bound) and 395 worst latency; random order 0.5754 and 441; 16.0 cycles per replay | the same tests on `narrow` |

That run passed every child-order test and checked line coverage of `rtl/`
at 98.93% (737 of 745) and branch coverage at 97.94% (1,143 of 1,167), with
123 of 123 cover points hit. Of its cover points, the 23 of child-order mode include each stage A verdict, a
run of three replays on one chunk, the release of a parking slot after its
replay and by the drainer, a chunk release that drains, two chunks in the
drain FIFO, the two-slot opening, a slipped take and the two read offsets
held at once. Two paths have no cover point because they do not occur: stage
A never refuses a replay, since a replay is issued only from a pending bit
that the tracker clears in the step that spawns the chunk's release, so no
replay ends without a parking slot. The DR-26 expiry share is reported
rather than asserted at the small build (known issues).

`make formal` proves slot ownership of stage A in normal mode without a bound,
proves the free list's two heads ready whenever two slots are free (with
double takes, on the free list alone, for all depths), and checks the
child-order ownership properties (parking slots, replay
holders, the drain FIFO, every parking slot released once) by bounded model
check to 40 cycles from reset, at 8 slots and 4 children (`formal/README.rst`,
known issues). The Murphi pipeline model gains park, fold, replay, parking
release and drain and checks that every parking slot taken is released exactly
once, in two new runs (`model/README.rst`). Of the mutant rows, M38 to M41
were drawn on the feature's lines and are killed, and the rows whose lines
moved were placed again (`dv/mutants/README.rst`).

The `.ci/run` of revision 5df679d, on a clean clone with an empty HOME on six
cores, passed 65 top-level and 130 unit and model pytest cases with the line
and branch figures above, hit 123 of 123 cover points, passed `make formal`,
and of the 40 mutant rows killed 37, proved 2 equivalent and waived 1, each
row's test having passed on the unchanged tree first.

The free list of the revision above could leave two slots free past
quarantine with one head ready for a cycle, and an opening arrival from a
child other than 0 decided in that cycle was dropped as NO_SLOT with room in
the pool and the quota. An arriving slot now joins the heads beside a word
fetched from the free list's RAM (revision 4aa6e2f), `a_heads_ready` holds
in every cycle, and the stage A test `co_open_park_heads_refill` reaches the
state and sees the contribution parked (it fails on the earlier free list).
`sbr_slot_alloc.sv`, `sbr_accum_ctrl.sv` and `sbr_cmd_engine.sv` were split
into modules below the size limit, each shown equivalent to the unsplit
revision by eqy (`syn/split_equiv.sh`, `syn/README.rst` section 7).

`make synth` at full size passed on revision 2b57394 with 892.4 ps of worst
setup slack at the slow corner, and every path group keeps at least that
(990,455 cells and macros before buffering, 727 macros). Its RTL is that of
the current revision but for the command engine's completion picks, which
eqy proves equal. Every unit that the feature changed, synthesized alone
(`syn/synth.sh MODULE` with `SBR_UNIT_IO=1`, at 128 slots and 128 groups,
and `sbr_accum_lanes` at full size), keeps its worst stage at or below
1,500 ps, the largest being `sbr_accum_lanes` at 1,448.5 ps. Two units needed
a change for it: the accumulator registers its lane error flags before
counting them (1,624.1 ps before), and the command engine picks its
completion word by one-hot AND-OR selects (1,530.6 ps after its split).
`make gate` passed on revision 92ece2d (524,420 cells) with a child-order
group added to the gate-level main path, and its netlist passed again with
the testbench of revision 5df679d. No unit was laid out on this revision
(known issues). The details are in `syn/README.rst` section 7.

## One op per cycle

The slot-op pipeline issues an op in every cycle. Every table RAM of the
group table, stage A and the tracker is 1R1W behind the RAM wrapper (group
configuration, window map, age window, parking directory, used counts, free
list banks and slot state), and each table forwards the writes that its read
missed: the op one cycle ahead in every stage, and the op two cycles ahead in
stage A's map and age window. Stage A writes the group state and pointer in
its read cycle, so the group table's same-cycle forward gives a command the
state left by the op one cycle ahead. Each forward has an assertion that
compares the forwarded row with a shadow copy of the RAM. The free list holds
six heads over two RAM banks, gives two slots in every cycle and takes two
released slots per cycle through a second quarantine lane. The drainer of
parked entries asks op issue for an empty issue slot at background priority
and releases two entries in each one, so an entry still costs two cycles of
the abort bound. A retransmitted header counts in `GRP_RETRANSMITS` in its own
counter event, and the reliability unit, counters and decision queue take an
event per cycle. Issue priorities, the background share of one slot in four,
the replay credits and every rule at the ports are unchanged, and the depth
from issue to decision is still nine cycles.

The specification (`doc/interface.rst`) restates the bounds counted in issue
slots. Each is below its figure at one op every two cycles, as the table
shows. *P* and *C* are the parked entries and the chunks that have any.

| Bound | One op every two cycles | One op per cycle |
|---|---|---|
| Header decision lag (section 15.1) | 105 cycles | 57 cycles |
| Header lag with replays (section 19.6) | 203 cycles | 106 cycles |
| Replay issue term *I* (section 19.6) | 12 cycles | 11 cycles |
| Abort (section 12.5) | `28 x MAX_WINDOW + 44` | `14 x MAX_WINDOW + 44` |
| Parked entries in the abort (section 19.6) | `2 x P + 18 x C` | `2 x P + 12 x C` |
| One-row packets back to back | one per 4 cycles, or per `2 n` cycles | one per 4 cycles, or per `n` cycles (`n` ops per packet) |

The Murphi slot-op pipeline model runs at one op per cycle with these
forwards, and a run with each forward missing gives the counterexample that
became a test case (`model/README.rst` section 5). Cases C1 to C9 of that
section run at the top level (`test_commands` HeaderBehindCreate,
HeaderBehindModify, AllocationsBackToBack, RetransmitBackToBack,
CreateBehindClearWalk and ExpiryBehindCompletion, `test_child_order`
HeaderBehindReplay, OpeningParksBackToBack and AbortParksUnderCrowd), where a
stream of one-row packets from other groups keeps the headers waiting so that
the ops meet in consecutive issue slots. The ports cannot force the exact
cycle, so each case repeats its meeting with shifted timing, and the cover
points of each forward (`c_forward_*` in `dv/cover/sbr_cover.sv`) show that
the meetings happen. The same cases run cycle by cycle in the stage A and
tracker unit tests, which also drive random ops in every cycle against their
reference models. `test_traffic` LastChildrenBurst sends the last children of
64 groups back to back (design review DR-3) with the receipts of the chunk one
window back. `test_commands` ExpiriesBesideCrowd lets 32 open chunks expire
while the crowd's decisions write deadlines in consecutive cycles.

The figures below were measured by `make test`, run by `make coverage` in the
`.ci/run` of revision b72049e, at the default build unless the row names
another.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Ingress acceptance, 1 KiB BF16, 16 children, 64 groups, window 4 | at least 97% | 100.0% of 69,000 cycles, no drop | `test_traffic` FullRate |
| Last beat of the last contribution to the first result beat, in that run | at most 48 cycles | 35 worst, 35.0 mean | `test_traffic` FullRate |
| The same for an isolated chunk | at most 48 cycles | 35 | `test_traffic` IsolatedLatency |
| The same when the last children of 64 groups send back to back, with receipts | at most 48 cycles | 38 worst, 36.9 mean, no chunk late; header lag 11 worst, 9.2 mean | `test_traffic` LastChildrenBurst |
| The same when the last child of 64 groups sends back to back | at most 48 cycles | 35 | `test_review_latency` LastChildLatency |
| Throughput of 32 running groups while 100 commands run on others | at least 98% of the rate before | 99.98%, no drop | `test_traffic` ReconfigChurn |
| FP8 elements taken, 512-byte E4M3, 16 children, 64 groups | at least 97% of the BF16 element rate | 112.5%, 38 worst latency | `test_traffic` FullRateFp8 |
| Child order, 64 groups | at least 97%, at most 48 cycles | 100.0%, 35 worst latency | `test_traffic` ChildOrderRate |
| Reverse order, 60 groups | at least 97% of the datapath bound | 99.05%, 252 worst latency | `test_traffic` ReverseOrderRate |
| Header beat to its decision, one-row packets back to back | at most 57 cycles | 8 alone, 10 with receipt acks, 10 with replays | `test_header_lag` |
| Ingress rate of one-row packets | one per 4 cycles, or per `n` cycles | 3.717 cycles per packet alone, 3.788 with acks, 4.648 with replays | `test_header_lag` |
| Abort completion, one-row headers on every issue slot | 268 cycles | 184 on `small` | `test_review` AbortBoundUnderHeaders |
| Abort completion under 1 KiB traffic | 268 cycles | 136 | `test_commands` AbortBound |
| Abort of a group with 120 parked entries in 8 chunks | `268 + 2 P + 12 C` (1,068) | 208 | `test_review` ParkedEntriesReleased |
| Abort of a group with parked entries while other groups' headers wait in every cycle | `268 + 2 P + 12 C` on `small` (300) | 248 | `test_child_order` AbortParksUnderCrowd |

Headers back to back with their receipt acks used to wait up to 86 cycles for
issue, and now wait at most 10. The mean latency of `test_traffic` FullRate
is 35.0 cycles, as on the child-order revision (33.2 on release 1.0).

`make formal` proves stage A slot ownership in normal mode and tracker
completion by induction with an op allowed in every cycle, proves the free
list's heads with two takes and two releases in every cycle, and checks the
child-order ownership properties by bounded model check to 39 cycles from
reset, which covers the first four ops after the initialization sweep
(`formal/README.rst`, known issues). Mutant rows M42 and M43 were drawn on
the group table's configuration forward and stage A's age-window forward
from the op one cycle ahead, and both are killed.

That `.ci/run`, on a clean clone with an empty HOME on eight cores of a
machine that was also running a full-size synthesis, passed in 32 minutes
(1,943 s): lint and elab in 38 s, `make coverage` in 908 s and `make formal`
beside `make mutants` in 995 s. It passed 67 top-level and 144 unit and model
pytest cases, with line coverage of `rtl/` at 99.07% (744 of 751) and branch
coverage at 98.28% (1,202 of 1,223), and hit 138 of 138 cover points. Of the
42 mutant rows, 39 are killed, M07 and M23 are proved equivalent and M08 is
waived, each row's test having passed on the unchanged tree first.

Every unit that the change touched, synthesized alone at 128 slots and 128
groups (`syn/synth.sh MODULE` with `SBR_UNIT_IO=1`), keeps its worst stage at
or below 1,500 ps, the largest being `sbr_slot_alloc` at 1,369.2 ps.
`make gate` passed on revision fa79795, whose RTL is that of b72049e
(544,168 cells). `make synth` at full size on revision ca10025, whose RTL is that of b72049e, keeps 777.9 ps of worst setup slack, and every path group at least that (1,182,098 cells, 855 macros). No unit was laid out on this RTL (known
issues). The details are in `syn/README.rst` section 8.

## Second stream

A build with `SBR_STREAMS=2` takes two ingress streams and drives two egress
streams (`doc/interface.rst` section 20). Every `s_axis_*` and `m_axis_*`
signal is a packed vector with the stream index outermost, so a one-stream
build keeps the release's ports. Each stream has its own parser, checker,
payload FIFO, header queue and `CTRL.ingress_enable` bit, and a FIFO of
stream numbers issues headers in the order their header beats were taken.
The accumulator and the buffer work on double rows of `2 x LANES` lanes, and
a dispatcher starts the oldest ready decision among the two stream queues and
the replay queue, with the same-slot rule on slot and generation. The
builder has five packet buffers in one pool, and a packet is bound to an
egress stream only when it is presented. Global counters count packets in and
out per stream, and `STATUS` reports the stream count. At two streams and full
size a buffer bank maps to `fakeram7_256x256` macros, 20 wide and 4 deep.

The `.ci/run` of revision 269e240 passed every case of `test_streams` at the
`dual` build, with these figures (`SBR_ONLY=dual-test_streams`):

| Case | Result | Target |
|---|---|---|
| FullRate | acceptance 100% on each stream, worst latency 39 cycles (mean 37.2) | 97%, 48 |
| BurstLatency | worst latency 43 cycles (mean 37.9), worst header lag 15 | 48 |
| Fp8Rate | 112.5% of the two-stream BF16 element rate, worst latency 42 | 97% |
| ReverseOrderRate | 104.9% and 104.0% of the datapath bound on streams 0 and 1 | 97% |
| Churn | throughput ratio 0.9999, no drop in running groups | 2% |
| LagTwoStreams, LagAloneTwoStreams, LagReplaysTwoStreams | worst header lag 36, 9 and 36 cycles | 89, 89, 170 |
| AbortTwoStreams | 148 cycles | 276 |
| ReplayLatency | 26 cycles with no replay, 170 with 15 | 64 + 15k |
| SameCycle, HeldEgress, PausedStaleSlot, IngressEnablePerStream, ResetMidPacket | pass | |

At `dual_small` (512 bits) BurstLatency reads 46 cycles and AbortTwoStreams
132 cycles. The same run passed every one-stream module at `dual` and
`dual_small`, with line coverage at 99.16% (822 of 829), branch coverage at
98.50% (1,317 of 1,337) and 138 of 138 cover points.

The buffer synthesized alone at full size and two streams keeps its worst
stage at 1,246.5 ps with 320 macros (`syn/README.rst` section 9). Synthesized
alone at 128 slots and 128 groups and two streams
(`SYNTH_BUILD=dual SBR_UNIT_IO=1 syn/synth.sh MODULE`, revision e24c844),
`sbr_ingress` reaches 657.3 ps (revision ed27613), `sbr_egress_sched` 817.0 ps,
`sbr_arrival_order` 704.6 ps and `sbr_counters` 1,367.0 ps, while
`sbr_accum_ctrl` (1,542.6 ps) and `sbr_result_builder` (1,690.7 ps) miss the
1,500 ps stage limit (known issues).

## RTL repairs

Five faults seen at the ports of `sbr_top` are repaired in revision 6eab217.
Each has a top-level case that failed on the RTL before the repair and passes
on it. The repairs are listed below.

| Fault | Repair | Case |
|---|---|---|
| At two streams the rows of a paused packet were summed into another group's chunk once its slot's generation had wrapped back to the same value | Stage A reports the slot of every generation write, and each decision waiting in a stream queue or the replay queue keeps a stale flag from its push on. A stale decision is discarded at its start and no longer holds the same-chunk search. | `test_streams` GenerationWrapPause (`dual_small`, `dual`) |
| A parked contribution cut short never aborted its chunk | A park decision names its chunk, and the framing op and record of its rows go to that chunk | `test_child_order` ParkCutShort (`full`, `small`) |
| A run of uncorrectable words beside register reads overflowed a counter source queue and lost `GRP_ERRORS` updates | The counters give every source a room flag, and the per-word drains of the accumulator and the builder step only with room | `test_reliability` UncorrectableBurst (corner-case builds), and the counters unit test |
| A retransmission dropped by the ingress checks was not counted in `GRP_RETRANSMITS` | The ingress drop event carries the header's T flag | `test_drops` RetransmitDrops (`small`, `dual_small`) |
| A reset of one to four cycles during an accumulation fired `a_write_after_read` | Every assertion whose `$past` or `##` reaches two or more cycles back waits that many edges after reset | `test_reset` ShortResets (`small`, `full`) |

The allocator proof and the stage A unit test also check that a slot's
generation changes exactly in the cycles whose generation writes name it.

The `.ci/run` of revision d84c8f4, whose RTL is that of 6eab217, passed on a
clean clone with an empty HOME on eight cores shared with synthesis and
layout: 109 top-level and 174 unit and model pytest cases, line coverage of
`rtl/` at 99.28% (833 of 839), branch coverage at 98.59% (1,326 of 1,345)
and 138 of 138 cover points. `make formal` passed every proof, cover and
property simulation, and of the 42 mutant rows 39 are killed, M07 and M23
are proved equivalent and M08 is waived. The whole run took 69 minutes
(4,166 s): lint and elab 101 s, `make coverage` 2,661 s, and `make formal`
beside `make mutants` 1,402 s. The commits after it change the synthesis
notes, the layout set-up of the result builder and this README.

`make gate` passed on revision 6eab217 (543,907 cells, `reset_from_x` and
`GateMainPath`). `make synth` at full size and one stream ran on revision
3616078, whose RTL is that of 6eab217: the worst setup slack at the slow
corner is 833.2 ps, from the group table's `g2a_valid` to its `g2a` register
(1,177,921 cells and 855 macros). At two streams (`SYNTH_BUILD=dual`,
revision 689a45d, same RTL) it is 681.5 ps on the same path (2,271,606 cells
and 946 macros). The units that the repairs change were laid out as listed
below (`syn/README.rst` section 10).
`sbr_agg_buffer` and `sbr_lane` changed only in assertions and elaborate to
the same RTLIL as before the repairs.

| Unit | Build | Revision | Cells | Macros | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) |
|---|---|---|---|---|---|---|---|---|
| `sbr_tracker` | 128 slots, 128 groups | 6eab217 | 24,801 | 4 | 725.1 | 81.8 | 1,252.5 | 21.5 |
| `sbr_accum_ctrl` | 128 slots, 128 groups | 6eab217 | 19,993 | 3 | 229.0 | 62.9 | 665.3 | 11.0 |
| `sbr_counters` | 128 slots, 128 groups | 6eab217 | 17,753 | 3 | 1,146.6 | 59.1 | 1,529.7 | 11.8 |
| `sbr_ingress` | 128 slots, 128 groups | 6eab217 | 22,439 | 23 | 557.8 | 56.6 | 923.6 | 8.9 |
| `sbr_slot_alloc` | smallest | 3616078 | 32,831 | 4 | 111.3 | 58.3 | 602.1 | 20.2 |
| `sbr_result_builder` | smallest | ac501e5 | 37,619 | 38 | 43.2 | 80.2 | 550.0 | 19.7 |

Revisions 3616078 and ac501e5 have the RTL of 6eab217. Each layout has no
router violation and no unrouted net and passed every check of
`syn/pnr_report.sh`. The result builder's macros are now placed by
`syn/macros_result_builder.tcl`, because the flow's macro placer left strips
of rows between them that the power grid could not reach (`syn/README.rst`
section 5.3).

## Known issues

Each entry is a failing or unmet check, a missed target, a weakness found by
review or a feature not built, with its reason.

| Item | Reason |
|---|---|
| Two-stream unit stages | Synthesized alone at two streams (revision e24c844, 128 slots and 128 groups), `sbr_accum_ctrl` has a 1,542.6 ps stage from the registered lane error flags of a double row through their count to the ECC record FIFO, and `sbr_result_builder` a 1,690.7 ps stage from the check-stage row tag through the count of 128 lane flags to the ECC FIFO count. Both must be split so that the count of the two rows is registered before the FIFO. One attempt was made at these figures. On revision 6eab217 `sbr_accum_ctrl` synthesized the same way has 1,535.2 ps on the same path, and its new generation watch is not among its worst paths. |
| Second stream not closed | At two streams the layouts, the formal harnesses, mutant rows on the new lines, cover points of the two-stream cases and the gate-level run have not been run. The per-stream payload RAM at 1,024 bits takes about 45 `fakeregfile_32x46` macros per stream (synthesized at full size in `make synth`, `syn/README.rst` section 10.1, not laid out), and `sbr_arrival_order` is not in `PNR_UNITS`. |
| Reverse order latency at two streams | `test_streams` ReverseOrderRate at `dual` passes its rate, but its worst chunk latency reads 10,227 cycles (mean 8,707), which the case does not judge. Its cause was not traced. |
| Held egress check | `test_streams` HeldEgress counts every cycle a packet is presented on the held stream. The binding uses the registered `tready`, so a packet bound in the cycle the sink is paused stays presented for the whole hold and fails the case. It passes with the current seeds. The specification states no bound for this. |
| Aggregation buffer layout | Two layouts of the release RTL (`syn/pnr.sh sbr_agg_buffer`, smallest build), with the minimum input delays taken from the unit's own clock tree (`syn/README.rst` section 3). The first, revision 712bcb9, stopped in clock tree synthesis: the flow's separate macro tree reached the macros up to 180 ps after the flops that drive their write pins, and hold repair stopped at -145.6 ps (TNS -54.0 ns) when its 19,976 buffers reached the flow's buffer limit (RSZ-0060). The second, revision e1dce0e, with one clock tree over macros and flops, routed with no router violation and no unrouted net and met setup at both corners and hold at WC (507.1 ps WC setup, 54.9 ps WC hold, 810.2 ps BC setup), but has -30.0 ps of hold slack at BC, which is the best figure. Sixteen endpoints miss at BC (TNS -66.7 ps): the reset removal of one read-flag flop (`rmw_rd_ded`) at -30.0 ps, and 15 write-data flops fed from the ports at -7.0 ps or less. Hold was repaired to a 20 ps margin with the delay measured after clock tree synthesis (-64.0 ps), and on the routed tree the delay is -76.0 ps and the latencies moved by up to 142 ps, so the repair margin did not cover the shift. A third layout, revision 4cf8c25, measured the delay again on the globally routed design just before the repair of that step (`syn/port_hold_grt.tcl`) and repaired hold to a 50 ps margin. After clock tree synthesis (delay -64.0 ps), 7,659 endpoints were below that margin (worst -130.7 ps), and the repair stopped with -67.4 ps at BC on macro write-data pins of one column after 18,187 buffers, short of its margin (RSZ-0064); the reset removal endpoints were at 52.3 ps. After global routing the delay was -72.9 ps (reference flop at 406.2 ps and earliest sink at 357.1 ps at BC), 2,314 endpoints were below the margin (worst -54.6 ps), and the repair brought every endpoint to 50.0 ps with 534 buffers in 113 minutes. The flow's hold repair acts on removal checks: a four-flop block laid out the same way took hold buffers on its reset port path up to the margin. The layout was stopped before detailed routing, because it could not finish within the time set for this release, so it has no sign-off figures, and -30.0 ps at BC (e1dce0e) stays the best figure. |
| `make pnr` as one target | `make pnr` has not been run as one target on this release. Its units were laid out one by one by `syn/pnr.sh`, the script the target calls, at most two at a time, and each unit's revision is listed in the table above and in `syn/README.rst` section 5.3. The reports of units laid out before this release are not kept, so `syn/pnr_report.sh` can read only the units laid out on it. |
| Stages across unit boundaries | Fifty-four register-to-register stages pass through one or more units without a register, so per-unit layout does not time them as one path. The longest is 1,415.9 ps before wires, from the builder's `res_backlog` through the egress grant and the builder's read start to egress. Twenty-nine of the listed figures, among them every stage through `sbr_op_issue` that touches a changed unit and the eight that start at `init_done`, were not recomputed on this release. Each is listed with its figure and its revision in `syn/README.rst` section 5.2. |
| Units above 40,000 cells at the smallest build | `sbr_agg_buffer` (64,662 cells), `sbr_cmd_engine` (57,977) and `sbr_reliability` (42,872 in its layout of the release RTL) stay above the layout size of 40,000 cells at the smallest build. The flops at the buffer's macro pins (a write row per bank, two read words and their flags, each with its load enable) added 23,334 cells to the buffer (smallest build, `syn/synth.sh sbr_agg_buffer` on the release RTL). The other two were laid out whole; `sbr_cmd_engine` took 20.4 GB of the machine's 24 GB in detailed routing. |
| Buffer banks that span several macros | At the `middle` and `narrow` builds a bank is deeper than one macro, and the RAM wrapper's enable decode and read select sit between the bank flops and the macro pins. The default, `layout` and smallest builds map each bank onto one macro in depth, where every macro pin meets a flop through wires alone. |
| Injection flag | `err_inject_used` still follows `rmw_wr_valid` through one gate (55.4 ps at 128 slots), because the injection is flagged in the cycle of its write request. It is the buffer's only input-to-output path. |
| Stages above 1,500 ps at full size | The longest stage of the full-size `make synth` on the release RTL (revision 1d8e059) is 1,646.4 ps, against the 1,500 ps set for it: a per-byte select copy of lane 54 through the forward select to its own adder stage 1. ABC maps the stage-1 exponent subtract as a ripple of majority cells, because the path meets the 2,600 ps period. Two attempts were made: keeping the per-lane flops with one control copy per eight lanes gave 1,844.1 ps (revision 47d2f0c), and one copy per two lanes with the result select held per byte and a carry-select stage-2 add gave 1,671.9 ps (revision 8304fce). `sbr_accum_lanes` synthesized alone at full size on the release RTL has 1,432.9 ps. The stage leaves 953.6 ps of slack before wires. With FP8 (`make synth` on revision c65b1a6) the same stage of lane 10 is 1,651.6 ps with 948.4 ps of slack, and `sbr_accum_lanes` alone has 1,417.0 ps. On the child-order revision (`make synth` on 2b57394) the longest stage is no longer the lane's but stage A's, 1,707.6 ps from its group register through the forwarded used count and the quota check to the slot generation array, with 892.4 ps of slack, and `sbr_slot_alloc` alone at 128 slots has 1,409.5 ps. The lane stage is not among the worst paths reported there. |
| Age-window storage | The newest chunk of every window position is held in 16 banks of `GROUPS` x 33 bits, which at full size map to 128 of the 128 x 64 1R1W macros. |
| Header lag outside its conditions | The 57-cycle bound from a header beat to its decision holds while each packet spawns at most its receipt ack, one release and one sent op, `m_axis` is not held and no background op waits, and one of its terms (16 spawned ops already queued) is an allowance rather than a proof. Spawned ops are issued ahead of headers, so a backlog of sent ops after `m_axis` has been held, or the releases of an abort walk, can hold a header longer; ingress still admits no ninth waiting header, so nothing is lost. |
| A worker far ahead of its group | The lap is 4 bits. A contribution more than 8 laps (16 W chunks) ahead of the newest chunk of its window position, which no correct worker sends, can allocate a slot and move that position's newest chunk forward, after which the position's own chunks are dropped as STALE_CHUNK until the group's next epoch (specification section 18). |
| Reference model gaps | The model treats some outcomes that the specification leaves free as fixed (an abort walk racing expiries). A header that arrives up to 256 cycles after a packet whose accumulation read an uncorrectable word, or up to 96 cycles after a packet whose framing was cut, is allowed either order against that packet's poison or framing abort, so its outcome is accepted from two rather than predicted, and the uncorrectable words it reads from a range. Copy and notification drops that fall close to a notification leaving or a pending expiry are accepted as possible events rather than predicted. When the deadline windows of several expiries overlap, the model accepts whichever of their notifications a full notification queue keeps rather than predicting them. The exact count of uncorrectable words when the op four cycles behind a poisoned op completes the chunk is checked by `test_schedule` PoisonForwardedToLast itself, not by the model. |
| Large flop arrays | The generation array is 8,192 bits of flops, the group-state flops 3,072 bits and the result builder's held-result and parent's-result flags 2 x SLOTS bits. |
| CI time on two cores | `.ci/run` now runs long cases as simulations of their own, and formal beside the mutants. On a shared machine its six-core run took 39 minutes, and the two-core run measured 129 s for lint and elab, 3,109 s for `make coverage` and 826 s for the mutant baseline before it was stopped, which puts the whole two-core run near 110 minutes, close to the 120-minute CI limit. On an idle machine the two-core run was estimated at about 80 minutes from per-step CPU times, but that was not measured. The mutant rows, each building its own small top level, and the seven coverage builds are the largest remaining costs. |
| Models outside CI | `make model` runs outside CI, and the Murphi models do not hold the newest chunk per window position. |
| Layouts of the current RTL | The six units that the RTL repairs change were laid out on the RTL of revision 6eab217, one stream: `sbr_tracker`, `sbr_accum_ctrl`, `sbr_counters` and `sbr_ingress` at 128 slots and 128 groups, `sbr_slot_alloc` and `sbr_result_builder` at the smallest build. The result builder keeps 43.2 ps of WC setup slack, on a path from the `stream_busy` input to the `beat_data` output inside the port budgets, where its layout of c65b1a6 kept 344.8 ps. Of the other units that child order, one op per cycle and the second stream changed, `sbr_lane`, `sbr_regs`, `sbr_op_issue` and `sbr_group_table` were laid out on revision 6d90778 (RTL of 6eab217, `syn/README.rst` section 10.5). `sbr_agg_buffer`, `sbr_cmd_engine` and `sbr_reliability` were not laid out on the current RTL for lack of time and memory beside the two-stream synthesis, so their rows in the layout tables are of older revisions, and `sbr_arrival_order` is not in `PNR_UNITS`. No unit has been laid out at two streams. |
| Child-order ownership proof | The stage A ownership proof closes by induction in normal mode only, also with an op in every cycle. With child-order ops the induction step did not close. At one op every two cycles bitwuzla gave no answer at depth 3 in 900 s, and after six pipeline invariants from depth-1 counterexamples yices, bitwuzla, boolector and abc pdr ran into the 900 s limit. At one op per cycle twelve more invariants were added from depth-1 yices counterexamples, after which yices at depth 1, bitwuzla at depth 2 and abc pdr each ran into the 900 s limit with no answer. So the child-order ownership properties are checked by bounded model check to 39 cycles from reset, which covers the first four ops after the initialization sweep and no replay, parking release or drain (`formal/README.rst`). The deeper child-order sequences are reached by the cover task, the property simulation and the unit and top-level tests. |
| Files past the size limit | `sbr_top.sv` has about 750 non-blank lines outside its assertions, nearly all of them instance connections, and `sbr_pkg.sv` about 610 lines of types and constants. Both are past the count of about 600 lines, but neither holds a stage or function to split off. Every other file has at most about 550 lines of logic. |
| DR-26 expiry at the small build | `test_review` ReplaysCutShort asserts that the expiries land while replays of the expiring chunks are still waiting only where a chunk has more replays than the replay credits. At the small build (four children, two replays per chunk) every replay ran before the expiries in each stimulus tried (a paused packet of another group, a paused child 0), so the share is only reported there. The poison and abort phases do cut replays short at both builds. |
| Child-order model timing | The reference model allows 128 cycles for each replay, starting a header lag after the fold, to decide whether a contribution folds or parks and when parking slots come back. Loads far above the tests' (many chunks with replays waiting near a quota limit) can exceed that allowance, so the child-order tests give their groups quota slack. A chunk that expires while its own replays are queued is reported by the model as undecided and is not a test case. |
| Pipeline model and the RTL | The Murphi child-order runs use two reserved replay entries where the RTL has four, three children and one ordered group, and leave out stage A's extra cycle, the rotating pick, the prefetch timing and two chunks draining at once (`model/README.rst`). |
| Later work | Reduce-scatter, all-gather and the hardware barrier are not built. The slot-op pipeline model has no one-op-per-cycle run with child-order aborts, whose run did not fit in five minutes, and its bounds at one op per cycle are derived, not timed (`model/README.rst` section 5). |
