module jfh_csr_line
  import jfh_pkg::*;
  import jfh_reg_pkg::*;
  import jfh_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         [LINE_SHIFT-1:0] csr_line_offset,
    input  logic         [    DATA_W-1:0] csr_line_wdata,
    input  logic         [    STRB_W-1:0] csr_line_wstrb,
    input  logic                          csr_line_write,
    output jfh_csr_rsp_t                  line_csr_rsp,

    output logic line_csr_enable,

    input jfh_rx_evt_t  rx_csr_evt,
    input jfh_arb_evt_t arb_csr_evt
);

  localparam int NCOUNTERS = 6;
  localparam int FRAMES = 0;
  localparam int DUPLICATES = 1;
  localparam int TRIMMED = 2;
  localparam int FCS_ABORTS = 3;
  localparam int MALFORMED = 4;
  localparam int OVERFLOWS = 5;

  localparam logic [LINE_SHIFT-1:0] CTRL_OFFSET = LINE_SHIFT'(LINE_CTRL);
  localparam logic [LINE_SHIFT-1:0] COUNTER_OFFSET[NCOUNTERS] = '{
      LINE_SHIFT'(LINE_FRAMES),
      LINE_SHIFT'(LINE_DUPLICATES),
      LINE_SHIFT'(LINE_TRIMMED),
      LINE_SHIFT'(LINE_FCS_ABORTS),
      LINE_SHIFT'(LINE_MALFORMED),
      LINE_SHIFT'(LINE_OVERFLOWS)
  };

  logic enable_q;
  logic [DATA_W-1:0] ctrl_word;
  logic [DATA_W-1:0] ctrl_merged;
  logic ctrl_write;
  logic [COUNTER_W-1:0] count[NCOUNTERS];

  // line control
  assign ctrl_word   = DATA_W'(enable_q) << LINE_ENABLE_BIT;
  assign ctrl_merged = merge_bytes(ctrl_word, csr_line_wdata, csr_line_wstrb);
  assign ctrl_write  = csr_line_write && (csr_line_offset == CTRL_OFFSET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= LINE_CTRL_RESET[LINE_ENABLE_BIT];
    end else if (ctrl_write) begin
      enable_q <= ctrl_merged[LINE_ENABLE_BIT];
    end
  end

  assign line_csr_enable = enable_q;

  // counters
  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_frames (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(rx_csr_evt.frame),
      .count(count[FRAMES])
  );

  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_duplicates (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(arb_csr_evt.duplicate),
      .count(count[DUPLICATES])
  );

  jfh_csr_counter #(
      .INC_W  (COUNT_W),
      .COUNT_W(COUNTER_W)
  ) u_trimmed (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(arb_csr_evt.trimmed),
      .count(count[TRIMMED])
  );

  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_fcs_aborts (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(rx_csr_evt.fcs_abort),
      .count(count[FCS_ABORTS])
  );

  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_malformed (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(rx_csr_evt.malformed),
      .count(count[MALFORMED])
  );

  jfh_csr_counter #(
      .INC_W  (1),
      .COUNT_W(COUNTER_W)
  ) u_overflows (
      .clk(clk),
      .rst_n(rst_n),
      .evt_csr_inc(arb_csr_evt.overflow),
      .count(count[OVERFLOWS])
  );

  // register read
  always_comb begin
    line_csr_rsp = '0;
    if (csr_line_offset == CTRL_OFFSET) begin
      line_csr_rsp = word_rsp(ctrl_word, 1'b0);
    end
    for (int c = 0; c < NCOUNTERS; c++) begin
      if (csr_line_offset == COUNTER_OFFSET[c]) begin
        line_csr_rsp = wide_rsp(VALUE_W'(count[c]), 1'b0);
      end
      if (csr_line_offset == COUNTER_OFFSET[c] + LINE_SHIFT'(DATA_W / 8)) begin
        line_csr_rsp = wide_rsp(VALUE_W'(count[c]), 1'b1);
      end
    end
  end

endmodule
