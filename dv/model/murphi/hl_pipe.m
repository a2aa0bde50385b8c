const
  NUM_LINES: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  NUM_PORTS: 2;
  NUM_REQS: 3;
  MAX_WRITES: 2;
  NUM_PREFETCHES: 1;
  RRPV_MAX: 7;
  RRPV_INSERT: 6;
  RRPV_PREFETCH: 6;
  LAST_STAGE: 5;

  -- cycles from the move into the fill buffer to the offer to admission
  FILL_DELAY: 6;
  -- true: a write in c5 is forwarded to the operations in c1 to c4;
  -- false: a decision in c4 is forwarded to the operations in c1 to c3
  FORWARD_AT_WRITE: true;
  -- admission leaves a cycle empty four cycles after a tag writer
  TAG_WRITE_GAP: true;
  -- a demand that reaches a marked MSHR or entry in c5 clears the mark
  DEMAND_CLEARS_MARK: true;
  -- a prefetch in c5 is dropped when an MSHR or the fill buffer holds its line;
  -- false compares with the MSHRs only
  PREFETCH_SEES_FILL: true;

type
  LineId: 0..NUM_LINES-1;
  WayId: 0..NUM_WAYS-1;
  MshrId: 0..NUM_MSHRS-1;
  MshrCount: 0..NUM_MSHRS;
  PortId: 0..NUM_PORTS-1;
  ReqId: 0..NUM_REQS-1;
  ReqCount: 0..NUM_REQS;
  PrefetchCount: 0..NUM_PREFETCHES;
  Value: 0..MAX_WRITES;
  Rrpv: 0..RRPV_MAX;
  StageId: 0..LAST_STAGE;
  Delay: 0..FILL_DELAY;
  Choice: 0..NUM_PORTS+3;

  TagWay: record
    valid: boolean;
    line: LineId;
    dirty: boolean;
  end;
  SetRow: record
    tags: array [WayId] of TagWay;
    rrpv: array [WayId] of Rrpv;
  end;

  Kind: enum { OP_READ, OP_WRITE, OP_FILL, OP_PREFETCH };
  Op: record
    valid: boolean;
    kind: Kind;
    req: ReqId;
    line: LineId;
    data: Value;
    dirty: boolean;
    prefetch: boolean;
    mask_empty: boolean;
    placed: boolean;
    copy: SetRow;
    hit: boolean;
    way: WayId;
    victim: boolean;
    write_tag: boolean;
    write_rrpv: array [WayId] of boolean;
    new_row: SetRow;
  end;

  ReqState: enum { REQ_UNUSED, REQ_QUEUED, REQ_PIPE, REQ_WAITING, REQ_DONE };
  Request: record
    state: ReqState;
    port: PortId;
    line: LineId;
    write: boolean;
    low: Value;
  end;

  MshrState: enum { MSHR_FREE, MSHR_HAZARD, MSHR_READ, MSHR_COMPLETE };
  Mshr: record
    state: MshrState;
    line: LineId;
    data: Value;
    written: boolean;
    dirty: boolean;
    prefetch: boolean;
    targets: array [ReqId] of boolean;
  end;

  FillEntry: record
    valid: boolean;
    line: LineId;
    data: Value;
    dirty: boolean;
    prefetch: boolean;
    age: Delay;
  end;

  Victim: record
    busy: boolean;
    line: LineId;
    data: Value;
  end;

var
  requests: array [ReqId] of Request;
  issued: ReqCount;
  writes: Value;
  write_budget: Value;
  truth: array [LineId] of Value;
  prefetch_queued: boolean;
  prefetch_line: LineId;
  prefetches: PrefetchCount;

  pipe: array [StageId] of Op;
  tag_ram: SetRow;
  arch: SetRow;
  data_ram: array [WayId] of Value;

  mshrs: array [MshrId] of Mshr;
  mshr_reserved: MshrCount;
  fill: FillEntry;
  victim: Victim;
  victim_reserved: boolean;
  memory: array [LineId] of Value;
  finished: boolean;

-- helpers

