-- Serializer pipeline with the order table, cycle by cycle

const
  NumTokens : 2;
  NumRecords : 2;
  NumPositions : 2;  -- position p belongs to account p, both in one set of one way
  QtyMax : 2;
  PositionLimit : 3;
  CreditLimit : 3;
  FullTokens : 1;  -- tokens below this choose their quantity and replace
  OrdersPerBurst : 2;
  ReportsPerBurst : 1;
  Bursts : 2;  -- bursts after reset, each ending with an empty pipeline
  HoldBound : 6;  -- report cycles a report may wait at the arbiter

  -- STAGES
  -- Offsets from the grant cycle. An op leaves after its record write.
  Depth : 11;
  SetRead : 2;
  RecordRead : 3;
  DeltaRead : 6;
  OrderDecide : 8;
  ReportEffect : 6;
  ReportApply : 8;
  OrderWrite : 10;
  ReportWrite : 10;

  -- RULE VARIANTS
  -- The defaults are the rules the design follows. Each one can be changed
  -- to reproduce the counterexample that motivated it.
  ViewLimit : 8;  -- last stage at which an op takes forwarded record updates
  ReportFree : 8;  -- stage at which a report frees a closed record
  SetDecideAtRead : false;  -- hit and allocation from the tag read at G+2
  CancelsHold : false;  -- cancels hold reports like replaces
  ReplaceHeldRule : true;  -- a replace of a held key is rejected

type
  TokenId : 0..NumTokens-1;
  RecordId : 0..NumRecords-1;
  PosId : 0..NumPositions-1;
  Qty : 0..QtyMax;
  OrderQty : 1..QtyMax;
  Word : -8..8;
  Stage : 0..Depth-1;
  Wait : 0..HoldBound+1;
  Budget : 0..3;
  OpKind : enum { NEW, REPLACE, CANCEL, FILL, CANCEL_ACK, CANCEL_REJECT,
                  REPLACE_ACK, REPLACE_REJECT, UNSOL_CANCEL };

  -- Index entry and order record of one token. The notional of a term is
  -- its quantity, so the credit reservation is the larger term.
  Rec : record
    live : boolean;
    ptr : RecordId;
    pos : PosId;
    qty : Qty;
    filled : Qty;
    replace_pending : boolean;
    new_qty : Qty;
    cancel_pending : boolean;
    closed : boolean;
  end;

  Tables : record
    rec : array [TokenId] of Rec;  -- reference only
    rec_used : array [RecordId] of boolean;
    way_valid : boolean;
    way_owner : PosId;
    long_res : array [PosId] of Word;
    short_res : array [PosId] of Word;
    live : array [PosId] of Word;
    credit : array [PosId] of Word;
  end;

  Op : record
    kind : OpKind;
    token : TokenId;
    pos : PosId;
    qty : Qty;
    held : boolean;  -- replace rejected for a held report
    ref_accept : boolean;
    set_valid : boolean;  -- tag read
    set_owner : PosId;
    viewed : boolean;
    view : Rec;
    delta_qty : Qty;  -- replace terms read for the delta
    decided : boolean;
    writes : boolean;  -- decided with a record update
    data : Rec;  -- record write data
    dec_res : Word;  -- report effect on the serializer state
    dec_credit : Word;
    dec_live : Word;
  end;

var
  odd : boolean;
  pipe : array [Stage] of Op;
  rec_ram : array [TokenId] of Rec;
  set_ram_valid : boolean;
  set_ram_owner : PosId;
  ser : Tables;  -- serializer state of the design
  ref : Tables;  -- every op applied at its grant, in slot order
  waiting : boolean;
  waiting_op : Op;
  wait_cycles : Wait;
  orders_left : Budget;
  reports_left : Budget;
  bursts_left : 0..Bursts;

-- HELPERS

function Max(a : Word; b : Word) : Word;
begin
  if a > b then return a; else return b; endif;
end;

function Min(a : Word; b : Word) : Word;
begin
  if a < b then return a; else return b; endif;
end;

function IsBuy(t : TokenId) : boolean;
begin
  return t = 0;
end;

function Leaves(r : Rec) : Word;
var top : Word;
begin
  if !r.live then return 0; endif;
  top := r.qty;
  if r.replace_pending then top := Max(top, r.new_qty); endif;
  return Max(top - r.filled, 0);
