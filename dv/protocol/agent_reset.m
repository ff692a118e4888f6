-- Reset of one agent alone: orphaned trackers, poisoned lines, DeviceFlushDone

const
  CHANNEL_DEPTH: 1;
  DEVICE_RESETS: 1;
  HOST_RESETS: 1;

  -- decisions under test (false reproduces the failing case)
  ORPHAN_RULE: true;
  POISON_RULE: true;
  FLUSH_DONE_WAITS: true;

type
  Direction: enum { D2H, H2D };
  Channel: enum { REQ, WRT, SNP, RSP, DAT };
  -- host memory lines A and B reach the client cache; D is the device line
  HostLine: enum { LineA, LineB };
  Kind: enum {
    ReadSectors, ReadData, MemRead, MemClaim, MemReadData, MemClaimDone,
    MemWrite, MemWriteDone, DeviceFlushDone
  };
  Value: 0..1;                     -- 1 holds the last write, 0 is stale

  Message: record
    kind: Kind;
    line: HostLine;                -- same tag, so only the line tells answers apart
    data: Value;
  end;
  Queue: record
    count: 0..CHANNEL_DEPTH;
    slot: array [0..CHANNEL_DEPTH - 1] of Message;
  end;

  ClientMshr: record
    busy: boolean;
    orphan: boolean;
    line: HostLine;
  end;

  HandlerState: enum { HIdle, HAnswer };
  ProxyState: enum { PIdle, PWaiting, PSent };
  FlushState: enum { FDone, FFlushing, FWaitWrites };

var
  link: array [Direction] of array [Channel] of Queue;
  link_up: boolean;
  device_resets_left: 0..DEVICE_RESETS;
  host_resets_left: 0..HOST_RESETS;

  -- device agent
  gpu_busy: boolean;               -- GPU read under tag 0
  gpu_line: HostLine;
  handler_state: HandlerState;     -- host request under tag 0
  handler_claim: boolean;
  handler_orphan: boolean;
  handler_data: Value;
  filter_trusted: boolean;
  filter_present: boolean;
  gddr: Value;

  -- host agent
  client: array [0..1] of ClientMshr;
  proxy_state: ProxyState;         -- MemRead or MemClaim under tag 0
  proxy_claim: boolean;
  write_busy: boolean;             -- one posted write
  write_sent: boolean;
  write_data: Value;
  flush: FlushState;

  -- home and one CPU cache, which keep running through either reset
  cpu_valid: boolean;
  cpu_data: Value;
  cpu_waiting: boolean;
  poisoned: boolean;

------------------------------------------------------------------------

function channel_of(k: Kind): Channel;
begin
  switch k
  case ReadSectors, MemRead, MemClaim: return REQ;
  case MemWrite: return WRT;
  case ReadData, MemReadData: return DAT;
  else return RSP;
  endswitch;
end;

function room(d: Direction; k: Kind): boolean;
begin
  return link_up & link[d][channel_of(k)].count < CHANNEL_DEPTH;
end;

procedure send(d: Direction; k: Kind; line: HostLine; data: Value);
var c: Channel;
begin
  c := channel_of(k);
  assert link[d][c].count < CHANNEL_DEPTH "send without credit";
  undefine link[d][c].slot[link[d][c].count];
  link[d][c].slot[link[d][c].count].kind := k;
  if k = ReadSectors | k = ReadData then
    link[d][c].slot[link[d][c].count].line := line;
  endif;
  if k = MemWrite | k = MemReadData then
    link[d][c].slot[link[d][c].count].data := data;
  endif;
  link[d][c].count := link[d][c].count + 1;
end;

procedure pop(d: Direction; c: Channel);
begin
  for i: 0..CHANNEL_DEPTH - 1 do
    if i + 1 < link[d][c].count then link[d][c].slot[i] := link[d][c].slot[i + 1]; endif;
  endfor;
  link[d][c].count := link[d][c].count - 1;
  undefine link[d][c].slot[link[d][c].count];
end;

function head(d: Direction; k: Kind): boolean;
begin
  return link_up & link[d][channel_of(k)].count > 0 &
         link[d][channel_of(k)].slot[0].kind = k;
end;

-- the link drops what is in flight; the surviving agent keeps what it received
procedure link_down(keep: Direction);
begin
  link_up := false;
  for d: Direction do
    if d != keep then
      for c: Channel do
        link[d][c].count := 0;
        undefine link[d][c].slot;
      endfor;
    endif;
  endfor;
end;

function waiting_answer(k: Kind): boolean;
begin
  return exists c: Channel do
    exists i: 0..CHANNEL_DEPTH - 1 do
      i < link[D2H][c].count & link[D2H][c].slot[i].kind = k
    endexists
  endexists;
end;

function host_held(): boolean;
begin
  return !filter_trusted | filter_present;
end;

------------------------------------------------------------------------

