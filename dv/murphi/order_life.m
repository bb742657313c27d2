-- Order life between the gate and one exchange session

const
  NumTokens : 2;
  NumRecords : 2;
  QtyMax : 2;
  NewQtyMax : 2;
  NotionalMax : 2;
  LaneDepth : 2;
  CancelQueueDepth : 2;
  ReportDepth : 2;
  ReleaseDepth : 1;
  FullTokens : 1;  -- tokens below this replace and choose their notional

  -- RULE VARIANTS
  -- The defaults are the rules the design follows. Each one can be flipped
  -- to reproduce the counterexample that motivated it.
  KillCancelsWait : true;  -- kill cancels leave after older messages on the lane
  EndAfterAnswers : true;  -- a closed record is freed only when nothing is unanswered
  KillResweep : true;  -- sweep again when a pending cancel of a killed order fails
  CutWalkerCancels : false;  -- egress may cut a walker cancel and send a release
  ExchangeRejectsLiveCancel : false;
  ExchangeOverfills : false;

type
  TokenId : 0..NumTokens-1;
  RecordId : 0..NumRecords-1;
  Qty : 0..QtyMax;
  FillQty : 1..QtyMax;
  NewQty : 1..NewQtyMax;
  Notional : 0..NotionalMax;
  OrderNotional : 1..NotionalMax;
  Word : -16..16;
  WalkerPos : 0..NumTokens;
  Side : enum { BUY, SELL };
  MsgKind : enum { NEW, REPLACE, CANCEL };
  ReportKind : enum { FILL, CANCEL_ACK, REPLACE_ACK, EXCH_REJECT, UNSOL_CANCEL };
  ExchState : enum { UNSEEN, OPEN, DONE };

  LaneMsg : record
    kind : MsgKind;
    token : TokenId;
    side : Side;
    qty : Qty;
    notional : Notional;
    older : boolean;  -- granted before the current kill
    stale : boolean;  -- belongs to an earlier order of the same token
  end;

  WalkerMsg : record
    token : TokenId;
    stale : boolean;
  end;

  ReportMsg : record
    kind : ReportKind;
    token : TokenId;
    rejected : MsgKind;
    qty : Qty;
    stale : boolean;
  end;

  ReleaseMsg : record
    kind : MsgKind;
    token : TokenId;
    stale : boolean;
  end;

  GateOrder : record
    live : boolean;
    record_id : RecordId;
    side : Side;
    qty : Qty;
    notional : Notional;
    filled : Qty;
    replace_pending : boolean;
    new_qty : Qty;
    new_notional : Notional;
    cancel_pending : boolean;
    closed : boolean;  -- exposure released, waiting for answers
  end;

  ExchOrder : record
    state : ExchState;
    side : Side;
    qty : Qty;
    notional : Notional;
    filled : Qty;
    stale : boolean;  -- open for an order the gate has already ended
    aborted : boolean;  -- a new order for this token was cut on the lane
  end;

var
  -- GATE
  gate : array [TokenId] of GateOrder;
  record_used : array [RecordId] of boolean;
  record_owner : array [RecordId] of TokenId;
  reserved_long : Word;  -- long minus net
  reserved_short : Word;  -- short plus net
  credit_used : Word;
  live_count : Word;  -- live orders that are not closed
  killed : boolean;
  walker : WalkerPos;
  resweep : boolean;

  -- EGRESS LANE
  lane : array [0..LaneDepth-1] of LaneMsg;
  lane_count : 0..LaneDepth;
  cancel_queue : array [0..CancelQueueDepth-1] of WalkerMsg;
  cancel_count : 0..CancelQueueDepth;
  release : array [0..ReleaseDepth-1] of ReleaseMsg;
  release_count : 0..ReleaseDepth;

  -- EXCHANGE
  exch : array [TokenId] of ExchOrder;
  report : array [0..ReportDepth-1] of ReportMsg;
  report_count : 0..ReportDepth;

-- HELPERS

function Max(a : Word; b : Word) : Word;
begin
  if a > b then return a; else return b; endif;
end;

function Min(a : Word; b : Word) : Word;
begin
  if a < b then return a; else return b; endif;
end;

