// disable iff samples the reset that the design flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module jfh_gapbuf_stream_chk
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   cur_valid_q,
    input dr_id_t cur_id,
    input dr_id_t issue_id_q,

    input logic [1:0]               listq_head_valid,
    input logic [1:0][DR_TAG_W-1:0] listq_head_tag
);

  // A row at a queue head belongs to the merger's stream, to the stream the issuer has opened
  // after it, or to an abandoned stream, which the drain drops. A dead row whose tag has come
  // round to the stream after the merger's, while the issuer has opened none, would be taken
  // as live.
  dr_id_t base;

  assign base = cur_valid_q ? cur_id : issue_id_q;

  for (genvar l = 0; l < 2; l++) begin : g_list
    dr_id_t age;

    assign age = listq_head_tag[l][DR_TAG_W-1-:STREAM_ID_W] - base;

    a_row_alias :
    assert property (@(posedge clk) disable iff (!rst_n)
        listq_head_valid[l] && (age == 2'd1) |-> cur_valid_q && (issue_id_q == cur_id + 1'b1));
  end

endmodule

bind jfh_gapbuf_drain jfh_gapbuf_stream_chk u_jfh_gapbuf_stream_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cur_valid_q(cur_valid_q),
    .cur_id(cur_q.id),
    .issue_id_q(u_issue.issue_id_q),
    .listq_head_valid(listq_head_valid),
    .listq_head_tag({g_listq[1].head_q.tag, g_listq[0].head_q.tag})
);