function row_equal(a: SetRow; b: SetRow): boolean;
begin
  for w: WayId do
    if a.tags[w].valid != b.tags[w].valid then return false; endif;
    if a.tags[w].valid then
      if a.tags[w].line != b.tags[w].line | a.tags[w].dirty != b.tags[w].dirty then
        return false;
      endif;
    endif;
    if a.rrpv[w] != b.rrpv[w] then return false; endif;
  endfor;
  return true;
end;

procedure apply_writes(var row: SetRow; op: Op);
begin
  if op.write_tag then row.tags[op.way] := op.new_row.tags[op.way]; endif;
  for w: WayId do
    if op.write_rrpv[w] then row.rrpv[w] := op.new_row.rrpv[w]; endif;
  endfor;
end;

procedure forward(op: Op; last: StageId);
begin
  for s: StageId do
    if s >= 1 & s <= last & pipe[s].valid then apply_writes(pipe[s].copy, op); endif;
  endfor;
end;

function writes_tags(kind: Kind): boolean;
begin
  return kind = OP_WRITE | kind = OP_FILL;
end;

function free_mshrs(): MshrCount;
var count: MshrCount;
begin
  count := 0;
  for m: MshrId do
    if mshrs[m].state = MSHR_FREE then count := count + 1; endif;
  endfor;
  return count;
end;

function head(p: PortId; r: ReqId): boolean;
begin
  if requests[r].state != REQ_QUEUED | requests[r].port != p then return false; endif;
  for other: ReqId do
    if other < r & requests[other].state = REQ_QUEUED then
      if requests[other].port = p then return false; endif;
    endif;
  endfor;
  return true;
end;

function gap_blocks(): boolean;
begin
  -- pipe[3] moves to c4 at this edge
  return TAG_WRITE_GAP & pipe[3].valid & writes_tags(pipe[3].kind);
end;

function fill_ready(): boolean;
begin
  return fill.valid & fill.age >= FILL_DELAY & !victim.busy & !victim_reserved & !gap_blocks();
end;

function port_ready(p: PortId): boolean;
begin
  if gap_blocks() | free_mshrs() <= mshr_reserved then return false; endif;
  for r: ReqId do
    if head(p, r) then
      return !(fill.valid & fill.line = requests[r].line);
    endif;
  endfor;
  return false;
end;

function port_head(p: PortId): ReqId;
var found: ReqId;
begin
  for r: ReqId do
    if head(p, r) then found := r; endif;
  endfor;
  return found;
end;

function any_port_ready(): boolean;
begin
  for p: PortId do
    if port_ready(p) then return true; endif;
  endfor;
  return false;
end;

function prefetch_held(): boolean;
begin
  return prefetch_queued & fill.valid & fill.line = prefetch_line;
end;

function prefetch_ready(): boolean;
begin
  return prefetch_queued & !prefetch_held() & !gap_blocks() & free_mshrs() > mshr_reserved;
end;

function admission_choice(c: Choice): boolean;
begin
  -- the mask of a prefetch fill is read in c3 and may be empty
  if fill_ready() then return c = NUM_PORTS | (c = NUM_PORTS + 3 & fill.prefetch); endif;
  if any_port_ready() then return c < NUM_PORTS & port_ready(c); endif;
  if prefetch_ready() then return c = NUM_PORTS + 2; endif;
  return c = NUM_PORTS + 1;
end;

function busy(): boolean;
begin
  for s: StageId do
    if pipe[s].valid then return true; endif;
  endfor;
  for r: ReqId do
    if requests[r].state = REQ_QUEUED | requests[r].state = REQ_PIPE
       | requests[r].state = REQ_WAITING then return true; endif;
  endfor;
  return free_mshrs() != NUM_MSHRS | fill.valid | victim.busy | prefetch_queued;
end;

procedure clear_mark(var prefetch: boolean);
begin
  if DEMAND_CLEARS_MARK then prefetch := false; endif;
end;

procedure serve(r: ReqId; data: Value);
begin
  assert data >= requests[r].low "read returns data older than its serialization";
  requests[r].state := REQ_DONE;
  undefine requests[r].line;
  undefine requests[r].write;
  undefine requests[r].low;
