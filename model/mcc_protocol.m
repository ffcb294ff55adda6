-- ============================================================================
-- mcc_protocol.m : line, burst and segment ordering protocol
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  SLOTS      : 3;    -- host slots
  WRITE_CAP  : 2;    -- three quarters of the slots, rounded down
  REQUESTS   : 3;    -- host requests in one run
  LINES      : 3;    -- lines 0 and 1 share burst 0, line 2 in burst 1
  BURSTS     : 2;
  PLACES     : 2;    -- line places per burst
  IDS        : 2;
  GROUP_MAX  : 2;
  EVICTIONS  : 0;
  RECOMPS    : 1;
  FLUSHES    : 1;

  -- Fixes found by the model. Setting one to 0 brings back its counterexample:
  -- the lock grant beside the result register, a lock paused by flush, and an
  -- unpark pulsed only at the push.
  GRANT_IN_ORDER : 1;
  LOCK_RUNS_ON   : 1;
  UNPARK_LEVEL   : 1;

type
  slot_t  : scalarset(SLOTS);
  line_t  : 0..LINES-1;
  burst_t : 0..BURSTS-1;
  place_t : 0..PLACES-1;
  id_t    : 0..IDS-1;
  seq_t   : 0..REQUESTS-1;
  count_t : 0..REQUESTS;
  ver_t   : 0..REQUESTS;
  qidx_t  : 0..SLOTS-1;
  qcnt_t  : 0..SLOTS;
  gidx_t  : 0..GROUP_MAX-1;
  gcnt_t  : 0..GROUP_MAX;
  choice_t: 0..2;    -- 0 in place, 1 move to a free place, 2 new chunk

  -- stored cell: 0 is zero, else 1 + line * (REQUESTS + 1) + version
  cell_t  : 0..LINES*(REQUESTS+1);

  op_t    : enum {HOST_READ, HOST_WRITE, HOST_PARTIAL};
  pipe_op_t : enum {OP_READ, OP_WRITE, OP_PREAD, OP_PWRITE, OP_LOCK};

  slot_state_t : enum {
    S_FREE,       -- not allocated
    S_LINE,       -- waiting in the line check
    S_READY,      -- resubmits its pipeline request
    S_PIPE,       -- request in the descriptor pipeline or an MSHR
    S_PARK,       -- growing write parked on an empty stack
    S_BWAIT,      -- read waiting in the burst check
    S_RDGO,       -- line read downstream
    S_GROUP,      -- write in a group
    S_RDONE       -- read data captured, waiting for R
  };

  place_r : record
    burst : burst_t;
    place : place_t;
  end;

  slot_r : record
    state   : slot_state_t;
    op      : op_t;
    pass2   : boolean;
    line    : line_t;
    id      : id_t;
    seq     : seq_t;
    version : ver_t;    -- write: new version, read: expected version
    old     : ver_t;    -- partial write: expected old version
    at      : place_r;  -- from the burst op
  end;

  item_r : record
    slot : slot_t;
    op   : pipe_op_t;
  end;

  bop_kind_t : enum {BOP_READ, BOP_WRITE, BOP_PARK, BOP_GRANT};

  bop_r : record
    kind : bop_kind_t;
    slot : slot_t;
    at   : place_r;
    live : array[place_t] of boolean;
  end;

  entry_kind_t : enum {E_READ, E_GROUP};

  entry_r : record
    kind    : entry_kind_t;
    slot    : slot_t;                      -- reader or group leader
    members : gcnt_t;
    member  : array[gidx_t] of slot_t;
    live    : array[place_t] of boolean;
    sealed  : boolean;
    taken   : boolean;
  end;

  queue_r : record
    count : qcnt_t;
    entry : array[qidx_t] of entry_r;
  end;

  mshr_state_t : enum {M_NONE, M_FILL, M_REPLAY, M_LOCK};

  mshr_r : record
    state : mshr_state_t;
    count : 0..SLOTS+1;
    item  : array[0..SLOTS] of item_r;
  end;

  writer_state_t : enum {BW_IDLE, BW_WRITE};
  rmw_kind_t     : enum {D_NONE, D_WRITE};

  rmw_msg_r : record
    kind  : rmw_kind_t;
    burst : burst_t;
    data  : array[place_t] of cell_t;
  end;

  host_state_t : enum {H_NONE, H_OUT, H_DONE, H_SENT};

  host_r : record
    state : host_state_t;
    id    : id_t;
    write : boolean;
  end;

  recomp_state_t : enum {RC_IDLE, RC_REQ, RC_LOCKED, RC_DONE};
  flush_state_t  : enum {F_IDLE, F_QUIESCE};

