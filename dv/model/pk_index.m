-- =============================================================================
-- pk_index.m : packet index continuity across peer sessions
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and rule switches
-- -----------------------------------------------------------------------------

-- The Sync exchange of pk_sync.m with its rules fixed, reduced to one data
-- cell and one retry tag, plus the clean flag of Sync requests and acks.
-- Device 0 (A) sends data cells to device 1 (B), and B returns credits that
-- carry its transmit epoch. Ghost state says whether A's packet index and
-- B's index base are at their reset value, and whether B's base belongs to
-- A's index. Every RULE_ switch is true in the checked model, and the
-- counterexample runs clear one switch at a time and must fail.

const
  CONTROL_SLOTS          : 2;
  DATA_SLOTS             : 1;
  EPOCHS                 : 4;
  SEQUENCES              : 1;
  TAGS                   : 1;
  RESET_EPOCH            : 0;

  RULE_CLEAN_RESTART     : true;
  RULE_CREDIT_USED       : true;
  RULE_CREDIT_EPOCH      : true;
  RULE_GUARD_CREDIT      : true;

-- Time is abstract. A message's age toward a device says whether it was sent
-- before that device's last reset (EARLIER), while such a message was still
-- in flight (ECHO), or later (FRESH). The hold-off and the guard end only
-- when the messages that their real-time bounds cover are gone.
  FRESH                  : 0;
  ECHO                   : 1;
  EARLIER                : 2;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  device_t       : 0..1;
  epoch_t        : 0..EPOCHS-1;
  sequence_t     : 0..SEQUENCES;
  tag_t          : 0..TAGS-1;
  age_t          : FRESH..EARLIER;
  control_slot_t : scalarset(CONTROL_SLOTS);
  data_slot_t    : scalarset(DATA_SLOTS);

  link_t         : enum { L_HOLD, L_REQUEST, L_SYNCED };
  kind_t         : enum { SYNC_REQUEST, SYNC_ACK, CREDIT };

  -- stamp is the epoch the requester puts on its cells, accept the epoch it
  -- takes from the answerer. The ghost settled marks a request that was
  -- still in flight when its sender became synchronized. An ack is fresh
  -- when its session started after the requester's last reset, and live
  -- while no reset has ended that session.
  control_t : record
    kind    : kind_t;
    tag     : tag_t;
    stamp   : epoch_t;
    accept  : epoch_t;
    settled : boolean;
    fresh   : boolean;
    live    : boolean;
    clean   : boolean;
    old     : boolean;
    age     : array [device_t] of age_t;
  end;

  -- The ghost stale marks a cell that the receiver must never accept, held
  -- a cell that was in flight when that device's guard last started.
  cell_t : record
    epoch : epoch_t;
    seq   : 0..SEQUENCES-1;
    stale : boolean;
    orphan : boolean;
    held  : array [device_t] of boolean;
    age   : array [device_t] of age_t;
  end;

  peer_t : record
    link     : link_t;
    tag      : tag_t;
    guard    : boolean;
    tx_epoch : epoch_t;
    rx_epoch : epoch_t;
  end;

-- A session starts at a full sync and ends at a reset of either device.
-- joined says that a device's traffic state belongs to the live session, open
-- that the requester may still join it, and rebooted that the device was
-- reset after its last sync (all ghost). last_tx and last_rx hold the epochs
-- of a device's last session, and are undefined after its reset.
var
  peer    : array [device_t] of peer_t;
  control : array [device_t] of array [control_slot_t] of control_t;
  data    : array [data_slot_t] of cell_t;
  tx_seq  : sequence_t;
  credit  : boolean;
  rx_next : sequence_t;
  joined   : array [device_t] of boolean;
  open     : array [device_t] of boolean;
  rebooted : array [device_t] of boolean;
  last_tx  : array [device_t] of epoch_t;
  last_rx  : array [device_t] of epoch_t;
  used     : array [device_t] of boolean;
  zero     : array [device_t] of boolean;
  paired   : boolean;

-- -----------------------------------------------------------------------------
-- Channels
-- -----------------------------------------------------------------------------

-- control[d] holds the messages travelling toward device d

