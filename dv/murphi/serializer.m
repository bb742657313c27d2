-- Retimed serializer pipeline with the order table, cycle by cycle

const
  -- VARIANTS
  -- Each widens the model for one case that the default run leaves out, at
  -- a size of its own. make model runs the default and each variant.
  BucketIndex : false;  -- both tokens share one pair of index buckets of one slot
  ReleaseStream : false;  -- an internal release, and a replace of its key in any order cycle
  ReportsBeforeInsert : false;  -- reports for a token whose new order is in flight

  NumTokens : 2;
  NumRecords : 2;
  NumPositions : 2;  -- position p belongs to account p, both in one set of one way
  QtyMax : 2;
  PositionLimit : 3;
  CreditLimit : 3;
  FullTokens : 1;  -- tokens below this choose their quantity and replace
  OrdersPerBurst : ReleaseStream ? 3 : 2;
  ReportsPerBurst : 1;
  Bursts : (BucketIndex | ReleaseStream | ReportsBeforeInsert) ? 1 : 2;  -- each ends with an empty pipeline
  HoldBound : 7;  -- report cycles from staging to the last grant of a report
  ReleaseGrants : ReleaseStream ? 2 : 0;  -- report cycles a release can take ahead of a report

  -- STAGES
  -- Offsets from the op's serialization cycle, G for an order and R for a
  -- report. A report's lookup starts Lead cycles ahead of R. Slot p of the
  -- pipe holds the op at stage p - Lead, so a larger p is always older.
  Lead : 2;
  LastStage : 10;  -- record, index and set word write
  Slots : 13;  -- Lead + LastStage + 1
  RamDist : 13;  -- distance of a view that still holds the RAM word
  SerFirst : 8;
  SerSecond : 9;
  ReportEffect : 6;

  -- RULE VARIANTS
  -- The defaults are the rules the design follows. Each one can be changed
  -- to reproduce the counterexample that motivated it.
  HeldIndex : true;  -- index writes kept from the access until usable
  HeldTag : true;
  HeldState : true;
  HeldRecord : true;
  TravelIndex : true;  -- writes merged into the word after it is usable
  TravelTag : true;
  TravelRecord : true;
  NewestFirst : true;  -- held writes merged newest first
  SerializerForward : true;  -- write of the op ahead taken in the second serializer cycle
  EffectForward : true;  -- report record update from R+6 to younger ops
  UnsettledRule : true;  -- replace after a new order of its key two or four cycles ahead
  ReplayRule : true;  -- report behind a replace granted after its lookup started
  CancelsReplay : false;  -- cancels hold and replay reports like replaces
  ReplaceHeldRule : true;  -- a replace of a held key is rejected
  BucketView : true;  -- a new order's index view keyed by bucket, not by token
  BucketForward : true;  -- insert slot picked with the index write of the op ahead
  ReleaseKept : true;  -- a release stays at the head of its queue until its last grant
  ReleaseHeldRule : true;  -- a replace of the key of a held release is rejected
  UnseenInsert : 7;  -- a report misses new orders granted up to this many cycles ahead

type
  TokenId : 0..NumTokens-1;
  RecordId : 0..NumRecords-1;
  PosId : 0..NumPositions-1;
  Qty : 0..QtyMax;
  OrderQty : 1..QtyMax;
  Word : -8..8;
  Slot : 0..Slots-1;
  Dist : 0..RamDist;
  Wait : 0..HoldBound+ReleaseGrants+1;
  Budget : 0..OrdersPerBurst;
  Sub : 0..1;
  OpKind : enum { NEW, REPLACE, CANCEL, FILL, CANCEL_ACK, CANCEL_REJECT,
                  REPLACE_ACK, REPLACE_REJECT, UNSOL_CANCEL, RELEASE };
  View : enum { IX, TAG, ST, RV, BK };
  Event : enum { WRITE, EFFECT };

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
    sub : Sub;  -- index location, with BucketIndex
  end;

  -- Index slot of a bucket. A foreign slot holds a token of no interest.
  IxWord : record
    valid : boolean;
    foreign : boolean;
    token : TokenId;
  end;

  -- Tags, valid bit and state of the one way of the set, with the credit
  -- used of the owner's account. An invalid way holds zero.
  SetWord : record
    valid : boolean;
    owner : PosId;
    long_res : Word;
    short_res : Word;
    live : Word;
    credit : Word;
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
    ix_occ : array [Sub] of boolean;  -- with BucketIndex
  end;

  Op : record
    kind : OpKind;
    token : TokenId;
    pos : PosId;  -- new order from its header, others from the index at the hit select
    known : boolean;  -- index hit at the hit select
    qty : Qty;
    held : boolean;  -- replace rejected for a held report
    unsettled : boolean;
    ref_accept : boolean;
    ix_valid : boolean;  -- index view
    ix_pos : PosId;
    ix_dist : Dist;
    bk : array [Sub] of boolean;  -- bucket view of a new order, read at G+1
    bk_dist : array [Sub] of Dist;
    ix_sub : Sub;  -- index slot written
    tag : SetWord;  -- tag view of a new order, read at G+1
    tag_dist : Dist;
    st : SetWord;  -- state view, read at G+5 or R+5
    st_dist : Dist;
    view : Rec;  -- record view
    rv_dist : Dist;
    effect_done : boolean;
    decided : boolean;
    writes : boolean;
    data : Rec;  -- record write data
    sw_writes : boolean;
    sw_data : SetWord;
    ix_writes : boolean;
    dec_res : Word;
    dec_credit : Word;
    dec_live : Word;
  end;

