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
    input logic  [NPAIRS-1:0]      env_app_ready,
    input logic  [NFEEDS-1:0]      env_feed_disable,
    input logic  [       1:0]      env_script
);

  // headers of one line are at least one heartbeat frame apart, as on the wire
  localparam int FRAME_SPACING = 8;
  localparam int SPACE_W = $clog2(FRAME_SPACING + 1);
  // proof registers: hold 1 cycle, timeout 1 cycle, one retry, no rate limit
  localparam logic [13:0] HOLD_NS = 14'd2;
  localparam logic [3:0] RETRIES = 4'd1;
  localparam logic [31:0] TIMEOUT_NS = 32'd2;
  localparam logic [15:0] REQ_INTERVAL = 16'd0;
  localparam logic [7:0] REQ_BURST = 8'd1;

  localparam int HOLD_CYCLES = (int'(HOLD_NS) * 25 + 63) / 64;
  localparam int TIMEOUT_CYCLES = (int'(TIMEOUT_NS) * 25 + 63) / 64;
  localparam int SERVICE_CYCLES = 5;
  localparam int ROUND_CYCLES = TIMEOUT_CYCLES + 1 + NFEEDS * (int'(REQ_INTERVAL) + SERVICE_CYCLES);
  localparam int LOSS_BOUND = HOLD_CYCLES + 2 + (int'(RETRIES) + 1) * ROUND_CYCLES + 3;
  // idle output cycles from a loss taken to its GAP record, and per record ahead of it
  localparam int RECORD_LATENCY = 10;
  localparam int RECORD_GAP = 2;
  localparam int AHEAD_MAX = 15;
  localparam int AHEAD_W = $clog2(AHEAD_MAX + 1);
  localparam int GAP_BOUND = LOSS_BOUND + RECORD_LATENCY + RECORD_GAP * AHEAD_MAX;
  localparam int AGE_W = $clog2(GAP_BOUND + 2);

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
  logic [NPAIRS-1:0] gb_arb_pass_valid;
  jfh_pass_t [NPAIRS-1:0] gb_arb_pass;

  // feed state and recovery
  jfh_feed_view_t [NFEEDS-1:0] arb_feed_view;
  jfh_hole_evt_t [NFEEDS-1:0] arb_rec_hole_evt;
  logic rec_arb_loss_valid;
  jfh_loss_t rec_arb_loss;
  feed_t rec_arb_loss_feed;
  assign rec_arb_loss_feed = rec_arb_loss.feed;
  logic tab_loss_ready;
  logic rec_tx_valid;
  jfh_req_t rec_tx_req;
  logic tx_rec_ready;

  // status and counters
  jfh_arb_evt_t [NRX-1:0] arb_csr_evt;
  jfh_rec_evt_t [NFEEDS-1:0] rec_csr_evt;
  logic [NFEEDS-1:0] gb_csr_feed_busy;
  logic [PAGE_W:0] gb_csr_free_pages;
  logic [PAGE_W:0] gb_csr_pool_pages;
  logic [NPAIRS-1:0][NFEEDS-1:0] out_csr_feed_busy;

  jfh_global_cfg_t cfg;
  jfh_feed_cfg_t [NFEEDS-1:0] feed_cfg;

  logic [NFEEDS-1:0] enable_q;

  gen_state_e [NRX-1:0] gen_state_q;
  logic [NRX-1:0] gen_idle_q;
  logic [NRX-1:0][SPACE_W-1:0] gen_space_q;
  jfh_frame_hdr_t [NRX-1:0] gen_hdr_q;
  logic [NRX-1:0] gen_bad_q;
  logic [NRX-1:0][7:0] gen_byte_q;
  logic [NRX-1:0] gen_early_valid;
  jfh_frame_hdr_t [NRX-1:0] gen_hdr;
  logic [NRX-1:0] gen_hdr_valid;
  logic [NRX-1:0] gen_word_valid;
  jfh_word_t [NRX-1:0] gen_word;

  logic [NRX-1:0] stim_rx_go;
  feed_t [NRX-1:0] stim_rx_feed;
  logic [NRX-1:0] stim_rx_session;
  seq_t [NRX-1:0] stim_rx_seq;
  logic [NRX-1:0][1:0] stim_rx_count;
  logic [NRX-1:0] stim_rx_bad;
  logic [NRX-1:0] stim_rx_word_valid;
  logic [NRX-1:0][7:0] stim_rx_byte;
  logic [NPAIRS-1:0] stim_app_ready;
  logic [NFEEDS-1:0] stim_feed_disable;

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
      .gb_arb_pass_valid(gb_arb_pass_valid),
      .gb_arb_pass(gb_arb_pass),
      .arb_feed_view(arb_feed_view),
      .arb_rec_hole_evt(arb_rec_hole_evt),
      .rec_arb_loss_valid(rec_arb_loss_valid),
      .rec_arb_loss(rec_arb_loss),
      .arb_csr_evt(arb_csr_evt)
  );

  // the feed table's ready stays inside jfh_arb, and the gap life below needs its take
  assign tab_loss_ready = u_arb.tab_loss_ready;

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
      .gb_arb_pass_valid(gb_arb_pass_valid),
      .gb_arb_pass(gb_arb_pass),
      .gb_out_hdr_valid(gb_out_hdr_valid),
      .gb_out_hdr(gb_out_hdr),
      .out_gb_hdr_ready(out_gb_hdr_ready),
      .gb_out_word_valid(gb_out_word_valid),
      .gb_out_word(gb_out_word),
      .out_gb_word_ready(out_gb_word_ready),
      .gb_rec_pressure(),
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
        .app_out_tready(app_fh_tready[pair]),
        .out_csr_feed_busy(out_csr_feed_busy[pair])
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
      .rec_arb_loss(rec_arb_loss),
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

  assign app_fh_tready = stim_app_ready;
  assign req_fh_tready = 1'b1;

  // configuration, driven in place of the register block
  always_comb begin
    cfg = '0;
    cfg.recov_timeout_ns = TIMEOUT_NS;
    cfg.recov_timeout_cycles = ns_cycles(TIMEOUT_NS);
    cfg.req_interval = REQ_INTERVAL;
    cfg.req_burst = REQ_BURST;
    cfg.floor_pages = (PAGE_W + 1)'(1);
    for (int f = 0; f < NFEEDS; f++) begin
      feed_cfg[f] = '0;
      feed_cfg[f].enable = enable_q[f];
      feed_cfg[f].quota_kib = QUOTA_KIB_W'(1);
      feed_cfg[f].hold_ns = HOLD_NS;
      feed_cfg[f].hold_cycles = $bits(feed_cfg[f].hold_cycles)'(ns_cycles(TIMEOUT_NS_W'(HOLD_NS)));
      feed_cfg[f].retries = RETRIES;
    end
  end

  // a feed may be disabled once and stays disabled, so no clear is needed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= '1;
    end else begin
      enable_q <= enable_q & ~stim_feed_disable;
    end
  end

  assign csr_cfg = cfg;
  assign csr_feed_cfg = feed_cfg;
  assign csr_feed_clear = '0;
  assign csr_line_enable = '1;

`ifdef JFH_SCRIPT
  // scripted traffic for the deep runs, one of four scripts chosen during reset
  // every script opens gap [2,3) with [1,2) and then [3,4) on line A, or with JFH_SKEW with [1,2) on
  // line A and [3,4) on line B in the same cycle, on feed 0 with the output always ready; its
  // frames go as early as the line allows, each with a free FCS error, and the recovery line
  // answers with [2,3) after the first request, after the second or never, or line A sends [2,3)
  // of the newer session instead
  typedef enum logic [1:0] {
    SCRIPT_SILENT  = 2'd0,
    SCRIPT_FIRST   = 2'd1,
    SCRIPT_RETRY   = 2'd2,
    SCRIPT_SESSION = 2'd3
  } script_e;

  typedef struct packed {
    logic valid;
    logic session;
    seq_t seq;
  } script_t;

`ifdef JFH_SKEW
  localparam int SKEW_LINE = 1;
`else
  localparam int SKEW_LINE = 0;
`endif

  script_e script_q;
  logic [NRX-1:0][1:0] script_index_q;
  logic [1:0] requests_q;

  function automatic script_t script(input script_e select, input int line, input int index);
    script_t entry;
    entry = '0;
    if ((line == 0) && (index == 0)) begin
      entry = '{1'b1, 1'b0, seq_t'(1)};
    end else if ((line == SKEW_LINE) && (index == 1 - SKEW_LINE)) begin
      entry = '{1'b1, 1'b0, seq_t'(3)};
    end else if ((line == 0) && (index == 2 - SKEW_LINE) && (select == SCRIPT_SESSION)) begin
      entry = '{1'b1, 1'b1, seq_t'(2)};
    end else if ((line == REC_LINE) && (index == 0) &&
                 ((select == SCRIPT_FIRST) || (select == SCRIPT_RETRY))) begin
      entry = '{1'b1, 1'b0, seq_t'(2)};
    end
    return entry;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      script_q   <= script_e'(env_script);
      requests_q <= '0;
    end else if (rec_tx_valid && tx_rec_ready && (requests_q != '1)) begin
      requests_q <= requests_q + 1'b1;
    end
    for (int line = 0; line < NRX; line++) begin
      if (!rst_n) begin
        script_index_q[line] <= '0;
      end else if (gen_early_valid[line] && (script_index_q[line] != '1)) begin
        script_index_q[line] <= script_index_q[line] + 1'b1;
      end
    end
  end

  // the script drives the generators, rather than constraining them, so abc folds it into the logic
  for (genvar line = 0; line < NRX; line++) begin : g_script
    script_t entry;
    logic ready;
    logic due;

    assign entry = script(script_q, line, int'(script_index_q[line]));
    assign ready = (gen_state_q[line] == GEN_IDLE) &&
        (int'(gen_space_q[line]) >= FRAME_SPACING - 1);
    assign due = (line != REC_LINE) || (int'(requests_q) == ((script_q == SCRIPT_FIRST) ? 1 : 2));
    assign stim_rx_go[line] = entry.valid && ready && due;
    assign stim_rx_feed[line] = '0;
    assign stim_rx_session[line] = entry.session;
    assign stim_rx_seq[line] = entry.seq;
    assign stim_rx_count[line] = 2'd1;
    assign stim_rx_word_valid[line] = 1'b1;
    assign stim_rx_byte[line] = '0;
  end

  assign stim_rx_bad = env_rx_bad;
  assign stim_app_ready = '1;
  assign stim_feed_disable = '0;
`else
  assign stim_rx_go = env_rx_go;
  assign stim_rx_feed = env_rx_feed;
  assign stim_rx_session = env_rx_session;
  assign stim_rx_seq = env_rx_seq;
  assign stim_rx_count = env_rx_count;
  assign stim_rx_bad = env_rx_bad;
  assign stim_rx_word_valid = env_rx_word_valid;
  assign stim_rx_byte = env_rx_byte;
  assign stim_app_ready = env_app_ready;
  assign stim_feed_disable = env_feed_disable;
`endif

  // frame generators at the parser outputs
  // frames carry one or two one-byte messages (area of 3 or 6 bytes, two words) or are heartbeats
  // (count zero, one word), and their header comes with the first area word as for an untagged frame
  always_comb begin
    for (int line = 0; line < NRX; line++) begin
      gen_hdr[line] = '0;
      gen_hdr[line].feed = stim_rx_feed[line];
      gen_hdr[line].session = stim_rx_session[line] ? SESSION_W'(2) : SESSION_W'(1);
      gen_hdr[line].seq = stim_rx_seq[line];
      gen_hdr[line].count = COUNT_W'(stim_rx_count[line]);
      gen_hdr[line].area_len = AREA_LEN_W'(3 * int'(stim_rx_count[line]));

      gen_early_valid[line] = rst_n && (gen_state_q[line] == GEN_IDLE) && stim_rx_go[line] &&
          (int'(gen_space_q[line]) >= FRAME_SPACING - 1);
      gen_hdr_valid[line] = (gen_state_q[line] == GEN_HDR);
      gen_word_valid[line] = gen_hdr_valid[line] ||
          ((gen_state_q[line] == GEN_LAST) && stim_rx_word_valid[line]);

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
        gen_idle_q[line]  <= 1'b0;
      end else begin
        gen_idle_q[line] <= (gen_state_q[line] == GEN_LAST) && !stim_rx_word_valid[line];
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
            if (stim_rx_word_valid[line]) begin
              gen_state_q[line] <= GEN_IDLE;
            end
          end
        endcase
      end
      if (gen_early_valid[line]) begin
        gen_hdr_q[line]  <= gen_hdr[line];
        gen_bad_q[line]  <= stim_rx_bad[line];
        gen_byte_q[line] <= stim_rx_byte[line];
      end
    end
  end

  assign rx_arb_early_valid = gen_early_valid;
  assign rx_arb_early_feed = stim_rx_feed;
  assign rx_arb_hdr_valid = gen_hdr_valid;
  assign rx_arb_hdr = gen_hdr_q;
  assign rx_arb_word_valid = gen_word_valid;
  assign rx_arb_word = gen_word;
  assign rx_csr_evt = '0;

  for (genvar line = 0; line < NRX; line++) begin : g_line
    always_comb begin
      if (gen_early_valid[line]) begin
        m_count : assume (stim_rx_count[line] <= 2'd2);
        m_feed : assume (int'(stim_rx_feed[line]) < NFEEDS);
      end
      if ((gen_state_q[line] == GEN_LAST) && gen_idle_q[line]) begin
        m_idle : assume (stim_rx_word_valid[line]);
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

    assign beat = fh_app_tvalid[pair] && stim_app_ready[pair];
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
`ifndef JFH_FRAME_PROVE
      if (commit_check) begin
        a_commit_next : assert (user.seq == expected_q[user.feed]);
      end
      if (gap_check) begin
        a_gap_next : assert (user.seq == expected_q[user.feed]);
      end
      if (record_end && (user.kind == REC_GAP)) begin
        a_gap_count : assert (fh_app_tdata[pair] != '0);
      end
`endif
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

`ifdef JFH_ORDER_PROVE
    // the record monitor follows the beat stage of jfh_out: the sequence of the next message record,
    // the frame's feed, and the output register that holds a record the monitor has not yet seen
    logic beat_fresh;
    seq_t beat_seq;
    logic out_held;
    jfh_out_user_t out_user;
    logic held_msg_last;
    logic held_msg_part;
    logic held_end;
    jfh_out_pkg::jfh_out_seg_t seg_head;
    logic seg_valid;
    logic [2:0] item_count;
    jfh_out_pkg::jfh_out_item_t [3:0] item_entry;

    assign beat_fresh = g_pair[pair].u_out.u_beat.fresh_q;
    assign beat_seq = g_pair[pair].u_out.u_beat.seq_q;
    assign out_held = g_pair[pair].u_out.u_beat.out_valid_q;
    assign out_user = g_pair[pair].u_out.u_beat.out_user_q;
    assign held_msg_last = out_held && (out_user.kind == REC_MSG) &&
        g_pair[pair].u_out.u_beat.out_last_q;
    assign held_msg_part = out_held && (out_user.kind == REC_MSG) &&
        !g_pair[pair].u_out.u_beat.out_last_q;
    assign held_end = out_held && (out_user.kind == REC_END);

    for (genvar i = 0; i < 4; i++) begin : g_item
      assign item_entry[i] = g_pair[pair].u_out.u_item_fifo.entry_q[
          2'(g_pair[pair].u_out.u_item_fifo.read_ptr_q + 2'(i))];
    end
    assign item_count = g_pair[pair].u_out.u_item_fifo.count_q;
    assign seg_head   = g_pair[pair].u_out.fifo_beat_seg;
    assign seg_valid  = g_pair[pair].u_out.fifo_beat_seg_valid;

    always_comb begin
      if (rst_n) begin
        if (!beat_fresh) begin
          a_beat_open : assert (frame_open_q || held_msg_last);
          a_beat_seg :
          assert (seg_valid && (seg_head.feed == (frame_open_q ? frame_feed_q : out_user.feed)));
          if (held_msg_last) begin
            a_beat_held_next : assert (beat_seq == out_user.seq + 1'b1);
          end else begin
            a_beat_next : assert (beat_seq == frame_first_q + seq_t'(frame_msgs_q));
          end
        end
        if (beat_fresh && frame_open_q) begin
          a_beat_closing : assert (held_end);
        end
        if (frame_open_q && (held_msg_last || held_msg_part)) begin
          a_held_next :
          assert ((out_user.seq == frame_first_q + seq_t'(frame_msgs_q)) &&
                                (out_user.feed == frame_feed_q));
        end
        // the END record of the frame in the beat stage carries the monitor's message count
        begin
          logic in_frame;
          logic count_ok;
          int unsigned msgs;
          in_frame = !beat_fresh || !g_pair[pair].u_out.u_beat.first_q;
          msgs = (in_frame && frame_open_q) ? 32'(frame_msgs_q) : 0;
          if (in_frame && held_msg_last) begin
            msgs = msgs + 1;
          end
          count_ok = 1'b1;
          for (int i = 0; i < 4; i++) begin
            if (i < 32'(item_count)) begin
              if (item_entry[i].kind == REC_MSG) begin
                msgs = msgs + 1;
              end else begin
                if (item_entry[i].kind == REC_END) begin
                  count_ok = count_ok && (32'(item_entry[i].length) == msgs);
                end else begin
                  count_ok = count_ok && (msgs == 0) && !(i == 0 && in_frame);
                end
                msgs = 0;
              end
            end
          end
          a_end_count : assert (count_ok);
          if (g_pair[pair].u_out.u_walk.walk_state_q != 2'd0) begin
            a_walk_count : assert (32'(g_pair[pair].u_out.u_walk.msgs_q) == msgs);
          end else begin
            a_walk_idle : assert (msgs == 0);
          end
          if (in_frame && frame_open_q) begin
            a_end_first : assert (seg_valid && (seg_head.seq == frame_first_q));
          end
          if (in_frame && !frame_open_q && held_msg_last) begin
            a_end_first_held : assert (seg_valid && (seg_head.seq == out_user.seq));
          end
        end
        if (held_msg_last) begin
          a_held_msg_fresh : assert (!beat_fresh);
        end
        if (held_msg_part) begin
          a_held_msg_first : assert (!g_pair[pair].u_out.u_beat.first_q);
        end
        if (out_held && (out_user.kind != REC_MSG)) begin
          a_held_last : assert (g_pair[pair].u_out.u_beat.out_last_q && beat_fresh);
        end
        if (held_end) begin
          a_held_end :
          assert (frame_open_q ? ((out_user.length == frame_msgs_q) &&
                                  (out_user.seq == frame_first_q) &&
                                  (out_user.feed == frame_feed_q)) : (out_user.length == '0));
        end
        if (!g_pair[pair].u_out.u_beat.first_q) begin
          a_beat_part :
          assert ((item_count != '0) && (item_entry[0].kind == REC_MSG) && !held_msg_last &&
                  !held_end);
        end
        a_item_fifo :
        assert ((item_count <= 3'd4) && (2'(g_pair[pair].u_out.u_item_fifo.write_ptr_q -
                                               g_pair[pair].u_out.u_item_fifo.read_ptr_q) ==
                                          2'(item_count)));
        a_seg_fifo :
        assert ((g_pair[pair].u_out.u_seg_fifo.count_q <= 2'd2) &&
                (1'(g_pair[pair].u_out.u_seg_fifo.write_ptr_q -
                    g_pair[pair].u_out.u_seg_fifo.read_ptr_q) ==
                 1'(g_pair[pair].u_out.u_seg_fifo.count_q)));
        if (held_msg_part) begin
          a_held_part :
          assert (!beat_fresh ? (beat_seq == out_user.seq) :
                  (seg_valid && (seg_head.seq == out_user.seq) && (seg_head.feed == out_user.feed)));
        end
      end
    end
`endif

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
`ifndef JFH_ORDER_PROVE
    if (rst_n) begin
      a_alloc_free : assert (!alloc_valid || page_free_q[alloc_page]);
      a_release_held : assert (!release_valid || !page_free_q[release_page]);
      a_free_count : assert (gb_csr_free_pages == free_pages_q);
      a_free_bitmap : assert ($countones(page_free_q) == int'(free_pages_q));
      a_free_parts :
      assert (int'(u_gapbuf.u_free.free_count_q) ==
              NPAGES - int'(u_gapbuf.u_free.fresh_q) + int'(u_gapbuf.u_free.ring_count_q) +
              int'(u_gapbuf.u_free.read_inflight_q) + int'(u_gapbuf.u_free.out_count));
    end
`endif
  end

  // gap life cycle per feed
  // the age runs from the gap's opening to its fill or its loss, and stops while a channel to
  // jfh_req_tx or jfh_arb is held or while the head is locked; it then restarts and runs to the GAP
  // record in the cycles in which the output is idle, and every record that goes out ahead of the
  // GAP record adds its idle allowance, while a cut-through frame that holds the output stops it
  logic channel_stall;

  // jfh_recover picks a request only while tx_rec_ready is high, so a low ready holds recovery off
  assign channel_stall = !tx_rec_ready || (rec_arb_loss_valid && !tab_loss_ready);

  // cut-through frames that hold the output, from their grant in jfh_out to their END record
  logic [2:0] ct_open_q;
  logic ct_take;
  logic ct_end;

  assign ct_take = arb_out_ct_start[0] && out_arb_idle[0];
  assign ct_end = g_order[0].record_end && (fh_app_tuser[0].kind == REC_END) &&
      !fh_app_tuser[0].buffered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ct_open_q <= '0;
    end else if (ct_take && !ct_end) begin
      ct_open_q <= ct_open_q + 1'b1;
    end else if (ct_end && !ct_take) begin
      ct_open_q <= ct_open_q - 1'b1;
    end
  end

  for (genvar f = 0; f < NFEEDS; f++) begin : g_life
    typedef enum logic [1:0] {
      LIFE_IDLE   = 2'd0,
      LIFE_OPEN   = 2'd1,
      LIFE_RECORD = 2'd2
    } life_e;

    life_e life_q;
    seq_t life_end_q;
    logic life_epoch_q;
    logic [AGE_W-1:0] age_q;
    logic [AHEAD_W-1:0] ahead_q;
    int bound;
    logic head_open;
    logic head_same;
    logic loss_take;
    logic gap_record;

    assign head_open = enable_q[f] && arb_feed_view[f].enabled && arb_feed_view[f].hole_valid;
    assign head_same = head_open && (arb_feed_view[f].hole_end == life_end_q) &&
        (arb_feed_view[f].epoch == life_epoch_q);
    assign loss_take = rec_arb_loss_valid && tab_loss_ready && (rec_arb_loss.feed == feed_t'(f));
    assign gap_record = g_order[0].record_end && (fh_app_tuser[0].kind == REC_GAP) &&
        (fh_app_tuser[0].feed == feed_t'(f)) &&
        (fh_app_tuser[0].seq + seq_t'(fh_app_tdata[0]) == life_end_q);
    assign bound = (life_q == LIFE_RECORD) ? RECORD_LATENCY + RECORD_GAP * int'(ahead_q) :
        LOSS_BOUND;

    always_ff @(posedge clk) begin
      if (!rst_n || !enable_q[f]) begin
        life_q <= LIFE_IDLE;
        life_end_q <= '0;
        life_epoch_q <= 1'b0;
        age_q <= '0;
        ahead_q <= '0;
      end else begin
        unique case (life_q)
          LIFE_OPEN: begin
            if ((loss_take && head_same) || (arb_feed_view[f].epoch != life_epoch_q)) begin
              life_q  <= LIFE_RECORD;
              age_q   <= AGE_W'(1);
              ahead_q <= '0;
            end else if (!head_same) begin
              life_q <= head_open ? LIFE_OPEN : LIFE_IDLE;
              life_end_q <= arb_feed_view[f].hole_end;
              life_epoch_q <= arb_feed_view[f].epoch;
              age_q <= AGE_W'(1);
            end else if (!channel_stall && !arb_feed_view[f].head_locked &&
                         (int'(age_q) <= GAP_BOUND)) begin
              age_q <= age_q + 1'b1;
            end
          end
          LIFE_RECORD: begin
            if (gap_record) begin
              life_q <= LIFE_IDLE;
              age_q  <= '0;
            end else if (!fh_app_tvalid[0] && (ct_open_q == '0) && (int'(age_q) <= GAP_BOUND)) begin
              age_q <= age_q + 1'b1;
            end else if (g_order[0].record_end && (int'(ahead_q) < AHEAD_MAX)) begin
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

    // progress
    always_comb begin
`ifndef JFH_ORDER_PROVE
      if (rst_n) begin
        a_gap_progress : assert (int'(age_q) <= bound);
      end
`endif
    end
  end

  // scenarios, on pair 0
  logic abort_seen_q;
  seq_t abort_seq_q;
  feed_t abort_feed_q;
  logic [NFEEDS-1:0] fill_retired_q;
  logic [NFEEDS-1:0] loss_taken_q;
  logic [NFEEDS-1:0] data_seen_q;
  logic [NFEEDS-1:0] disabled_busy_q;
  logic [NFEEDS-1:0] drained_after_q;
  logic [NFEEDS-1:0] feed_busy;
  logic [NFEEDS-1:0] feed_data;

  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      feed_busy[f] = arb_feed_view[f].busy || gb_csr_feed_busy[f] || out_csr_feed_busy[0][f];
      feed_data[f] = 1'b0;
      for (int line = 0; line < NRX; line++) begin
        if (gen_early_valid[line] && (stim_rx_feed[line] == feed_t'(f)) &&
            (stim_rx_count[line] != '0)) begin
          feed_data[f] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
      abort_seq_q <= '0;
      abort_feed_q <= '0;
      fill_retired_q <= '0;
      loss_taken_q <= '0;
      data_seen_q <= '0;
      disabled_busy_q <= '0;
      drained_after_q <= '0;
    end else begin
      if (g_order[0].record_end && (fh_app_tuser[0].kind == REC_END) &&
          !fh_app_tuser[0].good && (fh_app_tuser[0].length != '0)) begin
        abort_seen_q <= 1'b1;
        abort_seq_q  <= fh_app_tuser[0].seq;
        abort_feed_q <= fh_app_tuser[0].feed;
      end
      if (gb_arb_retire_valid[REC_LANE] && gb_arb_retire[REC_LANE].good &&
          (gb_arb_retire[REC_LANE].list == LIST_FILL)) begin
        fill_retired_q[gb_arb_retire[REC_LANE].feed] <= 1'b1;
      end
      if (rec_arb_loss_valid && tab_loss_ready) begin
        loss_taken_q[rec_arb_loss.feed] <= 1'b1;
      end
      data_seen_q <= data_seen_q | feed_data;
      disabled_busy_q <= disabled_busy_q | (enable_q & stim_feed_disable & feed_busy);
      if (g_order[0].record_end && (fh_app_tuser[0].kind == REC_END) &&
          !enable_q[fh_app_tuser[0].feed]) begin
        drained_after_q[fh_app_tuser[0].feed] <= 1'b1;
      end
    end
  end

  logic replay_hit;
  logic fill_hit;
  logic loss_gap_hit;
  logic session_hit;

  assign replay_hit = g_order[0].end_good && abort_seen_q &&
      (fh_app_tuser[0].feed == abort_feed_q) && seq_at_or_before(
      fh_app_tuser[0].seq, abort_seq_q
  );
  assign fill_hit = g_order[0].end_good && fh_app_tuser[0].buffered &&
      fill_retired_q[fh_app_tuser[0].feed];
  assign loss_gap_hit = g_order[0].record_end && (fh_app_tuser[0].kind == REC_GAP) &&
      loss_taken_q[fh_app_tuser[0].feed];
  assign session_hit = g_order[0].record_end && (fh_app_tuser[0].kind == REC_SES);

  logic [NFEEDS-1:0] heartbeat_gap;
  logic [NFEEDS-1:0] disable_drain;

  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      heartbeat_gap[f] = arb_rec_hole_evt[f].opened && !data_seen_q[f];
      disable_drain[f] = disabled_busy_q[f] && drained_after_q[f] && !feed_busy[f];
    end
  end

  // scenario flags are sticky, so a check at the last step alone finds each of them
  typedef enum int {
    SCENE_COMMIT    = 0,
    SCENE_REPLAY    = 1,
    SCENE_FILL      = 2,
    SCENE_LOSS_GAP  = 3,
    SCENE_HEARTBEAT = 4,
    SCENE_SESSION   = 5,
    SCENE_DISABLE   = 6,
    SCENES          = 7
  } scene_e;

  logic [SCENES-1:0] scene_hit;
  logic [SCENES-1:0] scene_seen_q;

  always_comb begin
    scene_hit = '0;
    scene_hit[SCENE_COMMIT] = g_order[0].commit_check;
    scene_hit[SCENE_REPLAY] = replay_hit;
    scene_hit[SCENE_FILL] = fill_hit;
    scene_hit[SCENE_LOSS_GAP] = loss_gap_hit;
    scene_hit[SCENE_HEARTBEAT] = |heartbeat_gap;
    scene_hit[SCENE_SESSION] = session_hit;
    scene_hit[SCENE_DISABLE] = |disable_drain;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scene_seen_q <= '0;
    end else begin
      scene_seen_q <= scene_seen_q | scene_hit;
    end
  end

  // the scenarios as failing assertions, because abc takes only assertions
  always_comb begin
    if (rst_n) begin
`ifdef JFH_SCENE_LIVE
      r_commit : assert (!scene_seen_q[SCENE_COMMIT]);
      r_replay : assert (!scene_seen_q[SCENE_REPLAY]);
      r_heartbeat_gap : assert (!scene_seen_q[SCENE_HEARTBEAT]);
      r_disable_drain : assert (!scene_seen_q[SCENE_DISABLE]);
`endif
`ifdef JFH_SCENE_DEEP
      r_fill : assert (!scene_seen_q[SCENE_FILL]);
      r_loss_gap : assert (!scene_seen_q[SCENE_LOSS_GAP]);
      r_session : assert (!scene_seen_q[SCENE_SESSION]);
`endif
    end
  end

endmodule
