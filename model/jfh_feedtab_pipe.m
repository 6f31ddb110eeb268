-- the feed table of one feed and its read, compare, classify and write stages, cycle by cycle,
-- with the holds of jfh_arb_lane and no forwarding

const
  MAXS: 5;
  PL: 3;            -- frames per live line

type
  seq_t: 0..MAXS;
  line_t: enum { LA, LB, LR };
  owner_t: enum { NOBODY, OWN_A, OWN_B, OWN_R };
  act_t: enum { ACT_DEFER, ACT_DROP, ACT_CT, ACT_APPEND, ACT_FILL };
  stage_t: enum { IDLE, CAND, S1, S2, WAIT };

  range_t: record
    s: seq_t;
    e: seq_t;
  end;

  -- one feed-table entry
  rec_t: record
    n: seq_t;
    ffill: seq_t;
    hole_e: seq_t;     -- end of the open hole, 0 when none
    head: owner_t;
    tail: owner_t;
    head_r: range_t;   -- ranges of the lock holders
    tail_r: range_t;
    head_ffill: seq_t; -- values the locks replaced
    head_hole: seq_t;
    tail_n: seq_t;
    tail_hole: seq_t;
  end;

  line_state_t: record
    pos: 0..PL;
    st: stage_t;
    fresh: boolean;    -- snap holds the entry read in the previous cycle
    snap: rec_t;
    grant: boolean;
    act: act_t;
    first: seq_t;
    ended: boolean;    -- the frame ended before its write
    good: boolean;
  end;

var
  table: rec_t;
  dirty: boolean;      -- a decision wrote the entry in the previous cycle
  line: array [line_t] of line_state_t;
  d: seq_t;
  accepted: array [seq_t] of boolean;

-- A and B carry [1,2), [2,3) and [3,4), the recovery line a response for [1,2)
function frame_s(l: line_t; i: 0..PL-1): seq_t;
begin
  if l = LR then return 1; endif;
  return i + 1;
end;

function frame_e(l: line_t; i: 0..PL-1): seq_t;
begin
  if l = LR then return 2; endif;
  return i + 2;
end;

function plan_len(l: line_t): 0..PL;
begin
  if l = LR then return 1; else return PL; endif;
end;

function owner(l: line_t): owner_t;
begin
  switch l
    case LA: return OWN_A;
    case LB: return OWN_B;
    else return OWN_R;
  endswitch;
end;

function owner_line(o: owner_t): line_t;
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
         (a.head = NOBODY | (a.head_ffill = b.head_ffill & a.head_hole = b.head_hole &
                             a.head_r.s = b.head_r.s & a.head_r.e = b.head_r.e)) &
         (a.tail = NOBODY | (a.tail_n = b.tail_n & a.tail_hole = b.tail_hole &
                             a.tail_r.s = b.tail_r.s & a.tail_r.e = b.tail_r.e));
end;

function locked_range(o: owner_t; r: range_t; s: seq_t; e: seq_t): boolean;
begin
  return o != NOBODY & s < r.e & r.s < e;
end;

function frontier(x: rec_t): seq_t;
begin
  return max_seq(x.ffill, d);
end;

