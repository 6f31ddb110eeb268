module jfh_recover_feed_cov
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lose_now,
    input logic csr_feed_clear,
    input jfh_feed_cfg_t csr_feed_cfg,
    input jfh_hole_evt_t arb_rec_hole_evt,
    input logic [2:0] phase_q,
    input logic [3:0] retries_left_q
);

  localparam logic [2:0] PHASE_READY = 3'd2;
  localparam logic [2:0] PHASE_WAIT = 3'd4;
  localparam logic [2:0] PHASE_LOSS = 3'd5;

  logic [2:0] phase_prev_q;
  logic [3:0] retries_prev_q;
  logic pressure_prev_q;
  logic [HOLE_CNT_W-1:0] dropped_q;
  logic enable_prev_q;
  logic clear_prev_q;
  logic retry;
  logic loss_retries;
  logic loss_pressure;
  logic loss_session;
  logic loss_disable;

  // the bins compare the last two phases, so they hold whichever side of the
  // clock edge the covergroup samples on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_prev_q <= '0;
      retries_prev_q <= '0;
      pressure_prev_q <= 1'b0;
      dropped_q <= '0;
      enable_prev_q <= 1'b0;
      clear_prev_q <= 1'b0;
    end else begin
      phase_prev_q <= phase_q;
      retries_prev_q <= retries_left_q;
      pressure_prev_q <= lose_now;
      dropped_q <= arb_rec_hole_evt.dropped;
      enable_prev_q <= csr_feed_cfg.enable;
      clear_prev_q <= csr_feed_clear;
    end
  end

  assign retry = (phase_prev_q == PHASE_WAIT) && (phase_q == PHASE_READY);
  assign loss_retries = (phase_prev_q == PHASE_WAIT) && (phase_q == PHASE_LOSS) &&
                        (retries_prev_q == '0) && !pressure_prev_q;
  assign loss_pressure = (phase_prev_q != PHASE_LOSS) && (phase_q == PHASE_LOSS) && pressure_prev_q;
  assign loss_session = (dropped_q != '0) && enable_prev_q && !clear_prev_q;
  assign loss_disable = (dropped_q != '0) && !enable_prev_q;

  // the values go in as arguments: a covergroup of a module with several instances would
  // otherwise read the signals of one instance only
  covergroup cg_gap_end with function sample (
      logic retry_seen,
      logic retries_seen,
      logic pressure_seen,
      logic session_seen,
      logic disable_seen
  );
    cp_retry: coverpoint retry_seen {bins retry = {1'b1};}
    cp_loss_retries: coverpoint retries_seen {bins by_retries = {1'b1};}
    cp_loss_pressure: coverpoint pressure_seen {bins by_pressure = {1'b1};}
    cp_loss_session: coverpoint session_seen {bins by_session_change = {1'b1};}
    cp_loss_disable: coverpoint disable_seen {bins by_disable = {1'b1};}
  endgroup

  cg_gap_end gap_end_cov = new;

  always @(posedge clk) begin
    if (rst_n) begin
      gap_end_cov.sample(retry, loss_retries, loss_pressure, loss_session, loss_disable);
    end
  end

endmodule

bind jfh_recover_feed jfh_recover_feed_cov u_recover_feed_cov (
    .clk(clk),
    .rst_n(rst_n),
    .lose_now(lose_now),
    .csr_feed_clear(csr_feed_clear),
    .csr_feed_cfg(csr_feed_cfg),
    .arb_rec_hole_evt(arb_rec_hole_evt),
    .phase_q(phase_q),
    .retries_left_q(retries_left_q)
);
