-- =============================================================================
-- bdz_msg.m : slice request, ownership and far-memory message model
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and switches
-- -----------------------------------------------------------------------------

const
  NUM_PORTS    : 2;
  NUM_WAYS     : 1;
  NUM_SBS      : 2;
  NUM_SECTORS  : 2;
  NUM_ENTRIES  : 2;
  MAX_REQUESTS : 3;
  MAX_EVENTS   : 3;
  CHAN_DEPTH   : 4;
  FAR_READS    : 5;
  FAR_WRITES   : 5;

  -- Search split. A search from START_FIRST to START_LAST takes only the
  -- runs whose first operation has a class from FIRST_OP_FIRST to
  -- FIRST_OP_LAST: a read (0, 1) or write (2, 3) of superblock 0 or 1, the
  -- clean command (4) or the tag error (5). The values below cover all.
  START_FIRST    : 0;
  START_LAST     : 9;
  FIRST_OP_FIRST : 0;
  FIRST_OP_LAST  : 5;

  -- Each switch is true in the shipped design. Setting one false removes
  -- that rule so the checker can show the failure it prevents.
  NEW_ROW_WAITS_READOUT : true;
  RMW_OWNS_SUPERBLOCK   : true;
  HAZARD_AGE_ORDER      : true;
  CLEAN_WAITS_SNAPSHOT  : true;
  CLEAN_WAITS_FAR_ACK   : true;
  CLEAN_WAITS_EVICTIONS : true;
  FAR_WRITE_HOLD        : true;
  PREFETCH_SKIPS_HAZARD : true;

  ENABLE_CLEAN     : true;
  ENABLE_TAG_ERROR : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  port_t   : 0..NUM_PORTS-1;
  way_t    : 0..NUM_WAYS-1;
  sb_t     : 0..NUM_SBS-1;
  sector_t : 0..NUM_SECTORS-1;
  value_t  : 0..MAX_REQUESTS+1;
  entry_t  : 0..NUM_ENTRIES-1;
  req_t    : 0..MAX_REQUESTS-1;
  count_t  : 0..MAX_REQUESTS;
  depth_t  : 0..CHAN_DEPTH;
  slot_t   : 0..CHAN_DEPTH-1;
  far_rd_t : 0..FAR_READS-1;
  far_wr_t : 0..FAR_WRITES-1;
  free_t   : 0..NUM_ENTRIES;

  value_set_t : array [value_t] of boolean;

  op_t    : enum { OP_READ, OP_WRITE };
  phase_t : enum { PH_QUEUED, PH_WAITING, PH_REPLAY, PH_BUSY, PH_DONE };

  request_t : record
    phase     : phase_t;
    port      : port_t;
    op        : op_t;
    sb        : sb_t;
    sector    : sector_t;
    partial   : boolean;
    alloc     : boolean;
    value     : value_t;
    hazard    : boolean;
    b_sent    : boolean;
    allowed   : value_set_t;
    any_value : boolean;
    prev      : value_t;
    prev_lost : boolean;
    waited    : boolean;
    way       : way_t;
  end;

  queue_t : record
    count : count_t;
    item  : array [req_t] of req_t;
  end;

  tag_t : record
    valid   : boolean;
    sb      : sb_t;
    present : array [sector_t] of boolean;
    dirty   : array [sector_t] of boolean;
    fault   : boolean;
  end;

  -- Per-sector progress of a tracker entry. S_QUEUE is a captured dirty
  -- sector whose read-out RD has not been queued yet.
  kind_t  : enum { K_FILL, K_RMW, K_VICTIM, K_CLEAN };
  secst_t : enum { S_IDLE, S_FETCH, S_HELD, S_QUEUE, S_READ, S_WRITE, S_DONE };

  entry_rec_t : record
    valid        : boolean;
    kind         : kind_t;
    sb           : sb_t;
    way          : way_t;
    state        : array [sector_t] of secst_t;
    has_receiver : array [sector_t] of boolean;
    receiver     : array [sector_t] of req_t;
    held_value   : array [sector_t] of value_t;
    held_dirty   : array [sector_t] of boolean;
    has_victim   : boolean;
    victim       : entry_t;
    rmw_req      : req_t;
    waiters      : queue_t;
  end;

  cmd_kind_t : enum { C_RD, C_WR };
  dest_t     : enum { D_HOST, D_RMW, D_EVICT, D_NONE };

  cmd_t : record
    kind    : cmd_kind_t;
    dest    : dest_t;
    has_req : boolean;
    req     : req_t;
    entry   : entry_t;
    value   : value_t;
  end;

  column_t : record
    count : depth_t;
    cmd   : array [slot_t] of cmd_t;
  end;

  far_dest_t : enum { F_BYPASS, F_FILL };
  far_src_t  : enum { W_AROUND, W_BACK };

  far_read_rec_t : record
    valid  : boolean;
    sb     : sb_t;
    sector : sector_t;
    dest   : far_dest_t;
    req    : req_t;
    entry  : entry_t;
  end;

  far_write_rec_t : record
    valid   : boolean;
    sb      : sb_t;
    sector  : sector_t;
    value   : value_t;
    src     : far_src_t;
    req     : req_t;
    entry   : entry_t;
    blocked : array [far_rd_t] of boolean;
  end;

  clean_state_t : enum { CL_IDLE, CL_SNAPSHOT, CL_WALK, CL_DRAIN, CL_DONE };

  clean_t : record
    state      : clean_state_t;
    invalidate : boolean;
    next_way   : way_t;
    hazard     : array [req_t] of boolean;
    far_write  : array [far_wr_t] of boolean;
    victim     : array [entry_t] of boolean;
    allowed    : array [sb_t] of array [sector_t] of value_set_t;
    any_value  : array [sb_t] of array [sector_t] of boolean;
  end;

  outcome_t : enum { O_ERROR, O_WAIT, O_JOIN_FETCH, O_READ_HIT, O_READ_FILL,
                     O_WRITE_HIT, O_WRITE_RMW, O_WRITE_DIRECT, O_WRITE_FILL,
                     O_ALLOC, O_BYPASS, O_AROUND };

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  issued     : count_t;
  req        : array [req_t] of request_t;
  replay_q   : queue_t;
  tags       : array [way_t] of tag_t;
  near       : array [way_t] of array [sector_t] of value_t;
  entry      : array [entry_t] of entry_rec_t;
  chan       : array [way_t] of array [sector_t] of column_t;
  far_rd     : array [far_rd_t] of far_read_rec_t;
  far_wr     : array [far_wr_t] of far_write_rec_t;
  far        : array [sb_t] of array [sector_t] of value_t;
  clean      : clean_t;
  clean_used : boolean;
  error_used : boolean;

  -- Ghost state for the checks
  ghost        : array [sb_t] of array [sector_t] of value_t;
  ghost_lost   : array [sb_t] of array [sector_t] of boolean;
  ghost_b      : array [sb_t] of array [sector_t] of value_t;
  ghost_b_lost : array [sb_t] of array [sector_t] of boolean;
  wb_owed      : array [sb_t] of array [sector_t] of boolean;

