  // committed sequences from first on, count of them, as review_stream prints them
  function automatic string edge_run(u64_t first, int count);
    string text = "";
    for (int i = 0; i < count; i++) text = {text, $sformatf(" %0d", first + u64_t'(i))};
    return text.substr(1, text.len() - 1);
  endfunction

  // line of the ingress frame that the committed copy of seq came from, on the feed's own pair
  function automatic int edge_source_line(int f, u64_t seq);
    int p = env.model.feed_setup[f].pair;
    jfh_record frame_records[$];
    int line = -1;
    foreach (env.outs[p].records[i]) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) != f) continue;
      if (record.user.kind == REC_MSG) frame_records.push_back(record);
      if (record.user.kind != REC_END) continue;
      if (record.user.good)
        foreach (frame_records[j]) begin
          jfh_frame source;
          if (frame_records[j].user.seq != seq) continue;
          source = env.board.find(frame_records[j].user.timestamp, f, seq, 1'b0);
          if (source != null) line = source.line;
        end
      frame_records.delete();
    end
    return line;
  endfunction

  function automatic void edge_dump(int p);
    foreach (env.outs[p].records[i])
      note($sformatf("record at %0d: %s", env.outs[p].records[i].first_cycle,
                     env.outs[p].records[i].describe()));
  endfunction

  function automatic int edge_records(int f, jfh_rec_kind_e kind);
    int count = 0;
    int p = env.model.feed_setup[f].pair;
    foreach (env.outs[p].records[i])
      if (int'(env.outs[p].records[i].user.feed) == f && env.outs[p].records[i].user.kind == kind)
        count++;
    return count;
  endfunction

  // wait until a line sits in an idle stretch of at least span cycles before its next frame
  task automatic edge_wait_idle_line(int line, longint span);
    while (!(env.macs[line].current != null && env.macs[line].beat == 0 &&
             env.macs[line].gap_left > span))
      @(negedge env.vif.clk);
  endtask

  // holes, fills and trims across the wrap of the 64-bit sequence and across 2**63
  task automatic test_edge_wrap();
    u64_t first[2];
    first[0] = 64'hFFFF_FFFF_FFFF_FFFF - 20;
    first[1] = 64'h8000_0000_0000_0000 - 20;
    review_start("edge_wrap", 1'b1, 300);
    env.drain(20000, 400000);
    finish_checks();
    for (int f = 0; f < 2; f++) review_expect_stream(f, edge_run(first[f], 48));
    review_expect_register(env.feed_reg(0, FEED_GAPS), 1, "feed 0 gaps");
    review_expect_register(env.feed_reg(0, FEED_RECOVERED), 1, "feed 0 recovered");
    review_expect_register(env.feed_reg(1, FEED_GAPS), 1, "feed 1 gaps");
    review_expect_register(env.line_reg(1, LINE_TRIMMED), 2, "line 1 trimmed");
    review_expect_register(env.line_reg(3, LINE_TRIMMED), 2, "line 3 trimmed");
    foreach (env.server.request_feeds[i])
      if (env.server.request_feeds[i] == 0) begin
        if (env.server.request_firsts[i] != 64'hFFFF_FFFF_FFFF_FFFE || env.server.request_counts[i] != 3)
          fail($sformatf(
               "wrap: feed 0's first request is first=%0d count=%0d, expected first=2**64-2 count=3",
               env.server.request_firsts[i],
               env.server.request_counts[i]
               ));
        break;
      end
    if (env.server.requests == 0) fail("wrap: no request was sent");
    if (edge_source_line(0, 64'hFFFF_FFFF_FFFF_FFFF) != REC_LINE || edge_source_line(0, 0) != REC_LINE)
      fail("wrap: the hole across the wrap was not filled from the recovery line");
  endtask

  // the request count stops at 65,535, the GAP count does not
  task automatic test_edge_bigjump();
    int seen[2];
    setup("edge_bigjump");
    env.server.answer = 1'b0;
    start_traffic();
    env.drain(20000, 400000);
    finish_checks(1'b0);
    foreach (env.server.request_feeds[i]) begin
      int f = env.server.request_feeds[i];
      int expected = f == 0 ? 65535 : 60000;
      note($sformatf(
           "bigjump: request feed %0d first %0d count %0d",
           f,
           env.server.request_firsts[i],
           env.server.request_counts[i]
           ));
      if (f > 1) continue;
      seen[f]++;
      if (env.server.request_counts[i] != expected)
        fail($sformatf(
             "feed %0d request count %0d, expected %0d", f, env.server.request_counts[i], expected));
    end
    if (seen[0] != 2 || seen[1] != 1)
      fail($sformatf("requests %0d and %0d, expected 2 and 1", seen[0], seen[1]));
    if (env.board.gap_records[0] != 1 || env.board.gap_sequences[0] != 100000)
      fail($sformatf(
           "feed 0: %0d GAP records covering %0d, expected one of 100000",
           env.board.gap_records[0],
           env.board.gap_sequences[0]
           ));
    if (env.board.gap_records[1] != 1 || env.board.gap_sequences[1] != 60000)
      fail($sformatf(
           "feed 1: %0d GAP records covering %0d, expected one of 60000",
           env.board.gap_records[1],
           env.board.gap_sequences[1]
           ));
    review_expect_register(env.feed_reg(0, FEED_LOST), 1, "feed 0 lost");
    review_expect_register(env.feed_reg(1, FEED_LOST), 1, "feed 1 lost");
  endtask

  // frame sizes at both limits, cut through on pair 0 and drained on pair 1
  task automatic test_edge_sizes();
    setup("edge_sizes");
    env.outs[1].ready_percent = 35;
    start_traffic();
    env.drain(5000, 400000);
    finish_checks();
    for (int f = 0; f < 2; f++) begin
      int longest = 0;
      int shortest = 0;
      int eos = 0;
      int buffered = 0;
      foreach (env.outs[f].records[i]) begin
        jfh_record record = env.outs[f].records[i];
        if (record.user.kind == REC_MSG && record.user.length == 1450) longest++;
        if (record.user.kind == REC_MSG && record.user.length == 1) shortest++;
        if (record.user.kind == REC_END && record.user.end_of_session) eos++;
        if (record.user.buffered) buffered++;
      end
      note($sformatf(
           "sizes: pair %0d, %0d messages of 1,450 bytes, %0d of one byte, %0d drained records",
           f,
           longest,
           shortest,
           buffered
           ));
      if (longest != 3) fail($sformatf("pair %0d: %0d messages of 1,450 bytes, expected 3", f, longest));
      if (shortest < 537)
        fail($sformatf("pair %0d: %0d one-byte messages, expected at least 537", f, shortest));
      if (eos != 1) fail($sformatf("pair %0d: %0d END records with end of session", f, eos));
      if (f == 1 && buffered == 0) fail("sizes: nothing was drained on pair 1");
    end
    for (int line = 0; line < 4; line += 2)
      review_expect_register(env.line_reg(line, LINE_MALFORMED), 1, $sformatf(
                             "line %0d malformed", line));
    review_expect_register(env.line_reg(1, LINE_TRIMMED), 12, "line 1 trimmed");
    review_expect_register(env.line_reg(3, LINE_TRIMMED), 12, "line 3 trimmed");
  endtask

  // lowest matching feed, the same address on the other pair, recovery frames for no feed or gap
  task automatic test_edge_match();
    longint disable_cycle;
    setup("edge_match");
    start_traffic();
    edge_wait_idle_line(0, 1000);
    env.enable_feed(2, 1'b0);
    disable_cycle = cycle;
    note("feed 2 disabled, feed 5 takes its traffic");
    env.wait_feed_idle(2, 5000);
    env.drain(5000, 400000);
    finish_checks();
    if (env.model.line_frames[REC_LINE] != 4 || env.model.line_duplicates[REC_LINE] != 4)
      fail($sformatf(
           "match: the model counts %0d recovery frames and %0d duplicates, expected 4 and 4",
           env.model.line_frames[REC_LINE],
           env.model.line_duplicates[REC_LINE]
           ));
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      if (record.user.feed == 2 && record.first_cycle > disable_cycle + 200)
        fail($sformatf("%s: feed 2 after its disable", record.describe()));
      if (record.user.feed == 5 && record.first_cycle < disable_cycle)
        fail($sformatf("%s: feed 5 before feed 2 was disabled", record.describe()));
      if (!(record.user.feed inside {2, 5})) fail($sformatf("%s: on pair 0", record.describe()));
    end
    foreach (env.outs[1].records[i])
      if (env.outs[1].records[i].user.feed != 6)
        fail($sformatf("%s: on pair 1", env.outs[1].records[i].describe()));
    if (edge_records(5, REC_END) < 10 || edge_records(6, REC_END) != 20 || edge_records(2, REC_END) < 10)
      fail($sformatf(
           "match: END records of feeds 2, 5 and 6 are %0d, %0d and %0d",
           edge_records(2, REC_END),
           edge_records(5, REC_END),
           edge_records(6, REC_END)
           ));
  endtask

  // responses that end bad change nothing, and a retry fills the gap
  task automatic test_edge_recfcs();
    longint recovered = 0;
    setup("edge_recfcs");
    env.server.fcs_percent = 50;
    env.server.round_trip = 300;
    env.req.ready_percent = 70;
    foreach (env.outs[p]) env.outs[p].ready_percent = 80;
    start_traffic();
    env.drain(20000, 2000000);
    finish_checks(1'b0);
    for (int f = 0; f < 2; f++) recovered += env.model.feed_recovered[f];
    note($sformatf(
         "recfcs: %0d responses, %0d with an FCS error, %0d gaps recovered",
         env.model.line_frames[REC_LINE],
         env.model.line_fcs_aborts[REC_LINE],
         recovered
         ));
    if (env.model.line_fcs_aborts[REC_LINE] == 0) fail("recfcs: no response ended with an FCS error");
    if (recovered == 0) fail("recfcs: no gap was recovered");
  endtask

  // the buffered frame before a hole goes out ahead of the fill
  task automatic test_edge_dr1();
    setup("edge_dr1");
    env.board.measure_drain = 1'b1;
    env.outs[0].stall_left = 1500;
    env.outs[1].stall_left = 1500;
    start_traffic();
    env.drain(5000, 200000);
    finish_checks();
    for (int f = 0; f < 2; f++) begin
      int p = env.model.feed_setup[f].pair;
      review_expect_stream(f, edge_run(990, 50));
      foreach (env.outs[p].records[i]) begin
        jfh_record record = env.outs[p].records[i];
        if (record.user.kind == REC_MSG && record.user.seq == 1000 && !record.user.buffered)
          fail($sformatf("%s: expected from the buffer", record.describe()));
      end
    end
    if (edge_source_line(0, 1010) != 1) fail("dr1: [1010,1020) of feed 0 was not line B's fill");
    if (edge_source_line(1, 1010) != REC_LINE) fail("dr1: [1010,1020) of feed 1 was not recovered");
    review_expect_register(env.feed_reg(0, FEED_REQUESTS), 0, "feed 0 requests");
    drain_report("dr1");
  endtask

  // a loss that falls due while the frames before it drain, then a cut-through frame
  task automatic test_edge_dr2();
    longint start;
    longint drained_at = -1;
    longint lost_at = -1;
    int last_frame_buffered = 0;
    longint timeout;
    review_start("edge_dr2", 1'b0);
    env.board.measure_drain = 1'b1;
    // the stalled pair's lines drop frames at the line buffer in an order the rules leave free
    loose_pair[0] = 1'b1;
    timeout = ns_cycles(env.global_cfg.recov_timeout_ns);
    monitor_recovery();
    start = cycle;
    until_cycle(start + 250);
    env.outs[0].stall_left = 750;
    until_cycle(start + 1000);
    env.outs[0].ready_percent = 30;
    until_cycle(start + 5000);
    env.outs[0].ready_percent = 100;
    env.drain(5000, 200000);
    monitor_on = 1'b0;
    finish_checks(1'b0);
    review_expect_stream(0, {review_range(1, 100), " G100+5 ", review_range(105, 120)});
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      if (record.user.kind == REC_MSG && record.user.seq == 99 && drained_at < 0)
        drained_at = record.last_cycle;
      if (record.user.kind == REC_GAP) lost_at = record.last_cycle;
      if (record.user.kind == REC_MSG && record.user.seq >= 110 && record.user.buffered)
        last_frame_buffered++;
    end
    if (!request_at.exists(0) || request_at[0].size() != 1) begin
      fail("dr2: expected exactly one request");
    end else begin
      note($sformatf(
           "dr2: loss due near cycle %0d, sequence 99 left at cycle %0d, GAP at %0d",
           request_at[0][0] + timeout,
           drained_at,
           lost_at
           ));
      if (request_at[0][0] + timeout >= drained_at)
        fail("dr2: the loss did not fall due while the frames before it drained");
    end
    if (last_frame_buffered > 0)
      fail($sformatf("dr2: %0d messages of [110,120) drained, expected cut through", last_frame_buffered));
    drain_report("dr2");
  endtask

  // reset with buffered data, held requests and an APB access in flight
  task automatic test_edge_reset();
    longint release_cycle;
    logic [31:0] value;
    int free;
    int pool;
    setup("edge_reset");
    // a live frame held behind a fill's lock and the other line's copy are decided in either order
    loose_pair[0] = 1'b1;
    loose_pair[1] = 1'b1;
    env.server.round_trip = 300;
    start_traffic();
    repeat (1500) @(negedge env.vif.clk);
    env.outs[0].stall_left = 1000000;
    env.req.stall_left = 1000000;
    repeat (2500) @(negedge env.vif.clk);
    read_buffer_status(free, pool);
    note($sformatf("reset: FREE %0d before reset, %0d requests so far", free, env.server.requests));
    if (free == NPAGES) fail("reset: nothing buffered when reset came");
    env.flush_range_checks();

    // reset while an access waits for its access phase
    #0.3ns;
    env.vif.rst_n = 1'b0;
    foreach (env.macs[i]) env.macs[i].reset_window = 1'b1;
    fork
      env.apb.read(REG_ID, value);
    join_none
    repeat (6) @(negedge env.vif.clk);
    #0.5ns;
    env.vif.rst_n = 1'b1;
    release_cycle = cycle;
    env.reset_release_cycle = release_cycle;
    env.model.clear();
    foreach (env.model.feed_setup[f]) env.model.feed_setup[f].enable = 1'b0;
    foreach (env.model.line_enable[i]) env.model.line_enable[i] = 1'b1;
    env.board.clear();
    env.deferred.delete();
    env.in_progress.delete();
    env.request_next_id = 0;
    env.request_id_known = 1'b1;
    env.server.pending.delete();
    env.server.feed_requests.delete();
    env.server.requests = 0;
    env.outs[0].stall_left = 0;
    env.req.stall_left = 0;
    wait fork;
    @(negedge env.vif.clk);
    foreach (env.macs[i]) env.macs[i].reset_window = 1'b0;
    note($sformatf("reset: access started in reset completed at release + %0d",
                   env.apb.done_cycle - release_cycle));
    if (env.apb.done_cycle < release_cycle + 2 || env.apb.done_cycle > release_cycle + 3)
      fail($sformatf(
           "reset: the access started in reset completed %0d cycles after rst_n rose",
           env.apb.done_cycle - release_cycle));
    if (value != ID_VALUE) fail($sformatf("ID reads %h through reset", value));

    // every register back at its reset value and nothing left of the old traffic
    read_buffer_status(free, pool);
    if (free != NPAGES || pool != NPAGES)
      fail($sformatf("reset: BUF_STATUS FREE %0d POOL %0d after reset", free, pool));
    for (int f = 0; f < 2; f++) begin
      expect_read(env.feed_reg(f, FEED_CTRL), 0, "FEED_CTRL after reset");
      expect_read(env.feed_reg(f, FEED_STATUS), 0, "FEED_STATUS after reset");
      review_expect_register(env.feed_reg(f, FEED_GAPS), 0, "FEED_GAPS after reset");
      review_expect_register(env.feed_reg(f, FEED_REQUESTS), 0, "FEED_REQUESTS after reset");
    end
    review_expect_register(env.line_reg(0, LINE_FRAMES), 0, "LINE_FRAMES after reset");

    env.configure();
    env.drain(20000, 2000000);
    finish_checks();
    if (env.server.requests == 0) fail("reset: no request after reset");
  endtask

  // line enables written during traffic
  task automatic test_edge_lineoff();
    setup("edge_lineoff");
    env.enable_line(REC_LINE, 1'b0);
    start_traffic();
    while (env.server.responses == 0 && cycle < 100000) @(negedge env.vif.clk);
    while (env.server.pending.size() > 0 || !env.macs[REC_LINE].idle()) @(negedge env.vif.clk);
    repeat (4) @(negedge env.vif.clk);
    env.enable_line(REC_LINE, 1'b1);
    note("recovery line enabled after its first response");

    edge_wait_idle_line(0, 1000);
    env.enable_line(0, 1'b0);
    note("line 0 disabled");
    while (env.macs[0].beat == 0) @(negedge env.vif.clk);
    edge_wait_idle_line(0, 1000);
    env.enable_line(0, 1'b1);
    note("line 0 enabled");
    env.drain(20000, 400000);
    finish_checks();
    note($sformatf(
         "lineoff: %0d responses sent, %0d taken by the recovery line",
         env.server.responses,
         env.model.line_frames[REC_LINE]
         ));
    if (env.model.line_frames[REC_LINE] >= env.server.responses)
      fail("lineoff: no response reached the recovery line while it was off");
    if (env.server.requests < 3) fail($sformatf("lineoff: %0d requests, expected 3 or more", env.server.requests));
    review_expect_register(env.feed_reg(0, FEED_RECOVERED), 2, "feed 0 recovered");
  endtask

  // heartbeats that start a feed, stale and bad heartbeats, and a third hole
  task automatic test_edge_heartbeat();
    review_start("edge_heartbeat", 1'b1, 300);
    env.drain(20000, 400000);
    finish_checks();
    review_expect_stream(0, edge_run(500, env.model.state[0].expected - 500));
    review_expect_stream(1, review_range(1, 13));
    review_expect_register(env.feed_reg(0, FEED_GAPS), 3, "feed 0 gaps");
    review_expect_register(env.feed_reg(1, FEED_GAPS), 0, "feed 1 gaps");
    review_expect_register(env.line_reg(0, LINE_DUPLICATES), 0, "line 0 duplicates");
    if (env.model.state[0].expected != 542)
      fail($sformatf("heartbeat: the model ends feed 0 at %0d, expected 542", env.model.state[0].expected));
  endtask

  // random losses, aborts, straddles, tags and heartbeats on both pairs under backpressure
  task automatic test_edge_stress();
    setup("edge_stress");
    loose_pair[0] = 1'b1;
    loose_pair[1] = 1'b1;
    foreach (env.outs[p]) env.outs[p].ready_percent = 70;
    env.req.ready_percent = 80;
    env.server.drop_percent = 20;
    env.server.split_percent = 30;
    env.server.messages_per_frame = 4;
    env.server.round_trip = 400;
    start_traffic();
    env.drain(20000, 2000000);
    finish_checks(1'b0);
    for (int f = 0; f < NFEEDS; f++)
      if (env.model.feed_setup[f].enable)
        note($sformatf(
             "stress: feed %0d %0d committed, %0d GAP, %0d END bad, gaps %0d recovered %0d lost %0d",
             f,
             env.board.committed[f],
             env.board.gap_records[f],
             env.board.end_bad[f],
             env.model.feed_gaps[f],
             env.model.feed_recovered[f],
             env.model.feed_lost[f]
             ));
  endtask

  // access rules and refusals of the register reference that regmap leaves out
  task automatic edge_expect_refused_write(logic [ADDR_W-1:0] addr);
    env.apb.write(addr, 32'hA5A5_A5A5, 1'b1);
  endtask

  task automatic test_edge_apb();
    logic [31:0] value;
    logic [31:0] rdata;
    bit error;
    jfh_feed_setup setup1;
    int free;
    int pool;
    env.req.open({capture_dir, "/", test_name, ".pcap"});
    env.reset();
    final_phase = 1'b1;

    // the two low address bits are ignored
    env.apb.write(REG_LOCAL_IP | 14'h3, 32'h0A00_0002);
    expect_read(REG_LOCAL_IP | 14'h1, 32'h0A00_0002, "LOCAL_IP through a misaligned address");

    // unmapped and read-only addresses refuse writes
    edge_expect_refused_write(14'h040);
    edge_expect_refused_write(14'h3FC);
    edge_expect_refused_write(env.line_reg(0, 'h04));
    edge_expect_refused_write(env.line_reg(1, 'h38));
    edge_expect_refused_write(env.line_reg(NRX, LINE_CTRL));
    edge_expect_refused_write(env.line_reg(0, LINE_FRAMES + 4));
    edge_expect_refused_write(env.feed_reg(0, 'h40));
    edge_expect_refused_write(env.feed_reg(0, 'h7C));
    edge_expect_refused_write(env.feed_reg(0, FEED_SESSION));
    edge_expect_refused_write(env.feed_reg(0, FEED_EXPECTED + 4));
    edge_expect_refused_write(env.feed_reg(0, FEED_LOST + 4));
    edge_expect_refused_write(env.feed_reg(NFEEDS, FEED_CTRL));
    expect_refused_read(env.feed_reg(0, 'h7C));
    expect_refused_read(14'h3FC);

    // field widths
    env.apb.write(REG_LOCAL_MAC_HI, 32'hFFFF_FFFF);
    expect_read(REG_LOCAL_MAC_HI, 32'h0000_FFFF, "LOCAL_MAC_HI after all ones");
    env.apb.write(REG_REQ_VLAN, 32'hFFFF_FFFF);
    expect_read(REG_REQ_VLAN, 32'h0001_FFFF, "REQ_VLAN after all ones");
    env.apb.write(REG_RECOV_TIMEOUT, 32'hFFFF_FFFF);
    expect_read(REG_RECOV_TIMEOUT, 32'hFFFF_FFFF, "RECOV_TIMEOUT after all ones");
    env.apb.write(REG_REQ_RATE, 32'h0001_2345);
    expect_read(REG_REQ_RATE, 32'h0000_2345, "REQ_RATE");
    env.apb.write(REG_REQ_BURST, 32'h0000_01FF);
    expect_read(REG_REQ_BURST, 32'h0000_00FF, "REQ_BURST");
    env.apb.write(env.line_reg(REC_LINE, LINE_CTRL), 32'h0);
    expect_read(env.line_reg(REC_LINE, LINE_CTRL), 0, "LINE_CTRL of the recovery line");
    env.apb.write(env.line_reg(REC_LINE, LINE_CTRL), 32'h1);

    // a disabled feed takes a configuration without ENABLE, and refuses PAIR out of range
    setup1 = new();
    setup1.pair = 1;
    setup1.group = 32'hEF0A_0102;
    setup1.port = 31001;
    setup1.quota_kib = 64;
    setup1.hold_ns = 2000;
    setup1.retries = 3;
    env.apb.write(env.feed_reg(1, FEED_GROUP), setup1.group);
    env.apb.write(env.feed_reg(1, FEED_PORT), 32'(setup1.port));
    env.apb.write(env.feed_reg(1, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b0));
    expect_read(env.feed_reg(1, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b0), "FEED_CTRL, disabled");
    value = env.feed_ctrl_value(setup1, 1'b0);
    value[CTRL_PAIR_LSB+:CTRL_PAIR_W] = CTRL_PAIR_W'(NPAIRS);
    env.apb.write(env.feed_reg(1, FEED_CTRL), value, 1'b1);
    expect_read(env.feed_reg(1, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b0), "FEED_CTRL after a refused PAIR");

    // strobed writes to an enabled feed: clearing ENABLE alone is taken, a quota byte is not
    env.apb.write(env.feed_reg(1, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b1));
    value = env.feed_ctrl_value(setup1, 1'b1);
    value[15:8] = 8'h11;
    env.apb.transfer(1'b1, env.feed_reg(1, FEED_CTRL), value, rdata, error, 4'b0010);
    if (!error) fail("a strobed write of QUOTA_KIB to an enabled feed was accepted");
    expect_read(env.feed_reg(1, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b1), "FEED_CTRL after a refused strobe");
    value = env.feed_ctrl_value(setup1, 1'b0);
    value[31:8] = 24'h0;
    env.apb.transfer(1'b1, env.feed_reg(1, FEED_CTRL), value, rdata, error, 4'b0001);
    if (error) fail("a strobed write that clears only ENABLE was refused");
    expect_read(env.feed_reg(1, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b0), "FEED_CTRL after clearing ENABLE");

    // busy for a few cycles after the disable, so FLOOR is refused; later it is taken
    env.apb.write(REG_FLOOR, 32'd400, 1'b1);
    env.apb.read(env.feed_reg(1, FEED_STATUS), value);
    if (!value[STATUS_BUSY_BIT] || value[STATUS_ENABLED_BIT])
      fail($sformatf("FEED_STATUS %h just after the disable: expected busy, not enabled", value));
    repeat (12) @(negedge env.vif.clk);
    env.apb.read(env.feed_reg(1, FEED_STATUS), value);
    if (value[STATUS_BUSY_BIT]) fail($sformatf("FEED_STATUS %h 12 cycles after the disable", value));
    env.apb.write(REG_FLOOR, 32'd400);

    // three enables back to back with a pool for two floors of 400
    for (int f = 3; f < 6; f++) begin
      env.apb.write(env.feed_reg(f, FEED_GROUP), 32'hEF0A_0000 + 32'(f));
      env.apb.write(env.feed_reg(f, FEED_PORT), 32'(31000 + f));
    end
    setup1.pair = 0;
    env.apb.write(env.feed_reg(3, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b1));
    env.apb.write(env.feed_reg(4, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b1));
    env.apb.write(env.feed_reg(5, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b1), 1'b1);
    repeat (8) @(negedge env.vif.clk);
    read_buffer_status(free, pool);
    if (free != NPAGES || pool != NPAGES - 800)
      fail($sformatf("BUF_STATUS FREE %0d POOL %0d with two floors of 400", free, pool));
    env.apb.read(env.feed_reg(5, FEED_STATUS), value);
    if (value[STATUS_ENABLED_BIT]) fail("feed 5 enabled although its floor did not fit");
    for (int f = 3; f < 5; f++) env.apb.write(env.feed_reg(f, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b0));
    repeat (12) @(negedge env.vif.clk);

    // a floor above the buffer is taken while every feed is idle, and then no enable fits
    env.apb.write(REG_FLOOR, 32'hFFFF_FFFF);
    expect_read(REG_FLOOR, 32'((1 << (PAGE_W + 1)) - 1), "FLOOR after all ones");
    env.apb.write(env.feed_reg(3, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b1), 1'b1);
    env.apb.write(REG_FLOOR, 32'd4);
    read_buffer_status(free, pool);
    if (free != NPAGES || pool != NPAGES)
      fail($sformatf("BUF_STATUS FREE %0d POOL %0d with every feed idle", free, pool));
  endtask

  // the proof build's 8-bit sequence across its wrap and across 128
  function automatic string proof_run(u64_t first, u64_t last_end);
    string text = "";
    for (u64_t seq = first; seq != last_end; seq = env.model.wrap(seq + 1))
      text = {text, $sformatf(" %0d", seq)};
    return text.substr(1, text.len() - 1);
  endfunction

  task automatic test_proof_wrap();
    review_start("proof_wrap", 1'b1, 300);
    env.drain(20000, 400000);
    finish_checks();
    review_expect_stream(0, proof_run(236, env.model.state[0].expected));
    review_expect_stream(1, proof_run(116, env.model.state[1].expected));
    for (int f = 0; f < 2; f++) begin
      review_expect_register(env.feed_reg(f, FEED_GAPS), 1, $sformatf("feed %0d gaps", f));
      review_expect_register(env.feed_reg(f, FEED_RECOVERED), 1, $sformatf("feed %0d recovered", f));
    end
    if (env.model.state[0].expected > 100 || env.model.state[1].expected < 128)
      fail("proof_wrap: the feeds did not pass the wrap and 128");
    if (env.model.line_trimmed[1] == 0) fail("proof_wrap: no straddle was trimmed");
  endtask

  // DR-2 at 8 bits: the GAP starts at the drain point that the drained frames left
  task automatic test_proof_dr2();
    longint start;
    int drained = 0;
    int cut_late = 0;
    review_start("proof_dr2", 1'b0);
    loose_pair[0] = 1'b1;
    start = cycle;
    until_cycle(start + 10);
    env.outs[0].stall_left = 600;
    env.drain(5000, 200000);
    finish_checks(1'b0);
    review_expect_stream(0, {proof_run(245, 0), " G0+4 ", proof_run(4, 10)});
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      if (record.user.kind != REC_MSG) continue;
      if (record.user.seq inside {[250 : 255]} && record.user.buffered) drained++;
      if (record.user.seq inside {[7 : 9]} && !record.user.buffered) cut_late++;
    end
    if (drained == 0) begin
      fail("proof_dr2: [250,256) was not drained from the buffer");
      edge_dump(0);
    end
    if (cut_late != 3) fail($sformatf("proof_dr2: %0d of [7,10) cut through, expected 3", cut_late));
  endtask

  // line A alone, and in each round the fills of both feeds' holes back to back on the
  // recovery line
  task automatic test_proof_switch();
    int switches = 0;
    jfh_record previous;
    setup("proof_switch");
    env.board.measure_drain = 1'b1;
    env.server.answer = 1'b0;
    env.enable_line(1, 1'b0);
    start_traffic();
    env.drain(5000, 200000);
    finish_checks();
    for (int f = 0; f < 2; f++) review_expect_stream(f, review_range(10, f == 0 ? 108 : 101));
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      if (record.user.buffered && record.user.kind == REC_MSG && previous != null &&
          previous.user.buffered && previous.user.kind == REC_END &&
          previous.user.feed != record.user.feed)
        switches++;
      previous = record;
    end
    note($sformatf("proof_switch: the drain went from one feed to the other %0d times", switches));
    if (switches < 16)
      fail($sformatf("proof_switch: %0d drain switches between the feeds, expected 16", switches));
    drain_report("proof_switch");
  endtask

  // disable while a response fills the gap and data waits behind it, then enable again
  task automatic test_edge_disable();
    longint disable_cycle;
    longint enable_cycle;
    int records_at_idle;
    logic [31:0] value;
    setup("edge_disable");
    env.server.round_trip = 500;
    env.server.messages_per_frame = 1;
    env.outs[0].ready_percent = 60;
    start_traffic();

    // line 4 is inside a response for feed 0, past its word 7
    while (!(env.macs[REC_LINE].current != null && env.macs[REC_LINE].beat >= 8 &&
             env.server.responses >= 3) && cycle < 100000)
      @(negedge env.vif.clk);
    env.enable_feed(0, 1'b0);
    disable_cycle = cycle;
    note("feed 0 disabled inside a response");
    env.apb.write(env.feed_reg(0, FEED_PORT), 32'(env.model.feed_setup[0].port), 1'b1);
    env.apb.read(env.feed_reg(0, FEED_STATUS), value);
    if (!value[STATUS_BUSY_BIT]) fail($sformatf("FEED_STATUS %h after the disable: not busy", value));
    env.wait_feed_idle(0, 40000);
    records_at_idle = edge_records(0, REC_MSG) + edge_records(0, REC_GAP);
    note($sformatf(
         "disable: feed 0 idle with %0d GAP records and %0d committed",
         env.board.gap_records[0],
         env.board.committed[0]
         ));
    if (env.board.gap_records[0] == 0) fail("disable: the open gap gave no GAP record");
    if (env.board.next[0] != env.model.state[0].expected)
      fail($sformatf(
           "disable: feed 0 idle with delivery at %0d, model N %0d",
           env.board.next[0],
           env.model.state[0].expected
           ));

    // enabled again in the quiet stretch, after the last response has gone by
    edge_wait_idle_line(0, 2000);
    while (env.server.pending.size() > 0 || !env.macs[REC_LINE].idle()) @(negedge env.vif.clk);
    env.enable_feed(0, 1'b1);
    enable_cycle = cycle;
    env.board.fresh_after[0] = enable_cycle;
    if (edge_records(0, REC_MSG) + edge_records(0, REC_GAP) != records_at_idle)
      fail("disable: feed 0 delivered records after it went idle");
    env.drain(20000, 400000);
    finish_checks(1'b0);
    if (env.board.committed[0] == 0) fail("disable: nothing delivered after the enable");
    if (env.board.gap_records[1] != 0) fail("disable: feed 1 has GAP records");
  endtask

  // the longest hold, an odd timeout and 15 retries against a silent server
  task automatic test_edge_timers();
    longint hold;
    longint timeout;
    setup("edge_timers");
    env.server.answer = 1'b0;
    hold = (longint'(env.model.feed_setup[0].hold_ns) * 25 + 63) / 64;
    timeout = (longint'(env.global_cfg.recov_timeout_ns) * 25 + 63) / 64;
    monitor_recovery();
    start_traffic();
    env.drain(40000, 400000);
    monitor_on = 1'b0;
    finish_checks(1'b0);
    if (!request_at.exists(0) || request_at[0].size() != 16) begin
      fail($sformatf("timers: %0d requests, expected 16", request_at.exists(0) ? request_at[0].size() : 0));
      return;
    end
    note($sformatf(
         "timers: first request %0d cycles after the gap, hold %0d cycles",
         request_at[0][0] - request_hole_at[0][0],
         hold
         ));
    // request_at is taken 9 cycles before the server sees the last beat, so it may be a cycle early
    if (request_at[0][0] - request_hole_at[0][0] < hold - 1 ||
        request_at[0][0] - request_hole_at[0][0] > hold + 32)
      fail($sformatf(
           "timers: first request %0d cycles after the gap, hold %0d",
           request_at[0][0] - request_hole_at[0][0],
           hold
           ));
    for (int i = 1; i < 16; i++) begin
      longint spacing = request_at[0][i] - request_at[0][i-1];
      if (spacing < timeout - 6 || spacing > timeout + 32)
        fail($sformatf("timers: retry %0d %0d cycles after the one before, timeout %0d", i, spacing,
                       timeout));
    end
    if (!gap_at.exists(0) || gap_at[0].size() != 1) fail("timers: expected one GAP record");
    else if (gap_at[0][0] - request_at[0][15] < timeout - 6)
      fail($sformatf("timers: GAP %0d cycles after the last request, timeout %0d",
                     gap_at[0][0] - request_at[0][15], timeout));
    review_expect_register(env.feed_reg(0, FEED_REQUESTS), 16, "feed 0 requests");
    review_expect_register(env.feed_reg(0, FEED_LOST), 1, "feed 0 lost");
  endtask

  // many losses with one retry, so gaps end both ways, under backpressure and stalls
  task automatic test_edge_storm();
    setup("edge_storm");
    loose_pair[0] = 1'b1;
    loose_pair[1] = 1'b1;
    lead_bound = 1'b1;
    foreach (env.outs[p]) env.outs[p].ready_percent = 55;
    env.req.ready_percent = 60;
    env.server.drop_percent = 35;
    env.server.split_percent = 40;
    env.server.messages_per_frame = 5;
    env.server.round_trip = 300;
    start_traffic();
    for (int round = 0; round < 6; round++) begin
      repeat (3000) @(negedge env.vif.clk);
      env.outs[round % 2].stall_left = 400;
    end
    env.drain(20000, 2000000);

    // the bounds on the counters leave out frames of a newer session, which the case has none of
    foreach (env.ingress_log[i])
      if (env.ingress_log[i].kind == FRAME_COUNTED &&
          env.ingress_log[i].session != env.model.state[env.ingress_log[i].feed].session)
        fail($sformatf("storm: %s carries session %h", env.ingress_log[i].describe(),
                       env.ingress_log[i].session));
    finish_checks(1'b0);
    for (int f = 0; f < 4; f++)
      note($sformatf(
           "storm: feed %0d %0d committed, %0d GAP covering %0d, %0d END bad, gaps %0d recovered %0d lost %0d, %0d holes not kept",
           f,
           env.board.committed[f],
           env.board.gap_records[f],
           env.board.gap_sequences[f],
           env.board.end_bad[f],
           env.model.feed_gaps[f],
           env.model.feed_recovered[f],
           env.model.feed_lost[f],
           env.model.feed_unkept[f]
           ));
  endtask

  // both copies of a range end bad, whichever line wins, so the range returns as a gap
  task automatic test_edge_bothbad();
    int bad = 0;
    review_start("edge_bothbad", 1'b1, 300);
    env.outs[0].ready_percent = 60;
    env.drain(20000, 400000);
    finish_checks();
    review_expect_stream(0, edge_run(1000, int'(env.model.state[0].expected - 1000)));
    foreach (env.ingress_log[i])
      if (env.ingress_log[i].kind == FRAME_COUNTED && env.ingress_log[i].fcs_error) bad++;
    note($sformatf("bothbad: %0d copies ended bad, %0d END bad records", bad, env.board.end_bad[0]));
    review_expect_register(env.feed_reg(0, FEED_GAPS), 6, "feed 0 gaps");
    review_expect_register(env.feed_reg(0, FEED_RECOVERED), 6, "feed 0 recovered");
    review_expect_register(env.line_reg(0, LINE_FCS_ABORTS), 6, "line 0 fcs aborts");
    review_expect_register(env.line_reg(1, LINE_FCS_ABORTS), 6, "line 1 fcs aborts");
  endtask

  // a disable inside a live frame: the frame completes, and any hole goes out as a GAP
  task automatic test_edge_inflight();
    setup("edge_inflight");
    env.server.answer = 1'b0;
    start_traffic();
    while (!(env.macs[0].current != null && env.macs[0].current.data.size() == 1000 &&
             env.macs[0].beat >= 12 && env.macs[2].current != null &&
             env.macs[2].current.data.size() == 1000 && env.macs[2].beat >= 12) && cycle < 20000)
      @(negedge env.vif.clk);
    env.enable_feed(0, 1'b0);
    env.enable_feed(1, 1'b0);
    note("feeds 0 and 1 disabled inside their long frames");
    if (env.macs[0].current == null || env.macs[2].current == null)
      fail("inflight: a long frame ended before its feed was disabled");
    env.wait_feed_idle(0, 20000);
    env.wait_feed_idle(1, 20000);
    env.drain(3000, 200000);
    final_phase = 1'b1;
    env.board.final_check(1'b1);
    for (int f = 0; f < 2; f++) begin
      note($sformatf(
           "inflight: feed %0d delivered to %0d with %0d GAP records, model N %0d",
           f,
           env.board.next[f],
           env.board.gap_records[f],
           env.model.state[f].expected
           ));
      if (env.board.next[f] != env.model.state[f].expected)
        fail($sformatf(
             "feed %0d: delivery ends before %0d, model N %0d",
             f,
             env.board.next[f],
             env.model.state[f].expected
             ));
      if (env.board.gap_records[f] != f + 1)
        fail($sformatf("feed %0d: %0d GAP records, expected %0d", f, env.board.gap_records[f], f + 1));
    end
    check_counters();
  endtask

  task automatic run_edge(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "edge_wrap": test_edge_wrap();
      "edge_bigjump": test_edge_bigjump();
      "edge_sizes": test_edge_sizes();
      "edge_match": test_edge_match();
      "edge_recfcs": test_edge_recfcs();
      "edge_dr1": test_edge_dr1();
      "edge_dr2": test_edge_dr2();
      "edge_reset": test_edge_reset();
      "edge_lineoff": test_edge_lineoff();
      "edge_heartbeat": test_edge_heartbeat();
      "edge_stress": test_edge_stress();
      "edge_apb": test_edge_apb();
      "edge_disable": test_edge_disable();
      "edge_timers": test_edge_timers();
      "edge_storm": test_edge_storm();
      "edge_bothbad": test_edge_bothbad();
      "edge_inflight": test_edge_inflight();
      "proof_wrap": test_proof_wrap();
      "proof_dr2": test_proof_dr2();
      "proof_switch": test_proof_switch();
      default: handled = 1'b0;
    endcase
  endtask