-- ============================================================================
-- State
-- ============================================================================

var
  slot      : array[slot_t] of slot_r;
  host      : array[seq_t] of host_r;
  issued    : count_t;
  last_ver  : array[line_t] of ver_t;        -- newest write in allocation order

  desc      : array[line_t] of place_r;
  present   : boolean;
  dirty     : boolean;
  mshr      : mshr_r;
  evict_left: 0..EVICTIONS;

  bop_out   : bop_r;                       -- result register of the pipeline
  bop_valid : boolean;

  queue     : array[burst_t] of queue_r;
  open_group: boolean;
  open_burst: burst_t;

  writer    : writer_state_t;
  writer_b  : burst_t;

  mem       : array[burst_t] of array[place_t] of cell_t;
  line_msg  : array[slot_t] of boolean;     -- TAG_LINE read in flight
  rmw_msg   : rmw_msg_r;                    -- TAG_RMW read or write in flight
  fill_msg  : boolean;                      -- TAG_DESC fill in flight

  stack     : 0..1;
  recomp    : recomp_state_t;
  recomp_left : 0..RECOMPS;
  lock_msg  : boolean;                      -- OP_RECOMP_LOCK on the background port
  done_msg  : boolean;                      -- OP_RECOMP_DONE on the background port
  flush     : flush_state_t;
  flush_left: 0..FLUSHES;

-- ============================================================================
-- Helpers
-- ============================================================================

function cell(l: line_t; v: ver_t): cell_t;
begin
  return 1 + l * (REQUESTS + 1) + v;
end;

function home(l: line_t): place_r;
var p: place_r;
begin
  if l = 2 then p.burst := 1; p.place := 0;
  else p.burst := 0; p.place := l;
  endif;
  return p;
end;

function spot(b: burst_t; p: place_t): place_r;
var r: place_r;
begin
  r.burst := b;
  r.place := p;
  return r;
end;

function same_place(a: place_r; b: place_r): boolean;
begin
  return a.burst = b.burst & a.place = b.place;
end;

function place_free(b: burst_t; p: place_t): boolean;
begin
  return forall l: line_t do !(desc[l].burst = b & desc[l].place = p) end;
end;

function pipe_op(s: slot_t): pipe_op_t;
begin
  switch slot[s].op
  case HOST_READ:  return OP_READ;
  case HOST_WRITE: return OP_WRITE;
  else
    if slot[s].pass2 then return OP_PWRITE; else return OP_PREAD; endif;
  endswitch;
end;

function is_write_op(o: pipe_op_t): boolean;
begin
  return o = OP_WRITE | o = OP_PWRITE;
end;

function writes(s: slot_t): boolean;
begin
  return slot[s].op != HOST_READ;
end;

function write_slots(): qcnt_t;
var n: qcnt_t;
begin
  n := 0;
  for s: slot_t do
    if slot[s].state != S_FREE & writes(s) then n := n + 1; endif;
  end;
  return n;
end;

-- a slot is on its line until the line is done
function on_line(s: slot_t): boolean;
begin
  return slot[s].state != S_FREE & slot[s].state != S_RDONE;
end;

function line_blocked(s: slot_t): boolean;
begin
  return exists o: slot_t do
    o != s & on_line(o) & slot[o].line = slot[s].line & slot[o].seq < slot[s].seq
    & (writes(o) | writes(s))
  end;
end;

function seg_busy(): boolean;
begin
  return exists s: slot_t do
    slot[s].state = S_BWAIT | slot[s].state = S_RDGO | slot[s].state = S_GROUP
  end;
end;

-- parked, behind a parked write on its line, or a read held by order behind those
function stuck(s: slot_t): boolean;
begin
  return slot[s].state = S_PARK
       | (slot[s].state = S_LINE
          & exists o: slot_t do slot[o].state = S_PARK & slot[o].line = slot[s].line end);
end;

