-- one feed, lines A and B, the recovery line, and the drain of the gap buffer

const
  PLAN: 1;        -- 1: heartbeat and session change, 2: five single frames, 3: three sessions,
                  -- 4: lines framed differently
  PLEN: 5;        -- frames the publisher sends
  MAXS: 6;        -- sequence numbers 1 .. MAXS-1 are used
  QD: 1;          -- frames a line holds before decision
  LD: 3;          -- entries per gap-buffer list
  HD: 2;         -- hole FIFO depth, 1 with the second plan to reach its overflow
  RMAX: 2;        -- responses the retransmit server sends
  QMAX: 1;        -- frames the buffer quota may refuse, besides those refused on full lists
  DISABLE: 0;     -- 1: the feed may be disabled while traffic runs

type
  seq_t: 0..MAXS;
  cnt_t: 0..3;
  ses_t: 1..3;
  epoch_t: 0..1;
  line_t: enum { LA, LB, LR };
  -- ACT_HFILL: live head fill that ends past N; ACT_LOSE: refused frame that opens a hole
  -- (or starts the feed); ACT_SESR: refused session change
  act_t: enum { ACT_DROP, ACT_CT, ACT_APPEND, ACT_FILL, ACT_MARKER, ACT_SES, ACT_HFILL, ACT_LOSE,
                ACT_SESR };
  qidx_t: 0..QD-1;
  qcnt_t: 0..QD;
  lidx_t: 0..LD-1;
  lcnt_t: 0..LD;
  hidx_t: 0..HD-1;
  hcnt_t: 0..HD;

  frame_t: record
    s: seq_t;
    c: cnt_t;
    ses: ses_t;
    ended: boolean;
    good: boolean;
    decided: boolean;
    act: act_t;
    first: seq_t;
  end;

  line_state_t: record
    q: array [qidx_t] of frame_t;
    n: qcnt_t;
    open: boolean;
    pos: 0..PLEN;
    sent: 0..RMAX;
  end;

  range_t: record
    s: seq_t;
    e: seq_t;
  end;

  -- lose: opened by a refused frame, declared lost at once when it is the head gap
  hole_t: record
    s: seq_t;
    e: seq_t;
    lose: boolean;
  end;

  entry_t: record
    s: seq_t;
    e: seq_t;
    marker: boolean;
    ep: epoch_t;
    ses: ses_t;
  end;

  list_t: record
    x: array [lidx_t] of entry_t;
    n: lcnt_t;
  end;

  holes_t: record
    h: array [hidx_t] of hole_t;
    n: hcnt_t;
  end;

  -- fields a decision replaced, restored at END bad
  saved_t: record
    started: boolean;
    ses: ses_t;
    epoch: epoch_t;
    n: seq_t;
    ffill: seq_t;
    gap_hi: seq_t;
    holes: holes_t;
    ovf: boolean;
  end;

  lock_t: record
    held: boolean;
    line: line_t;
    r: range_t;
    saved: saved_t;
    pushed: boolean;
    ovf_set: boolean;
    popped: hcnt_t;
  end;

var
  line: array [line_t] of line_state_t;

  -- feed state in jfh_arb
  started: boolean;
  ses: ses_t;
  epoch: epoch_t;
  n: seq_t;
  ffill: seq_t;
  gap_hi: seq_t;
  holes: holes_t;
  ovf: boolean;
  head: lock_t;
  tail: lock_t;
  backlog: 0..7;
  ct_busy: boolean;

  -- drain state in jfh_gapbuf
  d: seq_t;
  d_epoch: epoch_t;
  fill_list: list_t;
  buf_list: list_t;
  loss_pending: boolean;
  loss: range_t;
  loss_ses: ses_t;
  closing: boolean;
  close_end: seq_t;
  close_ses: ses_t;

  -- loss declaration of jfh_recover, tagged with the epoch and F it saw; decl_ref when a
  -- refusal made it
  decl: boolean;
  decl_epoch: epoch_t;
  decl_first: seq_t;
  decl_ref: boolean;
  refusals: 0..QMAX;

  -- disable, its close and the N it drains to
  disabled: boolean;
  dis_close: boolean;
  dis_end: seq_t;

  -- what the consumer has committed
  out_next: seq_t;
  out_ses: ses_t;
  out_started: boolean;

-- publisher frames: [1,2) [2,4) heartbeat 4, [4,5), then session 2 restarts at 1,
-- or [1,2) [2,3) [3,4) [4,5) [5,6),
-- or [1,2) of session 1, [1,2) [2,3) of session 2, [1,2) of session 3,
-- or [1,2) [3,4) and a heartbeat carrying 5 on A, and [1,2) [2,5) on B
function plan_len(l: line_t): 0..PLEN;
begin
  if PLAN = 4 then
    if l = LA then return 3; else return 2; endif;
  endif;
  return PLEN;
