module jfh_csr_tb
  import jfh_pkg::*;
  import jfh_reg_pkg::*;
();

  localparam int COUNTER_BITS = 48;
  localparam logic [COUNTER_BITS-1:0] COUNTER_MASK = '1;
  localparam int LINE_COUNTERS = 6;
  localparam int FEED_COUNTERS = 4;
  localparam int LINE_OFFSET[LINE_COUNTERS] = '{
      LINE_FRAMES,
      LINE_DUPLICATES,
      LINE_TRIMMED,
      LINE_FCS_ABORTS,
      LINE_MALFORMED,
      LINE_OVERFLOWS
  };
  localparam int FEED_OFFSET[FEED_COUNTERS] = '{
      FEED_GAPS,
      FEED_REQUESTS,
      FEED_RECOVERED,
      FEED_LOST
  };
  localparam int FLOOR_EXPECTED = (NFEEDS * 16 * 2 <= NPAGES) ? 16 : NPAGES / (2 * NFEEDS);

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  jfh_global_cfg_t csr_cfg;
  jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg;
  logic [NFEEDS-1:0] csr_feed_clear;
  logic [NRX-1:0] csr_line_enable;

  jfh_rx_evt_t [NRX-1:0] rx_evt;
  jfh_arb_evt_t [NRX-1:0] arb_evt;
  jfh_rec_evt_t [NFEEDS-1:0] rec_evt;
  jfh_feed_view_t [NFEEDS-1:0] view;
  logic [NFEEDS-1:0] gb_busy;
  logic [PAGE_W:0] free_pages;
  logic [PAGE_W:0] pool_pages;

  int errors;
  int checks;
  int clear_pulses[NFEEDS];
  longint unsigned line_expected[NRX][LINE_COUNTERS];
  longint unsigned feed_expected[NFEEDS][FEED_COUNTERS];

  jfh_csr u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_csr_psel(psel),
      .apb_csr_penable(penable),
      .apb_csr_pwrite(pwrite),
      .apb_csr_paddr(paddr),
      .apb_csr_pwdata(pwdata),
      .apb_csr_pstrb(pstrb),
      .apb_csr_pprot(pprot),
      .csr_apb_prdata(prdata),
      .csr_apb_pready(pready),
      .csr_apb_pslverr(pslverr),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .csr_line_enable(csr_line_enable),
      .rx_csr_evt(rx_evt),
      .arb_csr_evt(arb_evt),
      .rec_csr_evt(rec_evt),
      .arb_feed_view(view),
      .gb_csr_feed_busy(gb_busy),
      .gb_csr_free_pages(free_pages),
      .gb_csr_pool_pages(pool_pages)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // clear pulse monitor
  always @(posedge clk) begin
    for (int f = 0; f < NFEEDS; f++) begin
      if (csr_feed_clear[f]) begin
        clear_pulses[f]++;
      end
    end
  end

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("error: %s", what);
    end
  endfunction

  function automatic string build_name();
    return (NLINES == 16) ? "large" : (NLINES == 4) ? "small" : "proof";
  endfunction

  function automatic logic [ADDR_W-1:0] line_addr(input int line, input int offset);
    return ADDR_W'(int'(LINE_BASE) + line * LINE_STRIDE + offset);
  endfunction

  function automatic logic [ADDR_W-1:0] feed_addr(input int feed, input int offset);
    return ADDR_W'(int'(FEED_BASE) + feed * FEED_STRIDE + offset);
  endfunction

  function automatic logic [31:0] ctrl_value(input int enable, input int pair, input int retries,
                                             input int quota, input int hold);
    return (32'(enable) << CTRL_ENABLE_BIT) | (32'(pair) << CTRL_PAIR_LSB) |
        (32'(retries) << CTRL_RETRIES_LSB) | (32'(quota) << CTRL_QUOTA_LSB) |
        (32'(hold) << CTRL_HOLD_LSB);
  endfunction

  // apb master, driving on the falling edge
  task automatic apb(input logic write, input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_expect(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                              input logic expect_error, input string what,
                              input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, strobe, rdata, error);
    check(
        error == expect_error, $sformatf(
        "%s: write 0x%04x = 0x%08x pslverr %0d, expected %0d", what, addr, data, error, expect_error
        ));
  endtask

  task automatic read_expect(input logic [ADDR_W-1:0] addr, input logic [31:0] value,
                             input logic expect_error, input string what);
    logic [31:0] rdata;
    logic error;
    apb(1'b0, addr, 32'h0, 4'h0, rdata, error);
    check(error == expect_error, $sformatf(
          "%s: read 0x%04x pslverr %0d, expected %0d", what, addr, error, expect_error));
    check(rdata == value, $sformatf(
          "%s: read 0x%04x = 0x%08x, expected 0x%08x", what, addr, rdata, value));
  endtask

  task automatic read_counter(input logic [ADDR_W-1:0] addr, input longint unsigned value,
                              input string what);
    read_expect(addr, value[31:0], 1'b0, {what, " lo"});
    read_expect(addr + 4, 32'(value[47:32]), 1'b0, {what, " hi"});
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    idle(3);
    check(!pready, "pready low in reset");
    rst_n = 1'b1;
  endtask

  task automatic drive_events(input int cycles, input bit heavy_trim);
    for (int c = 0; c < cycles; c++) begin
      for (int l = 0; l < NRX; l++) begin
        rx_evt[l].frame = 1'($urandom);
        rx_evt[l].fcs_abort = 1'($urandom);
        rx_evt[l].malformed = 1'($urandom);
        arb_evt[l].duplicate = 1'($urandom);
        arb_evt[l].overflow = 1'($urandom);
        arb_evt[l].trimmed = heavy_trim ? 16'hFFFF : (($urandom % 4 == 0) ? 16'($urandom) : 16'h0);
      end
      for (int f = 0; f < NFEEDS; f++) begin
        rec_evt[f] = 4'($urandom);
      end
      #1;
      for (int l = 0; l < NRX; l++) begin
        line_expected[l][0] += 64'(rx_evt[l].frame);
        line_expected[l][1] += 64'(arb_evt[l].duplicate);
        line_expected[l][2] += 64'(arb_evt[l].trimmed);
        line_expected[l][3] += 64'(rx_evt[l].fcs_abort);
        line_expected[l][4] += 64'(rx_evt[l].malformed);
        line_expected[l][5] += 64'(arb_evt[l].overflow);
      end
      for (int f = 0; f < NFEEDS; f++) begin
        feed_expected[f][0] += 64'(rec_evt[f].gap);
        feed_expected[f][1] += 64'(rec_evt[f].request);
        feed_expected[f][2] += 64'(rec_evt[f].recovered);
        feed_expected[f][3] += 64'(rec_evt[f].lost);
      end
      @(negedge clk);
    end
    rx_evt  = '0;
    arb_evt = '0;
    rec_evt = '0;
    idle(3);
  endtask

  task automatic check_counters(input string what);
    for (int l = 0; l < NRX; l++) begin
      for (int c = 0; c < LINE_COUNTERS; c++) begin
        read_counter(line_addr(l, LINE_OFFSET[c]), line_expected[l][c] & COUNTER_MASK, $sformatf(
                     "%s line %0d counter 0x%02x", what, l, LINE_OFFSET[c]));
      end
    end
    for (int f = 0; f < NFEEDS; f++) begin
      for (int c = 0; c < FEED_COUNTERS; c++) begin
        read_counter(feed_addr(f, FEED_OFFSET[c]), feed_expected[f][c] & COUNTER_MASK, $sformatf(
                     "%s feed %0d counter 0x%02x", what, f, FEED_OFFSET[c]));
      end
    end
  endtask

  task automatic test_reset_values();
    read_expect(REG_ID, ID_VALUE, 1'b0, "ID");
    read_expect(REG_BUILD, 32'(NLINES) | (32'(NFEEDS) << 8) | (32'(NPAGES) << 16), 1'b0, "BUILD");
    read_expect(REG_LOCAL_MAC_LO, 32'h0, 1'b0, "LOCAL_MAC_LO reset");
    read_expect(REG_LOCAL_MAC_HI, 32'h0, 1'b0, "LOCAL_MAC_HI reset");
    read_expect(REG_LOCAL_IP, 32'h0, 1'b0, "LOCAL_IP reset");
    read_expect(REG_SERVER_MAC_LO, 32'h0, 1'b0, "SERVER_MAC_LO reset");
    read_expect(REG_SERVER_MAC_HI, 32'h0, 1'b0, "SERVER_MAC_HI reset");
    read_expect(REG_SERVER_IP, 32'h0, 1'b0, "SERVER_IP reset");
    read_expect(REG_SERVER_PORT, 32'h0, 1'b0, "SERVER_PORT reset");
    read_expect(REG_RECOV_PORT_BASE, 32'h0, 1'b0, "RECOV_PORT_BASE reset");
    read_expect(REG_REQ_VLAN, 32'h0, 1'b0, "REQ_VLAN reset");
    read_expect(REG_RECOV_TIMEOUT, 32'd20000, 1'b0, "RECOV_TIMEOUT reset");
    read_expect(REG_REQ_RATE, 32'h0, 1'b0, "REQ_RATE reset");
    read_expect(REG_REQ_BURST, 32'd4, 1'b0, "REQ_BURST reset");
    read_expect(REG_FLOOR, 32'(FLOOR_EXPECTED), 1'b0, "FLOOR reset");
    read_expect(REG_BUF_STATUS, 32'(free_pages) | (32'(pool_pages) << 16), 1'b0, "BUF_STATUS");
    for (int l = 0; l < NRX; l++) begin
      read_expect(line_addr(l, LINE_CTRL), 32'h1, 1'b0, "LINE_CTRL reset");
      check(csr_line_enable[l], "line enable after reset");
    end
    for (int f = 0; f < NFEEDS; f++) begin
      read_expect(feed_addr(f, FEED_GROUP), 32'h0, 1'b0, "FEED_GROUP reset");
      read_expect(feed_addr(f, FEED_PORT), 32'h0, 1'b0, "FEED_PORT reset");
      read_expect(feed_addr(f, FEED_CTRL), 32'h0, 1'b0, "FEED_CTRL reset");
      check(!csr_feed_cfg[f].enable, "feed disabled after reset");
    end
    check(
        csr_cfg.recov_timeout_ns == 32'd20000 && csr_cfg.req_burst == 8'd4 &&
              csr_cfg.floor_pages == (PAGE_W + 1)'(FLOOR_EXPECTED),
        "csr_cfg reset values");
  endtask

  task automatic test_globals();
    write_expect(REG_LOCAL_MAC_LO, 32'h3344_5566, 1'b0, "LOCAL_MAC_LO");
    write_expect(REG_LOCAL_MAC_HI, 32'hFFFF_0211, 1'b0, "LOCAL_MAC_HI");
    write_expect(REG_LOCAL_IP, 32'h0A00_0001, 1'b0, "LOCAL_IP");
    write_expect(REG_SERVER_MAC_LO, 32'hCCDD_EEFF, 1'b0, "SERVER_MAC_LO");
    write_expect(REG_SERVER_MAC_HI, 32'h0000_AABB, 1'b0, "SERVER_MAC_HI");
    write_expect(REG_SERVER_IP, 32'h0A00_0002, 1'b0, "SERVER_IP");
    write_expect(REG_SERVER_PORT, 32'h1234_5000, 1'b0, "SERVER_PORT");
    write_expect(REG_RECOV_PORT_BASE, 32'h0000_7000, 1'b0, "RECOV_PORT_BASE");
    write_expect(REG_REQ_VLAN, 32'hFFFF_FFFF, 1'b0, "REQ_VLAN");
    write_expect(REG_RECOV_TIMEOUT, 32'd50000, 1'b0, "RECOV_TIMEOUT");
    write_expect(REG_REQ_RATE, 32'h0003_0100, 1'b0, "REQ_RATE");
    write_expect(REG_REQ_BURST, 32'h0000_0108, 1'b0, "REQ_BURST");
    read_expect(REG_LOCAL_MAC_HI, 32'h0000_0211, 1'b0, "LOCAL_MAC_HI readback");
    read_expect(REG_SERVER_PORT, 32'h0000_5000, 1'b0, "SERVER_PORT readback");
    read_expect(REG_REQ_VLAN, 32'h0001_FFFF, 1'b0, "REQ_VLAN readback");
    read_expect(REG_REQ_RATE, 32'h0000_0100, 1'b0, "REQ_RATE readback");
    read_expect(REG_REQ_BURST, 32'h0000_0008, 1'b0, "REQ_BURST readback");
    check(csr_cfg.local_mac == 48'h0211_3344_5566, "local_mac");
    check(csr_cfg.server_mac == 48'hAABB_CCDD_EEFF, "server_mac");
    check(csr_cfg.local_ip == 32'h0A00_0001 && csr_cfg.server_ip == 32'h0A00_0002, "ip");
    check(csr_cfg.server_port == 16'h5000 && csr_cfg.recov_port_base == 16'h7000, "ports");
    check(csr_cfg.req_vlan_enable && csr_cfg.req_vlan_tci == 16'hFFFF, "vlan");
    check(csr_cfg.recov_timeout_ns == 32'd50000, "timeout");
    check(csr_cfg.req_interval == 16'h0100 && csr_cfg.req_burst == 8'h08, "rate");

    // byte strobes
    write_expect(REG_LOCAL_IP, 32'hAABB_CCDD, 1'b0, "LOCAL_IP byte 2", 4'b0100);
    read_expect(REG_LOCAL_IP, 32'h0ABB_0001, 1'b0, "LOCAL_IP after byte write");
    write_expect(REG_RECOV_TIMEOUT, 32'h1111_2222, 1'b0, "RECOV_TIMEOUT upper half", 4'b1100);
    read_expect(REG_RECOV_TIMEOUT, 32'h1111_C350, 1'b0, "RECOV_TIMEOUT after half write");
    write_expect(REG_REQ_VLAN, 32'h0000_0000, 1'b0, "REQ_VLAN no strobes", 4'b0000);
    read_expect(REG_REQ_VLAN, 32'h0001_FFFF, 1'b0, "REQ_VLAN after empty write");

    // read-only and unmapped
    write_expect(REG_ID, 32'h0, 1'b1, "ID is read-only");
    write_expect(REG_BUILD, 32'h0, 1'b1, "BUILD is read-only");
    write_expect(REG_BUF_STATUS, 32'h0, 1'b1, "BUF_STATUS is read-only");
    read_expect(REG_ID, ID_VALUE, 1'b0, "ID after refused write");
    read_expect(REG_BUF_STATUS + 4, 32'h0, 1'b1, "after the global group");
    write_expect(REG_BUF_STATUS + 4, 32'h0, 1'b1, "after the global group");
    read_expect(ADDR_W'(int'(LINE_BASE) - 4), 32'h0, 1'b1, "below the line group");
    read_expect(line_addr(0, LINE_CTRL + 4), 32'h0, 1'b1, "line gap after LINE_CTRL");
    read_expect(line_addr(0, LINE_OVERFLOWS + 8), 32'h0, 1'b1, "line slot tail");
    read_expect(line_addr(NRX, LINE_CTRL), 32'h0, 1'b1, "line slot past NRX");
    write_expect(line_addr(NRX, LINE_CTRL), 32'h0, 1'b1, "line slot past NRX");
    read_expect(ADDR_W'(int'(FEED_BASE) - 4), 32'h0, 1'b1, "below the feed group");
    read_expect(feed_addr(0, FEED_LOST + 8), 32'h0, 1'b1, "feed slot tail");
    read_expect(feed_addr(NFEEDS, FEED_GROUP), 32'h0, 1'b1, "feed slot past NFEEDS");
    read_expect(ADDR_W'('h3FFC), 32'h0, 1'b1, "top of the address space");
    write_expect(line_addr(1, LINE_FRAMES), 32'h0, 1'b1, "line counter is read-only");
    write_expect(line_addr(1, LINE_FRAMES + 4), 32'h0, 1'b1, "line counter HI is read-only");
    write_expect(feed_addr(1, FEED_STATUS), 32'h0, 1'b1, "FEED_STATUS is read-only");
    write_expect(feed_addr(1, FEED_SESSION), 32'h0, 1'b1, "SESSION is read-only");
    write_expect(feed_addr(1, FEED_EXPECTED + 4), 32'h0, 1'b1, "EXPECTED is read-only");
    write_expect(feed_addr(1, FEED_GAPS), 32'h0, 1'b1, "feed counter is read-only");

    // the low address bits are ignored
    read_expect(REG_ID + 3, ID_VALUE, 1'b0, "ID at a byte address");
  endtask

  task automatic test_lines();
    for (int l = 0; l < NRX; l++) begin
      write_expect(line_addr(l, LINE_CTRL), 32'h0, 1'b0, "LINE_CTRL disable");
      check(
          !csr_line_enable[l] && csr_line_enable[NRX-1:0] == ((1 << NRX) - 1) >> (l + 1) << (l + 1),
          $sformatf("line %0d disabled alone", l));
    end
    write_expect(line_addr(NRX - 1, LINE_CTRL), 32'hFFFF_FFFF, 1'b0, "LINE_CTRL enable");
    read_expect(line_addr(NRX - 1, LINE_CTRL), 32'h1, 1'b0, "LINE_CTRL readback");
    for (int l = 0; l < NRX; l++) begin
      write_expect(line_addr(l, LINE_CTRL), 32'h1, 1'b0, "LINE_CTRL enable");
    end
    check(&csr_line_enable, "every line enabled");
  endtask

  task automatic test_counters();
    drive_events(200, 1'b0);
    check_counters("random events");

    // latch: hi follows the most recent lo read
    drive_events(70000, 1'b1);
    check(line_expected[0][2] > 64'hFFFF_FFFF, "trimmed count past 32 bits");
    read_expect(line_addr(0, LINE_TRIMMED), line_expected[0][2][31:0], 1'b0, "trimmed lo");
    read_expect(line_addr(0, LINE_FRAMES + 4), 32'(line_expected[0][2][47:32]), 1'b0,
                "HI of another counter returns the shared latch");
    read_expect(feed_addr(0, FEED_GAPS), feed_expected[0][0][31:0], 1'b0, "gaps lo");
    read_expect(line_addr(0, LINE_TRIMMED + 4), 32'(feed_expected[0][0][47:32]), 1'b0,
                "latch reloaded by the next lo read");
    check_counters("heavy trimming");
  endtask

  task automatic test_latch_snapshot();
    logic [31:0] lo;
    logic [31:0] hi;
    logic error;
    longint unsigned value;
    longint unsigned start;

    // events keep arriving between the lo and hi reads
    start = line_expected[3%NRX][2];
    fork
      drive_events(400, 1'b1);
      begin
        idle(50);
        apb(1'b0, line_addr(3 % NRX, LINE_TRIMMED), 32'h0, 4'h0, lo, error);
        idle(20);
        apb(1'b0, line_addr(3 % NRX, LINE_TRIMMED + 4), 32'h0, 4'h0, hi, error);
        value = {16'h0, hi[15:0], lo};
        check(value > start && value < line_expected[3%NRX][2] && ((value - start) % 64'hFFFF) == 0,
              "lo and hi from one snapshot of a moving counter");
      end
    join
    check_counters("after moving reads");
  endtask

  task automatic test_wrap();
    // the forced value is no event, so the counter checker is paused around it
    $assertoff(0, u_dut.g_line[0].u_line.u_frames);
    force u_dut.g_line[0].u_line.u_frames.count_q = 48'hFFFF_FFFF_FFFE;
    idle(1);
    release u_dut.g_line[0].u_line.u_frames.count_q;
    idle(2);
    $asserton(0, u_dut.g_line[0].u_line.u_frames);
    rx_evt[0].frame = 1'b1;
    idle(3);
    rx_evt[0].frame = 1'b0;
    idle(3);
    read_counter(line_addr(0, LINE_FRAMES), 64'h1, "frames counter wraps to 1");
    line_expected[0][0] = 64'h1;
  endtask

  task automatic test_feed_rules();
    int f;
    int g;
    int floor_pages;
    int start;
    f = NFEEDS - 1;
    g = 0;
    floor_pages = int'(csr_cfg.floor_pages);

    // configuration of a disabled idle feed
    write_expect(feed_addr(f, FEED_GROUP), 32'hEF0A_0405, 1'b0, "FEED_GROUP idle");
    write_expect(feed_addr(f, FEED_PORT), 32'hFFFF_791D, 1'b0, "FEED_PORT idle");
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(0, NPAIRS - 1, 3, 64, 2000), 1'b0,
                 "FEED_CTRL idle");
    read_expect(feed_addr(f, FEED_PORT), 32'h0000_791D, 1'b0, "FEED_PORT readback");
    read_expect(feed_addr(f, FEED_CTRL), ctrl_value(0, NPAIRS - 1, 3, 64, 2000), 1'b0,
                "FEED_CTRL readback");
    check(
        csr_feed_cfg[f].group == 32'hEF0A_0405 && csr_feed_cfg[f].port == 16'd31005 &&
              int'(csr_feed_cfg[f].pair) == NPAIRS - 1 && csr_feed_cfg[f].retries == 4'd3 &&
              csr_feed_cfg[f].quota_kib == 10'd64 && csr_feed_cfg[f].hold_ns == 14'd2000 &&
              !csr_feed_cfg[f].enable,
        "csr_feed_cfg fields");
    // every pair value is in range in the large build
    if (NPAIRS < (1 << CTRL_PAIR_W)) begin
      write_expect(feed_addr(f, FEED_CTRL), ctrl_value(0, NPAIRS, 3, 64, 2000), 1'b1,
                   "pair beyond NPAIRS-1");
      read_expect(feed_addr(f, FEED_CTRL), ctrl_value(0, NPAIRS - 1, 3, 64, 2000), 1'b0,
                  "FEED_CTRL after refused pair");
    end

    // enable needs the floor in the pool
    pool_pages = (PAGE_W + 1)'(floor_pages - 1);
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b1,
                 "enable without floor");
    check(!csr_feed_cfg[f].enable && clear_pulses[f] == 0, "refused enable has no effect");
    pool_pages = (PAGE_W + 1)'(floor_pages);
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b0,
                 "enable with the floor");
    idle(1);
    check(csr_feed_cfg[f].enable && clear_pulses[f] == 1, "enable pulses clear once");

    // an enabled feed refuses configuration
    write_expect(feed_addr(f, FEED_GROUP), 32'hEF0A_0406, 1'b1, "FEED_GROUP enabled");
    write_expect(feed_addr(f, FEED_PORT), 32'h1, 1'b1, "FEED_PORT enabled");
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 65, 2000), 1'b1,
                 "FEED_CTRL quota change enabled");
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b1,
                 "FEED_CTRL rewrite enabled");
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(0, NPAIRS - 1, 2, 64, 2000), 1'b1,
                 "FEED_CTRL disable with a field change");
    write_expect(REG_FLOOR, 32'h8, 1'b1, "FLOOR while a feed is enabled");
    read_expect(feed_addr(f, FEED_GROUP), 32'hEF0A_0405, 1'b0, "FEED_GROUP unchanged");
    read_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b0,
                "FEED_CTRL unchanged");
    read_expect(feed_addr(f, FEED_STATUS), 32'h1 << STATUS_ENABLED_BIT, 1'b0, "status enabled");

    // disable alone, by its byte
    view[f].busy = 1'b1;
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(0, NPAIRS - 1, 3, 64, 2000) ^ 32'hFFFF_FF00,
                 1'b0, "disable by byte 0", 4'b0001);
    check(!csr_feed_cfg[f].enable && clear_pulses[f] == 1, "disable has no clear pulse");
    read_expect(feed_addr(f, FEED_STATUS), 32'h1 << STATUS_BUSY_BIT, 1'b0, "status busy");
    write_expect(feed_addr(f, FEED_GROUP), 32'hEF0A_0406, 1'b1, "FEED_GROUP busy");
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b1,
                 "enable while busy");
    write_expect(REG_FLOOR, 32'h8, 1'b1, "FLOOR while a feed is busy");
    view[f].busy = 1'b0;
    gb_busy[f]   = 1'b1;
    idle(2);
    write_expect(feed_addr(f, FEED_PORT), 32'h2, 1'b1, "FEED_PORT while the buffer is busy");
    gb_busy[f] = 1'b0;
    idle(1);
    write_expect(feed_addr(f, FEED_GROUP), 32'hEF0A_0406, 1'b0, "FEED_GROUP idle again");
    write_expect(REG_FLOOR, 32'(floor_pages), 1'b0, "FLOOR while every feed is idle");

    // a disable keeps the feed busy for a few cycles
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b0,
                 "enable again");
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(0, NPAIRS - 1, 3, 64, 2000), 1'b0,
                 "disable again");
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b1,
                 "enable right after a disable");
    idle(2);
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b1,
                 "enable during the settle time");
    idle(4);
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(1, NPAIRS - 1, 3, 64, 2000), 1'b0,
                 "enable after the settle time");
    idle(1);
    check(clear_pulses[f] == 3, "one clear pulse per accepted enable");
    write_expect(feed_addr(f, FEED_CTRL), ctrl_value(0, NPAIRS - 1, 3, 64, 2000), 1'b0,
                 "disable before the pool test");

    // back-to-back enables count the first floor until the status follows
    idle(2);
    pool_pages = (PAGE_W + 1)'(2 * floor_pages - 1);
    write_expect(feed_addr(g, FEED_CTRL), ctrl_value(1, 0, 0, 0, 0), 1'b0, "enable feed 0");
    write_expect(feed_addr(g + 1, FEED_CTRL), ctrl_value(1, 0, 0, 0, 0), 1'b1,
                 "second enable while the status lags");
    idle(2);
    write_expect(feed_addr(g + 1, FEED_CTRL), ctrl_value(1, 0, 0, 0, 0), 1'b0,
                 "second enable once the status follows");
    pool_pages = (PAGE_W + 1)'(NPAGES);

    // status and the wide view registers
    view[g].hole_valid = 1'b1;
    view[g].head_locked = 1'b1;
    view[g].tail_locked = 1'b0;
    view[g].epoch = 1'b1;
    view[g].started = 1'b1;
    view[g].session = session_t'(64'h0123_4567_89AB_CDEF);
    view[g].expected = seq_t'(64'hFEDC_BA98_7654_3210);
    idle(1);
    read_expect(feed_addr(g, FEED_STATUS), 32'h6D, 1'b0, "status fields");
    read_expect(feed_addr(g, FEED_SESSION), 32'(session_t'(64'h0123_4567_89AB_CDEF)), 1'b0,
                "session lo");
    view[g].session = '0;
    idle(1);
    read_expect(feed_addr(g, FEED_SESSION + 4), 32'(64'(session_t'(64'h0123_4567_89AB_CDEF)) >> 32),
                1'b0, "session hi from the latch");
    read_expect(feed_addr(g, FEED_EXPECTED), 32'(seq_t'(64'hFEDC_BA98_7654_3210)), 1'b0,
                "expected lo");
    read_expect(feed_addr(g, FEED_EXPECTED + 4), 32'(64'(seq_t'(64'hFEDC_BA98_7654_3210)) >> 32),
                1'b0, "expected hi");

    // disable every feed
    for (int h = 0; h < NFEEDS; h++) begin
      logic [31:0] rdata;
      logic error;
      apb(1'b0, feed_addr(h, FEED_CTRL), 32'h0, 4'h0, rdata, error);
      write_expect(feed_addr(h, FEED_CTRL), rdata & ~32'h1, 1'b0, "disable");
    end
    check(csr_feed_cfg[g].enable == 1'b0, "feed 0 disabled");
    start = clear_pulses[g];
    check(start == 1, "feed 0 cleared once");

    // three enables in a row see two floors in flight
    if (NFEEDS > 2) begin
      idle(10);
      pool_pages = (PAGE_W + 1)'(3 * floor_pages - 1);
      write_expect(feed_addr(0, FEED_CTRL), ctrl_value(1, 0, 0, 0, 0), 1'b0, "first of three");
      write_expect(feed_addr(1, FEED_CTRL), ctrl_value(1, 0, 0, 0, 0), 1'b0, "second of three");
      write_expect(feed_addr(2, FEED_CTRL), ctrl_value(1, 0, 0, 0, 0), 1'b1, "third of three");
      idle(4);
      write_expect(feed_addr(2, FEED_CTRL), ctrl_value(1, 0, 0, 0, 0), 1'b0, "third, later");
      pool_pages = (PAGE_W + 1)'(NPAGES);
    end
  endtask

  task automatic test_reset_access();
    logic [31:0] rdata;
    logic error;

    // mid-operation reset, then an access in the first cycle after it
    write_expect(REG_LOCAL_IP, 32'h1234_5678, 1'b0, "LOCAL_IP before reset");
    rx_evt[0].frame = 1'b1;
    idle(5);
    @(posedge clk);
    #1 rst_n = 1'b0;
    rx_evt[0].frame = 1'b0;
    idle(2);
    check(!pready, "pready low in reset");
    check(csr_cfg.local_ip == 32'h0 && !(|csr_feed_clear), "outputs reset");
    rst_n = 1'b1;
    apb(1'b0, REG_LOCAL_IP, 32'h0, 4'h0, rdata, error);
    check(!error && rdata == 32'h0, "read in the first cycle after reset");
    read_counter(line_addr(0, LINE_FRAMES), 64'h0, "counter after reset");

    // an access started in reset waits for it to end
    rst_n = 1'b0;
    idle(1);
    fork
      apb(1'b0, REG_REQ_BURST, 32'h0, 4'h0, rdata, error);
      begin
        idle(4);
        check(psel && penable, "access held during reset");
        rst_n = 1'b1;
      end
    join
    check(!error && rdata == 32'd4, "access across reset release");
    for (int l = 0; l < NRX; l++) begin
      for (int c = 0; c < LINE_COUNTERS; c++) begin
        line_expected[l][c] = 0;
      end
    end
    for (int f = 0; f < NFEEDS; f++) begin
      for (int c = 0; c < FEED_COUNTERS; c++) begin
        feed_expected[f][c] = 0;
      end
      clear_pulses[f] = 0;
    end
    check_counters("after reset");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = 3'b010;
    rx_evt = '0;
    arb_evt = '0;
    rec_evt = '0;
    view = '0;
    gb_busy = '0;
    free_pages = (PAGE_W + 1)'(NPAGES - 5);
    pool_pages = (PAGE_W + 1)'(NPAGES / 2);
    for (int f = 0; f < NFEEDS; f++) begin
      clear_pulses[f] = 0;
    end
    #1 rst_n = 1'b0;
    idle(4);
    check(!pready, "pready low in reset");
    rst_n = 1'b1;

    test_reset_values();
    test_globals();
    test_lines();
    test_counters();
    test_latch_snapshot();
    test_wrap();
    check_counters("after wrap");
    test_feed_rules();
    test_reset_access();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS csr_%s", build_name());
    end else begin
      $display("FAIL csr_%s", build_name());
    end
    $finish;
  end

endmodule