function aged_in_flight(d : device_t; level : age_t) : boolean;
begin
  return (exists s : data_slot_t do
            !isundefined(data[s].seq) & data[s].age[d] >= level
          endexists)
       | (exists e : device_t do
            exists s : control_slot_t do
              !isundefined(control[e][s].kind) & control[e][s].age[d] >= level
            endexists
          endexists);
end;

-- A message sent into a full channel is lost
procedure send(target : device_t; m : control_t);
var
  done : boolean;
  sent : control_t;
begin
  sent := m;
  for d : device_t do
    if aged_in_flight(d, EARLIER) & sent.age[d] = FRESH then
      sent.age[d] := ECHO;
    endif;
  endfor;

  done := false;
  for s : control_slot_t do
    if !done & isundefined(control[target][s].kind) then
      control[target][s] := sent;
      done := true;
    endif;
  endfor;
end;

procedure send_request(from : device_t);
var
  m : control_t;
begin
  undefine m;
  m.kind    := SYNC_REQUEST;
  m.tag     := peer[from].tag;
  m.clean   := !used[from];
  assert !m.clean | zero[from] "clean request from a used state";
  m.settled := false;
  for d : device_t do
    m.age[d] := FRESH;
  endfor;
  send(1 - from, m);
end;

-- An answer to a request sent before the requester's reset counts as sent
-- within one delay of that reset.
procedure send_ack(from : device_t; request : control_t);
var
  m : control_t;
begin
  undefine m;
  m.kind    := SYNC_ACK;
  m.tag     := request.tag;
  m.clean   := !used[from];
  assert !m.clean | zero[from] "clean ack from a used state";
  m.stamp   := peer[from].rx_epoch;
  m.accept  := peer[from].tx_epoch;
  m.fresh   := open[1 - from];
  m.live    := open[1 - from] & joined[from];
  for d : device_t do
    m.age[d] := FRESH;
  endfor;
  if request.age[1 - from] = EARLIER then
    m.age[1 - from] := ECHO;
  endif;
  send(1 - from, m);
end;

function acks_toward(d : device_t) : boolean;
begin
  return exists s : control_slot_t do
    !isundefined(control[d][s].kind) & control[d][s].kind = SYNC_ACK
  endexists;
end;

function settled_toward(d : device_t) : boolean;
begin
  return exists s : control_slot_t do
    !isundefined(control[d][s].kind) & control[d][s].kind = SYNC_REQUEST
    & control[d][s].settled
  endexists;
end;

function control_empty() : boolean;
begin
  return forall d : device_t do
    forall s : control_slot_t do isundefined(control[d][s].kind) endforall
  endforall;
end;

-- Credits toward A that were in flight when B's guard last started
function old_credit_toward_a() : boolean;
begin
  return exists s : control_slot_t do
    !isundefined(control[0][s].kind) & control[0][s].kind = CREDIT & control[0][s].old
  endexists;
end;

function held_in_flight(d : device_t) : boolean;
begin
  return exists s : data_slot_t do
    !isundefined(data[s].seq) & data[s].held[d]
  endexists;
end;

-- -----------------------------------------------------------------------------
-- Ghost bookkeeping
-- -----------------------------------------------------------------------------

-- Called when device d leaves L_REQUEST for L_SYNCED
procedure settle_requests(d : device_t);
begin
  for s : control_slot_t do
    if !isundefined(control[1 - d][s].kind) & control[1 - d][s].kind = SYNC_REQUEST then
      control[1 - d][s].settled := true;
    endif;
  endfor;
end;

-- Ends the live session, and for acks toward d also their freshness
procedure close_acks(d : device_t);
begin
  for e : device_t do
    for s : control_slot_t do
      if !isundefined(control[e][s].kind) & control[e][s].kind = SYNC_ACK then
        control[e][s].live := false;
        if e = d then
          control[e][s].fresh := false;
        endif;
      endif;
    endfor;
  endfor;
end;

procedure mark_stale();
begin
  for s : data_slot_t do
    if !isundefined(data[s].seq) then
      data[s].stale := true;
    endif;
  endfor;
end;

