const
  NUM_LINES: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  NUM_PORTS: 2;
  NUM_REQS: 3;
  MAX_WRITES: 2;
  NUM_PREFETCHES: 1;
  MAX_ERRORS: 1;

  -- a dirty line that is not placed takes the victim-buffer entry its fill reserved;
  -- false sends it through the separate write-back queue instead
  NOT_PLACED_TO_VICTIM: true;
  -- a line waiting in the write-back queue counts as a write-back in flight
  WBQ_IN_HAZARD: true;
  -- a demand that joins, merges into or is served from a marked MSHR or entry clears the mark
  DEMAND_CLEARS_MARK: true;
  -- a prefetch is dropped when an MSHR or the fill buffer holds its line;
  -- false compares with the MSHRs only
  PREFETCH_SEES_FILL: true;

type
  LineId: scalarset(NUM_LINES);
  WayId: 0..NUM_WAYS-1;
  MshrId: 0..NUM_MSHRS-1;
  PortId: scalarset(NUM_PORTS);
  ReqId: 0..NUM_REQS-1;
  ReqCount: 0..NUM_REQS;
  PrefetchCount: 0..NUM_PREFETCHES;
  ErrorCount: 0..MAX_ERRORS;
  Value: 0..MAX_WRITES;
  Half: 0..1;
  Data: array [Half] of Value;
  HalfMask: array [Half] of boolean;

  ReqState: enum { REQ_QUEUED, REQ_WAITING, REQ_DONE };
  Request: record
    state: ReqState;
    port: PortId;
    line: LineId;
    write: boolean;
    mask: HalfMask;
    low: Data;
  end;

  Way: record
    valid: boolean;
    line: LineId;
    dirty: boolean;
    data: Data;
  end;

  MshrState: enum { MSHR_FREE, MSHR_HAZARD, MSHR_READ, MSHR_COMPLETE };
  Mshr: record
    state: MshrState;
    line: LineId;
    data: Data;
    written: HalfMask;
    dirty: boolean;
    prefetch: boolean;
    failed: boolean;
    targets: array [ReqId] of boolean;
  end;

  Entry: record
    valid: boolean;
    line: LineId;
    data: Data;
    dirty: boolean;
  end;

  FillEntry: record
    valid: boolean;
    line: LineId;
    data: Data;
    dirty: boolean;
    prefetch: boolean;
    failed: boolean;
    offered: boolean;
  end;

  VictimState: enum { VB_FREE, VB_DATA, VB_ACK };
  Victim: record
    state: VictimState;
    line: LineId;
    data: Data;
  end;

  LineMessage: record
    valid: boolean;
    line: LineId;
  end;
  DataMessage: record
    valid: boolean;
    failed: boolean;
    data: Data;
  end;

var
  requests: array [ReqId] of Request;
  issued: ReqCount;
  writes: Value;
  write_budget: Value;
  truth: array [LineId] of Data;
  poisoned: array [LineId] of boolean;

  prefetch_queued: boolean;
  prefetch_line: LineId;
  prefetches: PrefetchCount;
  prefetch_enable: boolean;
  errors: ErrorCount;

  ways: array [WayId] of Way;
  mshrs: array [MshrId] of Mshr;
  fill: FillEntry;
  wbq: Entry;
  victim: Victim;

  memory: array [LineId] of Data;
  read_request: array [MshrId] of LineMessage;
  read_response: array [MshrId] of DataMessage;
  write_request: Entry;
  write_response: boolean;
  finished: boolean;

-- helpers

function older_queued(r: ReqId): boolean;
begin
  for other: ReqId do
    if other < r & requests[other].state = REQ_QUEUED & requests[other].port = requests[r].port
    then return true; endif;
  endfor;
  return false;
end;

function free_mshrs(): ReqCount;
var count: ReqCount;
begin
  count := 0;
  for m: MshrId do
    if mshrs[m].state = MSHR_FREE then count := count + 1; endif;
  endfor;
  return count;
end;

function write_back_pending(l: LineId): boolean;
begin
  if victim.state != VB_FREE & victim.line = l then return true; endif;
  if WBQ_IN_HAZARD & wbq.valid & wbq.line = l then return true; endif;
  return false;
end;

procedure retire(r: ReqId);
begin
  requests[r].state := REQ_DONE;
  undefine requests[r].line;
  undefine requests[r].write;
  undefine requests[r].mask;
  undefine requests[r].low;
end;

procedure check_read(r: ReqId; data: Data);
begin
  if !poisoned[requests[r].line] then
    for h: Half do
      assert data[h] >= requests[r].low[h] "read returns data older than its serialization";
    endfor;
  endif;
  retire(r);