end;

function plan_s(l: line_t; i: 0..PLEN-1): seq_t;
begin
  if PLAN = 4 then
    if i = 0 then return 1; elsif l = LB then return 2; elsif i = 1 then return 3; else return 5; endif;
  endif;
  if PLAN = 2 then return i + 1; endif;
  if PLAN = 3 then
    if i = 2 then return 2; else return 1; endif;
  endif;
  switch i
    case 0: return 1;
    case 1: return 2;
    case 2: return 4;
    case 3: return 4;
    else return 1;
  endswitch;
end;

function plan_c(l: line_t; i: 0..PLEN-1): cnt_t;
begin
  if PLAN = 4 & i = 1 & l = LB then return 3; endif;
  if PLAN = 4 & i = 2 then return 0; endif;
  if PLAN >= 2 then return 1; endif;
  switch i
    case 0: return 1;
    case 1: return 2;
    case 2: return 0;
    case 3: return 1;
    else return 1;
  endswitch;
end;

function plan_end(): seq_t;
begin
  switch PLAN
    case 2: return 6;
    case 3: return 2;
    else return 5;
  endswitch;
end;

function plan_ses(i: 0..PLEN-1): ses_t;
begin
  if PLAN = 3 then return (i + 3) / 2; endif;
  if PLAN = 1 & i = PLEN-1 then return 2; else return 1; endif;
end;

function max_seq(a: seq_t; b: seq_t): seq_t;
begin
  if a > b then return a; else return b; endif;
end;

-- F = max(F_fill, D) when D is of the current epoch
function frontier(): seq_t;
begin
  if d_epoch = epoch then return max_seq(ffill, d); else return ffill; endif;
end;

-- holes jfh_recover can see, without the one an in-flight tail frame opened
function committed_holes(): hcnt_t;
begin
  if tail.held & tail.pushed & holes.n > 0 then return holes.n - 1; else return holes.n; endif;
end;

function overlaps(s: seq_t; e: seq_t; l: lock_t): boolean;
begin
  return l.held & s < l.r.e & l.r.s < e;
end;

function snapshot(): saved_t;
var x: saved_t;
begin
  x.started := started;
  x.ses := ses;
  x.epoch := epoch;
  x.n := n;
  x.ffill := ffill;
  x.gap_hi := gap_hi;
  x.holes := holes;
  x.ovf := ovf;
  return x;
end;

procedure restore(x: saved_t);
begin
  started := x.started;
  ses := x.ses;
  epoch := x.epoch;
  n := x.n;
  ffill := x.ffill;
  gap_hi := x.gap_hi;
  holes := x.holes;
  ovf := x.ovf;
end;

procedure release(var l: lock_t);
begin
  l.held := false;
  undefine l.line;
  undefine l.r;
  undefine l.saved;
  undefine l.pushed;
  undefine l.ovf_set;
  undefine l.popped;
end;

procedure take(var l: lock_t; who: line_t; s: seq_t; e: seq_t);
begin
  assert !l.held "lock taken twice";
  l.held := true;
  l.line := who;
  l.r.s := s;
  l.r.e := e;
  l.saved := snapshot();
  l.pushed := false;
  l.ovf_set := false;
  l.popped := 0;
end;

procedure push_hole(s: seq_t; e: seq_t);
begin
  if tail.held then
    tail.pushed := holes.n < HD;
    tail.ovf_set := holes.n = HD & !ovf;
  endif;
  if holes.n < HD then
    holes.h[holes.n].s := s;
    holes.h[holes.n].e := e;
    holes.h[holes.n].lose := false;
    holes.n := holes.n + 1;
  else
    ovf := true;
  endif;
end;

procedure pop_hole();
begin
  assert holes.n > 0 "pop of an empty hole FIFO";
  for i: hidx_t do
    if i < HD-1 then holes.h[i] := holes.h[i+1]; endif;
  endfor;
  undefine holes.h[HD-1];
  holes.n := holes.n - 1;
end;

-- F_fill after the head hole closes
procedure advance_ffill();
begin
  while holes.n > 0 & ffill >= holes.h[0].e do
    pop_hole();
    head.popped := head.popped + 1;
    if holes.n > 0 then
      ffill := max_seq(ffill, holes.h[0].s);
    elsif !ovf then
      if tail.held then
        ffill := max_seq(ffill, tail.saved.n);
      else
        ffill := max_seq(ffill, n);
      endif;
    endif;
  endwhile;
