module jfh_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // macro geometry
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 256;
  localparam int MACRO_ADDR_W = 8;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;

  if (USE_MACRO) begin : g_macro
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*MACRO_WIDTH-1:0] wdata_pad;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [COLS*MACRO_WIDTH-1:0] rdata_tile[ROWS];
    logic [SEL_W-1:0] tile_sel;
    logic [SEL_W-1:0] tile_sel_q;

    assign wdata_pad  = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
    assign macro_addr = MACRO_ADDR_W'(addr);
    if (ROWS > 1) begin : g_sel
      assign tile_sel = SEL_W'(addr >> MACRO_ADDR_W);
    end else begin : g_nosel
      assign tile_sel = '0;
    end

    // read select follows the macro's one-cycle latency
    always_ff @(posedge clk) begin
      if (req && !write) begin
        tile_sel_q <= tile_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(req && (tile_sel == SEL_W'(row))),
            .we_in(write),
            .addr_in(macro_addr),
            .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(rdata_tile[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata = rdata_tile[tile_sel_q][WIDTH-1:0];
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (req && write) begin
        mem_q[addr] <= wdata;
      end
      if (req && !write) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