end;

function CreditRes(r : Rec) : Word;
begin
  if !r.live then return 0; endif;
  if r.closed then return 0; endif;
  if r.replace_pending then return Max(r.qty, r.new_qty); endif;
  return r.qty;
end;

function IsOrder(k : OpKind) : boolean;
begin
  return k = NEW | k = REPLACE | k = CANCEL;
end;

procedure ClearRec(var r : Rec);
begin
  undefine r;
  r.live := false;
end;

-- RECORD STEPS
-- Shared by the reference and the design, so that any difference between
-- them comes from what each one sees and when.

procedure CloseRec(var r : Rec);
begin
  r.qty := r.filled;
  if r.replace_pending then r.new_qty := r.filled; endif;
  r.closed := true;
end;

procedure ReportStep(var r : Rec; kind : OpKind; qty : Qty);
var before : Word;
begin
  if !r.live then return; endif;
  switch kind
  case FILL:
    before := Leaves(r);
    r.filled := r.filled + Min(qty, before);
    if Leaves(r) = 0 then CloseRec(r); endif;
  case REPLACE_ACK, REPLACE_REJECT:
    if r.replace_pending then
      if kind = REPLACE_ACK then r.qty := r.new_qty; endif;
      r.replace_pending := false;
      undefine r.new_qty;
      if Leaves(r) = 0 then CloseRec(r); endif;
    endif;
  case CANCEL_ACK:
    if r.cancel_pending then
      r.cancel_pending := false;
      CloseRec(r);
    endif;
  case CANCEL_REJECT:
    if r.cancel_pending then
      r.cancel_pending := false;
      if Leaves(r) = 0 then CloseRec(r); endif;
    endif;
  case UNSOL_CANCEL:
    CloseRec(r);
  endswitch;
end;

function Freeable(r : Rec) : boolean;
begin
  return r.live & r.closed & !r.replace_pending & !r.cancel_pending;
end;

procedure AddRes(var tb : Tables; t : TokenId; pos : PosId; delta : Word);
begin
  if IsBuy(t) then
    tb.long_res[pos] := tb.long_res[pos] + delta;
  else
    tb.short_res[pos] := tb.short_res[pos] + delta;
  endif;
end;

function OwnRes(tb : Tables; t : TokenId; pos : PosId) : Word;
begin
  if IsBuy(t) then return tb.long_res[pos]; else return tb.short_res[pos]; endif;
end;

-- Decide an order against a record view and serializer state. The set
-- vector seen by a new order is passed in, so the same step serves the
-- decision at the tag read.
procedure OrderStep(var tb : Tables; var r : Rec; kind : OpKind; t : TokenId;
                    pos : PosId; qty : Qty; held : boolean;
                    set_valid : boolean; set_owner : PosId; var accept : boolean);
var hit : boolean;
var ptr : RecordId;
var found : boolean;
var delta_res : Word;
var delta_credit : Word;
begin
  accept := false;
  switch kind
  case NEW:
    if r.live then return; endif;
    hit := set_valid & set_owner = pos;
    if set_valid & !hit then return; endif;
    found := false;
    for i : RecordId do
      if !found & !tb.rec_used[i] then ptr := i; found := true; endif;
    endfor;
    if !found then return; endif;
    if !hit then
      tb.long_res[pos] := 0;
      tb.short_res[pos] := 0;
      tb.live[pos] := 0;
      tb.credit[pos] := 0;
    endif;
    if OwnRes(tb, t, pos) + qty > PositionLimit then return; endif;
    if tb.credit[pos] + qty > CreditLimit then return; endif;
    accept := true;
    if !SetDecideAtRead | !hit then
      tb.way_valid := true;
      tb.way_owner := pos;
    endif;
    tb.rec_used[ptr] := true;
    r.live := true;
    r.ptr := ptr;
    r.pos := pos;
    r.qty := qty;
    r.filled := 0;
    r.replace_pending := false;
    r.cancel_pending := false;
    r.closed := false;
    AddRes(tb, t, pos, qty);
    tb.live[pos] := tb.live[pos] + 1;
    tb.credit[pos] := tb.credit[pos] + qty;
  case REPLACE:
    if !r.live | held then return; endif;
    if r.replace_pending | r.cancel_pending then return; endif;
    if qty <= r.filled then return; endif;
    delta_res := Max(qty - r.qty, 0);
    delta_credit := Max(qty - r.qty, 0);
    if OwnRes(tb, t, r.pos) + delta_res > PositionLimit then return; endif;
    if tb.credit[r.pos] + delta_credit > CreditLimit then return; endif;
    accept := true;
    r.replace_pending := true;
    r.new_qty := qty;
    AddRes(tb, t, r.pos, delta_res);
    tb.credit[r.pos] := tb.credit[r.pos] + delta_credit;
  case CANCEL:
    if !r.live | r.cancel_pending then return; endif;
    accept := true;
    r.cancel_pending := true;
  endswitch;