end;

-- a failed read answers SLVERR, which carries no data to check
procedure fail_read(r: ReqId);
begin
  retire(r);
end;

procedure apply_write(r: ReqId; var data: Data);
begin
  writes := writes + 1;
  for h: Half do
    if requests[r].mask[h] then
      data[h] := writes;
      truth[requests[r].line][h] := writes;
    endif;
  endfor;
end;

procedure free_mshr(m: MshrId);
begin
  undefine mshrs[m];
  mshrs[m].state := MSHR_FREE;
end;

-- dirty lines leave through the victim-buffer entry the fill reserved
procedure evict(line: LineId; data: Data);
begin
  assert victim.state = VB_FREE "victim buffer entry was not reserved";
  victim.state := VB_DATA;
  victim.line := line;
  victim.data := data;
end;

procedure clear_mark(var prefetch: boolean);
begin
  if DEMAND_CLEARS_MARK then prefetch := false; endif;
end;

function in_flight(l: LineId): boolean;
begin
  for m: MshrId do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = l then return true; endif;
  endfor;
  return PREFETCH_SEES_FILL & fill.valid & fill.line = l;
end;

startstate
begin
  undefine requests;
  for r: ReqId do requests[r].state := REQ_DONE; endfor;
  issued := 0;
  writes := 0;
  write_budget := 0;
  for l: LineId do
    for h: Half do truth[l][h] := 0; memory[l][h] := 0; endfor;
    poisoned[l] := false;
  endfor;
  prefetch_queued := false;
  undefine prefetch_line;
  prefetches := 0;
  prefetch_enable := true;
  errors := 0;
  undefine ways;
  for w: WayId do ways[w].valid := false; endfor;
  for m: MshrId do
    free_mshr(m);
    undefine read_request[m];
    read_request[m].valid := false;
    undefine read_response[m];
    read_response[m].valid := false;
  endfor;
  undefine fill;
  fill.valid := false;
  undefine wbq;
  wbq.valid := false;
  undefine victim;
  victim.state := VB_FREE;
  undefine write_request;
  write_request.valid := false;
  write_response := false;
  finished := false;
end;

-- ports

ruleset p: PortId; l: LineId do
  rule "issue read"
    issued < NUM_REQS
  ==>
  begin
    requests[issued].state := REQ_QUEUED;
    requests[issued].port := p;
    requests[issued].line := l;
    requests[issued].write := false;
    issued := issued + 1;
  end;
endruleset;

ruleset p: PortId; l: LineId; low_half: boolean; high_half: boolean do
  rule "issue write"
    issued < NUM_REQS & write_budget < MAX_WRITES & (low_half | high_half)
  ==>
  begin
    requests[issued].state := REQ_QUEUED;
    requests[issued].port := p;
    requests[issued].line := l;
    requests[issued].write := true;
    requests[issued].mask[0] := low_half;
    requests[issued].mask[1] := high_half;
    issued := issued + 1;
    write_budget := write_budget + 1;
  end;
endruleset;

-- tag pipeline, one operation at a time

