module jfh_arb_linebuf_chk
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            accept,
    input logic                            store_pending_q,
    input logic           [      HDRQ_W:0] tail_q,
    input logic           [      HDRQ_W:0] decide_q,
    input logic           [      HDRQ_W:0] head_q,
    input logic           [      HDRQ_W:0] write_ptr_q,
    input logic                            write_wide_valid_q,
    input logic                            write_fetch_busy_q,
    input logic                            cand_fetch_q,
    input logic                            fetch_busy_q,
    input logic                            fetch_for_write_q,
    input logic                            decide_done,
    input logic                            retire,
    input logic                            head_valid,
    input jfh_arb_kind_e                   head_kind,
    input logic                            head_sent,
    input logic                            buf_wr_hdr_taken,
    input logic                            buf_wr_hdr_valid,
    input logic           [    HDRQ_W-1:0] buf_wr_hdr_entry,
    input logic           [    HDRQ_W-1:0] buf_entry,
    input logic                            buf_done,
    input logic           [HDRQ_DEPTH-1:0] sent_q,
    input logic                            cand_valid,
    input jfh_frame_hdr_t                  cand_hdr,
    input logic                            cand_ended,
    input logic                            cand_good,
    input logic                            queued_ended,
    input jfh_status_t                     queued_status,
    input jfh_wr_hdr_t                     buf_wr_hdr,
    input jfh_frame_hdr_t                  rx_arb_hdr
);

  // every accepted header, to compare what the header RAM gives back
  jfh_frame_hdr_t shadow_q[HDRQ_DEPTH];
  always_ff @(posedge clk) begin
    if (accept) begin
      shadow_q[tail_q[HDRQ_W-1:0]] <= rx_arb_hdr;
    end
  end

  // queue pointers in order
  a_pointers_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((decide_q - head_q) <= (tail_q - head_q)) &&
      ((tail_q - head_q) <= (HDRQ_W + 1)'(HDRQ_DEPTH)));

  a_write_pointer_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((write_ptr_q - head_q) <= (decide_q - head_q)));

  // header RAM write port
  a_header_rows_written_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !store_pending_q);

  // fetch clients
  a_candidate_fetch_only_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) cand_fetch_q |-> (decide_q != tail_q));

  a_candidate_stable_while_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch_busy_q && !fetch_for_write_q) |-> !decide_done);

  a_write_fetch_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) write_wide_valid_q |-> !write_fetch_busy_q);

  a_candidate_header_from_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cand_valid && (decide_q != tail_q)) |->
      (cand_hdr == shadow_q[decide_q[HDRQ_W-1:0]]));

  // the registered end state equals the candidate's queue entry
  a_candidate_end_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decide_q != tail_q) |-> (cand_ended == queued_ended) &&
      (cand_good == (!queued_status.fcs_error && !queued_status.framing_error)));

  a_write_header_from_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr_hdr_valid |-> (buf_wr_hdr.seq == shadow_q[buf_wr_hdr_entry].seq) &&
      (buf_wr_hdr.timestamp == shadow_q[buf_wr_hdr_entry].timestamp) &&
      (buf_wr_hdr.feed == shadow_q[buf_wr_hdr_entry].feed));

  a_buffered_head_not_retired_unsent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retire && head_valid && (head_kind == KIND_BUF)) |-> (write_ptr_q != head_q) && head_sent);

  a_taken_only_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_hdr_taken |-> buf_wr_hdr_valid);

  // a buffered frame ends once, after its header and ahead of its retirement
  logic [HDRQ_W-1:0] buf_offset;
  logic [  HDRQ_W:0] header_span;
  assign buf_offset  = buf_entry - head_q[HDRQ_W-1:0];
  assign header_span = write_ptr_q - head_q;

  a_buffer_done_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_done |-> ((HDRQ_W + 1)'(buf_offset) < header_span));

  a_buffer_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) buf_done |-> !sent_q[buf_entry]);

endmodule

bind jfh_arb_linebuf jfh_arb_linebuf_chk u_linebuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .accept(accept),
    .store_pending_q(store_pending_q),
    .tail_q(tail_q),
    .decide_q(decide_q),
    .head_q(head_q),
    .write_ptr_q(write_ptr_q),
    .write_wide_valid_q(write_wide_valid_q),
    .write_fetch_busy_q(write_fetch_busy_q),
    .cand_fetch_q(cand_fetch_q),
    .fetch_busy_q(fetch_busy_q),
    .fetch_for_write_q(fetch_for_write_q),
    .decide_done(decide_done),
    .retire(retire),
    .head_valid(head_valid),
    .head_kind(head_kind),
    .head_sent(head_sent),
    .buf_wr_hdr_taken(buf_wr_hdr_taken),
    .buf_wr_hdr_valid(buf_wr_hdr_valid),
    .buf_wr_hdr_entry(buf_wr_hdr_entry),
    .buf_entry(buf_entry),
    .buf_done(buf_done),
    .sent_q(sent_q),
    .cand_valid(cand_valid),
    .cand_hdr(cand_hdr),
    .cand_ended(cand_ended),
    .cand_good(cand_good),
    .queued_ended(ended_q[decide_index]),
    .queued_status(status_q[decide_index]),
    .buf_wr_hdr(buf_wr_hdr),
    .rx_arb_hdr(rx_arb_hdr)
);
