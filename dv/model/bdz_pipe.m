-- =============================================================================
-- bdz_pipe.m : tag pipeline cycle model with maintenance turns
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------

const
  NUM_WAYS     : 2;
  NUM_SBS      : 3;
  NUM_ENTRIES  : 2;
  NUM_PORTS    : 2;
  MAX_REQUESTS : 4;
  RETRY_DEPTH  : 2;
  UB_DEPTH     : 2;
  UB_AGE_MAX   : 2;
  DRAIN_DELAY  : 2;
  MAINT_SHARE  : 3;
  MAINT_WAIT   : 2 * MAINT_SHARE - 2;
  MAINT_PEND   : 2;

  -- Each switch is true in the shipped design. Setting one false removes
  -- that bypass or rule so the checker can show the failure it prevents.
  FWD_UPDATE_BUFFER   : true;
  FWD_S1_ACTION_TAG   : true;
  FWD_ACTION_TAG      : true;
  FWD_S1_ACTION_PLRU  : true;
  FWD_ACTION_PLRU     : true;
  DRAIN_KEEPS_MERGED  : true;
  REPLAY_HEAD_AT_S2   : true;
  FWD_TRACKER_ALLOC   : true;
  FWD_TRACKER_RELEASE : true;
  FWD_PLRU_PREVIOUS   : true;
  RETRY_JOIN          : true;
  FWD_RETRY_PUSH      : true;
  RETRY_HEAD_STAYS    : true;
  OWNER_HOLDS_REPLAYS : true;
  MAINT_TURN_PENDING  : true;
  MAINT_COUNT_STOPS   : true;
  OWED_DRAIN_ON_POP   : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  way_t    : 0..NUM_WAYS-1;
  sb_t     : scalarset(NUM_SBS);
  entry_t  : 0..NUM_ENTRIES-1;
  port_t   : scalarset(NUM_PORTS);
  req_t    : 0..MAX_REQUESTS-1;
  count_t  : 0..MAX_REQUESTS;
  rq_cnt_t : 0..RETRY_DEPTH;
  rq_idx_t : 0..RETRY_DEPTH-1;
  ub_cnt_t : 0..UB_DEPTH;
  ub_idx_t : 0..UB_DEPTH-1;
  age_t    : 0..UB_AGE_MAX;
  free_t   : 0..NUM_ENTRIES;
  walk_t   : 0..NUM_WAYS;
  phase_t  : 0..MAINT_SHARE-1;
  wait_t   : 0..MAINT_WAIT;
  pend_t   : 0..MAINT_PEND;

  op_t     : enum { OP_READ, OP_WRITE, OP_MAINT };
  mop_t    : enum { MOP_CLEAN, MOP_CLEAN_INV };
  status_t : enum { RS_INPUT, RS_PIPE, RS_WAIT, RS_REPLAY, RS_RETRY, RS_DONE };

  request_t : record
    status    : status_t;
    op        : op_t;
    sb        : sb_t;
    alloc     : boolean;
    hazard    : boolean;
    performed : boolean;
    way       : way_t;
  end;

  -- One sector per superblock is enough for the pipeline
  tag_t : record
    valid   : boolean;
    sb      : sb_t;
    present : boolean;
    dirty   : boolean;
  end;

  kind_t : enum { E_FILL, E_VICTIM, E_CLEAN };

  -- A done entry that still has waiters keeps its superblock while the
  -- replay engine sends them, next counting those sent in this run.
  entry_rec_t : record
    valid      : boolean;
    kind       : kind_t;
    sb         : sb_t;
    way        : way_t;
    dirty      : boolean;
    ready      : boolean;
    completing : boolean;
    done       : boolean;
    next       : count_t;
    inflight   : count_t;
    count      : count_t;
    waiter     : array [req_t] of req_t;
  end;

  ub_entry_t : record
    way   : way_t;
    value : tag_t;
    age   : age_t;
  end;

  outcome_t : enum { O_COMPLETE, O_WAIT, O_RETRY, O_CANCEL, O_HIT, O_FILL,
                     O_DIRECT, O_ALLOC, O_BYPASS, O_AROUND, O_M_CLEAN,
                     O_M_INV, O_M_NONE, O_OTHER };

  -- Other marks a host lookup of another set, which has no effect here
  stage_t : record
    valid    : boolean;
    other    : boolean;
    complete : boolean;
    replay   : boolean;
    retry    : boolean;
    req      : req_t;
    entry    : entry_t;
  end;

  -- Action-stage register: what the compare stage decided
  action_t : record
    valid       : boolean;
    complete    : boolean;
    replay      : boolean;
    retry       : boolean;
    req         : req_t;
    outcome     : outcome_t;
    entry       : entry_t;
    way         : way_t;
    has_update  : boolean;
    update      : tag_t;
    has_plru    : boolean;
    plru        : way_t;
    has_alloc   : boolean;
    rearm       : boolean;
    alloc_entry : entry_t;
    alloc_kind  : kind_t;
    alloc_sb    : sb_t;
    alloc_dirty : boolean;
    has_victim  : boolean;
    victim      : entry_t;
    victim_sb   : sb_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  arrived   : count_t;
  req       : array [req_t] of request_t;
  port_reg  : array [port_t] of record valid : boolean; req : req_t; end;

  tag_ram   : array [way_t] of tag_t;
  plru_ram  : way_t;
  ub_count  : ub_cnt_t;
  ub        : array [ub_idx_t] of ub_entry_t;
  plru_prev : record valid : boolean; value : way_t; end;
  ub_head_merged : boolean;

  entry     : array [entry_t] of entry_rec_t;
  replay_q  : record count : count_t; item : array [req_t] of req_t; end;
  retry_q   : record count : rq_cnt_t; busy : boolean; item : array [rq_idx_t] of req_t; end;

  -- S1 holds the pseudo-LRU word read in S0, S2 the view that S1 built.
  -- The tag RAM is written only by a drain, in a cycle with no lookup in S0,
  -- so S1 reads it as it was in S0 and needs no copy of the word.
  rd_stage  : stage_t;
  rd_plru   : way_t;
  cmp_stage : stage_t;
  cmp_tags  : array [way_t] of tag_t;
  cmp_plru  : way_t;
  act_stage : action_t;

  -- Maintenance walk of the set, by way, and its turns. Phase, pending and
  -- used are the turn registers. Credit counts the periods not yet used
  -- against waiting requests, and it and wait are checker state.
  maint : record
    started : boolean;
    op      : mop_t;
    base    : req_t;
    next    : walk_t;
    phase   : phase_t;
    pend    : pend_t;
    used    : boolean;
    credit  : pend_t;
    wait    : wait_t;
  end;
  ub_owed   : ub_cnt_t;

  -- Tags and pseudo-LRU as if every lookup took effect at once
  arch_tags : array [way_t] of tag_t;
  arch_plru : way_t;

  -- Superblocks whose newest write is held only in the near copy
  wb_owed   : array [sb_t] of boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

