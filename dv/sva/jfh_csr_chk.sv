module jfh_csr_chk
  import jfh_pkg::*;
  import jfh_reg_pkg::*;
  import jfh_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              apb_csr_psel,
    input logic              apb_csr_penable,
    input logic              apb_csr_pwrite,
    input logic [ADDR_W-1:0] apb_csr_paddr,
    input logic [      31:0] apb_csr_pwdata,
    input logic [       3:0] apb_csr_pstrb,
    input logic [      31:0] csr_apb_prdata,
    input logic              csr_apb_pready,
    input logic              csr_apb_pslverr,

    input logic          [  PAGE_W:0] csr_floor_pages,
    input logic          [      31:0] csr_timeout_ns,
    input logic          [      30:0] csr_timeout_cycles,
    input jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg,
    input logic          [NFEEDS-1:0] csr_feed_clear,

    input jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    input logic           [NFEEDS-1:0] gb_csr_feed_busy,
    input logic           [NFEEDS-1:0] out_feed_busy,
    input logic           [  PAGE_W:0] gb_csr_pool_pages
);

  // properties on reset values start one edge into simulation, because a reset net that
  // starts low has no falling edge and its flops only clear at the first clock edge
  logic armed_q;
  initial armed_q = 1'b0;
  always @(posedge clk) armed_q <= 1'b1;


  logic [ADDR_W-1:0] addr;
  logic access_done;
  logic read_only;
  logic mapped;
  logic [NFEEDS-1:0] busy;
  logic any_held;

  assign addr = {apb_csr_paddr[ADDR_W-1:2], 2'b00};
  assign access_done = apb_csr_psel && apb_csr_penable && csr_apb_pready;

  for (genvar f = 0; f < NFEEDS; f++) begin : g_busy
    assign busy[f] = arb_feed_view[f].busy || gb_csr_feed_busy[f] || out_feed_busy[f];
  end

  always_comb begin
    any_held = 1'b0;
    for (int f = 0; f < NFEEDS; f++) begin
      any_held = any_held || csr_feed_cfg[f].enable || busy[f];
    end
  end

  // register map, written out from the address package
  always_comb begin
    int offset;
    offset = 0;
    mapped = 1'b0;
    read_only = 1'b0;
    if (addr <= REG_BUF_STATUS) begin
      mapped = 1'b1;
      read_only = (addr == REG_ID) || (addr == REG_BUILD) || (addr == REG_BUF_STATUS);
    end else if ((addr >= LINE_BASE) && (int'(addr) < int'(LINE_BASE) + NRX * LINE_STRIDE)) begin
      offset = (int'(addr) - int'(LINE_BASE)) % LINE_STRIDE;
      mapped = (offset == LINE_CTRL) || ((offset >= LINE_FRAMES) && (offset < LINE_OVERFLOWS + 8));
      read_only = (offset != LINE_CTRL);
    end else if ((addr >= FEED_BASE) && (int'(addr) < int'(FEED_BASE) + NFEEDS * FEED_STRIDE)) begin
      offset = (int'(addr) - int'(FEED_BASE)) % FEED_STRIDE;
      mapped = (offset < FEED_LOST + 8);
      read_only = (offset >= FEED_STATUS);
    end
  end

  // apb master
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      apb_csr_penable
  ) |-> apb_csr_psel && $past(
      apb_csr_psel && !apb_csr_penable
  ));

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_csr_penable |-> apb_csr_psel);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_csr_psel && apb_csr_penable |-> $stable(
      apb_csr_paddr
  ) && $stable(
      apb_csr_pwrite
  ) && $stable(
      apb_csr_pwdata
  ) && $stable(
      apb_csr_pstrb
  ));

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |=> !apb_csr_penable);

  // apb slave
  a_ready_low_in_reset :
  assert property (@(posedge clk) armed_q && !rst_n |-> !csr_apb_pready);

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && apb_csr_psel && apb_csr_penable |-> csr_apb_pready);

  a_error_only_at_completion :
  assert property (@(posedge clk) disable iff (!rst_n) csr_apb_pslverr |-> access_done);

  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!rst_n) access_done && !mapped |-> csr_apb_pslverr);

  a_read_only_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && apb_csr_pwrite && read_only |-> csr_apb_pslverr);

  a_mapped_read_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && !apb_csr_pwrite && mapped |-> !csr_apb_pslverr && !$isunknown(
      csr_apb_prdata
  ));

  // floor changes only while every feed is idle
  a_floor_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      csr_floor_pages
  ) |-> !$past(
      any_held, 2
  ));

  function automatic longint unsigned expected_cycles(input longint unsigned ns);
    return (ns * 25 + 63) / 64;
  endfunction

  // times in cycles follow their nanosecond fields one cycle late
  a_timeout_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      csr_timeout_ns
  ) |-> longint'(csr_timeout_cycles) == expected_cycles(
      longint'(csr_timeout_ns)
  ));

  // feed configuration
  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    a_hold_cycles :
    assert property (@(posedge clk) disable iff (!rst_n) $stable(
        csr_feed_cfg[f].hold_ns
    ) |-> longint'(csr_feed_cfg[f].hold_cycles) == expected_cycles(
        longint'(csr_feed_cfg[f].hold_ns)
    ));

    a_clear_on_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
        csr_feed_clear[f] == (csr_feed_cfg[f].enable && !$past(
        csr_feed_cfg[f].enable
    )));

    a_enable_when_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        csr_feed_cfg[f].enable
    ) |-> !$past(
        busy[f], 2
    ) && ($past(
        gb_csr_pool_pages, 2
    ) >= $past(
        csr_floor_pages, 2
    )));

    a_held_config_stable :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        csr_feed_cfg[f].enable || busy[f], 2
    ) |-> $stable(
        csr_feed_cfg[f].group
    ) && $stable(
        csr_feed_cfg[f].port
    ) && $stable(
        csr_feed_cfg[f].pair
    ) && $stable(
        csr_feed_cfg[f].quota_kib
    ) && $stable(
        csr_feed_cfg[f].hold_ns
    ) && $stable(
        csr_feed_cfg[f].hold_cycles
    ) && $stable(
        csr_feed_cfg[f].retries
    ) && !$rose(
        csr_feed_cfg[f].enable
    ));

    a_pair_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(csr_feed_cfg[f].pair) < NPAIRS);
  end

endmodule

bind jfh_csr jfh_csr_chk u_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_csr_psel(apb_csr_psel),
    .apb_csr_penable(apb_csr_penable),
    .apb_csr_pwrite(apb_csr_pwrite),
    .apb_csr_paddr(apb_csr_paddr),
    .apb_csr_pwdata(apb_csr_pwdata),
    .apb_csr_pstrb(apb_csr_pstrb),
    .csr_apb_prdata(csr_apb_prdata),
    .csr_apb_pready(csr_apb_pready),
    .csr_apb_pslverr(csr_apb_pslverr),
    .csr_floor_pages(csr_cfg.floor_pages),
    .csr_timeout_ns(csr_cfg.recov_timeout_ns),
    .csr_timeout_cycles(csr_cfg.recov_timeout_cycles),
    .csr_feed_cfg(csr_feed_cfg),
    .csr_feed_clear(csr_feed_clear),
    .arb_feed_view(arb_feed_view),
    .gb_csr_feed_busy(gb_csr_feed_busy),
    .out_feed_busy(out_feed_busy),
    .gb_csr_pool_pages(gb_csr_pool_pages)
);
