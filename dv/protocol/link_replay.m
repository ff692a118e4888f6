-- Link replay, acknowledgement, credit return and bring-up between two link ends

const
  -- Sequence numbers run modulo 4 against a replay window of 3, the same
  -- ratio as 256 against 192. Go-back-N needs a modulus above the window,
  -- and 4 is the smallest one a window of 3 allows.
  SEQ_COUNT: 4;
  REPLAY_DEPTH: 3;
  PHY_DEPTH: 1;
  PACKETS: 2;
  RX_BUFFER: 2;
  RETURN_MAX: 1;
  ERRORS: 2;
  -- resets in one run, and of each end
  RESETS: 0;
  END_RESETS: RESETS;
  -- every packet flit and every credit-only flit of one stream
  FLITS_MAX: 2 * PACKETS;

  -- decisions under test (false reproduces the failing case)
  LINK_FIELDS_FROM_DROPPED: true;
  REQUEST_TIMEOUT: true;
  LINK_QUIET: true;

type
  Side: scalarset(2);
  Seq: 0..SEQ_COUNT - 1;
  Occupancy: 0..REPLAY_DEPTH;
  Distance: 0..SEQ_COUNT - 1;
  PacketId: 0..PACKETS - 1;
  PacketCount: 0..PACKETS;
  Credit: 0..RX_BUFFER;
  CreditReturn: 0..RETURN_MAX;
  FlitCount: 0..FLITS_MAX;
  PhyCount: 0..PHY_DEPTH;
  PhySlot: 0..PHY_DEPTH - 1;
  ErrorCount: 0..ERRORS;
  ResetCount: 0..RESETS;
  EndResetCount: 0..END_RESETS;
  -- An end leaves UP at most once for each reset of either end, so it
  -- starts at most RESETS streams after the first.
  Stream: 0..RESETS;
  LinkState: enum { TRAIN, INIT_SEEN, UP };

  -- sequenced part, kept in the replay buffer
  Body: record
    has_packet: boolean;
    packet: PacketId;
    credit: CreditReturn;
  end;

  Flit: record
    init: boolean;
    just_reset: boolean;
    sequenced: boolean;
    seq: Seq;
    body: Body;
    ack_valid: boolean;
    ack_seq: Seq;
    replay_request: boolean;
    replay_seq: Seq;
    -- checker only: stream of a non-INIT flit, and place of a sequenced
    -- flit in it
    stream: Stream;
    position: FlitCount;
    -- Stands in for the quiet time. A stale flit was sent before the
    -- receiver's last reset, or after it but before the sender took an
    -- INIT the receiver sent since.
    stale: boolean;
    -- INIT sent before its sender's last reset
    before_reset: boolean;
  end;

  Agent: record
    state: LinkState;

    -- transmitter
    next_seq: Seq;
    occupancy: Occupancy;
    replay_buffer: array [Seq] of Body;
    replay_active: boolean;
    replay_seq: Seq;
    credits: Credit;
    packets_sent: PacketCount;

    -- receiver
    expected: Seq;
    ack_valid: boolean;
    error_pending: boolean;
    request_pending: boolean;
    held: Credit;
    credit_owed: Credit;
    packets_delivered: PacketCount;

    -- Quiet time stand-in. The peer was reset, and no INIT it sent since
    -- has been taken, so flits sent now are stale.
    marking: boolean;
    resets: EndResetCount;

    -- checker only
    stream: Stream;
    flits_sent: FlitCount;
    flits_accepted: FlitCount;
    -- peer stream the accepted flits came from, undefined before the first
    source: Stream;
  end;

  Phy: record
    count: PhyCount;
    flits: array [PhySlot] of Flit;
  end;

var
  agents: array [Side] of Agent;
  -- phys[e] carries the flits that agent e sends
  phys: array [Side] of Phy;
  errors: ErrorCount;
  resets: ResetCount;

function peer(e: Side): Side;
begin
  for other: Side do
    if other != e then
      return other;
    end;
  end;
end;

