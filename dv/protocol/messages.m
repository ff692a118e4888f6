-- Recall, filter, proxy, home and host-cache messages across the link

const
  NUM_REGIONS: 2;
  LINES_PER_REGION: 2;
  -- the second line of the last region is left out
  NUM_LINES: NUM_REGIONS * LINES_PER_REGION - 1;
  NUM_WAYS: 1;
  NUM_CPUS: 2;
  NUM_SECTORS: 2;
  NUM_HANDLERS: 1;
  NUM_RECALLS: 1;
  NUM_GPU_MSHRS: 2;
  NUM_CLIENT_MSHRS: 1;
  NUM_PROXY_WRITES: 1;
  CHANNEL_DEPTH: 1;
  -- CPU writes and ownership requests go to lines below BUSY_LINES, GPU
  -- accesses to lines below GPU_LINES, and every line sees CPU reads
  BUSY_LINES: 1;
  GPU_LINES: 1;
  -- GPU reads of a line overlap, and the client chains a miss entry behind
  -- the open one of the line; the home may fail up to CLIENT_ERRORS reads
  CLIENT_FOLLOW_UPS: false;
  CLIENT_ERRORS: 0;
  -- a read that cannot proceed parks in a free miss entry and leaves the
  -- request channel, rather than waiting at its head (needs two entries)
  CLIENT_PARKS: false;
  -- outcomes of a client read
  READ_WAITS: 0;
  READ_HITS: 1;
  READ_MISSES: 2;
  READ_FOLLOWS: 3;

  -- decisions under test (false reproduces the failing case)
  FIVE_CHANNELS: true;
  RDUNIQUE_RETURNS_DIRTY: true;
  RECALL_WAITS_FOR_ANSWERS: true;
  GPU_HOLDS_LINE: true;
  RECALL_TAKES_HOME_DATA: true;
  ERROR_HANDS_OVER: true;
  ALLOW_DRAIN: false;

type
  Line: 0..NUM_LINES - 1;
  Region: 0..NUM_REGIONS - 1;
  Offset: 0..LINES_PER_REGION - 1;
  Way: 0..NUM_WAYS - 1;
  Cpu: 0..NUM_CPUS - 1;
  Requester: 0..NUM_CPUS;          -- NUM_CPUS stands for the client cache
  Sector: 0..NUM_SECTORS - 1;
  Value: 0..1;                     -- 1 holds the last write, 0 is stale
  HandlerId: 0..NUM_HANDLERS - 1;
  RecallId: 0..NUM_RECALLS - 1;
  ClientMshrId: 0..NUM_CLIENT_MSHRS - 1;
  ClientMshrLink: 0..NUM_CLIENT_MSHRS;  -- NUM_CLIENT_MSHRS stands for none
  GpuCount: 0..NUM_GPU_MSHRS;

  Moesi: enum { I, S, E, O, M };
  Direction: enum { D2H, H2D };
  Channel: enum { REQ, WRT, SNP, RSP, DAT };
  Kind: enum {
    ReadSectors, WriteSectors, Recall, MemReadData, MemClaimDone, MemWriteDone,
    ReadData, WriteDone, RecallAck, MemRead, MemClaim, MemWrite
  };

  SectorData: array [Sector] of Value;
  SectorFlags: array [Sector] of boolean;

  Message: record
    kind: Kind;
    line: Line;
    region: Region;
    sector: Sector;
    full: boolean;
    mask: SectorFlags;
    data: SectorData;
    early: boolean;
  end;

  Slot: 0..CHANNEL_DEPTH - 1;
  QueueId: 0..9;

  -- device agent
  FilterState: enum { FInvalid, FValid, FRecalling };
  FilterEntry: record
    state: FilterState;
    region: Region;
    present: array [Offset] of boolean;
  end;

  HandlerState: enum { HIdle, HLookup, HParked, HAnswer };
  Handler: record
    state: HandlerState;
    line: Line;
    claim: boolean;
    inserted: boolean;
    data: SectorData;
  end;

  RecallState: enum { RIdle, RWaitAnswers, RSent };
  RecallTracker: record
    state: RecallState;
    way: Way;
    region: Region;
    waitfor: array [HandlerId] of boolean;
  end;

  L1Line: record
    valid: boolean;
    data: SectorData;
  end;

  -- host side
  CacheLine: record
    state: Moesi;
    data: SectorData;
  end;

  ClientLine: record
    state: Moesi;
    valid: SectorFlags;
    dirty: SectorFlags;
    data: SectorData;
  end;

  -- CParked holds a read that cannot proceed yet, off the request channel
  ClientMshrState: enum { CIdle, CParked, CIssue, CWaitHome, CAnswer };
  ClientMshr: record
    state: ClientMshrState;
    line: Line;
    write: boolean;
    sector: Sector;
    full: boolean;
    value: Value;
    errored: boolean;
    ahead: ClientMshrLink;
    -- the entry's own view of the line, from which its completion writes it
    present: boolean;
    held: SectorFlags;
    held_dirty: SectorFlags;
  end;

  HomeState: enum { HomeIdle, HomeNeedMemory, HomeWaitMemory };
  Forward: record
    valid: boolean;
    dirty: boolean;
    data: Value;
  end;
  HomeLine: record
    state: HomeState;
    requester: Requester;
    unique: boolean;
    claim: boolean;
    value: Value;
    need: SectorFlags;
    forward: array [Sector] of Forward;
  end;

  ProxyWrite: record
    line: Line;
    sent: boolean;
    mask: SectorFlags;
    data: SectorData;
  end;

  HostRecallState: enum { HRIdle, HRWaitAnswers, HRLines, HRWaitWrites };
  HostRecall: record
    state: HostRecallState;
    region: Region;
    remaining: array [Offset] of boolean;
  end;

var
  queue: array [QueueId] of array [Slot] of Message;
  queue_count: array [QueueId] of 0..CHANNEL_DEPTH;

  filter: array [Way] of FilterEntry;
  handler: array [HandlerId] of Handler;
  recall: array [RecallId] of RecallTracker;
  victim_waiting: boolean;
  gddr: array [Line] of SectorData;
  l1: array [Line] of L1Line;
  gpu_pending: array [Line] of GpuCount;
  gpu_writes: array [Line] of GpuCount;
  overtaken: array [Line] of boolean;

  cpu: array [Cpu] of array [Line] of CacheLine;
  cpu_busy: array [Cpu] of boolean;
  client: array [Line] of ClientLine;
  client_mshr: array [ClientMshrId] of ClientMshr;
  client_errors: 0..CLIENT_ERRORS;
  home: array [Line] of HomeLine;
  proxy_write_count: 0..NUM_PROXY_WRITES;
  proxy_write: array [0..NUM_PROXY_WRITES - 1] of ProxyWrite;
  host_recall: array [RecallId] of HostRecall;

------------------------------------------------------------------------
-- link helpers

