-- ============================================================================
-- mcc_desc_pipe.m : descriptor pipeline, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  SEGS       : 3;
  WAYS       : 2;
  LINES      : 2;    -- lines per segment
  GRANULES   : 4;    -- granules per burst, one burst per chunk
  CHUNK_SLOTS: 2;    -- chunk pointers per descriptor
  CHUNK_IDS  : 3;    -- chunks 1 to 3, 0 means none
  WB_ENTRIES : 2;
  REQUESTS   : 3;
  MSHR_ITEMS : REQUESTS;
  HOLDS      : REQUESTS;

  -- Fixes found by the model. Setting one to 0 brings back its counterexample:
  -- a victim taken from the update stage, and a lookup hit trusted after its
  -- way was taken.
  SPARE_UPDATE_WAY : 1;
  RECHECK_HIT      : 1;

  -- A demand fill answers the read at the head of its list in its own cycle
  FILL_ANSWERS_READ : 1;

type
  seg_t   : 0..SEGS-1;
  way_t   : 0..WAYS-1;
  line_t  : 0..LINES-1;
  size_t  : 0..GRANULES;
  gran_t  : 0..CHUNK_SLOTS*GRANULES-1;
  tail_t  : 0..CHUNK_SLOTS*GRANULES;
  cslot_t : 0..CHUNK_SLOTS-1;
  chunk_t : 0..CHUNK_IDS;
  cid_t   : 1..CHUNK_IDS;
  wb_t    : 0..WB_ENTRIES-1;
  seq_t   : 0..REQUESTS-1;
  count_t : 0..REQUESTS;
  item_t  : 0..MSHR_ITEMS-1;
  icnt_t  : 0..MSHR_ITEMS;
  depth_t : 0..CHUNK_IDS;
  hold_t  : 0..HOLDS-1;
  hcnt_t  : 0..HOLDS;

  desc_r : record
    size  : array[line_t] of size_t;
    off   : array[line_t] of gran_t;
    chunk : array[cslot_t] of chunk_t;
    tail  : tail_t;
  end;

  req_r : record
    valid : boolean;
    seg   : seg_t;
    line  : line_t;
    write : boolean;
    size  : size_t;     -- new size of a write
    seq   : seq_t;
    replay: boolean;    -- taken from the MSHR, never merged again
  end;

  -- lookup result registered for the compare stage
  look_r : record
    req  : req_r;
    promote : boolean;  -- a held miss starting its fill
    hit  : boolean;
    way  : way_t;
    data : desc_r;
  end;

  upd_r : record
    req    : req_r;
    park   : boolean;
    data   : desc_r;
    free   : array[cslot_t] of chunk_t;   -- chunks released by this update
  end;

  way_r : record
    tag   : seg_t;
    valid : boolean;
    dirty : boolean;
    lock  : boolean;    -- reserved for a fill
    data  : desc_r;     -- data RAM
  end;

  wb_r : record
    valid : boolean;
    seg   : seg_t;
    data  : desc_r;
    age   : 0..1;       -- 0 is the older entry
  end;

  mshr_state_t : enum {M_NONE, M_FILL, M_READY, M_REPLAY};

  mshr_r : record
    state : mshr_state_t;
    seg   : seg_t;
    way   : way_t;
    count : icnt_t;
    item  : array[item_t] of req_r;
  end;

  -- a miss that found no MSHR, victim or write-back entry, with the later
  -- requests of its segment
  held_r : record
    seg   : seg_t;
    count : icnt_t;
    item  : array[item_t] of req_r;
  end;

  back_r : record
    valid : boolean;
    seg   : seg_t;
    data  : desc_r;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  input   : req_r;                        -- tracker pool request, held until taken
  issued  : count_t;
  done    : count_t;
  look    : look_r;                       -- compare stage register
  upd     : upd_r;                        -- update stage register
  cache   : array[way_t] of way_r;
  wbuf    : array[wb_t] of wb_r;
  mshr    : mshr_r;
  held    : array[hold_t] of held_r;     -- oldest first
  nheld   : hcnt_t;
  fill    : desc_r;                       -- fill data returned, not yet written
  back    : back_r;                       -- write-back queue, one entry
  dram    : array[seg_t] of desc_r;
  stack   : array[0..CHUNK_IDS-1] of chunk_t;
  depth   : depth_t;

  newest  : array[seg_t] of desc_r;       -- every update in pipeline order
  last_seq: array[seg_t] of 0..REQUESTS;  -- newest result per segment, REQUESTS for none