end;

-- an aborted fill puts back the holes it closed, ahead of any opened since;
-- a newer hole that no longer fits falls off the back and sets the overflow flag
procedure restore_popped();
var merged: holes_t;
begin
  undefine merged;
  merged.n := 0;
  for i: hidx_t do
    if i < head.popped then
      merged.h[merged.n] := head.saved.holes.h[i];
      merged.n := merged.n + 1;
    endif;
  endfor;
  for i: hidx_t do
    if i < holes.n then
      if merged.n < HD then
        merged.h[merged.n] := holes.h[i];
        merged.n := merged.n + 1;
      else
        cover "holes: aborted fill pushes a hole out" true;
        ovf := true;
      endif;
    endif;
  endfor;
  holes := merged;
end;

procedure list_push(var l: list_t; s: seq_t; e: seq_t; marker: boolean; ep: epoch_t; fses: ses_t);
begin
  assert l.n < LD "gap-buffer list overflow";
  l.x[l.n].ses := fses;
  l.x[l.n].s := s;
  l.x[l.n].e := e;
  l.x[l.n].marker := marker;
  l.x[l.n].ep := ep;
  l.n := l.n + 1;
end;

procedure list_pop(var l: list_t);
begin
  for i: 0..LD-2 do
    l.x[i] := l.x[i+1];
  endfor;
  undefine l.x[LD-1];
  l.n := l.n - 1;
end;

-- the decision table, without side effects
function classify(who: line_t; s: seq_t; c: cnt_t; fses: ses_t; grant: boolean): act_t;
var e: seq_t;
var f: seq_t;
begin
  e := s + c;
  if who = LR then
    if !started | fses != ses then return ACT_DROP; endif;
    f := frontier();
    if s <= f & f < n & e > f & e <= n then return ACT_FILL; else return ACT_DROP; endif;
  endif;
  -- the feed starts on the session of its first frame, and sessions are ordered by value;
  -- only the third plan lets a later session start the feed, to keep the other runs small
  if !started then
    if c = 0 | (PLAN != 3 & fses != 1) then return ACT_DROP; endif;
    if grant & !ct_busy then return ACT_CT; else return ACT_APPEND; endif;
  endif;
  if fses < ses then return ACT_DROP; endif;
  if fses > ses then return ACT_SES; endif;
  if c = 0 then
    if s > n then return ACT_MARKER; else return ACT_DROP; endif;
  endif;
  f := frontier();
  if e <= f then return ACT_DROP; endif;
  if s <= f & f = n then
    if grant & !ct_busy & backlog = 0 then return ACT_CT; else return ACT_APPEND; endif;
  endif;
  if s <= f then
    if e > n then return ACT_HFILL; else return ACT_FILL; endif;
  endif;
  if s >= n then return ACT_APPEND; endif;
  if e > n then return ACT_APPEND; endif;
  return ACT_DROP;
end;

-- jfh_recover declares the head gap lost, tagged with the epoch and the F of its view
function view_frontier(): seq_t;
var f: seq_t;
begin
  if head.held then f := head.saved.ffill; else f := ffill; endif;
  if d_epoch = epoch then return max_seq(f, d); else return f; endif;
end;

function buffers(a: act_t): boolean;
begin
  return a = ACT_APPEND | a = ACT_MARKER | a = ACT_FILL | a = ACT_HFILL | a = ACT_SES;
end;

-- the buffer quota refuses a frame on a free choice, and always when the lists are full
function quota_refused(a: act_t; refuse: boolean): boolean;
begin
  return buffers(a) & (refuse | backlog >= LD);
end;

-- step 8 of a live frame
function in_order(who: line_t; s: seq_t; c: cnt_t; fses: ses_t): boolean;
var f: seq_t;
begin
  if who = LR | !started | fses != ses | c = 0 then return false; endif;
  f := frontier();
  return s <= f & f = n & s + c > f;
end;

-- a hole that a refusal has declared lost, or that a refused frame opened and that is
-- declared lost when it is the head gap
function declared(h: hole_t): boolean;
begin
  return h.lose | (decl & decl_ref & decl_epoch = epoch & h.s <= decl_first & decl_first < h.e);
end;

-- a refused frame opens its hole only while no other hole is open, a hole closed by a fill
-- in flight counting as open, and a head gap declared lost by an earlier refusal not counting
function may_open(): boolean;
begin
  if ovf then return false; endif;
  -- the holes also fit when a fill in flight puts back those it closed, which the one-hole
  -- FIFO of the second plan does not allow
  if head.held & head.popped > 0 then
    return head.popped + holes.n = 1 & head.popped + holes.n < HD & declared(head.saved.holes.h[0]);
  endif;
  return holes.n = 0 | (holes.n = 1 & holes.n < HD & declared(holes.h[0]));
