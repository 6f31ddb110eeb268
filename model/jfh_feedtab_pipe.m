-- the feed table of one feed, its read-decide-write pipeline and the bypass, cycle by cycle

const
  WL: 2;            -- cycles from a decision to its table write
  BYPASS: 2;        -- ages of updates the decision stage compares against
  END_BYPASS: true; -- END updates travel the same pipeline as decisions
  MAXS: 5;
  PL: 2;            -- frames per line
  NH: 6;            -- updates in flight

type
  seq_t: 0..MAXS;
  lane_t: enum { LA, LB, LR };
  owner_t: enum { NOBODY, OWN_A, OWN_B, OWN_R };
  act_t: enum { ACT_DEFER, ACT_DROP, ACT_CT, ACT_APPEND, ACT_FILL };
  stage_t: enum { IDLE, READ, WAIT };
  hidx_t: 0..NH-1;
  hcnt_t: 0..NH;

  -- one feed-table entry
  rec_t: record
    n: seq_t;
    ffill: seq_t;
    hole_e: seq_t;     -- end of the open hole, 0 when none
    head: owner_t;
    tail: owner_t;
    head_ffill: seq_t; -- values the locks replaced
    head_hole: seq_t;
    tail_n: seq_t;
    tail_hole: seq_t;
  end;

  -- an update stays one cycle past its write, for the read that just missed it
  update_t: record
    v: rec_t;
    age: 0..WL+1;
  end;

  lane_state_t: record
    pos: 0..PL;
    st: stage_t;
    snap: rec_t;
    act: act_t;
    first: seq_t;
  end;

var
  table: rec_t;
  hist: array [hidx_t] of update_t;
  nh: hcnt_t;
  gold: rec_t;
  lane: array [lane_t] of lane_state_t;
  d: seq_t;
  accepted: array [seq_t] of boolean;

-- A and B carry [1,2) and [2,4), the recovery line a response for [1,2)
function frame_s(l: lane_t; i: 0..PL-1): seq_t;
begin
  if l = LR then return 1; endif;
  if i = 0 then return 1; else return 2; endif;
end;

function frame_e(l: lane_t; i: 0..PL-1): seq_t;
begin
  if l = LR then return 2; endif;
  if i = 0 then return 2; else return 4; endif;
end;

function plan_len(l: lane_t): 0..PL;
begin
  if l = LR then return 1; else return PL; endif;
end;

function owner(l: lane_t): owner_t;
begin
  switch l
    case LA: return OWN_A;
    case LB: return OWN_B;
    else return OWN_R;
  endswitch;
end;

function owner_lane(o: owner_t): lane_t;
begin
  switch o
    case OWN_A: return LA;
    case OWN_B: return LB;
    else return LR;
  endswitch;
end;

function max_seq(a: seq_t; b: seq_t): seq_t;
begin
  if a > b then return a; else return b; endif;
end;

function same(a: rec_t; b: rec_t): boolean;
begin
  return a.n = b.n & a.ffill = b.ffill & a.hole_e = b.hole_e & a.head = b.head & a.tail = b.tail &
         (a.head = NOBODY | (a.head_ffill = b.head_ffill & a.head_hole = b.head_hole)) &
         (a.tail = NOBODY | (a.tail_n = b.tail_n & a.tail_hole = b.tail_hole));
end;

function locked_range(o: owner_t; s: seq_t; e: seq_t): boolean;
var l: lane_t;
begin
  if o = NOBODY then return false; endif;
  l := owner_lane(o);
  return s < frame_e(l, lane[l].pos) & frame_s(l, lane[l].pos) < e;
end;

function frontier(x: rec_t): seq_t;
begin
  return max_seq(x.ffill, d);
end;

function classify(x: rec_t; l: lane_t; grant: boolean): act_t;
var s: seq_t;
var e: seq_t;
var f: seq_t;
begin
  s := frame_s(l, lane[l].pos);
  e := frame_e(l, lane[l].pos);
  f := frontier(x);
  if locked_range(x.head, s, e) | locked_range(x.tail, s, e) then return ACT_DEFER; endif;
  if l = LR then
    if s <= f & f < x.n & e > f & e <= x.n then
      if x.head != NOBODY | (x.tail != NOBODY & e > x.tail_n) then return ACT_DEFER; endif;
      return ACT_FILL;
    endif;
    return ACT_DROP;
  endif;
  if e <= f then return ACT_DROP; endif;
  if s <= f & f = x.n then
    if grant then
      if x.head != NOBODY | x.tail != NOBODY then return ACT_DEFER; endif;
      return ACT_CT;
    endif;
    if x.tail != NOBODY then return ACT_DEFER; endif;
    return ACT_APPEND;
  endif;
  if s <= f then
    if x.head != NOBODY | (x.tail != NOBODY & e > x.tail_n) then return ACT_DEFER; endif;
    return ACT_FILL;
  endif;
  if s >= x.n | e > x.n then
    if x.tail != NOBODY then return ACT_DEFER; endif;
    return ACT_APPEND;
  endif;
  return ACT_DROP;