-- -----------------------------------------------------------------------------
-- Queues
-- -----------------------------------------------------------------------------

procedure queue_push(var q : queue_t; r : req_t);
begin
  if q.count = MAX_REQUESTS then
    error "request queue overflow";
  endif;
  q.item[q.count] := r;
  q.count := q.count + 1;
end;

procedure queue_pop(var q : queue_t);
begin
  for i : 0..MAX_REQUESTS-2 do
    if i + 1 < q.count then
      q.item[i] := q.item[i + 1];
    endif;
  endfor;
  q.count := q.count - 1;
  undefine q.item[q.count];
end;

-- -----------------------------------------------------------------------------
-- Lookups of the current state
-- -----------------------------------------------------------------------------

function live(r : req_t) : boolean;
begin
  return r < issued & req[r].phase != PH_DONE;
end;

function is_head(r : req_t) : boolean;
begin
  if !live(r) then
    return false;
  endif;
  if req[r].phase != PH_QUEUED then
    return false;
  endif;
  for q : req_t do
    if q < r & live(q) then
      if req[q].phase = PH_QUEUED & req[q].port = req[r].port then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function hazard_on(b : sb_t; s : sector_t) : boolean;
begin
  for r : req_t do
    if live(r) then
      if req[r].op = OP_WRITE & req[r].hazard & req[r].sb = b & req[r].sector = s then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function older_head_same_sector(r : req_t; waited_only : boolean) : boolean;
begin
  for q : req_t do
    if q < r & is_head(q) then
      if req[q].sb = req[r].sb & req[q].sector = req[r].sector & (req[q].waited | !waited_only) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function resident(b : sb_t) : boolean;
begin
  for w : way_t do
    if tags[w].valid then
      if tags[w].sb = b then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function resident_way(b : sb_t) : way_t;
begin
  for w : way_t do
    if tags[w].valid then
      if tags[w].sb = b then
        return w;
      endif;
    endif;
  endfor;
  error "superblock not resident";
end;

function owned(b : sb_t) : boolean;
begin
  for e : entry_t do
    if entry[e].valid then
      if entry[e].sb = b then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function owner(b : sb_t) : entry_t;
begin
  for e : entry_t do
    if entry[e].valid then
      if entry[e].sb = b then
        return e;
      endif;
    endif;
  endfor;
  error "superblock not owned";
end;

-- A victim entry owns its superblock but not the way, which already
-- belongs to the allocating entry.
function way_owned(w : way_t) : boolean;
begin
  for e : entry_t do
    if entry[e].valid then
      if entry[e].kind != K_VICTIM & entry[e].way = w then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function free_entries() : free_t;
var n : free_t;
begin
  n := 0;
  for e : entry_t do
    if !entry[e].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function tag_error_seen() : boolean;
begin
  for w : way_t do
    if tags[w].fault then
      return true;
    endif;
  endfor;
  return false;
end;

function allowed_way_exists() : boolean;
begin
  for w : way_t do
    if !way_owned(w) then
      return true;
    endif;
  endfor;
  return false;
end;

-- First invalid allowed way, else the first allowed way (stands in for the
-- pseudo-LRU choice).
function victim_way() : way_t;
begin
  for w : way_t do
    if !way_owned(w) & !tags[w].valid then
      return w;
    endif;
  endfor;
  for w : way_t do
    if !way_owned(w) then
      return w;
    endif;
  endfor;
  error "no allowed way";
end;

function any_dirty(w : way_t) : boolean;
begin
  if !tags[w].valid then
    return false;
  endif;
  for s : sector_t do
    if tags[w].dirty[s] then
      return true;
    endif;
  endfor;
  return false;
end;

function classify(r : req_t) : outcome_t;
var
  b : sb_t;
  s : sector_t;
  e : entry_t;
  w : way_t;
begin
  b := req[r].sb;
  s := req[r].sector;
  if tag_error_seen() then
    return O_ERROR;
  endif;

  if owned(b) then
    e := owner(b);
    if req[r].op = OP_READ & entry[e].kind = K_FILL & resident(b) then
      if !tags[resident_way(b)].present[s] & entry[e].state[s] = S_IDLE then
        return O_JOIN_FETCH;
      endif;
    endif;
    return O_WAIT;
  endif;

  if resident(b) then
    w := resident_way(b);
    if req[r].op = OP_READ then
      if tags[w].present[s] then
        return O_READ_HIT;
      endif;
      return O_READ_FILL;
    endif;
    if tags[w].present[s] then
      if req[r].partial then
        return O_WRITE_RMW;
      endif;
      return O_WRITE_HIT;
    endif;
    if req[r].partial then
      return O_WRITE_FILL;
    endif;
    return O_WRITE_DIRECT;
  endif;

  if req[r].alloc & allowed_way_exists() then
    return O_ALLOC;
  endif;
  if req[r].op = OP_READ then
    return O_BYPASS;
  endif;
  return O_AROUND;
end;

function entries_needed(r : req_t) : free_t;
var
  n     : free_t;
  dirty : boolean;