var
  odd : boolean;
  pipe : array [Slot] of Op;
  rec_ram : array [TokenId] of Rec;
  ix_ram : array [TokenId] of boolean;  -- index slot valid, its position is the record's
  idx_ram : array [Sub] of IxWord;  -- the shared bucket pair, with BucketIndex
  foreign_full : boolean;  -- sub-table 1 bucket held by another token
  set_ram : SetWord;
  used : array [RecordId] of boolean;  -- free list, serializer state
  ref : Tables;  -- every op applied in serialization order
  waiting : boolean;  -- report staged, kept until it passes its own slot
  waiting_op : Op;
  in_lookup : boolean;  -- staged report granted, lookup started
  wait_held : boolean;
  wait_cycles : Wait;
  orders_left : Budget;
  reports_left : Budget;
  bursts_left : 0..Bursts;
  rel_issued : boolean;  -- release queue, with ReleaseStream
  rel_waiting : boolean;
  rel_op : Op;
  rel_in_lookup : boolean;
  rel_held : boolean;
  rel_cycles : Wait;
  rel_applied : boolean;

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

function Stage(p : Slot) : -Lead..LastStage;
begin
  return p - Lead;
end;

procedure ClearRec(var r : Rec);
begin
  undefine r;
  r.live := false;
end;

procedure ClearSet(var w : SetWord);
begin
  undefine w;
  w.valid := false;
  w.long_res := 0;
  w.short_res := 0;
  w.live := 0;
  w.credit := 0;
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
  case REPLACE_ACK, REPLACE_REJECT, RELEASE:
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

-- Decide an order against a record view and the state. A replace uses the
-- position given, which the design takes from its index slot.
procedure OrderStep(var tb : Tables; var r : Rec; kind : OpKind; t : TokenId;
                    pos : PosId; qty : Qty; held : boolean; unsettled : boolean;
                    var accept : boolean);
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
    if BucketIndex & tb.ix_occ[0] & tb.ix_occ[1] then return; endif;
    hit := tb.way_valid & tb.way_owner = pos;
    if tb.way_valid & !hit then return; endif;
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
    tb.way_valid := true;
    tb.way_owner := pos;
    tb.rec_used[ptr] := true;
    r.live := true;
    r.ptr := ptr;
    r.pos := pos;
    r.qty := qty;
    r.filled := 0;
    r.replace_pending := false;
    r.cancel_pending := false;
    r.closed := false;
    if BucketIndex then
      -- fewer valid slots, sub-table 0 on a tie
      if tb.ix_occ[0] then r.sub := 1; else r.sub := 0; endif;
      tb.ix_occ[r.sub] := true;
    endif;
    AddRes(tb, t, pos, qty);
    tb.live[pos] := tb.live[pos] + 1;
    tb.credit[pos] := tb.credit[pos] + qty;
  case REPLACE:
    if !r.live | held | unsettled then return; endif;
    if r.replace_pending | r.cancel_pending then return; endif;
    if qty <= r.filled then return; endif;
    delta_res := Max(qty - r.qty, 0);
    delta_credit := Max(qty - r.qty, 0);
    if OwnRes(tb, t, pos) + delta_res > PositionLimit then return; endif;
    if tb.credit[pos] + delta_credit > CreditLimit then return; endif;
    accept := true;
    r.replace_pending := true;
    r.new_qty := qty;
    AddRes(tb, t, pos, delta_res);
    tb.credit[pos] := tb.credit[pos] + delta_credit;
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

function SetOf(tb : Tables) : SetWord;
var w : SetWord;
begin
  ClearSet(w);
  if tb.way_valid then
    w.valid := true;
    w.owner := tb.way_owner;
    w.long_res := tb.long_res[tb.way_owner];
    w.short_res := tb.short_res[tb.way_owner];
    w.live := tb.live[tb.way_owner];
    w.credit := tb.credit[tb.way_owner];
  endif;
  return w;
end;