function quiesced(): boolean;
begin
  return forall s: slot_t do
    slot[s].state = S_FREE | stuck(s)
    | (slot[s].state = S_RDONE
       & exists o: slot_t do
           stuck(o) & slot[o].op = HOST_READ & slot[o].id = slot[s].id
           & slot[o].seq < slot[s].seq
         end)
  end;
end;

function all_done(): boolean;
begin
  return issued = REQUESTS & recomp = RC_IDLE & flush = F_IDLE
       & forall k: seq_t do host[k].state = H_SENT end;
end;

-- ============================================================================
-- Burst check
-- ============================================================================

function taken_behind(b: burst_t; i: qidx_t): boolean;
begin
  if i = 0 | i >= queue[b].count then return false; endif;
  if queue[b].entry[i].kind != E_GROUP then return false; endif;
  return queue[b].entry[i].taken;
end;

procedure seal_open();
var n: qcnt_t;
begin
  if open_group then
    n := queue[open_burst].count;
    queue[open_burst].entry[n-1].sealed := true;
    open_group := false;
    undefine open_burst;
  endif;
end;

procedure queue_remove(b: burst_t; i: qidx_t);
var n: qcnt_t;
begin
  n := queue[b].count;
  for j: qidx_t do
    if j >= i & j + 1 < n then queue[b].entry[j] := queue[b].entry[j+1]; endif;
  end;
  undefine queue[b].entry[n-1];
  queue[b].count := n - 1;
end;

function read_entry(s: slot_t): qidx_t;
var b: burst_t;
begin
  b := slot[s].at.burst;
  for i: qidx_t do
    if i < queue[b].count then
      if queue[b].entry[i].kind = E_READ & queue[b].entry[i].slot = s then return i; endif;
    endif;
  end;
  error "read entry missing";
end;

function group_full(b: burst_t; e: entry_r): boolean;
begin
  return forall p: place_t do
    e.live[p] | exists m: gidx_t do
      m < e.members & slot[e.member[m]].at.place = p
    end
  end;
end;

-- Readers are granted at arrival, also behind a group. A group rewrites
-- every other live place of its burst with the data it already holds.
procedure grant_reads(b: burst_t);
var s: slot_t;
begin
  for i: qidx_t do
    if i < queue[b].count then
      if queue[b].entry[i].kind = E_READ then
        s := queue[b].entry[i].slot;
        if slot[s].state = S_BWAIT then
          line_msg[s] := true;
          slot[s].state := S_RDGO;
        endif;
      endif;
    endif;
  end;
end;

procedure accept_bop();
var bop: bop_r; s: slot_t; b: burst_t; n: qcnt_t; e: entry_r; m: gcnt_t;
begin
  bop := bop_out;
  undefine bop_out;
  bop_valid := false;

  if bop.kind = BOP_GRANT then
    if recomp != RC_REQ then error "lock grant without a lock request"; endif;
    recomp := RC_LOCKED;
    return;
  endif;

  s := bop.slot;
  if slot[s].state != S_PIPE then error "burst op for a slot not in the pipeline"; endif;

  switch bop.kind
  case BOP_PARK:
    if !writes(s) then error "park of a read"; endif;
    seal_open();
    slot[s].state := S_PARK;
    if UNPARK_LEVEL = 1 & stack > 0 then slot[s].state := S_READY; endif;

  case BOP_READ:
    if pipe_op(s) != OP_READ & pipe_op(s) != OP_PREAD then error "read op for a write pass"; endif;
    seal_open();
    b := bop.at.burst;
    slot[s].at := bop.at;
    n := queue[b].count;
    if n = SLOTS then error "burst queue overflow"; endif;
    undefine e;
    e.kind := E_READ;
    e.slot := s;
    e.members := 0;
    queue[b].entry[n] := e;
    queue[b].count := n + 1;
    slot[s].state := S_BWAIT;
    grant_reads(b);

  case BOP_WRITE:
    if !is_write_op(pipe_op(s)) then error "write op for a read pass"; endif;
    b := bop.at.burst;
    slot[s].at := bop.at;
    slot[s].state := S_GROUP;
    if open_group & open_burst = b then
      n := queue[b].count;
      m := queue[b].entry[n-1].members;
      queue[b].entry[n-1].member[m] := s;
      queue[b].entry[n-1].members := m + 1;
      queue[b].entry[n-1].live := bop.live;
    else
      seal_open();
      n := queue[b].count;
      if n = SLOTS then error "burst queue overflow"; endif;
      undefine e;
      e.kind := E_GROUP;
      e.slot := s;
      e.members := 1;
      e.member[0] := s;
      e.live := bop.live;
      e.sealed := false;
      e.taken := false;
      queue[b].entry[n] := e;
      queue[b].count := n + 1;
      open_group := true;
      open_burst := b;
    endif;
    n := queue[b].count;
    if group_full(b, queue[b].entry[n-1]) | queue[b].entry[n-1].members = GROUP_MAX then
      seal_open();
    endif;
  else
    error "unexpected burst op";
  endswitch;