function channel_of(k: Kind): Channel;
begin
  switch k
  case ReadSectors, MemRead, MemClaim:
    return REQ;
  case WriteSectors, MemWrite:
    if FIVE_CHANNELS then return WRT; else return DAT; endif;
  case Recall:
    return SNP;
  case MemReadData, ReadData:
    return DAT;
  else
    return RSP;
  endswitch;
end;

function qid(d: Direction; c: Channel): QueueId;
var n: 0..4;
begin
  switch c
  case REQ: n := 0;
  case WRT: n := 1;
  case SNP: n := 2;
  case RSP: n := 3;
  case DAT: n := 4;
  endswitch;
  if d = D2H then return n; else return n + 5; endif;
end;

function has_room(d: Direction; k: Kind): boolean;
begin
  return queue_count[qid(d, channel_of(k))] < CHANNEL_DEPTH;
end;

procedure send(d: Direction; m: Message);
var c: Channel;
begin
  c := channel_of(m.kind);
  assert queue_count[qid(d, c)] < CHANNEL_DEPTH "send without credit";
  queue[qid(d, c)][queue_count[qid(d, c)]] := m;
  queue_count[qid(d, c)] := queue_count[qid(d, c)] + 1;
end;

procedure pop(d: Direction; c: Channel);
begin
  for i: 0..CHANNEL_DEPTH - 1 do
    if i + 1 < queue_count[qid(d, c)] then
      queue[qid(d, c)][i] := queue[qid(d, c)][i + 1];
    endif;
  endfor;
  queue_count[qid(d, c)] := queue_count[qid(d, c)] - 1;
  undefine queue[qid(d, c)][queue_count[qid(d, c)]];
end;

function head_is(d: Direction; c: Channel; k: Kind): boolean;
begin
  return queue_count[qid(d, c)] > 0 & queue[qid(d, c)][0].kind = k;
end;

procedure new_message(var m: Message; k: Kind; l: Line);
begin
  undefine m;
  m.kind := k;
  m.line := l;
  m.early := false;
end;

------------------------------------------------------------------------
-- filter helpers

function region_of(l: Line): Region;
begin
  return l / LINES_PER_REGION;
end;

function offset_of(l: Line): Offset;
begin
  return l % LINES_PER_REGION;
end;

function line_of(r: Region; o: Offset): Line;
begin
  return r * LINES_PER_REGION + o;
end;

function host_held(l: Line): boolean;
begin
  return exists w: Way do
    filter[w].state != FInvalid & filter[w].region = region_of(l) &
    filter[w].present[offset_of(l)]
  endexists;
end;

function recall_in_set(): boolean;
begin
  return exists w: Way do filter[w].state = FRecalling endexists;
end;

function free_recall(): boolean;
begin
  return exists r: RecallId do recall[r].state = RIdle endexists;
end;

procedure start_recall(w: Way);
var done: boolean;
begin
  done := false;
  for r: RecallId do
    if !done & recall[r].state = RIdle then
      done := true;
      filter[w].state := FRecalling;
      recall[r].state := RWaitAnswers;
      recall[r].way := w;
      recall[r].region := filter[w].region;
      for h: HandlerId do
        recall[r].waitfor[h] := handler[h].state = HAnswer & handler[h].inserted &
                                region_of(handler[h].line) = filter[w].region;
      endfor;
    endif;
  endfor;
  assert done "no recall tracker";
end;

------------------------------------------------------------------------
-- host helpers

function client_holds(l: Line): boolean;
begin
  return client[l].state != I;
end;

function any_host_copy(l: Line): boolean;
begin
  return client_holds(l) | exists c: Cpu do cpu[c][l].state != I endexists;
end;

function client_dirty(l: Line): boolean;
begin
  return client[l].state != I &
         exists s: Sector do client[l].valid[s] & client[l].dirty[s] endexists;
end;

function proxy_room(): boolean;
begin
  return proxy_write_count < NUM_PROXY_WRITES;
end;

function proxy_writes_to_region(r: Region): boolean;
begin
  return exists i: 0..NUM_PROXY_WRITES - 1 do
    i < proxy_write_count & region_of(proxy_write[i].line) = r
  endexists;
end;

function proxy_write_to_line(l: Line): boolean;
begin
  return exists i: 0..NUM_PROXY_WRITES - 1 do
    i < proxy_write_count & proxy_write[i].line = l
  endexists;
end;

-- posted write; the home is acknowledged once the proxy holds it
procedure post_write(l: Line; mask: SectorFlags; data: SectorData);
begin
  assert proxy_room() "proxy write buffer full";
  undefine proxy_write[proxy_write_count];
  proxy_write[proxy_write_count].line := l;
  proxy_write[proxy_write_count].sent := false;
  proxy_write[proxy_write_count].mask := mask;
  for s: Sector do
    if mask[s] then
      proxy_write[proxy_write_count].data[s] := data[s];
    endif;
  endfor;
  proxy_write_count := proxy_write_count + 1;
end;

-- the line leaves the client; open miss entries of the line lose their sectors
procedure client_drop(l: Line);
begin
  undefine client[l];
  client[l].state := I;
  for m: ClientMshrId do
    if (client_mshr[m].state = CIssue | client_mshr[m].state = CWaitHome) &
       client_mshr[m].line = l then
      client_mshr[m].present := false;
      for s: Sector do
        client_mshr[m].held[s] := false;
        client_mshr[m].held_dirty[s] := false;
      endfor;
    endif;
  endfor;
end;

procedure client_writeback(l: Line);
var mask: SectorFlags;
begin
  for s: Sector do
    mask[s] := client[l].valid[s] & client[l].dirty[s];
  endfor;
  if exists s: Sector do mask[s] endexists then
    post_write(l, mask, client[l].data);
  endif;
  client_drop(l);
end;

procedure cpu_invalidate(c: Cpu; l: Line);
begin
  undefine cpu[c][l];
  cpu[c][l].state := I;
end;

function writeback_needed(l: Line; q: Requester; unique: boolean): boolean;
begin
  return q != NUM_CPUS & !unique & client[l].state != I & client[l].state != S &
         client_dirty(l);
end;

-- a write leaves every other copy of the sector stale
procedure make_stale(l: Line; s: Sector);
begin
  gddr[l][s] := 0;
  if l1[l].valid then l1[l].data[s] := 0; endif;
  for c: Cpu do
    if cpu[c][l].state != I then cpu[c][l].data[s] := 0; endif;
  endfor;
  if client[l].state != I & client[l].valid[s] then client[l].data[s] := 0; endif;
  for q: QueueId do
    for i: Slot do
      if i < queue_count[q] then
        if queue[q][i].line = l &
           (queue[q][i].kind = MemReadData |
            queue[q][i].kind = MemWrite & queue[q][i].mask[s]) then
          queue[q][i].data[s] := 0;
        endif;
      endif;
    endfor;
  endfor;
  if home[l].state != HomeIdle then
    if home[l].forward[s].valid then home[l].forward[s].data := 0; endif;
  endif;
  for i: 0..NUM_PROXY_WRITES - 1 do
    if i < proxy_write_count then
      if proxy_write[i].line = l & proxy_write[i].mask[s] then
        proxy_write[i].data[s] := 0;
      endif;
    endif;
  endfor;
  for h: HandlerId do
    if handler[h].state = HAnswer then
      if handler[h].line = l & !handler[h].claim then handler[h].data[s] := 0; endif;
    endif;
  endfor;
