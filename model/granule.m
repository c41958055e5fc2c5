const
  -- sizes
  GRANULES: 2;
  LINES: 2;
  ENTRIES: 2;
  TAGS: 3;
  SET_LIMIT: 1;
  SUB_BLOCKS: 3;
  SECTORS: 4;
  MAX_SIZE: 2;
  READS: 2;
  WRITES: 2;
  VALUES: 3;

  -- one claim covers the largest stored granule, as 4 sectors do at full size
  CLAIM: MAX_SIZE;
  WM_CRIT: 0;
  FLUSH_TRIES: 1;
  GATHER_ERRORS: 1;
  WRITE_ERRORS: 1;
  MNT_FLUSH: true;
  MNT_ZERO: true;
  PARTIAL_WRITES: true;

  -- design review fixes
  FIX_DR01: true;
  FIX_DR02: true;
  FIX_DR03: true;
  FIX_DR04: true;
  FIX_DR06: true;
  FIX_DR08: true;
  FIX_DR09: true;
  FIX_DR10: true;
  FIX_DR15: true;
  FIX_WB_STATE: true;
  FIX_ZERO_PASS: true;
  FIX_WRITE_ERROR: true;
  FIX_TAG_POISON: true;

  -- rules found by this model
  FIX_FILL_ERROR_CLAIM: true;
  FIX_MERGE_BEFORE_WB: true;
  FIX_INVALIDATE_READ: true;

type
  gid: scalarset(GRANULES);
  lid: 0..LINES-1;
  eid: 0..ENTRIES-1;
  tid: 0..TAGS-1;
  bid: 0..SUB_BLOCKS-1;
  sid: 0..SECTORS-1;
  rid: 0..READS-1;
  wid: 0..WRITES-1;
  pos: 0..MAX_SIZE-1;
  size_t: 0..MAX_SIZE;
  value_t: 0..VALUES-1;
  line_t: array [lid] of value_t;
  flag_t: array [lid] of boolean;

  gb_state_e: enum { GbFree, GbValid, GbWriteBack };
  fill_state_e: enum { FillIdle, FillLookup, FillGather, FillDecode, FillStuck };
  busy_e: enum { BusyNone, BusyFill, BusyDecode, BusyEvict };
  fmt_e: enum { FmtZero, FmtLz4 };
  rd_state_e: enum { RdIdle, RdHazard, RdLookup, RdMiss, RdWait, RdReady };
  wr_state_e: enum { WrIdle, WrQueued, WrFill, WrDone };
  mnt_cmd_e: enum { MntNone, MntFlush, MntInvalidate, MntZero };
  inv_phase_e: enum { InvDrain, InvFlush, InvDrop };

  entry_t: record
    state: gb_state_e;
    granule: gid;
    valid: flag_t;
    written: flag_t;
    data: line_t;
    dirty: boolean;
    claim: boolean;
    unsaved: boolean;
    poison: boolean;
    fill: fill_state_e;
    fill_tag: tid;
    fill_block: bid;
    pins: 0..READS;
    rewrite: boolean;
    flush: boolean;
  end;

  tag_t: record
    valid: boolean;
    granule: gid;
    fmt: fmt_e;
    size: size_t;
    block: array [pos] of bid;
    dirty: boolean;
    claim: boolean;
    poison: boolean;
    busy: busy_e;
    evict_ref: boolean;
    flush: boolean;
    tries: 0..FLUSH_TRIES;
  end;

  block_t: record
    used: boolean;
    granule: gid;
    data: line_t;
  end;

  sector_t: record
    used: boolean;
    granule: gid;
    data: line_t;
  end;

  stt_t: record
    fmt: fmt_e;
    size: size_t;
    sector: array [pos] of sid;
    poison: boolean;
  end;

  wb_t: record
    active: boolean;
    entry: eid;
    granule: gid;
    fmt: fmt_e;
    size: size_t;
    data: line_t;
    poison: boolean;
    claim: boolean;
    flush: boolean;
  end;

  evict_t: record
    active: boolean;
    tag: tid;
    granule: gid;
    fmt: fmt_e;
    size: size_t;
    data: line_t;
    poison: boolean;
    sector: array [pos] of sid;
    fresh: array [pos] of boolean;
    drop: boolean;
  end;

  rd_t: record
    state: rd_state_e;
    granule: gid;
    line: lid;
    older: 0..READS-1;
    after_write: boolean;
    write: wid;
    entry: eid;
    expect: value_t;
    err: boolean;
  end;

  wr_t: record
    state: wr_state_e;
    granule: gid;
    line: lid;
    full: boolean;
    older: 0..WRITES-1;
    after_read: array [rid] of boolean;
  end;

var
  ref: array [gid] of line_t;
  ref_poison: array [gid] of boolean;
  entry: array [eid] of entry_t;
  tag: array [tid] of tag_t;
  block: array [bid] of block_t;
  sector: array [sid] of sector_t;
  stt: array [gid] of stt_t;
  claimed: 0..CLAIM*(ENTRIES+TAGS+1);
  wb: wb_t;
  ev: evict_t;
  rd: array [rid] of rd_t;
  wr: array [wid] of wr_t;
  mnt: mnt_cmd_e;
  inv_phase: inv_phase_e;
  zero_granule: gid;
  zero_after: array [wid] of boolean;
  quiet: boolean;
  gather_errors: 0..GATHER_ERRORS;
  write_errors: 0..WRITE_ERRORS;

-- lookups

function entry_of(g: gid): eid;
begin
  for e: eid do
    if entry[e].state != GbFree & entry[e].granule = g then
      return e;
    endif;
  endfor;
  error "entry_of without a hit";
end;

