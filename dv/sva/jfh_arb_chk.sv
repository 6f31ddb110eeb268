module jfh_arb_chk
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         [NPAIRS-1:0] arb_out_ct_start,
    input jfh_seg_hdr_t [NPAIRS-1:0] arb_out_ct_hdr,
    input logic         [NPAIRS-1:0] arb_out_ct_valid,
    input jfh_word_t    [NPAIRS-1:0] arb_out_ct_word,
    input logic         [NPAIRS-1:0] out_arb_ct_ready,
    input logic         [NPAIRS-1:0] out_arb_idle,

    input logic        [NLANES-1:0] arb_gb_rsv_valid,
    input logic        [NLANES-1:0] gb_arb_rsv_ok,
    input logic        [NLANES-1:0] arb_gb_wr_hdr_valid,
    input jfh_wr_hdr_t [NLANES-1:0] arb_gb_wr_hdr,
    input logic        [NLANES-1:0] gb_arb_wr_hdr_ready,
    input logic        [NLANES-1:0] arb_gb_wr_word_valid,
    input jfh_word_t   [NLANES-1:0] arb_gb_wr_word,
    input logic        [NLANES-1:0] gb_arb_wr_word_ready,
    input logic        [NLANES-1:0] gb_arb_retire_valid,
    input jfh_retire_t [NLANES-1:0] gb_arb_retire,
    input logic        [NPAIRS-1:0] gb_arb_drained_valid,
    input feed_t       [NPAIRS-1:0] gb_arb_drained_feed,
    input logic        [NFEEDS-1:0] gb_arb_drain_epoch,
    input logic        [NLANES-1:0] arb_gb_dset_valid,
    input jfh_dset_t   [NLANES-1:0] arb_gb_dset,
    input logic                     arb_gb_close_valid,
    input jfh_close_t               arb_gb_close,
    input logic        [NFEEDS-1:0] gb_arb_loss_pending,

    input logic rec_arb_loss_valid,
    input jfh_loss_t rec_arb_loss,
    input logic tab_loss_ready,

    input jfh_arb_feed_t   [NFEEDS-1:0] state,
    input logic            [NLANES-1:0] update_valid_s3,
    input feed_t           [NLANES-1:0] update_feed_s3,
    input jfh_arb_update_t [NLANES-1:0] update_s3,
    input logic            [   NRX-1:0] read_valid,
    input feed_t           [   NRX-1:0] read_feed,
    input logic            [NLANES-1:0] try_valid,
    input feed_t           [NLANES-1:0] try_feed,
    input logic            [   NRX-1:0] end_valid,
    input logic            [   NRX-1:0] done_valid
);

  // cut-through frames in progress, an offered start is taken only while the output is idle
  logic [NPAIRS-1:0] ct_take;
  logic [NPAIRS-1:0] ct_open_q;
  assign ct_take = arb_out_ct_start & out_arb_idle;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_open_q <= '0;
    end else begin
      for (int p = 0; p < NPAIRS; p++) begin
        if (arb_out_ct_valid[p] && out_arb_ct_ready[p] && arb_out_ct_word[p].last) begin
          ct_open_q[p] <= 1'b0;
        end else if (ct_take[p]) begin
          ct_open_q[p] <= 1'b1;
        end
      end
    end
  end

  // write port frames, a marker has no words
  logic [NLANES-1:0] wr_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_open_q <= '0;
    end else begin
      for (int l = 0; l < NLANES; l++) begin
        if (arb_gb_wr_word_valid[l] && gb_arb_wr_word_ready[l] && arb_gb_wr_word[l].last) begin
          wr_open_q[l] <= 1'b0;
        end else if (arb_gb_wr_hdr_valid[l] && gb_arb_wr_hdr_ready[l] &&
                     (arb_gb_wr_hdr[l].count != '0)) begin
          wr_open_q[l] <= 1'b1;
        end
      end
    end
  end

  // reservations granted and not yet written
  logic [NLANES-1:0] rsv_asked_q;
  int unsigned granted_q[NLANES];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_asked_q <= '0;
      for (int l = 0; l < NLANES; l++) begin
        granted_q[l] <= 0;
      end
    end else begin
      rsv_asked_q <= arb_gb_rsv_valid;
      for (int l = 0; l < NLANES; l++) begin
        granted_q[l] <= granted_q[l] + ((rsv_asked_q[l] && gb_arb_rsv_ok[l]) ? 1 : 0) -
            ((arb_gb_wr_hdr_valid[l] && gb_arb_wr_hdr_ready[l]) ? 1 : 0);
      end
    end
  end

  // backlog decrements against the count held
  int unsigned backlog_down[NFEEDS];
  int unsigned backlog_up  [NFEEDS];
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      backlog_down[f] = 0;
      backlog_up[f]   = 0;
      for (int p = 0; p < NPAIRS; p++) begin
        if (gb_arb_drained_valid[p] && (gb_arb_drained_feed[p] == feed_t'(f))) begin
          backlog_down[f]++;
        end
      end
      for (int l = 0; l < NLANES; l++) begin
        if (gb_arb_retire_valid[l] && (gb_arb_retire[l].feed == feed_t'(f)) &&
            !gb_arb_retire[l].good) begin
          backlog_down[f]++;
        end
        if (update_valid_s3[l] && (update_feed_s3[l] == feed_t'(f)) && update_s3[l].buffered) begin
          backlog_up[f]++;
        end
      end
    end
  end

  for (genvar p = 0; p < NPAIRS; p++) begin : g_pair
    ct_start_not_open :
    assert property (@(posedge clk) disable iff (!rst_n) arb_out_ct_start[p] |-> !ct_open_q[p]);

    ct_word_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_out_ct_valid[p] |-> ct_open_q[p] || ct_take[p]);

    ct_word_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_out_ct_valid[p] && !out_arb_ct_ready[p] |=>
        arb_out_ct_valid[p] && $stable(
        arb_out_ct_word[p]
    ));

    ct_status_only_at_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_out_ct_valid[p] && !arb_out_ct_word[p].last |-> arb_out_ct_word[p].status == '0);

    // a GAP on its way to the output is never overtaken by a cut-through frame of its feed
    ct_start_not_before_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_out_ct_start[p] |-> !state[arb_out_ct_hdr[p].feed].loss_unsent &&
        !gb_arb_loss_pending[arb_out_ct_hdr[p].feed]);

    // nor the SES of a session change
    ct_start_not_before_ses :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_out_ct_start[p] |-> !state[arb_out_ct_hdr[p].feed].started ||
        (gb_arb_drain_epoch[arb_out_ct_hdr[p].feed] == state[arb_out_ct_hdr[p].feed].epoch));

    cut_through_seen :
    cover property (@(posedge clk) disable iff (!rst_n) ct_take[p]);
  end

  for (genvar l = 0; l < NLANES; l++) begin : g_lane
    wr_hdr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_gb_wr_hdr_valid[l] && !gb_arb_wr_hdr_ready[l] |=>
        arb_gb_wr_hdr_valid[l] && $stable(
        arb_gb_wr_hdr[l]
    ));

    wr_word_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_gb_wr_word_valid[l] && !gb_arb_wr_word_ready[l] |=>
        arb_gb_wr_word_valid[l] && $stable(
        arb_gb_wr_word[l]
    ));

    wr_hdr_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_gb_wr_hdr_valid[l] && gb_arb_wr_hdr_ready[l] |->
        (granted_q[l] != 0) || (rsv_asked_q[l] && gb_arb_rsv_ok[l]));

    wr_word_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n) arb_gb_wr_word_valid[l] |-> wr_open_q[l]);

    wr_hdr_between_frames :
    assert property (@(posedge clk) disable iff (!rst_n) arb_gb_wr_hdr_valid[l] |-> !wr_open_q[l]);

    wr_hdr_pages :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_gb_wr_hdr_valid[l] |-> arb_gb_wr_hdr[l].pages != '0);

    // a hole to be lost at once has no buffered frame or marker at its end, so it opens only
    // behind no hole or behind a head hole that a refusal has already marked lost, and with no
    // hole past the FIFO left to report
    lose_hole_behind_lost :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_valid_s3[l] && update_s3[l].lose && update_s3[l].push_hole &&
        !update_s3[l].session_change |->
        !state[update_feed_s3[l]].unkept && ((state[update_feed_s3[l]].hole_count == '0) ||
        ((state[update_feed_s3[l]].hole_count == HOLE_COUNT_W'(1)) &&
         state[update_feed_s3[l]].hole_lose[state[update_feed_s3[l]].hole_head])));

    // a refusal writes only the lose mark of the head hole, unless it reveals a hole or changes
    // the session
    refusal_writes_mark :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_valid_s3[l] && update_s3[l].lose && !update_s3[l].push_hole &&
        !update_s3[l].session_change |->
        update_s3[l].lose_head && !update_s3[l].buffered && !update_s3[l].fill_list &&
        !update_s3[l].write_fill && (update_s3[l].pop_holes == '0) && !update_s3[l].take_head);

    dset_current_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_gb_dset_valid[l] |-> arb_gb_dset[l].epoch == state[arb_gb_dset[l].feed].epoch);
  end

  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    // lock exclusivity
    head_tail_same_frame_or_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[f].head.valid && state[f].tail.valid && (state[f].head.line != state[f].tail.line) |->
        !ranges_overlap(
        state[f].head.range, state[f].tail.range
    ));

    head_lock_one_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[f].head.valid && state[f].tail.valid && (state[f].head.line == state[f].tail.line) |->
        state[f].head.range == state[f].tail.range);

    session_change_holds_both :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[f].tail.valid && state[f].tail.session_change |-> state[f].head.valid);

    // backlog never negative
    backlog_covers_decrements :
    assert property (@(posedge clk) disable iff (!rst_n)
        backlog_down[f] <= int'(state[f].backlog) + backlog_up[f]);

    // F never after N
    fill_not_after_expected :
    assert property (@(posedge clk) disable iff (!rst_n) state[f].started |-> seq_at_or_before(
        state[f].fill, state[f].expected
    ));

    // holes in order, below N
    hole_count_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[f].hole_count <= HOLE_COUNT_W'(HOLE_DEPTH));

    head_hole_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) state[f].hole_count != '0 |-> seq_before(
        state[f].holes[state[f].hole_head].first, state[f].holes[state[f].hole_head].last_end
    ));

    head_hole_below_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[f].hole_count != '0 |->
        seq_at_or_before(
        state[f].holes[state[f].hole_head].last_end, state[f].expected
    ));

    holes_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[f].hole_count > HOLE_COUNT_W'(1) |->
        seq_at_or_before(
        state[f].holes[state[f].hole_head].last_end,
        state[f].holes[HOLE_PTR_W'((int'(state[f].hole_head)+1)%HOLE_DEPTH)].first
    ));

    fill_not_past_head_hole :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state[f].hole_count != '0) && !state[f].head.popped |->
        seq_before(
        state[f].fill, state[f].holes[state[f].hole_head].last_end
    ));

    fill_ownership_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[f].fill_owned == (state[f].fill_pending != '0));

    hole_overflow_seen :
    cover property (@(posedge clk) disable iff (!rst_n) state[f].overflow);

    replay_seen :
    cover property (@(posedge clk) disable iff (!rst_n)
        state[f].tail.valid && state[f].tail.cut ##1 !state[f].tail.valid &&
        (state[f].expected == $past(
        state[f].tail.saved_expected
    )));
  end

  // close events
  loss_first_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_gb_close_valid && (arb_gb_close.kind == CLOSE_LOSS) |->
      seq_before(
      arb_gb_close.first, arb_gb_close.last_end
  ));

  loss_not_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_gb_close_valid && (arb_gb_close.kind == CLOSE_LOSS) |->
      !gb_arb_loss_pending[arb_gb_close.feed]);

  loss_taken_with_head_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_arb_loss_valid && tab_loss_ready |-> !state[rec_arb_loss.feed].head.valid);

  // declarations taken in the previous cycle
  logic loss_taken_q;
  jfh_loss_t loss_taken_decl_q;
  logic loss_applies_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_taken_q <= 1'b0;
      loss_taken_decl_q <= '0;
      loss_applies_q <= 1'b0;
    end else begin
      jfh_arb_feed_t st;
      st = state[rec_arb_loss.feed];
      loss_taken_q <= rec_arb_loss_valid && tab_loss_ready;
      loss_taken_decl_q <= rec_arb_loss;
      loss_applies_q <= rec_arb_loss_valid && tab_loss_ready &&
          (rec_arb_loss.epoch == st.epoch) && (st.hole_count != '0) && !st.tail.valid &&
          seq_at_or_before(
          st.holes[st.hole_head].first, rec_arb_loss.first
      ) && seq_before(
          rec_arb_loss.first, st.holes[st.hole_head].last_end
      );
    end
  end

  // the close leaves one cycle after the declaration is taken
  loss_close_from_its_declaration :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_gb_close_valid && (arb_gb_close.kind == CLOSE_LOSS) |->
      loss_taken_q && (loss_taken_decl_q.feed == arb_gb_close.feed) &&
      (loss_taken_decl_q.epoch == arb_gb_close.epoch) &&
      seq_before(
      loss_taken_decl_q.first, arb_gb_close.last_end
  ));

  loss_close_follows_declaration :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_applies_q |-> arb_gb_close_valid && (arb_gb_close.kind == CLOSE_LOSS));

  // a decision fires only for a feed whose table read is announced to the loss and disable checks
  for (genvar l = 0; l < NLANES; l++) begin : g_try_read
    logic announced;
    always_comb begin
      announced = 1'b0;
      for (int i = 0; i < NRX; i++) begin
        if (read_valid[i] && (read_feed[i] == try_feed[l])) begin
          announced = 1'b1;
        end
      end
    end

    try_announced :
    assert property (@(posedge clk) disable iff (!rst_n) try_valid[l] |-> announced);
  end

  // a lock holder's end is a frame end of its line buffer
  for (genvar i = 0; i < NRX; i++) begin : g_holder_end
    holder_end_is_frame_end :
    assert property (@(posedge clk) disable iff (!rst_n) end_valid[i] |-> done_valid[i]);
  end

  // at most two epochs are live
  loss_not_while_old_epoch_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_arb_loss_valid && tab_loss_ready |->
      gb_arb_drain_epoch[rec_arb_loss.feed] == state[rec_arb_loss.feed].epoch);

  for (genvar l = 0; l < NLANES; l++) begin : g_third_epoch
    session_change_after_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_valid_s3[l] && update_s3[l].session_change |->
        gb_arb_drain_epoch[update_feed_s3[l]] == state[update_feed_s3[l]].epoch);
  end

  close_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) arb_gb_close_valid |-> !$isunknown(
      arb_gb_close
  ));

  loss_in_current_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_gb_close_valid && (arb_gb_close.kind == CLOSE_LOSS) |->
      arb_gb_close.epoch == state[arb_gb_close.feed].epoch);

  close_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_gb_close_valid |-> arb_gb_close.kind inside {CLOSE_LOSS, CLOSE_EPOCH, CLOSE_DISABLE});

  valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        arb_out_ct_start,
        arb_out_ct_valid,
        arb_gb_rsv_valid,
        arb_gb_wr_hdr_valid,
        arb_gb_wr_word_valid,
        arb_gb_dset_valid,
        arb_gb_close_valid,
        tab_loss_ready
      }
  ));

  // one writer per feed and cycle
  for (genvar a = 0; a < NLANES; a++) begin : g_writer
    for (genvar b = a + 1; b < NLANES; b++) begin : g_other
      one_writer_per_feed :
      assert property (@(posedge clk) disable iff (!rst_n)
          update_valid_s3[a] && update_valid_s3[b] |-> update_feed_s3[a] != update_feed_s3[b]);
    end
  end