startstate "reset"
  for d: Direction do
    for c: Channel do
      link[d][c].count := 0;
      undefine link[d][c].slot;
    endfor;
  endfor;
  link_up := true;
  device_resets_left := DEVICE_RESETS;
  host_resets_left := HOST_RESETS;

  gpu_busy := false;
  undefine gpu_line;
  handler_state := HIdle;
  undefine handler_claim;
  undefine handler_orphan;
  undefine handler_data;
  filter_trusted := true;
  filter_present := false;
  gddr := 1;

  for m: 0..1 do
    undefine client[m];
    client[m].busy := false;
  endfor;
  proxy_state := PIdle;
  undefine proxy_claim;
  write_busy := false;
  undefine write_sent;
  undefine write_data;
  flush := FDone;

  cpu_valid := false;
  undefine cpu_data;
  cpu_waiting := false;
  poisoned := false;
endstartstate;

------------------------------------------------------------------------
-- resets and bring-up

rule "device agent reset"
  device_resets_left > 0
==>
begin
  device_resets_left := device_resets_left - 1;
  link_down(D2H);
  if ORPHAN_RULE then
    -- requests from the device still in receive buffers are dropped like orphans
    for c: Channel do
      if c = REQ | c = WRT | c = SNP then
        link[D2H][c].count := 0;
        undefine link[D2H][c].slot;
      endif;
    endfor;
  endif;
  gpu_busy := false;
  undefine gpu_line;
  handler_state := HIdle;
  undefine handler_claim;
  undefine handler_orphan;
  undefine handler_data;
  filter_trusted := false;
  filter_present := false;

  -- host side of the link going down
  for m: 0..1 do
    if client[m].busy & ORPHAN_RULE then client[m].orphan := true; endif;
  endfor;
  -- requests with no answer received are sent again after bring-up
  if proxy_state = PSent & !waiting_answer(MemReadData) & !waiting_answer(MemClaimDone) then
    proxy_state := PWaiting;
  endif;
  if write_busy & !waiting_answer(MemWriteDone) then write_sent := false; endif;
  flush := FFlushing;
endrule;

rule "host agent reset"
  host_resets_left > 0
==>
begin
  host_resets_left := host_resets_left - 1;
  -- the device drops what it received and has not started, and fails GPU reads
  link_down(D2H);
  for c: Channel do
    link[H2D][c].count := 0;
    undefine link[H2D][c].slot;
    link[D2H][c].count := 0;
    undefine link[D2H][c].slot;
  endfor;
  for m: 0..1 do
    undefine client[m];
    client[m].busy := false;
  endfor;

  -- the home loses the proxy's unretired write and its outstanding request
  if write_busy & POISON_RULE then poisoned := true; endif;
  if proxy_state != PIdle then
    if POISON_RULE then poisoned := true; endif;
    cpu_waiting := false;
  endif;
  proxy_state := PIdle;
  undefine proxy_claim;
  write_busy := false;
  undefine write_sent;
  undefine write_data;
  flush := FDone;

  -- device side of the link going down
  if gpu_busy then gpu_busy := false; undefine gpu_line; endif;
  if handler_state != HIdle & ORPHAN_RULE then handler_orphan := true; endif;
endrule;

rule "link comes up"
  !link_up
==>
begin
  link_up := true;
endrule;

------------------------------------------------------------------------
-- GPU reads of host memory under tag 0

ruleset l: HostLine do
  rule "gpu read"
    !gpu_busy & room(D2H, ReadSectors)
  ==>
  begin
    gpu_busy := true;
    gpu_line := l;
    send(D2H, ReadSectors, l, 0);
  endrule;
endruleset;

rule "client takes ReadSectors"
  head(D2H, ReadSectors) & (!client[0].busy | !client[1].busy)
==>
var m: 0..1;
begin
  if client[0].busy then m := 1; else m := 0; endif;
  client[m].busy := true;
  client[m].orphan := false;
  client[m].line := link[D2H][REQ].slot[0].line;
  pop(D2H, REQ);
endrule;

ruleset m: 0..1 do
  rule "client fill completes"
    client[m].busy & (client[m].orphan | room(H2D, ReadData))
  ==>
  begin
    if !client[m].orphan then
      send(H2D, ReadData, client[m].line, 0);
    endif;
    undefine client[m];
    client[m].busy := false;
  endrule;
endruleset;

rule "device takes ReadData"
  head(H2D, ReadData)
==>
begin
  assert gpu_busy "ReadData with no read outstanding";
  assert link[H2D][DAT].slot[0].line = gpu_line "ReadData of another line";
  gpu_busy := false;
  undefine gpu_line;
  pop(H2D, DAT);
endrule;

------------------------------------------------------------------------
-- the device line: CPU cache, home, proxy and host-request handler

rule "cpu read miss"
  !cpu_valid & !cpu_waiting & proxy_state = PIdle & !write_busy & flush = FDone
==>
begin
  cpu_waiting := true;
  proxy_state := PWaiting;
  proxy_claim := false;
endrule;

rule "cpu claims the line"
  !cpu_valid & !cpu_waiting & proxy_state = PIdle & !write_busy & flush = FDone