function entry_hit(g: gid): boolean;
begin
  return exists e: eid do entry[e].state != GbFree & entry[e].granule = g endexists;
end;

function tag_of(g: gid): tid;
begin
  for t: tid do
    if tag[t].valid & tag[t].granule = g then
      return t;
    endif;
  endfor;
  error "tag_of without a hit";
end;

function tag_hit(g: gid): boolean;
begin
  return exists t: tid do tag[t].valid & tag[t].granule = g endexists;
end;

function tags_used(): 0..TAGS;
var n: 0..TAGS;
begin
  n := 0;
  for t: tid do
    if tag[t].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_blocks(): 0..SUB_BLOCKS;
var n: 0..SUB_BLOCKS;
begin
  n := 0;
  for b: bid do
    if !block[b].used then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_sectors(): 0..SECTORS;
var n: 0..SECTORS;
begin
  n := 0;
  for s: sid do
    if !sector[s].used then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function available(): -CLAIM*(ENTRIES+TAGS+1)..SECTORS;
begin
  return free_sectors() - claimed;
end;

function all_valid(e: eid): boolean;
begin
  return forall l: lid do entry[e].valid[l] endforall;
end;

function any_written(e: eid): boolean;
begin
  return exists l: lid do entry[e].written[l] endexists;
end;

function reads_waiting(e: eid): boolean;
begin
  return exists r: rid do rd[r].state = RdWait & rd[r].entry = e endexists;
end;

function resident(g: gid): boolean;
begin
  return entry_hit(g);
end;

-- a partial write that took its claim and waits for its line
function merge_waiting(e: eid): boolean;
begin
  return exists w: wid do wr[w].state = WrFill & wr[w].granule = entry[e].granule endexists;
end;

-- a clean entry that a miss may take over
function droppable(e: eid): boolean;
begin
  return entry[e].state = GbValid
       & !entry[e].dirty
       & entry[e].fill = FillIdle
       & entry[e].pins = 0
       & !reads_waiting(e)
       & !(wb.active & wb.entry = e & FIX_WB_STATE);
end;

function entry_available(): boolean;
begin
  return exists e: eid do entry[e].state = GbFree | droppable(e) endexists;
end;

function wr_head(): wid;
begin
  for w: wid do
    if wr[w].state != WrIdle & wr[w].older = 0 then
      return w;
    endif;
  endfor;
  error "no write at the head";
end;

function wr_any(): boolean;
begin
  return exists w: wid do wr[w].state != WrIdle endexists;
end;

function needs_claim(w: wid): boolean;
var e: eid;
begin
  if entry_hit(wr[w].granule) then
    e := entry_of(wr[w].granule);
    if entry[e].poison & !wr[w].full then
      return false;
    endif;
    return !entry[e].dirty;
  endif;
  return true;
end;

-- the head write waits for sectors
function held(w: wid): boolean;
begin
  return wr[w].state = WrQueued
       & wr[w].older = 0
       & needs_claim(w)
       & available() - CLAIM < WM_CRIT;
end;

function write_held(): boolean;
begin
  return exists w: wid do held(w) endexists;
end;

function demand(): boolean;
begin
  return FIX_DR06 & write_held();
end;

function inv_stall(): boolean;
begin
  return FIX_DR09 & mnt = MntInvalidate;
end;

-- writes left queued by INVALIDATE wait until it ends
function pipe_stall(): boolean;
begin
  return FIX_DR09 & mnt = MntInvalidate & inv_phase != InvDrain;
end;

-- writes accepted after a ZERO stay behind it in the pipeline
function zero_blocks(w: wid): boolean;
begin
  if mnt != MntZero then
    return false;
  endif;
  return zero_after[w];
end;

function entry_needed(): boolean;
var w: wid;
begin
  if exists r: rid do rd[r].state = RdMiss & !entry_hit(rd[r].granule) endexists then
    return true;
  endif;
  if wr_any() then
    w := wr_head();
    if wr[w].state = WrQueued & !entry_hit(wr[w].granule) & !held(w) then
      return true;
    endif;
  endif;
  return false;
end;

function room_for(g: gid; size: size_t): boolean;
var need: size_t;
begin
  if tag_hit(g) then
    need := 0;
    if size > tag[tag_of(g)].size then
      need := size - tag[tag_of(g)].size;
    endif;
    return free_blocks() >= need;
  endif;
  return tags_used() < SET_LIMIT & free_blocks() >= size;
end;

function tag_needed(): boolean;
var g: gid;
begin
  for e: eid do
    if entry[e].state != GbFree & entry[e].fill = FillLookup then
      g := entry[e].granule;
      if !tag_hit(g) & stt[g].fmt = FmtLz4 & !stt[g].poison & !room_for(g, stt[g].size) then
        return true;
      endif;
    endif;
  endfor;
  if wb.active then
    if !room_for(wb.granule, wb.size) then
      return true;
    endif;
  endif;
  return false;
end;

-- residency pinned tags before the fix
function tag_pinned(t: tid): boolean;
begin
  return !FIX_DR03 & resident(tag[t].granule);
end;

-- helpers that change state

procedure release_claim();
begin
  assert claimed >= CLAIM "claim released twice";
  claimed := claimed - CLAIM;
end;

procedure free_entry(e: eid);
begin
  for r: rid do
    if rd[r].state = RdWait & rd[r].entry = e then
      rd[r].state := RdLookup;
      undefine rd[r].entry;
    endif;
  endfor;
  undefine entry[e];
  entry[e].state := GbFree;
end;

procedure free_tag(t: tid);
begin
  for i: pos do
    if i < tag[t].size then
      block[tag[t].block[i]].used := false;
      undefine block[tag[t].block[i]].granule;
      undefine block[tag[t].block[i]].data;
    endif;
  endfor;
  undefine tag[t];
  tag[t].valid := false;
