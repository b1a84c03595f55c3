-- =============================================================================
-- pk_credit.m : credit, overdraft right and flow status of one VOQ
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and rule switches
-- -----------------------------------------------------------------------------

-- One source VOQ and its egress scheduler. A credit is CREDIT units and a
-- packet costs 1 or JUMBO units, so a jumbo needs the overdraft right or two
-- credits. The page factor is 1: a packet takes its cost in the egress buffer,
-- and the charge is F = O + JUMBO while P is set, max(O, CREDIT) while O > 0,
-- and 0 otherwise. Every RULE_ switch is true in the checked model. The
-- counterexample runs clear one switch at a time and must fail.

-- Time is abstract. Ghost marks stand for the real-time bounds the design
-- relies on: SETTLE_WAIT for the packets sent before a settle, SYNC_GUARD for
-- the credit messages of a pair that a VOQ_ATTR write stops naming, and the
-- 4,096 credit counts, far more than are issued while a message is on its way.

const
  CREDIT                   : 2;
  JUMBO                    : 4;
  QUEUE_DEPTH              : 2;
  WINDOW                   : 2;
  COUNTS                   : 8;
  CREDIT_SLOTS             : 2;
  STATUS_SLOTS             : 4;
  DATA_SLOTS               : 2;

  RULE_RIGHT               : true;
  RULE_P_UNTIL_ZERO        : true;
  RULE_NEGATIVE_SETS_P     : true;
  RULE_RIGHT_OF_DELIVERY   : true;
  RULE_MERGE_FURTHER       : true;
  RULE_PROBE_WITHOUT_RIGHT : true;
  RULE_SETTLE_FENCE        : true;
  RULE_SAME_PAIR_KEPT      : true;
  RULE_ELIGIBLE_AT_ENQUEUE : true;
  RULE_UNFIT_RETURN        : true;
  RULE_STOP_SENDS_ON       : true;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------

type
  count_t   : 0..COUNTS-1;
  balance_t : -8..16;
  out_t     : -12..20;
  cost_t    : 0..JUMBO;
  wide_t    : -64..64;

  status_kind_t : enum { S_ON, S_OFF, S_RETURN, S_SETTLE };
  credit_kind_t : enum { C_CREDIT, C_PROBE };

  -- one: ON says that one credit covers the lack
  status_t : record
    kind    : status_kind_t;
    one     : boolean;
    amount  : balance_t;
    count   : count_t;
    unknown : boolean;
  end;

  -- span is the count less the count before the entry's first message. The
  -- ghost old marks a message that must be gone before the pair is named
  -- again.
  credit_t : record
    kind  : credit_kind_t;
    count : count_t;
    span  : count_t;
    right : boolean;
    old   : boolean;
  end;

  -- The ghost early marks a packet sent before the settle on its way
  packet_t : record
    cost  : cost_t;
    early : boolean;
  end;

-- Credit counts are kept relative to the scheduler's count N, which is
-- therefore always 0: an issued credit lowers every other count by one.
var
  lossy       : boolean;   -- links of the start state

  -- source VOQ
  queue       : array [0..QUEUE_DEPTH-1] of cost_t;
  queued      : 0..QUEUE_DEPTH;
  balance     : balance_t;
  right       : boolean;
  count       : count_t;
  unknown     : boolean;
  away        : boolean;
  eligible    : boolean;
  bursting    : boolean;
  burst_left  : balance_t;
  burst_right : boolean;
  popped      : 0..QUEUE_DEPTH;
  spent       : 0..QUEUE_DEPTH*JUMBO;

  -- egress scheduler
  outstanding : out_t;
  overdraft   : boolean;
  active      : boolean;
  single      : boolean;
  clearing    : boolean;
  held        : out_t;
  probing     : boolean;
  waiting     : boolean;
  settle_count   : count_t;
  settle_balance : balance_t;
  settle_unknown : boolean;

  -- channels
  statuses    : 0..STATUS_SLOTS;
  status      : array [0..STATUS_SLOTS-1] of status_t;
  credits     : 0..CREDIT_SLOTS;
  credit      : array [0..CREDIT_SLOTS-1] of credit_t;
  packets     : 0..DATA_SLOTS;
  packet      : array [0..DATA_SLOTS-1] of packet_t;

  overflow    : boolean;
  reordered   : boolean;
  stall       : boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function wrap(x : wide_t) : count_t;
