module jfh_csr_counter #(
    parameter int INC_W   = 1,
    parameter int COUNT_W = 48
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  INC_W-1:0] evt_csr_inc,
    output logic [COUNT_W-1:0] count
);

  logic [INC_W-1:0] inc_s0_q;
  logic [COUNT_W-1:0] count_q;
  logic inc_s0_valid;

  // event register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_s0_q <= '0;
    end else begin
      inc_s0_q <= evt_csr_inc;
    end
  end

  assign inc_s0_valid = (inc_s0_q != '0);

  // wrapping count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (inc_s0_valid) begin
      count_q <= count_q + COUNT_W'(inc_s0_q);
    end
  end

  assign count = count_q;

endmodule
