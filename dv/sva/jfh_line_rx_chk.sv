module jfh_line_rx_chk
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WORD_W-1:0] mac_rx_tdata,
    input logic [KEEP_W-1:0] mac_rx_tkeep,
    input logic              mac_rx_tlast,
    input logic              mac_rx_tvalid,
    input logic              rx_mac_tready,
    input logic              vlan_tagged,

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

  // Wire bytes of the frame in progress, and the length fields that a record could start from.
  // Past a zero length the block may lose track of the fields, which no record can then use, so
  // the last byte of such a frame may arrive cleared.
  localparam int WIRE_BYTES = 2048;
  localparam int AREA_BASE = 56;
  localparam int TAG_BYTES = 4;
  localparam int UNTAGGED_AREA = 62;
  localparam int WALK_STEPS = 8;

  logic accept;
  logic [7:0] wire_q[WIRE_BYTES];
  int beat_q;
  int ip_end_q;
  int field_q;
  logic zero_q;
  logic tagged_q;
  int seen_next;
  int field_next;
  logic zero_next;

  // the frame whose area words are on the channel
  int limit_q;
  int area_end_q;
  int cut_field_q;
  logic loose_last_q;
  logic ended_q;
  logic area_tagged_q;

  assign accept = mac_rx_tvalid && rx_mac_tready;

  function automatic logic [7:0] byte_at(input int index);
    if (accept && (index >= beat_q * KEEP_W) && (index < (beat_q + 1) * KEEP_W)) begin
      return mac_rx_tdata[8*(index-beat_q*KEEP_W)+:8];
    end
    return (index < WIRE_BYTES) ? wire_q[index] : 8'h00;
  endfunction

  always_comb begin
    int lanes;
    lanes = 0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (mac_rx_tkeep[i]) lanes = i + 1;
    end
    seen_next  = accept ? beat_q * KEEP_W + lanes : 0;

    // the walk stops at a zero length and at the IP total length
    field_next = field_q;
    zero_next  = zero_q;
    for (int step = 0; step < WALK_STEPS; step++) begin
      if ((field_next >= 0) && (field_next + 1 < seen_next) && (field_next < ip_end_q)) begin
        int length;
        length = {16'd0, byte_at(field_next), byte_at(field_next + 1)};
        zero_next = zero_next || (length == 0);
        field_next = (length == 0) ? -1 : field_next + 2 + length;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 0;
      ip_end_q <= 0;
      field_q <= -1;
      zero_q <= 1'b0;
      tagged_q <= 1'b0;
      limit_q <= 0;
      area_end_q <= 0;
      cut_field_q <= -1;
      loose_last_q <= 1'b0;
      ended_q <= 1'b0;
      area_tagged_q <= 1'b0;
    end else if (accept) begin
      beat_q  <= mac_rx_tlast ? 0 : beat_q + 1;
      field_q <= field_next;
      zero_q  <= zero_next;
      if (beat_q == 1) begin
        tagged_q <= (mac_rx_tdata[39:32] == 8'h81) && (mac_rx_tdata[47:40] == 8'h00);
      end
      if (beat_q == 2) begin
        ip_end_q <= 14 + (tagged_q ? TAG_BYTES : 0) +
            (tagged_q ? {16'd0, mac_rx_tdata[39:32], mac_rx_tdata[47:40]} :
                        {16'd0, mac_rx_tdata[7:0], mac_rx_tdata[15:8]});
        field_q <= UNTAGGED_AREA + (tagged_q ? TAG_BYTES : 0);
        zero_q <= 1'b0;
      end
      if (beat_q >= 7) begin
        limit_q <= seen_next;
        area_end_q <= ip_end_q;
        ended_q <= mac_rx_tlast;
        area_tagged_q <= tagged_q;
        loose_last_q <= zero_next;
        cut_field_q <= (mac_rx_tlast && (field_next >= 0) && (field_next == seen_next - 1) &&
                        (seen_next < ip_end_q)) ? field_next : -1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      for (int i = 0; i < KEEP_W; i++) begin
        if (mac_rx_tkeep[i] && (beat_q * KEEP_W + i < WIRE_BYTES)) begin
          wire_q[beat_q*KEEP_W+i] <= mac_rx_tdata[8*i+:8];
        end
      end
    end
  end

  // area word against the wire, word 0 starting at byte 56 untagged or 60 tagged
  int   word_base;
  logic word_ahead;
  logic wire_byte_changed;
  logic null_byte_set;
  logic cut_length_set;
  logic words_short;

  always_comb begin
    word_base = AREA_BASE + (area_tagged_q ? TAG_BYTES : 0) + KEEP_W * (32'(words_now) - 1);
    word_ahead = 1'b0;
    wire_byte_changed = 1'b0;
    null_byte_set = 1'b0;
    cut_length_set = 1'b0;
    for (int j = 0; j < KEEP_W; j++) begin
      int index;
      logic [7:0] value;
      index = word_base + j;
      value = rx_arb_word.data[8*j+:8];
      if (index == cut_field_q) begin
        cut_length_set = cut_length_set || (value != 8'h00);
      end else if (index < limit_q) begin
        wire_byte_changed = wire_byte_changed || ((value != wire_q[index]) &&
            !(loose_last_q && ended_q && (index == limit_q - 1) && (value == 8'h00)));
      end else if (ended_q) begin
        null_byte_set = null_byte_set || (value != 8'h00);
      end else begin
        word_ahead = 1'b1;
      end
    end
    words_short = (word_base + KEEP_W) < ((limit_q < area_end_q) ? limit_q : area_end_q);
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

  // area bytes as on the wire
  area_word_behind_wire :
  assert property (@(posedge clk) disable iff (!rst_n) rx_arb_word_valid |-> !word_ahead);

  area_wire_bytes_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rx_arb_word_valid |-> !wire_byte_changed);

  area_null_bytes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rx_arb_word_valid |-> !null_byte_set);

  area_cut_length_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rx_arb_word_valid |-> !cut_length_set);

  area_reaches_wire_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_arb_word_valid && rx_arb_word.last |-> !words_short);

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

  cut_length_seen :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_arb_word_valid && rx_arb_word.last && (cut_field_q >= 0));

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
    .mac_rx_tdata(mac_rx_tdata),
    .mac_rx_tkeep(mac_rx_tkeep),
    .mac_rx_tlast(mac_rx_tlast),
    .mac_rx_tvalid(mac_rx_tvalid),
    .rx_mac_tready(rx_mac_tready),
    .vlan_tagged(tagged_q),
    .rx_arb_early_valid(rx_arb_early_valid),
    .rx_arb_early_feed(rx_arb_early_feed),
    .rx_arb_hdr_valid(rx_arb_hdr_valid),
    .rx_arb_hdr(rx_arb_hdr),
    .rx_arb_word_valid(rx_arb_word_valid),
    .rx_arb_word(rx_arb_word),
    .rx_csr_evt(rx_csr_evt)
);
