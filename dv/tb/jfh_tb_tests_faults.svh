  // frames of any feed built here and placed at exact cycles of the traffic
  localparam u64_t FAULT_SESSION = 64'h4641_554C_5453_0001;

  task automatic fault_setup(int timeout_ns);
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
    env.global_cfg.recov_timeout_ns = timeout_ns;
    env.global_cfg.req_interval = 16'd0;
    env.global_cfg.req_burst = 8'd4;
    env.global_cfg.floor_pages = (NPAGES == 8) ? 2 : 16;
    foreach (random_line_free[i]) random_line_free[i] = 0;
    env.server.answer = 1'b0;
  endtask

  function automatic void fault_feed(int f, int pair, int quota_kib, int hold_ns, int retries);
    jfh_feed_setup feed_cfg = env.model.feed_setup[f];
    feed_cfg.pair = pair;
    feed_cfg.group = 32'hEF0B_0001 + 32'(f);
    feed_cfg.port = 32000 + f;
    feed_cfg.quota_kib = quota_kib;
    feed_cfg.hold_ns = hold_ns;
    feed_cfg.retries = retries;
    random_session[f] = FAULT_SESSION + u64_t'(f);
  endfunction

  // messages [first, first + count) of feed f, each of length bytes, known to the server when
  // learn is set
  function automatic void fault_publish(int f, u64_t first, int count, int length,
                                        bit learn = 1'b1);
    for (int i = 0; i < count; i++) begin
      bytes_t body;
      for (int j = 0; j < length; j++) body.push_back(8'($urandom));
      random_messages[random_key(f, random_session[f], first+u64_t'(i))] = body;
      if (learn) env.server.learn(f, random_session[f], first + u64_t'(i), body);
    end
  endfunction

  // an untagged frame of messages [seq, seq + count), live or addressed as a response, or a
  // heartbeat at seq when count is zero
  function automatic jfh_frame fault_frame(int f, u64_t seq, int count, bit response = 1'b0);
    jfh_feed_setup feed_cfg = env.model.feed_setup[f];
    jfh_frame frame = new();
    bytes_t area;
    bytes_t ip;
    logic [15:0] checksum;
    int total;
    for (int i = 0; i < count; i++) begin
      bytes_t body = random_messages[random_key(f, random_session[f], seq+u64_t'(i))];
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
    put16(frame.data, response ? int'(env.global_cfg.recov_port_base) + f : feed_cfg.port);
    put16(frame.data, total - 20);
    put16(frame.data, 0);
    put64(frame.data, random_session[f]);
    put64(frame.data, seq);
    put16(frame.data, count);
    put16(frame.data, (count == 0) ? 1 : 0);
    foreach (area[i]) frame.data.push_back(area[i]);
    frame.id = -1;
    frame.feed = f;
    return frame;
  endfunction

  // a frame that must start at exactly cycle start of the traffic; returns its last beat's cycle
  function automatic longint fault_put(int line, longint start, jfh_frame proto, bit fcs = 1'b0);
    longint placed = random_put(line, start, proto, fcs);
    if (placed != start)
      fail($sformatf("line %0d is busy until cycle %0d of the traffic, frame wanted at %0d", line,
                     placed, start));
    return placed + random_beats(proto) - 1;
  endfunction

  // the counted frame of a line that starts at seq, the last one when there are copies
  function automatic jfh_frame fault_find(int line, u64_t seq);
    jfh_frame found;
    foreach (env.ingress_log[i]) begin
      jfh_frame frame = env.ingress_log[i];
      if (frame.line == line && frame.kind == FRAME_COUNTED && frame.seq == env.model.wrap(seq))
        found = frame;
    end
    return found;
  endfunction

  function automatic longint fault_loss_bound(int f);
    jfh_feed_setup feed_cfg = env.model.feed_setup[f];
    return ns_cycles(feed_cfg.hold_ns) +
        longint'(feed_cfg.retries + 1) * ns_cycles(env.global_cfg.recov_timeout_ns);
  endfunction

  // Each GAP of feed f must follow the frame that revealed its range within the loss bound,
  // taking the earliest good frame of a live line that starts after the GAP's first sequence.
  function automatic void fault_expect_gap_bound(int f, longint slack);
    int p = env.model.feed_setup[f].pair;
    longint bound = fault_loss_bound(f) + slack;
    foreach (env.outs[p].records[i]) begin
      jfh_record record = env.outs[p].records[i];
      jfh_frame revealer;
      if (record.user.kind != REC_GAP || int'(record.user.feed) != f) continue;
      foreach (env.ingress_log[j]) begin
        jfh_frame frame = env.ingress_log[j];
        if (frame.kind != FRAME_COUNTED || frame.feed != f || frame.line >= NLINES ||
            !frame.good() || !env.model.earlier(record.user.seq, frame.seq))
          continue;
        if (revealer == null || frame.last_cycle < revealer.last_cycle) revealer = frame;
      end
      if (revealer == null) begin
        fail($sformatf("%s: no frame revealed this range", record.describe()));
        continue;
      end
      note($sformatf("%s at cycle %0d, %0d cycles after the tlast of %s, bound %0d", record.describe(),
                     record.first_cycle, record.first_cycle - revealer.last_cycle,
                     revealer.describe(), bound));
      if (record.first_cycle - revealer.last_cycle > bound)
        fail($sformatf("%s: %0d cycles after the tlast of %s, bound %0d", record.describe(),
                       record.first_cycle - revealer.last_cycle, revealer.describe(), bound));
    end
  endfunction

  // the feed's stream covers [first, last_end) in order by MSG records and GAP records
  function automatic void fault_expect_covered(int f, u64_t first, u64_t last_end);
    string stream = review_stream(f, env.model.feed_setup[f].pair);
    note($sformatf("feed %0d stream: %s", f, stream));
    if (!env.board.started[f] || env.board.next[f] != env.model.wrap(last_end))
      fail($sformatf("feed %0d: the stream ends before %0d, expected up to %0d", f,
                     env.board.next[f], env.model.wrap(last_end)));
    if (env.model.state[f].expected != env.model.wrap(last_end))
      fail($sformatf("feed %0d: the model's N is %0d, expected %0d", f,
                     env.model.state[f].expected, env.model.wrap(last_end)));
  endfunction

  // Quota smaller than the frame after a loss. Lines A and B carry [1000,1002), both lose
  // [1002,1004), then both carry ten frames of two messages up to 1024, 60 idle cycles apart and
  // B 10 cycles behind A. The server is silent. A heartbeat at 1024 closes the traffic, so that
  // whatever the last frames met, the feed must reach N = 1024.
  task automatic test_quota_refusal(int quota_kib, int length);
    localparam int FEED = 0;
    localparam longint SKEW = 10;
    localparam longint IDLE = 60;
    longint t = 200;
    int lines[$] = '{0, 1};
    fault_setup(500);
    fault_feed(FEED, 0, quota_kib, 200, 1);
    fault_publish(FEED, 1000, 24, length);
    for (int k = 0; k < 12; k++) begin
      jfh_frame frame = fault_frame(FEED, 1000 + 2 * k, 2);
      if (k != 1) begin
        void'(fault_put(0, t, frame));
        void'(fault_put(1, t + SKEW, frame));
      end
      t += random_beats(frame) + IDLE;
    end
    void'(fault_put(0, t, fault_frame(FEED, 1024, 0)));
    void'(fault_put(1, t + SKEW, fault_frame(FEED, 1024, 0)));
    env.commit_delay = 24;
    env.record_delay = 24;
    env.configure();
    poll_overflows(lines);
    start_traffic();
    env.drain(20000, 400000);
    overflow_polling = 1'b0;
    repeat (20) @(negedge env.vif.clk);
    finish_checks(1'b0);
    fault_expect_covered(FEED, 1000, 1024);
    fault_expect_gap_bound(FEED, 64);
    if (env.board.gap_records[FEED] == 0) fail("no GAP record for the hole [1002,1004)");
  endtask

  // Both lines carry [n, n+2). Line A loses L = n+2 and sends [L+1, L+17), and line B sends
  // [L, L+18), starting offset cycles after A's frame starts, or gap cycles after A's tlast. B's
  // frame is a head fill that reaches one past N.
  task automatic test_fill_past_n();
    localparam int FEED = 0;
    int starts[8] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int gaps[7] = '{5, 15, 25, 35, 45, 55, 65};
    u64_t round_seq[$];
    string round_name[$];
    string expected = "";
    int lines[longint];
    longint t = 200;
    u64_t n = 2000;
    fault_setup(1000);
    fault_feed(FEED, 0, 64, 200, 1);
    for (int r = 0; r < 15; r++) begin
      jfh_frame first;
      jfh_frame append;
      jfh_frame fill;
      longint append_start;
      longint append_last;
      longint fill_start;
      u64_t hole = n + 2;
      fault_publish(FEED, n, 20, 30);
      first = fault_frame(FEED, n, 2);
      append = fault_frame(FEED, hole + 1, 16);
      fill = fault_frame(FEED, hole, 18);
      void'(fault_put(0, t, first));
      void'(fault_put(1, t + 3, first));
      append_start = t + random_beats(first) + 20;
      append_last = fault_put(0, append_start, append);
      if (r < 8) begin
        fill_start = append_start + starts[r];
        round_name.push_back($sformatf("B starts %0d cycles after A", starts[r]));
      end else begin
        fill_start = append_last + gaps[r-8];
        round_name.push_back($sformatf("B starts %0d cycles after A's tlast", gaps[r-8]));
      end
      void'(fault_put(1, fill_start, fill));
      round_seq.push_back(n);
      expected = {expected, (r == 0) ? "" : " ", review_range(n, n + 20)};
      t = fill_start + random_beats(fill) + 300;
      n += 20;
    end
    env.configure();
    start_traffic();
    env.drain(5000, 400000);
    finish_checks(1'b1);
    check_status_idle();
    review_expect_stream(FEED, expected);
    review_committed_lines(FEED, lines);
    foreach (round_seq[r]) begin
      u64_t hole = round_seq[r] + 2;
      jfh_frame append = fault_find(0, hole + 1);
      jfh_frame fill = fault_find(1, hole);
      if (append == null || fill == null) begin
        fail($sformatf("%s: a frame of the round was not seen", round_name[r]));
        continue;
      end
      note($sformatf("%s: A word 7 at %0d, tlast at %0d, B word 7 at %0d, B is %s trim %0d",
                     round_name[r], append.word7_cycle, append.last_cycle, fill.word7_cycle,
                     fill.decision.name(), fill.trim));
      recovery_expect_source(lines, hole, hole + 1, 1, round_name[r]);
    end
    if (env.model.feed_recovered[FEED] != 15 || env.model.feed_lost[FEED] != 0)
      fail($sformatf("the model recovers %0d holes and loses %0d, the rules 15 and 0",
                     env.model.feed_recovered[FEED], env.model.feed_lost[FEED]));
  endtask

  // Every request of feed f, as the server takes it, must end at or before the model's N at
  // that cycle. The model's N moves at a frame's end, after the block's, so it is never ahead.
  bit request_watch;

  task automatic fault_watch_requests(int f);
    request_watch = 1'b1;
    fork
      begin
        int seen = 0;
        while (request_watch) begin
          @(negedge env.vif.clk);
          while (seen < env.server.request_feeds.size()) begin
            u64_t first = env.server.request_firsts[seen];
            int count = env.server.request_counts[seen];
            u64_t last_end = env.model.wrap(first + u64_t'(count));
            u64_t expected = env.model.state[f].expected;
            if (env.server.request_feeds[seen] == f && env.model.earlier(expected, last_end))
              fail($sformatf("request of feed %0d first %0d count %0d reaches past N %0d", f,
                             first, count, expected));
            seen++;
          end
        end
      end
    join_none
  endtask

  // Line A sends [b, b+2) and then five holes, each followed by data: a hole of 1 and 1
  // message, 1 and 1, 2 and 4, 2 and 2, 3 and 3, so that the last three holes are past the hole
  // FIFO. Line B is enabled and silent. One request covers every hole and the server answers 40
  // cycles later with one-message frames back to back. The rounds sweep the message length and
  // send each block of data as one frame or as one-message frames.
  task automatic test_hole_overtaken(int lengths[$], bit split_choices[$]);
    localparam int FEED = 0;
    int holes[5] = '{1, 1, 2, 2, 3};
    int blocks[5] = '{1, 1, 4, 2, 3};
    longint t = 200;
    u64_t b = 1000;
    string expected = "";
    int rounds = 0;
    fault_setup(3000);
    fault_feed(FEED, 0, 64, 2000, 3);
    env.server.answer = 1'b1;
    env.server.round_trip = 40;
    env.server.messages_per_frame = 1;
    foreach (split_choices[k]) begin
      foreach (lengths[i]) begin
        u64_t seq = b + 2;
        fault_publish(FEED, b, 22, lengths[i]);
        begin
          jfh_frame frame = fault_frame(FEED, b, 2);
          void'(fault_put(0, t, frame));
          t += random_beats(frame) + 20;
        end
        foreach (holes[h]) begin
          seq += u64_t'(holes[h]);
          for (int m = 0; m < blocks[h]; m += split_choices[k] ? 1 : blocks[h]) begin
            jfh_frame frame = fault_frame(FEED, seq + u64_t'(m), split_choices[k] ? 1 : blocks[h]);
            void'(fault_put(0, t, frame));
            t += random_beats(frame) + 20;
          end
          seq += u64_t'(blocks[h]);
        end
        expected = {
          expected, (rounds == 0) ? "" : " ", proof_run(env.model.wrap(b), env.model.wrap(b + 22))
        };
        rounds++;
        t += ns_cycles(2000) + 1500;
        b += 22;
      end
    end
    // past the hole FIFO F follows D, which the model sees only at the port
    lead_bound = 1'b1;
    env.configure();
    fault_watch_requests(FEED);
    start_traffic();
    env.drain(5000, 2000000);
    request_watch = 1'b0;
    finish_checks(1'b1);
    check_status_idle();
    review_expect_stream(FEED, expected);
    if (env.model.feed_recovered[FEED] != 5 * rounds)
      fail($sformatf("the model recovers %0d holes, the rules %0d", env.model.feed_recovered[FEED],
                     5 * rounds));
  endtask

  // in-order frames of a feed on both lines of its pair, B skew cycles behind, one frame of
  // count messages every spacing cycles from t to stop
  function automatic void fault_background(int f, longint t, longint stop, int count,
                                           longint spacing, int skew, ref u64_t seq);
    int p = env.model.feed_setup[f].pair;
    while (t < stop) begin
      jfh_frame frame;
      fault_publish(f, seq, count, 10 + $urandom_range(40));
      frame = fault_frame(f, seq, count);
      void'(random_put(2 * p, t, frame));
      void'(random_put(2 * p + 1, t + skew, frame));
      seq += u64_t'(count);
      t += spacing;
    end
  endfunction

  // Feed 14 on both lines of pair 1, five other feeds in order on other pairs. Each round has
  // both lines lose [b+6, b+12). Line A's [b+12, b+18) opens the hole and is buffered, and line
  // B's [b+6, b+18), a head fill that ends at N, covers it, so the drain skips A's frame. Both
  // lines also lose [b+18, b+20) and carry [b+20, b+26), which waits in the buffer for the
  // server's fill, after B's fill or, in the second shape, on line A right behind the covered
  // frame, so that the drain meets the next hole as it skips. The rounds sweep B's start, the
  // length of A's frame in rows and the start of an output stall after B's tlast. A last phase
  // holds six holes at once: ranges lost on both lines, a heartbeat that reveals one, a buffered
  // frame of line B that wins and ends with an FCS error, and a server that knows only the first
  // part of the range and answers it in frames of up to 18 messages.
  task automatic test_covered_head();
    localparam int FEED = 14;
    localparam int PAIR = 1;
    int others[5] = '{3, 9, 20, 26, 31};
    int other_pairs[5] = '{0, 2, 3, 5, 7};
    int delays[3] = '{6, 3, 60};
    int lengths[2] = '{20, 90};
    int stall_offsets[9] = '{-1, 0, 3, 6, 9, 12, 16, 20, 25};
    u64_t round_base[$];
    u64_t other_seq[5];
    longint t = 300;
    u64_t b = 100;
    longint stalls[$];
    int round = 0;
    fault_setup(2000);
    fault_feed(FEED, PAIR, 64, 400, 1);
    foreach (others[i]) begin
      fault_feed(others[i], other_pairs[i], 64, 400, 1);
      other_seq[i] = 5000;
    end
    env.server.answer = 1'b1;
    env.server.round_trip = 200;
    env.server.messages_per_frame = 18;

    for (int shape = 0; shape < 2; shape++) begin
      foreach (stall_offsets[k]) begin
        foreach (lengths[l]) begin
          foreach (delays[d]) begin
            jfh_frame first;
            jfh_frame covered;
            jfh_frame fill;
            jfh_frame after;
            longint last_start;
            longint last_end;
            longint fill_start;
            longint fill_last;
            fault_publish(FEED, b, 6, 30);
            fault_publish(FEED, b + 6, 12, lengths[l]);
            fault_publish(FEED, b + 18, 8, 30);
            first = fault_frame(FEED, b, 6);
            covered = fault_frame(FEED, b + 12, 6);
            fill = fault_frame(FEED, b + 6, 12);
            after = fault_frame(FEED, b + 20, 6);
            void'(fault_put(2, t, first));
            void'(fault_put(3, t + 5, first));
            t += random_beats(first) + 30;
            last_start = t;
            last_end = fault_put(2, t, covered);
            // in the second shape A's frame behind the next hole is buffered before B's fill
            if (shape == 1) begin
              last_start = last_end + 11;
              last_end = fault_put(2, last_start, after);
            end
            // the first delay starts B while A's last frame arrives, the others after its tlast
            fill_start = (d == 0) ? last_start + delays[d] : last_end + 1 + delays[d];
            fill_last = fault_put(3, fill_start, fill);
            if (stall_offsets[k] >= 0) stalls.push_back(fill_last + stall_offsets[k]);
            round_base.push_back(b);
            t = fill_last + 150;
            if (shape == 0) void'(fault_put(2, t, after));
            void'(fault_put(3, t + 5, after));
            t += random_beats(after) + 900;
            b += 26;
            round++;
          end
        end
      end
    end

    // six holes at once
    begin
      int holes[6] = '{3, 2, 5, 1, 4, 2};
      int data[6] = '{4, 6, 3, 5, 4, 0};
      u64_t seq = b;
      fault_publish(FEED, b, 30, 24);
      fault_publish(FEED, b + 30, 20, 24, 1'b0);
      begin
        jfh_frame frame = fault_frame(FEED, seq, 4);
        void'(fault_put(2, t, frame));
        void'(fault_put(3, t + 5, frame));
        t += random_beats(frame) + 40;
        seq += 4;
      end
      foreach (holes[h]) begin
        seq += u64_t'(holes[h]);
        if (data[h] == 0) begin
          jfh_frame beat = fault_frame(FEED, seq, 0);
          void'(fault_put(2, t, beat));
          void'(fault_put(3, t + 5, beat));
          t += 40;
        end else begin
          jfh_frame frame = fault_frame(FEED, seq, data[h]);
          // line B wins the fourth block and is buffered, then ends bad, so A's copy replaces it
          if (h == 3) begin
            void'(fault_put(3, t, frame, 1'b1));
            void'(fault_put(2, t + 5, frame));
          end else begin
            void'(fault_put(2, t, frame));
            void'(fault_put(3, t + 5, frame));
          end
          t += random_beats(frame) + 40;
        end
        seq += u64_t'(data[h]);
      end
      b = seq;
    end

    foreach (others[i]) fault_background(others[i], 250, t, 4, 180 + 20 * i, i + 1, other_seq[i]);
    lead_bound = 1'b1;
    pair_duplicates = 1'b1;
    env.configure();
    fault_watch_requests(FEED);
    start_traffic();
    begin
      longint start = cycle;
      foreach (stalls[i]) begin
        until_cycle(start + stalls[i]);
        env.outs[PAIR].stall_left = 60 + 10 * (i % 5);
      end
    end
    env.drain(20000, 2000000);
    request_watch = 1'b0;
    finish_checks(1'b0);
    fault_expect_covered(FEED, 100, b);
    fault_expect_gap_bound(FEED, 2000);

    // B's fill delivers the covered range, so A's covered frame is skipped
    begin
      int lines[longint];
      review_committed_lines(FEED, lines);
      foreach (round_base[r])
        recovery_expect_source(lines, round_base[r] + 6, round_base[r] + 18, 3,
                               $sformatf("covered head round %0d", r));
    end
  endtask

  task automatic run_faults(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "quota_zero", "proof_quota_zero": test_quota_refusal(0, 20);
      "quota_one": test_quota_refusal(1, 724);
      "fill_past_n", "large_fill_past_n": test_fill_past_n();
      "hole_overtaken": test_hole_overtaken('{1, 3, 5, 8, 12, 16, 20, 24, 28, 32, 40, 48}, '{0, 1});
      "large_hole_overtaken": test_hole_overtaken('{1, 4, 8, 16, 24, 32}, '{0, 1});
      "proof_hole_overtaken": test_hole_overtaken('{1, 2, 3, 4, 5, 6, 7, 8}, '{0});
      "large_covered_head": test_covered_head();
      default: handled = 1'b0;
    endcase
  endtask