-- Serializer tables from a tag word and a state word.
function TablesOf(tag : SetWord; st : SetWord) : Tables;
var tb : Tables;
begin
  undefine tb;
  for p : PosId do
    tb.long_res[p] := 0;
    tb.short_res[p] := 0;
    tb.live[p] := 0;
    tb.credit[p] := 0;
  endfor;
  if st.valid then
    tb.long_res[st.owner] := st.long_res;
    tb.short_res[st.owner] := st.short_res;
    tb.live[st.owner] := st.live;
    tb.credit[st.owner] := st.credit;
  endif;
  tb.way_valid := tag.valid;
  if tag.valid then tb.way_owner := tag.owner; endif;
  tb.rec_used := used;
  return tb;
end;

-- REFERENCE

procedure RefApply(var op : Op);
var r : Rec;
var accept : boolean;
var res_before : Word;
var credit_before : Word;
var closed_before : boolean;
var pos : PosId;
begin
  r := ref.rec[op.token];
  if IsOrder(op.kind) then
    if op.kind = NEW then pos := op.pos; elsif r.live then pos := r.pos; else pos := 0; endif;
    OrderStep(ref, r, op.kind, op.token, pos, op.qty, op.held, op.unsettled, accept);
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
      if BucketIndex then ref.ix_occ[r.sub] := false; endif;
      ClearRec(r);
    endif;
  endif;
  ref.rec[op.token] := r;
end;

-- DESIGN

function Busy(p : Slot) : boolean;
begin
  return !isundefined(pipe[p].kind);
end;

-- Read and merge window of a view: access, usable and last stage at which
-- the view takes updates. A view that an op does not have gives access 99.
function Access(o : Op; v : View) : -Lead..99;
begin
  switch v
  case IX: if IsOrder(o.kind) then return 1; else return -1; endif;
  case TAG: if o.kind = NEW then return 1; else return 99; endif;
  case ST: return 5;
  case RV: if IsOrder(o.kind) then return 5; else return 3; endif;
  case BK: if BucketIndex & o.kind = NEW then return 1; else return 99; endif;
  endswitch;
end;

function Usable(o : Op; v : View) : -Lead..99;
begin
  switch v
  case IX: if IsOrder(o.kind) then return 3; else return 1; endif;
  case TAG: return 4;
  case ST: return 8;
  case RV: if IsOrder(o.kind) then return 8; else return 6; endif;
  case BK: return 3;
  endswitch;
end;

function Final(o : Op; v : View) : -Lead..99;
begin
  switch v
  case IX: if IsOrder(o.kind) then return 4; else return 2; endif;
  else return SerSecond;
  endswitch;
end;

function Held(v : View) : boolean;
begin
  switch v
  case IX: return HeldIndex;
  case TAG: return HeldTag;
  case ST: return HeldState;
  case RV: return HeldRecord;
  case BK: return true;
  endswitch;
end;

function Travel(v : View) : boolean;
begin
  switch v
  case IX: return TravelIndex;
  case TAG: return TravelTag;
  case ST: return true;  -- usable in the first serializer cycle, so nothing travels
  case RV: return TravelRecord;
  case BK: return true;
  endswitch;
end;

function ViewDist(o : Op; v : View) : Dist;
begin
  switch v
  case IX: return o.ix_dist;
  case TAG: return o.tag_dist;
  case ST: return o.st_dist;
  case RV: return o.rv_dist;
  case BK: return RamDist;  -- kept per bucket, see Offer
  endswitch;
end;

