const
  GRANULES: 2;
  TAGS: 3;
  CHAIN_MAX: 1;
  ENTRIES: 2;
  LINES: 2;
  CLAIM: 4;
  MAX_OPS: 4;

  -- which pipeline runs
  TAG_PIPE: true;
  WRITE_PIPE: false;

  -- interlocks
  FIX_SET_REPLAY: true;
  FIX_WRITE_BYPASS: true;
  FIX_WB_STALL: true;
  FIX_LINE_STALL: true;

type
  gid: 0..GRANULES-1;
  tid: 0..TAGS-1;
  eid: 0..ENTRIES-1;
  lid: 0..LINES-1;
  budget_t: 0..MAX_OPS;
  version_t: 0..MAX_OPS;

  top_e: enum { TopLookup, TopDrop };

  match_t: record
    valid: boolean;
    granule: gid;
    next_valid: boolean;
    next: tid;
  end;

  tslot_t: record
    valid: boolean;
    op: top_e;
    granule: gid;
    addr: tid;
    hop: boolean;
    row: match_t;
    home: match_t;
  end;

  mwrite_t: record
    valid: boolean;
    addr: tid;
    data: match_t;
    last: boolean;
    granule: gid;
    op: top_e;
    result: tid;
  end;

  wslot_t: record
    valid: boolean;
    granule: gid;
    line: lid;
    full: boolean;
    version: version_t;
    prev: version_t;
    hit: boolean;
    entry: eid;
    dirty: boolean;
  end;

  gbent_t: record
    valid: boolean;
    granule: gid;
    dirty: boolean;
    claim: boolean;
    unsaved: boolean;
    line_valid: array [lid] of boolean;
  end;

var
  -- tag pipeline state
  match: array [tid] of match_t;
  reserved: array [tid] of boolean;
  rd1: tslot_t;
  rd2: tslot_t;
  hopq: tslot_t;
  mwq: array [0..1] of mwrite_t;
  set_writing: boolean;
  holder: array [gid] of tid;
  tag_ops: budget_t;

  -- write pipeline state
  gb: array [eid] of gbent_t;
  ram: array [eid] of array [lid] of version_t;
  w1: wslot_t;
  w2: wslot_t;
  w3: wslot_t;
  w4: wslot_t;
  w5: wslot_t;
  w6: wslot_t;
  issued: array [gid] of array [lid] of version_t;
  landed: array [gid] of array [lid] of version_t;
  saved: array [gid] of array [lid] of version_t;
  claimed: 0..CLAIM*(ENTRIES+MAX_OPS);
  write_ops: budget_t;

-- tag pipeline

function free_chain_entry(): boolean;
begin
  return exists t: tid do t != 0 & !match[t].valid & !reserved[t] endexists;
end;

function pick_free(): tid;
begin
  for t: tid do
    if t != 0 & !match[t].valid & !reserved[t] then
      return t;
    endif;
  endfor;
  error "no free tag entry";
end;

function mwq_empty(): boolean;
begin
  return !mwq[0].valid;
end;

procedure push_write(addr: tid; data: match_t; last: boolean; g: gid; op: top_e; result: tid);
begin
  if !mwq[0].valid then
    mwq[0].valid := true;
    mwq[0].addr := addr;
    mwq[0].data := data;
    mwq[0].last := last;
    mwq[0].granule := g;
    mwq[0].op := op;
    mwq[0].result := result;
  else
    assert !mwq[1].valid "match write queue overflow";
    mwq[1].valid := true;
    mwq[1].addr := addr;
    mwq[1].data := data;
    mwq[1].last := last;
    mwq[1].granule := g;
    mwq[1].op := op;
    mwq[1].result := result;
  endif;
end;

procedure clear_tslot(var s: tslot_t);
begin
  undefine s;
  s.valid := false;
end;

procedure compare(s: tslot_t);
var d: match_t;
    k: tid;
