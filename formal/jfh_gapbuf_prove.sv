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
  logic [NPAIRS-1:0] gb_arb_pass_valid;
  jfh_pass_t [NPAIRS-1:0] gb_arb_pass;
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
  logic [NLANES-1:0][NFEEDS-1:0][1:0] fill_pending_q;
  logic [NLANES-1:0][NFEEDS-1:0] fill_other;
  logic [NLANES-1:0][NFEEDS-1:0] fill_start_other;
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
      .gb_arb_pass_valid(gb_arb_pass_valid),
      .gb_arb_pass(gb_arb_pass),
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
      fill_pending_q <= '0;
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

            end
          end
          LANE_ASK: begin
            lane_state_q[lane] <= gb_arb_rsv_ok[lane] ? LANE_HDR : LANE_IDLE;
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
        // fill frames of each lane from the start to the retire or a refused reservation
        for (int f = 0; f < NFEEDS; f++) begin
          logic up;
          logic refused;
          logic retired;
          up = lane_start[lane] && (lane_hdr[lane].list == LIST_FILL) &&
              (lane_hdr[lane].feed == feed_t'(f));
          refused = (lane_state_q[lane] == LANE_ASK) && !gb_arb_rsv_ok[lane] &&
              (lane_hdr_q[lane].list == LIST_FILL) && (lane_hdr_q[lane].feed == feed_t'(f));
          retired = gb_arb_retire_valid[lane] && (gb_arb_retire[lane].list == LIST_FILL) &&
              (gb_arb_retire[lane].feed == feed_t'(f));
          fill_pending_q[lane][f] <= fill_pending_q[lane][f] + 2'(up) - 2'(refused) - 2'(retired);
        end
      end
      if (arb_gb_close_valid && (arb_gb_close.kind == CLOSE_EPOCH)) begin
        epoch_q[arb_gb_close.feed] <= !epoch_q[arb_gb_close.feed];
        list_end_q[arb_gb_close.feed] <= '0;
      end
    end
  end

  // a fill list has one writer lane at a time, as the head lock of jfh_arb gives
  always_comb begin
    fill_other = '0;
    fill_start_other = '0;
    for (int lane = 0; lane < NLANES; lane++) begin
      for (int other = 0; other < NLANES; other++) begin
        for (int f = 0; f < NFEEDS; f++) begin
          if ((other != lane) && (fill_pending_q[other][f] != '0)) begin
            fill_other[lane][f] = 1'b1;
          end
          if ((other < lane) && lane_start[other] && (lane_hdr[other].list == LIST_FILL) &&
              (lane_hdr[other].feed == feed_t'(f))) begin
            fill_start_other[lane][f] = 1'b1;
          end
        end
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
        assume ((lane_hdr[lane].list != LIST_FILL) || !(fill_other[lane][lane_hdr[lane].feed] ||
                                                        fill_start_other[lane][lane_hdr[lane].feed]));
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
      // one range per epoch close, sent only once the last loss range has gone out
      m_close_range :
      assume ((arb_gb_close.kind != CLOSE_EPOCH) ||
                              ((arb_gb_close.next_first == arb_gb_close.next_last_end) &&
                               !arb_gb_close.joined && !gb_arb_loss_pending[arb_gb_close.feed]));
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


  // ghost owner of every page
  localparam int OWNER_W = 4;
  localparam int O_FREE = 0;
  localparam int O_FRONT = 1;
  localparam int O_BACK = O_FRONT + NLANES;
  localparam int O_LIST = O_BACK + NLANES;
  localparam int O_ORPHAN = O_LIST + 2 * NFEEDS;
  localparam int O_RELQ = O_ORPHAN + 2 * NFEEDS;
  localparam int RING_PTR_W = PAGE_W;
  localparam int RELQ_W_TOP = PAGE_W + FEED_W;

  typedef logic [OWNER_W-1:0] owner_t;

  owner_t [NPAGES-1:0] owner_q;
  logic [PAGE_W-1:0] link_q[NPAGES];
  pos_t [NFEEDS-1:0][1:0] list_head;
  logic [NLANES-1:0] front_shared_q;
  logic [NLANES-1:0] back_shared_q;
  logic [NLANES-1:0] handoff;
  logic [NFEEDS-1:0][1:0] orphan_now;
  logic [NPAGES-1:0][5:0] free_occ;
  logic [NLANES-1:0][NPAGES-1:0][5:0] front_occ;
  logic [NLANES-1:0][NPAGES-1:0] back_member;
  logic [NLANES-1:0] back_reach;
  logic [NFEEDS-1:0][1:0][NPAGES-1:0] list_member;
  logic [NFEEDS-1:0][1:0] list_reach;
  logic [NPAIRS-1:0][NPAGES-1:0][5:0] relq_occ;

  // write port and drain state, gathered per instance
  logic [NLANES-1:0][2:0] w_state;
  logic [NLANES-1:0] w_spare_valid;
  logic [NLANES-1:0][PAGE_W-1:0] w_spare;
  logic [NLANES-1:0][RSV_MAX:0][PAGE_W-1:0] w_log;
  logic [NLANES-1:0][RSV_W-1:0] w_log_count;
  logic [NLANES-1:0][RSV_W-1:0] w_release_index;
  logic [NLANES-1:0] w_back_valid;
  pos_t [NLANES-1:0] w_back_start;
  pos_t [NLANES-1:0] w_back_end;
  logic [NLANES-1:0] w_has_page;
  logic [NLANES-1:0][PAGE_W-1:0] w_tail_page;
  pos_t [NLANES-1:0] w_start;
  pos_t [NLANES-1:0] w_cursor;
  feed_t [NLANES-1:0] w_feed;
  logic [NLANES-1:0] w_list;
  feed_t [NLANES-1:0] w_back_feed;
  logic [NLANES-1:0] w_back_list;
  logic [NLANES-1:0] w_front;
  logic [NLANES-1:0] w_anchor_has;
  pos_t [NLANES-1:0] w_anchor;
  logic [NPAIRS-1:0] d_release_push;
  logic [NPAIRS-1:0][PAGE_W-1:0] d_release_page;
  logic [NPAIRS-1:0][2:0] d_relq_count;
  logic [NPAIRS-1:0][1:0] d_relq_read;
  logic [NPAIRS-1:0][3:0][PAGE_W-1:0] d_relq_page;

  function automatic owner_t list_owner(input int f, input int l);
    return owner_t'(O_LIST + 2 * f + l);
  endfunction

  always_comb begin
    for (int p = 0; p < NPAGES; p++) begin
      link_q[p] = u_gapbuf.u_link.u_ram.g_flop.mem_q[p];
    end
  end

  // list heads, with a head update of a drain that has not reached the list state yet
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      for (int l = 0; l < 2; l++) begin
        list_head[f][l] = u_gapbuf.list_q[f][l].head;
        for (int pair = 0; pair < NPAIRS; pair++) begin
          if (u_gapbuf.drain_list_update_valid[pair][l] &&
              (u_gapbuf.drain_list_update_feed[pair] == feed_t'(f))) begin
            list_head[f][l] = u_gapbuf.drain_list_update_pos[pair][l];
          end
        end
      end
    end
  end

  // pages on a chain through the link RAM, and whether the chain reaches its end page
  function automatic logic [NPAGES:0] chain(input logic [PAGE_W-1:0] first,
                                            input logic [PAGE_W-1:0] last,
                                            input logic [PAGE_W-1:0] links[NPAGES]);
    logic [NPAGES:0] result;
    logic [PAGE_W-1:0] page;
    logic done;
    result = '0;
    page   = first;
    done   = 1'b0;
    for (int k = 0; k < NPAGES; k++) begin
      if (!done) begin
        result[page] = 1'b1;
        if (page == last) begin
          done = 1'b1;
        end
        page = links[page];
      end
    end
    result[NPAGES] = done;
    return result;
  endfunction

  // frame events of each write port
  for (genvar lane = 0; lane < NLANES; lane++) begin : g_owner_lane
    assign w_state[lane] = 3'(u_gapbuf.g_write[lane].u_write.state_q);
    assign w_spare_valid[lane] = u_gapbuf.g_write[lane].u_write.spare_valid_q;
    assign w_spare[lane] = u_gapbuf.g_write[lane].u_write.spare_q;
    assign w_log[lane] = u_gapbuf.g_write[lane].u_write.log_q;
    assign w_log_count[lane] = u_gapbuf.g_write[lane].u_write.log_count_q;
    assign w_release_index[lane] = u_gapbuf.g_write[lane].u_write.release_index_q;
    assign w_back_valid[lane] = u_gapbuf.g_write[lane].u_write.back_valid_q;
    assign w_back_start[lane] = u_gapbuf.g_write[lane].u_write.back_start_q;
    assign w_back_end[lane] = u_gapbuf.g_write[lane].u_write.back_end_q;
    assign w_has_page[lane] = u_gapbuf.g_write[lane].u_write.has_page_q;
    assign w_tail_page[lane] = u_gapbuf.g_write[lane].u_write.tail_page_q;
    assign w_start[lane] = u_gapbuf.g_write[lane].u_write.start_q;
    assign w_cursor[lane] = u_gapbuf.g_write[lane].u_write.cursor_q;
    assign w_feed[lane] = u_gapbuf.g_write[lane].u_write.hdr_q.feed;
    assign w_list[lane] = u_gapbuf.g_write[lane].u_write.hdr_q.list;
    assign w_back_feed[lane] = u_gapbuf.g_write[lane].u_write.back_feed_q;
    assign w_back_list[lane] = u_gapbuf.g_write[lane].u_write.back_list_q;
    assign handoff[lane] = u_gapbuf.g_write[lane].u_write.handoff ||
        ((u_gapbuf.g_write[lane].u_write.state_q == 3'd4) &&
         !u_gapbuf.g_write[lane].u_write.spare_valid_q && u_gapbuf.g_write[lane].u_write.back_free);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        front_shared_q[lane] <= 1'b0;
        back_shared_q[lane]  <= 1'b0;
      end else begin
        if (u_gapbuf.g_write[lane].u_write.hdr_take) begin
          front_shared_q[lane] <= u_gapbuf.g_write[lane].u_write.tail_info.has_page &&
              (u_gapbuf.g_write[lane].u_write.tail_info.tail.row != POS_ROW_W'(PAGE_ROWS));
        end
        if (handoff[lane]) begin
          back_shared_q[lane] <= front_shared_q[lane];
        end
      end
    end
  end

  for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_owner_pair
    assign d_release_push[pair] = u_gapbuf.g_drain[pair].u_drain.release_push;
    assign d_release_page[pair] = u_gapbuf.g_drain[pair].u_drain.release_in[RELQ_W_TOP-:PAGE_W];
    assign d_relq_count[pair] = u_gapbuf.g_drain[pair].u_drain.u_release.count_q;
    assign d_relq_read[pair] = u_gapbuf.g_drain[pair].u_drain.u_release.read_ptr_q;
    for (genvar i = 0; i < 4; i++) begin : g_entry
      assign d_relq_page[pair][i] = u_gapbuf.g_drain[pair].u_drain.u_release.entry_q[i][RELQ_W_TOP-:PAGE_W];
    end
  end

  // an empty list that a frame on a new page joins gives up its tail page
  always_comb begin
    orphan_now = '0;
    for (int lane = 0; lane < NLANES; lane++) begin
      if (u_gapbuf.write_list_commit[lane]) begin
        for (int f = 0; f < NFEEDS; f++) begin
          for (int l = 0; l < 2; l++) begin
            if ((u_gapbuf.write_list_commit_feed[lane] == feed_t'(f)) &&
                (u_gapbuf.write_list_commit_list[lane] == jfh_list_e'(l)) &&
                u_gapbuf.list_q[f][l].has_page && (list_head[f][l] == u_gapbuf.list_q[f][l].tail) &&
                (u_gapbuf.write_list_start[lane].page != u_gapbuf.list_q[f][l].tail.page)) begin
              orphan_now[f][l] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else begin
      for (int p = 0; p < NPAGES; p++) begin
        for (int lane = 0; lane < NLANES; lane++) begin
          if (handoff[lane] && (owner_q[p] == owner_t'(O_FRONT + lane))) begin
            owner_q[p] <= owner_t'(O_BACK + lane);
          end
          if (u_gapbuf.write_list_commit[lane] && (owner_q[p] == owner_t'(O_BACK + lane))) begin
            owner_q[p] <= list_owner(
                int'(u_gapbuf.write_list_commit_feed[lane]),
                int'(u_gapbuf.write_list_commit_list[lane])
            );
          end
        end
        for (int f = 0; f < NFEEDS; f++) begin
          for (int l = 0; l < 2; l++) begin
            if (orphan_now[f][l] && (u_gapbuf.list_q[f][l].tail.page == PAGE_W'(p))) begin
              owner_q[p] <= owner_t'(O_ORPHAN + 2 * f + l);
            end
          end
        end
      end
      for (int pair = 0; pair < NPAIRS; pair++) begin
        if (d_release_push[pair]) begin
          owner_q[d_release_page[pair]] <= owner_t'(O_RELQ + pair);
        end
      end
      if (release_valid) begin
        owner_q[release_page] <= owner_t'(O_FREE);
      end
      for (int lane = 0; lane < NLANES; lane++) begin
        if (u_gapbuf.u_free.free_write_grant[lane]) begin
          owner_q[alloc_page] <= owner_t'(O_FRONT + lane);
        end
      end
    end
  end

  // where each owner keeps its pages
  always_comb begin
    free_occ  = '0;
    front_occ = '0;
    relq_occ  = '0;
    for (int p = 0; p < NPAGES; p++) begin
      if (32'(u_gapbuf.u_free.fresh_q) <= p) begin
        free_occ[p] = free_occ[p] + 1'b1;
      end
      if (u_gapbuf.u_free.read_inflight_q &&
          (u_gapbuf.u_free.u_ring.g_flop.read_data_q == PAGE_W'(p))) begin
        free_occ[p] = free_occ[p] + 1'b1;
      end
      if (u_gapbuf.u_free.push_q && (u_gapbuf.u_free.push_page_q == PAGE_W'(p))) begin
        free_occ[p] = free_occ[p] + 1'b1;
      end
      for (int i = 0; i < NPAGES; i++) begin
        if ((i < 32'(u_gapbuf.u_free.ring_count_q)) &&
            (u_gapbuf.u_free.u_ring.g_flop.mem_q[RING_PTR_W'(u_gapbuf.u_free.ring_read_q + RING_PTR_W'(i))]
             == PAGE_W'(p))) begin
          free_occ[p] = free_occ[p] + 1'b1;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if ((i < 32'(u_gapbuf.u_free.u_out.count_q)) &&
            (u_gapbuf.u_free.u_out.entry_q[1'(u_gapbuf.u_free.u_out.read_ptr_q + 1'(i))] ==
             PAGE_W'(p))) begin
          free_occ[p] = free_occ[p] + 1'b1;
        end
      end
      for (int lane = 0; lane < NLANES; lane++) begin
        if (w_spare_valid[lane] && (w_spare[lane] == PAGE_W'(p))) begin
          front_occ[lane][p] = front_occ[lane][p] + 1'b1;
        end
        if (w_state[lane] != 3'd0) begin
          for (int i = 0; i <= RSV_MAX; i++) begin
            if ((i < 32'(w_log_count[lane])) &&
                ((w_state[lane] != 3'd5) || (i >= 32'(w_release_index[lane]))) &&
                (w_log[lane][i] == PAGE_W'(p))) begin
              front_occ[lane][p] = front_occ[lane][p] + 1'b1;
            end
          end
        end
      end
      for (int pair = 0; pair < NPAIRS; pair++) begin
        for (int i = 0; i < 4; i++) begin
          if ((i < 32'(d_relq_count[pair])) &&
              (d_relq_page[pair][2'(d_relq_read[pair] + 2'(i))] == PAGE_W'(p))) begin
            relq_occ[pair][p] = relq_occ[pair][p] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NLANES; lane++) begin
      logic [NPAGES:0] walk;
      walk = chain(w_back_start[lane].page, w_back_end[lane].page, link_q);
      back_reach[lane] = walk[NPAGES];
      back_member[lane] = w_back_valid[lane] ? walk[NPAGES-1:0] : '0;
      if (back_shared_q[lane]) begin
        back_member[lane][w_back_start[lane].page] = 1'b0;
      end
    end
    for (int f = 0; f < NFEEDS; f++) begin
      for (int l = 0; l < 2; l++) begin
        logic [NPAGES:0] walk;
        walk = chain(list_head[f][l].page, u_gapbuf.list_q[f][l].tail.page, link_q);
        list_reach[f][l] = walk[NPAGES];
        list_member[f][l] = u_gapbuf.list_q[f][l].has_page ? walk[NPAGES-1:0] : '0;
      end
    end
  end

  // each page is held where its owner says, and nowhere else
  for (genvar p = 0; p < NPAGES; p++) begin : g_owner_page
    always_comb begin
      if (rst_n) begin
        a_owner_free : assert (free_occ[p] == 6'(owner_q[p] == owner_t'(O_FREE)));
        a_owner_bitmap : assert (page_free_q[p] == (owner_q[p] == owner_t'(O_FREE)));
        a_owner_code : assert (32'(owner_q[p]) <= O_RELQ + NPAIRS - 1);
      end
    end
    for (genvar lane = 0; lane < NLANES; lane++) begin : g_lane
      always_comb begin
        if (rst_n) begin
          a_owner_front : assert (front_occ[lane][p] == 6'(owner_q[p] == owner_t'(O_FRONT + lane)));
          a_owner_back : assert (back_member[lane][p] == (owner_q[p] == owner_t'(O_BACK + lane)));
        end
      end
    end
    for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
      for (genvar l = 0; l < 2; l++) begin : g_list
        always_comb begin
          if (rst_n) begin
            a_owner_list : assert (list_member[f][l][p] == (owner_q[p] == list_owner(f, l)));
            a_owner_orphan :
            assert ((u_gapbuf.orphan_valid_q[f][l] && (u_gapbuf.orphan_page_q[f][l] == PAGE_W'(p)))
                    == (owner_q[p] == owner_t'(O_ORPHAN + 2 * f + l)));
          end
        end
      end
    end
    for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_pair
      always_comb begin
        if (rst_n) begin
          a_owner_relq : assert (relq_occ[pair][p] == 6'(owner_q[p] == owner_t'(O_RELQ + pair)));
        end
      end
    end
  end

  for (genvar lane = 0; lane < NLANES; lane++) begin : g_back_chain
    always_comb begin
      if (rst_n) begin
        a_back_chain : assert (!w_back_valid[lane] || back_reach[lane]);
      end
    end
  end

  for (genvar f = 0; f < NFEEDS; f++) begin : g_list_chain
    for (genvar l = 0; l < 2; l++) begin : g_list
      always_comb begin
        if (rst_n) begin
          a_list_chain : assert (!u_gapbuf.list_q[f][l].has_page || list_reach[f][l]);
        end
      end
    end
  end

  // a frame joins its list behind the list tail, or behind the frame ahead of it on the port
  always_comb begin
    for (int lane = 0; lane < NLANES; lane++) begin
      w_front[lane] = (w_state[lane] >= 3'd1) && (w_state[lane] <= 3'd4);
      if (w_back_valid[lane] && (w_back_feed[lane] == w_feed[lane]) &&
          (w_back_list[lane] == w_list[lane])) begin
        w_anchor_has[lane] = 1'b1;
        w_anchor[lane] = w_back_end[lane];
      end else begin
        w_anchor_has[lane] = u_gapbuf.list_q[w_feed[lane]][w_list[lane]].has_page;
        w_anchor[lane] = u_gapbuf.list_q[w_feed[lane]][w_list[lane]].tail;
      end
    end
  end

  for (genvar lane = 0; lane < NLANES; lane++) begin : g_frame
    list_t back_list_state;
    assign back_list_state = u_gapbuf.list_q[w_back_feed[lane]][w_back_list[lane]];

    always_comb begin
      if (rst_n) begin
        if (w_front[lane]) begin
          a_front_has : assert (w_has_page[lane] == w_anchor_has[lane]);
          if (w_has_page[lane]) begin
            a_front_tail : assert (w_tail_page[lane] == w_anchor[lane].page);
          end
          if (front_shared_q[lane]) begin
            a_front_shared :
            assert (w_has_page[lane] && (w_start[lane] == w_anchor[lane]) &&
                                     (w_anchor[lane].row != POS_ROW_W'(PAGE_ROWS)));
          end else begin
            a_front_full :
            assert (!w_has_page[lane] || (w_anchor[lane].row == POS_ROW_W'(PAGE_ROWS)));
            if (w_has_page[lane] && (w_log_count[lane] != '0)) begin
              a_front_link : assert (link_q[w_anchor[lane].page] == w_log[lane][0]);
            end
            if (w_log_count[lane] != '0) begin
              a_front_start :
              assert ((w_start[lane].page == w_log[lane][0]) && (w_start[lane].row == '0));
            end
          end
          if (w_log_count[lane] != '0) begin
            a_front_cursor : assert (w_cursor[lane].page == w_log[lane][w_log_count[lane]-1'b1]);
          end else if (front_shared_q[lane]) begin
            a_front_cursor_shared : assert (w_cursor[lane].page == w_tail_page[lane]);
          end
        end
        if (w_state[lane] == 3'd5) begin
          a_release_index : assert (w_release_index[lane] <= w_log_count[lane]);
        end
        if (w_back_valid[lane] && !back_shared_q[lane]) begin
          a_back_row : assert (w_back_start[lane].row == '0);
        end
        if (w_back_valid[lane]) begin
          if (back_shared_q[lane]) begin
            a_back_shared :
            assert (back_list_state.has_page && (w_back_start[lane] == back_list_state.tail));
          end else if (back_list_state.has_page) begin
            a_back_full :
            assert ((back_list_state.tail.row == POS_ROW_W'(PAGE_ROWS)) &&
                    (link_q[back_list_state.tail.page] == w_back_start[lane].page) &&
                    (w_back_start[lane].row == '0));
          end
        end
      end
    end
  end

  // every pending fill is a frame at exactly one step of its lane
  for (genvar lane = 0; lane < NLANES; lane++) begin : g_fill_frames
    for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
      logic asking;
      logic front;
      logic back;
      logic retiring;
      assign asking = ((lane_state_q[lane] == LANE_ASK) || (lane_state_q[lane] == LANE_HDR)) &&
          (lane_hdr_q[lane].list == LIST_FILL) && (lane_hdr_q[lane].feed == feed_t'(f));
      assign front = (w_state[lane] != 3'd0) && (w_list[lane] == LIST_FILL) &&
          (w_feed[lane] == feed_t'(f));
      assign back = w_back_valid[lane] && (w_back_list[lane] == LIST_FILL) &&
          (w_back_feed[lane] == feed_t'(f));
      assign retiring = gb_arb_retire_valid[lane] && (gb_arb_retire[lane].list == LIST_FILL) &&
          (gb_arb_retire[lane].feed == feed_t'(f));
      always_comb begin
        if (rst_n) begin
          a_fill_pending :
          assert (32'(fill_pending_q[lane][f]) ==
                  32'(asking) + 32'(front) + 32'(back) + 32'(retiring));
          a_fill_single : assert (!(fill_pending_q[lane][f] != '0) || !fill_other[lane][f]);
        end
      end
    end
  end

  for (genvar lane = 0; lane < NLANES; lane++) begin : g_front_chain
    for (genvar i = 0; i < RSV_MAX; i++) begin : g_log
      always_comb begin
        if (rst_n && w_front[lane] && (i + 1 < 32'(w_log_count[lane]))) begin
          a_front_chain : assert (link_q[w_log[lane][i]] == w_log[lane][i+1]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_ring_count : assert (32'(u_gapbuf.u_free.ring_count_q) <= NPAGES);
      a_ring_ptrs :
      assert (RING_PTR_W'(u_gapbuf.u_free.ring_write_q - u_gapbuf.u_free.ring_read_q) ==
              RING_PTR_W'(u_gapbuf.u_free.ring_count_q));
      a_prefetch :
      assert (32'(u_gapbuf.u_free.out_count) + 32'(u_gapbuf.u_free.read_inflight_q) <= 2);
      a_fresh : assert (32'(u_gapbuf.u_free.fresh_q) <= NPAGES);
    end
  end

  // the page monitor, the free count and the owners agree
  always_comb begin
    if (rst_n) begin
      a_free_parts :
      assert (32'(u_gapbuf.u_free.free_count_q) ==
              NPAGES - 32'(u_gapbuf.u_free.fresh_q) + 32'(u_gapbuf.u_free.ring_count_q) +
              32'(u_gapbuf.u_free.read_inflight_q) + 32'(u_gapbuf.u_free.out_count));
      a_prefetch_ptrs :
      assert (1'(u_gapbuf.u_free.u_out.write_ptr_q - u_gapbuf.u_free.u_out.read_ptr_q) ==
              1'(u_gapbuf.u_free.u_out.count_q) && (u_gapbuf.u_free.u_out.count_q <= 2'd2));
    end
  end


  // drain streams walk their list chains from the list head
  localparam int NREFS = DR_LIST_ROWS + 3;

  for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_stream
    logic cur_valid;
    logic cur_loaded;
    feed_t cur_feed;
    dr_id_t cur_id;
    logic [1:0][PAGE_W-1:0] held_page;
    logic issuer_busy;
    dr_id_t issue_id;
    feed_t issue_feed;
    logic [1:0] issue_active;
    pos_t [1:0] cursor;
    logic [1:0][NREFS-1:0] ref_valid;
    logic [1:0][NREFS-1:0][DR_TAG_W-1:0] ref_tag;

    assign cur_valid = u_gapbuf.g_drain[pair].u_drain.cur_valid_q;
    assign cur_loaded = u_gapbuf.g_drain[pair].u_drain.cur_loaded_q;
    assign cur_feed = u_gapbuf.g_drain[pair].u_drain.cur_q.feed;
    assign cur_id = u_gapbuf.g_drain[pair].u_drain.cur_q.id;
    assign held_page = u_gapbuf.g_drain[pair].u_drain.held_page_q;
    assign issue_id = u_gapbuf.g_drain[pair].u_drain.u_issue.issue_id_q;
    assign issue_feed = u_gapbuf.g_drain[pair].u_drain.u_issue.issue_feed_q;
    assign issue_active = u_gapbuf.g_drain[pair].u_drain.u_issue.issue_active_q;
    assign cursor = u_gapbuf.g_drain[pair].u_drain.u_issue.cursor_q;
    assign issuer_busy = (u_gapbuf.g_drain[pair].u_drain.u_issue.issuer_q != 2'd0);

    // streams between the issuer and the merger
    logic [1:0] fifo_count;
    dr_stream_t fifo_head;
    dr_stream_t fifo_tail;
    logic [2:0] open_streams;
    assign fifo_count = u_gapbuf.g_drain[pair].u_drain.u_issue.u_stream.count_q;
    assign fifo_head = u_gapbuf.g_drain[pair].u_drain.u_issue.u_stream.entry_q[
        u_gapbuf.g_drain[pair].u_drain.u_issue.u_stream.read_ptr_q];
    assign fifo_tail = u_gapbuf.g_drain[pair].u_drain.u_issue.u_stream.entry_q[
        !u_gapbuf.g_drain[pair].u_drain.u_issue.u_stream.read_ptr_q];
    assign open_streams = u_gapbuf.g_drain[pair].u_drain.u_issue.open_streams_q;

    // a stream id is open from its take until the merger finishes it
    logic [STREAMS-1:0] stream_open;
    assign stream_open = u_gapbuf.g_drain[pair].u_drain.u_issue.open_q;

    always_comb begin
      logic [STREAMS-1:0] expect_open;
      expect_open = '0;
      if (cur_valid) begin
        expect_open[cur_id] = 1'b1;
      end
      if (fifo_count != '0) begin
        expect_open[fifo_head.id] = 1'b1;
      end
      if (fifo_count == 2'd2) begin
        expect_open[fifo_tail.id] = 1'b1;
      end
      if (rst_n) begin
        a_stream_open : assert (stream_open == expect_open);
      end
    end

    always_comb begin
      if (rst_n) begin
        a_open_streams : assert (32'(open_streams) == 32'(cur_valid) + 32'(fifo_count));
        a_open_limit : assert (open_streams <= 3'd2);
        a_stream_ptrs :
        assert (1'(u_gapbuf.g_drain[pair].u_drain.u_issue.u_stream.write_ptr_q -
                   u_gapbuf.g_drain[pair].u_drain.u_issue.u_stream.read_ptr_q) == 1'(fifo_count));
        if (cur_valid && (fifo_count != '0)) begin
          a_stream_next : assert ((fifo_head.id == cur_id + 1'b1) && (issue_id == fifo_head.id));
          a_stream_feeds : assert (fifo_head.feed != cur_feed);
        end
        if (cur_valid && (fifo_count == '0)) begin
          a_stream_last : assert (issue_id == cur_id);
        end
        if (!cur_valid) begin
          a_stream_one : assert (fifo_count <= 2'd1);
          if (fifo_count != '0) begin
            a_stream_first : assert (issue_id == fifo_head.id);
          end
        end
        if (issuer_busy) begin
          a_issuer_open : assert (open_streams != '0);
          a_issuer_feed :
          assert (cur_valid && (fifo_count == '0) ? (issue_feed == cur_feed) :
                  (fifo_head.feed == issue_feed));
        end
      end
    end

    // rows of each list in flight, oldest first: queue head, queue, store stage 2, stage 1
    for (genvar l = 0; l < 2; l++) begin : g_list
      localparam int READER = l * NPAIRS + pair;
      logic [DR_LIST_ROWS-1:0][DR_TAG_W-1:0] queue_tag;
      for (genvar i = 0; i < DR_LIST_ROWS; i++) begin : g_entry
        assign queue_tag[i] = u_gapbuf.g_drain[pair].u_drain.g_listq[l].entry_q[i].tag;
      end
      always_comb begin
        logic [$clog2(DR_LIST_ROWS)-1:0] read_ptr;
        ref_valid[l] = '0;
        ref_tag[l] = '0;
        ref_valid[l][0] = u_gapbuf.g_drain[pair].u_drain.g_listq[l].head_valid_q;
        ref_tag[l][0] = u_gapbuf.g_drain[pair].u_drain.g_listq[l].head_q.tag;
        read_ptr = u_gapbuf.g_drain[pair].u_drain.g_listq[l].read_ptr_q;
        for (int i = 0; i < DR_LIST_ROWS; i++) begin
          ref_valid[l][1+i] = (i < 32'(u_gapbuf.g_drain[pair].u_drain.g_listq[l].count_q));
          ref_tag[l][1+i]   = queue_tag[$clog2(DR_LIST_ROWS)'(read_ptr+$clog2(DR_LIST_ROWS)'(i))];
        end
        for (int b = 0; b < NBANKS; b++) begin
          if (u_gapbuf.u_store.bank_read_s2_q[b] &&
              (32'(u_gapbuf.u_store.bank_drain_s2_q[b]) == READER)) begin
            ref_valid[l][DR_LIST_ROWS+1] = 1'b1;
            ref_tag[l][DR_LIST_ROWS+1]   = u_gapbuf.u_store.bank_tag_s2_q[b];
          end
          if (u_gapbuf.u_store.bank_req_s1_q[b] && !u_gapbuf.u_store.bank_write_s1_q[b] &&
              (32'(u_gapbuf.u_store.bank_drain_s1_q[b]) == READER)) begin
            ref_valid[l][DR_LIST_ROWS+2] = 1'b1;
            ref_tag[l][DR_LIST_ROWS+2]   = u_gapbuf.u_store.bank_tag_s1_q[b];
          end
        end
      end

      // Rows lie in stream order, the oldest possible being the stream whose id the issuer takes
      // next. Rows of finished streams sit ahead of the live ones, and the issuer counts the rows
      // of each stream id exactly.
      for (genvar r = 0; r < NREFS; r++) begin : g_age
        always_comb begin
          dr_id_t age;
          dr_id_t prior_age;
          logic   prior_open;
          age = ref_tag[l][r][DR_TAG_W-1-:STREAM_ID_W] - issue_id - 1'b1;
          prior_age = '0;
          prior_open = 1'b0;
          for (int q = 0; q < r; q++) begin
            if (ref_valid[l][q]) begin
              prior_age  = ref_tag[l][q][DR_TAG_W-1-:STREAM_ID_W] - issue_id - 1'b1;
              prior_open = stream_open[ref_tag[l][q][DR_TAG_W-1-:STREAM_ID_W]];
            end
          end
          if (rst_n && ref_valid[l][r]) begin
            a_row_age : assert (!prior_open || stream_open[ref_tag[l][r][DR_TAG_W-1-:STREAM_ID_W]]);
            a_row_age_order : assert (prior_age <= age);
          end
        end
      end

      for (genvar id = 0; id < STREAMS; id++) begin : g_count
        always_comb begin
          int rows;
          rows = 0;
          for (int r = 0; r < NREFS; r++) begin
            if (ref_valid[l][r] && (ref_tag[l][r][DR_TAG_W-1-:STREAM_ID_W] == dr_id_t'(id))) begin
              rows++;
            end
          end
          if (rst_n) begin
            a_row_count :
            assert (32'(u_gapbuf.g_drain[pair].u_drain.u_issue.id_rows_q[l][id]) == rows);
          end
        end
      end

      // one stream at a time: the merger's, and the issuer's when it has moved ahead
      for (genvar stream = 0; stream < 2; stream++) begin : g_ctx
        logic active;
        dr_id_t id;
        feed_t feed;
        logic [PAGE_W-1:0] start;
        logic with_cursor;
        logic [NREFS+1:0] seq_valid;
        logic [NREFS+1:0][PAGE_W-1:0] seq_page;

        always_comb begin
          if (stream == 0) begin
            active = cur_valid;
            id = cur_id;
            feed = cur_feed;
            start = cur_loaded ? held_page[l] : list_head[cur_feed][l].page;
          end else begin
            active = issuer_busy && !(cur_valid && (cur_id == issue_id));
            id = issue_id;
            feed = issue_feed;
            start = list_head[issue_feed][l].page;
          end
          with_cursor = issuer_busy && (issue_id == id) && issue_active[l];
          seq_valid = '0;
          seq_page = '0;
          seq_valid[0] = 1'b1;
          seq_page[0] = start;
          for (int r = 0; r < NREFS; r++) begin
            seq_valid[1+r] = ref_valid[l][r] && (ref_tag[l][r][DR_TAG_W-1-:STREAM_ID_W] == id);
            seq_page[1+r]  = ref_tag[l][r][ROW_IDX_W+:PAGE_W];
          end
          seq_valid[NREFS+1] = with_cursor;
          seq_page[NREFS+1]  = cursor[l].page;
        end

        always_comb begin
          if (rst_n && active && (seq_valid[NREFS+1:1] != '0)) begin
            a_stream_list : assert (u_gapbuf.list_q[feed][l].has_page);
            if (stream == 0 && cur_loaded) begin
              a_stream_held : assert (held_page[l] == list_head[feed][l].page);
            end
          end
        end

        for (genvar r = 1; r < NREFS + 2; r++) begin : g_ref
          always_comb begin
            logic [PAGE_W-1:0] prior;
            prior = seq_page[0];
            for (int q = 1; q < r; q++) begin
              if (seq_valid[q]) begin
                prior = seq_page[q];
              end
            end
            if (rst_n && active && seq_valid[r]) begin
              a_stream_member : assert (list_member[feed][l][seq_page[r]]);
              a_stream_order :
              assert ((seq_page[r] == prior) || (link_q[prior] == seq_page[r]) &&
                      (prior != u_gapbuf.list_q[feed][l].tail.page));
            end
          end
        end
      end
    end
  end

endmodule