end;

procedure free_stt_sectors(g: gid; keep: size_t);
begin
  for i: pos do
    if i >= keep & i < stt[g].size then
      sector[stt[g].sector[i]].used := false;
      undefine sector[stt[g].sector[i]].granule;
      undefine sector[stt[g].sector[i]].data;
    endif;
  endfor;
end;

procedure set_stt_zero(g: gid);
begin
  undefine stt[g];
  stt[g].fmt := FmtZero;
  stt[g].size := 0;
  stt[g].poison := false;
end;

procedure start_fill(e: eid);
begin
  if entry[e].fill = FillIdle & !all_valid(e) then
    entry[e].fill := FillLookup;
  endif;
end;

procedure take_entry(g: gid; var chosen: eid);
var found: boolean;
begin
  found := false;
  for e: eid do
    if !found & entry[e].state = GbFree then
      chosen := e;
      found := true;
    endif;
  endfor;
  for e: eid do
    if !found & droppable(e) then
      free_entry(e);
      chosen := e;
      found := true;
    endif;
  endfor;
  assert found "no entry to take";
  undefine entry[chosen];
  entry[chosen].state := GbValid;
  entry[chosen].granule := g;
  for l: lid do
    entry[chosen].valid[l] := false;
    entry[chosen].written[l] := false;
  endfor;
  entry[chosen].dirty := false;
  entry[chosen].claim := false;
  entry[chosen].unsaved := false;
  entry[chosen].poison := false;
  entry[chosen].fill := FillIdle;
  entry[chosen].pins := 0;
  entry[chosen].rewrite := false;
  entry[chosen].flush := false;
end;

-- lines arrive from a copy; lines the host wrote are kept
procedure fill_lines(e: eid; g: gid; data: line_t);
begin
  for l: lid do
    if !entry[e].written[l] then
      assert ref_poison[g] | data[l] = ref[g][l] "fill returned stale data";
      entry[e].data[l] := data[l];
      entry[e].valid[l] := true;
    endif;
  endfor;
  entry[e].fill := FillIdle;
  undefine entry[e].fill_tag;
  undefine entry[e].fill_block;
end;

procedure fill_zero(e: eid);
var zero: line_t;
begin
  for l: lid do
    zero[l] := 0;
  endfor;
  fill_lines(e, entry[e].granule, zero);
end;

procedure read_left(r: rid);
begin
  for w: wid do
    if wr[w].state != WrIdle then
      wr[w].after_read[r] := false;
    endif;
  endfor;
end;

procedure write_failed(w: wid);
begin
  for r: rid do
    if rd[r].state = RdHazard & rd[r].write = w then
      rd[r].state := RdLookup;
      rd[r].expect := ref[rd[r].granule][rd[r].line];
      undefine rd[r].write;
    endif;
  endfor;
  wr[w].state := WrDone;
end;

procedure fill_failed(e: eid);
var g: gid;
begin
  g := entry[e].granule;
  if forall l: lid do entry[e].written[l] endforall then
    -- nothing was lost, so the fill simply ends
    entry[e].fill := FillIdle;
    undefine entry[e].fill_tag;
    undefine entry[e].fill_block;
  elsif any_written(e) then
    if FIX_DR08 then
      entry[e].poison := true;
      ref_poison[g] := true;
      for l: lid do
        entry[e].valid[l] := true;
        entry[e].written[l] := false;
        undefine entry[e].data[l];
      endfor;
      entry[e].fill := FillIdle;
      undefine entry[e].fill_tag;
      undefine entry[e].fill_block;
    else
      entry[e].fill := FillStuck;
    endif;
  else
    for r: rid do
      if rd[r].state = RdWait & rd[r].entry = e then
        rd[r].state := RdReady;
        rd[r].err := true;
        undefine rd[r].entry;
        undefine rd[r].expect;
        undefine rd[r].granule;
        undefine rd[r].line;
        read_left(r);
      endif;
    endfor;
    if FIX_FILL_ERROR_CLAIM then
      for w: wid do
        if wr[w].state = WrFill & wr[w].granule = g then
          write_failed(w);
        endif;
      endfor;
      if entry[e].claim then
        release_claim();
      endif;
    endif;
    free_entry(e);
  endif;
end;

procedure alloc_blocks(t: tid; from: size_t; upto: size_t);
var i: size_t;
begin
  i := from;
  while i < upto do
    for b: bid do
      if i < upto & !block[b].used then
        block[b].used := true;
        tag[t].block[i] := b;
        i := i + 1;
      endif;
    endfor;
  endwhile;
end;

procedure new_tag(g: gid; var chosen: tid);
var found: boolean;
begin
  found := false;
  for t: tid do
    if !found & !tag[t].valid then
      chosen := t;
      found := true;
    endif;
  endfor;
  assert found "no free tag entry";
  undefine tag[chosen];
  tag[chosen].valid := true;
  tag[chosen].granule := g;
  tag[chosen].fmt := FmtZero;
  tag[chosen].size := 0;
  tag[chosen].dirty := false;
  tag[chosen].claim := false;
  tag[chosen].poison := false;
  tag[chosen].busy := BusyNone;
  tag[chosen].evict_ref := false;
  tag[chosen].flush := false;
  tag[chosen].tries := 0;
end;

procedure write_blocks(t: tid; g: gid; data: line_t);
begin
  for i: pos do
    if i < tag[t].size then
      block[tag[t].block[i]].granule := g;
      block[tag[t].block[i]].data := data;
    endif;
  endfor;
end;

procedure commit_write(w: wid; e: eid);
var g: gid;
    l: lid;
    v: value_t;
