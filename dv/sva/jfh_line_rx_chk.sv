module jfh_line_rx_chk
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic rx_mac_tready,
    input logic mac_rx_tlast,
    // only the lanes of the count's last byte are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [KEEP_W-1:0] mac_rx_tkeep,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic vlan_tagged,

    input logic           rx_arb_early_valid,
    input feed_t          rx_arb_early_feed,
    input logic           rx_arb_hdr_valid,
    // the properties read only some fields of the header and word
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_frame_hdr_t rx_arb_hdr,
    input logic           rx_arb_word_valid,
    input jfh_word_t      rx_arb_word,
    /* verilator lint_on UNUSEDSIGNAL */

    input jfh_rx_evt_t rx_csr_evt
);

  localparam int WORDS_W = $clog2(AREA_WORDS_MAX + 2);

  logic open_q;
  logic [WORDS_W-1:0] words_q;
  logic [WORDS_W-1:0] expected_q;
  logic [WORDS_W-1:0] words_now;
  logic [WORDS_W-1:0] expected_now;

  // frame in progress on the area channel
  assign expected_now = rx_arb_hdr_valid ?
      WORDS_W'((32'(rx_arb_hdr.area_len) + 32'd13) >> 3) : expected_q;
  assign words_now = (rx_arb_hdr_valid ? '0 : words_q) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      words_q <= '0;
      expected_q <= '0;
    end else begin
      if (rx_arb_hdr_valid) begin
        open_q <= 1'b1;
        words_q <= '0;
        expected_q <= expected_now;
      end
      if (rx_arb_word_valid) begin
        words_q <= words_now;
        if (rx_arb_word.last) begin
          open_q <= 1'b0;
        end
      end
    end
  end

  // ingress never stalls out of reset
  tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rx_mac_tready);

  tready_from_first_cycle :
  assert property (@(posedge clk) rst_n |-> rx_mac_tready);

  tready_stays_high :
  assert property (@(posedge clk) disable iff (!rst_n) rx_mac_tready |=> rx_mac_tready);

  no_unknown_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rx_mac_tready, rx_arb_early_valid, rx_arb_hdr_valid, rx_arb_word_valid, rx_csr_evt}
  ));

  // early feed one cycle ahead of the header
  early_then_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_early_valid |=> rx_arb_hdr_valid && (rx_arb_hdr.feed == $past(
      rx_arb_early_feed
  )));

  header_after_early :
  assert property (@(posedge clk) disable iff (!rst_n) rx_arb_hdr_valid |-> $past(
      rx_arb_early_valid
  ));

  // a frame that ends before both count bytes is never presented
  count_before_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_early_valid && mac_rx_tlast |-> (vlan_tagged ? mac_rx_tkeep[7] : mac_rx_tkeep[3]));

  header_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_hdr_valid |=> !rx_arb_hdr_valid [* 7]);

  header_area_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_hdr_valid |-> (32'(rx_arb_hdr.area_len) <= MAX_AREA_LEN));

  // frame structure on the area channel
  header_after_last_word :
  assert property (@(posedge clk) disable iff (!rst_n) rx_arb_hdr_valid |-> !open_q);

  word_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_word_valid |-> open_q || rx_arb_hdr_valid);

  status_only_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_word_valid && !rx_arb_word.last |-> (rx_arb_word.status == '0));

  words_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_word_valid && !rx_arb_word.last |-> (words_now < expected_now));

  good_frame_word_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_word_valid && rx_arb_word.last && !rx_arb_word.status.framing_error |->
      (words_now == expected_now));

  // counter events
  frame_event :
  assert property (@(posedge clk) disable iff (!rst_n) rx_csr_evt.frame == rx_arb_hdr_valid);

  fcs_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_csr_evt.fcs_abort == (rx_arb_word_valid && rx_arb_word.last &&
                               rx_arb_word.status.fcs_error));

  framing_counts_malformed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_word_valid && rx_arb_word.last && rx_arb_word.status.framing_error |->
      rx_csr_evt.malformed);

  heartbeat_seen :
  cover property (@(posedge clk) disable iff (!rst_n) rx_arb_hdr_valid && (rx_arb_hdr.count == '0));

  multi_word_frame_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_arb_word_valid && rx_arb_word.last && !rx_arb_word.status.framing_error &&
      (words_now > 1));

endmodule

bind jfh_line_rx jfh_line_rx_chk u_line_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_mac_tready(rx_mac_tready),
    .mac_rx_tlast(mac_rx_tlast),
    .mac_rx_tkeep(mac_rx_tkeep),
    .vlan_tagged(tagged_q),
    .rx_arb_early_valid(rx_arb_early_valid),
    .rx_arb_early_feed(rx_arb_early_feed),
    .rx_arb_hdr_valid(rx_arb_hdr_valid),
    .rx_arb_hdr(rx_arb_hdr),
    .rx_arb_word_valid(rx_arb_word_valid),
    .rx_arb_word(rx_arb_word),
    .rx_csr_evt(rx_csr_evt)
);