procedure set_invalid(var t : tag_t);
begin
  undefine t;
  t.valid := false;
end;

function same_tag(a : tag_t; b : tag_t) : boolean;
begin
  if a.valid != b.valid then
    return false;
  endif;
  if !a.valid then
    return true;
  endif;
  return a.sb = b.sb & a.present = b.present & a.dirty = b.dirty;
end;

function live(r : req_t) : boolean;
begin
  return r < arrived & req[r].status != RS_DONE;
end;

function is_maint(r : req_t) : boolean;
begin
  return req[r].op = OP_MAINT;
end;

-- The walk offers its next lookup until every way has been issued
function maint_valid() : boolean;
begin
  if !maint.started then
    return false;
  endif;
  return maint.next < NUM_WAYS;
end;

-- A walk lookup is still waiting, parked or in the pipeline
function maint_live() : boolean;
begin
  for r : req_t do
    if live(r) then
      if is_maint(r) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function owns_way(k : kind_t) : boolean;
begin
  return k = E_FILL | k = E_CLEAN;
end;

function ub_has(w : way_t) : boolean;
begin
  for i : ub_idx_t do
    if i < ub_count then
      if ub[i].way = w then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function ub_value(w : way_t) : tag_t;
begin
  for i : ub_idx_t do
    if i < ub_count then
      if ub[i].way = w then
        return ub[i].value;
      endif;
    endif;
  endfor;
  error "update buffer has no entry for the way";
end;

-- One set of two ways never fills the buffer, so the close rule of the
-- design (fewer than four entries free) is not reached here. The forced drain
-- of an old entry only adds drain cycles and is left out.
function ub_stall() : boolean;
begin
  return ub_count = UB_DEPTH;
end;

function is_lookup_act() : boolean;
begin
  return act_stage.valid & !act_stage.complete;
end;

-- S2 sees the list after the pop that S3 makes in the same cycle
function s2_replay_heads(e : entry_t; r : req_t) : boolean;
var k : count_t;
begin
  if !entry[e].valid then
    return false;
  endif;
  if !entry[e].done then
    return false;
  endif;
  k := 0;
  if is_lookup_act() & act_stage.replay & act_stage.entry = e then
    if act_stage.outcome != O_CANCEL then
      k := 1;
    endif;
  endif;
  if entry[e].count <= k then
    return false;
  endif;
  return entry[e].waiter[k] = r;
end;

-- A replay passes only while its owner is done and it heads the list
function replay_ok(e : entry_t; r : req_t) : boolean;
begin
  if !entry[e].valid then
    return false;
  endif;
  if !entry[e].done | entry[e].count = 0 then
    return false;
  endif;
  return entry[e].waiter[0] = r;
end;

-- Entry state after the action stage of this cycle
function act_releases(e : entry_t) : boolean;
begin
  if !act_stage.valid then
    return false;
  endif;
  if act_stage.complete then
    if act_stage.entry = e then
      return !OWNER_HOLDS_REPLAYS | entry[e].count = 0;
    endif;
    return false;
  endif;
  if OWNER_HOLDS_REPLAYS & act_stage.replay & act_stage.outcome != O_CANCEL & !act_stage.rearm then
    if act_stage.entry = e then
      return entry[e].done & entry[e].count = 1 & entry[e].inflight = 1;
    endif;
  endif;
  return false;
end;

function act_allocates(e : entry_t) : boolean;
begin
  if is_lookup_act() then
    if act_stage.has_alloc then
      if act_stage.alloc_entry = e then
        return true;
      endif;
    endif;
    if act_stage.has_victim then
      if act_stage.victim = e then
        return true;
      endif;
    endif;
  endif;
  return false;
end;

-- -----------------------------------------------------------------------------
-- Compare-stage view
-- -----------------------------------------------------------------------------

function view_tag(w : way_t) : tag_t;
begin
  if FWD_ACTION_TAG & act_stage.valid then
    if act_stage.has_update then
      if act_stage.way = w then
        return act_stage.update;
      endif;
    endif;
  endif;
  return cmp_tags[w];
end;

function view_plru() : way_t;
begin
  if FWD_ACTION_PLRU & act_stage.valid then
    if act_stage.has_plru then
      return act_stage.plru;
    endif;
  endif;
  return cmp_plru;
end;

-- S1 view: S3 write of this cycle, update buffer, RAM word read in S0
function s1_tag(w : way_t) : tag_t;
begin
  if FWD_S1_ACTION_TAG & act_stage.valid then
    if act_stage.has_update then
      if act_stage.way = w then
        return act_stage.update;
      endif;
    endif;
  endif;
  if FWD_UPDATE_BUFFER & ub_has(w) then
    return ub_value(w);
  endif;
  return tag_ram[w];
end;

function s1_plru() : way_t;
begin
  if FWD_S1_ACTION_PLRU & act_stage.valid then
    if act_stage.has_plru then
      return act_stage.plru;
    endif;
  endif;
  if FWD_PLRU_PREVIOUS & plru_prev.valid then
    return plru_prev.value;
  endif;
  return rd_plru;
end;

function fwd_alloc(e : entry_t) : boolean;
begin
  return FWD_TRACKER_ALLOC & act_allocates(e);
end;