function behind(later: Seq; earlier: Seq): Distance;
begin
  return (later + SEQ_COUNT - earlier) % SEQ_COUNT;
end;

function tail(e: Side): Seq;
begin
  return (agents[e].next_seq + SEQ_COUNT - agents[e].occupancy) % SEQ_COUNT;
end;

-- position in the sent stream of a live replay-buffer entry
function position_of(e: Side; s: Seq): FlitCount;
begin
  return agents[e].flits_sent - behind(agents[e].next_seq, s);
end;

-- A replay that has started keeps reading entries that an acknowledgement
-- freed under it, as the buffer RAM still holds them, so those stay defined.
function retained(e: Side): Distance;
var
  replay_span: Distance;
begin
  if agents[e].replay_active then
    replay_span := behind(agents[e].next_seq, agents[e].replay_seq);
    if replay_span > agents[e].occupancy then
      return replay_span;
    end;
  end;
  return agents[e].occupancy;
end;

procedure tidy(e: Side);
var
  back: Distance;
begin
  for s: Seq do
    back := behind(agents[e].next_seq, s);
    if back = 0 | back > retained(e) then
      undefine agents[e].replay_buffer[s];
    end;
  end;
end;

-- PHY lanes
procedure push(e: Side; flit: Flit);
begin
  phys[e].flits[phys[e].count] := flit;
  phys[e].count := phys[e].count + 1;
end;

procedure pop(e: Side);
begin
  for i: PhySlot do
    if i + 1 < phys[e].count then
      phys[e].flits[i] := phys[e].flits[i + 1];
    end;
  end;
  phys[e].count := phys[e].count - 1;
  undefine phys[e].flits[phys[e].count];
end;

-- Acknowledgement and replay request are filled in at every transmission
procedure seal(e: Side; var flit: Flit);
begin
  flit.init := false;
  flit.stream := agents[e].stream;
  flit.stale := agents[e].marking;
  flit.ack_valid := agents[e].ack_valid;
  if agents[e].ack_valid then
    flit.ack_seq := (agents[e].expected + SEQ_COUNT - 1) % SEQ_COUNT;
  end;
  flit.replay_request := agents[e].request_pending;
  if agents[e].request_pending then
    flit.replay_seq := agents[e].expected;
    agents[e].request_pending := false;
  end;
  push(e, flit);
end;

procedure send_new(e: Side; body: Body);
var
  flit: Flit;
begin
  assert isundefined(agents[e].replay_buffer[agents[e].next_seq].has_packet)
    "new flit overwrites a live replay entry";
  undefine flit;
  flit.sequenced := true;
  flit.seq := agents[e].next_seq;
  flit.body := body;
  flit.position := agents[e].flits_sent;
  agents[e].replay_buffer[agents[e].next_seq] := body;
  agents[e].next_seq := (agents[e].next_seq + 1) % SEQ_COUNT;
  agents[e].occupancy := agents[e].occupancy + 1;
  agents[e].flits_sent := agents[e].flits_sent + 1;
  seal(e, flit);
end;

function credit_take(e: Side): CreditReturn;
begin
  if agents[e].credit_owed > RETURN_MAX then
    return RETURN_MAX;
  end;
  return agents[e].credit_owed;
end;

-- Peer acknowledgement and replay request
procedure take_link_fields(e: Side; flit: Flit);
var
  advance: Distance;
begin
  if flit.ack_valid then
    advance := behind((flit.ack_seq + 1) % SEQ_COUNT, tail(e));
    assert advance <= agents[e].occupancy "acknowledgement outside the window";
    agents[e].occupancy := agents[e].occupancy - advance;
  end;

  if flit.replay_request then
    advance := behind(flit.replay_seq, tail(e));
    assert advance <= agents[e].occupancy "replay request outside the window";
    agents[e].occupancy := agents[e].occupancy - advance;
    -- a request naming the next new number leaves a running replay alone
    if flit.replay_seq != agents[e].next_seq then
      agents[e].replay_active := true;
      agents[e].replay_seq := flit.replay_seq;
    end;
  end;

  tidy(e);
end;

