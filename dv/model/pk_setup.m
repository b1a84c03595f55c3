-- =============================================================================
-- pk_setup.m : guaranteed-flow setup handshake model
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and rule switches
-- -----------------------------------------------------------------------------

-- Two tags that both fit at the source and compete for one unit of rate is
-- the smallest size at which setups collide at the destination. Three slots
-- let a Release overtake its Setup and a retried copy. Every RULE_ switch is
-- true in the checked model. The counterexample runs clear one switch at a
-- time and must fail.

const
  TAGS                 : 2;
  SLOTS                : 3;
  BUFFER_CAP           : 2;
  RATE_CAP             : 1;

  RULE_RELEASE_RETRY   : true;
  RULE_FREE_TOMBSTONE  : true;
  RULE_REFUSE_RELEASE  : true;
  RULE_HELD_TOMBSTONE  : true;
  RULE_TOMBSTONE_GUARD : true;
  RULE_TAG_QUARANTINE  : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  tag_t        : scalarset(TAGS);
  down_slot_t  : scalarset(SLOTS);
  up_slot_t    : scalarset(SLOTS);

  source_t     : enum { S_FREE, S_WAIT, S_ACTIVE, S_RELEASING, S_QUIET };
  dest_t       : enum { D_FREE, D_HELD, D_TOMB };
  kind_t       : enum { SETUP, ACCEPT, REFUSE, RELEASE, RELEASE_ACK };

  message_t : record
    kind : kind_t;
    tag  : tag_t;
  end;

var
  source      : array [tag_t] of source_t;
  dest        : array [tag_t] of dest_t;
  buffer_used : 0..BUFFER_CAP;
  rate_used   : 0..RATE_CAP;
  down        : array [down_slot_t] of message_t;
  up          : array [up_slot_t] of message_t;

-- -----------------------------------------------------------------------------
-- Channels
-- -----------------------------------------------------------------------------

-- A message sent into a full channel is lost, like any other loss.

procedure send_down(kind : kind_t; tag : tag_t);
var
  done : boolean;
begin
  done := false;
  for s : down_slot_t do
    if !done & isundefined(down[s].kind) then
      down[s].kind := kind;
      down[s].tag  := tag;
      done := true;
    endif;
  endfor;
end;

procedure send_up(kind : kind_t; tag : tag_t);
var
  done : boolean;
begin
  done := false;
  for s : up_slot_t do
    if !done & isundefined(up[s].kind) then
      up[s].kind := kind;
      up[s].tag  := tag;
      done := true;
    endif;
  endfor;
end;

function tag_in_flight(t : tag_t) : boolean;
begin
  return (exists s : down_slot_t do !isundefined(down[s].kind) & down[s].tag = t endexists)
       | (exists s : up_slot_t do !isundefined(up[s].kind) & up[s].tag = t endexists);
end;

function setup_in_flight(t : tag_t) : boolean;
begin
  return exists s : down_slot_t do
    !isundefined(down[s].kind) & down[s].kind = SETUP & down[s].tag = t
  endexists;
end;

function channels_empty() : boolean;
begin
  return (forall s : down_slot_t do isundefined(down[s].kind) endforall)
       & (forall s : up_slot_t do isundefined(up[s].kind) endforall);
end;

-- -----------------------------------------------------------------------------
-- Source
-- -----------------------------------------------------------------------------

procedure source_close(t : tag_t);
begin
  source[t] := S_RELEASING;
  send_down(RELEASE, t);
end;

ruleset t : tag_t do

  rule "software request"
    source[t] = S_FREE & buffer_used < BUFFER_CAP
  ==>
  begin
    buffer_used := buffer_used + 1;
    source[t] := S_WAIT;
    send_down(SETUP, t);
  end;

  rule "setup retry"
    source[t] = S_WAIT
  ==>
  begin
    send_down(SETUP, t);
  end;

  rule "setup timeout"
    source[t] = S_WAIT
  ==>
  begin
    buffer_used := buffer_used - 1;
    source_close(t);
  end;

  rule "software teardown"
    source[t] = S_ACTIVE
  ==>
  begin
    buffer_used := buffer_used - 1;
    source_close(t);
  end;

  rule "release retry"
    source[t] = S_RELEASING & RULE_RELEASE_RETRY
  ==>
  begin
    send_down(RELEASE, t);
  end;

  rule "release given up"
    source[t] = S_RELEASING & !RULE_RELEASE_RETRY
  ==>
  begin
    source[t] := S_QUIET;
  end;

  -- The quarantine lasts until every message of the tag is gone and the
  -- destination has dropped its tombstone.
  rule "quarantine end"
    source[t] = S_QUIET
    & (!RULE_TAG_QUARANTINE | (!tag_in_flight(t) & dest[t] = D_FREE))
  ==>
  begin
    source[t] := S_FREE;
  end;

end;

procedure source_receive(m : message_t);
var
  t : tag_t;