-- Offer the update of the op in slot x to the view v of the younger op in
-- slot y. Among the updates a view takes, the newest in serialization order
-- wins, whatever the order in which they arrive.
procedure Offer(x : Slot; y : Slot; v : View; e : Event);
var s : -Lead..LastStage;
var d : Dist;
var cur : Dist;
var take : boolean;
begin
  if !Busy(y) | y >= x then return; endif;
  if pipe[y].decided then return; endif;
  s := Stage(y);
  if s < Access(pipe[y], v) | s > Final(pipe[y], v) then return; endif;
  if (v = RV | v = IX) & pipe[x].token != pipe[y].token then return; endif;
  if v = BK & !BucketView & pipe[x].token != pipe[y].token then return; endif;
  if v = RV & pipe[y].effect_done & !pipe[y].writes then return; endif;
  switch e
  case WRITE:
    if s < Usable(pipe[y], v) & !Held(v) then return; endif;
    if s > Usable(pipe[y], v) & s < SerSecond & !Travel(v) then return; endif;
    if s = SerSecond & !SerializerForward then return; endif;
    if s = SerSecond & v = BK & !BucketForward then return; endif;
  case EFFECT:
    if !EffectForward then return; endif;
  endswitch;
  d := x - y;
  if v = BK then
    cur := pipe[y].bk_dist[pipe[x].ix_sub];
  else
    cur := ViewDist(pipe[y], v);
  endif;
  if !NewestFirst & e = WRITE & s <= Usable(pipe[y], v) & cur != RamDist then
    take := d >= cur;
  else
    take := d <= cur;
  endif;
  if !take then return; endif;
  switch v
  case IX:
    pipe[y].ix_valid := pipe[x].data.live;
    if pipe[x].data.live then pipe[y].ix_pos := pipe[x].data.pos; else undefine pipe[y].ix_pos; endif;
    pipe[y].ix_dist := d;
  case BK:
    pipe[y].bk[pipe[x].ix_sub] := pipe[x].data.live;
    pipe[y].bk_dist[pipe[x].ix_sub] := d;
  case TAG:
    pipe[y].tag := pipe[x].sw_data;
    pipe[y].tag_dist := d;
  case ST:
    pipe[y].st := pipe[x].sw_data;
    pipe[y].st_dist := d;
  case RV:
    pipe[y].rv_dist := d;
    if pipe[y].effect_done then
      -- A report that has formed its effect takes only the cancel bit, the
      -- one field an older op may change under it, and passes it on.
      assert pipe[x].data.live = pipe[y].view.live &
             (pipe[x].data.live ->
               (pipe[x].data.qty = pipe[y].view.qty &
                pipe[x].data.filled = pipe[y].view.filled &
                pipe[x].data.replace_pending = pipe[y].view.replace_pending &
                pipe[x].data.closed = pipe[y].view.closed))
        "an older op changed a record under a report that had formed its effect";
      if pipe[y].data.live then
        pipe[y].data.cancel_pending := pipe[x].data.cancel_pending;
        for z : Slot do
          if z < y & Busy(z) then
            if IsOrder(pipe[z].kind) then Offer(y, z, RV, EFFECT); endif;
          endif;
        endfor;
      endif;
    elsif IsOrder(pipe[y].kind) & s = SerSecond & pipe[x].data.live then
      -- The record amounts enter the first serializer cycle from their
      -- register, so in its second cycle an order takes only a record free
      -- from the report ahead. Every other change must have reached it by
      -- G+8.
      pipe[y].rv_dist := cur;
    else
      pipe[y].view := pipe[x].data;
    endif;
  endswitch;
end;

procedure OfferYounger(x : Slot; v : View; e : Event);
begin
  for y : Slot do
    if y < x then Offer(x, y, v, e); endif;
  endfor;
end;

procedure ReadViews(p : Slot);
var s : -Lead..LastStage;
begin
  s := Stage(p);
  alias o : pipe[p] do
    if s = Access(o, IX) then
      if BucketIndex then
        -- key compare over the slots of both buckets
        o.ix_valid := false;
        for b : Sub do
          if idx_ram[b].valid & !idx_ram[b].foreign then
            if idx_ram[b].token = o.token then o.ix_valid := true; endif;
          endif;
        endfor;
      else
        o.ix_valid := ix_ram[o.token];
      endif;
      if o.ix_valid then o.ix_pos := rec_ram[o.token].pos; endif;
      o.ix_dist := RamDist;
    endif;
    if s = Access(o, BK) then
      for b : Sub do
        o.bk[b] := idx_ram[b].valid;
        o.bk_dist[b] := RamDist;
      endfor;
    endif;
    if s = Access(o, TAG) then
      o.tag := set_ram;
      o.tag_dist := RamDist;
    endif;
    if s = Access(o, ST) then
      o.st := set_ram;
      o.st_dist := RamDist;
    endif;
    if s = Access(o, RV) then
      o.view := rec_ram[o.token];
      o.rv_dist := RamDist;
    endif;
  endalias;
end;

-- The hit select fixes the pointer, account and position that address the
-- record, state and limit reads.
procedure HitSelect(p : Slot);
begin
  alias o : pipe[p] do
    o.known := o.ix_valid;
    if o.kind != NEW then
      if o.ix_valid then o.pos := o.ix_pos; else undefine o.pos; endif;
    endif;
    undefine o.ix_valid;
    undefine o.ix_pos;
    undefine o.ix_dist;
  endalias;
end;

procedure DecideOrder(p : Slot);
var r : Rec;
var tb : Tables;
var accept : boolean;
var known : boolean;
begin
  alias o : pipe[p] do
    r := o.view;
    if o.kind = NEW then
      tb := TablesOf(o.tag, o.st);
      if BucketIndex then tb.ix_occ := o.bk; endif;
    else
      tb := TablesOf(o.st, o.st);
    endif;
    known := o.kind = NEW | o.known;
    if o.kind = REPLACE & !known then
      accept := false;
    else
      OrderStep(tb, r, o.kind, o.token, o.pos, o.qty, o.held, o.unsettled, accept);
    endif;
    assert accept = o.ref_accept "verdict differs from the serialized order of ops";
    if accept & o.kind = REPLACE then
      assert o.view.pos = o.pos "replace state read at another position";
    endif;
    o.decided := true;
    o.writes := accept;
    o.sw_writes := accept;
    o.ix_writes := accept & o.kind = NEW;
    if accept then
      o.data := r;
      if BucketIndex & o.kind = NEW then o.ix_sub := r.sub; endif;
      used := tb.rec_used;
      o.sw_data := SetOf(tb);
    else
      undefine o.data;
    endif;

    -- idle fields
    undefine o.view;
    undefine o.rv_dist;
    undefine o.tag;
    undefine o.tag_dist;
    undefine o.st;
    undefine o.st_dist;
    undefine o.bk;
    undefine o.bk_dist;
    undefine o.ref_accept;
    undefine o.known;
    undefine o.qty;
    undefine o.unsettled;
  endalias;
