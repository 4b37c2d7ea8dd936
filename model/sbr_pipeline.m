-- ============================================================================
-- sbr_pipeline.m : slot-op pipeline and datapath, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  GROUPS         : 2;    -- group 0 takes commands, group 1 only traffic
  SLOTS          : 2;
  CHILDREN       : 2;    -- group 0, group 1 has one child
  ROWS           : 2;    -- payload rows per packet
  LAPS           : 4;
  SEQS           : 8;    -- 2 * W * LAPS with W = 1
  HDR_SEQS       : 3;    -- chunks 0 .. 2 appear in headers
  GENS           : 4;
  EPOCHS         : 2;
  QUOTA          : 2;
  LATENCY        : 6;    -- row read to row write
  QUARANTINE     : 2;    -- cycles from release to free list
  SPAWN_DEPTH    : 2;
  PAYLOAD_DEPTH  : 2;
  DECISION_DEPTH : 2;
  PACKETS        : 2;
  HDR_DEPTH      : 1;    -- accepted headers waiting for issue
  COMMANDS       : 1;    -- 1 software may push modify and abort
  EXPIRIES       : 0;
  ERRORS         : 0;
  WAIT_LIMIT     : 16;   -- cycles a ready op may wait, stall detector
  CHILD_ORDER    : 0;    -- 1 group 0 sums in child order
  REPLAY_CREDITS : 2;    -- decision entries reserved for replays

  -- issue rate and the bypasses of the one-op-per-cycle pipeline
  ISSUE_GAP      : 2;    -- cycles between issue slots, 1 or 2
  BYPASS_CFG     : 1;    -- group table configuration row
  BYPASS_STATE   : 1;    -- group state and active-copy pointer
  BYPASS_USED    : 1;    -- used count and quota
  BYPASS_MAP     : 2;    -- window map row, 1 only from the op one cycle ahead
  BYPASS_DIR     : 1;    -- parking directory row
  BYPASS_GEN     : 1;    -- generation of a referenced slot
  BYPASS_SLOT    : 1;    -- tracker slot-state row
  FREE_REFILL    : 2;    -- free-list heads refilled per cycle

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  group_t : 0 .. GROUPS - 1;
  slot_t  : 0 .. SLOTS - 1;
  child_t : 0 .. CHILDREN - 1;
  row_t   : 0 .. ROWS - 1;
  seq_t   : 0 .. SEQS - 1;
  lap_t   : 0 .. LAPS - 1;
  copy_t  : 0 .. 1;
  gen_t   : 0 .. GENS - 1;
  epoch_t : 0 .. EPOCHS - 1;
  phase_t : 0 .. 3;
  used_t  : 0 .. SLOTS;
  wait_t  : 0 .. QUARANTINE;
  -- read and decide cycles of stages G, A (with its directory cycle) and T
  pos_t   : enum { P_GR, P_GD, P_AR, P_AM, P_AD, P_TR, P_TD };
  age_t   : 0 .. 3;

  cursor_t  : 0 .. CHILDREN;
  credit_t  : 0 .. REPLAY_CREDITS;

  op_kind_t : enum { OP_HDR, OP_ACK, OP_RELEASE, OP_SENT, OP_POISON,
                     OP_EXPIRE, OP_MODIFY, OP_ABORT, OP_CREATE, OP_FINISH,
                     OP_FREE, OP_WALK_ABORT, OP_WALK_CLEAR, OP_REPLAY,
                     OP_PREL };

  action_t : enum { ACT_DROP, ACT_NEW, ACT_HIT };

  -- child-order verdict of stage A
  verdict_t : enum { CV_NONE, CV_FOLD, CV_PARK, CV_OPEN_PARK, CV_REPLAY,
                     CV_DROP };

  -- what a decision does to the fold order of its rows
  order_t : enum { ORD_FOLD, ORD_PARK };

  group_state_t : enum { GS_FREE, GS_ACTIVE, GS_DRAINING, GS_ABORTING };

  group_rec_t : record
    state : group_state_t;
    ptr   : copy_t;
    used  : used_t;
  end;

  map_state_t : enum { M_UNUSED, M_OWNED, M_RELEASED };

  map_copy_t : record
    state : map_state_t;
    slot  : slot_t;
    lap   : lap_t;
  end;

  slot_state_t : enum { S_ACCUM, S_COMPLETING, S_HOLD, S_RELEASING };

  -- slot-state RAM of stage T, rewritten only on allocation
  slot_rec_t : record
    state : slot_state_t;
    gen   : gen_t;
    group : group_t;
    seq   : seq_t;
    epoch : epoch_t;
    bits  : array [child_t] of boolean;
  end;

  -- Child-order fields stay undefined on a normal chunk.  child and order
  -- give the fold order of the rows, which the hardware does not carry.
  decision_t : record
    action    : action_t;
    slot      : slot_t;
    gen       : gen_t;
    first     : boolean;
    last      : boolean;
    order     : order_t;
    child     : child_t;
    replay    : boolean;
    accept    : boolean;
    group     : group_t;
    park      : boolean;
    park_slot : slot_t;
    park_gen  : gen_t;
  end;

  -- value: children folded in order on a chunk row, the child on a parking
  -- row
  rmw_t : record
    valid : boolean;
    slot  : slot_t;
    gen   : gen_t;
    row   : row_t;
    last  : boolean;
    value : cursor_t;
  end;

  -- parking directory row of a chunk slot
  dir_row_t : record
    cursor : cursor_t;
    parked : array [child_t] of boolean;
    park   : array [child_t] of slot_t;
  end;

  -- Rows an op read before the op ahead wrote them.  Kept only for a bypass
  -- that is switched off, and left undefined otherwise.
  snap_t : record
    cfg      : array [copy_t] of epoch_t;
    state    : group_state_t;
    ptr      : copy_t;
    used     : used_t;
    map      : array [copy_t] of map_copy_t;
    dir_slot : slot_t;
    dir      : dir_row_t;
    gen      : gen_t;
    slot     : slot_rec_t;
  end;

  op_t : record
    valid    : boolean;
    kind     : op_kind_t;
    group    : group_t;
    seq      : seq_t;
    child    : child_t;
    epoch    : epoch_t;
    cfg      : array [copy_t] of epoch_t;
    copy     : copy_t;
    slot     : slot_t;
    gen      : gen_t;
    action   : action_t;
    ack      : boolean;
    ack_slot : slot_t;
    ack_gen  : gen_t;
    verdict  : verdict_t;
    dup      : boolean;
    complete : boolean;
    next     : boolean;
    park     : boolean;
    park_slot : slot_t;
    park_gen : gen_t;
    snap     : snap_t;
  end;

  replay_end_t : record
    park  : boolean;
    slot  : slot_t;
    gen   : gen_t;
    group : group_t;
  end;

  drain_t : record
    slot  : slot_t;
    group : group_t;
  end;

  -- owners of every slot and users of every group, counted in one pass
  tally_t : 0 .. 15;
  ledger_t : record
    owners : array [slot_t] of tally_t;
    parks  : array [slot_t] of tally_t;
    used   : array [group_t] of tally_t;
  end;

  -- Events of one cycle for the covers, cleared before the state is stored
  event_t : enum { EV_PARK, EV_OPEN_PARK, EV_NO_SLOT, EV_DUPLICATE,
                   EV_FOLD_OPEN, EV_FOLD_NEXT, EV_PARK_DRAINING,
                   EV_REPLAY_ACCEPT, EV_REPLAY_NEXT,
                   EV_REPLAY_COMPLETE, EV_REPLAY_DISCARD, EV_REPLAY_WAIT,
                   EV_REPLAY_STALE_BEFORE, EV_REPLAY_STALE_DURING,
                   EV_REPLAY_POISON, EV_PREL, EV_DRAIN_JOIN, EV_DRAIN_ENTRY,
                   EV_DRAIN_DONE, EV_EXPIRE_PARKED,
                   EV_ABORT_PARKED, EV_RELEASE_REPLAYING, EV_ORDERED_RESULT,
                   EV_IDLE_BY_PARK };

  header_t : record
    group : group_t;
    seq   : seq_t;
    child : child_t;
    epoch : epoch_t;
  end;

  builder_state_t : enum { B_IDLE, B_READ, B_EGRESS };

  command_t : enum { C_IDLE, C_MODIFY, C_DRAIN, C_CLEAR, C_FINISH,
                     C_ABORT, C_WALK0, C_WALK1, C_ABORT_WAIT, C_ABORT_CLEAR,
                     C_FREE, C_CREATE, C_DONE };

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  phase       : phase_t;

  -- ingress
  in_loaded   : boolean;
  in_beat     : 1 .. ROWS;
  packets     : 0 .. PACKETS;
  hdr_count   : 0 .. HDR_DEPTH;
  hdr_queue   : array [0 .. HDR_DEPTH - 1] of header_t;
  payload     : array [0 .. PAYLOAD_DEPTH - 1] of row_t;
  pay_count   : 0 .. PAYLOAD_DEPTH;
  decisions   : array [0 .. DECISION_DEPTH + REPLAY_CREDITS - 1] of decision_t;
  dec_count   : 0 .. DECISION_DEPTH + REPLAY_CREDITS;

  -- issue and stages
  stage       : array [pos_t] of op_t;
  spawn       : array [0 .. SPAWN_DEPTH - 1] of op_t;
  spawn_count : 0 .. SPAWN_DEPTH;
  expire_wait : boolean;
  expire_op   : op_t;
  bg_streak   : 0 .. 3;
  bg_passed   : 0 .. 4;
  hdr_age     : 0 .. WAIT_LIMIT;
  bg_age      : 0 .. WAIT_LIMIT;
  spawn_age   : 0 .. WAIT_LIMIT;
  replay_out  : credit_t;
  rends       : array [0 .. REPLAY_CREDITS - 1] of replay_end_t;
  rend_count  : credit_t;

  -- stage G
  cfg         : array [group_t] of array [copy_t] of epoch_t;

  -- stage A
  grp         : array [group_t] of group_rec_t;
  map         : array [group_t] of array [copy_t] of map_copy_t;
  gen         : array [slot_t] of gen_t;
  free_list   : array [0 .. SLOTS - 1] of slot_t;
  free_count  : 0 .. SLOTS;
  heads       : 0 .. 2;      -- free-list heads ready, FREE_REFILL < 2 only
  map_age     : array [group_t] of age_t;   -- BYPASS_MAP = 1 only
  quarantined : array [slot_t] of boolean;
  quar_left   : array [slot_t] of wait_t;
  idle_seen   : boolean;
  dir         : array [slot_t] of dir_row_t;
  drain       : array [0 .. SLOTS - 1] of drain_t;
  drain_count : 0 .. SLOTS;
  parking     : array [slot_t] of boolean;   -- taken for parking, not released

  -- stage T
  slot        : array [slot_t] of slot_rec_t;
  replay_pending : array [slot_t] of boolean;

  -- datapath and builder
  rmw         : array [1 .. LATENCY] of rmw_t;
  row_ok      : array [slot_t] of array [row_t] of boolean;
  row_value   : array [slot_t] of array [row_t] of cursor_t;
  rep_row     : row_t;   -- next row of the replay at the head
  poisoned    : array [slot_t] of boolean;
  pending     : array [slot_t] of boolean;
  b_state     : builder_state_t;
  b_slot      : slot_t;
  b_gen       : gen_t;
  b_row       : row_t;

  -- command engine for group 0, reliability sweep
  command     : command_t;
  expiries    : 0 .. EXPIRIES;
  errors      : 0 .. ERRORS;

  ev          : array [event_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function copy_of(s : seq_t) : copy_t;
begin
  return s % 2;
end;

function lap_of(s : seq_t) : lap_t;
begin
  return (s / 2) % LAPS;
end;

-- Laps 1 .. LAPS/2-1 ahead of the stored lap are newer, the rest are older.
function lap_newer(l : lap_t; stored : lap_t) : boolean;
begin
  return l != stored & (l + LAPS - stored) % LAPS < LAPS / 2;
end;

function owner_count(x : slot_t) : 0 .. GROUPS * 2;
var
  n : 0 .. GROUPS * 2;
begin
  n := 0;
  for g : group_t do
    for cp : copy_t do
      if map[g][cp].state = M_OWNED then
        if map[g][cp].slot = x then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function in_free_list(x : slot_t) : 0 .. SLOTS;
var
  n : 0 .. SLOTS;
begin
  n := 0;
  for i : 0 .. SLOTS - 1 do
    if i < free_count then
      if free_list[i] = x then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function owned(x : slot_t) : boolean;
begin
  return owner_count(x) > 0;
end;

function children(g : group_t) : 1 .. CHILDREN;
begin
  if g = 0 then
    return CHILDREN;
  end;
  return 1;
end;

function no_bits(x : slot_t) : boolean;
begin
  return forall c : child_t do !slot[x].bits[c] end;
end;

function all_bits(x : slot_t) : boolean;
begin
  return forall c : child_t do c >= children(slot[x].group) | slot[x].bits[c] end;
end;

function ordered(g : group_t) : boolean;
begin
  return CHILD_ORDER = 1 & g = 0;
end;

function dir_has_entries(x : slot_t) : boolean;
begin
  return exists c : child_t do dir[x].parked[c] end;
end;

-- set directory entries that name x as their parking slot
function dir_count(x : slot_t) : 0 .. SLOTS * CHILDREN;
var
  n : 0 .. SLOTS * CHILDREN;
begin
  n := 0;
  for y : slot_t do
    for c : child_t do
      if dir[y].parked[c] then
        if dir[y].park[c] = x then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function drain_slot_count(x : slot_t) : 0 .. SLOTS;
var
  n : 0 .. SLOTS;
begin
  n := 0;
  for i : 0 .. SLOTS - 1 do
    if i < drain_count then
      if drain[i].slot = x then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function decision_owns_park(var d : decision_t; x : slot_t) : boolean;
begin
  if d.action = ACT_DROP then
    return false;
  end;
  if isundefined(d.replay) then
    return false;
  end;
  if d.replay & d.park then
    return d.park_slot = x;
  end;
  return false;
end;

-- an op that stage A has decided and stage T has not
function past_a(s : pos_t) : boolean;
begin
  return s = P_TR | s = P_TD;
end;

-- replays of chunk x from the pending bit to their decision in stage T
function replays_outstanding(x : slot_t) : 0 .. 4;
var
  n : 0 .. 4;
begin
  n := (replay_pending[x] ? 1 : 0);
  for s : pos_t do
    if stage[s].valid then
      if stage[s].kind = OP_REPLAY & stage[s].slot = x then
        if !past_a(s) then
          n := n + 1;
        elsif stage[s].verdict = CV_REPLAY then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function replay_ops() : credit_t;
var
  n : 0 .. 3 + DECISION_DEPTH + REPLAY_CREDITS;
begin
  n := rend_count;
  for s : pos_t do
    if stage[s].valid then
      if stage[s].kind = OP_REPLAY then
        n := n + 1;
      end;
    end;
  end;
  for i : 0 .. DECISION_DEPTH + REPLAY_CREDITS - 1 do
    if i < dec_count then
      if decisions[i].action != ACT_DROP then
        if !isundefined(decisions[i].replay) then
          if decisions[i].replay then
            n := n + 1;
          end;
        end;
      end;
    end;
  end;
  return n;
end;

function decisions_of(replay : boolean) : 0 .. DECISION_DEPTH + REPLAY_CREDITS;
var
  n : 0 .. DECISION_DEPTH + REPLAY_CREDITS;
  r : boolean;
begin
  n := 0;
  for i : 0 .. DECISION_DEPTH + REPLAY_CREDITS - 1 do
    if i < dec_count then
      r := false;
      if decisions[i].action != ACT_DROP then
        if !isundefined(decisions[i].replay) then
          r := decisions[i].replay;
        end;
      end;
      if r = replay then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function decision_limit() : 0 .. DECISION_DEPTH + REPLAY_CREDITS;
begin
  return DECISION_DEPTH + (CHILD_ORDER = 1 ? REPLAY_CREDITS : 0);
end;

-- A row holds data of the slot's current allocation, as the next read sees
-- it with in-flight writes forwarded.
function row_current(x : slot_t; r : row_t) : boolean;
begin
  for i : 1 .. LATENCY do
    if rmw[i].valid then
      if rmw[i].slot = x & rmw[i].row = r then
        return rmw[i].gen = gen[x];
      end;
    end;
  end;
  return row_ok[x][r];
end;

-- Children folded in order on a chunk row, as the next read sees it
function row_folds(x : slot_t; r : row_t) : cursor_t;
begin
  for i : 1 .. LATENCY do
    if rmw[i].valid then
      if rmw[i].slot = x & rmw[i].row = r then
        return rmw[i].value;
      end;
    end;
  end;
  return row_value[x][r];
end;

function park_rows_written(p : slot_t) : boolean;
begin
  return (forall r : row_t do row_ok[p][r] end)
         & !(exists i : 1 .. LATENCY do rmw[i].valid & rmw[i].slot = p end);
end;

procedure clear_op(var op : op_t);
begin
  undefine op;
  op.valid := false;
end;

procedure push_spawn(op : op_t);
begin
  assert spawn_count < SPAWN_DEPTH "spawn FIFO overflow";
  spawn[spawn_count] := op;
  spawn_count := spawn_count + 1;
end;

procedure spawn_slot_op(kind : op_kind_t; x : slot_t; g : gen_t);
var
  op : op_t;
begin
  clear_op(op);
  op.valid := true;
  op.kind  := kind;
  op.slot  := x;
  op.gen   := g;
  push_spawn(op);
end;

procedure spawn_release(x : slot_t);
var
  op : op_t;
begin
  clear_op(op);
  op.valid := true;
  op.kind  := OP_RELEASE;
  op.slot  := x;
  op.gen   := slot[x].gen;
  op.group := slot[x].group;
  op.copy  := copy_of(slot[x].seq);
  push_spawn(op);
end;

procedure push_decision(action : action_t; x : slot_t; g : gen_t;
                        first : boolean; last : boolean);
begin
  assert dec_count < decision_limit() "decision FIFO overflow";
  undefine decisions[dec_count];
  decisions[dec_count].action := action;
  if action != ACT_DROP then
    decisions[dec_count].slot  := x;
    decisions[dec_count].gen   := g;
    decisions[dec_count].first := first;
    decisions[dec_count].last  := last;
  end;
  dec_count := dec_count + 1;
end;

-- Fold order of the rows of the decision just pushed
procedure order_decision(order : order_t; c : child_t);
begin
  decisions[dec_count - 1].order := order;
  decisions[dec_count - 1].child := c;
end;

procedure push_replay_decision(op : op_t; accept : boolean);
var
  d : decision_t;
begin
  assert dec_count < decision_limit() "decision FIFO overflow";
  undefine d;
  d.action := ACT_HIT;
  d.slot   := op.slot;
  d.gen    := op.gen;
  d.first  := false;
  d.replay := true;
  d.accept := accept;
  d.group  := op.group;
  d.park   := op.verdict = CV_REPLAY;
  if d.park then
    d.park_slot := op.park_slot;
    d.park_gen  := op.park_gen;
    d.order     := ORD_FOLD;
    d.child     := op.child;
    d.last      := op.complete;
  else
    d.last := false;
  end;
  decisions[dec_count] := d;
  dec_count := dec_count + 1;
end;

procedure push_replay_end(d : decision_t);
begin
  assert rend_count < REPLAY_CREDITS "replay end FIFO overflow";
  undefine rends[rend_count];
  rends[rend_count].park := d.park;
  if d.park then
    rends[rend_count].slot  := d.park_slot;
    rends[rend_count].gen   := d.park_gen;
    rends[rend_count].group := d.group;
  end;
  rend_count := rend_count + 1;
end;

procedure to_quarantine(x : slot_t);
begin
  quarantined[x] := true;
  quar_left[x]   := QUARANTINE;
end;

-- ----------------------------------------------------------------------------
-- Stage T
-- ----------------------------------------------------------------------------

procedure release_slot(x : slot_t);
begin
  slot[x].state     := S_RELEASING;
  pending[x]        := false;
  replay_pending[x] := false;
  spawn_release(x);
  undefine slot[x].seq;
  undefine slot[x].bits;
end;

-- a replay of chunk x between its pending bit and the end of its rows
function replaying(x : slot_t) : boolean;
begin
  if replays_outstanding(x) > 0 then
    return true;
  end;
  for i : 0 .. DECISION_DEPTH + REPLAY_CREDITS - 1 do
    if i < dec_count then
      for p : slot_t do
        if decision_owns_park(decisions[i], p) then
          if decisions[i].slot = x then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- release of a chunk by poison, expiry or abort, with its covers
procedure abandon_slot(x : slot_t; parked : event_t);
begin
  if ordered(slot[x].group) then
    if dir_has_entries(x) then
      ev[parked] := true;
    end;
    if replaying(x) then
      ev[EV_RELEASE_REPLAYING] := true;
    end;
  end;
  release_slot(x);
end;

procedure open_chunk(op : op_t; x : slot_t);
begin
  slot[x].state := S_ACCUM;
  slot[x].gen   := op.gen;
  slot[x].group := op.group;
  slot[x].seq   := op.seq;
  slot[x].epoch := op.epoch;
  for c : child_t do
    slot[x].bits[c] := (c = op.child);
  end;
  if children(op.group) = 1 then
    slot[x].state := S_COMPLETING;
  end;
end;

-- Stage T holds the chunk in its own view unless its release is on the way.
function tracker_live(x : slot_t; g : gen_t) : boolean;
begin
  if isundefined(slot[x].gen) then
    return false;
  end;
  return slot[x].gen = g & slot[x].state != S_RELEASING;
end;

procedure stage_t_ordered(op : op_t);
var
  x    : slot_t;
  c    : child_t;
  live : boolean;
begin
  x    := op.slot;
  c    := op.child;
  live := tracker_live(x, op.gen);
  switch op.verdict
  case CV_OPEN_PARK:
    open_chunk(op, x);
    push_decision(ACT_NEW, op.park_slot, op.park_gen, true, false);
    order_decision(ORD_PARK, c);
  case CV_FOLD:
    if op.action = ACT_NEW then
      open_chunk(op, x);
      push_decision(ACT_NEW, x, op.gen, true, false);
      order_decision(ORD_FOLD, 0);
    elsif live then
      assert slot[x].state = S_ACCUM & !slot[x].bits[c]
        "fold against the tracker's bitmap";
      slot[x].bits[c] := true;
      if op.complete then
        slot[x].state := S_COMPLETING;
      end;
      if op.next then
        replay_pending[x] := true;
        ev[EV_FOLD_NEXT]  := true;
      end;
      if c = 0 then
        ev[EV_FOLD_OPEN] := true;
      end;
      push_decision(ACT_HIT, x, op.gen, c = 0, op.complete);
      order_decision(ORD_FOLD, c);
    else
      push_decision(ACT_DROP, 0, 0, false, false);
    end;
  case CV_PARK:
    if live then
      assert slot[x].state = S_ACCUM & !slot[x].bits[c]
        "park against the tracker's bitmap";
      slot[x].bits[c] := true;
    end;
    push_decision(ACT_NEW, op.park_slot, op.park_gen, true, false);
    order_decision(ORD_PARK, c);
  case CV_DROP:
    if op.dup & live then
      assert slot[x].state = S_ACCUM & slot[x].bits[c]
        "duplicate against the tracker's bitmap";
    end;
    push_decision(ACT_DROP, 0, 0, false, false);
  end;
end;

procedure stage_t_replay(op : op_t);
var
  x      : slot_t;
  accept : boolean;
begin
  x      := op.slot;
  accept := false;
  if op.verdict = CV_REPLAY then
    if tracker_live(x, op.gen) then
      assert slot[x].state = S_ACCUM & slot[x].bits[op.child]
        "replay against the tracker's bitmap";
      accept := true;
      if op.complete then
        slot[x].state := S_COMPLETING;
        ev[EV_REPLAY_COMPLETE] := true;
      end;
      if op.next then
        replay_pending[x] := true;
        ev[EV_REPLAY_NEXT] := true;
      end;
    else
      ev[EV_REPLAY_DISCARD] := true;
    end;
  end;
  push_replay_decision(op, accept);
end;

procedure stage_t_hdr(op : op_t);
var
  x : slot_t;
begin
  if !isundefined(op.verdict) then
    if op.verdict != CV_NONE then
      stage_t_ordered(op);
      if op.ack then
        spawn_slot_op(OP_ACK, op.ack_slot, op.ack_gen);
        spawn[spawn_count - 1].child := op.child;
      end;
      return;
    end;
  end;
  switch op.action
  case ACT_DROP:
    push_decision(ACT_DROP, 0, 0, false, false);
  case ACT_NEW:
    x := op.slot;
    open_chunk(op, x);
    push_decision(ACT_NEW, x, op.gen, true, children(op.group) = 1);
  case ACT_HIT:
    x := op.slot;
    if slot[x].gen = op.gen & slot[x].state = S_ACCUM & !slot[x].bits[op.child] then
      slot[x].bits[op.child] := true;
      if all_bits(x) then
        slot[x].state := S_COMPLETING;
        push_decision(ACT_HIT, x, op.gen, false, true);
      else
        push_decision(ACT_HIT, x, op.gen, false, false);
      end;
    else
      -- duplicate, copy request or stale
      push_decision(ACT_DROP, 0, 0, false, false);
    end;
  end;
  if op.ack then
    undefine x;
    spawn_slot_op(OP_ACK, op.ack_slot, op.ack_gen);
    spawn[spawn_count - 1].child := op.child;
  end;
end;

procedure stage_t_op(op : op_t);
var
  x : slot_t;
begin
  if op.kind = OP_HDR then
    stage_t_hdr(op);
    return;
  end;
  if op.kind = OP_REPLAY then
    stage_t_replay(op);
    return;
  end;
  if op.kind = OP_WALK_ABORT & op.action = ACT_DROP then
    return;
  end;
  if !(op.kind = OP_ACK | op.kind = OP_SENT | op.kind = OP_POISON
       | op.kind = OP_EXPIRE | op.kind = OP_WALK_ABORT) then
    return;
  end;

  x := op.slot;
  if isundefined(slot[x].gen) then
    return;
  end;
  if slot[x].gen != op.gen then
    return;
  end;

  switch op.kind
  case OP_ACK:
    if slot[x].state = S_COMPLETING | slot[x].state = S_HOLD then
      slot[x].bits[op.child] := false;
      if slot[x].state = S_HOLD & no_bits(x) then
        release_slot(x);
      end;
    end;
  case OP_SENT:
    if slot[x].state = S_COMPLETING then
      slot[x].state := S_HOLD;
      if no_bits(x) then
        release_slot(x);
      end;
    end;
  case OP_POISON, OP_WALK_ABORT:
    if slot[x].state != S_RELEASING then
      abandon_slot(x, EV_ABORT_PARKED);
    end;
  case OP_EXPIRE:
    if slot[x].state = S_ACCUM | slot[x].state = S_HOLD then
      abandon_slot(x, EV_EXPIRE_PARKED);
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Stage A
-- ----------------------------------------------------------------------------

-- slots that stage A can take in this cycle
function free_heads() : 0 .. 2;
begin
  if FREE_REFILL >= 2 then
    return (free_count < 2 ? free_count : 2);
  end;
  return heads;
end;

procedure take_slot(g : group_t; var x : slot_t);
begin
  if FREE_REFILL < 2 then
    assert heads > 0 "slot taken from an empty head";
    heads := heads - 1;
  end;
  x := free_list[0];
  for i : 0 .. SLOTS - 1 do
    if i + 1 < free_count then
      free_list[i] := free_list[i + 1];
    end;
  end;
  undefine free_list[free_count - 1];
  free_count := free_count - 1;

  gen[x]      := (gen[x] + 1) % GENS;
  poisoned[x] := false;
  for r : row_t do
    row_ok[x][r]    := false;
    row_value[x][r] := 0;
  end;
  grp[g].used := grp[g].used + 1;
end;

procedure used_down(g : group_t);
begin
  grp[g].used := grp[g].used - 1;
  if grp[g].used = 0 & (grp[g].state = GS_DRAINING | grp[g].state = GS_ABORTING) then
    idle_seen := true;
  end;
end;

procedure allocate(var op : op_t);
var
  x : slot_t;
  g : group_t;
begin
  g := op.group;
  take_slot(g, x);
  map[g][copy_of(op.seq)].state := M_OWNED;
  map[g][copy_of(op.seq)].slot  := x;
  map[g][copy_of(op.seq)].lap   := lap_of(op.seq);

  -- every allocation writes the directory row whole
  if CHILD_ORDER = 1 then
    dir[x].cursor := 0;
    for c : child_t do
      dir[x].parked[c] := false;
      undefine dir[x].park[c];
    end;
  end;

  op.action := ACT_NEW;
  op.slot   := x;
  op.gen    := gen[x];
end;

-- parking slot for child op.child of chunk x
procedure take_parking(var op : op_t; x : slot_t);
var
  p : slot_t;
begin
  take_slot(op.group, p);
  assert !parking[p] "parking slot taken twice";
  parking[p] := true;
  dir[x].parked[op.child] := true;
  dir[x].park[op.child]   := p;
  op.park_slot := p;
  op.park_gen  := gen[p];
end;

procedure release_parking(p : slot_t; g : group_t);
begin
  assert parking[p] "parking slot released twice";
  parking[p] := false;
  gen[p]     := (gen[p] + 1) % GENS;
  to_quarantine(p);
  used_down(g);
  if grp[g].used = 0 & (grp[g].state = GS_DRAINING | grp[g].state = GS_ABORTING) then
    ev[EV_IDLE_BY_PARK] := true;
  end;
end;

-- verdict for a contribution to an open ordered chunk
procedure stage_a_place(var op : op_t);
var
  x : slot_t;
  c : child_t;
  n : 1 .. CHILDREN;
  g : group_t;
begin
  x := op.slot;
  c := op.child;
  g := op.group;
  n := children(g);
  if dir[x].cursor = n then
    return;
  end;
  if c < dir[x].cursor | dir[x].parked[c] then
    op.verdict := CV_DROP;
    op.dup     := true;
    ev[EV_DUPLICATE] := true;
  elsif c = dir[x].cursor then
    op.verdict    := CV_FOLD;
    dir[x].cursor := c + 1;
    op.complete   := c + 1 = n;
    op.next       := false;
    if c + 1 < n then
      op.next := dir[x].parked[c + 1];
    end;
  elsif grp[g].used < QUOTA & free_heads() > 0 then
    take_parking(op, x);
    op.verdict := CV_PARK;
    ev[EV_PARK] := true;
    if grp[g].state = GS_DRAINING then
      ev[EV_PARK_DRAINING] := true;
    end;
  else
    assert !(grp[g].used < QUOTA & free_count > 0)
      "a park is refused while a slot is free";
    op.verdict := CV_DROP;
    op.dup     := false;
    ev[EV_NO_SLOT] := true;
  end;
end;

-- A child above 0 opens its chunk by parking, which takes two slots.
procedure stage_a_open(var op : op_t);
var
  g : group_t;
begin
  g := op.group;
  if !ordered(g) | op.child = 0 then
    if grp[g].used < QUOTA & free_heads() > 0 then
      allocate(op);
      if ordered(g) then
        dir[op.slot].cursor := 1;
        op.verdict  := CV_FOLD;
        op.complete := children(g) = 1;
        op.next     := false;
      end;
    else
      assert !(grp[g].used < QUOTA & free_count > 0)
        "a contribution is refused while a slot is free";
    end;
  elsif grp[g].used + 2 <= QUOTA & free_heads() >= 2 then
    allocate(op);
    take_parking(op, op.slot);
    op.verdict := CV_OPEN_PARK;
    ev[EV_OPEN_PARK] := true;
  else
    assert !(grp[g].used + 2 <= QUOTA & free_count >= 2)
      "an opening park is refused while two slots are free";
    ev[EV_NO_SLOT] := true;
  end;
end;

procedure stage_a_replay(var op : op_t);
var
  x : slot_t;
  c : cursor_t;
  n : 1 .. CHILDREN;
begin
  x := op.slot;
  n := children(op.group);
  op.verdict := CV_DROP;
  c := dir[x].cursor;
  if gen[x] = op.gen & c < n then
    if dir[x].parked[c] then
      op.verdict   := CV_REPLAY;
      op.child     := c;
      op.park_slot := dir[x].park[c];
      op.park_gen  := gen[op.park_slot];
      op.complete  := c + 1 = n;
      op.next      := false;
      if c + 1 < n then
        op.next := dir[x].parked[c + 1];
      end;
      dir[x].parked[c] := false;
      undefine dir[x].park[c];
      dir[x].cursor := c + 1;
      ev[EV_REPLAY_ACCEPT] := true;
    end;
  end;
end;

procedure stage_a_prel(op : op_t);
begin
  assert gen[op.slot] = op.gen "parking release of a slot of another generation";
  ev[EV_PREL] := true;
  release_parking(op.slot, op.group);
end;

procedure stage_a_decide(var op : op_t);
var
  g    : group_t;
  m    : map_copy_t;
  pm   : map_copy_t;
  prev : seq_t;
begin
  g := op.group;
  op.action := ACT_DROP;
  op.ack    := false;
  if ordered(g) then
    op.verdict := CV_NONE;
  end;

  -- header-level drops
  if grp[g].state = GS_FREE then
    return;
  end;
  if op.epoch != op.cfg[grp[g].ptr] then
    return;
  end;

  -- receipt of s - W
  prev := (op.seq + SEQS - 1) % SEQS;
  pm   := map[g][copy_of(prev)];
  if pm.state = M_OWNED & pm.lap = lap_of(prev) then
    op.ack      := true;
    op.ack_slot := pm.slot;
    op.ack_gen  := gen[pm.slot];
  end;

  if grp[g].state = GS_ABORTING then
    return;
  end;

  m := map[g][copy_of(op.seq)];
  if m.state = M_OWNED then
    if m.lap = lap_of(op.seq) then
      op.action := ACT_HIT;
      op.slot   := m.slot;
      op.gen    := gen[m.slot];
      if ordered(g) then
        stage_a_place(op);
      end;
    end;
  elsif m.state = M_UNUSED | (m.state = M_RELEASED & lap_newer(lap_of(op.seq), m.lap)) then
    if grp[g].state = GS_ACTIVE then
      stage_a_open(op);
    end;
  end;
end;

procedure stage_a_release(op : op_t);
var
  x : slot_t;
  g : group_t;
begin
  x := op.slot;
  g := op.group;
  if gen[x] != op.gen then
    return;
  end;
  assert map[g][op.copy].state = M_OWNED & map[g][op.copy].slot = x
    "release of a copy the slot does not own";
  map[g][op.copy].state := M_RELEASED;
  undefine map[g][op.copy].slot;
  gen[x]      := (gen[x] + 1) % GENS;
  pending[x]  := false;

  -- The row keeps its parked entries until the drainer has released them,
  -- so the chunk slot waits in the drain FIFO instead of the quarantine.
  if CHILD_ORDER = 1 & dir_has_entries(x) then
    assert drain_slot_count(x) = 0 "chunk slot twice in the drain FIFO";
    drain[drain_count].slot  := x;
    drain[drain_count].group := g;
    drain_count := drain_count + 1;
    ev[EV_DRAIN_JOIN] := true;
  else
    to_quarantine(x);
  end;
  used_down(g);
end;

-- one step of the drainer, in a cycle that leaves stage A free
procedure drainer_step();
var
  x     : slot_t;
  g     : group_t;
  found : boolean;
begin
  if drain_count = 0 then
    return;
  end;
  x     := drain[0].slot;
  g     := drain[0].group;
  found := false;
  for c : child_t do
    if !found & dir[x].parked[c] then
      found := true;
      release_parking(dir[x].park[c], g);
      dir[x].parked[c] := false;
      undefine dir[x].park[c];
      ev[EV_DRAIN_ENTRY] := true;
    end;
  end;
  if !found then
    to_quarantine(x);
    for i : 0 .. SLOTS - 1 do
      if i + 1 < drain_count then
        drain[i] := drain[i + 1];
      end;
    end;
    undefine drain[drain_count - 1];
    drain_count := drain_count - 1;
    ev[EV_DRAIN_DONE] := true;
  end;
end;

function group_clear(g : group_t) : boolean;
begin
  return forall cp : copy_t do map[g][cp].state = M_UNUSED end & grp[g].used = 0;
end;

procedure stage_a(var op : op_t);
var
  g : group_t;
begin
  if op.kind != OP_ACK & op.kind != OP_SENT & op.kind != OP_POISON
     & op.kind != OP_EXPIRE then
    g := op.group;
  end;
  switch op.kind
  case OP_HDR:
    stage_a_decide(op);
    undefine op.cfg;
    if op.action != ACT_NEW then
      undefine op.seq;
      undefine op.epoch;
      if op.action = ACT_DROP then
        undefine op.slot;
        undefine op.gen;
      end;
    end;
  case OP_RELEASE:
    stage_a_release(op);
  case OP_REPLAY:
    stage_a_replay(op);
  case OP_PREL:
    stage_a_prel(op);
  case OP_MODIFY:
    grp[g].state := GS_DRAINING;
    idle_seen    := (grp[g].used = 0);
  case OP_ABORT:
    grp[g].state := GS_ABORTING;
    idle_seen    := (grp[g].used = 0);
  case OP_WALK_ABORT:
    if map[g][op.copy].state = M_OWNED then
      op.action := ACT_HIT;
      op.slot   := map[g][op.copy].slot;
      op.gen    := gen[op.slot];
    else
      op.action := ACT_DROP;
    end;
  case OP_WALK_CLEAR:
    assert grp[g].used = 0 "clear walk with slots still owned";
    for cp : copy_t do
      undefine map[g][cp];
      map[g][cp].state := M_UNUSED;
    end;
  case OP_FINISH:
    assert group_clear(g) "epoch flip before the clear walk";
    grp[g].ptr   := 1 - grp[g].ptr;
    grp[g].state := GS_ACTIVE;
  case OP_FREE:
    assert group_clear(g) "group freed before the clear walk";
    grp[g].state := GS_FREE;
  case OP_CREATE:
    assert group_clear(g) "group created over a used map";
    grp[g].state := GS_ACTIVE;
    grp[g].ptr   := 0;
  else
  end;
end;

-- ----------------------------------------------------------------------------
-- Stage G
-- ----------------------------------------------------------------------------

procedure stage_g(var op : op_t);
begin
  switch op.kind
  case OP_HDR:
    op.cfg := cfg[op.group];
  case OP_MODIFY:
    cfg[op.group][1 - grp[op.group].ptr] := (cfg[op.group][grp[op.group].ptr] + 1) % EPOCHS;
  case OP_CREATE:
    cfg[op.group][0] := (cfg[op.group][grp[op.group].ptr] + 1) % EPOCHS;
  else
  end;
end;

-- ----------------------------------------------------------------------------
-- Reads and bypasses
-- ----------------------------------------------------------------------------

-- An op reads its rows one cycle (G, T, directory) or two cycles (group row
-- and map of stage A) before it decides, and the RAM returns the content from
-- before the writes of the read cycle.  With a bypass on, the op decides on
-- the row as the ops ahead of it left it.  With a bypass off, it decides on
-- the row it read, and a row it writes back is that row changed.

function group_op(op : op_t) : boolean;
begin
  return op.kind != OP_ACK & op.kind != OP_SENT & op.kind != OP_POISON
         & op.kind != OP_EXPIRE;
end;

function slot_ref_op(op : op_t) : boolean;
begin
  return op.kind = OP_RELEASE | op.kind = OP_REPLAY | op.kind = OP_PREL;
end;

-- chunk slot whose directory row the op reads, as the map names it
function dir_slot_of(op : op_t; var x : slot_t) : boolean;
var
  m : map_copy_t;
begin
  if op.kind = OP_RELEASE | op.kind = OP_REPLAY then
    x := op.slot;
    return true;
  end;
  if op.kind = OP_HDR then
    m := map[op.group][copy_of(op.seq)];
    if m.state = M_OWNED then
      x := m.slot;
      return true;
    end;
  end;
  return false;
end;

function same_copy(a : map_copy_t; b : map_copy_t) : boolean;
begin
  if a.state != b.state then
    return false;
  end;
  if a.state = M_OWNED then
    return a.slot = b.slot & a.lap = b.lap;
  end;
  if a.state = M_RELEASED then
    return a.lap = b.lap;
  end;
  return true;
end;

function same_dir(a : dir_row_t; b : dir_row_t) : boolean;
begin
  if a.cursor != b.cursor then
    return false;
  end;
  for c : child_t do
    if a.parked[c] != b.parked[c] then
      return false;
    end;
    if a.parked[c] then
      if a.park[c] != b.park[c] then
        return false;
      end;
    end;
  end;
  return true;
end;

function same_slot(a : slot_rec_t; b : slot_rec_t) : boolean;
begin
  if isundefined(a.state) | isundefined(b.state) then
    return isundefined(a.state) & isundefined(b.state);
  end;
  if a.state != b.state | a.gen != b.gen | a.group != b.group
     | a.epoch != b.epoch then
    return false;
  end;
  if isundefined(a.seq) | isundefined(b.seq) then
    return isundefined(a.seq) & isundefined(b.seq);
  end;
  if a.seq != b.seq then
    return false;
  end;
  for c : child_t do
    if a.bits[c] != b.bits[c] then
      return false;
    end;
  end;
  return true;
end;

-- read cycles
procedure read_g(var op : op_t);
begin
  if BYPASS_CFG = 0 & op.kind = OP_HDR then
    op.snap.cfg := cfg[op.group];
  end;
end;

procedure read_a(var op : op_t);
begin
  if !group_op(op) then
    return;
  end;
  if BYPASS_STATE = 0 then
    op.snap.state := grp[op.group].state;
    op.snap.ptr   := grp[op.group].ptr;
  end;
  if BYPASS_USED = 0 then
    op.snap.used := grp[op.group].used;
  end;
  if BYPASS_MAP < 2 then
    op.snap.map := map[op.group];
  end;
end;

-- The directory address comes from the map row as the op two cycles ahead
-- left it, which the directory cycle sees.
procedure read_a_dir(var op : op_t);
var
  x : slot_t;
begin
  if BYPASS_DIR = 0 & CHILD_ORDER = 1 then
    if dir_slot_of(op, x) then
      op.snap.dir_slot := x;
      op.snap.dir      := dir[x];
    end;
  end;
  if BYPASS_GEN = 0 & slot_ref_op(op) then
    op.snap.gen := gen[op.slot];
  end;
end;

procedure read_t(var op : op_t);
begin
  if BYPASS_SLOT = 0 & !isundefined(op.slot) then
    op.snap.slot := slot[op.slot];
  end;
end;

-- decide cycles
procedure stage_g_view(var op : op_t);
begin
  stage_g(op);
  if BYPASS_CFG = 0 & op.kind = OP_HDR then
    op.cfg := op.snap.cfg;
  end;
end;

procedure stage_a_view(var op : op_t);
var
  g         : group_t;
  x         : slot_t;
  r         : slot_t;
  saved     : group_rec_t;
  view      : group_rec_t;
  saved_map : array [copy_t] of map_copy_t;
  map_stale : boolean;
  dir_stale : boolean;
  gen_stale : boolean;
  saved_dir : dir_row_t;
  saved_gen : gen_t;
  written   : boolean;
begin
  if !group_op(op) | (BYPASS_STATE = 1 & BYPASS_USED = 1 & BYPASS_MAP = 2
                      & BYPASS_DIR = 1 & BYPASS_GEN = 1) then
    stage_a(op);
    undefine op.snap;
    return;
  end;
  g := op.group;
  saved     := grp[g];
  saved_map := map[g];

  -- group row and map
  view := grp[g];
  if BYPASS_STATE = 0 then
    view.state := op.snap.state;
    view.ptr   := op.snap.ptr;
  end;
  if BYPASS_USED = 0 then
    view.used := op.snap.used;
  end;
  grp[g] := view;
  map_stale := BYPASS_MAP = 0 | (BYPASS_MAP = 1 & map_age[g] = 2);
  if map_stale then
    map[g] := op.snap.map;
  end;

  -- directory row and generation
  dir_stale := false;
  if BYPASS_DIR = 0 & CHILD_ORDER = 1 & !isundefined(op.snap.dir_slot) then
    if dir_slot_of(op, x) then
      if x = op.snap.dir_slot then
        dir_stale := true;
        saved_dir := dir[x];
        dir[x]    := op.snap.dir;
      end;
    end;
  end;
  gen_stale := false;
  if BYPASS_GEN = 0 & slot_ref_op(op) then
    r := op.slot;
    gen_stale := true;
    saved_gen := gen[r];
    gen[r]    := op.snap.gen;
  end;

  stage_a(op);

  -- a row the op did not change keeps what the ops ahead wrote
  if grp[g].state = view.state & grp[g].ptr = view.ptr then
    grp[g].state := saved.state;
    grp[g].ptr   := saved.ptr;
  end;
  if grp[g].used = view.used then
    grp[g].used := saved.used;
  end;
  written := !forall cp : copy_t do same_copy(map[g][cp], saved_map[cp]) end;
  if map_stale then
    if forall cp : copy_t do same_copy(map[g][cp], op.snap.map[cp]) end then
      map[g]  := saved_map;
      written := false;
    end;
  end;
  if BYPASS_MAP = 1 & written then
    map_age[g] := 0;
  end;
  if dir_stale then
    if same_dir(dir[x], op.snap.dir) then
      dir[x] := saved_dir;
    end;
  end;
  if gen_stale then
    if gen[r] = op.snap.gen then
      gen[r] := saved_gen;
    end;
  end;
  undefine op.snap;
end;

procedure stage_t_view(op : op_t);
var
  x     : slot_t;
  saved : slot_rec_t;
  stale : boolean;
begin
  stale := false;
  if BYPASS_SLOT = 0 & !isundefined(op.slot) then
    x        := op.slot;
    saved    := slot[x];
    slot[x]  := op.snap.slot;
    stale    := true;
  end;
  stage_t_op(op);

  -- A lost ack or child bit shows only as a chunk that never completes,
  -- which these runs do not check, so the lost write is the failure.
  if stale then
    if same_slot(slot[x], op.snap.slot) then
      slot[x] := saved;
    else
      assert same_slot(saved, op.snap.slot)
        "a slot-state row is written over the write of the op ahead";
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Issue
-- ----------------------------------------------------------------------------

function command_op_ready() : boolean;
begin
  return command = C_MODIFY | command = C_CLEAR | command = C_FINISH
         | command = C_ABORT | command = C_WALK0 | command = C_WALK1
         | command = C_ABORT_CLEAR | command = C_FREE | command = C_CREATE;
end;

-- At one op per cycle the drainer asks for an empty issue slot, because
-- stage A is otherwise never free for it.
function drain_gap() : boolean;
begin
  return ISSUE_GAP = 1 & drain_count > 0;
end;

function background_ready() : boolean;
begin
  return command_op_ready() | expire_wait | drain_gap();
end;

procedure take_command_op(var op : op_t);
begin
  clear_op(op);
  op.valid := true;
  op.group := 0;
  switch command
  case C_MODIFY:      op.kind := OP_MODIFY;     command := C_DRAIN;
  case C_CLEAR:       op.kind := OP_WALK_CLEAR; command := C_FINISH;
  case C_FINISH:      op.kind := OP_FINISH;     command := C_DONE;
  case C_ABORT:       op.kind := OP_ABORT;      command := C_WALK0;
  case C_WALK0:       op.kind := OP_WALK_ABORT; op.copy := 0; command := C_WALK1;
  case C_WALK1:       op.kind := OP_WALK_ABORT; op.copy := 1; command := C_ABORT_WAIT;
  case C_ABORT_CLEAR: op.kind := OP_WALK_CLEAR; command := C_FREE;
  case C_FREE:        op.kind := OP_FREE;       command := C_CREATE;
  case C_CREATE:      op.kind := OP_CREATE;     command := C_DONE;
  end;
end;

procedure take_background(var op : op_t);
begin
  if command_op_ready() then
    take_command_op(op);
  elsif expire_wait then
    op := expire_op;
    expire_wait := false;
    undefine expire_op;
  end;
end;

procedure pop_replay_end();
begin
  for i : 0 .. REPLAY_CREDITS - 1 do
    if i + 1 < rend_count then
      rends[i] := rends[i + 1];
    end;
  end;
  undefine rends[rend_count - 1];
  rend_count := rend_count - 1;
  replay_out := replay_out - 1;
end;

function replay_ready() : boolean;
begin
  return replay_out < REPLAY_CREDITS & exists x : slot_t do replay_pending[x] end;
end;

-- parking release of the oldest replay end
procedure take_parking_release(var op : op_t);
begin
  op.valid := true;
  op.kind  := OP_PREL;
  op.group := rends[0].group;
  op.slot  := rends[0].slot;
  op.gen   := rends[0].gen;
  pop_replay_end();
end;

-- replay of the lowest pending chunk
procedure take_replay(var op : op_t);
var
  found : boolean;
begin
  found := false;
  for x : slot_t do
    if !found & replay_pending[x] then
      found := true;
      replay_pending[x] := false;
      op.valid := true;
      op.kind  := OP_REPLAY;
      op.group := slot[x].group;
      op.slot  := x;
      op.gen   := slot[x].gen;
    end;
  end;
  replay_out := replay_out + 1;
end;

-- Spawned ops first, then parking releases and replays, then headers, then
-- background ops, which take every fourth issue slot while they wait.
procedure issue(var op : op_t);
begin
  clear_op(op);

  -- an end without a parking slot only returns its credit
  for i : 0 .. REPLAY_CREDITS - 1 do
    if rend_count > 0 then
      if !rends[0].park then
        pop_replay_end();
      end;
    end;
  end;

  if spawn_count > 0 | rend_count > 0 | replay_ready() then
    if spawn_count > 0 then
      spawn_age := 0;
      op := spawn[0];
      for i : 0 .. SPAWN_DEPTH - 1 do
        if i + 1 < spawn_count then
          spawn[i] := spawn[i + 1];
        end;
      end;
      undefine spawn[spawn_count - 1];
      spawn_count := spawn_count - 1;
    elsif rend_count > 0 then
      take_parking_release(op);
    else
      take_replay(op);
    end;
    if background_ready() & bg_streak < 3 then
      bg_streak := bg_streak + 1;
    end;
  elsif background_ready() & (bg_streak = 3 | hdr_count = 0) then
    take_background(op);
    bg_streak := 0;
    bg_passed := 0;
    bg_age    := 0;
  elsif hdr_count > 0 then
    op.valid := true;
    op.kind  := OP_HDR;
    op.group := hdr_queue[0].group;
    op.seq   := hdr_queue[0].seq;
    op.child := hdr_queue[0].child;
    op.epoch := hdr_queue[0].epoch;
    for i : 0 .. HDR_DEPTH - 1 do
      if i + 1 < hdr_count then
        hdr_queue[i] := hdr_queue[i + 1];
      end;
    end;
    undefine hdr_queue[hdr_count - 1];
    hdr_count := hdr_count - 1;
    hdr_age  := 0;
    if background_ready() then
      if bg_streak < 3 then
        bg_streak := bg_streak + 1;
      end;
      bg_passed := bg_passed + 1;
    end;
  end;
  if !background_ready() then
    bg_streak := 0;
    bg_passed := 0;
  end;
end;

-- ----------------------------------------------------------------------------
-- Datapath
-- ----------------------------------------------------------------------------

procedure write_row();
var
  e : rmw_t;
  x : slot_t;
begin
  e := rmw[LATENCY];
  if !e.valid then
    return;
  end;
  x := e.slot;
  row_ok[x][e.row] := (e.gen = gen[x]);
  if !isundefined(e.value) & e.gen = gen[x] then
    row_value[x][e.row] := e.value;
  end;

  -- The completion row passed its check at issue, but the slot may have been
  -- released since, so the generation is checked again before the result is
  -- made pending.
  if e.last & e.gen = gen[x] then
    pending[x] := true;
  end;
end;

procedure pop_payload();
begin
  for i : 0 .. PAYLOAD_DEPTH - 1 do
    if i + 1 < pay_count then
      payload[i] := payload[i + 1];
    end;
  end;
  undefine payload[pay_count - 1];
  pay_count := pay_count - 1;
end;

procedure pop_decision();
begin
  for i : 0 .. DECISION_DEPTH - 1 do
    if i + 1 < dec_count then
      decisions[i] := decisions[i + 1];
    end;
  end;
  undefine decisions[dec_count - 1];
  dec_count := dec_count - 1;
end;

procedure end_replay(d : decision_t);
begin
  push_replay_end(d);
  pop_decision();
  rep_row := 0;
end;

-- A replay takes its rows itself, at their phases, once every row of its
-- parking slot is written, and a take may slip (held) to a later phase.  It
-- ends, with one replay end, on its last row, when it was not accepted, or
-- when its chunk is stale.
procedure issue_replay_row(var e : rmw_t; fault : boolean; held : boolean);
var
  d : decision_t;
  r : row_t;
  x : slot_t;
  p : slot_t;
begin
  d := decisions[0];
  x := d.slot;
  r := rep_row;
  if !d.accept | gen[x] != d.gen then
    if d.accept then
      if r = 0 then
        ev[EV_REPLAY_STALE_BEFORE] := true;
      else
        ev[EV_REPLAY_STALE_DURING] := true;
      end;
    end;
    end_replay(d);
    return;
  end;
  p := d.park_slot;
  if r = 0 & !park_rows_written(p) then
    ev[EV_REPLAY_WAIT] := true;
    return;
  end;
  if phase != r % 4 | held then
    return;
  end;

  assert gen[p] = d.park_gen & row_ok[p][r] & row_value[p][r] = d.child
    "replay read another child's parked row";
  assert row_current(x, r) "row added to another chunk's data";
  assert row_folds(x, r) = d.child "fold out of child order";
  e.valid := true;
  e.slot  := x;
  e.gen   := d.gen;
  e.row   := r;
  e.last  := d.last & r = ROWS - 1;
  e.value := d.child + 1;
  if fault & errors > 0 & !poisoned[x] then
    errors      := errors - 1;
    poisoned[x] := true;
    spawn_slot_op(OP_POISON, x, d.gen);
    ev[EV_REPLAY_POISON] := true;
  end;
  if r = ROWS - 1 then
    end_replay(d);
  else
    rep_row := r + 1;
  end;
end;

-- Row r is read only at phase r mod 4, and the generation is checked there.
procedure issue_row(var e : rmw_t; fault : boolean; held : boolean);
var
  d : decision_t;
  r : row_t;
  x : slot_t;
begin
  undefine e;
  e.valid := false;
  if dec_count = 0 then
    return;
  end;
  d := decisions[0];
  if d.action != ACT_DROP then
    if !isundefined(d.replay) then
      if d.replay then
        issue_replay_row(e, fault, held);
        return;
      end;
    end;
  end;
  if pay_count = 0 then
    return;
  end;
  r := payload[0];
  if d.action = ACT_DROP then
    pop_payload();
  elsif phase = r % 4 then
    x := d.slot;
    pop_payload();
    if gen[x] != d.gen then
      cover "row dropped by the generation check" true;
    else
      if !d.first then
        assert row_current(x, r) "row added to another chunk's data";
      end;
      e.valid := true;
      e.slot  := x;
      e.gen   := d.gen;
      e.row   := r;
      e.last  := d.last & r = ROWS - 1;
      if !isundefined(d.order) then
        if d.order = ORD_PARK then
          e.value := d.child;
        elsif d.first then
          e.value := 1;
        else
          assert row_folds(x, r) = d.child "fold out of child order";
          e.value := d.child + 1;
        end;
      end;
      if fault & errors > 0 & !d.first & !poisoned[x] then
        errors      := errors - 1;
        poisoned[x] := true;
        spawn_slot_op(OP_POISON, x, d.gen);
      end;
    end;
  else
    return;
  end;
  if r = ROWS - 1 then
    pop_decision();
  end;
end;

-- ----------------------------------------------------------------------------
-- Result builder and egress
-- ----------------------------------------------------------------------------

procedure builder_step();
var
  x : slot_t;
  found : boolean;
begin
  switch b_state
  case B_IDLE:
    found := false;
    for i : slot_t do
      if !found & pending[i] then
        found := true;
        x := i;
      end;
    end;
    if found then
      pending[x] := false;
      if !poisoned[x] then
        b_state := B_READ;
        b_slot  := x;
        b_gen   := gen[x];
        b_row   := 0;
      end;
    end;
  case B_READ:
    if phase = (b_row + 3) % 4 then
      assert row_ok[b_slot][b_row] & (gen[b_slot] = b_gen | !owned(b_slot))
        "result read from another chunk's row";
      if gen[b_slot] = b_gen & ordered(slot[b_slot].group) then
        assert row_value[b_slot][b_row] = children(slot[b_slot].group)
          "result without every child folded in order";
        ev[EV_ORDERED_RESULT] := true;
      end;
      if b_row = ROWS - 1 then
        b_state := B_EGRESS;
      else
        b_row := b_row + 1;
      end;
    end;
  case B_EGRESS:
    spawn_slot_op(OP_SENT, b_slot, b_gen);
    b_state := B_IDLE;
    undefine b_slot;
    undefine b_gen;
    undefine b_row;
  end;
end;

-- ----------------------------------------------------------------------------
-- State merging
-- ----------------------------------------------------------------------------

function op_refers(op : op_t; x : slot_t) : boolean;
begin
  if !op.valid then
    return false;
  end;
  if !isundefined(op.slot) then
    if op.slot = x then
      return true;
    end;
  end;
  if op.kind = OP_HDR & !isundefined(op.ack) then
    if op.ack then
      if op.ack_slot = x then
        return true;
      end;
    end;
  end;
  if !isundefined(op.park_slot) then
    return op.park_slot = x;
  end;
  return false;
end;

function referenced(x : slot_t) : boolean;
begin
  return (exists s : pos_t do op_refers(stage[s], x) end)
         | (exists i : 0 .. SPAWN_DEPTH - 1 do i < spawn_count & op_refers(spawn[i], x) end)
         | (expire_wait & op_refers(expire_op, x))
         | (exists i : 0 .. DECISION_DEPTH + REPLAY_CREDITS - 1 do
              i < dec_count & decisions[i].action != ACT_DROP
              & (decisions[i].slot = x | decision_owns_park(decisions[i], x)) end)
         | (exists i : 0 .. REPLAY_CREDITS - 1 do
              i < rend_count & rends[i].park & rends[i].slot = x end)
         | (exists i : 1 .. LATENCY do rmw[i].valid & rmw[i].slot = x end)
         | (b_state != B_IDLE & b_slot = x);
end;

-- A slot in the free list that nothing refers to has a generation and a
-- stage T record that no check can see, so both are reset.
procedure normalize();
begin
  for x : slot_t do
    if in_free_list(x) > 0 & !referenced(x) then
      gen[x] := 0;
      undefine slot[x];
      for r : row_t do
        row_ok[x][r]    := false;
        row_value[x][r] := 0;
      end;
      dir[x].cursor := 0;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  phase := 0;

  in_loaded := false;
  undefine in_beat;
  packets   := PACKETS;
  hdr_count := 0;
  undefine hdr_queue;
  undefine payload;
  pay_count := 0;
  undefine decisions;
  dec_count := 0;
  replay_out := 0;
  undefine rends;
  rend_count := 0;
  rep_row    := 0;

  for s : pos_t do
    clear_op(stage[s]);
  end;
  undefine spawn;
  spawn_count := 0;
  expire_wait := false;
  undefine expire_op;
  bg_streak   := 0;
  bg_passed   := 0;
  hdr_age     := 0;
  bg_age      := 0;
  spawn_age   := 0;

  for g : group_t do
    cfg[g][0] := 0;
    cfg[g][1] := 0;
    grp[g].state := GS_ACTIVE;
    grp[g].ptr   := 0;
    grp[g].used  := 0;
    for cp : copy_t do
      undefine map[g][cp];
      map[g][cp].state := M_UNUSED;
    end;
  end;
  undefine drain;
  drain_count := 0;
  for x : slot_t do
    dir[x].cursor := 0;
    for c : child_t do
      dir[x].parked[c] := false;
      undefine dir[x].park[c];
    end;
    parking[x]        := false;
    replay_pending[x] := false;
    for r : row_t do
      row_value[x][r] := 0;
    end;
    gen[x]         := 0;
    free_list[x]   := x;
    quarantined[x] := false;
    undefine quar_left[x];
    undefine slot[x];
    for r : row_t do
      row_ok[x][r] := false;
    end;
    poisoned[x] := false;
    pending[x]  := false;
  end;
  free_count := SLOTS;
  idle_seen  := false;
  if FREE_REFILL < 2 then
    heads := 2;
  else
    undefine heads;
  end;
  for g : group_t do
    if BYPASS_MAP = 1 then
      map_age[g] := 3;
    else
      undefine map_age[g];
    end;
  end;

  for i : 1 .. LATENCY do
    undefine rmw[i];
    rmw[i].valid := false;
  end;
  b_state := B_IDLE;
  undefine b_slot;
  undefine b_gen;
  undefine b_row;

  command  := C_IDLE;
  expiries := EXPIRIES;
  errors   := ERRORS;
  for v : event_t do
    ev[v] := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- Environment
-- ----------------------------------------------------------------------------

-- Group 1 has one child and never changes its epoch.  Stale epochs matter
-- only around commands.
ruleset g : group_t; s : 0 .. HDR_SEQS - 1; c : child_t; e : epoch_t do
  rule "ingress takes header"
    !in_loaded & packets > 0 & hdr_count < HDR_DEPTH & c < children(g)
    & ((g = 0 & COMMANDS = 1) | e = cfg[g][grp[g].ptr])
  ==>
  begin
    in_loaded := true;
    in_beat   := 1;
    packets   := packets - 1;
    hdr_queue[hdr_count].group := g;
    hdr_queue[hdr_count].seq   := s;
    hdr_queue[hdr_count].child := c;
    hdr_queue[hdr_count].epoch := e;
    hdr_count := hdr_count + 1;
  end;
end;

ruleset x : slot_t do
  rule "reliability unit posts expiry"
    expiries > 0 & !expire_wait & !isundefined(slot[x].state)
    & (slot[x].state = S_ACCUM | slot[x].state = S_HOLD)
  ==>
  begin
    expiries := expiries - 1;
    expire_wait := true;
    clear_op(expire_op);
    expire_op.valid := true;
    expire_op.kind  := OP_EXPIRE;
    expire_op.slot  := x;
    expire_op.gen   := slot[x].gen;
  end;
end;

rule "software pushes modify"
  COMMANDS = 1 & command = C_IDLE
==>
begin
  command := C_MODIFY;
end;

-- An abort never parks, so it may also cut a running drain short.
rule "software pushes abort"
  COMMANDS = 1 & (command = C_IDLE | command = C_DRAIN)
==>
begin
  command := C_ABORT;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------

-- valid: the next payload beat arrives, and a replay row is not held;
-- fault: a row read takes a double-bit error.
ruleset valid : boolean; fault : boolean do
  rule "clock"
    true
  ==>
  var
    e      : rmw_t;
    op     : op_t;
    pay_in : boolean;
  begin
    -- inputs sampled at the edge
    pay_in := pay_count < PAYLOAD_DEPTH;

    -- builder reads, then the row written L cycles after its read
    builder_step();
    write_row();

    -- row issue sees the generations before this edge's stage A writes
    issue_row(e, fault, !valid);
    for i := LATENCY to 2 by -1 do
      rmw[i] := rmw[i - 1];
    end;
    rmw[1] := e;

    -- quarantine
    for x : slot_t do
      if quarantined[x] then
        if quar_left[x] = 0 then
          quarantined[x] := false;
          undefine quar_left[x];
          free_list[free_count] := x;
          free_count := free_count + 1;
        else
          quar_left[x] := quar_left[x] - 1;
        end;
      end;
    end;

    -- free-list heads
    if FREE_REFILL < 2 then
      if heads + FREE_REFILL < free_count then
        heads := (heads + FREE_REFILL < 2 ? heads + FREE_REFILL : 2);
      else
        heads := (free_count < 2 ? free_count : 2);
      end;
    end;

    -- command engine waits
    if command = C_DRAIN & idle_seen then
      command   := C_CLEAR;
      idle_seen := false;
    end;
    if command = C_ABORT_WAIT & idle_seen then
      command   := C_ABORT_CLEAR;
      idle_seen := false;
    end;

    -- op pipeline, reads before the writes of the cycle
    if stage[P_GR].valid then
      read_g(stage[P_GR]);
    end;
    if stage[P_AR].valid then
      read_a(stage[P_AR]);
    end;
    if stage[P_AM].valid then
      read_a_dir(stage[P_AM]);
    end;
    if stage[P_TR].valid then
      read_t(stage[P_TR]);
    end;

    -- decisions, the drainer in a cycle with no op in stage A
    if stage[P_TD].valid then
      stage_t_view(stage[P_TD]);
    end;
    if stage[P_AD].valid then
      stage_a_view(stage[P_AD]);
    else
      drainer_step();
    end;
    if stage[P_GD].valid then
      stage_g_view(stage[P_GD]);
    end;

    -- advance, issue every ISSUE_GAP cycles
    stage[P_TD] := stage[P_TR];
    stage[P_TR] := stage[P_AD];
    stage[P_AD] := stage[P_AM];
    stage[P_AM] := stage[P_AR];
    stage[P_AR] := stage[P_GD];
    stage[P_GD] := stage[P_GR];
    if ISSUE_GAP = 1 | phase % 2 = 1 then
      issue(op);
    else
      clear_op(op);
    end;
    stage[P_GR] := op;
    if BYPASS_MAP = 1 then
      for g : group_t do
        if map_age[g] < 3 then
          map_age[g] := map_age[g] + 1;
        end;
      end;
    end;

    -- ingress
    if valid & in_loaded & pay_in then
      payload[pay_count] := in_beat - 1;
      pay_count := pay_count + 1;
      if in_beat = ROWS then
        in_loaded := false;
        undefine in_beat;
      else
        in_beat := in_beat + 1;
      end;
    end;

    -- waits for issue
    if hdr_count > 0 then hdr_age := hdr_age + 1; else hdr_age := 0; end;
    if background_ready() then bg_age := bg_age + 1; else bg_age := 0; end;
    if spawn_count > 0 then spawn_age := spawn_age + 1; else spawn_age := 0; end;

    phase := (phase + 1) % 4;
    normalize();

    -- child-order events, cleared so that no state keeps them
    cover "a contribution parks"                  CHILD_ORDER = 0 | ev[EV_PARK];
    cover "a contribution opens a chunk by parking" CHILD_ORDER = 0 | ev[EV_OPEN_PARK];
    cover "a park finds no slot"                  CHILD_ORDER = 0 | ev[EV_NO_SLOT];
    cover "stage A drops a duplicate"             CHILD_ORDER = 0 | ev[EV_DUPLICATE];
    cover "child 0 folds into a parked chunk"     CHILD_ORDER = 0 | ev[EV_FOLD_OPEN];
    cover "a fold sets the replay-pending bit"    CHILD_ORDER = 0 | ev[EV_FOLD_NEXT];
    cover "a park joins a draining group"         CHILD_ORDER = 0 | COMMANDS = 0 | ev[EV_PARK_DRAINING];
    cover "stage A accepts a replay"              CHILD_ORDER = 0 | ev[EV_REPLAY_ACCEPT];
    cover "a replay sets the next pending bit"    CHILD_ORDER = 0 | ev[EV_REPLAY_NEXT];
    cover "a replay completes its chunk"          CHILD_ORDER = 0 | ev[EV_REPLAY_COMPLETE];
    cover "the tracker discards an accepted replay" CHILD_ORDER = 0 | ev[EV_REPLAY_DISCARD];
    cover "a replay waits for its parked rows"    CHILD_ORDER = 0 | ev[EV_REPLAY_WAIT];
    cover "a replay is stale before its rows"     CHILD_ORDER = 0 | ev[EV_REPLAY_STALE_BEFORE];
    cover "a replay is stale during its rows"     CHILD_ORDER = 0 | ev[EV_REPLAY_STALE_DURING];
    cover "a replay row poisons its chunk"        CHILD_ORDER = 0 | ERRORS = 0 | ev[EV_REPLAY_POISON];
    cover "a parking release is executed"         CHILD_ORDER = 0 | ev[EV_PREL];
    cover "a released chunk joins the drain FIFO" CHILD_ORDER = 0 | ev[EV_DRAIN_JOIN];
    cover "the drainer releases an entry"         CHILD_ORDER = 0 | ev[EV_DRAIN_ENTRY];
    cover "the drainer frees a chunk slot"        CHILD_ORDER = 0 | ev[EV_DRAIN_DONE];
    cover "an expired chunk has parked entries"   CHILD_ORDER = 0 | EXPIRIES = 0 | ev[EV_EXPIRE_PARKED];
    cover "an aborted or poisoned chunk has parked entries" CHILD_ORDER = 0 | COMMANDS = 0 | ev[EV_ABORT_PARKED];
    cover "a chunk is released during a replay"   CHILD_ORDER = 0 | ev[EV_RELEASE_REPLAYING];
    cover "an ordered result is read"             CHILD_ORDER = 0 | ev[EV_ORDERED_RESULT];
    cover "a parking release ends the group's use" CHILD_ORDER = 0 | COMMANDS = 0 | ev[EV_IDLE_BY_PARK];
    for v : event_t do
      ev[v] := false;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

procedure count_park(var l : ledger_t; x : slot_t; g : group_t);
begin
  l.owners[x] := l.owners[x] + 1;
  l.parks[x]  := l.parks[x] + 1;
  l.used[g]   := l.used[g] + 1;
end;

-- entries of row y, counted for the group of its chunk
procedure count_row(var l : ledger_t; y : slot_t);
var
  found : boolean;
  g     : group_t;
begin
  found := false;
  for h : group_t do
    for cp : copy_t do
      if map[h][cp].state = M_OWNED then
        if map[h][cp].slot = y then
          found := true;
          g := h;
        end;
      end;
    end;
  end;
  for i : 0 .. SLOTS - 1 do
    if i < drain_count then
      if drain[i].slot = y then
        found := true;
        g := drain[i].group;
      end;
    end;
  end;
  for c : child_t do
    if dir[y].parked[c] then
      if found then
        count_park(l, dir[y].park[c], g);
      else
        -- an entry of a dead row still counts as an owner
        l.owners[dir[y].park[c]] := l.owners[dir[y].park[c]] + 1;
        l.parks[dir[y].park[c]]  := l.parks[dir[y].park[c]] + 1;
      end;
    end;
  end;
end;

function ledger() : ledger_t;
var
  l : ledger_t;
begin
  for x : slot_t do
    l.owners[x] := (quarantined[x] ? 1 : 0);
    l.parks[x]  := 0;
  end;
  for i : 0 .. SLOTS - 1 do
    if i < free_count then
      l.owners[free_list[i]] := l.owners[free_list[i]] + 1;
    end;
  end;
  for h : group_t do
    l.used[h] := 0;
    for cp : copy_t do
      if map[h][cp].state = M_OWNED then
        l.owners[map[h][cp].slot] := l.owners[map[h][cp].slot] + 1;
        l.used[h] := l.used[h] + 1;
      end;
    end;
  end;
  if CHILD_ORDER = 0 then
    return l;
  end;

  -- parked entries, by the group of their chunk
  for i : 0 .. SLOTS - 1 do
    if i < drain_count then
      l.owners[drain[i].slot] := l.owners[drain[i].slot] + 1;
    end;
  end;
  for y : slot_t do
    if dir_has_entries(y) then
      count_row(l, y);
    end;
  end;

  -- An accepted replay owns its parking slot from stage A to the execution
  -- of its parking release.  Stage T holds ops already executed by stage A,
  -- while a release in stage G or A is not executed yet.
  for s : pos_t do
    if stage[s].valid then
      if stage[s].kind = OP_REPLAY & past_a(s) then
        if stage[s].verdict = CV_REPLAY then
          count_park(l, stage[s].park_slot, stage[s].group);
        end;
      elsif stage[s].kind = OP_PREL & !past_a(s) then
        count_park(l, stage[s].slot, stage[s].group);
      end;
    end;
  end;
  for i : 0 .. DECISION_DEPTH + REPLAY_CREDITS - 1 do
    if i < dec_count then
      if decisions[i].action != ACT_DROP then
        if !isundefined(decisions[i].replay) then
          if decisions[i].replay & decisions[i].park then
            count_park(l, decisions[i].park_slot, decisions[i].group);
          end;
        end;
      end;
    end;
  end;
  for i : 0 .. REPLAY_CREDITS - 1 do
    if i < rend_count then
      if rends[i].park then
        count_park(l, rends[i].slot, rends[i].group);
      end;
    end;
  end;
  return l;
end;

-- The three counts share one pass, which is most of the checking time.
function ledger_agrees() : boolean;
var
  l : ledger_t;
begin
  l := ledger();
  return (forall x : slot_t do l.owners[x] = 1 end)
         & (forall g : group_t do grp[g].used = l.used[g] end)
         & (CHILD_ORDER = 0 | forall x : slot_t do parking[x] = (l.parks[x] = 1) end);
end;

invariant "every slot has exactly one owner (free list, quarantine, map copy, directory entry, replay or drain FIFO), the used count of a group counts its owned copies, parked entries and replayed slots, and a slot taken for parking has exactly one parking owner"
  ledger_agrees();

invariant "no pending result for a released slot"
  forall x : slot_t do
    pending[x] -> owned(x)
  end;

-- Stage T writes the slot record two cycles after stage A allocates, so a
-- record of an older generation is skipped.
invariant "an owned slot belongs to its group's active epoch"
  forall g : group_t do
    forall cp : copy_t do
      map[g][cp].state = M_OWNED
      -> (isundefined(slot[map[g][cp].slot].gen)
          | slot[map[g][cp].slot].gen != gen[map[g][cp].slot]
          | (slot[map[g][cp].slot].group = g
             & slot[map[g][cp].slot].epoch = cfg[g][grp[g].ptr]))
    end
  end;

cover "the epoch flipped"
  COMMANDS = 0 | (command = C_DONE & grp[0].ptr = 1);

cover "the group was aborted and created again"
  COMMANDS = 0 | (command = C_DONE & grp[0].ptr = 0 & cfg[0][0] = 1);

cover "an abort walk met an owned slot"
  COMMANDS = 0 | (stage[P_TD].valid & stage[P_TD].kind = OP_WALK_ABORT & stage[P_TD].action = ACT_HIT);

cover "a poisoned chunk is released"
  ERRORS = 0 | exists x : slot_t do poisoned[x] & quarantined[x] end;

cover "an expiry releases a slot"
  EXPIRIES = 0 | (stage[P_TD].valid & stage[P_TD].kind = OP_EXPIRE);

-- Spawned ops keep priority over the background share, so the wait of a
-- background op in cycles grows with the spawned traffic.  The share itself
-- is checked exactly, and the cycle counts only catch a stall.
invariant "a background op loses at most three slots to headers" bg_passed <= 3;
invariant "a spawned op is issued in the next slot"              spawn_age <= 2;
invariant "a header is issued in time"                           hdr_age < WAIT_LIMIT;
invariant "a background op is issued in time"                    bg_age < WAIT_LIMIT;

-- ----------------------------------------------------------------------------
-- Child-order properties
-- ----------------------------------------------------------------------------

function quiesce() : boolean;
begin
  return !in_loaded & hdr_count = 0 & pay_count = 0 & dec_count = 0
         & spawn_count = 0 & rend_count = 0 & replay_out = 0 & !expire_wait
         & drain_count = 0 & b_state = B_IDLE
         & (forall s : pos_t do !stage[s].valid end)
         & (forall i : 1 .. LATENCY do !rmw[i].valid end)
         & (forall x : slot_t do !quarantined[x] & !replay_pending[x] & !pending[x] end);
end;

function accounted() : 0 .. SLOTS * (2 + GROUPS * 2 + SLOTS * CHILDREN);
var
  n : 0 .. SLOTS * (2 + GROUPS * 2 + SLOTS * CHILDREN);
begin
  n := free_count;
  for x : slot_t do
    n := n + owner_count(x) + dir_count(x) + drain_slot_count(x);
  end;
  return n;
end;

invariant "at quiesce free, owned, parked and draining slots add up to SLOTS"
  CHILD_ORDER = 0 | (quiesce() -> accounted() = SLOTS);

invariant "directory entries belong to an owned or draining chunk"
  CHILD_ORDER = 0
  | forall y : slot_t do
      dir_has_entries(y) -> (owned(y) | drain_slot_count(y) = 1)
    end;

invariant "packet decisions keep within the packet credits"
  decisions_of(false) <= DECISION_DEPTH;

invariant "replay decisions keep within the reserved entries"
  CHILD_ORDER = 0 | decisions_of(true) <= REPLAY_CREDITS;

invariant "every replay credit is held by a replay op, decision or end"
  CHILD_ORDER = 0 | replay_out = replay_ops();

invariant "a chunk has at most one replay outstanding"
  CHILD_ORDER = 0
  | forall x : slot_t do
      replays_outstanding(x) <= 1
    end;

invariant "a replay is pending only for an accumulating chunk"
  forall x : slot_t do
    replay_pending[x] -> (owned(x) & !isundefined(slot[x].state) & slot[x].state = S_ACCUM)
  end;

cover "both replay credits are held"
  CHILD_ORDER = 0 | replay_out = REPLAY_CREDITS;

cover "quiesce with a parked entry"
  CHILD_ORDER = 0 | (quiesce() & exists x : slot_t do parking[x] end);
