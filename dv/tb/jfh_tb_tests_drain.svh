  // drain idle figures of the scoreboard, against the limit of 2 cycles
  function automatic void drain_report(string name);
    longint record_idle_max = 0;
    foreach (env.outs[p]) begin
      foreach (env.outs[p].records[i]) begin
        jfh_record record = env.outs[p].records[i];
        longint record_idle = record.last_cycle - record.first_cycle + 1 - record.beats;
        if (record.user.buffered && record_idle > record_idle_max) record_idle_max = record_idle;
      end
    end
    note($sformatf(
         "%s: %0d drained records measured, maximum idle %0d cycles, idle within records %0d, fastest drained record %0d cycles after its frame's tlast",
         name,
         env.board.drain_count,
         env.board.drain_idle_max,
         record_idle_max,
         env.board.drain_reach_min
         ));
    if (env.board.drain_count == 0) fail($sformatf("%s: no drained record was measured", name));
    if (env.board.drain_idle_max > 2)
      fail($sformatf(
           "%s: %0d idle cycles between drained records, limit 2", name, env.board.drain_idle_max));
  endfunction

  // drained END records of a pair, oldest first
  function automatic void drain_ends(int p, ref jfh_record ends[$]);
    ends.delete();
    foreach (env.outs[p].records[i])
      if (env.outs[p].records[i].user.kind == REC_END && env.outs[p].records[i].user.buffered)
        ends.push_back(env.outs[p].records[i]);
  endfunction

  function automatic jfh_frame drain_source(jfh_record record);
    return env.board.find(record.user.timestamp, int'(record.user.feed), record.user.seq, 1'b1);
  endfunction

  task automatic drain_start(string name);
    setup(name);
    env.board.measure_drain = 1'b1;
    foreach (env.outs[p]) env.outs[p].ready_percent = 100;
  endtask

  // two feeds of a pair, each filled by line B while the other drains
  task automatic test_drain_alternate();
    jfh_record ends[$];
    int fills[2];
    int switches = 0;
    drain_start("drain_alternate");
    start_traffic();
    env.drain(5000, 400000);
    finish_checks();
    drain_ends(0, ends);
    foreach (ends[i]) begin
      jfh_frame source = drain_source(ends[i]);
      if (source != null && source.line == 1 && ends[i].user.feed < 2) fills[ends[i].user.feed]++;
      if (i > 0 && ends[i].user.feed != ends[i-1].user.feed) switches++;
    end
    note($sformatf(
         "alternate: %0d drained frames, %0d feed switches, fills %0d and %0d",
         ends.size(),
         switches,
         fills[0],
         fills[1]
         ));
    if (fills[0] != 3 || fills[1] != 3)
      fail($sformatf("alternate: %0d and %0d fills drained, expected 3 each", fills[0], fills[1]));
    if (switches < 6) fail($sformatf("alternate: only %0d feed switches in the drain", switches));
    drain_report("alternate");
  endtask

  // fills that cover the first, long messages of buffered frames, so the drain trims them by D
  task automatic test_drain_trim();
    jfh_record ends[$];
    int trimmed = 0;
    drain_start("drain_trim");
    start_traffic();
    env.drain(5000, 400000);
    finish_checks();
    review_expect_stream(0, review_range(1, env.model.state[0].expected));
    drain_ends(0, ends);
    foreach (ends[i]) begin
      jfh_frame source = drain_source(ends[i]);
      if (source != null && source.line == 0 && source.seq != ends[i].user.seq) begin
        trimmed++;
        note($sformatf(
             "trim: %s trimmed by %0d messages", source.describe(), ends[i].user.seq - source.seq));
      end
    end
    if (trimmed != 3) fail($sformatf("trim: %0d drained frames trimmed by D, expected 3", trimmed));
    drain_report("trim");
  endtask

  // 500 one-row frames drained after a fill while the other ports load the banks
  task automatic test_drain_backlog();
    jfh_record ends[$];
    longint drained = 0;
    drain_start("drain_backlog");
    env.server.messages_per_frame = 1;
    env.server.round_trip = 5400;
    start_traffic();
    env.drain(5000, 2000000);
    finish_checks();
    drain_ends(0, ends);
    foreach (ends[i]) if (ends[i].user.feed == 0) drained++;
    note($sformatf(
         "backlog: %0d frames of feed 0 drained, %0d responses on the recovery line",
         drained,
         env.server.responses
         ));
    if (drained < 500) fail($sformatf("backlog: only %0d frames of feed 0 drained", drained));
    if (env.model.feed_recovered[3] != 1 || env.server.responses < 300)
      fail($sformatf(
           "backlog: the recovery line carried %0d responses, recovered %0d",
           env.server.responses,
           env.model.feed_recovered[3]
           ));
    drain_report("backlog");
  endtask

  // fill and buffered heads alternate in sequence after a stall
  task automatic test_drain_lists();
    jfh_record ends[$];
    longint start;
    int alternations = 0;
    int previous_line = -1;
    drain_start("drain_lists");
    start = cycle;
    start_traffic();
    until_cycle(start + 250);
    env.outs[0].stall_left = 1900;
    env.drain(5000, 400000);
    finish_checks();
    review_expect_stream(0, review_range(1, env.model.state[0].expected));
    drain_ends(0, ends);
    foreach (ends[i]) begin
      jfh_frame source = drain_source(ends[i]);
      if (source == null) continue;
      if (previous_line >= 0 && source.line != previous_line) alternations++;
      previous_line = source.line;
    end
    note($sformatf("lists: %0d drained frames, %0d list switches", ends.size(), alternations));
    if (alternations < 39)
      fail($sformatf("lists: only %0d list switches, expected 39", alternations));
    drain_report("lists");
  endtask

  task automatic run_drain(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "drain_alternate": test_drain_alternate();
      "drain_trim": test_drain_trim();
      "drain_backlog": test_drain_backlog();
      "drain_lists": test_drain_lists();
      default: handled = 1'b0;
    endcase
  endtask
