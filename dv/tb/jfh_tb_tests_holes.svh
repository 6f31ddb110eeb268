  // Feed 0 on pair 0 with one-byte messages, and frames placed from the start of each round. Each
  // round's counters are compared with the holes that the rules give it.
  localparam int HOLES_FEED = 0;
  localparam u64_t HOLES_NEWER = 64'h100;

  // what a round adds to the feed's counters and GAP records
  typedef struct {
    longint gaps;
    longint recovered;
    longint lost;
    longint gap_records;
  } holes_counts_t;

  task automatic holes_setup(int hold_ns, int retries, int timeout_ns, bit answer);
    fault_setup(timeout_ns);
    fault_feed(HOLES_FEED, 0, 64, hold_ns, retries);
    env.server.answer = answer;
    env.configure();
    start_traffic();
  endtask

  function automatic longint holes_gap_records(int f, int from);
    int p = env.model.feed_setup[f].pair;
    longint found = 0;
    for (int i = from; i < env.outs[p].records.size(); i++)
      if (env.outs[p].records[i].user.kind == REC_GAP && int'(env.outs[p].records[i].user.feed) == f)
        found++;
    return found;
  endfunction

  task automatic holes_counts(int f, int from, output holes_counts_t values);
    env.read_counter(env.feed_reg(f, FEED_GAPS), values.gaps);
    env.read_counter(env.feed_reg(f, FEED_RECOVERED), values.recovered);
    env.read_counter(env.feed_reg(f, FEED_LOST), values.lost);
    values.gap_records = holes_gap_records(f, from);
  endtask

  function automatic void holes_compare(string round, holes_counts_t counts_start,
                                        holes_counts_t counts_end, holes_counts_t expected);
    holes_counts_t seen;
    seen.gaps = counts_end.gaps - counts_start.gaps;
    seen.recovered = counts_end.recovered - counts_start.recovered;
    seen.lost = counts_end.lost - counts_start.lost;
    seen.gap_records = counts_end.gap_records - counts_start.gap_records;
    note($sformatf("%s: FEED_GAPS +%0d, FEED_RECOVERED +%0d, FEED_LOST +%0d, %0d GAP records",
                   round, seen.gaps, seen.recovered, seen.lost, seen.gap_records));
    if (seen.gaps != expected.gaps || seen.recovered != expected.recovered ||
        seen.lost != expected.lost || seen.gap_records != expected.gap_records)
      fail($sformatf(
           "%s: FEED_GAPS +%0d, FEED_RECOVERED +%0d, FEED_LOST +%0d and %0d GAP records, the rules give +%0d, +%0d, +%0d and %0d",
           round, seen.gaps, seen.recovered, seen.lost, seen.gap_records, expected.gaps,
           expected.recovered, expected.lost, expected.gap_records));
    if (counts_end.gaps - counts_end.recovered - counts_end.lost !=
        counts_start.gaps - counts_start.recovered - counts_start.lost)
      fail($sformatf("%s: FEED_GAPS %0d is not FEED_RECOVERED %0d plus FEED_LOST %0d at rest",
                     round, counts_end.gaps, counts_end.recovered, counts_end.lost));
  endfunction

  // the model's counts against the rules', as the counters are checked against the model
  function automatic void holes_model_counts(int f, holes_counts_t expected);
    if (env.model.feed_gaps[f] != expected.gaps || env.model.feed_recovered[f] != expected.recovered ||
        env.model.feed_lost[f] != expected.lost)
      fail($sformatf("feed %0d: the model counts %0d gaps, %0d recovered and %0d lost, the rules %0d, %0d and %0d",
                     f, env.model.feed_gaps[f], env.model.feed_recovered[f], env.model.feed_lost[f],
                     expected.gaps, expected.recovered, expected.lost));
  endfunction

  // Line A sends [n, n+2) and then [n+2, n+2+span) of span messages, which ends with an FCS
  // error. From two cycles after that frame's start, line B sends beats heartbeats spacing
  // cycles apart, the k-th at n+2+step*k, so that the first ones wait behind A's frame. Both
  // lines then send [n+2+span, n+4+span). At A's END bad each heartbeat opens a hole and the
  // last frame opens one more, two kept and the rest past the hole FIFO.
  task automatic holes_heartbeat_round(u64_t n, int span, int beats, int step, int spacing,
                                       output int holes);
    int f = HOLES_FEED;
    longint start = 40;
    longint tail;
    fault_publish(f, n, span + 4, 1);
    line_round();
    void'(fault_put(0, 0, fault_frame(f, n, 2)));
    void'(fault_put(0, start, fault_frame(f, n + 2, span), 1'b1));
    for (int k = 1; k <= beats; k++)
      void'(fault_put(1, start + 2 + longint'(spacing * (k - 1)),
                      fault_frame(f, n + 2 + u64_t'(step * k), 0)));
    tail = random_line_free[0] > random_line_free[1] ? random_line_free[0] : random_line_free[1];
    tail += 10;
    void'(fault_put(0, tail, fault_frame(f, n + 2 + u64_t'(span), 2)));
    void'(fault_put(1, tail, fault_frame(f, n + 2 + u64_t'(span), 2)));
    holes = beats + int'(step * beats < span);
    until_cycle(line_base + tail + 200);
    env.drain(3000, 400000);
  endtask

  // Two rounds of holes_heartbeat_round from n0. The server answers every request with frames
  // of up to messages_per_frame messages. Every hole is filled or passed by a fill, so every
  // sequence is delivered once, no GAP is sent, and every hole is counted in FEED_GAPS and in
  // FEED_RECOVERED.
  task automatic test_unkept_rounds(u64_t n0, int span, int beats, int step, int spacing,
                                    int messages_per_frame);
    int f = HOLES_FEED;
    u64_t n = n0;
    int total = 0;
    int from;
    holes_counts_t counts_start;
    holes_counts_t counts_end;
    holes_counts_t expected;
    holes_setup(500, 3, 2000, 1'b1);
    env.server.messages_per_frame = messages_per_frame;
    // past the hole FIFO F follows D, which the model sees only at the port
    lead_bound = 1'b1;
    from = env.outs[0].records.size();
    holes_counts(f, from, counts_start);
    for (int round = 0; round < 2; round++) begin
      int holes;
      holes_heartbeat_round(n, span, beats, step, spacing, holes);
      note($sformatf("unkept rounds: round %0d from %0d opens %0d holes", round, n, holes));
      total += holes;
      n += u64_t'(span + 4);
    end
    holes_counts(f, from, counts_end);
    expected = '{gaps: total, recovered: total, lost: 0, gap_records: 0};
    holes_compare("unkept rounds", counts_start, counts_end, expected);
    holes_model_counts(f, expected);
    finish_checks(1'b1);
    check_status_idle();
    review_expect_stream(f, proof_run(env.model.wrap(n0), env.model.wrap(n)));
  endtask

  // Line A's [n+2, n+2+span) ends with an FCS error. Line B sends, from two cycles after its
  // start, a heartbeat at n+3+3i and a one-message frame [n+4+3i, n+5+3i) for each i, back to
  // back, each opening a hole of one sequence behind the last. Both lines then send
  // [n+2+span, n+4+span). The hold outlasts line B's traffic, so the first request covers every
  // hole, and the server answers it with one frame that fills the kept holes and passes the rest.
  task automatic test_unkept_long_frame();
    localparam int SPAN = 362;
    int f = HOLES_FEED;
    u64_t n = 1000;
    int holes = 0;
    int from;
    longint start = 40;
    longint tail;
    holes_counts_t counts_start;
    holes_counts_t counts_end;
    holes_counts_t expected;
    holes_setup(10000, 3, 2000, 1'b1);
    env.server.messages_per_frame = 1000;
    lead_bound = 1'b1;
    from = env.outs[0].records.size();
    holes_counts(f, from, counts_start);
    fault_publish(f, n, SPAN + 4, 1);
    line_round();
    void'(fault_put(0, 0, fault_frame(f, n, 2)));
    void'(fault_put(0, start, fault_frame(f, n + 2, SPAN), 1'b1));
    begin
      longint t = start + 2;
      for (int i = 0; 3 * i + 3 <= SPAN; i++) begin
        jfh_frame beat = fault_frame(f, n + 3 + u64_t'(3 * i), 0);
        jfh_frame frame = fault_frame(f, n + 4 + u64_t'(3 * i), 1);
        void'(fault_put(1, t, beat));
        t += random_beats(beat);
        void'(fault_put(1, t, frame));
        t += random_beats(frame);
        holes += 2;
      end
      if (3 * (holes / 2) < SPAN) holes++;
    end
    tail = random_line_free[1] + 10;
    void'(fault_put(0, tail, fault_frame(f, n + 2 + u64_t'(SPAN), 2)));
    void'(fault_put(1, tail, fault_frame(f, n + 2 + u64_t'(SPAN), 2)));
    until_cycle(line_base + tail + 200);
    env.drain(5000, 1000000);
    note($sformatf("unkept long frame: %0d holes", holes));

    holes_counts(f, from, counts_end);
    expected = '{gaps: holes, recovered: holes, lost: 0, gap_records: 0};
    holes_compare("unkept long frame", counts_start, counts_end, expected);
    holes_model_counts(f, expected);
    finish_checks(1'b1);
    check_status_idle();
    review_expect_stream(f, review_range(n, n + 4 + u64_t'(SPAN)));
  endtask

  // From a fresh enable, with base b, line A keeps the holes [b+1, b+6) and [b+79, b+95), and
  // [b+100, b+118) is past the hole FIFO, with [b+95, b+100) and [b+118, b+120) buffered. Line
  // B fills [b+1, b+6), and then [b+79, b+118), which closes the second kept hole and passes the
  // third. Line A then opens [b+120, b+130), [b+132, b+140), [b+142, b+150) and [b+152, b+900),
  // either while B's second fill arrives, so that none of them is kept, or once its data has
  // drained, so that the first two are kept. The round ends with a frame of a newer session, or
  // with a disable. Each of the seven holes is counted once in FEED_GAPS, the three that fills
  // closed or passed in FEED_RECOVERED, and the four still open in FEED_LOST, each with a GAP.
  task automatic holes_passed_round(u64_t b, bit late, bit by_session, ref int failed);
    int f = HOLES_FEED;
    u64_t old_session = random_session[f];
    u64_t new_session = old_session + HOLES_NEWER;
    u64_t later[4] = '{130, 140, 150, 900};
    int from;
    longint t;
    longint fill_start;
    longint fill_last;
    holes_counts_t counts_start;
    holes_counts_t counts_end;
    holes_counts_t expected;
    int errors_at_start = errors;
    string expected_stream;
    string round = $sformatf("passed hole, later holes %s, ended by %s",
                             late ? "after the drain" : "during the fill",
                             by_session ? "a session change" : "a disable");

    review2_restart(f);
    fault_publish(f, b, 910, 1, 1'b0);
    if (by_session) review2_publish(f, new_session, 1, 6, 1);
    from = env.outs[0].records.size();
    holes_counts(f, from, counts_start);

    line_round();
    t = fault_put(0, 0, fault_frame(f, b, 1)) + 20;
    t = fault_put(0, t, fault_frame(f, b + 6, 73)) + 10;
    t = fault_put(0, t, fault_frame(f, b + 95, 5)) + 10;
    t = fault_put(0, t, fault_frame(f, b + 118, 2)) + 40;
    t = fault_put(1, t, fault_frame(f, b + 1, 5)) + 60;
    fill_start = t;
    fill_last = fault_put(1, fill_start, fault_frame(f, b + 79, 39));
    // during the fill the later frames are decided while the passed hole is open, and after the
    // drain once D has reached N
    t = late ? fill_last + 400 : fill_start + 10;
    foreach (later[i]) t = fault_put(0, t, fault_frame(f, b + later[i], 2)) + 2;
    t += 100;
    if (by_session) begin
      t = fault_put(0, t, review2_frame(f, new_session, 1, 3)) + 40;
      void'(fault_put(0, t, review2_frame(f, new_session, 4, 2)));
      until_cycle(line_base + t + 300);
    end else begin
      until_cycle(line_base + t);
      env.enable_feed(f, 1'b0);
      env.wait_feed_idle(f, 20000);
    end
    env.drain(1000, 100000);

    expected_stream = {review_range(b, b + 120), " G", $sformatf("%0d", b + 120), "+10 ",
                       review_range(b + 130, b + 132), " G", $sformatf("%0d", b + 132), "+8 ",
                       review_range(b + 140, b + 142), " G", $sformatf("%0d", b + 142), "+8 ",
                       review_range(b + 150, b + 152), " G", $sformatf("%0d", b + 152), "+748 ",
                       review_range(b + 900, b + 902)};
    if (by_session) expected_stream = {expected_stream, " S ", review_range(1, 6)};
    review2_expect_stream(round, f, from, expected_stream);
    holes_counts(f, from, counts_end);
    expected = '{gaps: 7, recovered: 3, lost: 4, gap_records: 4};
    holes_compare(round, counts_start, counts_end, expected);
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_unkept_passed(bit by_session);
    int failed = 0;
    int rounds = 0;
    holes_counts_t expected;
    holes_setup(10000, 1, 1000000, 1'b0);
    for (int late = 0; late < 2; late++) begin
      holes_passed_round(1000 + 2000 * late, late[0], by_session, failed);
      rounds++;
    end
    env.drain(2000, 100000);
    // the model's own counts follow the same rules
    expected = '{gaps: 7 * rounds, recovered: 3 * rounds, lost: 4 * rounds, gap_records: 0};
    holes_model_counts(HOLES_FEED, expected);
    finish_checks(1'b0);
    // a disabled feed is left out of the counter check against the model
    if (!by_session) begin
      int f = HOLES_FEED;
      env.check_counter("feed 0 gaps", env.feed_reg(f, FEED_GAPS), env.model.feed_gaps[f]);
      env.check_counter("feed 0 requests", env.feed_reg(f, FEED_REQUESTS),
                        env.server.feed_requests.exists(f) ? env.server.feed_requests[f] : 0);
      env.check_counter("feed 0 recovered", env.feed_reg(f, FEED_RECOVERED),
                        env.model.feed_recovered[f]);
      env.check_counter("feed 0 lost", env.feed_reg(f, FEED_LOST), env.model.feed_lost[f]);
    end
    note($sformatf("%s: %0d of %0d rounds differ", test_name, failed, rounds));
  endtask

  task automatic run_holes(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "unkept_rounds", "large_unkept_rounds": test_unkept_rounds(1000, 120, 12, 9, 8, 1000);
      "proof_unkept_rounds": test_unkept_rounds(200, 30, 9, 3, 10, 1000);
      "unkept_long_frame": test_unkept_long_frame();
      "unkept_session_passed": test_unkept_passed(1'b1);
      "unkept_disable_passed": test_unkept_passed(1'b0);
      default: handled = 1'b0;
    endcase
  endtask
