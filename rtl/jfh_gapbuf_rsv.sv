module jfh_gapbuf_rsv
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
#(
    parameter int NRELEASE = 2
) (
    input logic clk,
    input logic rst_n,

    input logic          [  PAGE_W:0] csr_floor_pages,
    input jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg,
    input logic          [NFEEDS-1:0] csr_feed_clear,
    input logic          [NFEEDS-1:0] feed_active,

    input  logic         [NLANES-1:0] arb_gb_rsv_valid,
    input  jfh_rsv_req_t [NLANES-1:0] arb_gb_rsv,
    output logic         [NLANES-1:0] gb_arb_rsv_ok,
    output logic         [NFEEDS-1:0] gb_rec_pressure,

    input logic  [NLANES-1:0]            write_rsv_return_valid,
    input feed_t [NLANES-1:0]            write_rsv_return_feed,
    input logic  [NLANES-1:0][RSV_W-1:0] write_rsv_return_pages,

    input logic  [NRELEASE-1:0] release_rsv_valid,
    input feed_t [NRELEASE-1:0] release_rsv_feed,

    output logic [PAGE_W:0] gb_csr_pool_pages
);

  localparam int GROUP = 8;
  localparam int NGROUPS = (NFEEDS + GROUP - 1) / GROUP;
  localparam int SUM_W = PAGE_W + 1 + $clog2(NFEEDS + 1);
  localparam int QUOTA_W = QUOTA_KIB_W + 2;
  localparam int CNT_W = SUM_W;
  localparam int QUOTA_CMP_W = (CNT_W > QUOTA_W) ? CNT_W : QUOTA_W;

  logic [NFEEDS-1:0][CNT_W-1:0] used_q;
  logic [NFEEDS-1:0][CNT_W-1:0] term_s1_q;
  logic [NGROUPS-1:0][SUM_W-1:0] part_s2_q;
  logic [SUM_W-1:0] total_s3_q;
  logic [2:0][SUM_W-1:0] recent_q;
  logic [NLANES-1:0] ok_q;
  logic [NFEEDS-1:0] pressure_q;
  logic [NLANES-1:0] refused_q;
  jfh_rsv_req_t [NLANES-1:0] refused_feed_q;

  logic [NLANES-1:0] grant;
  logic [SUM_W-1:0] grant_terms;
  logic [NFEEDS-1:0][CNT_W-1:0] used_next;

  function automatic logic [CNT_W-1:0] floor_of(input feed_t f);
    return feed_active[f] ? CNT_W'(csr_floor_pages) : '0;
  endfunction

  // lane-order grant chain
  always_comb begin
    logic [SUM_W-1:0] pool_left;
    logic [NFEEDS-1:0][CNT_W-1:0] running;
    pool_left = SUM_W'(NPAGES) - total_s3_q - recent_q[0] - recent_q[1] - recent_q[2];
    if (pool_left[SUM_W-1]) begin
      pool_left = '0;
    end
    running = used_q;
    grant = '0;
    grant_terms = '0;
    for (int i = 0; i < NLANES; i++) begin
      logic [  CNT_W-1:0] now;
      logic [  CNT_W-1:0] after;
      logic [  CNT_W-1:0] fl;
      logic [  CNT_W-1:0] growth;
      logic [QUOTA_W-1:0] quota;
      now = running[arb_gb_rsv[i].feed];
      after = now + CNT_W'(arb_gb_rsv[i].pages);
      fl = floor_of(arb_gb_rsv[i].feed);
      quota = {csr_feed_cfg[arb_gb_rsv[i].feed].quota_kib, 2'b00};
      growth = ((after > fl) ? after : fl) - ((now > fl) ? now : fl);
      if (arb_gb_rsv_valid[i] && (QUOTA_CMP_W'(after) <= QUOTA_CMP_W'(quota)) && (growth <= pool_left)) begin
        grant[i] = 1'b1;
        running[arb_gb_rsv[i].feed] = after;
        pool_left = pool_left - growth;
        grant_terms = grant_terms + growth;
      end
    end
  end

  // pages held or reserved per feed
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      logic [CNT_W-1:0] add;
      logic [CNT_W-1:0] sub;
      add = '0;
      sub = '0;
      for (int i = 0; i < NLANES; i++) begin
        if (grant[i] && (arb_gb_rsv[i].feed == feed_t'(f))) begin
          add = add + CNT_W'(arb_gb_rsv[i].pages);
        end
        if (write_rsv_return_valid[i] && (write_rsv_return_feed[i] == feed_t'(f))) begin
          sub = sub + CNT_W'(write_rsv_return_pages[i]);
        end
      end
      for (int r = 0; r < NRELEASE; r++) begin
        if (release_rsv_valid[r] && (release_rsv_feed[r] == feed_t'(f))) begin
          sub = sub + 1'b1;
        end
      end
      if (csr_feed_clear[f]) begin
        used_next[f] = '0;
      end else if ((used_q[f] + add) < sub) begin
        used_next[f] = '0;
      end else begin
        used_next[f] = used_q[f] + add - sub;
      end
    end
  end

  // registered sum of max(used, floor), lagging by three cycles
  // Grants of the last three cycles are added back in recent_q, so the pool
  // is never overcommitted. Returns in those cycles show up late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      term_s1_q <= '0;
      part_s2_q <= '0;
      total_s3_q <= '0;
      recent_q <= '0;
      ok_q <= '0;
      refused_q <= '0;
      refused_feed_q <= '0;
      pressure_q <= '0;
    end else begin
      used_q <= used_next;
      for (int f = 0; f < NFEEDS; f++) begin
        term_s1_q[f] <= (used_q[f] > floor_of(feed_t'(f))) ? used_q[f] : floor_of(feed_t'(f));
      end
      for (int g = 0; g < NGROUPS; g++) begin
        logic [SUM_W-1:0] part;
        part = '0;
        for (int k = 0; k < GROUP; k++) begin
          if (g * GROUP + k < NFEEDS) begin
            part = part + SUM_W'(term_s1_q[g*GROUP+k]);
          end
        end
        part_s2_q[g] <= part;
      end
      begin
        logic [SUM_W-1:0] total;
        total = '0;
        for (int g = 0; g < NGROUPS; g++) begin
          total = total + part_s2_q[g];
        end
        total_s3_q <= total;
      end
      recent_q[0] <= grant_terms;
      recent_q[1] <= recent_q[0];
      recent_q[2] <= recent_q[1];
      ok_q <= grant;
      refused_q <= arb_gb_rsv_valid & ~grant;
      refused_feed_q <= arb_gb_rsv;
      pressure_q <= '0;
      for (int i = 0; i < NLANES; i++) begin
        if (refused_q[i]) begin
          pressure_q[refused_feed_q[i].feed] <= 1'b1;
        end
      end
    end
  end

  assign gb_arb_rsv_ok   = ok_q;
  assign gb_rec_pressure = pressure_q;

  always_comb begin
    logic [SUM_W-1:0] pool;
    pool = SUM_W'(NPAGES) - total_s3_q;
    gb_csr_pool_pages = pool[SUM_W-1] ? '0 : pool[PAGE_W:0];
  end

endmodule
