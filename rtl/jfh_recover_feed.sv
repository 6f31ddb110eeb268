module jfh_recover_feed
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the filter and quota fields belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_feed_cfg_t               csr_feed_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        csr_feed_clear,
    input logic          [        1:0] csr_pair_line_enable,
    input logic          [TIMER_W-1:0] csr_timeout_cycles,

    // the view carries feed state that recovery does not need
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_feed_view_t arb_feed_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input jfh_hole_evt_t  arb_rec_hole_evt,

    output logic feed_pick_request,
    input  logic pick_feed_grant,
    output logic feed_send_active,
    input  logic tx_feed_accept,
    output logic feed_loss_request,

    output jfh_rec_evt_t feed_csr_evt
);

  localparam int RETRY_W = 4;
  localparam int LOST_PENDING_W = HOLE_CNT_W + 2;

  typedef enum logic [2:0] {
    PHASE_IDLE  = 3'd0,
    PHASE_HOLD  = 3'd1,
    PHASE_READY = 3'd2,
    PHASE_SEND  = 3'd3,
    PHASE_WAIT  = 3'd4,
    PHASE_LOSS  = 3'd5
  } phase_e;

  phase_e phase_q;
  phase_e phase_d;
  seq_t hole_end_q;
  logic epoch_q;
  logic [RETRY_W-1:0] retries_left_q;
  logic [RETRY_W-1:0] retries_left_d;
  logic [TIMER_W-1:0] timer_q;
  logic [TIMER_W-1:0] timer_load_value;
  logic timer_load;
  logic timer_run;
  logic timer_expired;
  logic lines_passed_s0;
  logic lines_passed_s1_q;
  logic [1:0] line_passed;
  logic feed_active;
  logic head_valid;
  logic head_same;
  logic head_new;
  logic track_enable;
  logic lose_now;
  logic [LOST_PENDING_W-1:0] lost_pending_q;
  logic [LOST_PENDING_W-1:0] lost_sum;
  logic lost_emit;

  // head gap of the view
  assign feed_active = csr_feed_cfg.enable && arb_feed_view.enabled;
  assign head_valid = feed_active && arb_feed_view.hole_valid;
  assign head_same = (phase_q != PHASE_IDLE) &&
                     (arb_feed_view.hole_end == hole_end_q) &&
                     (arb_feed_view.epoch == epoch_q);
  assign head_new = head_valid && !head_same;

  // jfh_arb marks the head gap lost at a refusal, and a refused frame's hole when it opens
  assign lose_now = arb_feed_view.hole_lose;

  // line progress past the frontier, own stage for the serial compare
  always_comb begin
    for (int line = 0; line < 2; line++) begin
      line_passed[line] = !csr_pair_line_enable[line] ||
                          (arb_feed_view.progress_valid[line] &&
                           seq_before(arb_feed_view.frontier, arb_feed_view.progress[line]));
    end
  end

  assign lines_passed_s0 = &line_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_passed_s1_q <= 1'b0;
    end else begin
      lines_passed_s1_q <= lines_passed_s0;
    end
  end

  // life cycle
  // a timer loaded with L cycles expires L + 1 cycles after the view showed its cause, so it
  // never runs short of the configured time
  assign timer_expired = (timer_q == '0);

  always_comb begin
    phase_d = phase_q;
    retries_left_d = retries_left_q;
    timer_load = 1'b0;
    timer_load_value = TIMER_W'(csr_feed_cfg.hold_cycles);
    if (!head_valid) begin
      phase_d = PHASE_IDLE;
    end else if (head_new) begin
      phase_d = lose_now ? PHASE_LOSS : PHASE_HOLD;
      retries_left_d = csr_feed_cfg.retries;
      timer_load = 1'b1;
    end else begin
      unique case (phase_q)
        PHASE_HOLD: begin
          if (lose_now) begin
            phase_d = PHASE_LOSS;
          end else if (lines_passed_s1_q || timer_expired) begin
            phase_d = PHASE_READY;
          end
        end
        PHASE_READY: begin
          if (lose_now) begin
            phase_d = PHASE_LOSS;
          end else if (pick_feed_grant) begin
            phase_d = PHASE_SEND;
          end
        end
        PHASE_SEND: begin
          if (lose_now) begin
            phase_d = PHASE_LOSS;
          end else if (tx_feed_accept) begin
            phase_d = PHASE_WAIT;
            timer_load = 1'b1;
            timer_load_value = csr_timeout_cycles;
          end
        end
        PHASE_WAIT: begin
          if (lose_now) begin
            phase_d = PHASE_LOSS;
          end else if (timer_expired) begin
            if (retries_left_q != '0) begin
              phase_d = PHASE_READY;
              retries_left_d = retries_left_q - 1'b1;
            end else begin
              phase_d = PHASE_LOSS;
            end
          end
        end
        default: begin
          phase_d = phase_q;
        end
      endcase
    end
    if (csr_feed_clear) begin
      phase_d = PHASE_IDLE;
    end
  end

  assign track_enable = head_new;
  assign timer_run = ((phase_q == PHASE_HOLD) || (phase_q == PHASE_WAIT)) && !timer_expired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
      retries_left_q <= '0;
      timer_q <= '0;
      hole_end_q <= '0;
      epoch_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      retries_left_q <= retries_left_d;
      if (timer_load) begin
        timer_q <= timer_load_value;
      end else if (timer_run) begin
        timer_q <= timer_q - 1'b1;
      end
      if (track_enable) begin
        hole_end_q <= arb_feed_view.hole_end;
        epoch_q <= arb_feed_view.epoch;
      end
    end
  end

  // requests to the picks
  assign feed_pick_request = (phase_q == PHASE_READY);
  assign feed_send_active = (phase_q == PHASE_SEND);

  // A loss is offered while the view shows its hole with the head lock free. The gap stays in
  // the loss phase until jfh_arb has popped it, which shows in the view a cycle after the take,
  // so a declaration that jfh_arb dropped as stale is offered again with a fresh tag.
  assign feed_loss_request = (phase_q == PHASE_LOSS) && head_valid && head_same &&
                             !arb_feed_view.head_locked;

  // counter events
  // jfh_arb counts every loss it applies among the dropped holes, which wait in a pending count
  // because the event struct carries one loss per cycle
  assign lost_sum = lost_pending_q + LOST_PENDING_W'(arb_rec_hole_evt.dropped);
  assign lost_emit = (lost_sum != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_pending_q <= '0;
      feed_csr_evt   <= '0;
    end else begin
      if (csr_feed_clear) begin
        lost_pending_q <= '0;
      end else begin
        lost_pending_q <= lost_sum - LOST_PENDING_W'(lost_emit);
      end
      feed_csr_evt.gap <= arb_rec_hole_evt.opened;
      feed_csr_evt.request <= tx_feed_accept;
      feed_csr_evt.recovered <= arb_rec_hole_evt.filled;
      feed_csr_evt.lost <= lost_emit;
    end
  end

endmodule