function Leaves(t : TokenId) : Word;
var top : Word;
begin
  if !gate[t].live then return 0; endif;
  top := gate[t].qty;
  if gate[t].replace_pending then top := Max(top, gate[t].new_qty); endif;
  return Max(top - gate[t].filled, 0);
end;

function CreditRes(t : TokenId) : Word;
begin
  if !gate[t].live then return 0; endif;
  if gate[t].replace_pending then
    return Max(gate[t].notional, gate[t].new_notional);
  endif;
  return gate[t].notional;
end;

-- Token 0 buys and token 1 sells, which keeps both position words in play
-- at half the states of a free choice.
function TokenSide(t : TokenId) : Side;
begin
  if t = 0 then return BUY; else return SELL; endif;
end;

function SideLeaves(side : Side) : Word;
var sum : Word;
begin
  sum := 0;
  for t : TokenId do
    if gate[t].live then
      if gate[t].side = side then sum := sum + Leaves(t); endif;
    endif;
  endfor;
  return sum;
end;

function TotalCredit() : Word;
var sum : Word;
begin
  sum := 0;
  for t : TokenId do sum := sum + CreditRes(t); endfor;
  return sum;
end;

function LiveOrders() : Word;
var sum : Word;
begin
  sum := 0;
  for t : TokenId do
    if gate[t].live then
      if !gate[t].closed then sum := sum + 1; endif;
    endif;
  endfor;
  return sum;
end;

procedure AddOwn(side : Side; delta : Word);
begin
  if side = BUY then
    reserved_long := reserved_long + delta;
  else
    reserved_short := reserved_short + delta;
  endif;
end;

function InFlight(t : TokenId) : boolean;
begin
  for i : 0..LaneDepth-1 do
    if i < lane_count then
      if lane[i].token = t then return true; endif;
    endif;
  endfor;
  for i : 0..CancelQueueDepth-1 do
    if i < cancel_count then
      if cancel_queue[i].token = t then return true; endif;
    endif;
  endfor;
  for i : 0..ReportDepth-1 do
    if i < report_count then
      if report[i].token = t then return true; endif;
    endif;
  endfor;
  for i : 0..ReleaseDepth-1 do
    if i < release_count then
      if release[i].token = t then return true; endif;
    endif;
  endfor;
  return false;
end;

function Quiet() : boolean;
begin
  return lane_count = 0 & cancel_count = 0 & report_count = 0 & release_count = 0;
end;

function OlderOnLane() : boolean;
begin
  for i : 0..LaneDepth-1 do
    if i < lane_count then
      if lane[i].older then return true; endif;
    endif;
  endfor;
  return false;
end;

function WalkerReady() : boolean;
begin
  return cancel_count > 0 & (!KillCancelsWait | !OlderOnLane());
end;

function StrategyMayStart() : boolean;
begin
  return lane_count > 0 & !(killed & WalkerReady());
end;

-- QUEUES

procedure PushLane(kind : MsgKind; t : TokenId; side : Side; qty : Qty; notional : Notional);
begin
  lane[lane_count].kind := kind;
  lane[lane_count].token := t;
  lane[lane_count].side := side;
  lane[lane_count].qty := qty;
  lane[lane_count].notional := notional;
  lane[lane_count].older := false;
  lane[lane_count].stale := false;
  lane_count := lane_count + 1;
end;

procedure PopLane();
begin
  for i : 0..LaneDepth-1 do
    if i + 1 < lane_count then lane[i] := lane[i+1]; endif;
  endfor;
  undefine lane[lane_count-1];
  lane_count := lane_count - 1;
end;

procedure PopCancel();
begin
  for i : 0..CancelQueueDepth-1 do
    if i + 1 < cancel_count then cancel_queue[i] := cancel_queue[i+1]; endif;
  endfor;
  undefine cancel_queue[cancel_count-1];
  cancel_count := cancel_count - 1;
end;

procedure PushReport(kind : ReportKind; t : TokenId; rejected : MsgKind; qty : Qty; stale : boolean);
begin
  report[report_count].kind := kind;
  report[report_count].token := t;
  if kind = EXCH_REJECT then report[report_count].rejected := rejected; endif;
  if kind = FILL then report[report_count].qty := qty; endif;
  report[report_count].stale := stale;
  report_count := report_count + 1;
