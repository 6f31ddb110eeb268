module jfh_csr
  import jfh_pkg::*;
  import jfh_reg_pkg::*;
  import jfh_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              apb_csr_psel,
    input  logic              apb_csr_penable,
    input  logic              apb_csr_pwrite,
    input  logic [ADDR_W-1:0] apb_csr_paddr,
    input  logic [      31:0] apb_csr_pwdata,
    input  logic [       3:0] apb_csr_pstrb,
    input  logic [       2:0] apb_csr_pprot,
    output logic [      31:0] csr_apb_prdata,
    output logic              csr_apb_pready,
    output logic              csr_apb_pslverr,

    output jfh_global_cfg_t              csr_cfg,
    output jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    output logic            [NFEEDS-1:0] csr_feed_clear,
    output logic            [   NRX-1:0] csr_line_enable,

    input jfh_rx_evt_t    [   NRX-1:0]             rx_csr_evt,
    input jfh_arb_evt_t   [   NRX-1:0]             arb_csr_evt,
    input jfh_rec_evt_t   [NFEEDS-1:0]             rec_csr_evt,
    input jfh_feed_view_t [NFEEDS-1:0]             arb_feed_view,
    input logic           [NFEEDS-1:0]             gb_csr_feed_busy,
    input logic           [NPAIRS-1:0][NFEEDS-1:0] out_csr_feed_busy,
    input logic           [  PAGE_W:0]             gb_csr_free_pages,
    input logic           [  PAGE_W:0]             gb_csr_pool_pages
);

  localparam int LINE_INDEX_W = ADDR_W - LINE_SHIFT;
  localparam int FEED_INDEX_W = ADDR_W - FEED_SHIFT;
  localparam int RSP_W = $bits(jfh_csr_rsp_t);
  localparam int FLOOR_W = PAGE_W + 1;

  // apb state
  logic ready_q;
  logic error_q;
  logic [DATA_W-1:0] rdata_q;
  logic [DATA_W-1:0] latch_q;
  logic capture;
  logic access_done;
  logic write_commit;
  logic error;

  // address decode
  logic [ADDR_W-1:0] word_addr;
  logic global_sel;
  logic line_region;
  logic feed_region;
  logic [LINE_INDEX_W-1:0] line_index;
  logic [FEED_INDEX_W-1:0] feed_index;
  logic [NRX-1:0] line_sel;
  logic [NFEEDS-1:0] feed_sel;

  // register slices
  jfh_global_cfg_t cfg_q;
  logic timeout_update_q;
  logic hold_update_q;
  feed_t hold_update_feed_q;
  logic [HOLD_NS_W-1:0] hold_update_ns;
  logic [HOLD_NS_W-2:0] hold_update_cycles;
  jfh_csr_rsp_t global_rsp;
  jfh_csr_rsp_t rsp;
  jfh_csr_rsp_t [NRX-1:0] line_rsp;
  jfh_csr_rsp_t [NFEEDS-1:0] feed_rsp;
  logic [NFEEDS-1:0] feed_held;
  logic [NFEEDS-1:0] out_feed_busy;
  logic any_held;
  logic [DATA_W-1:0] global_word;
  logic [DATA_W-1:0] global_merged;
  logic global_refuse;

  // floor admission
  localparam int NEEDED_W = FLOOR_W + $clog2(ENABLE_SETTLE + 1);
  logic [ENABLE_SETTLE-2:0] enable_recent_q;
  logic [ENABLE_SETTLE-1:0] enable_pending;
  logic [NEEDED_W-1:0] floor_needed;
  logic floor_fits;

  // the low address bits and pprot take no part in decoding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] byte_addr_unused;
  logic [2:0] pprot_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign byte_addr_unused = apb_csr_paddr[1:0];
  assign pprot_unused = apb_csr_pprot;

  // decode and read data are registered in the setup phase, so the access phase only
  // drives flops. An access held over a reset is captured again while pready is low.
  assign capture = apb_csr_psel && !(apb_csr_penable && ready_q);
  assign access_done = apb_csr_psel && apb_csr_penable && ready_q;
  assign write_commit = access_done && apb_csr_pwrite && !error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // address decode
  assign word_addr   = {apb_csr_paddr[ADDR_W-1:2], 2'b00};
  assign global_sel  = (word_addr < LINE_BASE);
  assign line_region = !global_sel && ((ADDR_W + 1)'(word_addr) < LINE_END);
  assign feed_region = (word_addr >= FEED_BASE) && ((ADDR_W + 1)'(word_addr) < FEED_END);
  assign line_index  = LINE_INDEX_W'((word_addr - LINE_BASE) >> LINE_SHIFT);
  assign feed_index  = FEED_INDEX_W'((word_addr - FEED_BASE) >> FEED_SHIFT);

  for (genvar l = 0; l < NRX; l++) begin : g_line_sel
    assign line_sel[l] = line_region && (line_index == LINE_INDEX_W'(l));
  end

  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed_sel
    assign feed_sel[f] = feed_region && (feed_index == FEED_INDEX_W'(f));
  end

  // floor admission
  assign any_held = |feed_held;
  assign enable_pending = {enable_recent_q, |csr_feed_clear};

  // a floor is counted once more for every enable the buffer status may not show yet
  always_comb begin
    floor_needed = NEEDED_W'(cfg_q.floor_pages);
    for (int i = 0; i < ENABLE_SETTLE; i++) begin
      if (enable_pending[i]) begin
        floor_needed = floor_needed + NEEDED_W'(cfg_q.floor_pages);
      end
    end
  end

  assign floor_fits = (NEEDED_W'(gb_csr_pool_pages) >= floor_needed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_recent_q <= '0;
    end else begin
      enable_recent_q <= enable_pending[ENABLE_SETTLE-2:0];
    end
  end

  // global registers
  always_comb begin
    global_word = '0;
    global_refuse = 1'b1;
    global_rsp = '0;
    case (word_addr)
      REG_ID: global_word = ID_VALUE;
      REG_BUILD: global_word = BUILD_VALUE;
      REG_LOCAL_MAC_LO: global_word = cfg_q.local_mac[31:0];
      REG_LOCAL_MAC_HI: global_word = DATA_W'(cfg_q.local_mac[47:32]);
      REG_LOCAL_IP: global_word = cfg_q.local_ip;
      REG_SERVER_MAC_LO: global_word = cfg_q.server_mac[31:0];
      REG_SERVER_MAC_HI: global_word = DATA_W'(cfg_q.server_mac[47:32]);
      REG_SERVER_IP: global_word = cfg_q.server_ip;
      REG_SERVER_PORT: global_word = DATA_W'(cfg_q.server_port);
      REG_RECOV_PORT_BASE: global_word = DATA_W'(cfg_q.recov_port_base);
      REG_REQ_VLAN: global_word = {15'b0, cfg_q.req_vlan_enable, cfg_q.req_vlan_tci};
      REG_RECOV_TIMEOUT: global_word = cfg_q.recov_timeout_ns;
      REG_REQ_RATE: global_word = DATA_W'(cfg_q.req_interval);
      REG_REQ_BURST: global_word = DATA_W'(cfg_q.req_burst);
      REG_FLOOR: global_word = DATA_W'(cfg_q.floor_pages);
      REG_BUF_STATUS: begin
        global_word[BUF_FREE_LSB+:16] = 16'(gb_csr_free_pages);
        global_word[BUF_POOL_LSB+:16] = 16'(gb_csr_pool_pages);
      end
      default: ;
    endcase

    case (word_addr)
      REG_ID, REG_BUILD, REG_BUF_STATUS: global_refuse = 1'b1;
      REG_FLOOR: global_refuse = any_held;
      default: global_refuse = 1'b0;
    endcase

    case (word_addr)
      REG_ID, REG_BUILD, REG_LOCAL_MAC_LO, REG_LOCAL_MAC_HI, REG_LOCAL_IP, REG_SERVER_MAC_LO,
      REG_SERVER_MAC_HI, REG_SERVER_IP, REG_SERVER_PORT, REG_RECOV_PORT_BASE, REG_REQ_VLAN,
      REG_RECOV_TIMEOUT, REG_REQ_RATE, REG_REQ_BURST, REG_FLOOR, REG_BUF_STATUS:
      global_rsp = word_rsp(global_word, global_refuse);
      default: global_rsp = '0;
    endcase
  end

  assign global_merged = merge_bytes(global_word, apb_csr_pwdata, apb_csr_pstrb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      cfg_q.recov_timeout_ns <= RECOV_TIMEOUT_RESET;
      cfg_q.recov_timeout_cycles <= ns_cycles(RECOV_TIMEOUT_RESET);
      cfg_q.req_burst <= REQ_BURST_W'(REQ_BURST_RESET);
      cfg_q.floor_pages <= FLOOR_W'(FLOOR_RESET);
    end else begin
      if (timeout_update_q) begin
        cfg_q.recov_timeout_cycles <= ns_cycles(cfg_q.recov_timeout_ns);
      end
      if (write_commit && global_sel) begin
        case (word_addr)
          REG_LOCAL_MAC_LO: cfg_q.local_mac[31:0] <= global_merged;
          REG_LOCAL_MAC_HI: cfg_q.local_mac[47:32] <= global_merged[15:0];
          REG_LOCAL_IP: cfg_q.local_ip <= global_merged;
          REG_SERVER_MAC_LO: cfg_q.server_mac[31:0] <= global_merged;
          REG_SERVER_MAC_HI: cfg_q.server_mac[47:32] <= global_merged[15:0];
          REG_SERVER_IP: cfg_q.server_ip <= global_merged;
          REG_SERVER_PORT: cfg_q.server_port <= global_merged[PORT_W-1:0];
          REG_RECOV_PORT_BASE: cfg_q.recov_port_base <= global_merged[PORT_W-1:0];
          REG_REQ_VLAN: begin
            cfg_q.req_vlan_enable <= global_merged[VLAN_ENABLE_BIT];
            cfg_q.req_vlan_tci <= global_merged[VLAN_TCI_W-1:0];
          end
          REG_RECOV_TIMEOUT: cfg_q.recov_timeout_ns <= global_merged;
          REG_REQ_RATE: cfg_q.req_interval <= global_merged[REQ_INTERVAL_W-1:0];
          REG_REQ_BURST: cfg_q.req_burst <= global_merged[REQ_BURST_W-1:0];
          REG_FLOOR: cfg_q.floor_pages <= global_merged[FLOOR_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // recovery timeout in cycles, converted once per write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_update_q <= 1'b0;
    end else begin
      timeout_update_q <= write_commit && global_sel && (word_addr == REG_RECOV_TIMEOUT);
    end
  end

  assign csr_cfg = cfg_q;

  // line slices
  for (genvar l = 0; l < NRX; l++) begin : g_line
    jfh_csr_line u_line (
        .clk(clk),
        .rst_n(rst_n),
        .csr_line_offset(word_addr[LINE_SHIFT-1:0]),
        .csr_line_wdata(apb_csr_pwdata),
        .csr_line_wstrb(apb_csr_pstrb),
        .csr_line_write(write_commit && line_sel[l]),
        .line_csr_rsp(line_rsp[l]),
        .line_csr_enable(csr_line_enable[l]),
        .rx_csr_evt(rx_csr_evt[l]),
        .arb_csr_evt(arb_csr_evt[l])
    );
  end

  // feed slices
  always_comb begin
    out_feed_busy = '0;
    for (int p = 0; p < NPAIRS; p++) begin
      out_feed_busy = out_feed_busy | out_csr_feed_busy[p];
    end
  end

  // hold times in cycles, one converter shared by all feeds because writes come one at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_update_q <= 1'b0;
      hold_update_feed_q <= '0;
    end else begin
      hold_update_q <= write_commit && feed_region &&
          (word_addr[FEED_SHIFT-1:0] == FEED_SHIFT'(FEED_CTRL));
      if (write_commit) begin
        hold_update_feed_q <= feed_t'(feed_index);
      end
    end
  end

  assign hold_update_ns = csr_feed_cfg[hold_update_feed_q].hold_ns;
  assign hold_update_cycles = $bits(hold_update_cycles)'(ns_cycles(TIMEOUT_NS_W'(hold_update_ns)));

  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    jfh_csr_feed u_feed (
        .clk(clk),
        .rst_n(rst_n),
        .csr_feed_offset(word_addr[FEED_SHIFT-1:0]),
        .csr_feed_wdata(apb_csr_pwdata),
        .csr_feed_wstrb(apb_csr_pstrb),
        .csr_feed_write(write_commit && feed_sel[f]),
        .csr_feed_floor_fits(floor_fits),
        .csr_feed_hold_load(hold_update_q && (hold_update_feed_q == feed_t'(f))),
        .csr_feed_hold_cycles(hold_update_cycles),
        .feed_csr_rsp(feed_rsp[f]),
        .feed_csr_cfg(csr_feed_cfg[f]),
        .feed_csr_clear(csr_feed_clear[f]),
        .feed_csr_held(feed_held[f]),
        .arb_feed_view(arb_feed_view[f]),
        .gb_csr_feed_busy(gb_csr_feed_busy[f]),
        .out_csr_feed_busy(out_feed_busy[f]),
        .rec_csr_evt(rec_csr_evt[f])
    );
  end

  // response select
  always_comb begin
    logic [RSP_W-1:0] merged_rsp;
    merged_rsp = global_sel ? global_rsp : '0;
    for (int l = 0; l < NRX; l++) begin
      merged_rsp = merged_rsp | (line_sel[l] ? line_rsp[l] : '0);
    end
    for (int f = 0; f < NFEEDS; f++) begin
      merged_rsp = merged_rsp | (feed_sel[f] ? feed_rsp[f] : '0);
    end
    rsp = merged_rsp;
  end

  assign error = !rsp.hit || (apb_csr_pwrite && rsp.refuse);

  // access phase response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
    end else if (capture) begin
      error_q <= error;
    end else if (access_done) begin
      error_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (capture && !apb_csr_pwrite) begin
      if (error) begin
        rdata_q <= '0;
      end else if (rsp.high) begin
        rdata_q <= latch_q;
      end else begin
        rdata_q <= rsp.value[DATA_W-1:0];
      end
    end
  end

  // one latch serves every two-word register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_q <= '0;
    end else if (capture && !apb_csr_pwrite && !error && rsp.wide) begin
      latch_q <= rsp.value[VALUE_W-1:DATA_W];
    end
  end

  assign csr_apb_pready  = ready_q;
  assign csr_apb_pslverr = error_q;
  assign csr_apb_prdata  = rdata_q;

endmodule
