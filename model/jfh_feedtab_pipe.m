-- the feed table of one feed and its read, compare, classify and write stages, cycle by cycle,
-- with the holds of jfh_arb_lane and no forwarding

const
  PLAN: 1;          -- 1: three frames per line, 2: drain hole report, 3: loss with nothing buffered
  MAXS: 5;
  PL: 3;            -- frames per line at most
  DXN: 1;           -- 2 with the second and third plans, for the hole report or the loss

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
    hole_e: seq_t;     -- end of the kept hole, 0 when none
    ovf: boolean;      -- a hole is open past the hole FIFO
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
    dread: seq_t;      -- D at the read
    empty: boolean;    -- at the read, nothing of the feed was buffered
    unsent: boolean;   -- at the read, a GAP record of a declared loss was on its way
    grant: boolean;
    act: act_t;
    first: seq_t;
    ended: boolean;    -- the frame ended before its write
    good: boolean;
  end;

var
  table: rec_t;
  dirty: boolean;      -- the entry was written in the previous cycle
  line: array [line_t] of line_state_t;
  d: seq_t;
  accepted: array [seq_t] of boolean;
  buffered: array [seq_t] of boolean;   -- on a list of the gap buffer, not yet handed over

  -- the drain's hole report, on its way to jfh_arb
  report: boolean;
  report_r: range_t;

  -- a declared loss whose GAP record has not been handed to the output unit
  loss: boolean;
  loss_r: range_t;

-- plan 1: A and B carry [1,2), [2,3) and [3,4), the recovery line a response for [1,2)
-- plan 2: [1,3) is a hole past the FIFO with [3,4) buffered; A and the recovery line carry
--         [1,2) and [2,3)
-- plan 3: [1,2) is the kept hole of a refused frame with nothing buffered; A and B carry
--         [2,3), the recovery line a response for [1,2)
function plan_len(l: line_t): 0..PL;
begin
  switch PLAN
    case 1: if l = LR then return 1; else return 3; endif;
    case 2: if l = LB then return 0; else return 2; endif;
    else return 1;
  endswitch;
end;

function frame_s(l: line_t; i: 0..PL-1): seq_t;
begin
  switch PLAN
    case 1: if l = LR then return 1; else return i + 1; endif;
    case 2: return i + 1;
    else if l = LR then return 1; else return i + 2; endif;
  endswitch;
end;

function frame_e(l: line_t; i: 0..PL-1): seq_t;
begin
  return frame_s(l, i) + 1;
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
  return a.n = b.n & a.ffill = b.ffill & a.hole_e = b.hole_e & a.ovf = b.ovf & a.head = b.head &
         a.tail = b.tail &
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

-- the decision table with its lock rules, on one view of the entry and the line's flags
function classify(x: rec_t; l: line_t; grant: boolean): act_t;
var s: seq_t;
var e: seq_t;
var f: seq_t;
begin
  s := frame_s(l, line[l].pos);
  e := frame_e(l, line[l].pos);
  f := max_seq(x.ffill, line[l].dread);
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
    -- the GAP record of a loss goes ahead of an in-order frame when nothing is buffered
    if line[l].unsent & line[l].empty then return ACT_DEFER; endif;
    if grant & line[l].empty then return ACT_CT; else return ACT_APPEND; endif;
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

-- F_fill when the last kept hole closes: N, or the N the tail lock saved, unless a hole is
-- open past the FIFO, in which case F follows D
function past_hole(x: rec_t; fill: seq_t): seq_t;
begin
  if x.ovf then return fill; endif;
  if x.tail != NOBODY then return max_seq(fill, x.tail_n); else return max_seq(fill, x.n); endif;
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
      if s > x.n & x.hole_e = 0 & !x.ovf then y.hole_e := s; endif;
      if s > x.n & (x.hole_e != 0 | x.ovf) then y.ovf := true; endif;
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
        y.ffill := past_hole(x, y.ffill);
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
      if s > v.n & x.hole_e = 0 & !x.ovf then y.hole_e := s; endif;
      if s > v.n & (x.hole_e != 0 | x.ovf) then y.ovf := true; endif;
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
        fill := past_hole(x, fill);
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
      elsif x.hole_e = 0 & !x.ovf & x.ffill >= x.tail_n then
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

-- with a hole past the FIFO, F follows D, so a fill can accept a range that is already
-- buffered or that the drain handed over after the fill's read, and the drain skips the
-- covered copy
procedure accept(first: seq_t; e: seq_t; set: boolean);
begin
  for i: seq_t do
    if i >= first & i < e then
      if set then
        assert !accepted[i] | table.ovf | i < d "sequence accepted twice";
      endif;
      accepted[i] := set;
    endif;
  endfor;