end;

procedure retire_write(r: ReqId);
begin
  requests[r].state := REQ_DONE;
  undefine requests[r].line;
  undefine requests[r].write;
  undefine requests[r].low;
end;

-- decision in c4

procedure decide(var op: Op);
var best: WayId; best_cost: 0..RRPV_MAX*NUM_WAYS+1; cost: 0..RRPV_MAX*NUM_WAYS;
    highest: Rrpv;
begin
  assert row_equal(op.copy, arch) "operation decides on a stale copy of the set";
  op.write_tag := false;
  for w: WayId do op.write_rrpv[w] := false; endfor;
  op.new_row := arch;
  op.hit := false;
  op.victim := false;

  if op.kind = OP_FILL & op.prefetch then
    -- only a place of zero cost, without aging
    op.placed := false;
    for w: WayId do
      if !op.placed & !op.mask_empty & (!arch.tags[w].valid | arch.rrpv[w] = RRPV_MAX) then
        op.placed := true;
        op.way := w;
      endif;
    endfor;
    if op.placed then
      op.victim := arch.tags[op.way].valid & arch.tags[op.way].dirty;
      op.new_row.tags[op.way].valid := true;
      op.new_row.tags[op.way].line := op.line;
      op.new_row.tags[op.way].dirty := op.dirty;
      op.new_row.rrpv[op.way] := RRPV_PREFETCH;
      op.write_tag := true;
      op.write_rrpv[op.way] := true;
    endif;
  elsif op.kind = OP_FILL then
    op.placed := true;
    best_cost := RRPV_MAX * NUM_WAYS + 1;
    for w: WayId do
      if arch.tags[w].valid then cost := RRPV_MAX - arch.rrpv[w]; else cost := 0; endif;
      if cost < best_cost then best_cost := cost; best := w; endif;
    endfor;
    op.way := best;
    if arch.tags[best].valid then
      op.victim := arch.tags[best].dirty;
      highest := 0;
      for w: WayId do
        if arch.tags[w].valid & arch.rrpv[w] > highest then highest := arch.rrpv[w]; endif;
      endfor;
      for w: WayId do
        if w != best & arch.tags[w].valid & highest < RRPV_MAX then
          op.new_row.rrpv[w] := arch.rrpv[w] + RRPV_MAX - highest;
          op.write_rrpv[w] := true;
        endif;
      endfor;
    endif;
    op.new_row.tags[best].valid := true;
    op.new_row.tags[best].line := op.line;
    op.new_row.tags[best].dirty := op.dirty;
    op.new_row.rrpv[best] := RRPV_INSERT;
    op.write_tag := true;
    op.write_rrpv[best] := true;
  else
    for w: WayId do
      if arch.tags[w].valid & arch.tags[w].line = op.line then op.hit := true; op.way := w; endif;
    endfor;
    if op.hit & op.kind != OP_PREFETCH then
      op.new_row.rrpv[op.way] := 0;
      op.write_rrpv[op.way] := true;
      if op.kind = OP_WRITE then
        op.new_row.tags[op.way].dirty := true;
        op.write_tag := true;
      endif;
    endif;
  endif;

  apply_writes(arch, op);
  undefine op.copy;
end;

-- write stage c5: tag write, data operation, MSHR stage