function view_entry_valid(e : entry_t) : boolean;
begin
  if FWD_TRACKER_RELEASE & act_releases(e) then
    return false;
  endif;
  if fwd_alloc(e) then
    return true;
  endif;
  return entry[e].valid;
end;

function view_entry_sb(e : entry_t) : sb_t;
begin
  if fwd_alloc(e) then
    if act_stage.has_victim then
      if act_stage.victim = e then
        return act_stage.victim_sb;
      endif;
    endif;
    return act_stage.alloc_sb;
  endif;
  return entry[e].sb;
end;

function view_entry_fill_way(e : entry_t; w : way_t) : boolean;
begin
  if FWD_TRACKER_ALLOC & is_lookup_act() & act_stage.rearm then
    if act_stage.entry = e then
      return act_stage.way = w;
    endif;
  endif;
  if fwd_alloc(e) then
    if act_stage.has_alloc then
      if act_stage.alloc_entry = e then
        return act_stage.way = w;
      endif;
    endif;
    return false;
  endif;
  return owns_way(entry[e].kind) & entry[e].way = w;
end;

function view_owned(b : sb_t) : boolean;
begin
  for e : entry_t do
    if view_entry_valid(e) then
      if view_entry_sb(e) = b then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function view_owner(b : sb_t) : entry_t;
begin
  for e : entry_t do
    if view_entry_valid(e) then
      if view_entry_sb(e) = b then
        return e;
      endif;
    endif;
  endfor;
  error "no owner";
end;

function view_way_owned(w : way_t) : boolean;
begin
  for e : entry_t do
    if view_entry_valid(e) then
      if view_entry_fill_way(e, w) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function view_way_owner(w : way_t) : entry_t;
begin
  for e : entry_t do
    if view_entry_valid(e) then
      if view_entry_fill_way(e, w) then
        return e;
      endif;
    endif;
  endfor;
  error "no way owner";
end;

function view_free() : free_t;
var n : free_t;
begin
  n := 0;
  for e : entry_t do
    if !view_entry_valid(e) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function view_free_entry(skip : boolean; skipped : entry_t) : entry_t;
begin
  for e : entry_t do
    if !view_entry_valid(e) & !(skip & e = skipped) then
      return e;
    endif;
  endfor;
  error "no free tracker entry";
end;

-- Retry-queue match, including the lookup the action stage parks now
function retry_match(b : sb_t) : boolean;
begin
  for i : rq_idx_t do
    if i < retry_q.count then
      if !is_maint(retry_q.item[i]) then
        if req[retry_q.item[i]].sb = b then
          return true;
        endif;
      endif;
    endif;
  endfor;
  if FWD_RETRY_PUSH & is_lookup_act() then
    if act_stage.outcome = O_RETRY & !(act_stage.retry & RETRY_HEAD_STAYS) then
      if !is_maint(act_stage.req) then
        if req[act_stage.req].sb = b then
          return true;
        endif;
      endif;
    endif;
  endif;
  return false;
end;

function resident_way_exists(b : sb_t) : boolean;
var t : tag_t;
begin
  for w : way_t do
    t := view_tag(w);
    if t.valid then
      if t.sb = b then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function resident_way(b : sb_t) : way_t;
var t : tag_t;
begin
  for w : way_t do
    t := view_tag(w);
    if t.valid then
      if t.sb = b then
        return w;
      endif;
    endif;
  endfor;
  error "not resident";
end;

-- First invalid allowed way, else the pseudo-LRU way if allowed, else the
-- other allowed way.
function victim_exists() : boolean;
begin
  for w : way_t do
    if !view_way_owned(w) then
      return true;
    endif;
  endfor;
  return false;
end;

function victim_way() : way_t;
var t : tag_t;
begin
  for w : way_t do
    t := view_tag(w);
    if !view_way_owned(w) & !t.valid then
      return w;
    endif;
  endfor;
  if !view_way_owned(view_plru()) then
    return view_plru();
  endif;
  for w : way_t do
    if !view_way_owned(w) then
      return w;
    endif;
  endfor;
  error "no allowed way";
end;

function other_way(w : way_t) : way_t;
begin
  return (w + 1) % NUM_WAYS;
end;

-- -----------------------------------------------------------------------------
-- Compare stage
-- -----------------------------------------------------------------------------

-- Maintenance lookup of one way. An owner of the way is waited for, and a
-- replay takes its own owner again for the clean. No pseudo-LRU change.
procedure compare_maint(var a : action_t; held : boolean);
var
  r : req_t;
  w : way_t;
  t : tag_t;
begin
  r := a.req;
  w := req[r].way;
  t := view_tag(w);
  if !held & view_way_owned(w) then
    a.outcome := O_WAIT;
    a.entry := view_way_owner(w);
    return;
  endif;
  if !held & t.valid then
    if view_owned(t.sb) then
      a.outcome := O_WAIT;
      a.entry := view_owner(t.sb);
      return;
    endif;
  endif;
  if !t.valid then
    a.outcome := O_M_NONE;
    return;
  endif;
  a.way := w;
  if t.dirty then
    if !held & view_free() = 0 then
      undefine a.way;
      a.outcome := O_RETRY;
      return;
    endif;
    a.outcome := O_M_CLEAN;
    a.alloc_kind := E_CLEAN;
    a.alloc_sb := t.sb;
    a.alloc_dirty := false;
    if held then
      a.rearm := true;
    else
      a.has_alloc := true;
      a.alloc_entry := view_free_entry(false, 0);
    endif;
    if maint.op = MOP_CLEAN then
      t.dirty := false;
    else
      set_invalid(t);
    endif;
    a.has_update := true;
    a.update := t;
    return;
  endif;
  if maint.op = MOP_CLEAN_INV then
    a.outcome := O_M_INV;
    set_invalid(t);
    a.has_update := true;
    a.update := t;
    return;
  endif;
  a.outcome := O_M_NONE;
end;

procedure compare(var a : action_t);
var
  r      : req_t;
  b      : sb_t;
  w      : way_t;
  t      : tag_t;
  e      : entry_t;
  v      : entry_t;
  dirty  : boolean;
  held   : boolean;
  need   : free_t;
