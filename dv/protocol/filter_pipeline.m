-- Remote filter pipeline, one clock per rule firing

const
  NUM_SETS: 1;
  NUM_WAYS: 2;
  NUM_REGIONS: 3;                  -- region r lives in set r mod NUM_SETS
  NUM_TRACKERS: 2;
  VICTIM_QUEUE_DEPTH: NUM_SETS;
  -- stages: 0 read, 1 data, 2 decide, 3 decided, 4 write-back
  DECIDE_STAGE: 2;
  LAST_STAGE: 4;

  GPU_LOOKUPS: true;
  -- drains the driver may start, kept finite so they cannot unblock a starved set
  MAINTENANCE_WALKS: 0;

  -- decisions under test (false reproduces the failing case)
  BYPASS_EVERY_DISTANCE: true;
  VICTIM_QUEUE: true;

type
  SetId: 0..NUM_SETS - 1;
  Way: 0..NUM_WAYS - 1;
  Region: 0..NUM_REGIONS - 1;
  TrackerId: 0..NUM_TRACKERS - 1;
  Stage: 0..LAST_STAGE;

  EntryState: enum { FInvalid, FValid, FRecalling };
  Entry: record
    state: EntryState;
    region: Region;
    present: boolean;
  end;
  Row: array [Way] of Entry;

  OpKind: enum { RecallDone, HostRequest, VictimPick, MaintenanceWalk, GpuLookup };
  Op: record
    valid: boolean;
    kind: OpKind;
    set: SetId;
    region: Region;
    tracker: TrackerId;
    modifies: boolean;
    row: Row;
  end;

  TrackerState: enum { TIdle, TPending, TInPipe, TParked };
  Tracker: record
    state: TrackerState;
    region: Region;
  end;

  RecallState: enum { RIdle, RSent, RDone, RInPipe };

var
  ram: array [SetId] of Row;
  lru: array [SetId] of Way;
  pipe: array [Stage] of Op;
  written: Op;                     -- write-back of the previous cycle
  tracker: array [TrackerId] of Tracker;
  recall_state: RecallState;
  recall_set: SetId;
  recall_way: Way;
  recall_region: Region;
  victim_count: 0..VICTIM_QUEUE_DEPTH;
  victim_queue: array [0..VICTIM_QUEUE_DEPTH - 1] of SetId;
  pick_pending: boolean;
  walk_state: enum { WIdle, WPending, WInPipe };
  walk_region: Region;
  walks_left: 0..MAINTENANCE_WALKS;

  -- what the host has been told
  granted: array [Region] of boolean;

function set_of(r: Region): SetId;
begin
  return r % NUM_SETS;
end;

procedure clear_op(var o: Op);
begin
  undefine o;
  o.valid := false;
end;

function queued(s: SetId): boolean;
begin
  return exists i: 0..VICTIM_QUEUE_DEPTH - 1 do
    i < victim_count & victim_queue[i] = s
  endexists;
end;

-- newest copy of a set's row for an operation at the decide stage
procedure bypass(var o: Op);
begin
  if BYPASS_EVERY_DISTANCE & written.valid & written.modifies & written.set = o.set then
    o.row := written.row;
  endif;
  if pipe[LAST_STAGE].valid & pipe[LAST_STAGE].modifies & pipe[LAST_STAGE].set = o.set then
    o.row := pipe[LAST_STAGE].row;
  endif;
  if pipe[LAST_STAGE - 1].valid & pipe[LAST_STAGE - 1].modifies &
     pipe[LAST_STAGE - 1].set = o.set then
    o.row := pipe[LAST_STAGE - 1].row;
  endif;
end;

function find(row: Row; r: Region): 0..NUM_WAYS;
var hit: 0..NUM_WAYS;
begin
  hit := NUM_WAYS;
  for w: Way do
    if row[w].state != FInvalid & row[w].region = r then hit := w; endif;
  endfor;
  return hit;
end;

function set_recalling(row: Row): boolean;
begin
  return exists w: Way do row[w].state = FRecalling endexists;
end;

function pick_victim(row: Row; s: SetId): Way;
var victim: Way;
begin
  victim := lru[s];
  if NUM_WAYS > 1 & row[victim].state != FValid then victim := 1 - victim; endif;
  return victim;
end;

