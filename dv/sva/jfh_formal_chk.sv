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
    input logic          [NPAIRS-1:0]             arb_out_ct_start,
    input logic          [NPAIRS-1:0]             out_arb_idle,

    input logic [NLANES-1:0] free_write_grant,
    input logic [PAGE_W-1:0] free_write_page,
    input logic [NLANES+NPAIRS:0] release_free_valid,
    input logic [NLANES+NPAIRS:0][PAGE_W-1:0] release_free_page,
    input logic [NLANES+NPAIRS:0] free_release_ready,
    input logic [PAGE_W:0] gb_csr_free_pages,
    input logic [PAGE_W:0] free_count_q,
    input logic [PAGE_W:0] fresh_q,
    input logic [PAGE_W:0] ring_count_q,
    input logic read_inflight_q,
    input logic [1:0] out_count,
    input logic [NFEEDS-1:0] gb_csr_feed_busy,
    input logic [NLANES-1:0] write_list_active,
    input logic [NLANES-1:0] write_list_held,

    input jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    input logic                        rec_arb_loss_valid,
    input feed_t                       rec_arb_loss_feed,
    input logic                        tab_loss_ready,
    input logic                        rec_tx_valid,
    input logic                        tx_rec_ready
);

  localparam int NSOURCES = NLANES + NPAIRS + 1;
  localparam int AGE_W = 40;
  localparam longint SERVICE_CYCLES = 5;
  localparam longint RECORD_LATENCY = 10;
  localparam longint RECORD_GAP = 2;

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

  a_free_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      page_free_q
  ) == int'(free_pages_q));

  // free pages are the unused ones, the ring, the ring read in flight and the prefetch
  a_free_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(free_count_q) == NPAGES - int'(fresh_q) + int'(ring_count_q) + int'(read_inflight_q) +
      int'(out_count));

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

  // gap life cycle per feed
  // the age runs from the gap's opening to its fill or its loss, and stops while a channel to
  // jfh_req_tx or jfh_arb is held or while the head is locked; it then runs on to the GAP record in
  // the cycles in which the output is idle, and every record that goes out ahead of the GAP record
  // adds its idle allowance, while a cut-through frame that holds the output stops it
  logic channel_stall;
  longint unsigned timeout_cycles;
  longint unsigned round_cycles;

  // jfh_recover picks a request only while tx_rec_ready is high, so a low ready holds recovery off
  assign channel_stall = !tx_rec_ready || (rec_arb_loss_valid && !tab_loss_ready);
  assign timeout_cycles = (longint'(csr_cfg.recov_timeout_ns) * 25 + 63) / 64;
  assign round_cycles = timeout_cycles + 1 +
      longint'(NFEEDS) * (longint'(csr_cfg.req_interval) + SERVICE_CYCLES);

  // cut-through frames that hold the output, from their grant in jfh_out to their END record
  // The output is not idle for the gap bound in those cycles, because jfh_out starts a drained
  // record only when no cut-through frame is in progress, and a live frame that meets a drained
  // record at an idle output is cut through.
  logic [NPAIRS-1:0][2:0] ct_open_q;

  for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_ct
    logic ct_take;
    logic ct_end;

    assign ct_take = arb_out_ct_start[pair] && out_arb_idle[pair];
    assign ct_end = fh_app_tvalid[pair] && app_fh_tready[pair] && fh_app_tlast[pair] &&
        (fh_app_tuser[pair].kind == REC_END) && !fh_app_tuser[pair].buffered;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ct_open_q[pair] <= '0;
      end else if (ct_take && !ct_end) begin
        ct_open_q[pair] <= ct_open_q[pair] + 1'b1;
      end else if (ct_end && !ct_take) begin
        ct_open_q[pair] <= ct_open_q[pair] - 1'b1;
      end
    end

    // every cut-through END record follows its grant, and the count never wraps
    a_ct_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ct_open_q[pair] != '1) && !(ct_end && (ct_open_q[pair] == '0) && !ct_take));
  end

  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    typedef enum logic [1:0] {
      LIFE_IDLE   = 2'd0,
      LIFE_OPEN   = 2'd1,
      LIFE_RECORD = 2'd2
    } life_e;

    life_e life_q;
    seq_t life_end_q;
    logic life_epoch_q;
    logic [AGE_W-1:0] age_q;
    logic [AGE_W-1:0] ahead_q;
    logic head_open;
    logic head_same;
    logic loss_take;
    logic gap_record;
    logic record_end;
    pair_t pair;
    longint unsigned loss_bound;
    longint unsigned gap_bound;

    assign pair = csr_feed_cfg[f].pair;
    assign head_open = csr_feed_cfg[f].enable && arb_feed_view[f].enabled &&
        arb_feed_view[f].hole_valid;
    assign head_same = head_open && (arb_feed_view[f].hole_end == life_end_q) &&
        (arb_feed_view[f].epoch == life_epoch_q);
    assign loss_take = rec_arb_loss_valid && tab_loss_ready && (rec_arb_loss_feed == feed_t'(f));
    assign gap_record = fh_app_tvalid[pair] && app_fh_tready[pair] && fh_app_tlast[pair] &&
        (fh_app_tuser[pair].kind == REC_GAP) && (fh_app_tuser[pair].feed == feed_t'(f)) &&
        (fh_app_tuser[pair].seq + seq_t'(fh_app_tdata[pair]) == life_end_q);
    assign record_end = fh_app_tvalid[pair] && app_fh_tready[pair] && fh_app_tlast[pair];
    assign loss_bound = (longint'(csr_feed_cfg[f].hold_ns) * 25 + 63) / 64 + 2 +
        (longint'(csr_feed_cfg[f].retries) + 1) * round_cycles + 3;
    // A loss taken early, at once on quota pressure for example, leaves the rest of the loss
    // bound to the GAP record, because the specification bounds the whole life and not its parts.
    assign gap_bound = (life_q == LIFE_RECORD) ?
        loss_bound + RECORD_LATENCY + RECORD_GAP * longint'(ahead_q) : loss_bound;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        life_q <= LIFE_IDLE;
        life_end_q <= '0;
        life_epoch_q <= 1'b0;
        age_q <= '0;
        ahead_q <= '0;
      end else if (!csr_feed_cfg[f].enable || csr_feed_clear[f]) begin
        life_q  <= LIFE_IDLE;
        age_q   <= '0;
        ahead_q <= '0;
      end else begin
        unique case (life_q)
          LIFE_OPEN: begin
            if ((loss_take && head_same) || (arb_feed_view[f].epoch != life_epoch_q)) begin
              life_q  <= LIFE_RECORD;
              ahead_q <= '0;
            end else if (!head_same) begin
              life_q <= head_open ? LIFE_OPEN : LIFE_IDLE;
              life_end_q <= arb_feed_view[f].hole_end;
              life_epoch_q <= arb_feed_view[f].epoch;
              age_q <= AGE_W'(1);
            end else if (!channel_stall && !arb_feed_view[f].head_locked &&
                         (longint'(age_q) <= gap_bound)) begin
              age_q <= age_q + 1'b1;
            end
          end
          LIFE_RECORD: begin
            if (gap_record) begin
              life_q <= LIFE_IDLE;
              age_q  <= '0;
            end else if (!fh_app_tvalid[pair] && (ct_open_q[pair] == '0) &&
                         (longint'(age_q) <= gap_bound)) begin
              age_q <= age_q + 1'b1;
            end else if (record_end && (ahead_q != '1)) begin
              ahead_q <= ahead_q + 1'b1;
            end
          end
          default: begin
            if (head_open) begin
              life_q <= LIFE_OPEN;
              life_end_q <= arb_feed_view[f].hole_end;
              life_epoch_q <= arb_feed_view[f].epoch;
              age_q <= AGE_W'(1);
            end
          end
        endcase
      end
    end

    a_gap_progress :
    assert property (@(posedge clk) disable iff (!rst_n) longint'(age_q) <= gap_bound);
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
    .arb_out_ct_start(arb_out_ct_start),
    .out_arb_idle(out_arb_idle),
    .free_write_grant(u_gapbuf.u_free.free_write_grant),
    .free_write_page(u_gapbuf.u_free.free_write_page),
    .release_free_valid(u_gapbuf.u_free.release_free_valid),
    .release_free_page(u_gapbuf.u_free.release_free_page),
    .free_release_ready(u_gapbuf.u_free.free_release_ready),
    .gb_csr_free_pages(gb_csr_free_pages),
    .free_count_q(u_gapbuf.u_free.free_count_q),
    .fresh_q(u_gapbuf.u_free.fresh_q),
    .ring_count_q(u_gapbuf.u_free.ring_count_q),
    .read_inflight_q(u_gapbuf.u_free.read_inflight_q),
    .out_count(u_gapbuf.u_free.out_count),
    .gb_csr_feed_busy(gb_csr_feed_busy),
    .write_list_active(u_gapbuf.write_list_active),
    .write_list_held(u_gapbuf.write_list_held),
    .arb_feed_view(arb_feed_view),
    .rec_arb_loss_valid(rec_arb_loss_valid),
    .rec_arb_loss_feed(rec_arb_loss.feed),
    .tab_loss_ready(u_arb.tab_loss_ready),
    .rec_tx_valid(rec_tx_valid),
    .tx_rec_ready(tx_rec_ready)
);