begin
  g := wr[w].granule;
  l := wr[w].line;
  v := (ref[g][l] + 1) % VALUES;
  ref[g][l] := v;
  entry[e].data[l] := v;
  entry[e].valid[l] := true;
  entry[e].written[l] := true;
  entry[e].unsaved := true;
  if forall k: lid do entry[e].written[k] endforall then
    entry[e].poison := false;
    ref_poison[g] := false;
  endif;
  for r: rid do
    if rd[r].state = RdHazard & rd[r].write = w then
      rd[r].state := RdLookup;
      rd[r].expect := v;
      undefine rd[r].write;
    endif;
  endfor;
  wr[w].state := WrDone;
end;

procedure read_done(r: rid; e: eid);
var g: gid;
    l: lid;
begin
  g := rd[r].granule;
  l := rd[r].line;
  if entry[e].poison & !entry[e].written[l] then
    rd[r].err := true;
  else
    assert !ref_poison[g] | entry[e].written[l] "read of a poisoned granule returned data";
    assert entry[e].data[l] = ref[g][l] "read returned data other than the buffer line";
    assert entry[e].data[l] = rd[r].expect "read returned data out of order";
    rd[r].err := false;
    if !FIX_DR01 then
      entry[e].pins := entry[e].pins + 1;
      rd[r].entry := e;
    endif;
  endif;
  rd[r].state := RdReady;
  undefine rd[r].expect;
  undefine rd[r].granule;
  undefine rd[r].line;
  if FIX_DR01 | rd[r].err then
    undefine rd[r].entry;
  endif;
  read_left(r);
end;

procedure mark_flush();
begin
  for e: eid do
    if entry[e].state != GbFree & entry[e].dirty then
      entry[e].flush := true;
    endif;
  endfor;
  for t: tid do
    if tag[t].valid & tag[t].dirty then
      tag[t].flush := true;
      tag[t].tries := 0;
    endif;
  endfor;
  if wb.active & wb.claim then
    wb.flush := true;
  endif;
end;

function flush_pending(): boolean;
begin
  return (exists e: eid do entry[e].state != GbFree & entry[e].dirty & entry[e].flush endexists)
       | (exists t: tid do tag[t].valid & tag[t].flush endexists)
       | (wb.active & wb.flush);
end;

function flushing(): boolean;
begin
  return (mnt = MntFlush) | (mnt = MntInvalidate & inv_phase = InvFlush);
end;

startstate
begin
  for g: gid do
    for l: lid do
      ref[g][l] := 0;
    endfor;
    ref_poison[g] := false;
    set_stt_zero(g);
  endfor;
  for e: eid do
    undefine entry[e];
    entry[e].state := GbFree;
  endfor;
  for t: tid do
    undefine tag[t];
    tag[t].valid := false;
  endfor;
  for b: bid do
    undefine block[b];
    block[b].used := false;
  endfor;
  for s: sid do
    undefine sector[s];
    sector[s].used := false;
  endfor;
  claimed := 0;
  undefine wb;
  wb.active := false;
  undefine ev;
  ev.active := false;
  for r: rid do
    undefine rd[r];
    rd[r].state := RdIdle;
  endfor;
  for w: wid do
    undefine wr[w];
    wr[w].state := WrIdle;
  endfor;
  mnt := MntNone;
  undefine inv_phase;
  undefine zero_granule;
  undefine zero_after;
  quiet := false;
  gather_errors := 0;
  write_errors := 0;
end;

-- host reads

ruleset r: rid; g: gid; l: lid do
  rule "read accept"
    rd[r].state = RdIdle & !inv_stall() & !quiet
  ==>
  var n: 0..READS-1;
  begin
    n := 0;
    for o: rid do
      if o != r & rd[o].state != RdIdle then
        n := n + 1;
      endif;
    endfor;
    rd[r].granule := g;
    rd[r].line := l;
    rd[r].older := n;
    rd[r].expect := ref[g][l];
    rd[r].err := false;
    rd[r].state := RdLookup;
    for w: wid do
      if wr[w].state = WrQueued | wr[w].state = WrFill then
        if wr[w].granule = g & wr[w].line = l then
          if rd[r].state = RdLookup then
            rd[r].write := w;
            rd[r].state := RdHazard;
          elsif wr[w].older > wr[rd[r].write].older then
            rd[r].write := w;
          endif;
        endif;
      endif;
    endfor;
  endrule;
endruleset;

ruleset r: rid do
  rule "read lookup hit"
    rd[r].state = RdLookup & entry_hit(rd[r].granule)
  ==>
  var e: eid;
  begin
    e := entry_of(rd[r].granule);
    if entry[e].poison | entry[e].valid[rd[r].line] then
      read_done(r, e);
    else
      rd[r].state := RdWait;
      rd[r].entry := e;
      if FIX_DR02 then
        start_fill(e);
      endif;
    endif;
  endrule;

  rule "read lookup miss"
    rd[r].state = RdLookup & !entry_hit(rd[r].granule)
  ==>
  begin
    rd[r].state := RdMiss;
  endrule;

  rule "read allocate"
    rd[r].state = RdMiss & !entry_hit(rd[r].granule) & entry_available()
  ==>
  var e: eid;
  begin
    take_entry(rd[r].granule, e);
    entry[e].fill := FillLookup;
    rd[r].state := RdWait;
    rd[r].entry := e;
  endrule;

  rule "read miss turned hit"
    rd[r].state = RdMiss & entry_hit(rd[r].granule)
  ==>
  begin
    rd[r].state := RdLookup;
  endrule;

  rule "read copy"
    rd[r].state = RdWait
    & (entry[rd[r].entry].poison | entry[rd[r].entry].valid[rd[r].line])
  ==>
  begin
    read_done(r, rd[r].entry);
  endrule;

  rule "read response"
    rd[r].state = RdReady & rd[r].older = 0
  ==>
  begin
    if !FIX_DR01 & !rd[r].err then
      if entry[rd[r].entry].state != GbFree then
        entry[rd[r].entry].pins := entry[rd[r].entry].pins - 1;
      endif;
    endif;
    for o: rid do
      if o != r & rd[o].state != RdIdle then
        rd[o].older := rd[o].older - 1;
      endif;
    endfor;
    undefine rd[r];
    rd[r].state := RdIdle;
  endrule;
