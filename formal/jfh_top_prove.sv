module jfh_top_prove
  import jfh_pkg::*;
(
    input logic clk,

    // free choices of the frame generators, one per line
    input logic  [   NRX-1:0]      env_rx_go,
    input feed_t [   NRX-1:0]      env_rx_feed,
    input logic  [   NRX-1:0]      env_rx_session,
    input seq_t  [   NRX-1:0]      env_rx_seq,
    input logic  [   NRX-1:0][1:0] env_rx_count,
    input logic  [   NRX-1:0]      env_rx_bad,
    input logic  [   NRX-1:0]      env_rx_word_valid,
    input logic  [   NRX-1:0][7:0] env_rx_byte,
    input logic  [NPAIRS-1:0]      env_app_ready
);

  // headers of one line are at least one heartbeat frame apart, as on the wire
  localparam int FRAME_SPACING = 8;
  localparam int SPACE_W = $clog2(FRAME_SPACING + 1);
  localparam logic [13:0] HOLD_NS = 14'd2;
  localparam logic [3:0] RETRIES = 4'd1;
  localparam logic [31:0] TIMEOUT_NS = 32'd8;

  typedef enum logic [1:0] {
    GEN_IDLE = 2'd0,
    GEN_HDR  = 2'd1,
    GEN_LAST = 2'd2
  } gen_state_e;

  logic rst_n;
  logic [1:0] reset_count_q = '0;

  logic [NPAIRS-1:0][WORD_W-1:0] fh_app_tdata;
  logic [NPAIRS-1:0][KEEP_W-1:0] fh_app_tkeep;
  logic [NPAIRS-1:0] fh_app_tlast;
  jfh_out_user_t [NPAIRS-1:0] fh_app_tuser;
  logic [NPAIRS-1:0] fh_app_tvalid;
  logic [NPAIRS-1:0] app_fh_tready;
  logic [WORD_W-1:0] fh_req_tdata;
  logic [KEEP_W-1:0] fh_req_tkeep;
  logic fh_req_tlast;
  logic fh_req_tvalid;
  logic req_fh_tready;

  // configuration
  jfh_global_cfg_t csr_cfg;
  jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg;
  logic [NFEEDS-1:0] csr_feed_clear;
  logic [NRX-1:0] csr_line_enable;

  // parsers to arbitration
  logic [NRX-1:0] rx_arb_early_valid;
  feed_t [NRX-1:0] rx_arb_early_feed;
  logic [NRX-1:0] rx_arb_hdr_valid;
  jfh_frame_hdr_t [NRX-1:0] rx_arb_hdr;
  logic [NRX-1:0] rx_arb_word_valid;
  jfh_word_t [NRX-1:0] rx_arb_word;
  jfh_rx_evt_t [NRX-1:0] rx_csr_evt;

  // cut-through
  logic [NPAIRS-1:0] arb_out_ct_start;
  jfh_seg_hdr_t [NPAIRS-1:0] arb_out_ct_hdr;
  logic [NPAIRS-1:0] arb_out_ct_valid;
  jfh_word_t [NPAIRS-1:0] arb_out_ct_word;
  logic [NPAIRS-1:0] out_arb_ct_ready;
  logic [NPAIRS-1:0] out_arb_idle;

  // drain
  logic [NPAIRS-1:0] gb_out_hdr_valid;
  jfh_seg_hdr_t [NPAIRS-1:0] gb_out_hdr;
  logic [NPAIRS-1:0] out_gb_hdr_ready;
  logic [NPAIRS-1:0] gb_out_word_valid;
  jfh_word_t [NPAIRS-1:0] gb_out_word;
  logic [NPAIRS-1:0] out_gb_word_ready;

  // arbitration to gap buffer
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

  // feed state and recovery
  jfh_feed_view_t [NFEEDS-1:0] arb_feed_view;
  jfh_hole_evt_t [NFEEDS-1:0] arb_rec_hole_evt;
  logic rec_arb_loss_valid;
  feed_t rec_arb_loss_feed;
  logic arb_rec_loss_ready;
  logic [NFEEDS-1:0] gb_rec_pressure;
  logic rec_tx_valid;
  jfh_req_t rec_tx_req;
  logic tx_rec_ready;

  // status and counters
  jfh_arb_evt_t [NRX-1:0] arb_csr_evt;
  jfh_rec_evt_t [NFEEDS-1:0] rec_csr_evt;
  logic [NFEEDS-1:0] gb_csr_feed_busy;
  logic [PAGE_W:0] gb_csr_free_pages;
  logic [PAGE_W:0] gb_csr_pool_pages;

  jfh_global_cfg_t cfg;
  jfh_feed_cfg_t [NFEEDS-1:0] feed_cfg;

  gen_state_e [NRX-1:0] gen_state_q;
  logic [NRX-1:0][SPACE_W-1:0] gen_space_q;
  jfh_frame_hdr_t [NRX-1:0] gen_hdr_q;
  logic [NRX-1:0] gen_bad_q;
  logic [NRX-1:0][7:0] gen_byte_q;
  logic [NRX-1:0] gen_early_valid;
  jfh_frame_hdr_t [NRX-1:0] gen_hdr;
  logic [NRX-1:0] gen_hdr_valid;
  logic [NRX-1:0] gen_word_valid;
  jfh_word_t [NRX-1:0] gen_word;

  // the only initial value in the proof, so reset is asserted in the first two cycles
  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd2) begin
      reset_count_q <= reset_count_q + 1'b1;
    end
  end

  assign rst_n = (reset_count_q == 2'd2);

  // units of jfh_top with their wiring, the parsers and the register block being replaced by
  // the generators and the configuration below
  jfh_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .rx_arb_early_valid(rx_arb_early_valid),
      .rx_arb_early_feed(rx_arb_early_feed),
      .rx_arb_hdr_valid(rx_arb_hdr_valid),
      .rx_arb_hdr(rx_arb_hdr),
      .rx_arb_word_valid(rx_arb_word_valid),
      .rx_arb_word(rx_arb_word),
      .arb_out_ct_start(arb_out_ct_start),
      .arb_out_ct_hdr(arb_out_ct_hdr),
      .arb_out_ct_valid(arb_out_ct_valid),
      .arb_out_ct_word(arb_out_ct_word),
      .out_arb_ct_ready(out_arb_ct_ready),
      .out_arb_idle(out_arb_idle),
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
      .arb_feed_view(arb_feed_view),
      .arb_rec_hole_evt(arb_rec_hole_evt),
      .rec_arb_loss_valid(rec_arb_loss_valid),
      .rec_arb_loss_feed(rec_arb_loss_feed),
      .arb_rec_loss_ready(arb_rec_loss_ready),
      .arb_csr_evt(arb_csr_evt)
  );

  jfh_gapbuf u_gapbuf (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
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

  // output lanes
  for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_pair
    jfh_out u_out (
        .clk(clk),
        .rst_n(rst_n),
        .arb_out_ct_start(arb_out_ct_start[pair]),
        .arb_out_ct_hdr(arb_out_ct_hdr[pair]),
        .arb_out_ct_valid(arb_out_ct_valid[pair]),
        .arb_out_ct_word(arb_out_ct_word[pair]),
        .out_arb_ct_ready(out_arb_ct_ready[pair]),
        .out_arb_idle(out_arb_idle[pair]),
        .gb_out_hdr_valid(gb_out_hdr_valid[pair]),
        .gb_out_hdr(gb_out_hdr[pair]),
        .out_gb_hdr_ready(out_gb_hdr_ready[pair]),
        .gb_out_word_valid(gb_out_word_valid[pair]),
        .gb_out_word(gb_out_word[pair]),
        .out_gb_word_ready(out_gb_word_ready[pair]),
        .out_app_tdata(fh_app_tdata[pair]),
        .out_app_tkeep(fh_app_tkeep[pair]),
        .out_app_tlast(fh_app_tlast[pair]),
        .out_app_tuser(fh_app_tuser[pair]),
        .out_app_tvalid(fh_app_tvalid[pair]),
        .app_out_tready(app_fh_tready[pair])
    );
  end

  jfh_recover u_recover (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .csr_line_enable(csr_line_enable),
      .arb_feed_view(arb_feed_view),
      .arb_rec_hole_evt(arb_rec_hole_evt),
      .rec_arb_loss_valid(rec_arb_loss_valid),
      .rec_arb_loss_feed(rec_arb_loss_feed),
      .arb_rec_loss_ready(arb_rec_loss_ready),
      .gb_rec_pressure(gb_rec_pressure),
      .rec_tx_valid(rec_tx_valid),
      .rec_tx_req(rec_tx_req),
      .tx_rec_ready(tx_rec_ready),
      .rec_csr_evt(rec_csr_evt)
  );

  jfh_req_tx u_req_tx (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_cfg),
      .rec_tx_valid(rec_tx_valid),
      .rec_tx_req(rec_tx_req),
      .tx_rec_ready(tx_rec_ready),
      .tx_mac_tdata(fh_req_tdata),
      .tx_mac_tkeep(fh_req_tkeep),
      .tx_mac_tlast(fh_req_tlast),
      .tx_mac_tvalid(fh_req_tvalid),
      .mac_tx_tready(req_fh_tready)
  );

  assign app_fh_tready = env_app_ready;
  assign req_fh_tready = 1'b1;

  // configuration, driven in place of the register block
  always_comb begin
    cfg = '0;
    cfg.recov_timeout_ns = TIMEOUT_NS;
    cfg.recov_timeout_cycles = ns_cycles(TIMEOUT_NS);
    cfg.req_burst = 8'd1;
    cfg.floor_pages = (PAGE_W + 1)'(1);
    for (int f = 0; f < NFEEDS; f++) begin
      feed_cfg[f] = '0;
      feed_cfg[f].enable = 1'b1;
      feed_cfg[f].quota_kib = QUOTA_KIB_W'(1);
      feed_cfg[f].hold_ns = HOLD_NS;
      feed_cfg[f].hold_cycles = $bits(feed_cfg[f].hold_cycles)'(ns_cycles(TIMEOUT_NS_W'(HOLD_NS)));
      feed_cfg[f].retries = RETRIES;
    end
  end

  assign csr_cfg = cfg;
  assign csr_feed_cfg = feed_cfg;
  assign csr_feed_clear = '0;
  assign csr_line_enable = '1;

  // frame generators at the parser outputs
  // frames carry one or two one-byte messages (area of 3 or 6 bytes, two words) or are heartbeats
  // (count zero, one word), and their header comes with the first area word as for an untagged frame
  always_comb begin
    for (int line = 0; line < NRX; line++) begin
      gen_hdr[line] = '0;
      gen_hdr[line].feed = env_rx_feed[line];
      gen_hdr[line].session = env_rx_session[line] ? SESSION_W'(2) : SESSION_W'(1);
      gen_hdr[line].seq = env_rx_seq[line];
      gen_hdr[line].count = COUNT_W'(env_rx_count[line]);
      gen_hdr[line].area_len = AREA_LEN_W'(3 * int'(env_rx_count[line]));

      gen_early_valid[line] = rst_n && (gen_state_q[line] == GEN_IDLE) && env_rx_go[line] &&
          (int'(gen_space_q[line]) >= FRAME_SPACING - 1);
      gen_hdr_valid[line] = (gen_state_q[line] == GEN_HDR);
      gen_word_valid[line] = gen_hdr_valid[line] ||
          ((gen_state_q[line] == GEN_LAST) && env_rx_word_valid[line]);

      gen_word[line] = '0;
      if (gen_hdr_valid[line]) begin
        gen_word[line].data[63:48] = (gen_hdr_q[line].count == '0) ? 16'h0000 : 16'h0100;
        gen_word[line].last = (gen_hdr_q[line].count == '0);
      end else begin
        gen_word[line].data[7:0] = gen_byte_q[line];
        if (gen_hdr_q[line].count == COUNT_W'(2)) begin
          gen_word[line].data[31:8] = {gen_byte_q[line] ^ 8'h5a, 16'h0100};
        end
        gen_word[line].last = 1'b1;
      end
      gen_word[line].status.fcs_error = gen_word[line].last && gen_bad_q[line];
    end
  end

  always_ff @(posedge clk) begin
    for (int line = 0; line < NRX; line++) begin
      if (!rst_n) begin
        gen_state_q[line] <= GEN_IDLE;
        gen_space_q[line] <= SPACE_W'(FRAME_SPACING);
      end else begin
        if (gen_early_valid[line]) begin
          gen_space_q[line] <= '0;
        end else if (int'(gen_space_q[line]) < FRAME_SPACING) begin
          gen_space_q[line] <= gen_space_q[line] + 1'b1;
        end
        unique case (gen_state_q[line])
          GEN_IDLE: begin
            if (gen_early_valid[line]) begin
              gen_state_q[line] <= GEN_HDR;
            end
          end
          GEN_HDR: begin
            gen_state_q[line] <= (gen_hdr_q[line].count == '0) ? GEN_IDLE : GEN_LAST;
          end
          default: begin
            if (env_rx_word_valid[line]) begin
              gen_state_q[line] <= GEN_IDLE;
            end
          end
        endcase
      end
      if (gen_early_valid[line]) begin
        gen_hdr_q[line]  <= gen_hdr[line];
        gen_bad_q[line]  <= env_rx_bad[line];
        gen_byte_q[line] <= env_rx_byte[line];
      end
    end
  end

  assign rx_arb_early_valid = gen_early_valid;
  assign rx_arb_early_feed = env_rx_feed;
  assign rx_arb_hdr_valid = gen_hdr_valid;
  assign rx_arb_hdr = gen_hdr_q;
  assign rx_arb_word_valid = gen_word_valid;
  assign rx_arb_word = gen_word;
  assign rx_csr_evt = '0;

  for (genvar line = 0; line < NRX; line++) begin : g_line
    always_comb begin
      if (gen_early_valid[line]) begin
        m_count : assume (env_rx_count[line] <= 2'd2);
        m_feed : assume (int'(env_rx_feed[line]) < NFEEDS);
      end
    end
  end

  // order monitor on the record stream of every pair
  for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_order
    logic beat;
    jfh_out_user_t user;
    logic [NFEEDS-1:0] started_q;
    seq_t [NFEEDS-1:0] expected_q;
    logic frame_open_q;
    feed_t frame_feed_q;
    seq_t frame_first_q;
    logic [COUNT_W-1:0] frame_msgs_q;
    logic record_end;
    logic end_good;
    logic commit_check;
    logic gap_check;

    assign beat = fh_app_tvalid[pair] && env_app_ready[pair];
    assign user = fh_app_tuser[pair];
    assign record_end = rst_n && beat && fh_app_tlast[pair];
    assign end_good = record_end && (user.kind == REC_END) && user.good && (user.length != '0);
    assign commit_check = end_good && started_q[user.feed];
    assign gap_check = record_end && (user.kind == REC_GAP) && started_q[user.feed];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        started_q <= '0;
        expected_q <= '0;
        frame_open_q <= 1'b0;
        frame_feed_q <= '0;
        frame_first_q <= '0;
        frame_msgs_q <= '0;
      end else if (record_end) begin
        unique case (user.kind)
          REC_MSG: begin
            if (!frame_open_q) begin
              frame_open_q  <= 1'b1;
              frame_feed_q  <= user.feed;
              frame_first_q <= user.seq;
              frame_msgs_q  <= COUNT_W'(1);
            end else begin
              frame_msgs_q <= frame_msgs_q + 1'b1;
            end
          end
          REC_END: begin
            frame_open_q <= 1'b0;
            if (end_good) begin
              started_q[user.feed]  <= 1'b1;
              expected_q[user.feed] <= user.seq + seq_t'(user.length);
            end
          end
          REC_GAP: begin
            started_q[user.feed]  <= 1'b1;
            expected_q[user.feed] <= user.seq + seq_t'(fh_app_tdata[pair]);
          end
          default: begin
            started_q[user.feed]  <= 1'b1;
            expected_q[user.feed] <= seq_t'(1);
          end
        endcase
      end
    end

    // ordering
    always_comb begin
      if (commit_check) begin
        a_commit_next : assert (user.seq == expected_q[user.feed]);
      end
      if (gap_check) begin
        a_gap_next : assert (user.seq == expected_q[user.feed]);
      end
      if (record_end && (user.kind == REC_GAP)) begin
        a_gap_count : assert (fh_app_tdata[pair] != '0);
      end
      if (record_end && (user.kind == REC_MSG) && frame_open_q) begin
        a_msg_feed : assert (user.feed == frame_feed_q);
        a_msg_next : assert (user.seq == frame_first_q + seq_t'(frame_msgs_q));
      end
      if (end_good) begin
        a_end_msgs :
        assert (frame_open_q && (user.feed == frame_feed_q) &&
                             (user.seq == frame_first_q) && (user.length == frame_msgs_q));
      end
    end

    always_comb begin
      if (rst_n) begin
        c_commit : cover (commit_check);
      end
    end
  end

  // page owners in the gap buffer, as in the unit proof
  localparam int NSOURCES = NLANES + NPAIRS + 1;

  logic [NPAGES-1:0] page_free_q;
  logic [PAGE_W:0] free_pages_q;
  logic alloc_valid;
  logic [PAGE_W-1:0] alloc_page;
  logic release_valid;
  logic [PAGE_W-1:0] release_page;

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
      page_free_q  <= '1;
      free_pages_q <= (PAGE_W + 1)'(NPAGES);
    end else begin
      if (alloc_valid) begin
        page_free_q[alloc_page] <= 1'b0;
      end
      if (release_valid) begin
        page_free_q[release_page] <= 1'b1;
      end
      if (alloc_valid != release_valid) begin
        free_pages_q <= alloc_valid ? free_pages_q - 1'b1 : free_pages_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_alloc_free : assert (!alloc_valid || page_free_q[alloc_page]);
      a_release_held : assert (!release_valid || !page_free_q[release_page]);
      a_free_count : assert (gb_csr_free_pages == free_pages_q);
    end
  end

  // scenarios, on pair 0
  logic  abort_seen_q;
  seq_t  abort_seq_q;
  feed_t abort_feed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
      abort_seq_q  <= '0;
      abort_feed_q <= '0;
    end else if (g_order[0].record_end && (fh_app_tuser[0].kind == REC_END) &&
                 !fh_app_tuser[0].good && (fh_app_tuser[0].length != '0)) begin
      abort_seen_q <= 1'b1;
      abort_seq_q  <= fh_app_tuser[0].seq;
      abort_feed_q <= fh_app_tuser[0].feed;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_replay :
      cover (g_order[0].end_good && abort_seen_q &&
                        (fh_app_tuser[0].feed == abort_feed_q) &&
                        seq_at_or_before(
          fh_app_tuser[0].seq, abort_seq_q
      ));
    end
  end

endmodule