end;

procedure ReportEffectStep(p : Slot);
var r : Rec;
var res_before : Word;
var credit_before : Word;
var closed_before : boolean;
begin
  alias o : pipe[p] do
    -- Liveness is fixed at the hit select. A report that missed its index
    -- slot has no pointer, so it reads no record.
    if ReportsBeforeInsert & !o.known then ClearRec(o.view); endif;
    r := o.view;
    if r.live then
      assert o.known & o.pos = r.pos "report state address differs from its record";
    endif;
    res_before := Leaves(r);
    credit_before := CreditRes(r);
    closed_before := r.live & r.closed;
    ReportStep(r, o.kind, o.qty);
    o.effect_done := true;
    o.writes := o.view.live;
    o.data := r;
    undefine o.qty;
    if o.writes then
      o.dec_res := res_before - Leaves(r);
      o.dec_credit := credit_before - CreditRes(r);
      if r.closed & !closed_before then o.dec_live := 1; else o.dec_live := 0; endif;
    else
      undefine o.data;
      undefine o.view;
      undefine o.rv_dist;
      undefine o.known;
      undefine o.pos;
    endif;
  endalias;
  if pipe[p].writes then OfferYounger(p, RV, EFFECT); endif;
end;

-- Second serializer cycle of a report: exposure, position free and record
-- free, after the verdict of the order of its own slot.
procedure ReportApplyStep(p : Slot);
var tb : Tables;
begin
  alias o : pipe[p] do
    o.decided := true;
    o.sw_writes := o.writes;
    o.ix_writes := false;
    if o.writes then
      tb := TablesOf(o.st, o.st);
      ApplyReport(tb, o.token, o.pos, o.dec_res, o.dec_credit, o.dec_live);
      o.sw_data := SetOf(tb);
      if Freeable(o.data) then
        used[o.data.ptr] := false;
        if BucketIndex then o.ix_sub := o.data.sub; endif;
        ClearRec(o.data);
        o.ix_writes := true;
      endif;
    endif;
    undefine o.st;
    undefine o.st_dist;
    undefine o.view;
    undefine o.rv_dist;
    undefine o.dec_res;
    undefine o.dec_credit;
    undefine o.dec_live;
    undefine o.known;
    undefine o.effect_done;
  endalias;
end;

-- Writes land in stage 10, so orders write in even cycles and reports in
-- odd cycles. The op behind is then in its second serializer cycle and takes
-- the write before it decides, which stands for the serializer's own
-- forwarding from its write register.
procedure WriteStep(p : Slot);
begin
  alias o : pipe[p] do
    if o.writes then rec_ram[o.token] := o.data; endif;
    if o.ix_writes then
      ix_ram[o.token] := o.data.live;
      if BucketIndex then
        -- one slot written, without a read of the bucket
        idx_ram[o.ix_sub].valid := o.data.live;
        idx_ram[o.ix_sub].foreign := false;
        if o.data.live then
          idx_ram[o.ix_sub].token := o.token;
        else
          undefine idx_ram[o.ix_sub].token;
        endif;
      endif;
    endif;
    if o.sw_writes then set_ram := o.sw_data; endif;
  endalias;
  if pipe[p].writes then OfferYounger(p, RV, WRITE); endif;
  if pipe[p].ix_writes then
    OfferYounger(p, IX, WRITE);
    if BucketIndex then OfferYounger(p, BK, WRITE); endif;
  endif;
  if pipe[p].sw_writes then
    OfferYounger(p, TAG, WRITE);
    OfferYounger(p, ST, WRITE);
  endif;
end;

-- Orders granted after a report's lookup started but serialized ahead of it.
function ReplaysReport(t : TokenId) : boolean;
begin
  for p : Slot do
    if Busy(p) & Stage(p) > 0 & Stage(p) < Lead then
      if IsOrder(pipe[p].kind) & pipe[p].token = t & !pipe[p].held &
         (pipe[p].kind = REPLACE | (CancelsReplay & pipe[p].kind = CANCEL)) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- An accepted new order of the key granted in R-1, R-3, ... up to
-- R-UnseenInsert, which the report in its own slot R does not see.
function UnseenNew(t : TokenId) : boolean;
begin
  for p : Slot do
    if Busy(p) & Stage(p) > 0 & Stage(p) <= UnseenInsert then
      if pipe[p].kind = NEW & pipe[p].token = t then
        if pipe[p].ref_accept then return true; endif;
      endif;
    endif;
  endfor;
  return false;