procedure start_guard(d : device_t);
begin
  peer[d].guard := true;
  if d = 1 then
    for s : control_slot_t do
      if !isundefined(control[0][s].kind) & control[0][s].kind = CREDIT then
        control[0][s].old := true;
      endif;
    endfor;
  endif;
  for s : data_slot_t do
    if !isundefined(data[s].seq) then
      data[s].held[d] := true;
    endif;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Traffic state toward the peer
-- -----------------------------------------------------------------------------

-- The sender side exists on A and the receiver side on B, and only while the
-- device is synchronized.

procedure restart_traffic(d : device_t);
begin
  if d = 0 then
    tx_seq := 0;
    credit := false;
  else
    rx_next := 0;
  endif;
end;

procedure clear_traffic(d : device_t);
begin
  if d = 0 then
    undefine tx_seq;
    undefine credit;
  else
    undefine rx_next;
  endif;
end;

-- Packet index state: A's index toward B and B's base for A. zero is the
-- reset value, paired says that B's base belongs to A's index.
procedure orphan_cells();
begin
  for s : data_slot_t do
    if !isundefined(data[s].seq) then
      data[s].orphan := true;
    endif;
  endfor;
end;

procedure index_pulse(d : device_t; restart : boolean);
begin
  cover "restart on a clean message" restart;
  cover "session continued on a used message" !restart & !zero[d] & !zero[1 - d];
  if restart & RULE_CLEAN_RESTART then
    orphan_cells();
    zero[d] := true;
    used[d] := false;
    paired  := zero[1 - d];
  endif;
end;

-- A full sync treats the requester as reset. The answerer restarts its
-- traffic state toward it, returns its credit, advances both epochs and
-- leaves every cell in flight to the old session.
procedure full_sync(d : device_t; m : control_t);
var
  tx : epoch_t;
  rx : epoch_t;
begin
  cover "full sync of a synchronized peer" peer[d].link = L_SYNCED;
  if isundefined(peer[d].tx_epoch) then
    tx := RESET_EPOCH;
    rx := RESET_EPOCH;
  else
    tx := peer[d].tx_epoch;
    rx := peer[d].rx_epoch;
  endif;
  tx := (tx + 1) % EPOCHS;
  rx := (rx + 1) % EPOCHS;
  cover "epoch wrapped" tx = 0;

  if !isundefined(last_tx[d]) then
    assert tx != last_tx[d] & rx != last_rx[d]
      "full sync repeats an epoch of the answerer's session before";
  endif;
  last_tx[d] := tx;
  last_rx[d] := rx;

  restart_traffic(d);

  mark_stale();
  close_acks(1 - d);
  joined[d]     := true;
  joined[1 - d] := false;
  open[1 - d]   := m.age[1 - d] != EARLIER;
  rebooted[d]   := false;
  if open[1 - d] then
    rebooted[1 - d] := false;
  endif;
  if peer[d].link = L_REQUEST then
    settle_requests(d);
  endif;

  undefine peer[d];
  peer[d].link     := L_SYNCED;
  peer[d].tx_epoch := tx;
  peer[d].rx_epoch := rx;
  index_pulse(d, m.clean);
  start_guard(d);
  send_ack(d, m);
end;

-- -----------------------------------------------------------------------------
-- Device rules
-- -----------------------------------------------------------------------------

-- Whether d can answer a request outside L_SYNCED: only the lower id, in
-- L_REQUEST
function answers_unsynced(d : device_t) : boolean;
begin
  return d = 0;
end;

-- A core reset of d, or d declaring its peer lost. Toward the peer both
-- drop the traffic state and the session, so the peer sees the same thing.
-- Undefined epochs stand for the reset value. Kept epochs are read only by
-- a full sync outside L_SYNCED, so a device that cannot answer there leaves
-- them and its last session undefined, which keeps the state space small.
procedure leave_session(d : device_t; keep : boolean);
var
  kept : peer_t;