begin
  switch classify(r)
  case O_READ_FILL, O_WRITE_FILL:
    return 1;
  case O_WRITE_RMW:
    if RMW_OWNS_SUPERBLOCK then
      return 1;
    endif;
    return 0;
  case O_ALLOC:
    dirty := any_dirty(victim_way());
    n := 0;
    if dirty then
      n := 1;
    endif;
    if req[r].op = OP_READ | req[r].partial | (dirty & NEW_ROW_WAITS_READOUT) then
      n := n + 1;
    endif;
    return n;
  else
    return 0;
  endswitch;
end;

function quiet() : boolean;
begin
  for r : req_t do
    if live(r) then
      return false;
    endif;
  endfor;
  for e : entry_t do
    if entry[e].valid then
      return false;
    endif;
  endfor;
  for w : way_t do
    for s : sector_t do
      if chan[w][s].count > 0 then
        return false;
      endif;
    endfor;
  endfor;
  for i : far_rd_t do
    if far_rd[i].valid then
      return false;
    endif;
  endfor;
  for i : far_wr_t do
    if far_wr[i].valid then
      return false;
    endif;
  endfor;
  return clean.state = CL_IDLE | clean.state = CL_DONE;
end;

-- Host requests, the clean command and the tag error share one budget.
function budget_left() : boolean;
var n : 0..MAX_EVENTS+2;
begin
  n := issued;
  if clean_used then
    n := n + 1;
  endif;
  if error_used then
    n := n + 1;
  endif;
  return n < MAX_EVENTS;
end;

-- Every operation after the first is open to every search.
function first_op_allowed(class : 0..2*NUM_SBS+1) : boolean;
begin
  return issued > 0 | clean_used | error_used
         | (FIRST_OP_FIRST <= class & class <= FIRST_OP_LAST);
end;

-- Last acknowledged write per sector, needed only until the clean command
function tracking_b() : boolean;
begin
  return ENABLE_CLEAN & !clean_used;
end;

function clean_active() : boolean;
begin
  return clean.state = CL_SNAPSHOT | clean.state = CL_WALK | clean.state = CL_DRAIN;
end;

-- -----------------------------------------------------------------------------
-- Requests and responses
-- -----------------------------------------------------------------------------

procedure complete(r : req_t);
begin
  undefine req[r];
  req[r].phase := PH_DONE;
end;

procedure deliver_read(r : req_t; v : value_t);
begin
  if !(req[r].op = OP_READ & req[r].phase = PH_BUSY) then
    error "read data for a request that is not waiting for it";
  endif;
  if !req[r].any_value & !req[r].allowed[v] then
    error "read returned data older than the last write";
  endif;
  complete(r);
end;

procedure send_b(r : req_t);
var
  b : sb_t;
  s : sector_t;
begin
  b := req[r].sb;
  s := req[r].sector;
  req[r].b_sent := true;
  if tracking_b() then
    ghost_b[b][s] := req[r].value;
    ghost_b_lost[b][s] := false;
  endif;
  if !req[r].hazard then
    complete(r);
  endif;
end;

procedure release_hazard(r : req_t);
begin
  if !(live(r) & req[r].op = OP_WRITE & req[r].hazard) then
    error "hazard release for a write that holds no entry";
  endif;
  req[r].hazard := false;
  clean.hazard[r] := false;
  if req[r].b_sent then
    complete(r);
  endif;
end;

-- Dirty data of an invalidated way is gone, and so is any write still on
-- its way into that row.
procedure lose(b : sb_t; s : sector_t);
begin
  ghost_lost[b][s] := true;
  if tracking_b() then
    ghost_b_lost[b][s] := true;
  endif;
  for r : req_t do
    if live(r) then
      if req[r].op = OP_READ & req[r].phase != PH_QUEUED & req[r].sb = b & req[r].sector = s then
        req[r].any_value := true;
      endif;
    endif;
  endfor;
  if clean_active() then
    clean.any_value[b][s] := true;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Channel queues
-- -----------------------------------------------------------------------------

procedure chan_push(w : way_t; s : sector_t; c : cmd_t);
begin
  if chan[w][s].count = CHAN_DEPTH then
    error "channel column queue overflow";
  endif;
  chan[w][s].cmd[chan[w][s].count] := c;
  chan[w][s].count := chan[w][s].count + 1;
end;

procedure chan_read(w : way_t; s : sector_t; dest : dest_t; has_req : boolean; r : req_t; e : entry_t);
var c : cmd_t;
begin
  undefine c;
  c.kind := C_RD;
  c.dest := dest;
  c.has_req := has_req;
  if has_req then
    c.req := r;
  endif;
  if dest = D_RMW | dest = D_EVICT then
    if !has_req then
      c.entry := e;
    endif;
  endif;
  chan_push(w, s, c);
end;

procedure chan_write(w : way_t; s : sector_t; v : value_t; has_req : boolean; r : req_t);
var c : cmd_t;
begin
  undefine c;
  c.kind := C_WR;
  c.dest := D_NONE;
  c.value := v;
  c.has_req := has_req;
  if has_req then
    c.req := r;
  endif;
  chan_push(w, s, c);
end;

-- Forget row data that no tag, queued command or read-out can reach.
procedure tidy_near(w : way_t; s : sector_t);
var keep : boolean;
begin
  keep := chan[w][s].count > 0;
  if tags[w].valid then
    if tags[w].present[s] then
      keep := true;
    endif;
  endif;
  for e : entry_t do
    if entry[e].valid then
      if (entry[e].kind = K_VICTIM | entry[e].kind = K_CLEAN) & entry[e].way = w & entry[e].state[s] = S_QUEUE then
        keep := true;
      endif;
    endif;
  endfor;
  if !keep then
    undefine near[w][s];
  endif;
end;

-- -----------------------------------------------------------------------------
-- Far-memory manager
-- -----------------------------------------------------------------------------

procedure far_read_push(b : sb_t; s : sector_t; dest : far_dest_t; r : req_t; e : entry_t; has_req : boolean);
var done : boolean;
begin
  for i : far_wr_t do
    if far_wr[i].valid then
      if far_wr[i].sb = b & far_wr[i].sector = s then
        error "far read issued over an outstanding far write";
      endif;
    endif;
  endfor;
  done := false;
  for i : far_rd_t do
    if !done & !far_rd[i].valid then
      far_rd[i].valid := true;
      far_rd[i].sb := b;
      far_rd[i].sector := s;
      far_rd[i].dest := dest;
      if has_req then
        far_rd[i].req := r;
      else
        far_rd[i].entry := e;
      endif;
      done := true;
    endif;
  endfor;
  if !done then
    error "far read pool overflow";
  endif;
