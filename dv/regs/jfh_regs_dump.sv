module jfh_regs_dump;

  import jfh_pkg::*;
  import jfh_csr_pkg::*;

  function automatic longint unsigned field_mask(input int lsb, input int width);
    return ((64'd1 << width) - 1) << lsb;
  endfunction

  task automatic show(input string name, input longint unsigned value);
    $display("JFH_%s 0x%0h", name, value);
  endtask

  initial begin
    // build sizes
    show("NLINES", NLINES);
    show("NFEEDS", NFEEDS);
    show("NPAGES", NPAGES);
    show("NPAIRS", NPAIRS);
    show("NRX", NRX);
    show("REC_LINE", REC_LINE);
    show("FLOOR_RESET", FLOOR_RESET);
    show("FLOOR_MASK", field_mask(0, PAGE_W + 1));
    show("BUILD_RESET", BUILD_VALUE);

    show("ADDR_W", jfh_reg_pkg::ADDR_W);
    show("ID_VALUE", jfh_reg_pkg::ID_VALUE);

    // global registers
    show("REG_ID", jfh_reg_pkg::REG_ID);
    show("REG_BUILD", jfh_reg_pkg::REG_BUILD);
    show("REG_LOCAL_MAC_LO", jfh_reg_pkg::REG_LOCAL_MAC_LO);
    show("REG_LOCAL_MAC_HI", jfh_reg_pkg::REG_LOCAL_MAC_HI);
    show("REG_LOCAL_IP", jfh_reg_pkg::REG_LOCAL_IP);
    show("REG_SERVER_MAC_LO", jfh_reg_pkg::REG_SERVER_MAC_LO);
    show("REG_SERVER_MAC_HI", jfh_reg_pkg::REG_SERVER_MAC_HI);
    show("REG_SERVER_IP", jfh_reg_pkg::REG_SERVER_IP);
    show("REG_SERVER_PORT", jfh_reg_pkg::REG_SERVER_PORT);
    show("REG_RECOV_PORT_BASE", jfh_reg_pkg::REG_RECOV_PORT_BASE);
    show("REG_REQ_VLAN", jfh_reg_pkg::REG_REQ_VLAN);
    show("REG_RECOV_TIMEOUT", jfh_reg_pkg::REG_RECOV_TIMEOUT);
    show("REG_REQ_RATE", jfh_reg_pkg::REG_REQ_RATE);
    show("REG_REQ_BURST", jfh_reg_pkg::REG_REQ_BURST);
    show("REG_FLOOR", jfh_reg_pkg::REG_FLOOR);
    show("REG_BUF_STATUS", jfh_reg_pkg::REG_BUF_STATUS);

    // per-line registers
    show("LINE_BASE", jfh_reg_pkg::LINE_BASE);
    show("LINE_STRIDE", jfh_reg_pkg::LINE_STRIDE);
    show("LINE_CTRL", jfh_reg_pkg::LINE_CTRL);
    show("LINE_FRAMES", jfh_reg_pkg::LINE_FRAMES);
    show("LINE_DUPLICATES", jfh_reg_pkg::LINE_DUPLICATES);
    show("LINE_TRIMMED", jfh_reg_pkg::LINE_TRIMMED);
    show("LINE_FCS_ABORTS", jfh_reg_pkg::LINE_FCS_ABORTS);
    show("LINE_MALFORMED", jfh_reg_pkg::LINE_MALFORMED);
    show("LINE_OVERFLOWS", jfh_reg_pkg::LINE_OVERFLOWS);
    show("LINE_REG_LAST",
         jfh_reg_pkg::LINE_BASE + (NRX - 1) * jfh_reg_pkg::LINE_STRIDE +
         jfh_reg_pkg::LINE_OVERFLOWS + DATA_W / 8);

    // per-feed registers
    show("FEED_BASE", jfh_reg_pkg::FEED_BASE);
    show("FEED_STRIDE", jfh_reg_pkg::FEED_STRIDE);
    show("FEED_GROUP", jfh_reg_pkg::FEED_GROUP);
    show("FEED_PORT", jfh_reg_pkg::FEED_PORT);
    show("FEED_CTRL", jfh_reg_pkg::FEED_CTRL);
    show("FEED_STATUS", jfh_reg_pkg::FEED_STATUS);
    show("FEED_SESSION", jfh_reg_pkg::FEED_SESSION);
    show("FEED_EXPECTED", jfh_reg_pkg::FEED_EXPECTED);
    show("FEED_GAPS", jfh_reg_pkg::FEED_GAPS);
    show("FEED_REQUESTS", jfh_reg_pkg::FEED_REQUESTS);
    show("FEED_RECOVERED", jfh_reg_pkg::FEED_RECOVERED);
    show("FEED_LOST", jfh_reg_pkg::FEED_LOST);
    show("FEED_REG_LAST",
         jfh_reg_pkg::FEED_BASE + (NFEEDS - 1) * jfh_reg_pkg::FEED_STRIDE +
         jfh_reg_pkg::FEED_LOST + DATA_W / 8);

    // two-word registers
    show("LO_OFFSET", 0);
    show("HI_OFFSET", DATA_W / 8);
    show("COUNTER_BITS", COUNTER_W);

    // fields
    show("BUILD_NLINES_SHIFT", BUILD_LINES_LSB);
    show("BUILD_NLINES_MASK", field_mask(BUILD_LINES_LSB, 8));
    show("BUILD_NFEEDS_SHIFT", BUILD_FEEDS_LSB);
    show("BUILD_NFEEDS_MASK", field_mask(BUILD_FEEDS_LSB, 8));
    show("BUILD_NPAGES_SHIFT", BUILD_PAGES_LSB);
    show("BUILD_NPAGES_MASK", field_mask(BUILD_PAGES_LSB, 16));
    show("MAC_HI_MASK", field_mask(0, 48 - DATA_W));
    show("PORT_MASK", field_mask(0, PORT_W));
    show("REQ_VLAN_TCI_SHIFT", 0);
    show("REQ_VLAN_TCI_MASK", field_mask(0, VLAN_TCI_W));
    show("REQ_VLAN_ENABLE_SHIFT", jfh_reg_pkg::VLAN_ENABLE_BIT);
    show("REQ_VLAN_ENABLE_MASK", field_mask(jfh_reg_pkg::VLAN_ENABLE_BIT, 1));
    show("REQ_RATE_INTERVAL_SHIFT", 0);
    show("REQ_RATE_INTERVAL_MASK", field_mask(0, REQ_INTERVAL_W));
    show("REQ_BURST_SHIFT", 0);
    show("REQ_BURST_MASK", field_mask(0, REQ_BURST_W));
    show("BUF_STATUS_FREE_SHIFT", BUF_FREE_LSB);
    show("BUF_STATUS_FREE_MASK", field_mask(BUF_FREE_LSB, 16));
    show("BUF_STATUS_POOL_SHIFT", BUF_POOL_LSB);
    show("BUF_STATUS_POOL_MASK", field_mask(BUF_POOL_LSB, 16));
    show("LINE_CTRL_ENABLE_SHIFT", LINE_ENABLE_BIT);
    show("LINE_CTRL_ENABLE_MASK", field_mask(LINE_ENABLE_BIT, 1));

    show("FEED_CTRL_ENABLE_SHIFT", jfh_reg_pkg::CTRL_ENABLE_BIT);
    show("FEED_CTRL_ENABLE_MASK", field_mask(jfh_reg_pkg::CTRL_ENABLE_BIT, 1));
    show("FEED_CTRL_PAIR_SHIFT", jfh_reg_pkg::CTRL_PAIR_LSB);
    show("FEED_CTRL_PAIR_MASK", field_mask(jfh_reg_pkg::CTRL_PAIR_LSB, jfh_reg_pkg::CTRL_PAIR_W));
    show("FEED_CTRL_RETRIES_SHIFT", jfh_reg_pkg::CTRL_RETRIES_LSB);
    show("FEED_CTRL_RETRIES_MASK", field_mask(
         jfh_reg_pkg::CTRL_RETRIES_LSB, jfh_reg_pkg::CTRL_RETRIES_W));
    show("FEED_CTRL_QUOTA_KIB_SHIFT", jfh_reg_pkg::CTRL_QUOTA_LSB);
    show("FEED_CTRL_QUOTA_KIB_MASK", field_mask(
         jfh_reg_pkg::CTRL_QUOTA_LSB, jfh_reg_pkg::CTRL_QUOTA_W));
    show("FEED_CTRL_HOLD_NS_SHIFT", jfh_reg_pkg::CTRL_HOLD_LSB);
    show("FEED_CTRL_HOLD_NS_MASK", field_mask(jfh_reg_pkg::CTRL_HOLD_LSB, jfh_reg_pkg::CTRL_HOLD_W
         ));

    show("FEED_STATUS_ENABLED_SHIFT", jfh_reg_pkg::STATUS_ENABLED_BIT);
    show("FEED_STATUS_ENABLED_MASK", field_mask(jfh_reg_pkg::STATUS_ENABLED_BIT, 1));
    show("FEED_STATUS_BUSY_SHIFT", jfh_reg_pkg::STATUS_BUSY_BIT);
    show("FEED_STATUS_BUSY_MASK", field_mask(jfh_reg_pkg::STATUS_BUSY_BIT, 1));
    show("FEED_STATUS_GAP_SHIFT", jfh_reg_pkg::STATUS_GAP_BIT);
    show("FEED_STATUS_GAP_MASK", field_mask(jfh_reg_pkg::STATUS_GAP_BIT, 1));
    show("FEED_STATUS_HEAD_LOCK_SHIFT", jfh_reg_pkg::STATUS_HEAD_LOCK_BIT);
    show("FEED_STATUS_HEAD_LOCK_MASK", field_mask(jfh_reg_pkg::STATUS_HEAD_LOCK_BIT, 1));
    show("FEED_STATUS_TAIL_LOCK_SHIFT", jfh_reg_pkg::STATUS_TAIL_LOCK_BIT);
    show("FEED_STATUS_TAIL_LOCK_MASK", field_mask(jfh_reg_pkg::STATUS_TAIL_LOCK_BIT, 1));
    show("FEED_STATUS_EPOCH_SHIFT", jfh_reg_pkg::STATUS_EPOCH_BIT);
    show("FEED_STATUS_EPOCH_MASK", field_mask(jfh_reg_pkg::STATUS_EPOCH_BIT, 1));
    show("FEED_STATUS_STARTED_SHIFT", jfh_reg_pkg::STATUS_STARTED_BIT);
    show("FEED_STATUS_STARTED_MASK", field_mask(jfh_reg_pkg::STATUS_STARTED_BIT, 1));

    // reset values
    show("RECOV_TIMEOUT_RESET", RECOV_TIMEOUT_RESET);
    show("REQ_BURST_RESET", REQ_BURST_RESET);
    show("LINE_CTRL_RESET", LINE_CTRL_RESET);
    $finish;
  end

endmodule
