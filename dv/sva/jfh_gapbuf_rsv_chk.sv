module jfh_gapbuf_rsv_chk
  import jfh_pkg::*;
#(
    parameter int CNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic          [  PAGE_W:0]            csr_floor_pages,
    input jfh_feed_cfg_t [NFEEDS-1:0]            csr_feed_cfg,
    input logic          [NFEEDS-1:0]            feed_active,
    input logic          [NLANES-1:0]            arb_gb_rsv_valid,
    input jfh_rsv_req_t  [NLANES-1:0]            arb_gb_rsv,
    input logic          [NLANES-1:0]            grant,
    input logic          [NFEEDS-1:0][CNT_W-1:0] used_q,
    input logic          [NFEEDS-1:0]            gb_csr_floor_held
);

  localparam int SETTLE = 3;

  logic [NFEEDS-1:0] active_q;
  logic [PAGE_W:0] floor_q;
  logic [NFEEDS-1:0][QUOTA_KIB_W-1:0] quota_q;
  logic limits_moved;
  logic [1:0] settle_q;
  logic [1:0] awake_q;
  logic floor_raised;
  int held;
  int taken;
  int lane_after[NLANES];
  int lane_growth[NLANES];
  logic [NLANES-1:0] lane_in_quota;
  logic [NLANES-1:0] lane_shared;

  function automatic int floor_of(int f);
    return feed_active[f] ? int'(csr_floor_pages) : 0;
  endfunction

  // each lane against the counts plus the grants of its feed in earlier lanes
  always_comb begin
    held = 0;
    for (int f = 0; f < NFEEDS; f++) begin
      held += (int'(used_q[f]) > floor_of(f)) ? int'(used_q[f]) : floor_of(f);
    end
    taken = 0;
    lane_shared = '0;
    for (int i = 0; i < NLANES; i++) begin
      int f;
      int now;
      int floor_pages;
      f   = int'(arb_gb_rsv[i].feed);
      now = int'(used_q[f]);
      for (int j = 0; j < i; j++) begin
        if (grant[j] && (arb_gb_rsv[j].feed == arb_gb_rsv[i].feed)) begin
          now += int'(arb_gb_rsv[j].pages);
        end
        if (i != REC_LANE && arb_gb_rsv_valid[i] && arb_gb_rsv_valid[j] && (arb_gb_rsv[j].feed == arb_gb_rsv[i].feed)) begin
          lane_shared[i] = 1'b1;
        end
      end
      floor_pages = floor_of(f);
      lane_after[i] = now + int'(arb_gb_rsv[i].pages);
      lane_growth[i] = ((lane_after[i] > floor_pages) ? lane_after[i] : floor_pages) -
          ((now > floor_pages) ? now : floor_pages);
      lane_in_quota[i] = lane_after[i] <= int'(csr_feed_cfg[f].quota_kib) * 4;
      if (grant[i]) begin
        taken += lane_growth[i];
      end
    end
  end

  // cycles since a floor was added
  assign floor_raised = ((feed_active & ~active_q) != '0) || (csr_floor_pages > floor_q);

  // a floor or quota written in this cycle
  always_comb begin
    limits_moved = ((feed_active & ~active_q) != '0) || (csr_floor_pages != floor_q);
    for (int f = 0; f < NFEEDS; f++) begin
      if (csr_feed_cfg[f].quota_kib != quota_q[f]) begin
        limits_moved = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      floor_q  <= '0;
      quota_q  <= '0;
      settle_q <= '0;
      awake_q  <= '0;
    end else begin
      if (awake_q != 2'(SETTLE)) begin
        awake_q <= awake_q + 1'b1;
      end
      active_q <= feed_active;
      floor_q  <= csr_floor_pages;
      for (int f = 0; f < NFEEDS; f++) begin
        quota_q[f] <= csr_feed_cfg[f].quota_kib;
      end
      if (floor_raised) begin
        settle_q <= 2'd1;
      end else if (settle_q != 2'(SETTLE)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // The registered pool sum takes a new floor three cycles late, so the pool
  // bound is checked from then on. jfh_csr checks a new floor against the pool
  // before it enables the feed.
  a_pool_not_overcommitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !floor_raised && (settle_q == 2'(SETTLE)) |->
      taken <= ((held > NPAGES) ? 0 : NPAGES - held));

  // The pool sum takes a feed's state three cycles late, so an idle feed
  // shows busy until then. Reset clears the sum, so the check starts three
  // cycles after it.
  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    a_idle_floor_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        (awake_q == 2'(SETTLE)) && !feed_active[f] && !gb_csr_floor_held[f] |->
        !$past(
        feed_active[f], 1
    ) && !$past(
        feed_active[f], 2
    ) && !$past(
        feed_active[f], 3
    ));
  end

  for (genvar i = 0; i < NLANES; i++) begin : g_lane
    a_quota_kept :
    assert property (@(posedge clk) disable iff (!rst_n) grant[i] |-> lane_in_quota[i]);

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) grant[i] |-> arb_gb_rsv_valid[i]);

    // The unit reads floor and quota from registered copies, so in the cycle
    // one of them is written, or a floor appears, a request may see no floor.
    a_floor_request_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_gb_rsv_valid[i] && lane_in_quota[i] && (lane_growth[i] == 0) &&
        !lane_shared[i] && !limits_moved |-> grant[i]);

    // a feed belongs to one pair, so its frames reach one pair lane
    a_pair_feed_once :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_shared[i]);

    c_refused_behind_pool :
    cover property (@(posedge clk) disable iff (!rst_n)
        arb_gb_rsv_valid[i] && lane_in_quota[i] && !grant[i] &&
        (lane_growth[i] <= NPAGES - held - taken));
  end

endmodule

bind jfh_gapbuf_rsv jfh_gapbuf_rsv_chk #(
    .CNT_W(CNT_W)
) u_rsv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_floor_pages(csr_floor_pages),
    .csr_feed_cfg(csr_feed_cfg),
    .feed_active(feed_active),
    .arb_gb_rsv_valid(arb_gb_rsv_valid),
    .arb_gb_rsv(arb_gb_rsv),
    .grant(grant),
    .used_q(used),
    .gb_csr_floor_held(gb_csr_floor_held)
);