endruleset;

-- host writes

ruleset w: wid; g: gid; l: lid; full: boolean do
  rule "write accept"
    wr[w].state = WrIdle & !inv_stall() & !quiet & (full | PARTIAL_WRITES)
  ==>
  var n: 0..WRITES-1;
  begin
    n := 0;
    for o: wid do
      if o != w & wr[o].state != WrIdle then
        n := n + 1;
      endif;
    endfor;
    wr[w].granule := g;
    wr[w].line := l;
    wr[w].full := full;
    wr[w].older := n;
    for r: rid do
      wr[w].after_read[r] := rd[r].state != RdIdle & rd[r].state != RdReady
                           & rd[r].granule = g & rd[r].line = l;
    endfor;
    wr[w].state := WrQueued;
    if mnt = MntZero then
      zero_after[w] := true;
    endif;
  endrule;
endruleset;

ruleset w: wid do
  rule "write into buffer"
    wr[w].state = WrQueued & wr[w].older = 0
    & !(exists r: rid do wr[w].after_read[r] endexists)
    & !held(w) & !zero_blocks(w) & !pipe_stall()
    & (entry_hit(wr[w].granule) | entry_available())
  ==>
  var e: eid;
      g: gid;
  begin
    g := wr[w].granule;
    if entry_hit(g) then
      e := entry_of(g);
    else
      take_entry(g, e);
    endif;
    if entry[e].poison & !wr[w].full then
      write_failed(w);
    else
      if !entry[e].dirty then
        claimed := claimed + CLAIM;
        entry[e].claim := true;
        entry[e].dirty := true;
      elsif !FIX_DR10 & wb.active & wb.entry = e then
        entry[e].rewrite := true;
      endif;
      if wr[w].full | entry[e].valid[wr[w].line] then
        commit_write(w, e);
      else
        wr[w].state := WrFill;
        start_fill(e);
      endif;
    endif;
  endrule;

  rule "write merge"
    wr[w].state = WrFill
    & (entry[entry_of(wr[w].granule)].poison
       | entry[entry_of(wr[w].granule)].valid[wr[w].line])
  ==>
  var e: eid;
  begin
    e := entry_of(wr[w].granule);
    if entry[e].poison then
      write_failed(w);
    else
      commit_write(w, e);
    endif;
  endrule;

  rule "write response"
    wr[w].state = WrDone & wr[w].older = 0
  ==>
  begin
    for o: wid do
      if o != w & wr[o].state != WrIdle then
        wr[o].older := wr[o].older - 1;
      endif;
    endfor;
    if mnt = MntZero then
      zero_after[w] := true;
    endif;
    undefine wr[w];
    wr[w].state := WrIdle;
  endrule;
endruleset;

-- fills

ruleset e: eid do
  rule "fill lookup hit"
    entry[e].state != GbFree & entry[e].fill = FillLookup
    & tag_hit(entry[e].granule)
    & (tag[tag_of(entry[e].granule)].busy = BusyNone
       | (!FIX_DR04 & tag[tag_of(entry[e].granule)].busy = BusyEvict))
  ==>
  var t: tid;
  begin
    t := tag_of(entry[e].granule);
    if tag[t].poison then
      fill_failed(e);
    elsif tag[t].fmt = FmtZero then
      fill_zero(e);
    else
      if FIX_DR04 then
        tag[t].busy := BusyDecode;
      endif;
      entry[e].fill := FillDecode;
      entry[e].fill_tag := t;
      entry[e].fill_block := tag[t].block[0];
    endif;
  endrule;

  rule "fill lookup on busy tag"
    entry[e].state != GbFree & entry[e].fill = FillLookup
    & tag_hit(entry[e].granule)
    & tag[tag_of(entry[e].granule)].busy = BusyEvict
    & !tag[tag_of(entry[e].granule)].evict_ref
  ==>
  begin
    tag[tag_of(entry[e].granule)].evict_ref := true;
  endrule;

  rule "fill lookup miss"
    entry[e].state != GbFree & entry[e].fill = FillLookup
    & !tag_hit(entry[e].granule)
    & (stt[entry[e].granule].fmt = FmtZero | stt[entry[e].granule].poison
       | room_for(entry[e].granule, stt[entry[e].granule].size))
  ==>
  var g: gid;
      t: tid;
  begin
    g := entry[e].granule;
    if stt[g].poison then
      fill_failed(e);
    elsif stt[g].fmt = FmtZero then
      fill_zero(e);
    else
      new_tag(g, t);
      tag[t].fmt := FmtLz4;
      tag[t].size := stt[g].size;
      tag[t].busy := BusyFill;
      alloc_blocks(t, 0, stt[g].size);
      entry[e].fill := FillGather;
      entry[e].fill_tag := t;
    endif;
  endrule;

  rule "gather response"
    entry[e].state != GbFree & entry[e].fill = FillGather
  ==>
  var t: tid;
      g: gid;
  begin
    t := entry[e].fill_tag;
    g := entry[e].granule;
    for i: pos do
      if i < stt[g].size then
        assert sector[stt[g].sector[i]].used
             & !isundefined(sector[stt[g].sector[i]].granule)
             & sector[stt[g].sector[i]].granule = g "gather read a sector of another granule";
      endif;
    endfor;
    write_blocks(t, g, sector[stt[g].sector[0]].data);
    tag[t].busy := BusyDecode;
    entry[e].fill := FillDecode;
    entry[e].fill_block := tag[t].block[0];
  endrule;

  rule "gather error"
    entry[e].state != GbFree & entry[e].fill = FillGather
    & gather_errors < GATHER_ERRORS
  ==>
  begin
    gather_errors := gather_errors + 1;
    free_tag(entry[e].fill_tag);
    fill_failed(e);
  endrule;

  rule "decode"
    entry[e].state != GbFree & entry[e].fill = FillDecode
  ==>
  var t: tid;
      b: bid;
  begin
    t := entry[e].fill_tag;
    b := entry[e].fill_block;
    assert block[b].used & !isundefined(block[b].granule)
         & block[b].granule = entry[e].granule "decode read a sub-block of another granule";
    if tag[t].valid & tag[t].granule = entry[e].granule & tag[t].busy = BusyDecode then
      tag[t].busy := BusyNone;
    endif;
    fill_lines(e, entry[e].granule, block[b].data);
  endrule;
