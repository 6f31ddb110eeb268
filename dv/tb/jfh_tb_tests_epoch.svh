  // Feed 0 on pair 0 in session 0x20 with 20-byte messages, line B enabled and silent, the
  // server silent. Line A sends [1,3), which is cut through, and then [5,9), [9,13) and [13,17),
  // each 2 cycles after the previous tlast, so the kept hole [3,5) holds the three frames in the
  // buffer. The output is held from 20 cycles after the last tlast, and line A's frame [n,n+2) of
  // session 0x21 starts in the same cycle. Its END good changes the session, declares [3,5) lost
  // and keeps the new epoch's hole [1,n), while the old epoch's drain waits at the held output.
  // The round then ends with a disable or with the declared loss of [1,n).
  localparam int EPOCH_FEED = 0;
  localparam int EPOCH_PAIR = 0;
  localparam u64_t EPOCH_OLD_SESSION = 64'h20;
  localparam u64_t EPOCH_NEW_SESSION = 64'h21;
  localparam int EPOCH_HOLD_NS = 16000;
  localparam int EPOCH_RETRIES = 3;
  localparam int EPOCH_TIMEOUT_NS = 2000;
  localparam longint EPOCH_SPACING = 2;
  localparam longint EPOCH_HELD_AFTER_TLAST = 20;
  localparam longint EPOCH_DISABLE_AFTER = 42;
  localparam longint EPOCH_RELEASE_AFTER = 30;
  // the declared loss of the new hole: a hold that outlasts the old hole until the change, and
  // an output held long enough for the request, its timeout and the loss
  localparam int EPOCH_LOSS_HOLD_NS = 400;
  localparam int EPOCH_LOSS_TIMEOUT_NS = 400;
  localparam longint EPOCH_LOSS_RELEASE = 800;
  localparam int EPOCH_COUNTERS = 4;

  typedef longint epoch_counts_t[EPOCH_COUNTERS];

  task automatic epoch_setup(int hold_ns, int retries, int timeout_ns);
    fault_setup(timeout_ns);
    fault_feed(EPOCH_FEED, EPOCH_PAIR, 64, hold_ns, retries);
    random_session[EPOCH_FEED] = EPOCH_OLD_SESSION;
    env.configure();
    start_traffic();
  endtask

  task automatic epoch_counts(int f, output epoch_counts_t values);
    env.read_counter(env.feed_reg(f, FEED_GAPS), values[0]);
    env.read_counter(env.feed_reg(f, FEED_LOST), values[1]);
    env.read_counter(env.feed_reg(f, FEED_RECOVERED), values[2]);
    env.read_counter(env.feed_reg(f, FEED_REQUESTS), values[3]);
  endtask

  // every record of feed f from record index from on: M<seq>, E<seq> for END good and X<seq>
  // for END bad, G<first>+<count> and S<session>
  function automatic string epoch_records(int f, int from);
    string text = "";
    for (int i = from; i < env.outs[EPOCH_PAIR].records.size(); i++) begin
      jfh_record record = env.outs[EPOCH_PAIR].records[i];
      if (int'(record.user.feed) != f) continue;
      case (record.user.kind)
        REC_MSG: text = {text, $sformatf(" M%0d", record.user.seq)};
        REC_END: text = {text, $sformatf(" %s%0d", record.user.good ? "E" : "X", record.user.seq)};
        REC_GAP: text = {text, $sformatf(" G%0d+%0d", record.user.seq, record.word)};
        default: text = {text, $sformatf(" S%0h", record.word)};
      endcase
    end
    return text;
  endfunction

  function automatic string epoch_frame_records(u64_t first, u64_t last_end);
    string text = "";
    for (u64_t seq = first; seq != last_end; seq++) text = {text, $sformatf(" M%0d", seq)};
    return {text, $sformatf(" E%0d", first)};
  endfunction

  // the old epoch drains whole behind the GAP of [3,5), and the new hole [1,n) leaves after SES
  function automatic string epoch_expected(u64_t first_new);
    return {epoch_frame_records(1, 3), " G3+2", epoch_frame_records(5, 9),
            epoch_frame_records(9, 13), epoch_frame_records(13, 17),
            $sformatf(" S%0h", EPOCH_NEW_SESSION),
            $sformatf(" G1+%0d", first_new - 1), epoch_frame_records(first_new, first_new + 2)};
  endfunction

  function automatic int epoch_gap_records(int f, int from, output int zero_counts);
    int found = 0;
    zero_counts = 0;
    for (int i = from; i < env.outs[EPOCH_PAIR].records.size(); i++) begin
      jfh_record record = env.outs[EPOCH_PAIR].records[i];
      if (int'(record.user.feed) != f || record.user.kind != REC_GAP) continue;
      found++;
      if (record.word == 0) zero_counts++;
    end
    return found;
  endfunction

  // One round with the new session's first frame at first_new. With by_disable, FEED_CTRL clears
  // ENABLE 42 cycles after that frame's tlast and the output is released 30 cycles after the
  // access. Otherwise the output stays held while [1,first_new) is requested once and declared
  // lost, and is released EPOCH_LOSS_RELEASE cycles after that tlast.
  task automatic epoch_round(u64_t first_new, bit by_disable, ref int failed);
    int f = EPOCH_FEED;
    int p = EPOCH_PAIR;
    int length = 20;
    u64_t firsts[4] = '{1, 5, 9, 13};
    int counts[4] = '{2, 4, 4, 4};
    jfh_frame frames[4];
    jfh_frame change;
    longint start = 0;
    longint last_old;
    longint change_end;
    longint held_from;
    longint release_cycle;
    longint access;
    int from;
    int requests_from;
    int gap_records;
    int zero_counts;
    longint model_gaps;
    longint model_lost;
    epoch_counts_t counts_start;
    epoch_counts_t counts_end;
    epoch_counts_t expected;
    string names[EPOCH_COUNTERS] = '{"gaps", "lost", "recovered", "requests"};
    string observed;
    string wanted;
    int errors_at_start = errors;
    string round = $sformatf("%s in the old epoch's drain, new session from %0d",
                             by_disable ? "disable" : "declared loss", first_new);

    if (!env.model.feed_setup[f].enable) begin
      env.wait_feed_idle(f, 20000);
      env.drain(300, 20000);
      env.enable_feed(f, 1'b1);
    end
    epoch_counts(f, counts_start);
    model_gaps = env.model.feed_gaps[f];
    model_lost = env.model.feed_lost[f];
    from = env.outs[p].records.size();
    requests_from = env.server.request_feeds.size();
    fault_publish(f, 1, 16, length, 1'b0);
    review2_publish(f, EPOCH_NEW_SESSION, first_new, 2, length);

    line_round();
    foreach (frames[i]) begin
      last_old = fault_put(2 * p, start, fault_frame(f, firsts[i], counts[i]));
      frames[i] = env.macs[2 * p].queue[$];
      start = last_old + EPOCH_SPACING;
    end
    held_from = line_base + last_old + 1 + EPOCH_HELD_AFTER_TLAST;
    change = review2_put(2 * p, last_old + EPOCH_HELD_AFTER_TLAST,
                         review2_frame(f, EPOCH_NEW_SESSION, first_new, 2));
    change_end = last_old + EPOCH_HELD_AFTER_TLAST + random_beats(change) - 1;
    if (by_disable) begin
      access = line_base + change_end + 1 + EPOCH_DISABLE_AFTER;
      release_cycle = access + EPOCH_RELEASE_AFTER;
    end else begin
      release_cycle = line_base + change_end + 1 + EPOCH_LOSS_RELEASE;
    end
    refuse_stall_at(p, held_from - line_base, release_cycle - held_from);
    if (by_disable) begin
      review2_feed_write_at(f, 1'b0, access, round);
      env.wait_feed_idle(f, 20000);
    end else begin
      until_cycle(release_cycle + 100);
    end
    while (!env.ingress_idle()) until_cycle(cycle + 2);
    env.drain(500, 40000);

    // the shape of the round
    for (int i = 1; i < 4; i++)
      if (frames[i].first_cycle - frames[i - 1].last_cycle != EPOCH_SPACING)
        fail($sformatf("%s: [%0d,%0d) starts %0d cycles after the previous tlast", round,
                       firsts[i], firsts[i] + counts[i],
                       frames[i].first_cycle - frames[i - 1].last_cycle));
    if (change.first_cycle != held_from)
      fail($sformatf("%s: the new session's frame starts in cycle %0d, the output is held from %0d",
                     round, change.first_cycle, held_from));
    if (by_disable && access - change.last_cycle != EPOCH_DISABLE_AFTER)
      fail($sformatf("%s: the access phase falls %0d cycles after the new session's tlast", round,
                     access - change.last_cycle));

    // the record stream, through the model and as a list
    observed = epoch_records(f, from);
    wanted = epoch_expected(first_new);
    note($sformatf("%s: records%s", round, observed));
    if (observed != wanted)
      fail($sformatf("%s: records [%s], expected [%s]", round, observed, wanted));
    gap_records = epoch_gap_records(f, from, zero_counts);
    if (zero_counts != 0)
      fail($sformatf("%s: %0d GAP records with count 0", round, zero_counts));

    // requests: none while the hold runs, or one for the new hole
    if (by_disable) begin
      if (env.server.request_feeds.size() != requests_from)
        fail($sformatf("%s: %0d requests, expected none", round,
                       env.server.request_feeds.size() - requests_from));
    end else begin
      if (env.server.request_feeds.size() != requests_from + 1 ||
          env.server.request_firsts[requests_from] != 1 ||
          env.server.request_counts[requests_from] != int'(first_new - 1))
        fail($sformatf("%s: %0d requests, expected one for first=1 count=%0d", round,
                       env.server.request_feeds.size() - requests_from, first_new - 1));
      else if (env.req.frame_cycles[$] + ns_cycles(EPOCH_LOSS_TIMEOUT_NS) >= release_cycle)
        fail($sformatf("%s: the request left in cycle %0d, too late to be lost before cycle %0d",
                       round, env.req.frame_cycles[$], release_cycle));
    end

    // two holes, both lost, one GAP record each
    epoch_counts(f, counts_end);
    expected = '{2, 2, 0, by_disable ? 0 : 1};
    for (int i = 0; i < EPOCH_COUNTERS; i++)
      if (counts_end[i] - counts_start[i] != expected[i])
        fail($sformatf("%s: FEED_%s +%0d, expected +%0d", round, names[i].toupper(),
                       counts_end[i] - counts_start[i], expected[i]));
    if (counts_end[1] - counts_start[1] != gap_records)
      fail($sformatf("%s: FEED_LOST +%0d against %0d GAP records", round,
                     counts_end[1] - counts_start[1], gap_records));
    if (env.model.feed_gaps[f] - model_gaps != 2 || env.model.feed_lost[f] - model_lost != 2)
      fail($sformatf("%s: the model counts %0d gaps and %0d lost, expected 2 and 2", round,
                     env.model.feed_gaps[f] - model_gaps, env.model.feed_lost[f] - model_lost));
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_disable_old_epoch(u64_t first_low, u64_t first_high);
    int failed = 0;
    int rounds = 0;
    epoch_setup(EPOCH_HOLD_NS, EPOCH_RETRIES, EPOCH_TIMEOUT_NS);
    for (u64_t first_new = first_low; first_new <= first_high; first_new++) begin
      epoch_round(first_new, 1'b1, failed);
      rounds++;
    end
    env.wait_feed_idle(EPOCH_FEED, 20000);
    env.drain(500, 40000);
    finish_checks(1'b0);
    note($sformatf("%s: %0d of %0d rounds differ", test_name, failed, rounds));
  endtask

  task automatic test_loss_old_epoch();
    int failed = 0;
    epoch_setup(EPOCH_LOSS_HOLD_NS, 0, EPOCH_LOSS_TIMEOUT_NS);
    epoch_round(14, 1'b0, failed);
    finish_checks(1'b0);
    note($sformatf("%s: %0d of 1 rounds differ", test_name, failed));
  endtask

  task automatic run_epoch(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "disable_old_epoch", "large_disable_old_epoch", "proof_disable_old_epoch":
      test_disable_old_epoch(14, 14);
      "disable_old_epoch_low": test_disable_old_epoch(6, 13);
      "loss_old_epoch": test_loss_old_epoch();
      default: handled = 1'b0;
    endcase
  endtask
