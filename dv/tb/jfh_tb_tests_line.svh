  // Frames placed from line_base on start at line_base + 1 + their start, so a frame put at start
  // t has its word 7 at line_base + 8 + t.
  longint line_base;
  localparam int LINE_TCI = 'h0123;
  localparam int LINE_COUNTERS = 5;
  // buffered rounds behind one hole
  localparam int LINE_BATCH = 10;

  typedef longint line_counts_t[LINE_COUNTERS];

  function automatic int line_counter_offset(int index);
    case (index)
      0: return LINE_FRAMES;
      1: return LINE_DUPLICATES;
      2: return LINE_TRIMMED;
      3: return LINE_FCS_ABORTS;
      default: return LINE_MALFORMED;
    endcase
  endfunction

  function automatic string line_counter_name(int index);
    case (index)
      0: return "frames";
      1: return "duplicates";
      2: return "trimmed";
      3: return "fcs aborts";
      default: return "malformed";
    endcase
  endfunction

  task automatic line_setup(int pair);
    recovery_setup();
    env.model.feed_setup[RECOVERY_FEED].pair = pair;
    env.configure();
    start_traffic();
  endtask

  // wait for every line to be idle, then start placing frames afresh
  task automatic line_round();
    while (!env.ingress_idle()) until_cycle(cycle + 2);
    until_cycle(cycle + 2);
    line_base = cycle;
    foreach (random_line_free[i]) random_line_free[i] = 0;
  endtask

  function automatic longint line_word7(longint start);
    return line_base + 8 + start;
  endfunction

  // the copy of proto that the line's MAC plays
  function automatic jfh_frame line_put(int line, longint start, jfh_frame proto, bit fcs = 1'b0);
    jfh_frame frame;
    recovery_put(line, start, proto, fcs);
    frame = env.macs[line].queue[$];
    frame.stray = proto.stray;
    return frame;
  endfunction

  function automatic jfh_frame line_tagged(jfh_frame frame);
    jfh_frame with_tag = new();
    with_tag.feed = frame.feed;
    with_tag.id   = frame.id;
    for (int i = 0; i < 12; i++) with_tag.data.push_back(frame.data[i]);
    put16(with_tag.data, 'h8100);
    put16(with_tag.data, LINE_TCI);
    for (int i = 12; i < frame.data.size(); i++) with_tag.data.push_back(frame.data[i]);
    return with_tag;
  endfunction

  // The frame cut after size bytes. The lanes of its last beat past the cut carry random bytes,
  // or the bytes that the whole frame has there, so that a lane that tkeep leaves out shows.
  function automatic jfh_frame line_cut(jfh_frame frame, int size, bit wire_stray);
    jfh_frame cut = new();
    cut.feed = frame.feed;
    cut.id   = frame.id;
    for (int i = 0; i < size; i++) cut.data.push_back(frame.data[i]);
    for (int i = size; i % KEEP_W != 0; i++) begin
      cut.stray.push_back((wire_stray && i < frame.data.size()) ? frame.data[i] : 8'($urandom));
    end
    return cut;
  endfunction

  function automatic int line_area_offset(bit with_tag);
    return with_tag ? 66 : 62;
  endfunction

  // FEED_CTRL of the feed written with its access phase in cycle access
  task automatic line_ctrl_at(bit enable, longint access, string round);
    jfh_feed_setup feed_cfg = env.model.feed_setup[RECOVERY_FEED];
    if (cycle >= access - 2)
      fail($sformatf("%s: the FEED_CTRL access wanted at %0d can no longer be placed", round, access
           ));
    until_cycle(access - 1);
    env.apb.write(env.feed_reg(RECOVERY_FEED, FEED_CTRL), env.feed_ctrl_value(feed_cfg, enable));
    env.feed_written(RECOVERY_FEED, enable);
    if (env.apb.done_cycle != access)
      fail($sformatf(
           "%s: the FEED_CTRL access phase fell in cycle %0d, wanted %0d",
           round,
           env.apb.done_cycle,
           access
           ));
  endtask

  task automatic line_read_counts(int line, output line_counts_t values);
    for (int i = 0; i < LINE_COUNTERS; i++)
      env.read_counter(env.line_reg(line, line_counter_offset(i)), values[i]);
  endtask

  function automatic void line_model_counts(int line, output line_counts_t values);
    values[0] = env.model.line_frames[line];
    values[1] = env.model.line_duplicates[line];
    values[2] = env.model.line_trimmed[line];
    values[3] = env.model.line_fcs_aborts[line];
    values[4] = env.model.line_malformed[line];
  endfunction

  function automatic string line_hex(bytes_t data);
    string text = "";
    foreach (data[i]) text = {text, $sformatf("%02x", data[i])};
    return text;
  endfunction

  // what a round added to a line's counters, against what it added in the model
  function automatic int line_compare(string round, int line, line_counts_t start_counts,
                                      line_counts_t end_counts, line_counts_t model_start,
                                      line_counts_t model_end);
    int differences = 0;
    for (int i = 0; i < LINE_COUNTERS; i++) begin
      longint added = end_counts[i] - start_counts[i];
      longint expected = model_end[i] - model_start[i];
      if (added == expected) continue;
      fail($sformatf(
           "%s: line %0d %s +%0d, model +%0d", round, line, line_counter_name(i), added, expected));
      differences++;
    end
    return differences;
  endfunction

  // MSG and END records of the feed on pair p that came from frame
  function automatic void line_records(int p, jfh_frame frame, ref jfh_record found[$]);
    found.delete();
    foreach (env.outs[p].records[i]) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) != RECOVERY_FEED || record.user.timestamp != frame.timestamp ||
          !(record.user.kind inside {REC_MSG, REC_END}))
        continue;
      found.push_back(record);
    end
  endfunction

  task automatic line_expected_register(string round);
    logic [31:0] low;
    logic [31:0] high;
    u64_t expected = env.model.state[RECOVERY_FEED].expected;
    env.apb.read(env.feed_reg(RECOVERY_FEED, FEED_EXPECTED), low);
    env.apb.read(env.feed_reg(RECOVERY_FEED, FEED_EXPECTED) + 4, high);
    if ({high, low} != expected)
      fail($sformatf("%s: FEED_EXPECTED reads %0d, model %0d", round, {high, low}, expected));
  endtask

  // A matching frame that ends inside word 7, before its count is whole, is malformed and leaves
  // no other trace. Each cut frame is a straddling copy [N-1, N+1) or the in-order [N, N+2), and
  // the lanes past its cut carry the whole frame's bytes or random ones. The good [N, N+2)
  // follows on the same line.
  task automatic test_line_cut_header();
    u64_t s = 1000;
    int   rounds = 0;
    int   failed = 0;
    line_setup(0);
    recovery_publish(s, 2, 20);
    line_round();
    void'(line_put(0, 0, recovery_frame(s, 2, 1'b0)));
    s += 2;
    for (int with_tag = 0; with_tag < 2; with_tag++) begin
      for (int size = 57; size <= (with_tag ? 63 : 59); size++) begin
        for (int shape = 0; shape < 4; shape++) begin
          bit straddle = shape[0];
          bit wire_stray = shape[1];
          jfh_frame whole;
          jfh_frame good;
          jfh_frame cut;
          jfh_record found[$];
          line_counts_t start_counts;
          line_counts_t end_counts;
          line_counts_t model_start;
          line_counts_t model_end;
          string round = $sformatf(
              "cut header: %s frame of %0d bytes, %s [%0d, %0d), %s stray lanes",
              with_tag ? string'("tagged") : string'("untagged"),
              size,
              straddle ? string'("straddling") : string'("in-order"),
              straddle ? s - 1 : s,
              straddle ? s + 1 : s + 2,
              wire_stray ? string'("wire") : string'("random")
          );
          recovery_publish(s, 2, 20);
          whole = recovery_frame(straddle ? s - 1 : s, 2, 1'b0);
          good  = recovery_frame(s, 2, 1'b0);
          if (with_tag) begin
            whole = line_tagged(whole);
            good  = line_tagged(good);
          end
          line_round();
          line_read_counts(0, start_counts);
          line_model_counts(0, model_start);
          line_round();
          cut  = line_put(0, 0, line_cut(whole, size, wire_stray));
          good = line_put(0, 40, good);
          until_cycle(line_base + 40 + random_beats(good) + 120);
          line_read_counts(0, end_counts);
          line_model_counts(0, model_end);
          rounds++;
          if (cut.word7_cycle != line_word7(0) || cut.last_cycle != cut.word7_cycle)
            fail($sformatf("%s: tlast is not in word 7", round));
          line_records(0, cut, found);
          if (found.size() != 0)
            fail($sformatf("%s: %0d records of the cut frame", round, found.size()));
          if (line_compare(
                  round, 0, start_counts, end_counts, model_start, model_end
              ) != 0 || found.size() != 0)
            failed++;
          if (model_end[4] - model_start[4] != 1 || model_end[0] - model_start[0] != 1 ||
              model_end[2] != model_start[2])
            fail($sformatf("%s: the model does not count the cut frame as malformed only", round));
          s += 2;
        end
      end
    end
    env.drain(2000, 100000);
    finish_checks();
    note($sformatf("cut header: %0d of %0d rounds differ", failed, rounds));
  endtask

  // kinds of difference found in the cut rounds, with their counts
  int line_problems[string];

  function automatic void line_problem(ref bit kinds[string], input string kind,
                                       input string message);
    fail(message);
    if (kinds.exists(kind)) return;
    kinds[kind] = 1'b1;
    if (line_problems.exists(kind)) line_problems[kind]++;
    else line_problems[kind] = 1;
    if (line_problems[kind] == 1) note($sformatf("first %s: %s", kind, message));
  endfunction

  // The frame [s, s+4) of four messages, cut in its message area, and its good copy. Cut through,
  // the cut frame leaves its whole messages as on the wire, the cut message's wire bytes followed
  // by zeros and an END bad, or nothing when it may leave no record. Buffered, a frame that ends
  // bad leaves no record.
  function automatic int line_check_cut(string round, jfh_frame cut, jfh_frame good, bit buffered);
    jfh_record found[$];
    jfh_record records[$];
    int messages = cut.message_length.size();
    bit kinds[string];
    string text = "";
    if (cut.kind != FRAME_COUNTED || !cut.framing_error) begin
      fail($sformatf("%s: the model does not take the cut frame as a framing error", round));
      return 1;
    end
    line_records(0, cut, found);
    foreach (found[i]) if (found[i].user.kind == REC_MSG) records.push_back(found[i]);
    if (found.size() == 0) begin
      if (!buffered && !env.model.may_leave_no_record(cut))
        line_problem(kinds, "no record", $sformatf(
                     "%s: no record of the cut frame, expected %0d MSG and END bad", round, messages
                     ));
    end else if (buffered) begin
      line_problem(kinds, "records of a buffered bad frame", $sformatf(
                   "%s: %0d records of a buffered frame that ended bad", round, found.size()));
    end else begin
      if (records.size() > messages)
        line_problem(kinds, "MSG record past the last whole length", $sformatf(
                     "%s: %s, but the frame ends at byte %0d with %0d whole lengths that fit",
                     round,
                     records[messages].describe(),
                     cut.data.size(),
                     messages
                     ));
      if (records.size() < messages)
        line_problem(
            kinds, "started MSG record missing", $sformatf(
            "%s: %0d MSG records of the cut frame, expected %0d", round, records.size(), messages));
      foreach (records[i]) begin
        jfh_record record = records[i];
        bytes_t expected;
        if (i >= messages) break;
        expected = env.model.message_bytes(cut, i);
        if (record.user.seq != cut.seq + u64_t'(i) || int'(record.user.length) != expected.size() ||
            record.data.size() != expected.size()) begin
          line_problem(kinds, "MSG sequence or length", $sformatf(
                       "%s: %s, expected seq %0d length %0d",
                       round,
                       record.describe(),
                       cut.seq + u64_t'(i),
                       expected.size()
                       ));
          continue;
        end
        foreach (expected[j]) begin
          if (record.data[j] == expected[j]) continue;
          if (cut.message_offset[i] + j < cut.data.size())
            line_problem(kinds, "wire byte lost", $sformatf(
                         "%s: %s byte %0d is %02x, on the wire %02x",
                         round,
                         record.describe(),
                         j,
                         record.data[j],
                         expected[j]
                         ));
          else
            line_problem(kinds, "byte past the cut not zero", $sformatf(
                         "%s: %s byte %0d is %02x past the frame's end, expected 00",
                         round,
                         record.describe(),
                         j,
                         record.data[j]
                         ));
          break;
        end
      end
      if (found[$].user.kind != REC_END || found[$].user.good || !found[$].user.framing_error ||
          int'(found[$].user.length) != records.size())
        line_problem(kinds, "END", $sformatf(
                     "%s: %s, expected END bad with framing error", round, found[$].describe()));
    end
    line_records(0, good, found);
    if (found.size() != 5 || found[4].user.kind != REC_END || !found[4].user.good)
      line_problem(
          kinds, "good copy", $sformatf(
          "%s: the good copy left %0d records, expected 4 MSG and END good", round, found.size()));
    else if (found[4].user.buffered != buffered)
      line_problem(kinds, "good copy path", $sformatf(
                   "%s: the good copy's END has buffered %0b", round, found[4].user.buffered));
    foreach (kinds[kind]) text = {text, (text.len() > 0) ? string'(", ") : string'(""), kind};
    if (kinds.size() > 0) note($sformatf("%s: %s", round, text));
    return kinds.size() > 0;
  endfunction

  // Four messages of 13 bytes cut after 1 to 59 bytes of the message area, and of 31 bytes after
  // 1 to 110, untagged and tagged, each followed by its good copy. Cut through, or buffered behind
  // a hole [h, h+1) that line A fills after every ten rounds.
  task automatic test_line_cut_area(bit buffered);
    u64_t s = 1000;
    u64_t hole = 0;
    int rounds = 0;
    int failed = 0;
    int lengths[2] = '{13, 31};
    int limits[2] = '{59, 110};
    jfh_frame cuts[$];
    jfh_frame goods[$];
    string names[$];
    line_setup(0);
    recovery_publish(s, 1, 20);
    line_round();
    void'(line_put(0, 0, recovery_frame(s, 1, 1'b0)));
    s += 1;
    for (int with_tag = 0; with_tag < 2; with_tag++) begin
      foreach (lengths[k]) begin
        for (int area = 1; area <= limits[k]; area++) begin
          jfh_frame good;
          jfh_frame cut;
          bit last;
          if (buffered && cuts.size() == 0) begin
            // the hole that holds the next rounds in the buffer
            hole = s;
            recovery_publish(s, 2, 20);
            line_round();
            void'(line_put(0, 0, recovery_frame(s + 1, 1, 1'b0)));
            s += 2;
          end
          recovery_publish(s, 4, lengths[k]);
          good = recovery_frame(s, 4, 1'b0);
          if (with_tag) good = line_tagged(good);
          line_round();
          // a cut after the first byte of a length field leaves the whole frame's second byte
          // in the next lane, so that a record started from half a length shows
          cut = line_put(0, 0, line_cut(good, line_area_offset(with_tag) + area,
                                        area % (lengths[k] + 2) == 1));
          good = line_put(0, random_beats(cut) + 20, good);
          cuts.push_back(cut);
          goods.push_back(good);
          names.push_back($sformatf(
                          "cut area: %s [%0d, %0d) of %0d-byte messages cut after %0d bytes of %0d",
                          with_tag ? string'("tagged") : string'("untagged"),
                          s,
                          s + 4,
                          lengths[k],
                          area,
                          4 * (lengths[k] + 2)
                          ));
          s += 4;
          last = with_tag == 1 && k == 1 && area == limits[k];
          if (buffered && cuts.size() < LINE_BATCH && !last) continue;
          if (buffered) begin
            line_round();
            void'(line_put(0, 0, recovery_frame(hole, 1, 1'b0)));
          end
          env.drain(300, 20000);
          foreach (cuts[i]) begin
            rounds++;
            failed += line_check_cut(names[i], cuts[i], goods[i], buffered);
          end
          cuts.delete();
          goods.delete();
          names.delete();
        end
      end
    end
    env.drain(2000, 200000);
    finish_checks();
    foreach (line_problems[kind])
      note($sformatf("cut area: %0d rounds with %s", line_problems[kind], kind));
    note($sformatf("cut area: %0d of %0d rounds differ", failed, rounds));
  endtask

  // Feed 0 was last on the old pair and is disabled and idle. FEED_CTRL moves it to the next pair
  // with ENABLE set, its access phase offset cycles before word 7 of a frame on the old pair's
  // line A, whose copy has its word 7 on the new pair's line A one cycle later. Both frames see
  // the new configuration, so the old line ignores its frame and the new line's frame starts the
  // feed.
  task automatic test_line_pair_move();
    int offsets[4] = '{1, 2, 3, 12};
    int old_pair = (NPAIRS > 2) ? 1 : 0;
    int new_pair = old_pair + 1;
    int old_line = 2 * old_pair;
    int new_line = 2 * new_pair;
    jfh_feed_setup feed_cfg = env.model.feed_setup[RECOVERY_FEED];
    u64_t s = 1000;
    int failed = 0;
    line_setup(old_pair);
    foreach (offsets[r]) begin
      jfh_frame moved;
      jfh_frame left;
      jfh_frame taken;
      jfh_record found[$];
      line_counts_t start_counts[2];
      line_counts_t end_counts[2];
      line_counts_t model_start[2];
      line_counts_t model_end[2];
      longint word7;
      int errors_at_start = errors;
      string round = $sformatf(
          "pair move: pair %0d to %0d with ENABLE, access %0d cycles before word 7 of line %0d",
          old_pair,
          new_pair,
          offsets[r],
          old_line
      );

      // the feed runs on the old pair, then goes idle
      if (r > 0) begin
        feed_cfg.pair = old_pair;
        env.enable_feed(RECOVERY_FEED, 1'b1);
      end
      recovery_publish(s, 2, 20);
      line_round();
      void'(line_put(old_line, 0, recovery_frame(s, 2, 1'b0)));
      s += 2;
      line_round();
      until_cycle(cycle + 100);
      env.enable_feed(RECOVERY_FEED, 1'b0);
      env.wait_feed_idle(RECOVERY_FEED, 2000);

      // the move
      line_read_counts(old_line, start_counts[0]);
      line_read_counts(new_line, start_counts[1]);
      line_model_counts(old_line, model_start[0]);
      line_model_counts(new_line, model_start[1]);
      recovery_publish(s, 2, 20);
      moved = recovery_frame(s, 2, 1'b0);
      line_round();
      left = line_put(old_line, 20, moved);
      taken = line_put(new_line, 21, moved);
      word7 = line_word7(20);
      feed_cfg.pair = new_pair;
      line_ctrl_at(1'b1, word7 - offsets[r], round);
      until_cycle(word7 + random_beats(moved) + 150);
      if (left.word7_cycle != word7 || taken.word7_cycle != word7 + 1)
        fail($sformatf(
             "%s: word 7 at %0d and %0d, wanted %0d and %0d",
             round,
             left.word7_cycle,
             taken.word7_cycle,
             word7,
             word7 + 1
             ));
      line_read_counts(old_line, end_counts[0]);
      line_read_counts(new_line, end_counts[1]);
      line_model_counts(old_line, model_end[0]);
      line_model_counts(new_line, model_end[1]);
      void'(line_compare(
          round, old_line, start_counts[0], end_counts[0], model_start[0], model_end[0]
      ));
      void'(line_compare(
          round, new_line, start_counts[1], end_counts[1], model_start[1], model_end[1]
      ));
      if (model_end[0][0] != model_start[0][0] || model_end[1][0] != model_start[1][0] + 1)
        fail($sformatf("%s: the model does not count the frame on line %0d only", round, new_line));
      line_records(old_pair, left, found);
      if (found.size() != 0)
        fail($sformatf("%s: %0d records on pair %0d", round, found.size(), old_pair));
      line_records(new_pair, taken, found);
      if (found.size() != 3 || !found[2].user.good)
        fail($sformatf(
             "%s: line %0d's frame left %0d records on pair %0d, expected 2 MSG and END good",
             round,
             new_line,
             found.size(),
             new_pair
             ));
      line_expected_register(round);
      s += 2;
      if (errors != errors_at_start) failed++;

      env.enable_feed(RECOVERY_FEED, 1'b0);
      env.wait_feed_idle(RECOVERY_FEED, 2000);
    end
    env.drain(2000, 100000);
    finish_checks();
    note($sformatf("pair move: %0d of %0d rounds differ", failed, $size(offsets)));
  endtask

  // shapes of line A's frame against line B's [s, s+3)
  localparam int LINE_COPY = 0;
  localparam int LINE_COPY_OF_BAD = 1;
  localparam int LINE_BAD_COPY = 2;
  localparam int LINE_NEXT = 3;
  localparam int LINE_DEFERRED = 4;

  function automatic string line_shape_name(int shape);
    case (shape)
      LINE_COPY: return "copy";
      LINE_COPY_OF_BAD: return "copy of a bad B";
      LINE_BAD_COPY: return "bad copy";
      LINE_NEXT: return "next range";
      default: return "copy deferred behind B";
    endcase
  endfunction

  // Line B carries [s, s+3), and line A's frame is a copy of it (B good, B with an FCS error, or
  // A's copy with an FCS error) or the next range [s+3, s+6), with its word 7 gap cycles after
  // B's tlast. FEED_CTRL clears ENABLE with its access phase delay cycles after A's word 7. A's
  // frame is decided at its word 7 with the old enable, and a frame that it delivers ends before
  // the disable's drain does. In the deferred shape B's messages are long and A's word 7 comes gap
  // cycles after B's, so A's copy is still deferred when the access phase ends and is dropped.
  task automatic line_disable_round(int shape, int gap, int delay, ref u64_t s, ref int failed);
    bit deferred = shape == LINE_DEFERRED;
    jfh_frame b_frame;
    jfh_frame a_frame;
    jfh_frame b_proto;
    jfh_frame a_proto;
    jfh_record found[$];
    line_counts_t start_counts[2];
    line_counts_t end_counts[2];
    line_counts_t model_start[2];
    line_counts_t model_end[2];
    longint b_start = 10;
    longint a_start;
    longint idle_read;
    logic [31:0] status;
    int errors_at_start = errors;
    string round = $sformatf(
        "disable: A's %s with word 7 %0d cycles after B's %s, access %0d cycles after it",
        line_shape_name(
            shape
        ),
        gap,
        deferred ? string'("word 7") : string'("tlast"),
        delay
    );

    // a started feed
    if (!env.model.feed_setup[RECOVERY_FEED].enable) env.enable_feed(RECOVERY_FEED, 1'b1);
    recovery_publish(s, 2, 20);
    line_round();
    void'(line_put(0, 0, recovery_frame(s, 2, 1'b0)));
    void'(line_put(1, 4, recovery_frame(s, 2, 1'b0)));
    s += 2;
    line_round();
    until_cycle(cycle + 100);

    line_read_counts(0, start_counts[0]);
    line_read_counts(1, start_counts[1]);
    line_model_counts(0, model_start[0]);
    line_model_counts(1, model_start[1]);
    recovery_publish(s, 3, deferred ? 200 : 20);
    recovery_publish(s + 3, 3, 20);
    b_proto = recovery_frame(s, 3, 1'b0);
    a_proto = (shape == LINE_NEXT) ? recovery_frame(s + 3, 3, 1'b0) : b_proto;
    line_round();
    b_frame = line_put(1, b_start, b_proto, shape == LINE_COPY_OF_BAD);
    a_start = deferred ? b_start + gap : b_start + random_beats(b_proto) - 1 + gap - 7;
    a_frame = line_put(0, a_start, a_proto, shape == LINE_BAD_COPY);
    line_ctrl_at(1'b0, line_word7(a_start) + delay, round);

    // the disable's drain
    do begin
      env.feed_status(RECOVERY_FEED, status);
      idle_read = env.apb.setup_cycle;
    end while (status[STATUS_BUSY_BIT] && cycle < line_base + 3000);
    if (status[STATUS_BUSY_BIT]) fail($sformatf("%s: still busy", round));
    while (!env.ingress_idle()) until_cycle(cycle + 2);
    until_cycle(cycle + 100);
    if (a_frame.word7_cycle != (deferred ? b_frame.word7_cycle : b_frame.last_cycle) + gap ||
        a_frame.word7_cycle != line_word7(
            a_start
        ) || deferred && b_frame.last_cycle <= line_word7(
            a_start
        ) + delay)
      fail($sformatf(
           "%s: B's word 7 at %0d and tlast at %0d, A's word 7 at %0d",
           round,
           b_frame.word7_cycle,
           b_frame.last_cycle,
           a_frame.word7_cycle
           ));

    line_read_counts(0, end_counts[0]);
    line_read_counts(1, end_counts[1]);
    line_model_counts(0, model_end[0]);
    line_model_counts(1, model_end[1]);
    void'(line_compare(round, 0, start_counts[0], end_counts[0], model_start[0], model_end[0]));
    void'(line_compare(round, 1, start_counts[1], end_counts[1], model_start[1], model_end[1]));
    if (deferred && a_frame.decision != DECIDE_DISABLED)
      fail($sformatf("%s: the model decides A's frame %s", round, a_frame.decision.name()));
    line_records(0, a_frame, found);
    if (a_frame.good() && a_frame.decision inside {DECIDE_IN_ORDER, DECIDE_NEW}) begin
      if (found.size() != 4 || !found[3].user.good)
        fail($sformatf(
             "%s: A's frame is %s in the model and left %0d records, expected 3 MSG and END good",
             round,
             a_frame.decision.name(),
             found.size()
             ));
      else if (found[3].last_cycle >= idle_read)
        fail($sformatf(
             "%s: A's END left in cycle %0d, and BUSY read clear from %0d",
             round,
             found[3].last_cycle,
             idle_read
             ));
    end else if (found.size() != 0) begin
      fail($sformatf(
           "%s: A's frame is %s in the model and left %0d records",
           round,
           a_frame.decision.name(),
           found.size()
           ));
    end
    line_expected_register(round);
    note($sformatf(
         "%s: A's frame %s in the model, N %0d",
         round,
         a_frame.decision.name(),
         env.model.state[RECOVERY_FEED].expected
         ));
    s += 6;
    if (errors != errors_at_start) failed++;
  endtask

  task automatic test_line_disable_decided();
    int gaps[9] = '{1, 1, 1, 1, 20, 20, 20, 20, 1};
    int delays[9] = '{0, 1, 2, 3, 0, 1, 2, 3, 30};
    u64_t s = 1000;
    int rounds = 0;
    int failed = 0;
    line_setup(0);
    for (int shape = LINE_COPY; shape <= LINE_NEXT; shape++) begin
      foreach (gaps[g]) begin
        line_disable_round(shape, gaps[g], delays[g], s, failed);
        rounds++;
      end
    end
    for (int delay = 0; delay < 4; delay++) begin
      line_disable_round(LINE_DEFERRED, 10, delay, s, failed);
      rounds++;
    end
    env.drain(2000, 100000);
    finish_checks();
    note($sformatf("disable: %0d of %0d rounds differ", failed, rounds));
  endtask

  task automatic run_line(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "line_cut_header": test_line_cut_header();
      "line_cut_area": test_line_cut_area(1'b0);
      "line_cut_area_buffered": test_line_cut_area(1'b1);
      "line_pair_move", "line_pair_move_large": test_line_pair_move();
      "line_disable_decided": test_line_disable_decided();
      default: handled = 1'b0;
    endcase
  endtask
