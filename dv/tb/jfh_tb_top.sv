module jfh_tb_top;
  import jfh_pkg::*;
  import jfh_tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  logic clk;
  jfh_tb_if tb_if (.clk(clk));

  // 390.625 MHz
  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  jfh_top u_jfh_top (
      .clk           (clk),
      .rst_n         (tb_if.rst_n),
      .ptp_fh_time   (tb_if.ptp_fh_time),
      .apb_fh_psel   (tb_if.apb_fh_psel),
      .apb_fh_penable(tb_if.apb_fh_penable),
      .apb_fh_pwrite (tb_if.apb_fh_pwrite),
      .apb_fh_paddr  (tb_if.apb_fh_paddr),
      .apb_fh_pwdata (tb_if.apb_fh_pwdata),
      .apb_fh_pstrb  (tb_if.apb_fh_pstrb),
      .apb_fh_pprot  (tb_if.apb_fh_pprot),
      .fh_apb_prdata (tb_if.fh_apb_prdata),
      .fh_apb_pready (tb_if.fh_apb_pready),
      .fh_apb_pslverr(tb_if.fh_apb_pslverr),
      .mac_fh_tdata  (tb_if.mac_fh_tdata),
      .mac_fh_tkeep  (tb_if.mac_fh_tkeep),
      .mac_fh_tlast  (tb_if.mac_fh_tlast),
      .mac_fh_tuser  (tb_if.mac_fh_tuser),
      .mac_fh_tvalid (tb_if.mac_fh_tvalid),
      .fh_mac_tready (tb_if.fh_mac_tready),
      .fh_app_tdata  (tb_if.fh_app_tdata),
      .fh_app_tkeep  (tb_if.fh_app_tkeep),
      .fh_app_tlast  (tb_if.fh_app_tlast),
      .fh_app_tuser  (tb_if.fh_app_tuser),
      .fh_app_tvalid (tb_if.fh_app_tvalid),
      .app_fh_tready (tb_if.app_fh_tready),
      .fh_req_tdata  (tb_if.fh_req_tdata),
      .fh_req_tkeep  (tb_if.fh_req_tkeep),
      .fh_req_tlast  (tb_if.fh_req_tlast),
      .fh_req_tvalid (tb_if.fh_req_tvalid),
      .req_fh_tready (tb_if.req_fh_tready)
  );

  initial begin
    jfh_env env;
    jfh_tests tests;
    string name;
    int seed;
    longint limit;

    if (!$value$plusargs("test=%s", name)) name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", limit)) limit = 3000000;
    void'($urandom(seed));
    env   = new(tb_if);
    tests = new(env);
    fork
      env.run();
      begin
        tests.run(name);
      end
      begin
        while (cycle < limit) @(negedge clk);
        fail($sformatf("test %s did not finish within %0d cycles", name, limit));
      end
    join_any
    if (errors == 0) $display("TEST %s PASSED (%0d cycles)", name, cycle);
    else $display("TEST %s FAILED with %0d errors (%0d cycles)", name, errors, cycle);
    $finish;
  end
endmodule