procedure write_stage(var op: Op);
var found: boolean; found_mshr: MshrId; new_mshr: MshrId; value: Value;
begin
  if op.kind = OP_FILL & op.victim then
    victim.busy := true;
    victim.line := tag_ram.tags[op.way].line;
    victim.data := data_ram[op.way];
  endif;
  apply_writes(tag_ram, op);

  if op.kind = OP_FILL then
    victim_reserved := false;
    assert fill.valid & fill.line = op.line "fill-buffer entry lost before the tag write";
    assert fill.dirty = op.dirty & fill.prefetch = op.prefetch "fill-buffer entry changed after its offer";
    if op.placed then
      cover "prefetch fill placed" op.prefetch;
      data_ram[op.way] := op.data;
    else
      cover "prefetch fill dropped" true;
      assert !op.dirty "dropped prefetch fill carries write data";
    endif;
    undefine fill;
    fill.valid := false;
    return;
  endif;

  if op.kind = OP_PREFETCH then
    cover "prefetch hit" op.hit;
    if op.hit then return; endif;
    mshr_reserved := mshr_reserved - 1;
    found := false;
    for m: MshrId do
      if mshrs[m].state != MSHR_FREE & mshrs[m].line = op.line then found := true; endif;
    endfor;
    cover "prefetch dropped for a line in an MSHR" found;
    cover "prefetch dropped for a line in the fill buffer" !found & fill.valid & fill.line = op.line;
    if found | (PREFETCH_SEES_FILL & fill.valid & fill.line = op.line) then return; endif;
    for m: MshrId do
      if mshrs[m].state = MSHR_FREE then new_mshr := m; endif;
    endfor;
    mshrs[new_mshr].state := MSHR_HAZARD;
    mshrs[new_mshr].line := op.line;
    mshrs[new_mshr].written := false;
    mshrs[new_mshr].dirty := false;
    mshrs[new_mshr].prefetch := true;
    for t: ReqId do mshrs[new_mshr].targets[t] := false; endfor;
    return;
  endif;

  if op.kind = OP_WRITE then
    writes := writes + 1;
    value := writes;
    truth[op.line] := value;
  else
    requests[op.req].low := truth[op.line];
  endif;

  if op.hit then
    if op.kind = OP_WRITE then
      data_ram[op.way] := value;
      retire_write(op.req);
    else
      serve(op.req, data_ram[op.way]);
    endif;
    return;
  endif;

  mshr_reserved := mshr_reserved - 1;
  found := false;
  for m: MshrId do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = op.line then
      found := true; found_mshr := m;
    endif;
  endfor;

  if found then
    cover "prefetch mark cleared in an MSHR" mshrs[found_mshr].prefetch;
    clear_mark(mshrs[found_mshr].prefetch);
    if op.kind = OP_WRITE then
      mshrs[found_mshr].data := value;
      mshrs[found_mshr].written := true;
      mshrs[found_mshr].dirty := true;
      retire_write(op.req);
    else
      mshrs[found_mshr].targets[op.req] := true;
      requests[op.req].state := REQ_WAITING;
    endif;
  elsif fill.valid & fill.line = op.line then
    cover "prefetch mark cleared in the fill buffer" fill.prefetch;
    clear_mark(fill.prefetch);
    if op.kind = OP_WRITE then
      fill.data := value;
      fill.dirty := true;
      retire_write(op.req);
    else
      serve(op.req, fill.data);
    endif;
  else
    for m: MshrId do
      if mshrs[m].state = MSHR_FREE then new_mshr := m; endif;
    endfor;
    mshrs[new_mshr].state := MSHR_HAZARD;
    mshrs[new_mshr].line := op.line;
    mshrs[new_mshr].written := false;
    mshrs[new_mshr].dirty := false;
    mshrs[new_mshr].prefetch := false;
    for t: ReqId do mshrs[new_mshr].targets[t] := false; endfor;
    if op.kind = OP_WRITE then
      mshrs[new_mshr].data := value;
      mshrs[new_mshr].written := true;
      mshrs[new_mshr].dirty := true;
      retire_write(op.req);
    else
      mshrs[new_mshr].targets[op.req] := true;
      requests[op.req].state := REQ_WAITING;
    endif;
  endif;
end;

startstate
begin
  undefine requests;
  for r: ReqId do requests[r].state := REQ_UNUSED; endfor;
  issued := 0;
  writes := 0;
  write_budget := 0;
  for l: LineId do truth[l] := 0; memory[l] := 0; endfor;
  prefetch_queued := false;
  undefine prefetch_line;
  prefetches := 0;
  undefine pipe;
  for s: StageId do pipe[s].valid := false; endfor;
  undefine tag_ram;
  for w: WayId do
    tag_ram.tags[w].valid := false;
    tag_ram.rrpv[w] := 0;
    data_ram[w] := 0;
  endfor;
  arch := tag_ram;
  undefine mshrs;
  for m: MshrId do mshrs[m].state := MSHR_FREE; endfor;
  mshr_reserved := 0;
  undefine fill;
  fill.valid := false;
  undefine victim;
  victim.busy := false;
  victim_reserved := false;
  finished := false;