procedure end_wait(e: Side);
begin
  agents[e].error_pending := false;
  agents[e].request_pending := false;
end;

procedure accept(e: Side; flit: Flit);
begin
  assert !flit.stale "flit sent before the reset delivered";
  if isundefined(agents[e].source) then
    agents[e].source := flit.stream;
  end;
  assert flit.stream = agents[e].source "flit of another session delivered";
  assert flit.position = agents[e].flits_accepted "old flit taken as new";

  if flit.body.has_packet then
    assert flit.body.packet = agents[e].packets_delivered "packet out of order";
    assert agents[e].held < RX_BUFFER "receive buffer overrun";
    agents[e].held := agents[e].held + 1;
    agents[e].packets_delivered := agents[e].packets_delivered + 1;
  end;
  assert agents[e].credits + flit.body.credit <= RX_BUFFER "credit returned twice";
  agents[e].credits := agents[e].credits + flit.body.credit;

  agents[e].expected := (agents[e].expected + 1) % SEQ_COUNT;
  agents[e].ack_valid := true;
  agents[e].flits_accepted := agents[e].flits_accepted + 1;
  end_wait(e);
end;

-- credit returns not yet taken by the end they are addressed to
function credits_on_link(e: Side): Credit;
var
  sum: 0..FLITS_MAX * RETURN_MAX;
begin
  sum := 0;
  for s: Seq do
    if behind(agents[e].next_seq, s) >= 1 & behind(agents[e].next_seq, s) <= agents[e].occupancy then
      if position_of(e, s) >= agents[peer(e)].flits_accepted then
        sum := sum + agents[e].replay_buffer[s].credit;
      end;
    end;
  end;
  return sum;
end;

-- Bring-up
procedure clear_receiver(e: Side);
begin
  agents[e].expected := 0;
  agents[e].ack_valid := false;
  end_wait(e);
  agents[e].packets_delivered := 0;
  agents[e].flits_accepted := 0;
  undefine agents[e].source;
end;

-- The transmitter and the receive buffers are held clear while the link is
-- not up, so a stream ends when the link leaves UP.
procedure leave_up(e: Side);
begin
  if agents[e].state = UP then
    assert agents[e].stream < RESETS "more streams than resets";
    agents[e].stream := agents[e].stream + 1;
  end;
  agents[e].next_seq := 0;
  agents[e].occupancy := 0;
  undefine agents[e].replay_buffer;
  agents[e].replay_active := false;
  undefine agents[e].replay_seq;
  agents[e].packets_sent := 0;
  agents[e].flits_sent := 0;
  agents[e].held := 0;
  agents[e].credit_owed := 0;
end;

-- counters and credits from a good INIT
procedure load(e: Side);
begin
  clear_receiver(e);
  agents[e].credits := RX_BUFFER;
end;

procedure come_up(e: Side; flit: Flit);
begin
  assert !flit.stale "flit sent before the reset brings the link up";
  agents[e].state := UP;
end;

procedure take_init(e: Side; flit: Flit);
begin
  if !flit.before_reset then
    agents[e].marking := false;
  end;

  switch agents[e].state
  case TRAIN:
    load(e);
    if flit.just_reset then
      agents[e].state := INIT_SEEN;
    else
      come_up(e, flit);
    end;
  case INIT_SEEN:
    load(e);
    if !flit.just_reset then
      come_up(e, flit);
    end;
  case UP:
    -- an INIT without JUST_RESET is ignored on an up link
    if flit.just_reset then
      leave_up(e);
      load(e);
      agents[e].state := INIT_SEEN;
    end;
  end;
end;

-- receive side of the quiet time
function quiet(flit: Flit): boolean;
begin
  return LINK_QUIET & flit.stale;
end;

function request_on_lane(e: Side): boolean;
begin
  for i: PhySlot do
    if i < phys[e].count then
      if phys[e].flits[i].replay_request then
        return true;
      end;
    end;
  end;
  return false;
end;