-- ============================================================================
-- Placement
-- ============================================================================

function zero_desc(): desc_r;
var d: desc_r;
begin
  for l: line_t do d.size[l] := 0; d.off[l] := 0; end;
  for c: cslot_t do d.chunk[c] := 0; end;
  d.tail := 0;
  return d;
end;

function used_by_other(d: desc_r; l: line_t; g: gran_t): boolean;
begin
  return exists o: line_t do
    o != l & d.size[o] > 0 & d.off[o] <= g & g < d.off[o] + d.size[o]
  end;
end;

-- granules [first, first + size) stay in one burst and hold no other line
function room(d: desc_r; l: line_t; first: tail_t; size: size_t): boolean;
begin
  if (first % GRANULES) + size > GRANULES then return false; endif;
  return forall g: gran_t do
    g < first | g >= first + size | !used_by_other(d, l, g)
  end;
end;

-- ============================================================================
-- Helpers
-- ============================================================================

function wb_find(s: seg_t): boolean;
begin
  return exists e: wb_t do wbuf[e].valid & wbuf[e].seg = s end;
end;

function wb_data(s: seg_t): desc_r;
begin
  for e: wb_t do
    if wbuf[e].valid & wbuf[e].seg = s then return wbuf[e].data; endif;
  end;
  error "write buffer entry missing";
end;

function way_of(s: seg_t): way_t;
begin
  for w: way_t do
    if cache[w].valid & cache[w].tag = s then return w; endif;
  end;
  error "write buffer segment not cached";
end;

function victim_ok(w: way_t): boolean;
begin
  if cache[w].lock then return false; endif;
  if !cache[w].valid then return true; endif;
  if wb_find(cache[w].tag) then return false; endif;
  if SPARE_UPDATE_WAY = 1 & upd.req.valid & upd.req.write & upd.req.seg = cache[w].tag then
    return false;
  endif;
  return true;
end;

-- a fill can start for segment s: the MSHR is free, a victim is found and the
-- write-back queue can take it
function fill_ready(s: seg_t; pref: way_t; var victim: way_t): boolean;
var found: boolean;
begin
  found := false;
  if victim_ok(pref) then
    victim := pref;
    found := true;
  endif;
  for w: way_t do
    if !found & victim_ok(w) then victim := w; found := true; endif;
  end;
  if mshr.state != M_NONE | !found | (back.valid & back.seg = s) then return false; endif;
  if cache[victim].valid & cache[victim].dirty & back.valid then return false; endif;
  return true;
end;

function victims(): 0..WAYS;
var n: 0..WAYS;
begin
  n := 0;
  for w: way_t do
    if victim_ok(w) then n := n + 1; endif;
  end;
  return n;
end;

function held_find(s: seg_t): boolean;
begin
  return exists h: hold_t do h < nheld & held[h].seg = s end;
end;

procedure check_chunks();
var owners: 0..SEGS+CHUNK_IDS;
begin
  for c: cid_t do
    owners := 0;
    for s: seg_t do
      for k: cslot_t do
        if newest[s].chunk[k] = c then owners := owners + 1; endif;
      end;
    end;
    for i: 0..CHUNK_IDS-1 do
      if i < depth & stack[i] = c then owners := owners + 1; endif;
    end;
    if owners > 1 then error "chunk handed out twice"; endif;
  end;
end;

procedure push_free(c: chunk_t);
begin
  if c != 0 then
    if depth = CHUNK_IDS then error "free stack overflow"; endif;
    stack[depth] := c;
    depth := depth + 1;
  endif;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