end;

-- ports, between clock edges

ruleset p: PortId; l: LineId; write: boolean do
  rule "request arrives"
    issued < NUM_REQS & (!write | write_budget < MAX_WRITES)
  ==>
  begin
    requests[issued].state := REQ_QUEUED;
    requests[issued].port := p;
    requests[issued].line := l;
    requests[issued].write := write;
    issued := issued + 1;
    if write then write_budget := write_budget + 1; endif;
  end;
endruleset;

ruleset l: LineId do
  rule "prefetch queued"
    !prefetch_queued & prefetches < NUM_PREFETCHES
  ==>
  begin
    prefetch_queued := true;
    prefetch_line := l;
    prefetches := prefetches + 1;
  end;
endruleset;

-- one clock cycle of the tag pipeline

ruleset c: Choice do
  rule "clock"
    busy() & admission_choice(c)
  ==>
  var op: Op; r: ReqId;
  begin
    -- admission sees the state at the start of the cycle
    undefine op;
    op.valid := false;
    if c = NUM_PORTS | c = NUM_PORTS + 3 then
      op.valid := true;
      op.kind := OP_FILL;
      op.mask_empty := c = NUM_PORTS + 3;
      op.line := fill.line;
      op.data := fill.data;
      op.dirty := fill.dirty;
      op.prefetch := fill.prefetch;
      victim_reserved := true;
    elsif c = NUM_PORTS + 2 then
      op.valid := true;
      op.kind := OP_PREFETCH;
      op.line := prefetch_line;
      op.prefetch := false;
      mshr_reserved := mshr_reserved + 1;
      prefetch_queued := false;
      undefine prefetch_line;
    elsif c < NUM_PORTS then
      r := port_head(c);
      op.valid := true;
      op.req := r;
      op.line := requests[r].line;
      op.prefetch := false;
      if requests[r].write then op.kind := OP_WRITE; else op.kind := OP_READ; endif;
      requests[r].state := REQ_PIPE;
      mshr_reserved := mshr_reserved + 1;
    endif;
    -- a held head is dropped whatever the other sources do
    if prefetch_held() then
      cover "prefetch held and dropped at admission" true;
      prefetch_queued := false;
      undefine prefetch_line;
    endif;
    if fill.valid & fill.age < FILL_DELAY then fill.age := fill.age + 1; endif;

    for s: StageId do
      if s < LAST_STAGE then pipe[LAST_STAGE - s] := pipe[LAST_STAGE - s - 1]; endif;
    endfor;
    pipe[0] := op;

    -- c1 reads the set before this cycle's write lands
    if pipe[1].valid then
      assert !(pipe[LAST_STAGE].valid & pipe[LAST_STAGE].write_tag) "tag RAM read and write collide";
      pipe[1].copy := tag_ram;
    endif;

    if pipe[LAST_STAGE].valid then
      write_stage(pipe[LAST_STAGE]);
      if FORWARD_AT_WRITE then forward(pipe[LAST_STAGE], 4); endif;
      undefine pipe[LAST_STAGE];
      pipe[LAST_STAGE].valid := false;
    endif;

    if pipe[4].valid then
      decide(pipe[4]);
      if !FORWARD_AT_WRITE then forward(pipe[4], 3); endif;
      -- reservations of hits are returned at the decision
      if pipe[4].kind != OP_FILL & pipe[4].hit then mshr_reserved := mshr_reserved - 1; endif;
    endif;
  end;
endruleset;

-- MSHRs, memory and the victim buffer, between clock edges

