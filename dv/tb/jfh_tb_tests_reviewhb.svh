  // feed 0 of pair 0, line A the heartbeats and line B the other line
  localparam int HB_FEED = 0;
  // a padded heartbeat is a full-size Ethernet frame, 190 beats
  localparam int HB_PADDED_BYTES = 1514;
  // The interface specification gives no figure for FEED_STATUS to follow a frame's END, so the
  // reads after an END allow this many cycles from its tlast.
  localparam longint HB_SETTLE = 32;
  // cycles after the tlast of a lock holder arriving at a disable from which the register
  // reference makes the feed read idle when it has nothing to deliver, and the figure for a
  // frame that was going to the buffer
  localparam longint HB_HOLDER_IDLE = 20;
  localparam longint HB_BUFFERED_IDLE = 28;
  // 30-byte messages that fill a 1,514-byte frame
  localparam int HB_BUFFERED_COUNT = 45;

  // a heartbeat of feed f in session at s, padded after the IP total length to bytes
  function automatic jfh_frame hb_heartbeat(int f, u64_t session, u64_t s, int bytes);
    jfh_frame frame = review2_frame(f, session, s, 0);
    while (frame.data.size() < bytes) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  // a read whose setup phase falls in cycle setup
  task automatic hb_read_at(logic [ADDR_W-1:0] addr, longint setup, output logic [31:0] value,
                            input string round);
    if (cycle >= setup - 1)
      fail($sformatf("%s: the read wanted at %0d can no longer be placed", round, setup));
    until_cycle(setup);
    env.apb.read(addr, value);
    if (env.apb.setup_cycle != setup)
      fail($sformatf("%s: the read's setup phase fell in cycle %0d, wanted %0d", round,
                     env.apb.setup_cycle, setup));
  endtask

  task automatic hb_read64(logic [ADDR_W-1:0] addr, output u64_t value);
    logic [31:0] low;
    logic [31:0] high;
    env.apb.read(addr, low);
    env.apb.read(addr + 4, high);
    value = {high, low};
  endtask

  function automatic string hb_status_text(logic [31:0] status);
    return $sformatf("%h (ENABLED %0b BUSY %0b GAP %0b HEAD_LOCK %0b TAIL_LOCK %0b EPOCH %0b STARTED %0b)",
                     status, status[STATUS_ENABLED_BIT], status[STATUS_BUSY_BIT],
                     status[STATUS_GAP_BIT], status[STATUS_HEAD_LOCK_BIT],
                     status[STATUS_TAIL_LOCK_BIT], status[STATUS_EPOCH_BIT],
                     status[STATUS_STARTED_BIT]);
  endfunction

  // every record of feed f from record index from on: M<seq>, E<seq>g or E<seq>b, G<seq>+<n>,
  // S<session>
  function automatic string hb_records(int f, int from);
    int p = env.model.feed_setup[f].pair;
    string text = "";
    for (int i = from; i < env.outs[p].records.size(); i++) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) != f) continue;
      case (record.user.kind)
        REC_MSG: text = {text, $sformatf(" M%0d", record.user.seq)};
        REC_END: text = {text, $sformatf(" E%0d%s", record.user.seq, record.user.good ? "g" : "b")};
        REC_GAP: text = {text, $sformatf(" G%0d+%0d", record.user.seq, record.word)};
        default: text = {text, $sformatf(" S%h", record.word)};
      endcase
    end
    return (text.len() > 0) ? text.substr(1, text.len() - 1) : "";
  endfunction

  function automatic void hb_expect_records(string round, int f, int from, string expected);
    string observed = hb_records(f, from);
    note($sformatf("%s: feed %0d records: %s", round, f, observed));
    if (observed != expected)
      fail($sformatf("%s: feed %0d records are [%s], expected [%s]", round, f, observed, expected));
  endfunction

  // what a round added to a line's counters
  task automatic hb_line_check(string round, int line, line_counts_t start_counts,
                               line_counts_t expected);
    line_counts_t end_counts;
    line_read_counts(line, end_counts);
    for (int i = 0; i < LINE_COUNTERS; i++)
      if (end_counts[i] - start_counts[i] != expected[i])
        fail($sformatf("%s: line %0d %s +%0d, expected +%0d", round, line,
                       line_counter_name(i), end_counts[i] - start_counts[i], expected[i]));
  endtask

  // FEED_STATUS polled from setup cycle from on until it shows STARTED and both locks clear, at
  // the latest from setup cycle limit
  task automatic hb_wait_started(string round, int f, longint from, longint limit,
                                 output logic [31:0] status);
    hb_read_at(env.feed_reg(f, FEED_STATUS), from, status, round);
    while (!(status[STATUS_STARTED_BIT] && !status[STATUS_HEAD_LOCK_BIT] &&
             !status[STATUS_TAIL_LOCK_BIT]) && env.apb.setup_cycle < limit)
      env.feed_status(f, status);
    note($sformatf("%s: FEED_STATUS %s read with setup in cycle %0d", round,
                   hb_status_text(status), env.apb.setup_cycle));
  endtask

  // HB-1. Feed 0 just enabled. Line A's good heartbeat at 1000, padded to 1,514 bytes, is the
  // first frame after enable, so both locks show while it arrives. After its END the feed has
  // started at 1000 with no record, and line A's [1000,1002) is delivered.
  task automatic test_review_hb1();
    int f = HB_FEED;
    int from;
    u64_t session = FAULT_SESSION + u64_t'(f);
    u64_t value;
    longint word7;
    longint tlast;
    logic [31:0] status_before;
    logic [31:0] status;
    jfh_frame heartbeat;
    jfh_frame beat_proto;
    string round = "review_hb1";

    review2_setup(2000, 1, 4000, 1'b0);
    review2_restart(f);
    fault_publish(f, 1000, 2, 20, 1'b0);
    from = env.outs[0].records.size();
    env.feed_status(f, status_before);
    note($sformatf("%s: FEED_STATUS %s before the heartbeat", round, hb_status_text(status_before)));

    line_round();
    beat_proto = hb_heartbeat(f, session, 1000, HB_PADDED_BYTES);
    heartbeat = review2_put(0, 0, beat_proto);
    word7 = line_word7(0);
    tlast = line_base + random_beats(beat_proto);

    // while it arrives
    hb_read_at(env.feed_reg(f, FEED_STATUS), word7 + 50, status, round);
    note($sformatf("%s: FEED_STATUS %s 50 cycles after word 7", round, hb_status_text(status)));
    if (!status[STATUS_HEAD_LOCK_BIT] || !status[STATUS_TAIL_LOCK_BIT])
      fail($sformatf("%s: FEED_STATUS %s 50 cycles after word 7, expected HEAD_LOCK and TAIL_LOCK",
                     round, hb_status_text(status)));
    if (!status[STATUS_ENABLED_BIT] || !status[STATUS_BUSY_BIT] || status[STATUS_GAP_BIT] ||
        status[STATUS_STARTED_BIT] || status[STATUS_EPOCH_BIT] != status_before[STATUS_EPOCH_BIT])
      fail($sformatf("%s: FEED_STATUS %s 50 cycles after word 7, expected ENABLED and BUSY set, GAP and STARTED clear, EPOCH as before",
                     round, hb_status_text(status)));

    // after its END
    hb_wait_started(round, f, tlast + 2, tlast + HB_SETTLE, status);
    if (!status[STATUS_STARTED_BIT] || status[STATUS_HEAD_LOCK_BIT] ||
        status[STATUS_TAIL_LOCK_BIT] || !status[STATUS_ENABLED_BIT] || status[STATUS_GAP_BIT])
      fail($sformatf("%s: FEED_STATUS %s up to %0d cycles after the tlast, expected STARTED set and both locks clear",
                     round, hb_status_text(status), HB_SETTLE));
    hb_read64(env.feed_reg(f, FEED_SESSION), value);
    if (value != session)
      fail($sformatf("%s: FEED_SESSION reads %h after the heartbeat, expected %h", round, value,
                     session));
    hb_read64(env.feed_reg(f, FEED_EXPECTED), value);
    if (value != 1000)
      fail($sformatf("%s: FEED_EXPECTED reads %0d after the heartbeat, expected 1000", round,
                     value));

    line_round();
    void'(review2_put(0, 0, fault_frame(f, 1000, 2)));
    env.drain(500, 20000);
    if (heartbeat.word7_cycle != word7 || heartbeat.last_cycle != tlast)
      fail($sformatf("%s: stimulus: the heartbeat's word 7 at %0d and tlast at %0d, wanted %0d and %0d",
                     round, heartbeat.word7_cycle, heartbeat.last_cycle, word7, tlast));
    hb_expect_records(round, f, from, "M1000 M1001 E1000g");
    finish_checks();
  endtask

  // A frame of feed f played on line A at the start of a round, and a FEED_CTRL write clearing
  // ENABLE with its access phase 10 cycles after the frame's word 7. The frame was decided with
  // the old enable and holds a lock until its END, so BUSY is still set 17 cycles after the
  // write. The first read with its setup idle_after or more cycles after the tlast must show the
  // feed idle, with line A's frame counted by then.
  task automatic hb_disable_arriving(string round, int f, jfh_frame proto, bit fcs,
                                     longint idle_after, line_counts_t counted);
    longint word7;
    longint tlast;
    longint write_access;
    longint idle_setup;
    logic [31:0] status;
    line_counts_t start_a;
    jfh_frame frame;

    line_read_counts(0, start_a);
    line_round();
    frame = review2_put(0, 0, proto, fcs);
    word7 = line_word7(0);
    tlast = line_base + random_beats(proto);
    write_access = word7 + 10;
    review2_feed_write_at(f, 1'b0, write_access, round);

    hb_read_at(env.feed_reg(f, FEED_STATUS), write_access + 17, status, round);
    note($sformatf("%s: FEED_STATUS %s with setup 17 cycles after the write, %0d cycles before the tlast",
                   round, hb_status_text(status), tlast - (write_access + 17)));
    if (status[STATUS_ENABLED_BIT] || !status[STATUS_BUSY_BIT])
      fail($sformatf("%s: FEED_STATUS %s after the write, expected ENABLED clear and BUSY set",
                     round, hb_status_text(status)));

    idle_setup = -1;
    while (env.apb.setup_cycle < tlast + idle_after) begin
      env.feed_status(f, status);
      if (!status[STATUS_BUSY_BIT]) begin
        idle_setup = env.apb.setup_cycle;
        break;
      end
    end
    if (idle_setup < 0) begin
      fail($sformatf("%s: FEED_STATUS %s with setup %0d cycles after the tlast, expected BUSY clear",
                     round, hb_status_text(status), env.apb.setup_cycle - tlast));
    end else begin
      note($sformatf("%s: first idle read with setup %0d cycles after the write, %0d after the tlast",
                     round, idle_setup - write_access, idle_setup - tlast));
      hb_line_check(round, 0, start_a, counted);
      for (int k = 0; k < 4; k++) begin
        repeat (50) @(negedge env.vif.clk);
        env.feed_status(f, status);
        if (status[STATUS_BUSY_BIT] || status[STATUS_ENABLED_BIT])
          fail($sformatf("%s: FEED_STATUS %s after it read idle", round, hb_status_text(status)));
      end
    end

    if (frame.word7_cycle != word7 || frame.last_cycle != tlast)
      fail($sformatf("%s: stimulus: the frame's word 7 at %0d and tlast at %0d, wanted %0d and %0d",
                     round, frame.word7_cycle, frame.last_cycle, word7, tlast));
  endtask

  // HB-2. The padded first heartbeat of HB-1 is disabled while it arrives. It leaves no record,
  // and a new enable then starts the feed afresh at [2000,2002). The largest frame going to the
  // buffer, [2012,2057) past the hole [2002,2012), is then disabled while it arrives and ends
  // with an FCS error, which leaves the feed with nothing to deliver.
  task automatic test_review_hb2();
    int f = HB_FEED;
    int from;
    u64_t session = FAULT_SESSION + u64_t'(f);
    string round = "review_hb2";

    review2_setup(2000, 1, 4000, 1'b0);
    review2_restart(f);
    fault_publish(f, 2000, 2, 20, 1'b0);
    fault_publish(f, 2012, HB_BUFFERED_COUNT, 30, 1'b0);
    from = env.outs[0].records.size();

    hb_disable_arriving(round, f, hb_heartbeat(f, session, 1000, HB_PADDED_BYTES), 1'b0,
                        HB_HOLDER_IDLE, line_counts_t'{1, 0, 0, 0, 0});
    env.drain(500, 20000);
    hb_expect_records(round, f, from, "");

    // enabled again, the feed starts at its next frame
    env.wait_feed_idle(f, 20000);
    env.enable_feed(f, 1'b1);
    line_round();
    void'(review2_put(0, 0, fault_frame(f, 2000, 2)));
    env.drain(500, 20000);
    hb_expect_records(round, f, from, "M2000 M2001 E2000g");

    hb_disable_arriving(round, f, fault_frame(f, 2012, HB_BUFFERED_COUNT), 1'b1,
                        HB_BUFFERED_IDLE, line_counts_t'{1, 0, 0, 1, 0});
    env.drain(500, 20000);
    hb_expect_records(round, f, from, "M2000 M2001 E2000g");
    finish_checks();
  endtask

  // HB-3. Feed 0 just enabled. Line A's padded heartbeat of session 0x55 at 500 ends with an FCS
  // error, and then line A's first in-order frame [600,603) of session 0x56 ends with one too.
  // Each is the first frame after enable, and its END bad returns the feed to its state before
  // it: FEED_SESSION and FEED_EXPECTED read as before the frame, FEED_SESSION 0 after the
  // enable, and STARTED is clear. The cut-through records of [600,603) end bad. A good
  // [700,703) of session 0x57 then starts the feed.
  task automatic test_review_hb3();
    int f = HB_FEED;
    int from;
    u64_t session_before;
    u64_t expected_before;
    u64_t value;
    longint tlast;
    logic [31:0] status;
    jfh_frame proto;
    jfh_frame frame;
    line_counts_t start_a;
    string round;

    review2_setup(2000, 1, 4000, 1'b0);
    review2_restart(f);
    review2_publish(f, 64'h56, 600, 3, 20);
    review2_publish(f, 64'h57, 700, 3, 20);
    from = env.outs[0].records.size();
    line_read_counts(0, start_a);
    hb_read64(env.feed_reg(f, FEED_SESSION), session_before);
    hb_read64(env.feed_reg(f, FEED_EXPECTED), expected_before);
    note($sformatf("review_hb3: after the enable FEED_SESSION %h, FEED_EXPECTED %0d",
                   session_before, expected_before));
    if (session_before != 0)
      fail($sformatf("review_hb3: FEED_SESSION reads %h after the enable, expected 0",
                     session_before));

    for (int shape = 0; shape < 2; shape++) begin
      round = (shape == 0) ? "review_hb3 heartbeat" : "review_hb3 first frame";
      proto = (shape == 0) ? hb_heartbeat(f, 64'h55, 500, HB_PADDED_BYTES) :
          review2_frame(f, 64'h56, 600, 3);
      line_round();
      frame = review2_put(0, 0, proto, 1'b1);
      tlast = line_base + random_beats(proto);
      hb_read_at(env.feed_reg(f, FEED_STATUS), tlast + HB_SETTLE, status, round);
      note($sformatf("%s: FEED_STATUS %s %0d cycles after the tlast", round,
                     hb_status_text(status), HB_SETTLE));
      if (status[STATUS_STARTED_BIT] || status[STATUS_HEAD_LOCK_BIT] ||
          status[STATUS_TAIL_LOCK_BIT] || !status[STATUS_ENABLED_BIT])
        fail($sformatf("%s: FEED_STATUS %s after the END bad, expected STARTED and both locks clear",
                       round, hb_status_text(status)));
      hb_read64(env.feed_reg(f, FEED_SESSION), value);
      if (value != session_before)
        fail($sformatf("%s: FEED_SESSION reads %h after the END bad, expected %h", round, value,
                       session_before));
      hb_read64(env.feed_reg(f, FEED_EXPECTED), value);
      if (value != expected_before)
        fail($sformatf("%s: FEED_EXPECTED reads %0d after the END bad, expected %0d", round, value,
                       expected_before));
      if (frame.last_cycle != tlast)
        fail($sformatf("%s: stimulus: tlast at %0d, wanted %0d", round, frame.last_cycle, tlast));
    end

    round = "review_hb3 good frame";
    line_round();
    proto = review2_frame(f, 64'h57, 700, 3);
    void'(review2_put(0, 0, proto));
    tlast = line_base + random_beats(proto);
    hb_wait_started(round, f, tlast + 2, tlast + HB_SETTLE, status);
    if (!status[STATUS_STARTED_BIT])
      fail($sformatf("%s: FEED_STATUS %s after the END good, expected STARTED", round,
                     hb_status_text(status)));
    hb_read64(env.feed_reg(f, FEED_SESSION), value);
    if (value != 64'h57)
      fail($sformatf("%s: FEED_SESSION reads %h, expected 57", round, value));
    hb_read64(env.feed_reg(f, FEED_EXPECTED), value);
    if (value != 703) fail($sformatf("%s: FEED_EXPECTED reads %0d, expected 703", round, value));
    env.drain(500, 20000);
    hb_expect_records("review_hb3", f, from, "M600 M601 M602 E600b M700 M701 M702 E700g");
    hb_line_check("review_hb3", 0, start_a, line_counts_t'{3, 0, 0, 2, 0});
    finish_checks();
  endtask

  // HB-4. QUOTA_KIB 0, so every reservation is refused. Feed 0 in session S1 has delivered
  // [47,50) cut through, so N = F = D = 50 with nothing buffered, no hole and the output idle.
  // Line A's heartbeat of the newer S2 at 1, padded to 1,514 bytes, is decided first and
  // refused, and it changes the session at its END good in cycle E. Line B's [1,4) of S2 has its
  // word 7 while the heartbeat arrives, so it waits for that END. FEED_CTRL clearing ENABLE has
  // its access phase in E+1. B's frame is then either still deferred when the access phase ends,
  // or in order behind the SES record on its way with nothing buffered, which it must wait for
  // before it is decided again. Either way it is dropped without being counted, and the feed's
  // records after [47,50) are the SES record alone.
  task automatic test_review_hb4();
    int f = HB_FEED;
    u64_t old_session = FAULT_SESSION + u64_t'(f);
    u64_t new_session = old_session + REVIEW2_NEWER;
    longint expected[] = new[REFUSE_COUNTERS];
    longint beat_start = 200;
    longint e;
    longint value;
    logic [31:0] status;
    jfh_frame beat_proto;
    jfh_frame heartbeat;
    jfh_frame copy;
    line_counts_t start_a;
    line_counts_t start_b;
    int from;
    int errors_at_start = errors;
    string round = "review_hb4";

    refuse_setup(0);
    random_session[f] = old_session;
    fault_publish(f, 47, 3, 20, 1'b0);
    review2_publish(f, new_session, 1, 3, 20);
    refuse_hold();
    line_read_counts(0, start_a);
    line_read_counts(1, start_b);
    refuse_poll_hold = 1'b0;
    refuse_round_begin();
    from = refuse_first_record[0];

    void'(fault_put(0, 0, fault_frame(f, 47, 3)));
    beat_proto = hb_heartbeat(f, new_session, 1, HB_PADDED_BYTES);
    heartbeat = review2_put(0, beat_start, beat_proto);
    copy = review2_put(1, beat_start + 40, review2_frame(f, new_session, 1, 3));
    e = line_base + refuse_tlast(beat_start, beat_proto);

    until_cycle(e - 20);
    refuse_hold();
    review2_feed_write_at(f, 1'b0, e + 1, round);
    refuse_poll_hold = 1'b0;

    env.drain(1200, 40000);
    repeat (REFUSE_DELAY + 20) @(negedge env.vif.clk);
    refuse_hold();
    if (heartbeat.last_cycle != e || copy.word7_cycle >= e || copy.word7_cycle <= heartbeat.word7_cycle)
      fail($sformatf("%s: stimulus: heartbeat word 7 %0d tlast %0d, B's word 7 %0d, E wanted %0d",
                     round, heartbeat.word7_cycle, heartbeat.last_cycle, copy.word7_cycle, e));
    if (!heartbeat.overflow) fail($sformatf("%s: the heartbeat was not refused", round));
    hb_expect_records(round, f, from, $sformatf("M47 M48 M49 E47g S%h", new_session));
    expected = '{0, 0, 0, 0, 1, 0, 0};
    for (int c = 0; c < REFUSE_COUNTERS; c++) begin
      env.read_counter(refuse_counter_addr(f, c), value);
      if (value - refuse_start_counts[f][refuse_counter_name(c)] != expected[c])
        fail($sformatf("%s: %s +%0d, expected +%0d", round, refuse_counter_name(c),
                       value - refuse_start_counts[f][refuse_counter_name(c)], expected[c]));
    end
    hb_line_check(round, 0, start_a, line_counts_t'{2, 0, 0, 0, 0});
    hb_line_check(round, 1, start_b, line_counts_t'{1, 0, 0, 0, 0});
    env.feed_status(f, status);
    if (status[STATUS_BUSY_BIT] || status[STATUS_ENABLED_BIT])
      fail($sformatf("%s: FEED_STATUS %s at rest after the disable", round, hb_status_text(status)));
    refuse_poll_hold = 1'b0;
    refuse_count(round, errors_at_start);
    refuse_finish(round);
  endtask

  task automatic run_reviewhb(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "review_hb1": test_review_hb1();
      "review_hb2": test_review_hb2();
      "review_hb3": test_review_hb3();
      "review_hb4": test_review_hb4();
      default: handled = 1'b0;
    endcase
  endtask