end;

-- the state after a decision
function decided(x: rec_t; l: lane_t; a: act_t): rec_t;
var y: rec_t;
var s: seq_t;
var e: seq_t;
begin
  y := x;
  s := frame_s(l, lane[l].pos);
  e := frame_e(l, lane[l].pos);
  switch a
    case ACT_CT:
      y.head := owner(l);
      y.tail := owner(l);
      y.head_ffill := x.ffill;
      y.head_hole := x.hole_e;
      y.tail_n := x.n;
      y.tail_hole := x.hole_e;
      y.n := e;
      y.ffill := e;
    case ACT_APPEND:
      y.tail := owner(l);
      y.tail_n := x.n;
      y.tail_hole := x.hole_e;
      if s > x.n & x.hole_e = 0 then y.hole_e := s; endif;
      y.n := e;
    case ACT_FILL:
      y.head := owner(l);
      y.head_ffill := x.ffill;
      y.head_hole := x.hole_e;
      y.ffill := max_seq(x.ffill, e);
      if x.hole_e != 0 & y.ffill >= x.hole_e then
        y.hole_e := 0;
        if x.tail != NOBODY then y.ffill := max_seq(y.ffill, x.tail_n); else y.ffill := max_seq(y.ffill, x.n); endif;
      endif;
    else
  endswitch;
  return y;
end;

-- the state after a frame's END
function ended(x: rec_t; l: lane_t; a: act_t; good: boolean): rec_t;
var y: rec_t;
begin
  y := x;
  -- an entry read before the decision's write shows no lock to release
  if (a = ACT_CT | a = ACT_FILL) & x.head != owner(l) then return y; endif;
  if a = ACT_APPEND & x.tail != owner(l) then return y; endif;
  switch a
    case ACT_CT:
      if !good then
        y.n := x.tail_n;
        y.ffill := x.head_ffill;
        y.hole_e := x.tail_hole;
      endif;
      y.head := NOBODY;
      y.tail := NOBODY;
    case ACT_APPEND:
      if !good then
        y.n := x.tail_n;
        if x.hole_e != 0 & x.tail_hole = 0 then y.hole_e := 0; endif;
      elsif x.hole_e = 0 & x.ffill >= x.tail_n then
        y.ffill := max_seq(x.ffill, x.n);
      endif;
      y.tail := NOBODY;
    case ACT_FILL:
      if !good then
        y.ffill := x.head_ffill;
        y.hole_e := x.head_hole;
      endif;
      y.head := NOBODY;
    else
  endswitch;
  if y.head = NOBODY then undefine y.head_ffill; undefine y.head_hole; endif;
  if y.tail = NOBODY then undefine y.tail_n; undefine y.tail_hole; endif;
  return y;
end;

-- newest value the bypass can see, else the value read from the table
function forwarded(snap: rec_t): rec_t;
var v: rec_t;
begin
  v := snap;
  for i: hidx_t do
    if i < nh then
      if hist[i].age <= BYPASS then v := hist[i].v; endif;
    endif;
  endfor;
  return v;
end;

function newest(): rec_t;
begin
  if nh > 0 then return hist[nh-1].v; else return table; endif;
end;

procedure push(v: rec_t);
begin
  assert nh < NH "update history overflow";
  hist[nh].v := v;
  hist[nh].age := 0;
  nh := nh + 1;
end;

procedure accept(first: seq_t; e: seq_t; set: boolean);
begin
  for i: seq_t do
    if i >= first & i < e then
      if set then
        assert !accepted[i] "sequence accepted twice";
      endif;
      accepted[i] := set;
    endif;
  endfor;
end;

procedure decide_lane(l: lane_t; grant: boolean);
var v: rec_t;
var a: act_t;
var g: act_t;
begin
  v := forwarded(lane[l].snap);
  assert same(v, gold) "decision saw a stale feed entry";
  a := classify(v, l, grant);
  g := classify(gold, l, grant);
  if a = ACT_CT | a = ACT_FILL then
    assert gold.head = NOBODY "head lock taken twice";
  endif;
  if a = ACT_CT | a = ACT_APPEND then
    assert gold.tail = NOBODY "tail lock taken twice";
  endif;
  gold := decided(gold, l, g);
  if a = ACT_DEFER then
    lane[l].st := IDLE;
    undefine lane[l].snap;
  elsif a = ACT_DROP then
    lane[l].st := IDLE;
    lane[l].pos := lane[l].pos + 1;
    undefine lane[l].snap;
  else
    lane[l].act := a;
    lane[l].first := max_seq(frame_s(l, lane[l].pos), frontier(v));
    if a = ACT_APPEND & frame_s(l, lane[l].pos) < v.n then lane[l].first := v.n; endif;
    accept(lane[l].first, frame_e(l, lane[l].pos), true);
    push(decided(v, l, a));
    lane[l].st := WAIT;
    undefine lane[l].snap;
  endif;