-- the decision table with its lock rules, on one view of the entry
function classify(x: rec_t; l: line_t; grant: boolean): act_t;
var s: seq_t;
var e: seq_t;
var f: seq_t;
begin
  s := frame_s(l, line[l].pos);
  e := frame_e(l, line[l].pos);
  f := frontier(x);
  if locked_range(x.head, x.head_r, s, e) | locked_range(x.tail, x.tail_r, s, e) then
    return ACT_DEFER;
  endif;
  if l = LR then
    if s <= f & f < x.n & e > f & e <= x.n then
      if x.head != NOBODY | (x.tail != NOBODY & e > x.tail_n) then return ACT_DEFER; endif;
      return ACT_FILL;
    endif;
    return ACT_DROP;
  endif;
  if e <= f then return ACT_DROP; endif;
  if s <= f & f = x.n then
    if x.head != NOBODY | x.tail != NOBODY then return ACT_DEFER; endif;
    if grant then return ACT_CT; else return ACT_APPEND; endif;
  endif;
  if s <= f then
    if x.head != NOBODY | (x.tail != NOBODY & e > x.tail_n) then return ACT_DEFER; endif;
    return ACT_FILL;
  endif;
  if s >= x.n | e > x.n then
    if x.tail != NOBODY then return ACT_DEFER; endif;
    return ACT_APPEND;
  endif;
  -- inside the hole that the tail frame opened
  if x.tail != NOBODY & e > x.tail_n then return ACT_DEFER; endif;
  return ACT_DROP;
end;

function writes(a: act_t): boolean;
begin
  return a = ACT_CT | a = ACT_APPEND | a = ACT_FILL;
end;

-- the atomic decision on the entry as it stands
function decided(x: rec_t; l: line_t; a: act_t): rec_t;
var y: rec_t;
var s: seq_t;
var e: seq_t;
begin
  y := x;
  s := frame_s(l, line[l].pos);
  e := frame_e(l, line[l].pos);
  switch a
    case ACT_CT:
      y.head := owner(l);
      y.tail := owner(l);
      y.head_r.s := s;
      y.head_r.e := e;
      y.tail_r := y.head_r;
      y.head_ffill := x.ffill;
      y.head_hole := x.hole_e;
      y.tail_n := x.n;
      y.tail_hole := x.hole_e;
      y.n := e;
      y.ffill := e;
    case ACT_APPEND:
      y.tail := owner(l);
      y.tail_r.s := s;
      y.tail_r.e := e;
      y.tail_n := x.n;
      y.tail_hole := x.hole_e;
      if s > x.n & x.hole_e = 0 then y.hole_e := s; endif;
      y.n := e;
    case ACT_FILL:
      y.head := owner(l);
      y.head_r.s := s;
      y.head_r.e := e;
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

-- the write stage: fields come from the compare of the snapshot, the saved values and the
-- hole FIFO pointers from the entry as it stands, as in jfh_arb_feed
function written(x: rec_t; v: rec_t; l: line_t; a: act_t): rec_t;
var y: rec_t;
var s: seq_t;
var e: seq_t;
var fill: seq_t;
begin
  y := x;
  s := frame_s(l, line[l].pos);
  e := frame_e(l, line[l].pos);
  switch a
    case ACT_CT:
      y.head := owner(l);
      y.tail := owner(l);
      y.head_r.s := s;
      y.head_r.e := e;
      y.tail_r := y.head_r;
      y.head_ffill := x.ffill;
      y.head_hole := x.hole_e;
      y.tail_n := x.n;
      y.tail_hole := x.hole_e;
      y.n := e;
      y.ffill := e;
    case ACT_APPEND:
      y.tail := owner(l);
      y.tail_r.s := s;
      y.tail_r.e := e;
      y.tail_n := x.n;
      y.tail_hole := x.hole_e;
      if s > v.n & x.hole_e = 0 then y.hole_e := s; endif;
      y.n := e;
    case ACT_FILL:
      y.head := owner(l);
      y.head_r.s := s;
      y.head_r.e := e;
      y.head_ffill := x.ffill;
      y.head_hole := x.hole_e;
      fill := max_seq(v.ffill, e);
      if v.hole_e != 0 & fill >= v.hole_e then
        y.hole_e := 0;
        if x.tail != NOBODY then fill := max_seq(fill, x.tail_n); else fill := max_seq(fill, x.n); endif;
      endif;
      y.ffill := fill;
    else
  endswitch;
  return y;
end;