end;

-- nothing of the feed is buffered or on its way into the buffer
function nothing_buffered(): boolean;
begin
  for i: seq_t do
    if buffered[i] then return false; endif;
  endfor;
  for l: line_t do
    if line[l].st = WAIT & (line[l].act = ACT_APPEND | line[l].act = ACT_FILL) then return false; endif;
  endfor;
  return true;
end;

-- the lowest buffered sequence after D, MAXS when none
function next_buffered(): seq_t;
begin
  for i: seq_t do
    if i > d & buffered[i] then return i; endif;
  endfor;
  return MAXS;
end;

function in_flight(): boolean;
begin
  for l: line_t do
    if line[l].st = S1 | line[l].st = S2 then return true; endif;
  endfor;
  return false;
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
var e: seq_t;
begin
  e := frame_e(l, line[l].pos);
  if !good then accept(line[l].first, e, false); endif;
  if line[l].act = ACT_CT & good then
    d := max_seq(d, e);
  elsif good then
    for i: seq_t do
      if i >= line[l].first & i < e & i >= d then buffered[i] := true; endif;
    endfor;
  endif;
  table := ended(table, l, line[l].act, good);
  line[l].st := IDLE;
  line[l].pos := line[l].pos + 1;
  undefine line[l].act;
  undefine line[l].first;
  undefine line[l].snap;
  undefine line[l].dread;
  undefine line[l].empty;
  undefine line[l].unsent;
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

procedure to_idle(l: line_t);
begin
  line[l].st := IDLE;
  line[l].pos := line[l].pos + 1;
  undefine line[l].act;
  undefine line[l].grant;
  undefine line[l].snap;
  undefine line[l].dread;
  undefine line[l].empty;
  undefine line[l].unsent;
  line[l].ended := false;
  undefine line[l].good;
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
    to_idle(l);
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
    to_idle(l);
    return;
  endif;
  y := written(table, line[l].snap, l, a);
  assert same(y, decided(table, l, a)) "write differs from the atomic decision";
  line[l].first := max_seq(frame_s(l, line[l].pos), max_seq(line[l].snap.ffill, line[l].dread));
  if a = ACT_APPEND & frame_s(l, line[l].pos) < line[l].snap.n then line[l].first := line[l].snap.n; endif;
  if a = ACT_CT then
    cover "cut-through after a GAP record handed over" PLAN = 3 & !loss & d > 1;
    assert d = line[l].first "cut-through frame overtakes a record of its feed";
  endif;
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
  table.ovf := false;
  table.head := NOBODY;
  table.tail := NOBODY;
  for i: seq_t do
    accepted[i] := false;
    buffered[i] := false;
  endfor;
  switch PLAN
    case 1:
      table.n := 1;
      table.ffill := 1;
      table.hole_e := 0;
      d := 1;
    case 2:
      table.n := 4;
      table.ffill := 1;
      table.hole_e := 0;
      table.ovf := true;
      accepted[3] := true;
      buffered[3] := true;
      d := 1;
    else
      table.n := 2;
      table.ffill := 1;
      table.hole_e := 2;
      d := 1;
  endswitch;
  dirty := false;
  for l: line_t do
    undefine line[l];
    line[l].pos := 0;
    line[l].st := IDLE;
    line[l].fresh := false;
    line[l].ended := false;
  endfor;
  report := false;
  undefine report_r;
  loss := false;
  undefine loss_r;
end;