begin
  if s.row.valid & s.row.granule = s.granule then
    if s.op = TopLookup then
      if !isundefined(holder[s.granule]) then
        assert holder[s.granule] = s.addr "lookup hit a second tag of its granule";
      endif;
    else
      -- a drop unlinks a chain member from the home entry before invalidating it
      if s.hop then
        d := s.home;
        d.next_valid := false;
        undefine d.next;
        push_write(0, d, false, s.granule, TopDrop, s.addr);
      endif;
      d := s.row;
      d.valid := false;
      undefine d.granule;
      push_write(s.addr, d, true, s.granule, TopDrop, s.addr);
      set_writing := true;
    endif;
  elsif !s.hop & s.row.next_valid then
    -- chain hop re-enters the RAM stage ahead of new operations
    assert !hopq.valid "chain hop lost";
    hopq := s;
    hopq.hop := true;
    hopq.addr := s.row.next;
    hopq.home := s.row;
    undefine hopq.row;
  elsif s.op = TopLookup then
    if !s.hop & !s.row.valid then
      d := s.row;
      d.valid := true;
      d.granule := s.granule;
      push_write(0, d, true, s.granule, TopLookup, 0);
      set_writing := true;
    elsif !s.hop & free_chain_entry() & CHAIN_MAX > 0 then
      k := pick_free();
      reserved[k] := true;
      d.valid := true;
      d.granule := s.granule;
      d.next_valid := false;
      undefine d.next;
      push_write(k, d, false, s.granule, TopLookup, k);
      d := s.row;
      d.next_valid := true;
      d.next := k;
      push_write(0, d, true, s.granule, TopLookup, k);
      set_writing := true;
    endif;
  endif;
end;

-- write pipeline

function gb_hit(g: gid): boolean;
begin
  return exists e: eid do gb[e].valid & gb[e].granule = g endexists;
end;

function gb_of(g: gid): eid;
begin
  for e: eid do
    if gb[e].valid & gb[e].granule = g then
      return e;
    endif;
  endfor;
  error "no entry";
end;

function in_flight(e: eid): boolean;
begin
  return (w2.valid & w2.hit & w2.entry = e)
       | (w3.valid & w3.entry = e)
       | (w4.valid & w4.entry = e)
       | (w5.valid & w5.entry = e)
       | (w6.valid & w6.entry = e);
end;

function victim_ok(e: eid): boolean;
begin
  return !gb[e].valid | (!gb[e].dirty & (!FIX_WB_STALL | !in_flight(e)));
end;

function line_busy(g: gid; l: lid): boolean;
begin
  return (w4.valid & w4.granule = g & w4.line = l)
       | (w5.valid & w5.granule = g & w5.line = l)
       | (w6.valid & w6.granule = g & w6.line = l);
end;

procedure clear_wslot(var s: wslot_t);
begin
  undefine s;
  s.valid := false;
end;

procedure land(s: wslot_t);
begin
  assert gb[s.entry].valid & gb[s.entry].granule = s.granule "write landed in an entry of another granule";
  assert landed[s.granule][s.line] = s.prev "buffer lines written out of order";
  ram[s.entry][s.line] := s.version;
  landed[s.granule][s.line] := s.version;
  gb[s.entry].line_valid[s.line] := true;
  gb[s.entry].unsaved := true;
end;

startstate
begin
  for t: tid do
    undefine match[t];
    match[t].valid := false;
    match[t].next_valid := false;
    reserved[t] := false;
  endfor;
  clear_tslot(rd1);
  clear_tslot(rd2);
  clear_tslot(hopq);
  for i: 0..1 do
    undefine mwq[i];
    mwq[i].valid := false;
  endfor;
  set_writing := false;
  undefine holder;
  tag_ops := 0;

  for e: eid do
    undefine gb[e];
    gb[e].valid := false;
    undefine ram[e];
  endfor;
  clear_wslot(w1);
  clear_wslot(w2);
  clear_wslot(w3);
  clear_wslot(w4);
  clear_wslot(w5);
  clear_wslot(w6);
  for g: gid do
    for l: lid do
      issued[g][l] := 0;
      landed[g][l] := 0;
      saved[g][l] := 0;
    endfor;
  endfor;
  claimed := 0;
  write_ops := 0;