end;

procedure far_write_push(b : sb_t; s : sector_t; v : value_t; src : far_src_t; r : req_t; e : entry_t);
var done : boolean;
begin
  done := false;
  for i : far_wr_t do
    if !done & !far_wr[i].valid then
      far_wr[i].valid := true;
      far_wr[i].sb := b;
      far_wr[i].sector := s;
      far_wr[i].value := v;
      far_wr[i].src := src;
      if src = W_AROUND then
        far_wr[i].req := r;
      else
        far_wr[i].entry := e;
      endif;
      for j : far_rd_t do
        far_wr[i].blocked[j] := false;
        if far_rd[j].valid then
          if far_rd[j].sb = b & far_rd[j].sector = s then
            far_wr[i].blocked[j] := true;
          endif;
        endif;
      endfor;
      done := true;
    endif;
  endfor;
  if !done then
    error "far write pool overflow";
  endif;
end;

-- -----------------------------------------------------------------------------
-- Miss tracker
-- -----------------------------------------------------------------------------

function free_entry() : entry_t;
begin
  for e : entry_t do
    if !entry[e].valid then
      return e;
    endif;
  endfor;
  error "miss tracker full";
end;

procedure init_entry(e : entry_t; k : kind_t; b : sb_t; w : way_t);
begin
  undefine entry[e];
  entry[e].valid := true;
  entry[e].kind := k;
  entry[e].sb := b;
  entry[e].way := w;
  entry[e].has_victim := false;
  entry[e].waiters.count := 0;
  for s : sector_t do
    entry[e].state[s] := S_IDLE;
    entry[e].has_receiver[s] := false;
  endfor;
end;

procedure start_fetch(e : entry_t; s : sector_t; has_r : boolean; r : req_t);
begin
  entry[e].state[s] := S_FETCH;
  entry[e].has_receiver[s] := has_r;
  if has_r then
    entry[e].receiver[s] := r;
  endif;
  far_read_push(entry[e].sb, s, F_FILL, 0, e, false);
end;

-- One more sector per demand fill: the next absent sector after the demand
-- one. The throttle is left free, so every choice is explored.
procedure maybe_prefetch(e : entry_t; s : sector_t; pf : boolean);
var
  t : sector_t;
  w : way_t;
  b : sb_t;
  ok : boolean;
begin
  if pf then
    t := (s + 1) % NUM_SECTORS;
    w := entry[e].way;
    b := entry[e].sb;
    ok := t != s & entry[e].state[t] = S_IDLE;
    if tags[w].valid then
      if tags[w].sb = b & tags[w].present[t] then
        ok := false;
      endif;
    endif;
    if PREFETCH_SKIPS_HAZARD & hazard_on(b, t) then
      ok := false;
    endif;
    if ok then
      start_fetch(e, t, false, 0);
    endif;
  endif;
end;

procedure capture_dirty(e : entry_t; w : way_t);
var b : sb_t;
begin
  b := tags[w].sb;
  for s : sector_t do
    if tags[w].dirty[s] then
      if wb_owed[b][s] then
        error "dirty sector captured twice";
      endif;
      wb_owed[b][s] := true;
      entry[e].state[s] := S_QUEUE;
    else
      entry[e].state[s] := S_IDLE;
    endif;
  endfor;
end;

procedure write_fill(e : entry_t; s : sector_t; v : value_t; dirty : boolean);
var
  w : way_t;
  b : sb_t;
  r : req_t;
  has_r : boolean;
begin
  r := 0;
  w := entry[e].way;
  b := entry[e].sb;
  has_r := entry[e].has_receiver[s];
  if has_r then
    r := entry[e].receiver[s];
  endif;
  chan_write(w, s, v, has_r, r);
  if tags[w].valid then
    if tags[w].sb = b then
      tags[w].present[s] := true;
      if dirty then
        tags[w].dirty[s] := true;
      endif;
    endif;
  endif;
  entry[e].state[s] := S_IDLE;
  entry[e].has_receiver[s] := false;
  undefine entry[e].receiver[s];
  undefine entry[e].held_value[s];
  undefine entry[e].held_dirty[s];
end;

procedure fill_data(e : entry_t; s : sector_t; v : value_t);
var
  dirty : boolean;
  data  : value_t;
  r     : req_t;
begin
  if !entry[e].valid then
    error "fill data for a free tracker entry";
  endif;
  if !(entry[e].kind = K_FILL & entry[e].state[s] = S_FETCH) then
    error "fill data that the tracker entry does not expect";
  endif;
  -- Direct receiver
  dirty := false;
  data := v;
  if entry[e].has_receiver[s] then
    r := entry[e].receiver[s];
    if req[r].op = OP_READ then
      deliver_read(r, v);
      entry[e].has_receiver[s] := false;
      undefine entry[e].receiver[s];
    else
      data := req[r].value;
      dirty := true;
    endif;
  endif;
  -- Row write now or after the read-out
  if entry[e].has_victim then
    entry[e].state[s] := S_HELD;
    entry[e].held_value[s] := data;
    entry[e].held_dirty[s] := dirty;
  else
    write_fill(e, s, data, dirty);
  endif;
end;

procedure readout_done_check(e : entry_t);
var pending : boolean;
begin
  pending := false;
  for s : sector_t do
    if entry[e].state[s] = S_QUEUE | entry[e].state[s] = S_READ then
      pending := true;
    endif;
  endfor;
  if !pending then
    for f : entry_t do
      if entry[f].valid then
        if entry[f].has_victim then
          if entry[f].victim = e then
            entry[f].has_victim := false;
            undefine entry[f].victim;
          endif;
        endif;
      endif;
    endfor;
  endif;
end;

procedure evict_data(e : entry_t; s : sector_t; v : value_t);
begin
  if !entry[e].valid then
    error "read-out data for a free tracker entry";
  endif;
  if !((entry[e].kind = K_VICTIM | entry[e].kind = K_CLEAN) & entry[e].state[s] = S_READ) then
    error "read-out data that the tracker entry does not expect";
  endif;
  far_write_push(entry[e].sb, s, v, W_BACK, 0, e);
  entry[e].state[s] := S_WRITE;
  readout_done_check(e);