end;

-- One clock edge: ops age by one slot, the granted op enters, then reads,
-- writes and decisions are made, oldest first within each.
procedure Clock(order : boolean; report : boolean; var op : Op);
var reads : 0..2;
begin
  for i : Slot do
    if Slots - 1 - i > 0 then
      pipe[Slots-1-i] := pipe[Slots-2-i];
    endif;
  endfor;
  undefine pipe[0];
  if order then
    RefApply(op);
    pipe[Lead] := op;
  endif;
  if report then
    pipe[0] := op;
  endif;

  -- A view whose update came from an op that has left the pipe takes any
  -- later update, as one read from the RAM does.
  if NewestFirst then
    for p : Slot do
      if Busy(p) then
        alias o : pipe[p] do
          if !isundefined(o.ix_dist) then
            if p + o.ix_dist >= Slots then o.ix_dist := RamDist; endif;
          endif;
          if !isundefined(o.tag_dist) then
            if p + o.tag_dist >= Slots then o.tag_dist := RamDist; endif;
          endif;
          if !isundefined(o.st_dist) then
            if p + o.st_dist >= Slots then o.st_dist := RamDist; endif;
          endif;
          if !isundefined(o.rv_dist) then
            if p + o.rv_dist >= Slots then o.rv_dist := RamDist; endif;
          endif;
          for b : Sub do
            if !isundefined(o.bk_dist[b]) then
              if p + o.bk_dist[b] >= Slots then o.bk_dist[b] := RamDist; endif;
            endif;
          endfor;
        endalias;
      endif;
    endfor;
  endif;

  -- report or release reaches its own slot
  if Busy(Lead) & !IsOrder(pipe[Lead].kind) then
    if ReplayRule & ReplaysReport(pipe[Lead].token) then
      if pipe[Lead].kind = RELEASE then
        rel_in_lookup := false;
        rel_held := true;
      else
        in_lookup := false;
        wait_held := true;
      endif;
      undefine pipe[Lead];
    else
      if !(ReportsBeforeInsert & UnseenNew(pipe[Lead].token)) then
        RefApply(pipe[Lead]);
      endif;
      undefine pipe[Lead].ref_accept;
      if pipe[Lead].kind = RELEASE then
        rel_waiting := false;
        rel_in_lookup := false;
        rel_held := false;
        rel_applied := true;
        undefine rel_op;
        rel_cycles := 0;
      else
        waiting := false;
        in_lookup := false;
        wait_held := false;
        undefine waiting_op;
        wait_cycles := 0;
      endif;
    endif;
  endif;

  -- reads, one per table and cycle
  reads := 0;
  for p : Slot do
    if Busy(p) then
      if Stage(p) = Access(pipe[p], RV) then reads := reads + 1; endif;
      ReadViews(p);
    endif;
  endfor;
  assert reads <= 1 "two record reads in one cycle";

  -- writes
  for i : Slot do
    if Busy(Slots-1-i) then
      if Stage(Slots-1-i) = LastStage then WriteStep(Slots-1-i); endif;
    endif;
  endfor;

  -- hit select and serializer, oldest first
  for i : Slot do
    if Busy(Slots-1-i) then
      alias p : Slots - 1 - i do
        if Stage(p) = Final(pipe[p], IX) then HitSelect(p); endif;
        if IsOrder(pipe[p].kind) then
          if Stage(p) = SerSecond then DecideOrder(p); endif;
        else
          if Stage(p) = ReportEffect then ReportEffectStep(p); endif;
          if Stage(p) = SerSecond then ReportApplyStep(p); endif;
        endif;
      endalias;
    endif;
  endfor;
end;

-- REPORT HOLD

-- Evaluated before the clock edge, so stage 8 here is the report cycle G+9,
-- the last one before the replace's record write.
function Holds(t : TokenId) : boolean;
begin
  for p : Slot do
    if Busy(p) & Stage(p) <= SerFirst then
      if IsOrder(pipe[p].kind) & pipe[p].token = t & !pipe[p].held then
        if pipe[p].kind = REPLACE | (CancelsReplay & pipe[p].kind = CANCEL) then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function InFlight(t : TokenId; k : OpKind) : boolean;
begin
  for p : Slot do
    if Busy(p) then
      if pipe[p].token = t & pipe[p].kind = k then return true; endif;
    endif;
  endfor;
  return false;
end;

function PipeEmpty() : boolean;
begin
  for p : Slot do
    if Busy(p) then return false; endif;
  endfor;
  return true;
end;

-- A replace whose key has a new order granted two or four cycles ahead.
function Unsettled(t : TokenId) : boolean;
begin
  if !UnsettledRule then return false; endif;
  for p : Slot do
    if Busy(p) & (Stage(p) = 1 | Stage(p) = 3) then
      if pipe[p].kind = NEW & pipe[p].token = t then return true; endif;
    endif;
  endfor;
  return false;