begin
  undefine a;
  a.valid := cmp_stage.valid;
  if !cmp_stage.valid then
    return;
  endif;
  a.complete := cmp_stage.complete;
  a.replay := cmp_stage.replay;
  a.retry := cmp_stage.retry;
  a.has_update := false;
  a.has_plru := false;
  a.has_alloc := false;
  a.rearm := false;
  a.has_victim := false;
  if cmp_stage.other then
    a.outcome := O_OTHER;
    return;
  endif;

  -- Tracker completion, which sets the present bit of a fill
  if cmp_stage.complete then
    e := cmp_stage.entry;
    a.entry := e;
    a.outcome := O_COMPLETE;
    if entry[e].kind = E_FILL then
      w := entry[e].way;
      t := view_tag(w);
      if !t.valid then
        error "fill completes into an invalid way";
      endif;
      if t.sb != entry[e].sb then
        error "fill completes into a way holding another superblock";
      endif;
      t.present := true;
      t.dirty := entry[e].dirty;
      a.way := w;
      a.has_update := true;
      a.update := t;
    endif;
    return;
  endif;

  -- A replay acts as if its own owner had let the superblock go
  r := cmp_stage.req;
  a.req := r;
  held := OWNER_HOLDS_REPLAYS & cmp_stage.replay;
  if held then
    a.entry := cmp_stage.entry;
  endif;

  -- A replay that does not head its list is cancelled and stays listed
  if held & REPLAY_HEAD_AT_S2 then
    if !s2_replay_heads(cmp_stage.entry, r) then
      a.outcome := O_CANCEL;
      return;
    endif;
  endif;

  if is_maint(r) then
    compare_maint(a, held);
    return;
  endif;
  b := req[r].sb;

  -- New lookups queue behind a parked one
  if RETRY_JOIN & !cmp_stage.retry & !held & retry_match(b) then
    a.outcome := O_RETRY;
    return;
  endif;

  -- Owned superblock
  if !held & view_owned(b) then
    a.outcome := O_WAIT;
    a.entry := view_owner(b);
    return;
  endif;

  -- Resident
  if resident_way_exists(b) then
    w := resident_way(b);
    t := view_tag(w);
    a.way := w;
    a.has_plru := true;
    a.plru := other_way(w);
    if t.present then
      a.outcome := O_HIT;
      if req[r].op = OP_WRITE & !t.dirty then
        t.dirty := true;
        a.has_update := true;
        a.update := t;
      endif;
      return;
    endif;
    if req[r].op = OP_WRITE then
      a.outcome := O_DIRECT;
      t.present := true;
      t.dirty := true;
      a.has_update := true;
      a.update := t;
      return;
    endif;
    if held then
      a.outcome := O_FILL;
      a.rearm := true;
      a.alloc_dirty := false;
      return;
    endif;
    if view_free() = 0 then
      undefine a.way;
      a.has_plru := false;
      undefine a.plru;
      a.outcome := O_RETRY;
      return;
    endif;
    a.outcome := O_FILL;
    a.has_alloc := true;
    a.alloc_entry := view_free_entry(false, 0);
    a.alloc_kind := E_FILL;
    a.alloc_sb := b;
    a.alloc_dirty := false;
    return;
  endif;

  -- Allocation
  if req[r].alloc & victim_exists() then
    v := 0;
    w := victim_way();
    t := view_tag(w);
    dirty := false;
    if t.valid then
      dirty := t.dirty;
    endif;
    need := 0;
    if dirty then
      need := 1;
    endif;
    if (req[r].op = OP_READ | dirty) & !held then
      need := need + 1;
    endif;
    if view_free() < need then
      if held then
        a.outcome := O_CANCEL;
      else
        a.outcome := O_RETRY;
      endif;
      return;
    endif;
    a.outcome := O_ALLOC;
    a.way := w;
    a.has_plru := true;
    a.plru := other_way(w);
    if dirty then
      v := view_free_entry(false, 0);
      a.has_victim := true;
      a.victim := v;
      a.victim_sb := t.sb;
    endif;
    undefine t;
    t.valid := true;
    t.sb := b;
    t.present := false;
    t.dirty := false;
    if req[r].op = OP_READ | dirty then
      a.alloc_dirty := req[r].op = OP_WRITE;
      if held then
        a.rearm := true;
      else
        a.has_alloc := true;
        a.alloc_entry := view_free_entry(dirty, v);
        a.alloc_kind := E_FILL;
        a.alloc_sb := b;
      endif;
    else
      t.present := true;
      t.dirty := true;
    endif;
    a.has_update := true;
    a.update := t;
    return;
  endif;

  -- Around the cache
  if req[r].op = OP_READ then
    a.outcome := O_BYPASS;
  else
    a.outcome := O_AROUND;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Action stage
-- -----------------------------------------------------------------------------

procedure ub_write(w : way_t; t : tag_t);
var done : boolean;
begin
  done := false;
  for i : ub_idx_t do
    if i < ub_count then
      if ub[i].way = w then
        ub[i].value := t;
        done := true;
        if i = 0 then
          ub_head_merged := true;
        endif;
      endif;
    endif;
  endfor;
  if !done then
    if ub_count = UB_DEPTH then
      error "update buffer overflow";
    endif;
    ub[ub_count].way := w;
    ub[ub_count].value := t;
    ub[ub_count].age := 0;
    ub_count := ub_count + 1;
  endif;
end;

procedure finish(r : req_t);
begin
  if req[r].op = OP_READ | !req[r].hazard then
    undefine req[r];
    req[r].status := RS_DONE;
  endif;
end;

-- A request takes effect only after every older request to its superblock
-- that the router has admitted.
procedure perform(r : req_t);
begin
  for q : req_t do
    if q < r & live(q) then
      if !is_maint(q) then
        if req[q].sb = req[r].sb & req[q].status != RS_INPUT & !req[q].performed then
          error "request takes effect ahead of an older one to its superblock";
        endif;
      endif;
    endif;
  endfor;
  req[r].performed := true;
  req[r].status := RS_PIPE;
  undefine req[r].alloc;
