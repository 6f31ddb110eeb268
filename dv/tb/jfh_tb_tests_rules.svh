  function automatic int rules_ses_count(int f);
    return int'(env.board.ses_records[f]);
  endfunction

  // the feeds start while one line carries the older session and the other the newer
  task automatic test_session_straddle(string name);
    review_start(name, 1'b0);
    env.drain(3000, 200000);
    finish_checks();
    review_expect_stream(0, {"1000 1001 S ", review_range(1, 9)});
    review_expect_stream(1, review_range(1, 9));
    if (rules_ses_count(0) != 1)
      fail($sformatf("feed 0: %0d SES records, expected 1", rules_ses_count(0)));
    if (rules_ses_count(1) != 0)
      fail($sformatf("feed 1: %0d SES records, expected none", rules_ses_count(1)));
    for (int f = 0; f < 2; f++) begin
      logic [31:0] low;
      logic [31:0] high;
      env.apb.read(env.feed_reg(f, FEED_SESSION), low);
      env.apb.read(env.feed_reg(f, FEED_SESSION) + 4, high);
      if ({high, low} != env.model.state[f].session)
        fail($sformatf(
             "feed %0d FEED_SESSION reads %h, model %h", f, {high, low}, env.model.state[f].session
             ));
    end
  endtask

  // a heartbeat of a newer session changes it, and opens [1, s) when s is after 1
  task automatic test_session_heartbeat();
    review_start("session_heartbeat", 1'b1, 300);
    env.drain(20000, 400000);
    finish_checks();
    review_expect_stream(0, {review_range(1000, 1012), " S ", review_range(1, 14)});
    review_expect_stream(1, {review_range(1000, 1012), " S ", review_range(1, 11)});
    review_expect_register(env.feed_reg(0, FEED_RECOVERED), 1, "feed 0 recovered");
    review_expect_register(env.feed_reg(1, FEED_GAPS), 0, "feed 1 gaps");
    for (int f = 0; f < 2; f++)
      if (rules_ses_count(f) != 1)
        fail($sformatf("feed %0d: %0d SES records, expected 1", f, rules_ses_count(f)));
    if (review_source_line(0, 1) != REC_LINE) fail("session_heartbeat: 1 was not recovered");
  endtask

  // reconfigure and enable while the disabled feed's records are still queued at the output
  task automatic test_buffer_reenable();
    jfh_feed_setup setup0;
    longint accepted_at = -1;
    longint last_old = -1;
    longint refused = 0;
    longint committed;
    logic [31:0] rdata;
    bit error;
    setup("buffer_reenable");
    loose_pair[0] = 1'b1;
    setup0 = env.model.feed_setup[0];
    start_traffic();
    repeat (300) @(negedge env.vif.clk);
    env.outs[0].stall_left = 4000;
    repeat (600) @(negedge env.vif.clk);
    env.enable_feed(0, 1'b0);
    note("feed 0 disabled with its output stalled");

    // every write is refused until the last record of the old configuration has left
    while (accepted_at < 0 && cycle < 60000) begin
      env.apb.transfer(1'b1, env.feed_reg(0, FEED_PORT), 32'(setup0.port + 100), rdata, error);
      if (!error) accepted_at = env.apb.setup_cycle;
      else refused++;
    end
    if (accepted_at < 0) begin
      fail("FEED_PORT of the disabled feed was never accepted");
      return;
    end
    foreach (env.outs[0].records[i])
      if (int'(env.outs[0].records[i].user.feed) == 0) last_old = env.outs[0].records[i].last_cycle;
    note($sformatf(
         "reenable: %0d writes refused, one set up at cycle %0d accepted, last record at cycle %0d",
         refused,
         accepted_at,
         last_old
         ));
    if (refused == 0) fail("no configuration write was refused while records were queued");
    // an access set up in the cycle after the last beat still sees the feed busy
    if (accepted_at <= last_old + 1)
      fail($sformatf(
           "FEED_PORT write set up at cycle %0d accepted, the last record left at cycle %0d",
           accepted_at,
           last_old
           ));
    setup0.port = setup0.port + 100;
    env.enable_feed(0, 1'b1);
    env.board.fresh_after[0] = cycle;
    committed = env.board.committed[0];
    env.drain(3000, 200000);
    finish_checks();
    if (env.board.committed[0] - committed != 20)
      fail($sformatf(
           "%0d messages of the new configuration, expected 20", env.board.committed[0] - committed));
  endtask

  // a line idle at reset drops its first frame, and handles every frame after it
  task automatic test_reset_first();
    jfh_frame first[2];
    jfh_frame second[2];
    env.req.open({capture_dir, "/", test_name, ".pcap"});
    env.reset(8, 1'b0);
    env.load_case({case_dir, "/reset_first.txt"});
    env.configure();
    start_traffic();
    env.drain();
    finish_checks();
    foreach (env.cut_log[i]) begin
      jfh_frame frame = env.cut_log[i];
      if (frame.line <= 1 && first[frame.line] == null) first[frame.line] = frame;
    end
    foreach (env.ingress_log[i]) begin
      jfh_frame frame = env.ingress_log[i];
      if (frame.line <= 1 && second[frame.line] == null) second[frame.line] = frame;
    end
    for (int line = 0; line < 2; line++) begin
      if (first[line] == null || second[line] == null) begin
        fail($sformatf("line %0d sent fewer than two frames", line));
        continue;
      end
      if (!first[line].cut_by_reset)
        fail($sformatf("line %0d: the first frame after reset was not dropped", line));
      if (second[line].cut_by_reset || second[line].kind != FRAME_COUNTED)
        fail($sformatf("line %0d: the second frame after reset was not handled", line));
      if (second[line].id < first[line].id)
        fail($sformatf("line %0d: a frame ahead of the dropped one was handled", line));
      foreach (env.outs[0].records[i])
        if (env.outs[0].records[i].user.timestamp == first[line].timestamp)
          fail($sformatf(
               "line %0d: %s comes from the dropped frame", line, env.outs[0].records[i].describe()));
    end
    if (second[0] != null && env.board.first_seq[0] != second[0].seq)
      fail($sformatf(
           "feed 0 starts at %0d, expected the second frame's %0d",
           env.board.first_seq[0],
           second[0].seq
           ));
    review_expect_stream(0, review_range(second[0].seq, env.model.state[0].expected));
  endtask

  task automatic run_rules(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "session_afirst": test_session_straddle(name);
      "session_bfirst": test_session_straddle(name);
      "session_heartbeat": test_session_heartbeat();
      "buffer_reenable": test_buffer_reenable();
      "reset_first": test_reset_first();
      default: handled = 1'b0;
    endcase
  endtask
