package jfh_reg_pkg;

  localparam int ADDR_W = 14;
  localparam logic [31:0] ID_VALUE = 32'h4A46_4831;

  // global group
  localparam logic [ADDR_W-1:0] REG_ID = 14'h000;
  localparam logic [ADDR_W-1:0] REG_BUILD = 14'h004;
  localparam logic [ADDR_W-1:0] REG_LOCAL_MAC_LO = 14'h008;
  localparam logic [ADDR_W-1:0] REG_LOCAL_MAC_HI = 14'h00C;
  localparam logic [ADDR_W-1:0] REG_LOCAL_IP = 14'h010;
  localparam logic [ADDR_W-1:0] REG_SERVER_MAC_LO = 14'h014;
  localparam logic [ADDR_W-1:0] REG_SERVER_MAC_HI = 14'h018;
  localparam logic [ADDR_W-1:0] REG_SERVER_IP = 14'h01C;
  localparam logic [ADDR_W-1:0] REG_SERVER_PORT = 14'h020;
  localparam logic [ADDR_W-1:0] REG_RECOV_PORT_BASE = 14'h024;
  localparam logic [ADDR_W-1:0] REG_REQ_VLAN = 14'h028;
  localparam logic [ADDR_W-1:0] REG_RECOV_TIMEOUT = 14'h02C;
  localparam logic [ADDR_W-1:0] REG_REQ_RATE = 14'h030;
  localparam logic [ADDR_W-1:0] REG_REQ_BURST = 14'h034;
  localparam logic [ADDR_W-1:0] REG_FLOOR = 14'h038;
  localparam logic [ADDR_W-1:0] REG_BUF_STATUS = 14'h03C;

  // per-line group
  localparam logic [ADDR_W-1:0] LINE_BASE = 14'h400;
  localparam int LINE_STRIDE = 'h40;
  localparam int LINE_CTRL = 'h00;
  localparam int LINE_FRAMES = 'h08;
  localparam int LINE_DUPLICATES = 'h10;
  localparam int LINE_TRIMMED = 'h18;
  localparam int LINE_FCS_ABORTS = 'h20;
  localparam int LINE_MALFORMED = 'h28;
  localparam int LINE_OVERFLOWS = 'h30;

  // per-feed group
  localparam logic [ADDR_W-1:0] FEED_BASE = 14'h1000;
  localparam int FEED_STRIDE = 'h80;
  localparam int FEED_GROUP = 'h00;
  localparam int FEED_PORT = 'h04;
  localparam int FEED_CTRL = 'h08;
  localparam int FEED_STATUS = 'h0C;
  localparam int FEED_SESSION = 'h10;
  localparam int FEED_EXPECTED = 'h18;
  localparam int FEED_GAPS = 'h20;
  localparam int FEED_REQUESTS = 'h28;
  localparam int FEED_RECOVERED = 'h30;
  localparam int FEED_LOST = 'h38;

  // FEED_CTRL fields
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_PAIR_LSB = 1;
  localparam int CTRL_PAIR_W = 3;
  localparam int CTRL_RETRIES_LSB = 4;
  localparam int CTRL_RETRIES_W = 4;
  localparam int CTRL_QUOTA_LSB = 8;
  localparam int CTRL_QUOTA_W = 10;
  localparam int CTRL_HOLD_LSB = 18;
  localparam int CTRL_HOLD_W = 14;

  // FEED_STATUS fields
  localparam int STATUS_ENABLED_BIT = 0;
  localparam int STATUS_BUSY_BIT = 1;
  localparam int STATUS_GAP_BIT = 2;
  localparam int STATUS_HEAD_LOCK_BIT = 3;
  localparam int STATUS_TAIL_LOCK_BIT = 4;
  localparam int STATUS_EPOCH_BIT = 5;
  localparam int STATUS_STARTED_BIT = 6;

  // REQ_VLAN fields
  localparam int VLAN_ENABLE_BIT = 16;

endpackage