end;

procedure end_lane(l: lane_t; good: boolean);
var v: rec_t;
begin
  if !good then accept(lane[l].first, frame_e(l, lane[l].pos), false); endif;
  if lane[l].act = ACT_CT & good then d := max_seq(d, frame_e(l, lane[l].pos)); endif;
  if END_BYPASS then
    push(ended(newest(), l, lane[l].act, good));
  else
    table := ended(table, l, lane[l].act, good);
  endif;
  gold := ended(gold, l, lane[l].act, good);
  lane[l].st := IDLE;
  lane[l].pos := lane[l].pos + 1;
  undefine lane[l].act;
  undefine lane[l].first;
end;

startstate
begin
  undefine table;
  table.n := 1;
  table.ffill := 1;
  table.hole_e := 0;
  table.head := NOBODY;
  table.tail := NOBODY;
  gold := table;
  undefine hist;
  nh := 0;
  d := 1;
  for l: lane_t do
    undefine lane[l];
    lane[l].pos := 0;
    lane[l].st := IDLE;
  endfor;
  for i: seq_t do
    accepted[i] := false;
  endfor;
end;

-- one clock cycle: decisions in lane order, ENDs, reads, then table writes
ruleset ea: 0..2; eb: 0..2; er: 0..1; xa: 0..2; xb: 0..2; xr: 0..2; grant: boolean; dx: boolean do
  rule "cycle"
    (ea = 0 | (lane[LA].st = IDLE & lane[LA].pos < plan_len(LA))) &
    (eb = 0 | (lane[LB].st = IDLE & lane[LB].pos < plan_len(LB))) &
    (er = 0 | (lane[LR].st = IDLE & lane[LR].pos < plan_len(LR) & gold.hole_e != 0)) &
    (xa = 0 | lane[LA].st != IDLE) &
    (xb = 0 | lane[LB].st != IDLE) &
    (xr = 0 | lane[LR].st != IDLE)
  ==>
  var k: hcnt_t;
  begin
    -- decision stage, line A first
    for l: lane_t do
      if lane[l].st = READ then decide_lane(l, grant); endif;
    endfor;

    -- frame ends, possibly in the cycle of the decision
    if xa != 0 & lane[LA].st = WAIT then end_lane(LA, xa = 1); endif;
    if xb != 0 & lane[LB].st = WAIT then end_lane(LB, xb = 1); endif;
    if xr != 0 & lane[LR].st = WAIT then end_lane(LR, xr = 1); endif;

    -- the drain point moves up to the committed F_fill
    if dx then
      if gold.head = NOBODY then d := max_seq(d, gold.ffill); else d := max_seq(d, gold.head_ffill); endif;
    endif;

    -- early feed reads the table, or the line loses its next frame
    if ea = 1 then lane[LA].snap := table; lane[LA].st := READ; endif;
    if ea = 2 then lane[LA].pos := lane[LA].pos + 1; endif;
    if eb = 1 then lane[LB].snap := table; lane[LB].st := READ; endif;
    if eb = 2 then lane[LB].pos := lane[LB].pos + 1; endif;
    if er = 1 then lane[LR].snap := table; lane[LR].st := READ; endif;

    -- table writes, oldest first
    for i: hidx_t do
      if i < nh then
        hist[i].age := hist[i].age + 1;
        if hist[i].age = WL then table := hist[i].v; endif;
      endif;
    endfor;
    k := 0;
    for i: hidx_t do
      if i < nh then
        if hist[i].age <= WL then
          hist[k] := hist[i];
          k := k + 1;
        endif;
      endif;
    endfor;
    for i: hidx_t do
      if i >= k then undefine hist[i]; endif;
    endfor;
    nh := k;
  endrule;
endruleset;

rule "quiescent"
  lane[LA].pos = PL & lane[LB].pos = PL & lane[LR].st = IDLE & nh = 0
==>
begin
  assert table.head = NOBODY & table.tail = NOBODY "lock left at the end";
end;

invariant "table matches the atomic order once writes land"
  nh > 0 | same(table, gold);

invariant "locks held only by frames in flight"
  (gold.head = NOBODY | lane[owner_lane(gold.head)].st = WAIT) &
  (gold.tail = NOBODY | lane[owner_lane(gold.tail)].st = WAIT);
