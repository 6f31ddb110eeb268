module jfh_recover_prove
  import jfh_pkg::*;
(
    input logic clk,

    input jfh_feed_view_t [NFEEDS-1:0] env_rec_feed_view,
    input jfh_hole_evt_t  [NFEEDS-1:0] env_rec_hole_evt,
    // the feed table of jfh_arb takes an offered loss while its ready is high, which jfh_recover
    // does not see
    input logic                        env_tab_loss_ready,
    input logic                        env_rec_tx_ready,
    input logic           [   NRX-1:0] env_rec_line_enable
);

  // small configuration, in cycles: hold 1, timeout 4, one token every 4 cycles
  localparam logic [13:0] HOLD_NS = 14'd2;
  localparam logic [3:0] RETRIES = 4'd1;
  localparam logic [31:0] TIMEOUT_NS = 32'd8;
  localparam logic [15:0] REQ_INTERVAL = 16'd4;
  localparam logic [7:0] REQ_BURST = 8'd1;

  localparam int HOLD_CYCLES = (int'(HOLD_NS) * 25 + 63) / 64;
  localparam int TIMEOUT_CYCLES = (int'(TIMEOUT_NS) * 25 + 63) / 64;

  // a round is the timeout with its extra cycle, then a pick behind every feed's token and
  // staging, and the gap is declared lost in the round after the last retry
  localparam int SERVICE_CYCLES = 5;
  localparam int ROUND_CYCLES = TIMEOUT_CYCLES + 1 + NFEEDS * (int'(REQ_INTERVAL) + SERVICE_CYCLES);
  localparam int GAP_BOUND = HOLD_CYCLES + 2 + (int'(RETRIES) + 1) * ROUND_CYCLES + 3;
  localparam int AGE_W = $clog2(GAP_BOUND + 2);

  logic rst_n;
  logic [1:0] reset_count_q = '0;

  jfh_global_cfg_t csr_cfg;
  jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg;
  logic [NFEEDS-1:0] csr_feed_clear;
  jfh_feed_view_t [NFEEDS-1:0] arb_feed_view;

  logic rec_arb_loss_valid;
  jfh_loss_t rec_arb_loss;
  feed_t rec_arb_loss_feed;
  assign rec_arb_loss_feed = rec_arb_loss.feed;
  logic rec_tx_valid;
  jfh_req_t rec_tx_req;
  jfh_rec_evt_t [NFEEDS-1:0] rec_csr_evt;

  logic channel_stall;
  logic [NFEEDS-1:0][AGE_W-1:0] head_age_q;
  logic [NFEEDS-1:0] head_seen_q;
  seq_t [NFEEDS-1:0] head_end_q;
  logic [NFEEDS-1:0] head_epoch_q;
  logic [NFEEDS-1:0] head_open;
  logic [NFEEDS-1:0] head_same;
  logic [NFEEDS-1:0] loss_taken;
  logic [NFEEDS-1:0] loss_taken_q;
  logic [NFEEDS-1:0][1:0] head_locked_q;

  // the only initial value in the proof, so reset is asserted in the first two cycles
  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  assign rst_n = (reset_count_q == 2'd2);

  // configuration
  always_comb begin
    csr_cfg = '0;
    csr_cfg.recov_timeout_ns = TIMEOUT_NS;
    csr_cfg.recov_timeout_cycles = TIMER_W'(TIMEOUT_CYCLES);
    csr_cfg.req_interval = REQ_INTERVAL;
    csr_cfg.req_burst = REQ_BURST;
    for (int f = 0; f < NFEEDS; f++) begin
      csr_feed_cfg[f] = '0;
      csr_feed_cfg[f].enable = 1'b1;
      csr_feed_cfg[f].hold_ns = HOLD_NS;
      csr_feed_cfg[f].hold_cycles = $bits(csr_feed_cfg[f].hold_cycles)'(HOLD_CYCLES);
      csr_feed_cfg[f].retries = RETRIES;
    end
    csr_feed_clear = '0;
  end

  // feed view of enabled feeds
  always_comb begin
    arb_feed_view = env_rec_feed_view;
    for (int f = 0; f < NFEEDS; f++) begin
      arb_feed_view[f].enabled = 1'b1;
    end
  end

  jfh_recover u_recover (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .csr_line_enable(env_rec_line_enable),
      .arb_feed_view(arb_feed_view),
      .arb_rec_hole_evt(env_rec_hole_evt),
      .rec_arb_loss_valid(rec_arb_loss_valid),
      .rec_arb_loss(rec_arb_loss),
      .rec_tx_valid(rec_tx_valid),
      .rec_tx_req(rec_tx_req),
      .tx_rec_ready(env_rec_tx_ready),
      .rec_csr_evt(rec_csr_evt)
  );

  // the age stops while jfh_req_tx or jfh_arb holds a channel, and while the head is locked
  // jfh_recover picks a request only while tx_rec_ready is high, so a low ready holds recovery off
  assign channel_stall = !env_rec_tx_ready || (rec_arb_loss_valid && !env_tab_loss_ready);

  // age of each head gap, restarted by a new gap or a taken loss
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      head_open[f] = arb_feed_view[f].hole_valid;
      head_same[f] = head_seen_q[f] && (arb_feed_view[f].hole_end == head_end_q[f]) &&
          (arb_feed_view[f].epoch == head_epoch_q[f]);
      loss_taken[f] = rec_arb_loss_valid && env_tab_loss_ready && (rec_arb_loss_feed == feed_t'(f));
    end
  end

  always_ff @(posedge clk) begin
    loss_taken_q <= rst_n ? loss_taken : '0;
    for (int f = 0; f < NFEEDS; f++) begin
      head_locked_q[f] <= rst_n ? {head_locked_q[f][0], arb_feed_view[f].head_locked} : 2'b00;
    end
    for (int f = 0; f < NFEEDS; f++) begin
      if (!rst_n || !head_open[f]) begin
        head_seen_q[f] <= 1'b0;
        head_age_q[f]  <= '0;
      end else if (!head_same[f]) begin
        head_seen_q[f] <= 1'b1;
        head_age_q[f]  <= AGE_W'(1);
      end else if (loss_taken[f]) begin
        head_seen_q[f] <= 1'b0;
        head_age_q[f]  <= '0;
      end else if (!channel_stall && !arb_feed_view[f].head_locked &&
                   int'(head_age_q[f]) <= GAP_BOUND) begin
        head_age_q[f] <= head_age_q[f] + 1'b1;
      end
      head_end_q[f]   <= arb_feed_view[f].hole_end;
      head_epoch_q[f] <= arb_feed_view[f].epoch;
    end
  end

  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    // jfh_arb pops a taken loss, so its gap never shows again
    always_comb begin
      if (rst_n) begin
        m_loss_popped :
        assume (!loss_taken_q[f] || !head_open[f] ||
                                (arb_feed_view[f].hole_end != head_end_q[f]) ||
                                (arb_feed_view[f].epoch != head_epoch_q[f]));
      end
    end

    // a released head lock stays free for two cycles, because the next decision on the head
    // gap follows the END that released it
    always_comb begin
      if (rst_n) begin
        m_lock_free :
        assume (!(head_locked_q[f][1] && !head_locked_q[f][0]) || !arb_feed_view[f].head_locked);
      end
    end

    // gap progress
    always_comb begin
      if (rst_n) begin
        a_gap_progress : assert (int'(head_age_q[f]) <= GAP_BOUND);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_request : cover (rec_tx_valid && env_rec_tx_ready);
      c_late_loss : cover (loss_taken[0] && (int'(head_age_q[0]) >= GAP_BOUND - 16));
    end
  end

  // a loss is picked only for an open head gap, and offered in the next cycle
  always_comb begin
    if (rst_n && u_recover.loss_pick_valid) begin
      a_loss_open : assert (arb_feed_view[u_recover.loss_pick_feed].hole_valid);
    end
  end

endmodule