ruleset r: ReqId do
  rule "admit request"
    requests[r].state = REQ_QUEUED & !older_queued(r) & free_mshrs() > 0
    & !(fill.valid & fill.offered & fill.line = requests[r].line)
  ==>
  var line: LineId; hit: boolean; hit_way: WayId; found: boolean; found_mshr: MshrId;
      new_mshr: MshrId; is_write: boolean;
  begin
    line := requests[r].line;
    is_write := requests[r].write;
    hit := false;
    for w: WayId do
      if ways[w].valid & ways[w].line = line then hit := true; hit_way := w; endif;
    endfor;
    found := false;
    for m: MshrId do
      if mshrs[m].state != MSHR_FREE & mshrs[m].line = line then
        found := true; found_mshr := m;
      endif;
    endfor;
    if found then
      cover "prefetch mark cleared in an MSHR" mshrs[found_mshr].prefetch;
      clear_mark(mshrs[found_mshr].prefetch);
    endif;

    if hit then
      if requests[r].write then
        apply_write(r, ways[hit_way].data);
        ways[hit_way].dirty := true;
      else
        requests[r].low := truth[line];
        check_read(r, ways[hit_way].data);
      endif;
    elsif found then
      if requests[r].write then
        apply_write(r, mshrs[found_mshr].data);
        for h: Half do
          if requests[r].mask[h] then mshrs[found_mshr].written[h] := true; endif;
        endfor;
        mshrs[found_mshr].dirty := true;
        if mshrs[found_mshr].failed then poisoned[line] := true; endif;
      else
        requests[r].low := truth[line];
        requests[r].state := REQ_WAITING;
        mshrs[found_mshr].targets[r] := true;
      endif;
    elsif fill.valid & fill.line = line then
      -- admitted before the move, reaching the entry within its wait
      cover "prefetch mark cleared in the fill buffer" fill.prefetch;
      clear_mark(fill.prefetch);
      if requests[r].write then
        cover "write merged into the fill buffer" true;
        apply_write(r, fill.data);
        fill.dirty := true;
        if fill.failed then poisoned[line] := true; endif;
      elsif fill.failed then
        fail_read(r);
      else
        cover "read served from the fill buffer" true;
        requests[r].low := truth[line];
        check_read(r, fill.data);
      endif;
    else
      for m: MshrId do
        if mshrs[m].state = MSHR_FREE then new_mshr := m; endif;
      endfor;
      mshrs[new_mshr].state := MSHR_HAZARD;
      mshrs[new_mshr].line := line;
      mshrs[new_mshr].dirty := false;
      mshrs[new_mshr].prefetch := false;
      mshrs[new_mshr].failed := false;
      for t: ReqId do mshrs[new_mshr].targets[t] := false; endfor;
      for h: Half do mshrs[new_mshr].written[h] := false; endfor;
      if requests[r].write then
        apply_write(r, mshrs[new_mshr].data);
        for h: Half do
          if requests[r].mask[h] then mshrs[new_mshr].written[h] := true; endif;
        endfor;
        mshrs[new_mshr].dirty := true;
        -- a full-line write does not fetch
        if mshrs[new_mshr].written[0] & mshrs[new_mshr].written[1] then
          mshrs[new_mshr].state := MSHR_COMPLETE;
        endif;
      else
        requests[r].low := truth[line];
        requests[r].state := REQ_WAITING;
        mshrs[new_mshr].targets[r] := true;
      endif;
    endif;

    if is_write then retire(r); endif;
  end;
endruleset;

-- prefetcher, admitted as the lowest source

ruleset l: LineId do
  rule "queue prefetch"
    prefetch_enable & !prefetch_queued & prefetches < NUM_PREFETCHES
  ==>
  begin
    prefetch_queued := true;
    prefetch_line := l;
    prefetches := prefetches + 1;
  end;
endruleset;

rule "admit prefetch"
  prefetch_queued & free_mshrs() > 0
  & !(exists r: ReqId do requests[r].state = REQ_QUEUED & !older_queued(r)
      & !(fill.valid & fill.offered & fill.line = requests[r].line) endexists)
==>
var line: LineId; resident: boolean; new_mshr: MshrId;
begin
  line := prefetch_line;
  resident := false;
  for w: WayId do
    if ways[w].valid & ways[w].line = line then resident := true; endif;
  endfor;
  cover "prefetch dropped for a line in flight" !resident & in_flight(line);
  if !resident & !in_flight(line) then
    cover "prefetch takes an MSHR" true;
    for m: MshrId do
      if mshrs[m].state = MSHR_FREE then new_mshr := m; endif;
    endfor;
    mshrs[new_mshr].state := MSHR_HAZARD;
    mshrs[new_mshr].line := line;
    mshrs[new_mshr].dirty := false;
    mshrs[new_mshr].prefetch := true;
    mshrs[new_mshr].failed := false;
    for t: ReqId do mshrs[new_mshr].targets[t] := false; endfor;
    for h: Half do mshrs[new_mshr].written[h] := false; endfor;
  endif;
  prefetch_queued := false;
  undefine prefetch_line;
end;

-- clearing the enable empties the queue, and admitted prefetches complete
rule "clear prefetch enable"
  prefetch_enable
==>
begin
  cover "prefetch enable cleared with a marked MSHR" exists m: MshrId do mshrs[m].state != MSHR_FREE & mshrs[m].prefetch endexists;
  prefetch_enable := false;
  prefetch_queued := false;
  undefine prefetch_line;
end;

-- MSHRs