end;

procedure client_merge(l: Line; s: Sector; full: boolean);
var base: Value;
begin
  assert client[l].state = M | client[l].state = E "client write without ownership";
  assert !overtaken[l] "GPU write performed after a later GPU write";
  if full then
    base := 1;
  else
    assert client[l].valid[s] "partial write merged onto a missing sector";
    base := client[l].data[s];
  endif;
  make_stale(l, s);
  client[l].data[s] := base;
  client[l].valid[s] := true;
  client[l].dirty[s] := true;
  client[l].state := M;
end;

-- a retiring entry hands its follow-up the line after its fill, or after an
-- error Comp the line as it was
procedure client_retire(e: ClientMshrId);
var l: Line;
begin
  l := client_mshr[e].line;
  for f: ClientMshrId do
    if (client_mshr[f].state = CIssue | client_mshr[f].state = CWaitHome) &
       client_mshr[f].ahead = e then
      client_mshr[f].ahead := NUM_CLIENT_MSHRS;
      if !client_mshr[e].errored then
        client_mshr[f].present := client[l].state != I;
        for s: Sector do
          client_mshr[f].held[s] := client[l].state != I & client[l].valid[s];
          client_mshr[f].held_dirty[s] := client[l].state != I & client[l].valid[s] &
                                          client[l].dirty[s];
        endfor;
      elsif ERROR_HANDS_OVER then
        client_mshr[f].present := client_mshr[e].present;
        client_mshr[f].held := client_mshr[e].held;
        client_mshr[f].held_dirty := client_mshr[e].held_dirty;
      endif;
    endif;
  endfor;
  undefine client_mshr[e].ahead;
  undefine client_mshr[e].present;
  undefine client_mshr[e].held;
  undefine client_mshr[e].held_dirty;
end;

------------------------------------------------------------------------
-- home: serializes each line, snoops the caches atomically

procedure home_complete(l: Line; memory_valid: boolean; memory: SectorData);
var q: Requester;
var others: boolean;
var dirty: boolean;
var e: ClientMshrLink;
var result: ClientLine;
begin
  q := home[l].requester;

  if q < NUM_CPUS then
    others := exists c: Cpu do c != q & cpu[c][l].state != I endexists | client_holds(l);
    dirty := exists s: Sector do home[l].forward[s].dirty endexists;
    if home[l].claim then
      for s: Sector do
        make_stale(l, s);
        cpu[q][l].data[s] := 1;
      endfor;
      cpu[q][l].state := M;
    else
      if cpu[q][l].state = I then
        for s: Sector do
          if home[l].forward[s].valid then
            cpu[q][l].data[s] := home[l].forward[s].data;
          else
            assert memory_valid "cpu fill without data";
            cpu[q][l].data[s] := memory[s];
          endif;
        endfor;
      endif;
      if home[l].unique then
        if dirty | cpu[q][l].state = O then
          cpu[q][l].state := M;
        else
          cpu[q][l].state := E;
        endif;
      else
        if others then
          cpu[q][l].state := S;
        else
          cpu[q][l].state := E;
        endif;
      endif;
    endif;
    cpu_busy[q] := false;

  else
    others := exists c: Cpu do cpu[c][l].state != I endexists;
    e := NUM_CLIENT_MSHRS;
    for m: ClientMshrId do
      if client_mshr[m].state = CWaitHome & client_mshr[m].line = l then e := m; endif;
    endfor;
    assert e != NUM_CLIENT_MSHRS "client fill with no miss entry";

    -- the completion writes the line from the entry's own view of it
    undefine result;
    if client_mshr[e].present & client[l].state != I then
      result.state := client[l].state;
      for s: Sector do
        result.valid[s] := client_mshr[e].held[s];
        result.dirty[s] := client_mshr[e].held[s] & client_mshr[e].held_dirty[s];
        if client_mshr[e].held[s] then
          assert client[l].valid[s] "miss entry holds a sector the line lacks";
          result.data[s] := client[l].data[s];
        endif;
      endfor;
    else
      result.state := I;
    endif;

    for s: Sector do
      if home[l].forward[s].valid then
        result.dirty[s] := home[l].forward[s].dirty |
                          (result.state != I & result.valid[s] & result.dirty[s]);
        result.valid[s] := true;
        result.data[s] := home[l].forward[s].data;
      elsif home[l].need[s] & !(result.state != I & result.valid[s]) then
        assert memory_valid "client fill without data";
        result.valid[s] := true;
        result.dirty[s] := false;
        result.data[s] := memory[s];
      elsif result.state = I then
        result.valid[s] := false;
        result.dirty[s] := false;
        undefine result.data[s];
      endif;
    endfor;
    dirty := exists s: Sector do result.valid[s] & result.dirty[s] endexists;
    if home[l].unique then
      if dirty | result.state = O then
        result.state := M;
      elsif result.state != M then
        result.state := E;
      endif;
    elsif result.state = I then
      if others then result.state := S; else result.state := E; endif;
    endif;

    if client[l].state != I then
      for s: Sector do
        assert !client[l].valid[s] | result.valid[s] & (result.dirty[s] | !client[l].dirty[s])
          "client completion drops a sector the line holds";
      endfor;
    endif;
    client[l] := result;

    -- the fill goes straight to the waiting request, so a later snoop cannot take it
    client_mshr[e].state := CAnswer;
    if client_mshr[e].write then
      client_merge(l, client_mshr[e].sector, client_mshr[e].full);
    else
      assert client[l].valid[client_mshr[e].sector] "client fill lost sector";
      client_mshr[e].value := client[l].data[client_mshr[e].sector];
      assert client_mshr[e].value = 1 "client fill returns stale data";
    endif;
    client_retire(e);
  endif;

  undefine home[l];
  home[l].state := HomeIdle;
end;

procedure home_start(l: Line; q: Requester; unique: boolean; claim: boolean;
                     value: Value; need: SectorFlags);