end;

procedure rmw_data(w : way_t; s : sector_t; c : cmd_t);
var
  e : entry_t;
  r : req_t;
begin
  if RMW_OWNS_SUPERBLOCK then
    e := c.entry;
    if !entry[e].valid then
      error "merge data for a free tracker entry";
    endif;
    if !(entry[e].kind = K_RMW & entry[e].state[s] = S_READ) then
      error "merge data that the tracker entry does not expect";
    endif;
    r := entry[e].rmw_req;
    chan_write(w, s, req[r].value, true, r);
    entry[e].state[s] := S_IDLE;
  else
    r := c.req;
    chan_write(req[r].way, s, req[r].value, true, r);
  endif;
end;

-- -----------------------------------------------------------------------------
-- Tag error outcome
-- -----------------------------------------------------------------------------

-- Reads admitted behind a dropped write may now see the data before it.
procedure drop_write(r : req_t);
var
  b : sb_t;
  s : sector_t;
begin
  b := req[r].sb;
  s := req[r].sector;
  ghost[b][s] := req[r].prev;
  ghost_lost[b][s] := req[r].prev_lost;
  for q : req_t do
    if live(q) then
      if req[q].op = OP_READ & req[q].phase != PH_QUEUED & req[q].sb = b & req[q].sector = s then
        req[q].allowed[req[r].prev] := true;
        if req[r].prev_lost then
          req[q].any_value := true;
        endif;
      endif;
    endif;
  endfor;
  if clean_active() then
    clean.allowed[b][s][req[r].prev] := true;
    if req[r].prev_lost then
      clean.any_value[b][s] := true;
    endif;
  endif;
  req[r].hazard := false;
  clean.hazard[r] := false;
end;

procedure tag_error_outcome(has_r : boolean; r : req_t);
var
  b : sb_t;
begin
  -- Access answered with SLVERR
  if has_r then
    if req[r].op = OP_WRITE then
      drop_write(r);
    endif;
    complete(r);
  endif;

  -- Invalidate without write-back
  for w : way_t do
    if tags[w].fault then
      b := tags[w].sb;
      for s : sector_t do
        if tags[w].dirty[s] | hazard_on(b, s) then
          lose(b, s);
        endif;
      endfor;
      undefine tags[w];
      tags[w].valid := false;
      tags[w].fault := false;
      for s : sector_t do
        tidy_near(w, s);
      endfor;
    endif;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Lookup
-- -----------------------------------------------------------------------------

procedure allocate(r : req_t; pf : boolean);
var
  w      : way_t;
  b      : sb_t;
  s      : sector_t;
  e      : entry_t;
  v      : entry_t;
  has_v  : boolean;
begin
  b := req[r].sb;
  s := req[r].sector;
  w := victim_way();

  -- Victim capture
  has_v := false;
  if any_dirty(w) then
    v := free_entry();
    init_entry(v, K_VICTIM, tags[w].sb, w);
    capture_dirty(v, w);
    has_v := true;
  endif;

  -- New tag, nothing present
  undefine tags[w];
  tags[w].valid := true;
  tags[w].sb := b;
  tags[w].fault := false;
  for t : sector_t do
    tags[w].present[t] := false;
    tags[w].dirty[t] := false;
    tidy_near(w, t);
  endfor;

  -- Fill, held write or direct write
  if req[r].op = OP_READ | req[r].partial then
    e := free_entry();
    init_entry(e, K_FILL, b, w);
    if has_v & NEW_ROW_WAITS_READOUT then
      entry[e].has_victim := true;
      entry[e].victim := v;
    endif;
    start_fetch(e, s, true, r);
    maybe_prefetch(e, s, pf);
    req[r].phase := PH_BUSY;
    if req[r].op = OP_WRITE then
      send_b(r);
    endif;
  elsif has_v & NEW_ROW_WAITS_READOUT then
    e := free_entry();
    init_entry(e, K_FILL, b, w);
    entry[e].has_victim := true;
    entry[e].victim := v;
    entry[e].state[s] := S_HELD;
    entry[e].has_receiver[s] := true;
    entry[e].receiver[s] := r;
    entry[e].held_value[s] := req[r].value;
    entry[e].held_dirty[s] := true;
    req[r].phase := PH_BUSY;
    send_b(r);
  else
    chan_write(w, s, req[r].value, true, r);
    tags[w].present[s] := true;
    tags[w].dirty[s] := true;
    req[r].phase := PH_BUSY;
    send_b(r);
  endif;
end;

procedure do_lookup(r : req_t; pf : boolean);
var
  b : sb_t;
  s : sector_t;
  w : way_t;
  e : entry_t;
begin
  b := req[r].sb;
  s := req[r].sector;
  switch classify(r)
  case O_ERROR:
    tag_error_outcome(true, r);

  case O_WAIT:
    e := owner(b);
    queue_push(entry[e].waiters, r);
    req[r].phase := PH_WAITING;

  case O_JOIN_FETCH:
    e := owner(b);
    req[r].phase := PH_BUSY;
    start_fetch(e, s, true, r);

  case O_READ_HIT:
    w := resident_way(b);
    req[r].phase := PH_BUSY;
    chan_read(w, s, D_HOST, true, r, 0);

  case O_READ_FILL:
    w := resident_way(b);
    e := free_entry();
    init_entry(e, K_FILL, b, w);
    req[r].phase := PH_BUSY;
    start_fetch(e, s, true, r);
    maybe_prefetch(e, s, pf);

  case O_WRITE_HIT:
    w := resident_way(b);
    req[r].phase := PH_BUSY;
    chan_write(w, s, req[r].value, true, r);
    tags[w].dirty[s] := true;
    send_b(r);

  case O_WRITE_RMW:
    w := resident_way(b);
    req[r].phase := PH_BUSY;
    tags[w].dirty[s] := true;
    if RMW_OWNS_SUPERBLOCK then
      e := free_entry();
      init_entry(e, K_RMW, b, w);
      entry[e].rmw_req := r;
      entry[e].state[s] := S_READ;
      chan_read(w, s, D_RMW, false, 0, e);
    else
      req[r].way := w;
      chan_read(w, s, D_RMW, true, r, 0);
    endif;
    send_b(r);

  case O_WRITE_DIRECT:
    w := resident_way(b);
    req[r].phase := PH_BUSY;
    chan_write(w, s, req[r].value, true, r);
    tags[w].present[s] := true;
    tags[w].dirty[s] := true;
    send_b(r);

  case O_WRITE_FILL:
    w := resident_way(b);
    e := free_entry();
    init_entry(e, K_FILL, b, w);
    req[r].phase := PH_BUSY;
    start_fetch(e, s, true, r);
    maybe_prefetch(e, s, pf);
    send_b(r);

  case O_ALLOC:
    allocate(r, pf);

  case O_BYPASS:
    req[r].phase := PH_BUSY;
    far_read_push(b, s, F_BYPASS, r, 0, true);

  case O_AROUND:
    req[r].phase := PH_BUSY;
    far_write_push(b, s, req[r].value, W_AROUND, r, 0);
    send_b(r);
  endswitch;

  if req[r].phase = PH_BUSY then
    undefine req[r].partial;
    undefine req[r].alloc;
    undefine req[r].prev;
    undefine req[r].prev_lost;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Checks