ruleset m: MshrId do
  rule "issue memory read"
    mshrs[m].state = MSHR_HAZARD & !write_back_pending(mshrs[m].line)
  ==>
  begin
    assert !read_request[m].valid & !read_response[m].valid "MSHR reuses a busy read ID";
    read_request[m].valid := true;
    read_request[m].line := mshrs[m].line;
    mshrs[m].state := MSHR_READ;
  end;

  rule "receive memory data"
    read_response[m].valid
  ==>
  begin
    assert mshrs[m].state = MSHR_READ "read data for an MSHR that did not ask";
    if read_response[m].failed then
      cover "prefetch read fails" mshrs[m].prefetch;
      mshrs[m].failed := true;
      for h: Half do
        if !mshrs[m].written[h] then mshrs[m].data[h] := 0; endif;
      endfor;
      if mshrs[m].dirty then poisoned[mshrs[m].line] := true; endif;
    else
      for h: Half do
        if !mshrs[m].written[h] then mshrs[m].data[h] := read_response[m].data[h]; endif;
      endfor;
    endif;
    mshrs[m].state := MSHR_COMPLETE;
    undefine read_response[m];
    read_response[m].valid := false;
  end;

  rule "serve targets"
    mshrs[m].state = MSHR_COMPLETE & exists t: ReqId do mshrs[m].targets[t] endexists
  ==>
  begin
    for t: ReqId do
      if mshrs[m].targets[t] then
        if mshrs[m].failed then fail_read(t); else check_read(t, mshrs[m].data); endif;
        mshrs[m].targets[t] := false;
      endif;
    endfor;
  end;

  rule "move to fill buffer"
    mshrs[m].state = MSHR_COMPLETE & !fill.valid
    & forall t: ReqId do !mshrs[m].targets[t] endforall
  ==>
  begin
    fill.valid := true;
    fill.line := mshrs[m].line;
    fill.data := mshrs[m].data;
    fill.dirty := mshrs[m].dirty;
    fill.prefetch := mshrs[m].prefetch;
    fill.failed := mshrs[m].failed;
    fill.offered := false;
    free_mshr(m);
  end;
endruleset;

-- end of the fill-buffer wait, after which requests to the line are held
rule "offer fill"
  fill.valid & !fill.offered
==>
begin
  fill.offered := true;
end;

-- fills reserve the victim-buffer entry at admission and place in any way

ruleset w: WayId do
  rule "fill placed"
    fill.valid & fill.offered & victim.state = VB_FREE & !(fill.failed & !fill.dirty)
  ==>
  begin
    cover "prefetch fill evicts a dirty line" fill.prefetch & ways[w].valid & ways[w].dirty;
    cover "poisoned fill placed" fill.failed;
    if ways[w].valid & ways[w].dirty then
      evict(ways[w].line, ways[w].data);
    endif;
    ways[w].valid := true;
    ways[w].line := fill.line;
    ways[w].data := fill.data;
    ways[w].dirty := fill.dirty;
    undefine fill;
    fill.valid := false;
  end;
endruleset;

rule "fill not placed"
  fill.valid & fill.offered & victim.state = VB_FREE & !wbq.valid
  & !fill.prefetch & !fill.failed
==>
begin
  if fill.dirty then
    if NOT_PLACED_TO_VICTIM then
      evict(fill.line, fill.data);
    else
      wbq.valid := true;
      wbq.line := fill.line;
      wbq.data := fill.data;
      wbq.dirty := fill.dirty;
    endif;
  endif;
  undefine fill;
  fill.valid := false;
end;

rule "prefetch fill dropped"
  fill.valid & fill.offered & fill.prefetch & !fill.failed
==>
begin
  assert !fill.dirty "dropped prefetch fill carries write data";
  cover "prefetch fill dropped" true;
  undefine fill;
  fill.valid := false;
end;

rule "failed line released"
  fill.valid & fill.offered & fill.failed & !fill.dirty
==>
begin
  cover "prefetch line released after a failed read" fill.prefetch;
  undefine fill;
  fill.valid := false;
end;

-- write-back unit

rule "accept write-back queue"
  wbq.valid & victim.state = VB_FREE
==>
begin
  evict(wbq.line, wbq.data);
  undefine wbq;
  wbq.valid := false;
end;

rule "send victim"
  victim.state = VB_DATA
==>
begin
  assert !write_request.valid & !write_response "victim entry reused before its B";
  write_request.valid := true;
  write_request.line := victim.line;
  write_request.data := victim.data;
  victim.state := VB_ACK;
end;

rule "receive B"
  write_response
==>
begin
  assert victim.state = VB_ACK "B for a victim-buffer entry that did not write";
  write_response := false;
  undefine victim;
  victim.state := VB_FREE;
end;

-- memory, read and write channels unordered

ruleset m: MshrId do
  rule "memory read"
    read_request[m].valid
  ==>
  begin
    read_response[m].valid := true;
    read_response[m].failed := false;
    read_response[m].data := memory[read_request[m].line];
    undefine read_request[m];
    read_request[m].valid := false;
  end;

  rule "memory read fails"
    read_request[m].valid & errors < MAX_ERRORS
  ==>
  begin
    errors := errors + 1;
    read_response[m].valid := true;
    read_response[m].failed := true;
    undefine read_response[m].data;
    undefine read_request[m];
    read_request[m].valid := false;
  end;
