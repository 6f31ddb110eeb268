module jfh_gapbuf_prove
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,

    // free choices of the lanes
    input logic  [NLANES-1:0]                 env_gb_rsv_go,
    input feed_t [NLANES-1:0]                 env_gb_feed,
    input logic  [NLANES-1:0]                 env_gb_fill,
    input seq_t  [NLANES-1:0]                 env_gb_seq,
    input logic  [NLANES-1:0][           1:0] env_gb_count,
    input logic  [NLANES-1:0][AREA_LEN_W-1:0] env_gb_area_len,
    input logic  [NLANES-1:0]                 env_gb_word_valid,
    input logic  [NLANES-1:0][    WORD_W-1:0] env_gb_word_data,
    input logic  [NLANES-1:0]                 env_gb_bad,

    // free choices of the feed state and the output
    input logic       env_gb_dset_valid,
    input jfh_dset_t  env_gb_dset,
    input logic       env_gb_close_valid,
    input jfh_close_t env_gb_close,
    input logic       env_gb_hdr_ready,
    input logic       env_gb_out_word_ready
);

  localparam int NSOURCES = NLANES + NPAIRS + 1;
  localparam int AREA_LEN_MAX = 60;
  localparam int CNT_W = $clog2(NPAGES + 1);

  typedef enum logic [1:0] {
    LANE_IDLE  = 2'd0,
    LANE_ASK   = 2'd1,
    LANE_HDR   = 2'd2,
    LANE_WORDS = 2'd3
  } lane_state_e;

  logic rst_n;
  logic [1:0] reset_count_q = '0;

  jfh_global_cfg_t csr_cfg;
  jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg;
  jfh_feed_view_t [NFEEDS-1:0] arb_feed_view;

  logic [NLANES-1:0] arb_gb_rsv_valid;
  jfh_rsv_req_t [NLANES-1:0] arb_gb_rsv;
  logic [NLANES-1:0] gb_arb_rsv_ok;
  logic [NLANES-1:0] arb_gb_wr_hdr_valid;
  jfh_wr_hdr_t [NLANES-1:0] arb_gb_wr_hdr;
  logic [NLANES-1:0] gb_arb_wr_hdr_ready;
  logic [NLANES-1:0] arb_gb_wr_word_valid;
  jfh_word_t [NLANES-1:0] arb_gb_wr_word;
  logic [NLANES-1:0] gb_arb_wr_word_ready;
  logic [NLANES-1:0] gb_arb_retire_valid;
  jfh_retire_t [NLANES-1:0] gb_arb_retire;
  logic [NPAIRS-1:0] gb_arb_drained_valid;
  feed_t [NPAIRS-1:0] gb_arb_drained_feed;
  seq_t [NFEEDS-1:0] gb_arb_drain_seq;
  logic [NFEEDS-1:0] gb_arb_drain_epoch;
  logic [NLANES-1:0] arb_gb_dset_valid;
  jfh_dset_t [NLANES-1:0] arb_gb_dset;
  logic arb_gb_close_valid;
  jfh_close_t arb_gb_close;
  logic [NFEEDS-1:0] gb_arb_loss_pending;
  logic gb_arb_hole_valid;
  jfh_hole_t gb_arb_hole;
  logic [NPAIRS-1:0] gb_out_hdr_valid;
  jfh_seg_hdr_t [NPAIRS-1:0] gb_out_hdr;
  logic [NPAIRS-1:0] out_gb_hdr_ready;
  logic [NPAIRS-1:0] gb_out_word_valid;
  jfh_word_t [NPAIRS-1:0] gb_out_word;
  logic [NPAIRS-1:0] out_gb_word_ready;
  logic [NFEEDS-1:0] gb_rec_pressure;
  logic [NFEEDS-1:0] gb_csr_feed_busy;
  logic [PAGE_W:0] gb_csr_free_pages;
  logic [PAGE_W:0] gb_csr_pool_pages;

  lane_state_e [NLANES-1:0] lane_state_q;
  jfh_wr_hdr_t [NLANES-1:0] lane_hdr_q;
  logic [NLANES-1:0][AREA_LEN_W:0] lane_words_q;
  logic [NLANES-1:0] lane_start;
  jfh_wr_hdr_t [NLANES-1:0] lane_hdr;
  logic [NFEEDS-1:0] fill_owned_q;
  logic [NFEEDS-1:0] epoch_q;
  seq_t [NFEEDS-1:0][1:0] list_end_q;

  logic [NPAGES-1:0] page_free_q;
  logic alloc_valid;
  logic [PAGE_W-1:0] alloc_page;
  logic release_valid;
  logic [PAGE_W-1:0] release_page;
  logic [CNT_W-1:0] free_pages;

  // the only initial value in the proof, so reset is asserted in the first two cycles
  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  assign rst_n = (reset_count_q == 2'd2);

  // configuration, quotas of 8 and 4 pages and a floor of 1
  always_comb begin
    csr_cfg = '0;
    csr_cfg.floor_pages = (PAGE_W + 1)'(1);
    for (int f = 0; f < NFEEDS; f++) begin
      csr_feed_cfg[f] = '0;
      csr_feed_cfg[f].enable = 1'b1;
      csr_feed_cfg[f].quota_kib = (f == 0) ? QUOTA_KIB_W'(2) : QUOTA_KIB_W'(1);
    end
  end

  always_comb begin
    arb_feed_view = '0;
    for (int f = 0; f < NFEEDS; f++) begin
      arb_feed_view[f].enabled = 1'b1;
      arb_feed_view[f].started = 1'b1;
      arb_feed_view[f].epoch   = epoch_q[f];
    end
  end

  jfh_gapbuf u_gapbuf (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear('0),
      .arb_feed_view(arb_feed_view),
      .arb_gb_rsv_valid(arb_gb_rsv_valid),
      .arb_gb_rsv(arb_gb_rsv),
      .gb_arb_rsv_ok(gb_arb_rsv_ok),
      .arb_gb_wr_hdr_valid(arb_gb_wr_hdr_valid),
      .arb_gb_wr_hdr(arb_gb_wr_hdr),
      .gb_arb_wr_hdr_ready(gb_arb_wr_hdr_ready),
      .arb_gb_wr_word_valid(arb_gb_wr_word_valid),
      .arb_gb_wr_word(arb_gb_wr_word),
      .gb_arb_wr_word_ready(gb_arb_wr_word_ready),
      .gb_arb_retire_valid(gb_arb_retire_valid),
      .gb_arb_retire(gb_arb_retire),
      .gb_arb_drained_valid(gb_arb_drained_valid),
      .gb_arb_drained_feed(gb_arb_drained_feed),
      .gb_arb_drain_seq(gb_arb_drain_seq),
      .gb_arb_drain_epoch(gb_arb_drain_epoch),
      .arb_gb_dset_valid(arb_gb_dset_valid),
      .arb_gb_dset(arb_gb_dset),
      .arb_gb_close_valid(arb_gb_close_valid),
      .arb_gb_close(arb_gb_close),
      .gb_arb_loss_pending(gb_arb_loss_pending),
      .gb_arb_hole_valid(gb_arb_hole_valid),
      .gb_arb_hole(gb_arb_hole),
      .gb_out_hdr_valid(gb_out_hdr_valid),
      .gb_out_hdr(gb_out_hdr),
      .out_gb_hdr_ready(out_gb_hdr_ready),
      .gb_out_word_valid(gb_out_word_valid),
      .gb_out_word(gb_out_word),
      .out_gb_word_ready(out_gb_word_ready),
      .gb_rec_pressure(gb_rec_pressure),
      .gb_csr_feed_busy(gb_csr_feed_busy),
      .gb_csr_free_pages(gb_csr_free_pages),
      .gb_csr_pool_pages(gb_csr_pool_pages)
  );

  assign out_gb_hdr_ready  = env_gb_hdr_ready;
  assign out_gb_word_ready = env_gb_out_word_ready;

  // lane generators, one frame in flight each
  // lane 0 is the pair lane and writes either list, the recovery lane writes fills only
  always_comb begin
    for (int lane = 0; lane < NLANES; lane++) begin
      lane_hdr[lane] = '0;
      lane_hdr[lane].feed = env_gb_feed[lane];
      lane_hdr[lane].list = (env_gb_fill[lane] || (lane == REC_LANE)) ? LIST_FILL : LIST_BUF;
      lane_hdr[lane].epoch = epoch_q[env_gb_feed[lane]];
      lane_hdr[lane].seq = env_gb_seq[lane];
      lane_hdr[lane].count = COUNT_W'(env_gb_count[lane]);
      lane_hdr[lane].area_len = (env_gb_count[lane] == '0) ? '0 : env_gb_area_len[lane];
      lane_hdr[lane].pages = RSV_W'((32'(frame_rows(lane_hdr[lane].count, lane_hdr[lane].area_len))
                                     + PAGE_ROWS - 1) / PAGE_ROWS);
      lane_start[lane] = rst_n && (lane_state_q[lane] == LANE_IDLE) && env_gb_rsv_go[lane];

      arb_gb_rsv_valid[lane] = lane_start[lane];
      arb_gb_rsv[lane].feed = lane_hdr[lane].feed;
      arb_gb_rsv[lane].pages = lane_hdr[lane].pages;
      arb_gb_wr_hdr_valid[lane] = (lane_state_q[lane] == LANE_HDR);
      arb_gb_wr_hdr[lane] = lane_hdr_q[lane];
      arb_gb_wr_word_valid[lane] = (lane_state_q[lane] == LANE_WORDS) && env_gb_word_valid[lane];
      arb_gb_wr_word[lane] = '0;
      arb_gb_wr_word[lane].data = env_gb_word_data[lane];
      arb_gb_wr_word[lane].last = (lane_words_q[lane] == (AREA_LEN_W + 1)'(1));
      arb_gb_wr_word[lane].status.fcs_error = arb_gb_wr_word[lane].last && env_gb_bad[lane];
    end
  end

  // drain point sets and close events of the pair lane
  always_comb begin
    arb_gb_dset_valid = '0;
    arb_gb_dset = '0;
    arb_gb_dset_valid[0] = rst_n && env_gb_dset_valid;
    arb_gb_dset[0] = env_gb_dset;
    arb_gb_dset[0].epoch = epoch_q[env_gb_dset.feed];
    arb_gb_close_valid = rst_n && env_gb_close_valid;
    arb_gb_close = env_gb_close;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_state_q <= '0;
      lane_hdr_q <= '0;
      lane_words_q <= '0;
      fill_owned_q <= '0;
      epoch_q <= '0;
      list_end_q <= '0;
    end else begin
      for (int lane = 0; lane < NLANES; lane++) begin
        unique case (lane_state_q[lane])
          LANE_IDLE: begin
            if (lane_start[lane]) begin
              lane_state_q[lane] <= LANE_ASK;
              lane_hdr_q[lane] <= lane_hdr[lane];
              lane_words_q[lane] <= area_words(lane_hdr[lane].area_len);
              list_end_q[lane_hdr[lane].feed][lane_hdr[lane].list] <=
                  lane_hdr[lane].seq + seq_t'(lane_hdr[lane].count);
              if (lane_hdr[lane].list == LIST_FILL) begin
                fill_owned_q[lane_hdr[lane].feed] <= 1'b1;
              end
            end
          end
          LANE_ASK: begin
            lane_state_q[lane] <= gb_arb_rsv_ok[lane] ? LANE_HDR : LANE_IDLE;
            if (!gb_arb_rsv_ok[lane] && (lane_hdr_q[lane].list == LIST_FILL)) begin
              fill_owned_q[lane_hdr_q[lane].feed] <= 1'b0;
            end
          end
          LANE_HDR: begin
            if (gb_arb_wr_hdr_ready[lane]) begin
              lane_state_q[lane] <= (lane_hdr_q[lane].count == '0) ? LANE_IDLE : LANE_WORDS;
            end
          end
          default: begin
            if (arb_gb_wr_word_valid[lane] && gb_arb_wr_word_ready[lane]) begin
              lane_words_q[lane] <= lane_words_q[lane] - 1'b1;
              if (arb_gb_wr_word[lane].last) begin
                lane_state_q[lane] <= LANE_IDLE;
              end
            end
          end
        endcase
        if (gb_arb_retire_valid[lane] && (gb_arb_retire[lane].list == LIST_FILL)) begin
          fill_owned_q[gb_arb_retire[lane].feed] <= 1'b0;
        end
      end
      if (arb_gb_close_valid && (arb_gb_close.kind == CLOSE_EPOCH)) begin
        epoch_q[arb_gb_close.feed] <= !epoch_q[arb_gb_close.feed];
        list_end_q[arb_gb_close.feed] <= '0;
      end
    end
  end

  // channel rules of jfh_arb
  for (genvar lane = 0; lane < NLANES; lane++) begin : g_lane
    always_comb begin
      if (lane_start[lane]) begin
        m_count : assume (env_gb_count[lane] <= 2'd2);
        m_area :
        assume ((env_gb_count[lane] == '0) || ((32'(env_gb_area_len[lane]) >= 3 * 32'(
            env_gb_count[lane])) && (32'(env_gb_area_len[lane]) <= AREA_LEN_MAX)));
        m_order :
        assume (seq_before(
            list_end_q[lane_hdr[lane].feed][lane_hdr[lane].list],
            lane_hdr[lane].seq + seq_t'(lane_hdr[lane].count) + seq_t'(env_gb_count[lane] == '0)
        ) && seq_at_or_before(
            list_end_q[lane_hdr[lane].feed][lane_hdr[lane].list] - seq_t'(1), lane_hdr[lane].seq
        ));
        m_fill_owner :
        assume ((lane_hdr[lane].list != LIST_FILL) || !fill_owned_q[lane_hdr[lane].feed]);
        m_feed : assume (int'(lane_hdr[lane].feed) < NFEEDS);
      end
    end
  end

  always_comb begin
    if (arb_gb_close_valid) begin
      m_close_kind : assume (arb_gb_close.kind != CLOSE_DISABLE);
      m_close_loss :
      assume ((arb_gb_close.kind != CLOSE_LOSS) || (!gb_arb_loss_pending[arb_gb_close.feed] &&
                             seq_before(
          arb_gb_close.first, arb_gb_close.last_end
      )));
      m_close_epoch :
      assume ((arb_gb_close.kind != CLOSE_EPOCH) ||
                              (arb_gb_close.epoch == !epoch_q[arb_gb_close.feed]));
    end
  end

  // page owners
  assign alloc_valid = |u_gapbuf.u_free.free_write_grant;
  assign alloc_page  = u_gapbuf.u_free.free_write_page;

  always_comb begin
    release_valid = 1'b0;
    release_page  = '0;
    for (int s = 0; s < NSOURCES; s++) begin
      if (u_gapbuf.release_free_valid[s] && u_gapbuf.free_release_ready[s]) begin
        release_valid = 1'b1;
        release_page  = u_gapbuf.release_free_page[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_free_q <= '1;
    end else begin
      if (alloc_valid) begin
        page_free_q[alloc_page] <= 1'b0;
      end
      if (release_valid) begin
        page_free_q[release_page] <= 1'b1;
      end
    end
  end

  always_comb begin
    free_pages = '0;
    for (int p = 0; p < NPAGES; p++) begin
      free_pages = free_pages + CNT_W'(page_free_q[p]);
    end
  end

  // one owner per page, and the free count matches the owners
  always_comb begin
    if (rst_n) begin
      a_alloc_free : assert (!alloc_valid || page_free_q[alloc_page]);
      a_release_held : assert (!release_valid || !page_free_q[release_page]);
      a_release_single :
      assert ($countones(u_gapbuf.release_free_valid & u_gapbuf.free_release_ready) <= 1);
      a_free_count : assert (32'(gb_csr_free_pages) == 32'(free_pages));
    end
  end

  // no leak once every feed is idle
  always_comb begin
    if (rst_n && (gb_csr_feed_busy == '0) && (lane_state_q == '0) &&
        (u_gapbuf.release_free_valid == '0)) begin
      a_no_leak : assert (gb_csr_free_pages == (PAGE_W + 1)'(NPAGES));
    end
  end

  always_comb begin
    if (rst_n) begin
      c_release : cover (release_valid);
      c_commit : cover (gb_arb_retire_valid[0] && gb_arb_retire[0].good);
    end
  end

endmodule