-- -----------------------------------------------------------------------------

function image_ok() : boolean;
var v : value_t;
begin
  for b : sb_t do
    for s : sector_t do
      v := far[b][s];
      for w : way_t do
        if tags[w].valid then
          if tags[w].sb = b & tags[w].present[s] then
            if !tags[w].dirty[s] & near[w][s] != far[b][s] then
              return false;
            endif;
            v := near[w][s];
          endif;
        endif;
      endfor;
      if !ghost_lost[b][s] & v != ghost[b][s] then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

-- -----------------------------------------------------------------------------
-- Start states
-- -----------------------------------------------------------------------------

-- The set starts empty or holding superblock 0 with any mix of absent,
-- clean and dirty sectors. Superblocks and sectors are interchangeable, so
-- mirrored start states are folded onto one.
ruleset start : START_FIRST..START_LAST do
startstate "start"
var code : array [sector_t] of 0..2;
begin
  -- Traffic
  issued := 0;
  clean_used := false;
  error_used := false;
  undefine ghost_b;
  undefine ghost_b_lost;
  undefine req;
  undefine replay_q;
  replay_q.count := 0;
  undefine near;
  undefine entry;
  for e : entry_t do
    entry[e].valid := false;
  endfor;
  undefine chan;
  for w : way_t do
    for s : sector_t do
      chan[w][s].count := 0;
    endfor;
  endfor;

  -- Far memory
  undefine far_rd;
  for i : far_rd_t do
    far_rd[i].valid := false;
  endfor;
  undefine far_wr;
  for i : far_wr_t do
    far_wr[i].valid := false;
  endfor;
  for b : sb_t do
    for s : sector_t do
      far[b][s] := 0;
      ghost[b][s] := 0;
      ghost_lost[b][s] := false;
      if tracking_b() then
        ghost_b[b][s] := 0;
        ghost_b_lost[b][s] := false;
      endif;
      wb_owed[b][s] := false;
    endfor;
  endfor;

  -- Maintenance
  undefine clean;
  clean.state := CL_IDLE;
  for r : req_t do
    clean.hazard[r] := false;
  endfor;
  for i : far_wr_t do
    clean.far_write[i] := false;
  endfor;
  for e : entry_t do
    clean.victim[e] := false;
  endfor;

  -- Tags
  undefine tags;
  for w : way_t do
    tags[w].valid := false;
    tags[w].fault := false;
  endfor;
  if start > 0 then
    tags[0].valid := true;
    tags[0].sb := 0;
    code[0] := (start - 1) % 3;
    code[1] := (start - 1) / 3;
    if code[1] > code[0] then
      code[1] := code[0];
      code[0] := (start - 1) / 3;
    endif;
    for s : sector_t do
      tags[0].present[s] := code[s] != 0;
      tags[0].dirty[s] := code[s] = 2;
      if code[s] = 1 then
        near[0][s] := 0;
      elsif code[s] = 2 then
        near[0][s] := 1;
        ghost[0][s] := 1;
        if tracking_b() then
          ghost_b[0][s] := 1;
        endif;
      endif;
    endfor;
  endif;
end;
end;

-- -----------------------------------------------------------------------------
-- Host ports and router
-- -----------------------------------------------------------------------------

-- Requests alternate between the ports, so requests 0 and 2 share a port
-- queue. Every write carries its own value (request number plus 2), so a
-- read result names exactly one write. Far memory starts at 0 and dirty
-- data at 1.
ruleset op : op_t; b : sb_t; s : sector_t; partial : boolean; alloc : boolean do
rule "host issues a request"
  issued < MAX_REQUESTS & budget_left()
  & (op = OP_WRITE | !partial)
  & first_op_allowed((op = OP_READ ? 0 : NUM_SBS) + b)
==>
var r : req_t;
begin
  r := issued;
  issued := issued + 1;
  undefine req[r];
  req[r].phase := PH_QUEUED;
  req[r].port := r % NUM_PORTS;
  req[r].op := op;
  req[r].sb := b;
  req[r].sector := s;
  req[r].alloc := alloc;
  req[r].partial := partial;
  req[r].hazard := false;
  req[r].b_sent := false;
  req[r].waited := hazard_on(b, s);
  if op = OP_WRITE then
    req[r].value := r + 2;
  endif;
end;
end;

-- Admission and the first lookup are one step here. Replays go first, and
-- a request whose lookup needs tracker entries waits at its port head for
-- them, which stands in for the retry queue.
ruleset r : req_t; pf : boolean do
rule "router admits a port queue head"
  is_head(r) & !hazard_on(req[r].sb, req[r].sector)
  & (!HAZARD_AGE_ORDER | !older_head_same_sector(r, false))
  & replay_q.count = 0 & free_entries() >= entries_needed(r)
==>
var
  b : sb_t;
  s : sector_t;
