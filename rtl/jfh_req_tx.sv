module jfh_req_tx
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // only the request frame fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_global_cfg_t csr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     rec_tx_valid,
    input  jfh_req_t rec_tx_req,
    output logic     tx_rec_ready,

    output logic [WORD_W-1:0] tx_mac_tdata,
    output logic [KEEP_W-1:0] tx_mac_tkeep,
    output logic              tx_mac_tlast,
    output logic              tx_mac_tvalid,
    input  logic              mac_tx_tready
);

  localparam int FRAME_BEATS = 8;
  localparam int FRAME_BYTES = FRAME_BEATS * KEEP_W;
  localparam int BEAT_W = $clog2(FRAME_BEATS);
  localparam int SUM_W = 19;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] IP_VERSION_IHL_TOS = 16'h4500;
  localparam logic [15:0] IP_TOTAL_LEN = 16'd46;
  localparam logic [15:0] IP_FLAGS_DF = 16'h4000;
  localparam logic [15:0] IP_TTL_PROTOCOL = 16'h4011;
  localparam logic [15:0] UDP_LEN = 16'd26;
  localparam logic [15:0] UDP_CHECKSUM = 16'h0000;
  localparam logic [KEEP_W-1:0] KEEP_ALL = '1;
  localparam logic [KEEP_W-1:0] KEEP_UNTAGGED_LAST = 8'h0F;

  typedef struct packed {
    logic [47:0] server_mac;
    logic [47:0] local_mac;
    logic vlan_enable;
    logic [15:0] vlan_tci;
    logic [15:0] ident;
    logic [31:0] local_ip;
    logic [31:0] server_ip;
    logic [15:0] src_port;
    logic [15:0] server_port;
    logic [63:0] session;
    logic [63:0] first;
    logic [COUNT_W-1:0] count;
  } frame_fields_t;

  logic run_q;
  logic accept;
  logic busy_q;
  logic [BEAT_W-1:0] beat_q;
  logic beat_load;
  logic beat_last;
  logic [15:0] ident_q;
  frame_fields_t fields_q;
  logic checksum_s1_valid_q;
  logic [SUM_W-1:0] checksum_s1_sum_q;
  logic [16:0] checksum_fold;
  logic [15:0] checksum_q;
  logic [FRAME_BYTES*8-1:0] frame_wire;
  logic [FRAME_BYTES*8-1:0] frame_bytes;
  logic [8*28-1:0] ip_udp_header;
  logic [8*18-1:0] request_payload;
  logic tx_mac_tvalid_q;
  logic [WORD_W-1:0] tx_mac_tdata_q;
  logic [KEEP_W-1:0] tx_mac_tkeep_q;
  logic tx_mac_tlast_q;

  // request handshake, closed in reset
  // a request is taken only once the last frame has left, so that a range waiting on tready is
  // never one picked before the stall
  assign tx_rec_ready = run_q && !busy_q && !tx_mac_tvalid_q;
  assign accept = rec_tx_valid && tx_rec_ready;
  assign beat_last = (beat_q == BEAT_W'(FRAME_BEATS - 1));
  assign beat_load = busy_q && (!tx_mac_tvalid_q || mac_tx_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      busy_q  <= 1'b0;
      beat_q  <= '0;
      ident_q <= '0;
    end else begin
      run_q <= 1'b1;
      if (accept) begin
        busy_q  <= 1'b1;
        ident_q <= ident_q + 1'b1;
      end else if (beat_load && beat_last) begin
        busy_q <= 1'b0;
      end
      if (accept) begin
        beat_q <= '0;
      end else if (beat_load) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // request and configuration, held for the whole frame
  always_ff @(posedge clk) begin
    if (accept) begin
      fields_q.server_mac <= csr_cfg.server_mac;
      fields_q.local_mac <= csr_cfg.local_mac;
      fields_q.vlan_enable <= csr_cfg.req_vlan_enable;
      fields_q.vlan_tci <= csr_cfg.req_vlan_tci;
      fields_q.ident <= ident_q;
      fields_q.local_ip <= csr_cfg.local_ip;
      fields_q.server_ip <= csr_cfg.server_ip;
      fields_q.src_port <= csr_cfg.recov_port_base + 16'(rec_tx_req.feed);
      fields_q.server_port <= csr_cfg.server_port;
      fields_q.session <= 64'(rec_tx_req.session);
      fields_q.first <= 64'(rec_tx_req.first);
      fields_q.count <= rec_tx_req.count;
    end
  end

  // ipv4 header checksum
  // the sum is ready two cycles after the fields, before beat 3 that carries it can load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checksum_s1_valid_q <= 1'b0;
    end else begin
      checksum_s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (checksum_s1_valid_q) begin
      checksum_s1_sum_q <= SUM_W'(IP_VERSION_IHL_TOS) + SUM_W'(IP_TOTAL_LEN) +
                           SUM_W'(IP_FLAGS_DF) + SUM_W'(IP_TTL_PROTOCOL) +
                           SUM_W'(fields_q.ident) +
                           SUM_W'(fields_q.local_ip[31:16]) + SUM_W'(fields_q.local_ip[15:0]) +
                           SUM_W'(fields_q.server_ip[31:16]) + SUM_W'(fields_q.server_ip[15:0]);
    end
  end

  assign checksum_fold = 17'(checksum_s1_sum_q[15:0]) + 17'(checksum_s1_sum_q[SUM_W-1:16]);

  always_ff @(posedge clk) begin
    checksum_q <= ~(checksum_fold[15:0] + 16'(checksum_fold[16]));
  end

  // frame in wire order, first byte in the top bits
  assign ip_udp_header = {
    IP_VERSION_IHL_TOS,
    IP_TOTAL_LEN,
    fields_q.ident,
    IP_FLAGS_DF,
    IP_TTL_PROTOCOL,
    checksum_q,
    fields_q.local_ip,
    fields_q.server_ip,
    fields_q.src_port,
    fields_q.server_port,
    UDP_LEN,
    UDP_CHECKSUM
  };

  assign request_payload = {fields_q.session, fields_q.first, fields_q.count};

  always_comb begin
    if (fields_q.vlan_enable) begin
      frame_wire = {
        fields_q.server_mac,
        fields_q.local_mac,
        ETHERTYPE_VLAN,
        fields_q.vlan_tci,
        ETHERTYPE_IPV4,
        ip_udp_header,
        request_payload
      };
    end else begin
      frame_wire = {
        fields_q.server_mac,
        fields_q.local_mac,
        ETHERTYPE_IPV4,
        ip_udp_header,
        request_payload,
        32'h0
      };
    end
  end

  // byte 0 of the wire goes to tdata[7:0]
  assign frame_bytes = {<<8{frame_wire}};

  // output register, held under backpressure
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_mac_tvalid_q <= 1'b0;
      tx_mac_tlast_q  <= 1'b0;
    end else if (beat_load) begin
      tx_mac_tvalid_q <= 1'b1;
      tx_mac_tlast_q  <= beat_last;
    end else if (mac_tx_tready) begin
      tx_mac_tvalid_q <= 1'b0;
      tx_mac_tlast_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      tx_mac_tdata_q <= frame_bytes[beat_q*WORD_W+:WORD_W];
      if (beat_last && !fields_q.vlan_enable) begin
        tx_mac_tkeep_q <= KEEP_UNTAGGED_LAST;
      end else begin
        tx_mac_tkeep_q <= KEEP_ALL;
      end
    end
  end

  assign tx_mac_tvalid = tx_mac_tvalid_q;
  assign tx_mac_tdata  = tx_mac_tdata_q;
  assign tx_mac_tkeep  = tx_mac_tkeep_q;
  assign tx_mac_tlast  = tx_mac_tlast_q;

endmodule
