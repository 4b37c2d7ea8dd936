===========================
Sambalpur-INR Design Review
===========================

The architecture was reviewed before design work by working concrete cases
through it, and changes to it were reviewed again in the same way. The table
below lists every fault found, with its failing case, its severity, the fix
now in the design and the test or run that covers it. Top-level tests are
named by module and test under ``dv/tests_top``, and unit testbenches are in
``dv/unit``. Rows DR-1 to DR-15 come
from the first review, rows R2-1 to R2-6 from the second, and rows R3-1 to
R3-10 from the review of chunk identity and of the questions the
specification had left open. Rows DR-16 and DR-17 come from the review of the
flops at the aggregation buffer's macro pins, which lengthened the
read-modify-write loop to seven cycles. Rows DR-18 to DR-21 come from the
review of FP8 inputs, rows DR-22 to DR-26 from the review of child-order
mode, and rows DR-27 to DR-31 from the review of the second stream. A row
marked open names a test or run that does not exist yet, so its fix is not
yet covered.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 38 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - One-row packets let header decisions run about 32 cycles ahead of the
       datapath. The last child's header moved the slot to HOLD at once, and a
       retransmission right behind it got a copy read before the last row was
       written, so one child received a sum without the last contribution.
     - high
     - A slot stays in COMPLETING from the completion decision until its
       result has left egress, and retransmissions that find COMPLETING are
       dropped as duplicates. A "sent" op then moves the slot to HOLD or
       WAIT_PARENT.
     - ``test_review`` CopyBehindLastContribution, tracker testbench
   * - DR-2
     - After reset or a create, chunk 0 matched the lap 0 held by a never-used
       map copy and was dropped as a late packet for a released chunk, so the
       job hung. A modify that carried on from any sequence number failed the
       same way.
     - high
     - Each map copy is UNUSED, OWNED or RELEASED. An UNUSED copy accepts any
       lap and a RELEASED copy only the next one. A create and an epoch flip
       leave every copy UNUSED.
     - ``test_review`` FirstChunksAnySequence and EpochFlipAfterLaps, allocator testbench
   * - DR-3
     - With a one-packet builder buffer, the next slot could not be read until
       the previous packet had drained, about 20 cycles per 9-beat packet. In
       the 64-group test the third result already took more than 48 cycles.
       The latency budget also left out the header decision and used an
       accumulator latency that broke the bank phase rule.
     - high
     - A second packet buffer (three since R2-6). The latency budget was
       recounted with an 8-stage decision and an accumulator latency of 6,
       about 38 cycles.
     - ``test_traffic`` FullRate and IsolatedLatency, ``test_review_latency`` LastChildLatency
   * - DR-4
     - Egress was paused for 5,000 cycles with a group timeout of 3,840. The
       sweep expired a HOLD slot whose result was still queued, the result was
       skipped, later retransmissions were stale, and the group hung.
     - high
     - HOLD and WAIT_PARENT deadlines start at the "sent" op, and a slot in
       COMPLETING never expires.
     - ``test_review`` EgressPauseBeyondTimeout
   * - DR-5
     - All 64 children of one group retransmitted and kept the copy queue
       full, so a single retransmission of another group was dropped on every
       retry.
     - medium
     - The copy queue holds at most two entries per group and never two
       entries for one (slot, port) pair.
     - ``test_review`` CopyStormIsolation
   * - DR-6
     - An uncorrectable read wrote a row back with the poison code, but the
       next contribution to the same row four cycles later took the sum from
       the adder output without an error flag and wrote valid check bits over
       it. The poison op found the slot past ACCUM and was ignored, and a
       wrong sum was multicast.
     - high
     - A poison bit travels with every sum through the forwarding path. A
       poison op aborts the chunk in any owned state, and the builder checks a
       per-slot poisoned flag before it starts a packet.
     - ``test_review`` PoisonThroughForwarding, ``test_reliability`` EccErrors
   * - DR-7
     - A last contribution without ``tlast`` on its declared last beat had its
       ``tlast`` 60 cycles later, after the result had left. A packet with
       ``tlast`` on payload beat 3 of 8 declared rows took rows 3 to 7 from
       the next packet and misaligned every later decision.
     - high
     - Framing is checked on the beat where the declared length ends. Extra
       beats are discarded, a short packet is padded with poisoned rows, and
       a result leaves only after its last row's framing has been checked.
     - ``test_drops`` Framing, ``test_review`` FramingLongLateAndEarly
   * - DR-8
     - A modify drained a quiet job whose HOLD slots left only by timeout, and
       an abort of the same group parked behind it and missed its bound. With
       the parking buffer full, one more command stalled the queue head, so a
       create for another group waited a whole group timeout.
     - high
     - An abort never parks. It completes the running drain and the group's
       parked commands with status ABORTED. A command that finds the parking
       buffer full completes at once with status BUSY.
     - ``test_commands`` ParkingAndBusy, ``test_review`` AbortCancelsDrainAndParked, command-engine testbench
   * - DR-9
     - After the abort walk had passed position 2, a first contribution there
       took slot Y. The group was freed with Y still owned, a create reused
       the group, and Y's later expiry cleared the new job's map copy and
       made its used count underflow.
     - high
     - An aborting group allocates nothing, and the abort completes only when
       the used count is zero. Releases carry the slot generation and are
       ignored when it no longer matches.
     - ``test_review`` AbortWalkRaces, allocator testbench
   * - DR-10
     - With 64 slots and egress held, 64 completions were queued. An abort
       released 8 of them, one slot was reused and completed, and the 65th
       queue entry had nowhere to go.
     - high
     - A pending new result is one bit per slot, picked by a rotating
       priority. An abort clears the bit.
     - ``test_review`` CompletionsHeldAbortReuse
   * - DR-11
     - A quiet job's slots had all timed out, so its used count was already
       zero when a retire or modify arrived. No release followed to trigger
       the flip or the free, and the command never completed.
     - high
     - A modify or retire that finds the used count at zero acts at once.
     - ``test_review`` IdleGroupCommandsAtOnce
   * - DR-12
     - A group at full rate holds ``W + 1`` slots, so 64 groups at ``W = 16``
       need 1,088 slots and the throughput test could not pass with 1,024.
     - high
     - The slot budget of ``W + 1`` to ``2W`` per active group is stated. The
       target tests run at ``W`` of at most 8 with quotas summing to at most
       ``SLOTS``, which is the stated condition for isolating groups.
     - ``test_traffic`` FullRate
   * - DR-13
     - Background ops ranked above headers. One busy group's abort needed
       about 33 ops, 66 cycles without a header issue, and 100 queued aborts
       blocked ingress for thousands of cycles.
     - high
     - Three issue priorities: spawned ops, then headers, then background ops
       in spare slots with at least one issue slot in four guaranteed.
     - ``test_review`` AbortsDoNotBlockIngress, ``test_traffic`` ReconfigChurn
   * - DR-14
     - Walk ops competed with the expiry sweep at one priority, and the
       parking buffer could stall the command queue, so no cycle bound for an
       abort could be given.
     - high
     - Background ops have a guaranteed share, walk ops go first among them,
       and an abort never parks. The bound is ``28 x MAX_WINDOW + 44``
       cycles, 492 at the default size (Sambalpur-INR Interface
       Specification, section 12.5).
     - ``test_commands`` AbortBound, ``test_review`` AbortBoundUnderHeaders
   * - DR-15
     - Rows 0 to 3 of a packet were written, the source paused for 5,000
       cycles, the slot was released and reused by another group, and rows 4
       to 7 were added into the other group's chunk. A fixed quarantine
       cannot cover a pause of any length.
     - high
     - Every row carries the slot generation and is dropped at issue when it
       no longer matches. The quarantine covers only the fixed pipeline after
       that check. The 8-bit generation is a stated limit.
     - ``test_review`` PausedPacketSlotReused and AbortCompletingPausedReuse
   * - R2-1
     - An abort released a slot while the completion row of its chunk was
       still in the datapath. The slot was reallocated to another group, the
       late row marked it pending, and the new chunk was sent as a result
       holding one child's data.
     - high
     - The generation changes at release as well as at allocation. A
       completion row sets the pending bit only when its generation matches
       the slot's, and a release clears the pending bit.
     - ``test_review`` AbortCompletingPausedReuse
   * - R2-2
     - An inner engine set its WAIT_PARENT deadline once at the "sent" op,
       while the parent renewed its ACCUM deadline on every contribution. The
       inner engine timed out and notified its children, and the parent then
       completed the chunk for its other children.
     - high
     - The ACCUM deadline runs from allocation only. WAIT_PARENT has its own
       timeout (``wait_timeout``), set longer than the parent's.
     - ``test_review`` InnerTimeoutsOwn
   * - R2-3
     - A worker that missed the abort notification of a chunk retransmitted
       into the RELEASED map copy, was dropped as stale and never got an
       answer.
     - high
     - A RELEASED copy keeps a mark with the abort or expiry reason, and a
       contribution for that same chunk is answered with a unicast late
       notification.
     - ``test_review`` LateNotificationReasons
   * - R2-4
     - After an epoch flip the old RELEASED laps stayed in the window map, so
       chunk 0 of the new epoch was judged stale at every position.
     - high
     - When the used count reaches zero the group stays draining while a
       clear walk sets every map row of the group UNUSED. The flip or the
       free follows the walk.
     - ``test_review`` EpochFlipAfterLaps
   * - R2-5
     - Re-sends were limited to one per timeout. When both the upward partial
       and its first re-send were lost, the children kept retransmitting but
       no further re-send could go up, and the chunk was aborted at the
       timeout.
     - medium
     - Re-sends are limited by their own interval (``resend_interval``),
       shorter than the timeout.
     - ``test_review`` InnerResendInterval
   * - R2-6
     - With completions nine cycles apart, one buffer was still sending a
       9-beat packet while the other waited for its last row check, so the
       next read could not start. Results fell behind by a few cycles per
       chunk and missed the latency target.
     - high
     - Three packet buffers in the result builder.
     - ``test_review_latency`` LastChildLatency
   * - R3-1
     - A child's contribution 16 laps (``32 W`` chunks) late reached the copy
       of the current chunk in ACCUM with the same 4-bit lap. It was
       accumulated into the current chunk, the child's real contribution was
       then dropped as a duplicate, and the result held the wrong data.
     - high
     - Every owned slot holds the full 32-bit sequence of its chunk, and a
       header at an OWNED copy with the same lap is compared with it. Another
       chunk is dropped as STALE_CHUNK with a STALE late notification, or as
       RESULT_UNEXPECTED for a parent's result. A receipt clears a bit only in
       the slot that holds exactly ``S - W``.
     - ``test_identity`` SixteenLapsLateWhileAccumulating
   * - R3-2
     - At a RELEASED copy, a contribution 16 laps late looked one lap newer
       than the released chunk and allocated a slot for its old chunk. The
       real chunk then met that slot and was mixed with the old data.
     - high
     - Each window position keeps its newest allocated chunk *N*. A header
       ``2W`` or more below the *N* of its position is stale whatever its
       lap, and this check comes first in the window map.
     - ``test_identity`` LapsLateAtReleasedCopy
   * - R3-3
     - At an inner group, a retransmission in WAIT_PARENT requested a re-send
       while the parent's result arrived and overwrote the slot. The re-send
       read some rows before the overwrite and some after, so one packet
       carried rows of two different sums.
     - medium
     - A re-send is discarded without a count when its slot has accepted the
       parent's result before the re-send's last row is read.
     - ``test_identity`` ResendAgainstParentResult
   * - R3-4
     - A copy request waited behind held egress while its slot was released
       and reused 128 times, so the 8-bit generation matched again and the
       copy could carry another chunk's data under the original header.
     - medium
     - Copy and re-send requests carry the group, sequence and generation of
       their chunk, and the builder discards a request unless all three match
       the slot after the last row is read.
     - ``test_identity`` CopyHeldAcrossGenerationWrap, and the copy and
       re-send cases CopyWrapMeetsOtherGroup, CopyWrapMeetsLaterChunk,
       ResendWrapMeetsOtherGroup and ResendWrapMeetsLaterChunk, which fail
       when the group or the sequence is left out of the compare
   * - R3-5
     - A burst of set-quota commands to one group, each of which completes at
       once alone, could complete BUSY because the previous one was still in
       flight, although the parking buffer had room.
     - medium
     - A command completes BUSY only when it must wait behind an earlier
       command or a drain of its group and the parking buffer is full.
       Otherwise it waits and completes in push order with its own status.
     - ``test_identity`` CommandBurstOneGroup
   * - R3-6
     - With ``m_axis`` held, the notification already offered on the port no
       longer counted against the 32-entry queue, so 33 notifications were
       kept and the count of drops could not be predicted.
     - low
     - A notification counts against the queue until its beat has been
       accepted on ``m_axis``, so exactly the first 32 are kept.
     - ``test_identity`` NotifyQueueExact
   * - R3-7
     - The egress weights applied only among packets already built. With
       every class backlogged, the result builder's choice decided the mix at
       ``m_axis``, and the stated shares could not be seen at the port.
     - medium
     - The weighted round robin decides the class of each next packet where
       the choice is made, including what the builder reads next.
     - ``test_identity`` EgressWeightShares
   * - R3-8
     - A slot with a pending result had no stated bound on how many other new
       results could be picked before it.
     - low
     - The rotating pick serves a pending slot before more than
       ``SLOTS - 1`` other new results, asserted in ``sbr_result_pick``.
     - assertion in ``sbr_result_pick``
   * - R3-9
     - A NOTIFY_DROPPED record held slot 0 and no destination, so software
       could not tell which worker or group missed a notification.
     - low
     - The record holds the group, the chunk sequence and the destination
       (port or multicast group) of the lost notification.
     - ``test_identity`` NotifyDroppedRecordFields
   * - R3-10
     - With one newest chunk per group and a window of 2, chunk 0 waited for
       a lost contribution while position 1 completed chunks 1, 3 and 5.
       Chunk 5 became the newest chunk, so the late child's retransmission of
       chunk 0 was more than ``2W`` below it and was dropped as STALE_CHUNK,
       and chunk 0 could never complete.
     - high
     - The newest chunk is kept per window position, because each position
       advances on its own under the worker rule.
     - ``test_identity`` SlowPositionKeepsItsChunk, ``test_reliability``
       RandomLoss
   * - DR-16
     - Slot X held poison codes from an earlier aborted chunk, or random
       contents after reset. Two children sent one-row payloads back to back,
       so the second read row 0 four cycles after the first, before the
       first write reached the macro. Its operand came from the forward, but
       its own read returned a double-bit error, which would have poisoned
       and aborted a healthy chunk.
     - high
     - An op that takes its operand from the adder output ignores its own
       read data, ECC flags and error counts, as an overwrite does. Poison
       reaches it through the forward only.
     - ``test_schedule`` ForwardedReadAfterReset and ForwardedReadOverPoison,
       and PoisonForwardedToLast and PoisonReadAtMacro for poison at four and
       eight cycles
   * - DR-17
     - With the loop at seven cycles the completion write and every builder
       read moved one cycle later, and the latency budget had not been
       redone. At ``STREAM_BITS = 512`` the builder reads 16 rows, so that
       build is about eight cycles slower than the default.
     - medium
     - The budget was redone. The 48-cycle target is held at the default
       build, and the 512-bit figure is measured and reported beside it. A
       top-level assertion checks that the builder reads a new result's rows
       only after their last write has reached the macro.
     - ``test_traffic`` IsolatedLatency and ``test_review_latency``
       LastChildLatency at the ``full`` and ``narrow`` builds,
       ``test_schedule`` BuilderAfterLastWrite
   * - DR-18
     - Sixteen children sent 512-byte E4M3 contributions back to back at the
       default build. Each packet is five beats but eight datapath cycles, so
       the payload FIFO filled with beats worth two rows each. With ten FP8
       beats ahead of the last one, the first result beat left about 52 to 55
       cycles after the last beat. The last header also arrives only four
       beats before the last beat, so its decision lands four cycles later
       than for BF16.
     - high
     - Ingress admits payload beats by row credits, an FP8 beat taking two,
       so the backlog in cycles is that of BF16. The FP8 budget was redone at
       about 43 to 46 cycles. The rate target for FP8 is stated as the BF16
       element rate, because ingress is held back by the datapath.
     - ``test_traffic`` FullRateFp8 at the ``full`` build, with the 512-bit
       figures reported from the ``narrow`` build
   * - DR-19
     - An E5M2 packet declared 512 bytes (eight rows, four beats) and ended
       on payload beat 1. Padding counted in rows gave four poisoned entries
       while the accumulator popped one entry per two rows, so two entries
       became rows of the next packet of another group, and every later
       packet was out of step until reset. A 320-byte packet with one beat
       delivered left one extra entry.
     - high
     - Every count that moves payload FIFO entries is in beats. An FP8 pad
       beat poisons both of its rows, dropped payloads are discarded by
       beats, and every entry carries a last-beat flag that the accumulator
       checks by assertion against the packet's last row.
     - ``test_fp8`` EarlyLast
   * - DR-20
     - A sum below -464 narrowed to 0xFF at the root, which its own workers
       received, while an inner engine widened its parent's 0xFF to the
       positive canonical NaN and sent 0x7F, so E4M3 NaN bytes differed with
       tree depth.
     - low
     - Every NaN the engine sends is its canonical NaN, 0x7F in E4M3 and
       0x7E in E5M2, whatever the sign of the value that overflowed.
     - ``test_fp8`` NegativeOverflow
   * - DR-21
     - SoftFloat has no 8-bit formats, so a model that converted FP8 with
       ml-dtypes had nothing to check its rounding against.
     - low
     - The model widens and narrows FP8 with its own exact rounding code,
       and ml-dtypes checks every FP8 conversion it makes. Where ml-dtypes
       gives a NaN of the other sign, NaN is compared with NaN.
     - model tests ``test_fp8_widen_all_codes`` and
       ``test_fp8_narrow_boundaries`` in ``dv/sbr_model/test_arith.py``
   * - DR-22
     - Many child-order groups received children 15 to 1 first and then
       child 0, one group after another. Each fold started a chain of
       replays, and replay decisions could reach the accumulator faster than
       it folded them. The decision queue is sized by ingress packet credits,
       which a replay never takes, so an entry could be lost and every later
       decision paired with the wrong payload rows.
     - high
     - A replay issues only while it holds one of ``REPLAY_CREDITS`` (2)
       credits, returned when the accumulator ends the replay, and the
       decision queue is ``PACKET_CREDITS + REPLAY_CREDITS`` deep. Op issue
       and the accumulator assert the credit bound and that the queue never
       overflows.
     - ``test_review`` ReverseFoldBurst, tracker testbench
   * - DR-23
     - A parking row read at a fixed distance ahead of its take met a take
       that slipped for a nearly full record queue or a packet ahead that
       paused, so the parked word reached the operand stage with no op, or
       the wrong row, waiting for it.
     - high
     - A parking read is a prefetch bound to the take of the same chunk row
       a fixed number of cycles later. If the take slips, the word is
       discarded uncounted and the row is read again.
     - ``test_review`` ReplaySlippedTakes
   * - DR-24
     - With chunk S in HOLD, child 1's contribution for S + W was parked and
       child 0's then proved receipt of S and folded with child 1 parked. One
       op spawned an ack and a replay, while the spawned-op queue allows one
       per op, so a replay or an ack was lost.
     - high
     - Replays leave the spawned-op queue for a per-slot replay-pending bit,
       picked in rotation at spawned priority, with at most one replay
       outstanding per chunk.
     - ``test_review`` FoldProvesReceipt, tracker testbench
   * - DR-25
     - An abort released two chunks with many parked entries each, a few
       cycles apart, and the second chunk's entries were lost while the first
       drained. With more entries than the quarantine delay, the first chunk
       slot could be allocated again and its row rewritten before its drain
       ended.
     - high
     - A released chunk slot with parked entries joins a ``SLOTS``-deep drain
       FIFO. A drainer reads its row once, releases its entries up to two at
       a time with the used count lowered by each, and only then sends the
       chunk slot to quarantine.
     - ``test_review`` ParkedEntriesReleased, slot allocator testbench
   * - DR-26
     - Three replays of one chunk passed stage A and the chunk was poisoned
       during the first. The other two were discarded as stale, so their
       parking rows were never read and their slots stayed in the used count
       with no owner, and the group's abort never completed.
     - high
     - The accumulator ends every replay decision it loads exactly once,
       whatever becomes of it, and the end releases the parking slot the
       replay owns. A parking slot gets a new generation when it is taken and
       when it is released.
     - ``test_review`` ReplaysCutShort, slot allocator testbench
   * - DR-27
     - 64 groups of 16 children sent round by round over both streams. In
       the round of child 15 every header completed its chunk and was the
       last receipt of chunk S - W, so each brought an ack, the release of
       S - W and later the sent op of S. At one op every two cycles that was
       6 to 8 ops per 9 cycles against 4.5 issue slots, the header queues
       filled, the header lag reached about 100 cycles and the last results
       left near T + 130.
     - high
     - The slot-op pipeline issues one op per cycle in every build, with
       1R1W RAMs in the group table, slot allocator and tracker and each
       unit forwarding the write of the op one cycle ahead. Receipts stay
       ack ops. The same burst loads the pipeline to 89%.
     - open: ``test_streams`` BurstLatency; the slot-op pipeline model at
       one op per cycle (``make model``) covers the forwarding
   * - DR-28
     - Completions arrived at two per 9 cycles, and a packet buffer was held
       about 19 cycles from its first read to its last beat, so three
       buffers gave one packet per 6.3 cycles. Each result waited about 1.8
       cycles longer than the one before, and the last of 64 left near
       T + 150.
     - high
     - The builder has five packet buffers in one pool at two streams. A
       packet is bound to an egress stream only when it has been checked and
       is presented, to whichever stream is free first.
     - open: ``test_streams`` BurstLatency and HeldEgress
   * - DR-29
     - One-row packets on both streams with 8 waiting headers each. At one
       op every two cycles the last header waited about 137 cycles against
       the stated 105, and a command waited behind 16 headers instead of 8,
       which broke the stated command and abort bounds.
     - medium
     - With one op per cycle the header-lag, command and abort bounds come
       out no larger in cycles than at one stream, and the specification
       restates them for both builds.
     - open: ``test_streams`` LagTwoStreams and AbortTwoStreams
   * - DR-30
     - A packet of group A to slot X was decided on stream 0 and its source
       paused for 5,000 cycles. A was aborted and X reallocated to group B,
       whose packets to X on stream 1 waited behind the older decision, and
       so did every later packet of stream 1, whose ``tready`` stayed low for
       the rest of the pause.
     - medium
     - The same-slot dispatch rule compares slot and generation. An older
       decision whose generation no longer matches its slot holds nothing
       and is discarded at its own start.
     - open: ``test_streams`` PausedStaleSlot
   * - DR-31
     - A bank of 1,024 words of 4,992 bits on the 2048 x 39 macro was half
       empty and took 512 macros, twice the one-stream macro area, and the
       RAM wrapper's smallest-footprint rule could pick the 256 x 34 macro
       and 2,352 macros.
     - medium
     - Each bank maps to ``fakeram7_256x256`` macros, 20 wide and 4 deep,
       320 macros in all at about the one-stream area. The depth select
       between the macros and the read flops is timed by synthesis.
     - open: ``make synth`` at the ``dual`` build
