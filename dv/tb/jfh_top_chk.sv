module jfh_top_chk
  import jfh_pkg::*;
  import jfh_reg_pkg::ADDR_W;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic          [  TS_W-1:0]             ptp_fh_time,
    input logic                                   apb_fh_psel,
    input logic                                   apb_fh_penable,
    input logic                                   apb_fh_pwrite,
    input logic          [ADDR_W-1:0]             apb_fh_paddr,
    input logic          [      31:0]             apb_fh_pwdata,
    input logic          [       3:0]             apb_fh_pstrb,
    input logic          [       2:0]             apb_fh_pprot,
    input logic          [      31:0]             fh_apb_prdata,
    input logic                                   fh_apb_pready,
    input logic                                   fh_apb_pslverr,
    input logic          [   NRX-1:0][WORD_W-1:0] mac_fh_tdata,
    input logic          [   NRX-1:0][KEEP_W-1:0] mac_fh_tkeep,
    input logic          [   NRX-1:0]             mac_fh_tlast,
    input logic          [   NRX-1:0]             mac_fh_tuser,
    input logic          [   NRX-1:0]             mac_fh_tvalid,
    input logic          [   NRX-1:0]             fh_mac_tready,
    input logic          [NPAIRS-1:0][WORD_W-1:0] fh_app_tdata,
    input logic          [NPAIRS-1:0][KEEP_W-1:0] fh_app_tkeep,
    input logic          [NPAIRS-1:0]             fh_app_tlast,
    input jfh_out_user_t [NPAIRS-1:0]             fh_app_tuser,
    input logic          [NPAIRS-1:0]             fh_app_tvalid,
    input logic          [NPAIRS-1:0]             app_fh_tready,
    input logic          [WORD_W-1:0]             fh_req_tdata,
    input logic          [KEEP_W-1:0]             fh_req_tkeep,
    input logic                                   fh_req_tlast,
    input logic                                   fh_req_tvalid,
    input logic                                   req_fh_tready
);

  // assertions are disabled by the same reset that clears the checker flops
  /* verilator lint_off SYNCASYNCNET */

  // the block leaves reset two rising edges after rst_n rises
  logic [1:0] rst_n_q;
  logic       out_of_reset;
  logic       reset_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_q <= '0;
    end else begin
      rst_n_q <= {rst_n_q[0], 1'b1};
    end
  end

  assign out_of_reset = rst_n_q[1];

  // from random initial state an internal reset net may start low and never fall, so its flops
  // clear at the first rising edge in reset; reset checks start one edge into the first reset
  initial reset_seen_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  // record beats, per pair
  logic [NPAIRS-1:0] app_inside_record_q;
  jfh_out_user_t [NPAIRS-1:0] app_record_user_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_inside_record_q <= '0;
    end else begin
      for (int p = 0; p < NPAIRS; p++) begin
        if (fh_app_tvalid[p] && app_fh_tready[p]) begin
          app_inside_record_q[p] <= !fh_app_tlast[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NPAIRS; p++) begin
      if (fh_app_tvalid[p] && app_fh_tready[p]) begin
        app_record_user_q[p] <= fh_app_tuser[p];
      end
    end
  end

  function automatic logic keep_ok(input logic [KEEP_W-1:0] keep, input logic last);
    logic [KEEP_W:0] plus_one;
    plus_one = {1'b0, keep} + 1'b1;
    if (!last) return keep == '1;
    return (keep != '0) && ((plus_one & {1'b0, keep}) == '0);
  endfunction

  // quiet outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen_q && !out_of_reset |-> !fh_req_tvalid && !fh_apb_pready
      && fh_mac_tready == '0)
  else $error("jfh_top_chk: output active in reset");

  // ingress never stalls, reported once per drop
  a_mac_ready_first :
  assert property (@(posedge clk) out_of_reset && !$past(out_of_reset) |-> fh_mac_tready == '1)
  else $error("jfh_top_chk: fh_mac_tready low in the first cycle after reset (%b)", fh_mac_tready);

  a_mac_ready_kept :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && $past(
      out_of_reset
  ) && $past(
      fh_mac_tready
  ) == '1 |-> fh_mac_tready == '1)
  else $error("jfh_top_chk: fh_mac_tready dropped out of reset (%b)", fh_mac_tready);

  // apb4 without wait states; an access set up in reset may wait in the first cycle after it,
  // because the register reference lets it complete in the second
  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && $past(out_of_reset) && apb_fh_psel && apb_fh_penable |-> fh_apb_pready)
  else $error("jfh_top_chk: apb wait state");

  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) apb_fh_penable |-> apb_fh_psel)
  else $error("jfh_top_chk: penable without psel");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> !$isunknown(
      {fh_apb_pready, fh_req_tvalid, fh_app_tvalid, fh_mac_tready}
  ))
  else $error("jfh_top_chk: unknown control output");

  a_apb_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_fh_psel && apb_fh_penable && fh_apb_pready |-> !$isunknown(
      {fh_apb_prdata, fh_apb_pslverr}
  ))
  else $error("jfh_top_chk: unknown apb read data");

  // request stream
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fh_req_tvalid && !req_fh_tready |=> fh_req_tvalid
      && $stable(
      fh_req_tdata
  ) && $stable(
      fh_req_tkeep
  ) && $stable(
      fh_req_tlast
  ))
  else $error("jfh_top_chk: request beat changed before transfer");

  a_req_keep :
  assert property (@(posedge clk) disable iff (!rst_n) fh_req_tvalid |-> keep_ok(
      fh_req_tkeep, fh_req_tlast
  ))
  else $error("jfh_top_chk: request tkeep %b", fh_req_tkeep);

  // record streams
  for (genvar p = 0; p < NPAIRS; p++) begin : g_pair
    a_app_quiet :
    assert property (@(posedge clk) reset_seen_q && !out_of_reset |-> !fh_app_tvalid[p])
    else $error("jfh_top_chk: pair %0d record valid in reset", p);

    a_app_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        fh_app_tvalid[p] && !app_fh_tready[p] |=> fh_app_tvalid[p]
        && $stable(
        fh_app_tdata[p]
    ) && $stable(
        fh_app_tkeep[p]
    ) && $stable(
        fh_app_tlast[p]
    ) && $stable(
        fh_app_tuser[p]
    ))
    else $error("jfh_top_chk: pair %0d beat changed before transfer", p);

    a_app_keep :
    assert property (@(posedge clk) disable iff (!rst_n) fh_app_tvalid[p] |-> keep_ok(
        fh_app_tkeep[p], fh_app_tlast[p]
    ))
    else $error("jfh_top_chk: pair %0d tkeep %b", p, fh_app_tkeep[p]);

    a_app_user_constant :
    assert property (@(posedge clk) disable iff (!rst_n)
        fh_app_tvalid[p] && app_inside_record_q[p] |-> fh_app_tuser[p] == app_record_user_q[p])
    else $error("jfh_top_chk: pair %0d tuser changed inside a record", p);

    a_app_single_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        fh_app_tvalid[p] && fh_app_tuser[p].kind != REC_MSG |-> fh_app_tlast[p]
        && fh_app_tkeep[p] == '1)
    else $error("jfh_top_chk: pair %0d END, GAP or SES longer than a beat", p);
  end

  // the testbench side
  for (genvar i = 0; i < NRX; i++) begin : g_line
    a_mac_keep :
    assert property (@(posedge clk) disable iff (!rst_n) mac_fh_tvalid[i] |-> keep_ok(
        mac_fh_tkeep[i], mac_fh_tlast[i]
    ))
    else $error("jfh_top_chk: line %0d tkeep %b", i, mac_fh_tkeep[i]);
  end

  wire unused_ok = &{1'b0, ptp_fh_time, apb_fh_pwrite, apb_fh_paddr, apb_fh_pwdata, apb_fh_pstrb,
                     apb_fh_pprot, mac_fh_tdata, mac_fh_tuser, fh_app_tdata, fh_req_tdata,
                     apb_fh_psel};

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jfh_top jfh_top_chk u_jfh_top_chk (.*);
