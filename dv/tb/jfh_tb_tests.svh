class jfh_tests;
  jfh_env env;
  string  case_dir;
  string  capture_dir;
  string  test_name;

  function new(jfh_env env);
    this.env = env;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "tests/cases";
    if (!$value$plusargs("capture=%s", capture_dir)) capture_dir = ".";
  endfunction

  // wait until the drive step of cycle target can still be changed
  task automatic until_cycle(longint target);
    while (1) begin
      @(negedge env.vif.clk);
      #0.5ns;
      if (cycle >= target - 1) return;
    end
  endtask

  task automatic start_traffic();
    foreach (env.macs[i]) env.macs[i].enabled = 1'b1;
  endtask

  task automatic setup(string name);
    env.req.open({capture_dir, "/", test_name, ".pcap"});
    env.reset();
    env.load_case({case_dir, "/", name, ".txt"});
    env.configure();
  endtask

  // per-feed results and every counter against the model
  task automatic check_feeds(bit expect_no_gap = 1'b1);
    for (int f = 0; f < NFEEDS; f++) begin
      jfh_feed_state st = env.model.state[f];
      if (!env.model.feed_setup[f].enable) continue;
      if (!st.started) continue;
      note($sformatf(
           "feed %0d: %0d committed, %0d GAP records covering %0d, next %0d, model N %0d F %0d",
           f,
           env.board.committed[f],
           env.board.gap_records[f],
           env.board.gap_sequences[f],
           env.board.next[f],
           st.expected,
           st.frontier
           ));
      if (!env.board.started[f]) begin
        fail($sformatf("feed %0d: nothing delivered, model N %0d", f, st.expected));
        continue;
      end
      if (env.model.has_hole(f)) begin
        fail($sformatf(
             "feed %0d: the model still has hole [%0d, %0d)", f, st.hole_start[0], st.hole_end[0]));
      end
      if (env.board.next[f] != st.expected)
        fail($sformatf(
             "feed %0d: delivery ends before %0d, model N is %0d", f, env.board.next[f], st.expected
             ));
      if (expect_no_gap && env.board.gap_records[f] != 0)
        fail($sformatf("feed %0d: %0d unexpected GAP records", f, env.board.gap_records[f]));
    end
  endtask

  // lines of a pair whose output was stalled may overflow at timing the model does not fix, so
  // their duplicates and overflows are checked as a sum
  bit loose_pair[NPAIRS];

  // Past the hole FIFO F follows D, which the block moves when a record is handed to jfh_out and
  // the model only when the record leaves the port. With lead_bound every counter that the
  // interface specification lets differ from a count kept with the port's D (section Drain point
  // and the port) is checked against the model within that difference, from lead_frames,
  // lead_sequences and the model's holes that were not kept.
  bit lead_bound;

  // most sequences from the port's D to D, and the segments held between the hand-off and the port
  localparam longint LEAD_SEQUENCES = 971;
  localparam int LEAD_SEGMENTS = 3;

  // A frame is decided at its word 7, or when every frame of its feed that it waits for has
  // ended. The decision is taken to fall from LEAD_MARGIN cycles before the one to LEAD_MARGIN
  // cycles after the other, which covers the feed table's read ahead of word 7 and the decision
  // pipeline.
  localparam longint LEAD_MARGIN = 8;

  // per line, the frames that meet the lead and the sequences of theirs in it
  longint lead_frames[NRX];
  longint lead_sequences[NRX];

  // per pair, the END, GAP and SES records in port order, with the port's D of their feed after
  // each
  longint segment_cycle[NPAIRS][$];
  int segment_feed[NPAIRS][$];
  u64_t segment_point[NPAIRS][$];
  // the ingress frame of an END record, which cannot be in D before that frame has ended
  jfh_frame segment_source[NPAIRS][$];
  // the first sequence that each feed's stream delivers or reports lost, where D starts
  u64_t stream_start[int];

  function automatic void collect_segments();
    stream_start.delete();
    for (int p = 0; p < NPAIRS; p++) begin
      u64_t point[int];
      segment_cycle[p].delete();
      segment_feed[p].delete();
      segment_point[p].delete();
      segment_source[p].delete();
      foreach (env.outs[p].records[i]) begin
        jfh_record record = env.outs[p].records[i];
        int f = int'(record.user.feed);
        if (!stream_start.exists(f) &&
            (record.user.kind == REC_GAP || (record.user.kind == REC_END && record.user.good)))
          stream_start[f] = record.user.seq;
      end
      foreach (env.outs[p].records[i]) begin
        jfh_record record = env.outs[p].records[i];
        int f = int'(record.user.feed);
        if (record.user.kind == REC_MSG) continue;
        if (!point.exists(f)) point[f] = stream_start.exists(f) ? stream_start[f] : 0;
        case (record.user.kind)
          REC_END:
          if (record.user.good && record.user.length != 0)
            point[f] = env.model.wrap(record.user.seq + u64_t'(record.user.length));
          REC_GAP: point[f] = env.model.wrap(record.user.seq + record.word);
          default: point[f] = 1;
        endcase
        segment_cycle[p].push_back(record.last_cycle);
        segment_feed[p].push_back(f);
        segment_point[p].push_back(point[f]);
        segment_source[p].push_back(record.user.kind == REC_END ? env.board.find_end(record, 1'b1) :
                                    null);
      end
    end
  endfunction

  // segments of pair p that transferred before cycle at
  function automatic int segments_before(int p, longint at);
    int low = 0;
    int high = segment_cycle[p].size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (segment_cycle[p][middle] < at) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // the port's D of feed f once the first count segments of its pair have transferred
  function automatic u64_t port_point(int f, int count);
    int p = env.model.feed_setup[f].pair;
    if (count > segment_cycle[p].size()) count = segment_cycle[p].size();
    for (int i = count - 1; i >= 0; i--) if (segment_feed[p][i] == f) return segment_point[p][i];
    return stream_start.exists(f) ? stream_start[f] : 0;
  endfunction

  // A frame meets the lead when its range holds a sequence at or after the port's D and before
  // D. At a decision D lies at most LEAD_SEGMENTS segments ahead of the port, so the lead of a
  // frame is taken from the port's D at the start of its decision window to the port's D after
  // the LEAD_SEGMENTS segments that follow the window's end. Segments reach the port in the
  // order they are handed over, so the count stops at the frame's own END and at an END whose
  // frame had not ended by the window's end, as neither can be in D at the decision.
  function automatic int segments_in_lead(jfh_frame frame, int p, longint window_end);
    int count = segments_before(p, window_end);
    for (int extra = 0; extra < LEAD_SEGMENTS && count < segment_cycle[p].size(); extra++) begin
      jfh_frame source = segment_source[p][count];
      if (source != null && (source == frame || source.last_cycle >= window_end)) break;
      count++;
    end
    return count;
  endfunction

  function automatic void measure_lead();
    jfh_frame frames[$];
    longint decided_by[$];
    foreach (lead_frames[line]) begin
      lead_frames[line] = 0;
      lead_sequences[line] = 0;
    end
    collect_segments();
    // counted frames in the order of their word 7, line A ahead of line B
    foreach (env.ingress_log[i]) begin
      jfh_frame frame = env.ingress_log[i];
      int at;
      if (frame.kind != FRAME_COUNTED || frame.feed < 0 || !env.board.started[frame.feed]) continue;
      at = frames.size();
      while (at > 0 && (frames[at-1].word7_cycle > frame.word7_cycle ||
                        (frames[at-1].word7_cycle == frame.word7_cycle &&
                         frames[at-1].line > frame.line)))
        at--;
      frames.insert(at, frame);
    end

    // end of each decision window, after the frames of the feed and of the line it waits for
    foreach (frames[i]) begin
      jfh_frame frame = frames[i];
      longint window_end = frame.word7_cycle + LEAD_MARGIN;
      for (int j = 0; j < i; j++) begin
        jfh_frame other = frames[j];
        longint other_end = (other.last_cycle > decided_by[j]) ? other.last_cycle : decided_by[j];
        if (other.line == frame.line && decided_by[j] >= frame.word7_cycle &&
            decided_by[j] + LEAD_MARGIN > window_end)
          window_end = decided_by[j] + LEAD_MARGIN;
        if (other.line != frame.line && other.feed == frame.feed &&
            other.last_cycle >= frame.word7_cycle && other_end + LEAD_MARGIN > window_end)
          window_end = other_end + LEAD_MARGIN;
      end
      decided_by.push_back(window_end);
    end

    foreach (frames[i]) begin
      jfh_frame frame = frames[i];
      int p = env.model.feed_setup[frame.feed].pair;
      u64_t low = port_point(frame.feed, segments_before(p, frame.word7_cycle - LEAD_MARGIN));
      u64_t high = port_point(frame.feed, segments_in_lead(frame, p, decided_by[i]));
      u64_t first = env.model.earlier(frame.seq, low) ? low : frame.seq;
      u64_t last_end = env.model.earlier(high, frame.end_seq()) ? high :
          env.model.wrap(frame.end_seq());
      u64_t overlap;
      // D enters the rules only while a hole is not kept or a newer session is refused
      if (!frame.lead_exposed) continue;
      if (frame.count == 0 || !env.model.earlier(first, last_end)) continue;
      overlap = env.model.wrap(last_end - first);
      lead_frames[frame.line]++;
      lead_sequences[frame.line] += (overlap > LEAD_SEQUENCES) ? LEAD_SEQUENCES : longint'(overlap);
    end
    for (int line = 0; line <= NLINES; line++)
      note($sformatf(
           "lead: line %0d, %0d frames meet the lead with %0d sequences in it",
           line,
           lead_frames[line],
           lead_sequences[line]
           ));
  endfunction

  // A frame deferred behind a lock and a fresh copy from the other line may be decided in either
  // order, which moves a duplicate between the two lines. With pair_duplicates the duplicates
  // of a pair are compared as one sum, within the lead of both lines with lead_bound, and each
  // line's overflows still on their own.
  bit pair_duplicates;

  task automatic check_within(string name, logic [ADDR_W-1:0] addr, longint expected,
                              longint slack);
    longint value;
    env.read_counter(addr, value);
    note($sformatf("counter %s = %0d, model %0d, allowed difference %0d", name, value, expected,
                   slack));
    if (value < expected - slack || value > expected + slack)
      fail($sformatf(
           "counter %s reads %0d, model %0d, more than %0d apart", name, value, expected, slack));
  endtask

  task automatic check_counters();
    if (lead_bound) measure_lead();
    for (int line = 0; line <= NLINES; line++) begin
      string prefix = $sformatf("line %0d ", line);
      bit loose = line < NLINES && loose_pair[line/2];
      env.check_counter({prefix, "frames"}, env.line_reg(line, LINE_FRAMES),
                        env.model.line_frames[line]);
      if (lead_bound) begin
        if (!loose) begin
          if (!pair_duplicates || line == REC_LINE)
            check_within({prefix, "duplicates"}, env.line_reg(line, LINE_DUPLICATES),
                         env.model.line_duplicates[line],
                         lead_frames[line] + env.order_duplicates[line]);
          check_within({prefix, "overflows"}, env.line_reg(line, LINE_OVERFLOWS),
                       env.model.line_overflows[line], lead_frames[line]);
        end
        check_within({prefix, "trimmed"}, env.line_reg(line, LINE_TRIMMED),
                     env.model.line_trimmed[line], lead_sequences[line] + env.order_trimmed[line]);
      end else begin
        // exact unless two decisions of the line may go in either order
        if (!loose) begin
          if (!pair_duplicates || line == REC_LINE)
            check_within({prefix, "duplicates"}, env.line_reg(line, LINE_DUPLICATES),
                         env.model.line_duplicates[line], env.order_duplicates[line]);
          env.check_counter({prefix, "overflows"}, env.line_reg(line, LINE_OVERFLOWS),
                            env.model.line_overflows[line]);
        end
        check_within({prefix, "trimmed"}, env.line_reg(line, LINE_TRIMMED),
                     env.model.line_trimmed[line], env.order_trimmed[line]);
      end
      env.check_counter({prefix, "fcs aborts"}, env.line_reg(line, LINE_FCS_ABORTS),
                        env.model.line_fcs_aborts[line]);
      env.check_counter({prefix, "malformed"}, env.line_reg(line, LINE_MALFORMED),
                        env.model.line_malformed[line]);
    end
    for (int p = 0; p < NPAIRS && pair_duplicates; p++) begin
      longint sum = 0;
      longint expected = 0;
      longint lead = 0;
      for (int line = 2 * p; line < 2 * p + 2; line++) begin
        longint value;
        env.read_counter(env.line_reg(line, LINE_DUPLICATES), value);
        note($sformatf("line %0d duplicates = %0d, model %0d", line, value,
                       env.model.line_duplicates[line]));
        sum += value;
        expected += env.model.line_duplicates[line];
        if (lead_bound) lead += lead_frames[line];
        lead += env.order_duplicates[line];
      end
      if (sum < expected - lead || sum > expected + lead)
        fail($sformatf("pair %0d: duplicates add up to %0d, model %0d, %0d frames meet the lead", p,
                       sum, expected, lead));
    end
    for (int p = 0; p < NPAIRS; p++) begin
      longint sum = 0;
      longint expected = 0;
      longint ended_bad = 0;
      longint lead = 0;
      if (!loose_pair[p]) continue;
      // an overflowed frame that would have ended bad is no duplicate in the model
      foreach (env.ingress_log[i])
        if (env.ingress_log[i].line / 2 == p && env.ingress_log[i].line < NLINES &&
            env.ingress_log[i].kind == FRAME_COUNTED && !env.ingress_log[i].good())
          ended_bad++;
      for (int line = 2 * p; line < 2 * p + 2; line++) begin
        longint value;
        env.read_counter(env.line_reg(line, LINE_DUPLICATES), value);
        sum += value;
        env.read_counter(env.line_reg(line, LINE_OVERFLOWS), value);
        note($sformatf("line %0d overflows = %0d", line, value));
        sum += value;
        expected += env.model.line_duplicates[line];
        if (lead_bound) lead += lead_frames[line];
      end
      if (sum < expected - lead || sum > expected + ended_bad + lead)
        fail($sformatf(
             "pair %0d: duplicates and overflows add up to %0d, model duplicates %0d, %0d frames that ended bad and %0d that meet the lead",
             p,
             sum,
             expected,
             ended_bad,
             lead
             ));
    end
    for (int f = 0; f < NFEEDS; f++) begin
      string prefix = $sformatf("feed %0d ", f);
      if (!env.model.feed_setup[f].enable) continue;
      // exact unless two decisions of the feed may go in either order
      check_within({prefix, "gaps"}, env.feed_reg(f, FEED_GAPS), env.model.feed_gaps[f],
                   env.order_gaps[f]);
      env.check_counter({prefix, "requests"}, env.feed_reg(f, FEED_REQUESTS),
                        env.server.feed_requests.exists(f) ? env.server.feed_requests[f] : 0);
      if (lead_bound) begin
        check_within({prefix, "recovered"}, env.feed_reg(f, FEED_RECOVERED),
                     env.model.feed_recovered[f],
                     env.model.feed_unkept[f] + env.order_recovered[f]);
        check_within({prefix, "lost"}, env.feed_reg(f, FEED_LOST), env.model.feed_lost[f],
                     env.model.feed_unkept[f]);
      end else begin
        check_within({prefix, "recovered"}, env.feed_reg(f, FEED_RECOVERED),
                     env.model.feed_recovered[f], env.order_recovered[f]);
        env.check_counter({prefix, "lost"}, env.feed_reg(f, FEED_LOST), env.model.feed_lost[f]);
      end
    end
  endtask

  task automatic check_expected_registers();
    for (int f = 0; f < NFEEDS; f++) begin
      logic [31:0] low;
      logic [31:0] high;
      if (!env.model.feed_setup[f].enable || !env.model.state[f].started) continue;
      env.apb.read(env.feed_reg(f, FEED_EXPECTED), low);
      env.apb.read(env.feed_reg(f, FEED_EXPECTED) + 4, high);
      if ({high, low} != 64'(env.model.state[f].expected))
        fail($sformatf(
             "feed %0d EXPECTED reads %0d, model %0d", f, {high, low}, env.model.state[f].expected
             ));
    end
  endtask

  task automatic finish_checks(bit expect_no_gap = 1'b1);
    env.flush_range_checks();
    final_phase = 1'b1;
    env.board.final_check(1'b1);
    check_feeds(expect_no_gap);
    check_expected_registers();
    check_counters();
  endtask

  // test 1: lines of one or more pairs, several feeds, random message sizes
  task automatic test_flow(string name, int ready_percent);
    setup(name);
    foreach (env.outs[p]) env.outs[p].ready_percent = ready_percent;
    start_traffic();
    env.drain();
    finish_checks();
  endtask

  // test 2: cut-through latency on untagged in-order frames with an idle output
  task automatic test_latency();
    setup("latency");
    env.board.measure_latency = 1'b1;
    start_traffic();
    env.drain();
    finish_checks();
    note($sformatf(
         "latency: %0d frames measured, maximum %0d cycles, limit %0d",
         env.board.latency_count,
         env.board.latency_max,
         env.board.latency_limit
         ));
    if (env.board.latency_count == 0) fail("latency: no cut-through frame was measured");
  endtask

  // test 5: framing, fcs, malformed and non-matching traffic
  task automatic test_errors();
    setup("errors");
    foreach (env.outs[p]) env.outs[p].ready_percent = 70;
    start_traffic();
    env.drain();
    finish_checks();
    for (int f = 0; f < NFEEDS; f++)
      if (env.model.feed_setup[f].enable)
        note($sformatf("feed %0d: %0d END bad records", f, env.board.end_bad[f]));
  endtask

  // test 6: reset in mid-traffic, then an access and a frame in the first cycle after it
  task automatic test_reset();
    longint release_cycle;
    logic [31:0] value;
    jfh_frame frame;
    jfh_feed_setup setup0;
    setup("reset");
    foreach (env.outs[p]) env.outs[p].ready_percent = 60;
    env.req.ready_percent = 50;
    start_traffic();

    // reset while line 1 is inside a frame
    repeat (400) @(negedge env.vif.clk);
    while (env.macs[1].current == null || env.macs[1].beat < 2 || env.macs[1].gap_left > 0)
      @(negedge env.vif.clk);
    note("reset asserted in mid-frame");
    env.vif.rst_n = 1'b0;
    foreach (env.macs[i]) env.macs[i].reset_window = 1'b1;
    repeat (3) @(negedge env.vif.clk);
    #0.5ns;
    env.vif.rst_n = 1'b1;
    release_cycle = cycle;
    env.reset_release_cycle = release_cycle;
    env.model.clear();
    foreach (env.model.feed_setup[f]) env.model.feed_setup[f].enable = 1'b0;
    foreach (env.model.line_enable[i]) env.model.line_enable[i] = 1'b0;
    env.board.clear();
    env.deferred.delete();
    env.in_progress.delete();
    env.request_next_id = 0;

    // the first cycle after reset is release_cycle + 2
    until_cycle(release_cycle + 1);
    foreach (env.macs[i]) env.macs[i].reset_window = 1'b0;
    env.macs[1].reset_window = 1'b1;
    if (env.macs[0].current == null && env.macs[0].queue.size() > 0) env.macs[0].queue[0].gap = 0;
    else if (env.macs[0].current != null && env.macs[0].beat == 0) env.macs[0].gap_left = 0;
    else note("line 0 is busy, so no frame starts in the first cycle after reset");
    fork
      env.apb.read(REG_ID, value);
    join_none
    until_cycle(release_cycle + 2);
    if (env.apb.state != env.apb.APB_SETUP)
      fail("the APB access did not start in the first cycle after reset");
    #1ns;
    if (env.vif.mac_fh_tvalid[0] && env.macs[0].beat == 0)
      note("a frame starts on line 0 in the first cycle after reset");
    wait fork;
    if (value != ID_VALUE) fail($sformatf("ID reads %h after reset, expected %h", value, ID_VALUE));
    env.macs[1].reset_window = 1'b0;

    // registers are back at reset values, so traffic is ignored until the feeds are set up again
    env.configure();
    env.drain();
    finish_checks();
  endtask

  // test 3: both lines of every pair at full rate with 96-byte frames
  task automatic test_throughput();
    longint start;
    longint beats;
    setup("throughput");
    start = cycle;
    start_traffic();
    env.drain(3000, 2000000);
    beats = 0;
    foreach (env.outs[p]) beats += env.outs[p].beats;
    note($sformatf(
         "throughput: %0d ingress frames, %0d output beats in %0d cycles",
         env.ingress_log.size(),
         beats,
         cycle - start
         ));
    foreach (env.outs[p]) begin
      longint buffered = 0;
      foreach (env.outs[p].records[i]) if (env.outs[p].records[i].user.buffered) buffered++;
      note($sformatf(
           "throughput: pair %0d carried %0d records in %0d beats, %0d of them drained",
           p,
           env.outs[p].records.size(),
           env.outs[p].beats,
           buffered
           ));
    end
    finish_checks();
  endtask

  // test 4: a long output stall on pair 0 with both lines running
  task automatic test_stall();
    setup("stall");
    loose_pair[0] = 1'b1;
    start_traffic();
    repeat (200) @(negedge env.vif.clk);
    env.outs[0].stall_left = 3000;
    env.drain();
    finish_checks();
  endtask

  // test 9: losses on both lines, filled by the retransmit server
  task automatic test_recovery(string name, bit server_answers, longint round_trip,
                               int request_ready_percent = 70, int output_ready_percent = 80);
    setup(name);
    env.server.answer = server_answers;
    env.server.round_trip = round_trip;
    env.req.ready_percent = request_ready_percent;
    foreach (env.outs[p]) env.outs[p].ready_percent = output_ready_percent;
    start_traffic();
    env.drain(20000, 2000000);
    finish_checks(server_answers);
    if (env.req.frame_cycles.size() == 0 && env.server.requests == 0)
      fail("no retransmission request was sent");
  endtask

  // feed status after traffic: no gap, no lock
  task automatic check_status_idle();
    for (int f = 0; f < NFEEDS; f++) begin
      logic [31:0] value;
      if (!env.model.feed_setup[f].enable) continue;
      env.apb.read(env.feed_reg(f, FEED_STATUS), value);
      if (!value[STATUS_ENABLED_BIT] || value[STATUS_GAP_BIT] || value[STATUS_HEAD_LOCK_BIT] ||
          value[STATUS_TAIL_LOCK_BIT])
        fail($sformatf(
             "feed %0d FEED_STATUS %h after traffic: expected enabled, no gap, no lock", f, value));
    end
  endtask

  // test 7: arbitration corner cases
  task automatic test_arbitration(string name, int ready_percent, longint stall_at = 0,
                                  longint stall_cycles = 0);
    setup(name);
    foreach (env.outs[p]) env.outs[p].ready_percent = ready_percent;
    start_traffic();
    if (stall_cycles > 0) begin
      repeat (stall_at) @(negedge env.vif.clk);
      env.outs[0].stall_left = stall_cycles;
    end
    env.drain();
    finish_checks();
    check_status_idle();
  endtask

  // test 8: drain idle cycles after a fill
  task automatic test_drain();
    env.board.measure_drain = 1'b1;
    test_recovery("drain", 1'b1, 300, 100, 100);
    drain_report("drain");
  endtask

  // test 9: request latency with no hold
  task automatic test_request_latency();
    env.measure_request_latency = 1'b1;
    test_recovery("reqlat", 1'b1, 300, 100);
    note($sformatf(
         "request latency: %0d gaps measured, maximum %0d cycles, limit 32",
         env.request_latency_count,
         env.request_latency_max
         ));
    if (env.request_latency_count == 0) fail("request latency: no request was measured");
    if (env.request_latency_max > 32)
      fail($sformatf("request latency %0d cycles, limit 32", env.request_latency_max));
  endtask

  // test 9: session change with a sequence reset while a gap is open, B lagging
  task automatic test_session();
    setup("session");
    env.server.answer = 1'b0;
    start_traffic();
    env.drain(20000, 2000000);
    finish_checks(1'b0);
    if (env.board.ses_records[0] != 1)
      fail($sformatf("%0d SES records for feed 0, expected 1", env.board.ses_records[0]));
  endtask

  // test 10: register refusal, disable mid-frame, reconfigure and enable
  task automatic test_registers();
    logic [31:0] value;
    jfh_feed_setup setup0;
    longint enable_cycle;
    setup("registers");
    setup0 = env.model.feed_setup[0];

    // configuration of an enabled feed is refused
    env.apb.read(REG_ID, value);
    if (value != ID_VALUE) fail($sformatf("ID reads %h, expected %h", value, ID_VALUE));
    env.apb.write(env.feed_reg(0, FEED_GROUP), 32'hEF0A_7777, 1'b1);
    env.apb.write(env.feed_reg(0, FEED_PORT), 32'd1234, 1'b1);
    value = env.feed_ctrl_value(setup0, 1'b1);
    value[CTRL_PAIR_LSB+:CTRL_PAIR_W] = 1;
    env.apb.write(env.feed_reg(0, FEED_CTRL), value, 1'b1);
    env.apb.read(env.feed_reg(0, FEED_GROUP), value);
    if (value != setup0.group) fail($sformatf("refused FEED_GROUP write changed it to %h", value));

    start_traffic();
    repeat (1500) @(negedge env.vif.clk);

    // disable in the middle of a frame of the feed
    while (env.macs[0].current == null || env.macs[0].beat < 3) @(negedge env.vif.clk);
    env.enable_feed(0, 1'b0);
    note("feed 0 disabled in mid-frame");
    env.wait_feed_idle(0, 20000);
    setup0.port = setup0.port + 100;
    env.enable_feed(0, 1'b1);
    enable_cycle = cycle;
    env.board.fresh_after[0] = enable_cycle;
    env.drain();
    final_phase = 1'b1;
    env.board.final_check(1'b1);
    check_feeds();
    check_counters();
  endtask

  // test 10: reset values, access rules and refusals, before any configuration
  task automatic expect_read(logic [ADDR_W-1:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    env.apb.read(addr, value);
    if (value !== expected)
      fail($sformatf("%s (%h) reads %h, expected %h", name, addr, value, expected));
  endtask

  task automatic expect_refused_read(logic [ADDR_W-1:0] addr);
    logic [31:0] value;
    bit error;
    env.apb.transfer(1'b0, addr, '0, value, error);
    if (!error || value != 0)
      fail($sformatf(
           "read of unmapped %h: pslverr %0b data %h, expected pslverr and zero", addr, error, value
           ));
  endtask

  task automatic test_register_map();
    logic [31:0] value;
    logic [31:0] rdata;
    bit error;
    jfh_feed_setup setup0;
    logic [31:0] build_value;
    env.req.open({capture_dir, "/", test_name, ".pcap"});
    env.reset();
    final_phase = 1'b1;
    build_value = {16'(NPAGES), 8'(NFEEDS), 8'(NLINES)};

    // reset values
    expect_read(REG_ID, ID_VALUE, "ID");
    expect_read(REG_BUILD, build_value, "BUILD");
    expect_read(REG_LOCAL_MAC_LO, 0, "LOCAL_MAC_LO");
    expect_read(REG_LOCAL_MAC_HI, 0, "LOCAL_MAC_HI");
    expect_read(REG_LOCAL_IP, 0, "LOCAL_IP");
    expect_read(REG_SERVER_MAC_LO, 0, "SERVER_MAC_LO");
    expect_read(REG_SERVER_MAC_HI, 0, "SERVER_MAC_HI");
    expect_read(REG_SERVER_IP, 0, "SERVER_IP");
    expect_read(REG_SERVER_PORT, 0, "SERVER_PORT");
    expect_read(REG_RECOV_PORT_BASE, 0, "RECOV_PORT_BASE");
    expect_read(REG_REQ_VLAN, 0, "REQ_VLAN");
    expect_read(REG_RECOV_TIMEOUT, 20000, "RECOV_TIMEOUT");
    expect_read(REG_REQ_RATE, 0, "REQ_RATE");
    expect_read(REG_REQ_BURST, 4, "REQ_BURST");
    expect_read(REG_FLOOR, NPAGES == 8 ? 2 : 16, "FLOOR");
    expect_read(REG_BUF_STATUS, {16'(NPAGES), 16'(NPAGES)}, "BUF_STATUS");
    for (int line = 0; line <= NLINES; line++) begin
      expect_read(env.line_reg(line, LINE_CTRL), 1, $sformatf("LINE_CTRL[%0d]", line));
      for (int offset = LINE_FRAMES; offset <= LINE_OVERFLOWS + 4; offset += 4)
      expect_read(env.line_reg(line, offset), 0, $sformatf("line %0d counter", line));
    end
    for (int f = 0; f < NFEEDS; f++) begin
      expect_read(env.feed_reg(f, FEED_GROUP), 0, $sformatf("FEED_GROUP[%0d]", f));
      expect_read(env.feed_reg(f, FEED_PORT), 0, $sformatf("FEED_PORT[%0d]", f));
      expect_read(env.feed_reg(f, FEED_CTRL), 0, $sformatf("FEED_CTRL[%0d]", f));
      expect_read(env.feed_reg(f, FEED_STATUS), 0, $sformatf("FEED_STATUS[%0d]", f));
      for (int offset = FEED_GAPS; offset <= FEED_LOST + 4; offset += 4)
      expect_read(env.feed_reg(f, offset), 0, $sformatf("feed %0d counter", f));
    end

    // unmapped addresses
    expect_refused_read(ADDR_W'(REG_BUF_STATUS + 4));
    expect_refused_read(env.line_reg(0, 'h04));
    expect_refused_read(env.line_reg(NRX, LINE_CTRL));
    expect_refused_read(env.feed_reg(0, 'h40));
    expect_refused_read(env.feed_reg(NFEEDS, FEED_GROUP));

    // read-only registers refuse writes
    env.apb.write(REG_ID, 32'h1234_5678, 1'b1);
    env.apb.write(REG_BUILD, 32'h0, 1'b1);
    env.apb.write(REG_BUF_STATUS, 32'h0, 1'b1);
    env.apb.write(env.line_reg(1, LINE_FRAMES), 32'h5, 1'b1);
    env.apb.write(env.feed_reg(1, FEED_STATUS), 32'h5, 1'b1);
    expect_read(REG_ID, ID_VALUE, "ID after a write");

    // unimplemented bits and byte strobes
    env.apb.write(REG_SERVER_PORT, 32'hFFFF_FFFF);
    expect_read(REG_SERVER_PORT, 32'h0000_FFFF, "SERVER_PORT after all ones");
    env.apb.write(env.line_reg(2, LINE_CTRL), 32'hFFFF_FFFE);
    expect_read(env.line_reg(2, LINE_CTRL), 0, "LINE_CTRL cleared");
    env.apb.write(env.line_reg(2, LINE_CTRL), 32'hFFFF_FFFF);
    expect_read(env.line_reg(2, LINE_CTRL), 1, "LINE_CTRL set");
    env.apb.write(REG_LOCAL_IP, 32'h1122_3344);
    env.apb.transfer(1'b1, REG_LOCAL_IP, 32'hAABB_CCDD, rdata, error, 4'b0101);
    if (error) fail("strobed write of LOCAL_IP refused");
    expect_read(REG_LOCAL_IP, 32'h11BB_33DD, "LOCAL_IP after a strobed write");
    env.apb.transfer(1'b1, REG_LOCAL_IP, 32'h0, rdata, error, 4'b0000);
    expect_read(REG_LOCAL_IP, 32'h11BB_33DD, "LOCAL_IP after a write without strobes");

    // the feed group rules
    setup0 = env.model.feed_setup[0];
    setup0.pair = NPAIRS;
    setup0.quota_kib = 64;
    setup0.hold_ns = 2000;
    setup0.retries = 3;
    env.apb.write(env.feed_reg(0, FEED_CTRL), env.feed_ctrl_value(setup0, 1'b1), 1'b1);
    setup0.pair  = NPAIRS - 1;
    setup0.group = 32'hEF0A_0405;
    setup0.port  = 31005;
    env.enable_feed(0, 1'b1);
    expect_read(env.feed_reg(0, FEED_CTRL), env.feed_ctrl_value(setup0, 1'b1), "FEED_CTRL");
    env.apb.read(env.feed_reg(0, FEED_STATUS), value);
    if (!value[STATUS_ENABLED_BIT] || value[STATUS_STARTED_BIT])
      fail($sformatf("FEED_STATUS %h after enable: expected enabled, not started", value));
    env.apb.write(env.feed_reg(0, FEED_GROUP), 32'hEF0A_0406, 1'b1);
    env.apb.write(env.feed_reg(0, FEED_PORT), 32'd31006, 1'b1);
    setup0.hold_ns = 100;
    env.apb.write(env.feed_reg(0, FEED_CTRL), env.feed_ctrl_value(setup0, 1'b1), 1'b1);
    env.apb.write(env.feed_reg(0, FEED_CTRL), env.feed_ctrl_value(setup0, 1'b0), 1'b1);
    env.apb.write(REG_FLOOR, 32'd8, 1'b1);
    expect_read(env.feed_reg(0, FEED_GROUP), 32'hEF0A_0405, "FEED_GROUP after a refused write");
    setup0.hold_ns = 2000;
    env.enable_feed(0, 1'b0);
    repeat (12) @(negedge env.vif.clk);
    env.apb.read(env.feed_reg(0, FEED_STATUS), value);
    if (value[STATUS_ENABLED_BIT] || value[STATUS_BUSY_BIT])
      fail($sformatf("FEED_STATUS %h after disable of an idle feed", value));
    env.apb.write(REG_FLOOR, 32'd8);
    expect_read(REG_FLOOR, 8, "FLOOR");
    env.apb.write(env.feed_reg(0, FEED_GROUP), 32'hEF0A_0406);
    expect_read(env.feed_reg(0, FEED_GROUP), 32'hEF0A_0406, "FEED_GROUP");
  endtask

  // test 9: responses that arrive after their gap was declared lost
  task automatic test_late();
    setup("recover");
    env.server.late_cycles = 12000;
    env.req.ready_percent  = 70;
    start_traffic();
    env.drain(20000, 2000000);
    finish_checks(1'b0);
    if (env.model.line_duplicates[REC_LINE] == 0)
      fail("no late response reached the recovery line before the end");
    note($sformatf(
         "late: %0d responses dropped as recovery-line duplicates by the model",
         env.model.line_duplicates[REC_LINE]
         ));
  endtask

  `include "jfh_tb_tests_review.svh"
  `include "jfh_tb_tests_buffer.svh"
  `include "jfh_tb_tests_rules.svh"
  `include "jfh_tb_tests_drain.svh"
  `include "jfh_tb_tests_hazard.svh"
  `include "jfh_tb_tests_cover.svh"
  `include "jfh_tb_tests_edge.svh"
  `include "jfh_tb_tests_survivor.svh"
  `include "jfh_tb_tests_session.svh"
  `include "jfh_tb_tests_pool.svh"
  `include "jfh_tb_tests_random.svh"
  `include "jfh_tb_tests_recovery.svh"
  `include "jfh_tb_tests_cut.svh"
  `include "jfh_tb_tests_faults.svh"
  `include "jfh_tb_tests_line.svh"
  `include "jfh_tb_tests_review2.svh"
  `include "jfh_tb_tests_refuse.svh"
  `include "jfh_tb_tests_disable.svh"
  `include "jfh_tb_tests_holes.svh"
  `include "jfh_tb_tests_hc.svh"
  `include "jfh_tb_tests_epoch.svh"
  `include "jfh_tb_tests_beat.svh"
  `include "jfh_tb_tests_reviewhb.svh"

  task automatic run(string name);
    test_name = name;
    case (name)
      "basic": test_flow("basic", 100);
      "pairs": test_flow("pairs", 75);
      "latency": test_latency();
      "errors": test_errors();
      "reset": test_reset();
      "throughput": test_throughput();
      "stall": test_stall();
      "abort": test_arbitration("abort", 100);
      "abortbuf": test_arbitration("abort", 60, 300, 1500);
      "straddle": test_arbitration("straddle", 100);
      "sametime": test_arbitration("sametime", 100);
      "skew": test_arbitration("skew", 90);
      "opposite": test_arbitration("opposite", 80);
      "bigfill": begin
        env.server.messages_per_frame = 3;
        test_recovery("bigfill", 1'b1, 500);
      end
      "drain": test_drain();
      "heartbeat": test_recovery("heartbeat", 1'b1, 300);
      "heartlost": test_recovery("heartlost", 1'b0, 300);
      "reqlat": test_request_latency();
      "session": test_session();
      "registers": test_registers();
      "regmap": test_register_map();
      "recover": test_recovery("recover", 1'b1, 400);
      "late": test_late();
      "lost": test_recovery("lost", 1'b0, 400);
      default: begin
        bit handled;
        run_review(name, handled);
        if (!handled) run_buffer(name, handled);
        if (!handled) run_rules(name, handled);
        if (!handled) run_drain(name, handled);
        if (!handled) run_hazard(name, handled);
        if (!handled) run_cover(name, handled);
        if (!handled) run_edge(name, handled);
        if (!handled) run_survivor(name, handled);
        if (!handled) run_session(name, handled);
        if (!handled) run_pool(name, handled);
        if (!handled) run_random(name, handled);
        if (!handled) run_recovery(name, handled);
        if (!handled) run_cut(name, handled);
        if (!handled) run_faults(name, handled);
        if (!handled) run_line(name, handled);
        if (!handled) run_review2(name, handled);
        if (!handled) run_refuse(name, handled);
        if (!handled) run_disable(name, handled);
        if (!handled) run_holes(name, handled);
        if (!handled) run_hc(name, handled);
        if (!handled) run_epoch(name, handled);
        if (!handled) run_beat(name, handled);
        if (!handled) run_reviewhb(name, handled);
        if (!handled) fail($sformatf("no test named %s", name));
      end
    endcase
    env.flush_range_checks();
    // the polls of the overflow counters share the APB, so they stop first
    overflow_polling = 1'b0;
    random_polling = 1'b0;
    refuse_polling = 1'b0;
    final_phase = 1'b1;
    env.check_rest();
    env.req.close();
  endtask
endclass
