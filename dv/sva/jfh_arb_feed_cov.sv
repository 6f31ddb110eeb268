module jfh_arb_feed_cov
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
#(
    parameter int FEED = 0
) (
    input logic clk,
    input logic rst_n,

    input jfh_arb_feed_t cur_q,
    input jfh_arb_feed_t nx,
    input logic          gb_arb_hole_valid,
    input jfh_hole_t     gb_arb_hole
);

  logic full;
  logic overflow_set;
  logic report_seen;
  logic report_opened;

  assign full = cur_q.hole_count == HOLE_COUNT_W'(HOLE_DEPTH);
  assign overflow_set = !cur_q.overflow && nx.overflow;
  assign report_seen = gb_arb_hole_valid && (gb_arb_hole.feed == feed_t'(FEED));
  // the adopted hole raises no opened event, because it was counted when revealed
  assign report_opened = report_seen && (cur_q.hole_count == '0) && (nx.hole_count != '0);

  covergroup cg_hole_fifo;
    cp_full: coverpoint full {bins full = {1'b1};}
    cp_overflow: coverpoint overflow_set {bins overflow = {1'b1};}
    cp_report: coverpoint report_seen {bins overflow_report = {1'b1};}
    cp_report_opened: coverpoint report_opened {bins report_opens_gap = {1'b1};}
  endgroup

  cg_hole_fifo hole_fifo_cov = new;

  // sampled from an always block, so the combinational next state is seen before the edge
  always @(posedge clk) begin
    if (rst_n) begin
      hole_fifo_cov.sample();
    end
  end

endmodule

bind jfh_arb_feed jfh_arb_feed_cov #(
    .FEED(FEED)
) u_feed_cov (
    .clk(clk),
    .rst_n(rst_n),
    .cur_q(cur_q),
    .nx(nx),
    .gb_arb_hole_valid(gb_arb_hole_valid),
    .gb_arb_hole(gb_arb_hole)
);