var
  y : wide_t;
begin
  y := x;
  while y < 0 do y := y + COUNTS; endwhile;
  while y >= COUNTS do y := y - COUNTS; endwhile;
  return y;
end;

-- One more credit keeps the count within the step rule's window
function near(x : count_t) : boolean;
begin
  return wrap(0 - x) < COUNTS / 2 - 1;
end;

function charge(o : out_t; p : boolean) : out_t;
begin
  if o <= 0 then return 0; endif;
  if p then return o + JUMBO; endif;
  if o < CREDIT then return CREDIT; endif;
  return o;
end;

-- Without the right a packet must cost less than the balance
function fits(cost : cost_t; b : balance_t; r : boolean) : boolean;
begin
  if !RULE_RIGHT then return b > 0; endif;
  return cost < b | (b > 0 & r);
end;

function backlog() : wide_t;
var
  sum : wide_t;
begin
  sum := 0;
  for i : 0..QUEUE_DEPTH-1 do
    if i < queued then sum := sum + queue[i]; endif;
  endfor;
  return sum;
end;

function status_on() : boolean;
begin
  return queued > 0 & balance < 2 * CREDIT;
end;

function credit_room() : boolean;
begin
  return credits < CREDIT_SLOTS;
end;

function settle_on_way() : boolean;
begin
  return exists i : 0..STATUS_SLOTS-1 do i < statuses & status[i].kind = S_SETTLE endexists;
end;

-- A VOQ with a backlog and nothing on its way
function idle_wait() : boolean;
begin
  return queued > 0 & !eligible & !bursting & statuses = 0 & credits = 0 & packets = 0;
end;

-- -----------------------------------------------------------------------------
-- Source messages
-- -----------------------------------------------------------------------------

procedure send(kind : status_kind_t; amount : wide_t; at : count_t; unk : boolean; one : boolean);
begin
  if statuses = STATUS_SLOTS then
    overflow := true;
    return;
  endif;
  clear status[statuses];
  status[statuses].kind    := kind;
  status[statuses].amount  := amount;
  status[statuses].count   := at;
  status[statuses].unknown := unk;
  status[statuses].one     := one;
  statuses := statuses + 1;
end;

procedure send_on();
begin
  send(S_ON, 0, 0, false, backlog() - balance < CREDIT);
end;

procedure send_status();
begin
  if status_on() then
    send_on();
  else
    send(S_OFF, 0, 0, false, false);
  endif;
end;

procedure give_back(amount : wide_t);
begin
  if amount != 0 then
    send(S_RETURN, amount, 0, false, false);
    balance := balance - amount;
  endif;
end;

procedure answer_probe(b : wide_t; at : count_t; unk : boolean);
begin
  send(S_SETTLE, b, at, unk, false);
  for i : 0..DATA_SLOTS-1 do
    if i < packets then packet[i].early := true; endif;
  endfor;
end;

-- An operation sends at most three messages. The owed bitmap is not modelled,
-- so a source operation waits for room instead.
function source_room() : boolean;
begin
  return statuses + 3 <= STATUS_SLOTS;
end;

-- -----------------------------------------------------------------------------
-- Scheduler helpers
-- -----------------------------------------------------------------------------

-- P after = P before, O before > 0 and O after > 0, unless set now
procedure operate(before : out_t; set : boolean);
begin
  overdraft := set | (overdraft & before > 0 & outstanding > 0);
  held := charge(outstanding, overdraft);
end;

procedure send_credit(kind : credit_kind_t; r : boolean; span : count_t);
begin
  credit[credits].kind  := kind;
  credit[credits].count := 0;
  credit[credits].span  := span;
  credit[credits].right := r;
  credit[credits].old   := false;
  credits := credits + 1;
end;

