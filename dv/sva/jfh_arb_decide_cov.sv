module jfh_arb_decide_cov
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
#(
    parameter bit RECOVERY = 1'b0,
    localparam int NL = RECOVERY ? 1 : 2
) (
    input logic clk,
    input logic rst_n,

    input logic          fire,
    input logic          pick,
    input logic [NL-1:0] cand_retry,

    input logic           valid_s2,
    input logic           line_s2,
    input jfh_arb_class_e klass_s2,

    input logic          valid_s3,
    input logic          line_s3,
    input logic          done_s3,
    input logic          defer_s3,
    input jfh_arb_kind_e kind_s3
);

  typedef enum int {
    KIND_LINE_A   = 0,
    KIND_LINE_B   = 1,
    KIND_RECOVERY = 2
  } line_kind_e;

  typedef enum int {
    OUTCOME_DEFER   = 0,
    OUTCOME_REPLAY  = 1,
    OUTCOME_DISCARD = 2
  } outcome_e;

  logic retry_s2_q;
  logic retry_s3_q;

  // the values go in as arguments, because a covergroup of a module with several instances
  // otherwise reads the variables of one instance only

  // the live rules, by line of the pair
  covergroup cg_live_rule with function sample (
      line_kind_e sample_line_kind, jfh_arb_class_e sample_class
  );
    cp_line: coverpoint sample_line_kind {bins line_a = {KIND_LINE_A}; bins line_b = {KIND_LINE_B};}
    cp_rule: coverpoint sample_class {
      bins drop = {CLASS_DROP};
      bins defer = {CLASS_DEFER};
      bins duplicate = {CLASS_DUP};
      bins adopt_beat = {CLASS_ADOPT_BEAT};
      bins session = {CLASS_SESSION};
      bins beat = {CLASS_BEAT};
      bins in_order = {CLASS_IN_ORDER};
      bins fill = {CLASS_FILL};
      bins append = {CLASS_APPEND};
    }
    cx_line_rule: cross cp_line, cp_rule;
  endgroup

  // the recovery line takes fills of the head gap only
  covergroup cg_recovery_rule with function sample (jfh_arb_class_e sample_class);
    cp_rule: coverpoint sample_class {
      bins drop = {CLASS_DROP};
      bins defer = {CLASS_DEFER};
      bins duplicate = {CLASS_DUP};
      bins fill = {CLASS_FILL};
    }
  endgroup

  covergroup cg_deferred with function sample (
      line_kind_e sample_line_kind, outcome_e sample_outcome
  );
    cp_line: coverpoint sample_line_kind {
      bins line_a = {KIND_LINE_A}; bins line_b = {KIND_LINE_B}; bins recovery = {KIND_RECOVERY};
    }
    cp_outcome: coverpoint sample_outcome {
      bins defer = {OUTCOME_DEFER};
      bins replay = {OUTCOME_REPLAY};
      bins discard = {OUTCOME_DISCARD};
    }
    cx_line_outcome: cross cp_line, cp_outcome;
  endgroup

  cg_live_rule live_rule_cov;
  cg_recovery_rule recovery_rule_cov;
  cg_deferred deferred_cov = new;

  initial begin
    if (RECOVERY) begin
      recovery_rule_cov = new;
    end else begin
      live_rule_cov = new;
    end
  end

  // a retried candidate is a deferred copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_s2_q <= 1'b0;
      retry_s3_q <= 1'b0;
    end else begin
      retry_s2_q <= fire && cand_retry[NL==1?0 : pick];
      retry_s3_q <= retry_s2_q;
    end
  end

  function automatic line_kind_e kind_of(input logic line);
    return RECOVERY ? KIND_RECOVERY : line ? KIND_LINE_B : KIND_LINE_A;
  endfunction

  always @(posedge clk) begin
    if (rst_n && valid_s2) begin
      if (RECOVERY) begin
        recovery_rule_cov.sample(klass_s2);
      end else begin
        live_rule_cov.sample(kind_of(line_s2), klass_s2);
      end
    end
    if (rst_n && valid_s3 && (defer_s3 || (done_s3 && retry_s3_q))) begin
      deferred_cov.sample(
          kind_of(line_s3),
          defer_s3 ? OUTCOME_DEFER : (kind_s3 == KIND_DROP) ? OUTCOME_DISCARD : OUTCOME_REPLAY);
    end
  end

endmodule

bind jfh_arb_lane jfh_arb_decide_cov #(
    .RECOVERY(RECOVERY)
) u_decide_cov (
    .clk(clk),
    .rst_n(rst_n),
    .fire(fire),
    .pick(pick),
    .cand_retry(cand_retry),
    .valid_s2(u_decide.valid_s2_q),
    .line_s2(u_decide.line_s2_q),
    .klass_s2(u_decide.klass),
    .valid_s3(valid_s3),
    .line_s3(line_s3),
    .done_s3(done_s3),
    .defer_s3(defer_s3),
    .kind_s3(kind_s3)
);