end;

-- ============================================================================
-- Descriptor pipeline
-- ============================================================================

procedure push_bop(bop: bop_r);
begin
  if bop_valid then error "result register overrun"; endif;
  bop_out := bop;
  bop_valid := true;
end;

procedure mshr_append(it: item_r);
begin
  mshr.item[mshr.count] := it;
  mshr.count := mshr.count + 1;
end;

procedure unpark_all();
begin
  for s: slot_t do
    if slot[s].state = S_PARK then slot[s].state := S_READY; endif;
  end;
end;

procedure grant_lock();
var bop: bop_r;
begin
  mshr.state := M_LOCK;
  if GRANT_IN_ORDER = 1 then
    undefine bop;
    bop.kind := BOP_GRANT;
    push_bop(bop);
  else
    if recomp != RC_REQ then error "lock grant without a lock request"; endif;
    recomp := RC_LOCKED;
  endif;
end;

-- place or look up one request on a present descriptor
procedure place(it: item_r; choice: choice_t; target: place_r);
var bop: bop_r; l: line_t;
begin
  if it.op = OP_LOCK then
    grant_lock();
    return;
  endif;

  undefine bop;
  bop.slot := it.slot;
  l := slot[it.slot].line;
  if is_write_op(it.op) then
    if choice = 2 & stack = 0 then
      bop.kind := BOP_PARK;
    else
      if choice = 2 then stack := stack - 1; endif;
      desc[l] := target;
      dirty := true;
      bop.kind := BOP_WRITE;
      bop.at := target;
      for p: place_t do
        bop.live[p] := exists o: line_t do
          o != l & desc[o].burst = target.burst & desc[o].place = p
        end;
      end;
    endif;
  else
    bop.kind := BOP_READ;
    bop.at := desc[l];
  endif;
  push_bop(bop);
end;

-- a new lookup merges into an MSHR, misses, or is placed
procedure lookup(it: item_r; choice: choice_t; target: place_r);
begin
  if mshr.state != M_NONE then
    mshr_append(it);
  elsif !present then
    mshr.state := M_FILL;
    mshr_append(it);
    if fill_msg then error "second fill in flight"; endif;
    fill_msg := true;
  else
    place(it, choice, target);
  endif;
end;

-- placement choices that a rule may take for an item
function choice_ok(it: item_r; placed: boolean; choice: choice_t; target: place_r): boolean;
var l: line_t;
begin
  if !placed | !is_write_op(it.op) then
    return choice = 0 & target.burst = 0 & target.place = 0;
  endif;
  l := slot[it.slot].line;
  switch choice
  case 0: return same_place(target, desc[l]);
  case 1: return place_free(target.burst, target.place);
  else
    if stack = 0 then return target.burst = 0 & target.place = 0; endif;
    return place_free(target.burst, target.place);
  endswitch;
end;

function slot_item(s: slot_t): item_r;
var it: item_r;
begin
  it.slot := s;
  it.op := pipe_op(s);
  return it;
end;

