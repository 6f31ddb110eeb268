  // Feed 0 alone on line A of its pair, line B disabled and the server silent. Line A carries
  // [b, b+2), [b+6, b+7), [b+10, b+11) and [b+14, b+16), each starting 12 cycles after the
  // previous tlast. [b+2, b+6) and [b+7, b+10) are kept, [b+11, b+14) lies past the hole FIFO,
  // and the request first=b+2 count=4 leaves as soon as [b+6, b+7) has ended, because line A is
  // the only enabled line of the pair. FEED_CTRL then clears ENABLE.
  localparam int DISABLE_HOLD_NS = 300;
  localparam int DISABLE_RETRIES = 3;
  localparam int DISABLE_TIMEOUT_NS = 100000;
  localparam longint DISABLE_SPACING = 12;
  localparam int DISABLE_FRAMES = 4;
  localparam int DISABLE_COUNTERS = 4;
  // a held round holds the output from this many cycles before the last tlast, once the records
  // of [b, b+2) have left, to this many cycles after the access phase
  localparam longint DISABLE_HELD_BEFORE = 52;
  localparam longint DISABLE_HELD_AFTER = 60;

  typedef longint disable_counts_t[DISABLE_COUNTERS];

  int disable_rounds;
  int disable_failed;
  string disable_failures[$];

  function automatic int disable_pair();
    return (NPAIRS > 1) ? 1 : 0;
  endfunction

  task automatic disable_report_setup();
    fault_setup(DISABLE_TIMEOUT_NS);
    fault_feed(0, disable_pair(), 64, DISABLE_HOLD_NS, DISABLE_RETRIES);
    env.configure();
    env.enable_line(2 * disable_pair() + 1, 1'b0);
    start_traffic();
  endtask

  task automatic disable_read_counts(int f, output disable_counts_t values);
    env.read_counter(env.feed_reg(f, FEED_GAPS), values[0]);
    env.read_counter(env.feed_reg(f, FEED_LOST), values[1]);
    env.read_counter(env.feed_reg(f, FEED_RECOVERED), values[2]);
    env.read_counter(env.feed_reg(f, FEED_REQUESTS), values[3]);
  endtask

  function automatic string disable_range(u64_t first, u64_t last_end);
    string text = "";
    for (u64_t seq = first; seq != last_end; seq++)
      text = {text, $sformatf(" %0d", env.model.wrap(seq))};
    return text;
  endfunction

  function automatic string disable_gap(u64_t first, u64_t count);
    return $sformatf(" G%0d+%0d", env.model.wrap(first), count);
  endfunction

  // committed sequences and GAP records of feed f on pair p from record index from on
  function automatic string disable_stream(int f, int p, int from);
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
    return text;
  endfunction

  task automatic disable_report_round(int offset, bit held, ref u64_t b);
    int f = 0;
    int p = disable_pair();
    int line_a = 2 * p;
    bit proof = SEQ_W < 64;
    int length = proof ? 4 : 20;
    u64_t firsts[DISABLE_FRAMES] = '{b, b + 6, b + 10, b + 14};
    int counts[DISABLE_FRAMES] = '{2, 1, 1, 2};
    jfh_frame frames[DISABLE_FRAMES];
    longint start = 0;
    longint last_end;
    longint access;
    longint idle_setup;
    logic [31:0] status;
    logic [31:0] later_status;
    disable_counts_t counts_start;
    disable_counts_t counts_end;
    disable_counts_t expected = '{3, 3, 0, 1};
    string names[DISABLE_COUNTERS] = '{"gaps", "lost", "recovered", "requests"};
    int from;
    int requests_from;
    string stream;
    string observed;
    int errors_at_start = errors;
    string round = $sformatf("disable report: access %0d cycles after the last tlast, output %s",
                             offset, held ? "held" : "free");

    if (!env.model.feed_setup[f].enable) env.enable_feed(f, 1'b1);
    disable_read_counts(f, counts_start);
    from = env.outs[p].records.size();
    requests_from = env.server.request_feeds.size();
    fault_publish(f, b, 16, length, 1'b0);

    line_round();
    foreach (frames[i]) begin
      last_end = fault_put(line_a, start, fault_frame(f, firsts[i], counts[i]));
      frames[i] = env.macs[line_a].queue[$];
      start = last_end + DISABLE_SPACING;
    end
    access = line_base + last_end + 1 + offset;
    if (held) refuse_stall_at(p, last_end + 1 - DISABLE_HELD_BEFORE,
                              DISABLE_HELD_BEFORE + offset + DISABLE_HELD_AFTER);
    review2_feed_write_at(f, 1'b0, access, round);

    // the disable's drain
    do begin
      env.feed_status(f, status);
      idle_setup = env.apb.setup_cycle;
    end while (status[STATUS_BUSY_BIT] && cycle - access < 5000);
    if (status[STATUS_BUSY_BIT]) fail($sformatf("%s: still busy", round));
    until_cycle(idle_setup + 100);
    env.feed_status(f, later_status);
    while (!env.ingress_idle()) until_cycle(cycle + 2);
    env.drain(300, 20000);

    for (int i = 1; i < DISABLE_FRAMES; i++)
      if (frames[i].first_cycle - frames[i - 1].last_cycle != DISABLE_SPACING)
        fail($sformatf("%s: frame %0d starts %0d cycles after the previous tlast", round, i,
                       frames[i].first_cycle - frames[i - 1].last_cycle));
    if (access - frames[DISABLE_FRAMES - 1].last_cycle != offset)
      fail($sformatf("%s: the access phase falls %0d cycles after the last tlast", round,
                     access - frames[DISABLE_FRAMES - 1].last_cycle));

    // records in sequence order, with a GAP for each of the three holes
    stream = {disable_range(b, b + 2), disable_gap(b + 2, 4), disable_range(b + 6, b + 7),
              disable_gap(b + 7, 3), disable_range(b + 10, b + 11), disable_gap(b + 11, 3),
              disable_range(b + 14, b + 16)};
    observed = disable_stream(f, p, from);
    if (observed != stream)
      fail($sformatf("%s: stream is [%s], expected [%s]", round, observed, stream));
    for (int i = from; i < env.outs[p].records.size(); i++) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) == f && record.last_cycle + 2 > idle_setup)
        fail($sformatf("%s: %s left in cycle %0d, and BUSY read clear from %0d", round,
                       record.describe(), record.last_cycle, idle_setup));
    end

    // a disabled feed that has drained holds no gap
    if (status[STATUS_ENABLED_BIT] || status[STATUS_GAP_BIT] || later_status[STATUS_ENABLED_BIT]
        || later_status[STATUS_BUSY_BIT] || later_status[STATUS_GAP_BIT])
      fail($sformatf("%s: FEED_STATUS reads %h from cycle %0d and %h 100 cycles later", round,
                     status, idle_setup, later_status));

    // one request for the first hole, and every hole lost once
    if (env.server.request_feeds.size() != requests_from + 1 ||
        env.server.request_feeds[requests_from] != f ||
        env.model.wrap(env.server.request_firsts[requests_from]) != env.model.wrap(b + 2) ||
        env.server.request_counts[requests_from] != 4)
      fail($sformatf("%s: %0d requests, expected one for first=%0d count=4", round,
                     env.server.request_feeds.size() - requests_from, env.model.wrap(b + 2)));
    disable_read_counts(f, counts_end);
    for (int i = 0; i < DISABLE_COUNTERS; i++)
      if (counts_end[i] - counts_start[i] != expected[i])
        fail($sformatf("%s: %s +%0d, expected +%0d", round, names[i], counts_end[i] -
                       counts_start[i], expected[i]));

    note($sformatf("%s: stream%s, idle from cycle %0d (access+%0d), FEED_STATUS %h then %h", round,
                   observed, idle_setup, idle_setup - access, status, later_status));
    disable_rounds++;
    if (errors != errors_at_start) begin
      disable_failed++;
      disable_failures.push_back(round);
    end
    b = proof ? u64_t'(16 + (b + 4) % 200) : b + 100;
  endtask

  // access phases from 32 to 55 cycles after the last tlast, the output held in every other round
  task automatic test_disable_report();
    u64_t b = SEQ_W < 64 ? 16 : 1000;
    disable_report_setup();
    for (int offset = 32; offset < 56; offset++) disable_report_round(offset, offset % 2 == 1, b);
    env.enable_feed(0, 1'b1);
    repeat (20) @(negedge env.vif.clk);
    finish_checks(1'b0);
    foreach (disable_failures[i]) note($sformatf("failed round: %s", disable_failures[i]));
    note($sformatf("disable report: %0d of %0d rounds failed", disable_failed, disable_rounds));
  endtask

  task automatic run_disable(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "disable_report", "proof_disable_report": test_disable_report();
      default: handled = 1'b0;
    endcase
  endtask