var held: boolean;
var missing: boolean;
var nothing: SectorData;
begin
  held := any_host_copy(l);
  undefine home[l];
  home[l].state := HomeNeedMemory;
  home[l].requester := q;
  home[l].unique := unique;
  home[l].claim := claim;
  if claim then home[l].value := value; endif;
  home[l].need := need;
  for s: Sector do
    home[l].forward[s].valid := false;
    home[l].forward[s].dirty := false;
  endfor;

  -- snoop the other CPU caches
  for c: Cpu do
    if c != q & cpu[c][l].state != I then
      switch cpu[c][l].state
      case M, O:
        for s: Sector do
          if unique then
            if q < NUM_CPUS | need[s] | RDUNIQUE_RETURNS_DIRTY then
              home[l].forward[s].valid := true;
              home[l].forward[s].dirty := true;
              home[l].forward[s].data := cpu[c][l].data[s];
            endif;
          elsif q < NUM_CPUS | need[s] then
            home[l].forward[s].valid := true;
            home[l].forward[s].data := cpu[c][l].data[s];
          endif;
        endfor;
        if unique then cpu_invalidate(c, l); else cpu[c][l].state := O; endif;
      case E:
        for s: Sector do
          if q < NUM_CPUS | need[s] then
            home[l].forward[s].valid := true;
            home[l].forward[s].data := cpu[c][l].data[s];
          endif;
        endfor;
        if unique then cpu_invalidate(c, l); else cpu[c][l].state := S; endif;
      case S:
        if unique then cpu_invalidate(c, l); endif;
      endswitch;
    endif;
  endfor;

  -- snoop the client cache
  if q != NUM_CPUS & client[l].state != I then
    if unique then
      for s: Sector do
        if client[l].valid[s] & client[l].dirty[s] then
          home[l].forward[s].valid := true;
          home[l].forward[s].dirty := true;
          home[l].forward[s].data := client[l].data[s];
        endif;
      endfor;
      client_drop(l);
    elsif client[l].state != S then
      -- a partial owner writes back and the read goes to memory behind it
      client_writeback(l);
    endif;
  endif;

  -- what still has to come from memory
  missing := false;
  for s: Sector do
    if q < NUM_CPUS then
      if !claim & cpu[q][l].state = I & !home[l].forward[s].valid then
        missing := true;
      endif;
    else
      if need[s] & !(client[l].state != I & client[l].valid[s]) &
         !home[l].forward[s].valid then
        missing := true;
      endif;
    endif;
  endfor;

  if missing then
    home[l].state := HomeNeedMemory;
    home[l].claim := claim;
    home[l].need := need;
    for s: Sector do
      if q < NUM_CPUS then home[l].need[s] := !claim; endif;
    endfor;
  elsif !held then
    -- ownership of an unheld device line must still reach the filter
    home[l].state := HomeNeedMemory;
    for s: Sector do home[l].need[s] := false; endfor;
  else
    home_complete(l, false, nothing);
  endif;
end;

function needs_memory_read(l: Line): boolean;
begin
  return exists s: Sector do home[l].need[s] endexists;
end;

procedure fabric_recall(l: Line);
var mask: SectorFlags;
var data: SectorData;
begin
  for c: Cpu do
    if cpu[c][l].state = M | cpu[c][l].state = O then
      for s: Sector do mask[s] := true; endfor;
      post_write(l, mask, cpu[c][l].data);
    endif;
    cpu_invalidate(c, l);
  endfor;
  if client[l].state != I then
    client_writeback(l);
  endif;

  -- data the home took from a snooped cache goes back to memory and is read again
  if RECALL_TAKES_HOME_DATA & home[l].state != HomeIdle then
    for s: Sector do
      mask[s] := home[l].forward[s].valid & home[l].forward[s].dirty;
      if mask[s] then data[s] := home[l].forward[s].data; else undefine data[s]; endif;
    endfor;
    if exists s: Sector do mask[s] endexists then
      post_write(l, mask, data);
    endif;
    for s: Sector do
      if home[l].forward[s].valid then
        home[l].need[s] := true;
        home[l].forward[s].valid := false;
        home[l].forward[s].dirty := false;
        undefine home[l].forward[s].data;
      endif;
    endfor;
  endif;
end;

function home_holds_dirty(l: Line): boolean;
begin
  return home[l].state != HomeIdle &
         exists s: Sector do home[l].forward[s].valid & home[l].forward[s].dirty endexists;
end;

function fabric_recall_room(l: Line): boolean;
var writes: 0..3;
begin
  writes := 0;
  if client_dirty(l) then writes := writes + 1; endif;
  if exists c: Cpu do cpu[c][l].state = M | cpu[c][l].state = O endexists then
    writes := writes + 1;
  endif;
  if RECALL_TAKES_HOME_DATA & home_holds_dirty(l) then writes := writes + 1; endif;
  return proxy_write_count + writes <= NUM_PROXY_WRITES;
end;

------------------------------------------------------------------------
-- start state

startstate "reset"
  for d: Direction do
    for c: Channel do
      queue_count[qid(d, c)] := 0;
      undefine queue[qid(d, c)];
    endfor;
  endfor;

  for w: Way do
    undefine filter[w];
    filter[w].state := FInvalid;
  endfor;
  for h: HandlerId do
    undefine handler[h];
    handler[h].state := HIdle;
  endfor;
  for r: RecallId do
    undefine recall[r];
    recall[r].state := RIdle;
    undefine host_recall[r];
    host_recall[r].state := HRIdle;
  endfor;
  victim_waiting := false;

  for l: Line do
    for s: Sector do
      gddr[l][s] := 1;
      -- every copy starts out current
    endfor;
    undefine l1[l];
    l1[l].valid := false;
    gpu_pending[l] := 0;
    gpu_writes[l] := 0;
    overtaken[l] := false;
    for c: Cpu do
      cpu_invalidate(c, l);
    endfor;
    undefine client[l];
    client[l].state := I;
    undefine home[l];
    home[l].state := HomeIdle;
  endfor;

  for c: Cpu do cpu_busy[c] := false; endfor;
  for m: ClientMshrId do
    undefine client_mshr[m];
    client_mshr[m].state := CIdle;
  endfor;
  client_errors := 0;
  proxy_write_count := 0;
  undefine proxy_write;
endstartstate;

------------------------------------------------------------------------
-- GPU

function gpu_may_issue(l: Line): boolean;
var total: 0..NUM_GPU_MSHRS * NUM_LINES;
begin
  total := 0;
  for x: Line do total := total + gpu_pending[x]; endfor;
  return (gpu_pending[l] = 0 | !GPU_HOLDS_LINE) & total < NUM_GPU_MSHRS;
end;

-- reads through the link overlap as they do for CPU memory; writes still hold the line
function gpu_may_read_through(l: Line): boolean;
var total: 0..NUM_GPU_MSHRS * NUM_LINES;
begin
  total := 0;
  for x: Line do total := total + gpu_pending[x]; endfor;
  if CLIENT_FOLLOW_UPS then
    return gpu_writes[l] = 0 & total < NUM_GPU_MSHRS;
  else
    return gpu_may_issue(l);
  endif;
end;