end;

-- the head gap of the committed view
function committed_head(): boolean;
begin
  if head.held then return head.saved.holes.n > 0; else return committed_holes() > 0; endif;
end;

-- a refusal declares the committed head gap lost at once
procedure refusal_declares();
begin
  if started & committed_head() then
    decl := true;
    decl_epoch := epoch;
    decl_first := view_frontier();
    decl_ref := true;
  endif;
end;

function must_defer(who: line_t; s: seq_t; c: cnt_t; fses: ses_t; grant: boolean;
                    refuse: boolean): boolean;
var a: act_t;
begin
  if disabled then return false; endif;
  if overlaps(s, s + c, head) | overlaps(s, s + c, tail) then return true; endif;
  -- the first frame's END bad returns the feed to not started, so nothing of a live line is judged against it
  if who != LR & tail.held & !tail.saved.started then return true; endif;
  a := classify(who, s, c, fses, grant);
  -- a third epoch is refused while the old one still drains, because the epoch bit would alias
  if a = ACT_SES & closing then return false; endif;
  -- an in-order frame waits while a GAP or SES record is on its way with nothing buffered
  if in_order(who, s, c, fses) & (loss_pending | closing) & backlog = 0 then return true; endif;
  if quota_refused(a, refuse) then
    -- a refused frame that may open a hole or change the session still takes its locks
    switch a
      case ACT_SES: return head.held | tail.held;
      case ACT_APPEND, ACT_MARKER: return tail.held;
      else return false;
    endswitch;
  endif;
  switch a
    case ACT_CT, ACT_SES, ACT_HFILL: return head.held | tail.held;
    case ACT_APPEND, ACT_MARKER: return tail.held;
    -- a fill may pass the tail lock only below the N that lock saved, never into the hole it opened
    case ACT_FILL: return head.held | (tail.held & s + c > tail.saved.n);
    -- a duplicate inside the hole that the tail frame opened is new data after its END bad
    case ACT_DROP: return who != LR & started & fses = ses & c > 0 & tail.held &
                          s + c > tail.saved.n;
    else return false;
  endswitch;
end;

function can_refuse(who: line_t; grant: boolean): boolean;
var a: act_t;
begin
  if disabled | refusals = QMAX then return false; endif;
  alias fr: line[who].q[0] do
    a := classify(who, fr.s, fr.c, fr.ses, grant);
  endalias;
  return buffers(a) & !(a = ACT_SES & closing);
end;

