module jfh_recover_cov (
    input logic clk,
    input logic rst_n,
    input logic request_pick_valid,
    input logic send_busy,
    input logic token_available,
    input logic tx_rec_ready
);

  logic rate_limited;

  assign rate_limited = request_pick_valid && !send_busy && tx_rec_ready && !token_available;

  covergroup cg_rate;
    cp_rate_limited: coverpoint rate_limited {bins held_by_rate = {1'b1};}
  endgroup

  cg_rate rate_cov = new;

  always @(posedge clk) begin
    if (rst_n) begin
      rate_cov.sample();
    end
  end

endmodule

bind jfh_recover jfh_recover_cov u_recover_cov (
    .clk(clk),
    .rst_n(rst_n),
    .request_pick_valid(request_pick_valid),
    .send_busy(send_busy),
    .token_available(token_available),
    .tx_rec_ready(tx_rec_ready)
);