end;

-- A fill reads far memory, so a newer write to the same sector that has
-- already gone around the cache and is not yet acknowledged would be lost.
procedure check_fill(r : req_t);
begin
  for q : req_t do
    if q > r & live(q) then
      if req[q].op = OP_WRITE & req[q].sb = req[r].sb & req[q].performed & req[q].hazard then
        error "fill issued while a newer write to the sector is outstanding";
      endif;
    endif;
  endfor;
end;

procedure arm_entry(e : entry_t; k : kind_t; b : sb_t; w : way_t; dirty : boolean);
begin
  entry[e].kind := k;
  entry[e].sb := b;
  entry[e].way := w;
  entry[e].dirty := dirty;
  entry[e].ready := false;
  entry[e].completing := false;
  entry[e].done := false;
  entry[e].next := 0;
end;

procedure new_entry(e : entry_t; k : kind_t; b : sb_t; w : way_t; dirty : boolean);
begin
  if entry[e].valid then
    error "tracker entry allocated twice";
  endif;
  undefine entry[e];
  entry[e].valid := true;
  entry[e].count := 0;
  entry[e].inflight := 0;
  arm_entry(e, k, b, w, dirty);
end;

procedure release(e : entry_t);
begin
  undefine entry[e];
  entry[e].valid := false;
end;

procedure pop_waiter(e : entry_t; r : req_t);
begin
  if entry[e].waiter[0] != r then
    error "replay passes that is not the head of its wait list";
  endif;
  for i : 0..MAX_REQUESTS-2 do
    if i + 1 < entry[e].count then
      entry[e].waiter[i] := entry[e].waiter[i + 1];
    endif;
  endfor;
  entry[e].count := entry[e].count - 1;
  undefine entry[e].waiter[entry[e].count];
  entry[e].next := entry[e].next - 1;
  entry[e].inflight := entry[e].inflight - 1;
end;

procedure pop_retry(r : req_t);
begin
  if retry_q.item[0] != r then
    error "retry passes that is not the head of the retry queue";
  endif;
  for i : 0..RETRY_DEPTH-2 do
    if i + 1 < retry_q.count then
      retry_q.item[i] := retry_q.item[i + 1];
    endif;
  endfor;
  retry_q.count := retry_q.count - 1;
  undefine retry_q.item[retry_q.count];
  retry_q.busy := false;
end;

procedure push_retry(r : req_t);
begin
  if retry_q.count = RETRY_DEPTH then
    error "retry queue overflow";
  endif;
  retry_q.item[retry_q.count] := r;
  retry_q.count := retry_q.count + 1;
  req[r].status := RS_RETRY;
end;

procedure action();
var
  a : action_t;
  r : req_t;
  e : entry_t;
begin
  a := act_stage;
  if !a.valid then
    return;
  endif;

  -- Tag and pseudo-LRU writes
  if a.has_update then
    ub_write(a.way, a.update);
    arch_tags[a.way] := a.update;
  endif;
  if a.has_plru then
    plru_ram := a.plru;
    arch_plru := a.plru;
  endif;

  -- Tracker completion
  if a.complete then
    e := a.entry;
    if OWNER_HOLDS_REPLAYS & entry[e].count > 0 then
      entry[e].done := true;
      entry[e].next := 0;
      return;
    endif;
    for i : count_t do
      if i < entry[e].count then
        r := entry[e].waiter[i];
        req[r].status := RS_REPLAY;
        replay_q.item[replay_q.count] := r;
        replay_q.count := replay_q.count + 1;
      endif;
    endfor;
    release(e);
    return;
  endif;

  if a.outcome = O_OTHER then
    return;
  endif;

  -- Cancelled replay stays at the head, and the rest of its run follows
  r := a.req;
  if a.outcome = O_CANCEL then
    e := a.entry;
    entry[e].inflight := entry[e].inflight - 1;
    entry[e].next := entry[e].count;
    if entry[e].inflight = 0 then
      entry[e].next := 0;
    endif;
    req[r].status := RS_WAIT;
    return;
  endif;

  -- Leave the retry queue or the wait list
  if a.retry & RETRY_HEAD_STAYS then
    if a.outcome = O_RETRY then
      retry_q.busy := false;
      req[r].status := RS_RETRY;
      return;
    endif;
    pop_retry(r);
  endif;
  if a.replay & OWNER_HOLDS_REPLAYS then
    pop_waiter(a.entry, r);
  endif;

  -- Lookup outcome
  switch a.outcome
  case O_WAIT:
    e := a.entry;
    if !entry[e].valid then
      error "lookup joins the wait list of a released tracker entry";
    endif;
    entry[e].waiter[entry[e].count] := r;
    entry[e].count := entry[e].count + 1;
    req[r].status := RS_WAIT;

  case O_RETRY:
    push_retry(r);

  case O_HIT, O_DIRECT, O_BYPASS, O_AROUND:
    perform(r);
    if req[r].op = OP_WRITE & a.outcome != O_AROUND then
      wb_owed[req[r].sb] := true;
    endif;
    finish(r);

  case O_M_CLEAN:
    if a.has_alloc then
      new_entry(a.alloc_entry, E_CLEAN, a.alloc_sb, a.way, false);
    endif;
    if a.rearm then
      arm_entry(a.entry, E_CLEAN, a.alloc_sb, a.way, false);
    endif;
    wb_owed[a.alloc_sb] := false;
    finish(r);

  case O_M_INV, O_M_NONE:
    finish(r);

  case O_FILL, O_ALLOC:
    if req[r].op = OP_READ then
      check_fill(r);
    endif;
    perform(r);
    if a.has_victim then
      new_entry(a.victim, E_VICTIM, a.victim_sb, a.way, false);
      wb_owed[a.victim_sb] := false;
    endif;
    if req[r].op = OP_WRITE then
      wb_owed[req[r].sb] := true;
    endif;
    if a.has_alloc then
      new_entry(a.alloc_entry, E_FILL, req[r].sb, a.way, a.alloc_dirty);
    endif;
    if a.rearm then
      arm_entry(a.entry, E_FILL, req[r].sb, a.way, a.alloc_dirty);
    endif;
    finish(r);
  else
    error "unexpected action outcome";
  endswitch;

  -- An owner whose last waiter has passed lets the superblock go
  if a.replay & OWNER_HOLDS_REPLAYS & !a.rearm then
    e := a.entry;
    if entry[e].done & entry[e].count = 0 & entry[e].inflight = 0 then
      release(e);
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Arbitration
-- -----------------------------------------------------------------------------