procedure advance_count();
begin
  if !unknown then count := wrap(count - 1); endif;
  for i : 0..CREDIT_SLOTS-1 do
    if i < credits then credit[i].count := wrap(credit[i].count - 1); endif;
  endfor;
  for i : 0..STATUS_SLOTS-1 do
    if i < statuses & status[i].kind = S_SETTLE & !status[i].unknown then
      status[i].count := wrap(status[i].count - 1);
    endif;
  endfor;
  if waiting & !settle_unknown then settle_count := wrap(settle_count - 1); endif;
end;

-- A message or settle lives far shorter than 2,047 credits take, so with
-- eight counts no credit is issued that would put one of them, or the
-- source's count, half the range behind N
function counts_near() : boolean;
begin
  return (!waiting | settle_unknown | near(settle_count))
       & (unknown | away | near(count))
       & (forall i : 0..STATUS_SLOTS-1 do
            i >= statuses | status[i].kind != S_SETTLE | status[i].unknown
            | near(status[i].count)
          endforall)
       & (forall i : 0..CREDIT_SLOTS-1 do i >= credits | near(credit[i].count) endforall);
end;

-- Fields that no rule reads any more are cleared
procedure tidy();
begin
  if !waiting then
    settle_count   := 0;
    settle_balance := 0;
    settle_unknown := false;
    if !settle_on_way() then
      for i : 0..DATA_SLOTS-1 do packet[i].early := false; endfor;
    endif;
  endif;
  if !active then single := false; endif;
  if !idle_wait() then stall := false; endif;
end;

procedure restart();
begin
  clear queue;
  queued      := 0;
  balance     := 0;
  right       := false;
  count       := 0;
  unknown     := false;
  away        := false;
  eligible    := false;
  bursting    := false;
  burst_left  := 0;
  burst_right := false;
  popped      := 0;
  spent       := 0;
  outstanding := 0;
  overdraft   := false;
  active      := false;
  single      := false;
  clearing    := false;
  held        := 0;
  probing     := false;
  waiting     := false;
  settle_count   := 0;
  settle_balance := 0;
  settle_unknown := false;
  statuses    := 0;
  credits     := 0;
  packets     := 0;
  clear status;
  clear credit;
  clear packet;
end;

-- -----------------------------------------------------------------------------
-- Source
-- -----------------------------------------------------------------------------

-- The lossy links carry one queued packet, the quiet ones two
ruleset cost : 1..JUMBO do
  rule "enqueue"
    (cost = 1 | cost = JUMBO) & !away & source_room()
    & queued < (lossy ? 1 : QUEUE_DEPTH)
  ==>
  var
    was_empty : boolean;
  begin
    was_empty := queued = 0;
    queue[queued] := cost;
    queued := queued + 1;
    if was_empty then
      if balance > 0 & (RULE_ELIGIBLE_AT_ENQUEUE | fits(cost, balance, right)) then
        eligible := true;
      else
        send(S_ON, 0, 0, false, cost - balance < CREDIT);
      endif;
    endif;
    tidy();
  end;
endruleset;

rule "burst start"
  eligible & !bursting & queued > 0
==>
begin
  eligible    := false;
  bursting    := true;
  burst_left  := balance;
  burst_right := right;
  popped      := 0;
  spent       := 0;
  tidy();
end;

rule "dequeue"
  bursting & popped < queued & packets < DATA_SLOTS
  & fits(queue[popped], burst_left, burst_right)
==>
var
  cost : cost_t;
begin
  cost := queue[popped];
  packet[packets].cost  := cost;
  packet[packets].early := false;
  packets    := packets + 1;
  burst_left := burst_left - cost;
  popped     := popped + 1;
  spent      := spent + cost;
  tidy();
end;

-- A burst stops at the list end, at a pool, at its balance or at a head
-- that does not fit
rule "burst report"
  bursting & source_room()
==>
var
  unfit  : boolean;
  was_on : boolean;
  taken  : 0..QUEUE_DEPTH;