procedure clock(pref: way_t);
var
  next_look : look_r;
  next_upd  : upd_r;
  port_busy : boolean;    -- data RAM written this cycle
  hx        : hcnt_t;
  src       : desc_r;
  d         : desc_r;
  r         : req_r;
  hit       : boolean;
  free_e    : boolean;
  victim    : way_t;
  found     : boolean;
  first     : tail_t;
  slot      : 0..CHUNK_SLOTS;
  popped    : chunk_t;
  fwd       : boolean;
  before    : array[way_t] of way_r;   -- tags and data as the lookup reads them
begin
  before := cache;
  undefine next_look;
  next_look.req.valid := false;
  undefine next_upd;
  next_upd.req.valid := false;
  port_busy := false;
  popped := 0;

  -- compare and place
  if look.req.valid then
    r := look.req;
    hit := look.hit;
    if RECHECK_HIT = 1 & hit then
      hit := cache[look.way].valid & !cache[look.way].lock & cache[look.way].tag = r.seg;
    endif;

    fwd := upd.req.valid & upd.req.write & !upd.park & upd.req.seg = r.seg;
    if look.promote then
      -- the oldest held miss starts its fill, taking its queued requests along
      if !fill_ready(r.seg, pref, victim) then
        error "held miss started without an MSHR or a victim";
      endif;
      if held[0].seg != r.seg then error "held misses started out of order"; endif;
      if cache[victim].valid & cache[victim].dirty then
        back.valid := true;
        back.seg := cache[victim].tag;
        back.data := cache[victim].data;
      endif;
      cache[victim].tag := r.seg;
      cache[victim].valid := false;
      cache[victim].dirty := false;
      cache[victim].lock := true;
      undefine cache[victim].data;
      mshr.state := M_FILL;
      mshr.seg := r.seg;
      mshr.way := victim;
      mshr.count := held[0].count;
      mshr.item := held[0].item;
      for h: hold_t do
        if h + 1 < nheld then held[h] := held[h+1]; endif;
      end;
      undefine held[nheld-1];
      nheld := nheld - 1;
    elsif mshr.state != M_NONE & mshr.seg = r.seg & !r.replay then
      -- merge and replay in order
      mshr.item[mshr.count] := r;
      mshr.count := mshr.count + 1;
    elsif !r.replay & held_find(r.seg) then
      -- queue behind the held miss of the segment
      for h: hold_t do
        if h < nheld & held[h].seg = r.seg then
          held[h].item[held[h].count] := r;
          held[h].count := held[h].count + 1;
        endif;
      end;
    elsif !hit & !wb_find(r.seg) & !fwd then
      -- miss: needs the MSHR, a victim and no write-back of this segment in
      -- flight, and goes behind any miss already held
      if nheld > 0 | !fill_ready(r.seg, pref, victim) then
        -- step aside so that later hits pass
        hx := nheld;
        undefine held[hx];
        held[hx].seg := r.seg;
        held[hx].count := 1;
        held[hx].item[0] := r;
        nheld := nheld + 1;
      else
        if cache[victim].valid & cache[victim].dirty then
          back.valid := true;
          back.seg := cache[victim].tag;
          back.data := cache[victim].data;
        endif;
        cache[victim].tag := r.seg;
        cache[victim].valid := false;
        cache[victim].dirty := false;
        cache[victim].lock := true;
        undefine cache[victim].data;
        mshr.state := M_FILL;
        mshr.seg := r.seg;
        mshr.way := victim;
        mshr.count := 1;
        mshr.item[0] := r;
      endif;
    else
      -- forward from the update stage, then the write buffer, then the RAM
      if fwd then
        src := upd.data;
      elsif wb_find(r.seg) then
        src := wb_data(r.seg);
      else
        src := look.data;
      endif;
      if src != newest[r.seg] then error "lookup saw a stale descriptor"; endif;

      next_upd.req := r;
      next_upd.park := false;
      for k: cslot_t do next_upd.free[k] := 0; end;
      d := src;
      if r.write then
        if r.size = 0 then
          d.size[r.line] := 0;
          d.off[r.line] := 0;
          if forall l: line_t do d.size[l] = 0 end then
            for k: cslot_t do next_upd.free[k] := d.chunk[k]; end;
            d := zero_desc();
          endif;
        elsif d.size[r.line] > 0 & r.size <= d.size[r.line] then
          d.size[r.line] := r.size;
        elsif d.size[r.line] > 0 & room(d, r.line, d.off[r.line], r.size) then
          d.size[r.line] := r.size;
          if d.off[r.line] + r.size > d.tail then d.tail := d.off[r.line] + r.size; endif;
        else
          -- to the tail, rounded up to the next burst if the line would cross one
          first := d.tail;
          if (first % GRANULES) + r.size > GRANULES then
            first := (first / GRANULES + 1) * GRANULES;
          endif;
          if first + r.size > CHUNK_SLOTS * GRANULES then
            next_upd.park := true;
          else
            slot := first / GRANULES;
            if d.chunk[slot] = 0 then
              if depth = 0 then
                next_upd.park := true;
              else
                -- new chunk from the top of the stack in this cycle
                popped := stack[depth-1];
                depth := depth - 1;
                undefine stack[depth];
                d.chunk[slot] := popped;
              endif;
            endif;
            if !next_upd.park then
              d.size[r.line] := r.size;
              d.off[r.line] := first;
              d.tail := first + r.size;
            endif;
          endif;
        endif;
        if !next_upd.park then newest[r.seg] := d; endif;
      endif;
      next_upd.data := d;
    endif;
  endif;

  -- update stage: write buffer, dirty bit, freed chunks, result
  if upd.req.valid then
    if upd.req.write & !upd.park then
      free_e := false;
      for e: wb_t do
        if wbuf[e].valid & wbuf[e].seg = upd.req.seg then
          wbuf[e].data := upd.data;
          free_e := true;
        endif;
      end;
      if !free_e then
        -- a full buffer drains its older entry into the data RAM
        if wbuf[0].valid & wbuf[1].valid then
          for e: wb_t do
            if wbuf[e].age = 0 then
              cache[way_of(wbuf[e].seg)].data := wbuf[e].data;
              undefine wbuf[e];
              wbuf[e].valid := false;
              port_busy := true;
            endif;
          end;
        endif;
        for e: wb_t do
          if wbuf[e].valid then wbuf[e].age := 0; endif;
        end;
        for e: wb_t do
          if !free_e & !wbuf[e].valid then
            wbuf[e].valid := true;
            wbuf[e].seg := upd.req.seg;
            wbuf[e].data := upd.data;
            wbuf[e].age := 1;
            free_e := true;
          endif;
        end;
      endif;
      cache[way_of(upd.req.seg)].dirty := true;
      for k: cslot_t do push_free(upd.free[k]); end;
    endif;
    if !upd.park then
      if last_seq[upd.req.seg] != REQUESTS & last_seq[upd.req.seg] > upd.req.seq then
        error "results of one segment out of order";
      endif;
      last_seq[upd.req.seg] := upd.req.seq;
    endif;
    done := done + 1;
  endif;

  -- lookup: a fill goes ahead of replays, replays ahead of held misses, and
  -- held misses ahead of new requests. The fill answers a read at the head of
  -- its list in its own cycle, with the filled way and data.
  if mshr.state = M_READY & !port_busy then
    cache[mshr.way].data := fill;
    cache[mshr.way].valid := true;
    cache[mshr.way].lock := false;
    mshr.state := M_REPLAY;
    if FILL_ANSWERS_READ = 1 & mshr.count > 0 & !mshr.item[0].write then
      r := mshr.item[0];
      r.replay := true;
      for i: item_t do
        if i + 1 < mshr.count then mshr.item[i] := mshr.item[i+1]; endif;
      end;
      undefine mshr.item[mshr.count-1];
      mshr.count := mshr.count - 1;
      next_look.req := r;
      next_look.promote := false;
      next_look.hit := true;
      next_look.way := mshr.way;
      next_look.data := fill;
      if mshr.count = 0 then
        undefine mshr;
        mshr.state := M_NONE;
        mshr.count := 0;
      endif;
    endif;
    undefine fill;
  elsif !port_busy then
    found := false;
    if mshr.state = M_REPLAY then
      if mshr.count > 0 then
        r := mshr.item[0];
        r.replay := true;
        for i: item_t do
          if i + 1 < mshr.count then mshr.item[i] := mshr.item[i+1]; endif;
        end;
        undefine mshr.item[mshr.count-1];
        mshr.count := mshr.count - 1;
        found := true;
      endif;
      if mshr.count = 0 then
        undefine mshr;
        mshr.state := M_NONE;
        mshr.count := 0;
      endif;
    endif;
    next_look.promote := false;
    -- as in the RTL, the request that was just compared may still take a way
    if !found & nheld > 0 & fill_ready(held[0].seg, pref, victim)
       & (!look.req.valid | victims() >= 2) then
      undefine r;
      r.valid := true;
      r.seg := held[0].seg;
      r.line := 0;
      r.write := false;
      r.size := 0;
      r.seq := 0;
      r.replay := false;
      next_look.promote := true;
      found := true;
    endif;
    if !found & input.valid then
      r := input;
      undefine input;
      input.valid := false;
      found := true;
    endif;
    if found then
      next_look.req := r;
      next_look.hit := false;
      for w: way_t do
        if before[w].valid & before[w].tag = r.seg then
          next_look.hit := true;
          next_look.way := w;
          next_look.data := before[w].data;
        endif;
      end;
    endif;
  endif;

  look := next_look;
  upd := next_upd;
  check_chunks();
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  undefine input;
  input.valid := false;
  issued := 0;
  done := 0;
  undefine look;
  look.req.valid := false;
  undefine upd;
  upd.req.valid := false;
  for w: way_t do
    undefine cache[w];
    cache[w].valid := false;
    cache[w].dirty := false;
    cache[w].lock := false;
  end;
  for e: wb_t do
    undefine wbuf[e];
    wbuf[e].valid := false;
  end;
  undefine mshr;
  mshr.state := M_NONE;
  mshr.count := 0;
  undefine held;
  nheld := 0;
  undefine fill;
  undefine back;
  back.valid := false;
  for s: seg_t do
    dram[s] := zero_desc();
    newest[s] := zero_desc();
    last_seq[s] := REQUESTS;
  end;
  for i: 0..CHUNK_IDS-1 do stack[i] := i + 1; end;
  depth := CHUNK_IDS;
