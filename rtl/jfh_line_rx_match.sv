module jfh_line_rx_match
  import jfh_pkg::*;
#(
    parameter int LINE = 0,
    parameter bit RECOVERY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // live lines use the feed table only, the recovery line also local_ip and recov_port_base
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_global_cfg_t csr_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg,

    input logic        parse_match_valid,
    input logic [31:0] parse_match_ip,
    input logic [15:0] parse_match_port,

    output logic  match_parse_hit,
    output logic  match_parse_matched,
    output feed_t match_parse_feed
);

  // addresses are compared when they arrive, enable and pair in the cycle of use

  localparam pair_t LinePair = pair_t'(LINE / 2);

  logic [NFEEDS-1:0] eligible;
  logic [NFEEDS-1:0] address_s0;
  logic [NFEEDS-1:0] address_s1_q;
  logic [NFEEDS-1:0] hit_s1;
  feed_t feed_s1;
  logic [15:0] port_offset;

  // compare against every feed
  assign port_offset = parse_match_port - csr_cfg.recov_port_base;

  always_comb begin
    address_s0 = '0;
    for (int f = 0; f < NFEEDS; f++) begin
      eligible[f] = csr_feed_cfg[f].enable && (RECOVERY || (csr_feed_cfg[f].pair == LinePair));
      if (RECOVERY) begin
        address_s0[f] = (parse_match_ip == csr_cfg.local_ip) && (port_offset == 16'(f));
      end else begin
        address_s0[f] = (parse_match_ip == csr_feed_cfg[f].group) &&
            (parse_match_port == csr_feed_cfg[f].port);
      end
    end
  end

  assign match_parse_hit = |(address_s0 & eligible);
  assign hit_s1 = address_s1_q & eligible;

  // lowest feed index wins
  always_comb begin
    feed_s1 = '0;
    for (int f = NFEEDS - 1; f >= 0; f--) begin
      if (hit_s1[f]) begin
        feed_s1 = feed_t'(f);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_s1_q <= '0;
    end else if (parse_match_valid) begin
      address_s1_q <= address_s0;
    end
  end

  assign match_parse_matched = |hit_s1;
  assign match_parse_feed = feed_s1;

endmodule