begin
  was_on := status_on();
  unfit  := popped < queued & burst_left > 0 & !fits(queue[popped], burst_left, burst_right);
  taken  := popped;
  for i : 0..QUEUE_DEPTH-1 do
    if i + taken < QUEUE_DEPTH then
      queue[i] := queue[i + taken];
    else
      queue[i] := 0;
    endif;
  endfor;
  queued      := queued - taken;
  balance     := balance - spent;
  bursting    := false;
  popped      := 0;
  spent       := 0;
  burst_left  := 0;
  burst_right := false;

  if queued = 0 then
    if balance > CREDIT then give_back(balance - CREDIT); endif;
    if was_on != status_on() then send_status(); endif;
  elsif unfit & !fits(queue[0], balance, right) then
    cover "unfit stop returns the balance" balance > 0;
    if RULE_UNFIT_RETURN then give_back(balance); endif;
    send_on();
  elsif balance > 0 then
    eligible := true;
    if was_on != status_on() then send_status(); endif;
  elsif was_on != status_on() | RULE_STOP_SENDS_ON then
    send_status();
  endif;
  tidy();
end;

rule "take credit"
  credits > 0 & !clearing & source_room()
==>
var
  m      : credit_t;
  gained : wide_t;
  before : balance_t;
begin
  m := credit[0];
  for i : 0..CREDIT_SLOTS-2 do credit[i] := credit[i + 1]; endfor;
  clear credit[CREDIT_SLOTS-1];
  credits := credits - 1;

  -- Pair not named. A settle with the probe's count retires every credit
  -- issued before it, so those must be gone before the pair is named again
  -- (interface specification, section 7.1).
  if away then
    send(S_OFF, 0, 0, false, false);
    if m.kind = C_PROBE then
      answer_probe(0, m.count, false);
      for i : 0..CREDIT_SLOTS-1 do
        if i < credits & wrap(m.count - credit[i].count) <= COUNTS / 2 - 1 then
          credit[i].old := true;
        endif;
      endfor;
    endif;
    tidy();
    return;
  endif;

  if unknown then
    gained  := m.span;
    count   := m.count;
    unknown := false;
  else
    gained := wrap(m.count - count);
    if gained >= 1 & gained <= COUNTS / 2 - 1 then
      count := m.count;
    else
      gained := 0;
    endif;
  endif;
  before  := balance;
  balance := balance + gained * CREDIT;
  if gained >= 1 | !RULE_RIGHT_OF_DELIVERY then right := m.right; endif;

  if queued = 0 then
    if balance > CREDIT then give_back(balance - CREDIT); endif;
    if !status_on() then send_status(); endif;
  else
    if before <= 0 & balance > 0 & !bursting then eligible := true; endif;
    if !status_on() then
      send_status();
    elsif gained >= 1 & !m.right & balance <= backlog() then
      send_on();
    endif;
  endif;
  if m.kind = C_PROBE then
    answer_probe(balance, count, unknown);
  endif;
  tidy();
end;

rule "idle return"
  queued = 0 & balance > 0 & source_room()
==>
begin
  give_back(balance);
  tidy();
end;

rule "flush"
  lossy & !bursting & queued > 0 & source_room()
==>
begin
  clear queue;
  queued   := 0;
  eligible := false;
  if balance > 0 then give_back(balance); endif;
  send_status();
  tidy();
end;

-- A VOQ_ATTR write that names the same pair again renews nothing. Without
-- RULE_SAME_PAIR_KEPT it renews the VOQ as a move does.
rule "VOQ_ATTR same pair"
  !RULE_SAME_PAIR_KEPT & lossy & !bursting & !away & source_room()
==>
begin
  if balance < 0 then send(S_RETURN, balance, 0, false, false); endif;
  balance := 0;
  right   := false;
  unknown := true;
  count   := 0;
  if queued > 0 then send_status(); endif;
  tidy();
end;

-- Software has stopped the traffic and flushed the VOQ
rule "VOQ_ATTR move away"
  lossy & !away & !bursting & queued = 0 & source_room()
==>
begin
  if balance < 0 then send(S_RETURN, balance, 0, false, false); endif;
  balance := 0;
  right   := false;
  unknown := true;
  count   := 0;
  away    := true;
  for i : 0..CREDIT_SLOTS-1 do
    if i < credits then credit[i].old := true; endif;
  endfor;
  tidy();