begin
  b := req[r].sb;
  s := req[r].sector;
  if req[r].op = OP_WRITE & older_head_same_sector(r, true) then
    error "newer write admitted ahead of an older waiting request to the same sector";
  endif;
  undefine req[r].port;
  undefine req[r].waited;
  -- Hazard entry and expected data
  if req[r].op = OP_WRITE then
    req[r].hazard := true;
    req[r].prev := ghost[b][s];
    req[r].prev_lost := ghost_lost[b][s];
    ghost[b][s] := req[r].value;
    ghost_lost[b][s] := false;
    for q : req_t do
      if live(q) then
        if req[q].phase = PH_QUEUED & req[q].sb = b & req[q].sector = s then
          req[q].waited := true;
        endif;
      endif;
    endfor;
    if clean_active() then
      clean.allowed[b][s][req[r].value] := true;
    endif;
  else
    req[r].any_value := ghost_lost[b][s];
    for x : value_t do
      req[r].allowed[x] := x = ghost[b][s];
    endfor;
  endif;
  do_lookup(r, pf);
end;
end;

-- -----------------------------------------------------------------------------
-- Tag pipeline
-- -----------------------------------------------------------------------------

ruleset pf : boolean do
rule "replay lookup"
  replay_q.count > 0 & free_entries() >= entries_needed(replay_q.item[0])
==>
var r : req_t;
begin
  r := replay_q.item[0];
  queue_pop(replay_q);
  do_lookup(r, pf);
end;
end;

-- -----------------------------------------------------------------------------
-- Tracker progress
-- -----------------------------------------------------------------------------

ruleset e : entry_t; s : sector_t do
rule "eviction engine queues a read-out"
  entry[e].valid & entry[e].state[s] = S_QUEUE
==>
begin
  entry[e].state[s] := S_READ;
  chan_read(entry[e].way, s, D_EVICT, false, 0, e);
end;

rule "held row write released"
  entry[e].valid & entry[e].state[s] = S_HELD & !entry[e].has_victim
==>
begin
  write_fill(e, s, entry[e].held_value[s], entry[e].held_dirty[s]);
end;
end;

ruleset e : entry_t do
rule "tracker entry done"
  entry[e].valid
  & forall s : sector_t do
      entry[e].state[s] = S_IDLE | entry[e].state[s] = S_DONE
    end
==>
var
  w : way_t;
  b : sb_t;
begin
  w := entry[e].way;
  b := entry[e].sb;

  -- Write-back complete
  for s : sector_t do
    if entry[e].state[s] = S_DONE & wb_owed[b][s] then
      error "dirty sector not written back";
    endif;
  endfor;
  -- Clean result
  if entry[e].kind = K_CLEAN then
    if tags[w].valid then
      if tags[w].sb = b then
        if clean.invalidate then
          undefine tags[w];
          tags[w].valid := false;
          tags[w].fault := false;
          for s : sector_t do
            tidy_near(w, s);
          endfor;
        else
          for s : sector_t do
            if entry[e].state[s] = S_DONE then
              tags[w].dirty[s] := false;
            endif;
          endfor;
        endif;
      endif;
    endif;
  endif;
  -- Replay in arrival order
  for i : count_t do
    if i < entry[e].waiters.count then
      req[entry[e].waiters.item[i]].phase := PH_REPLAY;
      queue_push(replay_q, entry[e].waiters.item[i]);
    endif;
  endfor;
  clean.victim[e] := false;
  undefine entry[e];
  entry[e].valid := false;
  for s : sector_t do
    tidy_near(w, s);
  endfor;
end;
end;

-- -----------------------------------------------------------------------------
-- Channel
-- -----------------------------------------------------------------------------

-- Columns are served in any order, commands to one column in order.
ruleset w : way_t; s : sector_t do
rule "channel issues a column command"
  chan[w][s].count > 0
==>
var
  c : cmd_t;
  v : value_t;
begin
  -- Pop the column head
  c := chan[w][s].cmd[0];
  for i : 0..CHAN_DEPTH-2 do
    if i + 1 < chan[w][s].count then
      chan[w][s].cmd[i] := chan[w][s].cmd[i + 1];
    endif;
  endfor;
  chan[w][s].count := chan[w][s].count - 1;
  undefine chan[w][s].cmd[chan[w][s].count];

  -- Execute
  if c.kind = C_WR then
    near[w][s] := c.value;
    if c.has_req then
      release_hazard(c.req);
    endif;
  else
    v := near[w][s];
    switch c.dest
    case D_HOST:
      deliver_read(c.req, v);
    case D_RMW:
      rmw_data(w, s, c);
    case D_EVICT:
      evict_data(c.entry, s, v);
    else
      error "read data with no destination";
    endswitch;
  endif;
  tidy_near(w, s);
end;
end;

-- -----------------------------------------------------------------------------
-- Far memory
-- -----------------------------------------------------------------------------

ruleset i : far_rd_t do
rule "far memory returns a read"
  far_rd[i].valid
==>
var
  b : sb_t;
  s : sector_t;
  v : value_t;
begin
  b := far_rd[i].sb;
  s := far_rd[i].sector;
  v := far[b][s];
  if far_rd[i].dest = F_BYPASS then
    deliver_read(far_rd[i].req, v);
  else
    fill_data(far_rd[i].entry, s, v);
  endif;
  undefine far_rd[i];
  far_rd[i].valid := false;
  for j : far_wr_t do
    if far_wr[j].valid then
      far_wr[j].blocked[i] := false;
    endif;
  endfor;
end;
end;

ruleset i : far_wr_t do
rule "far memory acknowledges a write"
  far_wr[i].valid
  & (!FAR_WRITE_HOLD | forall j : far_rd_t do !far_wr[i].blocked[j] end)
==>
var
  b : sb_t;
  s : sector_t;
  e : entry_t;
begin
  b := far_wr[i].sb;
  s := far_wr[i].sector;
  for j : far_rd_t do
    if far_wr[i].blocked[j] then
      error "far write overtakes an earlier far read of the same sector";
    endif;
  endfor;
  far[b][s] := far_wr[i].value;
  if far_wr[i].src = W_AROUND then
    release_hazard(far_wr[i].req);
  else
    e := far_wr[i].entry;
    if !entry[e].valid then
      error "write-back response for a free tracker entry";
    endif;
    if entry[e].state[s] != S_WRITE then
      error "write-back response that the tracker entry does not expect";
    endif;
    if !wb_owed[b][s] then
      error "sector written back that was clean or already written";
    endif;
    wb_owed[b][s] := false;
    entry[e].state[s] := S_DONE;
  endif;
  clean.far_write[i] := false;
  undefine far_wr[i];
  far_wr[i].valid := false;