ruleset m: MshrId do
  rule "issue memory read"
    mshrs[m].state = MSHR_HAZARD & !(victim.busy & victim.line = mshrs[m].line)
  ==>
  begin
    mshrs[m].state := MSHR_READ;
  end;

  rule "memory answers"
    mshrs[m].state = MSHR_READ
  ==>
  begin
    if !mshrs[m].written then mshrs[m].data := memory[mshrs[m].line]; endif;
    mshrs[m].state := MSHR_COMPLETE;
  end;

  rule "serve targets and move to fill buffer"
    mshrs[m].state = MSHR_COMPLETE
  ==>
  begin
    for t: ReqId do
      if mshrs[m].targets[t] then
        serve(t, mshrs[m].data);
        mshrs[m].targets[t] := false;
      endif;
    endfor;
    if !fill.valid then
      fill.valid := true;
      fill.line := mshrs[m].line;
      fill.data := mshrs[m].data;
      fill.dirty := mshrs[m].dirty;
      fill.prefetch := mshrs[m].prefetch;
      fill.age := 0;
      undefine mshrs[m];
      mshrs[m].state := MSHR_FREE;
    endif;
  end;
endruleset;

rule "write-back completes"
  victim.busy
==>
begin
  memory[victim.line] := victim.data;
  undefine victim;
  victim.busy := false;
end;

rule "idle"
  !busy() & issued = NUM_REQS
==>
begin
  finished := !finished;
end;

-- ownership

function owners(l: LineId): 0..NUM_WAYS+NUM_MSHRS+1;
var count: 0..NUM_WAYS+NUM_MSHRS+1;
begin
  count := 0;
  for w: WayId do
    if tag_ram.tags[w].valid & tag_ram.tags[w].line = l then count := count + 1; endif;
  endfor;
  for m: MshrId do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = l then count := count + 1; endif;
  endfor;
  if fill.valid & fill.line = l then count := count + 1; endif;
  return count;
end;

invariant "one owner per line"
  forall l: LineId do owners(l) <= 1 endforall;

invariant "no line resident twice"
  forall w: WayId do forall v: WayId do
    !(w != v & tag_ram.tags[w].valid & tag_ram.tags[v].valid
      & tag_ram.tags[w].line = tag_ram.tags[v].line)
  endforall endforall;

invariant "a marked MSHR or entry holds no demand"
  forall m: MshrId do
    (mshrs[m].state != MSHR_FREE & mshrs[m].prefetch)
    -> (!mshrs[m].dirty & forall t: ReqId do !mshrs[m].targets[t] endforall)
  endforall
  & ((fill.valid & fill.prefetch) -> !fill.dirty);

invariant "reservations cover the operations in flight"
  mshr_reserved <= free_mshrs();

-- data

invariant "owner holds the newest data"
  forall l: LineId do
    forall w: WayId do
      (tag_ram.tags[w].valid & tag_ram.tags[w].line = l) -> data_ram[w] = truth[l]
    endforall
    & ((fill.valid & fill.line = l) -> fill.data = truth[l])
    & forall m: MshrId do
        (mshrs[m].state != MSHR_FREE & mshrs[m].line = l
         & (mshrs[m].state = MSHR_COMPLETE | mshrs[m].written))
        -> mshrs[m].data = truth[l]
      endforall
  endforall;

invariant "clean lines match memory"
  forall w: WayId do
    (tag_ram.tags[w].valid & !tag_ram.tags[w].dirty) -> memory[tag_ram.tags[w].line] = data_ram[w]
  endforall;

invariant "memory or the victim buffer is current when nothing owns the line"
  forall l: LineId do
    owners(l) = 0
    -> ((victim.busy & victim.line = l) -> victim.data = truth[l])
       & (!(victim.busy & victim.line = l) -> memory[l] = truth[l])
  endforall;

-- order

invariant "one port's requests enter the pipeline in issue order"
  forall r: ReqId do forall s: ReqId do
    (r < s & requests[r].state = REQ_QUEUED & requests[s].state != REQ_QUEUED
     & requests[s].state != REQ_UNUSED)
    -> requests[r].port != requests[s].port
  endforall endforall;
