module jfh_arb_feed
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
#(
    parameter int FEED = 0
) (
    input logic clk,
    input logic rst_n,

    // only enable and pair matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_feed_cfg_t csr_feed_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          csr_feed_clear,

    input logic            lane_feed_update_valid_s3,
    input jfh_arb_update_t lane_feed_update_s3,

    input logic         [NRX-1:0] lane_feed_end_valid,
    input jfh_arb_end_t [NRX-1:0] lane_feed_end,
    input logic         [NRX-1:0] line_feed_done_valid,
    input jfh_arb_end_t [NRX-1:0] line_feed_done,

    input logic                   tab_feed_loss_take,
    input logic                   tab_feed_loss_epoch,
    input seq_t                   tab_feed_loss_first,
    input logic                   tab_feed_loss_sent,
    input logic                   gb_arb_loss_pending,
    input logic                   gb_arb_hole_valid,
    input jfh_hole_t              gb_arb_hole,
    input logic      [  LANE_W:0] gb_feed_drained,
    input logic      [  LANE_W:0] gb_feed_retire_bad,
    input logic      [  LANE_W:0] gb_feed_retire_fill,
    input logic      [  LANE_W:0] gb_feed_retire_all,
    input seq_t                   gb_arb_drain_seq,
    input logic                   gb_arb_drain_epoch,
    input logic      [NPAIRS-1:0] gb_arb_pass_valid,
    input jfh_pass_t [NPAIRS-1:0] gb_arb_pass,

    input logic tab_feed_epoch_grant,
    input logic tab_feed_disable_grant,
    input logic tab_feed_decide_busy,
    input logic tab_feed_read_busy,
    input logic tab_feed_write_busy,

    output jfh_arb_feed_t               feed_tab_state,
    output logic                        feed_tab_loss_match,
    output logic                        feed_tab_report_pending,
    output logic                        feed_tab_written,
    output seq_t                        feed_tab_frontier,
    output seq_t                        feed_tab_hole_end,
    output logic                        feed_tab_epoch_pending,
    output logic                        feed_tab_epoch_joined,
    output logic                        feed_tab_epoch_ready,
    output logic                        feed_tab_disable_pending,
    output logic                        feed_tab_update_dset_valid,
    output jfh_dset_t                   feed_tab_update_dset,
    output logic                        feed_tab_end_dset_valid,
    output logic           [LANE_W-1:0] feed_tab_end_dset_lane,
    output jfh_dset_t                   feed_tab_end_dset,
    output jfh_feed_view_t              arb_feed_view,
    output jfh_hole_evt_t               arb_rec_hole_evt
);

  localparam seq_t SEQ_ONE = seq_t'(1);

  jfh_arb_feed_t cur_q;
  jfh_arb_feed_t nx;
  logic epoch_pending_q;
  logic disable_pending_q;
  logic disable_sent_q;
  logic epoch_set;
  logic disable_set;
  logic [BACKLOG_W-1:0] unjoined_q;
  logic [BACKLOG_W-1:0] unjoined_next;
  logic [BACKLOG_W-1:0] appends_q;
  logic [BACKLOG_W-1:0] appends_next;
  logic [BACKLOG_W-1:0] epoch_wait_q;
  logic [BACKLOG_W-1:0] epoch_wait_next;
  logic [LANE_W:0] append_retires;
  logic epoch_unbuffered_q;
  logic epoch_unbuffered_set;
  jfh_hole_evt_t evt;
  logic [HOLE_PTR_W-1:0] slot;
  logic [HOLE_COUNT_W-1:0] committed_count;
  jfh_arb_update_t upd;
  logic [1:0] aborted_add;
  logic head_end;
  logic head_good;
  logic tail_end;
  logic tail_good;
  seq_t hole_end;
  logic unkept_passed;
  logic unkept_clear;
  logic [BACKLOG_W-1:0] unkept_q;
  logic [BACKLOG_W-1:0] unkept_next;
  logic [BACKLOG_W-1:0] old_unkept_q;
  logic [BACKLOG_W-1:0] old_unkept_next;
  seq_t kept_hi_q;
  seq_t kept_hi_next;
  seq_t base_q;
  seq_t base_next;
  logic base_epoch_q;
  logic base_epoch_next;
  logic [BACKLOG_W:0] recovered_q;
  logic [BACKLOG_W:0] recovered_next;
  logic convert_all;
  logic pass_valid;
  logic pass_pair_valid_q;
  jfh_pass_t pass;
  logic pass_current;
  logic pass_beyond;
  logic pass_entry_beyond;
  logic pass_gap_beyond;
  logic pass_after_base;
  logic pass_dropped;
  logic pass_recovered;
  logic report_valid_q;
  logic report_ready_q;
  logic report_epoch_q;
  jfh_arb_range_t report_q;
  logic report_arrive;
  logic report_present;
  logic report_ready;
  logic report_apply;
  logic [HOLE_COUNT_W-1:0] report_count;
  logic [HOLE_PTR_W-1:0] report_slot;
  logic report_epoch;
  jfh_arb_range_t report;
  seq_t report_first;

  assign upd = lane_feed_update_s3;

  // A hole report waits for the END of a fill that holds the head lock, and then while a
  // decision of the feed is between its table read and its write, keeping new decisions from
  // firing, so every decision and every fill sees it or comes wholly before it. It starts no
  // lower than F, because a fill decided before it may have passed its start.
  assign report_arrive = gb_arb_hole_valid && (gb_arb_hole.feed == feed_t'(FEED));
  assign report_present = report_arrive || report_valid_q;
  assign report_ready = report_present && !cur_q.head.valid;
  assign report = report_arrive ? {gb_arb_hole.first, gb_arb_hole.last_end} : report_q;
  assign report_epoch = report_arrive ? gb_arb_hole.epoch : report_epoch_q;
  // A report also waits out a loss taken in its cycle, which keeps the loss's table match off
  // the report's path.
  assign report_apply = report_ready && !tab_feed_write_busy && !tab_feed_loss_take &&
      (report_ready_q || !tab_feed_read_busy);
  assign report_first = seq_before(
      report.first, feed_tab_frontier
  ) ? feed_tab_frontier : report.first;

  // frontier and head gap of the current state
  assign feed_tab_frontier = (cur_q.started && (gb_arb_drain_epoch == cur_q.epoch) && seq_before(
      cur_q.fill, gb_arb_drain_seq
  )) ? gb_arb_drain_seq : cur_q.fill;
  assign committed_count = cur_q.hole_count - HOLE_COUNT_W'(cur_q.tail.valid && cur_q.tail.pushed);
  assign feed_tab_hole_end = cur_q.holes[cur_q.hole_head].last_end;
  assign hole_end = cur_q.holes[cur_q.hole_head].last_end;

  // Every hole past the FIFO lies before gap_hi, and only a fill moves F_fill past one the drain
  // has not reported, so once F_fill reaches gap_hi with the locks free all of them were filled.
  // A disabled feed leaves them to the drain, whose GAP events may still be on their way.
  assign unkept_passed = cur_q.overflow && (unkept_q != '0) && (cur_q.hole_count == '0) &&
      !cur_q.head.valid && !cur_q.tail.valid && !cur_q.closed && seq_at_or_before(
      cur_q.gap_hi, cur_q.fill
  );

  // drain progress over the feed's buffered list
  // Holes past the FIFO are told apart by position. Every hole taken into the FIFO or counted
  // out ends at or before kept_hi, and every hole still counted in unkept ends after it, so a
  // list frame or GAP that first reaches past base and past kept_hi ends such a hole.
  // the pass of the feed's pair is registered here, off the pair select of the configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_pair_valid_q <= 1'b0;
    end else begin
      pass_pair_valid_q <= gb_arb_pass_valid[csr_feed_cfg.pair] && !csr_feed_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (gb_arb_pass_valid[csr_feed_cfg.pair]) begin
      pass <= gb_arb_pass[csr_feed_cfg.pair];
    end
  end

  assign pass_valid = pass_pair_valid_q && (pass.feed == feed_t'(FEED));
  assign pass_current = pass.epoch == cur_q.epoch;
  assign pass_after_base = (base_epoch_q != pass.epoch) || seq_before(base_q, pass.last_end);
  assign pass_entry_beyond = ((base_epoch_q != pass.epoch) || seq_before(
      base_q, pass.first
  )) && seq_before(
      kept_hi_q, pass.first
  );
  // a loss range is always a kept hole
  assign pass_gap_beyond = !pass.loss && pass_after_base && seq_before(kept_hi_q, pass.last_end);
  assign pass_beyond = (pass.kind == PASS_ENTRY) ? pass_entry_beyond : pass_gap_beyond;

  // a declaration applies only to the committed head hole of its epoch; each feed compares its
  // own entry so the serial compares do not sit behind the feed multiplexer
  logic loss_from_start;
  logic loss_before_end;
  assign loss_from_start = seq_at_or_before(
      cur_q.holes[cur_q.hole_head].first, tab_feed_loss_first
  );
  assign loss_before_end = seq_before(tab_feed_loss_first, hole_end);
  assign feed_tab_loss_match = (committed_count != '0) && (tab_feed_loss_epoch == cur_q.epoch) &&
      loss_from_start && loss_before_end;

  // lock holders reaching their end
  always_comb begin
    head_end  = 1'b0;
    head_good = 1'b0;
    tail_end  = 1'b0;
    tail_good = 1'b0;
    for (int l = 0; l < NRX; l++) begin
      if (lane_feed_end_valid[l] && (lane_feed_end[l].feed == feed_t'(FEED))) begin
        if (cur_q.head.valid && (cur_q.head.line == LINE_W'(l))) begin
          head_end  = 1'b1;
          head_good = lane_feed_end[l].good;
        end
        if (cur_q.tail.valid && (cur_q.tail.line == LINE_W'(l))) begin
          tail_end  = 1'b1;
          tail_good = lane_feed_end[l].good;
        end
      end
    end
  end

  function automatic logic [HOLE_PTR_W-1:0] hole_slot(input logic [HOLE_PTR_W-1:0] head,
                                                      input logic [HOLE_COUNT_W-1:0] count);
    logic [HOLE_PTR_W:0] sum;
    sum = {1'b0, head} + (HOLE_PTR_W + 1)'(count);
    if (sum >= (HOLE_PTR_W + 1)'(HOLE_DEPTH)) begin
      sum = sum - (HOLE_PTR_W + 1)'(HOLE_DEPTH);
    end
    return sum[HOLE_PTR_W-1:0];
  endfunction

  function automatic logic [HOLE_PTR_W-1:0] hole_next(input logic [HOLE_PTR_W-1:0] head);
    return (head == HOLE_PTR_W'(HOLE_DEPTH - 1)) ? '0 : HOLE_PTR_W'(head + 1'b1);
  endfunction

  logic [HOLE_PTR_W-1:0] second_slot;
  assign second_slot = hole_next(cur_q.hole_head);

  // next state
  always_comb begin
    nx = cur_q;
    evt = '0;
    aborted_add = '0;
    epoch_set = 1'b0;
    epoch_unbuffered_set = 1'b0;
    disable_set = 1'b0;
    feed_tab_update_dset_valid = 1'b0;
    feed_tab_update_dset = '0;
    feed_tab_end_dset_valid = 1'b0;
    feed_tab_end_dset_lane = cur_q.tail.lane;
    feed_tab_end_dset = '0;
    slot = '0;
    unkept_next = unkept_q;
    old_unkept_next = old_unkept_q;
    kept_hi_next = kept_hi_q;
    base_next = base_q;
    base_epoch_next = base_epoch_q;
    recovered_next = recovered_q;
    convert_all = 1'b0;
    pass_dropped = 1'b0;
    pass_recovered = 1'b0;

    // a hole past the FIFO ends when the drain passes it, covered by fills or with its GAP, and
    // the old epoch's holes past the FIFO end with its GAPs, or as passed at its SES
    if (pass_valid) begin
      if (pass_current) begin
        if (pass_beyond && (unkept_q != '0)) begin
          unkept_next = unkept_q - 1'b1;
          kept_hi_next = (pass.kind == PASS_ENTRY) ? pass.first : pass.last_end;
          pass_dropped = pass.kind == PASS_GAP;
          pass_recovered = pass.kind == PASS_ENTRY;
        end
      end else if ((pass.kind == PASS_GAP) && !pass.loss && (old_unkept_q != '0)) begin
        old_unkept_next = old_unkept_q - 1'b1;
        pass_dropped = 1'b1;
      end else if (pass.kind == PASS_SES) begin
        recovered_next  = recovered_next + (BACKLOG_W + 1)'(old_unkept_q);
        old_unkept_next = '0;
      end
      if (pass.kind == PASS_SES) begin
        base_next = SEQ_ONE;
        base_epoch_next = !pass.epoch;
      end else if (pass_after_base) begin
        base_next = pass.last_end;
        base_epoch_next = pass.epoch;
      end
    end

    // head lock end
    if (head_end) begin
      if (head_good) begin
        if (cur_q.head.popped != '0) begin
          nx.hole_head = hole_slot(nx.hole_head, cur_q.head.popped);
          nx.hole_count = nx.hole_count - cur_q.head.popped;
          evt.filled = 1'b1;
          recovered_next = recovered_next + (BACKLOG_W + 1)'(cur_q.head.popped - 1'b1);
        end
      end else begin
        nx.fill = cur_q.head.saved_fill;
        // a fill alone, as a frame that holds both locks is counted at the tail
        if (!(tail_end && cur_q.tail.valid && (cur_q.tail.line == cur_q.head.line))) begin
          aborted_add = aborted_add + 1'b1;
        end
      end
      nx.head = '0;
    end

    // tail lock end
    if (tail_end) begin
      if (tail_good) begin
        if (cur_q.tail.session_change) begin
          evt.dropped = HOLE_CNT_W'(nx.hole_count);
          nx.session = cur_q.tail.session;
          nx.epoch = !nx.epoch;
          nx.hole_count = '0;
          nx.overflow = 1'b0;
          old_unkept_next = unkept_next;
          unkept_next = '0;
          kept_hi_next = cur_q.tail.range.first;
          nx.expected = cur_q.tail.range.last_end;
          nx.fill = cur_q.tail.range.last_end;
          nx.gap_hi = cur_q.tail.range.last_end;
          if (cur_q.tail.unlisted) begin
            nx.holes[nx.hole_head] = {SEQ_ONE, cur_q.tail.range.first};
            nx.hole_lose[nx.hole_head] = cur_q.tail.refused;
            nx.hole_count = HOLE_COUNT_W'(1);
            nx.fill = SEQ_ONE;
            nx.gap_hi = cur_q.tail.range.first;
            evt.opened = 1'b1;
          end
          epoch_set = 1'b1;
          epoch_unbuffered_set = cur_q.tail.refused;
        end else begin
          evt.opened = cur_q.tail.pushed || cur_q.tail.unlisted;
          if (cur_q.tail.pushed) begin
            kept_hi_next = cur_q.tail.range.first;
          end
          if (cur_q.tail.unlisted) begin
            if (unkept_next == '0) begin
              kept_hi_next = cur_q.tail.saved_expected;
            end
            unkept_next = unkept_next + 1'b1;
          end
          // A live fill that moved N covered every open hole. Its range lies on the fill list, so
          // the buffered list breaks at N with no hole there.
          if (cur_q.tail.fill_list) begin
            convert_all  = 1'b1;
            unkept_next  = '0;
            kept_hi_next = cur_q.tail.range.last_end;
          end

          // a fill that closed the last hole stopped at the saved N
          if (!cur_q.tail.pushed && !nx.overflow && (nx.fill == cur_q.tail.saved_expected) &&
              ((nx.hole_count - nx.head.popped) == '0)) begin
            nx.fill = nx.expected;
          end
          if (cur_q.tail.cut) begin
            feed_tab_end_dset_valid = 1'b1;
            feed_tab_end_dset = '{
                feed: feed_t'(FEED),
                epoch: nx.epoch,
                seq: cur_q.tail.range.last_end
            };
          end
        end
      end else if (!cur_q.tail.session_change) begin
        nx.expected = cur_q.tail.saved_expected;
        nx.gap_hi   = cur_q.tail.saved_gap_hi;
        nx.overflow = cur_q.tail.saved_overflow;
        if (cur_q.tail.pushed) begin
          nx.hole_count = nx.hole_count - 1'b1;
        end
        if (cur_q.tail.moved_fill) begin
          nx.fill = cur_q.tail.saved_fill;
        end
        // a feed is cleared at enable, so a first frame's session is undone to zero
        if (cur_q.tail.first_frame) begin
          nx.started = 1'b0;
          nx.session = '0;
        end
      end
      nx.tail = '0;
    end

    // buffered frames that ended bad and have not retired, which the idle test of a refused
    // frame leaves out because they leave no record; a heartbeat that starts the feed has none
    if (tail_end && !tail_good && !cur_q.tail.cut && !cur_q.tail.refused &&
        !(cur_q.tail.first_frame && (cur_q.tail.range.first == cur_q.tail.range.last_end))) begin
      aborted_add = aborted_add + 1'b1;
    end
    if (lane_feed_update_valid_s3 && upd.buffered && upd.ended && !upd.good) begin
      aborted_add = aborted_add + 1'b1;
    end

    // decision write
    // A refusal declares the oldest committed hole not yet declared, also when its frame has
    // already ended bad. It is marked ahead of any push, which sets the mark of its own slot. A
    // hole past the FIFO is no head gap yet, so a refusal with every kept hole declared declares
    // nothing.
    if (lane_feed_update_valid_s3 && upd.lose_head) begin
      if ((committed_count != '0) && !cur_q.hole_lose[cur_q.hole_head]) begin
        nx.hole_lose[cur_q.hole_head] = 1'b1;
      end else if ((committed_count > HOLE_COUNT_W'(1)) && !cur_q.hole_lose[second_slot]) begin
        nx.hole_lose[second_slot] = 1'b1;
      end
    end
    if (lane_feed_update_valid_s3) begin
      if (upd.buffered) begin
        nx.backlog = nx.backlog + 1'b1;
      end
      if (upd.fill_list) begin
        nx.fill_pending = nx.fill_pending + 1'b1;
        nx.fill_lane = upd.lane;
      end
      if (!upd.ended || upd.good) begin
        if (upd.adopt) begin
          nx.started = 1'b1;
          nx.session = upd.session;
          feed_tab_update_dset_valid = 1'b1;
          feed_tab_update_dset = '{feed: feed_t'(FEED), epoch: nx.epoch, seq: upd.range.first};
        end
        if (upd.cut && upd.ended) begin
          feed_tab_update_dset_valid = 1'b1;
          feed_tab_update_dset = '{
              feed: feed_t'(FEED),
              epoch: nx.epoch,
              seq: upd.range.last_end
          };
        end

        // locks keep the values they replace
        if (!upd.ended && upd.take_head) begin
          nx.head.valid = 1'b1;
          nx.head.line = upd.line;
          nx.head.range = upd.range;
          nx.head.saved_fill = nx.fill;
          nx.head.popped = upd.pop_holes;
        end
        if (!upd.ended && upd.take_tail) begin
          nx.tail.valid = 1'b1;
          nx.tail.line = upd.line;
          nx.tail.lane = upd.lane;
          nx.tail.range = upd.range;
          nx.tail.saved_expected = nx.expected;
          nx.tail.saved_gap_hi = nx.gap_hi;
          nx.tail.saved_fill = nx.fill;
          nx.tail.saved_overflow = nx.overflow;
          nx.tail.moved_fill = upd.write_fill;
          // the new epoch's first hole stays out of the FIFO, and out of the view, until END good
          nx.tail.pushed = upd.push_hole && !upd.session_change;
          nx.tail.unlisted = upd.push_hole && upd.session_change;
          nx.tail.first_frame = upd.adopt;
          nx.tail.cut = upd.cut;
          nx.tail.session_change = upd.session_change;
          nx.tail.refused = upd.lose;
          nx.tail.fill_list = upd.fill_list;
          nx.tail.session = upd.session;
        end

        if (upd.session_change) begin
          if (upd.ended) begin
            evt.dropped = HOLE_CNT_W'(nx.hole_count);
            nx.session = upd.session;
            nx.epoch = !nx.epoch;
            nx.hole_count = '0;
            nx.overflow = 1'b0;
            old_unkept_next = unkept_next;
            unkept_next = '0;
            kept_hi_next = upd.range.first;
            nx.expected = upd.range.last_end;
            nx.fill = upd.range.last_end;
            nx.gap_hi = upd.range.last_end;
            if (upd.push_hole) begin
              nx.holes[nx.hole_head] = upd.hole;
              nx.hole_lose[nx.hole_head] = upd.lose;
              nx.hole_count = HOLE_COUNT_W'(1);
              nx.fill = SEQ_ONE;
              nx.gap_hi = upd.range.first;
              evt.opened = 1'b1;
            end
            epoch_set = 1'b1;
            epoch_unbuffered_set = upd.lose;
          end
        end else begin
          if (upd.push_hole) begin
            // Once a hole is missing from the FIFO, later holes would jump it. A refused frame
            // opens its hole only when no hole past the FIFO is left to jump.
            if (((nx.hole_count == HOLE_COUNT_W'(HOLE_DEPTH)) || nx.overflow) && !upd.lose) begin
              nx.overflow = 1'b1;
              nx.tail.pushed = 1'b0;
              nx.tail.unlisted = !upd.ended;
              evt.opened = upd.ended;
              if (upd.ended) begin
                if (unkept_next == '0) begin
                  kept_hi_next = upd.hole.first;
                end
                unkept_next = unkept_next + 1'b1;
              end
            end else begin
              slot = hole_slot(nx.hole_head, nx.hole_count);
              nx.holes[slot] = upd.hole;
              nx.hole_lose[slot] = upd.lose;
              nx.hole_count = nx.hole_count + 1'b1;
              evt.opened = upd.ended;
              if (upd.ended) begin
                kept_hi_next = upd.hole.last_end;
              end
            end
            nx.gap_hi = upd.hole.last_end;
          end
          // a fill closing two holes reports the second as a recovery on the next cycle
          if ((upd.pop_holes != '0) && upd.ended) begin
            nx.hole_head = hole_slot(nx.hole_head, upd.pop_holes);
            nx.hole_count = nx.hole_count - upd.pop_holes;
            evt.filled = 1'b1;
            recovered_next = recovered_next + (BACKLOG_W + 1)'(upd.pop_holes - 1'b1);
          end
          if (upd.write_expected) begin
            nx.expected = upd.expected;
          end
          if (upd.ended && upd.fill_list && upd.write_expected) begin
            convert_all  = 1'b1;
            unkept_next  = '0;
            kept_hi_next = upd.range.last_end;
          end
          // the tail lock may have ended since the decision read it
          if (upd.write_fill) begin
            nx.fill = !upd.fill_to_expected ? upd.fill :
                nx.tail.valid ? nx.tail.saved_expected : nx.expected;
          end
        end
      end
    end

    report_count = nx.hole_count;
    report_slot  = nx.hole_head;

    // declared loss of the head gap, and its GAP until it has been handed to the output
    if (!tab_feed_loss_sent && !gb_arb_loss_pending) begin
      nx.loss_unsent = 1'b0;
    end
    if (tab_feed_loss_take && (committed_count != '0)) begin
      evt.dropped = evt.dropped + 1'b1;
      nx.loss_unsent = 1'b1;
      nx.hole_head = hole_next(nx.hole_head);
      nx.hole_count = nx.hole_count - 1'b1;
      if (nx.hole_count != '0) begin
        nx.fill = nx.holes[nx.hole_head].first;
      end else if (nx.overflow) begin
        nx.fill = hole_end;
      end else if (nx.tail.valid) begin
        nx.fill = nx.tail.saved_expected;
      end else begin
        nx.fill = nx.expected;
      end
    end

    // Every hole past the FIFO lies before gap_hi, and they all count as recovered once F_fill
    // reaches it. The count waits for a cycle with no drain event or decision of the feed, and
    // kept_hi moves to F_fill, past any break of the buffered list that fills covered.
    unkept_clear = unkept_passed && !pass_valid && !lane_feed_update_valid_s3;
    if (unkept_clear) begin
      convert_all  = 1'b1;
      unkept_next  = '0;
      kept_hi_next = cur_q.fill;
    end

    // backlog and fill ownership
    nx.backlog = nx.backlog - BACKLOG_W'(gb_feed_drained) - BACKLOG_W'(gb_feed_retire_bad);
    nx.aborted = nx.aborted + BACKLOG_W'(aborted_add);
    nx.aborted = (nx.aborted > BACKLOG_W'(gb_feed_retire_bad)) ?
        nx.aborted - BACKLOG_W'(gb_feed_retire_bad) : '0;
    nx.fill_pending = nx.fill_pending - $bits(nx.fill_pending)'(gb_feed_retire_fill);
    nx.fill_owned = nx.fill_pending != '0;
    // Holes are kept again once the backlog has drained. The drain events of the holes past the
    // FIFO that fills passed trail the backlog, so the flag also waits for them.
    if (nx.overflow && (nx.backlog == '0) && (nx.hole_count == '0) && !nx.tail.valid &&
        (unkept_next == '0)) begin
      nx.overflow = 1'b0;
    end

    // line progress
    for (int k = 0; k < 2; k++) begin
      if (line_feed_done_valid[2*csr_feed_cfg.pair+k] &&
          (line_feed_done[2*csr_feed_cfg.pair+k].feed == feed_t'(FEED)) &&
          line_feed_done[2*csr_feed_cfg.pair+k].good) begin
        nx.progress_valid[k] = 1'b1;
        nx.progress[k] = line_feed_done[2*csr_feed_cfg.pair+k].seq;
      end
    end

    // frames decided into the buffer that have not joined their list yet
    unjoined_next = unjoined_q - BACKLOG_W'(gb_feed_retire_all);
    if (lane_feed_update_valid_s3 && upd.buffered) begin
      unjoined_next = unjoined_next + 1'b1;
    end

    // Appends retire in decision order, so after a session change that was not buffered the old
    // epoch's appends have all joined once as many appends have retired as were unjoined then.
    append_retires = gb_feed_retire_all - gb_feed_retire_fill;
    appends_next = appends_q - BACKLOG_W'(append_retires);
    epoch_wait_next = (epoch_wait_q > BACKLOG_W'(append_retires)) ?
        epoch_wait_q - BACKLOG_W'(append_retires) : '0;
    if (lane_feed_update_valid_s3 && upd.buffered && !upd.fill_list) begin
      appends_next = appends_next + 1'b1;
    end
    if (epoch_unbuffered_set) begin
      epoch_wait_next = appends_next;
    end

    // disable once no decision is in flight, the locks are free and every buffered frame has
    // joined its list
    // The drain ends a disable when the lists are empty, so a frame still on its way would be
    // stranded, and a fill not yet listed would be covered by the disable's GAP. The holes past
    // the FIFO stay counted until the drain passes them, with a GAP or covered by fills.
    // The disable waits for a session change's close and for a loss in this cycle, as the close
    // carries the kept holes left after both.
    if (!csr_feed_cfg.enable && nx.started && !nx.closed && !cur_q.head.valid &&
        !cur_q.tail.valid && !nx.head.valid && !nx.tail.valid && (unjoined_next == '0) &&
        !tab_feed_decide_busy && !tab_feed_loss_take && !epoch_pending_q && !epoch_set) begin
      nx.closed = 1'b1;
      evt.dropped = evt.dropped + HOLE_CNT_W'(nx.hole_count);
      nx.hole_count = '0;
      disable_set = 1'b1;
    end

    // hole found by the drain past the FIFO's depth, already counted when it was revealed
    // A fill still on its way to the buffer, a count of the holes as passed, or a disable can
    // make the report stale. A feed whose enable is clear leaves the hole to its close, which
    // keeps the close's own conditions off the report's path.
    if (report_apply && (report_epoch == nx.epoch) && csr_feed_cfg.enable && !cur_q.closed &&
        (report_count == '0) &&
        (unkept_next != '0) && seq_before(
            kept_hi_next, report.last_end
        ) && seq_before(
            feed_tab_frontier, report.last_end
        )) begin
      nx.holes[report_slot] = {report_first, report.last_end};
      nx.hole_lose[report_slot] = 1'b0;
      nx.hole_count = HOLE_COUNT_W'(1);
      unkept_next = unkept_next - 1'b1;
      kept_hi_next = report.last_end;
      if (seq_before(nx.gap_hi, report.last_end)) begin
        nx.gap_hi = report.last_end;
      end
    end

    // counter events of the drain's passes, one recovery a cycle
    evt.dropped = evt.dropped + HOLE_CNT_W'(pass_dropped);
    // A count of every hole past the FIFO as passed takes in the pass of its cycle, whose
    // recovery it includes. Only a GAP's loss is left out.
    if (convert_all) begin
      recovered_next = recovered_next + (BACKLOG_W + 1)'(unkept_q) - (BACKLOG_W + 1)'(pass_dropped);
    end else begin
      recovered_next = recovered_next + (BACKLOG_W + 1)'(pass_recovered);
    end
    if (!evt.filled && (recovered_q != '0)) begin
      evt.filled = 1'b1;
      recovered_next = recovered_next - 1'b1;
    end

    // the drain point over the feed's own frames, set by jfh_arb where it sets D
    if (feed_tab_end_dset_valid) begin
      base_next = feed_tab_end_dset.seq;
      base_epoch_next = feed_tab_end_dset.epoch;
    end
    if (feed_tab_update_dset_valid) begin
      base_next = feed_tab_update_dset.seq;
      base_epoch_next = feed_tab_update_dset.epoch;
    end
    nx.unkept = unkept_next != '0;

    if (csr_feed_clear) begin
      nx = '0;
      evt = '0;
      epoch_set = 1'b0;
      epoch_unbuffered_set = 1'b0;
      disable_set = 1'b0;
      unkept_next = '0;
      old_unkept_next = '0;
      kept_hi_next = '0;
      base_next = '0;
      base_epoch_next = 1'b0;
      recovered_next = '0;
    end
  end

  assign feed_tab_written = lane_feed_update_valid_s3 || tab_feed_loss_take || disable_set ||
      csr_feed_clear || report_ready;
  assign feed_tab_report_pending = report_valid_q;
  assign feed_tab_state = cur_q;
  assign feed_tab_epoch_pending = epoch_pending_q;
  assign feed_tab_epoch_joined = epoch_unbuffered_q;
  assign feed_tab_epoch_ready = !epoch_unbuffered_q || (epoch_wait_q == '0);
  assign feed_tab_disable_pending = disable_pending_q;

  // feed registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '0;
      epoch_pending_q <= 1'b0;
      disable_pending_q <= 1'b0;
      disable_sent_q <= 1'b0;
      unjoined_q <= '0;
      appends_q <= '0;
      epoch_wait_q <= '0;
      epoch_unbuffered_q <= 1'b0;
      report_valid_q <= 1'b0;
      report_ready_q <= 1'b0;
      unkept_q <= '0;
      old_unkept_q <= '0;
      kept_hi_q <= '0;
      base_q <= '0;
      base_epoch_q <= 1'b0;
      recovered_q <= '0;
    end else begin
      cur_q <= nx;
      unkept_q <= unkept_next;
      old_unkept_q <= old_unkept_next;
      kept_hi_q <= kept_hi_next;
      base_q <= base_next;
      base_epoch_q <= base_epoch_next;
      recovered_q <= recovered_next;
      unjoined_q <= csr_feed_clear ? '0 : unjoined_next;
      appends_q <= csr_feed_clear ? '0 : appends_next;
      epoch_wait_q <= csr_feed_clear ? '0 : epoch_wait_next;
      if (csr_feed_clear || tab_feed_epoch_grant) begin
        epoch_unbuffered_q <= 1'b0;
      end else if (epoch_unbuffered_set) begin
        epoch_unbuffered_q <= 1'b1;
      end
      disable_sent_q <= tab_feed_disable_grant && !csr_feed_clear;
      report_valid_q <= report_present && !report_apply && !csr_feed_clear && !disable_set;
      report_ready_q <= report_ready && !report_apply && !csr_feed_clear && !disable_set;
      if (csr_feed_clear) begin
        epoch_pending_q   <= 1'b0;
        disable_pending_q <= 1'b0;
      end else begin
        if (epoch_set) begin
          epoch_pending_q <= 1'b1;
        end else if (tab_feed_epoch_grant) begin
          epoch_pending_q <= 1'b0;
        end
        if (disable_set) begin
          disable_pending_q <= 1'b1;
        end else if (tab_feed_disable_grant) begin
          disable_pending_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report_arrive) begin
      report_q <= {gb_arb_hole.first, gb_arb_hole.last_end};
      report_epoch_q <= gb_arb_hole.epoch;
    end
  end

  // committed view, a lock's saved values hide its frame
  // The view is formed from the feed's registers and from the drain point registered here, which
  // gives the same values as registering the view from the next state. This keeps the frame end
  // events, which reach the next state late, off the view's serial compare.
  logic view_enabled_q;
  seq_t view_drain_seq_q;
  logic view_drain_epoch_q;
  seq_t committed_fill;
  logic [HOLE_COUNT_W-1:0] view_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_enabled_q <= 1'b0;
      view_drain_seq_q <= '0;
      view_drain_epoch_q <= 1'b0;
      arb_rec_hole_evt <= '0;
    end else begin
      view_enabled_q <= csr_feed_cfg.enable;
      view_drain_seq_q <= gb_arb_drain_seq;
      view_drain_epoch_q <= gb_arb_drain_epoch;
      arb_rec_hole_evt <= evt;
    end
  end

  always_comb begin
    committed_fill = cur_q.head.valid ? cur_q.head.saved_fill :
        (cur_q.tail.valid && cur_q.tail.moved_fill) ? cur_q.tail.saved_fill : cur_q.fill;
    view_count = cur_q.hole_count - HOLE_COUNT_W'(cur_q.tail.valid && cur_q.tail.pushed);
    arb_feed_view = '0;
    arb_feed_view.enabled = view_enabled_q;
    // A disable close can wait for the old epoch's drain, and jfh_gapbuf shows it busy only two
    // cycles after the grant, so the pending close and its grant count here.
    arb_feed_view.busy = cur_q.head.valid || cur_q.tail.valid || (cur_q.backlog != '0) ||
        (cur_q.fill_pending != '0) || disable_pending_q || disable_sent_q;
    arb_feed_view.started = cur_q.started && !(cur_q.tail.valid && cur_q.tail.first_frame);
    arb_feed_view.epoch = cur_q.epoch;
    arb_feed_view.session = (cur_q.tail.valid && cur_q.tail.first_frame) ? '0 : cur_q.session;
    arb_feed_view.expected = cur_q.tail.valid ? cur_q.tail.saved_expected : cur_q.expected;
    arb_feed_view.frontier = ((view_drain_epoch_q == cur_q.epoch) &&
                              seq_before(committed_fill, view_drain_seq_q)) ? view_drain_seq_q :
        committed_fill;
    arb_feed_view.hole_valid = view_count != '0;
    arb_feed_view.hole_end = cur_q.holes[cur_q.hole_head].last_end;
    arb_feed_view.hole_lose = (view_count != '0) && cur_q.hole_lose[cur_q.hole_head];
    arb_feed_view.gap_hi = cur_q.tail.valid ? cur_q.tail.saved_gap_hi : cur_q.gap_hi;
    arb_feed_view.hole_overflow = cur_q.tail.valid ? cur_q.tail.saved_overflow : cur_q.overflow;
    arb_feed_view.head_locked = cur_q.head.valid;
    arb_feed_view.tail_locked = cur_q.tail.valid;
    arb_feed_view.progress_valid = cur_q.progress_valid;
    arb_feed_view.progress = cur_q.progress;
  end

endmodule
