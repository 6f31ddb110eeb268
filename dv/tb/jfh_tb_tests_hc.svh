  // frames built here for feed 0 of pair 0, each round placed from line_base on
  localparam int HC_FEED = 0;
  // cycles from a frame's word 7 until its decision has taken effect
  localparam longint HC_DECIDE = 4;
  // The loss bound of Gaps and recovery leaves out the drain of the data before the gap. These
  // tests allow this many cycles for it and for the request's way out, with REQ_RATE 0 and
  // req_fh_tready high.
  localparam longint HC_DRAIN = 1000;

  bit hc_throttling;

  // messages [first, first + count) of feed f in session, known to the server when learn is set
  function automatic void hc_publish(int f, u64_t session, u64_t first, int count, int length,
                                     bit learn);
    u64_t saved = random_session[f];
    random_session[f] = session;
    fault_publish(f, first, count, length, learn);
    random_session[f] = saved;
  endfunction

  function automatic int hc_gap_records(int f, int from);
    int p = env.model.feed_setup[f].pair;
    int found = 0;
    for (int i = from; i < env.outs[p].records.size(); i++)
      if (int'(env.outs[p].records[i].user.feed) == f &&
          env.outs[p].records[i].user.kind == REC_GAP)
        found++;
    return found;
  endfunction

  // the END good of frame on pair p from record index from on, or null
  function automatic jfh_record hc_end_of(int p, int from, jfh_frame frame);
    for (int i = from; i < env.outs[p].records.size(); i++) begin
      jfh_record record = env.outs[p].records[i];
      if (record.user.kind == REC_END && record.user.good &&
          int'(record.user.feed) == frame.feed && record.user.timestamp == frame.timestamp)
        return record;
    end
    return null;
  endfunction

  // the first MSG or GAP record of feed f at seq from record index from on, or null
  function automatic jfh_record hc_first_at(int f, int from, u64_t seq);
    int p = env.model.feed_setup[f].pair;
    for (int i = from; i < env.outs[p].records.size(); i++) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) == f && record.user.seq == env.model.wrap(seq) &&
          record.user.kind inside {REC_MSG, REC_GAP})
        return record;
    end
    return null;
  endfunction

  // FEED_STATUS read just before cycle at, noted to show whether a head gap was open then. With
  // polling the overflow poll steps aside for the read only.
  task automatic hc_note_status(string round, int f, longint at, string when, bit polling = 1'b0);
    logic [31:0] status;
    if (cycle >= at - 12) return;
    until_cycle(at - 12);
    if (polling) refuse_hold();
    env.feed_status(f, status);
    if (polling) refuse_poll_hold = 1'b0;
    note($sformatf("%s: FEED_STATUS %h %s, head gap %0s", round, status, when,
                   status[STATUS_GAP_BIT] ? "open" : "not open"));
  endtask

  // The feed is at rest once its records reach last_end and it shows no head gap and no lock.
  task automatic hc_wait_rest(string round, int f, u64_t last_end, longint deadline);
    logic [31:0] status;
    u64_t target = env.model.wrap(last_end);
    bit delivered;
    forever begin
      delivered = env.board.started[f] && env.board.next[f] == target;
      if (delivered) begin
        env.feed_status(f, status);
        if (!status[STATUS_GAP_BIT] && !status[STATUS_HEAD_LOCK_BIT] &&
            !status[STATUS_TAIL_LOCK_BIT]) begin
          note($sformatf("%s: feed %0d at rest in cycle %0d, %0d cycles inside the bound", round,
                         f, cycle, deadline - cycle));
          return;
        end
      end
      if (cycle >= deadline) begin
        env.feed_status(f, status);
        fail($sformatf(
             "%s: feed %0d not at rest by cycle %0d: its records reach %0d, expected %0d, FEED_STATUS %h",
             round, f, deadline, env.board.started[f] ? env.board.next[f] : 0, target, status));
        return;
      end
      until_cycle(cycle + 8);
    end
  endtask

  // what a round added to the feed counters, and the balance of a feed at rest
  task automatic hc_check_counts(string round, int f, int from,
                                 review2_feed_counts_t counts_start,
                                 review2_feed_counts_t expected);
    review2_feed_counts_t counts_end;
    longint gaps;
    longint recovered;
    longint lost;
    int gap_records;
    review2_feed_counts(f, counts_end);
    review2_feed_compare(round, f, counts_start, counts_end, expected);
    gaps = counts_end[0] - counts_start[0];
    recovered = counts_end[2] - counts_start[2];
    lost = counts_end[3] - counts_start[3];
    gap_records = hc_gap_records(f, from);
    if (gaps != recovered + lost)
      fail($sformatf("%s: at rest FEED_GAPS +%0d, FEED_RECOVERED +%0d and FEED_LOST +%0d", round,
                     gaps, recovered, lost));
    if (lost != longint'(gap_records))
      fail($sformatf("%s: FEED_LOST +%0d against %0d GAP records", round, lost, gap_records));
  endtask

  // tready high in one cycle of every period on pair p, until hc_throttling is cleared
  task automatic hc_throttle(int p, int period);
    hc_throttling = 1'b1;
    fork
      begin
        int port = p;
        int length = period;
        while (hc_throttling) begin
          env.outs[port].stall_left = length - 1;
          repeat (length) @(negedge env.vif.clk);
        end
      end
    join_none
  endtask

  // HC-1. Line A carries [100,102), [103,104), [105,106), [107,110), [110,112), [112,115) and
  // [116,120), and line B, lagging, [102,112) as one frame from cycle 110, after A's [107,110). A's
  // last three frames start at a_start, 20 cycles apart. At 112 and 126 they wait for B's END, and
  // at 140 the first has its word 7 two cycles after B's tlast. [100,102) is cut through, and the
  // output is then held until release_at, or runs when release_at is 0. B's frame is a live head
  // fill past N that closes the kept holes [102,103) and [104,105) and [106,107) past the FIFO, and
  // A's [110,112) is a duplicate. A's [116,120) opens [115,116), which becomes the head gap when D
  // reaches it and is filled by the server or declared lost.
  task automatic hc1_round(longint a_start, longint release_at, bit answer, ref int failed);
    int f = HC_FEED;
    int from;
    int retries = env.model.feed_setup[f].retries;
    longint last_end;
    longint deadline;
    jfh_frame fill;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_expected;
    int errors_at_start = errors;
    string round = $sformatf("hc1: A's [110,112) at %0d, output %s, server %s", a_start,
                             release_at == 0 ? string'("running") :
                                               $sformatf("held until %0d", release_at),
                             answer ? string'("answers") : string'("silent"));

    review2_restart(f);
    env.server.answer = answer;
    fault_publish(f, 100, 20, 20);
    review2_feed_counts(f, counts_start);
    from = env.outs[0].records.size();

    line_round();
    void'(review2_put(0, 0, fault_frame(f, 100, 2)));
    void'(review2_put(0, 40, fault_frame(f, 103, 1)));
    void'(review2_put(0, 60, fault_frame(f, 105, 1)));
    void'(review2_put(0, 80, fault_frame(f, 107, 3)));
    fill = review2_put(1, 110, fault_frame(f, 102, 10));
    void'(review2_put(0, a_start, fault_frame(f, 110, 2)));
    void'(review2_put(0, a_start + 20, fault_frame(f, 112, 3)));
    last_end = fault_put(0, a_start + 40, fault_frame(f, 116, 4));
    if (release_at > 0) begin
      until_cycle(line_base + 40);
      env.outs[0].stall_left = release_at - 40;
      if (release_at > last_end + 20)
        hc_note_status(round, f, line_base + release_at, "before the release");
    end
    deadline = line_base + ((release_at > last_end) ? release_at : last_end) +
        fault_loss_bound(f) + HC_DRAIN;
    hc_wait_rest(round, f, 120, deadline);
    env.drain(500, 20000);

    if (fill.decision != DECIDE_FILL)
      fail($sformatf("%s: the model decides B's [102,112) %s, not a head fill", round,
                     fill.decision.name()));
    review2_expect_stream(round, f, from,
                          answer ? review_range(100, 120) :
                                   {review_range(100, 115), " G115+1 ", review_range(116, 120)});
    if (answer) counts_expected = '{4, 1, 4, 0};
    else counts_expected = '{4, retries + 1, 3, 1};
    hc_check_counts(round, f, from, counts_start, counts_expected);
    line_expected_register(round);
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_review_hc1();
    longint a_starts[4] = '{112, 126, 140, 160};
    longint releases[4] = '{300, 1500, 190, 0};
    int failed = 0;
    int rounds = 0;
    review2_setup(2000, 1, 4000, 1'b0);
    env.server.round_trip = 200;
    foreach (releases[r]) begin
      for (int answer = 1; answer >= 0; answer--) begin
        hc1_round(160, releases[r], answer[0], failed);
        rounds++;
      end
    end
    // the release swept across the drain's passes, with the server answering
    foreach (a_starts[a]) begin
      for (longint release_at = 150; release_at <= 450; release_at += 25) begin
        hc1_round(a_starts[a], release_at, 1'b1, failed);
        rounds++;
      end
    end
    env.drain(2000, 100000);
    finish_checks(1'b0);
    note($sformatf("hc1: %0d of %0d rounds differ", failed, rounds));
  endtask

  // HC-2. Session S1 with D = 1000 after [990,1000) is cut through, and the output held from
  // then until release_at. Line A loses 1000, 1002 and 1004, so its [1001,1002), [1003,1004)
  // and [1005,1010) keep [1000,1001) and [1002,1003) and leave [1004,1005) past the FIFO. A's
  // [50,60) of the newer S2 from change_start changes the session at its END good and opens
  // [1,50). The old holes leave as GAP records, then SES, then [1,50) filled by the server or
  // declared lost, and S2's data up to 64.
  task automatic hc2_round(longint change_start, longint release_at, bit answer, ref int failed);
    int f = HC_FEED;
    int from;
    int retries = env.model.feed_setup[f].retries;
    u64_t old_session = random_session[f];
    u64_t new_session = old_session + REVIEW2_NEWER;
    longint late_start = ((release_at > change_start) ? release_at : change_start) + 300;
    longint deadline;
    jfh_frame change;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_expected;
    int errors_at_start = errors;
    string round = $sformatf("hc2: S2 at %0d, output held until %0d, server %s", change_start,
                             release_at, answer ? string'("answers") : string'("silent"));

    review2_restart(f);
    env.server.answer = answer;
    fault_publish(f, 990, 20, 20);
    hc_publish(f, new_session, 1, 63, 20, 1'b1);
    review2_feed_counts(f, counts_start);
    from = env.outs[0].records.size();

    line_round();
    void'(review2_put(0, 0, fault_frame(f, 990, 10)));
    void'(review2_put(0, 60, fault_frame(f, 1001, 1)));
    void'(review2_put(0, 80, fault_frame(f, 1003, 1)));
    void'(review2_put(0, 100, fault_frame(f, 1005, 5)));
    change = review2_put(0, change_start, review2_frame(f, new_session, 50, 10));
    void'(review2_put(0, late_start, review2_frame(f, new_session, 60, 4)));
    until_cycle(line_base + 60);
    env.outs[0].stall_left = release_at - 60;
    deadline = line_base + late_start + fault_loss_bound(f) + HC_DRAIN;
    hc_wait_rest(round, f, 64, deadline);
    env.drain(500, 20000);

    if (change.decision != DECIDE_SESSION)
      fail($sformatf("%s: the model decides S2's [50,60) %s, not a session change", round,
                     change.decision.name()));
    review2_expect_stream(round, f, from, {
                          review_range(990, 1000),
                          " G1000+1 1001 G1002+1 1003 G1004+1 ",
                          review_range(1005, 1010),
                          answer ? " S " : " S G1+49 ",
                          review_range(answer ? 1 : 50, 64)
                          });
    if (answer) counts_expected = '{4, 1, 1, 3};
    else counts_expected = '{4, retries + 1, 0, 4};
    hc_check_counts(round, f, from, counts_start, counts_expected);
    line_expected_register(round);
    if (env.model.state[f].session != new_session)
      fail($sformatf("%s: the model ends in session %h", round, env.model.state[f].session));
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_review_hc2();
    longint change_starts[3] = '{124, 140, 300};
    longint releases[6] = '{200, 300, 400, 600, 1000, 1500};
    int failed = 0;
    int rounds = 0;
    review2_setup(2000, 1, 4000, 1'b0);
    env.server.round_trip = 200;
    foreach (change_starts[c]) begin
      foreach (releases[r]) begin
        for (int answer = 1; answer >= 0; answer--) begin
          hc2_round(change_starts[c], releases[r], answer[0], failed);
          rounds++;
        end
      end
    end
    env.drain(2000, 100000);
    finish_checks(1'b0);
    note($sformatf("hc2: %0d of %0d rounds differ", failed, rounds));
  endtask

  // The segments of the feed from index 4 on, up to the first whose word 7 comes at or after
  // limit, must each be decided while the END of the segment four before it has still to leave
  // the port. The output unit holds at most three segments, so the feed then has data in the
  // buffer throughout. At least four of them must be decided after cycle late, when one is given.
  function automatic void hc_backlog_check(string round, int p, int from, jfh_frame segments[$],
                                           longint limit, longint late);
    longint smallest = 0;
    int checked = 0;
    int checked_late = 0;
    jfh_record previous_end;
    longint margin;
    for (int i = 4; i < segments.size(); i++) begin
      if (segments[i].word7_cycle >= limit) break;
      previous_end = hc_end_of(p, from, segments[i-4]);
      if (previous_end == null) continue;
      margin = previous_end.last_cycle - segments[i].word7_cycle - HC_DECIDE;
      if (checked == 0 || margin < smallest) smallest = margin;
      checked++;
      if (late > 0 && segments[i].word7_cycle > late) checked_late++;
      if (margin < 0)
        fail($sformatf(
             "%s: stimulus: %s has its word 7 at %0d, after the END of %s left at %0d, so the feed's data may have drained",
             round, segments[i].describe(), segments[i].word7_cycle, segments[i-4].describe(),
             previous_end.last_cycle));
    end
    note($sformatf("%s: %0d frames decided with data buffered, %0d of them after cycle %0d, smallest margin %0d cycles",
                   round, checked, checked_late, late, smallest));
    if (checked < 8)
      fail($sformatf("%s: stimulus: only %0d frames met the backlog check", round, checked));
    if (late > 0 && checked_late < 4)
      fail($sformatf("%s: stimulus: only %0d frames met the backlog check after cycle %0d", round,
                     checked_late, late));
  endfunction

  // HC-3 and HC-4 on the proof build. Line A alone carries feed 0, line B is enabled and silent.
  // With F = N = 10, A loses 10, 20 and 30, so [10,11) and [20,21) are kept and [30,31) is past
  // the FIFO, and a response [10,40) fills all three. The output is held from the response for
  // 80 cycles and then gives one beat every 3 cycles, while A sends [40,50) onward every 32
  // cycles, so the feed's data never drains and D runs far from 40. With later_loss (HC-3)
  // both lines lose 160 and A's [161,170) opens [160,161) past the FIFO, which the server must
  // fill once D reaches it, and [170,200) follows. Without it (HC-4) A sends on across the
  // wrap up to [290,300), which is [34,44) on the wire, and every frame must be delivered.
  task automatic hc_proof(bit later_loss);
    int f = HC_FEED;
    int from;
    jfh_frame segments[$];
    jfh_frame frame;
    longint start;
    longint last_start;
    longint last_end;
    longint limit;
    longint late;
    jfh_record record;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_expected;
    string round = later_loss ? string'("proof hc3") : string'("proof hc4");
    u64_t stop = later_loss ? 160 : 300;

    fault_setup(3000);
    fault_feed(f, 0, 2, 2000, 1);
    env.server.round_trip = 100;
    env.configure();
    start_traffic();
    fault_publish(f, 5, int'(stop) + 40 - 5, 1);
    review2_feed_counts(f, counts_start);
    from = env.outs[0].records.size();

    line_round();
    void'(review2_put(0, 0, fault_frame(f, 5, 5)));
    void'(review2_put(0, 40, fault_frame(f, 11, 9)));
    void'(review2_put(0, 70, fault_frame(f, 21, 9)));
    void'(review2_put(0, 100, fault_frame(f, 31, 9)));
    segments.push_back(review2_put(REC_LINE, 150, fault_frame(f, 10, 30, 1'b1)));
    start = 180;
    for (u64_t s = 40; s < stop; s += 10) begin
      segments.push_back(review2_put(0, start, fault_frame(f, s, 10)));
      last_start = start;
      start += 32;
    end
    if (later_loss) begin
      segments.push_back(review2_put(0, start, fault_frame(f, 161, 9)));
      last_start = start;
    end
    last_end = last_start + random_beats(segments[$]) - 1;

    until_cycle(line_base + 150);
    env.outs[0].stall_left = 80;
    until_cycle(line_base + 230);
    hc_throttle(0, 3);
    // the server answers only the request of the later hole
    until_cycle(line_base + 300);
    env.server.answer = later_loss;
    until_cycle(line_base + last_end + 40);
    hc_throttling = 1'b0;
    if (later_loss) begin
      hc_wait_rest(round, f, 170, line_base + last_end + HC_DRAIN + fault_loss_bound(f));
      record = hc_first_at(f, from, 160);
      if (record != null)
        note($sformatf("%s: %s at the port in cycle %0d, %0d cycles after the tlast of [161,170)",
                       round, record.describe(), record.first_cycle,
                       record.first_cycle - segments[$].last_cycle));
      line_round();
      for (int k = 0; k < 3; k++) void'(review2_put(0, 40 * k, fault_frame(f, 170 + 10 * k, 10)));
      hc_wait_rest(round, f, 200, line_base + 120 + HC_DRAIN);
    end else begin
      hc_wait_rest(round, f, stop, line_base + last_end + HC_DRAIN);
    end
    env.drain(2000, 100000);

    // In HC-4 the data stays buffered until the port's D has passed 230, and frames are decided
    // after it passed 180, so that D lies more than half the sequence space past 40 at their
    // decisions. The segments of [170,180) and [220,230) give the cycles.
    limit = cycle;
    late = 0;
    foreach (segments[i]) begin
      record = hc_end_of(0, from, segments[i]);
      if (later_loss || record == null) continue;
      if (segments[i].seq == 170) late = record.last_cycle;
      if (segments[i].seq == 220) limit = record.last_cycle;
    end
    if (!later_loss && late == 0) fail($sformatf("%s: [170,180) was not delivered", round));
    hc_backlog_check(round, 0, from, segments, limit, late);
    if (segments[0].decision != DECIDE_FILL)
      fail($sformatf("%s: the model decides the response [10,40) %s, not a head fill", round,
                     segments[0].decision.name()));
    if (later_loss) review2_expect_stream(round, f, from, proof_run(5, 200));
    else
      review2_expect_stream(round, f, from,
                            {proof_run(5, 0), " ", proof_run(0, env.model.wrap(stop))});
    if (later_loss) counts_expected = '{4, 1, 4, 0};
    else counts_expected = '{3, 0, 3, 0};
    hc_check_counts(round, f, from, counts_start, counts_expected);
    finish_checks(1'b1);
  endtask

  // HC-5. Holes [101,102) and [103,104) are kept and [105,106) is not, with [102,103), [104,105)
  // and [106,110) buffered and the output held, and a response [101,110) fills all three. Line
  // A's [112,115) has its word 7 delay cycles after the response's tlast and is refused by the
  // quota with no hole open, so it opens [110,112), which is declared lost at once when D
  // reaches it. The output is released at release_at, and line B's copy of [112,115) follows and
  // is delivered. FEED_LOST rises by one, with one GAP record. In the row's own shape [100,101) is
  // cut through before the hold, QUOTA_KIB is 1 and [112,115) takes five pages, so the quota
  // refuses it whatever the drain has read ahead, and B's copy is cut through at an idle output.
  // With pre_data [80,81) is cut through instead, and [81,101) is buffered in five frames of 8
  // rows under QUOTA_KIB 2, so that pages stay taken, and [112,115) takes six pages.
  task automatic hc5_round(bit pre_data, int delay, longint release_at);
    int f = HC_FEED;
    int errors_at_start = errors;
    longint expected[] = new[REFUSE_COUNTERS];
    u64_t first = pre_data ? 80 : 100;
    longint response_start = pre_data ? 320 : 120;
    longint response_end;
    jfh_frame refused;
    jfh_record gap;
    string round = $sformatf(
        "hc5%s: [112,115) %0d cycles after the response, output held until %0d",
        pre_data ? string'(" with [81,101) buffered") : string'(""), delay, release_at);

    env.model.feed_setup[f].quota_kib = pre_data ? 2 : 1;
    fault_publish(f, first, 1, 20, 1'b0);
    if (pre_data) fault_publish(f, 81, 20, 50, 1'b0);
    fault_publish(f, 101, 11, 20, 1'b0);
    fault_publish(f, 112, 3, pre_data ? 460 : 400, 1'b0);
    refuse_round_begin();
    void'(fault_put(0, 0, fault_frame(f, first, 1)));
    if (pre_data)
      for (int k = 0; k < 5; k++) void'(fault_put(0, 40 + 40 * k, fault_frame(f, 81 + 4 * k, 4)));
    void'(fault_put(0, response_start - 80, fault_frame(f, 102, 1)));
    void'(fault_put(0, response_start - 60, fault_frame(f, 104, 1)));
    void'(fault_put(0, response_start - 40, fault_frame(f, 106, 4)));
    response_end = fault_put(REC_LINE, response_start, fault_frame(f, 101, 9, 1'b1));
    refused = review2_put(0, response_end + delay - 7, fault_frame(f, 112, 3));
    void'(fault_put(1, release_at + 600, fault_frame(f, 112, 3)));
    until_cycle(line_base + 30);
    env.outs[0].stall_left = release_at - 30;
    hc_note_status(round, f, line_base + release_at, "before the release", 1'b1);
    until_cycle(line_base + release_at + 600);
    env.drain(1200, 40000);

    if (refused.word7_cycle != line_base + response_end + delay + 1)
      fail($sformatf("%s: [112,115) has its word 7 at %0d, wanted %0d", round, refused.word7_cycle,
                     line_base + response_end + delay + 1));
    if (!refused.overflow)
      fail($sformatf("%s: stimulus: line A's [112,115) was not refused", round));
    gap = refuse_find_gap(f, 110);
    if (gap != null) begin
      note($sformatf("%s: GAP at 110 leaves %0d cycles after the release", round,
                     gap.first_cycle - line_base - release_at));
      if (gap.first_cycle - line_base - release_at > ns_cycles(REFUSE_HOLD_NS))
        fail($sformatf("%s: the GAP at 110 leaves %0d cycles after the release, not at once",
                       round, gap.first_cycle - line_base - release_at));
    end
    expected[0] = 4;
    expected[1] = 1;
    expected[2] = 3;
    expected[3] = 0;
    expected[4] = 1;
    expected[5] = 0;
    expected[6] = 0;
    refuse_round_end(round, f, {refuse_range(first, 110), refuse_gap(110, 2),
                                refuse_range(112, 115)}, expected, 115, errors_at_start, 0);
  endtask

  task automatic test_review_hc5();
    int delays[5] = '{4, 8, 16, 40, 150};
    longint releases[2] = '{900, 1600};
    refuse_setup(2);
    for (int shape = 1; shape >= 0; shape--)
      foreach (releases[r]) foreach (delays[d]) hc5_round(shape[0], delays[d], releases[r]);
    refuse_finish("review_hc5");
  endtask

  task automatic run_hc(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "review_hc1": test_review_hc1();
      "review_hc2": test_review_hc2();
      "proof_review_hc3": hc_proof(1'b1);
      "proof_review_hc4": hc_proof(1'b0);
      "review_hc5": test_review_hc5();
      default: handled = 1'b0;
    endcase
  endtask