procedure decide(who: line_t; grant: boolean; refuse: boolean);
var s: seq_t;
var e: seq_t;
var a: act_t;
var f: seq_t;
var opens: boolean;
var reveals: boolean;
var behind: boolean;
begin
  alias fr: line[who].q[0] do
    s := fr.s;
    e := fr.s + fr.c;
    a := classify(who, s, fr.c, fr.ses, grant);
    cover "third: epoch refused while the old one drains" a = ACT_SES & closing;
    if disabled then
      cover "disable: undecided frame dropped" true;
      a := ACT_DROP;
    elsif a = ACT_SES & closing then
      a := ACT_DROP;
    elsif quota_refused(a, refuse) then
      if refuse then refusals := refusals + 1; endif;
      reveals := (a = ACT_APPEND | a = ACT_MARKER) & started & s > n;
      opens := (a = ACT_APPEND | a = ACT_MARKER) & (!started | (s > n & may_open()));
      behind := holes.n > 0 | (head.held & head.popped > 0);
      cover "refusal: hole kept closed by another open hole" reveals & !opens;
      cover "refusal: hole opened behind a declared head gap" reveals & opens & behind;
      cover "refusal: fill refused" a = ACT_FILL | a = ACT_HFILL;
      refusal_declares();
      if opens then
        a := ACT_LOSE;
      elsif a = ACT_SES then
        a := ACT_SESR;
      else
        a := ACT_DROP;
      endif;
    endif;
    fr.decided := true;
    fr.act := a;
    fr.first := s;

    -- first frame after enable adopts the session
    if !started & a != ACT_DROP & who != LR then
      take(tail, who, s, e);
      started := true;
      ses := fr.ses;
      n := s;
      ffill := s;
      d := s;
      d_epoch := epoch;
      if a = ACT_CT then
        take(head, who, s, e);
        head.saved := tail.saved;
      endif;
    elsif a = ACT_CT then
      take(head, who, s, e);
      take(tail, who, s, e);
    elsif a = ACT_APPEND | a = ACT_MARKER then
      take(tail, who, s, e);
    elsif a = ACT_FILL then
      take(head, who, s, e);
    elsif a = ACT_SES | a = ACT_SESR | a = ACT_HFILL then
      take(head, who, s, e);
      take(tail, who, s, e);
    elsif a = ACT_LOSE then
      take(tail, who, s, e);
    endif;

    cover "cut-through decided" a = ACT_CT;
    cover "head fill decided" a = ACT_FILL & who != LR;
    cover "recovery fill decided" a = ACT_FILL & who = LR;
    cover "heartbeat: marker appended" a = ACT_MARKER;
    cover "session: session change decided" a = ACT_SES;
    cover "session: refused session change" a = ACT_SESR;
    cover "live head fill past N decided" a = ACT_HFILL;
    cover "refusal: refused frame opens a hole" a = ACT_LOSE & started & s > n;
    cover "refusal: refused first frame starts the feed" a = ACT_LOSE & s = n;

    f := frontier();
    switch a
      case ACT_CT:
        fr.first := f;
        n := e;
        ffill := e;
        ct_busy := true;
      case ACT_APPEND:
        if s < n then
          fr.first := n;
        elsif s > n then
          push_hole(n, s);
          gap_hi := s;
        endif;
        n := e;
        backlog := backlog + 1;
      case ACT_MARKER:
        push_hole(n, s);
        gap_hi := s;
        n := s;
        backlog := backlog + 1;
      case ACT_FILL:
        -- a response may run past N, and F_fill stops at N
        fr.first := f;
        if e < n then ffill := max_seq(ffill, e); else ffill := max_seq(ffill, n); endif;
        advance_ffill();
        backlog := backlog + 1;
      case ACT_SES, ACT_SESR:
        ses := fr.ses;
        epoch := 1 - epoch;
        undefine holes;
        holes.n := 0;
        ovf := false;
        n := 1;
        ffill := 1;
        gap_hi := 1;
        if s > 1 then
          push_hole(1, s);
          holes.h[0].lose := a = ACT_SESR;
          gap_hi := s;
        endif;
        if a = ACT_SES then
          n := e;
          backlog := backlog + 1;
        else
          n := s;
        endif;
      -- a live head fill past N closes every hole, including those past the FIFO
      case ACT_HFILL:
        fr.first := f;
        undefine holes;
        holes.n := 0;
        ovf := false;
        n := e;
        ffill := e;
        backlog := backlog + 1;
      -- the refused frame's own range is not accepted
      case ACT_LOSE:
        if s > n then
          assert holes.n < HD "refused frame's hole does not fit";
          push_hole(n, s);
          holes.h[holes.n-1].lose := true;
          gap_hi := s;
        endif;
        n := s;
      else
    endswitch;
  endalias;
end;

procedure commit(first: seq_t; e: seq_t; fses: ses_t);
begin
  if !out_started then
    out_started := true;
    out_ses := fses;
    out_next := first;
  endif;
  assert fses = out_ses "message of another session committed";
  assert first = out_next "sequence committed out of order, twice, or after a skip";
  out_next := e;
end;

