  // Feed 0 of pair 0 with 4-byte messages. Line A carries the heartbeats and line B the frames
  // that arrive while a heartbeat is still on the wire.
  localparam int BEAT_FEED = 0;
  localparam int BEAT_LENGTH = 4;
  localparam int BEAT_UNTAGGED = 0;
  localparam int BEAT_TAGGED = 1;
  localparam int BEAT_PADDED = 2;
  // The testbench allows a decision 6 cycles from its word 7 to take effect, and a request is
  // offered at most 6 cycles after its issue, so a request offered 12 cycles after a heartbeat's
  // word 7 was issued from a state that holds the heartbeat.
  localparam longint BEAT_REQUEST_AFTER = 12;

  // offer cycles of every request frame, in the order the server takes them
  longint beat_offers[$];
  bit beat_watching;

  function automatic string beat_kind_name(int kind);
    case (kind)
      BEAT_UNTAGGED: return "untagged heartbeat";
      BEAT_TAGGED: return "tagged heartbeat";
      default: return "tagged heartbeat padded by 8 bytes";
    endcase
  endfunction

  // A heartbeat of the feed at s: 62 bytes untagged, 66 with an 802.1Q tag, or 74 with the tag
  // and 8 bytes of padding after the IP total length.
  function automatic jfh_frame beat_heartbeat(u64_t s, int kind);
    jfh_frame frame = fault_frame(BEAT_FEED, s, 0);
    if (kind != BEAT_UNTAGGED) frame = line_tagged(frame);
    if (kind == BEAT_PADDED) repeat (8) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  task automatic beat_setup(int hold_ns, int retries, int timeout_ns, bit answer);
    fault_setup(timeout_ns);
    fault_feed(BEAT_FEED, 0, 64, hold_ns, retries);
    env.server.answer = answer;
    env.configure();
    start_traffic();
    beat_watching = 1'b1;
    fork
      begin
        longint last_offer = -1;
        while (beat_watching) begin
          @(negedge env.vif.clk);
          if (env.req.offered && env.req.offer_cycle != last_offer) begin
            last_offer = env.req.offer_cycle;
            beat_offers.push_back(last_offer);
          end
        end
      end
    join_none
  endtask

  // what a round added to the counters of lines A and B, against the rules and the model
  task automatic beat_line_check(string round, int line, line_counts_t start_counts,
                                 line_counts_t model_start, line_counts_t expected);
    line_counts_t end_counts;
    line_counts_t model_end;
    line_read_counts(line, end_counts);
    line_model_counts(line, model_end);
    void'(line_compare(round, line, start_counts, end_counts, model_start, model_end));
    for (int i = 0; i < LINE_COUNTERS; i++)
      if (end_counts[i] - start_counts[i] != expected[i])
        fail($sformatf("%s: line %0d %s +%0d, the rules give +%0d", round, line,
                       line_counter_name(i), end_counts[i] - start_counts[i], expected[i]));
  endtask

  // the requests of the round from index from on, as offered and as the server took them
  function automatic string beat_requests(int from, int offers_from);
    string text = "";
    for (int i = from; i < env.server.request_feeds.size(); i++)
      text = {text, $sformatf(" [%0d,+%0d)@%0d", env.server.request_firsts[i],
                              env.server.request_counts[i],
                              (offers_from + i - from < beat_offers.size()) ?
                                  beat_offers[offers_from+i-from] : -1)};
    return text;
  endfunction

  // The feed is just enabled. Line A starts a heartbeat at s in cycle T, line B the untagged
  // [s-20, s) in cycle T+d, and line A sends [s, s+2) afterwards. The heartbeat is decided
  // first and starts the feed at N = F = s, so B's frame is a duplicate (step 7) and leaves no
  // record, and the stream starts with MSG s.
  task automatic beat_first_round(int kind, int d, u64_t s, ref int failed);
    int f = BEAT_FEED;
    int from;
    int requests_from;
    int errors_at_start = errors;
    jfh_frame heartbeat;
    jfh_frame copy;
    jfh_frame follow;
    jfh_record first_record;
    line_counts_t start_a;
    line_counts_t start_b;
    line_counts_t model_a;
    line_counts_t model_b;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_end;
    string round = $sformatf("beat first: %s at %0d, B's [%0d,%0d) %0d cycles later",
                             beat_kind_name(kind), s, s - 20, s, d);

    review2_restart(f);
    fault_publish(f, s - 20, 22, BEAT_LENGTH, 1'b0);
    line_read_counts(0, start_a);
    line_read_counts(1, start_b);
    line_model_counts(0, model_a);
    line_model_counts(1, model_b);
    review2_feed_counts(f, counts_start);
    requests_from = env.server.request_feeds.size();
    from = env.outs[0].records.size();

    line_round();
    heartbeat = review2_put(0, 0, beat_heartbeat(s, kind));
    copy = review2_put(1, d, fault_frame(f, s - 20, 20));
    follow = review2_put(0, 40, fault_frame(f, s, 2));
    hc_wait_rest(round, f, s + 2, line_base + 3000);
    env.drain(200, 20000);
    env.flush_range_checks();

    if (copy.word7_cycle - heartbeat.word7_cycle != d)
      fail($sformatf("%s: B's word 7 came %0d cycles after the heartbeat's", round,
                     copy.word7_cycle - heartbeat.word7_cycle));
    if (copy.decision != DECIDE_DUPLICATE)
      fail($sformatf("%s: the model decides B's frame %s, not a duplicate", round,
                     copy.decision.name()));
    review2_expect_stream(round, f, from, review_range(s, s + 2));
    first_record = null;
    for (int i = from; i < env.outs[0].records.size() && first_record == null; i++)
      if (int'(env.outs[0].records[i].user.feed) == f) first_record = env.outs[0].records[i];
    if (first_record == null || first_record.user.kind != REC_MSG ||
        first_record.user.seq != env.model.wrap(s))
      fail($sformatf("%s: the feed's first record is %s, expected MSG %0d", round,
                     (first_record == null) ? "missing" : first_record.describe(), s));
    if (review2_frame_records(0, copy, from) != 0)
      fail($sformatf("%s: %0d records of B's frame", round, review2_frame_records(0, copy, from)));
    beat_line_check(round, 0, start_a, model_a, line_counts_t'{2, 0, 0, 0, 0});
    beat_line_check(round, 1, start_b, model_b, line_counts_t'{1, 1, 0, 0, 0});
    review2_feed_counts(f, counts_end);
    review2_feed_compare(round, f, counts_start, counts_end, review2_feed_counts_t'{0, 0, 0, 0});
    if (env.server.request_feeds.size() != requests_from)
      fail($sformatf("%s: requests%s", round, beat_requests(requests_from, 0)));
    line_expected_register(round);
    if (errors != errors_at_start) failed++;
    note($sformatf("%s: %s", round, (errors != errors_at_start) ? "differs" : "as the rules give"));
  endtask

  task automatic test_beat_first_skew();
    int failed = 0;
    int rounds = 0;
    int kinds[3] = '{BEAT_TAGGED, BEAT_PADDED, BEAT_UNTAGGED};
    beat_setup(10000, 1, 1000000, 1'b0);
    foreach (kinds[k]) begin
      for (int d = 0; d <= 8; d++) begin
        // the ranges stay below 256 for the proof build's 8-bit sequence
        u64_t s = 30 + 30 * u64_t'(rounds % 7);
        beat_first_round(kinds[k], d, s, failed);
        rounds++;
      end
    end
    env.drain(2000, 100000);
    beat_watching = 1'b0;
    finish_checks();
    note($sformatf("beat first skew: %0d of %0d rounds differ", failed, rounds));
  endtask

  // The feed is started at N by line A's [N-2, N). Line A then sends a heartbeat at N+10, and
  // line B [N+5, N+12) with its word 7 d cycles after the heartbeat's. The heartbeat opens hole
  // [N, N+10), B's frame is trimmed by 5 (step 11) and buffered, the request is [N, +10), and
  // the server's answer fills the hole. The untagged heartbeat ends in its word 7, before B's.
  task automatic beat_started_round(int kind, int d, u64_t n, ref int failed);
    int f = BEAT_FEED;
    int from;
    int requests_from;
    int offers_from;
    int errors_at_start = errors;
    jfh_frame heartbeat;
    jfh_frame copy;
    line_counts_t start_a;
    line_counts_t start_b;
    line_counts_t model_a;
    line_counts_t model_b;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_end;
    string round = $sformatf("beat started: N %0d, %s at %0d, B's [%0d,%0d) %0d cycles later", n,
                             beat_kind_name(kind), n + 10, n + 5, n + 12, d);

    review2_restart(f);
    fault_publish(f, n - 2, 14, BEAT_LENGTH, 1'b1);
    line_read_counts(0, start_a);
    line_read_counts(1, start_b);
    line_model_counts(0, model_a);
    line_model_counts(1, model_b);
    review2_feed_counts(f, counts_start);
    requests_from = env.server.request_feeds.size();
    offers_from = beat_offers.size();
    from = env.outs[0].records.size();

    line_round();
    void'(review2_put(0, 0, fault_frame(f, n - 2, 2)));
    heartbeat = review2_put(0, 40, beat_heartbeat(n + 10, kind));
    copy = review2_put(1, 40 + d, fault_frame(f, n + 5, 7));
    hc_wait_rest(round, f, n + 12, line_base + 3000 + fault_loss_bound(f));
    env.drain(200, 20000);
    env.flush_range_checks();

    if (copy.word7_cycle - heartbeat.word7_cycle != d)
      fail($sformatf("%s: B's word 7 came %0d cycles after the heartbeat's", round,
                     copy.word7_cycle - heartbeat.word7_cycle));
    if (heartbeat.decision != DECIDE_HEARTBEAT_HOLE || copy.decision != DECIDE_NEW ||
        copy.trim != 5)
      fail($sformatf("%s: the model decides the heartbeat %s and B's frame %s trimmed by %0d",
                     round, heartbeat.decision.name(), copy.decision.name(), copy.trim));
    review2_expect_stream(round, f, from, review_range(n - 2, n + 12));
    beat_line_check(round, 0, start_a, model_a, line_counts_t'{2, 0, 0, 0, 0});
    beat_line_check(round, 1, start_b, model_b, line_counts_t'{1, 0, 5, 0, 0});
    review2_feed_counts(f, counts_end);
    review2_feed_compare(round, f, counts_start, counts_end, review2_feed_counts_t'{1, 1, 1, 0});
    if (env.server.request_feeds.size() != requests_from + 1 ||
        env.server.request_firsts[requests_from] != env.model.wrap(n) ||
        env.server.request_counts[requests_from] != 10)
      fail($sformatf("%s: requests%s, expected [%0d,+10)", round,
                     beat_requests(requests_from, offers_from), n));
    else note($sformatf("%s: requests%s", round, beat_requests(requests_from, offers_from)));
    line_expected_register(round);
    if (errors != errors_at_start) failed++;
    note($sformatf("%s: %s", round, (errors != errors_at_start) ? "differs" : "as the rules give"));
  endtask

  task automatic test_beat_started_skew();
    int failed = 0;
    int rounds = 0;
    int kinds[3] = '{BEAT_TAGGED, BEAT_PADDED, BEAT_UNTAGGED};
    beat_setup(400, 2, 4000, 1'b1);
    env.server.round_trip = 200;
    foreach (kinds[k]) begin
      for (int d = 1; d <= 6; d++) begin
        u64_t n = 40 + 30 * u64_t'(rounds % 6);
        beat_started_round(kinds[k], d, n, failed);
        rounds++;
      end
    end
    env.drain(2000, 100000);
    beat_watching = 1'b0;
    finish_checks();
    note($sformatf("beat started skew: %0d of %0d rounds differ", failed, rounds));
  endtask

  // Line A's [b, b+2) starts the feed and [b+3, b+5) opens the head gap [b+2, b+3), which is
  // requested after the hold. The server is silent. A heartbeat at b+9 opens [b+5, b+9) with its
  // word 7 offset cycles from RECOV_TIMEOUT after the first request's offer, so the sweep moves it
  // across the retry's issue. A retry issued after the heartbeat's decision must ask for
  // [b+2, +7), G being the heartbeat's b+9. Line A's [b+2, b+11) then fills both holes.
  task automatic beat_request_round(int kind, longint offset, u64_t b, ref int failed);
    int f = BEAT_FEED;
    int from;
    int requests_from;
    int offers_from;
    int errors_at_start = errors;
    longint timeout = ns_cycles(env.global_cfg.recov_timeout_ns);
    longint first_offer;
    longint retry_offer;
    longint after;
    jfh_frame heartbeat;
    review2_feed_counts_t counts_start;
    review2_feed_counts_t counts_end;
    string round = $sformatf(
        "beat request: %s at %0d, word 7 %0d cycles from the first offer plus RECOV_TIMEOUT",
        beat_kind_name(kind), b + 9, offset);

    review2_restart(f);
    fault_publish(f, b, 11, BEAT_LENGTH, 1'b0);
    review2_feed_counts(f, counts_start);
    requests_from = env.server.request_feeds.size();
    offers_from = beat_offers.size();
    from = env.outs[0].records.size();

    line_round();
    void'(review2_put(0, 0, fault_frame(f, b, 2)));
    void'(review2_put(0, 40, fault_frame(f, b + 3, 2)));
    while (beat_offers.size() == offers_from && cycle < line_base + 5000) until_cycle(cycle + 1);
    if (beat_offers.size() == offers_from) begin
      fail($sformatf("%s: the head gap was never requested", round));
      failed++;
      return;
    end
    first_offer = beat_offers[offers_from];

    line_round();
    heartbeat = review2_put(0, first_offer + timeout + offset - line_base - 8,
                            beat_heartbeat(b + 9, kind));
    while (beat_offers.size() < offers_from + 2 && cycle < first_offer + 2 * timeout)
      until_cycle(cycle + 1);
    if (beat_offers.size() < offers_from + 2) begin
      fail($sformatf("%s: no retry", round));
      failed++;
      return;
    end
    retry_offer = beat_offers[offers_from+1];
    while (env.server.request_feeds.size() < requests_from + 2) until_cycle(cycle + 1);

    line_round();
    void'(review2_put(0, 0, fault_frame(f, b + 2, 9)));
    hc_wait_rest(round, f, b + 11, line_base + 3000);
    env.drain(200, 20000);
    env.flush_range_checks();

    after = retry_offer - heartbeat.word7_cycle;
    note($sformatf("%s: heartbeat's word 7 at %0d, requests%s, retry %0d cycles after word 7",
                   round, heartbeat.word7_cycle, beat_requests(requests_from, offers_from), after));
    if (env.server.request_firsts[requests_from] != env.model.wrap(b + 2) ||
        env.server.request_counts[requests_from] != 1)
      fail($sformatf("%s: first request [%0d,+%0d), expected [%0d,+1)", round,
                     env.server.request_firsts[requests_from],
                     env.server.request_counts[requests_from], b + 2));
    if (env.server.request_firsts[requests_from+1] != env.model.wrap(b + 2) ||
        (after >= BEAT_REQUEST_AFTER && env.server.request_counts[requests_from+1] != 7) ||
        (after < 0 && env.server.request_counts[requests_from+1] != 1) ||
        !(env.server.request_counts[requests_from+1] inside {1, 7}))
      fail($sformatf("%s: retry [%0d,+%0d) offered %0d cycles after the heartbeat's word 7, expected [%0d,+%s)",
                     round, env.server.request_firsts[requests_from+1],
                     env.server.request_counts[requests_from+1], after, b + 2,
                     (after >= BEAT_REQUEST_AFTER) ? string'("7") :
                                                     (after < 0) ? string'("1") : string'("1 or 7")));
    if (env.server.request_feeds.size() != requests_from + 2)
      fail($sformatf("%s: %0d requests, expected 2", round,
                     env.server.request_feeds.size() - requests_from));
    review2_expect_stream(round, f, from, review_range(b, b + 11));
    review2_feed_counts(f, counts_end);
    review2_feed_compare(round, f, counts_start, counts_end, review2_feed_counts_t'{2, 2, 2, 0});
    line_expected_register(round);
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_beat_request();
    int failed = 0;
    int rounds = 0;
    int kinds[3] = '{BEAT_TAGGED, BEAT_PADDED, BEAT_UNTAGGED};
    // line B is enabled and silent, so the hold of the head gap runs out
    beat_setup(400, 3, 2000, 1'b0);
    foreach (kinds[k]) begin
      for (longint offset = -24; offset <= 4; offset++) begin
        u64_t b = 1000 + 20 * u64_t'(rounds);
        beat_request_round(kinds[k], offset, b, failed);
        rounds++;
      end
    end
    env.drain(2000, 100000);
    beat_watching = 1'b0;
    finish_checks();
    note($sformatf("beat request: %0d of %0d rounds differ", failed, rounds));
  endtask

  task automatic run_beat(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "beat_first_skew", "large_beat_first_skew", "proof_beat_first_skew": test_beat_first_skew();
      "beat_started_skew", "large_beat_started_skew", "proof_beat_started_skew":
      test_beat_started_skew();
      "beat_request": test_beat_request();
      default: handled = 1'b0;
    endcase
  endtask