function lock_item(): item_r;
var it: item_r;
begin
  undefine it;
  it.op := OP_LOCK;
  return it;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  for s: slot_t do
    undefine slot[s];
    slot[s].state := S_FREE;
  end;
  for k: seq_t do
    undefine host[k];
    host[k].state := H_NONE;
  end;
  issued := 0;
  for l: line_t do
    last_ver[l] := 0;
    desc[l] := home(l);
  end;
  present := false;
  dirty := false;
  undefine mshr;
  mshr.state := M_NONE;
  mshr.count := 0;
  evict_left := EVICTIONS;

  undefine bop_out;
  bop_valid := false;
  for b: burst_t do
    undefine queue[b];
    queue[b].count := 0;
  end;
  open_group := false;
  undefine open_burst;

  writer := BW_IDLE;
  undefine writer_b;
  for b: burst_t do
    for p: place_t do mem[b][p] := 0; end;
  end;
  for l: line_t do
    mem[desc[l].burst][desc[l].place] := cell(l, 0);
  end;
  for s: slot_t do line_msg[s] := false; end;
  undefine rmw_msg;
  rmw_msg.kind := D_NONE;
  fill_msg := false;

  stack := 0;
  recomp := RC_IDLE;
  recomp_left := RECOMPS;
  lock_msg := false;
  done_msg := false;
  flush := F_IDLE;
  flush_left := FLUSHES;
end;

-- ============================================================================
-- Host port and allocation
-- ============================================================================

-- IDs alternate, so requests 0 and 2 share one
ruleset s: slot_t; o: op_t; l: line_t do
  rule "host request"
    flush = F_IDLE & issued < REQUESTS & slot[s].state = S_FREE
    & (o = HOST_READ | write_slots() < WRITE_CAP)
    & (o != HOST_PARTIAL | l = 1)
  ==>
  var i: id_t;
  begin
    i := issued % IDS;
    slot[s].op := o;
    slot[s].pass2 := false;
    slot[s].line := l;
    slot[s].id := i;
    slot[s].seq := issued;
    undefine slot[s].at;
    if o = HOST_READ then
      slot[s].version := last_ver[l];
      undefine slot[s].old;
    else
      slot[s].old := last_ver[l];
      slot[s].version := last_ver[l] + 1;
      last_ver[l] := last_ver[l] + 1;
    endif;
    if o != HOST_PARTIAL then undefine slot[s].old; endif;
    host[issued].state := H_OUT;
    host[issued].id := i;
    host[issued].write := (o != HOST_READ);
    issued := issued + 1;
    slot[s].state := S_LINE;
  end;
end;

function response_due(k: seq_t): boolean;
begin
  return host[k].state = H_DONE
       & forall j: seq_t do
           j >= k | host[j].state = H_NONE | host[j].id != host[k].id
           | host[j].write != host[k].write | host[j].state = H_SENT
         end;
end;

procedure respond(k: seq_t);
begin
  for j: seq_t do
    if j > k & host[j].state = H_SENT & host[j].id = host[k].id
       & host[j].write = host[k].write then
      error "same-ID response out of request order";
    endif;
  end;
  host[k].state := H_SENT;
end;

-- B leaves as soon as it is due because no slot waits for it
procedure respond_writes();
begin
  for n: seq_t do
    for k: seq_t do
      if host[k].state = H_DONE & host[k].write & response_due(k) then respond(k); endif;
    end;
  end;
end;

-- the host takes R at once, and the slot is released when its line has gone
procedure respond_reads();
begin
  for n: seq_t do
    for k: seq_t do
      if host[k].state = H_DONE & !host[k].write & response_due(k) then
        respond(k);
        for s: slot_t do
          if slot[s].state = S_RDONE & slot[s].seq = k then
            undefine slot[s];
            slot[s].state := S_FREE;
          endif;
        end;
      endif;
    end;
  end;
end;

-- ============================================================================
-- Tracker pool
-- ============================================================================

ruleset s: slot_t do
  -- downstream returns the old line or the read line
  rule "line response"
    line_msg[s]
  ==>
  var data: cell_t; b: burst_t;
  begin
    line_msg[s] := false;
    if slot[s].state != S_RDGO then error "line response for a slot not reading"; endif;
    b := slot[s].at.burst;
    data := mem[b][slot[s].at.place];
    queue_remove(b, read_entry(s));
    grant_reads(b);
    if slot[s].op = HOST_READ then
      assert data = cell(slot[s].line, slot[s].version) "read returned stale data";
      host[slot[s].seq].state := H_DONE;
      slot[s].state := S_RDONE;
      respond_reads();
    elsif slot[s].op = HOST_PARTIAL & !slot[s].pass2 then
      assert data = cell(slot[s].line, slot[s].old) "partial write merged stale data";
      slot[s].pass2 := true;
      slot[s].state := S_READY;
    else
      error "line response for a write pass";
    endif;
  end;
end;

