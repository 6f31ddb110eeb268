// disable iff samples the reset that the design flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module jfh_gapbuf_stream_chk
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic stream_take,
    input logic stream_pop,
    input logic stream_finish,
    input logic cur_valid_q,

    input logic [1:0]               read_valid,
    input logic [1:0]               read_grant,
    input logic [1:0][DR_TAG_W-1:0] read_tag,

    input logic [1:0]               listq_head_valid,
    input logic [1:0][DR_TAG_W-1:0] listq_head_tag,
    input logic [1:0]               listq_pop,
    input logic [1:0]               consume
);

  localparam int SHADOW = 16;
  localparam int SHADOW_PTR_W = $clog2(SHADOW);

  // The two-bit tag of a row names its stream only among the last four. The checker numbers
  // streams in full: every take opens the next stream, the merger serves them in that order, and
  // a row read between grant and pop carries the number of the stream that read it.
  int takes_q;
  int pops_q;
  int finishes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes_q <= 0;
      pops_q <= 0;
      finishes_q <= 0;
    end else begin
      takes_q <= takes_q + 32'(stream_take);
      pops_q <= pops_q + 32'(stream_pop);
      finishes_q <= finishes_q + 32'(stream_finish);
    end
  end

  // a row in flight whose tag is the id of the next stream to be taken, which tests look for
  logic [1:0] list_tag_round;
  logic tag_round;

  assign tag_round = (list_tag_round != '0);

  for (genvar l = 0; l < 2; l++) begin : g_list
    int shadow_stream_q[SHADOW];
    logic [DR_TAG_W-1:0] shadow_tag_q[SHADOW];
    logic [SHADOW_PTR_W-1:0] write_ptr_q;
    logic [SHADOW_PTR_W-1:0] read_ptr_q;
    int count_q;
    logic granted;
    dr_id_t grant_id;
    int grant_stream;
    int head_stream;
    logic head_done;

    assign granted = read_valid[l] && read_grant[l];
    assign grant_id = read_tag[l][DR_TAG_W-1-:STREAM_ID_W];
    // in the cycle of a take the first rows already belong to the new stream
    assign grant_stream = (stream_take && (grant_id == dr_id_t'(takes_q + 1))) ? takes_q + 1 :
        takes_q;
    assign head_stream = shadow_stream_q[read_ptr_q];
    assign head_done = (head_stream <= finishes_q);
    assign list_tag_round[l] = (count_q > 0) && (shadow_stream_q[read_ptr_q] <= takes_q - 3);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        count_q <= 0;
      end else begin
        if (granted) begin
          write_ptr_q <= write_ptr_q + 1'b1;
        end
        if (listq_pop[l]) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
        count_q <= count_q + 32'(granted) - 32'(listq_pop[l]);
      end
    end

    always_ff @(posedge clk) begin
      if (granted) begin
        shadow_stream_q[write_ptr_q] <= grant_stream;
        shadow_tag_q[write_ptr_q] <= read_tag[l];
      end
    end

    a_row_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        granted |-> (grant_id == dr_id_t'(grant_stream)));

    a_row_limit :
    assert property (@(posedge clk) disable iff (!rst_n) count_q <= DR_LIST_ROWS);

    a_row_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        listq_head_valid[l] |-> (count_q > 0) && (shadow_tag_q[read_ptr_q] == listq_head_tag[l]));

    // the merger takes only rows read for its own stream
    a_row_alias :
    assert property (@(posedge clk) disable iff (!rst_n)
        consume[l] |-> cur_valid_q && (head_stream == pops_q) && !head_done);

    // a row of a finished stream leaves the queue head in the cycle it gets there
    a_row_dead :
    assert property (@(posedge clk) disable iff (!rst_n)
        listq_head_valid[l] && head_done |-> listq_pop[l]);

    // no row of a stream still open is dropped
    a_row_live :
    assert property (@(posedge clk) disable iff (!rst_n) listq_pop[l] && !consume[l] |-> head_done);
  end

endmodule

bind jfh_gapbuf_drain jfh_gapbuf_stream_chk u_jfh_gapbuf_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stream_take(u_issue.stream_push),
    .stream_pop(stream_pop),
    .stream_finish(do_finish),
    .cur_valid_q(cur_valid_q),
    .read_valid(drain_store_read_valid),
    .read_grant(store_drain_read_grant),
    .read_tag(drain_store_read_tag),
    .listq_head_valid(listq_head_valid),
    .listq_head_tag({g_listq[1].head_q.tag, g_listq[0].head_q.tag}),
    .listq_pop(listq_pop),
    .consume(consume)
);
