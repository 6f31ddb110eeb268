module jfh_formal_chk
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

    input logic          [NPAIRS-1:0][WORD_W-1:0] fh_app_tdata,
    input logic          [NPAIRS-1:0]             fh_app_tlast,
    input jfh_out_user_t [NPAIRS-1:0]             fh_app_tuser,
    input logic          [NPAIRS-1:0]             fh_app_tvalid,
    input logic          [NPAIRS-1:0]             app_fh_tready,

    input logic [NLANES-1:0] free_write_grant,
    input logic [PAGE_W-1:0] free_write_page,
    input logic [NLANES+3*NPAIRS:0] release_free_valid,
    input logic [NLANES+3*NPAIRS:0][PAGE_W-1:0] release_free_page,
    input logic [NLANES+3*NPAIRS:0] free_release_ready,
    input logic [PAGE_W:0] gb_csr_free_pages,
    input logic [NFEEDS-1:0] gb_csr_feed_busy,
    input logic [NLANES-1:0] write_list_active,
    input logic [NLANES-1:0] write_list_held,

    input jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    input logic                        rec_arb_loss_valid,
    input feed_t                       rec_arb_loss_feed,
    input logic                        arb_rec_loss_ready,
    input logic                        rec_tx_valid,
    input logic                        tx_rec_ready
);

  localparam int NSOURCES = NLANES + NPAIRS + 1;
  localparam int AGE_W = 40;
  localparam longint SERVICE_CYCLES = 5;

  /* verilator lint_off SYNCASYNCNET */

  // order monitor per pair
  for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_pair
    logic record_end;
    logic end_good;
    // the monitor reads the kind, feed, sequence, length and good fields
    /* verilator lint_off UNUSEDSIGNAL */
    jfh_out_user_t user;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NFEEDS-1:0] started_q;
    seq_t [NFEEDS-1:0] expected_q;
    logic frame_open_q;
    feed_t frame_feed_q;
    seq_t frame_first_q;
    logic [COUNT_W-1:0] frame_msgs_q;

    assign user = fh_app_tuser[pair];
    assign record_end = fh_app_tvalid[pair] && app_fh_tready[pair] && fh_app_tlast[pair];
    assign end_good = record_end && (user.kind == REC_END) && user.good && (user.length != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q <= '0;
        expected_q <= '0;
        frame_open_q <= 1'b0;
        frame_feed_q <= '0;
        frame_first_q <= '0;
        frame_msgs_q <= '0;
      end else begin
        if (record_end) begin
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
        for (int f = 0; f < NFEEDS; f++) begin
          if (csr_feed_clear[f]) begin
            started_q[f] <= 1'b0;
          end
        end
      end
    end

    a_commit_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      end_good && started_q[user.feed] |-> user.seq == expected_q[user.feed]);

    a_gap_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      record_end && (user.kind == REC_GAP) && started_q[user.feed] |->
        user.seq == expected_q[user.feed]);

    a_gap_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      record_end && (user.kind == REC_GAP) |-> fh_app_tdata[pair] != '0);

    a_msg_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      record_end && (user.kind == REC_MSG) && frame_open_q |->
        (user.feed == frame_feed_q) && (user.seq == frame_first_q + seq_t'(frame_msgs_q)));

    a_end_msgs :
    assert property (@(posedge clk) disable iff (!rst_n)
      end_good |-> frame_open_q && (user.feed == frame_feed_q) && (user.seq == frame_first_q) &&
        (user.length == frame_msgs_q));
  end

  // page owners, a page being free or held
  logic [NPAGES-1:0] page_free_q;
  logic [PAGE_W:0] free_pages_q;
  logic alloc_valid;
  logic release_valid;
  logic [PAGE_W-1:0] release_page;

  assign alloc_valid = |free_write_grant;

  always_comb begin
    release_valid = 1'b0;
    release_page  = '0;
    for (int s = 0; s < NSOURCES; s++) begin
      if (release_free_valid[s] && free_release_ready[s]) begin
        release_valid = 1'b1;
        release_page  = release_free_page[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_free_q  <= '1;
      free_pages_q <= (PAGE_W + 1)'(NPAGES);
    end else begin
      if (alloc_valid) begin
        page_free_q[free_write_page] <= 1'b0;
      end
      if (release_valid) begin
        page_free_q[release_page] <= 1'b1;
      end
      if (alloc_valid != release_valid) begin
        free_pages_q <= alloc_valid ? free_pages_q - 1'b1 : free_pages_q + 1'b1;
      end
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> page_free_q[free_write_page]);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> !page_free_q[release_page]);

  a_release_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      release_free_valid & free_release_ready
  ));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) gb_csr_free_pages == free_pages_q);

  // no leak once the buffer has been idle for two cycles
  logic idle;
  logic idle_q;

  assign idle = (gb_csr_feed_busy == '0) && (write_list_active == '0) &&
      (write_list_held == '0) && (release_free_valid == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle;
    end
  end

  a_no_leak :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle && idle_q |-> gb_csr_free_pages == (PAGE_W + 1)'(NPAGES));

  // head gap age, stopped while a channel to jfh_req_tx or jfh_arb is held
  logic channel_stall;
  longint unsigned timeout_cycles;
  longint unsigned round_cycles;

  // jfh_recover picks a request only while tx_rec_ready is high, so a low ready holds recovery off
  assign channel_stall = !tx_rec_ready || (rec_arb_loss_valid && !arb_rec_loss_ready);
  assign timeout_cycles = (longint'(csr_cfg.recov_timeout_ns) * 25 + 63) / 64;
  assign round_cycles = timeout_cycles + 1 +
      longint'(NFEEDS) * (longint'(csr_cfg.req_interval) + SERVICE_CYCLES);

  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    logic head_open;
    logic head_same;
    logic head_seen_q;
    seq_t head_end_q;
    logic head_epoch_q;
    logic [AGE_W-1:0] head_age_q;
    longint unsigned gap_bound;

    assign head_open = csr_feed_cfg[f].enable && arb_feed_view[f].enabled &&
        arb_feed_view[f].hole_valid;
    assign head_same = head_seen_q && (arb_feed_view[f].hole_end == head_end_q) &&
        (arb_feed_view[f].epoch == head_epoch_q);
    assign gap_bound = (longint'(csr_feed_cfg[f].hold_ns) * 25 + 63) / 64 + 2 +
        (longint'(csr_feed_cfg[f].retries) + 1) * round_cycles + 3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_seen_q  <= 1'b0;
        head_end_q   <= '0;
        head_epoch_q <= 1'b0;
        head_age_q   <= '0;
      end else begin
        head_end_q   <= arb_feed_view[f].hole_end;
        head_epoch_q <= arb_feed_view[f].epoch;
        if (!head_open || csr_feed_clear[f]) begin
          head_seen_q <= 1'b0;
          head_age_q  <= '0;
        end else if (!head_same) begin
          head_seen_q <= 1'b1;
          head_age_q  <= AGE_W'(1);
        end else if (rec_arb_loss_valid && arb_rec_loss_ready && (rec_arb_loss_feed == feed_t'(f)))
            begin
          head_seen_q <= 1'b0;
          head_age_q  <= '0;
        end else if (!channel_stall && !arb_feed_view[f].head_locked &&
                     (longint'(head_age_q) <= gap_bound)) begin
          head_age_q <= head_age_q + 1'b1;
        end
      end
    end

    a_gap_progress :
    assert property (@(posedge clk) disable iff (!rst_n) longint'(head_age_q) <= gap_bound);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jfh_top jfh_formal_chk u_formal_chk (
    .clk(clk),
    .rst_n(rst_sync_n),
    .csr_cfg(csr_cfg),
    .csr_feed_cfg(csr_feed_cfg),
    .csr_feed_clear(csr_feed_clear),
    .fh_app_tdata(fh_app_tdata),
    .fh_app_tlast(fh_app_tlast),
    .fh_app_tuser(fh_app_tuser),
    .fh_app_tvalid(fh_app_tvalid),
    .app_fh_tready(app_fh_tready),
    .free_write_grant(u_gapbuf.u_free.free_write_grant),
    .free_write_page(u_gapbuf.u_free.free_write_page),
    .release_free_valid(u_gapbuf.u_free.release_free_valid),
    .release_free_page(u_gapbuf.u_free.release_free_page),
    .free_release_ready(u_gapbuf.u_free.free_release_ready),
    .gb_csr_free_pages(gb_csr_free_pages),
    .gb_csr_feed_busy(gb_csr_feed_busy),
    .write_list_active(u_gapbuf.write_list_active),
    .write_list_held(u_gapbuf.write_list_held),
    .arb_feed_view(arb_feed_view),
    .rec_arb_loss_valid(rec_arb_loss_valid),
    .rec_arb_loss_feed(rec_arb_loss_feed),
    .arb_rec_loss_ready(arb_rec_loss_ready),
    .rec_tx_valid(rec_tx_valid),
    .tx_rec_ready(tx_rec_ready)
);
