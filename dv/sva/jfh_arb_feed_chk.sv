module jfh_arb_feed_chk
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          csr_feed_clear,
    input jfh_arb_feed_t                 cur_q,
    input logic                          pass_valid,
    input jfh_pass_t                     pass,
    input logic                          pass_current,
    input logic                          pass_beyond,
    input logic          [BACKLOG_W-1:0] unkept_q,
    input logic          [BACKLOG_W-1:0] unkept_next,
    input logic          [BACKLOG_W-1:0] old_unkept_q,
    input logic          [BACKLOG_W-1:0] old_unkept_next,
    input logic                          epoch_set
);

  // a hole that the drain passes beyond the kept ones was counted past the FIFO
  pass_has_unkept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && pass_current && pass_beyond && !csr_feed_clear |-> unkept_q != '0);

  // every GAP of the old epoch that no loss range gave is one of its holes past the FIFO
  old_gap_has_unkept :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && !pass_current && (pass.kind == PASS_GAP) && !pass.loss && !csr_feed_clear |->
      old_unkept_q != '0);

  // the old epoch has drained before a newer session changes it again
  epoch_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_set |-> old_unkept_q == '0);

  // the counts never wrap
  unkept_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) (unkept_q == '1) |-> (unkept_next != '0));

  // the old epoch's holes are taken over only at a session change
  old_unkept_at_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      (old_unkept_next > old_unkept_q) |-> epoch_set);

  // the view's flag follows the count
  flag_follows_count :
  assert property (@(posedge clk) disable iff (!rst_n) cur_q.unkept == (unkept_q != '0));

endmodule

bind jfh_arb_feed jfh_arb_feed_chk u_feed_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_feed_clear(csr_feed_clear),
    .cur_q(cur_q),
    .pass_valid(pass_valid),
    .pass(pass),
    .pass_current(pass_current),
    .pass_beyond(pass_beyond),
    .unkept_q(unkept_q),
    .unkept_next(unkept_next),
    .old_unkept_q(old_unkept_q),
    .old_unkept_next(old_unkept_next),
    .epoch_set(epoch_set)
);
