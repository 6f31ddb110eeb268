module jfh_gapbuf_rsv_cov
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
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
    input logic          [NFEEDS-1:0][CNT_W-1:0] used_q
);

  typedef enum int {
    CAUSE_QUOTA = 0,
    CAUSE_POOL  = 1
  } cause_e;

  typedef enum int {
    SOURCE_FLOOR = 0,
    SOURCE_POOL  = 1
  } source_e;

  cause_e  sample_cause;
  source_e sample_source;
  logic    sample_granted;

  covergroup cg_reservation;
    cp_granted: coverpoint sample_granted {bins granted = {1'b1}; bins refused = {1'b0};}
    cp_source: coverpoint sample_source {bins floor = {SOURCE_FLOOR}; bins pool = {SOURCE_POOL};}
    cx_granted_source: cross cp_granted, cp_source;
    cp_cause: coverpoint sample_cause iff (!sample_granted) {
      bins quota = {CAUSE_QUOTA}; bins pool = {CAUSE_POOL};
    }
    cx_cause_source: cross cp_cause, cp_source;
  endgroup

  cg_reservation reservation_cov = new;

  // the lanes are granted in order, so each sees the usage of the lanes before it
  always @(posedge clk) begin
    logic [NFEEDS-1:0][CNT_W-1:0] running;
    logic [CNT_W-1:0] now;
    logic [CNT_W-1:0] after;
    logic [CNT_W-1:0] floor_pages;
    logic [CNT_W+1:0] quota;
    if (rst_n) begin
      running = used_q;
      for (int i = 0; i < NLANES; i++) begin
        if (arb_gb_rsv_valid[i]) begin
          now = running[arb_gb_rsv[i].feed];
          after = now + CNT_W'(arb_gb_rsv[i].pages);
          floor_pages = feed_active[arb_gb_rsv[i].feed] ? CNT_W'(csr_floor_pages) : '0;
          quota = (CNT_W + 2)'({csr_feed_cfg[arb_gb_rsv[i].feed].quota_kib, 2'b00});
          sample_granted = grant[i];
          sample_source = (after <= floor_pages) ? SOURCE_FLOOR : SOURCE_POOL;
          sample_cause = ((CNT_W + 2)'(after) > quota) ? CAUSE_QUOTA : CAUSE_POOL;
          reservation_cov.sample();
          if (grant[i]) begin
            running[arb_gb_rsv[i].feed] = after;
          end
        end
      end
    end
  end

endmodule

bind jfh_gapbuf_rsv jfh_gapbuf_rsv_cov #(
    .CNT_W(CNT_W)
) u_rsv_cov (
    .clk(clk),
    .rst_n(rst_n),
    .csr_floor_pages(csr_floor_pages),
    .csr_feed_cfg(csr_feed_cfg),
    .feed_active(feed_active),
    .arb_gb_rsv_valid(arb_gb_rsv_valid),
    .arb_gb_rsv(arb_gb_rsv),
    .grant(grant),
    .used_q(used)
);