-- one clock cycle: ENDs, writes, classification, firing, the table's own writes, the drain,
-- then the reads of the next cycle
-- dx: 1 the drain hands over a record, 2 the drain forms a hole report (second plan) or
-- jfh_recover declares the head gap lost (third plan)
ruleset ea: 0..2; eb: 0..2; er: 0..1; xa: 0..2; xb: 0..2; xr: 0..2; grant: boolean; dx: 0..DXN;
        pick: line_t do
  rule "cycle"
    (ea = 0 | (line[LA].st = IDLE & line[LA].pos < plan_len(LA))) &
    (eb = 0 | (line[LB].st = IDLE & line[LB].pos < plan_len(LB))) &
    (er = 0 | (line[LR].st = IDLE & line[LR].pos < plan_len(LR) &
               (table.hole_e != 0 | table.ovf))) &
    (xa = 0 | ends(LA)) &
    (xb = 0 | ends(LB)) &
    (xr = 0 | ends(LR)) &
    (pick = LR | ready(pick)) &
    (dx != 2 | PLAN != 1)
  ==>
  var wrote: boolean;
  var held: boolean;
  var inflight: boolean;
  var busy: boolean;
  var dup: boolean;
  var before: rec_t;
  var f: seq_t;
  var nb: seq_t;
  var had_report: boolean;
  var dbefore: seq_t;
  begin
    before := table;
    dbefore := d;
    had_report := report;
    wrote := false;
    -- decisions between their read and their write at the start of the cycle, and for a loss
    -- declaration also a read stage that holds a frame
    inflight := in_flight();
    busy := inflight;
    for l: line_t do
      if ready(l) then busy := true; endif;
    endfor;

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
        cover "in-order frame waits for the GAP record" line[l].act = ACT_DEFER & line[l].unsent & line[l].empty;
      endif;
    endfor;

    -- the drain's hole report waits for the head lock, then holds new decisions back until
    -- every decision between its read and its write has passed, and is pushed from F or dropped
    if report then
      cover "hole report waits for the head lock" table.head != NOBODY;
      cover "hole report waits for a decision in flight" table.head = NOBODY & inflight;
      if table.head = NOBODY then held := true; endif;
      if table.head = NOBODY & !inflight & !wrote then
        f := frontier(table);
        if report_r.e > f then
          cover "hole report trimmed to F" report_r.s < f;
          assert table.hole_e = 0 "hole report with a kept hole";
          table.hole_e := report_r.e;
        else
          cover "hole report dropped" true;
        endif;
        report := false;
        undefine report_r;
        wrote := true;
        held := true;
      endif;
    endif;

    -- a loss declaration of the committed head gap, taken like a decision that writes
    if dx = 2 & PLAN = 3 & !wrote & !busy & !loss & table.head = NOBODY & table.hole_e != 0 &
       (table.tail = NOBODY | table.tail_hole != 0) then
      loss := true;
      loss_r.s := frontier(table);
      loss_r.e := table.hole_e;
      table.hole_e := 0;
      table.ffill := past_hole(table, max_seq(table.ffill, loss_r.e));
      wrote := true;
      held := true;
    endif;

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

    -- the drain hands over the next record, or reports the hole before the lowest buffered
    -- frame when the committed view shows no kept hole and the head lock free
    if dx = 1 then
      if loss & d = loss_r.s then
        cover "GAP record handed over" true;
        d := loss_r.e;
        loss := false;
        undefine loss_r;
      elsif buffered[d] then
        buffered[d] := false;
        d := d + 1;
      endif;
    endif;
    nb := next_buffered();
    if dx = 2 & PLAN = 2 & !had_report & !report & !loss & before.ovf & before.hole_e = 0 & before.head = NOBODY &
       !buffered[d] & nb < MAXS then
      report := true;
      report_r.s := d;
      report_r.e := nb;
    endif;
    if table.ovf & table.hole_e = 0 & nothing_buffered() then
      table.ovf := false;
    endif;
    for i: seq_t do
      if i < d then buffered[i] := false; endif;
    endfor;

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
        line[l].dread := dbefore;
        line[l].empty := nothing_buffered();
        line[l].unsent := loss;
        line[l].fresh := true;
      elsif line[l].st = IDLE then
        line[l].fresh := false;
        undefine line[l].snap;
        undefine line[l].dread;
      endif;
    endfor;
    dirty := wrote;
  endrule;
endruleset;

rule "quiescent"
  line[LA].pos = plan_len(LA) & line[LB].pos = plan_len(LB) & line[LR].st = IDLE
==>
begin
  assert table.head = NOBODY & table.tail = NOBODY "lock left at the end";
end;

invariant "locks held only by frames in flight"
  (table.head = NOBODY | line[owner_line(table.head)].st = WAIT) &
  (table.tail = NOBODY | line[owner_line(table.tail)].st = WAIT);

invariant "F within the feed and before the kept hole's end"
  frontier(table) <= table.n & (table.hole_e = 0 | frontier(table) < table.hole_e);

cover "both lines decided within two cycles" (line[LA].st = S1 | line[LA].st = S2) & (line[LB].st = S1 | line[LB].st = S2);
cover "recovery fill written" line[LR].st = WAIT & line[LR].act = ACT_FILL;
cover "fill of the tail frame's own hole deferred" line[LR].st = S2 & line[LR].act = ACT_DEFER & table.tail != NOBODY;