end;

procedure PopReport();
begin
  for i : 0..ReportDepth-1 do
    if i + 1 < report_count then report[i] := report[i+1]; endif;
  endfor;
  undefine report[report_count-1];
  report_count := report_count - 1;
end;

procedure PushRelease(kind : MsgKind; t : TokenId; stale : boolean);
begin
  release[release_count].kind := kind;
  release[release_count].token := t;
  release[release_count].stale := stale;
  release_count := release_count + 1;
end;

procedure PopRelease();
begin
  for i : 0..ReleaseDepth-1 do
    if i + 1 < release_count then release[i] := release[i+1]; endif;
  endfor;
  undefine release[release_count-1];
  release_count := release_count - 1;
end;

-- A new order for a token makes everything still in flight for the token
-- belong to an earlier order. The flag is model bookkeeping only.
procedure MarkStale(t : TokenId);
begin
  for i : 0..LaneDepth-1 do
    if i < lane_count then
      if lane[i].token = t then lane[i].stale := true; endif;
    endif;
  endfor;
  for i : 0..CancelQueueDepth-1 do
    if i < cancel_count then
      if cancel_queue[i].token = t then cancel_queue[i].stale := true; endif;
    endif;
  endfor;
  for i : 0..ReportDepth-1 do
    if i < report_count then
      if report[i].token = t then report[i].stale := true; endif;
    endif;
  endfor;
  for i : 0..ReleaseDepth-1 do
    if i < release_count then
      if release[i].token = t then release[i].stale := true; endif;
    endif;
  endfor;
  if exch[t].state = OPEN then exch[t].stale := true; endif;
end;

-- GATE ORDER TABLE

procedure FreeRecord(t : TokenId);
begin
  record_used[gate[t].record_id] := false;
  undefine record_owner[gate[t].record_id];
  undefine gate[t];
  gate[t].live := false;
end;

-- Closing releases what the order still reserves. Its terms are set to the
-- filled quantity and a zero notional, so answers that arrive later for it
-- move nothing.
procedure CloseOrder(t : TokenId);
begin
  if !gate[t].closed then
    AddOwn(gate[t].side, -Leaves(t));
    credit_used := credit_used - CreditRes(t);
    live_count := live_count - 1;
    gate[t].qty := gate[t].filled;
    gate[t].notional := 0;
    if gate[t].replace_pending then
      gate[t].new_qty := gate[t].filled;
      gate[t].new_notional := 0;
    endif;
    gate[t].closed := true;
  endif;
  if !EndAfterAnswers |
     (!gate[t].replace_pending & !gate[t].cancel_pending) then
    FreeRecord(t);
  endif;
end;

procedure CheckEnd(t : TokenId);
begin
  if EndAfterAnswers then
    if Leaves(t) = 0 then CloseOrder(t); endif;
  elsif Leaves(t) = 0 & !gate[t].replace_pending then
    CloseOrder(t);
  endif;
end;

procedure SettleReplace(t : TokenId; take_new : boolean);
var before_leaves : Word;
var before_credit : Word;
begin
  before_leaves := Leaves(t);
  before_credit := CreditRes(t);
  if take_new then
    gate[t].qty := gate[t].new_qty;
    gate[t].notional := gate[t].new_notional;
  endif;
  gate[t].replace_pending := false;
  undefine gate[t].new_qty;
  undefine gate[t].new_notional;
  AddOwn(gate[t].side, -(before_leaves - Leaves(t)));
  credit_used := credit_used - (before_credit - gate[t].notional);
  CheckEnd(t);
end;

