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

  // A refused frame that opens its hole waits for the hole's GAP when nothing of its feed is
  // buffered and the output is idle, and is dropped and counted otherwise. The port shows the
  // first as a quiet output with every record of the feed out around the frame's word 7, and
  // the second as a beat held back through its decision. Between the two either is allowed. With
  // second_drop the frame may still be dropped at its second decision, which then comes after
  // its tlast.
  function automatic void refuse_expect_wait(string round, jfh_frame frame, bit second_drop = 1'b0);
    note($sformatf("%s: %s %s, output %s", round, frame.describe(),
                   frame.overflow ? "counted" : "not counted",
                   frame.port_quiet ? "idle" : (frame.port_held ? "held" : "not known to be idle")));
    if (frame.port_quiet && frame.overflow && (!second_drop || frame.overflow_cycle < frame.last_cycle))
      refuse_fail($sformatf(
          "%s: %s was counted as an overflow, although it opened its hole while nothing of the feed was buffered and the output was idle",
          round, frame.describe()));
    if (frame.port_held && !frame.overflow)
      refuse_fail($sformatf("%s: %s was not counted as an overflow, although the output held a beat back through its decision",
                            round, frame.describe()));
  endfunction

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
    bit second_waited;
    string name = $sformatf("%s, feed %0d", round, f);
    if (first_copy == null || second_copy == null) begin
      refuse_fail($sformatf("%s: a copy of [%0d, %0d) was not seen", name, x, y));
      refuse_count(name, errors_at_start);
      return;
    end
    second_refused = second_copy.overflow;
    // a second copy that its quota cannot hold and that was not counted waited for the GAP of
    // the hole it opened and was decided again as an in-order frame
    second_waited = !second_refused && mode != REFUSE_SHORT;
    if (!first_copy.overflow)
      refuse_fail($sformatf("%s: the first copy of [%0d, %0d) was not refused", name, x, y));
    refuse_expect_wait(name, second_copy);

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
    // one request for the head gap, and two for the next hole that the requests declare lost
    // unless the second copy waited and was delivered
    expected[3] = second_waited ? 1 : 3;
    expected[4] = (first_copy.line % 2 == 0) + (second_copy.line % 2 == 0 && second_refused);
    expected[5] = (first_copy.line % 2 == 1) + (second_copy.line % 2 == 1 && second_refused);
    expected[6] = (answer == ANSWER_LATE) ? 1 : 0;
    if (second_waited) begin
      note($sformatf("%s: the second copy waited for the GAP of its hole and was delivered", name));
      refuse_expect_at_once(name, f, b + 6, second_copy.last_cycle);
    end else if (!second_refused) begin
      // in the short shape the drain can give the quota back before the second copy is decided
      refuse_skipped++;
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
    bit delivered;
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
    // A refused frame of messages waits for its hole's GAP and is decided again. Decided before
    // the access phase it is delivered, and otherwise dropped and counted, before BUSY clears.
    delivered = decided && shape != 0 && !x_frame.overflow;
    stream = refuse_trim({refuse_range(b, b + 2), decided ? refuse_gap(b + 2, 2) : "",
                          delivered ? refuse_range(b + 4, b + 6) : ""});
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
    expected[4] = decided && !delivered;
    expected[5] = 0;
    expected[6] = 0;
    if (delivered) note($sformatf("%s: X waited for the GAP and was delivered", round));
    if (decided && shape != 0) refuse_expect_wait(round, x_frame, 1'b1);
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
    // the next frame open it as a hole. Under QUOTA_KIB 0 that frame is refused at an idle output
    // with nothing buffered, so it waits for the GAP of Z's range and is delivered.
    expected[3] = old_hole + ((quota_kib > 0 && count_z > 0) ? 2 : 0);
    expected[4] = 1;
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
    w_frame = fault_find(0, w_first);
    if (quota_kib == 0 && count_z > 0 && w_frame != null) refuse_expect_wait(round, w_frame);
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

  // hold the pair's output from cycle at of the round for cycles cycles
  task automatic refuse_stall_at(int p, longint at, longint cycles);
    fork
      begin
        until_cycle(line_base + at);
        env.outs[p].stall_left = cycles;
      end
    join_none
  endtask

  // feeds 0 and 1 on pair 0, feed 1 with a quota for its backlog
  task automatic refuse_two_feeds(int quota_kib, bit line_b);
    fault_setup(REFUSE_TIMEOUT_NS);
    refuse_feeds.delete();
    fault_feed(0, 0, quota_kib, REFUSE_HOLD_NS, 1);
    fault_feed(1, 0, 64, REFUSE_HOLD_NS, 1);
    refuse_feeds.push_back(0);
    refuse_feeds.push_back(1);
    env.commit_delay = REFUSE_DELAY;
    env.record_delay = REFUSE_DELAY;
    env.configure();
    if (!line_b) env.enable_line(1, 1'b0);
    start_traffic();
    refuse_poll();
  endtask

  // the records of feed f since the round began, checked against the stream expected
  function automatic void refuse_expect_stream(string round, int f, string stream);
    string observed = refuse_stream(f);
    stream = refuse_trim(stream);
    note($sformatf("%s: feed %0d stream %s", round, f, observed));
    if (observed != stream)
      refuse_fail($sformatf("%s: feed %0d stream is [%s], expected [%s]", round, f, observed, stream));
  endfunction

  // refuse_one_line: line B disabled. Line A carries [b, b+2), loses [b+2, b+4) and carries 20
  // frames of two messages from b+4 on, 60 idle cycles apart. The first of them is refused and
  // reveals [b+2, b+4) while nothing of the feed is buffered and the output is idle, so it is not
  // counted, waits for the hole's GAP and is decided again as an in-order frame, and every later
  // frame is in order. With a backlog, line B is enabled for feed 1 alone, whose frames hold the
  // output through the decision of that frame, which is dropped and counted, and the next frame,
  // 180 cycles later at an idle output, reveals its range and waits in its turn.
  task automatic refuse_one_line_round(int length, longint idle, bit backlog, ref u64_t b);
    localparam int FRAMES = 20;
    int f = 0;
    jfh_frame first_proto;
    jfh_frame proto;
    jfh_frame revealer;
    jfh_frame dropped;
    longint t = 0;
    longint expected[] = new[REFUSE_COUNTERS];
    string stream;
    u64_t c = b + 5000;
    int errors_at_start = errors;
    string round = $sformatf("refuse one line: QUOTA_KIB %0d, %0d-byte messages, %0d idle cycles%s",
                             env.model.feed_setup[f].quota_kib, length, idle,
                             backlog ? ", feed 1 holding the output" : "");

    fault_publish(f, b, 2 * (FRAMES + 2), length, 1'b0);
    first_proto = fault_frame(f, b, 2);
    refuse_round_begin();
    void'(fault_put(0, t, first_proto));
    t += 2 * (random_beats(first_proto) + idle);
    if (backlog) begin
      // Line B carries feed 1 alone. Its first frame takes the held output and the next two are
      // buffered behind it.
      fault_publish(1, c, 6, 20, 1'b0);
      refuse_stall_at(0, t - 100, 220);
      for (int k = 0; k < 3; k++) begin
        proto = fault_frame(1, c + u64_t'(2 * k), 2);
        void'(fault_put(1, t - 70 + 22 * k, proto));
      end
    end
    for (int k = 0; k < FRAMES; k++) begin
      proto = fault_frame(f, b + 4 + u64_t'(2 * k), 2);
      void'(fault_put(0, t, proto));
      t += random_beats(proto) + ((backlog && k == 0) ? 180 : idle);
    end
    env.drain(1200, 60000);

    revealer = fault_find(0, b + 4);
    stream = {refuse_range(b, b + 2), refuse_gap(b + 2, 2)};
    expected[0] = 1;
    expected[4] = 0;
    if (backlog) begin
      dropped = revealer;
      revealer = fault_find(0, b + 6);
      stream = {stream, refuse_gap(b + 4, 2), refuse_range(b + 6, b + 4 + 2 * FRAMES)};
      expected[0] = 2;
      expected[4] = 1;
      if (dropped != null && !dropped.port_held)
        refuse_fail($sformatf("%s: the output was not held through the decision of %s", round,
                              dropped.describe()));
      if (dropped != null) refuse_expect_wait(round, dropped);
      refuse_expect_stream(round, 1, refuse_range(c, c + 6));
    end else begin
      stream = {stream, refuse_range(b + 4, b + 4 + 2 * FRAMES)};
    end
    if (revealer == null) begin
      refuse_fail($sformatf("%s: the frame that reveals the hole was not seen", round));
    end else begin
      if (!revealer.port_quiet)
        refuse_fail($sformatf("%s: the output was not idle with the feed's records out at the decision of %s",
                              round, revealer.describe()));
      refuse_expect_wait(round, revealer);
      refuse_expect_at_once(round, f, revealer.seq - 2, revealer.last_cycle);
    end
    expected[1] = expected[0];
    expected[2] = 0;
    expected[3] = 0;
    expected[5] = 0;
    expected[6] = 0;
    refuse_round_end(round, f, stream, expected, b + 4 + 2 * FRAMES, errors_at_start, 0);
    b += 1000;
  endtask

  task automatic test_refuse_one_line();
    u64_t b = 1000;
    refuse_two_feeds(0, 1'b0);
    refuse_one_line_round(20, 60, 1'b0, b);
    // Two messages of 724 bytes make an IP total length of 1,500, six pages against four. The
    // waiting frame is cut through after its tlast and its GAP and holds the output for about
    // 185 cycles, so the next frame comes 240 idle cycles later to find the output idle.
    env.model.feed_setup[0].quota_kib = 1;
    refuse_one_line_round(724, 240, 1'b0, b);
    env.model.feed_setup[0].quota_kib = 0;
    refuse_hold();
    env.enable_line(1, 1'b1);
    refuse_poll_hold = 1'b0;
    refuse_one_line_round(20, 60, 1'b1, b);
    refuse_finish("refuse_one_line");
  endtask

  // refuse_gap_stall: feed 0 (QUOTA_KIB 0) and feed 1 (QUOTA_KIB 64) on pair 0, and both lines
  // carry feed 1's 96-byte frames every 60 cycles. Line A also carries feed 0's frames, 20 cycles
  // after feed 1's, with [b+2, b+4) lost. X = [b+4, b+6) is refused at an idle output, reveals
  // the hole and waits. The output is held for 2 us from X's tlast, so the hole's GAP is handed
  // to the output unit and stays there, and X, decided again at an output that is not idle, is
  // refused and counted. Every frame of feed 0 decided while the output is held is dropped and
  // counted, and the next frame reveals its range. Once the stall is over feed 1's backlog
  // drains, and feed 0's frames follow the rules at each decision. Feed 1 loses nothing.
  task automatic test_refuse_gap_stall();
    localparam int PERIODS = 30;
    localparam int TAIL = 5;
    localparam longint PERIOD = 60;
    localparam longint STALL = 782;
    int f = 0;
    u64_t b = 1000;
    u64_t c = 6000;
    longint t;
    longint x_end;
    jfh_frame proto;
    jfh_frame x_frame;
    longint expected[] = new[REFUSE_COUNTERS];
    string stream = "";
    int counted = 0;
    int held = 0;
    u64_t seq;
    int errors_at_start = errors;
    string round = "refuse gap stall";

    refuse_two_feeds(0, 1'b1);
    fault_publish(f, b, 2 * (PERIODS + TAIL), 15, 1'b0);
    fault_publish(1, c, 2 * PERIODS, 15, 1'b0);
    refuse_round_begin();
    for (int k = 0; k < PERIODS; k++) begin
      t = PERIOD * k;
      proto = fault_frame(1, c + u64_t'(2 * k), 2);
      void'(fault_put(0, t, proto));
      void'(fault_put(1, t + 4, proto));
      if (k == 1) continue;
      proto = fault_frame(f, b + u64_t'(2 * k), 2);
      if (k == 2) x_end = refuse_tlast(t + 20, proto);
      void'(fault_put(0, t + 20, proto));
    end
    // feed 0 alone at the end, at an idle output
    for (int k = PERIODS; k < PERIODS + TAIL; k++) begin
      t = PERIOD * k;
      void'(fault_put(0, t + 20, fault_frame(f, b + u64_t'(2 * k), 2)));
    end
    refuse_stall_at(0, x_end, STALL);
    env.drain(1200, 60000);

    // feed 1 loses nothing
    refuse_expect_stream(round, 1, refuse_range(c, c + u64_t'(2 * PERIODS)));
    x_frame = fault_find(0, b + 4);
    if (x_frame == null) begin
      refuse_fail($sformatf("%s: X was not seen", round));
    end else begin
      if (!x_frame.overflow)
        refuse_fail($sformatf("%s: X was not counted, although the output held its hole's GAP at its second decision",
                              round));
      else if (x_frame.overflow_cycle < x_frame.last_cycle)
        refuse_fail($sformatf("%s: X was counted at cycle %0d, before its tlast at %0d, so it did not wait for the GAP",
                              round, x_frame.overflow_cycle, x_frame.last_cycle));
    end

    // feed 0's stream as the rules give it for the outcome of each frame
    stream = {refuse_range(b, b + 2), refuse_gap(b + 2, 2)};
    seq = b + 4;
    for (int k = 2; k < PERIODS + TAIL; k++) begin
      jfh_frame frame = fault_find(0, seq);
      if (frame == null) begin
        refuse_fail($sformatf("%s: the frame at %0d was not seen", round, seq));
        break;
      end
      if (frame != x_frame) refuse_expect_wait(round, frame);
      held += frame.port_held;
      if (frame.overflow) begin
        counted++;
        stream = {stream, refuse_gap(seq, 2)};
      end else begin
        stream = {stream, refuse_range(seq, seq + 2)};
      end
      if (k >= PERIODS && frame.overflow)
        refuse_fail($sformatf("%s: %s, alone at an idle output, was counted", round,
                              frame.describe()));
      seq += 2;
    end
    note($sformatf("%s: %0d frames of feed 0 decided at a held output, %0d counted", round, held,
                   counted));
    if (held < 10)
      refuse_fail($sformatf("%s: only %0d frames of feed 0 were decided at a held output", round, held));
    expected[0] = 1 + counted;
    expected[1] = expected[0];
    expected[2] = 0;
    expected[3] = 0;
    expected[4] = counted;
    expected[5] = 0;
    expected[6] = 0;
    refuse_round_end(round, f, stream, expected, b + u64_t'(2 * (PERIODS + TAIL)), errors_at_start, 0);
    refuse_finish("refuse_gap_stall");
  endtask

  // refuse_session_copy: QUOTA_KIB 0, session S1 with [b, b+2) on both lines and nothing
  // buffered. Line A's frame Z = [s, s+4) of session S2 is refused and changes the session, and
  // line B's copy starts 3 cycles later. B's copy waits for Z's end and then, in order, for the
  // SES record (and with s = 5 the GAP of [1, 5)), and is delivered after it. In-order frames of
  // S2 on both lines follow.
  task automatic refuse_session_copy_round(u64_t s, ref u64_t b);
    int f = 0;
    u64_t old_session = FAULT_SESSION + u64_t'(f);
    u64_t new_session = old_session + 1 + b;
    jfh_frame p0;
    jfh_frame z_proto;
    jfh_frame z_frame;
    jfh_frame copy;
    jfh_frame end_source;
    longint t;
    u64_t next;
    longint expected[] = new[REFUSE_COUNTERS];
    string stream;
    int p = env.model.feed_setup[f].pair;
    int errors_at_start = errors;
    string round = $sformatf("refuse session copy: Z at %0d", s);

    random_session[f] = old_session;
    fault_publish(f, b, 2, 20, 1'b0);
    p0 = fault_frame(f, b, 2);
    random_session[f] = new_session;
    fault_publish(f, s, 24, 20, 1'b0);
    z_proto = fault_frame(f, s, 4);
    refuse_round_begin();
    void'(fault_put(0, 0, p0));
    void'(fault_put(1, 4, p0));
    void'(fault_put(0, 150, z_proto));
    void'(fault_put(1, 153, z_proto));
    next = s + 4;
    t = refuse_tlast(153, z_proto) + 300;
    for (int k = 0; k < 10; k++) begin
      proto_put_pair(f, next, t);
      next += 2;
      t += 70;
    end
    random_session[f] = old_session;
    env.drain(1200, 40000);

    z_frame = fault_find(0, s);
    copy = fault_find(1, s);
    if (z_frame == null || copy == null) begin
      refuse_fail($sformatf("%s: a copy of Z was not seen", round));
    end else begin
      if (!z_frame.overflow) refuse_fail($sformatf("%s: Z was not refused", round));
      // the END of [s, s+4) must come from B's copy, which started 3 cycles after Z
      for (int i = refuse_first_record[p]; i < env.outs[p].records.size(); i++) begin
        jfh_record record = env.outs[p].records[i];
        if (int'(record.user.feed) == f && record.user.kind == REC_END && record.user.good &&
            record.user.seq == env.model.wrap(s))
          end_source = (record.user.timestamp == copy.timestamp) ? copy :
              ((record.user.timestamp == z_frame.timestamp) ? z_frame : null);
      end
      if (end_source != copy)
        refuse_fail($sformatf("%s: [%0d, %0d) was not delivered from line B's copy", round, s,
                              s + 4));
    end
    stream = {refuse_range(b, b + 2), " S", (s != 1) ? refuse_gap(1, s - 1) : "",
              refuse_range(s, next)};
    expected[0] = (s != 1);
    expected[1] = (s != 1);
    expected[2] = 0;
    expected[3] = 0;
    expected[4] = 1;
    expected[5] = 0;
    expected[6] = 0;
    refuse_round_end(round, f, stream, expected, next, errors_at_start, 0);
    b += 100;
  endtask

  // a frame of feed f at seq on line A at t and on line B 4 cycles later
  function automatic void proto_put_pair(int f, u64_t seq, longint t);
    jfh_frame proto = fault_frame(f, seq, 2);
    void'(fault_put(0, t, proto));
    void'(fault_put(1, t + 4, proto));
  endfunction

  task automatic test_refuse_session_copy();
    u64_t b = 1000;
    refuse_setup(0);
    refuse_session_copy_round(1, b);
    refuse_session_copy_round(5, b);
    refuse_finish("refuse_session_copy");
  endtask

  task automatic run_refuse(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "refuse_twice": test_refuse_twice(1'b0);
      "proof_refuse_twice": test_refuse_twice(1'b1);
      "refuse_pairs": test_refuse_pairs();
      "refuse_disable": test_refuse_disable();
      "refuse_session": test_refuse_session();
      "refuse_one_line": test_refuse_one_line();
      "refuse_gap_stall": test_refuse_gap_stall();
      "refuse_session_copy": test_refuse_session_copy();
      default: handled = 1'b0;
    endcase
  endtask