begin
  undefine kept;
  if keep & answers_unsynced(d) then
    kept.tx_epoch := peer[d].tx_epoch;
    kept.rx_epoch := peer[d].rx_epoch;
  elsif !answers_unsynced(d) then
    undefine last_tx[d];
    undefine last_rx[d];
  endif;
  kept.link := L_HOLD;
  peer[d] := kept;
  clear_traffic(d);
  joined[0]   := false;
  joined[1]   := false;
  open[d]     := false;
  rebooted[d] := true;
  close_acks(d);

  -- Cells from a sender that was reset stay acceptable until the receiver
  -- learns of the reset through Sync.
  if d = 1 then
    mark_stale();
  endif;
  for s : data_slot_t do
    if !isundefined(data[s].seq) then
      data[s].age[d]  := EARLIER;
      data[s].held[d] := false;
    endif;
  endfor;
  for e : device_t do
    for s : control_slot_t do
      if !isundefined(control[e][s].kind) then
        control[e][s].age[d] := EARLIER;
      endif;
    endfor;
  endfor;
end;

ruleset d : device_t do

  rule "reset"
  begin
    leave_session(d, false);
    used[d] := false;
    zero[d] := true;
    paired  := zero[1 - d];
    orphan_cells();
    undefine last_tx[d];
    undefine last_rx[d];
  end;

  -- A synchronized device that has had no usable link to its peer for the
  -- loss time declares it lost. The link state is not modelled, because a
  -- declaration at any moment covers every link history.
  rule "peer lost"
    peer[d].link = L_SYNCED
  ==>
  begin
    leave_session(d, true);
  end;

  rule "hold-off end"
    peer[d].link = L_HOLD
    & !aged_in_flight(d, ECHO)
    & !(peer[1 - d].link = L_SYNCED & peer[1 - d].guard)
  ==>
  begin
    peer[d].link := L_REQUEST;
    peer[d].tag  := 0;
    send_request(d);
  end;

  rule "request retry"
    peer[d].link = L_REQUEST
  ==>
  begin
    if peer[d].tag < TAGS - 1 then
      peer[d].tag := peer[d].tag + 1;
    endif;
    send_request(d);
  end;

  -- Every request restarts the guard. It ends after the acks it caused, the
  -- requests that the peer sent before it was synchronized and the cells
  -- that were in flight when it last started.
  rule "guard expiry"
    peer[d].link = L_SYNCED & peer[d].guard
    & !acks_toward(1 - d) & !settled_toward(d)
    & !held_in_flight(d)
    & (d = 0 | !RULE_GUARD_CREDIT | !old_credit_toward_a())
  ==>
  begin
    peer[d].guard := false;
  end;

end;

rule "credit"
  peer[1].link = L_SYNCED
==>
var
  m : control_t;
begin
  if RULE_CREDIT_USED then
    used[1] := true;
  endif;
  undefine m;
  m.kind := CREDIT;
  m.stamp := peer[1].tx_epoch;
  m.old := false;
  for d : device_t do
    m.age[d] := FRESH;
  endfor;
  send(0, m);
end;

ruleset s : data_slot_t do

  rule "data cell"
    peer[0].link = L_SYNCED & credit & tx_seq < SEQUENCES
    & isundefined(data[s].seq)
  ==>
  begin
    data[s].epoch := peer[0].tx_epoch;
    data[s].seq   := tx_seq;
    data[s].stale := !joined[0];
    data[s].orphan := false;
    for d : device_t do
      data[s].held[d] := false;
      data[s].age[d]  := FRESH;
    endfor;
    tx_seq := tx_seq + 1;
    credit := false;
    zero[0] := false;
  end;

end;

-- -----------------------------------------------------------------------------
-- Receive
-- -----------------------------------------------------------------------------

