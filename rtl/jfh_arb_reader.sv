module jfh_arb_reader
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
#(
    parameter bit CLOSE_ABORTED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic                           lane_reader_active,
    input  logic        [AREA_WORDS_W-1:0] line_reader_avail,
    input  logic                           line_reader_ended,
    input  logic        [AREA_WORDS_W-1:0] line_reader_words,
    input  jfh_status_t                    line_reader_status,
    output logic                           reader_line_read,
    output logic        [AREA_WORDS_W-1:0] reader_line_index,
    input  logic        [      WORD_W-1:0] line_reader_data,

    output logic      reader_port_valid,
    output jfh_word_t reader_port_word,
    input  logic      port_reader_ready,
    output logic      reader_lane_done
);

  localparam int SKID_DEPTH = 2;

  logic [AREA_WORDS_W-1:0] index_q;
  logic issued_q;
  logic issued_last_q;
  jfh_status_t issued_status_q;
  logic issue;
  logic issue_last;
  logic aborted;
  jfh_word_t fetched;
  // a read is issued only while the skid buffer has room for its data
  /* verilator lint_off UNUSEDSIGNAL */
  logic skid_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic skid_valid;
  jfh_word_t skid_word;
  logic skid_push;
  logic take;
  logic [1:0] skid_count;

  // read ahead while the skid buffer has room
  assign issue = lane_reader_active && (index_q < line_reader_avail) &&
      ((2'(skid_count) + 2'(issued_q)) < 2'(SKID_DEPTH)) && !(issued_q && issued_last_q);
  // A frame that has ended bad closes with the next word, because the gap buffer rewinds it anyway.
  // The output engine keeps the full length, since jfh_out reports a short frame as a framing error.
  assign aborted = CLOSE_ABORTED &&
      (line_reader_status.fcs_error || line_reader_status.framing_error);
  assign issue_last = line_reader_ended && ((index_q == line_reader_words - 1'b1) || aborted);
  assign reader_line_read = issue;
  assign reader_line_index = index_q;

  assign fetched.data = line_reader_data;
  assign fetched.last = issued_last_q;
  assign fetched.status = issued_last_q ? issued_status_q : '0;

  // the RAM output goes straight out when nothing waits ahead of it
  assign reader_port_valid = skid_valid || issued_q;
  assign reader_port_word = skid_valid ? skid_word : fetched;
  assign take = reader_port_valid && port_reader_ready;
  assign skid_push = issued_q && (skid_valid || !port_reader_ready);
  assign reader_lane_done = take && reader_port_word.last;

  jfh_fifo #(
      .WIDTH($bits(jfh_word_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(skid_push),
      .in_ready(skid_in_ready),
      .in_data(fetched),
      .out_valid(skid_valid),
      .out_ready(port_reader_ready),
      .out_data(skid_word),
      .count(skid_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      issued_q <= 1'b0;
      issued_last_q <= 1'b0;
      issued_status_q <= '0;
    end else begin
      if (reader_lane_done) begin
        index_q <= '0;
      end else if (issue && issue_last) begin
        index_q <= line_reader_words;
      end else if (issue) begin
        index_q <= index_q + 1'b1;
      end
      issued_q <= issue;
      if (issue) begin
        issued_last_q   <= issue_last;
        issued_status_q <= line_reader_status;
      end
    end
  end

endmodule