end;

-- Apply a report's exposure change, then free the position if it is empty.
procedure ApplyReport(var tb : Tables; t : TokenId; pos : PosId;
                      dec_res : Word; dec_credit : Word; dec_live : Word);
begin
  AddRes(tb, t, pos, -dec_res);
  tb.credit[pos] := tb.credit[pos] - dec_credit;
  tb.live[pos] := tb.live[pos] - dec_live;
  if dec_live > 0 & tb.live[pos] = 0 & tb.way_valid & tb.way_owner = pos then
    tb.way_valid := false;
    undefine tb.way_owner;
  endif;
end;

-- REFERENCE

procedure RefApply(var op : Op);
var r : Rec;
var accept : boolean;
var res_before : Word;
var credit_before : Word;
var closed_before : boolean;
begin
  r := ref.rec[op.token];
  if IsOrder(op.kind) then
    OrderStep(ref, r, op.kind, op.token, op.pos, op.qty, op.held,
              ref.way_valid, ref.way_owner, accept);
    op.ref_accept := accept;
  elsif r.live then
    res_before := Leaves(r);
    credit_before := CreditRes(r);
    closed_before := r.closed;
    ReportStep(r, op.kind, op.qty);
    ApplyReport(ref, op.token, r.pos, res_before - Leaves(r),
                credit_before - CreditRes(r), (r.closed & !closed_before) ? 1 : 0);
    if Freeable(r) then
      ref.rec_used[r.ptr] := false;
      ClearRec(r);
    endif;
  endif;
  ref.rec[op.token] := r;
end;

-- DESIGN

-- Record RAM read with every decided but unwritten update of an older op.
function ReadRecord(t : TokenId; me : Stage) : Rec;
var r : Rec;
begin
  r := rec_ram[t];
  for s : Stage do
    if Depth - 1 - s > me then
      if !isundefined(pipe[Depth-1-s].kind) then
        if pipe[Depth-1-s].token = t & pipe[Depth-1-s].writes then
          r := pipe[Depth-1-s].data;
        endif;
      endif;
    endif;
  endfor;
  return r;
end;

-- An op at stage me has decided its record update. Younger ops that have
-- read the record take it while they are still in their forwarding window.
-- A younger report that has already decided keeps its own effect and takes
-- only the cancel bit, which is the only thing an older order can change
-- while a report of the same key is in flight.
procedure Forward(me : Stage);
var t : TokenId;
begin
  t := pipe[me].token;
  for s : Stage do
    if s < me & !isundefined(pipe[s].kind) then
      if pipe[s].token = t then
        if pipe[s].writes then
          assert pipe[me].kind = CANCEL "an older order changed a record under a younger report";
          pipe[s].data.cancel_pending := pipe[me].data.cancel_pending;
        elsif !pipe[s].decided & pipe[s].viewed & s <= ViewLimit then
          pipe[s].view := pipe[me].data;
        endif;
      endif;
    endif;
  endfor;
end;

procedure DecideOrder(s : Stage);
var r : Rec;
var accept : boolean;
begin
  r := pipe[s].view;
  if SetDecideAtRead then
    OrderStep(ser, r, pipe[s].kind, pipe[s].token, pipe[s].pos, pipe[s].qty,
              pipe[s].held, pipe[s].set_valid, pipe[s].set_owner, accept);
  else
    OrderStep(ser, r, pipe[s].kind, pipe[s].token, pipe[s].pos, pipe[s].qty,
              pipe[s].held, ser.way_valid, ser.way_owner, accept);
  endif;
  assert accept = pipe[s].ref_accept "verdict differs from the serialized order of ops";
  if accept & pipe[s].kind = REPLACE then
    assert !isundefined(pipe[s].delta_qty) "replace delta was computed before the order was live";
    assert pipe[s].view.qty = pipe[s].delta_qty "replace delta was computed from stale terms";
  endif;
  pipe[s].decided := true;
  pipe[s].writes := accept;
  pipe[s].data := r;
  if accept then Forward(s); else undefine pipe[s].data; endif;

  -- idle fields
  undefine pipe[s].view;
  undefine pipe[s].viewed;
  undefine pipe[s].delta_qty;
  undefine pipe[s].set_valid;
  undefine pipe[s].set_owner;
  undefine pipe[s].ref_accept;
  undefine pipe[s].pos;
  undefine pipe[s].qty;