ruleset l: Line do
  rule "gpu read from gddr"
    l < GPU_LINES & gpu_may_issue(l) & !host_held(l)
  ==>
  begin
    for s: Sector do
      assert gddr[l][s] = 1 "gpu read of stale gddr";
    endfor;
    l1[l].valid := true;
    l1[l].data := gddr[l];
  endrule;

  ruleset s: Sector do
    rule "gpu read through link"
      l < GPU_LINES & gpu_may_read_through(l) & host_held(l) & has_room(D2H, ReadSectors)
    ==>
    var m: Message;
    begin
      new_message(m, ReadSectors, l);
      m.sector := s;
      send(D2H, m);
      gpu_pending[l] := gpu_pending[l] + 1;
    endrule;

    ruleset full: boolean do
      rule "gpu write to gddr"
        l < GPU_LINES & gpu_may_issue(l) & !host_held(l)
      ==>
      var base: Value;
      begin
        if full then base := 1; else base := gddr[l][s]; endif;
        make_stale(l, s);
        gddr[l][s] := base;
        if l1[l].valid then l1[l].data[s] := base; endif;
        if gpu_writes[l] > 0 then overtaken[l] := true; endif;
      endrule;

      rule "gpu write through link"
        l < GPU_LINES & gpu_may_issue(l) & host_held(l) & has_room(D2H, WriteSectors)
      ==>
      var m: Message;
      begin
        new_message(m, WriteSectors, l);
        m.sector := s;
        m.full := full;
        send(D2H, m);
        gpu_pending[l] := gpu_pending[l] + 1;
        gpu_writes[l] := gpu_writes[l] + 1;
      endrule;
    endruleset;
  endruleset;
endruleset;

rule "device takes ReadData"
  queue_count[qid(H2D, DAT)] > 0 & queue[qid(H2D, DAT)][0].kind = ReadData
==>
var l: Line;
begin
  l := queue[qid(H2D, DAT)][0].line;
  assert gpu_pending[l] > 0 "ReadData with no read outstanding";
  gpu_pending[l] := gpu_pending[l] - 1;
  pop(H2D, DAT);
endrule;

rule "device takes WriteDone"
  head_is(H2D, RSP, WriteDone)
==>
var l: Line;
begin
  l := queue[qid(H2D, RSP)][0].line;
  assert gpu_writes[l] > 0 "WriteDone with no write outstanding";
  gpu_pending[l] := gpu_pending[l] - 1;
  gpu_writes[l] := gpu_writes[l] - 1;
  if gpu_writes[l] = 0 then overtaken[l] := false; endif;
  pop(H2D, RSP);
endrule;

------------------------------------------------------------------------
-- host-request handler and filter

ruleset h: HandlerId do
  rule "handler takes MemRead or MemClaim"
    handler[h].state = HIdle &
    (head_is(H2D, REQ, MemRead) | head_is(H2D, REQ, MemClaim))
  ==>
  begin
    handler[h].state := HLookup;
    handler[h].line := queue[qid(H2D, REQ)][0].line;
    handler[h].claim := queue[qid(H2D, REQ)][0].kind = MemClaim;
    handler[h].inserted := false;
    pop(H2D, REQ);
  endrule;

  rule "handler filter operation"
    handler[h].state = HLookup
  ==>
  var l: Line;
  var r: Region;
  var found: boolean;
  var parked: boolean;
  begin
    l := handler[h].line;
    r := region_of(l);
    found := false;
    parked := false;

    for w: Way do
      if filter[w].state != FInvalid & filter[w].region = r then
        found := true;
        if filter[w].state = FRecalling then
          parked := true;
        else
          filter[w].present[offset_of(l)] := true;
        endif;
      endif;
    endfor;

    if !found then
      for w: Way do
        if !found & filter[w].state = FInvalid then
          found := true;
          filter[w].state := FValid;
          filter[w].region := r;
          for o: Offset do filter[w].present[o] := false; endfor;
          filter[w].present[offset_of(l)] := true;
        endif;
      endfor;
    endif;

    if !found then
      parked := true;
    endif;

    if parked then
      handler[h].state := HParked;
      undefine handler[h].data;
    else
      -- presence set; now L1 invalidation and the GDDR read
      handler[h].inserted := true;
      undefine l1[l];
      l1[l].valid := false;
      handler[h].state := HAnswer;
      if handler[h].claim then
        undefine handler[h].data;
      else
        handler[h].data := gddr[l];
      endif;
    endif;
  endrule;

  rule "handler answers"
    handler[h].state = HAnswer &
    (handler[h].claim & has_room(D2H, MemClaimDone) |
     !handler[h].claim & has_room(D2H, MemReadData))
  ==>
  var m: Message;
  begin
    if handler[h].claim then
      new_message(m, MemClaimDone, handler[h].line);
    else
      new_message(m, MemReadData, handler[h].line);
      m.data := handler[h].data;
    endif;
    send(D2H, m);
    for r: RecallId do
      if recall[r].state = RWaitAnswers then
        recall[r].waitfor[h] := false;
      endif;
    endfor;
    undefine handler[h];
    handler[h].state := HIdle;
  endrule;
endruleset;

-- full set with no recall under way: start one, or queue the set
ruleset w: Way do
  rule "filter picks victim"
    filter[w].state = FValid & !recall_in_set() &
    (exists w2: Way do filter[w2].state = FInvalid endexists) = false &
    (exists h: HandlerId do handler[h].state = HParked endexists) &
    free_recall()
  ==>
  begin
    victim_waiting := false;
    start_recall(w);
  endrule;

  rule "maintenance drain recalls entry"
    ALLOW_DRAIN & filter[w].state = FValid & !recall_in_set() & free_recall()
  ==>
  begin
    start_recall(w);
  endrule;
endruleset;

rule "filter queues set for a recall tracker"
  !victim_waiting & !free_recall() & !recall_in_set() &
  (exists h: HandlerId do handler[h].state = HParked endexists)
==>
begin
  victim_waiting := true;
endrule;

ruleset r: RecallId do
  rule "device sends Recall"
    recall[r].state = RWaitAnswers &
    (forall h: HandlerId do !recall[r].waitfor[h] endforall) &
    has_room(D2H, Recall)
  ==>
  var m: Message;
  var w: Way;
  begin
    w := recall[r].way;
    new_message(m, Recall, line_of(recall[r].region, 0));
    m.region := recall[r].region;
    for o: Offset do m.mask[o] := filter[w].present[o]; endfor;

    -- answers already on the link are ahead of this Recall
    for c: Channel do
      for i: 0..CHANNEL_DEPTH - 1 do
        if i < queue_count[qid(D2H, c)] then
          if (queue[qid(D2H, c)][i].kind = MemReadData |
              queue[qid(D2H, c)][i].kind = MemClaimDone) &
             region_of(queue[qid(D2H, c)][i].line) = recall[r].region then
            queue[qid(D2H, c)][i].early := true;
          endif;
        endif;
      endfor;
    endfor;

    send(D2H, m);
    recall[r].state := RSent;
    undefine recall[r].waitfor;
  endrule;