end;

-- RULES

-- Token 0 is live with quantity 1 and an accepted replace to 2 pending,
-- the replace that egress will cut.
procedure LiveWithReplace();
var r : Rec;
begin
  ClearRec(r);
  r.live := true;
  r.ptr := 0;
  r.pos := 0;
  r.qty := 1;
  r.filled := 0;
  r.replace_pending := true;
  r.new_qty := 2;
  r.cancel_pending := false;
  r.closed := false;
  rec_ram[0] := r;
  ref.rec[0] := r;
  ix_ram[0] := true;
  used[0] := true;
  ref.rec_used[0] := true;
  ref.way_valid := true;
  ref.way_owner := 0;
  ref.long_res[0] := 2;
  ref.credit[0] := 2;
  ref.live[0] := 1;
  set_ram := SetOf(ref);
end;

procedure Reset();
begin
  odd := false;
  undefine pipe;
  for t : TokenId do
    ClearRec(rec_ram[t]);
    ClearRec(ref.rec[t]);
    ix_ram[t] := false;
  endfor;
  for r : RecordId do
    ref.rec_used[r] := false;
    used[r] := false;
  endfor;
  for p : PosId do
    ref.long_res[p] := 0;
    ref.short_res[p] := 0;
    ref.live[p] := 0;
    ref.credit[p] := 0;
  endfor;
  ref.way_valid := false;
  undefine ref.way_owner;
  ClearSet(set_ram);
  for b : Sub do
    if BucketIndex then
      idx_ram[b].valid := b = 1 & foreign_full;
      idx_ram[b].foreign := idx_ram[b].valid;
      ref.ix_occ[b] := idx_ram[b].valid;
    else
      idx_ram[b].valid := false;
      idx_ram[b].foreign := false;
      undefine ref.ix_occ[b];
    endif;
    undefine idx_ram[b].token;
  endfor;
  rel_issued := false;
  rel_waiting := false;
  undefine rel_op;
  rel_in_lookup := false;
  rel_held := false;
  rel_cycles := 0;
  rel_applied := false;
  if ReleaseStream then LiveWithReplace(); endif;
  waiting := false;
  undefine waiting_op;
  in_lookup := false;
  wait_held := false;
  wait_cycles := 0;
  orders_left := OrdersPerBurst;
  reports_left := ReportsPerBurst;
  bursts_left := Bursts;
end;

procedure NewOp(var op : Op; kind : OpKind; t : TokenId);
begin
  undefine op;
  op.kind := kind;
  op.token := t;
  op.held := false;
  op.unsettled := false;
  op.effect_done := false;
  op.decided := false;
  op.writes := false;
  op.sw_writes := false;
  op.ix_writes := false;
end;

-- Order cycle, with or without a grant
procedure OrderCycle(grant : boolean; var op : Op);
begin
  if grant then orders_left := orders_left - 1; endif;
  Clock(grant, false, op);
  odd := true;
end;

ruleset t : TokenId; pos : PosId; qty : OrderQty do
  rule "order new"
    !odd & orders_left > 0 & !ReleaseStream &
    (ReportsBeforeInsert | !(waiting & waiting_op.token = t)) &
    (t < FullTokens | qty = 1)
  ==>
  var op : Op;
  begin
    NewOp(op, NEW, t);
    op.pos := pos;
    op.qty := qty;
    OrderCycle(true, op);
  endrule;
endruleset;

ruleset t : TokenId; qty : OrderQty do
  rule "order replace"
    !odd & orders_left > 0 & t < FullTokens
  ==>
  var op : Op;
  begin
    NewOp(op, REPLACE, t);
    op.qty := qty;
    op.held := ReplaceHeldRule &
               ((waiting & wait_held & waiting_op.token = t) |
                (ReleaseHeldRule & rel_waiting & rel_held & rel_op.token = t));
    op.unsettled := Unsettled(t);
    OrderCycle(true, op);
  endrule;
endruleset;

ruleset t : TokenId do
  rule "order cancel"
    !odd & orders_left > 0 & !ReleaseStream
  ==>
  var op : Op;
  begin
    NewOp(op, CANCEL, t);
    OrderCycle(true, op);
  endrule;
endruleset;

rule "order cycle without a grant"
  !odd & (!PipeEmpty() | waiting | rel_waiting)
==>
var op : Op;
begin
  undefine op;
  OrderCycle(false, op);
endrule;

rule "report cycle"
  odd
