  // requests carry the REQ_VLAN tag, and tagged fills arrive on the recovery line
  task automatic test_cover_reqvlan();
    test_recovery("cover_reqvlan", 1'b1, 400);
    if (env.server.requests == 0) fail("cover_reqvlan: no tagged request reached the server");
    review_expect_register(env.feed_reg(0, FEED_GAPS), 4, "feed 0 gaps");
  endtask

  // recovery copies deferred behind line B's fills, heartbeat starts, one-byte trims and short
  // tagged frames, all against the model
  task automatic test_cover_rules();
    test_arbitration("cover_rules", 100);
    if (env.model.line_duplicates[REC_LINE] != 2)
      fail($sformatf(
           "cover_rules: %0d recovery copies were duplicates, expected 2",
           env.model.line_duplicates[REC_LINE]
           ));
    if (env.model.line_fcs_aborts[REC_LINE] != 1)
      fail($sformatf(
           "cover_rules: %0d recovery copies ended bad, expected 1",
           env.model.line_fcs_aborts[REC_LINE]
           ));
    if (env.model.line_malformed[2] != 4)
      fail($sformatf(
           "cover_rules: %0d short tagged frames were malformed, expected 4",
           env.model.line_malformed[2]
           ));
    if (env.model.line_trimmed[3] != 40)
      fail($sformatf(
           "cover_rules: %0d messages trimmed on line 3, expected 40", env.model.line_trimmed[3]));
  endtask

  // requests under a slow tready while line B's late copies fill their gaps, so some requests
  // are taken back before they leave
  task automatic test_cover_withdraw();
    test_recovery("cover_withdraw", 1'b1, 400, 10, 100);
    note($sformatf(
         "cover_withdraw: %0d requests for %0d gaps, %0d recovered",
         env.server.requests,
         env.model.feed_gaps[0],
         env.model.feed_recovered[0]
         ));
    if (env.model.feed_gaps[0] < 6)
      fail($sformatf("cover_withdraw: %0d gaps, expected at least 6", env.model.feed_gaps[0]));
  endtask

  // quota refusals while feed 0's gap is in its hold time and feed 1's request is held by a
  // request port that never takes it; the server answers once the traffic has ended
  task automatic test_cover_pressure();
    setup("cover_pressure");
    env.commit_delay = 24;
    env.server.answer = 1'b0;
    env.req.ready_percent = 0;
    monitor_recovery();
    poll_overflows('{0, 1, 2, 3});
    start_traffic();
    repeat (6500) @(negedge env.vif.clk);
    env.req.ready_percent = 100;
    env.server.answer = 1'b1;
    env.drain(20000, 2000000);
    monitor_on = 1'b0;
    overflow_polling = 1'b0;
    repeat (40) @(negedge env.vif.clk);
    final_phase = 1'b1;
    env.board.final_check(1'b1);
    check_counters();
    for (int f = 0; f < 2; f++) begin
      longint lost;
      env.read_counter(env.feed_reg(f, FEED_LOST), lost);
      note($sformatf(
           "cover_pressure: feed %0d %0d GAP records, %0d lost, next %0d, model N %0d",
           f,
           env.board.gap_records[f],
           lost,
           env.board.next[f],
           env.model.state[f].expected
           ));
      if (lost == 0) fail($sformatf("cover_pressure: feed %0d lost nothing to pressure", f));
      if (!gap_at.exists(f) || gap_at[f].size() == 0)
        fail($sformatf("cover_pressure: feed %0d has no GAP record", f));
      else if (f == 0 &&
               gap_at[f][0] - gap_hole_at[f][0] >= ns_cycles(env.model.feed_setup[0].hold_ns))
        fail($sformatf(
             "cover_pressure: feed 0 GAP %0d cycles after its gap, not within the hold time",
             gap_at[f][0] - gap_hole_at[f][0]
             ));
      if (env.board.next[f] != env.model.state[f].expected)
        fail($sformatf(
             "cover_pressure: feed %0d delivery ends before %0d, model N %0d",
             f,
             env.board.next[f],
             env.model.state[f].expected
             ));
    end
  endtask

  // line A fills, a heartbeat and a session change first seen on line B, and recovery copies
  // held behind line A's aborted appends
  task automatic test_cover_lines();
    test_arbitration("cover_lines", 100);
    if (env.board.ses_records[0] != 1)
      fail($sformatf(
           "cover_lines: %0d SES records for feed 0, expected 1", env.board.ses_records[0]));
    if (env.model.line_duplicates[REC_LINE] != 2)
      fail($sformatf(
           "cover_lines: %0d recovery copies were duplicates, expected 2",
           env.model.line_duplicates[REC_LINE]
           ));
    if (env.model.line_fcs_aborts[2] != 2 || env.model.line_fcs_aborts[REC_LINE] != 1)
      fail($sformatf(
           "cover_lines: %0d aborts on line 2 and %0d on the recovery line, expected 2 and 1",
           env.model.line_fcs_aborts[2],
           env.model.line_fcs_aborts[REC_LINE]
           ));
  endtask

  // a fill closes the last hole under a tail lock, an append is trimmed by N and a heartbeat
  // ends bad
  task automatic test_cover_holes();
    test_arbitration("cover_holes", 100);
    if (env.model.feed_gaps[0] != 3)
      fail($sformatf("cover_holes: %0d gaps, expected 3", env.model.feed_gaps[0]));
    if (env.model.line_trimmed[1] != 5)
      fail($sformatf(
           "cover_holes: %0d messages trimmed on line 1, expected 5", env.model.line_trimmed[1]));
    if (env.model.line_fcs_aborts[0] != 1)
      fail($sformatf(
           "cover_holes: %0d aborts on line 0, expected 1", env.model.line_fcs_aborts[0]));
  endtask

  // two holes kept and a third past the FIFO; line B fills the kept ones, so the third becomes
  // the head gap only when the drain reaches it, and its hold starts then
  task automatic test_cover_report();
    longint hold;
    longint reached = -1;
    review_start("cover_report", 1'b1, 200);
    hold = ns_cycles(env.model.feed_setup[0].hold_ns);
    monitor_recovery();
    env.drain(5000, 400000);
    monitor_on = 1'b0;
    finish_checks();
    // the drain reaches 41 with the END of [36,41)
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      if (record.user.kind == REC_END && record.user.good && record.user.seq == 36 && reached < 0)
        reached = record.last_cycle;
    end
    review_expect_stream(0, review_range(1, 61));
    if (env.model.feed_gaps[0] != 3 || env.model.feed_recovered[0] != 3)
      fail($sformatf(
           "cover_report: %0d gaps and %0d recovered, expected 3 and 3",
           env.model.feed_gaps[0],
           env.model.feed_recovered[0]
           ));
    if (!request_at.exists(0) || request_at[0].size() != 1 || env.server.requests != 1) begin
      fail($sformatf("cover_report: %0d requests, expected 1", env.server.requests));
    end else begin
      longint waited = request_at[0][0] - reached;
      note($sformatf(
           "cover_report: request first %0d count %0d, %0d cycles after the drain reached the hole",
           env.server.request_firsts[0],
           env.server.request_counts[0],
           waited
           ));
      if (env.server.request_firsts[0] != 41 || env.server.request_counts[0] != 5)
        fail("cover_report: the request is not for the third hole [41,46)");
      if (waited < hold - 16 || waited > hold + 64)
        fail($sformatf(
             "cover_report: request %0d cycles after the hole became the head gap, hold %0d",
             waited,
             hold
             ));
    end
  endtask

  // copies of both lines deferred behind a recovery fill are decided again, with line B's 0 to
  // 15 cycles after line A's and four frames of another feed queued behind each; the last fill
  // ends bad and the server's answer to the request fills the gap
  task automatic test_cover_retry();
    test_recovery("cover_retry", 1'b1, 200, 100, 100);
    review_expect_stream(0, review_range(1, 355));
    if (env.model.feed_gaps[0] != 17 || env.model.feed_recovered[0] != 17)
      fail($sformatf(
           "cover_retry: %0d gaps and %0d recovered, expected 17 and 17",
           env.model.feed_gaps[0],
           env.model.feed_recovered[0]
           ));
    // both lines deliver past each hole at once, so each is requested without a hold
    if (env.server.requests != 17)
      fail($sformatf("cover_retry: %0d requests, expected 17", env.server.requests));
    if (env.model.line_fcs_aborts[REC_LINE] != 1)
      fail("cover_retry: the last fill did not end bad");
    if (env.board.committed[1] != 68 || env.board.committed[2] != 68)
      fail($sformatf(
           "cover_retry: %0d and %0d messages of the queued feeds, expected 68 each",
           env.board.committed[1],
           env.board.committed[2]
           ));
  endtask

  // the only hole is declared lost by its timeout while line A's long append holds the tail
  // lock; the GAP comes no earlier than the timeout and the append and later frames follow it
  task automatic test_cover_losstail();
    longint timeout;
    jfh_frame append;
    review_start("cover_losstail", 1'b0, 200);
    timeout = ns_cycles(env.global_cfg.recov_timeout_ns);
    monitor_recovery();
    env.drain(3000, 200000);
    monitor_on = 1'b0;
    finish_checks(1'b0);
    review_expect_stream(0, {review_range(1, 10), " G10+10 ", review_range(20, 45)});
    foreach (env.ingress_log[i])
      if (env.ingress_log[i].line == 0 && env.ingress_log[i].seq == 30) append = env.ingress_log[i];
    if (!gap_at.exists(0) || gap_at[0].size() != 1 || !request_at.exists(0) ||
        request_at[0].size() != 1) begin
      fail("cover_losstail: expected one request and one GAP");
    end else begin
      longint waited = gap_at[0][0] - request_at[0][0];
      note($sformatf(
           "cover_losstail: GAP %0d cycles after the request (timeout %0d), append [%0d, %0d], GAP at %0d",
           waited,
           timeout,
           append.word7_cycle,
           append.last_cycle,
           gap_at[0][0]
           ));
      if (waited < timeout || waited > timeout + 64)
        fail($sformatf(
             "cover_losstail: GAP %0d cycles after the request, timeout %0d", waited, timeout));
    end
  endtask

  task automatic run_cover(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "cover_reqvlan": test_cover_reqvlan();
      "cover_rules": test_cover_rules();
      "cover_withdraw": test_cover_withdraw();
      "cover_pressure": test_cover_pressure();
      "cover_lines": test_cover_lines();
      "cover_holes": test_cover_holes();
      "cover_report": test_cover_report();
      "cover_retry": test_cover_retry();
      "cover_losstail": test_cover_losstail();
      default: handled = 1'b0;
    endcase
  endtask
