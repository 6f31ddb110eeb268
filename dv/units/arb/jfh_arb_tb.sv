module jfh_arb_tb;
  import jfh_pkg::*;
  import jfh_arb_tb_pkg::*;

  localparam int ERROR_LIMIT = 30;
  localparam int DSET_WINDOW = 12;
  localparam int MIN_FRAME_GAP = 6;

  logic                        clk;
  logic                        rst_n;

  jfh_feed_cfg_t  [NFEEDS-1:0] csr_feed_cfg;
  logic           [NFEEDS-1:0] csr_feed_clear;
  logic           [   NRX-1:0] rx_arb_early_valid;
  feed_t          [   NRX-1:0] rx_arb_early_feed;
  logic           [   NRX-1:0] rx_arb_hdr_valid;
  jfh_frame_hdr_t [   NRX-1:0] rx_arb_hdr;
  logic           [   NRX-1:0] rx_arb_word_valid;
  jfh_word_t      [   NRX-1:0] rx_arb_word;
  logic           [NPAIRS-1:0] arb_out_ct_start;
  jfh_seg_hdr_t   [NPAIRS-1:0] arb_out_ct_hdr;
  logic           [NPAIRS-1:0] arb_out_ct_valid;
  jfh_word_t      [NPAIRS-1:0] arb_out_ct_word;
  logic           [NPAIRS-1:0] out_arb_ct_ready;
  logic           [NPAIRS-1:0] out_arb_idle;
  logic           [NLANES-1:0] arb_gb_rsv_valid;
  jfh_rsv_req_t   [NLANES-1:0] arb_gb_rsv;
  logic           [NLANES-1:0] gb_arb_rsv_ok;
  logic           [NLANES-1:0] arb_gb_wr_hdr_valid;
  jfh_wr_hdr_t    [NLANES-1:0] arb_gb_wr_hdr;
  logic           [NLANES-1:0] gb_arb_wr_hdr_ready;
  logic           [NLANES-1:0] arb_gb_wr_word_valid;
  jfh_word_t      [NLANES-1:0] arb_gb_wr_word;
  logic           [NLANES-1:0] gb_arb_wr_word_ready;
  logic           [NLANES-1:0] gb_arb_retire_valid;
  jfh_retire_t    [NLANES-1:0] gb_arb_retire;
  logic           [NPAIRS-1:0] gb_arb_drained_valid;
  feed_t          [NPAIRS-1:0] gb_arb_drained_feed;
  seq_t           [NFEEDS-1:0] gb_arb_drain_seq;
  logic           [NFEEDS-1:0] gb_arb_drain_epoch;
  logic           [NLANES-1:0] arb_gb_dset_valid;
  jfh_dset_t      [NLANES-1:0] arb_gb_dset;
  logic                        arb_gb_close_valid;
  jfh_close_t                  arb_gb_close;
  logic           [NFEEDS-1:0] gb_arb_loss_pending;
  logic                        gb_arb_hole_valid;
  jfh_hole_t                   gb_arb_hole;
  logic           [NPAIRS-1:0] gb_arb_pass_valid;
  jfh_pass_t      [NPAIRS-1:0] gb_arb_pass;
  jfh_feed_view_t [NFEEDS-1:0] arb_feed_view;
  jfh_hole_evt_t  [NFEEDS-1:0] arb_rec_hole_evt;
  logic                        rec_arb_loss_valid;
  jfh_loss_t                   rec_arb_loss;
  logic                        tab_loss_ready;
  jfh_arb_evt_t   [   NRX-1:0] arb_csr_evt;

  jfh_arb dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_feed_cfg        (csr_feed_cfg),
      .csr_feed_clear      (csr_feed_clear),
      .rx_arb_early_valid  (rx_arb_early_valid),
      .rx_arb_early_feed   (rx_arb_early_feed),
      .rx_arb_hdr_valid    (rx_arb_hdr_valid),
      .rx_arb_hdr          (rx_arb_hdr),
      .rx_arb_word_valid   (rx_arb_word_valid),
      .rx_arb_word         (rx_arb_word),
      .arb_out_ct_start    (arb_out_ct_start),
      .arb_out_ct_hdr      (arb_out_ct_hdr),
      .arb_out_ct_valid    (arb_out_ct_valid),
      .arb_out_ct_word     (arb_out_ct_word),
      .out_arb_ct_ready    (out_arb_ct_ready),
      .out_arb_idle        (out_arb_idle),
      .arb_gb_rsv_valid    (arb_gb_rsv_valid),
      .arb_gb_rsv          (arb_gb_rsv),
      .gb_arb_rsv_ok       (gb_arb_rsv_ok),
      .arb_gb_wr_hdr_valid (arb_gb_wr_hdr_valid),
      .arb_gb_wr_hdr       (arb_gb_wr_hdr),
      .gb_arb_wr_hdr_ready (gb_arb_wr_hdr_ready),
      .arb_gb_wr_word_valid(arb_gb_wr_word_valid),
      .arb_gb_wr_word      (arb_gb_wr_word),
      .gb_arb_wr_word_ready(gb_arb_wr_word_ready),
      .gb_arb_retire_valid (gb_arb_retire_valid),
      .gb_arb_retire       (gb_arb_retire),
      .gb_arb_drained_valid(gb_arb_drained_valid),
      .gb_arb_drained_feed (gb_arb_drained_feed),
      .gb_arb_drain_seq    (gb_arb_drain_seq),
      .gb_arb_drain_epoch  (gb_arb_drain_epoch),
      .arb_gb_dset_valid   (arb_gb_dset_valid),
      .arb_gb_dset         (arb_gb_dset),
      .arb_gb_close_valid  (arb_gb_close_valid),
      .arb_gb_close        (arb_gb_close),
      .gb_arb_loss_pending (gb_arb_loss_pending),
      .gb_arb_hole_valid   (gb_arb_hole_valid),
      .gb_arb_hole         (gb_arb_hole),
      .gb_arb_pass_valid   (gb_arb_pass_valid),
      .gb_arb_pass         (gb_arb_pass),
      .arb_feed_view       (arb_feed_view),
      .arb_rec_hole_evt    (arb_rec_hole_evt),
      .rec_arb_loss_valid  (rec_arb_loss_valid),
      .rec_arb_loss        (rec_arb_loss),
      .arb_csr_evt         (arb_csr_evt)
  );

  // The testbench offers one loss declaration at a time and retires it when the feed table takes
  // it, so it reads the table's ready, which is no port of jfh_arb.
  assign tab_loss_ready = dut.tab_loss_ready;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint cycle;
  int errors;
  string test_name;
  string run_name;
  int next_id;
  logic [TS_W-1:0] next_timestamp;

  // reference feed table and expected counters
  jfh_arb_feed_model model[NFEEDS];
  jfh_arb_frame frames[$];
  jfh_arb_frame deferred[$];
  jfh_arb_frame in_order[$];
  int expect_duplicates[NRX];
  int expect_trimmed[NRX];
  int seen_duplicates[NRX];
  int seen_overflows[NRX];
  int seen_trimmed[NRX];
  int seen_opened[NFEEDS];
  int seen_filled[NFEEDS];
  int seen_dropped[NFEEDS];
  bit check_decisions;
  bit trace;

  // expected D settings
  int dset_feed[$];
  seq_t dset_seq[$];
  longint dset_cycle[$];
  bit dset_optional[$];

  function automatic void expect_dset(int f, seq_t seq);
    dset_feed.push_back(f);
    dset_seq.push_back(seq);
    dset_cycle.push_back(cycle);
    dset_optional.push_back(1'b0);
  endfunction

  function automatic void relax_dset(int f, seq_t seq);
    foreach (dset_feed[i]) if (dset_feed[i] == f && dset_seq[i] == seq) dset_optional[i] = 1'b1;
  endfunction

  // delivered stream per feed
  bit stream_started[NFEEDS];
  seq_t stream_next[NFEEDS];
  bit stream_epoch[NFEEDS];
  int stream_frames[NFEEDS];
  int stream_gaps[NFEEDS];
  int stream_sessions[NFEEDS];
  seq_t gap_log_first[NFEEDS][$];
  seq_t gap_log_end[NFEEDS][$];

  // ingress drivers
  jfh_arb_frame rx_queue[NRX][$];
  jfh_arb_frame rx_frame[NRX];
  int rx_phase[NRX];
  int rx_index[NRX];
  int rx_wait[NRX];

  // output lane model
  int ct_ready_percent;
  bit out_hold[NPAIRS];
  bit out_in_cut[NPAIRS];
  jfh_arb_frame out_frame[NPAIRS];
  int out_index[NPAIRS];
  int out_drain_busy[NPAIRS];
  int out_next_feed[NPAIRS];

  // gap buffer model
  int gb_ready_percent;
  jfh_rsv_req_t rsv_log[NLANES][$];
  bit rsv_answer[NLANES];
  jfh_arb_frame gb_write_frame[NLANES];
  int gb_write_index[NLANES];
  bit gb_write_active[NLANES];
  jfh_arb_frame gb_retire_queue[NLANES][$];
  longint gb_retire_due[NLANES][$];
  jfh_arb_frame gb_list[NFEEDS][2][$];
  bit gb_list_epoch[NFEEDS][2][$];
  seq_t gb_drain[NFEEDS];
  bit gb_drain_epoch[NFEEDS];
  bit gb_loss[NFEEDS];
  seq_t gb_loss_first[NFEEDS];
  seq_t gb_loss_end[NFEEDS];
  bit gb_loss_next[NFEEDS];
  seq_t gb_loss_next_first[NFEEDS];
  seq_t gb_loss_next_end[NFEEDS];
  int gb_close_mode[NFEEDS];
  session_t gb_close_session[NFEEDS];
  int gb_drained_count[NFEEDS];
  int closes_seen[NFEEDS][3];
  int closes_ranges[NFEEDS];

  bit refuse_feed[NFEEDS];
  int refusals;

  // recovery model
  int loss_queue[$];
  bit loss_queue_fixed[$];
  bit loss_queue_epoch[$];
  seq_t loss_queue_first[$];
  bit loss_active;
  int loss_feed;
  feed_t loss_offer_feed;
  bit loss_tag_fixed;
  bit loss_tag_epoch;
  seq_t loss_tag_first;
  int losses_dropped;

  // the tag follows the view as jfh_recover forms it, unless a test fixes it
  always_comb begin
    rec_arb_loss.feed  = loss_offer_feed;
    rec_arb_loss.epoch = loss_tag_fixed ? loss_tag_epoch : arb_feed_view[loss_offer_feed].epoch;
    rec_arb_loss.first = loss_tag_fixed ? loss_tag_first : arb_feed_view[loss_offer_feed].frontier;
  end
  // feed enables as the block saw them one cycle back
  bit   enable_before     [NFEEDS];
  int   expect_close_feed [     $];
  seq_t expect_close_first[     $];
  seq_t expect_close_end  [     $];

  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR %0d @%0d: %s", errors, cycle, message);
  endfunction

  function automatic int pair_of_line(int line);
    return line / 2;
  endfunction

  function automatic int lane_of_line(int line);
    return (line == REC_LINE) ? REC_LANE : line / 2;
  endfunction

  function automatic int pair_of_feed(int f);
    return int'(csr_feed_cfg[f].pair);
  endfunction

  function automatic jfh_arb_frame find_frame(int f, logic [TS_W-1:0] timestamp);
    foreach (frames[i]) begin
      if (frames[i].feed == f && frames[i].timestamp == timestamp) return frames[i];
    end
    return null;
  endfunction

  function automatic int span(seq_t first, seq_t last_end);
    seq_t distance;
    distance = last_end - first;
    return int'(distance);
  endfunction

  // delivered ranges must follow each other exactly
  function automatic void deliver(int f, bit epoch, seq_t first, seq_t last_end, string what);
    if (!stream_started[f]) begin
      fail($sformatf("feed %0d %s [%0d,%0d) before the feed started", f, what, first, last_end));
      return;
    end
    if (epoch != stream_epoch[f]) begin
      fail($sformatf("feed %0d %s of epoch %0d before SES", f, what, epoch));
    end
    if (first != stream_next[f]) begin
      fail($sformatf(
           "feed %0d %s [%0d,%0d) delivered when %0d was next",
           f,
           what,
           first,
           last_end,
           stream_next[f]
           ));
    end
    if (seq_before(stream_next[f], last_end)) stream_next[f] = last_end;
  endfunction

  // decision table, applied in arrival order
  function automatic void decide(jfh_arb_frame frame);
    jfh_arb_feed_model m;
    seq_t s;
    seq_t e;
    seq_t f_now;
    jfh_outcome_e outcome;
    int trim;
    bit moves_expected;
    bit moves_fill;
    bit below_expected;
    m = model[frame.feed];
    s = frame.seq;
    e = frame.end_seq();
    frame.decided = 1'b1;
    frame.decide_cycle = cycle;
    frame.lock_head = 1'b0;
    frame.lock_tail = 1'b0;
    frame.fill_in_tail = 1'b0;
    frame.end_waiting = 1'b0;
    frame.first_frame = 1'b0;
    frame.expect_epoch = m.epoch;
    trim = 0;

    // the line passes only frames of feeds enabled on its pair at word 7, and a deferred frame
    // sees the enable as it stood at the end of each lock holder it waited for
    if (frame.end_disabled) begin
      frame.outcome = OUT_DROP;
      return;
    end

    if (!m.started) begin
      if (frame.line == REC_LINE) begin
        frame.outcome = OUT_DUPLICATE;
        expect_duplicates[frame.line]++;
        return;
      end
      m.started = 1'b1;
      frame.first_frame = 1'b1;
      m.session = frame.session;
      m.expected = s;
      m.fill_end = s;
      stream_started[frame.feed] = 1'b1;
      stream_next[frame.feed] = s;
      stream_epoch[frame.feed] = m.epoch;
      gb_drain[frame.feed] = s;
      gb_drain_epoch[frame.feed] = m.epoch;
      expect_dset(frame.feed, s);
    end else if (frame.session < m.session && frame.line != REC_LINE) begin
      frame.outcome = OUT_STALE;
      expect_duplicates[frame.line]++;
      return;
    end else if (frame.session != m.session) begin
      if (frame.line == REC_LINE) begin
        frame.outcome = OUT_DUPLICATE;
        expect_duplicates[frame.line]++;
        return;
      end
      if (m.head_holder != null || m.tail_holder != null) begin
        frame.outcome = OUT_DEFER;
        return;
      end
      // a third epoch is refused while the old one drains
      if (gb_drain_epoch[frame.feed] != m.epoch || gb_close_mode[frame.feed] == 1) begin
        frame.outcome = OUT_STALE;
        expect_duplicates[frame.line]++;
        return;
      end
      m.save(frame);
      frame.outcome = OUT_SESSION;
      frame.lock_head = 1'b1;
      frame.lock_tail = 1'b1;
      frame.new_epoch = 1'b1;
      frame.expect_epoch = ~m.epoch;
      m.head_holder = frame;
      m.tail_holder = frame;
      m.backlog++;
      return;
    end

    f_now = m.frontier(gb_drain[frame.feed], gb_drain_epoch[frame.feed]);
    moves_expected = 1'b0;
    moves_fill = 1'b0;
    below_expected = 1'b0;
    if (frame.count == 0) begin
      outcome = seq_before(m.expected, s) ? OUT_MARKER : OUT_DROP;
      moves_expected = (outcome == OUT_MARKER);
    end else if (seq_at_or_before(e, f_now)) begin
      outcome = OUT_DUPLICATE;
    end else if (frame.line == REC_LINE) begin
      if (seq_at_or_before(s, f_now) && seq_before(f_now, m.expected) && seq_before(f_now, e)) begin
        outcome = OUT_FILL;
        trim = span(s, f_now);
        moves_fill = 1'b1;
      end else begin
        outcome = OUT_DUPLICATE;
      end
    end else if (seq_at_or_before(s, f_now) && f_now == m.expected) begin
      trim = span(s, f_now);
      // a buffered frame that ended bad leaves the backlog at its retire, or never entered it
      // when the END came before its decision, so the block may already count it out
      outcome = ((m.backlog == pending_bad(frame.feed) || unresolved_in_order(frame.feed)) &&
                 !out_hold[pair_of_feed(frame.feed)]) ? OUT_IN_ORDER : OUT_APPEND;
      moves_expected = 1'b1;
      moves_fill = (outcome == OUT_IN_ORDER);
      frame.fill_in_tail = (outcome == OUT_APPEND);
    end else if (seq_at_or_before(s, f_now)) begin
      outcome = OUT_FILL;
      trim = span(s, f_now);
      moves_fill = 1'b1;
      moves_expected = seq_before(m.expected, e);
    end else if (seq_at_or_before(m.expected, s)) begin
      outcome = OUT_APPEND;
      moves_expected = 1'b1;
    end else if (seq_before(m.expected, e)) begin
      outcome = OUT_APPEND;
      trim = span(s, m.expected);
      moves_expected = 1'b1;
    end else begin
      outcome = OUT_DUPLICATE;
      below_expected = 1'b1;
    end

    // locks held by frames still arriving
    if ((m.head_holder != null && m.head_holder.line != frame.line && m.overlaps(
            m.head_holder, frame
        )) || (m.tail_holder != null && m.tail_holder.line != frame.line && m.overlaps(
            m.tail_holder, frame
        )) || (moves_expected && m.tail_holder != null) || (moves_fill && m.head_holder != null) ||
            (m.tail_holder != null && m.tail_holder.first_frame && m.tail_holder.line != frame.line &&
             frame.line != REC_LINE) ||
            (below_expected && m.tail_holder != null && !seq_at_or_before(
            e, m.tail_holder.saved_expected
        )) || (outcome == OUT_FILL && m.tail_holder != null && !seq_at_or_before(
            e, m.tail_holder.saved_expected
        )) || (outcome == OUT_FILL && m.fill_holder != null && lane_of_line(
            m.fill_holder.line
        ) != lane_of_line(
            frame.line
        ))) begin
      frame.outcome = OUT_DEFER;
      return;
    end

    frame.outcome = outcome;
    frame.trim = trim;
    if (outcome == OUT_DUPLICATE) begin
      expect_duplicates[frame.line]++;
      return;
    end
    // a heartbeat that starts the feed holds the tail lock until its END, like a first frame
    if (outcome == OUT_DROP && !frame.first_frame) return;
    expect_trimmed[frame.line] += trim;
    m.save(frame);
    if (outcome == OUT_DROP) begin
      frame.lock_tail = 1'b1;
      m.tail_holder = frame;
    end
    case (outcome)
      OUT_MARKER: begin
        m.open_hole(frame, m.expected, s);
        m.expected = s;
        frame.lock_tail = 1'b1;
        m.tail_holder = frame;
        m.backlog++;
      end
      OUT_IN_ORDER: begin
        in_order.push_back(frame);
        m.expected = e;
        m.fill_end = e;
        frame.lock_head = 1'b1;
        frame.lock_tail = 1'b1;
        m.head_holder = frame;
        m.tail_holder = frame;
      end
      OUT_APPEND: begin
        if (seq_before(m.expected, s)) m.open_hole(frame, m.expected, s);
        if (frame.fill_in_tail) m.fill_end = e;
        m.expected = e;
        frame.lock_tail = 1'b1;
        m.tail_holder = frame;
        m.backlog++;
      end
      OUT_FILL: begin
        m.advance_fill(frame, e,
                       (m.tail_holder != null) ? m.tail_holder.saved_expected : m.expected);
        frame.lock_head = 1'b1;
        m.head_holder   = frame;
        m.fill_holder   = frame;
        m.backlog++;
        // a live fill that ends past N moves N as well, and holds the tail lock for it
        if (moves_expected) begin
          m.expected = e;
          frame.lock_tail = 1'b1;
          m.tail_holder = frame;
        end
      end
      default: ;
    endcase
  endfunction

  // in-order frames that did not start on the output within the window were buffered
  function automatic void settle_in_order(jfh_arb_frame frame);
    jfh_arb_feed_model m;
    if (frame.outcome != OUT_IN_ORDER) return;
    m = model[frame.feed];
    if (frame.seen_cut) begin
      frame.outcome = OUT_CUT;
    end else begin
      frame.outcome = OUT_APPEND;
      m.backlog++;
      if (m.head_holder == frame) begin
        m.head_holder = null;
        frame.lock_head = 1'b0;
        frame.fill_in_tail = 1'b1;
      end
    end
    // the END already released the locks, so only its cut-through effects remain
    if (frame.end_waiting) begin
      frame.end_waiting = 1'b0;
      if (frame.good() && frame.outcome == OUT_CUT) begin
        if (frame.first_frame) relax_dset(frame.feed, frame.seq);
        expect_dset(frame.feed, frame.end_seq());
      end
    end
  endfunction

  function automatic int pending_bad(int f);
    int count;
    count = 0;
    foreach (frames[i]) begin
      if (frames[i].feed == f &&
          frames[i].outcome inside {OUT_APPEND, OUT_FILL, OUT_MARKER, OUT_SESSION} &&
          frames[i].ended && !frames[i].good() && !frames[i].retired)
        count++;
    end
    return count;
  endfunction

  function automatic bit unresolved_in_order(int f);
    foreach (in_order[i])
    if (in_order[i].feed == f && in_order[i].outcome == OUT_IN_ORDER) return 1;
    return 0;
  endfunction

  function automatic void end_frame(jfh_arb_frame frame);
    jfh_arb_feed_model m;
    m = model[frame.feed];
    frame.ended = 1'b1;
    if (!frame.decided || frame.outcome == OUT_DEFER) return;
    if (frame.outcome == OUT_IN_ORDER) frame.end_waiting = 1'b1;
    if (m.head_holder != frame && m.tail_holder != frame) return;
    if (frame.good()) begin
      m.opened += frame.holes_opened;
      m.filled += frame.holes_filled;
      // a first frame cut through may leave D to its END
      if (frame.outcome == OUT_CUT && frame.first_frame) relax_dset(frame.feed, frame.seq);
      if (frame.outcome == OUT_CUT) expect_dset(frame.feed, frame.end_seq());
      if (frame.outcome == OUT_SESSION) begin
        m.dropped += m.hole_start.size();
        m.session = frame.session;
        m.epoch   = ~m.epoch;
        m.hole_start.delete();
        m.hole_end.delete();
        m.overflow = 1'b0;
        m.fill_end = seq_t'(1);
        m.expected = seq_t'(1);
        if (seq_before(seq_t'(1), frame.seq)) begin
          m.open_hole(frame, seq_t'(1), frame.seq);
          m.opened++;
        end
        m.expected = frame.end_seq();
      end
      // with the last hole closed under this lock, F_fill reaches the frame's end now
      if (frame.lock_tail && !frame.lock_head && m.hole_start.size() == 0 && !m.overflow &&
          m.fill_end == frame.saved_expected) begin
        m.fill_end = m.expected;
      end
    end else begin
      m.restore(frame);
      if (frame.first_frame) begin
        m.started = 1'b0;
        stream_started[frame.feed] = 1'b0;
        relax_dset(frame.feed, frame.seq);
      end
    end
    if (m.head_holder == frame) m.head_holder = null;
    if (m.tail_holder == frame) m.tail_holder = null;
    if (!enable_before[frame.feed]) begin
      foreach (deferred[i]) if (deferred[i].feed == frame.feed) deferred[i].end_disabled = 1'b1;
    end
    redecide(frame.feed);
  endfunction

  function automatic void redecide(int f);
    jfh_arb_frame waiting[$];
    waiting = deferred;
    deferred.delete();
    foreach (waiting[i]) begin
      if (waiting[i].feed != f) begin
        deferred.push_back(waiting[i]);
      end else begin
        decide(waiting[i]);
        if (waiting[i].outcome == OUT_DEFER) deferred.push_back(waiting[i]);
        else if (waiting[i].ended) end_frame(waiting[i]);
      end
    end
  endfunction

  // the drain's pass over a buffered frame or marker of the append list, or a GAP or SES record
  function automatic void drain_pass(int p, int f, bit epoch, jfh_pass_kind_e kind, bit loss,
                                     seq_t first, seq_t last_end);
    gb_arb_pass_valid[p] <= 1'b1;
    gb_arb_pass[p] <= '{
        feed: feed_t'(f),
        epoch: epoch,
        kind: kind,
        loss: loss,
        first: first,
        last_end: last_end
    };
  endfunction

  function automatic void drain_entry(int p, int f, int list, jfh_arb_frame head);
    if (list == 1) begin
      drain_pass(p, f, gb_list_epoch[f][list][0], PASS_ENTRY, 1'b0, head.seq,
                 (head.count == 0) ? head.seq : head.end_seq());
    end
  endfunction

  // gap buffer drain model, one step per pair and cycle
  function automatic void drain_step(int p);
    for (int k = 0; k < NFEEDS; k++) begin
      int f;
      int best;
      jfh_arb_frame head;
      f = (out_next_feed[p] + k) % NFEEDS;
      if (pair_of_feed(f) != p) continue;
      best = -1;
      for (int l = 0; l < 2; l++) begin
        if (gb_list[f][l].size() != 0 && gb_list_epoch[f][l][0] == gb_drain_epoch[f]) begin
          if (best < 0 || seq_before(gb_list[f][l][0].seq, gb_list[f][best][0].seq)) best = l;
        end
      end
      if (best >= 0) begin
        head = gb_list[f][best][0];
        if ((head.count == 0 && seq_at_or_before(
                head.seq, gb_drain[f]
            )) || (head.count != 0 && seq_at_or_before(
                head.end_seq(), gb_drain[f]
            ))) begin
          drain_entry(p, f, best, head);
          void'(gb_list[f][best].pop_front());
          void'(gb_list_epoch[f][best].pop_front());
          gb_arb_drained_valid[p] <= 1'b1;
          gb_arb_drained_feed[p]  <= feed_t'(f);
          model[f].backlog--;
          gb_drained_count[f]++;
          out_next_feed[p] = f + 1;
          return;
        end
        if (seq_at_or_before(
                head.seq, gb_drain[f]
            ) || (gb_close_mode[f] != 0 && !(gb_loss[f] && gb_loss_first[f] == gb_drain[f]))) begin
          if (seq_before(gb_drain[f], head.seq)) begin
            deliver(f, gb_drain_epoch[f], gb_drain[f], head.seq, "close GAP");
            drain_pass(p, f, gb_drain_epoch[f], PASS_GAP, 1'b0, gb_drain[f], head.seq);
            stream_gaps[f]++;
            gap_log_first[f].push_back(gb_drain[f]);
            gap_log_end[f].push_back(head.seq);
            gb_drain[f] = head.seq;
            out_drain_busy[p] = 1;
            out_next_feed[p] = f + 1;
            return;
          end
          drain_entry(p, f, best, head);
          void'(gb_list[f][best].pop_front());
          void'(gb_list_epoch[f][best].pop_front());
          deliver(f, gb_drain_epoch[f], gb_drain[f], head.end_seq(), "drained frame");
          stream_frames[f]++;
          gb_drain[f] = head.end_seq();
          gb_arb_drained_valid[p] <= 1'b1;
          gb_arb_drained_feed[p]  <= feed_t'(f);
          model[f].backlog--;
          gb_drained_count[f]++;
          out_drain_busy[p] = (head.words_to_send > 2) ? head.words_to_send : 2;
          out_next_feed[p]  = f + 1;
          return;
        end
      end
      if (gb_loss[f] && gb_drain[f] == gb_loss_first[f]) begin
        deliver(f, gb_drain_epoch[f], gb_loss_first[f], gb_loss_end[f], "loss GAP");
        drain_pass(p, f, gb_drain_epoch[f], PASS_GAP, 1'b1, gb_loss_first[f], gb_loss_end[f]);
        stream_gaps[f]++;
        gap_log_first[f].push_back(gb_loss_first[f]);
        gap_log_end[f].push_back(gb_loss_end[f]);
        gb_drain[f] = gb_loss_end[f];
        gb_loss[f] = gb_loss_next[f];
        gb_loss_first[f] = gb_loss_next_first[f];
        gb_loss_end[f] = gb_loss_next_end[f];
        gb_loss_next[f] = 1'b0;
        out_drain_busy[p] = 1;
        out_next_feed[p] = f + 1;
        return;
      end
      if (gb_close_mode[f] == 1 && best < 0 && !gb_loss[f]) begin
        drain_pass(p, f, gb_drain_epoch[f], PASS_SES, 1'b0, gb_drain[f], seq_t'(1));
        stream_sessions[f]++;
        stream_epoch[f] = ~stream_epoch[f];
        stream_next[f] = seq_t'(1);
        gb_drain[f] = seq_t'(1);
        gb_drain_epoch[f] = ~gb_drain_epoch[f];
        gb_close_mode[f] = 0;
        out_drain_busy[p] = 1;
        out_next_feed[p] = f + 1;
        return;
      end
      if (gb_close_mode[f] == 2 && best < 0 && !gb_loss[f]) gb_close_mode[f] = 0;
    end
  endfunction

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (rst_n) begin
      // counters and hole events
      for (int l = 0; l < NRX; l++) begin
        if (arb_csr_evt[l].duplicate) seen_duplicates[l]++;
        if (arb_csr_evt[l].overflow) seen_overflows[l]++;
        seen_trimmed[l] += int'(arb_csr_evt[l].trimmed);
      end
      for (int f = 0; f < NFEEDS; f++) begin
        if (arb_rec_hole_evt[f].opened) seen_opened[f]++;
        if (arb_rec_hole_evt[f].filled) seen_filled[f]++;
        seen_dropped[f] += int'(arb_rec_hole_evt[f].dropped);
        if (trace && (arb_rec_hole_evt[f].opened || arb_rec_hole_evt[f].filled)) begin
          $display("@%0d feed %0d hole opened %0d filled %0d, model %0d %0d holes %p %p", cycle, f,
                   seen_opened[f], seen_filled[f], model[f].opened, model[f].filled,
                   model[f].hole_start, model[f].hole_end);
        end
      end

      // END of frames whose last word was taken, then decisions in line order
      for (int l = 0; l < NRX; l++) begin
        if (rx_arb_word_valid[l] && rx_arb_word[l].last && rx_frame[l] != null) begin
          if (trace)
            $display("@%0d end %s good %0d", cycle, rx_frame[l].describe(), rx_frame[l].good());
          end_frame(rx_frame[l]);
        end
      end
      for (int l = 0; l < NRX; l++) begin
        if (rx_arb_hdr_valid[l] && rx_frame[l] != null) begin
          decide(rx_frame[l]);
          if (trace) begin
            $display("@%0d decide %s: %s trim %0d", cycle, rx_frame[l].describe(),
                     rx_frame[l].outcome.name(), rx_frame[l].trim);
          end
          if (rx_frame[l].outcome == OUT_DEFER) deferred.push_back(rx_frame[l]);
          if (rx_frame[l].words_to_send == 1 && rx_frame[l].outcome != OUT_DEFER) begin
            end_frame(rx_frame[l]);
          end else if (rx_frame[l].words_to_send == 1) begin
            rx_frame[l].ended = 1'b1;
          end
        end
      end
      begin
        jfh_arb_frame waiting[$];
        waiting = in_order;
        in_order.delete();
        foreach (waiting[i]) begin
          if (waiting[i].outcome == OUT_IN_ORDER) in_order.push_back(waiting[i]);
        end
      end
      for (int f = 0; f < NFEEDS; f++) begin
        if (model[f].overflow && model[f].backlog == 0 && model[f].hole_start.size() == 0)
          model[f].overflow = 1'b0;
      end

      // output lanes
      for (int p = 0; p < NPAIRS; p++) begin
        if (arb_out_ct_start[p] && out_arb_idle[p]) begin
          jfh_arb_frame frame;
          seq_t cut_next;
          if (trace)
            $display(
                "@%0d pair %0d cut start seq %0d trim %0d",
                cycle,
                p,
                arb_out_ct_hdr[p].seq,
                arb_out_ct_hdr[p].trim
            );
          if (!out_arb_idle[p]) fail($sformatf("pair %0d cut-through started while not idle", p));
          frame = find_frame(int'(arb_out_ct_hdr[p].feed), arb_out_ct_hdr[p].timestamp);
          if (frame == null) begin
            fail($sformatf(
                 "pair %0d cut-through of an unknown frame seq %0d", p, arb_out_ct_hdr[p].seq));
          end else begin
            frame.seen_cut = 1'b1;
            if (check_decisions && frame.outcome != OUT_IN_ORDER && frame.outcome != OUT_CUT) begin
              fail($sformatf("%s cut through, decided %s", frame.describe(), frame.outcome.name()));
            end
            if (frame.outcome == OUT_IN_ORDER) settle_in_order(frame);
            if (arb_out_ct_hdr[p].kind != SEG_FRAME || arb_out_ct_hdr[p].seq != frame.seq ||
                int'(arb_out_ct_hdr[p].count) != frame.count ||
                int'(arb_out_ct_hdr[p].area_len) != frame.area_len ||
                arb_out_ct_hdr[p].buffered) begin
              fail($sformatf(
                   "%s cut-through header seq %0d count %0d",
                   frame.describe(),
                   arb_out_ct_hdr[p].seq,
                   arb_out_ct_hdr[p].count
                   ));
            end
            if (int'(arb_out_ct_hdr[p].trim) != frame.trim) begin
              fail($sformatf(
                   "%s cut through with trim %0d, expected %0d",
                   frame.describe(),
                   arb_out_ct_hdr[p].trim,
                   frame.trim
                   ));
            end
            // A first frame that ends bad in the cycle of its cut start has already given the
            // stream back, maybe to the other line's frame, so it is held to its own start.
            cut_next = frame.first_frame ? frame.seq : stream_next[frame.feed];
            if (cut_next != frame.seq + seq_t'(arb_out_ct_hdr[p].trim)) begin
              fail($sformatf(
                   "%s cut through at %0d when %0d was next",
                   frame.describe(),
                   frame.seq + seq_t'(arb_out_ct_hdr[p].trim),
                   cut_next
                   ));
            end
          end
          out_in_cut[p] = 1'b1;
          out_frame[p]  = frame;
          out_index[p]  = 0;
        end
        if (arb_out_ct_valid[p] && out_arb_ct_ready[p]) begin
          if (!out_in_cut[p]) begin
            fail($sformatf("pair %0d cut-through word outside a frame", p));
          end else if (out_frame[p] != null) begin
            jfh_arb_frame frame;
            logic [KEEP_W-1:0] mask;
            frame = out_frame[p];
            mask  = frame.valid_bytes(out_index[p]);
            if (out_index[p] < frame.data.size()) begin
              for (int b = 0; b < KEEP_W; b++) begin
                if (mask[b] && arb_out_ct_word[p].data[b*8+:8] !== frame.data[out_index[p]][b*8+:8])
                begin
                  fail($sformatf(
                       "%s cut-through word %0d byte %0d differs", frame.describe(), out_index[p], b
                       ));
                  break;
                end
              end
            end
            if (arb_out_ct_word[p].last != (out_index[p] == frame.words_to_send - 1)) begin
              fail($sformatf(
                   "%s cut-through word %0d last=%0d",
                   frame.describe(),
                   out_index[p],
                   arb_out_ct_word[p].last
                   ));
            end
            if (arb_out_ct_word[p].last) begin
              if (arb_out_ct_word[p].status.fcs_error != frame.fcs_error ||
                  arb_out_ct_word[p].status.framing_error != frame.framing_error) begin
                fail($sformatf("%s cut-through status differs", frame.describe()));
              end
              if (frame.good()) begin
                deliver(frame.feed, model[frame.feed].epoch, frame.seq + seq_t'(frame.trim),
                        frame.end_seq(), "cut-through frame");
                stream_frames[frame.feed]++;
              end
            end
            out_index[p]++;
          end
          if (arb_out_ct_word[p].last) out_in_cut[p] = 1'b0;
        end
      end

      // reservations and write ports of the gap buffer model
      for (int l = 0; l < NLANES; l++) begin
        if (rsv_answer[l]) rsv_answer[l] = 1'b0;
        if (arb_gb_rsv_valid[l]) begin
          rsv_answer[l] = !refuse_feed[arb_gb_rsv[l].feed];
          if (rsv_answer[l]) rsv_log[l].push_back(arb_gb_rsv[l]);
          else refusals++;
        end
        if (arb_gb_wr_hdr_valid[l] && gb_arb_wr_hdr_ready[l]) begin
          jfh_arb_frame frame;
          jfh_rsv_req_t rsv;
          frame = find_frame(int'(arb_gb_wr_hdr[l].feed), arb_gb_wr_hdr[l].timestamp);
          if (trace)
            $display(
                "@%0d lane %0d write list %0d seq %0d count %0d",
                cycle,
                l,
                arb_gb_wr_hdr[l].list,
                arb_gb_wr_hdr[l].seq,
                arb_gb_wr_hdr[l].count
            );
          if (rsv_log[l].size() == 0) begin
            fail($sformatf("lane %0d write without a reservation", l));
          end else begin
            rsv = rsv_log[l].pop_front();
            if (rsv.feed != arb_gb_wr_hdr[l].feed || rsv.pages != arb_gb_wr_hdr[l].pages) begin
              fail($sformatf(
                   "lane %0d write feed %0d pages %0d, reserved feed %0d pages %0d",
                   l,
                   arb_gb_wr_hdr[l].feed,
                   arb_gb_wr_hdr[l].pages,
                   rsv.feed,
                   rsv.pages
                   ));
            end
          end
          if (frame == null) begin
            fail($sformatf("lane %0d write of an unknown frame seq %0d", l, arb_gb_wr_hdr[l].seq));
          end else begin
            jfh_list_e list;
            frame.seen_write = 1'b1;
            if (frame.outcome == OUT_IN_ORDER) settle_in_order(frame);
            list = (frame.outcome == OUT_FILL) ? LIST_FILL : LIST_BUF;
            if (check_decisions && !(frame.outcome inside {OUT_APPEND, OUT_FILL, OUT_MARKER,
                                                           OUT_SESSION})) begin
              fail($sformatf(
                   "%s written to the buffer, decided %s", frame.describe(), frame.outcome.name()));
            end
            if (arb_gb_wr_hdr[l].list != list || arb_gb_wr_hdr[l].seq != frame.seq ||
                int'(arb_gb_wr_hdr[l].count) != frame.count ||
                int'(arb_gb_wr_hdr[l].area_len) != frame.area_len ||
                int'(arb_gb_wr_hdr[l].pages) != frame.pages() ||
                lane_of_line(
                    frame.line
                ) != l) begin
              fail($sformatf(
                   "%s written on lane %0d list %0d seq %0d count %0d pages %0d",
                   frame.describe(),
                   l,
                   arb_gb_wr_hdr[l].list,
                   arb_gb_wr_hdr[l].seq,
                   arb_gb_wr_hdr[l].count,
                   arb_gb_wr_hdr[l].pages
                   ));
            end
            if (arb_gb_wr_hdr[l].epoch != frame.expect_epoch) begin
              fail($sformatf("%s written with epoch %0d", frame.describe(), arb_gb_wr_hdr[l].epoch
                   ));
            end
            // a marker goes out only after its heartbeat's END, flagged when that END was bad
            if (frame.count == 0 ? !frame.ended || (arb_gb_wr_hdr[l].aborted == frame.good()) :
                arb_gb_wr_hdr[l].aborted) begin
              fail($sformatf("%s written with aborted %0d, ended %0d", frame.describe(),
                             arb_gb_wr_hdr[l].aborted, frame.ended));
            end
            frame.written_epoch = arb_gb_wr_hdr[l].epoch;
            // a copy that has already ended bad must close after one word
            frame.close_early   = frame.ended && !frame.good();
            gb_write_frame[l]   = frame;
            gb_write_index[l]   = 0;
            gb_write_active[l]  = (frame.count != 0);
            if (frame.count == 0) begin
              gb_retire_queue[l].push_back(frame);
              gb_retire_due[l].push_back(cycle + $urandom_range(4, 1));
            end
          end
        end
        if (arb_gb_wr_word_valid[l] && gb_arb_wr_word_ready[l]) begin
          if (!gb_write_active[l] || gb_write_frame[l] == null) begin
            fail($sformatf("lane %0d write word outside a frame", l));
          end else begin
            jfh_arb_frame frame;
            logic [KEEP_W-1:0] mask;
            frame = gb_write_frame[l];
            mask  = frame.valid_bytes(gb_write_index[l]);
            for (int b = 0; b < KEEP_W; b++) begin
              if (mask[b] && gb_write_index[l] < frame.words_to_send &&
                  arb_gb_wr_word[l].data[b*8+:8] !== frame.data[gb_write_index[l]][b*8+:8]) begin
                fail($sformatf(
                     "%s buffer word %0d byte %0d differs", frame.describe(), gb_write_index[l], b
                     ));
                break;
              end
            end
            // a bad frame may close short, and must when its END came before its header
            if (frame.good() ? (arb_gb_wr_word[l].last != (gb_write_index[l] == frame.words_to_send - 1))
                : frame.close_early ? !arb_gb_wr_word[l].last
                : (gb_write_index[l] == frame.words_to_send - 1) && !arb_gb_wr_word[l].last) begin
              fail($sformatf(
                   "%s buffer word %0d of %0d last=%0d",
                   frame.describe(),
                   gb_write_index[l],
                   frame.words_to_send,
                   arb_gb_wr_word[l].last
                   ));
            end
            if (arb_gb_wr_word[l].last && !frame.good() &&
                gb_write_index[l] != frame.words_to_send - 1)
              frame.closed_short = 1'b1;
            gb_write_index[l]++;
            if (arb_gb_wr_word[l].last) begin
              if (arb_gb_wr_word[l].status.fcs_error != frame.fcs_error ||
                  arb_gb_wr_word[l].status.framing_error != frame.framing_error) begin
                fail($sformatf("%s buffer status differs", frame.describe()));
              end
              gb_write_active[l] = 1'b0;
              gb_retire_queue[l].push_back(frame);
              gb_retire_due[l].push_back(cycle + $urandom_range(4, 1));
            end
          end
        end
      end

      // D settings and close events
      for (int l = 0; l < NLANES; l++) begin
        if (arb_gb_dset_valid[l]) begin
          int f;
          int match;
          if (trace)
            $display(
                "@%0d lane %0d dset feed %0d seq %0d",
                cycle,
                l,
                arb_gb_dset[l].feed,
                arb_gb_dset[l].seq
            );
          f = int'(arb_gb_dset[l].feed);
          // an expectation still required goes first, as an aborted first frame leaves an
          // optional one of the same value
          match = -1;
          foreach (dset_feed[i]) begin
            if (dset_feed[i] == f && dset_seq[i] == arb_gb_dset[l].seq &&
                (match < 0 || (dset_optional[match] && !dset_optional[i])))
              match = i;
          end
          if (match < 0 && check_decisions) begin
            fail($sformatf("feed %0d unexpected D setting to %0d", f, arb_gb_dset[l].seq));
          end else if (match >= 0) begin
            dset_feed.delete(match);
            dset_seq.delete(match);
            dset_cycle.delete(match);
            dset_optional.delete(match);
          end
          gb_drain[f] = arb_gb_dset[l].seq;
          gb_drain_epoch[f] = arb_gb_dset[l].epoch;
        end
      end
      foreach (dset_cycle[i]) begin
        if (cycle - dset_cycle[i] == DSET_WINDOW && check_decisions && !dset_optional[i]) begin
          fail($sformatf("feed %0d D not set to %0d", dset_feed[i], dset_seq[i]));
        end
      end
      for (int i = dset_cycle.size() - 1; i >= 0; i--) begin
        if (cycle - dset_cycle[i] > DSET_WINDOW) begin
          dset_feed.delete(i);
          dset_seq.delete(i);
          dset_cycle.delete(i);
          dset_optional.delete(i);
        end
      end
      // recovery declarations
      if (loss_active && tab_loss_ready) begin
        jfh_arb_feed_model m;
        seq_t first;
        m = model[loss_feed];
        if (gb_loss[loss_feed])
          fail($sformatf("feed %0d loss taken while one is pending", loss_feed));
        if (m.head_holder != null && check_decisions)
          fail($sformatf("feed %0d loss taken under the head lock", loss_feed));
        first = m.frontier(gb_drain[loss_feed], gb_drain_epoch[loss_feed]);
        // without the reference decisions only the delivered stream judges the close
        if (check_decisions && (m.hole_start.size() == 0 || rec_arb_loss.epoch != m.epoch ||
                                seq_before(
                rec_arb_loss.first, m.hole_start[0]
            ) || seq_at_or_before(
                m.hole_end[0], rec_arb_loss.first
            ))) begin
          losses_dropped++;
        end else if (check_decisions) begin
          expect_close_feed.push_back(loss_feed);
          expect_close_first.push_back(first);
          expect_close_end.push_back(m.hole_end[0]);
          // jfh_arb counts an applied loss among its dropped holes
          m.dropped++;
          void'(m.hole_start.pop_front());
          void'(m.hole_end.pop_front());
          if (m.hole_start.size() != 0) m.fill_end = m.hole_start[0];
          else if (!m.overflow)
            m.fill_end = (m.tail_holder != null) ? m.tail_holder.saved_expected : m.expected;
        end
        loss_active = 1'b0;
        loss_tag_fixed = 1'b0;
      end

      if (arb_gb_close_valid) begin
        int f;
        if (trace)
          $display(
              "@%0d close kind %0d feed %0d [%0d,%0d)",
              cycle,
              arb_gb_close.kind,
              arb_gb_close.feed,
              arb_gb_close.first,
              arb_gb_close.last_end
          );
        f = int'(arb_gb_close.feed);
        closes_seen[f][int'(arb_gb_close.kind)]++;
        // a loss's or a disable's ranges are holes of the feed's epoch, which the drain must have
        // reached, or they would be applied in the old epoch
        if ((arb_gb_close.kind != CLOSE_EPOCH) && (gb_drain_epoch[f] != model[f].epoch)) begin
          fail($sformatf(
               "feed %0d close kind %0d of epoch %0d while the drain is in epoch %0d",
               f,
               arb_gb_close.kind,
               model[f].epoch,
               gb_drain_epoch[f]
               ));
        end
        case (arb_gb_close.kind)
          CLOSE_LOSS: begin
            if (gb_loss[f]) fail($sformatf("feed %0d second loss while one is pending", f));
            if (!check_decisions) begin
              if (expect_close_feed.size() != 0) fail("loss close expected by the reference");
            end else if (expect_close_feed.size() == 0 || expect_close_feed[0] != f) begin
              fail($sformatf("feed %0d loss close without a declaration", f));
            end else begin
              if (arb_gb_close.first != expect_close_first[0] ||
                  arb_gb_close.last_end != expect_close_end[0]) begin
                fail($sformatf(
                     "feed %0d loss [%0d,%0d), expected [%0d,%0d)",
                     f,
                     arb_gb_close.first,
                     arb_gb_close.last_end,
                     expect_close_first[0],
                     expect_close_end[0]
                     ));
              end
              void'(expect_close_feed.pop_front());
              void'(expect_close_first.pop_front());
              void'(expect_close_end.pop_front());
            end
            gb_loss[f] = 1'b1;
            gb_loss_first[f] = arb_gb_close.first;
            gb_loss_end[f] = arb_gb_close.last_end;
          end
          CLOSE_EPOCH, CLOSE_DISABLE: begin
            // the close's loss ranges, the kept holes of the feed
            if (gb_loss[f]) fail($sformatf("feed %0d close while a loss is pending", f));
            if (arb_gb_close.first != arb_gb_close.last_end) begin
              gb_loss[f] = 1'b1;
              gb_loss_first[f] = arb_gb_close.first;
              gb_loss_end[f] = arb_gb_close.last_end;
              gb_loss_next[f] = arb_gb_close.next_first != arb_gb_close.next_last_end;
              gb_loss_next_first[f] = arb_gb_close.next_first;
              gb_loss_next_end[f] = arb_gb_close.next_last_end;
            end
            closes_ranges[f] += int'(arb_gb_close.first != arb_gb_close.last_end) +
                int'(arb_gb_close.next_first != arb_gb_close.next_last_end);
          end
          default: ;
        endcase
        case (arb_gb_close.kind)
          CLOSE_LOSS: ;
          CLOSE_EPOCH: begin
            gb_close_mode[f] = 1;
            gb_close_session[f] = arb_gb_close.session;
            if (arb_gb_close.session != model[f].session) begin
              fail($sformatf(
                   "feed %0d epoch close with session %h, expected %h",
                   f,
                   arb_gb_close.session,
                   model[f].session
                   ));
            end
          end
          default: gb_close_mode[f] = 2;
        endcase
      end

      // next cycle of every model
      for (int l = 0; l < NLANES; l++) begin
        gb_arb_rsv_ok[l] <= rsv_answer[l];
        gb_arb_wr_hdr_ready[l] <= $urandom_range(99) < gb_ready_percent;
        gb_arb_wr_word_ready[l] <= $urandom_range(99) < gb_ready_percent;
        gb_arb_retire_valid[l] <= 1'b0;
        if (gb_retire_queue[l].size() != 0 && gb_retire_due[l][0] <= cycle) begin
          jfh_arb_frame frame;
          bit epoch;
          frame = gb_retire_queue[l].pop_front();
          void'(gb_retire_due[l].pop_front());
          frame.retired = 1'b1;
          gb_arb_retire_valid[l] <= 1'b1;
          gb_arb_retire[l].feed  <= feed_t'(frame.feed);
          gb_arb_retire[l].list  <= (frame.outcome == OUT_FILL) ? LIST_FILL : LIST_BUF;
          gb_arb_retire[l].good  <= frame.good();
          if (model[frame.feed].fill_holder == frame) model[frame.feed].fill_holder = null;
          if (frame.good()) begin
            int list;
            list = (frame.outcome == OUT_FILL) ? 0 : 1;
            gb_list[frame.feed][list].push_back(frame);
            gb_list_epoch[frame.feed][list].push_back(frame.written_epoch);
          end else begin
            model[frame.feed].backlog--;
          end
          if (model[frame.feed].fill_holder == null && frame.outcome == OUT_FILL) begin
            redecide(frame.feed);
          end
        end
      end

      for (int p = 0; p < NPAIRS; p++) begin
        gb_arb_drained_valid[p] <= 1'b0;
        gb_arb_pass_valid[p] <= 1'b0;
        if (out_drain_busy[p] > 0) out_drain_busy[p]--;
        if (!out_in_cut[p] && out_drain_busy[p] == 0 && !out_hold[p] &&
            !(arb_out_ct_start[p] && out_arb_idle[p])) begin
          drain_step(p);
        end
        out_arb_idle[p] <= !out_in_cut[p] && out_drain_busy[p] == 0 && !out_hold[p];
        out_arb_ct_ready[p] <= $urandom_range(99) < ct_ready_percent;
      end

      for (int f = 0; f < NFEEDS; f++) begin
        gb_arb_drain_seq[f] <= gb_drain[f];
        gb_arb_drain_epoch[f] <= gb_drain_epoch[f];
        gb_arb_loss_pending[f] <= gb_loss[f] || gb_loss_next[f];
        enable_before[f] = csr_feed_cfg[f].enable;
      end

      if (!loss_active && loss_queue.size() != 0) begin
        loss_active = 1'b1;
        loss_feed = loss_queue.pop_front();
        loss_tag_fixed = loss_queue_fixed.pop_front();
        loss_tag_epoch = loss_queue_epoch.pop_front();
        loss_tag_first = loss_queue_first.pop_front();
      end
      rec_arb_loss_valid <= loss_active;
      loss_offer_feed <= feed_t'(loss_feed);

      // ingress
      for (int l = 0; l < NRX; l++) begin
        rx_arb_early_valid[l] <= 1'b0;
        rx_arb_hdr_valid[l]   <= 1'b0;
        rx_arb_word_valid[l]  <= 1'b0;
        case (rx_phase[l])
          0: begin
            if (rx_wait[l] > 0) begin
              rx_wait[l]--;
            end else if (rx_queue[l].size() != 0) begin
              if (rx_queue[l][0].gap_before > 0) begin
                rx_queue[l][0].gap_before--;
              end else begin
                rx_frame[l] = rx_queue[l].pop_front();
                rx_arb_early_valid[l] <= 1'b1;
                rx_arb_early_feed[l]  <= feed_t'(rx_frame[l].feed);
                rx_phase[l] = 1;
              end
            end
          end
          1: begin
            jfh_frame_hdr_t hdr;
            // the line matches with the enable and pair of the word 7 cycle, which has just ended
            if (!csr_feed_cfg[rx_frame[l].feed].enable || (l != REC_LINE && pair_of_feed(
                    rx_frame[l].feed
                ) != pair_of_line(
                    l
                ))) begin
              rx_frame[l].ignored = 1'b1;
              rx_frame[l].decided = 1'b1;
              rx_frame[l].ended = 1'b1;
              rx_frame[l].outcome = OUT_DROP;
              rx_frame[l] = null;
              rx_phase[l] = 0;
              rx_wait[l] = MIN_FRAME_GAP;
              continue;
            end
            hdr.feed = feed_t'(rx_frame[l].feed);
            hdr.session = rx_frame[l].session;
            hdr.seq = rx_frame[l].seq;
            hdr.count = COUNT_W'(rx_frame[l].count);
            hdr.area_len = AREA_LEN_W'(rx_frame[l].area_len);
            hdr.timestamp = rx_frame[l].timestamp;
            rx_arb_hdr_valid[l] <= 1'b1;
            rx_arb_hdr[l] <= hdr;
            rx_index[l] = 0;
            rx_phase[l] = 2;
          end
          default: ;
        endcase
        if (rx_phase[l] == 2) begin
          bit last;
          last = (rx_index[l] == rx_frame[l].words_to_send - 1);
          rx_arb_word_valid[l] <= 1'b1;
          rx_arb_word[l].data <= rx_frame[l].data[rx_index[l]];
          rx_arb_word[l].last <= last;
          rx_arb_word[l].status.fcs_error <= last && rx_frame[l].fcs_error;
          rx_arb_word[l].status.framing_error <= last && rx_frame[l].framing_error;
          rx_arb_word[l].status.end_of_session <= last && rx_frame[l].end_of_session;
          rx_index[l]++;
          if (last) begin
            rx_phase[l] = 0;
            rx_wait[l]  = MIN_FRAME_GAP;
          end
        end
      end
    end else begin
      rx_arb_early_valid <= '0;
      rx_arb_hdr_valid <= '0;
      rx_arb_word_valid <= '0;
      gb_arb_rsv_ok <= '0;
      gb_arb_wr_hdr_ready <= '0;
      gb_arb_wr_word_ready <= '0;
      gb_arb_retire_valid <= '0;
      gb_arb_drained_valid <= '0;
      gb_arb_pass_valid <= '0;
      gb_arb_loss_pending <= '0;
      out_arb_idle <= '0;
      out_arb_ct_ready <= '0;
      rec_arb_loss_valid <= 1'b0;
    end
  end

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic enable_feed(int f, int pair);
    csr_feed_cfg[f].enable <= 1'b1;
    csr_feed_cfg[f].pair <= pair_t'(pair);
    csr_feed_cfg[f].quota_kib <= QUOTA_KIB_W'(64);
    csr_feed_cfg[f].hold_ns <= 14'd2000;
    csr_feed_cfg[f].retries <= 4'd3;
    csr_feed_clear[f] <= 1'b1;
    tick();
    csr_feed_clear[f] <= 1'b0;
    model[f].clear();
    model[f].enabled = 1'b1;
    seen_opened[f] = 0;
    seen_filled[f] = 0;
    seen_dropped[f] = 0;
    stream_started[f] = 1'b0;
    gb_list[f][0].delete();
    gb_list[f][1].delete();
    gb_list_epoch[f][0].delete();
    gb_list_epoch[f][1].delete();
    gb_loss[f] = 1'b0;
    gb_loss_next[f] = 1'b0;
    gb_close_mode[f] = 0;
  endtask

  task automatic disable_feed(int f);
    csr_feed_cfg[f].enable <= 1'b0;
    model[f].enabled = 1'b0;
    model[f].dropped += model[f].hole_start.size();
    model[f].hole_start.delete();
    model[f].hole_end.delete();
    tick();
  endtask

  // the gap buffer reports a hole past the FIFO's depth
  task automatic report_hole(int f, seq_t first, seq_t last_end);
    jfh_hole_t hole;
    hole.feed = feed_t'(f);
    hole.epoch = model[f].epoch;
    hole.first = first;
    hole.last_end = last_end;
    gb_arb_hole_valid <= 1'b1;
    gb_arb_hole <= hole;
    tick();
    gb_arb_hole_valid <= 1'b0;
    model[f].hole_start.push_back(first);
    model[f].hole_end.push_back(last_end);
  endtask

  function automatic jfh_arb_frame make_frame(int line, int f, seq_t seq, int count,
                                              session_t session = session_t'(64'h5E55));
    jfh_arb_frame frame;
    frame = new();
    frame.id = next_id++;
    frame.line = line;
    frame.feed = f;
    frame.session = session;
    frame.seq = seq;
    frame.count = count;
    frame.area_len = (count == 0) ? 0 : count * 2 + count * $urandom_range(10, 1);
    frame.timestamp = next_timestamp;
    next_timestamp += 64'd1000 + 64'($urandom_range(500));
    frame.fcs_error = 1'b0;
    frame.framing_error = 1'b0;
    frame.end_of_session = 1'b0;
    frame.gap_before = 0;
    frame.outcome = OUT_PENDING;
    frame.fill_random();
    return frame;
  endfunction

  task automatic send(jfh_arb_frame frame, int gap = 0);
    frame.gap_before = gap;
    frames.push_back(frame);
    rx_queue[frame.line].push_back(frame);
  endtask

  task automatic send_new(int line, int f, seq_t seq, int count, int gap = 0);
    send(make_frame(line, f, seq, count), gap);
  endtask

  function automatic bit rx_idle();
    for (int l = 0; l < NRX; l++) if (rx_queue[l].size() != 0 || rx_phase[l] != 0) return 0;
    return 1;
  endfunction

  function automatic bit buffer_idle();
    for (int l = 0; l < NLANES; l++) begin
      if (gb_retire_queue[l].size() != 0 || gb_write_active[l] || rsv_log[l].size() != 0) return 0;
    end
    for (int p = 0; p < NPAIRS; p++) if (out_in_cut[p] || out_drain_busy[p] != 0) return 0;
    for (int f = 0; f < NFEEDS; f++) begin
      if (gb_list[f][0].size() != 0 || gb_list[f][1].size() != 0 || gb_loss[f] ||
          gb_close_mode[f] != 0)
        return 0;
    end
    return !loss_active && loss_queue.size() == 0;
  endfunction

  task automatic settle(int limit = 20000);
    int n;
    n = 0;
    while (!(rx_idle() && buffer_idle()) && n < limit) begin
      tick();
      n++;
    end
    tick(40);
    if (!(rx_idle() && buffer_idle())) begin
      fail("traffic did not settle");
      for (int f = 0; f < NFEEDS; f++) begin
        if (gb_list[f][0].size() != 0 || gb_list[f][1].size() != 0 || gb_loss[f]) begin
          $display("  feed %0d: fill %0d buffered %0d entries, D=%0d, loss %0d [%0d,%0d)", f,
                   gb_list[f][0].size(), gb_list[f][1].size(), gb_drain[f], gb_loss[f],
                   gb_loss_first[f], gb_loss_end[f]);
        end
      end
      $display("  rx idle %0d, loss active %0d, queued %0d", rx_idle(), loss_active,
               loss_queue.size());
    end
  endtask

  task automatic declare_loss(int f);
    loss_queue.push_back(f);
    loss_queue_fixed.push_back(1'b0);
    loss_queue_epoch.push_back(1'b0);
    loss_queue_first.push_back('0);
  endtask

  task automatic declare_loss_tagged(int f, bit epoch, seq_t first);
    loss_queue.push_back(f);
    loss_queue_fixed.push_back(1'b1);
    loss_queue_epoch.push_back(epoch);
    loss_queue_first.push_back(first);
  endtask

  // reset in mid-traffic: every frame, list and expectation of the bench is dropped
  task automatic reset_block(int cycles);
    rst_n <= 1'b0;
    tick(cycles);
    frames.delete();
    deferred.delete();
    in_order.delete();
    dset_feed.delete();
    dset_seq.delete();
    dset_cycle.delete();
    dset_optional.delete();
    expect_close_feed.delete();
    expect_close_first.delete();
    expect_close_end.delete();
    loss_queue.delete();
    loss_queue_fixed.delete();
    loss_queue_epoch.delete();
    loss_queue_first.delete();
    loss_active = 1'b0;
    loss_tag_fixed = 1'b0;
    for (int l = 0; l < NRX; l++) begin
      rx_queue[l].delete();
      rx_phase[l] = 0;
      rx_wait[l] = 0;
      rx_frame[l] = null;
      expect_duplicates[l] = 0;
      expect_trimmed[l] = 0;
      seen_duplicates[l] = 0;
      seen_overflows[l] = 0;
      seen_trimmed[l] = 0;
    end
    for (int l = 0; l < NLANES; l++) begin
      rsv_log[l].delete();
      rsv_answer[l] = 1'b0;
      gb_write_active[l] = 1'b0;
      gb_write_frame[l] = null;
      gb_retire_queue[l].delete();
      gb_retire_due[l].delete();
    end
    for (int p = 0; p < NPAIRS; p++) begin
      out_in_cut[p] = 1'b0;
      out_frame[p] = null;
      out_drain_busy[p] = 0;
    end
    for (int f = 0; f < NFEEDS; f++) begin
      model[f].clear();
      csr_feed_cfg[f].enable <= 1'b0;
      stream_started[f] = 1'b0;
      gb_list[f][0].delete();
      gb_list[f][1].delete();
      gb_list_epoch[f][0].delete();
      gb_list_epoch[f][1].delete();
      gb_loss[f] = 1'b0;
      gb_loss_next[f] = 1'b0;
      gb_close_mode[f] = 0;
      seen_opened[f] = 0;
      seen_filled[f] = 0;
      seen_dropped[f] = 0;
    end
    rst_n <= 1'b1;
  endtask

  // committed view, counters and the delivered stream
  function automatic int unwritten_backlog(int f);
    int count;
    count = 0;
    foreach (frames[i]) begin
      if (frames[i].feed == f &&
          frames[i].outcome inside {OUT_APPEND, OUT_FILL, OUT_MARKER, OUT_SESSION} &&
          !frames[i].good() && !frames[i].seen_write)
        count++;
    end
    return count;
  endfunction

  task automatic checkpoint(string where);
    int unwritten_bad;
    unwritten_bad = 0;
    for (int l = 0; l < NRX; l++) begin
      if (seen_overflows[l] != 0)
        fail($sformatf("%s: line %0d %0d overflows", where, l, seen_overflows[l]));
    end
    if (!check_decisions) return;
    for (int f = 0; f < NFEEDS; f++) begin
      jfh_arb_feed_model m;
      jfh_feed_view_t v;
      m = model[f];
      v = arb_feed_view[f];
      if (!m.enabled || !m.started) continue;
      if (v.expected != m.expected || v.session != m.session || v.epoch != m.epoch || !v.started)
      begin
        fail($sformatf(
             "%s: feed %0d view N=%0d session %h epoch %0d, expected N=%0d %h %0d",
             where,
             f,
             v.expected,
             v.session,
             v.epoch,
             m.expected,
             m.session,
             m.epoch
             ));
      end
      if (v.frontier != m.frontier(gb_drain[f], gb_drain_epoch[f])) begin
        fail($sformatf(
             "%s: feed %0d view F=%0d, expected %0d",
             where,
             f,
             v.frontier,
             m.frontier(
                 gb_drain[f], gb_drain_epoch[f]
             )
             ));
      end
      if (v.hole_valid != (m.hole_start.size() != 0) ||
          (v.hole_valid && v.hole_end != m.hole_end[0])) begin
        fail($sformatf(
             "%s: feed %0d view hole %0d end %0d, expected %0d end %0d",
             where,
             f,
             v.hole_valid,
             v.hole_end,
             m.hole_start.size() != 0,
             (m.hole_start.size() != 0) ? m.hole_end[0] : '0
             ));
      end
      if (v.head_locked || v.tail_locked) begin
        fail($sformatf("%s: feed %0d locks held while idle", where, f));
      end
      if (seen_opened[f] != m.opened || seen_filled[f] != m.filled ||
          seen_dropped[f] != m.dropped) begin
        fail($sformatf(
             "%s: feed %0d hole events opened %0d filled %0d dropped %0d, expected %0d %0d %0d",
             where,
             f,
             seen_opened[f],
             seen_filled[f],
             seen_dropped[f],
             m.opened,
             m.filled,
             m.dropped
             ));
      end
      if (m.backlog != unwritten_backlog(f))
        fail($sformatf("%s: feed %0d reference backlog %0d", where, f, m.backlog));
    end
    for (int l = 0; l < NRX; l++) begin
      if (seen_duplicates[l] != expect_duplicates[l] || seen_trimmed[l] != expect_trimmed[l]) begin
        fail($sformatf(
             "%s: line %0d duplicates %0d trimmed %0d, expected %0d and %0d",
             where,
             l,
             seen_duplicates[l],
             seen_trimmed[l],
             expect_duplicates[l],
             expect_trimmed[l]
             ));
      end
    end
    foreach (frames[i]) begin
      jfh_arb_frame frame;
      frame = frames[i];
      if (!frame.decided) fail($sformatf("%s: %s never decided", where, frame.describe()));
      else if (frame.outcome == OUT_DEFER) begin
        fail($sformatf("%s: %s still deferred", where, frame.describe()));
      end else if (check_decisions) begin
        bit shown;
        shown = frame.seen_cut || frame.seen_write;
        // a frame already known bad may be dropped before the buffer write
        if (frame.outcome inside {OUT_APPEND, OUT_FILL, OUT_MARKER, OUT_SESSION} && !frame.good() &&
            !shown) begin
          unwritten_bad++;
        end else if ((frame.outcome inside {OUT_CUT, OUT_APPEND, OUT_FILL, OUT_MARKER, OUT_SESSION}) != shown)
        begin
          fail($sformatf(
               "%s: %s decided %s but cut %0d written %0d",
               where,
               frame.describe(),
               frame.outcome.name(),
               frame.seen_cut,
               frame.seen_write
               ));
        end
      end
    end
    foreach (in_order[i]) begin
      if (in_order[i].outcome == OUT_IN_ORDER && in_order[i].good()) begin
        fail($sformatf("%s: %s neither cut through nor buffered", where, in_order[i].describe()));
      end
    end
    if (deferred.size() != 0)
      fail($sformatf("%s: %0d frames still deferred", where, deferred.size()));
    if (expect_close_feed.size() != 0)
      fail($sformatf("%s: %0d loss closes missing", where, expect_close_feed.size()));
  endtask

  task automatic expect_delivered(int f, seq_t last_end, string where);
    if (!stream_started[f] || stream_next[f] != last_end) begin
      fail($sformatf(
           "%s: feed %0d delivered up to %0d, expected %0d", where, f, stream_next[f], last_end));
    end
  endtask

  `include "jfh_arb_tests.svh"

  initial begin
    int seed;
    cycle = 0;
    errors = 0;
    next_id = 0;
    next_timestamp = 64'h0000_1000_0000_0000;
    ct_ready_percent = 80;
    gb_ready_percent = 80;
    check_decisions = 1'b1;
    refusals = 0;
    loss_active = 1'b0;
    loss_feed = 0;
    for (int f = 0; f < NFEEDS; f++) begin
      model[f] = new();
      stream_started[f] = 1'b0;
      stream_next[f] = '0;
      stream_epoch[f] = 1'b0;
      stream_frames[f] = 0;
      stream_gaps[f] = 0;
      stream_sessions[f] = 0;
      gb_drain[f] = '0;
      gb_drain_epoch[f] = 1'b0;
      gb_loss[f] = 1'b0;
      gb_loss_next[f] = 1'b0;
      gb_close_mode[f] = 0;
      gb_drained_count[f] = 0;
      for (int k = 0; k < 3; k++) closes_seen[f][k] = 0;
      closes_ranges[f] = 0;
      seen_opened[f]   = 0;
      seen_filled[f]   = 0;
      seen_dropped[f]  = 0;
      enable_before[f] = 1'b0;
    end
    for (int l = 0; l < NRX; l++) begin
      rx_phase[l] = 0;
      rx_wait[l] = 0;
      rx_frame[l] = null;
      expect_duplicates[l] = 0;
      expect_trimmed[l] = 0;
      seen_duplicates[l] = 0;
      seen_overflows[l] = 0;
      seen_trimmed[l] = 0;
    end
    for (int l = 0; l < NLANES; l++) begin
      rsv_answer[l] = 1'b0;
      gb_write_active[l] = 1'b0;
      gb_write_frame[l] = null;
    end
    for (int p = 0; p < NPAIRS; p++) begin
      out_hold[p] = 1'b0;
      out_in_cut[p] = 1'b0;
      out_drain_busy[p] = 0;
      out_next_feed[p] = 0;
      out_frame[p] = null;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "in_order";
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("NAME=%s", run_name)) run_name = {"arb_", test_name};
    void'($urandom(seed));

    csr_feed_cfg = '0;
    csr_feed_clear = '0;
    rx_arb_early_valid = '0;
    rx_arb_early_feed = '0;
    rx_arb_hdr_valid = '0;
    rx_arb_hdr = '0;
    rx_arb_word_valid = '0;
    rx_arb_word = '0;
    out_arb_ct_ready = '0;
    out_arb_idle = '0;
    gb_arb_rsv_ok = '0;
    gb_arb_wr_hdr_ready = '0;
    gb_arb_wr_word_ready = '0;
    gb_arb_retire_valid = '0;
    gb_arb_retire = '0;
    gb_arb_drained_valid = '0;
    gb_arb_drained_feed = '0;
    gb_arb_drain_seq = '0;
    gb_arb_drain_epoch = '0;
    gb_arb_loss_pending = '0;
    gb_arb_hole_valid = 1'b0;
    gb_arb_hole = '0;
    rec_arb_loss_valid = 1'b0;
    loss_offer_feed = '0;
    loss_tag_fixed = 1'b0;
    losses_dropped = 0;

    rst_n = 1'b0;
    tick(5);
    rst_n = 1'b1;
    tick(3);

    run_test(test_name);

    if (errors == 0) $display("PASS %s", run_name);
    else $display("FAIL %s (%0d errors)", run_name, errors);
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("CYCLES=%d", limit)) limit = 300000;
    repeat (limit) @(posedge clk);
    $display("ERROR: cycle limit reached");
    $display("FAIL %s (timeout)", run_name);
    $finish;
  end

endmodule