endruleset;

-- write-back from the buffer

ruleset e: eid do
  rule "write-back fill"
    FIX_DR02 & entry[e].state = GbValid & entry[e].dirty & !all_valid(e)
    & entry[e].fill = FillIdle
    & (entry[e].flush | entry_needed() | demand())
  ==>
  begin
    start_fill(e);
  endrule;
endruleset;

ruleset e: eid; size: 1..MAX_SIZE do
  rule "write-back start"
    entry[e].state = GbValid & entry[e].dirty & all_valid(e) & !wb.active
    & entry[e].fill = FillIdle
    & !(FIX_MERGE_BEFORE_WB & merge_waiting(e))
    & (entry[e].flush | entry_needed() | demand())
  ==>
  var zero: boolean;
  begin
    zero := !entry[e].poison & forall l: lid do entry[e].data[l] = 0 endforall;
    if !zero | size = 1 then
      wb.active := true;
      wb.entry := e;
      wb.granule := entry[e].granule;
      wb.poison := entry[e].poison;
      for l: lid do
        if entry[e].poison then
          wb.data[l] := 0;
        else
          wb.data[l] := entry[e].data[l];
        endif;
      endfor;
      if zero then
        wb.fmt := FmtZero;
        wb.size := 0;
      else
        wb.fmt := FmtLz4;
        wb.size := size;
      endif;
      wb.flush := entry[e].flush;
      entry[e].flush := false;
      entry[e].unsaved := false;
      if FIX_DR10 then
        wb.claim := true;
        entry[e].claim := false;
        entry[e].dirty := false;
      else
        wb.claim := false;
        entry[e].rewrite := false;
      endif;
      if FIX_WB_STATE then
        entry[e].state := GbWriteBack;
      endif;
    endif;
  endrule;
endruleset;

-- insert into the tag store, one step in this model
rule "insert"
  wb.active & room_for(wb.granule, wb.size)
  & (!tag_hit(wb.granule)
     | tag[tag_of(wb.granule)].busy = BusyNone
     | (!FIX_DR04 & tag[tag_of(wb.granule)].busy = BusyEvict))
==>
var t: tid;
    e: eid;
    had_claim: boolean;
begin
  if tag_hit(wb.granule) then
    t := tag_of(wb.granule);
  else
    new_tag(wb.granule, t);
  endif;
  if wb.size > tag[t].size then
    alloc_blocks(t, tag[t].size, wb.size);
  else
    for i: pos do
      if i >= wb.size & i < tag[t].size then
        block[tag[t].block[i]].used := false;
        undefine block[tag[t].block[i]].granule;
        undefine block[tag[t].block[i]].data;
        undefine tag[t].block[i];
      endif;
    endfor;
  endif;
  tag[t].fmt := wb.fmt;
  tag[t].size := wb.size;
  write_blocks(t, wb.granule, wb.data);
  if FIX_TAG_POISON then
    tag[t].poison := wb.poison;
  endif;
  had_claim := tag[t].claim;
  tag[t].dirty := true;
  if wb.flush then
    tag[t].flush := true;
    tag[t].tries := 0;
  endif;

  e := wb.entry;
  if FIX_DR10 then
    if had_claim then
      release_claim();
    else
      tag[t].claim := true;
    endif;
  else
    if entry[e].state != GbFree & entry[e].granule = wb.granule & entry[e].claim then
      entry[e].claim := false;
      entry[e].dirty := entry[e].rewrite;
      if had_claim then
        release_claim();
      else
        tag[t].claim := true;
      endif;
    endif;
  endif;

  if entry[e].state = GbWriteBack & entry[e].granule = wb.granule then
    entry[e].state := GbValid;
  endif;
  undefine wb;
  wb.active := false;
endrule;

-- eviction of tags