function tracker_full() : boolean;
begin
  for e : entry_t do
    if !entry[e].valid then
      return false;
    endif;
  endfor;
  return true;
end;

function write_on_sb(b : sb_t) : boolean;
begin
  for q : req_t do
    if live(q) then
      if req[q].op = OP_WRITE & req[q].hazard & req[q].sb = b then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function port_eligible(p : port_t) : boolean;
begin
  if !port_reg[p].valid then
    return false;
  endif;
  return !write_on_sb(req[port_reg[p].req].sb);
end;

-- The replay engine serves one entry at a time, and a run starts only when
-- no replay of an earlier run is still in the pipeline.
function replay_source(var e : entry_t) : boolean;
var idle : boolean;
begin
  idle := true;
  for f : entry_t do
    if entry[f].valid then
      if entry[f].inflight > 0 then
        idle := false;
      endif;
    endif;
  endfor;
  for f : entry_t do
    if entry[f].valid then
      if entry[f].done & entry[f].next < entry[f].count & (idle | entry[f].inflight > 0) then
        e := f;
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- A turn falls due on the last phase of a period unless maintenance has
-- already had a slot in it, and stays pending while it is not served.
function maint_turn() : boolean;
begin
  if !maint_valid() then
    return false;
  endif;
  return maint.pend > 0 | (maint.phase = MAINT_SHARE - 1 & !maint.used);
end;

-- Free is a cycle in which S0 is open and takes no completion, replay or
-- retry. Waits tells whether a port request could be admitted in it.
procedure arbitrate(var s : stage_t; busy : boolean; var slot : boolean;
                    var owed_drain : boolean; var free : boolean; var waits : boolean);
var
  best  : port_t;
  found : boolean;
  e     : entry_t;
begin
  undefine s;
  s.valid := false;
  slot := false;
  owed_drain := false;
  free := false;
  waits := false;
  if ub_stall() then
    return;
  endif;
  s.other := false;
  s.complete := false;
  s.replay := false;
  s.retry := false;

  -- Tracker completions
  for f : entry_t do
    if !s.valid & entry[f].valid then
      if entry[f].ready & !entry[f].completing & !entry[f].done then
        entry[f].completing := true;
        s.valid := true;
        s.complete := true;
        s.entry := f;
      endif;
    endif;
  endfor;
  if s.valid then
    return;
  endif;

  -- Replays
  if OWNER_HOLDS_REPLAYS then
    if replay_source(e) then
      s.valid := true;
      s.replay := true;
      s.entry := e;
      s.req := entry[e].waiter[entry[e].next];
      entry[e].next := entry[e].next + 1;
      entry[e].inflight := entry[e].inflight + 1;
      req[s.req].status := RS_REPLAY;
      return;
    endif;
  elsif replay_q.count > 0 then
    s.valid := true;
    s.replay := true;
    s.req := replay_q.item[0];
    for i : 0..MAX_REQUESTS-2 do
      if i + 1 < replay_q.count then
        replay_q.item[i] := replay_q.item[i + 1];
      endif;
    endfor;
    replay_q.count := replay_q.count - 1;
    undefine replay_q.item[replay_q.count];
    req[s.req].status := RS_PIPE;
    return;
  endif;

  -- Retries, one at a time when the head stays queued
  if retry_q.count > 0 then
    if RETRY_HEAD_STAYS then
      if !retry_q.busy then
        s.valid := true;
        s.retry := true;
        s.req := retry_q.item[0];
        retry_q.busy := true;
        req[s.req].status := RS_PIPE;
      endif;
      return;
    endif;
    s.valid := true;
    s.retry := true;
    s.req := retry_q.item[0];
    for i : 0..RETRY_DEPTH-2 do
      if i + 1 < retry_q.count then
        retry_q.item[i] := retry_q.item[i + 1];
      endif;
    endfor;
    retry_q.count := retry_q.count - 1;
    undefine retry_q.item[retry_q.count];
    req[s.req].status := RS_PIPE;
    return;
  endif;

  -- New requests, oldest first, while the tracker has room
  free := true;
  found := false;
  if !tracker_full() then
    for p : port_t do
      if port_eligible(p) then
        if !found then
          best := p;
          found := true;
        elsif port_reg[p].req < port_reg[best].req then
          best := p;
        endif;
      endif;
    endfor;
  endif;
  waits := found | busy;
  if !found & busy & !maint_turn() then
    s.valid := true;
    s.other := true;
    return;
  endif;
  if found & !maint_turn() then
    s.valid := true;
    s.req := port_reg[best].req;
    req[s.req].status := RS_PIPE;
    if req[s.req].op = OP_WRITE then
      req[s.req].hazard := true;
    endif;
    undefine port_reg[best];
    port_reg[best].valid := false;
    return;
  endif;

  -- Maintenance in its turn or in an idle slot. A slot that owes a drain
  -- is left empty for the head of the update buffer.
  if !maint_valid() then
    return;
  endif;
  slot := true;
  if ub_owed > 0 & ub_count > 0 then
    if ub[0].age >= DRAIN_DELAY then
      owed_drain := true;
      return;
    endif;
  endif;
  s.valid := true;
  s.req := maint.base + maint.next;
  maint.next := maint.next + 1;
  req[s.req].status := RS_PIPE;
end;

-- Turn registers, with the share and progress checks. The count stops
-- while MAINT_PEND turns are pending and none is served.
procedure maint_step(slot : boolean; free : boolean; waits : boolean; host : boolean);
var
  run    : boolean;
  due    : boolean;
  served : boolean;
  held   : 0..MAINT_PEND+1;