procedure finish(who: line_t);
var e: seq_t;
begin
  alias fr: line[who].q[0] do
    e := fr.s + fr.c;
    if fr.good then
      switch fr.act
        case ACT_CT:
          commit(fr.first, e, fr.ses);
          d := e;
          d_epoch := epoch;
          ct_busy := false;
          release(head);
          release(tail);
        case ACT_APPEND, ACT_MARKER:
          list_push(buf_list, fr.first, e, fr.act = ACT_MARKER, epoch, fr.ses);
          -- the tail frame brings F_fill to its end when no hole is left
          if holes.n = 0 & !ovf & ffill >= tail.saved.n & !head.held then
            ffill := max_seq(ffill, n);
          endif;
          release(tail);
        case ACT_FILL:
          list_push(fill_list, fr.first, e, false, epoch, fr.ses);
          release(head);
        case ACT_HFILL:
          list_push(fill_list, fr.first, e, false, epoch, fr.ses);
          release(head);
          release(tail);
        case ACT_LOSE:
          release(tail);
        case ACT_SES, ACT_SESR:
          if fr.act = ACT_SES then
            list_push(buf_list, fr.first, e, false, epoch, fr.ses);
          endif;
          if holes.n = 0 then
            ffill := max_seq(ffill, n);
          endif;
          closing := true;
          close_end := head.saved.n;
          close_ses := head.saved.ses;
          release(head);
          release(tail);
        else
      endswitch;
    else
      switch fr.act
        case ACT_CT:
          cover "cut-through aborted" true;
          restore(tail.saved);
          ct_busy := false;
          release(head);
          release(tail);
        case ACT_APPEND, ACT_MARKER, ACT_LOSE:
          n := tail.saved.n;
          gap_hi := tail.saved.gap_hi;
          started := tail.saved.started;
          -- the hole it opened may already have been filled by the other line
          if tail.pushed & holes.n > 0 then
            if holes.h[holes.n-1].e = fr.s then
              holes.n := holes.n - 1;
              undefine holes.h[holes.n];
            endif;
          endif;
          if tail.ovf_set then
            ovf := false;
          endif;
          if fr.act != ACT_LOSE then backlog := backlog - 1; endif;
          release(tail);
        case ACT_FILL:
          cover "fill aborted" true;
          ffill := head.saved.ffill;
          restore_popped();
          backlog := backlog - 1;
          release(head);
        case ACT_SES, ACT_SESR, ACT_HFILL:
          cover "head fill past N aborted" fr.act = ACT_HFILL;
          restore(tail.saved);
          if fr.act != ACT_SESR then backlog := backlog - 1; endif;
          release(head);
          release(tail);
        else
      endswitch;
    endif;

    -- shift the line queue
    for i: qidx_t do
      if i < QD-1 then line[who].q[i] := line[who].q[i+1]; endif;
    endfor;
    undefine line[who].q[QD-1];
    line[who].n := line[who].n - 1;
  endalias;
end;

-- drain heads in jfh_gapbuf
function head_ready(l: list_t): boolean;
begin
  if l.n = 0 then return false; endif;
  if closing then return l.x[0].ep != epoch & l.x[0].s <= d; endif;
  return l.x[0].ep = d_epoch & l.x[0].s <= d;
end;

procedure drain(var l: list_t);
begin
  alias x: l.x[0] do
    if !x.marker & x.e > d then
      if x.s > d then error "drained frame starts past the drain point"; endif;
      commit(d, x.e, x.ses);
      d := x.e;
    endif;
  endalias;
  list_pop(l);
  backlog := backlog - 1;
end;

function old_entries(): boolean;
begin
  return (fill_list.n > 0 & fill_list.x[0].ep != epoch) | (buf_list.n > 0 & buf_list.x[0].ep != epoch);
end;

startstate
begin
  for l: line_t do
    undefine line[l];
    line[l].n := 0;
    line[l].open := false;
    line[l].pos := 0;
    line[l].sent := 0;
  endfor;
  started := false;
  ses := 1;
  epoch := 0;
  n := 0;
  ffill := 0;
  gap_hi := 0;
  undefine holes;
  holes.n := 0;
  ovf := false;
  undefine head;
  head.held := false;
  undefine tail;
  tail.held := false;
  backlog := 0;
  ct_busy := false;
  d := 0;
  d_epoch := 0;
  undefine fill_list;
  fill_list.n := 0;
  undefine buf_list;
  buf_list.n := 0;
  loss_pending := false;
  undefine loss;
  undefine loss_ses;
  closing := false;
  undefine close_end;
  undefine close_ses;
  decl := false;
  undefine decl_epoch;
  undefine decl_first;
  undefine decl_ref;
  refusals := 0;
  disabled := false;
  dis_close := false;
  undefine dis_end;
  out_started := false;
  out_next := 0;
  out_ses := 1;
end;

-- live lines deliver the publisher's frames in order, or lose them
ruleset l: line_t do
  rule "line delivers a frame"
    l != LR & !disabled & !line[l].open & line[l].pos < plan_len(l) & line[l].n < QD
  ==>
  begin
    alias fr: line[l].q[line[l].n] do
      fr.s := plan_s(l, line[l].pos);
      fr.c := plan_c(l, line[l].pos);
      fr.ses := plan_ses(line[l].pos);
      fr.ended := false;
      fr.decided := false;
    endalias;
    line[l].n := line[l].n + 1;
    line[l].open := true;
    line[l].pos := line[l].pos + 1;
  endrule;

  rule "line loses a frame"
    l != LR & !disabled & !line[l].open & line[l].pos < plan_len(l)
  ==>
  begin
    line[l].pos := line[l].pos + 1;
  endrule;

  ruleset good: boolean do
    rule "frame ends"
      line[l].open
    ==>
    begin
      line[l].q[line[l].n - 1].ended := true;
      line[l].q[line[l].n - 1].good := good;
      line[l].open := false;
    endrule;
  endruleset;

  ruleset grant: boolean; refuse: boolean do
    rule "decision"
      line[l].n > 0 & !line[l].q[0].decided & (!refuse | can_refuse(l, grant)) &
      !must_defer(l, line[l].q[0].s, line[l].q[0].c, line[l].q[0].ses, grant, refuse)
    ==>
    begin
      decide(l, grant, refuse);
    endrule;
  endruleset;

  rule "end of a decided frame"
    line[l].n > 0 & line[l].q[0].decided & line[l].q[0].ended
  ==>
  begin
    finish(l);
  endrule;