procedure receive_control(d : device_t; m : control_t);
begin
  switch m.kind
  case SYNC_REQUEST:
    switch peer[d].link
    case L_HOLD:
    case L_REQUEST:
      if d = 0 then
        cover "crossed request reached the lower id" true;
        full_sync(d, m);
      else
        cover "crossed request dropped by the higher id" true;
      endif;
    case L_SYNCED:
      if peer[d].guard then
        assert !(rebooted[1 - d] & m.age[1 - d] != EARLIER)
          "request after a new reset taken for a late retry";
        cover "late request answered with the same epochs" true;
        start_guard(d);
        send_ack(d, m);
      else
        full_sync(d, m);
      endif;
    endswitch;

  case SYNC_ACK:
    switch peer[d].link
    case L_HOLD:
      assert m.age[d] != FRESH "ack of this boot reached a device in hold-off";
      cover "old ack dropped in hold-off" true;
    case L_REQUEST:
      assert m.fresh "ack of an old session accepted";
      assert m.tag <= peer[d].tag "ack for a tag not yet sent";
      last_tx[d] := m.stamp;
      last_rx[d] := m.accept;
      undefine peer[d];
      peer[d].link     := L_SYNCED;
      peer[d].guard    := false;
      peer[d].tx_epoch := m.stamp;
      peer[d].rx_epoch := m.accept;
      start_guard(d);
      restart_traffic(d);
      index_pulse(d, m.clean);
      settle_requests(d);
      joined[d]   := m.live;
      open[d]     := false;
      rebooted[d] := false;
    case L_SYNCED:
      assert m.stamp = peer[d].tx_epoch & m.accept = peer[d].rx_epoch
        "second ack with other epochs";
      cover "second ack ignored" true;
    endswitch;

  case CREDIT:
    assert d = 0 "credit toward the data receiver";
    if peer[d].link = L_SYNCED & (m.stamp = peer[d].rx_epoch | !RULE_CREDIT_EPOCH) then
      credit := true;
      used[0] := true;
    endif;
  endswitch;
end;

ruleset d : device_t; s : control_slot_t do

  rule "deliver control"
    !isundefined(control[d][s].kind)
  ==>
  var
    m : control_t;
  begin
    m := control[d][s];
    undefine control[d][s];
    receive_control(d, m);
  end;

  rule "lose control"
    !isundefined(control[d][s].kind)
  ==>
  begin
    undefine control[d][s];
  end;

  rule "duplicate control"
    !isundefined(control[d][s].kind)
  ==>
  begin
    send(d, control[d][s]);
  end;

end;

ruleset s : data_slot_t do

  rule "deliver data"
    !isundefined(data[s].seq)
  ==>
  var
    c : cell_t;
  begin
    c := data[s];
    undefine data[s];

    if peer[1].link != L_SYNCED then
      assert c.stale "fresh cell dropped by an unsynchronized receiver";
    elsif c.epoch != peer[1].rx_epoch then
      assert c.stale "fresh cell failed the epoch check";
      cover "old-session cell rejected by its epoch" true;
    else
      assert !c.stale "stale cell accepted";
      assert c.orphan | paired "receiver base does not belong to the sender index";
      zero[1] := false;
      cover "cell accepted" true;
      if c.seq >= rx_next then
        rx_next := c.seq + 1;
      endif;
    endif;
  end;

  rule "lose data"
    !isundefined(data[s].seq)
  ==>
  begin
    undefine data[s];
  end;

end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

-- Both devices start synchronized in one session with idle channels
startstate "synchronized"
begin
  for d : device_t do
    undefine peer[d];
    peer[d].link     := L_SYNCED;
    peer[d].guard    := false;
    peer[d].tx_epoch := RESET_EPOCH;
    peer[d].rx_epoch := RESET_EPOCH;
    last_tx[d]       := RESET_EPOCH;
    last_rx[d]       := RESET_EPOCH;
    joined[d]        := true;
    open[d]          := false;
    rebooted[d]      := false;
    used[d]          := true;
    zero[d]          := false;
  endfor;
  paired := true;
  undefine control;
  undefine data;
  tx_seq  := 0;
  credit  := false;
  rx_next := 0;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

function both_synced() : boolean;
begin
  return peer[0].link = L_SYNCED & peer[1].link = L_SYNCED;
end;

invariant "synchronized ends share one session"
  both_synced() -> (joined[0] & joined[1]);

invariant "synchronized ends agree on epochs"
  both_synced()
  -> (peer[0].tx_epoch = peer[1].rx_epoch & peer[1].tx_epoch = peer[0].rx_epoch);

invariant "receiver never ahead of sender"
  both_synced() -> rx_next <= tx_seq;

liveness "synchronized and quiet reachable"
  both_synced() & control_empty();