end;

procedure ReportEffectStep(s : Stage);
var r : Rec;
var res_before : Word;
var credit_before : Word;
var closed_before : boolean;
begin
  r := pipe[s].view;
  res_before := Leaves(r);
  credit_before := CreditRes(r);
  closed_before := r.live & r.closed;
  ReportStep(r, pipe[s].kind, pipe[s].qty);
  pipe[s].dec_res := res_before - Leaves(r);
  pipe[s].dec_credit := credit_before - CreditRes(r);
  pipe[s].dec_live := 0;
  if r.live then
    if r.closed & !closed_before then pipe[s].dec_live := 1; endif;
  endif;
  pipe[s].decided := true;
  pipe[s].writes := pipe[s].view.live;
  pipe[s].data := r;
  if pipe[s].writes then
    pipe[s].pos := pipe[s].view.pos;
    Forward(s);
  else
    undefine pipe[s].data;
    undefine pipe[s].dec_res;
    undefine pipe[s].dec_credit;
    undefine pipe[s].dec_live;
  endif;
  undefine pipe[s].view;
  undefine pipe[s].viewed;
  undefine pipe[s].qty;
end;

procedure ReportFreeStep(s : Stage);
begin
  if pipe[s].writes & Freeable(pipe[s].data) then
    ser.rec_used[pipe[s].data.ptr] := false;
    ClearRec(pipe[s].data);
    Forward(s);
  endif;
end;

procedure WriteRecord(s : Stage);
begin
  if pipe[s].writes then rec_ram[pipe[s].token] := pipe[s].data; endif;
end;

-- One clock edge: ops age by one stage, the granted op enters at stage 0,
-- then every stage does its work, oldest first.
procedure Clock(grant : boolean; var op : Op);
begin
  for i : Stage do
    if Depth - 1 - i > 0 then
      pipe[Depth-1-i] := pipe[Depth-2-i];
    endif;
  endfor;
  undefine pipe[0];
  if grant then
    RefApply(op);
    pipe[0] := op;
  endif;

  for i : Stage do
    if !isundefined(pipe[Depth-1-i].kind) then
      alias s : Depth - 1 - i; o : pipe[Depth-1-i] do
        if IsOrder(o.kind) then
          if s = SetRead then
            o.set_valid := set_ram_valid;
            if set_ram_valid then o.set_owner := set_ram_owner; endif;
          endif;
          if s = RecordRead then
            o.view := ReadRecord(o.token, s);
            o.viewed := true;
          endif;
          if s = DeltaRead & o.kind = REPLACE then
            if o.view.live then o.delta_qty := o.view.qty; endif;
          endif;
          if s = OrderDecide then DecideOrder(s); endif;
          if s = OrderWrite then
            if o.writes then
              WriteRecord(s);
              if o.kind = NEW then
                set_ram_valid := ser.way_valid;
                if ser.way_valid then set_ram_owner := ser.way_owner; else undefine set_ram_owner; endif;
              endif;
            endif;
          endif;
        else
          if s = RecordRead then
            o.view := ReadRecord(o.token, s);
            o.viewed := true;
          endif;
          if s = ReportEffect then ReportEffectStep(s); endif;
          if s = ReportApply & o.writes then
            ApplyReport(ser, o.token, o.pos, o.dec_res, o.dec_credit, o.dec_live);
            undefine o.dec_res;
            undefine o.dec_credit;
            undefine o.dec_live;
            set_ram_valid := ser.way_valid;
            if ser.way_valid then set_ram_owner := ser.way_owner; else undefine set_ram_owner; endif;
          endif;
          if s = ReportFree then ReportFreeStep(s); endif;
          if s = ReportWrite then WriteRecord(s); endif;
        endif;
      endalias;
    endif;
  endfor;