-- a read whose only older unfinished write of its line is parked takes the
-- line from that write's slot and never waits on the free stack
ruleset s: slot_t; p: slot_t do
  rule "read takes a parked line"
    slot[s].state = S_LINE & slot[s].op = HOST_READ
    & slot[p].state = S_PARK & slot[p].line = slot[s].line & slot[p].seq < slot[s].seq
    & forall o: slot_t do
        o = s | o = p | !(on_line(o) & slot[o].line = slot[s].line
                          & slot[o].seq < slot[s].seq & writes(o))
      end
  ==>
  begin
    assert slot[p].version = slot[s].version "read took a parked line of another version";
    host[slot[s].seq].state := H_DONE;
    slot[s].state := S_RDONE;
    respond_reads();
  end;
end;

-- The burst check takes a result in every state: each result belongs to a
-- slot with room for it, and a group lives with its first slot
rule "burst op accepted"
  bop_valid
==>
begin
  accept_bop();
end;

rule "group idle seal"
  open_group
==>
begin
  seal_open();
end;

-- ============================================================================
-- Descriptor pipeline and MSHR
-- ============================================================================

ruleset c: choice_t; tb: burst_t; tp: place_t do
  rule "replay"
    mshr.state = M_REPLAY & mshr.count > 0 & !bop_valid
    & choice_ok(mshr.item[0], true, c, spot(tb, tp))
  ==>
  var it: item_r;
  begin
    it := mshr.item[0];
    for i: 0..SLOTS do
      if i < mshr.count - 1 then mshr.item[i] := mshr.item[i+1]; endif;
    end;
    undefine mshr.item[mshr.count-1];
    mshr.count := mshr.count - 1;
    place(it, c, spot(tb, tp));
    if mshr.state = M_REPLAY & mshr.count = 0 then mshr.state := M_NONE; endif;
  end;
end;

ruleset s: slot_t; c: choice_t; tb: burst_t; tp: place_t do
  rule "lookup"
    (slot[s].state = S_READY | (slot[s].state = S_LINE & !line_blocked(s)))
    & !bop_valid & !(mshr.state = M_REPLAY & mshr.count > 0)
    & choice_ok(slot_item(s), mshr.state = M_NONE & present, c, spot(tb, tp))
  ==>
  begin
    slot[s].state := S_PIPE;
    lookup(slot_item(s), c, spot(tb, tp));
  end;
end;

rule "lock lookup"
  lock_msg & (!bop_valid | GRANT_IN_ORDER = 0) & !(mshr.state = M_REPLAY & mshr.count > 0)
==>
begin
  lock_msg := false;
  lookup(lock_item(), 0, spot(0, 0));
end;

rule "unlock"
  done_msg
==>
begin
  done_msg := false;
  if mshr.state != M_LOCK then error "unlock of a segment not locked"; endif;
  if recomp != RC_DONE then error "unlock without recompaction"; endif;
  for l: line_t do desc[l] := home(l); end;
  dirty := true;
  if mshr.count = 0 then mshr.state := M_NONE; else mshr.state := M_REPLAY; endif;
  recomp := RC_IDLE;
  unpark_all();
end;

rule "descriptor fill returns"
  fill_msg
==>
begin
  fill_msg := false;
  if mshr.state != M_FILL then error "fill without a missing MSHR"; endif;
  present := true;
  dirty := false;
  mshr.state := M_REPLAY;
end;

rule "evict"
  present & mshr.state = M_NONE & evict_left > 0
==>
begin
  present := false;
  dirty := false;
  evict_left := evict_left - 1;
end;

-- ============================================================================
-- Burst writer
-- ============================================================================

ruleset b: burst_t do
  rule "group to burst writer"
    writer = BW_IDLE & queue[b].count > 0 & queue[b].entry[0].kind = E_GROUP
    & queue[b].entry[0].sealed & !queue[b].entry[0].taken
  ==>
  var e: entry_r; member_at: array[place_t] of boolean;
  begin
    queue[b].entry[0].taken := true;
    e := queue[b].entry[0];
    writer_b := b;
    rmw_msg.burst := b;
    for p: place_t do
      rmw_msg.data[p] := 0;
      member_at[p] := false;
    end;
    for m: gidx_t do
      if m < e.members then
        member_at[slot[e.member[m]].at.place] := true;
        rmw_msg.data[slot[e.member[m]].at.place] :=
          cell(slot[e.member[m]].line, slot[e.member[m]].version);
      endif;
    end;

    -- live places outside the members come from the old burst, read under ownership
    for p: place_t do
      queue[b].entry[0].live[p] := e.live[p] & !member_at[p];
      if queue[b].entry[0].live[p] then rmw_msg.data[p] := mem[b][p]; endif;
    end;
    writer := BW_WRITE;
    rmw_msg.kind := D_WRITE;
  end;
