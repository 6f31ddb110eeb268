module jfh_line_rx
  import jfh_pkg::*;
#(
    parameter int LINE = 0,
    parameter bit RECOVERY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input jfh_global_cfg_t              csr_cfg,
    input jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    input logic                         csr_line_enable,
    input logic            [  TS_W-1:0] ptp_rx_time,

    input  logic [WORD_W-1:0] mac_rx_tdata,
    input  logic [KEEP_W-1:0] mac_rx_tkeep,
    input  logic              mac_rx_tlast,
    input  logic              mac_rx_tuser,
    input  logic              mac_rx_tvalid,
    output logic              rx_mac_tready,

    output logic           rx_arb_early_valid,
    output feed_t          rx_arb_early_feed,
    output logic           rx_arb_hdr_valid,
    output jfh_frame_hdr_t rx_arb_hdr,
    output logic           rx_arb_word_valid,
    output jfh_word_t      rx_arb_word,

    output jfh_rx_evt_t rx_csr_evt
);

  localparam int BEAT_W = 8;
  localparam int HALF_W = WORD_W / 2;
  localparam int CSUM_W = 20;
  localparam logic [BEAT_W-1:0] BeatMax = '1;
  localparam logic [BEAT_W-1:0] DecisionBeat = BEAT_W'(7);

  localparam logic [15:0] EthertypeIpv4 = 16'h0800;
  localparam logic [15:0] EthertypeVlan = 16'h8100;
  localparam logic [7:0] VersionIhl = 8'h45;
  localparam logic [7:0] ProtocolUdp = 8'd17;
  localparam logic [15:0] MinIpLength = 16'd48;
  localparam logic [15:0] FragmentMask = 16'h3fff;
  localparam logic [15:0] IpHeaderBytes = 16'd20;
  localparam logic [15:0] FramingBytes = 16'd28;

  logic accept;
  logic first_beat;
  logic [7:0] rx_byte[KEEP_W];
  logic [15:0] rx_half[KEEP_W/2];
  logic [WORD_W-1:0] kept_data;
  logic vlan_now;

  // beat position and frame qualification
  logic discard_q;
  logic [BEAT_W-1:0] beat_q;
  logic candidate_q;
  logic tagged_q;
  logic ip_bad_q;
  logic presented_q;

  // captured fields
  logic [TS_W-1:0] timestamp_q;
  logic [15:0] ip_length_q;
  logic [15:0] udp_length_q;
  logic [31:0] dest_ip_q;
  logic [WORD_W-1:16] word5_q;
  logic [WORD_W-1:0] word6_q;
  logic [HALF_W-1:0] upper_half_q;
  logic end_of_session_q;

  // header checksum
  logic [3:0] csum_mask;
  logic csum_valid_s0_q;
  logic [16:0] csum_pair0_s0_q;
  logic [16:0] csum_pair1_s0_q;
  logic csum_valid_s1_q;
  logic [CSUM_W-1:0] csum_total_s1_q;
  logic [16:0] csum_fold1;
  logic [15:0] csum_fold2;
  logic csum_good_q;

  // area geometry
  logic geometry_valid_q;
  logic [15:0] area_offset;
  logic [15:0] frame_bytes;
  logic [AREA_LEN_W-1:0] area_len_q;
  logic [BEAT_W-1:0] final_beat_q;
  logic [3:0] final_end_q;
  logic [BEAT_W-1:0] complete_beat_q;
  logic [2:0] complete_byte_q;

  // feed match
  logic match_strobe;
  logic [31:0] match_ip;
  logic [15:0] match_port;
  logic match_hit;
  logic matched;
  feed_t matched_feed;

  // decision
  logic at_decision;
  logic checks_pass;
  logic pass;
  logic count_whole;
  logic short_malformed;
  logic check_malformed;
  logic [111:0] sequence_pair;
  logic [95:0] session_pair;
  logic [79:0] window;
  logic [63:0] session_window;
  jfh_frame_hdr_t hdr_next;
  jfh_frame_hdr_t hdr_q;
  logic hdr_valid_q;

  // area stream
  logic live;
  logic area_beat;
  logic area_first;
  logic area_final;
  logic [WORD_W-1:0] area_data;
  logic frame_end;
  logic complete_now;
  logic complete_q;
  logic flush_start;
  logic flush_q;
  logic flush_final_q;
  logic flush_fcs_q;
  logic [KEEP_W/2-1:0] flush_keep_q;

  logic walk_valid;
  logic walk_first;
  logic walk_final;
  logic [WORD_W-1:0] walk_data;
  logic [COUNT_W-1:0] walk_count;
  logic walk_ok;
  logic walk_ok_q;
  logic [KEEP_W-1:0] walk_prefix;
  logic [KEEP_W:0] walk_keep;
  logic walk_cut;
  logic [WORD_W-1:0] walk_word;
  logic final_ok;
  logic [WORD_W-1:0] final_word_q;

  // output stage
  logic out_valid;
  logic out_last;
  logic [WORD_W-1:0] out_data;
  jfh_status_t out_status;
  logic word_valid_q;
  logic word_last_q;
  jfh_status_t word_status_q;
  logic [WORD_W-1:0] word_data_q;
  jfh_rx_evt_t evt_q;

  assign accept = mac_rx_tvalid && rst_n;
  assign first_beat = accept && (beat_q == '0);

  always_comb begin
    for (int b = 0; b < KEEP_W; b++) begin
      rx_byte[b] = mac_rx_tdata[8*b+:8];
    end
    for (int h = 0; h < KEEP_W / 2; h++) begin
      rx_half[h] = {rx_byte[2*h], rx_byte[2*h+1]};
    end
    for (int b = 0; b < KEEP_W; b++) begin
      kept_data[8*b+:8] = mac_rx_tkeep[b] ? rx_byte[b] : 8'h00;
    end
  end

  function automatic logic at_beat(input logic [BEAT_W-1:0] beat, input int index);
    return 32'(beat) == index;
  endfunction

  function automatic logic length_ok(input logic [15:0] length);
    return (length >= MinIpLength) && (length <= 16'(MAX_IP_LEN));
  endfunction

  assign vlan_now = (rx_half[2] == EthertypeVlan);

  // beat counter and frame qualification
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b1;
      beat_q <= '0;
      candidate_q <= 1'b0;
      tagged_q <= 1'b0;
      ip_bad_q <= 1'b0;
    end else begin
      if (accept) begin
        if (mac_rx_tlast) begin
          discard_q <= 1'b0;
          beat_q <= '0;
        end else if (beat_q != BeatMax) begin
          beat_q <= beat_q + 1'b1;
        end
      end

      if (accept) begin
        unique case (1'b1)
          at_beat(
              beat_q, 0
          ): begin
            candidate_q <= !discard_q;
            ip_bad_q <= 1'b0;
          end
          at_beat(
              beat_q, 1
          ): begin
            tagged_q <= vlan_now;
            if (!vlan_now) begin
              candidate_q <= candidate_q && (rx_half[2] == EthertypeIpv4);
              ip_bad_q <= (rx_byte[6] != VersionIhl);
            end
          end
          at_beat(
              beat_q, 2
          ): begin
            if (tagged_q) begin
              candidate_q <= candidate_q && (rx_half[0] == EthertypeIpv4);
              ip_bad_q <= ip_bad_q || (rx_byte[2] != VersionIhl) || !length_ok(rx_half[2]);
            end else begin
              ip_bad_q <= ip_bad_q || !length_ok(rx_half[0]) ||
                  ((rx_half[2] & FragmentMask) != '0) || (rx_byte[7] != ProtocolUdp);
            end
          end
          at_beat(
              beat_q, 3
          ): begin
            if (tagged_q) begin
              ip_bad_q <= ip_bad_q || ((rx_half[0] & FragmentMask) != '0) ||
                  (rx_byte[3] != ProtocolUdp);
            end
          end
          at_beat(
              beat_q, 4
          ): begin
            if (!tagged_q) begin
              ip_bad_q <= ip_bad_q || (rx_half[3] != ip_length_q - IpHeaderBytes);
            end
          end
          at_beat(
              beat_q, 5
          ): begin
            if (tagged_q) begin
              ip_bad_q <= ip_bad_q || (rx_half[1] != ip_length_q - IpHeaderBytes);
            end
          end
          default: ;
        endcase
      end
    end
  end

  // field capture
  always_ff @(posedge clk) begin
    if (first_beat) begin
      timestamp_q <= ptp_rx_time;
    end
    if (accept) begin
      upper_half_q <= kept_data[WORD_W-1:HALF_W];
    end
    if (accept && at_beat(beat_q, 2)) begin
      ip_length_q <= tagged_q ? rx_half[2] : rx_half[0];
    end
    if (accept && at_beat(beat_q, 3) && !tagged_q) begin
      dest_ip_q[31:16] <= rx_half[3];
    end
    if (accept && at_beat(beat_q, 4)) begin
      if (tagged_q) begin
        dest_ip_q <= {rx_half[1], rx_half[2]};
      end else begin
        udp_length_q <= rx_half[3];
      end
    end
    if (accept && at_beat(beat_q, 5)) begin
      word5_q <= mac_rx_tdata[WORD_W-1:16];
      if (tagged_q) begin
        udp_length_q <= rx_half[1];
      end
    end
    if (accept && at_beat(beat_q, 6)) begin
      word6_q <= mac_rx_tdata;
    end
    if (accept && at_beat(beat_q, 7)) begin
      end_of_session_q <= !tagged_q && kept_data[41];
    end
    if (accept && at_beat(beat_q, 8) && tagged_q) begin
      end_of_session_q <= kept_data[9];
    end
  end

  // header checksum, two halfword pairs per beat then accumulate
  always_comb begin
    csum_mask = '0;
    if (accept) begin
      unique case (1'b1)
        at_beat(beat_q, 1): csum_mask = vlan_now ? 4'b0000 : 4'b1000;
        at_beat(beat_q, 2): csum_mask = tagged_q ? 4'b1110 : 4'b1111;
        at_beat(beat_q, 3): csum_mask = 4'b1111;
        at_beat(beat_q, 4): csum_mask = tagged_q ? 4'b0111 : 4'b0001;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_valid_s0_q <= 1'b0;
      csum_valid_s1_q <= 1'b0;
      csum_good_q <= 1'b0;
    end else begin
      csum_valid_s0_q <= (csum_mask != '0);
      csum_valid_s1_q <= csum_valid_s0_q && !first_beat;
      if (first_beat) begin
        csum_good_q <= 1'b0;
      end else if (csum_valid_s1_q) begin
        csum_good_q <= (csum_fold2 == 16'hffff);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (csum_mask != '0) begin
      csum_pair0_s0_q <= 17'(csum_mask[0] ? rx_half[0] : '0) + 17'(csum_mask[1] ? rx_half[1] : '0);
      csum_pair1_s0_q <= 17'(csum_mask[2] ? rx_half[2] : '0) + 17'(csum_mask[3] ? rx_half[3] : '0);
    end
    if (first_beat) begin
      csum_total_s1_q <= '0;
    end else if (csum_valid_s0_q) begin
      csum_total_s1_q <= csum_total_s1_q + CSUM_W'(csum_pair0_s0_q) + CSUM_W'(csum_pair1_s0_q);
    end
  end

  assign csum_fold1  = 17'(csum_total_s1_q[15:0]) + 17'(csum_total_s1_q[CSUM_W-1:16]);
  assign csum_fold2  = csum_fold1[15:0] + 16'(csum_fold1[16]);

  // area geometry from the udp length
  assign area_offset = udp_length_q - (FramingBytes - 16'd5);
  assign frame_bytes = udp_length_q + 16'd33 + (tagged_q ? 16'd4 : 16'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_valid_q <= 1'b0;
    end else begin
      geometry_valid_q <= accept && (tagged_q ? at_beat(beat_q, 5) : at_beat(beat_q, 4));
    end
  end

  always_ff @(posedge clk) begin
    if (geometry_valid_q) begin
      area_len_q <= AREA_LEN_W'(udp_length_q - FramingBytes);
      final_beat_q <= BEAT_W'(area_offset[15:3]) + DecisionBeat + BEAT_W'(tagged_q);
      final_end_q <= {1'b0, area_offset[2:0]} + 4'd1;
      complete_beat_q <= BEAT_W'(frame_bytes[15:3]);
      complete_byte_q <= frame_bytes[2:0];
    end
  end

  // feed match
  assign match_strobe = accept && candidate_q && (tagged_q ? at_beat(
      beat_q, 5
  ) : at_beat(
      beat_q, 4
  ));
  assign match_ip = tagged_q ? dest_ip_q : {dest_ip_q[31:16], rx_half[0]};
  assign match_port = tagged_q ? rx_half[0] : rx_half[2];

  jfh_line_rx_match #(
      .LINE(LINE),
      .RECOVERY(RECOVERY)
  ) u_match (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .parse_match_valid(match_strobe),
      .parse_match_ip(match_ip),
      .parse_match_port(match_port),
      .match_parse_hit(match_hit),
      .match_parse_matched(matched),
      .match_parse_feed(matched_feed)
  );

  // decision at word 7
  assign at_decision = accept && at_beat(beat_q, 7);
  assign checks_pass = !ip_bad_q && csum_good_q;
  // a frame that ends in word 7 must still carry both count bytes
  assign count_whole = !mac_rx_tlast || (tagged_q ? mac_rx_tkeep[7] : mac_rx_tkeep[3]);
  // line enable, feed enable and pair count as they stand in the cycle of word 7
  assign pass = at_decision && csr_line_enable && candidate_q && matched && checks_pass &&
      count_whole;
  assign check_malformed = at_decision && csr_line_enable && candidate_q && matched &&
      !(checks_pass && count_whole);

  always_comb begin
    short_malformed = 1'b0;
    if (accept && mac_rx_tlast && csr_line_enable && candidate_q && (beat_q < DecisionBeat)) begin
      if (tagged_q ? at_beat(beat_q, 5) : at_beat(beat_q, 4)) begin
        short_malformed = match_hit;
      end else if (beat_q > (tagged_q ? BEAT_W'(5) : BEAT_W'(4))) begin
        short_malformed = matched;
      end
    end
  end

  // session and sequence straddle words 5 to 7, at byte 2 untagged or 6 tagged
  assign sequence_pair = {mac_rx_tdata, word6_q[63:16]};
  assign session_pair = {word6_q[47:0], word5_q[63:16]};
  assign window = tagged_q ? sequence_pair[111:32] : sequence_pair[79:0];
  assign session_window = tagged_q ? session_pair[95:32] : session_pair[63:0];

  function automatic logic [63:0] big_endian64(input logic [63:0] bytes);
    logic [63:0] value;
    for (int b = 0; b < 8; b++) begin
      value[8*(7-b)+:8] = bytes[8*b+:8];
    end
    return value;
  endfunction

  always_comb begin
    hdr_next.feed = matched_feed;
    hdr_next.session = SESSION_W'(big_endian64(session_window));
    hdr_next.seq = SEQ_W'(big_endian64(window[63:0]));
    hdr_next.count = {window[71:64], window[79:72]};
    hdr_next.area_len = area_len_q;
    hdr_next.timestamp = timestamp_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid_q <= 1'b0;
      presented_q <= 1'b0;
    end else begin
      hdr_valid_q <= pass;
      if (pass && !mac_rx_tlast) begin
        presented_q <= 1'b1;
      end else if (accept && mac_rx_tlast) begin
        presented_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass) begin
      hdr_q <= hdr_next;
    end
  end

  assign rx_arb_early_valid = pass;
  assign rx_arb_early_feed = matched_feed;
  assign rx_arb_hdr_valid = hdr_valid_q;
  assign rx_arb_hdr = hdr_q;

  // area stream in untagged alignment, null lanes cleared
  // a tagged frame that ends in word 7 sends its upper half alone as area word 0
  assign live = at_decision ? pass : (accept && presented_q && (beat_q > DecisionBeat));
  assign area_beat = live && (beat_q <= final_beat_q) && (!(tagged_q && at_beat(
      beat_q, 7
  )) || mac_rx_tlast);
  assign area_first = at_beat(beat_q, 7) || (tagged_q && at_beat(beat_q, 8));
  assign area_final = (beat_q == final_beat_q);
  assign area_data = !tagged_q ? kept_data : at_beat(
      beat_q, 7
  ) ? {{HALF_W{1'b0}}, kept_data[WORD_W-1:HALF_W]} : {kept_data[HALF_W-1:0], upper_half_q};
  assign frame_end = live && mac_rx_tlast;
  assign complete_now = (beat_q > complete_beat_q) ||
      ((beat_q == complete_beat_q) && mac_rx_tkeep[complete_byte_q]);

  // a tagged frame that ends with area bytes in the upper half of its last beat needs one more word
  assign flush_start = frame_end && tagged_q && !at_beat(
      beat_q, 7
  ) && (beat_q < final_beat_q) && mac_rx_tkeep[KEEP_W/2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= 1'b0;
      flush_q <= 1'b0;
      flush_final_q <= 1'b0;
      flush_fcs_q <= 1'b0;
      flush_keep_q <= '0;
    end else begin
      if (at_decision) begin
        complete_q <= complete_now;
      end else if (live && complete_now) begin
        complete_q <= 1'b1;
      end
      flush_q <= flush_start;
      if (flush_start) begin
        flush_final_q <= (beat_q + 1'b1 == final_beat_q);
        flush_fcs_q   <= mac_rx_tuser;
        flush_keep_q  <= mac_rx_tkeep[KEEP_W-1:KEEP_W/2];
      end
    end
  end

  // message length walker
  assign walk_valid = flush_q || area_beat;
  assign walk_first = !flush_q && area_first;
  assign walk_final = flush_q ? flush_final_q : area_final;
  assign walk_data = flush_q ? {{HALF_W{1'b0}}, upper_half_q} : area_data;
  assign walk_count = !tagged_q ? {rx_byte[2], rx_byte[3]} : (at_beat(
      beat_q, 7
  ) ? {rx_byte[6], rx_byte[7]} : hdr_q.count);

  jfh_line_rx_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .parse_walk_valid(walk_valid),
      .parse_walk_first(walk_first),
      .parse_walk_final(walk_final),
      .parse_walk_data(walk_data),
      .parse_walk_count(walk_count),
      .parse_walk_end(final_end_q),
      .walk_parse_ok(walk_ok),
      .walk_parse_prefix(walk_prefix)
  );

  // bytes of this word on the wire, and above them whether the frame goes on
  always_comb begin
    walk_keep = '1;
    if (flush_q) begin
      walk_keep = {1'b0, {(KEEP_W / 2) {1'b0}}, flush_keep_q};
    end else if (tagged_q && at_beat(beat_q, 7)) begin
      walk_keep = {1'b0, {(KEEP_W / 2) {1'b0}}, mac_rx_tkeep[KEEP_W-1:KEEP_W/2]};
    end else if (tagged_q) begin
      walk_keep = {!frame_end || flush_start, mac_rx_tkeep[KEEP_W/2-1:0], {(KEEP_W / 2) {1'b1}}};
    end else begin
      walk_keep = {!frame_end, mac_rx_tkeep};
    end
  end

  // A length field cut after its first byte is cleared, so that jfh_out reads a zero length and
  // starts no record from it.
  assign walk_cut = flush_q ? !complete_q : !complete_now;

  always_comb begin
    walk_word = walk_data;
    for (int b = 0; b < KEEP_W; b++) begin
      if (walk_cut && walk_prefix[b] && walk_keep[b] && !walk_keep[b+1]) begin
        walk_word[8*b+:8] = 8'h00;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid && walk_final) begin
      walk_ok_q <= walk_ok;
      final_word_q <= walk_word;
    end
  end

  // word selection, the last area word waits for the end of the frame
  assign final_ok = (walk_valid && walk_final) ? walk_ok : walk_ok_q;

  always_comb begin
    out_valid = 1'b0;
    out_last = 1'b0;
    out_data = walk_word;
    out_status.fcs_error = mac_rx_tuser;
    out_status.framing_error = !((complete_q && !at_decision) || complete_now) || !final_ok;
    out_status.end_of_session = at_decision ? (!tagged_q && kept_data[41]) :
        ((tagged_q && at_beat(beat_q, 8)) ? kept_data[9] : end_of_session_q);
    if (flush_q) begin
      out_valid = 1'b1;
      out_last = 1'b1;
      out_status.fcs_error = flush_fcs_q;
      out_status.framing_error = !complete_q || !walk_ok;
      out_status.end_of_session = end_of_session_q;
    end else if (area_beat && !area_final) begin
      out_valid = 1'b1;
      out_last  = frame_end && !flush_start;
    end else if (area_beat) begin
      out_valid = frame_end;
      out_last  = frame_end;
    end else if (frame_end) begin
      out_valid = 1'b1;
      out_last  = 1'b1;
      out_data  = final_word_q;
    end
    if (!out_last) begin
      out_status = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_last_q <= 1'b0;
      word_status_q <= '0;
      evt_q <= '0;
    end else begin
      word_valid_q <= out_valid;
      if (out_valid) begin
        word_last_q   <= out_last;
        word_status_q <= out_status;
      end
      evt_q.frame <= pass;
      evt_q.fcs_abort <= out_valid && out_last && out_status.fcs_error;
      evt_q.malformed <= check_malformed || short_malformed ||
          (out_valid && out_last && out_status.framing_error);
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      word_data_q <= out_data;
    end
  end

  // ready follows the synchronized reset, itself a flop, so it is high from the first cycle after reset
  assign rx_mac_tready = rst_n;
  assign rx_arb_word_valid = word_valid_q;
  assign rx_arb_word.data = word_data_q;
  assign rx_arb_word.last = word_last_q;
  assign rx_arb_word.status = word_status_q;
  assign rx_csr_evt = evt_q;

endmodule
