module jfh_csr_feed
  import jfh_pkg::*;
  import jfh_reg_pkg::*;
  import jfh_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         [FEED_SHIFT-1:0] csr_feed_offset,
    input  logic         [    DATA_W-1:0] csr_feed_wdata,
    input  logic         [    STRB_W-1:0] csr_feed_wstrb,
    input  logic                          csr_feed_write,
    input  logic                          csr_feed_floor_fits,
    input  logic                          csr_feed_hold_load,
    input  logic         [ HOLD_NS_W-2:0] csr_feed_hold_cycles,
    output jfh_csr_rsp_t                  feed_csr_rsp,

    output jfh_feed_cfg_t feed_csr_cfg,
    output logic          feed_csr_clear,
    output logic          feed_csr_held,

    // the view carries recovery state that no register shows
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_feed_view_t arb_feed_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           gb_csr_feed_busy,
    input logic           out_csr_feed_busy,
    input jfh_rec_evt_t   rec_csr_evt
);

  localparam int NCOUNTERS = 4;
  localparam int GAPS = 0;
  localparam int REQUESTS = 1;
  localparam int RECOVERED = 2;
  localparam int LOST = 3;
  localparam int WORD_BYTES = DATA_W / 8;
  localparam int SETTLE_W = $clog2(DISABLE_SETTLE + 1);

  localparam logic [FEED_SHIFT-1:0] GROUP_OFFSET = FEED_SHIFT'(FEED_GROUP);
  localparam logic [FEED_SHIFT-1:0] PORT_OFFSET = FEED_SHIFT'(FEED_PORT);
  localparam logic [FEED_SHIFT-1:0] CTRL_OFFSET = FEED_SHIFT'(FEED_CTRL);
  localparam logic [FEED_SHIFT-1:0] STATUS_OFFSET = FEED_SHIFT'(FEED_STATUS);
  localparam logic [FEED_SHIFT-1:0] SESSION_OFFSET = FEED_SHIFT'(FEED_SESSION);
  localparam logic [FEED_SHIFT-1:0] EXPECTED_OFFSET = FEED_SHIFT'(FEED_EXPECTED);
  localparam logic [FEED_SHIFT-1:0] COUNTER_OFFSET[NCOUNTERS] = '{
      FEED_SHIFT'(FEED_GAPS),
      FEED_SHIFT'(FEED_REQUESTS),
      FEED_SHIFT'(FEED_RECOVERED),
      FEED_SHIFT'(FEED_LOST)
  };
  localparam logic [DATA_W-1:0] ENABLE_MASK = DATA_W'(1) << CTRL_ENABLE_BIT;

  jfh_feed_cfg_t cfg_q;
  logic clear_q;
  logic [SETTLE_W-1:0] settle_q;
  logic busy;
  logic held;

  logic [DATA_W-1:0] group_word;
  logic [DATA_W-1:0] port_word;
  logic [DATA_W-1:0] ctrl_word;
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] group_merged;
  logic [PORT_W-1:0] port_merged;
  logic [DATA_W-1:0] ctrl_merged;
  logic [CTRL_PAIR_W-1:0] pair_merged;
  logic pair_valid;
  logic disable_only;
  logic ctrl_refuse;

  logic group_write;
  logic port_write;
  logic ctrl_write;
  logic enable_write;
  logic disable_write;
  logic [COUNTER_W-1:0] count[NCOUNTERS];

  // busy and held
  assign busy = arb_feed_view.busy || gb_csr_feed_busy || out_csr_feed_busy || (settle_q != '0);
  assign held = cfg_q.enable || busy;
  assign feed_csr_held = held;

  // register words
  always_comb begin
    group_word = cfg_q.group;
    port_word = DATA_W'(cfg_q.port);

    ctrl_word = '0;
    ctrl_word[CTRL_ENABLE_BIT] = cfg_q.enable;
    ctrl_word[CTRL_PAIR_LSB+:CTRL_PAIR_W] = CTRL_PAIR_W'(cfg_q.pair);
    ctrl_word[CTRL_RETRIES_LSB+:CTRL_RETRIES_W] = cfg_q.retries;
    ctrl_word[CTRL_QUOTA_LSB+:CTRL_QUOTA_W] = cfg_q.quota_kib;
    ctrl_word[CTRL_HOLD_LSB+:CTRL_HOLD_W] = cfg_q.hold_ns;

    status_word = '0;
    status_word[STATUS_ENABLED_BIT] = cfg_q.enable;
    status_word[STATUS_BUSY_BIT] = busy;
    status_word[STATUS_GAP_BIT] = arb_feed_view.hole_valid;
    status_word[STATUS_HEAD_LOCK_BIT] = arb_feed_view.head_locked;
    status_word[STATUS_TAIL_LOCK_BIT] = arb_feed_view.tail_locked;
    status_word[STATUS_EPOCH_BIT] = arb_feed_view.epoch;
    status_word[STATUS_STARTED_BIT] = arb_feed_view.started;
  end

  // write data and refusal
  assign group_merged = merge_bytes(group_word, csr_feed_wdata, csr_feed_wstrb);
  assign port_merged  = PORT_W'(merge_bytes(port_word, csr_feed_wdata, csr_feed_wstrb));
  assign ctrl_merged  = merge_bytes(ctrl_word, csr_feed_wdata, csr_feed_wstrb);
  assign pair_merged  = ctrl_merged[CTRL_PAIR_LSB+:CTRL_PAIR_W];
  if (NPAIRS < (1 << CTRL_PAIR_W)) begin : g_pair_check
    assign pair_valid = (pair_merged < CTRL_PAIR_W'(NPAIRS));
  end else begin : g_pair_full
    assign pair_valid = 1'b1;
  end
  assign disable_only = !ctrl_merged[CTRL_ENABLE_BIT] &&
      ((ctrl_merged & ~ENABLE_MASK) == (ctrl_word & ~ENABLE_MASK));

  always_comb begin
    ctrl_refuse = 1'b0;
    if (!pair_valid) begin
      ctrl_refuse = 1'b1;
    end else if (held) begin
      ctrl_refuse = !disable_only;
    end else if (ctrl_merged[CTRL_ENABLE_BIT]) begin
      ctrl_refuse = !csr_feed_floor_fits;
    end
  end

  // configuration
  assign group_write = csr_feed_write && (csr_feed_offset == GROUP_OFFSET);
  assign port_write = csr_feed_write && (csr_feed_offset == PORT_OFFSET);
  assign ctrl_write = csr_feed_write && (csr_feed_offset == CTRL_OFFSET);
  assign enable_write = ctrl_write && ctrl_merged[CTRL_ENABLE_BIT] && !cfg_q.enable;
  assign disable_write = ctrl_write && !ctrl_merged[CTRL_ENABLE_BIT] && cfg_q.enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.group <= '0;
    end else if (group_write) begin
      cfg_q.group <= group_merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.port <= '0;
    end else if (port_write) begin
      cfg_q.port <= port_merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.enable <= 1'b0;
      cfg_q.pair <= '0;
      cfg_q.retries <= '0;
      cfg_q.quota_kib <= '0;
      cfg_q.hold_ns <= '0;
    end else if (ctrl_write) begin
      cfg_q.enable <= ctrl_merged[CTRL_ENABLE_BIT];
      cfg_q.pair <= pair_t'(pair_merged);
      cfg_q.retries <= ctrl_merged[CTRL_RETRIES_LSB+:CTRL_RETRIES_W];
      cfg_q.quota_kib <= ctrl_merged[CTRL_QUOTA_LSB+:CTRL_QUOTA_W];
      cfg_q.hold_ns <= ctrl_merged[CTRL_HOLD_LSB+:CTRL_HOLD_W];
    end
  end

  // hold time in cycles, converted by the register block after each control write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q.hold_cycles <= '0;
    end else if (csr_feed_hold_load) begin
      cfg_q.hold_cycles <= csr_feed_hold_cycles;
    end
  end

  assign feed_csr_cfg = cfg_q;

  // clear pulse and disable settle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= enable_write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (disable_write) begin
      settle_q <= SETTLE_W'(DISABLE_SETTLE);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign feed_csr_clear = clear_q;

  // counters
  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_gaps (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(rec_csr_evt.gap),
      .count(count[GAPS])
  );

  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_requests (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(rec_csr_evt.request),
      .count(count[REQUESTS])
  );

  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_recovered (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(rec_csr_evt.recovered),
      .count(count[RECOVERED])
  );

  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_lost (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(rec_csr_evt.lost),
      .count(count[LOST])
  );

  // register read
  always_comb begin
    feed_csr_rsp = '0;
    case (csr_feed_offset)
      GROUP_OFFSET: feed_csr_rsp = word_rsp(group_word, held);
      PORT_OFFSET: feed_csr_rsp = word_rsp(port_word, held);
      CTRL_OFFSET: feed_csr_rsp = word_rsp(ctrl_word, ctrl_refuse);
      STATUS_OFFSET: feed_csr_rsp = word_rsp(status_word, 1'b1);
      SESSION_OFFSET: feed_csr_rsp = wide_rsp(VALUE_W'(arb_feed_view.session), 1'b0);
      SESSION_OFFSET + FEED_SHIFT'(WORD_BYTES):
      feed_csr_rsp = wide_rsp(VALUE_W'(arb_feed_view.session), 1'b1);
      EXPECTED_OFFSET: feed_csr_rsp = wide_rsp(VALUE_W'(arb_feed_view.expected), 1'b0);
      EXPECTED_OFFSET + FEED_SHIFT'(WORD_BYTES):
      feed_csr_rsp = wide_rsp(VALUE_W'(arb_feed_view.expected), 1'b1);
      default: begin
        for (int c = 0; c < NCOUNTERS; c++) begin
          if (csr_feed_offset == COUNTER_OFFSET[c]) begin
            feed_csr_rsp = wide_rsp(VALUE_W'(count[c]), 1'b0);
          end
          if (csr_feed_offset == COUNTER_OFFSET[c] + FEED_SHIFT'(WORD_BYTES)) begin
            feed_csr_rsp = wide_rsp(VALUE_W'(count[c]), 1'b1);
          end
        end
      end
    endcase
  end

endmodule
