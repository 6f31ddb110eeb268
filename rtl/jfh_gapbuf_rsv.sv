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

    output logic [  PAGE_W:0] gb_csr_pool_pages,
    output logic [NFEEDS-1:0] gb_csr_floor_held
);

  localparam int GROUP = 8;
  localparam int NGROUPS = (NFEEDS + GROUP - 1) / GROUP;
  localparam int SUM_W = PAGE_W + 1 + $clog2(NFEEDS + 1);
  localparam int QUOTA_W = QUOTA_KIB_W + 2;
  localparam int CNT_W = (QUOTA_W > PAGE_W + 1) ? QUOTA_W : PAGE_W + 1;
  localparam int ROOM_W = RSV_W + 1;
  localparam int ROOM_MAX = (1 << ROOM_W) - 1;
  localparam int POOL_W = $clog2(NLANES * RSV_MAX + 1);
  localparam int POOL_MAX = (1 << POOL_W) - 1;
  localparam int RETURN_W = $clog2(NLANES * RSV_MAX + NRELEASE + 1);

  logic [NFEEDS-1:0][CNT_W-1:0] base_q;
  logic [NFEEDS-1:0][RSV_W-1:0] pair_add_q;
  logic [NFEEDS-1:0][RSV_W-1:0] rec_add_q;
  logic [NFEEDS-1:0][QUOTA_W-1:0] quota_q;
  logic [PAGE_W:0] floor_q;
  logic [NFEEDS-1:0] active_q;
  logic [NFEEDS-1:0] active_s2_q;
  logic [NFEEDS-1:0] active_s3_q;
  logic [NLANES-1:0] return_valid_q;
  feed_t [NLANES-1:0] return_feed_q;
  logic [NLANES-1:0][RSV_W-1:0] return_pages_q;
  logic [NRELEASE-1:0] release_valid_q;
  feed_t [NRELEASE-1:0] release_feed_q;
  logic [NFEEDS-1:0][CNT_W-1:0] term_s1_q;
  logic [NGROUPS-1:0][SUM_W-1:0] part_s2_q;
  logic [SUM_W-1:0] total_s3_q;
  logic [NLANES-1:0][RSV_W-1:0] growth_q;
  logic [1:0][POOL_W-1:0] recent_q;
  logic [NLANES-1:0] ok_q;
  logic [NFEEDS-1:0] pressure_q;
  logic [NLANES-1:0] refused_q;
  jfh_rsv_req_t [NLANES-1:0] refused_feed_q;

  logic [NFEEDS-1:0][ROOM_W-1:0] quota_room;
  logic [NFEEDS-1:0][ROOM_W-1:0] floor_room;
  logic [NFEEDS-1:0] quota_same;
  logic [NFEEDS-1:0] floor_same;
  logic [NLANES-1:0] lane_quota_same;
  logic [NLANES-1:0][ROOM_W-1:0] lane_quota_room;
  logic [NLANES-1:0][ROOM_W-1:0] lane_floor_room;
  logic [NLANES-1:0] fits;
  logic [NLANES-1:0][RSV_W-1:0] growth;
  logic [NLANES-1:0] candidate;
  logic [NPAIRS-1:0] alone;
  logic [NLANES-1:0][POOL_W-1:0] ahead;
  logic [POOL_W-1:0] recent_sum;
  logic [POOL_W-1:0] pool_avail;
  logic [NPAIRS-1:0] partner;
  logic [RSV_W-1:0] partner_pages;
  logic partner_grant;
  logic [RSV_W-1:0] rec_growth;
  logic [NPAIRS-1:0] pair_grant;
  logic rec_grant;
  logic [NLANES-1:0] grant;
  logic [NLANES-1:0][RSV_W-1:0] grant_growth;
  logic [NFEEDS-1:0][CNT_W-1:0] used;
  logic [NFEEDS-1:0][CNT_W-1:0] base_next;
  logic [NFEEDS-1:0][RSV_W-1:0] pair_add_next;
  logic [NFEEDS-1:0][RSV_W-1:0] rec_add_next;

  function automatic logic [CNT_W-1:0] floor_of(input feed_t f);
    return feed_active[f] ? CNT_W'(csr_floor_pages) : '0;
  endfunction

  // headroom above a count, saturated past two requests
  // The two compares and the low bits run side by side, so no compare waits
  // for a full-width subtract. count + ROOM_MAX comes from flops.
  function automatic logic [ROOM_W-1:0] room_of(input logic [CNT_W-1:0] limit,
                                                input logic [CNT_W-1:0] count);
    logic [CNT_W:0] count_high;
    count_high = {1'b0, count} + (CNT_W + 1)'(ROOM_MAX);
    if (limit < count) begin
      return '0;
    end
    if ({1'b0, limit} >= count_high) begin
      return ROOM_W'(ROOM_MAX);
    end
    return limit[ROOM_W-1:0] - count[ROOM_W-1:0];
  endfunction

  // pages of a request beyond the feed's unused floor
  function automatic logic [RSV_W-1:0] beyond(input logic [ROOM_W-1:0] pages,
                                              input logic [ROOM_W-1:0] floor_left);
    return (pages > floor_left) ? RSV_W'(pages - floor_left) : '0;
  endfunction

  // a request with no growth takes nothing from the pool
  function automatic logic pool_fits(input logic [POOL_W-1:0] earlier,
                                     input logic [RSV_W-1:0] extra);
    return (extra == '0) || (({1'b0, earlier} + (POOL_W + 1)'(extra)) <= {1'b0, pool_avail});
  endfunction

  // Headroom per feed comes from flops only, so it is ready before the
  // requests. The limits are registered copies. In the cycle a floor changes
  // or appears, a request sees no floor, and in the cycle its quota changes it
  // is refused.
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      quota_room[f] = room_of(CNT_W'(quota_q[f]), used[f]);
      floor_room[f] = room_of(active_q[f] ? CNT_W'(floor_q) : '0, used[f]);
      quota_same[f] = quota_q[f] == {csr_feed_cfg[f].quota_kib, 2'b00};
      floor_same[f] = feed_active[f] && (csr_floor_pages == floor_q);
    end
  end

  // pool left, less the grants not yet in the registered sum
  always_comb begin
    logic [SUM_W-1:0] pool_left;
    recent_sum = '0;
    for (int i = 0; i < NLANES; i++) begin
      recent_sum = recent_sum + POOL_W'(growth_q[i]);
    end
    pool_left = SUM_W'(NPAGES) - total_s3_q - SUM_W'(recent_sum) - SUM_W'(recent_q[0]) -
        SUM_W'(recent_q[1]);
    if (pool_left[SUM_W-1]) begin
      pool_avail = '0;
    end else if ((pool_left & ~SUM_W'(POOL_MAX)) != '0) begin
      pool_avail = POOL_W'(POOL_MAX);
    end else begin
      pool_avail = POOL_W'(pool_left);
    end
  end

  // every lane against the counts at the start of the cycle
  always_comb begin
    for (int i = 0; i < NLANES; i++) begin
      lane_quota_room[i] = quota_room[arb_gb_rsv[i].feed];
      lane_floor_room[i] = floor_same[arb_gb_rsv[i].feed] ? floor_room[arb_gb_rsv[i].feed] : '0;
      lane_quota_same[i] = quota_same[arb_gb_rsv[i].feed];
      fits[i] = ROOM_W'(arb_gb_rsv[i].pages) <= lane_quota_room[i];
      growth[i] = beyond(ROOM_W'(arb_gb_rsv[i].pages), lane_floor_room[i]);
    end
  end

  // A feed belongs to one pair, so two pair lanes never carry the same feed in
  // one cycle. Should they, the later one is refused to keep the quota exact.
  always_comb begin
    for (int i = 0; i < NPAIRS; i++) begin
      logic shared;
      shared = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (arb_gb_rsv_valid[j] && (arb_gb_rsv[j].feed == arb_gb_rsv[i].feed)) begin
          shared = 1'b1;
        end
      end
      candidate[i] = arb_gb_rsv_valid[i] && fits[i];
      alone[i] = !shared;
    end
    candidate[REC_LANE] = arb_gb_rsv_valid[REC_LANE];
  end

  // pool growth of the candidates in earlier lanes
  always_comb begin
    for (int i = 0; i < NLANES; i++) begin
      ahead[i] = '0;
      for (int j = 0; j < i; j++) begin
        if (candidate[j]) begin
          ahead[i] = ahead[i] + POOL_W'(growth[j]);
        end
      end
    end
  end

  // pair lanes
  always_comb begin
    for (int i = 0; i < NPAIRS; i++) begin
      pair_grant[i] = candidate[i] && alone[i] && lane_quota_same[i] &&
          pool_fits(ahead[i], growth[i]);
    end
  end

  // the recovery lane, alone or behind the pair lane with its feed
  always_comb begin
    logic found;
    logic [ROOM_W-1:0] both;
    logic fits_behind;
    logic [RSV_W-1:0] growth_behind;
    logic ok_alone;
    logic ok_behind;
    found = 1'b0;
    partner = '0;
    partner_pages = '0;
    for (int j = 0; j < NPAIRS; j++) begin
      if (!found && arb_gb_rsv_valid[j] && (arb_gb_rsv[j].feed == arb_gb_rsv[REC_LANE].feed)) begin
        found = 1'b1;
        partner[j] = 1'b1;
        partner_pages = arb_gb_rsv[j].pages;
      end
    end
    partner_grant = (partner & pair_grant) != '0;
    both = ROOM_W'(arb_gb_rsv[REC_LANE].pages) + ROOM_W'(partner_pages);
    fits_behind = both <= lane_quota_room[REC_LANE];
    if (ROOM_W'(partner_pages) >= lane_floor_room[REC_LANE]) begin
      growth_behind = arb_gb_rsv[REC_LANE].pages;
    end else begin
      growth_behind = beyond(both, lane_floor_room[REC_LANE]);
    end
    ok_alone = fits[REC_LANE] && pool_fits(ahead[REC_LANE], growth[REC_LANE]);
    ok_behind = fits_behind && pool_fits(ahead[REC_LANE], growth_behind);
    rec_grant  = candidate[REC_LANE] && lane_quota_same[REC_LANE] &&
        (partner_grant ? ok_behind : ok_alone);
    rec_growth = partner_grant ? growth_behind : growth[REC_LANE];
  end

  assign grant = {rec_grant, pair_grant};

  always_comb begin
    for (int i = 0; i < NLANES; i++) begin
      grant_growth[i] = (i == REC_LANE) ? rec_growth : growth[i];
    end
  end

  // pages held or reserved per feed
  // The last cycle's grants are kept apart from the count and added from flops,
  // so a grant only gates the pages into their register.
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      used[f] = base_q[f] + CNT_W'(pair_add_q[f]) + CNT_W'(rec_add_q[f]);
    end
  end

  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      logic [RETURN_W-1:0] returned;
      logic [NPAIRS-1:0] hit;
      logic found;
      logic [RSV_W-1:0] pair_pages;
      logic [CNT_W:0] left;

      returned = '0;
      for (int i = 0; i < NLANES; i++) begin
        if (return_valid_q[i] && (return_feed_q[i] == feed_t'(f))) begin
          returned = returned + RETURN_W'(return_pages_q[i]);
        end
      end
      for (int r = 0; r < NRELEASE; r++) begin
        if (release_valid_q[r] && (release_feed_q[r] == feed_t'(f))) begin
          returned = returned + 1'b1;
        end
      end
      left = {1'b0, used[f]} - (CNT_W + 1)'(returned);
      base_next[f] = (csr_feed_clear[f] || left[CNT_W]) ? '0 : left[CNT_W-1:0];

      hit = '0;
      found = 1'b0;
      pair_pages = '0;
      for (int i = 0; i < NPAIRS; i++) begin
        if (!found && arb_gb_rsv_valid[i] && (arb_gb_rsv[i].feed == feed_t'(f))) begin
          found = 1'b1;
          hit[i] = 1'b1;
          pair_pages = arb_gb_rsv[i].pages;
        end
      end
      pair_add_next[f] = ((hit & pair_grant) != '0) && !csr_feed_clear[f] ? pair_pages : '0;
      rec_add_next[f] = rec_grant && (arb_gb_rsv[REC_LANE].feed == feed_t'(f)) &&
          !csr_feed_clear[f] ? arb_gb_rsv[REC_LANE].pages : '0;
    end
  end

  // Returns are registered before they reach the counts, and the registered
  // pool sum lags by three cycles. Grants of those cycles are added back, so
  // the pool is never overcommitted, and returns show up late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
      pair_add_q <= '0;
      rec_add_q <= '0;
      quota_q <= '0;
      floor_q <= '0;
      active_q <= '0;
      active_s2_q <= '0;
      active_s3_q <= '0;
      return_valid_q <= '0;
      return_feed_q <= '0;
      return_pages_q <= '0;
      release_valid_q <= '0;
      release_feed_q <= '0;
      term_s1_q <= '0;
      part_s2_q <= '0;
      total_s3_q <= '0;
      growth_q <= '0;
      recent_q <= '0;
      ok_q <= '0;
      refused_q <= '0;
      refused_feed_q <= '0;
      pressure_q <= '0;
    end else begin
      base_q <= base_next;
      pair_add_q <= pair_add_next;
      rec_add_q <= rec_add_next;
      for (int f = 0; f < NFEEDS; f++) begin
        quota_q[f] <= {csr_feed_cfg[f].quota_kib, 2'b00};
      end
      floor_q <= csr_floor_pages;
      active_q <= feed_active;
      active_s2_q <= active_q;
      active_s3_q <= active_s2_q;
      return_valid_q <= write_rsv_return_valid;
      for (int i = 0; i < NLANES; i++) begin
        if (write_rsv_return_valid[i]) begin
          return_feed_q[i]  <= write_rsv_return_feed[i];
          return_pages_q[i] <= write_rsv_return_pages[i];
        end
      end
      release_valid_q <= release_rsv_valid;
      for (int r = 0; r < NRELEASE; r++) begin
        if (release_rsv_valid[r]) begin
          release_feed_q[r] <= release_rsv_feed[r];
        end
      end
      for (int f = 0; f < NFEEDS; f++) begin
        term_s1_q[f] <= (used[f] > floor_of(feed_t'(f))) ? used[f] : floor_of(feed_t'(f));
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
      for (int i = 0; i < NLANES; i++) begin
        growth_q[i] <= grant[i] ? grant_growth[i] : '0;
      end
      recent_q[0] <= recent_sum;
      recent_q[1] <= recent_q[0];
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

  // A disabled feed stays busy until the pool sum no longer counts its floor.
  // The view's busy is left out to keep arb_feed_view off the path to
  // gb_csr_feed_busy, because jfh_csr adds it to the feed's busy on its own.
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      gb_csr_floor_held[f] = !csr_feed_cfg[f].enable &&
          (active_q[f] || active_s2_q[f] || active_s3_q[f]);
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