endruleset;

rule "device takes RecallAck"
  head_is(H2D, RSP, RecallAck)
==>
var g: Region;
var found: boolean;
begin
  g := queue[qid(H2D, RSP)][0].region;
  found := false;
  for r: RecallId do
    if !found & recall[r].state = RSent & recall[r].region = g then
      found := true;
      undefine filter[recall[r].way];
      filter[recall[r].way].state := FInvalid;
      undefine recall[r];
      recall[r].state := RIdle;
    endif;
  endfor;
  assert found "RecallAck with no recall outstanding";
  pop(H2D, RSP);

  for h: HandlerId do
    if handler[h].state = HParked then
      handler[h].state := HLookup;
    endif;
  endfor;
  victim_waiting := false;
endrule;

rule "device takes MemWrite"
  queue_count[qid(H2D, channel_of(MemWrite))] > 0 &
  queue[qid(H2D, channel_of(MemWrite))][0].kind = MemWrite &
  has_room(D2H, MemWriteDone)
==>
var m: Message;
var l: Line;
var c: Channel;
begin
  c := channel_of(MemWrite);
  m := queue[qid(H2D, c)][0];
  l := m.line;
  assert host_held(l) "MemWrite to a line the filter does not cover";
  for s: Sector do
    if m.mask[s] then gddr[l][s] := m.data[s]; endif;
  endfor;
  undefine l1[l];
  l1[l].valid := false;
  pop(H2D, c);
  new_message(m, MemWriteDone, l);
  send(D2H, m);
endrule;

------------------------------------------------------------------------
-- CPU caches

ruleset c: Cpu do
  ruleset l: Line do
    rule "cpu read miss"
      (l < BUSY_LINES | c = 0) & !cpu_busy[c] & home[l].state = HomeIdle & cpu[c][l].state = I &
      (writeback_needed(l, c, false) -> proxy_room())
    ==>
    var need: SectorFlags;
    begin
      for s: Sector do need[s] := true; endfor;
      cpu_busy[c] := true;
      home_start(l, c, false, false, 0, need);
    endrule;

    rule "cpu read for ownership"
      l < BUSY_LINES & !cpu_busy[c] & home[l].state = HomeIdle &
      (cpu[c][l].state = I | cpu[c][l].state = S | cpu[c][l].state = O)
    ==>
    var need: SectorFlags;
    begin
      for s: Sector do need[s] := true; endfor;
      cpu_busy[c] := true;
      home_start(l, c, true, false, 0, need);
    endrule;

    rule "cpu claims whole line"
      l < BUSY_LINES & !cpu_busy[c] & home[l].state = HomeIdle & cpu[c][l].state = I
    ==>
    var need: SectorFlags;
    begin
      for s: Sector do need[s] := false; endfor;
      cpu_busy[c] := true;
      home_start(l, c, true, true, 1, need);
    endrule;

    ruleset s: Sector do
      rule "cpu write hit"
        l < BUSY_LINES & (cpu[c][l].state = M | cpu[c][l].state = E)
      ==>
      begin
        make_stale(l, s);
        cpu[c][l].data[s] := 1;
        cpu[c][l].state := M;
      endrule;
    endruleset;

    rule "cpu eviction"
      home[l].state = HomeIdle & cpu[c][l].state != I &
      ((cpu[c][l].state != M & cpu[c][l].state != O) | proxy_room())
    ==>
    var mask: SectorFlags;
    begin
      if cpu[c][l].state = M | cpu[c][l].state = O then
        for s: Sector do mask[s] := true; endfor;
        post_write(l, mask, cpu[c][l].data);
      endif;
      cpu_invalidate(c, l);
    endrule;
  endruleset;
endruleset;

------------------------------------------------------------------------
-- client cache

-- a parked read is no miss entry of its line
function client_mshr_on(l: Line): boolean;
begin
  return exists m: ClientMshrId do
    client_mshr[m].state != CIdle & client_mshr[m].state != CParked & client_mshr[m].line = l
  endexists;
end;

function client_mshr_free(): boolean;
begin
  return exists m: ClientMshrId do client_mshr[m].state = CIdle endexists;
end;

-- an open entry has not had its Comp; the last one of a line has no follow-up
function client_open(m: ClientMshrId): boolean;
begin
  return client_mshr[m].state = CIssue | client_mshr[m].state = CWaitHome;
end;

function client_last_open(l: Line): ClientMshrLink;
var last: ClientMshrLink;
begin
  last := NUM_CLIENT_MSHRS;
  for m: ClientMshrId do
    if client_open(m) & client_mshr[m].line = l &
       !exists f: ClientMshrId do client_open(f) & client_mshr[f].ahead = m endexists then
      last := m;
    endif;
  endfor;
  return last;
end;

procedure client_open_entry(m: ClientMshrId; l: Line; write: boolean; s: Sector; full: boolean;
                            ahead: ClientMshrLink);
begin
  client_mshr[m].state := CIssue;
  client_mshr[m].line := l;
  client_mshr[m].write := write;
  client_mshr[m].sector := s;
  client_mshr[m].full := full;
  undefine client_mshr[m].value;
  client_mshr[m].errored := false;
  client_mshr[m].ahead := ahead;
  client_mshr[m].present := client[l].state != I;
  for x: Sector do
    client_mshr[m].held[x] := client[l].state != I & client[l].valid[x];
    client_mshr[m].held_dirty[x] := client[l].state != I & client[l].valid[x] &
                                    client[l].dirty[x];
  endfor;
end;

function client_first_free(): ClientMshrLink;
var first: ClientMshrLink;
begin
  first := NUM_CLIENT_MSHRS;
  for m: ClientMshrId do
    if first = NUM_CLIENT_MSHRS & client_mshr[m].state = CIdle then first := m; endif;
  endfor;
  return first;
end;

procedure client_allocate(l: Line; write: boolean; s: Sector; full: boolean; ahead: ClientMshrLink);
begin
  client_open_entry(client_first_free(), l, write, s, full, ahead);
end;

-- what a read of sector s of line l does now; own is the read's parked
-- entry, which it gives up when it goes on, or NUM_CLIENT_MSHRS

function client_read_step(l: Line; s: Sector; own: ClientMshrLink): 0..3;
var last: ClientMshrLink;
var entry: boolean;
begin
  last := client_last_open(l);
  entry := own != NUM_CLIENT_MSHRS | client_mshr_free();
  if client[l].state != I & client[l].valid[s] then
    return READ_HITS;
  elsif !client_mshr_on(l) then
    if entry then return READ_MISSES; endif;
  elsif CLIENT_FOLLOW_UPS & last != NUM_CLIENT_MSHRS then
    -- follow-up for a sector the last entry of the line did not ask for
    if !client_mshr[last].write & client_mshr[last].sector != s & entry then
      return READ_FOLLOWS;
    endif;
  endif;
  return READ_WAITS;
end;