endruleset;

rule "memory write"
  write_request.valid
==>
begin
  memory[write_request.line] := write_request.data;
  undefine write_request;
  write_request.valid := false;
  write_response := true;
end;

rule "idle"
  issued = NUM_REQS & !prefetch_queued
  & forall r: ReqId do requests[r].state = REQ_DONE endforall
  & forall m: MshrId do mshrs[m].state = MSHR_FREE endforall
  & !fill.valid & !wbq.valid & victim.state = VB_FREE
==>
begin
  finished := !finished;
end;

-- ownership

invariant "no line resident twice"
  forall w: WayId do forall v: WayId do
    !(w != v & ways[w].valid & ways[v].valid & ways[w].line = ways[v].line)
  endforall endforall;

invariant "at most one MSHR or fill-buffer entry per line"
  forall m: MshrId do
    (forall n: MshrId do
       !(m != n & mshrs[m].state != MSHR_FREE & mshrs[n].state != MSHR_FREE
         & mshrs[m].line = mshrs[n].line)
     endforall)
    & !(mshrs[m].state != MSHR_FREE & fill.valid & fill.line = mshrs[m].line)
  endforall;

invariant "a resident line is not in flight"
  forall w: WayId do
    ways[w].valid
    -> (forall m: MshrId do !(mshrs[m].state != MSHR_FREE & mshrs[m].line = ways[w].line) endforall
        & !(fill.valid & fill.line = ways[w].line))
  endforall;

-- prefetch mark

invariant "a marked MSHR or entry holds no demand"
  forall m: MshrId do
    (mshrs[m].state != MSHR_FREE & mshrs[m].prefetch)
    -> (!mshrs[m].dirty & forall t: ReqId do !mshrs[m].targets[t] endforall)
  endforall
  & ((fill.valid & fill.prefetch) -> !fill.dirty);

-- data, not checked on a poisoned line

invariant "owner holds the newest data"
  forall l: LineId do
    !poisoned[l]
    -> (forall w: WayId do
          (ways[w].valid & ways[w].line = l)
          -> (ways[w].data[0] = truth[l][0] & ways[w].data[1] = truth[l][1])
        endforall
        & ((fill.valid & fill.line = l & !fill.failed)
           -> (fill.data[0] = truth[l][0] & fill.data[1] = truth[l][1]))
        & forall m: MshrId do
            (mshrs[m].state != MSHR_FREE & mshrs[m].line = l)
            -> forall h: Half do
                 (((mshrs[m].state = MSHR_COMPLETE & !mshrs[m].failed) | mshrs[m].written[h])
                  -> mshrs[m].data[h] = truth[l][h])
               endforall
          endforall)
  endforall;

invariant "clean copies match memory"
  forall w: WayId do
    (ways[w].valid & !ways[w].dirty & !poisoned[ways[w].line])
    -> (memory[ways[w].line][0] = ways[w].data[0] & memory[ways[w].line][1] = ways[w].data[1])
  endforall;

invariant "memory is current when nothing holds the line"
  forall l: LineId do
    (!poisoned[l]
     & forall w: WayId do !(ways[w].valid & ways[w].line = l) endforall
     & forall m: MshrId do !(mshrs[m].state != MSHR_FREE & mshrs[m].line = l) endforall
     & !(fill.valid & fill.line = l)
     & !(wbq.valid & wbq.line = l)
     & !(victim.state != VB_FREE & victim.line = l))
    -> (memory[l][0] = truth[l][0] & memory[l][1] = truth[l][1])
  endforall;

function owned(l: LineId): boolean;
begin
  for w: WayId do
    if ways[w].valid & ways[w].line = l then return true; endif;
  endfor;
  for m: MshrId do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = l then return true; endif;
  endfor;
  return fill.valid & fill.line = l;
end;

invariant "dirty data waiting for write-back is current"
  ((wbq.valid & !owned(wbq.line) & !poisoned[wbq.line])
   -> (wbq.data[0] = truth[wbq.line][0] & wbq.data[1] = truth[wbq.line][1]))
  & ((victim.state != VB_FREE & !owned(victim.line) & !poisoned[victim.line]
      & !(wbq.valid & wbq.line = victim.line))
     -> (victim.data[0] = truth[victim.line][0] & victim.data[1] = truth[victim.line][1]));

-- order

invariant "one port's requests pass the tag pipeline in issue order"
  forall r: ReqId do forall s: ReqId do
    (r < s & s < issued & requests[r].state = REQ_QUEUED & requests[s].state != REQ_QUEUED)
    -> requests[r].port != requests[s].port
  endforall endforall;
