module jfh_gapbuf_link
  import jfh_pkg::*;
#(
    parameter int NREAD = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic [NLANES-1:0]             write_link_valid,
    input  logic [NLANES-1:0][PAGE_W-1:0] write_link_page,
    input  logic [NLANES-1:0][PAGE_W-1:0] write_link_next,
    output logic [NLANES-1:0]             link_write_grant,

    input  logic [ NREAD-1:0]             drain_link_valid,
    input  logic [ NREAD-1:0][PAGE_W-1:0] drain_link_page,
    output logic [ NREAD-1:0]             link_drain_grant,
    output logic [ NREAD-1:0]             link_drain_data_valid,
    output logic [PAGE_W-1:0]             link_drain_next
);

  localparam int DRAIN_W = (NREAD > 1) ? $clog2(NREAD) : 1;
  localparam int LANE_IDX_W = (NLANES > 1) ? $clog2(NLANES) : 1;

  logic [DRAIN_W-1:0] read_rr_q;
  logic [LANE_IDX_W-1:0] write_rr_q;
  logic [NREAD-1:0] read_grant_q;
  logic ram_write;
  logic [PAGE_W-1:0] ram_write_addr;
  logic [PAGE_W-1:0] ram_write_data;
  logic ram_read;
  logic [PAGE_W-1:0] ram_read_addr;

  // write arbitration
  always_comb begin
    logic done;
    done = 1'b0;
    link_write_grant = '0;
    ram_write_addr = '0;
    ram_write_data = '0;
    for (int k = 0; k < NLANES; k++) begin
      logic [LANE_IDX_W-1:0] l;
      l = LANE_IDX_W'((int'(write_rr_q) + k >= NLANES) ? int'(write_rr_q) + k - NLANES : int'(write_rr_q) + k);
      if (!done && write_link_valid[l]) begin
        link_write_grant[l] = 1'b1;
        ram_write_addr = write_link_page[l];
        ram_write_data = write_link_next[l];
        done = 1'b1;
      end
    end
    ram_write = done;
  end

  // read arbitration
  always_comb begin
    logic done;
    done = 1'b0;
    link_drain_grant = '0;
    ram_read_addr = '0;
    for (int k = 0; k < NREAD; k++) begin
      logic [DRAIN_W-1:0] p;
      p = DRAIN_W'((int'(read_rr_q) + k >= NREAD) ? int'(read_rr_q) + k - NREAD : int'(read_rr_q) + k);
      if (!done && drain_link_valid[p]) begin
        link_drain_grant[p] = 1'b1;
        ram_read_addr = drain_link_page[p];
        done = 1'b1;
      end
    end
    ram_read = done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_rr_q <= '0;
      write_rr_q <= '0;
      read_grant_q <= '0;
    end else begin
      read_grant_q <= link_drain_grant;
      for (int l = 0; l < NLANES; l++) begin
        if (link_write_grant[l]) begin
          write_rr_q <= (l == NLANES - 1) ? '0 : LANE_IDX_W'(l + 1);
        end
      end
      for (int p = 0; p < NREAD; p++) begin
        if (link_drain_grant[p]) begin
          read_rr_q <= (p == NREAD - 1) ? '0 : DRAIN_W'(p + 1);
        end
      end
    end
  end

  jfh_ram_1r1w #(
      .DEPTH(NPAGES),
      .WIDTH(PAGE_W)
  ) u_ram (
      .clk(clk),
      .write(ram_write),
      .write_addr(ram_write_addr),
      .write_data(ram_write_data),
      .write_mask({PAGE_W{1'b1}}),
      .read(ram_read),
      .read_addr(ram_read_addr),
      .read_data(link_drain_next)
  );

  assign link_drain_data_valid = read_grant_q;

endmodule