procedure client_hit(l: Line; s: Sector);
var m: Message;
begin
  assert client[l].data[s] = 1 "client hit returns stale data";
  new_message(m, ReadData, l);
  m.sector := s;
  m.data[s] := client[l].data[s];
  send(H2D, m);
end;

rule "client takes ReadSectors"
  head_is(D2H, REQ, ReadSectors) &
  (CLIENT_FOLLOW_UPS | CLIENT_PARKS | !client_mshr_on(queue[qid(D2H, REQ)][0].line)) &
  (client_read_step(queue[qid(D2H, REQ)][0].line, queue[qid(D2H, REQ)][0].sector,
                    NUM_CLIENT_MSHRS) != READ_WAITS |
   CLIENT_PARKS & client_mshr_free())
==>
var m: Message;
var l: Line;
var s: Sector;
var step: 0..3;
var parked: ClientMshrLink;
begin
  m := queue[qid(D2H, REQ)][0];
  l := m.line;
  s := m.sector;
  step := client_read_step(l, s, NUM_CLIENT_MSHRS);
  if step = READ_HITS then
    if has_room(H2D, ReadData) then
      client_hit(l, s);
      pop(D2H, REQ);
    endif;
  elsif step = READ_MISSES then
    client_allocate(l, false, s, false, NUM_CLIENT_MSHRS);
    pop(D2H, REQ);
  elsif step = READ_FOLLOWS then
    client_allocate(l, false, s, false, client_last_open(l));
    pop(D2H, REQ);
  elsif CLIENT_PARKS & client_mshr_free() then
    -- nothing to do for it yet: it waits in a miss entry of its own, so the
    -- reads behind it on the channel go on
    parked := client_first_free();
    undefine client_mshr[parked];
    client_mshr[parked].state := CParked;
    client_mshr[parked].line := l;
    client_mshr[parked].sector := s;
    client_mshr[parked].write := false;
    pop(D2H, REQ);
  endif;
endrule;

-- a parked read goes through the pipeline again and gives up its entry,
-- which it may take back at once as a miss entry
ruleset m: ClientMshrId do
  rule "client retries a parked read"
    client_mshr[m].state = CParked &
    client_read_step(client_mshr[m].line, client_mshr[m].sector, m) != READ_WAITS &
    (client_read_step(client_mshr[m].line, client_mshr[m].sector, m) != READ_HITS |
     has_room(H2D, ReadData))
  ==>
  var l: Line;
  var s: Sector;
  var step: 0..3;
  begin
    l := client_mshr[m].line;
    s := client_mshr[m].sector;
    step := client_read_step(l, s, m);
    undefine client_mshr[m];
    client_mshr[m].state := CIdle;
    if step = READ_HITS then
      client_hit(l, s);
    elsif step = READ_MISSES then
      client_open_entry(m, l, false, s, false, NUM_CLIENT_MSHRS);
    else
      client_open_entry(m, l, false, s, false, client_last_open(l));
    endif;
  endrule;
endruleset;

rule "client takes WriteSectors"
  head_is(D2H, channel_of(WriteSectors), WriteSectors) &
  !client_mshr_on(queue[qid(D2H, channel_of(WriteSectors))][0].line)
==>
var m: Message;
var c: Channel;
var l: Line;
var s: Sector;
begin
  c := channel_of(WriteSectors);
  m := queue[qid(D2H, c)][0];
  l := m.line;
  s := m.sector;
  if (client[l].state = M | client[l].state = E) & (m.full | client[l].valid[s]) then
    if has_room(H2D, WriteDone) then
      client_merge(l, s, m.full);
      new_message(m, WriteDone, l);
      send(H2D, m);
      pop(D2H, c);
    endif;
  elsif client_mshr_free() then
    client_allocate(l, true, s, m.full, NUM_CLIENT_MSHRS);
    pop(D2H, c);
  endif;
endrule;

ruleset m: ClientMshrId do
  rule "client miss goes to home"
    client_mshr[m].state = CIssue & client_mshr[m].ahead = NUM_CLIENT_MSHRS &
    home[client_mshr[m].line].state = HomeIdle
  ==>
  var l: Line;
  var need: SectorFlags;
  begin
    l := client_mshr[m].line;
    for s: Sector do
      need[s] := s = client_mshr[m].sector & !client_mshr[m].full &
                 !(client[l].state != I & client[l].valid[s]);
    endfor;
    client_mshr[m].state := CWaitHome;
    home_start(l, NUM_CPUS, client_mshr[m].write, false, 0, need);
  endrule;

  -- the Comp carries an error, so the line stays as it was
  rule "home fails client read"
    client_mshr[m].state = CIssue & client_mshr[m].ahead = NUM_CLIENT_MSHRS &
    !client_mshr[m].write & home[client_mshr[m].line].state = HomeIdle &
    client_errors < CLIENT_ERRORS
  ==>
  begin
    client_errors := client_errors + 1;
    client_mshr[m].state := CAnswer;
    client_mshr[m].errored := true;
    client_retire(m);
  endrule;

  rule "client answers GPU"
    client_mshr[m].state = CAnswer &
    (client_mshr[m].write & has_room(H2D, WriteDone) |
     !client_mshr[m].write & has_room(H2D, ReadData))
  ==>
  var l: Line;
  var s: Sector;
  var msg: Message;
  begin
    l := client_mshr[m].line;
    s := client_mshr[m].sector;
    if client_mshr[m].write then
      new_message(msg, WriteDone, l);
    else
      new_message(msg, ReadData, l);
      msg.sector := s;
      if !client_mshr[m].errored then msg.data[s] := client_mshr[m].value; endif;
    endif;
    send(H2D, msg);
    undefine client_mshr[m];
    client_mshr[m].state := CIdle;
  endrule;
endruleset;

ruleset l: Line do
  rule "client eviction"
    client[l].state != I & home[l].state = HomeIdle & !client_mshr_on(l) &
    (!client_dirty(l) | proxy_room())
  ==>
  begin
    client_writeback(l);
  endrule;
endruleset;

------------------------------------------------------------------------
-- device-range proxy

ruleset l: Line do
  rule "proxy sends MemRead or MemClaim"
    home[l].state = HomeNeedMemory & !proxy_write_to_line(l) &
    has_room(H2D, MemRead)
  ==>
  var m: Message;
  begin
    if needs_memory_read(l) then
      new_message(m, MemRead, l);
    else
      new_message(m, MemClaim, l);
    endif;
    send(H2D, m);
    home[l].state := HomeWaitMemory;
  endrule;
endruleset;

rule "proxy sends MemWrite"
  proxy_write_count > 0 & has_room(H2D, MemWrite) &
  exists i: 0..NUM_PROXY_WRITES - 1 do i < proxy_write_count & !proxy_write[i].sent endexists
