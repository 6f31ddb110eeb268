module jfh_arb_decide
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
#(
    parameter int LANE = 0,
    parameter bit RECOVERY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // compare stage
    input logic           lane_decide_fire_s1,
    input logic           lane_decide_line_s1,
    input jfh_frame_hdr_t lane_decide_hdr_s1,
    input jfh_arb_feed_t  lane_decide_state_s1,
    input logic           lane_decide_enable_s1,
    input pair_t          lane_decide_pair_s1,
    input seq_t           lane_decide_frontier_s1,
    input logic           lane_decide_drain_epoch_s1,
    input logic           lane_decide_close_s1,
    input logic           lane_decide_wait_s1,
    input logic           lane_decide_disabled_s1,

    // decision stage
    input  logic         lane_decide_ended_s2,
    input  logic         lane_decide_good_s2,
    input  logic         out_arb_idle,
    input  logic         lane_decide_cut_busy,
    output logic         decide_lane_write_s2,
    output feed_t        decide_lane_feed_s2,
    output logic         decide_lane_line_s2,
    output logic         arb_out_ct_start,
    output jfh_seg_hdr_t arb_out_ct_hdr,
    output logic         decide_lane_ct_take,
    output logic         arb_gb_rsv_valid,
    output jfh_rsv_req_t arb_gb_rsv,

    // write stage
    input  logic                        lane_decide_ended_s3,
    input  logic                        lane_decide_good_s3,
    input  logic                        gb_arb_rsv_ok,
    output logic                        decide_lane_valid_s3,
    output feed_t                       decide_lane_feed_s3,
    output logic                        decide_lane_line_s3,
    output logic                        decide_lane_done_s3,
    output logic                        decide_lane_defer_s3,
    output logic                        decide_lane_wait_s3,
    output logic                        decide_lane_advance_s3,
    output jfh_arb_kind_e               decide_lane_kind_s3,
    output jfh_list_e                   decide_lane_list_s3,
    output logic                        decide_lane_epoch_s3,
    output logic                        decide_lane_marker_s3,
    output logic            [RSV_W-1:0] decide_lane_pages_s3,
    output logic                        decide_lane_hold_s3,
    output logic                        decide_feed_valid_s3,
    output jfh_arb_update_t             decide_feed_update_s3,
    output jfh_arb_evt_t                decide_csr_evt_s3
);

  localparam seq_t SEQ_ONE = seq_t'(1);

  // compare results carried to the decision stage
  typedef struct packed {
    logic enabled;
    logic started;
    logic session_current;
    logic session_older;
    logic beat;
    logic end_le_frontier;
    logic start_le_frontier;
    logic frontier_eq_expected;
    logic start_gt_expected;
    logic start_ge_expected;
    logic end_gt_expected;
    logic head_held;
    logic tail_held;
    logic tail_session;
    logic tail_first;
    logic overlap;
    logic end_le_tail_saved;
    logic fill_other;
    logic backlog_zero;
    logic backlog_live_zero;
    logic loss_unsent;
    logic drain_current;
    logic close_pending;
    logic has_hole;
    logic has_next;
    logic end_ge_hole;
    logic end_gt_next;
    logic end_ge_next_hole;
    logic overflow;
    logic hole_room;
    logic start_gt_one;
    logic refused_wait;
    logic wait_disabled;
    logic feed_disabled;
    logic holes_declared;
  } compare_t;

  typedef struct packed {
    jfh_frame_hdr_t hdr;
    seq_t last_end;
    seq_t expected;
    seq_t fill;
    seq_t next_start;
    seq_t tail_saved;
    logic epoch;
    logic [COUNT_W-1:0] trim_frontier;
    logic [COUNT_W-1:0] trim_expected;
  } values_t;

  // the entry is read whole and the stages carry whole records, synthesis trims the rest
  /* verilator lint_off UNUSEDSIGNAL */
  jfh_arb_feed_t st;
  compare_t cmp_s3_q;
  values_t val_s3_q;
  /* verilator lint_on UNUSEDSIGNAL */

  seq_t frontier;
  seq_t last_end;
  logic [HOLE_PTR_W-1:0] eff_head;
  logic [HOLE_PTR_W-1:0] eff_next;
  logic [HOLE_COUNT_W-1:0] eff_count;
  seq_t hole_end;
  compare_t cmp;
  values_t val;

  logic valid_s2_q;
  logic line_s2_q;
  compare_t cmp_s2_q;
  values_t val_s2_q;

  jfh_arb_class_e klass_rule;
  jfh_arb_class_e klass;
  jfh_arb_class_e klass_counted;
  logic cut;
  logic cut_ready;
  logic start_ready;
  logic [COUNT_W-1:0] trim_cut;
  logic [COUNT_W-1:0] trim;
  seq_t new_fill;
  logic would_cut;
  logic record_open;
  logic record_wait;
  logic wait_abandon;

  logic valid_s3_q;
  logic line_s3_q;
  jfh_arb_class_e klass_s3_q;
  logic duplicate_s3_q;
  logic cut_s3_q;
  logic rsv_s3_q;
  logic [COUNT_W-1:0] trim_s3_q;
  seq_t new_fill_s3_q;
  logic [RSV_W-1:0] pages_s3_q;
  logic idle_s3_q;
  logic abandon_s3_q;

  // state seen by the compare stage
  assign st = lane_decide_state_s1;
  assign last_end = lane_decide_hdr_s1.seq + seq_t'(lane_decide_hdr_s1.count);
  assign frontier = lane_decide_frontier_s1;
  assign eff_head = HOLE_PTR_W'(st.hole_head + st.head.popped);
  assign eff_next = HOLE_PTR_W'(eff_head + 1'b1);
  assign eff_count = st.hole_count - st.head.popped;
  assign hole_end = st.holes[eff_head].last_end;

  // serial compares
  always_comb begin
    cmp.enabled = lane_decide_enable_s1 && !st.closed &&
        (RECOVERY || (lane_decide_pair_s1 == pair_t'(LANE)));
    cmp.started = st.started;
    cmp.session_current = lane_decide_hdr_s1.session == st.session;
    cmp.session_older = lane_decide_hdr_s1.session < st.session;
    cmp.beat = lane_decide_hdr_s1.count == '0;
    cmp.end_le_frontier = seq_at_or_before(last_end, frontier);
    cmp.start_le_frontier = seq_at_or_before(lane_decide_hdr_s1.seq, frontier);
    cmp.frontier_eq_expected = frontier == st.expected;
    cmp.start_gt_expected = seq_before(st.expected, lane_decide_hdr_s1.seq);
    cmp.start_ge_expected = seq_at_or_before(st.expected, lane_decide_hdr_s1.seq);
    cmp.end_gt_expected = seq_before(st.expected, last_end);
    cmp.head_held = st.head.valid;
    cmp.tail_held = st.tail.valid;
    cmp.tail_session = st.tail.valid && st.tail.session_change;
    cmp.tail_first = st.tail.valid && st.tail.first_frame;
    cmp.overlap = (st.head.valid &&
                   ranges_overlap({lane_decide_hdr_s1.seq, last_end}, st.head.range)) ||
        (st.tail.valid && ranges_overlap({lane_decide_hdr_s1.seq, last_end}, st.tail.range));
    cmp.end_le_tail_saved = seq_at_or_before(last_end, st.tail.saved_expected);
    cmp.fill_other = (st.fill_pending != '0) && (st.fill_lane != LANE_W'(LANE));
    cmp.backlog_zero = st.backlog == '0;
    // frames that ended bad leave no record, so only the others count for a refused frame's wait
    cmp.backlog_live_zero = st.backlog <= st.aborted;
    cmp.loss_unsent = st.loss_unsent;
    cmp.drain_current = lane_decide_drain_epoch_s1 == st.epoch;
    cmp.close_pending = lane_decide_close_s1;
    cmp.has_hole = eff_count != '0;
    cmp.has_next = eff_count > HOLE_COUNT_W'(1);
    cmp.end_ge_hole = seq_at_or_before(hole_end, last_end);
    cmp.end_gt_next = seq_before(st.holes[eff_next].first, last_end);
    cmp.end_ge_next_hole = seq_at_or_before(st.holes[eff_next].last_end, last_end);
    cmp.overflow = st.overflow;
    // A head gap that an earlier refusal declared lost no longer counts as open, a hole whose
    // fill has not ended still does. Once every hole past the FIFO has been reported, the hole
    // goes into the FIFO even while later holes are not kept.
    cmp.hole_room = !st.unkept && !st.head.valid && ((st.hole_count == '0) ||
        ((st.hole_count == HOLE_COUNT_W'(1)) && st.hole_lose[st.hole_head]));
    cmp.start_gt_one = seq_before(SEQ_ONE, lane_decide_hdr_s1.seq);
    cmp.refused_wait = lane_decide_wait_s1;
    cmp.wait_disabled = lane_decide_wait_s1 && lane_decide_disabled_s1;
    cmp.feed_disabled = lane_decide_disabled_s1;
    // every kept hole declared lost by a refusal, with no fill in flight and none past the FIFO
    cmp.holes_declared = !st.overflow && !st.head.valid && (st.hole_count != '0) &&
        st.hole_lose[st.hole_head] &&
        ((st.hole_count == HOLE_COUNT_W'(1)) || st.hole_lose[HOLE_PTR_W'(st.hole_head + 1'b1)]);
  end

  assign val.hdr = lane_decide_hdr_s1;
  assign val.last_end = last_end;
  assign val.expected = st.expected;
  assign val.fill = st.fill;
  assign val.next_start = st.holes[eff_next].first;
  assign val.tail_saved = st.tail.saved_expected;
  assign val.epoch = st.epoch;
  assign val.trim_frontier = COUNT_W'(seq_t'(frontier - lane_decide_hdr_s1.seq));
  assign val.trim_expected = COUNT_W'(seq_t'(st.expected - lane_decide_hdr_s1.seq));

  // compare stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= lane_decide_fire_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_decide_fire_s1) begin
      line_s2_q <= lane_decide_line_s1;
      cmp_s2_q  <= cmp;
      val_s2_q  <= val;
    end
  end

  // A refused frame still waiting for its GAP when its feed is disabled gives up the wait once
  // it has ended, and is counted as the overflow of its refusal. The recovery unit declares
  // nothing for a disabled feed, so that GAP comes only from the disable's close, which waits
  // for this decision.
  assign wait_abandon = cmp_s2_q.wait_disabled && lane_decide_ended_s2;

  // classification in rule order
  always_comb begin
    klass_rule = CLASS_DROP;
    if (wait_abandon) begin
      klass_rule = CLASS_DROP;
    end else if (cmp_s2_q.wait_disabled) begin
      klass_rule = CLASS_DEFER;
    end else if (!cmp_s2_q.enabled) begin
      klass_rule = CLASS_DROP;
    end else if (RECOVERY) begin
      // A line frame that holds a lock over this range has already moved F past it, and its
      // END bad would reopen the range, so the response waits for that END before it is judged.
      if (cmp_s2_q.overlap) begin
        klass_rule = CLASS_DEFER;
      end else if (!cmp_s2_q.started || !cmp_s2_q.session_current || cmp_s2_q.beat ||
          !cmp_s2_q.start_le_frontier || cmp_s2_q.frontier_eq_expected ||
          cmp_s2_q.end_le_frontier || cmp_s2_q.end_gt_expected) begin
        klass_rule = CLASS_DUP;
      end else if (cmp_s2_q.tail_session || cmp_s2_q.head_held || cmp_s2_q.fill_other ||
                   (cmp_s2_q.tail_held && !cmp_s2_q.end_le_tail_saved)) begin
        klass_rule = CLASS_DEFER;
      end else begin
        klass_rule = CLASS_FILL;
      end
    end else if (cmp_s2_q.overlap || cmp_s2_q.tail_session || cmp_s2_q.tail_first) begin
      // the first frame after enable set F and N to its start, and its END bad returns the feed to
      // not started, so a frame of the other line judged against them waits for that END
      klass_rule = CLASS_DEFER;
    end else if (!cmp_s2_q.started) begin
      klass_rule = cmp_s2_q.beat ? CLASS_ADOPT_BEAT : CLASS_IN_ORDER;
    end else if (cmp_s2_q.refused_wait && cmp_s2_q.session_current &&
                 !(lane_decide_ended_s2 && !lane_decide_good_s2) &&
                 (!cmp_s2_q.start_le_frontier || cmp_s2_q.loss_unsent)) begin
      // a refused frame that opened its hole waits until that hole's GAP has been handed over
      klass_rule = CLASS_DEFER;
    end else if (cmp_s2_q.session_older) begin
      klass_rule = CLASS_DUP;
    end else if (!cmp_s2_q.session_current) begin
      klass_rule = CLASS_SESSION;
    end else if (cmp_s2_q.beat) begin
      klass_rule = cmp_s2_q.start_gt_expected ? CLASS_BEAT : CLASS_DROP;
    end else if (cmp_s2_q.end_le_frontier) begin
      klass_rule = CLASS_DUP;
    end else if (cmp_s2_q.start_le_frontier && cmp_s2_q.frontier_eq_expected) begin
      klass_rule = CLASS_IN_ORDER;
    end else if (cmp_s2_q.start_le_frontier) begin
      klass_rule = CLASS_FILL;
    end else if (cmp_s2_q.start_ge_expected || cmp_s2_q.end_gt_expected) begin
      klass_rule = CLASS_APPEND;
    end else if (cmp_s2_q.tail_held && !cmp_s2_q.end_le_tail_saved) begin
      // reaches past the N that the tail lock saved, so that frame's END bad makes it new data
      klass_rule = CLASS_DEFER;
    end else begin
      klass_rule = CLASS_DUP;
    end
  end

  always_comb begin
    klass = klass_rule;

    // a decision that would move a locked field waits
    case (klass_rule)
      CLASS_ADOPT_BEAT, CLASS_BEAT: begin
        if (cmp_s2_q.head_held || cmp_s2_q.tail_held) begin
          klass = CLASS_DEFER;
        end
      end
      // a third epoch would alias the one still draining, so its frames are refused as stale
      CLASS_SESSION: begin
        if (cmp_s2_q.head_held || cmp_s2_q.tail_held || (cmp_s2_q.fill_other)) begin
          klass = CLASS_DEFER;
        end else if (!cmp_s2_q.drain_current || cmp_s2_q.close_pending) begin
          klass = CLASS_DUP;
        end
      end
      CLASS_IN_ORDER: begin
        if (cmp_s2_q.head_held || cmp_s2_q.tail_held) begin
          klass = CLASS_DEFER;
        end
      end
      CLASS_FILL: begin
        if (cmp_s2_q.head_held || cmp_s2_q.fill_other ||
            (cmp_s2_q.tail_held && !cmp_s2_q.end_le_tail_saved)) begin
          klass = CLASS_DEFER;
        end
      end
      // A frame at N behind holes that refusals have declared lost is in order once those
      // declarations apply, so it waits for them instead of taking the buffer when it would then
      // be cut through. It waits only for an enabled feed, as a disabled one declares nothing.
      CLASS_APPEND: begin
        if (cmp_s2_q.tail_held) begin
          klass = CLASS_DEFER;
        end else if (cmp_s2_q.holes_declared && cmp_s2_q.start_ge_expected &&
                     !cmp_s2_q.start_gt_expected && cmp_s2_q.backlog_live_zero && out_arb_idle &&
                     !lane_decide_cut_busy && !cmp_s2_q.feed_disabled &&
                     !(lane_decide_ended_s2 && !lane_decide_good_s2)) begin
          klass = CLASS_DEFER;
        end
      end
      default: begin
      end
    endcase

    // frames known bad are not decided further, but are counted by the rules
    klass_counted = klass;
    if (lane_decide_ended_s2 && !lane_decide_good_s2 && (klass != CLASS_DEFER)) begin
      klass = CLASS_DROP;
    end
  end

  // trim, route and the fill's new frontier
  always_comb begin
    trim = '0;
    if (klass_counted == CLASS_IN_ORDER || klass_counted == CLASS_FILL) begin
      trim = cmp_s2_q.started ? val_s2_q.trim_frontier : '0;
    end else if (klass_counted == CLASS_APPEND && !cmp_s2_q.start_ge_expected) begin
      trim = val_s2_q.trim_expected;
    end
    would_cut = cut_ready && out_arb_idle;

    // A frame that would be cut through waits while the GAP of a declared loss or the SES of a
    // session change is on its way to the output with nothing buffered, so it cannot overtake that
    // record. A buffered frame drains after the record anyway.
    record_open = cmp_s2_q.started && (cmp_s2_q.loss_unsent || !cmp_s2_q.drain_current);
    record_wait = would_cut && record_open;
    cut = would_cut && !record_open;

    // a fill closes every kept hole whose end it reaches, and stops at the later of its end and
    // the start of the next hole left open
    new_fill = val_s2_q.last_end;
    if (cmp_s2_q.has_hole && cmp_s2_q.end_ge_hole) begin
      if (cmp_s2_q.has_next && !cmp_s2_q.end_ge_next_hole) begin
        new_fill = cmp_s2_q.end_gt_next ? val_s2_q.last_end : val_s2_q.next_start;
      end else if (cmp_s2_q.overflow || cmp_s2_q.end_gt_expected) begin
        new_fill = val_s2_q.last_end;
      end else if (cmp_s2_q.tail_held) begin
        new_fill = val_s2_q.tail_saved;
      end else begin
        new_fill = val_s2_q.expected;
      end
    end
  end


  // The cut-through start is offered without the output's idle, which arrives late from jfh_out,
  // and jfh_out takes it only while idle, as this stage does for its own decision. The in-order
  // class is formed here from the rule class without the idle-dependent wait of an append, and
  // the header's trim is the in-order trim, the only one an offered frame has.
  assign cut_ready = !RECOVERY && (klass_rule == CLASS_IN_ORDER) && !cmp_s2_q.head_held &&
      !cmp_s2_q.tail_held && !(lane_decide_ended_s2 && !lane_decide_good_s2) &&
      cmp_s2_q.backlog_zero && !lane_decide_cut_busy;
  assign start_ready = valid_s2_q && cut_ready && !record_open;
  assign trim_cut = cmp_s2_q.started ? val_s2_q.trim_frontier : '0;

  // only decisions that will write the table hold back others of the feed
  assign decide_lane_write_s2 = valid_s2_q && ((klass == CLASS_ADOPT_BEAT) ||
      (klass == CLASS_SESSION) || (klass == CLASS_BEAT) || (klass == CLASS_IN_ORDER) ||
      (klass == CLASS_FILL) || (klass == CLASS_APPEND));
  assign decide_lane_feed_s2 = val_s2_q.hdr.feed;
  assign decide_lane_line_s2 = line_s2_q;

  // cut-through start
  assign arb_out_ct_start = start_ready;
  assign decide_lane_ct_take = start_ready && out_arb_idle;
  always_comb begin
    arb_out_ct_hdr = '0;
    arb_out_ct_hdr.kind = SEG_FRAME;
    arb_out_ct_hdr.feed = val_s2_q.hdr.feed;
    arb_out_ct_hdr.seq = val_s2_q.hdr.seq;
    arb_out_ct_hdr.count = val_s2_q.hdr.count;
    arb_out_ct_hdr.trim = trim_cut;
    arb_out_ct_hdr.area_len = val_s2_q.hdr.area_len;
    arb_out_ct_hdr.timestamp = val_s2_q.hdr.timestamp;
    arb_out_ct_hdr.buffered = 1'b0;
  end

  // page reservation for every buffered frame or marker
  logic buffer_decision;
  logic marker;
  assign buffer_decision = ((klass == CLASS_IN_ORDER) && !would_cut) || (klass == CLASS_FILL) ||
      (klass == CLASS_APPEND) || (klass == CLASS_BEAT) || (klass == CLASS_SESSION);
  assign arb_gb_rsv_valid = valid_s2_q && buffer_decision;
  assign arb_gb_rsv.feed = val_s2_q.hdr.feed;
  assign marker = (klass == CLASS_BEAT) || ((klass == CLASS_SESSION) && cmp_s2_q.beat);
  assign arb_gb_rsv.pages = marker ? RSV_W'(1) : frame_pages(val_s2_q.hdr.area_len);

  // decision stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      line_s3_q <= line_s2_q;
      klass_s3_q <= record_wait ? CLASS_DEFER : klass;
      duplicate_s3_q <= klass_counted == CLASS_DUP;
      cut_s3_q <= cut;
      rsv_s3_q <= buffer_decision;
      trim_s3_q <= record_wait ? '0 : trim;
      idle_s3_q <= cmp_s2_q.backlog_live_zero && out_arb_idle && !lane_decide_cut_busy;
      abandon_s3_q <= wait_abandon;
      new_fill_s3_q <= new_fill;
      cmp_s3_q <= cmp_s2_q;
      val_s3_q <= val_s2_q;
      pages_s3_q <= arb_gb_rsv.pages;
    end
  end

  // outcome, with the reservation answer
  // A refusal marks the committed head hole as declared lost. A refused frame or heartbeat that
  // reveals a hole still opens it, and N moves to its start. No buffered frame or marker ends
  // that hole, so it is opened only behind no hole or a head hole already declared lost, and
  // every close carries the kept holes as explicit ranges. It is declared lost at once.
  // A refused session change still changes the session at its END good.
  logic refused;
  logic reveal;
  logic session_refused;
  logic commit_now;
  logic taking;
  logic hold_refused;
  assign refused = rsv_s3_q && !gb_arb_rsv_ok;
  assign reveal = refused && cmp_s3_q.hole_room &&
      (((klass_s3_q == CLASS_APPEND) && cmp_s3_q.start_gt_expected) || (klass_s3_q == CLASS_BEAT));

  // A refused frame whose hole opens with nothing of the feed buffered and the output idle is
  // kept in its line buffer, uncounted, and decided again once the hole's GAP is out. The line
  // buffer steers its next table read as if the frame were done, to keep the reservation answer
  // off that path.
  assign hold_refused = reveal && (klass_s3_q == CLASS_APPEND) && idle_s3_q &&
      !cmp_s3_q.refused_wait && !(lane_decide_ended_s3 && !lane_decide_good_s3);
  assign session_refused = refused && (klass_s3_q == CLASS_SESSION);
  assign commit_now = lane_decide_ended_s3;
  assign taking = !refused && ((klass_s3_q == CLASS_IN_ORDER) || (klass_s3_q == CLASS_FILL) ||
                               (klass_s3_q == CLASS_APPEND) || (klass_s3_q == CLASS_SESSION) ||
                               (klass_s3_q == CLASS_BEAT) || (klass_s3_q == CLASS_ADOPT_BEAT));

  assign decide_lane_valid_s3 = valid_s3_q;
  assign decide_lane_feed_s3 = val_s3_q.hdr.feed;
  assign decide_lane_line_s3 = line_s3_q;
  assign decide_lane_defer_s3 = valid_s3_q && ((klass_s3_q == CLASS_DEFER) || hold_refused);
  assign decide_lane_done_s3 = valid_s3_q && (klass_s3_q != CLASS_DEFER) && !hold_refused;
  assign decide_lane_wait_s3 = valid_s3_q && hold_refused;
  assign decide_lane_advance_s3 = valid_s3_q && (klass_s3_q != CLASS_DEFER);
  assign decide_lane_kind_s3 = refused ? KIND_DROP :
      cut_s3_q ? KIND_CUT : rsv_s3_q ? KIND_BUF : KIND_DROP;
  assign decide_lane_list_s3 = (klass_s3_q == CLASS_FILL) ? LIST_FILL : LIST_BUF;
  assign decide_lane_epoch_s3 = (klass_s3_q == CLASS_SESSION) ? !val_s3_q.epoch : val_s3_q.epoch;
  assign decide_lane_marker_s3 = (klass_s3_q == CLASS_BEAT) ||
      ((klass_s3_q == CLASS_SESSION) && cmp_s3_q.beat);
  assign decide_lane_pages_s3 = pages_s3_q;
  assign decide_lane_hold_s3 = valid_s3_q && (taking || reveal || session_refused) && !commit_now;

  // table write
  assign decide_feed_valid_s3 = valid_s3_q && (refused || taking);
  always_comb begin
    decide_feed_update_s3 = '0;
    decide_feed_update_s3.line = '0;
    decide_feed_update_s3.lane = LANE_W'(LANE);
    decide_feed_update_s3.ended = commit_now;
    decide_feed_update_s3.good = lane_decide_good_s3;
    decide_feed_update_s3.session = val_s3_q.hdr.session;
    decide_feed_update_s3.range = {val_s3_q.hdr.seq, val_s3_q.last_end};
    decide_feed_update_s3.cut = cut_s3_q;
    decide_feed_update_s3.buffered = rsv_s3_q && !refused;
    decide_feed_update_s3.hole = {val_s3_q.expected, val_s3_q.hdr.seq};
    decide_feed_update_s3.lose = refused;
    decide_feed_update_s3.lose_head = refused;
    case ((refused && !reveal && !session_refused) ? CLASS_DROP : klass_s3_q)
      CLASS_ADOPT_BEAT: begin
        decide_feed_update_s3.adopt = 1'b1;
        decide_feed_update_s3.write_expected = 1'b1;
        decide_feed_update_s3.expected = val_s3_q.hdr.seq;
        decide_feed_update_s3.write_fill = 1'b1;
        decide_feed_update_s3.fill = val_s3_q.hdr.seq;
        decide_feed_update_s3.take_head = 1'b1;
        decide_feed_update_s3.take_tail = 1'b1;
      end
      // a refused change takes N to s, as its own range is not accepted
      CLASS_SESSION: begin
        decide_feed_update_s3.session_change = 1'b1;
        decide_feed_update_s3.take_head = 1'b1;
        decide_feed_update_s3.take_tail = 1'b1;
        decide_feed_update_s3.push_hole = cmp_s3_q.start_gt_one;
        decide_feed_update_s3.hole = {SEQ_ONE, val_s3_q.hdr.seq};
        if (refused) begin
          decide_feed_update_s3.range.last_end = val_s3_q.hdr.seq;
        end
      end
      CLASS_BEAT: begin
        decide_feed_update_s3.write_expected = 1'b1;
        decide_feed_update_s3.expected = val_s3_q.hdr.seq;
        decide_feed_update_s3.push_hole = 1'b1;
        decide_feed_update_s3.take_tail = 1'b1;
      end
      CLASS_IN_ORDER: begin
        decide_feed_update_s3.adopt = !cmp_s3_q.started;
        decide_feed_update_s3.write_expected = 1'b1;
        decide_feed_update_s3.expected = val_s3_q.last_end;
        decide_feed_update_s3.write_fill = 1'b1;
        decide_feed_update_s3.fill = val_s3_q.last_end;
        decide_feed_update_s3.take_head = 1'b1;
        decide_feed_update_s3.take_tail = 1'b1;
      end
      // a live fill that ends past N closes every hole and moves N, so it locks both ends
      CLASS_FILL: begin
        decide_feed_update_s3.write_fill = 1'b1;
        decide_feed_update_s3.fill = new_fill_s3_q;
        if (cmp_s3_q.has_hole && cmp_s3_q.end_ge_hole) begin
          decide_feed_update_s3.pop_holes = (cmp_s3_q.has_next && cmp_s3_q.end_ge_next_hole) ?
              HOLE_COUNT_W'(2) : HOLE_COUNT_W'(1);
        end
        decide_feed_update_s3.fill_to_expected = cmp_s3_q.has_hole && cmp_s3_q.end_ge_hole &&
            (!cmp_s3_q.has_next || cmp_s3_q.end_ge_next_hole) && !cmp_s3_q.overflow &&
            !cmp_s3_q.end_gt_expected;
        decide_feed_update_s3.take_head = 1'b1;
        decide_feed_update_s3.fill_list = 1'b1;
        decide_feed_update_s3.write_expected = cmp_s3_q.end_gt_expected;
        decide_feed_update_s3.expected = val_s3_q.last_end;
        decide_feed_update_s3.take_tail = cmp_s3_q.end_gt_expected;
      end
      CLASS_APPEND: begin
        decide_feed_update_s3.write_expected = 1'b1;
        decide_feed_update_s3.expected = refused ? val_s3_q.hdr.seq : val_s3_q.last_end;
        decide_feed_update_s3.push_hole = cmp_s3_q.start_gt_expected;
        decide_feed_update_s3.take_tail = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // counter events of the decided line
  always_comb begin
    decide_csr_evt_s3 = '0;
    if (valid_s3_q) begin
      decide_csr_evt_s3.duplicate = duplicate_s3_q;
      decide_csr_evt_s3.overflow  = (refused && !hold_refused) || abandon_s3_q;
      decide_csr_evt_s3.trimmed   = refused ? '0 : trim_s3_q;
    end
  end

endmodule