==>
begin
  cpu_waiting := true;
  proxy_state := PWaiting;
  proxy_claim := true;
endrule;

rule "cpu write hit"
  cpu_valid
==>
begin
  cpu_data := 1;
  gddr := 0;
  if write_busy then write_data := 0; endif;
endrule;

rule "cpu eviction"
  cpu_valid & !write_busy
==>
begin
  write_busy := true;
  write_sent := false;
  write_data := cpu_data;
  cpu_valid := false;
  undefine cpu_data;
endrule;

rule "home flushes the device range"
  flush = FFlushing & (!cpu_valid | !write_busy) &
  (!FLUSH_DONE_WAITS | !waiting_answer(MemReadData) & !waiting_answer(MemClaimDone))
==>
begin
  if cpu_valid then
    write_busy := true;
    write_sent := false;
    write_data := cpu_data;
    cpu_valid := false;
    undefine cpu_data;
  endif;
  flush := FWaitWrites;
endrule;

rule "host sends DeviceFlushDone"
  flush = FWaitWrites & (!FLUSH_DONE_WAITS | !write_busy) & room(H2D, DeviceFlushDone)
==>
begin
  send(H2D, DeviceFlushDone, LineA, 0);
  flush := FDone;
endrule;

rule "proxy sends request"
  proxy_state = PWaiting & !write_busy & room(H2D, MemRead)
==>
begin
  if proxy_claim then
    send(H2D, MemClaim, LineA, 0);
  else
    send(H2D, MemRead, LineA, 0);
  endif;
  proxy_state := PSent;
endrule;

rule "proxy sends MemWrite"
  write_busy & !write_sent & room(H2D, MemWrite)
==>
begin
  send(H2D, MemWrite, LineA, write_data);
  write_sent := true;
endrule;

rule "handler takes request"
  handler_state = HIdle & (head(H2D, MemRead) | head(H2D, MemClaim))
==>
begin
  handler_state := HAnswer;
  handler_claim := link[H2D][REQ].slot[0].kind = MemClaim;
  handler_orphan := false;
  filter_present := true;
  if !handler_claim then handler_data := gddr; endif;
  pop(H2D, REQ);
endrule;

rule "handler answers"
  handler_state = HAnswer &
  (handler_orphan |
   handler_claim & room(D2H, MemClaimDone) | !handler_claim & room(D2H, MemReadData))
==>
begin
  if !handler_orphan then
    if handler_claim then
      send(D2H, MemClaimDone, LineA, 0);
    else
      send(D2H, MemReadData, LineA, handler_data);
    endif;
  endif;
  handler_state := HIdle;
  undefine handler_claim;
  undefine handler_orphan;
  undefine handler_data;
endrule;

rule "device takes MemWrite"
  head(H2D, MemWrite) & room(D2H, MemWriteDone)
==>
begin
  assert host_held() "MemWrite to a line the filter does not cover";
  gddr := link[H2D][WRT].slot[0].data;
  pop(H2D, WRT);
  send(D2H, MemWriteDone, LineA, 0);
endrule;

rule "device takes DeviceFlushDone"
  head(H2D, DeviceFlushDone)
==>
begin
  filter_trusted := true;
  pop(H2D, RSP);
endrule;

rule "proxy takes MemReadData"
  head(D2H, MemReadData)
==>
begin
  assert proxy_state = PSent & !proxy_claim "unexpected MemReadData";
  if poisoned then
    -- the home answers the read with poison
  else
    assert link[D2H][DAT].slot[0].data = 1 "CPU read returns stale data";
    cpu_valid := true;
    cpu_data := link[D2H][DAT].slot[0].data;
  endif;
  cpu_waiting := false;
  proxy_state := PIdle;
  undefine proxy_claim;
  pop(D2H, DAT);
endrule;

rule "proxy takes MemClaimDone"
  head(D2H, MemClaimDone)
==>
begin
  assert proxy_state = PSent & proxy_claim "unexpected MemClaimDone";
  cpu_valid := true;
  cpu_data := 1;
  gddr := 0;
  poisoned := false;
  cpu_waiting := false;
  proxy_state := PIdle;
  undefine proxy_claim;
  pop(D2H, RSP);
endrule;

rule "proxy takes MemWriteDone"
  head(D2H, MemWriteDone)
==>
begin
  assert write_busy & write_sent "MemWriteDone with no write outstanding";
  write_busy := false;
  undefine write_sent;
  undefine write_data;
  pop(D2H, RSP);
endrule;

rule "gpu reads the device line from gddr"
  !host_held()
==>
begin
  assert gddr = 1 | poisoned "GPU read of stale gddr";
endrule;

invariant "filter covers the CPU copy"
  cpu_valid -> host_held();

liveness "every request is answered"
  link_up & !gpu_busy & handler_state = HIdle & proxy_state = PIdle & !write_busy &
  flush = FDone & !client[0].busy & !client[1].busy;