endmodule

bind jfh_arb jfh_arb_chk u_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .arb_out_ct_start(arb_out_ct_start),
    .arb_out_ct_hdr(arb_out_ct_hdr),
    .arb_out_ct_valid(arb_out_ct_valid),
    .arb_out_ct_word(arb_out_ct_word),
    .out_arb_ct_ready(out_arb_ct_ready),
    .out_arb_idle(out_arb_idle),
    .arb_gb_rsv_valid(arb_gb_rsv_valid),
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
    .gb_arb_drain_epoch(gb_arb_drain_epoch),
    .arb_gb_dset_valid(arb_gb_dset_valid),
    .arb_gb_dset(arb_gb_dset),
    .arb_gb_close_valid(arb_gb_close_valid),
    .arb_gb_close(arb_gb_close),
    .gb_arb_loss_pending(gb_arb_loss_pending),
    .rec_arb_loss_valid(rec_arb_loss_valid),
    .rec_arb_loss(rec_arb_loss),
    .tab_loss_ready(tab_loss_ready),
    .state(state),
    .update_valid_s3(update_valid_s3),
    .update_feed_s3(update_feed_s3),
    .update_s3(update_s3),
    .read_valid(read_valid),
    .read_feed(read_feed),
    .try_valid(try_valid),
    .try_feed(try_feed),
    .end_valid(end_valid),
    .done_valid(done_valid)
);