end;

-- SYNC_GUARD later every old credit message and the move return are gone
rule "VOQ_ATTR move back"
  away
  & forall i : 0..CREDIT_SLOTS-1 do i >= credits | !credit[i].old endforall
  & forall i : 0..STATUS_SLOTS-1 do
      i >= statuses | status[i].kind != S_RETURN | status[i].amount >= 0
    endforall
==>
begin
  away    := false;
  unknown := true;
  count   := 0;
  tidy();
end;

rule "peer reset"
  lossy & !bursting
==>
begin
  restart();
  stall := false;
end;

-- -----------------------------------------------------------------------------
-- Scheduler
-- -----------------------------------------------------------------------------

rule "issue credit"
  active & !clearing & credit_room() & outstanding <= (WINDOW - 1) * CREDIT & counts_near()
==>
var
  before : out_t;
  r      : boolean;
begin
  advance_count();
  before := outstanding;
  r := !single;
  outstanding := outstanding + CREDIT;
  send_credit(C_CREDIT, r, 1);
  if single then clearing := true; endif;
  operate(before, r);
  if !RULE_P_UNTIL_ZERO then
    overdraft := r;
    held := charge(outstanding, overdraft);
  endif;
  tidy();
end;

-- The conditional clear lands a few cycles after the commit, long before the
-- credit reaches the source, so no credit is taken while it is pending
rule "conditional clear"
  clearing
==>
begin
  cover "clear finds a newer ON" !single & active;
  if single then
    active := false;
    single := false;
  endif;
  clearing := false;
  tidy();
end;

rule "probe"
  outstanding > 0 & !probing & credit_room()
==>
begin
  probing := true;
  send_credit(C_PROBE, RULE_PROBE_WITHOUT_RIGHT ? false : !single, 0);
  tidy();
end;

-- A probe or its settle was lost
rule "probe round"
  probing & !waiting & !settle_on_way()
  & !(exists i : 0..CREDIT_SLOTS-1 do i < credits & credit[i].kind = C_PROBE endexists)
==>
begin
  probing := false;
  tidy();
end;

-- Holder queue sweep
rule "sweep"
  held != charge(outstanding, overdraft) | (overdraft & outstanding <= 0)
==>
begin
  operate(outstanding, false);
  tidy();
end;

rule "take status"
  statuses > 0
==>
var
  m      : status_t;
  before : out_t;
begin
  m := status[0];
  for i : 0..STATUS_SLOTS-2 do status[i] := status[i + 1]; endfor;
  clear status[STATUS_SLOTS-1];
  statuses := statuses - 1;
  switch m.kind
  case S_ON:
    active := true;
    single := m.one;
  case S_OFF:
    active := false;
    single := false;
  case S_RETURN:
    before := outstanding;
    outstanding := outstanding - m.amount;
    if m.amount < 0 & RULE_SETTLE_FENCE & waiting then
      waiting := false;
      probing := false;
    endif;
    operate(before, RULE_NEGATIVE_SETS_P & m.amount < 0);
  case S_SETTLE:
    if waiting then
      probing := false;
    else
      waiting        := true;
      settle_count   := m.count;
      settle_balance := m.amount;
      settle_unknown := m.unknown;
    endif;
  endswitch;
  tidy();
end;

-- SETTLE_WAIT covers every packet sent before the settle
rule "apply settle"
  waiting & forall i : 0..DATA_SLOTS-1 do i >= packets | !packet[i].early endforall
==>
var
  issued : wide_t;
  bound  : wide_t;
  before : out_t;
begin
  issued := wrap(0 - settle_count);
  before := outstanding;
  if !settle_unknown & issued <= COUNTS / 2 - 1 then
    bound := settle_balance + CREDIT * issued;
    if bound < outstanding then outstanding := bound; endif;
  endif;
  operate(before, false);
  waiting := false;
  probing := false;
  tidy();
end;

rule "arrival"
  packets > 0
==>
var
  cost : cost_t;