-- the state after a frame's END
function ended(x: rec_t; l: line_t; a: act_t; good: boolean): rec_t;
var y: rec_t;
begin
  y := x;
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
  if y.head = NOBODY then undefine y.head_ffill; undefine y.head_hole; undefine y.head_r; endif;
  if y.tail = NOBODY then undefine y.tail_n; undefine y.tail_hole; undefine y.tail_r; endif;
  return y;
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


function ends(l: line_t): boolean;
begin
  return line[l].st = WAIT | ((line[l].st = S1 | line[l].st = S2) & !line[l].ended);
end;

function ready(l: line_t): boolean;
begin
  return line[l].st = CAND & line[l].fresh & !dirty;
end;

procedure end_line(l: line_t; good: boolean);
begin
  if !good then accept(line[l].first, frame_e(l, line[l].pos), false); endif;
  if line[l].act = ACT_CT & good then d := max_seq(d, frame_e(l, line[l].pos)); endif;
  table := ended(table, l, line[l].act, good);
  line[l].st := IDLE;
  line[l].pos := line[l].pos + 1;
  undefine line[l].act;
  undefine line[l].first;
  undefine line[l].snap;
end;

procedure finish(l: line_t; good: boolean);
begin
  if line[l].st = WAIT then
    end_line(l, good);
  else
    line[l].ended := true;
    line[l].good := good;
  endif;
end;

-- the write stage resolves a decision against the entry as it stands after this cycle's ENDs
procedure resolve(l: line_t);
var g: act_t;
var y: rec_t;
var a: act_t;
begin
  a := line[l].act;
  -- a frame that ended bad before its write changes nothing
  if line[l].ended & !line[l].good then
    cover "frame ended bad before its write" true;
    line[l].st := IDLE;
    line[l].pos := line[l].pos + 1;
    undefine line[l].act;
    undefine line[l].grant;
    line[l].ended := false;
    undefine line[l].good;
    return;
  endif;
  if a = ACT_DEFER then
    line[l].st := CAND;
    line[l].fresh := false;
    undefine line[l].act;
    undefine line[l].grant;
    return;
  endif;
  g := classify(table, l, line[l].grant);
  assert g = a "decision differs from the one on the current entry";
  if a = ACT_DROP then
    cover "duplicate resolved" true;
    line[l].st := IDLE;
    line[l].pos := line[l].pos + 1;
    undefine line[l].act;
    undefine line[l].grant;
    return;
  endif;
  y := written(table, line[l].snap, l, a);
  assert same(y, decided(table, l, a)) "write differs from the atomic decision";
  line[l].first := max_seq(frame_s(l, line[l].pos), frontier(line[l].snap));
  if a = ACT_APPEND & frame_s(l, line[l].pos) < line[l].snap.n then line[l].first := line[l].snap.n; endif;
  accept(line[l].first, frame_e(l, line[l].pos), true);
  table := y;
  line[l].st := WAIT;
  undefine line[l].grant;

  -- a frame that ended before its write takes no lock
  if line[l].ended then
    cover "frame ended good before its write" true;
    line[l].ended := false;
    undefine line[l].good;
    end_line(l, true);
  endif;
end;

startstate
begin
  undefine table;
  table.n := 1;
  table.ffill := 1;
  table.hole_e := 0;
  table.head := NOBODY;
  table.tail := NOBODY;
  dirty := false;
  d := 1;
  for l: line_t do
    undefine line[l];
    line[l].pos := 0;
    line[l].st := IDLE;
    line[l].fresh := false;
    line[l].ended := false;
  endfor;
  for i: seq_t do
    accepted[i] := false;
  endfor;
end;

