module jfh_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic [ WIDTH-1:0] write_mask,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // macro geometry
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = 7;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;

  if (USE_MACRO) begin : g_macro
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_WIDTH-1:0] data_pad;
    logic [COLS*MACRO_WIDTH-1:0] mask_pad;
    logic [COLS*MACRO_WIDTH-1:0] rdata_tile[ROWS];
    logic [SEL_W-1:0] write_sel;
    logic [SEL_W-1:0] read_sel;
    logic [SEL_W-1:0] read_sel_q;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;

    assign data_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, write_data};
    assign mask_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, write_mask};
    assign macro_write_addr = MACRO_ADDR_W'(write_addr);
    assign macro_read_addr = MACRO_ADDR_W'(read_addr);
    if (ROWS > 1) begin : g_sel
      assign write_sel = SEL_W'(write_addr >> MACRO_ADDR_W);
      assign read_sel  = SEL_W'(read_addr >> MACRO_ADDR_W);
    end else begin : g_nosel
      assign write_sel = '0;
      assign read_sel  = '0;
    end

    // read select follows the macro's one-cycle latency
    always_ff @(posedge clk) begin
      if (read) begin
        read_sel_q <= read_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .wclk(clk),
            .wen_in(write && (write_sel == SEL_W'(row))),
            .waddr_in(macro_write_addr),
            .wdata_in(data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in(mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk(clk),
            .ren_in(read && (read_sel == SEL_W'(row))),
            .raddr_in(macro_read_addr),
            .rdata_out(rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign read_data = rdata_tile[read_sel_q][WIDTH-1:0];
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (write) begin
        mem_q[write_addr] <= (mem_q[write_addr] & ~write_mask) | (write_data & write_mask);
      end
      if (read) begin
        read_data_q <= mem_q[read_addr];
      end
    end

    assign read_data = read_data_q;
  end

endmodule
