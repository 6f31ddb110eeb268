module jfh_arb_lane
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
#(
    parameter int LANE = 0,
    parameter bit RECOVERY = 1'b0,
    localparam int NL = RECOVERY ? 1 : 2
) (
    input logic clk,
    input logic rst_n,

    input jfh_arb_feed_t [NFEEDS-1:0] tab_lane_state,
    input seq_t          [NFEEDS-1:0] gb_arb_drain_seq,
    input logic          [NFEEDS-1:0] gb_arb_drain_epoch,
    input logic          [NFEEDS-1:0] tab_lane_close_pending,
    input logic          [NFEEDS-1:0] tab_lane_dirty,
    input logic          [NFEEDS-1:0] arb_lane_end_disabled,
    input logic          [NFEEDS-1:0] arb_lane_disabled,
    input logic                       arb_lane_barrier_set,

    input  arrival_t              arb_lane_arrival,
    input  logic     [NLANES-1:0] lane_lane_try_valid,
    input  feed_t    [NLANES-1:0] lane_lane_try_feed,
    // a pair lane reads the recovery lane's entries, and the recovery lane the yields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [NLANES-1:0] lane_lane_try_retry,
    input  arrival_t [NLANES-1:0] lane_lane_try_arrival,
    input  logic     [NLANES-1:0] lane_lane_try_yield,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NLANES-1:0] lane_lane_valid_s2,
    input  feed_t    [NLANES-1:0] lane_lane_feed_s2,
    input  logic     [NLANES-1:0] lane_lane_valid_s3,
    input  feed_t    [NLANES-1:0] lane_lane_feed_s3,
    output logic                  lane_tab_try_valid,
    output feed_t                 lane_tab_try_feed,
    output logic                  lane_tab_try_retry,
    output arrival_t              lane_tab_try_arrival,
    output logic                  lane_tab_try_yield,
    output logic                  lane_tab_valid_s2,
    output feed_t                 lane_tab_feed_s2,
    output logic                  lane_tab_valid_s3,
    output feed_t                 lane_tab_feed_s3,

    input logic           [NL-1:0] rx_arb_early_valid,
    input feed_t          [NL-1:0] rx_arb_early_feed,
    input logic           [NL-1:0] rx_arb_hdr_valid,
    input jfh_frame_hdr_t [NL-1:0] rx_arb_hdr,
    input logic           [NL-1:0] rx_arb_word_valid,
    input jfh_word_t      [NL-1:0] rx_arb_word,

    output logic         arb_out_ct_start,
    output jfh_seg_hdr_t arb_out_ct_hdr,
    output logic         arb_out_ct_valid,
    output jfh_word_t    arb_out_ct_word,
    // the recovery lane has no output engine
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         out_arb_ct_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         out_arb_idle,

    output logic         arb_gb_rsv_valid,
    output jfh_rsv_req_t arb_gb_rsv,
    input  logic         gb_arb_rsv_ok,
    output logic         arb_gb_wr_hdr_valid,
    output jfh_wr_hdr_t  arb_gb_wr_hdr,
    input  logic         gb_arb_wr_hdr_ready,
    output logic         arb_gb_wr_word_valid,
    output jfh_word_t    arb_gb_wr_word,
    input  logic         gb_arb_wr_word_ready,

    output logic            lane_tab_update_valid_s3,
    output feed_t           lane_tab_update_feed_s3,
    output jfh_arb_update_t lane_tab_update_s3,

    output logic         [NL-1:0] lane_arb_undecided,
    output logic         [NL-1:0] lane_arb_barrier_pending,
    output logic         [NL-1:0] lane_tab_read_valid,
    output feed_t        [NL-1:0] lane_tab_read_feed,
    output logic         [NL-1:0] lane_tab_end_valid,
    output jfh_arb_end_t [NL-1:0] lane_tab_end,
    output logic         [NL-1:0] lane_tab_done_valid,
    output jfh_arb_end_t [NL-1:0] lane_tab_done,
    output jfh_arb_evt_t [NL-1:0] arb_csr_evt
);

  localparam int LINE0 = RECOVERY ? REC_LINE : 2 * LANE;
  localparam int BUFQ_DEPTH = NL * HDRQ_DEPTH;

  // line buffers
  logic [NL-1:0] lb_overflow;
  logic [NL-1:0] cand_valid;
  jfh_frame_hdr_t [NL-1:0] cand_hdr;
  logic [NL-1:0] cand_ended;
  logic [NL-1:0] cand_good;
  logic [NL-1:0] cand_ended_now;
  logic [NL-1:0] cand_good_now;
  logic [NL-1:0] cand_retry;
  arrival_t [NL-1:0] cand_arrival;
  // head entry fields and the taken start serve only the output engine, absent from the recovery
  // lane
  /* verilator lint_off UNUSEDSIGNAL */
  logic ct_take;
  logic [NL-1:0][HDRQ_W-1:0] cand_entry;
  logic [NL-1:0][HDRQ_W-1:0] head_entry;
  jfh_status_t [NL-1:0] head_status;
  logic [NL-1:0][AREA_WORDS_W-1:0] head_words;
  logic [NL-1:0][AREA_WORDS_W-1:0] head_avail;
  /* verilator lint_on UNUSEDSIGNAL */
  feed_t [NL-1:0] early_feed;
  logic [NL-1:0] early_read;
  logic [NL-1:0] undecided;
  logic [NL-1:0] lb_done;
  logic [NL-1:0] lb_advance;
  logic [NL-1:0] lb_defer;
  logic [NL-1:0] head_valid;
  jfh_arb_kind_e [NL-1:0] head_kind;
  logic [NL-1:0] head_sent;
  logic [NL-1:0] head_ended;
  logic [NL-1:0] lb_wr_hdr_valid;
  logic [NL-1:0][HDRQ_W-1:0] lb_wr_hdr_entry;
  jfh_wr_hdr_t [NL-1:0] lb_wr_hdr;
  logic [NL-1:0] lb_wr_hdr_taken;
  logic [HDRQ_W-1:0] buf_entry_q;
  logic [NL-1:0] lb_buf_done;
  logic [NL-1:0] lb_buf_marker;
  logic [NL-1:0] lb_buf_ended;
  jfh_status_t [NL-1:0] lb_buf_status;
  logic [NL-1:0][AREA_WORDS_W-1:0] lb_buf_words;
  logic [NL-1:0][AREA_WORDS_W-1:0] lb_buf_avail;
  logic [NL-1:0] lb_read;
  logic [NL-1:0] lb_read_buffered;
  logic [NL-1:0][AREA_WORDS_W-1:0] lb_index;
  logic [NL-1:0][WORD_W-1:0] lb_data;
  logic [NL-1:0] lb_retire;
  logic [NL-1:0] lb_end_valid;
  jfh_arb_end_t [NL-1:0] lb_end;

  // decision results
  logic write_s2;
  feed_t feed_s2;
  logic line_s2;
  logic valid_s3;
  feed_t feed_s3;
  logic line_s3;
  logic done_s3;
  logic advance_s3;
  logic defer_s3;
  logic wait_s3;
  jfh_arb_kind_e kind_s3;
  jfh_list_e list_s3;
  logic epoch_s3;
  logic marker_s3;
  logic [RSV_W-1:0] pages_s3;
  logic hold_s3;
  logic feed_valid_s3;
  jfh_arb_update_t update_s3;
  jfh_arb_evt_t evt_s3;
  logic cut_busy;

  for (genvar i = 0; i < NL; i++) begin : g_line
    jfh_arb_linebuf u_linebuf (
        .clk(clk),
        .rst_n(rst_n),
        .arrival(arb_lane_arrival),
        .rx_arb_early_valid(rx_arb_early_valid[i]),
        .rx_arb_early_feed(rx_arb_early_feed[i]),
        .rx_arb_hdr_valid(rx_arb_hdr_valid[i]),
        .rx_arb_hdr(rx_arb_hdr[i]),
        .rx_arb_word_valid(rx_arb_word_valid[i]),
        .rx_arb_word(rx_arb_word[i]),
        .linebuf_csr_overflow(lb_overflow[i]),
        .cand_valid(cand_valid[i]),
        .cand_hdr(cand_hdr[i]),
        .cand_ended(cand_ended[i]),
        .cand_good(cand_good[i]),
        .cand_ended_now(cand_ended_now[i]),
        .cand_good_now(cand_good_now[i]),
        .cand_retry(cand_retry[i]),
        .cand_entry(cand_entry[i]),
        .cand_arrival(cand_arrival[i]),
        .early_read(early_read[i]),
        .early_feed(early_feed[i]),
        .undecided(undecided[i]),
        .barrier_set(arb_lane_barrier_set),
        .barrier_pending(lane_arb_barrier_pending[i]),
        .decide_done(lb_done[i]),
        .decide_advance(lb_advance[i]),
        .decide_defer(lb_defer[i]),
        .decide_kind(kind_s3),
        .decide_list(list_s3),
        .decide_epoch(epoch_s3),
        .decide_marker(marker_s3),
        .decide_pages(pages_s3),
        .head_valid(head_valid[i]),
        .head_entry(head_entry[i]),
        .head_kind(head_kind[i]),
        .head_sent(head_sent[i]),
        .head_ended(head_ended[i]),
        .head_status(head_status[i]),
        .head_words(head_words[i]),
        .head_avail(head_avail[i]),
        .buf_wr_hdr_valid(lb_wr_hdr_valid[i]),
        .buf_wr_hdr_entry(lb_wr_hdr_entry[i]),
        .buf_wr_hdr(lb_wr_hdr[i]),
        .buf_wr_hdr_taken(lb_wr_hdr_taken[i]),
        .buf_entry(buf_entry_q),
        .buf_done(lb_buf_done[i]),
        .buf_marker(lb_buf_marker[i]),
        .buf_ended(lb_buf_ended[i]),
        .buf_status(lb_buf_status[i]),
        .buf_words(lb_buf_words[i]),
        .buf_avail(lb_buf_avail[i]),
        .read(lb_read[i]),
        .read_buffered(lb_read_buffered[i]),
        .read_index(lb_index[i]),
        .read_data(lb_data[i]),
        .retire(lb_retire[i]),
        .end_valid(lb_end_valid[i]),
        .end_info(lb_end[i])
    );
  end

  // table read one cycle ahead of the decision
  jfh_arb_feed_t [NL-1:0] read_state_q;
  seq_t [NL-1:0] read_frontier_q;
  logic [NL-1:0] read_drain_epoch_q;
  logic [NL-1:0] read_close_q;
  logic [NL-1:0] read_disabled_q;
  feed_t [NL-1:0] read_feed_q;
  logic [NL-1:0] read_fresh_q;

  // the frontier select gets the read stage to itself, ahead of the compares
  seq_t [NL-1:0] frontier_ahead;
  always_comb begin
    for (int i = 0; i < NL; i++) begin
      frontier_ahead[i] = tab_lane_state[early_feed[i]].fill;
      if (tab_lane_state[early_feed[i]].started &&
          (gb_arb_drain_epoch[early_feed[i]] == tab_lane_state[early_feed[i]].epoch) &&
          seq_before(
              tab_lane_state[early_feed[i]].fill, gb_arb_drain_seq[early_feed[i]]
          )) begin
        frontier_ahead[i] = gb_arb_drain_seq[early_feed[i]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NL; i++) begin
      if (early_read[i]) begin
        read_state_q[i] <= tab_lane_state[early_feed[i]];
        read_frontier_q[i] <= frontier_ahead[i];
        read_drain_epoch_q[i] <= gb_arb_drain_epoch[early_feed[i]];
        read_close_q[i] <= tab_lane_close_pending[early_feed[i]];
        read_disabled_q[i] <= arb_lane_disabled[early_feed[i]];
      end
    end
  end

  // candidate choice, fresh frames ahead of deferred ones and in arrival order
  logic [NL-1:0] inflight_q;
  logic [NL-1:0][1:0] backoff_q;
  logic [NL-1:0] ready;
  logic [NL-1:0] held;
  logic [NL-1:0] retry_behind;
  logic [NL-1:0] refused_wait_q;
  logic retry_turn_q;
  logic pick;
  logic try_valid;
  logic conflict;
  logic fire;

  assign lane_arb_undecided = undecided;

  // The line only passes a frame whose feed was enabled and on this pair at its word 7, so a
  // first decision takes the feed as enabled. A deferred frame is decided again with the enable
  // as it stood at the ends of the lock holders of its feed since it became the candidate.
  logic [NL-1:0] cand_enabled_q;
  logic [NL-1:0] enable_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_enabled_q <= '1;
    end else begin
      for (int i = 0; i < NL; i++) begin
        if (lb_done[i] || !undecided[i]) begin
          cand_enabled_q[i] <= 1'b1;
        end else if (arb_lane_end_disabled[cand_hdr[i].feed]) begin
          cand_enabled_q[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NL; i++) begin
      enable_s1[i] = !cand_retry[i] || cand_enabled_q[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fresh_q <= '0;
      read_feed_q  <= '0;
    end else begin
      read_fresh_q <= early_read;
      for (int i = 0; i < NL; i++) begin
        if (early_read[i]) begin
          read_feed_q[i] <= early_feed[i];
        end
      end
    end
  end

  // arrival order between the lines of a pair
  if (NL > 1) begin : g_order
    localparam int ORDER_W = $clog2(HDRQ_DEPTH + 1);
    logic [NL-1:0] accept;
    logic [NL-1:0][HDRQ_W-1:0] tail_q;
    logic [NL-1:0][ORDER_W-1:0] pending_q;
    logic [NL-1:0][HDRQ_DEPTH-1:0][ORDER_W-1:0] older_q;
    logic [NL-1:0][ORDER_W-1:0] older_next;
    logic [NL-1:0] older_one;
    logic [NL-1:0] older_two;
    logic [NL-1:0] tie;

    // the line buffer admits exactly the headers it does not count as overflow
    always_comb begin
      for (int i = 0; i < NL; i++) begin
        accept[i] = rx_arb_hdr_valid[i] && !lb_overflow[i];
      end
    end

    // headers of the other line still undecided after this cycle, line A first on a tie
    assign older_next[0] = pending_q[1] - ORDER_W'(lb_done[1]);
    assign older_next[1] = pending_q[0] - ORDER_W'(lb_done[0]) + ORDER_W'(accept[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q <= '0;
        pending_q <= '0;
        older_q <= '0;
      end else begin
        for (int i = 0; i < NL; i++) begin
          pending_q[i] <= pending_q[i] + ORDER_W'(accept[i]) - ORDER_W'(lb_done[i]);
          if (accept[i]) begin
            tail_q[i] <= tail_q[i] + 1'b1;
          end
          for (int e = 0; e < HDRQ_DEPTH; e++) begin
            if (accept[i] && (tail_q[i] == HDRQ_W'(e))) begin
              older_q[i][e] <= older_next[i];
            end else if (lb_done[1-i] && (older_q[i][e] != '0)) begin
              older_q[i][e] <= older_q[i][e] - 1'b1;
            end
          end
        end
      end
    end

    // A candidate that arrives now is younger than everything the other line holds, and than
    // a line A header of the same cycle. The ingress valid stands in for line A's admission to
    // keep the space check off the pick. The other line's candidate does not hold this one
    // while it is in flight or deferred.
    always_comb begin
      for (int i = 0; i < NL; i++) begin
        tie[i] = (i == 1) && rx_arb_hdr_valid[0];
        if (pending_q[i] == '0) begin
          older_one[i] = (pending_q[1-i] != '0) || tie[i];
          older_two[i] = (pending_q[1-i] > ORDER_W'(1)) || ((pending_q[1-i] != '0) && tie[i]);
        end else begin
          older_one[i] = older_q[i][cand_entry[i]] != '0;
          older_two[i] = older_q[i][cand_entry[i]] > ORDER_W'(1);
        end
        held[i] = older_two[i] || (older_one[i] && !inflight_q[1-i] && !cand_retry[1-i]);
      end
    end

    // Deferred frames of one feed, such as a refused frame and the other line's copy waiting
    // for the same GAP, are released in arrival order, line A first on a tie, so the first
    // arrival is the one decided first.
    always_comb begin
      for (int i = 0; i < NL; i++) begin
        retry_behind[i] = cand_retry[i] && cand_valid[1-i] && cand_retry[1-i] &&
            (cand_hdr[1-i].feed == cand_hdr[i].feed) &&
            ((i == 1) ? !arrival_before(cand_arrival[1], cand_arrival[0]) :
            arrival_before(cand_arrival[1], cand_arrival[0]));
      end
    end
  end else begin : g_no_order
    assign held = '0;
    assign retry_behind = '0;
  end

  always_comb begin
    for (int i = 0; i < NL; i++) begin
      ready[i] = cand_valid[i] && !inflight_q[i] && (backoff_q[i] == '0) && read_fresh_q[i] &&
          (read_feed_q[i] == cand_hdr[i].feed) && !tab_lane_dirty[cand_hdr[i].feed] && !held[i] &&
          !retry_behind[i];
    end
    pick = 1'b0;
    if (NL > 1) begin
      if (ready[0] && !cand_retry[0]) begin
        pick = 1'b0;
      end else if (ready[NL-1] && !cand_retry[NL-1]) begin
        pick = 1'b1;
      end else if (ready[0] && ready[NL-1]) begin
        pick = retry_turn_q;
      end else begin
        pick = ready[NL-1];
      end
    end
    try_valid = |ready;
  end

  assign lane_tab_try_valid = try_valid;
  assign lane_tab_try_feed = cand_hdr[pick].feed;
  assign lane_tab_try_retry = cand_retry[pick];
  assign lane_tab_try_arrival = cand_arrival[pick];

  // order against the recovery lane
  // The recovery candidate goes first when it arrived earlier, and a deferred candidate gives
  // way to one that is not. Each line's answer comes from registers, so the pick only selects it.
  logic [NL-1:0] recovery_first;
  always_comb begin
    for (int i = 0; i < NL; i++) begin
      if (RECOVERY) begin
        recovery_first[i] = 1'b0;
      end else if (lane_lane_try_retry[REC_LANE] == cand_retry[i]) begin
        recovery_first[i] = arrival_before(lane_lane_try_arrival[REC_LANE], cand_arrival[i]);
      end else begin
        recovery_first[i] = cand_retry[i];
      end
    end
  end
  assign lane_tab_try_yield = RECOVERY || recovery_first[pick];

  // interlock against decisions of the feed still in flight, and the turn of a same-feed try
  always_comb begin
    conflict = 1'b0;
    for (int k = 0; k < NLANES; k++) begin
      if (lane_lane_valid_s2[k] && (lane_lane_feed_s2[k] == lane_tab_try_feed)) begin
        conflict = 1'b1;
      end
      if (lane_lane_valid_s3[k] && (lane_lane_feed_s3[k] == lane_tab_try_feed)) begin
        conflict = 1'b1;
      end
      if ((k != LANE) && lane_lane_try_valid[k] && (lane_lane_try_feed[k] == lane_tab_try_feed)) begin
        if (RECOVERY) begin
          conflict = conflict || !lane_lane_try_yield[k];
        end else if (k == REC_LANE) begin
          conflict = conflict || recovery_first[pick];
        end else if (k < LANE) begin
          conflict = 1'b1;
        end
      end
    end
  end
  assign fire = try_valid && !conflict;

  // decision pipeline
  jfh_arb_decide #(
      .LANE(LANE),
      .RECOVERY(RECOVERY)
  ) u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .lane_decide_fire_s1(fire),
      .lane_decide_line_s1(pick),
      .lane_decide_hdr_s1(cand_hdr[pick]),
      .lane_decide_state_s1(read_state_q[pick]),
      .lane_decide_enable_s1(enable_s1[pick]),
      .lane_decide_pair_s1(pair_t'(LANE)),
      .lane_decide_frontier_s1(read_frontier_q[pick]),
      .lane_decide_drain_epoch_s1(read_drain_epoch_q[pick]),
      .lane_decide_close_s1(read_close_q[pick]),
      .lane_decide_wait_s1(refused_wait_q[pick]),
      .lane_decide_disabled_s1(read_disabled_q[pick]),
      .lane_decide_ended_s2(cand_ended[line_s2]),
      .lane_decide_good_s2(cand_good[line_s2]),
      .out_arb_idle(out_arb_idle),
      .lane_decide_cut_busy(cut_busy),
      .decide_lane_write_s2(write_s2),
      .decide_lane_feed_s2(feed_s2),
      .decide_lane_line_s2(line_s2),
      .arb_out_ct_start(arb_out_ct_start),
      .arb_out_ct_hdr(arb_out_ct_hdr),
      .decide_lane_ct_take(ct_take),
      .arb_gb_rsv_valid(arb_gb_rsv_valid),
      .arb_gb_rsv(arb_gb_rsv),
      .lane_decide_ended_s3(cand_ended_now[line_s3]),
      .lane_decide_good_s3(cand_good_now[line_s3]),
      .gb_arb_rsv_ok(gb_arb_rsv_ok),
      .decide_lane_valid_s3(valid_s3),
      .decide_lane_feed_s3(feed_s3),
      .decide_lane_line_s3(line_s3),
      .decide_lane_done_s3(done_s3),
      .decide_lane_defer_s3(defer_s3),
      .decide_lane_wait_s3(wait_s3),
      .decide_lane_advance_s3(advance_s3),
      .decide_lane_kind_s3(kind_s3),
      .decide_lane_list_s3(list_s3),
      .decide_lane_epoch_s3(epoch_s3),
      .decide_lane_marker_s3(marker_s3),
      .decide_lane_pages_s3(pages_s3),
      .decide_lane_hold_s3(hold_s3),
      .decide_feed_valid_s3(feed_valid_s3),
      .decide_feed_update_s3(update_s3),
      .decide_csr_evt_s3(evt_s3)
  );

  assign lane_tab_valid_s2 = write_s2;
  assign lane_tab_feed_s2 = feed_s2;
  assign lane_tab_valid_s3 = feed_valid_s3;
  assign lane_tab_feed_s3 = feed_s3;

  assign lane_tab_update_valid_s3 = feed_valid_s3;
  assign lane_tab_update_feed_s3 = feed_s3;
  always_comb begin
    lane_tab_update_s3 = update_s3;
    lane_tab_update_s3.line = LINE_W'(LINE0 + int'(line_s3));
  end

  // resolution back to the line buffers
  always_comb begin
    for (int i = 0; i < NL; i++) begin
      lb_done[i] = done_s3 && (line_s3 == 1'(i));
      lb_advance[i] = advance_s3 && (line_s3 == 1'(i));
      lb_defer[i] = defer_s3 && (line_s3 == 1'(i));
    end
  end

  // per-line flight, backoff, lock holder and refused wait state
  logic [NL-1:0] holder_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      backoff_q <= '0;
      holder_q <= '0;
      refused_wait_q <= '0;
      retry_turn_q <= 1'b0;
    end else begin
      if (fire && cand_retry[pick]) begin
        retry_turn_q <= !pick;
      end
      for (int i = 0; i < NL; i++) begin
        if (valid_s3 && (line_s3 == 1'(i))) begin
          inflight_q[i] <= 1'b0;
        end else if (fire && (pick == 1'(i))) begin
          inflight_q[i] <= 1'b1;
        end
        if (defer_s3 && (line_s3 == 1'(i))) begin
          backoff_q[i] <= 2'd3;
        end else if (backoff_q[i] != '0) begin
          backoff_q[i] <= backoff_q[i] - 1'b1;
        end
        if (hold_s3 && (line_s3 == 1'(i))) begin
          holder_q[i] <= 1'b1;
        end else if (lb_end_valid[i]) begin
          holder_q[i] <= 1'b0;
        end
        if (wait_s3 && (line_s3 == 1'(i))) begin
          refused_wait_q[i] <= 1'b1;
        end else if (lb_done[i]) begin
          refused_wait_q[i] <= 1'b0;
        end
      end
    end
  end

  // frame ends, with the lock holder's end marked
  always_comb begin
    for (int i = 0; i < NL; i++) begin
      // a candidate held behind the other line's older retry cannot fire, so it must not hold
      // off the loss that both may wait for
      lane_tab_read_valid[i] = read_fresh_q[i] && !inflight_q[i] && (backoff_q[i] == '0) &&
          !retry_behind[i];
      lane_tab_read_feed[i] = read_feed_q[i];
      // a held frame has started before, so its end never comes with a new header
      lane_tab_end_valid[i] = holder_q[i] && rx_arb_word_valid[i] && rx_arb_word[i].last;
      lane_tab_end[i] = lb_end[i];
      lane_tab_done_valid[i] = lb_end_valid[i];
      lane_tab_done[i] = lb_end[i];
      arb_csr_evt[i] = '0;
      arb_csr_evt[i].overflow = lb_overflow[i];
      if (valid_s3 && (line_s3 == 1'(i))) begin
        arb_csr_evt[i].duplicate = evt_s3.duplicate;
        arb_csr_evt[i].overflow  = lb_overflow[i] || evt_s3.overflow;
        arb_csr_evt[i].trimmed   = evt_s3.trimmed;
      end
    end
  end

  // buffer engine order, one entry per buffered frame or marker in decision order
  logic bufq_push;
  logic bufq_valid;
  logic bufq_pop;
  logic bufq_line;
  // the queue holds one entry per line buffer header, so it cannot be full at a push
  /* verilator lint_off UNUSEDSIGNAL */
  logic bufq_in_ready;
  logic [$clog2(BUFQ_DEPTH+1)-1:0] bufq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  assign bufq_push = done_s3 && (kind_s3 == KIND_BUF);

  jfh_fifo #(
      .WIDTH(1),
      .DEPTH(BUFQ_DEPTH)
  ) u_bufq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bufq_push),
      .in_ready(bufq_in_ready),
      .in_data(line_s3),
      .out_valid(bufq_valid),
      .out_ready(bufq_pop),
      .out_data(bufq_line),
      .count(bufq_count)
  );

  // buffer engine
  logic buf_words_q;
  logic buf_active;
  logic buf_read;
  logic [AREA_WORDS_W-1:0] buf_index;
  logic buf_done;
  logic buf_marker_done;
  logic bl;
  logic ct_read;
  logic ct_line;

  // The engine takes the frame at its own entry rather than at the line buffer's head, because a
  // cut-through frame held there by a stalled output would otherwise block the other line's frames.
  assign bl = (NL > 1) ? bufq_line : 1'b0;
  assign arb_gb_wr_hdr_valid = bufq_valid && !buf_words_q && lb_wr_hdr_valid[bl];
  assign arb_gb_wr_hdr = lb_wr_hdr[bl];
  always_comb begin
    for (int i = 0; i < NL; i++) begin
      lb_wr_hdr_taken[i] = arb_gb_wr_hdr_valid && gb_arb_wr_hdr_ready && (bl == 1'(i));
      lb_buf_done[i] = bufq_pop && (bl == 1'(i));
    end
  end

  // the output engine keeps the read port of a shared line
  assign buf_active = bufq_valid && buf_words_q && !lb_buf_marker[bl] &&
      !(ct_read && (ct_line == bl));
  assign buf_marker_done = bufq_valid && buf_words_q && lb_buf_marker[bl] && lb_buf_ended[bl];
  assign bufq_pop = buf_done || buf_marker_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_words_q <= 1'b0;
      buf_entry_q <= '0;
    end else begin
      if (arb_gb_wr_hdr_valid && gb_arb_wr_hdr_ready) begin
        buf_words_q <= 1'b1;
        buf_entry_q <= lb_wr_hdr_entry[bl];
      end else if (bufq_pop) begin
        buf_words_q <= 1'b0;
      end
    end
  end

  jfh_arb_reader #(
      .CLOSE_ABORTED(1'b1)
  ) u_buf_reader (
      .clk(clk),
      .rst_n(rst_n),
      .lane_reader_active(buf_active),
      .line_reader_avail(lb_buf_avail[bl]),
      .line_reader_ended(lb_buf_ended[bl]),
      .line_reader_words(lb_buf_words[bl]),
      .line_reader_status(lb_buf_status[bl]),
      .reader_line_read(buf_read),
      .reader_line_index(buf_index),
      .line_reader_data(lb_data[bl]),
      .reader_port_valid(arb_gb_wr_word_valid),
      .reader_port_word(arb_gb_wr_word),
      .port_reader_ready(gb_arb_wr_word_ready),
      .reader_lane_done(buf_done)
  );

  // output engine for cut-through frames
  logic [AREA_WORDS_W-1:0] ct_index;
  logic ct_done;

  if (RECOVERY) begin : g_no_output
    assign ct_line = 1'b0;
    assign ct_read = 1'b0;
    assign ct_index = '0;
    assign ct_done = 1'b0;
    assign cut_busy = 1'b1;
    assign arb_out_ct_valid = 1'b0;
    assign arb_out_ct_word = '0;
  end else begin : g_output
    logic ct_active_q;
    logic ct_line_q;
    logic [HDRQ_W-1:0] ct_entry_q;
    logic ct_active;
    logic [HDRQ_W-1:0] ct_entry;
    logic ct_at_head;

    // the engine may read in the cycle it starts, before the entry is resolved
    assign ct_active = ct_active_q || ct_take;
    assign ct_line = ct_active_q ? ct_line_q : line_s2;
    assign ct_entry = ct_active_q ? ct_entry_q : cand_entry[line_s2];
    assign ct_at_head = ct_active && (head_entry[ct_line] == ct_entry);
    assign cut_busy = ct_active_q;

    jfh_arb_reader u_ct_reader (
        .clk(clk),
        .rst_n(rst_n),
        .lane_reader_active(ct_at_head),
        .line_reader_avail(head_avail[ct_line]),
        .line_reader_ended(head_ended[ct_line]),
        .line_reader_words(head_words[ct_line]),
        .line_reader_status(head_status[ct_line]),
        .reader_line_read(ct_read),
        .reader_line_index(ct_index),
        .line_reader_data(lb_data[ct_line]),
        .reader_port_valid(arb_out_ct_valid),
        .reader_port_word(arb_out_ct_word),
        .port_reader_ready(out_arb_ct_ready),
        .reader_lane_done(ct_done)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ct_active_q <= 1'b0;
        ct_line_q   <= 1'b0;
        ct_entry_q  <= '0;
      end else begin
        if (ct_done) begin
          ct_active_q <= 1'b0;
        end else if (ct_take) begin
          ct_active_q <= 1'b1;
          ct_line_q   <= line_s2;
          ct_entry_q  <= cand_entry[line_s2];
        end
      end
    end
  end

  // line buffer reads, the output engine first
  always_comb begin
    for (int i = 0; i < NL; i++) begin
      lb_read[i] = 1'b0;
      lb_read_buffered[i] = 1'b0;
      lb_index[i] = '0;
      if (ct_read && (ct_line == 1'(i))) begin
        lb_read[i]  = 1'b1;
        lb_index[i] = ct_index;
      end else if (buf_read && (bl == 1'(i))) begin
        lb_read[i] = 1'b1;
        lb_read_buffered[i] = 1'b1;
        lb_index[i] = buf_index;
      end
    end
  end

  // retirement stays in arrival order, a buffered frame once the engine has sent it
  always_comb begin
    for (int i = 0; i < NL; i++) begin
      lb_retire[i] = (head_valid[i] && (head_kind[i] == KIND_DROP) && head_ended[i]) ||
          (ct_done && (ct_line == 1'(i))) ||
          (head_valid[i] && (head_kind[i] == KIND_BUF) && head_sent[i]);
    end
  end

endmodule
