module jfh_csr_counter_chk #(
    parameter int INC_W   = 1,
    parameter int COUNT_W = 48
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  INC_W-1:0] evt_csr_inc,
    input logic [COUNT_W-1:0] count
);

  // properties on reset values start one edge into simulation, because a reset net that
  // starts low has no falling edge and its flops only clear at the first clock edge
  logic armed_q;
  initial armed_q = 1'b0;
  always @(posedge clk) armed_q <= 1'b1;


  logic [1:0] age_q;

  // the age flop resets asynchronously while the properties use the same reset to disable
  /* verilator lint_off SYNCASYNCNET */

  // cycles since reset, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != 2'd3) begin
      age_q <= age_q + 2'd1;
    end
  end

  // every event lands exactly two cycles later
  a_event_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (age_q == 2'd3) |-> (count == $past(
      count
  ) + COUNT_W'($past(
      evt_csr_inc, 2
  ))));

  a_reset_clears :
  assert property (@(posedge clk) armed_q && (age_q == 2'd0) |-> (count == '0));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jfh_csr_counter jfh_csr_counter_chk #(
    .INC_W  (INC_W),
    .COUNT_W(COUNT_W)
) u_counter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .evt_csr_inc(evt_csr_inc),
    .count(count)
);