end;

rule "burst writer write returns"
  rmw_msg.kind = D_WRITE
==>
var e: entry_r; s: slot_t;
begin
  if writer != BW_WRITE then error "B response while not writing"; endif;
  mem[writer_b] := rmw_msg.data;
  e := queue[writer_b].entry[0];
  for m: gidx_t do
    if m < e.members then
      s := e.member[m];
      if slot[s].state != S_GROUP then error "done for a slot not in a group"; endif;
      host[slot[s].seq].state := H_DONE;
      undefine slot[s];
      slot[s].state := S_FREE;
    endif;
  end;
  queue_remove(writer_b, 0);
  grant_reads(writer_b);
  respond_writes();
  undefine rmw_msg;
  rmw_msg.kind := D_NONE;
  writer := BW_IDLE;
  undefine writer_b;
end;

-- ============================================================================
-- Recompaction, deallocate and flush
-- ============================================================================

rule "recompaction locks"
  recomp = RC_IDLE & recomp_left > 0 & flush = F_IDLE
==>
begin
  recomp_left := recomp_left - 1;
  recomp := RC_REQ;
  lock_msg := true;
end;

-- reads and rewrites both bursts in line order while the segment is locked
rule "recompaction repacks"
  recomp = RC_LOCKED & !seg_busy() & (LOCK_RUNS_ON = 1 | flush = F_IDLE)
==>
var image: array[burst_t] of array[place_t] of cell_t; target: place_r;
begin
  if writer != BW_IDLE then error "recompaction beside a burst writer"; endif;
  for s: slot_t do
    if line_msg[s] then error "recompaction beside a line read"; endif;
  end;
  for b: burst_t do
    for p: place_t do image[b][p] := 0; end;
  end;
  for l: line_t do
    target := home(l);
    image[target.burst][target.place] := mem[desc[l].burst][desc[l].place];
  end;
  mem := image;
  recomp := RC_DONE;
  done_msg := true;
end;

rule "deallocate frees a chunk"
  stack = 0 & flush = F_IDLE & exists s: slot_t do slot[s].state = S_PARK end
==>
begin
  stack := 1;
  unpark_all();
end;

rule "flush starts"
  flush = F_IDLE & flush_left > 0
==>
begin
  flush_left := flush_left - 1;
  flush := F_QUIESCE;
end;

rule "flush quiesced and written back"
  flush = F_QUIESCE & quiesced()
==>
begin
  dirty := false;
  flush := F_IDLE;
end;

rule "finished"
  all_done()
==>
begin
end;

-- ============================================================================
-- Properties
-- ============================================================================

-- Burst-check entries of one slot, as reader or group leader
function entries_of(s: slot_t): 0..BURSTS*SLOTS;
var n: 0..BURSTS*SLOTS;
begin
  n := 0;
  for b: burst_t do
    for i: qidx_t do
      if i < queue[b].count then
        if queue[b].entry[i].slot = s then n := n + 1; endif;
      endif;
    end;
  end;
  return n;
end;

invariant "a burst write leaves the place of every line read in flight"
  forall s: slot_t do
    !(line_msg[s] & rmw_msg.kind = D_WRITE & rmw_msg.burst = slot[s].at.burst)
    | rmw_msg.data[slot[s].at.place] = mem[slot[s].at.burst][slot[s].at.place]
  end;

invariant "a group is written only at the head of its burst queue"
  forall b: burst_t do
    forall i: qidx_t do
      !taken_behind(b, i)
    end
  end;

invariant "write cap"
  write_slots() <= WRITE_CAP;

invariant "a slot holds at most one burst-check entry"
  forall s: slot_t do
    entries_of(s) <= 1
  end;

invariant "written line never on two places"
  forall l: line_t do forall o: line_t do
    l = o | !same_place(desc[l], desc[o])
  end end;

