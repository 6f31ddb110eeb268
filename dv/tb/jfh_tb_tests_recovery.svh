  // one feed on pair 0, with frames built here and placed at exact cycles of the traffic
  localparam int RECOVERY_FEED = 0;
  localparam u64_t RECOVERY_SESSION = 64'h5345_5353_5245_4331;
  // a hold and a timeout long enough that no request falls due inside a round
  localparam int RECOVERY_HOLD_NS = 10000;
  localparam int RECOVERY_TIMEOUT_NS = 1000000;

  task automatic recovery_setup();
    jfh_feed_setup feed_cfg = env.model.feed_setup[RECOVERY_FEED];
    env.req.open({capture_dir, "/", test_name, ".pcap"});
    env.reset();
    env.global_cfg.local_mac = 48'h0200_0000_0A02;
    env.global_cfg.local_ip = 32'h0A00_0002;
    env.global_cfg.server_mac = 48'h0200_0000_0A01;
    env.global_cfg.server_ip = 32'h0A00_0001;
    env.global_cfg.server_port = 16'd9000;
    env.global_cfg.recov_port_base = 16'd40000;
    env.global_cfg.req_vlan_enable = 1'b0;
    env.global_cfg.req_vlan_tci = 16'h0;
    env.global_cfg.recov_timeout_ns = RECOVERY_TIMEOUT_NS;
    env.global_cfg.req_interval = 16'd0;
    env.global_cfg.req_burst = 8'd4;
    env.global_cfg.floor_pages = 16;
    feed_cfg.pair = 0;
    feed_cfg.group = 32'hEF0A_0001;
    feed_cfg.port = 31000;
    feed_cfg.quota_kib = 64;
    feed_cfg.hold_ns = RECOVERY_HOLD_NS;
    feed_cfg.retries = 1;
    random_session[RECOVERY_FEED] = RECOVERY_SESSION;
    foreach (random_line_free[i]) random_line_free[i] = 0;
    // the server stays silent, so every recovery frame is one that the test places
    env.server.answer = 1'b0;
  endtask

  // messages [first, first + count) of the feed, each of length bytes
  function automatic void recovery_publish(u64_t first, int count, int length);
    for (int i = 0; i < count; i++) begin
      bytes_t body;
      for (int j = 0; j < length; j++) body.push_back(8'($urandom));
      random_messages[random_key(RECOVERY_FEED, RECOVERY_SESSION, first+u64_t'(i))] = body;
    end
  endfunction

  // an untagged frame of messages [seq, seq + count), live or addressed as a response
  function automatic jfh_frame recovery_frame(u64_t seq, int count, bit response);
    jfh_feed_setup feed_cfg = env.model.feed_setup[RECOVERY_FEED];
    jfh_frame frame = new();
    bytes_t area;
    bytes_t ip;
    logic [15:0] checksum;
    int total;
    for (int i = 0; i < count; i++) begin
      bytes_t body = random_messages[random_key(RECOVERY_FEED, RECOVERY_SESSION, seq+u64_t'(i))];
      put16(area, body.size());
      foreach (body[j]) area.push_back(body[j]);
    end
    total = 20 + 8 + 20 + area.size();
    if (response) begin
      put48(frame.data, env.global_cfg.local_mac);
      put48(frame.data, env.global_cfg.server_mac);
    end else begin
      put48(frame.data, {24'h01_005E, 1'b0, feed_cfg.group[22:0]});
      put48(frame.data, 48'h0200_0000_1001);
    end
    put16(frame.data, 'h0800);
    put16(ip, 'h4500);
    put16(ip, total);
    put16(ip, random_frame_ids & 'hffff);
    put16(ip, 'h4000);
    put16(ip, 'h2011);
    put16(ip, 0);
    put32(ip, response ? env.global_cfg.server_ip : 32'h0A14_0001);
    put32(ip, response ? env.global_cfg.local_ip : feed_cfg.group);
    checksum = ip_checksum(ip, 0, 20);
    ip[10] = checksum[15:8];
    ip[11] = checksum[7:0];
    foreach (ip[i]) frame.data.push_back(ip[i]);
    put16(frame.data, response ? int'(env.global_cfg.server_port) : 30000);
    put16(frame.data, response ? int'(env.global_cfg.recov_port_base) + RECOVERY_FEED :
                                 feed_cfg.port);
    put16(frame.data, total - 20);
    put16(frame.data, 0);
    put64(frame.data, RECOVERY_SESSION);
    put64(frame.data, seq);
    put16(frame.data, count);
    put16(frame.data, 0);
    foreach (area[i]) frame.data.push_back(area[i]);
    frame.id = -1;
    frame.feed = RECOVERY_FEED;
    return frame;
  endfunction

  // a frame on a line starting at cycle start of the traffic, which must find the line idle
  function automatic void recovery_put(int line, longint start, jfh_frame proto, bit fcs = 1'b0);
    longint placed = random_put(line, start, proto, fcs);
    if (placed != start)
      fail($sformatf(
           "recovery: line %0d is busy until cycle %0d of the traffic, frame wanted at %0d",
           line,
           placed,
           start
           ));
  endfunction

  // the first counted ingress frame of a line that starts at seq
  function automatic jfh_frame recovery_find(int line, u64_t seq);
    foreach (env.ingress_log[i]) begin
      jfh_frame frame = env.ingress_log[i];
      if (frame.line == line && frame.kind == FRAME_COUNTED && frame.seq == seq) return frame;
    end
    return null;
  endfunction

  // The ingress frame that each committed sequence of the feed came from. Copies that start in
  // one cycle share a timestamp, so the frame is the one whose status its END reports.
  function automatic void recovery_committed_frames(ref jfh_frame sources[longint]);
    jfh_record frame_records[$];
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      if (int'(record.user.feed) != RECOVERY_FEED) continue;
      if (record.user.kind == REC_MSG) frame_records.push_back(record);
      if (record.user.kind != REC_END) continue;
      if (record.user.good && frame_records.size() > 0) begin
        jfh_frame source = env.board.find_end(record, 1'b0);
        foreach (frame_records[j]) sources[longint'(frame_records[j].user.seq)] = source;
      end
      frame_records.delete();
    end
  endfunction

  // every sequence of [first, last_end) was committed from the frame expected
  function automatic void recovery_expect_frame(jfh_frame sources[longint], u64_t first,
                                                u64_t last_end, jfh_frame expected, string round);
    for (u64_t seq = first; seq < last_end; seq++)
      if (!sources.exists(longint'(seq)) || sources[longint'(seq)] != expected) begin
        fail($sformatf(
             "%s: sequence %0d did not come from %s",
             round,
             seq,
             expected == null ? "the expected frame" : expected.describe()
             ));
        return;
      end
  endfunction

  // every sequence of [first, last_end) was committed from line
  function automatic void recovery_expect_source(int lines[longint], u64_t first, u64_t last_end,
                                                 int line, string round);
    for (u64_t seq = first; seq < last_end; seq++)
      if (!lines.exists(longint'(seq)) || lines[longint'(seq)] != line) begin
        fail($sformatf(
             "%s: sequence %0d came from line %0d, expected line %0d",
             round,
             seq,
             lines.exists(longint'(seq)) ? lines[longint'(seq)] : -1,
             line
             ));
        return;
      end
  endfunction

  // Line A loses [s+5, s+10), and its next frame opens that hole. Line B, 60 cycles behind,
  // carries the hole as a head fill, and the response for the same range, or for [s+5, s+7)
  // only, has its word 7 offset cycles after B's. A partial response is followed 150 cycles after
  // B's frame by a response for the rest of the hole. A last response for the whole hole closes
  // the round, so that a round that goes wrong leaves no hole to the next.
  function automatic longint recovery_fill_round(longint t, u64_t s, bit fill_good, bit partial,
                                                 int offset);
    jfh_frame first = recovery_frame(s, 5, 1'b0);
    jfh_frame fill = recovery_frame(s + 5, 5, 1'b0);
    jfh_frame after = recovery_frame(s + 10, 5, 1'b0);
    jfh_frame response = recovery_frame(s + 5, partial ? 2 : 5, 1'b1);
    longint beats = random_beats(first);
    longint fill_start = t + 60 + beats;
    recovery_put(0, t, first);
    recovery_put(0, t + beats, after);
    recovery_put(1, t + 60, first);
    recovery_put(1, fill_start, fill, !fill_good);
    recovery_put(1, fill_start + beats + 40, after);
    recovery_put(REC_LINE, fill_start + offset, response);
    if (partial) recovery_put(REC_LINE, fill_start + beats + 150, recovery_frame(s + 7, 3, 1'b1));
    recovery_put(REC_LINE, t + 440, recovery_frame(s + 5, 5, 1'b1));
    return t + 500;
  endfunction

  task automatic test_recovery_under_fill();
    int offsets[5] = '{0, 1, 2, 3, 8};
    u64_t round_seq[$];
    int round_offset[$];
    bit round_good[$];
    bit round_partial[$];
    int lines[longint];
    jfh_frame sources[longint];
    longint t = 100;
    u64_t s = 1000;
    recovery_setup();
    for (int shape = 0; shape < 4; shape++) begin
      foreach (offsets[i]) begin
        recovery_publish(s, 15, 40);
        round_seq.push_back(s);
        round_offset.push_back(offsets[i]);
        round_good.push_back(shape[0]);
        round_partial.push_back(shape[1]);
        t = recovery_fill_round(t, s, shape[0], shape[1], offsets[i]);
        s += 15;
      end
    end
    env.configure();
    start_traffic();
    env.drain(3000, 400000);
    finish_checks();
    check_status_idle();
    review_expect_stream(RECOVERY_FEED, review_range(1000, s));
    review_committed_lines(RECOVERY_FEED, lines);
    recovery_committed_frames(sources);

    foreach (round_seq[r]) begin
      u64_t base = round_seq[r];
      jfh_frame fill = recovery_find(1, base + 5);
      jfh_frame response = recovery_find(REC_LINE, base + 5);
      jfh_frame rest = recovery_find(REC_LINE, base + 7);
      string round = $sformatf(
          "under fill: B's fill [%0d, %0d) %s, %s response, offset %0d",
          base + 5,
          base + 10,
          round_good[r] ? string'("good") : string'("bad"),
          round_partial[r] ? string'("partial") : string'("whole"),
          round_offset[r]
      );
      if (fill == null || response == null) begin
        fail($sformatf("%s: B's fill or the response was not seen", round));
        continue;
      end
      note($sformatf(
           "%s: B word 7 at %0d, tlast at %0d, response word 7 at %0d",
           round,
           fill.word7_cycle,
           fill.last_cycle,
           response.word7_cycle
           ));
      if (response.word7_cycle - fill.word7_cycle != round_offset[r] ||
          response.word7_cycle > fill.last_cycle)
        fail($sformatf("%s: the response's word 7 is not %0d cycles after B's, inside B's frame",
                       round, round_offset[r]));
      // after B's END bad the hole comes from the response under test, not the closing one
      if (round_good[r]) begin
        recovery_expect_source(lines, base + 5, base + 10, 1, round);
      end else if (round_partial[r]) begin
        recovery_expect_frame(sources, base + 5, base + 7, response, round);
        recovery_expect_frame(sources, base + 7, base + 10, rest, round);
      end else begin
        recovery_expect_frame(sources, base + 5, base + 10, response, round);
      end
    end
  endtask

  // Line B leads and both lines lose [s+4, s+5), which B's next frame opens. B loses [s+9, s+15)
  // and opens that hole too. The recovery fill [s+4, s+5) and a decision of line B on the feed
  // (a new frame, or a copy of [s, s+4) that only drops) have their word 7 in cycle h, and line
  // A's late copy of [s+9, s+15) has its word 7 at h + offset. A response for [s+9, s+15) follows
  // 300 cycles later.
  function automatic longint recovery_order_round(longint t, u64_t s, bit b_new, int offset);
    jfh_frame first = recovery_frame(s, 4, 1'b0);
    jfh_frame opener = recovery_frame(s + 5, 4, 1'b0);
    jfh_frame copy = recovery_frame(s + 9, 6, 1'b0);
    jfh_frame next = recovery_frame(s + 15, 4, 1'b0);
    jfh_frame last = recovery_frame(s + 19, 4, 1'b0);
    longint header = t + 100;
    longint copy_start = header + offset - 7;
    recovery_put(1, t, first);
    recovery_put(1, t + 19, opener);
    recovery_put(1, t + 40, next);
    recovery_put(1, header - 7, b_new ? last : first);
    recovery_put(REC_LINE, header - 7, recovery_frame(s + 4, 1, 1'b1));
    recovery_put(0, t + 3, first);
    recovery_put(0, t + 22, opener);
    recovery_put(0, copy_start, copy);
    recovery_put(0, copy_start + random_beats(copy), next);
    recovery_put(0, copy_start + random_beats(copy) + random_beats(next), last);
    recovery_put(REC_LINE, t + 400, recovery_frame(s + 9, 6, 1'b1));
    return t + 600;
  endfunction

  task automatic test_recovery_order();
    u64_t round_seq[$];
    int round_offset[$];
    bit round_new[$];
    int lines[longint];
    longint t = 100;
    u64_t s = 1000;
    recovery_setup();
    for (int b_new = 1; b_new >= 0; b_new--) begin
      for (int offset = 0; offset <= 6; offset++) begin
        recovery_publish(s, 23, 20);
        round_seq.push_back(s);
        round_offset.push_back(offset);
        round_new.push_back(b_new[0]);
        t = recovery_order_round(t, s, b_new[0], offset);
        s += 23;
      end
    end
    env.configure();
    start_traffic();
    env.drain(3000, 400000);
    finish_checks();
    check_status_idle();
    review_expect_stream(RECOVERY_FEED, review_range(1000, s));
    review_committed_lines(RECOVERY_FEED, lines);

    foreach (round_seq[r]) begin
      u64_t base = round_seq[r];
      jfh_frame fill = recovery_find(REC_LINE, base + 4);
      jfh_frame b_frame = recovery_find(1, round_new[r] ? base + 19 : base);
      jfh_frame copy = recovery_find(0, base + 9);
      string round = $sformatf(
          "order: recovery fill [%0d, %0d), B %s, A's copy [%0d, %0d) offset %0d",
          base + 4,
          base + 5,
          round_new[r] ? string'("new") : string'("duplicate"),
          base + 9,
          base + 15,
          round_offset[r]
      );
      if (!round_new[r]) begin
        // the second copy of [s, s+4) on line B
        b_frame = null;
        foreach (env.ingress_log[i]) begin
          jfh_frame frame = env.ingress_log[i];
          if (frame.line == 1 && frame.kind == FRAME_COUNTED && frame.seq == base)
            b_frame = frame;
        end
      end
      if (fill == null || b_frame == null || copy == null) begin
        fail($sformatf("%s: a frame of the round was not seen", round));
        continue;
      end
      note($sformatf(
           "%s: fill word 7 at %0d, B's at %0d, A's copy at %0d",
           round,
           fill.word7_cycle,
           b_frame.word7_cycle,
           copy.word7_cycle
           ));
      if (b_frame.word7_cycle != fill.word7_cycle ||
          copy.word7_cycle - fill.word7_cycle != round_offset[r])
        fail($sformatf("%s: the headers are not where the round places them", round));
      recovery_expect_source(lines, base + 4, base + 5, REC_LINE, round);
      // in a tie the model decides the live lines first
      recovery_expect_source(lines, base + 9, base + 15, round_offset[r] == 0 ? REC_LINE : 0,
                             round);
    end
  endtask

  // Frames of 2 messages from 1000 on, one every 80 cycles on each line, so that the drain after
  // a fill has handed over and sent its records before the next frame is decided. Line A loses
  // every third frame from [1006, 1008) on, so nine holes open and the third to ninth are past the
  // hole FIFO. Line B, 600 cycles behind, so that line A has opened the third hole before B fills
  // the first, fills [1006, 1008), fills [1012, 1014) with one frame that reaches to 1020 and so
  // passes the third hole, and fills the fourth hole [1024, 1026) at the head gap. B loses the
  // fifth to ninth holes. A response for [1030, 1038) fills the fifth and passes the sixth, and one for
  // [1042, 1044) fills the seventh. The feed is then disabled with [1048, 1050) and [1054, 1056)
  // open and frames buffered behind each.
  task automatic test_disable_past_fifo();
    localparam int FRAMES = 30;
    localparam longint LAG = 600;
    localparam longint SPACING = 80;
    int lines[longint];
    logic [31:0] status;
    longint disable_cycle;
    recovery_setup();
    recovery_publish(1000, 2 * FRAMES, 20);
    for (int k = 0; k < FRAMES; k++) begin
      jfh_frame frame = recovery_frame(1000 + 2 * k, 2, 1'b0);
      if (k % 3 != 0 || k == 0) recovery_put(0, 200 + SPACING * k, frame);
      if (k == 6) recovery_put(1, 200 + LAG + SPACING * k, recovery_frame(1012, 8, 1'b0));
      else if (k >= 7 && k <= 9) continue;
      else if (k < 15 || k % 3 != 0) recovery_put(1, 200 + LAG + SPACING * k, frame);
    end

    // the responses fall where line B is idle, after its copies of [1034, 1036) and [1040, 1042)
    recovery_put(REC_LINE, 200 + LAG + SPACING * 17 + 30, recovery_frame(1030, 8, 1'b1));
    recovery_put(REC_LINE, 200 + LAG + SPACING * 20 + 40, recovery_frame(1042, 2, 1'b1));
    env.configure();
    start_traffic();
    until_cycle(cycle + 200 + LAG + SPACING * FRAMES + 800);

    // disable with the two last holes open and data behind them
    env.feed_status(RECOVERY_FEED, status);
    if (!status[STATUS_GAP_BIT])
      fail($sformatf("disable: FEED_STATUS %h before the disable shows no head gap", status));
    env.enable_feed(RECOVERY_FEED, 1'b0);
    disable_cycle = cycle;
    env.wait_feed_idle(RECOVERY_FEED, 20000);
    note($sformatf("disable: %0d GAP records within %0d cycles of the disable",
                   env.board.gap_records[RECOVERY_FEED], cycle - disable_cycle));
    env.drain(3000, 400000);
    finish_checks(1'b0);

    review_expect_stream(RECOVERY_FEED, {
                         review_range(1000, 1048),
                         " G1048+2 ",
                         review_range(1050, 1054),
                         " G1054+2 ",
                         review_range(1056, 1060)
                         });
    review_committed_lines(RECOVERY_FEED, lines);
    recovery_expect_source(lines, 1006, 1008, 1, "disable: first hole");
    recovery_expect_source(lines, 1012, 1020, 1, "disable: second and third holes");
    recovery_expect_source(lines, 1024, 1026, 1, "disable: fourth hole");
    recovery_expect_source(lines, 1030, 1038, REC_LINE, "disable: fifth and sixth holes");
    recovery_expect_source(lines, 1042, 1044, REC_LINE, "disable: seventh hole");

    // the model's counts, and the same counts from the rules of the interface specification
    if (env.model.feed_unkept[RECOVERY_FEED] != 7)
      fail($sformatf("disable: %0d holes past the hole FIFO in the model, expected 7",
                     env.model.feed_unkept[RECOVERY_FEED]));
    if (env.model.feed_gaps[RECOVERY_FEED] != 9 || env.model.feed_recovered[RECOVERY_FEED] != 7 ||
        env.model.feed_lost[RECOVERY_FEED] != 2)
      fail($sformatf(
           "disable: the model counts %0d gaps, %0d recovered and %0d lost, the rules 9, 7 and 2",
           env.model.feed_gaps[RECOVERY_FEED],
           env.model.feed_recovered[RECOVERY_FEED],
           env.model.feed_lost[RECOVERY_FEED]
           ));
    env.check_counter("feed 0 gaps", env.feed_reg(RECOVERY_FEED, FEED_GAPS),
                      env.model.feed_gaps[RECOVERY_FEED]);
    env.check_counter("feed 0 requests", env.feed_reg(RECOVERY_FEED, FEED_REQUESTS),
                      env.server.feed_requests.exists(RECOVERY_FEED) ?
                          env.server.feed_requests[RECOVERY_FEED] : 0);
    env.check_counter("feed 0 recovered", env.feed_reg(RECOVERY_FEED, FEED_RECOVERED),
                      env.model.feed_recovered[RECOVERY_FEED]);
    env.check_counter("feed 0 lost", env.feed_reg(RECOVERY_FEED, FEED_LOST),
                      env.model.feed_lost[RECOVERY_FEED]);
    env.feed_status(RECOVERY_FEED, status);
    if (status[STATUS_ENABLED_BIT] || status[STATUS_BUSY_BIT])
      fail($sformatf("disable: FEED_STATUS %h after the drain", status));
  endtask

  task automatic run_recovery(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "recovery_under_fill": test_recovery_under_fill();
      "recovery_order": test_recovery_order();
      "disable_past_fifo": test_disable_past_fifo();
      default: handled = 1'b0;
    endcase
  endtask
