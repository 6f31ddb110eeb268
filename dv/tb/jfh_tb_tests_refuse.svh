  // Rounds of frames refused by the gap buffer, each from a fresh enable of its feeds, with the
  // frames placed at exact cycles from the round's start. The overflow counters of the lines are
  // read throughout, and every frame is committed refuse_delay cycles after its end.
  localparam int REFUSE_HOLD_NS = 1000;
  localparam int REFUSE_TIMEOUT_NS = 1000;
  localparam longint REFUSE_DELAY = 48;

  // how the two copies of the refused frame are spaced
  localparam int REFUSE_OVERLAP = 0;
  localparam int REFUSE_AFTER = 1;
  localparam int REFUSE_SHORT = 2;

  // what answers the head gap in a round of refuse_twice
  localparam int ANSWER_NONE = 0;
  localparam int ANSWER_LATE = 1;
  localparam int ANSWER_FILL = 2;
  localparam int ANSWER_PART = 3;

  bit     refuse_polling;
  bit     refuse_poll_hold;
  int     refuse_feeds[$];
  int     refuse_first_record[NPAIRS];
  longint refuse_start_counts[int][string];
  int     refuse_rounds;
  int     refuse_failed;
  int     refuse_skipped;
  string  refuse_failures[$];

  // counters that each round checks against its own expectation
  localparam int REFUSE_COUNTERS = 7;

  function automatic string refuse_counter_name(int i);
    case (i)
      0: return "gaps";
      1: return "lost";
      2: return "recovered";
      3: return "requests";
      4: return "overflows A";
      5: return "overflows B";
      default: return "recovery duplicates";
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] refuse_counter_addr(int f, int i);
    int p = env.model.feed_setup[f].pair;
    case (i)
      0: return env.feed_reg(f, FEED_GAPS);
      1: return env.feed_reg(f, FEED_LOST);
      2: return env.feed_reg(f, FEED_RECOVERED);
      3: return env.feed_reg(f, FEED_REQUESTS);
      4: return env.line_reg(2 * p, LINE_OVERFLOWS);
      5: return env.line_reg(2 * p + 1, LINE_OVERFLOWS);
      default: return env.line_reg(REC_LINE, LINE_DUPLICATES);
    endcase
  endfunction

  task automatic refuse_setup(int quota_kib, int nfeeds = 1);
    fault_setup(REFUSE_TIMEOUT_NS);
    refuse_feeds.delete();
    for (int f = 0; f < nfeeds; f++) begin
      fault_feed(f, f, quota_kib, REFUSE_HOLD_NS, 1);
      refuse_feeds.push_back(f);
    end
    env.commit_delay = REFUSE_DELAY;
    env.record_delay = REFUSE_DELAY;
    env.configure();
    start_traffic();
    refuse_poll();
  endtask

  task automatic refuse_poll();
    refuse_polling = 1'b1;
    fork
      begin
        longint seen[NLINES];
        while (refuse_polling) begin
          for (int line = 0; line < 2 * refuse_feeds.size(); line++) begin
            logic [31:0] low;
            while (refuse_poll_hold && refuse_polling) @(negedge env.vif.clk);
            if (!refuse_polling) break;
            env.apb.read(env.line_reg(line, LINE_OVERFLOWS), low);
            if (longint'(low) > seen[line])
              env.overflow_seen(line, longint'(low) - seen[line], cycle - 1);
            seen[line] = longint'(low);
          end
        end
      end
    join_none
  endtask

  // the poll steps aside, and the APB is free, when this returns
  task automatic refuse_hold();
    refuse_poll_hold = 1'b1;
    @(negedge env.vif.clk);
    while (env.apb.busy) @(negedge env.vif.clk);
  endtask

  task automatic refuse_round_begin();
    refuse_hold();
    foreach (refuse_feeds[i]) begin
      int f = refuse_feeds[i];
      if (!env.model.feed_setup[f].enable) env.enable_feed(f, 1'b1);
      for (int c = 0; c < REFUSE_COUNTERS; c++)
        env.read_counter(refuse_counter_addr(f, c), refuse_start_counts[f][refuse_counter_name(c)]);
    end
    refuse_poll_hold = 1'b0;
    line_round();
    foreach (env.outs[p]) refuse_first_record[p] = env.outs[p].records.size();
  endtask

  // the records of feed f since the round began, as review_stream writes them
  function automatic string refuse_stream(int f);
    int p = env.model.feed_setup[f].pair;
    string text = "";
    jfh_record frame_records[$];
    for (int i = refuse_first_record[p]; i < env.outs[p].records.size(); i++) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) != f) continue;
      case (record.user.kind)
        REC_MSG: frame_records.push_back(record);
        REC_END: begin
          if (record.user.good)
            foreach (frame_records[j]) text = {text, $sformatf(" %0d", frame_records[j].user.seq)};
          frame_records.delete();
        end
        REC_GAP: text = {text, $sformatf(" G%0d+%0d", record.user.seq, record.word)};
        default: text = {text, " S"};
      endcase
    end
    return text.len() > 0 ? text.substr(1, text.len() - 1) : "";
  endfunction

  function automatic string refuse_trim(string text);
    return (text.len() > 0 && text[0] == " ") ? text.substr(1, text.len() - 1) : text;
  endfunction

  // a round's failure, shown however many traffic errors came before
  function automatic void refuse_fail(string message);
    errors++;
    $display("ERROR   cycle %0d: %s", cycle, message);
  endfunction

  function automatic string refuse_range(u64_t first, u64_t last_end);
    string text = "";
    for (u64_t seq = first; seq != last_end; seq = env.model.wrap(seq + 1))
      text = {text, $sformatf(" %0d", env.model.wrap(seq))};
    return text;
  endfunction

  function automatic string refuse_gap(u64_t first, u64_t count);
    return $sformatf(" G%0d+%0d", env.model.wrap(first), count);
  endfunction

  // the GAP of feed f at first since the round began, or null
  function automatic jfh_record refuse_find_gap(int f, u64_t first);
    int p = env.model.feed_setup[f].pair;
    for (int i = refuse_first_record[p]; i < env.outs[p].records.size(); i++) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) == f && record.user.kind == REC_GAP &&
          record.user.seq == env.model.wrap(first))
        return record;
    end
    return null;
  endfunction

  // A GAP declared by a refusal leaves at once, before the hold of a hole could even end, so it
  // cannot have come from the requests and their timeouts.
  function automatic void refuse_expect_at_once(string round, int f, u64_t first, longint since);
    jfh_record record = refuse_find_gap(f, first);
    longint bound = ns_cycles(REFUSE_HOLD_NS);
    if (record == null) return;
    note($sformatf("%s: GAP at %0d leaves %0d cycles after cycle %0d", round,
                   env.model.wrap(first), record.first_cycle - since, since));
    if (record.first_cycle - since > bound)
      refuse_fail($sformatf(
           "%s: the GAP at %0d leaves %0d cycles after the refusal's frame ended, not at once (hold %0d)",
           round,
           env.model.wrap(first),
           record.first_cycle - since,
           bound
           ));
  endfunction

  // The session changes at the END good of the refused frame, so its SES record follows the old
  // epoch's few records at once and does not wait for the next frame of the new session, which
  // comes 600 cycles after the refused one.
  function automatic void refuse_expect_ses(string round, int f, longint since);
    int p = env.model.feed_setup[f].pair;
    jfh_record found;
    longint bound = ns_cycles(REFUSE_HOLD_NS);
    for (int i = refuse_first_record[p]; i < env.outs[p].records.size(); i++)
      if (int'(env.outs[p].records[i].user.feed) == f && env.outs[p].records[i].user.kind == REC_SES)
        found = env.outs[p].records[i];
    if (found == null) begin
      refuse_fail($sformatf("%s: no SES record", round));
      return;
    end
    note($sformatf("%s: SES leaves %0d cycles after the refused frame ended", round,
                   found.first_cycle - since));
    if (found.first_cycle - since > bound)
      refuse_fail($sformatf("%s: the SES record leaves %0d cycles after the refused frame ended, not at once (hold %0d)",
                            round, found.first_cycle - since, bound));
  endfunction

  // Every record of the feed has left before BUSY reads clear. A read whose setup phase falls in
  // the cycle after a record's last beat still sees the feed busy.
  function automatic void refuse_expect_before_idle(string round, int f, longint idle_setup);
    int p = env.model.feed_setup[f].pair;
    for (int i = refuse_first_record[p]; i < env.outs[p].records.size(); i++) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) != f) continue;
      if (record.last_cycle + 2 > idle_setup)
        refuse_fail($sformatf("%s: %s left in cycle %0d, and BUSY read clear from %0d", round,
                       record.describe(), record.last_cycle, idle_setup));
    end
  endfunction

  // The round's stream and counters against the test's own expectation, then a disable that
  // leaves the feed idle for the next round. expected holds the counter increases in the order of
  // refuse_counter_name, -1 where the round does not fix one.
  task automatic refuse_round_end(string round, int f, string stream, longint expected[],
                                  u64_t expected_n, int errors_at_start, longint settle = 1200);
    string observed;
    longint value;
    logic [31:0] status;
    longint idle_setup;
    if (settle > 0) env.drain(settle, 40000);
    repeat (REFUSE_DELAY + 20) @(negedge env.vif.clk);
    refuse_hold();
    observed = refuse_stream(f);
    stream = refuse_trim(stream);
    note($sformatf("%s: feed %0d stream %s", round, f, observed));
    if (observed != stream)
      refuse_fail($sformatf("%s: feed %0d stream is [%s], expected [%s]", round, f, observed, stream));
    for (int c = 0; c < REFUSE_COUNTERS; c++) begin
      string name = refuse_counter_name(c);
      if (expected[c] < 0) continue;
      env.read_counter(refuse_counter_addr(f, c), value);
      if (value - refuse_start_counts[f][name] != expected[c])
        refuse_fail($sformatf("%s: feed %0d %s rose by %0d, expected %0d", round, f, name,
                       value - refuse_start_counts[f][name], expected[c]));
    end
    expected_n = env.model.wrap(expected_n);
    if (env.model.state[f].expected != expected_n)
      refuse_fail($sformatf("%s: the model's N is %0d, expected %0d", round, env.model.state[f].expected,
                     expected_n));
    begin
      logic [31:0] low;
      logic [31:0] high;
      env.apb.read(env.feed_reg(f, FEED_EXPECTED), low);
      env.apb.read(env.feed_reg(f, FEED_EXPECTED) + 4, high);
      if ({high, low} != 64'(expected_n))
        refuse_fail($sformatf("%s: FEED_EXPECTED reads %0d, expected %0d", round, {high, low}, expected_n
             ));
    end
    env.enable_feed(f, 1'b0);
    do begin
      env.feed_status(f, status);
      idle_setup = env.apb.setup_cycle;
    end while (status[STATUS_BUSY_BIT] && cycle - idle_setup < 20000);
    if (status[STATUS_BUSY_BIT]) refuse_fail($sformatf("%s: feed %0d still busy after its disable", round, f));
    refuse_poll_hold = 1'b0;
    // the requests of the round are judged within it
    env.flush_range_checks();
    refuse_count(round, errors_at_start);
  endtask

  function automatic void refuse_count(string round, int errors_at_start);
    refuse_rounds++;
    if (errors != errors_at_start) begin
      refuse_failed++;
      refuse_failures.push_back(round);
    end
  endfunction

  task automatic refuse_finish(string name);
    refuse_hold();
    // enabled again without traffic, so that the feed counters are checked over every round
    foreach (refuse_feeds[i])
      if (!env.model.feed_setup[refuse_feeds[i]].enable) env.enable_feed(refuse_feeds[i], 1'b1);
    refuse_polling = 1'b0;
    refuse_poll_hold = 1'b0;
    repeat (20) @(negedge env.vif.clk);
    finish_checks(1'b0);
    foreach (refuse_failures[i]) note($sformatf("%s: failed round: %s", name, refuse_failures[i]));
    note($sformatf("%s: %0d of %0d rounds failed, %0d rounds left out", name, refuse_failed,
                   refuse_rounds, refuse_skipped));
    if (refuse_rounds == 0) fail($sformatf("%s: no round ran", name));
  endtask

  // cycle of the round in which a frame placed at start ends
  function automatic longint refuse_tlast(longint start, jfh_frame proto);
    return start + random_beats(proto);
  endfunction

  // refuse_twice: QUOTA_KIB 1. Both lines carry [b, b+2), lose [b+2, b+4), carry [b+4, b+6),
  // which is buffered behind the head gap, lose [b+6, b+10), and carry X = [b+10, b+10+c), which
  // the quota refuses on both lines. The first copy declares the head gap lost and opens no
  // hole. The second copy, decided after that declaration, finds no hole open, reveals
  // [b+6, b+10) and declares it lost. Y = [b+10+c, b+12+c) on both lines reveals X's own range,
  // which the silent server leaves to the retries. Copies of X start k cycles apart (overlap),
  // the second copy's word 7 comes k cycles after the first's tlast (after), or X is one short
  // message with the quota held by a frame of four pages and the second copy's word 7 k cycles
  // after the first's (short). The answer to the head gap is none, a response after its loss
  // (late), or a response in flight at the first copy's refusal that fills the whole gap (fill)
  // or its first sequence (part).
  task automatic refuse_twice_round(int f, int mode, int k, bit b_first, int answer, u64_t b,
                                    bit both_pairs = 1'b0);
    int p = f;
    int line_a = 2 * p;
    int line_b = 2 * p + 1;
    int first_line = b_first ? line_b : line_a;
    int second_line = b_first ? line_a : line_b;
    bit proof = NPAGES == 8;
    int big = proof ? 123 : 361;
    int count_x = (mode == REFUSE_SHORT) ? 1 : (proof ? 2 : 4);
    int length_x = (mode == REFUSE_SHORT) ? 8 : big;
    int length_p1 = (mode == REFUSE_SHORT) ? 438 : 20;
    int length_small = proof ? 10 : 20;
    u64_t x = b + 10;
    u64_t y = x + u64_t'(count_x);
    jfh_frame p0;
    jfh_frame p1;
    jfh_frame x_proto;
    jfh_frame y_proto;
    jfh_frame response;
    longint x_start = (mode == REFUSE_SHORT) ? 300 : 150;
    longint second_start;
    longint first_end;
    longint second_end;
    longint y_start;
    int errors_at_start = errors;
    string round = $sformatf(
        "refuse twice feed %0d: %s k %0d, %s first, answer %s",
        f,
        mode == REFUSE_OVERLAP ? "overlap" : (mode == REFUSE_AFTER ? "after" : "short"),
        k,
        b_first ? "B" : "A",
        answer == ANSWER_NONE ? "none" : (answer == ANSWER_LATE ? "late" :
                                          (answer == ANSWER_FILL ? "fill" : "part"))
    );

    fault_publish(f, b, 2, length_small, 1'b0);
    fault_publish(f, b + 2, 2, (answer == ANSWER_FILL || answer == ANSWER_PART) ? 200 :
                  length_small, 1'b0);
    fault_publish(f, b + 4, 2, (mode == REFUSE_SHORT) ? length_p1 : length_small, 1'b0);
    fault_publish(f, x, count_x, length_x, 1'b0);
    fault_publish(f, y, 2, length_small, 1'b0);
    p0 = fault_frame(f, b, 2);
    p1 = fault_frame(f, b + 4, 2);
    x_proto = fault_frame(f, x, count_x);
    y_proto = fault_frame(f, y, 2);

    if (!both_pairs || f == 0) refuse_round_begin();
    void'(fault_put(line_a, 0, p0));
    void'(fault_put(line_b, 4, p0));
    void'(fault_put(line_a, 40, p1));
    void'(fault_put(line_b, 44, p1));
    case (mode)
      REFUSE_AFTER: second_start = x_start + random_beats(x_proto) + k - 8;
      default: second_start = x_start + k;
    endcase
    void'(fault_put(first_line, x_start, x_proto));
    void'(fault_put(second_line, second_start, x_proto));
    first_end = refuse_tlast(x_start, x_proto);
    second_end = refuse_tlast(second_start, x_proto);
    case (answer)
      ANSWER_LATE: response = fault_frame(f, b + 2, 2, 1'b1);
      ANSWER_FILL: response = fault_frame(f, b + 2, 2, 1'b1);
      ANSWER_PART: response = fault_frame(f, b + 2, 1, 1'b1);
      default: response = null;
    endcase
    // a fill in flight at the first copy's word 7, and a late response after the second copy
    if (answer == ANSWER_LATE)
      void'(fault_put(REC_LINE, (first_end > second_end ? first_end : second_end) + 30, response));
    else if (response != null)
      void'(fault_put(REC_LINE, x_start + 7 - random_beats(response) / 2, response));
    y_start = (first_end > second_end ? first_end : second_end) + 80;
    void'(fault_put(line_a, y_start, y_proto));
    void'(fault_put(line_b, y_start + 4, y_proto));
    if (both_pairs && f == 0) return;

    env.drain(1200, 40000);
    foreach (refuse_feeds[i]) begin
      int g = refuse_feeds[i];
      jfh_frame first_g = fault_find(g == f ? first_line : first_line - 2 * (f - g), x);
      jfh_frame second_g = fault_find(g == f ? second_line : second_line - 2 * (f - g), x);
      refuse_twice_expect(round, g, mode, answer, b, count_x, first_g, second_g, errors_at_start);
    end
  endtask

  task automatic refuse_twice_expect(string round, int f, int mode, int answer, u64_t b,
                                     int count_x, jfh_frame first_copy, jfh_frame second_copy,
                                     int errors_at_start);
    u64_t x = b + 10;
    u64_t y = x + u64_t'(count_x);
    longint expected[] = new[REFUSE_COUNTERS];
    string stream;
    bit second_refused;
    string name = $sformatf("%s, feed %0d", round, f);
    if (first_copy == null || second_copy == null) begin
      refuse_fail($sformatf("%s: a copy of [%0d, %0d) was not seen", name, x, y));
      refuse_count(name, errors_at_start);
      return;
    end
    second_refused = second_copy.overflow;
    if (!first_copy.overflow)
      refuse_fail($sformatf("%s: the first copy of [%0d, %0d) was not refused", name, x, y));

    // the head gap, closed by a fill or lost at the first refusal
    stream = refuse_range(b, b + 2);
    case (answer)
      ANSWER_FILL: stream = {stream, refuse_range(b + 2, b + 4)};
      ANSWER_PART: stream = {stream, refuse_range(b + 2, b + 3), refuse_gap(b + 3, 1)};
      default: stream = {stream, refuse_gap(b + 2, 2)};
    endcase
    stream = {stream, refuse_range(b + 4, b + 6), refuse_gap(b + 6, 4)};
    if (second_refused) stream = {stream, refuse_gap(x, count_x), refuse_range(y, y + 2)};
    else stream = {stream, refuse_range(x, y + 2)};
    expected[0] = second_refused ? 3 : 2;
    expected[1] = expected[0] - ((answer == ANSWER_FILL) ? 1 : 0);
    expected[2] = (answer == ANSWER_FILL) ? 1 : 0;
    // one request for the head gap, two for the next hole that the requests declare lost
    expected[3] = 3;
    expected[4] = (first_copy.line % 2 == 0) + (second_copy.line % 2 == 0 && second_refused);
    expected[5] = (first_copy.line % 2 == 1) + (second_copy.line % 2 == 1 && second_refused);
    expected[6] = (answer == ANSWER_LATE) ? 1 : 0;
    if (!second_refused) begin
      // in the short shape the drain can give the quota back before the second copy is decided
      refuse_skipped += (mode == REFUSE_SHORT);
      if (mode != REFUSE_SHORT) refuse_fail($sformatf("%s: the second copy was not refused", name));
      note($sformatf("%s: the second copy was granted, so it opens its hole as new data", name));
    end else begin
      refuse_expect_at_once(name, f, b + 6, second_copy.last_cycle);
    end
    if (answer == ANSWER_NONE || answer == ANSWER_LATE)
      refuse_expect_at_once(name, f, b + 2, first_copy.last_cycle);
    refuse_round_end(name, f, stream, expected, y + 2, errors_at_start, 0);
  endtask

  task automatic test_refuse_twice(bit proof);
    u64_t b = proof ? 16 : 1000;
    int answers[4] = '{ANSWER_NONE, ANSWER_LATE, ANSWER_NONE, ANSWER_LATE};
    refuse_setup(1);
    for (int mode = REFUSE_OVERLAP; mode <= REFUSE_SHORT; mode++) begin
      if (proof && mode == REFUSE_SHORT) continue;
      for (int order = 0; order < 2; order++) begin
        for (int k = 0; k <= 12; k++) begin
          refuse_twice_round(0, mode, k, order == 1, answers[(k + order) % 4], b);
          b = proof ? u64_t'(16 + (b + 24) % 200) : b + 100;
        end
      end
    end
    // a response in flight at the first copy's refusal
    if (!proof) begin
      for (int k = 0; k <= 12; k += 4) begin
        refuse_twice_round(0, REFUSE_AFTER, k, k % 8 == 4, ANSWER_FILL, b);
        b += 100;
        refuse_twice_round(0, REFUSE_AFTER, k, k % 8 == 4, ANSWER_PART, b);
        b += 100;
      end
    end
    refuse_finish(proof ? "proof_refuse_twice" : "refuse_twice");
  endtask

  // the same rounds on both pairs at once, one feed each
  task automatic test_refuse_pairs();
    u64_t b = 1000;
    refuse_setup(1, 2);
    for (int mode = REFUSE_OVERLAP; mode <= REFUSE_AFTER; mode++) begin
      for (int k = 0; k <= 12; k += 3) begin
        refuse_twice_round(0, mode, k, k % 2 == 1, ANSWER_NONE, b, 1'b1);
        refuse_twice_round(1, mode, k, k % 2 == 1, ANSWER_NONE, b, 1'b1);
        b += 100;
      end
    end
    refuse_finish("refuse_pairs");
  endtask

  // refuse_disable: QUOTA_KIB 0. Line A carries [b, b+2), loses [b+2, b+4) and carries X, a
  // frame [b+4, b+6) or a heartbeat at b+4, which the quota refuses and which reveals the hole
  // [b+2, b+4). FEED_CTRL clears ENABLE with its access phase offset cycles after X's tlast. A
  // frame whose word 7 came before the access is decided with the old enable, so its hole is
  // counted and goes out as one GAP before BUSY clears, whichever of the refusal and the disable
  // declares it.
  task automatic refuse_disable_round(int shape, int offset, u64_t b);
    int f = 0;
    int count_x = (shape == 0) ? 0 : 2;
    int length_x = (shape == 2) ? 361 : 20;
    jfh_frame p0;
    jfh_frame x_proto;
    jfh_frame x_frame;
    longint x_start = 60;
    longint access;
    longint expected[] = new[REFUSE_COUNTERS];
    logic [31:0] status;
    longint idle_setup;
    longint value;
    bit decided;
    string stream;
    string observed;
    int errors_at_start = errors;
    string round = $sformatf(
        "refuse disable: %s, access %0d cycles after its tlast",
        shape == 0 ? "heartbeat" : (shape == 1 ? "short frame" : "long frame"),
        offset
    );

    fault_publish(f, b, 2, 20, 1'b0);
    fault_publish(f, b + 4, count_x, length_x, 1'b0);
    p0 = fault_frame(f, b, 2);
    x_proto = fault_frame(f, b + 4, count_x);
    refuse_round_begin();
    void'(fault_put(0, 0, p0));
    void'(fault_put(1, 4, p0));
    void'(fault_put(0, x_start, x_proto));
    x_frame = env.macs[0].queue[$];
    access = line_base + refuse_tlast(x_start, x_proto) + offset;
    // the poll leaves the APB free a few cycles ahead of the access
    until_cycle(access - 8);
    refuse_hold();
    line_ctrl_at(1'b0, access, round);
    refuse_poll_hold = 1'b0;
    // decided with the old enable unless the access phase comes before the cycle of word 7
    decided = access >= line_base + 8 + x_start;

    // the disable's drain
    refuse_hold();
    do begin
      env.feed_status(f, status);
      idle_setup = env.apb.setup_cycle;
    end while (status[STATUS_BUSY_BIT] && cycle - access < 20000);
    if (status[STATUS_BUSY_BIT]) refuse_fail($sformatf("%s: still busy", round));
    refuse_poll_hold = 1'b0;
    env.drain(200, 20000);
    repeat (REFUSE_DELAY + 20) @(negedge env.vif.clk);
    refuse_hold();

    if (x_frame.word7_cycle != line_base + 8 + x_start)
      refuse_fail($sformatf("%s: X's word 7 in cycle %0d, wanted %0d", round, x_frame.word7_cycle,
                     line_base + 8 + x_start));
    stream = refuse_trim({refuse_range(b, b + 2), decided ? refuse_gap(b + 2, 2) : ""});
    observed = refuse_stream(f);
    note($sformatf("%s: stream %s, X %s, access %0d, word 7 %0d, tlast %0d", round, observed,
                   x_frame.decision.name(), access, x_frame.word7_cycle, x_frame.last_cycle));
    if (observed != stream)
      refuse_fail($sformatf("%s: feed %0d stream is [%s], expected [%s]", round, f, observed, stream));
    refuse_expect_before_idle(round, f, idle_setup);
    expected[0] = decided;
    expected[1] = decided;
    expected[2] = 0;
    expected[3] = 0;
    expected[4] = decided;
    expected[5] = 0;
    expected[6] = 0;
    for (int c = 0; c < REFUSE_COUNTERS; c++) begin
      string name = refuse_counter_name(c);
      env.read_counter(refuse_counter_addr(f, c), value);
      if (value - refuse_start_counts[f][name] != expected[c])
        refuse_fail($sformatf("%s: %s rose by %0d, expected %0d", round, name,
                       value - refuse_start_counts[f][name], expected[c]));
    end
    refuse_poll_hold = 1'b0;
    env.flush_range_checks();
    refuse_count(round, errors_at_start);
  endtask

  task automatic test_refuse_disable();
    u64_t b = 1000;
    refuse_setup(0);
    for (int shape = 0; shape < 3; shape++) begin
      for (int offset = -12; offset <= 30; offset++) begin
        refuse_disable_round(shape, offset, b);
        b += 100;
      end
    end
    refuse_finish("refuse_disable");
  endtask

  // refuse_session: the frame or heartbeat that brings a newer session is refused. The old
  // session carries [b, b+2) on both lines, and with an old hole also loses [b+2, b+4) and
  // carries [b+4, b+6), buffered behind the open hole. Line A then carries Z of the newer session:
  // a frame [s, s+c) or a heartbeat at s. Z changes the session at its END good, the old hole
  // goes out as a GAP ahead of the old data and the SES record, N becomes s and [1, s) goes out
  // lost at once. The newer session then runs on both lines: its first frame reveals Z's own
  // range, and in-order frames follow for several thousand cycles.
  task automatic refuse_session_round(int quota_kib, int shape, u64_t s, bit old_hole,
                                      ref u64_t b);
    int f = 0;
    u64_t old_session = FAULT_SESSION + u64_t'(f);
    u64_t new_session = old_session + 1;
    bit proof = NPAGES == 8;
    int count_z = (shape == 0) ? 0 : ((shape == 1) ? 2 : (proof ? 2 : 4));
    int length_z = (shape == 2) ? (proof ? 123 : 361) : 20;
    jfh_frame p0;
    jfh_frame p1;
    jfh_frame z_proto;
    jfh_frame z_frame;
    jfh_frame w_frame;
    longint t;
    longint z_end;
    u64_t next;
    u64_t w_first;
    int frames_after = 0;
    longint expected[] = new[REFUSE_COUNTERS];
    string stream;
    int errors_at_start = errors;
    string round = $sformatf(
        "refuse session: QUOTA_KIB %0d, %s at %0d%s",
        quota_kib,
        shape == 0 ? "heartbeat" : (shape == 1 ? "short frame" : "1,514-byte frame"),
        s,
        old_hole ? ", with an old hole and buffered data" : ""
    );

    random_session[f] = old_session;
    fault_publish(f, b, 6, 20, 1'b0);
    p0 = fault_frame(f, b, 2);
    p1 = fault_frame(f, b + 4, 2);
    random_session[f] = new_session;
    fault_publish(f, s, count_z, length_z, 1'b0);
    fault_publish(f, s + u64_t'(count_z), 120, 20, 1'b0);
    z_proto = fault_frame(f, s, count_z);
    refuse_round_begin();
    void'(fault_put(0, 0, p0));
    void'(fault_put(1, 4, p0));
    if (old_hole) begin
      void'(fault_put(0, 40, p1));
      void'(fault_put(1, 44, p1));
    end
    void'(fault_put(0, 150, z_proto));
    z_frame = env.macs[0].queue[$];
    z_end = refuse_tlast(150, z_proto);

    // The first frame of the new session reveals Z's range. Its copy on line B comes once that
    // loss has gone out, or, with a quota for it, right behind.
    next = s + u64_t'(count_z);
    w_first = next;
    t = z_end + 600;
    void'(fault_put(0, t, fault_frame(f, next, 2)));
    void'(fault_put(1, (quota_kib == 0 && count_z > 0) ? t + 300 : t + 4,
                    fault_frame(f, next, 2)));
    next += 2;
    t += (quota_kib == 0) ? 400 : 1600;
    while (t < z_end + 4000) begin
      void'(fault_put(0, t, fault_frame(f, next, 2)));
      void'(fault_put(1, t + 4, fault_frame(f, next, 2)));
      next += 2;
      frames_after++;
      t += 60;
    end
    random_session[f] = old_session;

    stream = refuse_range(b, b + 2);
    if (old_hole) stream = {stream, refuse_gap(b + 2, 2), refuse_range(b + 4, b + 6)};
    stream = {stream, " S"};
    if (s != 1) stream = {stream, refuse_gap(1, s - 1)};
    if (count_z > 0) stream = {stream, refuse_gap(s, count_z)};
    stream = {stream, refuse_range(w_first, next)};
    expected[0] = old_hole + (s != 1) + (count_z > 0);
    expected[1] = expected[0];
    expected[2] = 0;
    // the old hole is requested once before the change, and Z's range twice when a quota lets
    // the next frame open it as a hole
    expected[3] = old_hole + ((quota_kib > 0 && count_z > 0) ? 2 : 0);
    expected[4] = 1 + (quota_kib == 0 && count_z > 0);
    expected[5] = 0;
    expected[6] = 0;
    // the session has changed at Z's END, before any later frame of the new session
    until_cycle(line_base + z_end + 300);
    begin
      logic [31:0] low;
      logic [31:0] high;
      refuse_hold();
      env.apb.read(env.feed_reg(f, FEED_SESSION), low);
      env.apb.read(env.feed_reg(f, FEED_SESSION) + 4, high);
      refuse_poll_hold = 1'b0;
      if ({high, low} != 64'(env.model.wrap(new_session)))
        refuse_fail($sformatf("%s: FEED_SESSION reads %h 300 cycles after Z's tlast, expected %h",
                              round, {high, low}, env.model.wrap(new_session)));
    end
    env.drain(1200, 40000);
    if (!z_frame.overflow) refuse_fail($sformatf("%s: Z was not refused", round));
    if (s != 1) refuse_expect_at_once(round, f, 1, z_frame.last_cycle);
    refuse_expect_ses(round, f, z_frame.last_cycle);
    note($sformatf("%s: %0d in-order frames of the new session after the change", round,
                   frames_after));
    refuse_round_end(round, f, stream, expected, next, errors_at_start, 0);
    begin
      logic [31:0] low;
      logic [31:0] high;
      refuse_hold();
      env.apb.read(env.feed_reg(f, FEED_SESSION), low);
      env.apb.read(env.feed_reg(f, FEED_SESSION) + 4, high);
      refuse_poll_hold = 1'b0;
      if ({high, low} != 64'(env.model.wrap(new_session)))
        refuse_fail($sformatf("%s: FEED_SESSION reads %h, expected %h", round, {high, low},
                       env.model.wrap(new_session)));
    end
    b += 100;
  endtask

  task automatic test_refuse_session();
    u64_t b = 1000;
    refuse_setup(0);
    for (int shape = 0; shape < 3; shape++) begin
      refuse_session_round(0, shape, 1, 1'b0, b);
      refuse_session_round(0, shape, 5, 1'b0, b);
    end
    refuse_set_quota(1);
    for (int hole = 0; hole < 2; hole++) begin
      refuse_session_round(1, 2, 1, hole == 1, b);
      refuse_session_round(1, 2, 5, hole == 1, b);
    end
    refuse_finish("refuse_session");
  endtask

  // the feed's next enable carries another quota
  task automatic refuse_set_quota(int quota_kib);
    foreach (refuse_feeds[i]) env.model.feed_setup[refuse_feeds[i]].quota_kib = quota_kib;
  endtask

  task automatic run_refuse(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "refuse_twice": test_refuse_twice(1'b0);
      "proof_refuse_twice": test_refuse_twice(1'b1);
      "refuse_pairs": test_refuse_pairs();
      "refuse_disable": test_refuse_disable();
      "refuse_session": test_refuse_session();
      default: handled = 1'b0;
    endcase
  endtask