procedure GateReport(kind : ReportKind; rejected : MsgKind; t : TokenId; qty : Qty; stale : boolean);
var expected : boolean;
var before_leaves : Word;
var effective : Word;
begin
  if !gate[t].live then return; endif;

  -- expected by the record state
  expected := true;
  if kind = REPLACE_ACK then
    expected := gate[t].replace_pending;
  elsif kind = EXCH_REJECT then
    if rejected = REPLACE then
      expected := gate[t].replace_pending;
    elsif rejected = CANCEL then
      expected := gate[t].cancel_pending;
    endif;
  endif;

  if !expected then
    assert stale "a faithful exchange sent a report the record does not expect";
    return;
  endif;
  assert !stale "a report of an earlier order was applied to a new order of the same token";
  if kind = CANCEL_ACK then
    assert gate[t].cancel_pending "cancel ack without a cancel pending";
  endif;

  switch kind
  case FILL:
    before_leaves := Leaves(t);
    assert ExchangeOverfills | qty <= before_leaves "fill beyond the reserved leaves";
    effective := Min(qty, before_leaves);
    gate[t].filled := gate[t].filled + effective;
    AddOwn(gate[t].side, -effective);
    CheckEnd(t);
  case REPLACE_ACK:
    SettleReplace(t, true);
  case EXCH_REJECT:
    if rejected = NEW then
      CloseOrder(t);
    elsif rejected = REPLACE then
      SettleReplace(t, false);
    else
      gate[t].cancel_pending := false;
      if killed & KillResweep & !gate[t].closed then resweep := true; endif;
      CheckEnd(t);
    endif;
  case CANCEL_ACK:
    gate[t].cancel_pending := false;
    CloseOrder(t);
  case UNSOL_CANCEL:
    CloseOrder(t);
  endswitch;
end;

-- EXCHANGE

procedure ExchangeReceive(kind : MsgKind; t : TokenId; side : Side; qty : Qty;
                          notional : Notional; stale : boolean; reject : boolean);
var answer_stale : boolean;
begin
  answer_stale := stale;
  if exch[t].state = OPEN & exch[t].stale then answer_stale := true; endif;

  switch kind
  case NEW:
    assert exch[t].state != OPEN "new order for a token the exchange holds open";
    assert !stale "new order of an earlier life reached the exchange";
    exch[t].aborted := false;
    exch[t].stale := false;
    if reject then
      PushReport(EXCH_REJECT, t, NEW, 0, false);
      exch[t].state := DONE;
      undefine exch[t].side;
      undefine exch[t].qty;
      undefine exch[t].notional;
      undefine exch[t].filled;
    else
      exch[t].state := OPEN;
      exch[t].side := side;
      exch[t].qty := qty;
      exch[t].notional := notional;
      exch[t].filled := 0;
    endif;
  case REPLACE:
    assert exch[t].state != UNSEEN | exch[t].aborted "replace of an order the exchange never saw";
    if exch[t].state = OPEN & !reject then
      exch[t].qty := qty;
      exch[t].notional := notional;
      PushReport(REPLACE_ACK, t, REPLACE, 0, answer_stale);
      if qty <= exch[t].filled then
        exch[t].state := DONE;
        undefine exch[t].side;
        undefine exch[t].qty;
        undefine exch[t].notional;
        undefine exch[t].filled;
      endif;
    else
      PushReport(EXCH_REJECT, t, REPLACE, 0, answer_stale);
    endif;
  case CANCEL:
    assert exch[t].state != UNSEEN | exch[t].aborted "cancel of an order the exchange never saw";
    if exch[t].state = OPEN & !reject then
      PushReport(CANCEL_ACK, t, CANCEL, 0, answer_stale);
      exch[t].state := DONE;
      undefine exch[t].side;
      undefine exch[t].qty;
      undefine exch[t].notional;
      undefine exch[t].filled;
    else
      PushReport(EXCH_REJECT, t, CANCEL, 0, answer_stale);
    endif;
  endswitch;
end;

procedure ExchangeEnd(t : TokenId);
begin
  exch[t].state := DONE;
  undefine exch[t].side;
  undefine exch[t].qty;
  undefine exch[t].notional;
  undefine exch[t].filled;
end;

-- STRATEGY

ruleset t : TokenId; qty : NewQty; notional : OrderNotional do
  rule "strategy new order accepted"
    !gate[t].live & !killed & lane_count < LaneDepth &
    (t < FullTokens | notional = 1)
  ==>
  var r : RecordId;
  var side : Side;
  begin
    side := TokenSide(t);
    r := 0;
    while record_used[r] do r := r + 1; endwhile;
    record_used[r] := true;
    record_owner[r] := t;
    gate[t].live := true;
    gate[t].record_id := r;
    gate[t].side := side;
    gate[t].qty := qty;
    gate[t].notional := notional;
    gate[t].filled := 0;
    gate[t].replace_pending := false;
    gate[t].cancel_pending := false;
    gate[t].closed := false;
    AddOwn(side, qty);
    credit_used := credit_used + notional;
    live_count := live_count + 1;
    MarkStale(t);
    PushLane(NEW, t, side, qty, notional);
  endrule;