begin
  run := !(MAINT_COUNT_STOPS & maint.pend = MAINT_PEND & !slot);
  due := run & maint.phase = MAINT_SHARE - 1 & !maint.used;
  served := slot & (maint.pend > 0 | due);
  if !run & host then
    error "the turn count stops in a cycle that a host lookup takes";
  endif;

  if run & maint.phase = MAINT_SHARE - 1 & maint.credit < MAINT_PEND then
    maint.credit := maint.credit + 1;
  endif;
  if slot & waits then
    if maint.credit = 0 then
      error "maintenance takes more slots than its periods from a waiting request";
    endif;
    maint.credit := maint.credit - 1;
  endif;
  if slot then
    maint.wait := 0;
  elsif free then
    if maint.wait = MAINT_WAIT then
      error "maintenance gets no slot within its turn";
    endif;
    maint.wait := maint.wait + 1;
  endif;

  if MAINT_TURN_PENDING then
    held := maint.pend;
    if due then
      held := held + 1;
    endif;
    if served then
      held := held - 1;
    endif;
    if held > MAINT_PEND then
      error "a turn falls due that cannot be kept";
    endif;
    maint.pend := held;
  else
    maint.pend := 0;
  endif;
  if run then
    if maint.phase = MAINT_SHARE - 1 then
      maint.used := false;
    elsif slot & !served then
      maint.used := true;
    endif;
    maint.phase := (maint.phase + 1) % MAINT_SHARE;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate "reset"
begin
  arrived := 0;
  undefine req;
  undefine port_reg;
  for p : port_t do
    port_reg[p].valid := false;
  endfor;
  for w : way_t do
    set_invalid(tag_ram[w]);
    set_invalid(arch_tags[w]);
  endfor;
  plru_ram := 0;
  arch_plru := 0;
  ub_count := 0;
  undefine ub;
  undefine plru_prev;
  plru_prev.valid := false;
  undefine entry;
  for e : entry_t do
    entry[e].valid := false;
  endfor;
  undefine replay_q;
  replay_q.count := 0;
  undefine retry_q;
  retry_q.count := 0;
  retry_q.busy := false;
  undefine rd_stage;
  rd_stage.valid := false;
  undefine rd_plru;
  ub_head_merged := false;
  undefine cmp_stage;
  cmp_stage.valid := false;
  undefine cmp_tags;
  undefine cmp_plru;
  undefine act_stage;
  act_stage.valid := false;
  undefine maint;
  maint.started := false;
  ub_owed := 0;
  for b : sb_t do
    wb_owed[b] := false;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Environment
-- -----------------------------------------------------------------------------

ruleset p : port_t; op : op_t; b : sb_t; alloc : boolean do
rule "request arrives"
  op != OP_MAINT & arrived < MAX_REQUESTS & !port_reg[p].valid
==>
var r : req_t;
begin
  r := arrived;
  arrived := arrived + 1;
  undefine req[r];
  req[r].status := RS_INPUT;
  req[r].op := op;
  req[r].sb := b;
  req[r].alloc := alloc;
  req[r].hazard := false;
  req[r].performed := false;
  port_reg[p].valid := true;
  port_reg[p].req := r;
end;
end;

-- A clean or clean-invalidate walk of the set's ways, once per run. Its
-- lookups take the next request numbers, and the turn count may stand at
-- any phase when it arrives.
ruleset op : mop_t; phase : phase_t do
rule "maintenance command"
  !maint.started & arrived + NUM_WAYS <= MAX_REQUESTS
==>
begin
  maint.started := true;
  maint.op := op;
  maint.base := arrived;
  maint.next := 0;
  maint.phase := phase;
  maint.pend := 0;
  maint.used := false;
  maint.credit := 0;
  maint.wait := 0;
  for w : way_t do
    undefine req[arrived];
    req[arrived].status := RS_INPUT;
    req[arrived].op := OP_MAINT;
    req[arrived].way := w;
    req[arrived].hazard := false;
    req[arrived].performed := false;
    arrived := arrived + 1;
  endfor;
end;
end;

-- Fill data written, victim written back and acknowledged, or clean done
ruleset e : entry_t do
rule "tracker entry ready"
  entry[e].valid & !entry[e].ready & !entry[e].done
==>
begin
  entry[e].ready := true;
end;
end;

-- DRAM write issued, or far write acknowledged
ruleset r : req_t do
rule "write released"
  live(r) & req[r].op = OP_WRITE & req[r].hazard & req[r].performed
==>
begin
  undefine req[r];
  req[r].status := RS_DONE;
end;
end;

-- -----------------------------------------------------------------------------
-- Clock
-- -----------------------------------------------------------------------------

-- Busy offers a lookup of another set whenever no port request is
-- eligible, so that maintenance meets unbounded host traffic.
ruleset busy : boolean do
rule "clock"
  !busy | maint_valid()
==>
var
  next_act  : action_t;
  next_rd   : stage_t;
  next_cmp  : array [way_t] of tag_t;
  next_plru : way_t;
  read_plru : way_t;
  view      : tag_t;
  drain     : boolean;
  head      : ub_entry_t;
  offered   : boolean;
  slot      : boolean;
  owed_drain : boolean;
  free      : boolean;
  waits     : boolean;
  host      : boolean;
  maint_new : boolean;
  popped    : boolean;
  owed      : 0..UB_DEPTH+1;