end;
end;

-- -----------------------------------------------------------------------------
-- Maintenance clean
-- -----------------------------------------------------------------------------

ruleset inv : boolean do
rule "clean command"
  ENABLE_CLEAN & !clean_used & budget_left() & first_op_allowed(2*NUM_SBS)
==>
begin
  clean.invalidate := inv;
  clean.next_way := 0;

  -- Snapshot
  for r : req_t do
    clean.hazard[r] := false;
    if live(r) then
      if req[r].op = OP_WRITE & req[r].hazard then
        clean.hazard[r] := true;
      endif;
    endif;
  endfor;
  for i : far_wr_t do
    clean.far_write[i] := CLEAN_WAITS_FAR_ACK & far_wr[i].valid;
  endfor;
  for e : entry_t do
    clean.victim[e] := false;
    if entry[e].valid & CLEAN_WAITS_FAR_ACK then
      clean.victim[e] := entry[e].kind = K_VICTIM;
    endif;
  endfor;
  -- Data that must reach far memory
  for b : sb_t do
    for s : sector_t do
      clean.any_value[b][s] := ghost_lost[b][s] | ghost_b_lost[b][s];
      for x : value_t do
        clean.allowed[b][s][x] := x = ghost[b][s] | x = ghost_b[b][s];
      endfor;
    endfor;
  endfor;
  undefine ghost_b;
  undefine ghost_b_lost;
  clean_used := true;
  if CLEAN_WAITS_SNAPSHOT then
    clean.state := CL_SNAPSHOT;
  else
    clean.state := CL_WALK;
  endif;
end;
end;

rule "clean walk starts"
  clean.state = CL_SNAPSHOT & forall r : req_t do !clean.hazard[r] end
==>
begin
  clean.state := CL_WALK;
end;

-- A superblock evicted after the command but before the walk reached its
-- way is not seen by the walk, so the walk end waits for every eviction
-- still in progress.
procedure wait_for_evictions();
begin
  for i : far_wr_t do
    if far_wr[i].valid then
      clean.far_write[i] := true;
    endif;
  endfor;
  for e : entry_t do
    if entry[e].valid then
      if entry[e].kind = K_VICTIM then
        clean.victim[e] := true;
      endif;
    endif;
  endfor;
end;

-- One maintenance lookup per way. A way whose superblock is owned waits.
rule "clean walk step"
  clean.state = CL_WALK
  & (tag_error_seen()
     | !tags[clean.next_way].valid
     | (!owned(tags[clean.next_way].sb)
        & (!any_dirty(clean.next_way) | free_entries() > 0)))
==>
var
  w : way_t;
  e : entry_t;
begin
  w := clean.next_way;
  if tag_error_seen() then
    tag_error_outcome(false, 0);
  else
    if tags[w].valid then
      if any_dirty(w) then
        e := free_entry();
        init_entry(e, K_CLEAN, tags[w].sb, w);
        capture_dirty(e, w);
      elsif clean.invalidate then
        undefine tags[w];
        tags[w].valid := false;
        tags[w].fault := false;
        for s : sector_t do
          tidy_near(w, s);
        endfor;
      endif;
    endif;
    if w = NUM_WAYS - 1 then
      clean.state := CL_DRAIN;
      undefine clean.next_way;
      if CLEAN_WAITS_EVICTIONS then
        wait_for_evictions();
      endif;
    else
      clean.next_way := w + 1;
    endif;
  endif;
end;

rule "clean completes"
  clean.state = CL_DRAIN
  & forall e : entry_t do !(entry[e].valid & entry[e].kind = K_CLEAN) end
  & forall i : far_wr_t do !clean.far_write[i] end
  & forall e : entry_t do !clean.victim[e] end
==>
begin
  for b : sb_t do
    for s : sector_t do
      if !clean.any_value[b][s] & !clean.allowed[b][s][far[b][s]] then
        error "clean completed with a written sector missing from far memory";
      endif;
    endfor;
  endfor;
  undefine clean;
  clean.state := CL_DONE;
  for r : req_t do
    clean.hazard[r] := false;
  endfor;
  for i : far_wr_t do
    clean.far_write[i] := false;
  endfor;
  for e : entry_t do
    clean.victim[e] := false;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Tag error injection
-- -----------------------------------------------------------------------------

ruleset w : way_t do
rule "uncorrectable tag error"
  ENABLE_TAG_ERROR & !error_used & tags[w].valid & budget_left()
  & first_op_allowed(2*NUM_SBS+1)
==>
begin
  error_used := true;
  tags[w].fault := true;
end;
end;

-- -----------------------------------------------------------------------------
-- End of traffic
-- -----------------------------------------------------------------------------

rule "idle"
  quiet() & !budget_left()
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "one tag entry per superblock"
  forall w : way_t do forall x : way_t do
    (w != x & tags[w].valid & tags[x].valid) -> tags[w].sb != tags[x].sb
  end end;

invariant "one tracker owner per superblock"
  forall e : entry_t do forall f : entry_t do
    (e != f & entry[e].valid & entry[f].valid) -> entry[e].sb != entry[f].sb
  end end;

invariant "one tracker owner per way"
  forall e : entry_t do forall f : entry_t do
    (e != f & entry[e].valid & entry[f].valid
     & entry[e].kind != K_VICTIM & entry[f].kind != K_VICTIM)
    -> entry[e].way != entry[f].way
  end end;

invariant "one write in flight per sector"
  forall r : req_t do forall q : req_t do
    (r != q & live(r) & live(q))
    -> !(req[r].op = OP_WRITE & req[q].op = OP_WRITE & req[r].hazard & req[q].hazard
         & req[r].sb = req[q].sb & req[r].sector = req[q].sector)
  end end;

invariant "cache image matches the last writes when quiet"
  quiet() -> image_ok();