endruleset;

ruleset t : TokenId; qty : FillQty; notional : OrderNotional do
  rule "strategy replace accepted"
    t < FullTokens & gate[t].live & !killed & lane_count < LaneDepth &
    !gate[t].replace_pending & !gate[t].cancel_pending & qty > gate[t].filled
  ==>
  begin
    gate[t].replace_pending := true;
    gate[t].new_qty := qty;
    gate[t].new_notional := notional;
    AddOwn(gate[t].side, Max(qty - gate[t].qty, 0));
    credit_used := credit_used + Max(notional - gate[t].notional, 0);
    PushLane(REPLACE, t, gate[t].side, qty, notional);
  endrule;
endruleset;

ruleset t : TokenId do
  rule "strategy cancel accepted"
    gate[t].live & lane_count < LaneDepth & !gate[t].cancel_pending
  ==>
  begin
    gate[t].cancel_pending := true;
    PushLane(CANCEL, t, gate[t].side, 0, 0);
  endrule;
endruleset;

-- KILL AND WALKER

rule "account killed"
  !killed
==>
begin
  killed := true;
  walker := 0;
  for i : 0..LaneDepth-1 do
    if i < lane_count then lane[i].older := true; endif;
  endfor;
endrule;

rule "walker starts another pass"
  killed & walker = NumTokens & resweep
==>
begin
  walker := 0;
  resweep := false;
endrule;

rule "walker reads an entry"
  killed & walker < NumTokens & cancel_count < CancelQueueDepth
==>
begin
  if gate[walker].live then
    if !gate[walker].cancel_pending & !gate[walker].closed then
      gate[walker].cancel_pending := true;
      cancel_queue[cancel_count].token := walker;
      cancel_queue[cancel_count].stale := false;
      cancel_count := cancel_count + 1;
    endif;
  endif;
  walker := walker + 1;
endrule;

rule "kill cleared"
  killed & walker = NumTokens & !resweep & cancel_count = 0
==>
begin
  killed := false;
  undefine walker;
  for i : 0..LaneDepth-1 do
    if i < lane_count then lane[i].older := false; endif;
  endfor;
endrule;

-- EGRESS LANE

ruleset reject : boolean do
  rule "lane sends a strategy message"
    StrategyMayStart() & report_count < ReportDepth &
    (!reject | lane[0].kind != CANCEL | ExchangeRejectsLiveCancel)
  ==>
  var m : LaneMsg;
  begin
    m := lane[0];
    PopLane();
    ExchangeReceive(m.kind, m.token, m.side, m.qty, m.notional, m.stale, reject);
  endrule;

  rule "lane sends a walker cancel"
    killed & WalkerReady() & report_count < ReportDepth &
    (!reject | ExchangeRejectsLiveCancel)
  ==>
  var m : WalkerMsg;
  begin
    m := cancel_queue[0];
    PopCancel();
    ExchangeReceive(CANCEL, m.token, BUY, 0, 0, m.stale, reject);
  endrule;
endruleset;

rule "lane cuts a strategy message"
  StrategyMayStart() & release_count < ReleaseDepth
==>
var m : LaneMsg;
begin
  m := lane[0];
  PopLane();
  if m.kind = NEW then exch[m.token].aborted := true; endif;
  PushRelease(m.kind, m.token, m.stale);
endrule;

rule "lane cuts a walker cancel"
  CutWalkerCancels & killed & WalkerReady() & release_count < ReleaseDepth
==>
var m : WalkerMsg;
begin
  m := cancel_queue[0];
  PopCancel();
  PushRelease(CANCEL, m.token, m.stale);
endrule;

-- EXCHANGE EVENTS