endruleset;

-- the retransmit server answers while a hole is open
ruleset s: 1..MAXS-2 do
  ruleset c: 1..2 do
    rule "recovery frame"
      !disabled & !line[LR].open & line[LR].n < QD & line[LR].sent < RMAX & committed_holes() > 0 &
      s + c < MAXS
    ==>
    begin
      alias fr: line[LR].q[line[LR].n] do
        fr.s := s;
        fr.c := c;
        fr.ses := ses;
        fr.ended := false;
        fr.decided := false;
      endalias;
      line[LR].n := line[LR].n + 1;
      line[LR].open := true;
      line[LR].sent := line[LR].sent + 1;
    endrule;
  endruleset;
endruleset;

-- jfh_arb decides a declaration once the head lock is free and the old epoch has drained
procedure decide_loss();
var first: seq_t;
begin
  if decl_epoch = epoch & committed_holes() > 0 & holes.h[0].s <= decl_first &
     decl_first < holes.h[0].e then
    first := frontier();
    assert first < holes.h[0].e "head gap is empty";
    loss.s := first;
    loss.e := holes.h[0].e;
    loss_ses := ses;
    pop_hole();
    if holes.n > 0 then
      ffill := max_seq(ffill, holes.h[0].s);
    elsif ovf then
      ffill := max_seq(ffill, loss.e);
    elsif tail.held then
      ffill := max_seq(ffill, tail.saved.n);
    else
      ffill := max_seq(ffill, n);
    endif;
    loss_pending := true;
  else
    cover "third: loss declaration dropped" true;
  endif;
  decl := false;
  undefine decl_epoch;
  undefine decl_first;
  undefine decl_ref;
end;

-- as in jfh_recover, the declaration is formed only while the view shows the head lock free;
-- the first and second plans decide it in the same step, as jfh_arb takes an offer in the
-- cycle it sees it, and only the third plan keeps it pending across fills and session changes
rule "loss declared"
  started & !disabled & committed_holes() > 0 & !decl & !head.held &
  (PLAN = 3 | (!loss_pending & !closing))
==>
begin
  decl := true;
  decl_epoch := epoch;
  decl_first := view_frontier();
  decl_ref := false;
  if PLAN != 3 then decide_loss(); endif;
end;

rule "loss decided"
  decl & !disabled & !head.held & !loss_pending & !closing
==>
begin
  decide_loss();
end;

-- drain of both lists, the lower ready head first
rule "drain fill list"
  !ct_busy & head_ready(fill_list) & !(loss_pending & d = loss.s) &
  !(head_ready(buf_list) & buf_list.x[0].s < fill_list.x[0].s)
==>
begin
  drain(fill_list);
end;

rule "drain buffered list"
  !ct_busy & head_ready(buf_list) & !(loss_pending & d = loss.s) &
  !(head_ready(fill_list) & fill_list.x[0].s < buf_list.x[0].s)
==>
begin
  drain(buf_list);
end;

rule "gap record"
  !ct_busy & loss_pending & d = loss.s
==>
begin
  cover "gap record emitted" true;
  commit(loss.s, loss.e, loss_ses);
  d := loss.e;
  undefine loss_ses;
  loss_pending := false;
  undefine loss;
end;

-- old epoch: every hole up to the old N becomes a GAP record, then SES
function old_gap_end(): seq_t;
var s: seq_t;
begin
  s := close_end;
  if fill_list.n > 0 & fill_list.x[0].ep != epoch & fill_list.x[0].s < s then s := fill_list.x[0].s; endif;
  if buf_list.n > 0 & buf_list.x[0].ep != epoch & buf_list.x[0].s < s then s := buf_list.x[0].s; endif;
  return s;
end;

rule "old epoch gap"
  !ct_busy & closing & !loss_pending & !head_ready(fill_list) & !head_ready(buf_list) &
  (old_entries() | d < close_end)
==>
var s: seq_t;
begin
  s := old_gap_end();
  cover "session: gap of a hole that no buffered entry ends" !old_entries();
  commit(d, s, close_ses);
  d := s;
end;

rule "session record"
  !ct_busy & closing & !loss_pending & !old_entries() & d >= close_end