begin
  cost := packet[0].cost;
  for i : 0..DATA_SLOTS-2 do packet[i] := packet[i + 1]; endfor;
  clear packet[DATA_SLOTS-1];
  packets     := packets - 1;
  outstanding := outstanding - cost;
  held        := held - cost;
  tidy();
end;

-- -----------------------------------------------------------------------------
-- Channels
-- -----------------------------------------------------------------------------

-- A negative return that is lost leaves the debt uncounted (interface
-- specification, section 7.1), so it is never lost here
ruleset i : 0..STATUS_SLOTS-1 do
  rule "lose status"
    lossy & i < statuses & (status[i].kind != S_RETURN | status[i].amount >= 0)
  ==>
  begin
    for j : 0..STATUS_SLOTS-2 do
      if j >= i then status[j] := status[j + 1]; endif;
    endfor;
    clear status[STATUS_SLOTS-1];
    statuses := statuses - 1;
    tidy();
  end;
endruleset;

ruleset i : 0..CREDIT_SLOTS-1 do
  rule "lose credit"
    lossy & i < credits
  ==>
  begin
    for j : 0..CREDIT_SLOTS-2 do
      if j >= i then credit[j] := credit[j + 1]; endif;
    endfor;
    clear credit[CREDIT_SLOTS-1];
    credits := credits - 1;
    tidy();
  end;

  -- One change of the link set
  rule "reorder credits"
    !lossy & !reordered & i + 1 < credits
  ==>
  var
    m : credit_t;
  begin
    m := credit[i];
    credit[i] := credit[i + 1];
    credit[i + 1] := m;
    reordered := true;
    tidy();
  end;

  -- pk_voq's credit queue merges a message into the tail entry
  rule "merge credits"
    i + 1 < credits & credit[i].old = credit[i + 1].old
  ==>
  var
    tail  : credit_t;
    newer : credit_t;
    m     : credit_t;
    step  : wide_t;
  begin
    tail  := credit[i];
    newer := credit[i + 1];
    m     := tail;
    step  := wrap(newer.count - tail.count);
    if step >= 1 & step <= COUNTS / 2 - 1 then
      m.count := newer.count;
      m.right := newer.right;
    endif;
    if !RULE_MERGE_FURTHER then m.right := tail.right | newer.right; endif;
    if newer.kind = C_PROBE then m.kind := C_PROBE; endif;
    m.span := wrap(m.count - tail.count + tail.span);
    credit[i] := m;
    for j : 0..CREDIT_SLOTS-2 do
      if j > i then credit[j] := credit[j + 1]; endif;
    endfor;
    clear credit[CREDIT_SLOTS-1];
    credits := credits - 1;
    tidy();
  end;
endruleset;

ruleset i : 0..DATA_SLOTS-1 do
  rule "lose packet"
    lossy & i < packets
  ==>
  begin
    for j : 0..DATA_SLOTS-2 do
      if j >= i then packet[j] := packet[j + 1]; endif;
    endfor;
    clear packet[DATA_SLOTS-1];
    packets := packets - 1;
    tidy();
  end;
endruleset;

-- A VOQ that waits for ever is a liveness failure, not a deadlock
rule "stall"
  idle_wait()
==>
begin
  stall := !stall;
end;

-- -----------------------------------------------------------------------------
-- Start states
-- -----------------------------------------------------------------------------

-- Quiet links lose nothing and reorder two credit messages at most once.
-- Neither start runs the status walker or the ON resend, so the liveness
-- check needs quiet links.
startstate "quiet links"
begin
  restart();
  lossy     := false;
  overflow  := false;
  reordered := false;
  stall     := false;
end;

startstate "lossy links"
begin
  restart();
  lossy     := true;
  overflow  := false;
  reordered := false;
  stall     := false;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "held charge not negative"
  held >= 0;

invariant "no message sent into a full channel"
  !overflow;

invariant "positive balance behind a backlog is eligible or bursting"
  queued = 0 | balance <= 0 | eligible | bursting;

liveness "backlog drains on quiet links"
  lossy | queued = 0;