startstate "link up"
  for e: Side do
    undefine agents[e];
    agents[e].state := UP;
    agents[e].marking := false;
    agents[e].resets := 0;
    agents[e].stream := 0;
    agents[e].source := 0;
    agents[e].next_seq := 0;
    agents[e].occupancy := 0;
    agents[e].replay_active := false;
    agents[e].credits := RX_BUFFER;
    agents[e].packets_sent := 0;
    agents[e].expected := 0;
    agents[e].ack_valid := false;
    agents[e].error_pending := false;
    agents[e].request_pending := false;
    agents[e].held := 0;
    agents[e].credit_owed := 0;
    agents[e].packets_delivered := 0;
    agents[e].flits_sent := 0;
    agents[e].flits_accepted := 0;
    undefine phys[e];
    phys[e].count := 0;
  end;
  errors := 0;
  resets := 0;
end;

ruleset e: Side do

  -- Transmitter
  rule "resend from the replay buffer"
    agents[e].replay_active & phys[e].count < PHY_DEPTH
  ==>
  var
    flit: Flit;
    s: Seq;
  begin
    s := agents[e].replay_seq;
    assert !isundefined(agents[e].replay_buffer[s].has_packet) "replay reads a freed entry";
    undefine flit;
    flit.sequenced := true;
    flit.seq := s;
    flit.body := agents[e].replay_buffer[s];
    flit.position := position_of(e, s);
    agents[e].replay_seq := (s + 1) % SEQ_COUNT;
    if agents[e].replay_seq = agents[e].next_seq then
      agents[e].replay_active := false;
      undefine agents[e].replay_seq;
    end;
    tidy(e);
    seal(e, flit);
  end;

  rule "send a packet"
    agents[e].state = UP & !agents[e].replay_active & phys[e].count < PHY_DEPTH
    & agents[e].occupancy < REPLAY_DEPTH
    & agents[e].packets_sent < PACKETS & agents[e].credits > 0
  ==>
  var
    body: Body;
  begin
    body.has_packet := true;
    body.packet := agents[e].packets_sent;
    body.credit := credit_take(e);
    agents[e].credit_owed := agents[e].credit_owed - body.credit;
    agents[e].credits := agents[e].credits - 1;
    agents[e].packets_sent := agents[e].packets_sent + 1;
    send_new(e, body);
  end;

  rule "send a credit-only flit"
    agents[e].state = UP & !agents[e].replay_active & phys[e].count < PHY_DEPTH
    & agents[e].occupancy < REPLAY_DEPTH & agents[e].credit_owed > 0
  ==>
  var
    body: Body;
  begin
    undefine body;
    body.has_packet := false;
    body.credit := credit_take(e);
    agents[e].credit_owed := agents[e].credit_owed - body.credit;
    send_new(e, body);
  end;

  -- The idle flit names the next new number even during a replay.
  rule "send an idle flit"
    agents[e].state = UP & phys[e].count < PHY_DEPTH
  ==>
  var
    flit: Flit;
  begin
    undefine flit;
    flit.sequenced := false;
    flit.seq := agents[e].next_seq;
    seal(e, flit);
  end;

  rule "send an INIT flit"
    agents[e].state != UP & phys[e].count < PHY_DEPTH
  ==>
  var
    flit: Flit;
  begin
    undefine flit;
    flit.init := true;
    flit.just_reset := agents[e].state = TRAIN;
    flit.sequenced := false;
    flit.ack_valid := false;
    flit.replay_request := false;
    flit.stale := agents[e].marking;
    flit.before_reset := false;
    push(e, flit);
  end;

  -- PHY errors
  rule "corrupt a flit"
    phys[e].count > 0 & errors < ERRORS
  ==>
  var
    r: Side;
  begin
    errors := errors + 1;
    r := peer(e);
    if !quiet(phys[e].flits[0]) & agents[r].state != TRAIN
       & !agents[r].error_pending then
      agents[r].error_pending := true;
      agents[r].request_pending := true;
    end;
    pop(e);
  end;

  -- Resets
  rule "reset"
    resets < RESETS & agents[e].resets < END_RESETS
  ==>
  begin
    resets := resets + 1;
    agents[e].resets := agents[e].resets + 1;
    for i: PhySlot do
      if i < phys[peer(e)].count then
        phys[peer(e)].flits[i].stale := true;
      end;
      if i < phys[e].count then
        if phys[e].flits[i].init then
          phys[e].flits[i].before_reset := true;
        end;
      end;
    end;
    agents[peer(e)].marking := true;
    agents[e].marking := false;

    leave_up(e);
    clear_receiver(e);
    agents[e].credits := 0;
    agents[e].state := TRAIN;
  end;

  -- Receiver
  rule "receive a good flit"
    phys[e].count > 0
  ==>
  var
    flit: Flit;
    r: Side;
    in_order: boolean;
  begin
    flit := phys[e].flits[0];
    pop(e);
    r := peer(e);

    if quiet(flit) then
      -- dropped unseen
    elsif flit.init then
      take_init(r, flit);
    elsif agents[r].state != TRAIN then
      if agents[r].state = INIT_SEEN then
        come_up(r, flit);
      end;
      in_order := flit.seq = agents[r].expected;

      if LINK_FIELDS_FROM_DROPPED | in_order then
        take_link_fields(r, flit);
      end;

      if flit.sequenced then
        if in_order then
          accept(r, flit);
        elsif !isundefined(agents[r].source) & flit.stream = agents[r].source then
          assert flit.position != agents[r].flits_accepted "expected flit dropped";
          if !agents[r].error_pending then
            assert flit.position < agents[r].flits_accepted "new flit dropped as a duplicate";
          end;
        end;
      elsif in_order & agents[r].error_pending then
        end_wait(r);
      end;
    end;
  end;

  -- The timeout (256 cycles) is longer than the round trip (112 cycles), so it
  -- fires only once the last request has left the lane, taken or lost.
  rule "replay request timeout"
    REQUEST_TIMEOUT & agents[e].error_pending & !agents[e].request_pending
    & !request_on_lane(e)
  ==>
  begin
    agents[e].request_pending := true;
  end;

  rule "free a receive buffer entry"
    agents[e].held > 0
  ==>
  begin
    agents[e].held := agents[e].held - 1;
    agents[e].credit_owed := agents[e].credit_owed + 1;
  end;

