module jfh_arb
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg,
    input logic          [NFEEDS-1:0] csr_feed_clear,

    input logic           [NRX-1:0] rx_arb_early_valid,
    input feed_t          [NRX-1:0] rx_arb_early_feed,
    input logic           [NRX-1:0] rx_arb_hdr_valid,
    input jfh_frame_hdr_t [NRX-1:0] rx_arb_hdr,
    input logic           [NRX-1:0] rx_arb_word_valid,
    input jfh_word_t      [NRX-1:0] rx_arb_word,

    output logic         [NPAIRS-1:0] arb_out_ct_start,
    output jfh_seg_hdr_t [NPAIRS-1:0] arb_out_ct_hdr,
    output logic         [NPAIRS-1:0] arb_out_ct_valid,
    output jfh_word_t    [NPAIRS-1:0] arb_out_ct_word,
    input  logic         [NPAIRS-1:0] out_arb_ct_ready,
    input  logic         [NPAIRS-1:0] out_arb_idle,

    output logic         [NLANES-1:0] arb_gb_rsv_valid,
    output jfh_rsv_req_t [NLANES-1:0] arb_gb_rsv,
    input  logic         [NLANES-1:0] gb_arb_rsv_ok,
    output logic         [NLANES-1:0] arb_gb_wr_hdr_valid,
    output jfh_wr_hdr_t  [NLANES-1:0] arb_gb_wr_hdr,
    input  logic         [NLANES-1:0] gb_arb_wr_hdr_ready,
    output logic         [NLANES-1:0] arb_gb_wr_word_valid,
    output jfh_word_t    [NLANES-1:0] arb_gb_wr_word,
    input  logic         [NLANES-1:0] gb_arb_wr_word_ready,
    input  logic         [NLANES-1:0] gb_arb_retire_valid,
    input  jfh_retire_t  [NLANES-1:0] gb_arb_retire,
    input  logic         [NPAIRS-1:0] gb_arb_drained_valid,
    input  feed_t        [NPAIRS-1:0] gb_arb_drained_feed,
    input  seq_t         [NFEEDS-1:0] gb_arb_drain_seq,
    input  logic         [NFEEDS-1:0] gb_arb_drain_epoch,
    output logic         [NLANES-1:0] arb_gb_dset_valid,
    output jfh_dset_t    [NLANES-1:0] arb_gb_dset,
    output logic                      arb_gb_close_valid,
    output jfh_close_t                arb_gb_close,
    input  logic         [NFEEDS-1:0] gb_arb_loss_pending,
    input  logic                      gb_arb_hole_valid,
    input  jfh_hole_t                 gb_arb_hole,
    input  logic         [NPAIRS-1:0] gb_arb_pass_valid,
    input  jfh_pass_t    [NPAIRS-1:0] gb_arb_pass,

    output jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    output jfh_hole_evt_t  [NFEEDS-1:0] arb_rec_hole_evt,
    input  logic                        rec_arb_loss_valid,
    input  jfh_loss_t                   rec_arb_loss,

    output jfh_arb_evt_t [NRX-1:0] arb_csr_evt
);

  import jfh_arb_pkg::*;

  // jfh_recover holds its loss offer until the hole changes, so it needs no ready. The feed
  // table's ready is kept for the bound checker's loss-channel assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  logic tab_loss_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NLANES-1:0] try_valid;
  feed_t [NLANES-1:0] try_feed;
  logic [NLANES-1:0] try_retry;
  arrival_t [NLANES-1:0] try_arrival;
  logic [NLANES-1:0] try_yield;
  logic [NLANES-1:0] valid_s2;
  feed_t [NLANES-1:0] feed_s2;
  logic [NLANES-1:0] valid_s3;
  feed_t [NLANES-1:0] feed_s3;
  logic [NLANES-1:0] update_valid_s3;
  feed_t [NLANES-1:0] update_feed_s3;
  jfh_arb_update_t [NLANES-1:0] update_s3;
  logic [NRX-1:0] read_valid;
  feed_t [NRX-1:0] read_feed;
  logic [NRX-1:0] end_valid;
  jfh_arb_end_t [NRX-1:0] end_info;
  logic [NRX-1:0] done_valid;
  jfh_arb_end_t [NRX-1:0] done_info;
  jfh_arb_feed_t [NFEEDS-1:0] state;
  logic [NFEEDS-1:0] dirty;
  logic [NFEEDS-1:0] close_pending;
  logic [NRX-1:0] undecided;
  logic [NRX-1:0] barrier_pending;
  jfh_feed_cfg_t [NFEEDS-1:0] tab_cfg;
  jfh_feed_view_t [NFEEDS-1:0] tab_view;

  // header arrival stamps
  arrival_t arrival_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q <= '0;
    end else begin
      arrival_q <= arrival_q + 1'b1;
    end
  end

  // disables and the frames that saw the old enable
  // A frame whose word 7 came before a disable is still decided with the old enable, so the
  // feed table sees the disable only once every header taken before it has been decided.
  logic [NFEEDS-1:0] enable_prev_q;
  logic [NFEEDS-1:0] disable_now;
  logic [NFEEDS-1:0] disable_wait;
  logic [NFEEDS-1:0] disable_wait_q;
  logic [NFEEDS-1:0] end_disabled;
  logic [NFEEDS-1:0] feed_disabled;
  logic barrier_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_prev_q  <= '0;
      disable_wait_q <= '0;
    end else begin
      for (int f = 0; f < NFEEDS; f++) begin
        enable_prev_q[f] <= csr_feed_cfg[f].enable;
      end
      disable_wait_q <= disable_wait;
    end
  end

  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      disable_now[f] = enable_prev_q[f] && !csr_feed_cfg[f].enable;
      feed_disabled[f] = !csr_feed_cfg[f].enable;
      disable_wait[f] = (disable_now[f] && (undecided != '0)) ||
          (disable_wait_q[f] && (barrier_pending != '0));
      tab_cfg[f] = csr_feed_cfg[f];
      tab_cfg[f].enable = csr_feed_cfg[f].enable || disable_wait[f];
      arb_feed_view[f] = tab_view[f];
      arb_feed_view[f].busy = tab_view[f].busy || disable_wait[f];
    end
  end
  assign barrier_set = disable_now != '0;

  // lock holder ends, with the enable as it stood in the cycle of the end at the ingress
  always_comb begin
    end_disabled = '0;
    for (int l = 0; l < NRX; l++) begin
      if (end_valid[l] && !enable_prev_q[end_info[l].feed]) begin
        end_disabled[end_info[l].feed] = 1'b1;
      end
    end
  end

  // pair lanes
  for (genvar p = 0; p < NPAIRS; p++) begin : g_pair
    jfh_arb_lane #(
        .LANE(p),
        .RECOVERY(1'b0)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .tab_lane_state(state),
        .gb_arb_drain_seq(gb_arb_drain_seq),
        .gb_arb_drain_epoch(gb_arb_drain_epoch),
        .tab_lane_close_pending(close_pending),
        .tab_lane_dirty(dirty),
        .arb_lane_end_disabled(end_disabled),
        .arb_lane_disabled(feed_disabled),
        .arb_lane_barrier_set(barrier_set),
        .arb_lane_arrival(arrival_q),
        .lane_lane_try_valid(try_valid),
        .lane_lane_try_feed(try_feed),
        .lane_lane_try_retry(try_retry),
        .lane_lane_try_arrival(try_arrival),
        .lane_lane_try_yield(try_yield),
        .lane_lane_valid_s2(valid_s2),
        .lane_lane_feed_s2(feed_s2),
        .lane_lane_valid_s3(valid_s3),
        .lane_lane_feed_s3(feed_s3),
        .lane_tab_try_valid(try_valid[p]),
        .lane_tab_try_feed(try_feed[p]),
        .lane_tab_try_retry(try_retry[p]),
        .lane_tab_try_arrival(try_arrival[p]),
        .lane_tab_try_yield(try_yield[p]),
        .lane_tab_valid_s2(valid_s2[p]),
        .lane_tab_feed_s2(feed_s2[p]),
        .lane_tab_valid_s3(valid_s3[p]),
        .lane_tab_feed_s3(feed_s3[p]),
        .rx_arb_early_valid(rx_arb_early_valid[2*p+:2]),
        .rx_arb_early_feed(rx_arb_early_feed[2*p+:2]),
        .rx_arb_hdr_valid(rx_arb_hdr_valid[2*p+:2]),
        .rx_arb_hdr(rx_arb_hdr[2*p+:2]),
        .rx_arb_word_valid(rx_arb_word_valid[2*p+:2]),
        .rx_arb_word(rx_arb_word[2*p+:2]),
        .arb_out_ct_start(arb_out_ct_start[p]),
        .arb_out_ct_hdr(arb_out_ct_hdr[p]),
        .arb_out_ct_valid(arb_out_ct_valid[p]),
        .arb_out_ct_word(arb_out_ct_word[p]),
        .out_arb_ct_ready(out_arb_ct_ready[p]),
        .out_arb_idle(out_arb_idle[p]),
        .arb_gb_rsv_valid(arb_gb_rsv_valid[p]),
        .arb_gb_rsv(arb_gb_rsv[p]),
        .gb_arb_rsv_ok(gb_arb_rsv_ok[p]),
        .arb_gb_wr_hdr_valid(arb_gb_wr_hdr_valid[p]),
        .arb_gb_wr_hdr(arb_gb_wr_hdr[p]),
        .gb_arb_wr_hdr_ready(gb_arb_wr_hdr_ready[p]),
        .arb_gb_wr_word_valid(arb_gb_wr_word_valid[p]),
        .arb_gb_wr_word(arb_gb_wr_word[p]),
        .gb_arb_wr_word_ready(gb_arb_wr_word_ready[p]),
        .lane_tab_update_valid_s3(update_valid_s3[p]),
        .lane_tab_update_feed_s3(update_feed_s3[p]),
        .lane_tab_update_s3(update_s3[p]),
        .lane_arb_undecided(undecided[2*p+:2]),
        .lane_arb_barrier_pending(barrier_pending[2*p+:2]),
        .lane_tab_read_valid(read_valid[2*p+:2]),
        .lane_tab_read_feed(read_feed[2*p+:2]),
        .lane_tab_end_valid(end_valid[2*p+:2]),
        .lane_tab_end(end_info[2*p+:2]),
        .lane_tab_done_valid(done_valid[2*p+:2]),
        .lane_tab_done(done_info[2*p+:2]),
        .arb_csr_evt(arb_csr_evt[2*p+:2])
    );
  end

  // recovery lane, whose cut-through outputs stay low
  /* verilator lint_off UNUSEDSIGNAL */
  logic rec_ct_start;
  jfh_seg_hdr_t rec_ct_hdr;
  logic rec_ct_valid;
  jfh_word_t rec_ct_word;
  /* verilator lint_on UNUSEDSIGNAL */

  jfh_arb_lane #(
      .LANE(REC_LANE),
      .RECOVERY(1'b1)
  ) u_rec_lane (
      .clk(clk),
      .rst_n(rst_n),
      .tab_lane_state(state),
      .gb_arb_drain_seq(gb_arb_drain_seq),
      .gb_arb_drain_epoch(gb_arb_drain_epoch),
      .tab_lane_close_pending(close_pending),
      .tab_lane_dirty(dirty),
      .arb_lane_end_disabled(end_disabled),
      .arb_lane_disabled(feed_disabled),
      .arb_lane_barrier_set(barrier_set),
      .arb_lane_arrival(arrival_q),
      .lane_lane_try_valid(try_valid),
      .lane_lane_try_feed(try_feed),
      .lane_lane_try_retry(try_retry),
      .lane_lane_try_arrival(try_arrival),
      .lane_lane_try_yield(try_yield),
      .lane_lane_valid_s2(valid_s2),
      .lane_lane_feed_s2(feed_s2),
      .lane_lane_valid_s3(valid_s3),
      .lane_lane_feed_s3(feed_s3),
      .lane_tab_try_valid(try_valid[REC_LANE]),
      .lane_tab_try_feed(try_feed[REC_LANE]),
      .lane_tab_try_retry(try_retry[REC_LANE]),
      .lane_tab_try_arrival(try_arrival[REC_LANE]),
      .lane_tab_try_yield(try_yield[REC_LANE]),
      .lane_tab_valid_s2(valid_s2[REC_LANE]),
      .lane_tab_feed_s2(feed_s2[REC_LANE]),
      .lane_tab_valid_s3(valid_s3[REC_LANE]),
      .lane_tab_feed_s3(feed_s3[REC_LANE]),
      .rx_arb_early_valid(rx_arb_early_valid[REC_LINE]),
      .rx_arb_early_feed(rx_arb_early_feed[REC_LINE]),
      .rx_arb_hdr_valid(rx_arb_hdr_valid[REC_LINE]),
      .rx_arb_hdr(rx_arb_hdr[REC_LINE]),
      .rx_arb_word_valid(rx_arb_word_valid[REC_LINE]),
      .rx_arb_word(rx_arb_word[REC_LINE]),
      .arb_out_ct_start(rec_ct_start),
      .arb_out_ct_hdr(rec_ct_hdr),
      .arb_out_ct_valid(rec_ct_valid),
      .arb_out_ct_word(rec_ct_word),
      .out_arb_ct_ready(1'b0),
      .out_arb_idle(1'b0),
      .arb_gb_rsv_valid(arb_gb_rsv_valid[REC_LANE]),
      .arb_gb_rsv(arb_gb_rsv[REC_LANE]),
      .gb_arb_rsv_ok(gb_arb_rsv_ok[REC_LANE]),
      .arb_gb_wr_hdr_valid(arb_gb_wr_hdr_valid[REC_LANE]),
      .arb_gb_wr_hdr(arb_gb_wr_hdr[REC_LANE]),
      .gb_arb_wr_hdr_ready(gb_arb_wr_hdr_ready[REC_LANE]),
      .arb_gb_wr_word_valid(arb_gb_wr_word_valid[REC_LANE]),
      .arb_gb_wr_word(arb_gb_wr_word[REC_LANE]),
      .gb_arb_wr_word_ready(gb_arb_wr_word_ready[REC_LANE]),
      .lane_tab_update_valid_s3(update_valid_s3[REC_LANE]),
      .lane_tab_update_feed_s3(update_feed_s3[REC_LANE]),
      .lane_tab_update_s3(update_s3[REC_LANE]),
      .lane_arb_undecided(undecided[REC_LINE]),
      .lane_arb_barrier_pending(barrier_pending[REC_LINE]),
      .lane_tab_read_valid(read_valid[REC_LINE]),
      .lane_tab_read_feed(read_feed[REC_LINE]),
      .lane_tab_end_valid(end_valid[REC_LINE]),
      .lane_tab_end(end_info[REC_LINE]),
      .lane_tab_done_valid(done_valid[REC_LINE]),
      .lane_tab_done(done_info[REC_LINE]),
      .arb_csr_evt(arb_csr_evt[REC_LINE])
  );

  // shared feed table
  jfh_arb_feedtab u_feedtab (
      .clk(clk),
      .rst_n(rst_n),
      .csr_feed_cfg(tab_cfg),
      .csr_feed_clear(csr_feed_clear),
      .lane_tab_update_valid_s3(update_valid_s3),
      .lane_tab_update_feed_s3(update_feed_s3),
      .lane_tab_update_s3(update_s3),
      .lane_tab_read_valid(read_valid),
      .lane_tab_read_feed(read_feed),
      .lane_tab_valid_s2(valid_s2),
      .lane_tab_feed_s2(feed_s2),
      .lane_tab_valid_s3(valid_s3),
      .lane_tab_feed_s3(feed_s3),
      .lane_tab_end_valid(end_valid),
      .lane_tab_end(end_info),
      .lane_tab_done_valid(done_valid),
      .lane_tab_done(done_info),
      .tab_lane_state(state),
      .tab_lane_dirty(dirty),
      .tab_lane_close_pending(close_pending),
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
      .arb_feed_view(tab_view),
      .arb_rec_hole_evt(arb_rec_hole_evt),
      .rec_arb_loss_valid(rec_arb_loss_valid),
      .rec_arb_loss(rec_arb_loss),
      .arb_rec_loss_ready(tab_loss_ready)
  );

endmodule