==>
var op : Op;
var grant : boolean;
begin
  undefine op;
  grant := false;

  -- a release waiting at the head of its queue goes ahead of a session report
  if rel_waiting then
    rel_cycles := rel_cycles + 1;
    if !rel_in_lookup then
      if Holds(rel_op.token) then
        rel_held := true;
      else
        op := rel_op;
        grant := true;
        rel_in_lookup := true;
        if !ReleaseKept then
          rel_waiting := false;
          undefine rel_op;
          rel_held := false;
          rel_cycles := 0;
        endif;
      endif;
    endif;
  endif;

  if waiting then
    wait_cycles := wait_cycles + 1;
    if !in_lookup then
      if Holds(waiting_op.token) then
        wait_held := true;
      elsif !grant then
        op := waiting_op;
        grant := true;
        in_lookup := true;
      endif;
    endif;
  endif;
  Clock(false, grant, op);
  odd := false;
endrule;

-- A session presents a report that the exchange could send for the order
-- as the serialized ops leave it. Answers wait until their request has
-- left the pipeline.
ruleset t : TokenId; kind : OpKind; qty : OrderQty do
  rule "report arrives"
    !waiting & reports_left > 0 & !IsOrder(kind) & kind != RELEASE &
    (ReportsBeforeInsert | !InFlight(t, NEW)) &
    (ReleaseStream -> (kind != REPLACE_ACK & kind != REPLACE_REJECT)) &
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
    NewOp(waiting_op, kind, t);
    if kind = FILL then waiting_op.qty := qty; endif;
    waiting := true;
    in_lookup := false;
    wait_held := false;
    wait_cycles := 0;
    reports_left := reports_left - 1;
  endrule;
endruleset;

-- Egress cuts the accepted replace that is pending and sends its release.
ruleset t : TokenId do
  rule "release arrives"
    ReleaseStream & !odd & !rel_issued & ref.rec[t].live & ref.rec[t].replace_pending
  ==>
  begin
    NewOp(rel_op, RELEASE, t);
    rel_issued := true;
    rel_waiting := true;
    rel_in_lookup := false;
    rel_held := false;
    rel_cycles := 0;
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
  PipeEmpty() & !waiting & !rel_waiting & bursts_left = 1 & orders_left = 0 & reports_left = 0
==>
begin
  Reset();
endrule;

ruleset full : boolean do
  startstate
  begin
    foreign_full := BucketIndex & full;
    Reset();
  endstartstate;
endruleset;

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
  if BucketIndex & a.sub != b.sub then return false; endif;
  if a.pos != b.pos | a.qty != b.qty | a.filled != b.filled |
     a.cancel_pending != b.cancel_pending | a.closed != b.closed |
     a.replace_pending != b.replace_pending | a.ptr != b.ptr then
    return false;
  endif;
  if a.replace_pending then return a.new_qty = b.new_qty; endif;
  return true;
end;

function SameSet(a : SetWord; b : SetWord) : boolean;
begin
  if a.valid != b.valid then return false; endif;
  if a.valid & a.owner != b.owner then return false; endif;
  return a.long_res = b.long_res & a.short_res = b.short_res &
         a.live = b.live & a.credit = b.credit;
end;

-- Kept out of the invariant expression, where Rumur cannot pass a record
-- returned by a function.
function SetMatchesRef() : boolean;
var w : SetWord;
begin
  w := SetOf(ref);
  return SameSet(set_ram, w);
end;

invariant "records and index match the serialized order when the pipeline is empty"
  PipeEmpty() ->
    forall t : TokenId do
      SameRec(rec_ram[t], ref.rec[t]) & ix_ram[t] = ref.rec[t].live
    endforall;

invariant "exposure matches the serialized order when the pipeline is empty"
  PipeEmpty() ->
    (SetMatchesRef() &
     forall p : PosId do
       (!ref.way_valid | ref.way_owner != p) ->
         (ref.long_res[p] = 0 & ref.short_res[p] = 0 & ref.live[p] = 0 & ref.credit[p] = 0)
     endforall &
     forall r : RecordId do used[r] = ref.rec_used[r] endforall);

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
      (set_ram.valid & set_ram.owner = ref.rec[t].pos)
  endforall;

invariant "no record has two owners"
  PipeEmpty() ->
    ((rec_ram[0].live & rec_ram[1].live) -> rec_ram[0].ptr != rec_ram[1].ptr) &
    forall t : TokenId do rec_ram[t].live -> used[rec_ram[t].ptr] endforall;

invariant "a report reaches its own slot within the bound"
  wait_cycles <= HoldBound + ReleaseGrants;

invariant "a release reaches its own slot within the bound"
  rel_cycles <= HoldBound;

invariant "a release is applied once it has left its queue"
  (rel_issued & !rel_waiting & PipeEmpty()) -> rel_applied;

invariant "index slots match the serialized order when the pipeline is empty"
  (BucketIndex & PipeEmpty()) ->
    forall b : Sub do
      idx_ram[b].valid = ref.ix_occ[b] &
      ((idx_ram[b].valid & !idx_ram[b].foreign) ->
        (ref.rec[idx_ram[b].token].live & ref.rec[idx_ram[b].token].sub = b))
    endforall;