ruleset t: tid do
  rule "drop clean tag"
    tag[t].valid & !tag[t].dirty & tag[t].busy = BusyNone & !tag_pinned(t)
    & tag_needed()
  ==>
  begin
    free_tag(t);
  endrule;

  rule "eviction start"
    tag[t].valid & tag[t].dirty & tag[t].busy = BusyNone & !ev.active
    & !(tag_needed() & tag_pinned(t))
    & (tag_needed() | (tag[t].flush & flushing()) | demand())
  ==>
  var g: gid;
      n: size_t;
  begin
    g := tag[t].granule;
    ev.active := true;
    ev.tag := t;
    ev.granule := g;
    ev.fmt := tag[t].fmt;
    ev.size := tag[t].size;
    ev.poison := tag[t].poison;
    if tag[t].size > 0 then
      ev.data := block[tag[t].block[0]].data;
    else
      for l: lid do
        ev.data[l] := 0;
      endfor;
    endif;
    ev.drop := tag_needed();
    for i: pos do
      if i < tag[t].size then
        if i < stt[g].size then
          ev.sector[i] := stt[g].sector[i];
          ev.fresh[i] := false;
        else
          n := 0;
          for s: sid do
            if n = 0 & !sector[s].used then
              sector[s].used := true;
              ev.sector[i] := s;
              ev.fresh[i] := true;
              n := 1;
            endif;
          endfor;
          assert n = 1 "claimed sectors were not there";
        endif;
      endif;
    endfor;
    tag[t].busy := BusyEvict;
    tag[t].evict_ref := false;
  endrule;
endruleset;

rule "eviction write response"
  ev.active
==>
var t: tid;
    g: gid;
begin
  t := ev.tag;
  g := ev.granule;
  for i: pos do
    if i < ev.size then
      sector[ev.sector[i]].granule := g;
      sector[ev.sector[i]].data := ev.data;
    endif;
  endfor;
  free_stt_sectors(g, ev.size);
  undefine stt[g];
  stt[g].fmt := ev.fmt;
  stt[g].size := ev.size;
  stt[g].poison := ev.poison;
  for i: pos do
    if i < ev.size then
      stt[g].sector[i] := ev.sector[i];
    endif;
  endfor;
  if tag[t].valid & tag[t].granule = g then
    if tag[t].claim then
      release_claim();
    endif;
    tag[t].claim := false;
    tag[t].dirty := false;
    tag[t].flush := false;
    tag[t].busy := BusyNone;
    if ev.drop & (!FIX_DR04 | !tag[t].evict_ref) then
      free_tag(t);
    else
      tag[t].evict_ref := false;
    endif;
  endif;
  undefine ev;
  ev.active := false;
endrule;

rule "eviction write error"
  ev.active & write_errors < WRITE_ERRORS
==>
var t: tid;
begin
  write_errors := write_errors + 1;
  t := ev.tag;
  for i: pos do
    if i < ev.size then
      if ev.fresh[i] then
        if FIX_WRITE_ERROR then
          sector[ev.sector[i]].used := false;
          undefine sector[ev.sector[i]].granule;
          undefine sector[ev.sector[i]].data;
        endif;
      else
        undefine sector[ev.sector[i]].granule;
        undefine sector[ev.sector[i]].data;
      endif;
    endif;
  endfor;
  if tag[t].valid & tag[t].granule = ev.granule then
    tag[t].busy := BusyNone;
    tag[t].evict_ref := false;
    if tag[t].flush then
      if tag[t].tries + 1 >= FLUSH_TRIES & FIX_WRITE_ERROR then
        tag[t].flush := false;
        tag[t].tries := 0;
      elsif tag[t].tries < FLUSH_TRIES then
        tag[t].tries := tag[t].tries + 1;
      endif;
    endif;
  endif;
  undefine ev;
  ev.active := false;
endrule;

-- maintenance

rule "flush start"
  MNT_FLUSH & mnt = MntNone & !quiet
==>
begin
  mnt := MntFlush;
  mark_flush();
endrule;

rule "flush done"
  mnt = MntFlush & !flush_pending()
==>
begin
  mnt := MntNone;
endrule;

rule "invalidate start"
  MNT_FLUSH & mnt = MntNone & !quiet
==>
begin
  mnt := MntInvalidate;
  if FIX_DR09 then
    inv_phase := InvDrain;
  else
    inv_phase := InvFlush;
    mark_flush();
  endif;
endrule;

-- a read behind a held write of its line stays queued with that write
function read_behind_held(r: rid): boolean;
begin
  return FIX_ZERO_PASS & FIX_INVALIDATE_READ & rd[r].state = RdHazard & held(rd[r].write);
end;

rule "invalidate drained"
  mnt = MntInvalidate & inv_phase = InvDrain
  & (forall r: rid do rd[r].state = RdIdle | read_behind_held(r) endforall)
  & (forall w: wid do wr[w].state = WrIdle | (FIX_ZERO_PASS & held(w)) endforall)
==>
begin
  inv_phase := InvFlush;
  mark_flush();
endrule;

rule "invalidate flushed"
  mnt = MntInvalidate & inv_phase = InvFlush & !flush_pending()
==>
begin
  inv_phase := InvDrop;
endrule;

rule "invalidate drop"
  mnt = MntInvalidate & inv_phase = InvDrop
  & !wb.active & !ev.active
  & (forall e: eid do entry[e].state = GbFree | (entry[e].fill = FillIdle & entry[e].pins = 0 & !reads_waiting(e)) endforall)
  & (forall t: tid do !tag[t].valid | tag[t].busy = BusyNone endforall)
==>
begin
  for e: eid do
    if entry[e].state != GbFree then
      if !entry[e].dirty | !FIX_DR09 then
        if entry[e].dirty then
          release_claim();
        endif;
        free_entry(e);
      endif;
    endif;
  endfor;
  for t: tid do
    if tag[t].valid then
      if !tag[t].dirty | !FIX_DR09 then
        if tag[t].claim then
          release_claim();
        endif;
        free_tag(t);
      endif;
    endif;
  endfor;
  mnt := MntNone;
  undefine inv_phase;
endrule;

ruleset g: gid do
  rule "zero start"
    MNT_ZERO & mnt = MntNone & !quiet
  ==>
  begin
    mnt := MntZero;
    zero_granule := g;
    for w: wid do
      zero_after[w] := wr[w].state = WrIdle;
    endfor;
  endrule;