begin
  t := m.tag;
  assert source[t] != S_FREE "message for a free tag";

  switch m.kind
  case ACCEPT:
    if source[t] = S_WAIT then
      source[t] := S_ACTIVE;
    endif;
    cover "late accept while releasing" source[t] = S_RELEASING;

  case REFUSE:
    cover "stale refuse for an active flow" source[t] = S_ACTIVE;
    if source[t] = S_WAIT then
      buffer_used := buffer_used - 1;
      if RULE_REFUSE_RELEASE then
        source_close(t);
      else
        source[t] := S_QUIET;
      endif;
    endif;

  case RELEASE_ACK:
    assert source[t] = S_RELEASING | source[t] = S_QUIET "release ack without a release";
    if source[t] = S_RELEASING then
      source[t] := S_QUIET;
    endif;

  else
    error "source received a request";
  endswitch;
end;

-- -----------------------------------------------------------------------------
-- Destination
-- -----------------------------------------------------------------------------

-- A free tag may be refused even when rate is left, because other sources can
-- hold the port's rate.

procedure dest_receive(m : message_t; admit : boolean);
var
  t : tag_t;
begin
  t := m.tag;

  switch m.kind
  case SETUP:
    switch dest[t]
    case D_FREE:
      cover "setups collide on the rate" rate_used = RATE_CAP;
      if admit & rate_used < RATE_CAP then
        rate_used := rate_used + 1;
        dest[t] := D_HELD;
        send_up(ACCEPT, t);
      else
        send_up(REFUSE, t);
      endif;
    case D_HELD:
      send_up(ACCEPT, t);
    case D_TOMB:
      cover "setup refused by a tombstone" true;
      send_up(REFUSE, t);
    endswitch;

  case RELEASE:
    switch dest[t]
    case D_FREE:
      cover "release for an unknown tag" true;
      if RULE_FREE_TOMBSTONE then
        dest[t] := D_TOMB;
      endif;
    case D_HELD:
      rate_used := rate_used - 1;
      if RULE_HELD_TOMBSTONE then
        dest[t] := D_TOMB;
      else
        dest[t] := D_FREE;
      endif;
    case D_TOMB:
    endswitch;
    send_up(RELEASE_ACK, t);

  else
    error "destination received an answer";
  endswitch;
end;

ruleset t : tag_t do

  rule "tombstone expiry"
    dest[t] = D_TOMB & (!RULE_TOMBSTONE_GUARD | !setup_in_flight(t))
  ==>
  begin
    dest[t] := D_FREE;
  end;

end;

-- -----------------------------------------------------------------------------
-- Delivery, loss and duplication
-- -----------------------------------------------------------------------------

ruleset s : down_slot_t; admit : boolean do

  rule "deliver to destination"
    !isundefined(down[s].kind)
  ==>
  var
    m : message_t;
  begin
    m := down[s];
    undefine down[s];
    dest_receive(m, admit);
  end;

end;

ruleset s : up_slot_t do

  rule "deliver to source"
    !isundefined(up[s].kind)
  ==>
  var
    m : message_t;
  begin
    m := up[s];
    undefine up[s];
    source_receive(m);
  end;

end;

ruleset s : down_slot_t do

  rule "lose toward destination"
    !isundefined(down[s].kind)
  ==>
  begin
    undefine down[s];
  end;

  rule "duplicate toward destination"
    !isundefined(down[s].kind)
  ==>
  begin
    send_down(down[s].kind, down[s].tag);
  end;

end;

ruleset s : up_slot_t do

  rule "lose toward source"
    !isundefined(up[s].kind)
  ==>
  begin
    undefine up[s];
  end;

  rule "duplicate toward source"
    !isundefined(up[s].kind)
  ==>
  begin
    send_up(up[s].kind, up[s].tag);
  end;

end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate "reset"
begin
  for t : tag_t do
    source[t] := S_FREE;
    dest[t]   := D_FREE;
  endfor;
  buffer_used := 0;
  rate_used   := 0;
  undefine down;
  undefine up;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

function buffer_count() : 0..TAGS;
var
  n : 0..TAGS;
begin
  n := 0;
  for t : tag_t do
    if source[t] = S_WAIT | source[t] = S_ACTIVE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function rate_count() : 0..TAGS;
var
  n : 0..TAGS;
begin
  n := 0;
  for t : tag_t do
    if dest[t] = D_HELD then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function quiet() : boolean;
begin
  return channels_empty()
       & forall t : tag_t do source[t] != S_WAIT & source[t] != S_RELEASING endforall;
end;

invariant "buffer minimum counted once per held tag"
  buffer_used = buffer_count();

invariant "rate counted once per held tag"
  rate_used = rate_count();

invariant "no orphan rate at the destination"
  forall t : tag_t do
    dest[t] = D_HELD
    -> (source[t] = S_WAIT | source[t] = S_ACTIVE | source[t] = S_RELEASING)
  endforall;

invariant "active flow holds its rate"
  forall t : tag_t do
    source[t] = S_ACTIVE -> dest[t] = D_HELD
  endforall;

invariant "both ends agree once quiet"
  quiet()
  -> forall t : tag_t do (source[t] = S_ACTIVE) = (dest[t] = D_HELD) endforall;

liveness "quiet state reachable"
  quiet();