end;

-- REPORT HOLD

function Holds(t : TokenId) : boolean;
begin
  for s : Stage do
    if !isundefined(pipe[s].kind) then
      if pipe[s].token = t & !pipe[s].held then
        if pipe[s].kind = REPLACE | (CancelsHold & pipe[s].kind = CANCEL) then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function InFlight(t : TokenId; k : OpKind) : boolean;
begin
  for s : Stage do
    if !isundefined(pipe[s].kind) then
      if pipe[s].token = t & pipe[s].kind = k then return true; endif;
    endif;
  endfor;
  return false;
end;

function PipeEmpty() : boolean;
begin
  for s : Stage do
    if !isundefined(pipe[s].kind) then return false; endif;
  endfor;
  return true;
end;

-- RULES

procedure Reset();
begin
  odd := false;
  undefine pipe;
  for t : TokenId do
    ClearRec(rec_ram[t]);
    ClearRec(ref.rec[t]);
    ClearRec(ser.rec[t]);
  endfor;
  for r : RecordId do
    ref.rec_used[r] := false;
    ser.rec_used[r] := false;
  endfor;
  for p : PosId do
    ref.long_res[p] := 0;
    ref.short_res[p] := 0;
    ref.live[p] := 0;
    ref.credit[p] := 0;
    ser.long_res[p] := 0;
    ser.short_res[p] := 0;
    ser.live[p] := 0;
    ser.credit[p] := 0;
  endfor;
  ref.way_valid := false;
  undefine ref.way_owner;
  ser.way_valid := false;
  undefine ser.way_owner;
  set_ram_valid := false;
  undefine set_ram_owner;
  waiting := false;
  undefine waiting_op;
  wait_cycles := 0;
  orders_left := OrdersPerBurst;
  reports_left := ReportsPerBurst;
  bursts_left := Bursts;
end;

ruleset t : TokenId; pos : PosId; qty : OrderQty do
  rule "order new"
    !odd & orders_left > 0 & !(waiting & waiting_op.token = t) &
    (t < FullTokens | qty = 1)
  ==>
  var op : Op;
  begin
    undefine op;
    op.kind := NEW;
    op.token := t;
    op.pos := pos;
    op.qty := qty;
    op.held := false;
    op.viewed := false;
    op.decided := false;
    op.writes := false;
    orders_left := orders_left - 1;
    Clock(true, op);
    odd := true;
  endrule;
endruleset;

ruleset t : TokenId; qty : OrderQty do
  rule "order replace"
    !odd & orders_left > 0 & t < FullTokens
  ==>
  var op : Op;
  begin
    undefine op;
    op.kind := REPLACE;
    op.token := t;
    op.qty := qty;
    op.held := ReplaceHeldRule & waiting & waiting_op.token = t;
    op.viewed := false;
    op.decided := false;
    op.writes := false;
    orders_left := orders_left - 1;
    Clock(true, op);
    odd := true;
  endrule;
endruleset;

ruleset t : TokenId do
  rule "order cancel"
    !odd & orders_left > 0
  ==>
  var op : Op;
  begin
    undefine op;
    op.kind := CANCEL;
    op.token := t;
    op.held := false;
    op.viewed := false;
    op.decided := false;
    op.writes := false;
    orders_left := orders_left - 1;
    Clock(true, op);
    odd := true;
  endrule;
endruleset;

rule "order cycle without a grant"
  !odd & (!PipeEmpty() | waiting)
==>
var op : Op;
begin
  undefine op;
  Clock(false, op);
  odd := true;
endrule;

rule "report cycle"
  odd
==>
var op : Op;
var grant : boolean;
begin
  undefine op;
  grant := false;
  if waiting then
    if Holds(waiting_op.token) then
      wait_cycles := wait_cycles + 1;
    else
      op := waiting_op;
      grant := true;
      waiting := false;
      undefine waiting_op;
      wait_cycles := 0;
    endif;
  endif;
  Clock(grant, op);
  odd := false;
endrule;

