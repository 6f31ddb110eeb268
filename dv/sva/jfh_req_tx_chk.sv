module jfh_req_tx_chk
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the checker reads the port base only
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_global_cfg_t csr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic     rec_tx_valid,
    input jfh_req_t rec_tx_req,
    input logic     tx_rec_ready,

    input logic [WORD_W-1:0] tx_mac_tdata,
    input logic [KEEP_W-1:0] tx_mac_tkeep,
    input logic              tx_mac_tlast,
    input logic              tx_mac_tvalid,
    input logic              mac_tx_tready
);

  // properties on reset values start one edge into simulation, because a reset net that
  // starts low has no falling edge and its flops only clear at the first clock edge
  logic armed_q;
  initial armed_q = 1'b0;
  always @(posedge clk) armed_q <= 1'b1;


  localparam int FRAME_BEATS = 8;
  localparam int FRAME_BYTES = FRAME_BEATS * KEEP_W;

  logic beat_done;
  logic request_taken;
  int beat_count_q;
  int frames_open_q;
  logic [FRAME_BYTES-1:0][7:0] frame_q;
  logic [FRAME_BYTES-1:0][7:0] frame_now;
  logic frame_tagged;
  int ip_start;
  logic [31:0] ip_sum;
  logic [15:0] ip_total_len;
  logic [15:0] udp_len;
  typedef struct packed {
    jfh_req_t request;
    logic [15:0] src_port;
  } sent_t;

  sent_t request_queue[$];
  sent_t request_head;
  logic [15:0] frame_src_port;
  logic [63:0] frame_session;
  logic [63:0] frame_first;
  logic [15:0] frame_count;

  assign beat_done = tx_mac_tvalid && mac_tx_tready;
  assign request_taken = rec_tx_valid && tx_rec_ready;

  // beats and frames in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q  <= 0;
      frames_open_q <= 0;
    end else begin
      if (beat_done) begin
        beat_count_q <= tx_mac_tlast ? 0 : beat_count_q + 1;
      end
      frames_open_q <= frames_open_q + int'(request_taken) - int'(beat_done && tx_mac_tlast);
    end
  end

  // frame bytes as they leave
  always_comb begin
    frame_now = frame_q;
    if (beat_done && (beat_count_q < FRAME_BEATS)) begin
      for (int i = 0; i < KEEP_W; i++) begin
        frame_now[beat_count_q*KEEP_W+i] = tx_mac_tdata[8*i+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    frame_q <= frame_now;
  end

  always_comb begin
    frame_tagged = ({frame_now[12], frame_now[13]} == 16'h8100);
    ip_start = frame_tagged ? 18 : 14;
    ip_sum = '0;
    for (int i = 0; i < 20; i += 2) begin
      ip_sum = ip_sum + {16'h0, frame_now[ip_start+i], frame_now[ip_start+i+1]};
    end
    ip_sum = {16'h0, ip_sum[15:0]} + {16'h0, ip_sum[31:16]};
    ip_sum = {16'h0, ip_sum[15:0]} + {16'h0, ip_sum[31:16]};
    ip_total_len = {frame_now[ip_start+2], frame_now[ip_start+3]};
    udp_len = {frame_now[ip_start+24], frame_now[ip_start+25]};
    for (int i = 0; i < 8; i++) begin
      frame_session[63-8*i-:8] = frame_now[ip_start+28+i];
      frame_first[63-8*i-:8]   = frame_now[ip_start+36+i];
    end
    frame_count = {frame_now[ip_start+44], frame_now[ip_start+45]};
    frame_src_port = {frame_now[ip_start+20], frame_now[ip_start+21]};
  end

  // requests in the order their frames leave
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_queue.delete();
    end else begin
      if (beat_done && tx_mac_tlast && (request_queue.size() != 0)) begin
        void'(request_queue.pop_front());
      end
      if (request_taken) begin
        request_queue.push_back('{rec_tx_req, csr_cfg.recov_port_base + 16'(rec_tx_req.feed)});
      end
    end
  end

  always_comb begin
    request_head = '0;
    if (request_queue.size() != 0) begin
      request_head = request_queue[0];
    end
  end

  // stream rules
  a_hold_under_backpressure :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_mac_tvalid && !mac_tx_tready |=> tx_mac_tvalid && $stable(
      tx_mac_tdata
  ) && $stable(
      tx_mac_tkeep
  ) && $stable(
      tx_mac_tlast
  ));

  a_keep_full_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_mac_tvalid && !tx_mac_tlast |-> tx_mac_tkeep == '1);

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_mac_tvalid && tx_mac_tlast |-> (tx_mac_tkeep == 8'h0F) || (tx_mac_tkeep == 8'hFF));

  a_eight_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_done |-> (tx_mac_tlast == (beat_count_q == FRAME_BEATS - 1)));

  // the next request is taken only after the last beat of a frame has left
  a_frame_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) (frames_open_q >= 0) && (frames_open_q <= 1));

  a_take_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) request_taken |-> !tx_mac_tvalid);

  a_first_beat_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) request_taken |-> ##2 tx_mac_tvalid);

  a_no_frame_without_request :
  assert property (@(posedge clk) disable iff (!rst_n) tx_mac_tvalid |-> frames_open_q >= 1);

  a_quiet_in_reset :
  assert property (@(posedge clk) armed_q && !rst_n |-> !tx_mac_tvalid && !tx_rec_ready);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tx_mac_tvalid, tx_rec_ready}
  ) && (!tx_mac_tvalid || !$isunknown(
      {tx_mac_tdata, tx_mac_tkeep, tx_mac_tlast}
  )));

  // ipv4 header of every frame
  a_ip_checksum :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_done && tx_mac_tlast |-> ip_sum[15:0] == 16'hFFFF);

  a_lengths :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_done && tx_mac_tlast |-> (ip_total_len == 16'd46) && (udp_len == 16'd26) &&
      (tx_mac_tkeep == (frame_tagged ? 8'hFF : 8'h0F)));

  a_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_done && tx_mac_tlast |-> (frame_session == 64'(request_head.request.session)) &&
      (frame_first == 64'(request_head.request.first)) &&
      (frame_count == request_head.request.count) && (frame_src_port == request_head.src_port));

  c_tagged_frame :
  cover property (@(posedge clk) disable iff (!rst_n) beat_done && tx_mac_tlast && frame_tagged);

  c_backpressure_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
    tx_mac_tvalid && !mac_tx_tready && !tx_mac_tlast);

endmodule

bind jfh_req_tx jfh_req_tx_chk u_req_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_cfg(csr_cfg),
    .rec_tx_valid(rec_tx_valid),
    .rec_tx_req(rec_tx_req),
    .tx_rec_ready(tx_rec_ready),
    .tx_mac_tdata(tx_mac_tdata),
    .tx_mac_tkeep(tx_mac_tkeep),
    .tx_mac_tlast(tx_mac_tlast),
    .tx_mac_tvalid(tx_mac_tvalid),
    .mac_tx_tready(mac_tx_tready)
);
