module jfh_recover
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // only the timeout and rate fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_global_cfg_t              csr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    input logic            [NFEEDS-1:0] csr_feed_clear,
    input logic            [   NRX-1:0] csr_line_enable,

    input  jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    input  jfh_hole_evt_t  [NFEEDS-1:0] arb_rec_hole_evt,
    output logic                        rec_arb_loss_valid,
    output jfh_loss_t                   rec_arb_loss,

    output logic     rec_tx_valid,
    output jfh_req_t rec_tx_req,
    input  logic     tx_rec_ready,

    output jfh_rec_evt_t [NFEEDS-1:0] rec_csr_evt
);

  localparam int TOKEN_W = 8;
  localparam int INTERVAL_W = 16;

  logic [NFEEDS-1:0][1:0] feed_line_enable;
  logic [NFEEDS-1:0] feed_pick_request;
  logic [NFEEDS-1:0] pick_feed_grant;
  logic [NFEEDS-1:0] feed_send_active;
  logic [NFEEDS-1:0] tx_feed_accept;
  logic [NFEEDS-1:0] feed_loss_request;

  logic request_pick_valid;
  feed_t request_pick_feed;
  feed_t request_last_q;
  logic request_fire;
  logic send_busy;
  logic tx_accept;

  logic send_s1_valid_q;
  feed_t send_s1_feed_q;
  logic send_s2_valid_q;
  feed_t send_s2_feed_q;
  seq_t send_s2_frontier_q;
  seq_t send_s2_gap_hi_q;
  session_t send_s2_session_q;
  logic send_s3_valid_q;
  feed_t send_s3_feed_q;
  seq_t send_s3_first_q;
  seq_t send_s3_span_q;
  session_t send_s3_session_q;
  logic send_s1_keep;
  logic send_s2_keep;
  logic send_s3_keep;
  logic send_s3_span_over;
  logic rec_tx_valid_q;
  logic rec_tx_offer;
  jfh_req_t rec_tx_req_q;
  logic rec_tx_load;

  logic [TOKEN_W-1:0] token_count_q;
  logic [TOKEN_W-1:0] token_capacity;
  logic [TOKEN_W-1:0] token_burst_q;
  logic token_fill_q;
  logic token_refill;
  logic token_tick;
  logic token_take;
  logic token_full;
  logic token_available;
  logic [INTERVAL_W-1:0] token_interval_q;
  logic rate_unlimited;

  logic loss_pick_valid;
  feed_t loss_pick_feed;
  logic loss_offer_valid_q;
  feed_t loss_offer_feed_q;
  logic loss_offer_epoch_q;
  seq_t loss_offer_first_q;

  // lines of each feed's pair
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      feed_line_enable[f] = 2'b00;
      for (int p = 0; p < NPAIRS; p++) begin
        if (csr_feed_cfg[f].pair == pair_t'(p)) begin
          feed_line_enable[f] = csr_line_enable[2*p+:2];
        end
      end
    end
  end

  // per-feed life cycles
  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    jfh_recover_feed u_feed (
        .clk(clk),
        .rst_n(rst_n),
        .csr_feed_cfg(csr_feed_cfg[f]),
        .csr_feed_clear(csr_feed_clear[f]),
        .csr_pair_line_enable(feed_line_enable[f]),
        .csr_timeout_cycles(csr_cfg.recov_timeout_cycles),
        .arb_feed_view(arb_feed_view[f]),
        .arb_rec_hole_evt(arb_rec_hole_evt[f]),
        .feed_pick_request(feed_pick_request[f]),
        .pick_feed_grant(pick_feed_grant[f]),
        .feed_send_active(feed_send_active[f]),
        .tx_feed_accept(tx_feed_accept[f]),
        .feed_loss_request(feed_loss_request[f]),
        .feed_csr_evt(rec_csr_evt[f])
    );
  end

  // token bucket
  assign rate_unlimited = (csr_cfg.req_interval == '0);
  assign token_capacity = (csr_cfg.req_burst == '0) ? TOKEN_W'(1) : csr_cfg.req_burst;
  assign token_full = (token_count_q >= token_capacity);
  assign token_available = rate_unlimited || (token_count_q != '0);
  assign token_refill = token_fill_q || (csr_cfg.req_burst != token_burst_q);
  // compare with at-least so that lowering the interval in mid-count cannot skip the tick
  assign token_tick = !token_full && (token_interval_q >= csr_cfg.req_interval - 1'b1);
  assign token_take = tx_accept && !rate_unlimited && (token_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_fill_q <= 1'b1;
      token_burst_q <= '0;
      token_count_q <= '0;
      token_interval_q <= '0;
    end else begin
      token_fill_q  <= 1'b0;
      token_burst_q <= csr_cfg.req_burst;
      if (token_refill) begin
        token_count_q <= token_capacity;
      end else if (token_tick != token_take) begin
        token_count_q <= token_tick ? token_count_q + 1'b1 : token_count_q - 1'b1;
      end
      if (token_full || token_tick || rate_unlimited) begin
        token_interval_q <= '0;
      end else begin
        token_interval_q <= token_interval_q + 1'b1;
      end
    end
  end

  // request pick
  jfh_recover_rr #(
      .WIDTH(NFEEDS)
  ) u_request_rr (
      .pick_request(feed_pick_request),
      .pick_last(request_last_q),
      .pick_valid(request_pick_valid),
      .pick_index(request_pick_feed)
  );

  // a request is picked only when jfh_req_tx can take it at once, so the range sampled at the
  // pick is the one that goes out, whatever tready does afterwards
  assign send_busy = send_s1_valid_q || send_s2_valid_q || send_s3_valid_q || rec_tx_valid_q;
  assign request_fire = request_pick_valid && !send_busy && token_available && tx_rec_ready;

  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      pick_feed_grant[f] = request_fire && (request_pick_feed == feed_t'(f));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_last_q <= feed_t'(NFEEDS - 1);
    end else if (request_fire) begin
      request_last_q <= request_pick_feed;
    end
  end

  // request staging
  // a staged or offered request is withdrawn as soon as its feed leaves the send phase, so a
  // session change, disable or new head gap never lets an old range out
  assign send_s1_keep = send_s1_valid_q && feed_send_active[send_s1_feed_q];
  assign send_s2_keep = send_s2_valid_q && feed_send_active[send_s2_feed_q];
  assign send_s3_keep = send_s3_valid_q && feed_send_active[send_s3_feed_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_s1_valid_q <= 1'b0;
      send_s2_valid_q <= 1'b0;
      send_s3_valid_q <= 1'b0;
    end else begin
      send_s1_valid_q <= request_fire;
      send_s2_valid_q <= send_s1_keep && arb_feed_view[send_s1_feed_q].hole_valid;
      send_s3_valid_q <= send_s2_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      send_s1_feed_q <= request_pick_feed;
    end
    if (send_s1_keep) begin
      send_s2_feed_q <= send_s1_feed_q;
      send_s2_frontier_q <= arb_feed_view[send_s1_feed_q].frontier;
      send_s2_gap_hi_q <= arb_feed_view[send_s1_feed_q].gap_hi;
      send_s2_session_q <= arb_feed_view[send_s1_feed_q].session;
    end
    if (send_s2_keep) begin
      send_s3_feed_q <= send_s2_feed_q;
      send_s3_first_q <= send_s2_frontier_q;
      send_s3_span_q <= send_s2_gap_hi_q - send_s2_frontier_q;
      send_s3_session_q <= send_s2_session_q;
    end
  end

  // request to jfh_req_tx
  if (SEQ_W > COUNT_W) begin : g_span_clip
    assign send_s3_span_over = |send_s3_span_q[SEQ_W-1:COUNT_W];
  end else begin : g_span_fit
    assign send_s3_span_over = 1'b0;
  end

  assign rec_tx_offer = rec_tx_valid_q && feed_send_active[rec_tx_req_q.feed];
  assign tx_accept = rec_tx_offer && tx_rec_ready;
  assign rec_tx_load = send_s3_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_tx_valid_q <= 1'b0;
    end else if (rec_tx_load) begin
      rec_tx_valid_q <= 1'b1;
    end else if (tx_accept || !rec_tx_offer) begin
      rec_tx_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_tx_load) begin
      rec_tx_req_q.feed <= send_s3_feed_q;
      rec_tx_req_q.session <= send_s3_session_q;
      rec_tx_req_q.first <= send_s3_first_q;
      if (send_s3_span_over) begin
        rec_tx_req_q.count <= '1;
      end else begin
        rec_tx_req_q.count <= COUNT_W'(send_s3_span_q);
      end
    end
  end

  assign rec_tx_valid = rec_tx_offer;
  assign rec_tx_req   = rec_tx_req_q;

  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      tx_feed_accept[f] = tx_accept && (rec_tx_req_q.feed == feed_t'(f));
    end
  end

  // loss pick, moving on every cycle so a feed blocked in jfh_arb does not hold the others
  jfh_recover_rr #(
      .WIDTH(NFEEDS)
  ) u_loss_rr (
      .pick_request(feed_loss_request),
      .pick_last(loss_offer_feed_q),
      .pick_valid(loss_pick_valid),
      .pick_index(loss_pick_feed)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_offer_valid_q <= 1'b0;
      loss_offer_feed_q  <= feed_t'(NFEEDS - 1);
    end else begin
      loss_offer_valid_q <= loss_pick_valid;
      if (loss_pick_valid) begin
        loss_offer_feed_q <= loss_pick_feed;
      end
    end
  end

  // The head gap is tagged at the pick and offered from registers in the next cycle, so no view
  // path reaches jfh_arb's loss compares. jfh_arb applies the declaration only to the committed
  // head hole that holds its first sequence, after any fill of it, so a hole that closes or
  // moves in between makes it drop the declaration, as it drops any stale one.
  always_ff @(posedge clk) begin
    if (loss_pick_valid) begin
      loss_offer_epoch_q <= arb_feed_view[loss_pick_feed].epoch;
      loss_offer_first_q <= arb_feed_view[loss_pick_feed].frontier;
    end
  end

  assign rec_arb_loss_valid = loss_offer_valid_q;
  assign rec_arb_loss.feed  = loss_offer_feed_q;
  assign rec_arb_loss.epoch = loss_offer_epoch_q;
  assign rec_arb_loss.first = loss_offer_first_q;

endmodule