ruleset t : TokenId; qty : FillQty do
  rule "exchange fill"
    exch[t].state = OPEN & report_count < ReportDepth &
    qty <= exch[t].qty - exch[t].filled
  ==>
  begin
    exch[t].filled := exch[t].filled + qty;
    PushReport(FILL, t, NEW, qty, exch[t].stale);
    if exch[t].filled = exch[t].qty then ExchangeEnd(t); endif;
  endrule;
endruleset;

ruleset t : TokenId do
  rule "exchange over-fill"
    ExchangeOverfills & exch[t].state = OPEN & report_count < ReportDepth &
    exch[t].qty - exch[t].filled < QtyMax
  ==>
  begin
    PushReport(FILL, t, NEW, exch[t].qty - exch[t].filled + 1, exch[t].stale);
    ExchangeEnd(t);
  endrule;

  rule "exchange unsolicited cancel"
    exch[t].state = OPEN & report_count < ReportDepth
  ==>
  begin
    PushReport(UNSOL_CANCEL, t, NEW, 0, exch[t].stale);
    ExchangeEnd(t);
  endrule;
endruleset;

-- GATE REPORT CYCLES

rule "gate takes a report"
  report_count > 0
==>
var m : ReportMsg;
begin
  m := report[0];
  PopReport();
  if m.kind = EXCH_REJECT then
    GateReport(m.kind, m.rejected, m.token, 0, m.stale);
  elsif m.kind = FILL then
    GateReport(m.kind, NEW, m.token, m.qty, m.stale);
  else
    GateReport(m.kind, NEW, m.token, 0, m.stale);
  endif;
endrule;

rule "gate takes a release"
  release_count > 0
==>
var m : ReleaseMsg;
begin
  m := release[0];
  PopRelease();
  GateReport(EXCH_REJECT, m.kind, m.token, 0, m.stale);
endrule;

-- START

startstate
begin
  for t : TokenId do
    undefine gate[t];
    gate[t].live := false;
    undefine exch[t];
    exch[t].state := UNSEEN;
    exch[t].stale := false;
    exch[t].aborted := false;
  endfor;
  for r : RecordId do
    record_used[r] := false;
    undefine record_owner[r];
  endfor;
  reserved_long := 0;
  reserved_short := 0;
  credit_used := 0;
  live_count := 0;
  killed := false;
  undefine walker;
  resweep := false;
  undefine lane;
  lane_count := 0;
  undefine cancel_queue;
  cancel_count := 0;
  undefine release;
  release_count := 0;
  undefine report;
  report_count := 0;
endstartstate;

-- INVARIANTS

invariant "exposure words equal the sum over live records"
  reserved_long = SideLeaves(BUY) & reserved_short = SideLeaves(SELL) &
  credit_used = TotalCredit() & live_count = LiveOrders();

invariant "gate covers every order open at the exchange"
  forall t : TokenId do
    (exch[t].state = OPEN & !exch[t].stale) ->
      (gate[t].live & !gate[t].closed & gate[t].side = exch[t].side &
       Leaves(t) >= exch[t].qty - exch[t].filled &
       CreditRes(t) >= exch[t].notional)
  endforall;

invariant "gate and exchange agree when nothing is in flight"
  Quiet() ->
    forall t : TokenId do
      (gate[t].live = (exch[t].state = OPEN)) &
      (gate[t].live ->
        (!exch[t].stale & !gate[t].closed & !gate[t].replace_pending & !gate[t].cancel_pending &
         gate[t].qty = exch[t].qty & gate[t].filled = exch[t].filled &
         gate[t].notional = exch[t].notional))
    endforall;

invariant "no order stays live once no report can end it"
  forall t : TokenId do
    (gate[t].live & !InFlight(t)) -> (exch[t].state = OPEN & !exch[t].stale)
  endforall;

invariant "every record has exactly one live owner"
  (forall r : RecordId do
     record_used[r] -> (gate[record_owner[r]].live & gate[record_owner[r]].record_id = r)
   endforall) &
  (forall t : TokenId do
     gate[t].live -> (record_used[gate[t].record_id] & record_owner[gate[t].record_id] = t)
   endforall);

invariant "kill sweep leaves no order open"
  (killed & walker = NumTokens & !resweep & Quiet()) ->
    forall t : TokenId do exch[t].state != OPEN endforall;