procedure start_recall(var o: Op; victim: Way);
begin
  assert o.row[victim].state = FValid "no victim";
  o.row[victim].state := FRecalling;
  o.modifies := true;
  recall_state := RSent;
  recall_set := o.set;
  recall_way := victim;
  recall_region := o.row[victim].region;
end;

procedure decide(var o: Op);
var w: 0..NUM_WAYS;
begin
  bypass(o);
  o.modifies := false;
  switch o.kind
  case GpuLookup:
    w := find(o.row, o.region);
    if granted[o.region] then
      assert w < NUM_WAYS "lookup misses a line the host holds";
      assert o.row[w].present "lookup misses a line the host holds";
    endif;

  case RecallDone:
    assert o.row[recall_way].state = FRecalling & o.row[recall_way].region = recall_region
      "recall completion finds no recalling entry";
    undefine o.row[recall_way];
    o.row[recall_way].state := FInvalid;
    o.modifies := true;
    granted[recall_region] := false;
    recall_state := RIdle;
    undefine recall_set;
    undefine recall_way;
    undefine recall_region;
    for t: TrackerId do
      if tracker[t].state = TParked & set_of(tracker[t].region) = o.set then
        tracker[t].state := TPending;
      endif;
    endfor;
    if victim_count > 0 then pick_pending := true; endif;

  case VictimPick:
    if !set_recalling(o.row) &
       (forall x: Way do o.row[x].state = FValid endforall) &
       (exists t: TrackerId do tracker[t].state = TParked & set_of(tracker[t].region) = o.set endexists) then
      if recall_state = RIdle then
        start_recall(o, pick_victim(o.row, o.set));
      elsif !queued(o.set) then
        -- the tracker was taken while the pick was in flight
        victim_queue[victim_count] := o.set;
        victim_count := victim_count + 1;
      endif;
    endif;

  case MaintenanceWalk:
    w := find(o.row, o.region);
    if w < NUM_WAYS & !set_recalling(o.row) & recall_state = RIdle then
      if o.row[w].state = FValid then
        start_recall(o, w);
      endif;
      walk_state := WIdle;
      undefine walk_region;
    elsif w < NUM_WAYS then
      -- tracker or set busy: the walk tries this entry again
      walk_state := WPending;
    else
      walk_state := WIdle;
      undefine walk_region;
    endif;

  case HostRequest:
    w := find(o.row, o.region);
    if w < NUM_WAYS then
      if o.row[w].state = FValid then
        o.row[w].present := true;
        o.modifies := true;
        if NUM_WAYS > 1 then lru[o.set] := 1 - w; endif;
        granted[o.region] := true;
        tracker[o.tracker].state := TIdle;
        undefine tracker[o.tracker].region;
      else
        tracker[o.tracker].state := TParked;
      endif;
    elsif exists x: Way do o.row[x].state = FInvalid endexists then
      w := NUM_WAYS;
      for x: Way do
        if w = NUM_WAYS & o.row[x].state = FInvalid then w := x; endif;
      endfor;
      o.row[w].state := FValid;
      o.row[w].region := o.region;
      o.row[w].present := true;
      o.modifies := true;
      if NUM_WAYS > 1 then lru[o.set] := 1 - w; endif;
      granted[o.region] := true;
      tracker[o.tracker].state := TIdle;
      undefine tracker[o.tracker].region;
    else
      tracker[o.tracker].state := TParked;
      if !set_recalling(o.row) then
        if recall_state = RIdle then
          start_recall(o, pick_victim(o.row, o.set));
        elsif VICTIM_QUEUE & !queued(o.set) & !(recall_state != RIdle & recall_set = o.set) then
          victim_queue[victim_count] := o.set;
          victim_count := victim_count + 1;
        endif;
      endif;
    endif;
  endswitch;
end;

procedure pop_victim();
begin
  for i: 0..VICTIM_QUEUE_DEPTH - 1 do
    if i + 1 < victim_count then victim_queue[i] := victim_queue[i + 1]; endif;
  endfor;
  victim_count := victim_count - 1;
  undefine victim_queue[victim_count];
end;

startstate "reset"
  for s: SetId do
    for w: Way do
      undefine ram[s][w];
      ram[s][w].state := FInvalid;
    endfor;
    lru[s] := 0;
  endfor;
  for g: Stage do clear_op(pipe[g]); endfor;
  clear_op(written);
  for t: TrackerId do
    undefine tracker[t];
    tracker[t].state := TIdle;
  endfor;
  recall_state := RIdle;
  undefine recall_set;
  undefine recall_way;
  undefine recall_region;
  victim_count := 0;
  undefine victim_queue;
  pick_pending := false;
  walk_state := WIdle;
  undefine walk_region;
  walks_left := MAINTENANCE_WALKS;
  for r: Region do granted[r] := false; endfor;