-- A session presents a report that the exchange could send for the order
-- as the serialized ops leave it. Answers wait until their request has
-- left the pipeline.
ruleset t : TokenId; kind : OpKind; qty : OrderQty do
  rule "report arrives"
    !waiting & reports_left > 0 & !IsOrder(kind) & !InFlight(t, NEW) &
    (kind = FILL | qty = 1) &
    (ref.rec[t].live ->
      (!ref.rec[t].closed | kind = CANCEL_REJECT | kind = REPLACE_REJECT)) &
    (!ref.rec[t].live -> kind = FILL) &
    ((kind = FILL & ref.rec[t].live) -> qty <= Leaves(ref.rec[t])) &
    ((kind = CANCEL_ACK | kind = CANCEL_REJECT) ->
      (ref.rec[t].live & ref.rec[t].cancel_pending & !InFlight(t, CANCEL))) &
    ((kind = REPLACE_ACK | kind = REPLACE_REJECT) ->
      (ref.rec[t].live & ref.rec[t].replace_pending & !InFlight(t, REPLACE)))
  ==>
  begin
    undefine waiting_op;
    waiting_op.kind := kind;
    waiting_op.token := t;
    if kind = FILL then waiting_op.qty := qty; endif;
    waiting_op.held := false;
    waiting_op.viewed := false;
    waiting_op.decided := false;
    waiting_op.writes := false;
    waiting := true;
    wait_cycles := 0;
    reports_left := reports_left - 1;
  endrule;
endruleset;

rule "next burst"
  PipeEmpty() & !waiting & bursts_left > 1 &
  (orders_left < OrdersPerBurst | reports_left < ReportsPerBurst)
==>
begin
  bursts_left := bursts_left - 1;
  orders_left := OrdersPerBurst;
  reports_left := ReportsPerBurst;
endrule;

rule "reset"
  PipeEmpty() & !waiting & bursts_left = 1 & orders_left = 0 & reports_left = 0
==>
begin
  Reset();
endrule;

startstate
begin
  Reset();
endstartstate;

-- INVARIANTS

function PosLeaves(t : TokenId; p : PosId) : Word;
begin
  if !ref.rec[t].live then return 0; endif;
  if ref.rec[t].pos != p then return 0; endif;
  return Leaves(ref.rec[t]);
end;

function PosCredit(t : TokenId; p : PosId) : Word;
begin
  if !ref.rec[t].live then return 0; endif;
  if ref.rec[t].pos != p then return 0; endif;
  return CreditRes(ref.rec[t]);
end;

function SameRec(a : Rec; b : Rec) : boolean;
begin
  if a.live != b.live then return false; endif;
  if !a.live then return true; endif;
  if a.pos != b.pos | a.qty != b.qty | a.filled != b.filled |
     a.cancel_pending != b.cancel_pending | a.closed != b.closed |
     a.replace_pending != b.replace_pending then
    return false;
  endif;
  if a.replace_pending then return a.new_qty = b.new_qty; endif;
  return true;
end;

invariant "records match the serialized order when the pipeline is empty"
  PipeEmpty() ->
    forall t : TokenId do SameRec(rec_ram[t], ref.rec[t]) endforall;

invariant "exposure matches the serialized order when the pipeline is empty"
  PipeEmpty() ->
    (ser.way_valid = ref.way_valid &
     (ser.way_valid -> ser.way_owner = ref.way_owner) &
     forall p : PosId do
       ser.long_res[p] = ref.long_res[p] & ser.short_res[p] = ref.short_res[p] &
       ser.live[p] = ref.live[p] & ser.credit[p] = ref.credit[p]
     endforall);

-- The reference keeps the words equal to the sum over its live orders.
invariant "reference exposure is the sum over live orders"
  forall p : PosId do
    ref.long_res[p] = PosLeaves(0, p) & ref.short_res[p] = PosLeaves(1, p) &
    ref.credit[p] = PosCredit(0, p) + PosCredit(1, p)
  endforall;

invariant "every open order has its position allocated"
  PipeEmpty() ->
  forall t : TokenId do
    (ref.rec[t].live & !ref.rec[t].closed) ->
      (ser.way_valid & ser.way_owner = ref.rec[t].pos)
  endforall;

invariant "no record has two owners"
  PipeEmpty() ->
    ((rec_ram[0].live & rec_ram[1].live) -> rec_ram[0].ptr != rec_ram[1].ptr) &
    forall t : TokenId do rec_ram[t].live -> ser.rec_used[rec_ram[t].ptr] endforall;

invariant "a held report is granted within the bound"
  wait_cycles <= HoldBound;