==>
var done: boolean;
var m: Message;
begin
  done := false;
  for i: 0..NUM_PROXY_WRITES - 1 do
    if !done & i < proxy_write_count then
      if !proxy_write[i].sent then
        done := true;
        new_message(m, MemWrite, proxy_write[i].line);
        m.mask := proxy_write[i].mask;
        m.data := proxy_write[i].data;
        send(H2D, m);
        proxy_write[i].sent := true;
      endif;
    endif;
  endfor;
endrule;

rule "proxy takes MemWriteDone"
  head_is(D2H, RSP, MemWriteDone)
==>
var l: Line;
var found: 0..NUM_PROXY_WRITES;
begin
  l := queue[qid(D2H, RSP)][0].line;
  found := NUM_PROXY_WRITES;
  for i: 0..NUM_PROXY_WRITES - 1 do
    if found = NUM_PROXY_WRITES & i < proxy_write_count then
      if proxy_write[i].line = l & proxy_write[i].sent then
        found := i;
      endif;
    endif;
  endfor;
  assert found < NUM_PROXY_WRITES "MemWriteDone with no write outstanding";
  for i: 0..NUM_PROXY_WRITES - 1 do
    if i >= found & i + 1 < proxy_write_count then
      proxy_write[i] := proxy_write[i + 1];
    endif;
  endfor;
  proxy_write_count := proxy_write_count - 1;
  undefine proxy_write[proxy_write_count];
  pop(D2H, RSP);
endrule;

rule "proxy takes MemClaimDone"
  head_is(D2H, RSP, MemClaimDone)
==>
var l: Line;
var nothing: SectorData;
begin
  l := queue[qid(D2H, RSP)][0].line;
  assert home[l].state = HomeWaitMemory & !needs_memory_read(l) "unexpected MemClaimDone";
  pop(D2H, RSP);
  home_complete(l, false, nothing);
endrule;

rule "proxy takes MemReadData"
  head_is(D2H, DAT, MemReadData)
==>
var l: Line;
var data: SectorData;
begin
  l := queue[qid(D2H, DAT)][0].line;
  data := queue[qid(D2H, DAT)][0].data;
  assert home[l].state = HomeWaitMemory & needs_memory_read(l) "unexpected MemReadData";
  pop(D2H, DAT);
  home_complete(l, true, data);
endrule;

------------------------------------------------------------------------
-- host recall path

function early_answer_pending(g: Region): boolean;
begin
  return exists c: Channel do
    exists i: 0..CHANNEL_DEPTH - 1 do
      i < queue_count[qid(D2H, c)] &
      (queue[qid(D2H, c)][i].kind = MemReadData | queue[qid(D2H, c)][i].kind = MemClaimDone) &
      queue[qid(D2H, c)][i].early & region_of(queue[qid(D2H, c)][i].line) = g
    endexists
  endexists;
end;

rule "host takes Recall"
  head_is(D2H, SNP, Recall)
==>
var done: boolean;
begin
  done := false;
  for r: RecallId do
    if !done & host_recall[r].state = HRIdle then
      done := true;
      host_recall[r].state := HRWaitAnswers;
      host_recall[r].region := queue[qid(D2H, SNP)][0].region;
      for o: Offset do
        host_recall[r].remaining[o] := queue[qid(D2H, SNP)][0].mask[o];
      endfor;
    endif;
  endfor;
  assert done "Recall with no host recall tracker";
  pop(D2H, SNP);
endrule;

ruleset r: RecallId do
  rule "host recall waits for earlier answers"
    host_recall[r].state = HRWaitAnswers &
    (!RECALL_WAITS_FOR_ANSWERS | !early_answer_pending(host_recall[r].region))
  ==>
  begin
    host_recall[r].state := HRLines;
  endrule;

  ruleset o: Offset do
    rule "home recalls line"
      host_recall[r].state = HRLines & host_recall[r].remaining[o] &
      host_recall[r].region * LINES_PER_REGION + o < NUM_LINES &
      fabric_recall_room(line_of(host_recall[r].region, o))
    ==>
    begin
      fabric_recall(line_of(host_recall[r].region, o));
      host_recall[r].remaining[o] := false;
    endrule;
  endruleset;

  rule "host recall lines done"
    host_recall[r].state = HRLines &
    (forall o: Offset do !host_recall[r].remaining[o] endforall)
  ==>
  begin
    host_recall[r].state := HRWaitWrites;
  endrule;

  rule "host sends RecallAck"
    host_recall[r].state = HRWaitWrites &
    !proxy_writes_to_region(host_recall[r].region) & has_room(H2D, RecallAck)
  ==>
  var m: Message;
  begin
    new_message(m, RecallAck, line_of(host_recall[r].region, 0));
    m.region := host_recall[r].region;
    send(H2D, m);
    undefine host_recall[r];
    host_recall[r].state := HRIdle;
  endrule;
endruleset;

------------------------------------------------------------------------
-- properties

invariant "single writer"
  forall l: Line do
    (forall c: Cpu do
      (cpu[c][l].state = M | cpu[c][l].state = E) ->
        (client[l].state = I &
         forall c2: Cpu do c2 = c | cpu[c2][l].state = I endforall)
    endforall) &
    ((client[l].state = M | client[l].state = E) ->
      forall c: Cpu do cpu[c][l].state = I endforall) &
    (forall c: Cpu do
      cpu[c][l].state = O ->
        (client[l].state != M & client[l].state != E & client[l].state != O &
         forall c2: Cpu do c2 = c | cpu[c2][l].state != O endforall)
    endforall)
  endforall;

invariant "every copy holds the last write"
  forall l: Line do
    (forall c: Cpu do
      cpu[c][l].state != I ->
        forall s: Sector do cpu[c][l].data[s] = 1 endforall
    endforall) &
    (client[l].state != I ->
      forall s: Sector do
        client[l].valid[s] -> client[l].data[s] = 1
      endforall) &
    (l1[l].valid ->
      forall s: Sector do l1[l].data[s] = 1 endforall)
  endforall;

invariant "filter covers every host copy"
  forall l: Line do
    any_host_copy(l) -> host_held(l)
  endforall;

invariant "gpu l1 holds only uncovered lines"
  forall l: Line do
    l1[l].valid -> !host_held(l)
  endforall;

invariant "one entry per region"
  forall w: Way do forall w2: Way do
    (w != w2 & filter[w].state != FInvalid & filter[w2].state != FInvalid) ->
      filter[w].region != filter[w2].region
  endforall endforall;

liveness "every request is answered"
  (forall d: Direction do forall c: Channel do queue_count[qid(d, c)] = 0 endforall endforall) &
  (forall l: Line do gpu_pending[l] = 0 & home[l].state = HomeIdle endforall) &
  (forall h: HandlerId do handler[h].state = HIdle endforall) &
  (forall r: RecallId do recall[r].state = RIdle & host_recall[r].state = HRIdle endforall) &
  (forall m: ClientMshrId do client_mshr[m].state = CIdle endforall) &
  proxy_write_count = 0;