-- one clock cycle: ENDs, writes, classification, firing, then the reads of the next cycle
ruleset ea: 0..2; eb: 0..2; er: 0..1; xa: 0..2; xb: 0..2; xr: 0..2; grant: boolean; dx: boolean;
        pick: line_t do
  rule "cycle"
    (ea = 0 | (line[LA].st = IDLE & line[LA].pos < plan_len(LA))) &
    (eb = 0 | (line[LB].st = IDLE & line[LB].pos < plan_len(LB))) &
    (er = 0 | (line[LR].st = IDLE & line[LR].pos < plan_len(LR) & table.hole_e != 0)) &
    (xa = 0 | ends(LA)) &
    (xb = 0 | ends(LB)) &
    (xr = 0 | ends(LR)) &
    (pick = LR | ready(pick))
  ==>
  var wrote: boolean;
  var held: boolean;
  var dup: boolean;
  var before: rec_t;
  begin
    before := table;
    wrote := false;

    -- lock holders end first, as in the next-state logic of the entry; a frame still in the
    -- stages ends with its write
    if xa != 0 then finish(LA, xa = 1); endif;
    if xb != 0 then finish(LB, xb = 1); endif;
    if xr != 0 then finish(LR, xr = 1); endif;

    -- write stage, at most one writer per feed; a writing decision here or at the classify
    -- stage holds every later decision of the feed back
    held := false;
    dup := false;
    for l: line_t do
      if line[l].st = S2 then
        if writes(line[l].act) then
          assert !wrote "two writes to the entry in one cycle";
          wrote := true;
          held := true;
        endif;
        if line[l].act = ACT_DROP then dup := true; endif;
        resolve(l);
      endif;
    endfor;

    -- classify stage on the compare of the snapshot
    for l: line_t do
      if line[l].st = S1 then
        line[l].grant := grant;
        line[l].act := classify(line[l].snap, l, grant);
        line[l].st := S2;
        if writes(line[l].act) then held := true; endif;
        if line[l].act = ACT_DROP then dup := true; endif;
      endif;
    endfor;

    -- one line fires, and the pick stands for the arrival order, so the recovery lane may go
    -- ahead of a pair line that is ready in the same cycle
    if !held then
      if pick != LR & ready(pick) then
        cover "decision fires behind a duplicate" dup;
        line[pick].st := S1;
      endif;
      if pick = LR & ready(LR) then
        cover "recovery lane ahead of a ready pair line" ready(LA) | ready(LB);
        line[LR].st := S1;
      endif;
    endif;

    -- the drain point moves up to the committed F_fill
    if dx then
      if table.head = NOBODY then d := max_seq(d, table.ffill); else d := max_seq(d, table.head_ffill); endif;
    endif;

    -- new frames, or a line loses its next one
    if ea = 1 then line[LA].st := CAND; endif;
    if ea = 2 then line[LA].pos := line[LA].pos + 1; endif;
    if eb = 1 then line[LB].st := CAND; endif;
    if eb = 2 then line[LB].pos := line[LB].pos + 1; endif;
    if er = 1 then line[LR].st := CAND; endif;

    -- every waiting line reads the entry as it stood in this cycle, before its updates
    for l: line_t do
      if line[l].st = CAND then
        line[l].snap := before;
        line[l].fresh := true;
      elsif line[l].st = IDLE then
        line[l].fresh := false;
        undefine line[l].snap;
      endif;
    endfor;
    dirty := wrote;
  endrule;
endruleset;

rule "quiescent"
  line[LA].pos = PL & line[LB].pos = PL & line[LR].st = IDLE
==>
begin
  assert table.head = NOBODY & table.tail = NOBODY "lock left at the end";
end;

invariant "locks held only by frames in flight"
  (table.head = NOBODY | line[owner_line(table.head)].st = WAIT) &
  (table.tail = NOBODY | line[owner_line(table.tail)].st = WAIT);

cover "both lines decided within two cycles"
  (line[LA].st = S1 | line[LA].st = S2) & (line[LB].st = S1 | line[LB].st = S2);
cover "recovery fill written" line[LR].st = WAIT & line[LR].act = ACT_FILL;
cover "fill of the tail frame's own hole deferred"
  line[LR].st = S2 & line[LR].act = ACT_DEFER & table.tail != NOBODY;
