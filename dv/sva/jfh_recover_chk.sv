module jfh_recover_chk
  import jfh_pkg::*;
#(
    parameter longint LOSS_VIEW_CYCLES = 8
) (
    input logic clk,
    input logic rst_n,

    // the checker reads the timeout and rate fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_global_cfg_t              csr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    input logic            [NFEEDS-1:0] csr_feed_clear,
    input logic            [   NRX-1:0] csr_line_enable,

    input jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    input jfh_hole_evt_t  [NFEEDS-1:0] arb_rec_hole_evt,
    input logic                        rec_arb_loss_valid,
    input feed_t                       rec_arb_loss_feed,
    input logic                        tab_loss_ready,
    input logic                        loss_pick_valid,
    input feed_t                       loss_pick_feed,

    input logic     rec_tx_valid,
    input jfh_req_t rec_tx_req,
    input logic     tx_rec_ready,
    input logic     request_pick_valid,
    input logic     request_fire,

    input jfh_rec_evt_t [NFEEDS-1:0] rec_csr_evt
);

  // properties on reset values start one edge into simulation, because a reset net that
  // starts low has no falling edge and its flops only clear at the first clock edge
  logic armed_q;
  initial armed_q = 1'b0;
  always @(posedge clk) armed_q <= 1'b1;


  // per request of the pick, bucket wait plus the staging cycles
  localparam longint SERVICE_CYCLES = 8;

  logic tx_accept;
  logic loss_take;
  logic channel_stall;
  longint unsigned token_capacity;
  longint unsigned token_count_q;
  longint unsigned token_interval_q;
  logic token_fill_q;
  logic [7:0] token_burst_q;

  assign tx_accept = rec_tx_valid && tx_rec_ready;
  assign loss_take = rec_arb_loss_valid && tab_loss_ready;
  // a pick waits while jfh_req_tx still holds a frame, so that wait counts as a stall as well
  assign channel_stall = ((rec_tx_valid || request_pick_valid) && !tx_rec_ready) ||
                         (rec_arb_loss_valid && !tab_loss_ready);

  function automatic longint unsigned ns_cycles(input longint unsigned ns);
    return (ns * 25 + 63) / 64;
  endfunction

  // channels
  // an offered request keeps its fields, and is withdrawn only when its feed's gap moves on
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_tx_valid && !tx_rec_ready |=> !rec_tx_valid || $stable(
      rec_tx_req
  ));

  // a pick reaches jfh_req_tx four cycles later unless its feed's gap has moved on, and is taken
  // at once, so its range never waits behind a frame held by tready
  a_tx_pick_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_fire |-> ##4 (tx_accept || !rec_tx_valid));

  a_tx_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rec_tx_valid |-> tx_rec_ready);

  a_tx_count :
  assert property (@(posedge clk) disable iff (!rst_n) rec_tx_valid |-> rec_tx_req.count != '0);

  a_tx_feed_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_tx_valid |-> int'(rec_tx_req.feed) < NFEEDS);

  // a loss is picked for an open head gap with the head lock free, and offered in the next cycle
  a_loss_head_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    loss_pick_valid |-> arb_feed_view[loss_pick_feed].hole_valid &&
      !arb_feed_view[loss_pick_feed].head_locked);

  a_loss_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    loss_pick_valid |=> rec_arb_loss_valid && (rec_arb_loss_feed == $past(
      loss_pick_feed
  )));

  a_quiet_in_reset :
  assert property (@(posedge clk) armed_q && !rst_n |-> !rec_tx_valid && !rec_arb_loss_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rec_tx_valid, rec_arb_loss_valid, rec_csr_evt}
  ) && (!rec_tx_valid || !$isunknown(
      rec_tx_req
  )) && (!rec_arb_loss_valid || !$isunknown(
      rec_arb_loss_feed
  )));

  // token bucket, kept here on its own
  assign token_capacity = (csr_cfg.req_burst == '0) ? 1 : longint'(csr_cfg.req_burst);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_fill_q <= 1'b1;
      token_burst_q <= '0;
      token_count_q <= 0;
      token_interval_q <= 0;
    end else begin
      token_fill_q  <= 1'b0;
      token_burst_q <= csr_cfg.req_burst;
      if (token_fill_q || (csr_cfg.req_burst != token_burst_q)) begin
        token_count_q <= token_capacity;
        token_interval_q <= 0;
      end else if (csr_cfg.req_interval == '0) begin
        token_interval_q <= 0;
      end else begin
        if (token_count_q >= token_capacity) begin
          token_interval_q <= 0;
        end else if (token_interval_q + 1 >= longint'(csr_cfg.req_interval)) begin
          token_interval_q <= 0;
        end else begin
          token_interval_q <= token_interval_q + 1;
        end
        token_count_q <= token_count_q -
            ((tx_accept && token_count_q != 0) ? 1 : 0) +
            ((token_count_q < token_capacity &&
              token_interval_q + 1 >= longint'(csr_cfg.req_interval)) ? 1 : 0);
      end
    end
  end

  a_rate_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_accept && (csr_cfg.req_interval != '0) |-> token_count_q != 0);

  // per-feed life cycle of the head gap
  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    logic head_valid;
    logic head_new;
    logic life_q;
    seq_t life_end_q;
    logic life_epoch_q;
    longint unsigned life_age_q;
    longint unsigned life_bound_q;
    longint unsigned life_bound_start;
    longint unsigned hold_start;
    longint unsigned timeout_start;
    longint unsigned rate_wait;
    longint unsigned hold_q;
    longint unsigned timeout_q;
    int requests_q;
    int retries_q;
    logic lines_passed;
    logic passed_seen_q;
    logic lose_seen_q;
    longint unsigned since_request_q;
    logic [1:0] pair_lines;
    logic feed_accept;
    logic feed_take;
    int lost_pending_q;
    logic clear_seen_q;
    logic offer_open_q;
    logic withdraw_cause_q;
    logic gap_cause_q;
    logic request_cause_q;
    logic recovered_cause_q;

    assign head_valid = csr_feed_cfg[f].enable && arb_feed_view[f].enabled &&
                        arb_feed_view[f].hole_valid;
    assign head_new = head_valid && (!life_q || (arb_feed_view[f].hole_end != life_end_q) ||
                                     (arb_feed_view[f].epoch != life_epoch_q));
    assign feed_accept = tx_accept && (rec_tx_req.feed == feed_t'(f));
    assign feed_take = loss_take && (rec_arb_loss_feed == feed_t'(f));

    always_comb begin
      pair_lines = 2'b00;
      for (int p = 0; p < NPAIRS; p++) begin
        if (csr_feed_cfg[f].pair == pair_t'(p)) begin
          pair_lines = csr_line_enable[2*p+:2];
        end
      end
      lines_passed = 1'b1;
      for (int line = 0; line < 2; line++) begin
        if (pair_lines[line] && !(arb_feed_view[f].progress_valid[line] && seq_before(
                arb_feed_view[f].frontier, arb_feed_view[f].progress[line]
            ))) begin
          lines_passed = 1'b0;
        end
      end
    end

    // every head gap must end within hold + 2 + (retries + 1) * (timeout + 2 + rate wait)
    // + 2 * NFEEDS + LOSS_VIEW_CYCLES cycles, where the rate wait is NFEEDS * (req_interval + 8)
    // cycles, not counting cycles in which a channel or the head lock holds recovery off
    assign hold_start = ns_cycles(longint'(csr_feed_cfg[f].hold_ns));
    assign timeout_start = ns_cycles(longint'(csr_cfg.recov_timeout_ns));
    assign rate_wait = longint'(NFEEDS) * (longint'(csr_cfg.req_interval) + SERVICE_CYCLES);
    assign life_bound_start = hold_start + 2 + (longint'(csr_feed_cfg[f].retries) + 1) *
        (timeout_start + 2 + rate_wait) + longint'(2 * NFEEDS) + LOSS_VIEW_CYCLES;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        life_q <= 1'b0;
        life_end_q <= '0;
        life_epoch_q <= 1'b0;
        life_age_q <= 0;
        life_bound_q <= 0;
        hold_q <= 0;
        timeout_q <= 0;
        requests_q <= 0;
        retries_q <= 0;
        passed_seen_q <= 1'b0;
        lose_seen_q <= 1'b0;
        since_request_q <= 0;
      end else if (!head_valid || csr_feed_clear[f]) begin
        life_q <= 1'b0;
      end else if (head_new) begin
        life_q <= 1'b1;
        life_end_q <= arb_feed_view[f].hole_end;
        life_epoch_q <= arb_feed_view[f].epoch;
        life_age_q <= 0;
        life_bound_q <= life_bound_start;
        hold_q <= hold_start;
        timeout_q <= timeout_start;
        requests_q <= 0;
        retries_q <= int'(csr_feed_cfg[f].retries);
        passed_seen_q <= lines_passed;
        lose_seen_q <= arb_feed_view[f].hole_lose;
        since_request_q <= 0;
      end else begin
        life_age_q <= life_age_q + 1;
        if (channel_stall || arb_feed_view[f].head_locked) begin
          life_bound_q <= life_bound_q + 1;
        end
        passed_seen_q <= passed_seen_q || lines_passed;
        lose_seen_q <= lose_seen_q || arb_feed_view[f].hole_lose;
        since_request_q <= feed_accept ? 0 : since_request_q + 1;
        requests_q <= requests_q + int'(feed_accept);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_open_q <= 1'b0;
        withdraw_cause_q <= 1'b0;
      end else begin
        offer_open_q <= rec_tx_valid && !tx_rec_ready && (rec_tx_req.feed == feed_t'(f));
        withdraw_cause_q <= head_new || !head_valid || csr_feed_clear[f] ||
            arb_feed_view[f].hole_lose;
      end
    end

    a_tx_withdrawn :
    assert property (@(posedge clk) disable iff (!rst_n)
      offer_open_q && !rec_tx_valid |-> withdraw_cause_q);

    a_gap_ends :
    assert property (@(posedge clk) disable iff (!rst_n) life_q |-> life_age_q <= life_bound_q);

    // a request before the hold time needs every enabled line past the frontier
    a_hold_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      life_q && !head_new && feed_accept && (requests_q == 0) && !passed_seen_q
        |-> life_age_q + 1 >= hold_q);

    a_retry_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      life_q && !head_new && feed_accept && (requests_q != 0) |-> since_request_q + 1 >= timeout_q);

    // a request covers [F, G), so it never reaches past N
    a_request_within_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
      life_q && !head_new && feed_accept |->
        seq_before(
        rec_tx_req.first, arb_feed_view[f].expected
    ) && (longint'(rec_tx_req.count) <=
          longint'(seq_t'(arb_feed_view[f].expected - rec_tx_req.first))));

    a_retry_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      life_q && !head_new && feed_accept |-> requests_q <= retries_q);

    a_loss_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      life_q && !head_new && feed_take && !lose_seen_q &&
        !arb_feed_view[f].hole_lose |-> (requests_q == retries_q + 1) &&
        (since_request_q + 1 >= timeout_q));

    // counter events, one cycle after their cause
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gap_cause_q <= 1'b0;
        request_cause_q <= 1'b0;
        recovered_cause_q <= 1'b0;
      end else begin
        gap_cause_q <= arb_rec_hole_evt[f].opened;
        request_cause_q <= feed_accept;
        recovered_cause_q <= arb_rec_hole_evt[f].filled;
      end
    end

    a_gap_event :
    assert property (@(posedge clk) disable iff (!rst_n) rec_csr_evt[f].gap == gap_cause_q);

    a_recovered_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_csr_evt[f].recovered == recovered_cause_q);

    a_request_event :
    assert property (@(posedge clk) disable iff (!rst_n) rec_csr_evt[f].request == request_cause_q);

    // every dropped hole, among them every loss that jfh_arb applied, gives one lost pulse, one
    // per cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lost_pending_q <= 0;
        clear_seen_q   <= 1'b0;
      end else begin
        clear_seen_q <= csr_feed_clear[f];
        if (csr_feed_clear[f]) begin
          lost_pending_q <= 0;
        end else begin
          lost_pending_q <= lost_pending_q + int'(arb_rec_hole_evt[f].dropped) -
              int'(rec_csr_evt[f].lost && !clear_seen_q);
        end
      end
    end

    a_lost_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      !clear_seen_q |-> rec_csr_evt[f].lost == (lost_pending_q != 0));

    // view contract of jfh_arb
    a_view_head_order :
    assert property (@(posedge clk) disable iff (!rst_n) arb_feed_view[f].hole_valid |-> seq_before(
        arb_feed_view[f].frontier, arb_feed_view[f].hole_end
    ) && seq_at_or_before(
        arb_feed_view[f].hole_end, arb_feed_view[f].gap_hi
    ));

    c_retry :
    cover property (@(posedge clk) disable iff (!rst_n) feed_accept && requests_q == 1);

    c_loss :
    cover property (@(posedge clk) disable iff (!rst_n) feed_take);
  end

endmodule

bind jfh_recover jfh_recover_chk u_recover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_cfg(csr_cfg),
    .csr_feed_cfg(csr_feed_cfg),
    .csr_feed_clear(csr_feed_clear),
    .csr_line_enable(csr_line_enable),
    .arb_feed_view(arb_feed_view),
    .arb_rec_hole_evt(arb_rec_hole_evt),
    .rec_arb_loss_valid(rec_arb_loss_valid),
    .rec_arb_loss_feed(rec_arb_loss.feed),
    // the feed table's ready stays inside jfh_arb, so it is read from the sibling u_arb
    .tab_loss_ready(u_arb.tab_loss_ready),
    .loss_pick_valid(loss_pick_valid),
    .loss_pick_feed(loss_pick_feed),
    .rec_tx_valid(rec_tx_valid),
    .rec_tx_req(rec_tx_req),
    .tx_rec_ready(tx_rec_ready),
    .request_pick_valid(request_pick_valid),
    .request_fire(request_fire),
    .rec_csr_evt(rec_csr_evt)
);
