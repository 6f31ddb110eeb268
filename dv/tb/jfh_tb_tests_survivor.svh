  // samples taken after the drive step, so tready is the value for the coming edge
  task automatic sample_after_drive();
    @(negedge env.vif.clk);
    #1ns;
  endtask

  // A source must not wait for tready before it raises tvalid, so with the output register empty
  // and the application holding tready low, the next record's first beat must still be offered.
  task automatic test_out_offer_stalled();
    setup("out_offer_stalled");
    start_traffic();
    for (int window = 0; window < 5; window++) begin
      bit previous_valid;
      bit previous_ready;
      bit offered = 1'b0;
      do sample_after_drive(); while (env.vif.fh_app_tvalid[0] === 1'b1);
      env.outs[0].stall_left = 300;
      previous_valid = 1'b0;
      previous_ready = 1'b1;
      repeat (300) begin
        sample_after_drive();
        if (env.vif.fh_app_tvalid[0] === 1'b1 && !previous_valid && !previous_ready)
          offered = 1'b1;
        previous_valid = env.vif.fh_app_tvalid[0] === 1'b1;
        previous_ready = env.vif.app_fh_tready[0];
      end
      if (!offered)
        fail($sformatf(
             "out_offer_stalled: no record offered on pair 0 during stall %0d of 300 cycles", window
             ));
      repeat (200) @(negedge env.vif.clk);
    end
    env.drain();
    finish_checks();
  endtask

  // the fork reads a class member, because it would keep its own copy of a task's variable
  bit alternating;

  // Straddling frames on both lines are trimmed on the cut-through and on the drained path. The
  // output alternates between full rate and slow_percent, so that frames are buffered in turns.
  task automatic test_trim_straddle(string name, int slow_percent);
    longint trimmed = 0;
    int cut_trimmed = 0;
    int drained_trimmed = 0;
    alternating = 1'b1;
    setup(name);
    start_traffic();
    fork
      begin
        while (alternating) begin
          env.outs[0].ready_percent = 100;
          repeat (1200) @(negedge env.vif.clk);
          if (!alternating) break;
          env.outs[0].ready_percent = slow_percent;
          repeat (800) @(negedge env.vif.clk);
        end
        env.outs[0].ready_percent = 100;
      end
    join_none
    while (!env.ingress_idle()) @(negedge env.vif.clk);
    alternating = 1'b0;
    env.outs[0].ready_percent = 100;
    env.drain();
    finish_checks();
    check_status_idle();
    for (int line = 0; line < 2; line++) trimmed += env.model.line_trimmed[line];
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      jfh_frame source;
      if (record.user.kind != REC_END || !record.user.good || record.user.length == 0) continue;
      source = env.board.find(record.user.timestamp, int'(record.user.feed), record.user.seq, 1'b0);
      if (source == null || source.seq == record.user.seq) continue;
      if (record.user.buffered) drained_trimmed++;
      else cut_trimmed++;
    end
    note($sformatf(
         "%s: %0d messages trimmed, %0d trimmed frames cut through, %0d drained",
         name,
         trimmed,
         cut_trimmed,
         drained_trimmed
         ));
    if (cut_trimmed == 0 || drained_trimmed == 0)
      fail($sformatf("%s: trimmed frames did not take both the cut-through and the drained path",
                     name));
  endtask

  task automatic wait_feed_lost(int f, longint target);
    longint value;
    longint start = cycle;
    do begin
      env.read_counter(env.feed_reg(f, FEED_LOST), value);
      if (cycle - start > 20000) begin
        fail($sformatf("feed %0d LOST reads %0d after 20000 cycles, expected %0d", f, value, target));
        return;
      end
    end while (value < target);
  endtask

  // the model's open holes of a feed reach count, or drop to none when count is zero
  task automatic wait_model_holes(int f, int count);
    longint start = cycle;
    while (count == 0 ? env.model.state[f].hole_start.size() > 0 :
           env.model.state[f].hole_start.size() < count) begin
      @(negedge env.vif.clk);
      if (cycle - start > 20000) begin
        fail($sformatf("feed %0d: the model did not reach %0d open holes", f, count));
        return;
      end
    end
  endtask

  // Each loss is declared while buffered data before its hole still waits for the output, so
  // its GAP must wait for that data and the data after the hole must wait for the GAP. The
  // testbench learns of a loss from its GAP record, so the output lets each GAP out before the
  // next request.
  task automatic test_loss_behind_backlog();
    setup("loss_behind_backlog");
    env.board.measure_drain = 1'b1;
    env.server.answer = 1'b0;
    start_traffic();

    // output slowed from the first hole until both holes are lost
    wait_model_holes(0, 1);
    env.outs[0].ready_percent = 8;
    wait_feed_lost(0, 2);
    repeat (300) @(negedge env.vif.clk);
    env.outs[0].ready_percent = 100;

    // output stopped from the third GAP until the fourth hole is lost
    while (env.board.gap_records[0] < 3) @(negedge env.vif.clk);
    env.outs[0].stall_left = 1000000;
    wait_feed_lost(0, 4);
    repeat (100) @(negedge env.vif.clk);
    env.outs[0].stall_left = 0;

    env.drain(20000, 2000000);
    finish_checks(1'b0);
    if (env.board.gap_records[0] != 4)
      fail($sformatf("loss_behind_backlog: %0d GAP records, expected 4", env.board.gap_records[0]));
    drain_report("loss_behind_backlog");
  endtask

  // line B's copy of an appended frame waits for line A's frame and replays it when it ends bad
  task automatic test_append_abort_replay();
    test_recovery("append_abort_replay", 1'b1, 2000, 100, 100);
    if (env.model.line_fcs_aborts[0] != 5)
      fail($sformatf(
           "append_abort_replay: %0d FCS aborts on line 0, expected 5",
           env.model.line_fcs_aborts[0]
           ));
  endtask

  // A full bucket lets REQ_BURST requests out together, and at most one more token can arrive
  // within a window shorter than REQ_RATE.
  task automatic test_request_burst();
    longint window = 300;
    longint at[$];
    int burst;
    int together = 0;
    setup("request_burst");
    env.server.answer = 1'b1;
    env.server.round_trip = 300;
    monitor_recovery();
    start_traffic();
    env.drain(20000, 2000000);
    monitor_on = 1'b0;
    finish_checks(1'b1);
    foreach (request_at[f]) foreach (request_at[f][i]) at.push_back(request_at[f][i]);
    at.sort();
    burst = int'(env.global_cfg.req_burst);
    if (at.size() < 6) begin
      fail($sformatf("request_burst: %0d requests for 6 gaps", at.size()));
      return;
    end
    foreach (at[i]) if (at[i] - at[0] < window) together++;
    note($sformatf(
         "request_burst: %0d requests within %0d cycles of the first, REQ_BURST %0d, REQ_RATE %0d",
         together,
         window,
         burst,
         env.global_cfg.req_interval
         ));
    if (together < burst || together > burst + 1)
      fail($sformatf(
           "request_burst: %0d requests within %0d cycles of the first, the full bucket allows %0d or %0d",
           together,
           window,
           burst,
           burst + 1
           ));
  endtask

  task automatic expect_line_ctrl(int line, logic [31:0] expected);
    logic [31:0] value;
    env.apb.read(env.line_reg(line, LINE_CTRL), value);
    if (value != expected)
      fail($sformatf("LINE_CTRL[%0d] reads %h, expected %h", line, value, expected));
  endtask

  // a cleared LINE_CTRL enable makes its line ignore all traffic, and setting it again restores it
  task automatic test_line_ctrl_enable();
    longint start;
    setup("line_ctrl_enable");
    start_traffic();
    start = cycle;

    // line 1 off for the second phase
    until_cycle(start + 1700);
    env.enable_line(1, 1'b0);
    env.apb.write(env.line_reg(1, LINE_FRAMES), 32'h0, 1'b1);
    expect_line_ctrl(0, 1);
    expect_line_ctrl(1, 0);

    // line 0 off and line 1 back for the third
    until_cycle(start + 4600);
    env.enable_line(1, 1'b1);
    env.enable_line(0, 1'b0);
    expect_line_ctrl(0, 0);
    expect_line_ctrl(1, 1);
    expect_line_ctrl(2, 1);

    env.drain();
    finish_checks();
    if (env.model.line_frames[0] == env.model.line_frames[2] ||
        env.model.line_frames[1] == env.model.line_frames[3])
      fail("line_ctrl_enable: the disabled lines counted as many frames as the enabled ones");
  endtask

  // FEED_SESSION reads back each feed's session, low word first
  task automatic test_session_readback();
    setup("session_readback");
    start_traffic();
    env.drain();
    finish_checks();
    for (int f = 0; f < NFEEDS; f++) begin
      logic [31:0] low;
      logic [31:0] high;
      if (!env.model.feed_setup[f].enable || !env.model.state[f].started) continue;
      env.apb.read(env.feed_reg(f, FEED_SESSION), low);
      env.apb.read(env.feed_reg(f, FEED_SESSION) + 4, high);
      if ({high, low} != 64'(env.model.state[f].session))
        fail($sformatf(
             "feed %0d FEED_SESSION reads %h, model %h", f, {high, low}, env.model.state[f].session
             ));
    end
    if (env.board.ses_records[0] != 1)
      fail($sformatf("%0d SES records for feed 0, expected 1", env.board.ses_records[0]));
  endtask

  task automatic run_survivor(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "out_offer_stalled": test_out_offer_stalled();
      "trim_straddle_inflight": test_trim_straddle("trim_straddle_inflight", 50);
      "trim_straddle_serial": test_trim_straddle("trim_straddle_serial", 20);
      "loss_behind_backlog": test_loss_behind_backlog();
      "append_abort_replay": test_append_abort_replay();
      "request_burst": test_request_burst();
      "line_ctrl_enable": test_line_ctrl_enable();
      "session_readback": test_session_readback();
      default: handled = 1'b0;
    endcase
  endtask
