package jfh_csr_pkg;

  import jfh_pkg::*;
  import jfh_reg_pkg::*;

  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int COUNTER_W = 48;
  localparam int VALUE_W = 2 * DATA_W;

  // field widths
  localparam int PORT_W = 16;
  localparam int VLAN_TCI_W = 16;
  localparam int REQ_INTERVAL_W = 16;
  localparam int REQ_BURST_W = 8;
  localparam int BUILD_LINES_LSB = 0;
  localparam int BUILD_FEEDS_LSB = 8;
  localparam int BUILD_PAGES_LSB = 16;
  localparam int BUF_FREE_LSB = 0;
  localparam int BUF_POOL_LSB = 16;
  localparam int LINE_ENABLE_BIT = 0;

  // reset values
  localparam logic [DATA_W-1:0] BUILD_VALUE =
      (DATA_W'(NLINES) << BUILD_LINES_LSB) |
      (DATA_W'(NFEEDS) << BUILD_FEEDS_LSB) |
      (DATA_W'(NPAGES) << BUILD_PAGES_LSB);
  localparam logic [DATA_W-1:0] RECOV_TIMEOUT_RESET = 32'd20000;
  localparam logic [DATA_W-1:0] REQ_BURST_RESET = 32'd4;
  localparam int FLOOR_CAP = 16;
  localparam int FLOOR_FIT = NPAGES / (2 * NFEEDS);
  localparam logic [DATA_W-1:0] FLOOR_RESET = (FLOOR_FIT < FLOOR_CAP) ? FLOOR_FIT : FLOOR_CAP;
  localparam logic [DATA_W-1:0] LINE_CTRL_RESET = 32'd1;

  // address decode
  localparam int LINE_SHIFT = $clog2(LINE_STRIDE);
  localparam int FEED_SHIFT = $clog2(FEED_STRIDE);
  localparam logic [ADDR_W:0] LINE_END = (ADDR_W + 1)'(LINE_BASE) + (ADDR_W + 1)'(NRX * LINE_STRIDE);
  localparam logic [ADDR_W:0] FEED_END = (ADDR_W + 1)'(FEED_BASE) + (ADDR_W + 1)'(NFEEDS * FEED_STRIDE);

  // cycles a disabled feed stays busy while jfh_arb and jfh_gapbuf pick up the disable
  localparam int DISABLE_SETTLE = 7;

  // cycles an accepted enable is counted against the pool, because the buffer status
  // reaches its new floor sum through a three-stage adder tree
  localparam int ENABLE_SETTLE = 4;

  // answer of a register slice to the address in the setup phase
  typedef struct packed {
    logic hit;
    logic refuse;
    logic wide;
    logic high;
    logic [VALUE_W-1:0] value;
  } jfh_csr_rsp_t;

  function automatic logic [DATA_W-1:0] merge_bytes(input logic [DATA_W-1:0] old_value,
                                                    input logic [DATA_W-1:0] new_value,
                                                    input logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] merged;
    for (int b = 0; b < STRB_W; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic jfh_csr_rsp_t word_rsp(input logic [DATA_W-1:0] value, input logic refuse);
    jfh_csr_rsp_t rsp;
    rsp.hit = 1'b1;
    rsp.refuse = refuse;
    rsp.wide = 1'b0;
    rsp.high = 1'b0;
    rsp.value = VALUE_W'(value);
    return rsp;
  endfunction

  function automatic jfh_csr_rsp_t wide_rsp(input logic [VALUE_W-1:0] value, input logic high);
    jfh_csr_rsp_t rsp;
    rsp.hit = 1'b1;
    rsp.refuse = 1'b1;
    rsp.wide = !high;
    rsp.high = high;
    rsp.value = value;
    return rsp;
  endfunction

endpackage