endstartstate;

-- host requests arrive at idle trackers between clocks
ruleset t: TrackerId do
  ruleset r: Region do
    rule "host request arrives"
      tracker[t].state = TIdle
    ==>
    begin
      tracker[t].state := TPending;
      tracker[t].region := r;
    endrule;
  endruleset;
endruleset;

ruleset r: Region do
  rule "driver starts a filter drain"
    walks_left > 0 & walk_state = WIdle
  ==>
  begin
    walks_left := walks_left - 1;
    walk_state := WPending;
    walk_region := r;
  endrule;
endruleset;

rule "host returns RecallAck"
  recall_state = RSent
==>
begin
  recall_state := RDone;
endrule;

-- one clock: write back, decide, shift, then issue by priority
ruleset lookup: 0..NUM_REGIONS do
  rule "clock"
    GPU_LOOKUPS | lookup = NUM_REGIONS
  ==>
  var issue: Op;
  var port_busy: boolean;
  var chosen: boolean;
  begin
    -- decide stage, with the row read two clocks ago
    if pipe[DECIDE_STAGE].valid then
      decide(pipe[DECIDE_STAGE]);
    endif;

    -- write-back stage
    if pipe[LAST_STAGE].valid & pipe[LAST_STAGE].modifies then
      ram[pipe[LAST_STAGE].set] := pipe[LAST_STAGE].row;
      written := pipe[LAST_STAGE];
    else
      clear_op(written);
    endif;

    -- data stage picks up the row read last clock
    if pipe[0].valid then
      pipe[0].row := ram[pipe[0].set];
    endif;

    -- a modifying operation entering write-back holds the port
    port_busy := pipe[LAST_STAGE - 1].valid & pipe[LAST_STAGE - 1].modifies;

    for g: Stage do
      if g = LAST_STAGE then
      else
        pipe[LAST_STAGE - g] := pipe[LAST_STAGE - g - 1];
      endif;
    endfor;

    clear_op(issue);
    chosen := false;
    if !port_busy then
      if recall_state = RDone then
        chosen := true;
        issue.kind := RecallDone;
        issue.set := recall_set;
        recall_state := RInPipe;
      endif;
      if !chosen then
        for t: TrackerId do
          if !chosen & tracker[t].state = TPending then
            chosen := true;
            issue.kind := HostRequest;
            issue.set := set_of(tracker[t].region);
            issue.region := tracker[t].region;
            issue.tracker := t;
            tracker[t].state := TInPipe;
          endif;
        endfor;
      endif;
      if !chosen & pick_pending & victim_count > 0 & recall_state = RIdle then
        chosen := true;
        issue.kind := VictimPick;
        issue.set := victim_queue[0];
        pop_victim();
        pick_pending := false;
      endif;
      if !chosen & walk_state = WPending then
        chosen := true;
        issue.kind := MaintenanceWalk;
        issue.set := set_of(walk_region);
        issue.region := walk_region;
        walk_state := WInPipe;
      endif;
      if !chosen & GPU_LOOKUPS & lookup < NUM_REGIONS then
        chosen := true;
        issue.kind := GpuLookup;
        issue.set := set_of(lookup);
        issue.region := lookup;
      endif;
    endif;
    if chosen then
      issue.valid := true;
      issue.modifies := false;
    endif;
    pipe[0] := issue;
  endrule;
endruleset;

invariant "one entry per region"
  forall s: SetId do forall w: Way do forall x: Way do
    (w != x & ram[s][w].state != FInvalid & ram[s][x].state != FInvalid) ->
      ram[s][w].region != ram[s][x].region
  endforall endforall endforall;

invariant "granted regions stay in the filter"
  forall r: Region do
    granted[r] ->
      ((exists w: Way do
         ram[set_of(r)][w].state != FInvalid & ram[set_of(r)][w].region = r &
         ram[set_of(r)][w].present
       endexists) |
       exists g: Stage do
         pipe[g].valid & pipe[g].modifies & pipe[g].set = set_of(r)
       endexists)
  endforall;

liveness "every parked request is served"
  (forall t: TrackerId do tracker[t].state = TIdle endforall) & walk_state = WIdle;