end;

-- Checks
function bound(r: Side; s: Side): boolean;
begin
  if isundefined(agents[r].source) then
    return false;
  end;
  return agents[r].source = agents[s].stream;
end;

-- both ends up in one session, with only its flits on the lanes
function settled(): boolean;
begin
  for e: Side do
    if agents[e].state != UP then
      return false;
    end;
    if !isundefined(agents[e].source) & !bound(e, peer(e)) then
      return false;
    end;
    for i: PhySlot do
      if i < phys[e].count then
        if phys[e].flits[i].init | phys[e].flits[i].stale
           | phys[e].flits[i].stream != agents[e].stream then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

invariant "acknowledged flits were taken"
  forall e: Side do
    bound(peer(e), e)
    -> agents[e].flits_sent - agents[e].occupancy <= agents[peer(e)].flits_accepted
       & agents[peer(e)].flits_accepted <= agents[e].flits_sent
  end;

invariant "credits conserved"
  settled() ->
  forall e: Side do
    agents[e].credits
    + (agents[e].packets_sent - agents[peer(e)].packets_delivered)
    + agents[peer(e)].held + agents[peer(e)].credit_owed
    + credits_on_link(peer(e))
    = RX_BUFFER
  end;

invariant "credits restored at quiescence"
  settled() ->
  forall e: Side do
    (phys[e].count = 0 & phys[peer(e)].count = 0
     & agents[e].occupancy = 0 & agents[peer(e)].occupancy = 0
     & agents[peer(e)].held = 0 & agents[peer(e)].credit_owed = 0
     & agents[peer(e)].packets_delivered = PACKETS)
    -> agents[e].credits = RX_BUFFER
  end;

liveness "the link comes up and every packet is delivered"
  forall e: Side do
    agents[e].state = UP & agents[e].packets_delivered = PACKETS
    & agents[e].credits = RX_BUFFER
  end;