end;

-- ============================================================================
-- Environment
-- ============================================================================

ruleset s: seg_t; l: line_t; w: boolean; z: size_t do
  rule "tracker pool request"
    !input.valid & issued < REQUESTS & (w | z = 0)
  ==>
  begin
    input.valid := true;
    input.seg := s;
    input.line := l;
    input.write := w;
    input.size := z;
    input.seq := issued;
    input.replay := false;
    issued := issued + 1;
  end;
end;

ruleset pref: way_t do
  rule "clock"
    input.valid | look.req.valid | upd.req.valid | mshr.state = M_READY
    | mshr.state = M_REPLAY | nheld > 0
  ==>
  begin
    clock(pref);
  end;
end;

-- the fill reads the descriptor once no write-back of it is queued
rule "descriptor fill returns"
  mshr.state = M_FILL & !(back.valid & back.seg = mshr.seg)
==>
begin
  fill := dram[mshr.seg];
  mshr.state := M_READY;
end;

rule "write-back completes"
  back.valid
==>
begin
  dram[back.seg] := back.data;
  undefine back;
  back.valid := false;
end;

rule "finished"
  issued = REQUESTS & done = REQUESTS & !back.valid & mshr.state = M_NONE & nheld = 0
==>
begin
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no chunk lost when idle"
  !(issued = REQUESTS & done = REQUESTS)
  | forall c: cid_t do
      (exists s: seg_t do exists k: cslot_t do newest[s].chunk[k] = c end end)
      | (exists i: 0..CHUNK_IDS-1 do i < depth & stack[i] = c end)
    end;

invariant "cached descriptor is the newest when idle"
  !(issued = REQUESTS & done = REQUESTS & !upd.req.valid)
  | forall w: way_t do
      !cache[w].valid | wb_find(cache[w].tag) | cache[w].data = newest[cache[w].tag]
    end;

invariant "memory copy is the newest when idle"
  !(issued = REQUESTS & done = REQUESTS & !back.valid)
  | forall s: seg_t do
      (exists w: way_t do (cache[w].valid | cache[w].lock) & cache[w].tag = s end)
      | dram[s] = newest[s]
    end;