end;

-- one clock of the tag pipeline, with an operation offered or not
ruleset offer: boolean; op: top_e; g: gid do
  rule "tag cycle"
    TAG_PIPE & (offer -> tag_ops < MAX_OPS) & (!offer -> (op = TopLookup & g = 0))
  ==>
  var nrd1: tslot_t;
  begin
    -- compare stage sees the row read two cycles ago
    if rd2.valid then
      compare(rd2);
    endif;

    -- the younger operation read the set before this write, so it starts again
    if FIX_SET_REPLAY & set_writing & rd1.valid then
      clear_tslot(rd1);
      tag_ops := tag_ops - 1;
    endif;
    if FIX_SET_REPLAY & set_writing & hopq.valid then
      clear_tslot(hopq);
      tag_ops := tag_ops - 1;
    endif;

    -- RAM port order is match write, chain hop, new operation
    clear_tslot(nrd1);
    if mwq[0].valid then
      match[mwq[0].addr] := mwq[0].data;
      if mwq[0].last then
        if mwq[0].op = TopLookup then
          reserved[mwq[0].result] := false;
          assert isundefined(holder[mwq[0].granule]) "a granule was given a second tag";
          holder[mwq[0].granule] := mwq[0].result;
        else
          undefine holder[mwq[0].granule];
        endif;
      endif;
      mwq[0] := mwq[1];
      undefine mwq[1];
      mwq[1].valid := false;
      if !mwq[0].valid then
        set_writing := false;
      endif;
    elsif hopq.valid & !(FIX_SET_REPLAY & set_writing) then
      nrd1 := hopq;
      nrd1.row := match[hopq.addr];
      clear_tslot(hopq);
    elsif offer & !hopq.valid & !(FIX_SET_REPLAY & set_writing) then
      nrd1.valid := true;
      nrd1.op := op;
      nrd1.granule := g;
      nrd1.addr := 0;
      nrd1.hop := false;
      nrd1.row := match[0];
      undefine nrd1.home;
      tag_ops := tag_ops + 1;
    endif;

    rd2 := rd1;
    rd1 := nrd1;
  endrule;
endruleset;

