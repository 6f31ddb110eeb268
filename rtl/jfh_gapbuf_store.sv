module jfh_gapbuf_store
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
#(
    parameter int NREAD = 2,
    parameter int TAG_W = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic [NREAD-1:0]                 drain_store_read_valid,
    input  logic [NREAD-1:0][ROW_ADDR_W-1:0] drain_store_read_row,
    input  logic [NREAD-1:0][     TAG_W-1:0] drain_store_read_tag,
    output logic [NREAD-1:0]                 store_drain_read_grant,
    output logic [NREAD-1:0]                 store_drain_data_valid,
    output logic [NREAD-1:0][     TAG_W-1:0] store_drain_data_tag,
    output logic [NREAD-1:0][     ROW_W-1:0] store_drain_data,

    input  logic [NLANES-1:0]                 write_store_valid,
    input  logic [NLANES-1:0][ROW_ADDR_W-1:0] write_store_row,
    input  logic [NLANES-1:0][     ROW_W-1:0] write_store_data,
    output logic [NLANES-1:0]                 store_write_grant
);

  localparam int DRAIN_W = (NREAD > 1) ? $clog2(NREAD) : 1;
  localparam int LANE_IDX_W = (NLANES > 1) ? $clog2(NLANES) : 1;
  localparam int STARVE_W = $clog2(NREAD + 2);

  logic [NBANKS-1:0][NREAD-1:0] bank_read_req;
  logic [NBANKS-1:0][NLANES-1:0] bank_write_req;
  logic [NBANKS-1:0][NREAD-1:0] bank_read_grant;
  logic [NBANKS-1:0][NLANES-1:0] bank_write_grant;
  logic [NBANKS-1:0][DRAIN_W-1:0] read_rr_q;
  logic [NBANKS-1:0][LANE_IDX_W-1:0] write_rr_q;
  logic [NBANKS-1:0][STARVE_W-1:0] starve_q;

  logic [NBANKS-1:0] bank_req_s1_q;
  logic [NBANKS-1:0] bank_write_s1_q;
  logic [NBANKS-1:0][BANK_ADDR_W-1:0] bank_addr_s1_q;
  logic [NBANKS-1:0][ROW_W-1:0] bank_wdata_s1_q;
  logic [NBANKS-1:0][DRAIN_W-1:0] bank_drain_s1_q;
  logic [NBANKS-1:0][TAG_W-1:0] bank_tag_s1_q;
  logic [NBANKS-1:0] bank_read_s2_q;
  logic [NBANKS-1:0][DRAIN_W-1:0] bank_drain_s2_q;
  logic [NBANKS-1:0][TAG_W-1:0] bank_tag_s2_q;
  logic [NBANKS-1:0][ROW_W-1:0] bank_rdata_s2;

  logic [NBANKS-1:0] bank_req_s0;
  logic [NBANKS-1:0] bank_write_s0;
  logic [NBANKS-1:0][BANK_ADDR_W-1:0] bank_addr_s0;
  logic [NBANKS-1:0][ROW_W-1:0] bank_wdata_s0;
  logic [NBANKS-1:0][DRAIN_W-1:0] bank_drain_s0;
  logic [NBANKS-1:0][TAG_W-1:0] bank_tag_s0;

  logic [NREAD-1:0] data_valid_s2;
  logic [NREAD-1:0][TAG_W-1:0] data_tag_s2;
  logic [NREAD-1:0][ROW_W-1:0] data_s2;

  // request decode by bank
  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      for (int p = 0; p < NREAD; p++) begin
        bank_read_req[b][p] = drain_store_read_valid[p] &&
            (drain_store_read_row[p][BANK_W-1:0] == BANK_W'(b));
      end
      for (int l = 0; l < NLANES; l++) begin
        bank_write_req[b][l] = write_store_valid[l] &&
            (write_store_row[l][BANK_W-1:0] == BANK_W'(b));
      end
    end
  end

  // per-bank arbitration, drains round robin ahead of writes
  // A write that has waited NREAD cycles takes one cycle ahead of the
  // drains, so a bank streamed by every drain cannot starve a write port.
  always_comb begin
    bank_read_grant  = '0;
    bank_write_grant = '0;
    for (int b = 0; b < NBANKS; b++) begin
      logic done;
      logic write_first;
      logic [DRAIN_W-1:0] p;
      logic [LANE_IDX_W-1:0] l;
      done = 1'b0;
      write_first = (starve_q[b] >= STARVE_W'(NREAD)) && (bank_write_req[b] != '0);
      for (int k = 0; k < NREAD; k++) begin
        p = DRAIN_W'((int'(read_rr_q[b]) + k >= NREAD) ? int'(read_rr_q[b]) + k - NREAD : int'(read_rr_q[b]) + k);
        if (!write_first && !done && bank_read_req[b][p]) begin
          bank_read_grant[b][p] = 1'b1;
          done = 1'b1;
        end
      end
      for (int k = 0; k < NLANES; k++) begin
        l = LANE_IDX_W'((int'(write_rr_q[b]) + k >= NLANES) ? int'(write_rr_q[b]) + k - NLANES : int'(write_rr_q[b]) + k);
        if (!done && bank_write_req[b][l]) begin
          bank_write_grant[b][l] = 1'b1;
          done = 1'b1;
        end
      end
    end
  end

  always_comb begin
    store_drain_read_grant = '0;
    store_write_grant = '0;
    for (int b = 0; b < NBANKS; b++) begin
      store_drain_read_grant = store_drain_read_grant | bank_read_grant[b];
      store_write_grant = store_write_grant | bank_write_grant[b];
    end
  end

  // bank request mux
  always_comb begin
    for (int b = 0; b < NBANKS; b++) begin
      bank_req_s0[b]   = (bank_read_grant[b] != '0) || (bank_write_grant[b] != '0);
      bank_write_s0[b] = (bank_write_grant[b] != '0);
      bank_addr_s0[b]  = '0;
      bank_wdata_s0[b] = '0;
      bank_drain_s0[b] = '0;
      bank_tag_s0[b]   = '0;
      for (int p = 0; p < NREAD; p++) begin
        if (bank_read_grant[b][p]) begin
          bank_addr_s0[b]  = drain_store_read_row[p][ROW_ADDR_W-1:BANK_W];
          bank_drain_s0[b] = DRAIN_W'(p);
          bank_tag_s0[b]   = drain_store_read_tag[p];
        end
      end
      for (int l = 0; l < NLANES; l++) begin
        if (bank_write_grant[b][l]) begin
          bank_addr_s0[b]  = write_store_row[l][ROW_ADDR_W-1:BANK_W];
          bank_wdata_s0[b] = write_store_data[l];
        end
      end
    end
  end

  // arbitration state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_rr_q  <= '0;
      write_rr_q <= '0;
      starve_q   <= '0;
    end else begin
      for (int b = 0; b < NBANKS; b++) begin
        for (int p = 0; p < NREAD; p++) begin
          if (bank_read_grant[b][p]) begin
            read_rr_q[b] <= (p == NREAD - 1) ? '0 : DRAIN_W'(p + 1);
          end
        end
        for (int l = 0; l < NLANES; l++) begin
          if (bank_write_grant[b][l]) begin
            write_rr_q[b] <= (l == NLANES - 1) ? '0 : LANE_IDX_W'(l + 1);
          end
        end
        if ((bank_write_req[b] == '0) || (bank_write_grant[b] != '0)) begin
          starve_q[b] <= '0;
        end else if (starve_q[b] != STARVE_W'(NREAD)) begin
          starve_q[b] <= starve_q[b] + 1'b1;
        end
      end
    end
  end

  // bank access stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_req_s1_q  <= '0;
      bank_read_s2_q <= '0;
    end else begin
      bank_req_s1_q  <= bank_req_s0;
      bank_read_s2_q <= bank_req_s1_q & ~bank_write_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    bank_write_s1_q <= bank_write_s0;
    bank_addr_s1_q  <= bank_addr_s0;
    bank_wdata_s1_q <= bank_wdata_s0;
    bank_drain_s1_q <= bank_drain_s0;
    bank_tag_s1_q   <= bank_tag_s0;
    bank_drain_s2_q <= bank_drain_s1_q;
    bank_tag_s2_q   <= bank_tag_s1_q;
  end

  for (genvar b = 0; b < NBANKS; b++) begin : g_bank
    jfh_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk  (clk),
        .req  (bank_req_s1_q[b]),
        .write(bank_write_s1_q[b]),
        .addr (bank_addr_s1_q[b]),
        .wdata(bank_wdata_s1_q[b]),
        .rdata(bank_rdata_s2[b])
    );
  end

  // read return to the drains
  always_comb begin
    data_valid_s2 = '0;
    data_tag_s2 = '0;
    data_s2 = '0;
    for (int b = 0; b < NBANKS; b++) begin
      for (int p = 0; p < NREAD; p++) begin
        if (bank_read_s2_q[b] && (bank_drain_s2_q[b] == DRAIN_W'(p))) begin
          data_valid_s2[p] = 1'b1;
          data_tag_s2[p] = data_tag_s2[p] | bank_tag_s2_q[b];
          data_s2[p] = data_s2[p] | bank_rdata_s2[b];
        end
      end
    end
  end

  // the drain registers the read data at the head of its row queue
  assign store_drain_data_valid = data_valid_s2;
  assign store_drain_data_tag = data_tag_s2;
  assign store_drain_data = data_s2;

endmodule