==>
begin
  assert out_next = close_end | !out_started "old epoch closed before all of it was delivered";
  cover "session: session record emitted" true;
  out_ses := ses;
  out_next := 1;
  out_started := true;
  d := 1;
  d_epoch := epoch;
  closing := false;
  undefine close_end;
  undefine close_ses;
end;

-- a hole past the FIFO depth, reported by the drain
rule "drain reports a hole"
  started & !dis_close & ovf & holes.n = 0 & !head.held & !loss_pending & !closing & !ct_busy &
  !head_ready(fill_list) & !head_ready(buf_list) & (fill_list.n > 0 | buf_list.n > 0)
==>
var s: seq_t;
begin
  s := MAXS;
  if fill_list.n > 0 then s := fill_list.x[0].s; endif;
  if buf_list.n > 0 & buf_list.x[0].s < s then s := buf_list.x[0].s; endif;
  assert d < s "hole report without a hole";
  cover "holes: drain reported a hole" true;
  push_hole(d, s);
end;

rule "overflow clears"
  ovf & backlog = 0 & holes.n = 0
==>
begin
  ovf := false;
end;

-- disable: no later decision, and once no frame holds a lock and the old epoch has closed,
-- every hole is declared lost and the buffered data drains with a GAP for every hole;
-- allowed only while traffic runs, so that the end of traffic stays a deadlock check
rule "disable"
  DISABLE = 1 & started & !disabled &
  (line[LA].pos < plan_len(LA) | line[LB].pos < plan_len(LB) | line[LA].n > 0 | line[LB].n > 0)
==>
begin
  disabled := true;
  decl := false;
  undefine decl_epoch;
  undefine decl_first;
  undefine decl_ref;
end;

rule "disable close"
  disabled & !dis_close & !head.held & !tail.held & !closing
==>
begin
  cover "disable: refused frame's hole open at the close" holes.n > 0 & holes.h[0].lose;
  cover "disable: holes open at the close" holes.n > 0 | ovf;
  dis_close := true;
  dis_end := n;
  undefine holes;
  holes.n := 0;
  ovf := false;
end;

function dis_gap_end(): seq_t;
var s: seq_t;
begin
  s := dis_end;
  if fill_list.n > 0 & fill_list.x[0].s < s then s := fill_list.x[0].s; endif;
  if buf_list.n > 0 & buf_list.x[0].s < s then s := buf_list.x[0].s; endif;
  return s;
end;

rule "disable gap"
  dis_close & !ct_busy & !loss_pending & !head_ready(fill_list) & !head_ready(buf_list) &
  d < dis_gap_end()
==>
var s: seq_t;
begin
  s := dis_gap_end();
  cover "disable: gap record" true;
  commit(d, s, ses);
  d := s;
end;

rule "quiescent"
  ((line[LA].pos = plan_len(LA) & line[LB].pos = plan_len(LB)) | disabled) &
  line[LA].n = 0 & line[LB].n = 0 & line[LR].n = 0 &
  !line[LA].open & !line[LB].open & !line[LR].open & holes.n = 0 & !loss_pending & !closing &
  fill_list.n = 0 & buf_list.n = 0 & !ovf & (!disabled | (dis_close & d >= dis_end))
==>
begin
  assert !head.held & !tail.held & backlog = 0 "lock or backlog left at the end";
  assert !started | !out_started | out_next = n "accepted data never delivered";
  assert !disabled | !out_started | out_next = dis_end "disable left a hole without a GAP";
end;

invariant "locks belong to frames in flight"
  (head.held -> (line[head.line].n > 0 & line[head.line].q[0].decided)) &
  (tail.held -> (line[tail.line].n > 0 & line[tail.line].q[0].decided));

invariant "backlog counts the buffer"
  backlog >= fill_list.n + buf_list.n;

invariant "frontier within the feed"
  !started | closing | frontier() <= n | ovf;

cover "holes: two holes revealed" holes.n = HD & ovf;
cover "holes: hole FIFO overflow" ovf;
cover "locks: both held by different lines" head.held & tail.held & head.line != tail.line;
cover "locks: fill under another line's tail lock" head.held & tail.held & head.line != tail.line & head.r.e <= tail.saved.n;
cover "frame waits behind a lock"
  line[LB].n > 0 & !line[LB].q[0].decided &
  must_defer(LB, line[LB].q[0].s, line[LB].q[0].c, line[LB].q[0].ses, false, false);
cover "feed delivered to the end of the plan"
  out_started & line[LA].pos = plan_len(LA) & line[LB].pos = plan_len(LB) & out_next = n &
  n = plan_end();
