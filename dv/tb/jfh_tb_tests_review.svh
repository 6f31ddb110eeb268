  // delivered stream of one feed: committed sequences, G<first>+<count> and S
  function automatic string review_stream(int f, int p);
    string text = "";
    jfh_record frame_records[$];
    foreach (env.outs[p].records[i]) begin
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
    return text.substr(1, text.len() - 1);
  endfunction

  function automatic string review_range(longint first, longint last);
    string text = "";
    for (longint seq = first; seq < last; seq++) text = {text, $sformatf(" %0d", seq)};
    return text.substr(1, text.len() - 1);
  endfunction

  function automatic void review_expect_stream(int f, string expected);
    string observed = review_stream(f, env.model.feed_setup[f].pair);
    note($sformatf("feed %0d stream: %s", f, observed));
    if (observed != expected)
      fail($sformatf("feed %0d stream is [%s], expected [%s]", f, observed, expected));
  endfunction

  // line of the ingress frame that a delivered MSG record came from
  function automatic int review_source_line(int f, longint seq);
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      jfh_frame  frame;
      if (int'(record.user.feed) != f || record.user.kind != REC_MSG || record.user.seq != seq)
        continue;
      frame = env.board.find(record.user.timestamp, f, seq, 1'b0);
      if (frame != null) return frame.line;
    end
    return -1;
  endfunction

  // line of the ingress frame that each committed sequence of a feed came from
  function automatic void review_committed_lines(int f, ref int lines[longint]);
    jfh_record frame_records[$];
    int p = env.model.feed_setup[f].pair;
    foreach (env.outs[p].records[i]) begin
      jfh_record record = env.outs[p].records[i];
      if (int'(record.user.feed) != f) continue;
      if (record.user.kind == REC_MSG) frame_records.push_back(record);
      if (record.user.kind != REC_END) continue;
      if (record.user.good) begin
        foreach (frame_records[j]) begin
          jfh_frame frame = env.board.find(
              frame_records[j].user.timestamp, f, frame_records[j].user.seq, 1'b0);
          lines[longint'(frame_records[j].user.seq)] = (frame == null) ? -1 : frame.line;
        end
      end
      frame_records.delete();
    end
  endfunction

  task automatic review_expect_register(logic [ADDR_W-1:0] addr, longint expected, string name);
    longint value;
    env.read_counter(addr, value);
    if (value != expected) fail($sformatf("%s reads %0d, expected %0d", name, value, expected));
  endtask

  task automatic review_start(string name, bit answer, longint round_trip = 200);
    setup(name);
    env.server.answer = answer;
    env.server.round_trip = round_trip;
    start_traffic();
  endtask

  // the fill of [10,12) lands while A's append [20,30) is in flight and then ends bad
  task automatic test_review_sr1();
    longint   start;
    jfh_frame append;
    jfh_frame fill;
    review_start("review_sr1", 1'b1, 200);
    start = cycle;
    loose_pair[0] = 1'b1;
    until_cycle(start + 290);
    env.outs[0].stall_left = 500;
    env.drain(3000, 200000);
    finish_checks();
    review_expect_stream(0, review_range(1, 35));
    foreach (env.ingress_log[i]) begin
      jfh_frame frame = env.ingress_log[i];
      if (frame.line == 0 && frame.kind == FRAME_COUNTED && frame.seq == 20) append = frame;
      if (frame.line == REC_LINE && frame.kind == FRAME_COUNTED && fill == null) fill = frame;
    end
    if (append == null || fill == null) fail("sr1: the append or the fill was not seen");
    else if (fill.word7_cycle < append.first_cycle || fill.word7_cycle > append.last_cycle)
      fail($sformatf(
           "sr1: fill header at cycle %0d, outside A's append [%0d, %0d]",
           fill.word7_cycle,
           append.first_cycle,
           append.last_cycle
           ));
    if (review_source_line(0, 20) != 1) fail("sr1: [20,30) was not delivered from B's copy");
  endtask

  // three holes with a hole FIFO of two
  task automatic test_review_sr2(string name, bit answer);
    longint review_lost_seqs[3] = '{10, 20, 30};
    review_start(name, answer, 300);
    env.drain(20000, 2000000);
    finish_checks(answer);
    if (answer) begin
      review_expect_stream(0, review_range(1, 45));
      foreach (review_lost_seqs[k])
      if (review_source_line(0, review_lost_seqs[k]) != REC_LINE)
        fail($sformatf("sr2: %0d was not filled from the recovery line", review_lost_seqs[k]));
    end else begin
      review_expect_stream(0, {
                           review_range(1, 10),
                           " G10+1 ",
                           review_range(11, 20),
                           " G20+1 ",
                           review_range(21, 30),
                           " G30+1 ",
                           review_range(31, 45)
                           });
    end
    review_expect_register(env.feed_reg(0, FEED_LOST), answer ? 0 : 3, "feed 0 lost");
  endtask

  task automatic test_review_sr3();
    review_start("review_sr3", 1'b1, 200);
    env.drain(3000, 200000);
    finish_checks();
    review_expect_stream(0, review_range(1, 18));
    if (review_source_line(0, 10) != REC_LINE) fail("sr3: 10 was not delivered from the fill");
  endtask

  task automatic test_review_sr4();
    review_start("review_sr4", 1'b1, 200);
    env.drain(3000, 400000);
    finish_checks();
    review_expect_stream(0, review_range(1, 24));
    review_expect_stream(1, review_range(1, 20));
    if (review_source_line(0, 10) != 1) fail("sr4: 10 was not delivered from B's copy");
    if (review_source_line(0, 12) != REC_LINE) fail("sr4: 12 was not delivered from the fill");
  endtask

  task automatic test_review_sr5();
    longint start;
    review_start("review_sr5", 1'b0);
    start = cycle;
    loose_pair[0] = 1'b1;
    until_cycle(start + 150);
    env.outs[0].stall_left = 4000;
    while (env.outs[0].stall_left > 0) @(negedge env.vif.clk);
    env.drain(3000, 400000);
    finish_checks(1'b0);
    review_expect_stream(0, {review_range(1, 10), " G10+2 ", review_range(12, 24)});
  endtask

  // every A frame aborts, so every range must land from B's copy, cut through or buffered
  task automatic test_review_sr6(string name, string case_name, longint stall_cycles = 0);
    int frames = 0;
    int lines[longint];
    review_start(case_name, 1'b0);
    if (stall_cycles > 0) begin
      loose_pair[0] = 1'b1;
      repeat (60) @(negedge env.vif.clk);
      env.outs[0].stall_left = stall_cycles;
    end
    env.drain(3000, 400000);
    finish_checks();
    review_expect_stream(0, review_range(1, env.model.state[0].expected));
    foreach (env.ingress_log[i]) if (env.ingress_log[i].line == 1) frames++;
    review_expect_register(env.line_reg(1, LINE_OVERFLOWS), 0, "line 1 overflows");
    if (stall_cycles == 0) begin
      review_expect_register(env.line_reg(0, LINE_OVERFLOWS), 0, "line 0 overflows");
      review_expect_register(env.line_reg(0, LINE_FCS_ABORTS), frames, "line 0 fcs aborts");
    end
    review_expect_register(env.feed_reg(0, FEED_GAPS), 0, "feed 0 gaps");
    review_expect_register(env.feed_reg(0, FEED_LOST), 0, "feed 0 lost");
    if (env.server.requests != 0)
      fail($sformatf("%s: %0d requests sent", name, env.server.requests));
    review_committed_lines(0, lines);
    for (longint seq = 1; seq < env.model.state[0].expected; seq++)
      if (!lines.exists(seq) || lines[seq] != 1) begin
        fail($sformatf("%s: sequence %0d was not committed from B's copy", name, seq));
        break;
      end
    note($sformatf("%s: %0d frames of line B delivered", name, frames));
  endtask

  task automatic test_review_model_1();
    review_start("review_model_1", 1'b1, 200);
    env.drain(3000, 200000);
    finish_checks();
    review_expect_stream(0, review_range(1, 11));
    if (env.server.requests != 0) fail($sformatf("%0d requests sent", env.server.requests));
  endtask

  // the response [3,5) must not deliver 4 ahead of the live lines
  task automatic test_review_model_2();
    int line;
    review_start("review_model_2", 1'b0);
    env.drain(3000, 200000);
    finish_checks(1'b0);
    line = review_source_line(0, 4);
    if (line == REC_LINE || line < 0)
      fail($sformatf("model 2: sequence 4 came from line %0d, expected a live line", line));
    if (review_source_line(0, 2) != REC_LINE) fail("model 2: 2 was not delivered from [2,3)");
    if (env.board.next[0] != 8)
      fail($sformatf("model 2: delivery ends before %0d", env.board.next[0]));
  endtask

  task automatic test_review_model_3();
    review_start("review_model_3", 1'b0);
    env.drain(3000, 200000);
    finish_checks();
    review_expect_stream(0, review_range(1, 9));
    if (review_source_line(0, 1) != 1) fail("model 3: sequence 1 was not B's second-session frame");
  endtask

  task automatic test_review_model_4();
    review_start("review_model_4", 1'b0);
    env.drain(3000, 200000);
    finish_checks(1'b0);
    review_expect_stream(0, {review_range(1, 7), " S 1 G2+2 ", review_range(4, 8)});
  endtask

  task automatic test_review_model_5();
    review_start("review_model_5", 1'b0);
    env.drain(3000, 200000);
    finish_checks();
    review_expect_stream(0, review_range(1, env.model.state[0].expected));
  endtask

  task automatic test_review_model_6();
    review_start("review_model_6", 1'b0);
    env.drain(3000, 200000);
    finish_checks();
    review_expect_stream(0, review_range(1, 13));
  endtask

  task automatic test_review_model_7();
    review_start("review_model_7", 1'b0);
    env.drain(3000, 400000);
    finish_checks(1'b0);
    review_expect_stream(0, "1 G2+1 3 G4+1 5 G6+1 7 8 9 10 11");
  endtask

  task automatic run_review(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "review_sr1": test_review_sr1();
      "review_sr2": test_review_sr2(name, 1'b1);
      "review_sr2lost": test_review_sr2(name, 1'b0);
      "review_sr3": test_review_sr3();
      "review_sr4": test_review_sr4();
      "review_sr5": test_review_sr5();
      "review_sr6": test_review_sr6(name, "review_sr6");
      "review_sr6_96": test_review_sr6(name, "review_sr6_96");
      "review_sr6_512": test_review_sr6(name, "review_sr6_512");
      "review_sr6_stall": test_review_sr6(name, "review_sr6", 3000);
      "review_model_1": test_review_model_1();
      "review_model_2": test_review_model_2();
      "review_model_3": test_review_model_3();
      "review_model_4": test_review_model_4();
      "review_model_5": test_review_model_5();
      "review_model_6": test_review_model_6();
      "review_model_7": test_review_model_7();
      default: handled = 1'b0;
    endcase
  endtask
