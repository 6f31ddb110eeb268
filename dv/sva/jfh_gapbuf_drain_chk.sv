// disable iff samples the reset that the design flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module jfh_gapbuf_drain_chk
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
#(
    parameter int COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]              store_drain_data_valid,
    input logic [1:0]              listq_head_valid,
    input logic [1:0][COUNT_W-1:0] listq_count,
    input logic [1:0]              listq_pop,

    input logic  [NFEEDS-1:0] drain_feed_busy,
    input logic  [       1:0] drain_list_update_valid,
    input feed_t              drain_list_update_feed,

    input logic [1:0] start_move,
    input logic [1:0] consume,
    input logic [1:0] covered,
    input logic [1:0] page_cross,
    input logic       walk_q,
    input logic       walk_list_q,
    input logic       walk_drop,
    input logic       outq_ready
);

  // a covered frame at the buffered list's head meets a row that the fill list's walk drops into
  // a new page while the output rows are full, which tests look for
  logic skip_meets_walk;

  assign skip_meets_walk = covered[1] && walk_q && !walk_list_q && walk_drop && page_cross[0] &&
      !outq_ready;

  for (genvar l = 0; l < 2; l++) begin : g_list
    // row queue
    a_listq_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(listq_head_valid[l]) + 32'(listq_count[l]) <= DR_LIST_ROWS);
    a_listq_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        store_drain_data_valid[l] |->
        32'(listq_head_valid[l]) + 32'(listq_count[l]) < DR_LIST_ROWS || listq_pop[l]);
    a_listq_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        listq_count[l] != '0 |-> listq_head_valid[l]);
    a_listq_pop :
    assert property (@(posedge clk) disable iff (!rst_n) listq_pop[l] |-> listq_head_valid[l]);

    // A head update lands in the list state a cycle after its decision, so the feed must still
    // be held from the pick and the page manager when it does.
    a_update_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_list_update_valid[l] |-> drain_feed_busy[drain_list_update_feed]);

    // the header row of a frame that starts to move leaves its queue in the cycle of the
    // decision, or the rows counted for the frame end one row into the next
    a_header_taken :
    assert property (@(posedge clk) disable iff (!rst_n) start_move[l] |-> consume[l]);
  end

endmodule

bind jfh_gapbuf_drain jfh_gapbuf_drain_chk #(
    .COUNT_W($clog2(DR_LIST_ROWS + 1))
) u_jfh_gapbuf_drain_chk (.*);
