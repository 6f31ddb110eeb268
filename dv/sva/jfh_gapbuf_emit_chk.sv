// disable iff samples the reset that the design flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module jfh_gapbuf_emit_chk
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input token_t [DR_TOKENS-1:0] token_entry_q,
    input logic [DR_TOKENS-1:0] token_entry_valid_q,
    input logic [DR_TOKEN_PTR_W-1:0] token_head_q,
    input token_t head_token_q
);

  // head copy
  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_entry_valid_q[token_head_q] |-> head_token_q == token_entry_q[token_head_q]);

endmodule

bind jfh_gapbuf_emit jfh_gapbuf_emit_chk u_jfh_gapbuf_emit_chk (.*);
