  // constrained-random mix on both pairs, drawn from +seed with $urandom
  localparam int RANDOM_FEEDS = 6;
  localparam int RANDOM_NOISE_FEED = 7;
  localparam longint RANDOM_TRAFFIC = 100000;
  // frames commit and records score this long after they end, so that an overflow read from the
  // counters is known before its frame is decided
  localparam longint RANDOM_DELAY = 300;
  // frames of a feed under quota pressure keep this distance on each line, so that an increase
  // of a line's overflow counter names exactly one of them
  localparam longint RANDOM_PRESSURE_SPACING = 300;

  u64_t   random_session        [NFEEDS];
  u64_t   random_next           [NFEEDS];
  bit     random_pressured      [NFEEDS];
  longint random_life           [NFEEDS];
  longint random_holes          [NFEEDS][$];
  longint random_line_free      [NRX];
  longint random_pressure_last  [NRX];
  bytes_t random_messages       [string];
  int     random_feed_of        [int];
  int     random_frame_ids;
  int     random_toggle_feed;
  longint random_toggle_at;
  longint random_toggle_quiet;
  int     random_session_feed;
  longint random_session_at;
  bit     random_session_done;
  longint random_timeout;
  int     random_events         [string];
  longint random_start;
  bit     random_polling;
  // the overflow poll steps aside while another access is wanted, because it would otherwise
  // take the APB back in every cycle it frees it
  bit     random_poll_hold;
  bit     random_quiet_output;

  function automatic string random_key(int f, u64_t session, u64_t seq);
    return $sformatf("%0d:%h:%0d", f, session, seq);
  endfunction

  function automatic void random_count(string name);
    if (random_events.exists(name)) random_events[name]++;
    else random_events[name] = 1;
  endfunction

  // the publisher's next count messages of a feed, known to the server when learn is set
  function automatic u64_t random_publish(int f, int count, int low, int high, bit learn);
    u64_t first = random_next[f];
    for (int i = 0; i < count; i++) begin
      bytes_t body;
      int length = low + $urandom_range(high - low);
      for (int j = 0; j < length; j++) body.push_back(8'($urandom));
      random_messages[random_key(f, random_session[f], first + u64_t'(i))] = body;
      if (learn) env.server.learn(f, random_session[f], first + u64_t'(i), body);
    end
    random_next[f] = first + u64_t'(count);
    return first;
  endfunction

  // one frame of published messages [seq, seq + count), or a heartbeat when count is zero
  function automatic jfh_frame random_frame(int f, u64_t session, u64_t seq, int count, int flags,
                                            logic [31:0] group, int port);
    jfh_frame frame = new();
    bytes_t area;
    bytes_t ip;
    logic [15:0] checksum;
    int total;
    for (int i = 0; i < count; i++) begin
      bytes_t body = random_messages[random_key(f, session, seq + u64_t'(i))];
      put16(area, body.size());
      foreach (body[j]) area.push_back(body[j]);
    end
    total = 20 + 8 + 20 + area.size();
    put48(frame.data, {24'h01_005E, 1'b0, group[22:0]});
    put48(frame.data, 48'h0200_0000_1001);
    if ($urandom_range(99) < 20) begin
      put16(frame.data, 'h8100);
      put16(frame.data, 100 + f);
    end
    put16(frame.data, 'h0800);
    put16(ip, 'h4500);
    put16(ip, total);
    put16(ip, random_frame_ids & 'hffff);
    put16(ip, 'h4000);
    put16(ip, 'h2011);
    put16(ip, 0);
    put32(ip, 32'h0A14_0001);
    put32(ip, group);
    checksum = ip_checksum(ip, 0, 20);
    ip[10] = checksum[15:8];
    ip[11] = checksum[7:0];
    foreach (ip[i]) frame.data.push_back(ip[i]);
    put16(frame.data, 30000);
    put16(frame.data, port);
    put16(frame.data, total - 20);
    put16(frame.data, 0);
    put64(frame.data, session);
    put64(frame.data, seq);
    put16(frame.data, count);
    put16(frame.data, flags);
    foreach (area[i]) frame.data.push_back(area[i]);
    frame.id = -1;
    frame.feed = f;
    return frame;
  endfunction

  function automatic jfh_frame random_feed_frame(int f, u64_t seq, int count, int flags = 0);
    jfh_feed_setup feed_cfg = env.model.feed_setup[f];
    return random_frame(f, random_session[f], seq, count, flags, feed_cfg.group, feed_cfg.port);
  endfunction

  // a copy of the frame on a line, no earlier than start; returns the cycle it starts
  function automatic longint random_put(int line, longint start, jfh_frame proto, bit fcs = 1'b0);
    jfh_frame frame = new();
    longint free = random_line_free[line];
    if (start < free) start = free;
    frame.data = proto.data;
    frame.line = line;
    frame.gap = int'(start - free);
    frame.fcs = fcs;
    frame.id = random_frame_ids++;
    random_feed_of[frame.id] = proto.feed;
    env.macs[line].queue.push_back(frame);
    random_line_free[line] = start + longint'((frame.data.size() + 7) / 8);
    if (proto.feed >= 0 && random_pressured[proto.feed]) random_pressure_last[line] = start;
    return start;
  endfunction

  function automatic longint random_beats(jfh_frame frame);
    return longint'((frame.data.size() + 7) / 8);
  endfunction

  // at most two holes of a feed at once, so the hole FIFO never overflows
  function automatic bit random_hole_ok(int f, longint t);
    int open = 0;
    foreach (random_holes[f][i]) if (random_holes[f][i] > t - random_life[f]) open++;
    return open < 2;
  endfunction

  function automatic void random_hole(int f, longint t);
    random_holes[f].push_back(t);
  endfunction

  // both lines of the pair, the later one skew cycles behind; returns the earlier start
  function automatic longint random_both(int p, longint t, int skew, jfh_frame frame,
                                         bit fcs_a = 1'b0, bit fcs_b = 1'b0);
    longint start;
    if (skew >= 0) begin
      start = random_put(2 * p, t, frame, fcs_a);
      void'(random_put(2 * p + 1, start + skew, frame, fcs_b));
    end else begin
      start = random_put(2 * p + 1, t, frame, fcs_b);
      void'(random_put(2 * p, start - skew, frame, fcs_a));
    end
    return start;
  endfunction

  // the session change: an unrecoverable hole, the frame that reveals it with the end-of-session
  // flag, then the new session from sequence 1 or a little after
  function automatic longint random_session_change(int p, longint t, int skew);
    int f = random_session_feed;
    jfh_frame frame;
    u64_t seq;
    int count;
    longint start;
    void'(random_publish(f, 1 + $urandom_range(4), 1, 60, 1'b0));
    count = 1 + $urandom_range(5);
    seq = random_publish(f, count, 1, 60, 1'b1);
    frame = random_feed_frame(f, seq, count, 2);
    start = random_both(p, t, skew, frame);
    random_hole(f, t);
    t = start + random_beats(frame) + 300 + $urandom_range(400);
    random_session[f] = random_session[f] + 64'h100;
    random_next[f] = 1;
    if ($urandom_range(1) == 1) begin
      void'(random_publish(f, 1 + $urandom_range(5), 1, 60, 1'b1));
      random_hole(f, t);
    end
    count = 1 + $urandom_range(5);
    seq = random_publish(f, count, 1, 60, 1'b1);
    frame = random_feed_frame(f, seq, count);
    start = random_both(p, t, skew, frame);
    random_session_done = 1'b1;
    random_count("session change");
    note($sformatf("random: feed %0d changes session near cycle %0d", f, random_start + t));
    return start + random_beats(frame);
  endfunction

  function automatic bit random_eligible(int f, int p, longint t, int skew);
    if (f == random_toggle_feed && t >= random_toggle_at - 400 &&
        t < random_toggle_at + random_toggle_quiet)
      return 1'b0;
    if (random_pressured[f] && (t < random_pressure_last[2*p] + RANDOM_PRESSURE_SPACING ||
                                t + skew < random_pressure_last[2*p+1] + RANDOM_PRESSURE_SPACING ||
                                t < random_pressure_last[2*p+1] + RANDOM_PRESSURE_SPACING))
      return 1'b0;
    return 1'b1;
  endfunction

  // the traffic of one pair up to cycle span of the traffic
  function automatic void random_pair_traffic(int p, longint span);
    int feeds[$];
    longint t = 40 + $urandom_range(100);
    int regime_left = 0;
    int skew_base = 0;
    for (int f = 0; f < RANDOM_FEEDS; f++) if (env.model.feed_setup[f].pair == p) feeds.push_back(f);
    while (t < span) begin
      int f;
      int pick;
      int skew;
      int count;
      int high;
      int eligible[$];
      bit lead_a;
      jfh_frame frame;
      u64_t seq;
      longint start;
      longint next_t;

      if (regime_left == 0) begin
        regime_left = 10 + $urandom_range(30);
        case ($urandom_range(3))
          0: skew_base = 0;
          1: skew_base = 20 + $urandom_range(100);
          2: skew_base = -20 - $urandom_range(100);
          default: skew_base = 150 + $urandom_range(250);
        endcase
      end
      regime_left--;
      skew = skew_base + $urandom_range(16) - 8;
      lead_a = skew >= 0;

      if (!random_session_done && random_feed_pair(random_session_feed) == p &&
          t >= random_session_at && random_hole_ok(random_session_feed, t)) begin
        t = random_session_change(p, t, skew) + 10 + $urandom_range(50);
        continue;
      end

      foreach (feeds[i]) if (random_eligible(feeds[i], p, t, skew)) eligible.push_back(feeds[i]);
      if (eligible.size() == 0) begin
        t += 20;
        continue;
      end
      f = eligible[$urandom_range(eligible.size() - 1)];
      // a pressured feed sends fewer, larger frames, so that a few buffered ones fill its quota
      high = random_pressured[f] ? 180 : 60;
      count = random_pressured[f] ? 3 + $urandom_range(4) : 1 + $urandom_range(7);
      pick = $urandom_range(99);
      // scenarios that need a free place in the hole FIFO fall back to plain frames
      if (pick inside {[40 : 72], [78 : 80]} && !random_hole_ok(f, t))
        pick = 99;
      if (random_pressured[f] && pick inside {[65 : 72]}) pick = 99;

      if (pick < 40 || pick >= 83) begin
        seq = random_publish(f, count, 1, high, 1'b1);
        frame = random_feed_frame(f, seq, count);
        start = random_both(p, t, skew, frame);
        random_count("both lines");
      end else if (pick < 48) begin
        // one line only
        bit drop_a = $urandom_range(1);
        seq = random_publish(f, count, 1, high, 1'b1);
        frame = random_feed_frame(f, seq, count);
        start = random_put(drop_a ? 2 * p + 1 : 2 * p, t, frame);
        random_hole(f, t);
        random_count("one line");
      end else if (pick < 54) begin
        // lost on both lines, so a hole opens at the next frame
        void'(random_publish(f, count, 1, high, 1'b1));
        random_hole(f, t);
        random_count("lost on both");
        t += 20 + $urandom_range(40);
        continue;
      end else if (pick < 62) begin
        // the first copy ends bad, most often after its messages went out
        bit bad_first = $urandom_range(99) < 75;
        count = random_pressured[f] ? count : 3 + $urandom_range(5);
        seq = random_publish(f, count, 1, high, 1'b1);
        frame = random_feed_frame(f, seq, count);
        start = random_both(p, t, skew, frame, lead_a == bad_first, lead_a != bad_first);
        random_hole(f, t);
        random_count(bad_first ? "winner aborts" : "loser aborts");
      end else if (pick < 65) begin
        seq = random_publish(f, count, 1, high, 1'b1);
        frame = random_feed_frame(f, seq, count);
        start = random_both(p, t, skew, frame, 1'b1, 1'b1);
        random_hole(f, t);
        random_count("both abort");
      end else if (pick < 73) begin
        // A sends [s, s+n) and [s+n, s+m), B the same messages shifted by k, so the later
        // line's first frame straddles the expected sequence
        int total = 4 + $urandom_range(12);
        int half = total / 2;
        int shift = 1 + $urandom_range(half - 2);
        jfh_frame frames_a[2];
        jfh_frame frames_b[2];
        longint start_b;
        seq = random_publish(f, total, 1, 40, 1'b1);
        frames_a[0] = random_feed_frame(f, seq, half);
        frames_a[1] = random_feed_frame(f, seq + u64_t'(half), total - half);
        frames_b[0] = random_feed_frame(f, seq + u64_t'(shift), half);
        frames_b[1] = random_feed_frame(f, seq + u64_t'(half + shift), total - half - shift);
        if (skew >= 0) begin
          start = random_put(2 * p, t, frames_a[0]);
          start_b = random_put(2 * p + 1, start + skew, frames_b[0]);
        end else begin
          start_b = random_put(2 * p + 1, t, frames_b[0]);
          start = random_put(2 * p, start_b - skew, frames_a[0]);
        end
        random_hole(f, t);
        void'(random_put(2 * p, start + random_beats(frames_a[0]) + 5 + $urandom_range(30),
                         frames_a[1]));
        void'(random_put(2 * p + 1, start_b + random_beats(frames_b[0]) + 5 + $urandom_range(30),
                         frames_b[1]));
        frame = frames_a[0];
        if (skew < 0) start = start_b;
        random_count("straddle");
      end else if (pick < 78) begin
        frame = random_feed_frame(f, random_next[f], 0, 1);
        start = random_both(p, t, skew, frame);
        random_count("heartbeat");
      end else if (pick < 81) begin
        // lost on both lines, then a heartbeat reveals the hole
        void'(random_publish(f, count, 1, high, 1'b1));
        frame = random_feed_frame(f, random_next[f], 0, 1);
        start = random_both(p, t + 20, skew, frame);
        random_hole(f, t);
        random_count("heartbeat reveals a hole");
      end else begin
        // traffic for a disabled feed, ignored silently
        frame = random_frame(RANDOM_NOISE_FEED, 64'h4E4F_4953_4500_0000, 5, 0, 1, 32'hEF0B_0007,
                             32007);
        frame.feed = -1;
        start = random_put(2 * p + $urandom_range(1), t, frame);
        random_count("no feed");
      end
      next_t = start + random_beats(frame) + 4 + $urandom_range(56);
      t = next_t > t + 10 ? next_t : t + 10;
    end
  endfunction

  function automatic int random_feed_pair(int f);
    return env.model.feed_setup[f].pair;
  endfunction

  // the feed a line's frame belongs to, or -1
  function automatic int random_frame_feed(jfh_frame frame);
    int offset;
    if (frame == null) return -1;
    if (frame.line != REC_LINE) return random_feed_of.exists(frame.id) ? random_feed_of[frame.id] : -1;
    offset = (get16(frame.data, 12) == 'h8100) ? 18 : 14;
    return get16(frame.data, offset + 22) - int'(env.global_cfg.recov_port_base);
  endfunction

  // wait until no frame of the feed is within a few cycles of its word 7 on any of its lines,
  // so that an enable write never meets a header in the same cycle
  task automatic random_wait_quiet(int f);
    int lines[3];
    lines[0] = 2 * random_feed_pair(f);
    lines[1] = lines[0] + 1;
    lines[2] = REC_LINE;
    forever begin
      bit quiet = 1'b1;
      @(negedge env.vif.clk);
      foreach (lines[i]) begin
        jfh_mac mac = env.macs[lines[i]];
        if (mac.current != null && random_frame_feed(mac.current) == f &&
            (mac.beat <= 9 || mac.gap_left > 0))
          quiet = 1'b0;
        if (mac.queue.size() > 0 && random_frame_feed(mac.queue[0]) == f &&
            (mac.current == null || mac.current.data.size() / 8 - mac.beat < 16))
          quiet = 1'b0;
      end
      if (quiet) return;
    end
  endtask

  // overflow increases belong to frames of the feeds under quota pressure
  function automatic void random_overflow_seen(int line, longint increase, longint read_cycle);
    jfh_frame candidates[$];
    for (int i = env.in_progress.size() - 1; i >= 0; i--) candidates.push_back(env.in_progress[i]);
    for (int i = env.delayed.size() - 1; i >= 0; i--) candidates.push_back(env.delayed[i]);
    foreach (candidates[i]) begin
      jfh_frame frame = candidates[i];
      if (increase == 0) break;
      if (frame.line != line || frame.overflow || frame.word7_cycle >= read_cycle) continue;
      if (frame.feed < 0 || !random_pressured[frame.feed]) continue;
      frame.overflow = 1'b1;
      env.model.refusal_seen(frame);
      random_count("quota refusal");
      note($sformatf("%s refused at its header, from the overflow counter", frame.describe()));
      increase--;
    end
    if (increase > 0)
      fail($sformatf(
           "line %0d: %0d overflows read at cycle %0d match no frame of a feed under quota pressure",
           line,
           increase,
           read_cycle
           ));
  endfunction

  task automatic random_poll();
    longint seen[4];
    random_polling = 1'b1;
    fork
      while (random_polling) begin
        for (int line = 0; line < NLINES; line++) begin
          logic [31:0] low;
          while (random_poll_hold) @(negedge env.vif.clk);
          env.apb.read(env.line_reg(line, LINE_OVERFLOWS), low);
          if (longint'(low) > seen[line])
            random_overflow_seen(line, longint'(low) - seen[line], cycle - 1);
          seen[line] = longint'(low);
        end
      end
    join_none
  endtask

  // +random_watch prints the duplicate counters of every line next to the model's, so that the
  // first frame on which they part can be found
  task automatic random_watch();
    fork
      while (random_polling) begin
        longint values[NRX];
        longint at;
        repeat (500) @(negedge env.vif.clk);
        random_poll_hold = 1'b1;
        for (int line = 0; line <= NLINES; line++) begin
          logic [31:0] low;
          env.apb.read(env.line_reg(line, LINE_DUPLICATES), low);
          values[line] = longint'(low);
        end
        for (int f = 0; f < RANDOM_FEEDS; f++) begin
          longint lost;
          env.read_counter(env.feed_reg(f, FEED_LOST), lost);
          note($sformatf("watch: lost of feed %0d read %0d, model %0d", f, lost,
                         env.model.feed_lost[f]));
        end
        random_poll_hold = 1'b0;
        at = cycle;
        fork
          begin
            longint copy[NRX] = values;
            longint read_at = at;
            repeat (RANDOM_DELAY + 40) @(negedge env.vif.clk);
            for (int line = 0; line <= NLINES; line++)
              note($sformatf("watch: duplicates of line %0d read %0d at cycle %0d, model %0d",
                             line, copy[line], read_at, env.model.line_duplicates[line]));
          end
        join_none
      end
    join_none
  endtask

  // output stalls and duty cycles, request port duty cycles, and the disable and enable
  task automatic random_control();
    longint next_output = random_start + 500 + $urandom_range(1500);
    longint toggle_cycle = random_start + random_toggle_at;
    bit toggled = 1'b0;
    while (cycle < random_start + RANDOM_TRAFFIC + 2000) begin
      @(negedge env.vif.clk);
      if (cycle >= next_output) begin
        int p = $urandom_range(NPAIRS - 1);
        int choice = $urandom_range(3);
        if (random_quiet_output && choice < 3) choice = 2;
        case (choice)
          0: begin
            env.outs[p].stall_left = 50 + $urandom_range(150);
            random_count("output stall");
          end
          1: env.outs[p].ready_percent = 40 + $urandom_range(60);
          2: env.outs[p].ready_percent = 100;
          default: env.req.ready_percent = 70 + $urandom_range(30);
        endcase
        next_output = cycle + 300 + $urandom_range(2500);
      end
      if (!toggled && cycle >= toggle_cycle) begin
        int f = random_toggle_feed;
        logic [31:0] status;
        longint since;
        toggled = 1'b1;
        random_wait_quiet(f);
        random_poll_hold = 1'b1;
        env.enable_feed(f, 1'b0);
        random_poll_hold = 1'b0;
        note($sformatf("random: feed %0d disabled", f));
        since = cycle;
        do begin
          repeat (20) @(negedge env.vif.clk);
          random_poll_hold = 1'b1;
          env.feed_status(f, status);
          random_poll_hold = 1'b0;
          if (cycle - since > 40000) fail($sformatf("feed %0d still busy 40000 cycles after disable", f));
        end while (status[STATUS_BUSY_BIT] && cycle - since <= 40000);
        note($sformatf("random: feed %0d idle %0d cycles after disable", f, cycle - since));
        repeat (RANDOM_DELAY + 50) @(negedge env.vif.clk);
        random_wait_quiet(f);
        random_poll_hold = 1'b1;
        env.enable_feed(f, 1'b1);
        random_poll_hold = 1'b0;
        env.board.fresh_after[f] = cycle;
        note($sformatf("random: feed %0d enabled again", f));
        random_count("feed disabled and enabled");
      end
    end
  endtask

  task automatic test_random();
    int seed;
    int hold_choices[4] = '{0, 400, 1000, 2000};
    longint quiet;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // +random_quiet_output keeps every output ready, to tell backpressure effects apart
    random_quiet_output = $test$plusargs("random_quiet_output");
    env.req.open({capture_dir, "/", test_name, ".pcap"});
    env.reset();

    // globals
    env.global_cfg.local_mac = 48'h0200_0000_0A02;
    env.global_cfg.local_ip = 32'h0A00_0002;
    env.global_cfg.server_mac = 48'h0200_0000_0A01;
    env.global_cfg.server_ip = 32'h0A00_0001;
    env.global_cfg.server_port = 16'd9000;
    env.global_cfg.recov_port_base = 16'd40000;
    env.global_cfg.req_vlan_enable = $urandom_range(3) == 0;
    env.global_cfg.req_vlan_tci = 16'h0123;
    env.global_cfg.recov_timeout_ns = 3000 + $urandom_range(2000);
    env.global_cfg.req_interval = $urandom_range(1) == 0 ? 16'd0 : 16'(16 + $urandom_range(48));
    env.global_cfg.req_burst = 8'(2 + $urandom_range(6));
    env.global_cfg.floor_pages = 4;
    random_timeout = ns_cycles(env.global_cfg.recov_timeout_ns) + 1;

    // feeds 0, 2 and 4 on pair 0, 1, 3 and 5 on pair 1; 4 and 5 have quotas of 1 or 2 KiB
    for (int f = 0; f < NFEEDS; f++) begin
      jfh_feed_setup feed_cfg = env.model.feed_setup[f];
      feed_cfg.pair = f % NPAIRS;
      feed_cfg.group = 32'hEF0A_0000 | 32'(feed_cfg.pair << 8) | 32'(f + 1);
      feed_cfg.port = f < RANDOM_FEEDS ? 31000 + f : 0;
      random_pressured[f] = f >= RANDOM_FEEDS - NPAIRS && f < RANDOM_FEEDS;
      feed_cfg.quota_kib = random_pressured[f] ? 1 + $urandom_range(1) : 64;
      feed_cfg.hold_ns = hold_choices[$urandom_range(3)];
      feed_cfg.retries = 1 + $urandom_range(1);
      random_session[f] = 64'h5345_5353_3100_0000 + 64'(f) + 64'($urandom_range(255) << 16);
      random_next[f] = 64'(1000 + $urandom_range(100000));
      random_life[f] = ns_cycles(feed_cfg.hold_ns) + 64'(feed_cfg.retries + 1) * random_timeout + 2500;
    end
    random_toggle_feed = $urandom_range(RANDOM_FEEDS - NPAIRS - 1);
    random_toggle_at = 20000 + $urandom_range(50000);
    random_toggle_quiet = 3000;
    do random_session_feed = $urandom_range(RANDOM_FEEDS - NPAIRS - 1);
    while (random_session_feed == random_toggle_feed);
    random_session_at = 15000 + $urandom_range(60000);

    // The server answers each gap early, late, never or after the loss. Feeds under quota
    // pressure are never answered, so that no response meets their losses or is refused.
    env.server.per_gap = 1'b1;
    env.server.gap_window = random_timeout + random_timeout / 2 + 200;
    env.server.mode_low[GAP_EARLY] = 150;
    env.server.mode_high[GAP_EARLY] = 500;
    env.server.mode_low[GAP_LATE] = random_timeout + 300;
    env.server.mode_high[GAP_LATE] = 2 * random_timeout - 300;
    env.server.mode_low[GAP_AFTER_LOSS] = 3 * random_timeout + 2500;
    env.server.mode_high[GAP_AFTER_LOSS] = 3 * random_timeout + 4000;
    for (int f = 0; f < RANDOM_FEEDS; f++) begin
      if (random_pressured[f]) env.server.gap_choices[f] = '{GAP_SILENT};
      else env.server.gap_choices[f] = '{GAP_EARLY, GAP_EARLY, GAP_LATE, GAP_SILENT, GAP_AFTER_LOSS};
    end
    env.server.messages_per_frame = 4 + $urandom_range(12);
    env.server.split_percent = $urandom_range(30);
    env.server.drop_percent = $urandom_range(10);

    for (int f = 0; f < NFEEDS; f++)
      note($sformatf(
           "random: feed %0d pair %0d quota_kib %0d hold_ns %0d retries %0d first %0d%s",
           f,
           env.model.feed_setup[f].pair,
           env.model.feed_setup[f].quota_kib,
           env.model.feed_setup[f].hold_ns,
           env.model.feed_setup[f].retries,
           random_next[f],
           f >= RANDOM_FEEDS ? " (not enabled)" : ""
           ));
    note($sformatf(
         "random: seed %0d, timeout %0d cycles, feed %0d toggled at %0d, feed %0d changes session after %0d",
         seed,
         random_timeout,
         random_toggle_feed,
         random_toggle_at,
         random_session_feed,
         random_session_at
         ));

    // stimulus
    foreach (random_line_free[i]) random_line_free[i] = 0;
    foreach (random_pressure_last[i]) random_pressure_last[i] = -RANDOM_PRESSURE_SPACING;
    for (int p = 0; p < NPAIRS; p++) random_pair_traffic(p, RANDOM_TRAFFIC);

    env.configure();
    pair_duplicates = 1'b1;
    lead_bound = 1'b1;
    env.order_free = 1'b1;
    env.request_upto = 1'b1;
    env.commit_delay = RANDOM_DELAY;
    env.record_delay = RANDOM_DELAY;
    random_poll();
    if ($test$plusargs("random_watch")) random_watch();
    random_start = cycle;
    start_traffic();
    random_control();
    quiet = 3 * random_timeout + 2 * RANDOM_DELAY + 2000;
    env.drain(quiet, 2000000);
    random_polling = 1'b0;
    repeat (40) @(negedge env.vif.clk);
    finish_checks(1'b0);
    check_status_idle();

    foreach (random_events[name]) note($sformatf("random: %0d x %s", random_events[name], name));
    for (int f = 0; f < RANDOM_FEEDS; f++)
      note($sformatf(
           "random: feed %0d %0d committed, %0d GAP covering %0d, %0d SES, %0d END bad, gaps %0d recovered %0d lost %0d",
           f,
           env.board.committed[f],
           env.board.gap_records[f],
           env.board.gap_sequences[f],
           env.board.ses_records[f],
           env.board.end_bad[f],
           env.model.feed_gaps[f],
           env.model.feed_recovered[f],
           env.model.feed_lost[f]
           ));
    note($sformatf(
         "random: server modes early %0d late %0d silent %0d after loss %0d, %0d responses",
         env.server.mode_requests[GAP_EARLY],
         env.server.mode_requests[GAP_LATE],
         env.server.mode_requests[GAP_SILENT],
         env.server.mode_requests[GAP_AFTER_LOSS],
         env.server.responses
         ));
    if (env.board.ses_records[random_session_feed] != 1)
      fail($sformatf(
           "random: %0d SES records for feed %0d, expected 1",
           env.board.ses_records[random_session_feed],
           random_session_feed
           ));
    if (!random_events.exists("feed disabled and enabled"))
      fail("random: the feed was not disabled and enabled again");
  endtask

  task automatic run_random(string name, output bit handled);
    handled = name == "random" || (name.len() > 8 && name.substr(0, 7) == "random_s");
    if (handled) test_random();
  endtask