begin
  -- Without the S2 head rule, the old check in S3 is gone too
  if !REPLAY_HEAD_AT_S2 & OWNER_HOLDS_REPLAYS & is_lookup_act() & act_stage.replay then
    if act_stage.outcome != O_CANCEL & !replay_ok(act_stage.entry, act_stage.req) then
      error "replay passes that is not the head of its wait list";
    endif;
  endif;

  -- S2 outcome, checked against the tags as if every lookup ahead took effect
  if cmp_stage.valid & !cmp_stage.other then
    for w : way_t do
      view := view_tag(w);
      if act_stage.valid & act_stage.has_update & act_stage.way = w then
        if !same_tag(view, act_stage.update) then
          error "outcome stage misses a tag change";
        endif;
      elsif !same_tag(view, arch_tags[w]) then
        error "outcome stage misses a tag change";
      endif;
    endfor;
    if act_stage.valid & act_stage.has_plru then
      if view_plru() != act_stage.plru then
        error "outcome stage misses a pseudo-LRU change";
      endif;
    elsif view_plru() != arch_plru then
      error "outcome stage misses a pseudo-LRU change";
    endif;
  endif;
  compare(next_act);

  -- S1 builds its view before this cycle's writes reach the buffer
  undefine next_cmp;
  undefine next_plru;
  if rd_stage.valid & !rd_stage.other then
    for w : way_t do
      next_cmp[w] := s1_tag(w);
    endfor;
    next_plru := s1_plru();
  endif;

  -- S0 arbitration and RAM read, before this cycle's writes
  offered := maint_valid();
  arbitrate(next_rd, busy, slot, owed_drain, free, waits);
  host := false;
  if next_rd.valid & !next_rd.complete & !next_rd.replay & !next_rd.retry then
    host := next_rd.other | !is_maint(next_rd.req);
  endif;
  if offered then
    maint_step(slot, free, waits, host);
  endif;
  undefine read_plru;
  if next_rd.valid & !next_rd.other then
    read_plru := plru_ram;
  endif;

  -- The drain address was loaded a cycle ahead, from the head as it was
  drain := false;
  undefine head;
  if !next_rd.valid & ub_count > 0 then
    if ub[0].age >= DRAIN_DELAY then
      drain := true;
      head := ub[0];
    endif;
  endif;

  -- S3 effects
  if act_stage.valid & act_stage.has_plru then
    plru_prev.valid := true;
    plru_prev.value := act_stage.plru;
  else
    undefine plru_prev;
    plru_prev.valid := false;
  endif;
  ub_head_merged := false;
  maint_new := false;
  if is_lookup_act() & act_stage.has_update then
    if is_maint(act_stage.req) & !ub_has(act_stage.way) then
      maint_new := true;
    endif;
  endif;
  action();

  -- A write that merged into the draining head keeps it for a later drain
  popped := false;
  if drain then
    tag_ram[head.way] := head.value;
    if !(DRAIN_KEEPS_MERGED & ub_head_merged) then
      popped := true;
      for i : 0..UB_DEPTH-2 do
        if i + 1 < ub_count then
          ub[i] := ub[i + 1];
        endif;
      endfor;
      ub_count := ub_count - 1;
      undefine ub[ub_count];
    endif;
  endif;
  ub_head_merged := false;

  -- Entries owed a maintenance drain, never more than the buffer holds
  if maint_valid() then
    owed := ub_owed;
    if maint_new then
      owed := owed + 1;
    endif;
    if owed_drain & (popped | !OWED_DRAIN_ON_POP) then
      owed := owed - 1;
      if !popped then
        error "an owed drain counts as paid while the head stays in the buffer";
      endif;
    endif;
    if owed > ub_count then
      owed := ub_count;
    endif;
    ub_owed := owed;
  else
    ub_owed := 0;
    if maint.started then
      undefine maint.phase;
      undefine maint.pend;
      undefine maint.used;
      undefine maint.credit;
      undefine maint.wait;
      if !maint_live() then
        undefine maint.op;
        undefine maint.base;
      endif;
    endif;
  endif;

  for i : ub_idx_t do
    if i < ub_count then
      if ub[i].age < UB_AGE_MAX then
        ub[i].age := ub[i].age + 1;
      endif;
    endif;
  endfor;

  -- Advance
  act_stage := next_act;
  undefine cmp_tags;
  undefine cmp_plru;
  if rd_stage.valid & !rd_stage.other then
    cmp_tags := next_cmp;
    cmp_plru := next_plru;
  endif;
  cmp_stage := rd_stage;
  undefine rd_plru;
  if next_rd.valid & !next_rd.other then
    rd_plru := read_plru;
  endif;
  rd_stage := next_rd;
end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

function buffer_consistent() : boolean;
var t : tag_t;
begin
  for w : way_t do
    if ub_has(w) then
      t := ub_value(w);
    else
      t := tag_ram[w];
    endif;
    if !same_tag(t, arch_tags[w]) then
      return false;
    endif;
  endfor;
  return true;
end;

invariant "one tag entry per superblock"
  forall w : way_t do forall x : way_t do
    (w != x & arch_tags[w].valid & arch_tags[x].valid) -> arch_tags[w].sb != arch_tags[x].sb
  end end;

invariant "tag RAM and update buffer hold the tags"
  buffer_consistent();

invariant "one tracker owner per superblock"
  forall e : entry_t do forall f : entry_t do
    (e != f & entry[e].valid & entry[f].valid) -> entry[e].sb != entry[f].sb
  end end;

invariant "one tracker owner per way"
  forall e : entry_t do forall f : entry_t do
    (e != f & entry[e].valid & entry[f].valid & owns_way(entry[e].kind) & owns_way(entry[f].kind))
    -> entry[e].way != entry[f].way
  end end;

invariant "a cleaned way holds its superblock clean or is invalid"
  forall e : entry_t do
    (entry[e].valid & entry[e].kind = E_CLEAN)
    -> (!arch_tags[entry[e].way].valid
        | (arch_tags[entry[e].way].sb = entry[e].sb & !arch_tags[entry[e].way].dirty))
  end;

invariant "written data is dirty in the tags or in a fill"
  forall b : sb_t do
    wb_owed[b] ->
      (exists w : way_t do
         arch_tags[w].valid & arch_tags[w].sb = b & arch_tags[w].dirty end
       | exists e : entry_t do
         entry[e].valid & entry[e].kind = E_FILL & entry[e].sb = b & entry[e].dirty end)
  end;

-- A done fill keeps its way while its waiters replay, and a clean-invalidate
-- among them may empty the way before the last one passes.
invariant "an owned way holds its superblock"
  forall e : entry_t do
    (entry[e].valid & entry[e].kind = E_FILL & !entry[e].done)
    -> (arch_tags[entry[e].way].valid & arch_tags[entry[e].way].sb = entry[e].sb)
  end;

liveness "every request completes"
  forall r : req_t do !live(r) end;
