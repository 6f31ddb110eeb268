  // frames built here for feeds 0 and 1 of pair 0, each round placed from line_base on
  localparam u64_t REVIEW2_NEWER = 64'h100;
  localparam int REVIEW2_FEED_COUNTERS = 4;

  typedef longint review2_feed_counts_t[REVIEW2_FEED_COUNTERS];

  task automatic review2_setup(int hold_ns, int retries, int timeout_ns, bit second_feed);
    fault_setup(timeout_ns);
    fault_feed(0, 0, 64, hold_ns, retries);
    if (second_feed) fault_feed(1, 0, 64, hold_ns, retries);
    env.configure();
    start_traffic();
  endtask

  // messages [first, first + count) of feed f in session, each of length bytes
  function automatic void review2_publish(int f, u64_t session, u64_t first, int count,
                                          int length);
    u64_t saved = random_session[f];
    random_session[f] = session;
    fault_publish(f, first, count, length, 1'b0);
    random_session[f] = saved;
  endfunction

  function automatic jfh_frame review2_frame(int f, u64_t session, u64_t seq, int count);
    u64_t saved = random_session[f];
    jfh_frame frame;
    random_session[f] = session;
    frame = fault_frame(f, seq, count);
    random_session[f] = saved;
    return frame;
  endfunction

  // the copy that the line's MAC plays, which must start at exactly start
  function automatic jfh_frame review2_put(int line, longint start, jfh_frame proto,
                                           bit fcs = 1'b0);
    void'(fault_put(line, start, proto, fcs));
    return env.macs[line].queue[$];
  endfunction

  // the stream of feed f from record index from of its pair on, written as review_stream does
  function automatic string review2_stream(int f, int from);
    int p = env.model.feed_setup[f].pair;
    string text = "";
    jfh_record frame_records[$];
    for (int i = from; i < env.outs[p].records.size(); i++) begin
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
    return (text.len() > 0) ? text.substr(1, text.len() - 1) : "";
  endfunction

  function automatic void review2_expect_stream(string round, int f, int from, string expected);
    string observed = review2_stream(f, from);
    note($sformatf("%s: feed %0d stream: %s", round, f, observed));
    if (observed != expected)
      fail($sformatf("%s: feed %0d stream is [%s], expected [%s]", round, f, observed, expected));
  endfunction

  function automatic bit review2_same(bytes_t observed, bytes_t expected);
    if (observed.size() != expected.size()) return 1'b0;
    foreach (expected[i]) if (observed[i] != expected[i]) return 1'b0;
    return 1'b1;
  endfunction

  // records of any kind that carry the frame's timestamp
  function automatic int review2_frame_records(int p, jfh_frame frame, int from);
    int found = 0;
    for (int i = from; i < env.outs[p].records.size(); i++)
      if (env.outs[p].records[i].user.timestamp == frame.timestamp &&
          env.outs[p].records[i].user.kind inside {REC_MSG, REC_END})
        found++;
    return found;
  endfunction

  task automatic review2_feed_counts(int f, output review2_feed_counts_t values);
    env.read_counter(env.feed_reg(f, FEED_GAPS), values[0]);
    env.read_counter(env.feed_reg(f, FEED_REQUESTS), values[1]);
    env.read_counter(env.feed_reg(f, FEED_RECOVERED), values[2]);
    env.read_counter(env.feed_reg(f, FEED_LOST), values[3]);
  endtask

  // what a round added to the gaps, requests, recovered and lost counters of feed f
  function automatic void review2_feed_compare(string round, int f,
                                               review2_feed_counts_t counts_start,
                                               review2_feed_counts_t counts_end,
                                               review2_feed_counts_t expected);
    string names[REVIEW2_FEED_COUNTERS] = '{"gaps", "requests", "recovered", "lost"};
    for (int i = 0; i < REVIEW2_FEED_COUNTERS; i++)
      if (counts_end[i] - counts_start[i] != expected[i])
        fail($sformatf("%s: feed %0d %s +%0d, expected +%0d", round, f, names[i],
                       counts_end[i] - counts_start[i], expected[i]));
  endfunction

  // the feed disabled until idle and enabled again, so that a round starts from a clear feed
  task automatic review2_restart(int f);
    if (env.model.feed_setup[f].enable) env.enable_feed(f, 1'b0);
    env.wait_feed_idle(f, 20000);
    env.enable_feed(f, 1'b1);
  endtask

  // a register write whose access phase falls in cycle access
  task automatic review2_write_at(logic [ADDR_W-1:0] addr, logic [31:0] value, longint access,
                                  string round);
    if (cycle >= access - 2)
      fail($sformatf("%s: the access wanted at %0d can no longer be placed", round, access));
    until_cycle(access - 1);
    env.apb.write(addr, value);
    if (env.apb.done_cycle != access)
      fail($sformatf("%s: the access phase fell in cycle %0d, wanted %0d", round,
                     env.apb.done_cycle, access));
  endtask

  task automatic review2_feed_write_at(int f, bit enable, longint access, string round);
    review2_write_at(env.feed_reg(f, FEED_CTRL), env.feed_ctrl_value(env.model.feed_setup[f], enable
                     ), access, round);
    env.feed_written(f, enable);
  endtask

  task automatic review2_line_write_at(int line, bit enable, longint access, string round);
    review2_write_at(env.line_reg(line, LINE_CTRL), 32'(enable), access, round);
    env.model.line_enable[line] = enable;
  endtask

  // Session S1 of feed 0 keeps the holes [101,102) and [103,104), and [105,106) is past the hole
  // FIFO, with [102,103), [104,105) and [106,110) buffered. Line B's head fill [101,105) closes
  // both kept holes, and the drain then reaches 105 and reports [105,106). Line A's frame [1,5) of
  // the newer session S2 has its word 7 offset cycles after the fill's tlast, and the sweep of
  // offsets holds the cycle of the drain's report. The change declares every old hole lost, so
  // [105,106) leaves as a GAP before the SES record, and the new epoch opens no hole. S2's later
  // frames, the last one after a hold and a timeout, are all delivered and nothing is requested.
  task automatic review2_report_round(int offset, ref int failed);
    int f = 0;
    u64_t old_session = random_session[f];
    u64_t new_session = old_session + REVIEW2_NEWER;
    int from;
    longint requests;
    longint fill_end;
    longint last_start;
    jfh_frame fill;
    jfh_frame change;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_end;
    int errors_at_start = errors;
    string round = $sformatf(
        "report session: S2 [1,5) with word 7 %0d cycles after the tlast of B's fill", offset);

    review2_restart(f);
    fault_publish(f, 100, 10, 20, 1'b0);
    review2_publish(f, new_session, 1, 14, 20);
    review2_feed_counts(f, counts_start);
    requests = env.server.requests;
    from = env.outs[0].records.size();

    line_round();
    void'(review2_put(0, 0, fault_frame(f, 100, 1)));
    void'(review2_put(0, 20, fault_frame(f, 102, 1)));
    void'(review2_put(0, 40, fault_frame(f, 104, 1)));
    void'(review2_put(0, 60, fault_frame(f, 106, 4)));
    fill = review2_put(1, 100, fault_frame(f, 101, 4));
    fill_end = 100 + random_beats(fill) - 1;
    change = review2_put(0, fill_end + offset - 7, review2_frame(f, new_session, 1, 4));
    void'(review2_put(0, 600, review2_frame(f, new_session, 5, 3)));
    void'(review2_put(0, 700, review2_frame(f, new_session, 8, 4)));
    // a head gap wrongly opened in the new epoch would be requested and lost by now
    last_start = 800 + fault_loss_bound(f) + 400;
    void'(review2_put(0, last_start, review2_frame(f, new_session, 12, 3)));
    until_cycle(line_base + last_start + 200);
    env.drain(1000, 50000);

    if (change.word7_cycle - fill.last_cycle != offset)
      fail($sformatf("%s: S2's word 7 at %0d, B's tlast at %0d", round, change.word7_cycle,
                     fill.last_cycle));
    // where the fill's first record and the GAP left the port, against B's tlast
    for (int i = from; i < env.outs[0].records.size(); i++) begin
      jfh_record record = env.outs[0].records[i];
      if (record.user.kind == REC_MSG && record.user.seq == 101 ||
          record.user.kind == REC_GAP && record.user.seq == 105)
        note($sformatf("%s: %s at the port from cycle %0d, tlast+%0d", round, record.describe(),
                       record.first_cycle, record.first_cycle - fill.last_cycle));
    end
    review2_expect_stream(round, f, from, {
                          review_range(100, 105),
                          " G105+1 ",
                          review_range(106, 110),
                          " S ",
                          review_range(1, 15)
                          });
    if (env.server.requests != requests)
      fail($sformatf("%s: %0d requests, expected none", round, env.server.requests - requests));
    review2_feed_counts(f, counts_end);
    review2_feed_compare(round, f, counts_start, counts_end, review2_feed_counts_t'{3, 0, 2, 1});
    line_expected_register(round);
    if (env.model.state[f].session != new_session || env.model.state[f].expected != 15)
      fail($sformatf("%s: the model ends in session %h at N %0d", round,
                     env.model.state[f].session, env.model.state[f].expected));
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_report_session();
    int failed = 0;
    int rounds = 0;
    review2_setup(2000, 0, 4000, 1'b0);
    for (int offset = -4; offset <= 40; offset++) begin
      review2_report_round(offset, failed);
      rounds++;
    end
    env.drain(2000, 100000);
    finish_checks(1'b0);
    note($sformatf("report session: %0d of %0d rounds differ", failed, rounds));
  endtask

  // The output is held from the start of the round. Line A's one-message frames [94,95) to
  // [100,101) fill the output unit, so D stays below 101. Line A then keeps the holes [101,102)
  // and [103,104), and [105,106) is past the hole FIFO, with [102,103), [104,105) and [106,110)
  // buffered. Line B fills both kept holes. Line A appends [110,111), loses [111,112) and
  // reveals it with [112,113), which is not kept either, as [105,106) is still open. The output
  // is released release_at cycles into the round. With the server silent each hole past the FIFO is
  // reported in its turn, requested alone and declared lost, and the buffered [106,111) between
  // them is delivered.
  task automatic review2_keep_round(longint release_at, ref int failed);
    int f = 0;
    int from;
    int requests;
    longint wait_end;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_end;
    int errors_at_start = errors;
    string round = $sformatf("keep past fifo: output released %0d cycles into the round", release_at);

    review2_restart(f);
    fault_publish(f, 94, 20, 20, 1'b0);
    review2_feed_counts(f, counts_start);
    requests = env.server.request_firsts.size();
    from = env.outs[0].records.size();

    line_round();
    env.outs[0].stall_left = release_at;
    for (int k = 0; k < 6; k++) void'(review2_put(0, 15 * k, fault_frame(f, 94 + k, 1)));
    void'(review2_put(0, 90, fault_frame(f, 100, 1)));
    void'(review2_put(0, 105, fault_frame(f, 102, 1)));
    void'(review2_put(0, 120, fault_frame(f, 104, 1)));
    void'(review2_put(0, 135, fault_frame(f, 106, 4)));
    void'(review2_put(1, 170, fault_frame(f, 101, 1)));
    void'(review2_put(1, 190, fault_frame(f, 103, 1)));
    void'(review2_put(0, 230, fault_frame(f, 110, 1)));
    void'(review2_put(0, 260, fault_frame(f, 112, 1)));
    wait_end = line_base + release_at + 2 * fault_loss_bound(f) + 1000;
    until_cycle(wait_end);
    env.drain(1000, 50000);

    review2_expect_stream(round, f, from, {
                          review_range(94, 105),
                          " G105+1 ",
                          review_range(106, 111),
                          " G111+1 112"
                          });
    if (env.server.request_firsts.size() - requests != 2) begin
      fail($sformatf("%s: %0d requests, expected 2", round,
                     env.server.request_firsts.size() - requests));
    end else begin
      if (env.server.request_firsts[requests] != 105 || env.server.request_counts[requests] != 7)
        fail($sformatf("%s: first request first %0d count %0d, expected 105 and 7", round,
                       env.server.request_firsts[requests], env.server.request_counts[requests]));
      if (env.server.request_firsts[requests+1] != 111 ||
          env.server.request_counts[requests+1] != 1)
        fail($sformatf("%s: second request first %0d count %0d, expected 111 and 1", round,
                       env.server.request_firsts[requests+1],
                       env.server.request_counts[requests+1]));
    end
    review2_feed_counts(f, counts_end);
    review2_feed_compare(round, f, counts_start, counts_end, review2_feed_counts_t'{4, 2, 2, 2});
    line_expected_register(round);
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_keep_past_fifo();
    longint release_cycles[3] = '{300, 500, 1500};
    int failed = 0;
    review2_setup(2000, 0, 4000, 1'b0);
    foreach (release_cycles[r]) review2_keep_round(release_cycles[r], failed);
    env.drain(2000, 100000);
    finish_checks(1'b0);
    note($sformatf("keep past fifo: %0d of %0d rounds differ", failed, $size(release_cycles)));
  endtask

  // Both lines carry feed f's [b-2, b) from pre on, so F = N = b. Line B loses [b, b+10), and
  // its [b+10, b+20) of 1,402 bytes, which ends with an FCS error, has its word 7 in cycle t and
  // opens the hole [b, b+10). Line A's [b, b+10) of 102 bytes has its word 7 at t+20 and is
  // deferred behind B's frame until its tlast at t+168. Returns the start at which line A's next
  // frame has its word 7 at t+36.
  function automatic longint review2_deferred_shape(int f, u64_t b, longint pre,
                                                    ref jfh_frame b_frame, ref jfh_frame a_frame);
    longint b_start = 100;
    fault_publish(f, b - 2, 2, 20, 1'b0);
    fault_publish(f, b, 10, 2, 1'b0);
    fault_publish(f, b + 10, 10, 132, 1'b0);
    void'(review2_put(0, pre, fault_frame(f, b - 2, 2)));
    void'(review2_put(1, pre + 4, fault_frame(f, b - 2, 2)));
    b_frame = review2_put(1, b_start, fault_frame(f, b + 10, 10), 1'b1);
    a_frame = review2_put(0, b_start + 20, fault_frame(f, b, 10));
    return b_start + 36;
  endfunction

  // RR-8 on feed 0: A's [110,120) follows A's deferred [100,110) and has its word 7 at t+36.
  // FEED_CTRL clears ENABLE delay cycles after that word 7. By the events that meet a disable,
  // A's [100,110) is still deferred when the access phase ends and is dropped, while A's
  // [110,120) saw the old enable and is decided at B's END bad against N = 100: it opens
  // [100,110) and is buffered, and the disable's drain sends GAP first=100 count=10 and then
  // 110 to 119, before BUSY reads clear.
  task automatic review2_disable_round(int delay, ref int failed);
    int f = 0;
    u64_t b = 100;
    int from;
    longint next_start;
    longint t;
    longint idle_read;
    logic [31:0] status;
    jfh_frame b_frame;
    jfh_frame a_frame;
    jfh_frame next_frame;
    jfh_record found[$];
    line_counts_t start_counts[2];
    line_counts_t end_counts[2];
    line_counts_t model_start[2];
    line_counts_t model_end[2];
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_end;
    int errors_at_start = errors;
    string round = $sformatf("disable deferred: access %0d cycles after word 7 of A's [110,120)",
                             delay);

    review2_restart(f);
    review2_feed_counts(f, counts_start);
    line_read_counts(0, start_counts[0]);
    line_read_counts(1, start_counts[1]);
    line_model_counts(0, model_start[0]);
    line_model_counts(1, model_start[1]);
    from = env.outs[0].records.size();

    line_round();
    next_start = review2_deferred_shape(f, b, 0, b_frame, a_frame);
    next_frame = review2_put(0, next_start, fault_frame(f, b + 10, 10));
    t = line_word7(100);
    review2_feed_write_at(f, 1'b0, line_word7(next_start) + delay, round);
    do begin
      env.feed_status(f, status);
      idle_read = env.apb.setup_cycle;
    end while (status[STATUS_BUSY_BIT] && cycle < line_base + 5000);
    if (status[STATUS_BUSY_BIT]) fail($sformatf("%s: still busy", round));
    while (!env.ingress_idle()) until_cycle(cycle + 2);
    env.drain(500, 20000);

    if (b_frame.word7_cycle != t || a_frame.word7_cycle != t + 20 ||
        next_frame.word7_cycle != t + 36 || b_frame.last_cycle != t + 168)
      fail($sformatf("%s: B's word 7 at %0d and tlast at %0d, A's words 7 at %0d and %0d", round,
                     b_frame.word7_cycle, b_frame.last_cycle, a_frame.word7_cycle,
                     next_frame.word7_cycle));
    review2_expect_stream(round, f, from, {review_range(b - 2, b), " G100+10 ",
                                           review_range(b + 10, b + 20)});
    if (review2_frame_records(0, a_frame, from) != 0)
      fail($sformatf("%s: records of A's deferred [100,110)", round));
    line_records(0, next_frame, found);
    if (found.size() == 11 && found[10].last_cycle >= idle_read)
      fail($sformatf("%s: the END of A's [110,120) left in cycle %0d, and BUSY read clear from %0d",
                     round, found[10].last_cycle, idle_read));
    note($sformatf("%s: BUSY read clear from cycle %0d, t+%0d", round, idle_read, idle_read - t));
    line_read_counts(0, end_counts[0]);
    line_read_counts(1, end_counts[1]);
    line_model_counts(0, model_end[0]);
    line_model_counts(1, model_end[1]);
    void'(line_compare(round, 0, start_counts[0], end_counts[0], model_start[0], model_end[0]));
    void'(line_compare(round, 1, start_counts[1], end_counts[1], model_start[1], model_end[1]));
    if (a_frame.decision != DECIDE_DISABLED || next_frame.decision != DECIDE_NEW)
      fail($sformatf("%s: the model decides A's frames %s and %s", round, a_frame.decision.name(),
                     next_frame.decision.name()));
    review2_feed_counts(f, counts_end);
    review2_feed_compare(round, f, counts_start, counts_end, review2_feed_counts_t'{1, 0, 0, 1});
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_disable_deferred_top();
    int delays[4] = '{1, 2, 3, 20};
    int failed = 0;
    review2_setup(10000, 1, 1000000, 1'b0);
    foreach (delays[d]) review2_disable_round(delays[d], failed);
    env.drain(2000, 100000);
    finish_checks();
    note($sformatf("disable deferred: %0d of %0d rounds differ", failed, $size(delays)));
  endtask

  // A disabled feed with nothing to deliver reads idle from the later of 17 cycles after the
  // access phase of the write and REVIEW2_IDLE_AFTER_WAIT cycles after the tlast of the frame that
  // the last frame waiting for its decision waited behind.
  localparam longint REVIEW2_IDLE_AFTER_WRITE = 17;
  localparam longint REVIEW2_IDLE_AFTER_WAIT = 200;

  // what feed 0's frames on line A are in a round of disable_busy_wait
  localparam int REVIEW2_HEARTBEAT = 0;
  localparam int REVIEW2_COPY = 1;

  typedef struct {
    bit deferred;
    int pair;
    int b_length;
    longint a_start;
    int a_length;
    int kind;
    int frames;
    longint gap;
    int delay;
  } review2_busy_t;

  // first idle reads after the tlast that ends the wait, with at most one frame of feed 0 and with
  // more behind the deferred frame, and after the write when nothing waits
  longint review2_after_wait_low;
  longint review2_after_wait_high;
  longint review2_after_queue_high;
  longint review2_after_write_high;

  // RR-8 on feed g of pair p, with B's [b+10, b+20) of b_length-byte messages (a last message of
  // 145 bytes with 143, so that the frame has 1,514 bytes) and A's [b, b+10) of a_length-byte
  // messages from a_start on. Returns the cycle after A's last beat.
  function automatic longint review2_busy_shape(int g, int p, u64_t b, int b_length,
                                                longint a_start, int a_length,
                                                ref jfh_frame b_frame, ref jfh_frame a_frame);
    fault_publish(g, b - 2, 2, 20, 1'b0);
    fault_publish(g, b, 10, a_length, 1'b0);
    fault_publish(g, b + 10, 10, b_length, 1'b0);
    if (b_length == 143) fault_publish(g, b + 19, 1, 145, 1'b0);
    void'(review2_put(2 * p, 30, fault_frame(g, b - 2, 2)));
    void'(review2_put(2 * p + 1, 34, fault_frame(g, b - 2, 2)));
    b_frame = review2_put(2 * p + 1, 100, fault_frame(g, b + 10, 10), 1'b1);
    a_frame = review2_put(2 * p, a_start, fault_frame(g, b, 10));
    return a_start + random_beats(a_frame);
  endfunction

  // RR-9: feed 1 takes the shape of RR-8 on pair 0 (or feed 2 on pair 1), so line A's [b, b+10)
  // is deferred from its word 7 to B's tlast. Feed 0 on pair 0, started and idle, has frames on
  // line A behind that deferred frame: heartbeats with s = N or copies of [s0, s0+2), the first of
  // them gap cycles after A's tlast and the others back to back. Without the deferral feed 0's
  // frames come alone. FEED_CTRL of feed 0 clears ENABLE delay cycles after the word 7 of its last
  // frame, or of a frame gap cycles after A's tlast when there is none. Feed 0 has nothing to
  // deliver, so FEED_STATUS read with its setup phase at the bound of the register reference must
  // show feed 0 idle, and every later read too. The drain of the deferred frame's pair has work
  // only after B's tlast, from the decision of A's [b, b+10) to the last beat of its END. Every
  // round writes no later than that tlast or after that END, and checks that the END leaves before
  // the bound.
  task automatic review2_busy_round(review2_busy_t shape, ref u64_t b[int], ref u64_t s0,
                                    ref int failed);
    int g = 1 + shape.pair;
    int from;
    int from_g;
    longint at = 100;
    longint access;
    longint t;
    longint wait_end = -1;
    longint bound;
    longint first_idle = -1;
    longint last_busy = -1;
    logic [31:0] status;
    jfh_frame b_frame;
    jfh_frame a_frame;
    jfh_frame behind[$];
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_end;
    int errors_at_start = errors;
    string round = $sformatf("busy wait: feed 0's %s x%0d%s, disable %0d cycles after",
                             (shape.kind == REVIEW2_HEARTBEAT) ? "heartbeat" : "copy",
                             shape.frames, shape.deferred ? $sformatf(
                             " behind feed %0d's deferred frame of %0d-byte messages, B's of %0d",
                             g, shape.a_length, shape.b_length) : "", shape.delay);

    review2_restart(0);
    review2_feed_counts(0, counts_start);
    fault_publish(0, s0, 2, 20, 1'b0);
    from = env.outs[0].records.size();
    from_g = env.outs[shape.pair].records.size();

    line_round();
    void'(review2_put(0, 0, fault_frame(0, s0, 2)));
    void'(review2_put(1, 4, fault_frame(0, s0, 2)));
    if (shape.deferred)
      at = review2_busy_shape(g, shape.pair, b[g], shape.b_length, shape.a_start, shape.a_length,
                              b_frame, a_frame) + shape.gap;
    access = line_word7(at) + shape.delay;
    for (int i = 0; i < shape.frames; i++) begin
      behind.push_back(review2_put(0, at, fault_frame(0, (shape.kind == REVIEW2_HEARTBEAT) ?
                                                      s0 + 2 : s0,
                                                      (shape.kind == REVIEW2_HEARTBEAT) ? 0 : 2)));
      access = line_word7(at) + shape.delay;
      at += random_beats(behind[i]);
    end
    t = line_word7(100);
    bound = access + REVIEW2_IDLE_AFTER_WRITE;
    if (shape.deferred) begin
      wait_end = line_base + 100 + random_beats(b_frame);
      if (wait_end + REVIEW2_IDLE_AFTER_WAIT > bound) bound = wait_end + REVIEW2_IDLE_AFTER_WAIT;
    end
    review2_feed_write_at(0, 1'b0, access, round);

    // the first idle read ahead of the bound, then the read at the bound
    while (first_idle < 0 && cycle + 5 < bound) begin
      env.feed_status(0, status);
      if (status[STATUS_BUSY_BIT]) last_busy = env.apb.setup_cycle;
      else first_idle = env.apb.setup_cycle;
    end
    until_cycle(bound);
    env.feed_status(0, status);
    if (env.apb.setup_cycle != bound)
      fail($sformatf("%s: the FEED_STATUS read started in cycle %0d, wanted %0d", round,
                     env.apb.setup_cycle, bound));
    if (status[STATUS_BUSY_BIT] || status[STATUS_ENABLED_BIT])
      fail($sformatf("%s: FEED_STATUS of feed 0 reads %h in cycle %0d, %0d cycles after the write's access phase%s",
                     round, status, bound, bound - access, shape.deferred ? $sformatf(
                     " and %0d after B's tlast", bound - wait_end) : ""));
    else if (first_idle < 0) first_idle = bound;
    for (int i = 0; i < 10; i++) begin
      env.feed_status(0, status);
      if (status[STATUS_BUSY_BIT])
        fail($sformatf("%s: FEED_STATUS of feed 0 reads %h again in cycle %0d", round, status,
                       env.apb.setup_cycle));
    end
    note($sformatf("%s: write at t+%0d, last busy read at t+%0d, first idle read at t+%0d (the write +%0d%s)",
                   round, access - t, last_busy - t, first_idle - t, first_idle - access,
                   shape.deferred ? $sformatf(", B's tlast at t+%0d +%0d", wait_end - t,
                                              first_idle - wait_end) : ""));
    if (shape.deferred && access <= wait_end && shape.frames > 1) begin
      if (first_idle - wait_end > review2_after_queue_high)
        review2_after_queue_high = first_idle - wait_end;
    end else if (shape.deferred && access <= wait_end) begin
      if (review2_after_wait_low < 0 || first_idle - wait_end < review2_after_wait_low)
        review2_after_wait_low = first_idle - wait_end;
      if (first_idle - wait_end > review2_after_wait_high)
        review2_after_wait_high = first_idle - wait_end;
    end else if (first_idle - access > review2_after_write_high) begin
      review2_after_write_high = first_idle - access;
    end
    while (!env.ingress_idle()) until_cycle(cycle + 2);
    env.drain(500, 20000);

    foreach (behind[i])
      if (behind[i].word7_cycle >= access || shape.deferred && behind[i].word7_cycle > wait_end)
        fail($sformatf("%s: feed 0's frame %0d has its word 7 in cycle %0d, not before the write at %0d%s",
                       round, i, behind[i].word7_cycle, access,
                       shape.deferred ? " and B's tlast" : ""));
    if (shape.deferred) begin
      int p = shape.pair;
      jfh_record a_end;
      if (b_frame.word7_cycle != t || a_frame.word7_cycle != line_word7(shape.a_start) ||
          b_frame.last_cycle != wait_end)
        fail($sformatf("%s: B's word 7 at %0d and tlast at %0d, A's word 7 at %0d", round,
                       b_frame.word7_cycle, b_frame.last_cycle, a_frame.word7_cycle));
      for (int i = from_g; i < env.outs[p].records.size(); i++)
        if (env.outs[p].records[i].user.timestamp == a_frame.timestamp &&
            env.outs[p].records[i].user.kind == REC_END)
          a_end = env.outs[p].records[i];
      if (a_end == null || a_end.last_cycle >= bound ||
          access > wait_end && access <= a_end.last_cycle)
        fail($sformatf("%s: the END of A's [%0d, %0d) leaves in cycle %0d, write at %0d, bound %0d",
                       round, b[g], b[g] + 10, a_end == null ? -1 : a_end.last_cycle, access,
                       bound));
      review2_expect_stream(round, g, from_g, review_range(b[g] - 2, b[g] + 10));
      b[g] += 12;
    end
    review2_expect_stream(round, 0, from, review_range(s0, s0 + 2));
    review2_feed_counts(0, counts_end);
    review2_feed_compare(round, 0, counts_start, counts_end, review2_feed_counts_t'{0, 0, 0, 0});
    s0 += 2;
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_disable_busy_wait();
    int b_lengths[3] = '{40, 80, 143};
    int queues[5] = '{2, 5, 10, 21, 22};
    int delays[4] = '{1, 2, 3, 20};
    u64_t b[int];
    u64_t s0 = 50;
    int failed = 0;
    int rounds = 0;
    review2_busy_t shape;
    b[1] = 100;
    b[2] = 100;
    review2_after_wait_low = -1;
    fault_setup(1000000);
    fault_feed(0, 0, 64, 10000, 1);
    fault_feed(1, 0, 64, 10000, 1);
    fault_feed(2, 1, 64, 10000, 1);
    env.configure();
    start_traffic();

    // RR-9
    shape = '{1'b1, 0, 132, 120, 2, REVIEW2_HEARTBEAT, 1, 3, 1};
    for (int delay = 1; delay <= 3; delay++) begin
      shape.delay = delay;
      review2_busy_round(shape, b, s0, failed);
      rounds++;
    end

    // B's tlast from 45 to 182 cycles after its word 7 and the write 1 or 10 cycles after the
    // slot of feed 0's heartbeat, with that heartbeat, a copy or nothing behind the deferred
    // frame, or feed 2's deferred frame on pair 1
    foreach (b_lengths[i]) begin
      for (int behind = 0; behind < 4; behind++) begin
        shape = '{1'b1, (behind == 3) ? 1 : 0, b_lengths[i], 120, 2,
                  (behind == 1) ? REVIEW2_COPY : REVIEW2_HEARTBEAT, (behind < 2) ? 1 : 0, 3, 1};
        review2_busy_round(shape, b, s0, failed);
        shape.delay = 10;
        review2_busy_round(shape, b, s0, failed);
        rounds += 2;
      end
    end

    // Heartbeats back to back behind a deferred frame that starts one cycle after a 1,514-byte B,
    // up to 22, the most whose word 7 comes before B's tlast. The write follows the last word 7 by
    // 1 cycle, and with 21 heartbeats also by 2 and 3.
    foreach (queues[i]) begin
      shape = '{1'b1, 0, 143, 101, 1, REVIEW2_HEARTBEAT, queues[i], 0, 1};
      review2_busy_round(shape, b, s0, failed);
      rounds++;
    end
    shape.frames = 21;
    for (int delay = 2; delay <= 3; delay++) begin
      shape.delay = delay;
      review2_busy_round(shape, b, s0, failed);
      rounds++;
    end

    // Nothing waits: feed 0's frames alone, or RR-9 with the write so long after B's tlast that
    // the 17 cycles decide. B's tlast comes 132 cycles after the heartbeat's word 7.
    foreach (delays[d]) begin
      shape = '{1'b0, 0, 0, 0, 0, REVIEW2_HEARTBEAT, 1, 0, delays[d]};
      review2_busy_round(shape, b, s0, failed);
      shape.kind = REVIEW2_COPY;
      review2_busy_round(shape, b, s0, failed);
      shape = '{1'b1, 0, 132, 120, 2, REVIEW2_HEARTBEAT, 1, 3,
                132 + int'(REVIEW2_IDLE_AFTER_WAIT - REVIEW2_IDLE_AFTER_WRITE) + delays[d]};
      review2_busy_round(shape, b, s0, failed);
      rounds += 3;
    end
    env.drain(2000, 100000);
    finish_checks();
    note($sformatf("busy wait: with the write no later than the tlast that ends the wait, first idle reads %0d to %0d cycles after that tlast, and up to %0d with more frames queued behind",
                   review2_after_wait_low, review2_after_wait_high, review2_after_queue_high));
    note($sformatf("busy wait: with nothing waiting, first idle reads at most %0d cycles after the write",
                   review2_after_write_high));
    note($sformatf("busy wait: %0d of %0d rounds differ", failed, rounds));
  endtask

  // kinds of write in the short-frame rounds
  localparam int REVIEW2_FEED_ON = 0;
  localparam int REVIEW2_FEED_OFF = 1;
  localparam int REVIEW2_LINE_ON = 2;
  localparam int REVIEW2_LINE_OFF = 3;

  function automatic string review2_write_name(int kind);
    case (kind)
      REVIEW2_FEED_ON: return "FEED_CTRL sets ENABLE";
      REVIEW2_FEED_OFF: return "FEED_CTRL clears ENABLE";
      REVIEW2_LINE_ON: return "LINE_CTRL sets ENABLE";
      default: return "LINE_CTRL clears ENABLE";
    endcase
  endfunction

  // feed 0 and line 0 brought to the enables given, the feed idle before it is enabled
  task automatic review2_enables(bit feed_on, bit line_on);
    if (env.model.line_enable[0] != line_on) env.enable_line(0, line_on);
    if (env.model.feed_setup[0].enable == feed_on) return;
    if (feed_on) begin
      env.wait_feed_idle(0, 20000);
      env.enable_feed(0, 1'b1);
    end else begin
      env.enable_feed(0, 1'b0);
      env.wait_feed_idle(0, 20000);
    end
  endtask

  // A frame of feed 0 on line 0 cut to 50 bytes ends in word 6, after its destination IP and
  // port, before its sequence. The write's access phase falls offset cycles after its first beat,
  // from word 1 to word 9. The frame takes the enables of its tlast cycle, so it is malformed
  // when both are set there and ignored otherwise. It reaches no other counter and leaves no
  // record.
  task automatic review2_short_round(int kind, int offset, u64_t s, ref string outcome);
    bit feed_on = kind != REVIEW2_FEED_ON;
    bit line_on = kind != REVIEW2_LINE_ON;
    int from;
    jfh_frame cut;
    line_counts_t start_counts;
    line_counts_t end_counts;
    line_counts_t model_start;
    line_counts_t model_end;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_end;
    longint overflows[2];
    longint access;
    bit expect_malformed;
    string round = $sformatf("short enable: %s, access at word %0d of a 50-byte frame",
                             review2_write_name(kind), offset);

    review2_enables(feed_on, line_on);
    fault_publish(0, s, 2, 20, 1'b0);
    line_read_counts(0, start_counts);
    line_model_counts(0, model_start);
    env.read_counter(env.line_reg(0, LINE_OVERFLOWS), overflows[0]);
    review2_feed_counts(0, counts_start);
    from = env.outs[0].records.size();

    line_round();
    cut = review2_put(0, 20, line_cut(fault_frame(0, s, 2), 50, 1'b1));
    access = line_base + 21 + offset;
    case (kind)
      REVIEW2_FEED_ON: review2_feed_write_at(0, 1'b1, access, round);
      REVIEW2_FEED_OFF: review2_feed_write_at(0, 1'b0, access, round);
      REVIEW2_LINE_ON: review2_line_write_at(0, 1'b1, access, round);
      default: review2_line_write_at(0, 1'b0, access, round);
    endcase
    until_cycle(line_base + 200);

    if (cut.first_cycle != line_base + 21 || cut.last_cycle != cut.first_cycle + 6)
      fail($sformatf("%s: the frame ran from cycle %0d to %0d, wanted %0d to %0d", round,
                     cut.first_cycle, cut.last_cycle, line_base + 21, line_base + 27));
    line_read_counts(0, end_counts);
    line_model_counts(0, model_end);
    env.read_counter(env.line_reg(0, LINE_OVERFLOWS), overflows[1]);
    review2_feed_counts(0, counts_end);
    for (int i = 0; i < LINE_COUNTERS - 1; i++)
      if (end_counts[i] != start_counts[i])
        fail($sformatf("%s: line 0 %s +%0d", round, line_counter_name(i),
                       end_counts[i] - start_counts[i]));
    if (overflows[1] != overflows[0])
      fail($sformatf("%s: line 0 overflows +%0d", round, overflows[1] - overflows[0]));
    review2_feed_compare(round, 0, counts_start, counts_end, review2_feed_counts_t'{0, 0, 0, 0});
    if (review2_frame_records(0, cut, from) != 0) fail($sformatf("%s: records of the frame", round));
    // the frame ends in word 6, so a write whose access comes before that cycle is seen
    expect_malformed = (offset < 6) ? !(kind == REVIEW2_FEED_OFF || kind == REVIEW2_LINE_OFF) :
                                      !(kind == REVIEW2_FEED_ON || kind == REVIEW2_LINE_ON);
    case (end_counts[4] - start_counts[4])
      0: outcome = "ignored";
      1: outcome = "malformed";
      default: outcome = "counted twice";
    endcase
    if (end_counts[4] - start_counts[4] != longint'(expect_malformed))
      fail($sformatf("%s: line 0 malformed +%0d, expected +%0d", round,
                     end_counts[4] - start_counts[4], expect_malformed));
    note($sformatf("%s: %s", round, outcome));
    env.model.line_malformed[0] += longint'(expect_malformed) - (model_end[4] - model_start[4]);
  endtask

  task automatic test_short_enable();
    u64_t s = 1000;
    string outcomes = "";
    review2_setup(10000, 1, 1000000, 1'b0);
    for (int kind = REVIEW2_FEED_ON; kind <= REVIEW2_LINE_OFF; kind++) begin
      string row = "";
      for (int offset = 1; offset <= 9; offset++) begin
        string outcome;
        review2_short_round(kind, offset, s, outcome);
        row = {row, $sformatf(" w%0d:%s", offset, outcome)};
        s += 2;
      end
      outcomes = {outcomes, $sformatf("\n    %s:%s", review2_write_name(kind), row)};
    end
    review2_enables(1'b1, 1'b1);
    env.drain(2000, 100000);
    finish_checks();
    note($sformatf("short enable, outcome per access word:%s", outcomes));
  endtask

  // F = N = n. Line A's [n-5, n+5) of ten 4-byte messages straddles F, so its first five
  // messages are trimmed, and is cut through. It is cut after size bytes: inside message n-2
  // (bytes 80 to 85, after word 8), inside message n (bytes 92 to 97) or inside message n+1
  // (bytes 98 to 103). Its END is bad with seq n, whether or not a MSG record went out, and
  // carries the MSG records of the messages whose length is whole. Its good copy [n, n+5) follows.
  task automatic test_cut_trimmed();
    int sizes[15] = '{81, 82, 83, 84, 85, 93, 94, 95, 96, 97, 99, 100, 101, 102, 103};
    u64_t n = 105;
    int failed = 0;
    review2_setup(10000, 1, 1000000, 1'b0);
    fault_publish(0, 100, 5, 4, 1'b0);
    line_round();
    void'(review2_put(0, 0, fault_frame(0, 100, 5)));
    foreach (sizes[i]) begin
      int size = sizes[i];
      int messages = (size >= 100) ? 2 : (size >= 94) ? 1 : 0;
      int errors_at_start = errors;
      jfh_frame cut;
      jfh_record found[$];
      line_counts_t start_counts;
      line_counts_t end_counts;
      line_counts_t model_start;
      line_counts_t model_end;
      string round = $sformatf("cut trimmed: [%0d, %0d) cut after %0d bytes", n - 5, n + 5, size);

      fault_publish(0, n, 5, 4, 1'b0);
      line_round();
      line_read_counts(0, start_counts);
      line_model_counts(0, model_start);
      line_round();
      cut = review2_put(0, 0, line_cut(fault_frame(0, n - 5, 10), size, 1'b1));
      void'(review2_put(0, 40, fault_frame(0, n, 5)));
      until_cycle(line_base + 200);
      line_read_counts(0, end_counts);
      line_model_counts(0, model_end);
      void'(line_compare(round, 0, start_counts, end_counts, model_start, model_end));
      if (end_counts[2] - start_counts[2] != 5 || end_counts[4] - start_counts[4] != 1)
        fail($sformatf("%s: line 0 trimmed +%0d and malformed +%0d, expected 5 and 1", round,
                       end_counts[2] - start_counts[2], end_counts[4] - start_counts[4]));

      line_records(0, cut, found);
      if (found.size() != messages + 1) begin
        fail($sformatf("%s: %0d records of the cut frame, expected %0d MSG and END", round,
                       found.size(), messages));
      end else begin
        jfh_record end_record = found[messages];
        for (int m = 0; m < messages; m++) begin
          bytes_t expected = env.model.message_bytes(cut, 5 + m);
          if (found[m].user.kind != REC_MSG || found[m].user.seq != n + u64_t'(m) ||
              !review2_same(found[m].data, expected))
            fail($sformatf("%s: %s, expected MSG %0d with the wire bytes and zeros", round,
                           found[m].describe(), n + u64_t'(m)));
        end
        if (end_record.user.kind != REC_END || end_record.user.seq != n ||
            int'(end_record.user.length) != messages || end_record.user.good ||
            !end_record.user.framing_error || end_record.user.buffered)
          fail($sformatf("%s: %s, expected END bad with framing error, seq %0d, length %0d",
                         round, end_record.describe(), n, messages));
        else
          note($sformatf("%s: %s", round, end_record.describe()));
      end
      if (cut.last_cycle - cut.first_cycle < 9)
        fail($sformatf("%s: tlast %0d beats after the first, not after word 8", round,
                       cut.last_cycle - cut.first_cycle));
      if (errors != errors_at_start) failed++;
      n += 5;
    end
    env.drain(2000, 100000);
    finish_checks();
    review_expect_stream(0, review_range(100, n));
    note($sformatf("cut trimmed: %0d of %0d rounds differ", failed, $size(sizes)));
  endtask

  task automatic run_review2(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "report_session": test_report_session();
      "keep_past_fifo": test_keep_past_fifo();
      "disable_deferred_top": test_disable_deferred_top();
      "disable_busy_wait": test_disable_busy_wait();
      "short_enable": test_short_enable();
      "cut_trimmed": test_cut_trimmed();
      default: handled = 1'b0;
    endcase
  endtask