-- one clock of the write pipeline, with a write and a write-back start offered or not
ruleset offer: boolean; g: gid; l: lid; full: boolean; wb_start: boolean; wb_entry: eid do
  rule "write cycle"
    WRITE_PIPE
    & (offer -> write_ops < MAX_OPS)
    & (!offer -> (g = 0 & l = 0 & !full))
    & (!wb_start -> wb_entry = 0)
  ==>
  var stall3: boolean;
      stall2: boolean;
      e: eid;
      found: boolean;
      s: wslot_t;
  begin
    -- stage 6 writes the merged line
    if w6.valid then
      land(w6);
    endif;

    -- stage 3 writes a full line or reads the old line for a merge
    stall3 := false;
    if w3.valid then
      if FIX_LINE_STALL & line_busy(w3.granule, w3.line) then
        stall3 := true;
      elsif !w3.full & !gb[w3.entry].line_valid[w3.line] then
        -- the fill brings the line from the lower copy
        ram[w3.entry][w3.line] := saved[w3.granule][w3.line];
        gb[w3.entry].line_valid[w3.line] := true;
        stall3 := true;
      elsif w3.full then
        land(w3);
      else
        assert ram[w3.entry][w3.line] = w3.prev "merge read a stale line";
      endif;
    endif;

    -- stage 2 allocates and claims
    stall2 := stall3;
    if w2.valid & !stall2 then
      s := w2;
      if FIX_WRITE_BYPASS then
        s.hit := gb_hit(s.granule);
        if s.hit then
          s.entry := gb_of(s.granule);
          s.dirty := gb[s.entry].dirty;
        endif;
      endif;
      if !s.hit then
        found := false;
        for v: eid do
          if !found & victim_ok(v) then
            e := v;
            found := true;
          endif;
        endfor;
        if found then
          undefine gb[e];
          undefine ram[e];
          gb[e].valid := true;
          gb[e].granule := s.granule;
          gb[e].dirty := false;
          gb[e].claim := false;
          gb[e].unsaved := false;
          for k: lid do
            gb[e].line_valid[k] := false;
          endfor;
          s.entry := e;
          s.hit := true;
          s.dirty := false;
        else
          stall2 := true;
        endif;
      endif;
      if !stall2 then
        if !s.dirty then
          claimed := claimed + CLAIM;
          gb[s.entry].claim := true;
          gb[s.entry].dirty := true;
        endif;
        w2 := s;
      endif;
    endif;

    -- write-back start turns the entry clean and sends its claim with the data
    if wb_start then
      if gb[wb_entry].valid & gb[wb_entry].dirty
         & (!FIX_WB_STALL | !in_flight(wb_entry)) then
        for k: lid do
          if gb[wb_entry].line_valid[k] then
            saved[gb[wb_entry].granule][k] := ram[wb_entry][k];
          endif;
        endfor;
        gb[wb_entry].dirty := false;
        gb[wb_entry].claim := false;
        gb[wb_entry].unsaved := false;
        claimed := claimed - CLAIM;
      endif;
    endif;

    -- advance
    clear_wslot(w6);
    w6 := w5;
    w5 := w4;
    if stall3 then
      clear_wslot(w4);
    else
      w4 := w3;
      if w4.valid & w4.full then
        clear_wslot(w4);
      endif;
      if stall2 then
        clear_wslot(w3);
      else
        w3 := w2;
        w2 := w1;
        clear_wslot(w1);
      endif;
    endif;

    -- stage 1 looks up the offered write
    if offer & !w1.valid then
      w1.valid := true;
      w1.granule := g;
      w1.line := l;
      w1.full := full;
      w1.prev := issued[g][l];
      w1.version := write_ops + 1;
      issued[g][l] := write_ops + 1;
      w1.hit := gb_hit(g);
      if w1.hit then
        w1.entry := gb_of(g);
        w1.dirty := gb[w1.entry].dirty;
      else
        undefine w1.entry;
        undefine w1.dirty;
      endif;
      write_ops := write_ops + 1;
    endif;
  endrule;
endruleset;

invariant "one tag per granule"
  forall t: tid do forall u: tid do
    (t != u & match[t].valid & match[u].valid) -> match[t].granule != match[u].granule
  endforall endforall;

invariant "tag held where the pipeline put it"
  mwq_empty() -> forall g: gid do
    !isundefined(holder[g]) -> (match[holder[g]].valid & match[holder[g]].granule = g)
  endforall;

invariant "one entry per granule"
  forall e: eid do forall f: eid do
    (e != f & gb[e].valid & gb[f].valid) -> gb[e].granule != gb[f].granule
  endforall endforall;

function claims(): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  for e: eid do
    if gb[e].valid & gb[e].claim then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

invariant "claims balanced"
  claimed = CLAIM * claims()
  & forall e: eid do gb[e].valid -> gb[e].dirty = gb[e].claim endforall;

invariant "written lines are dirty"
  forall e: eid do
    (gb[e].valid & gb[e].unsaved) -> gb[e].dirty
  endforall;

liveness "tag pipeline drains"
  !rd1.valid & !rd2.valid & !hopq.valid & mwq_empty();

liveness "write pipeline drains"
  !w1.valid & !w2.valid & !w3.valid & !w4.valid & !w5.valid & !w6.valid;
