module jfh_recover_feed_cov
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic gb_rec_pressure,
    input logic csr_feed_clear,
    input jfh_feed_cfg_t csr_feed_cfg,
    input jfh_hole_evt_t arb_rec_hole_evt,
    input logic [2:0] phase_q,
    input logic [2:0] phase_d,
    input logic [3:0] retries_left_q,
    input logic timer_expired
);

  localparam logic [2:0] PHASE_READY = 3'd2;
  localparam logic [2:0] PHASE_WAIT = 3'd4;
  localparam logic [2:0] PHASE_LOSS = 3'd5;

  logic retry;
  logic loss_retries;
  logic loss_pressure;
  logic loss_session;
  logic loss_disable;

  assign retry = (phase_q == PHASE_WAIT) && (phase_d == PHASE_READY);
  assign loss_retries = (phase_q == PHASE_WAIT) && timer_expired && (retries_left_q == '0) &&
                        !gb_rec_pressure && (phase_d == PHASE_LOSS);
  assign loss_pressure = gb_rec_pressure && (phase_q != PHASE_LOSS) && (phase_d == PHASE_LOSS);
  assign loss_session = (arb_rec_hole_evt.dropped != '0) && csr_feed_cfg.enable && !csr_feed_clear;
  assign loss_disable = (arb_rec_hole_evt.dropped != '0) && !csr_feed_cfg.enable;

  covergroup cg_gap_end @(posedge clk iff rst_n);
    cp_retry: coverpoint retry {bins retry = {1'b1};}
    cp_loss_retries: coverpoint loss_retries {bins by_retries = {1'b1};}
    cp_loss_pressure: coverpoint loss_pressure {bins by_pressure = {1'b1};}
    cp_loss_session: coverpoint loss_session {bins by_session_change = {1'b1};}
    cp_loss_disable: coverpoint loss_disable {bins by_disable = {1'b1};}
  endgroup

  cg_gap_end gap_end_cov = new;

endmodule

bind jfh_recover_feed jfh_recover_feed_cov u_recover_feed_cov (
    .clk(clk),
    .rst_n(rst_n),
    .gb_rec_pressure(gb_rec_pressure),
    .csr_feed_clear(csr_feed_clear),
    .csr_feed_cfg(csr_feed_cfg),
    .arb_rec_hole_evt(arb_rec_hole_evt),
    .phase_q(phase_q),
    .phase_d(phase_d),
    .retries_left_q(retries_left_q),
    .timer_expired(timer_expired)
);