endruleset;

function zero_may_pass(w: wid): boolean;
begin
  if wr[w].state = WrIdle | zero_after[w] then
    return true;
  endif;
  if !FIX_DR06 | !held(w) then
    return false;
  endif;
  return FIX_ZERO_PASS | wr[w].granule != zero_granule;
end;

rule "zero commit"
  mnt = MntZero
  & (forall w: wid do zero_may_pass(w) endforall)
  & (!entry_hit(zero_granule)
     | (entry[entry_of(zero_granule)].fill = FillIdle
        & entry[entry_of(zero_granule)].pins = 0
        & !reads_waiting(entry_of(zero_granule))
        & (entry[entry_of(zero_granule)].state = GbValid)
        & !(FIX_WB_STATE & wb.active & wb.granule = zero_granule)))
  & (!tag_hit(zero_granule) | !FIX_DR15 | tag[tag_of(zero_granule)].busy = BusyNone)
==>
var g: gid;
    e: eid;
    t: tid;
begin
  g := zero_granule;
  if entry_hit(g) then
    e := entry_of(g);
    if entry[e].claim then
      release_claim();
    endif;
    free_entry(e);
  endif;
  if tag_hit(g) then
    t := tag_of(g);
    if tag[t].claim then
      release_claim();
    endif;
    free_tag(t);
  endif;
  free_stt_sectors(g, 0);
  set_stt_zero(g);
  for l: lid do
    ref[g][l] := 0;
  endfor;
  ref_poison[g] := false;
  for r: rid do
    if rd[r].state = RdLookup | rd[r].state = RdMiss | rd[r].state = RdWait then
      if rd[r].granule = g then
        rd[r].expect := 0;
      endif;
    endif;
  endfor;
  mnt := MntNone;
  undefine zero_granule;
  undefine zero_after;
endrule;

-- ownership and claims

invariant "one entry per granule"
  forall e: eid do forall f: eid do
    (e != f & entry[e].state != GbFree & entry[f].state != GbFree)
    -> entry[e].granule != entry[f].granule
  endforall endforall;

invariant "one tag per granule"
  forall t: tid do forall u: tid do
    (t != u & tag[t].valid & tag[u].valid) -> tag[t].granule != tag[u].granule
  endforall endforall;

invariant "set limit"
  tags_used() <= SET_LIMIT;

invariant "sub-block owned once"
  forall b: bid do
    block[b].used = (exists t: tid do tag[t].valid
      & exists i: pos do i < tag[t].size & tag[t].block[i] = b endexists endexists)
  endforall
  & forall t: tid do forall u: tid do forall i: pos do forall j: pos do
    (tag[t].valid & tag[u].valid & i < tag[t].size & j < tag[u].size & !(t = u & i = j))
    -> tag[t].block[i] != tag[u].block[j]
  endforall endforall endforall endforall;

function sector_refs(s: sid): 0..GRANULES*MAX_SIZE+MAX_SIZE;
var n: 0..GRANULES*MAX_SIZE+MAX_SIZE;
begin
  n := 0;
  for g: gid do
    for i: pos do
      if i < stt[g].size & stt[g].sector[i] = s then
        n := n + 1;
      endif;
    endfor;
  endfor;
  if ev.active then
    for i: pos do
      if i < ev.size & ev.fresh[i] & ev.sector[i] = s then
        n := n + 1;
      endif;
    endfor;
  endif;
  return n;
end;

invariant "sector owned once"
  forall s: sid do
    (sector[s].used -> sector_refs(s) = 1) & (!sector[s].used -> sector_refs(s) = 0)
  endforall;

function dirty_copies(): 0..ENTRIES+TAGS+1;
var n: 0..ENTRIES+TAGS+1;
begin
  n := 0;
  for e: eid do
    if entry[e].state != GbFree & entry[e].dirty then
      n := n + 1;
    endif;
  endfor;
  for t: tid do
    if tag[t].valid & tag[t].dirty then
      n := n + 1;
    endif;
  endfor;
  if wb.active & wb.claim then
    n := n + 1;
  endif;
  return n;
end;

invariant "claims balanced"
  claimed = CLAIM * dirty_copies()
  & forall e: eid do
      (entry[e].state != GbFree) -> (entry[e].dirty = entry[e].claim)
    endforall
  & forall t: tid do
      tag[t].valid -> (tag[t].dirty = tag[t].claim)
    endforall;

invariant "host writes stay dirty"
  forall e: eid do
    (entry[e].state != GbFree & entry[e].unsaved) -> entry[e].dirty
  endforall;

invariant "buffer holds the last write"
  forall e: eid do forall l: lid do
    (entry[e].state != GbFree & entry[e].valid[l]
     & ((!entry[e].poison & !ref_poison[entry[e].granule]) | entry[e].written[l]))
    -> entry[e].data[l] = ref[entry[e].granule][l]
  endforall endforall;

-- hangs

rule "host and software go quiet"
  !quiet
==>
begin
  quiet := true;
endrule;

-- only a write with no dirty copy left to clean may wait for software
function starved(): boolean;
begin
  return write_held() & dirty_copies() = 0 & !wb.active & !ev.active;
end;

-- once the host and software stop, the model either finishes its work or finds a write
-- that only software can release; a state with nothing but self-loops left is a hang
rule "host and software resume"
  quiet & mnt = MntNone
  & ((forall r: rid do rd[r].state = RdIdle endforall
      & forall w: wid do wr[w].state = WrIdle endforall)
     | (starved()
        & forall r: rid do rd[r].state = RdIdle | rd[r].state = RdHazard endforall))
==>
begin
  quiet := false;
endrule;
