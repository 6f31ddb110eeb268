  // cut-through latency per A/B skew, both lines active
  task automatic test_hazard_latency();
    longint skew_of[u64_t];
    longint b_word7[u64_t];
    jfh_frame a_frames[$];
    int behind = 0;
    longint worst[16];
    int measured[16];
    int buffered = 0;
    bit first_of_frame = 1'b1;
    setup("hazard_latency");
    env.board.measure_latency = 1'b1;
    start_traffic();
    env.drain(3000, 1000000);
    finish_checks();

    foreach (env.ingress_log[i]) begin
      jfh_frame a = env.ingress_log[i];
      if (a.line != 0 || a.kind != FRAME_COUNTED) continue;
      foreach (env.ingress_log[j]) begin
        jfh_frame b = env.ingress_log[j];
        if (b.line == 1 && b.kind == FRAME_COUNTED && b.seq == a.seq) begin
          skew_of[a.seq] = b.first_cycle - a.first_cycle;
          b_word7[a.seq] = b.word7_cycle;
          break;
        end
      end
      a_frames.push_back(a);
    end

    // A's next header one or two cycles after B's decision on the frame before
    for (int i = 0; i + 1 < a_frames.size(); i++) begin
      longint distance;
      if (!b_word7.exists(a_frames[i].seq)) continue;
      distance = a_frames[i+1].word7_cycle - b_word7[a_frames[i].seq];
      if (distance == 1 || distance == 2) behind++;
    end
    note($sformatf("latency: %0d A headers one or two cycles after B's decision", behind));
    if (behind == 0) fail("latency: no A header came one or two cycles after a B decision");

    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      if (record.user.kind != REC_MSG) begin
        first_of_frame = 1'b1;
        continue;
      end
      if (first_of_frame) begin
        jfh_frame frame = env.board.find(record.user.timestamp, 0, record.user.seq, 1'b0);
        if (record.user.buffered) buffered++;
        else if (frame != null && skew_of.exists(frame.seq)) begin
          longint skew = skew_of[frame.seq];
          longint latency = record.first_cycle - frame.word7_cycle;
          if (skew >= 0 && skew < 16) begin
            measured[skew]++;
            if (latency > worst[skew]) worst[skew] = latency;
          end
        end
      end
      first_of_frame = 1'b0;
    end

    for (int skew = 0; skew < 16; skew++) begin
      note($sformatf(
           "latency: skew %0d, %0d frames, maximum %0d cycles", skew, measured[skew], worst[skew]));
      if (measured[skew] == 0) fail($sformatf("latency: no frame measured at skew %0d", skew));
      if (worst[skew] > 6)
        fail($sformatf("latency: %0d cycles at skew %0d, limit 6", worst[skew], skew));
    end
    note($sformatf(
         "latency: %0d frames measured, maximum %0d cycles, %0d in-order frames buffered",
         env.board.latency_count,
         env.board.latency_max,
         buffered
         ));
    if (buffered > 0)
      fail($sformatf("latency: %0d in-order frames were buffered behind an idle output", buffered));
  endtask

  // line of the ingress frame of the last committed MSG record that carries seq
  function automatic int hazard_committed_line(int f, longint seq);
    jfh_record frame_records[$];
    int line = -1;
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      if (int'(record.user.feed) != f) continue;
      if (record.user.kind == REC_MSG) frame_records.push_back(record);
      if (record.user.kind != REC_END) continue;
      if (record.user.good) begin
        foreach (frame_records[j]) begin
          jfh_frame source;
          if (frame_records[j].user.seq != seq) continue;
          source = env.board.find(frame_records[j].user.timestamp, f, seq, 1'b0);
          if (source != null) line = source.line;
        end
      end
      frame_records.delete();
    end
    return line;
  endfunction

  // a fill of the hole that an in-flight append opened waits for that append to end
  task automatic test_hazard_tail();
    review_start("hazard_tail", 1'b0);
    env.drain(3000, 400000);
    finish_checks();
    review_expect_stream(0, review_range(90, 165));

    // B's copy of the aborted frame is decided while A's append is still arriving
    for (longint seq = 100; seq < 160; seq += 20) begin
      jfh_frame append;
      jfh_frame copy;
      foreach (env.ingress_log[i]) begin
        jfh_frame frame = env.ingress_log[i];
        if (frame.kind != FRAME_COUNTED) continue;
        if (frame.line == 0 && frame.seq == seq + 10 && append == null) append = frame;
        if (frame.line == 1 && frame.seq == seq && copy == null) copy = frame;
      end
      if (append == null || copy == null) fail($sformatf("tail: round %0d not seen", seq));
      else if (copy.word7_cycle <= append.word7_cycle || copy.word7_cycle >= append.last_cycle)
        fail($sformatf(
             "tail: B's [%0d, %0d) decided at %0d, outside A's append [%0d, %0d]",
             seq,
             seq + 10,
             copy.word7_cycle,
             append.word7_cycle,
             append.last_cycle
             ));
    end
    for (longint seq = 100; seq < 160; seq += 20)
      if (hazard_committed_line(0, seq) != 1)
        fail($sformatf("tail: [%0d, %0d) was not delivered from B's copy", seq, seq + 10));
  endtask

  // a quota refusal while the recovery fill [100,110) holds the head lock
  task automatic test_hazard_quota(string name, bit fill_bad);
    longint overflows;
    longint expected_end;
    review_start(name, 1'b1, 2500);
    loose_pair[0] = 1'b1;
    monitor_recovery();

    // the refusal must have happened by the end of the fill
    while (1) begin
      bit seen = 1'b0;
      @(negedge env.vif.clk);
      foreach (env.ingress_log[i])
        if (env.ingress_log[i].line == REC_LINE && env.ingress_log[i].seq == 100) seen = 1'b1;
      if (seen || cycle > 20000) break;
    end
    env.read_counter(env.line_reg(0, LINE_OVERFLOWS), overflows);
    note($sformatf("quota: line 0 overflows %0d when the fill ended", overflows));
    if (overflows == 0) fail("quota: no frame was refused while the fill was in flight");

    env.drain(20000, 2000000);
    monitor_on = 1'b0;
    finish_checks(!fill_bad);
    expected_end = env.model.state[0].expected;
    if (fill_bad) begin
      review_expect_stream(0, {
                           review_range(90, 100), " G100+10 ", review_range(110, expected_end)
                           });
    end else begin
      review_expect_stream(0, review_range(90, expected_end));
    end
    review_expect_register(env.feed_reg(0, FEED_LOST), fill_bad ? 1 : 0, "feed 0 lost");
  endtask

  // a loss of the old epoch falls due while the session change holds both locks
  task automatic test_hazard_epoch(string name, bit answer);
    jfh_frame change;
    longint due;
    review_start("hazard_epoch", answer, 300);
    monitor_recovery();
    env.drain(5000, 400000);
    monitor_on = 1'b0;
    finish_checks(1'b0);
    review_expect_stream(0, {
                         review_range(1, 10),
                         answer ? " 10 11 " : " G10+2 ",
                         review_range(12, 20),
                         " S ",
                         review_range(1, env.model.state[0].expected)
                         });
    if (hazard_committed_line(0, 1) != 1) fail("epoch: [1,6) of the new session was not B's copy");
    if (answer) return;
    foreach (env.ingress_log[i]) begin
      jfh_frame frame = env.ingress_log[i];
      if (frame.line == 0 && frame.kind == FRAME_COUNTED && frame.seq == 6 && frame.good())
        change = frame;
    end
    if (change == null || request_at[0].size() == 0) begin
      fail("epoch: the session change or the old epoch's request was not seen");
      return;
    end
    due = request_at[0][0] + 8 + 1000;
    note($sformatf(
         "epoch: old loss due near cycle %0d, session change decided %0d, ended %0d",
         due,
         change.word7_cycle,
         change.last_cycle
         ));
    if (due < change.word7_cycle + 10 || due > change.last_cycle - 10)
      fail("epoch: the old epoch's loss did not fall due while the session change was in flight");
  endtask

  // S2 and S3 arrive while S1 is still buffered behind a stalled output
  task automatic test_hazard_sessions();
    longint start;
    review_start("hazard_sessions", 1'b1, 300);
    start = cycle;
    until_cycle(start + 300);
    env.outs[0].stall_left = 2000;
    env.drain(5000, 400000);
    finish_checks();
    review_expect_stream(0, {review_range(1, 17), " S ", review_range(1, 7), " S ", review_range(
                         1, 16)});
    if (env.board.ses_records[0] != 2)
      fail($sformatf("sessions: %0d SES records, expected 2", env.board.ses_records[0]));

    // the refused change leaves S3's first sequences to recovery
    for (longint seq = 1; seq < 10; seq += 3)
      if (hazard_committed_line(0, seq) != REC_LINE)
        fail($sformatf(
             "sessions: S3 sequence %0d came from line %0d, expected the recovery line",
             seq,
             hazard_committed_line(
                 0, seq
             )
             ));
    foreach (env.outs[0].records[i]) begin
      jfh_record record = env.outs[0].records[i];
      jfh_frame  source;
      if (record.user.kind == REC_SES) note($sformatf("sessions: %s", record.describe()));
      if (record.user.kind != REC_END) continue;
      source = env.board.find(record.user.timestamp, 0, record.user.seq, 1'b1);
      if (source != null)
        note($sformatf(
             "sessions: END at %0d of %s session %h, ingress %0d to %0d",
             record.last_cycle,
             source.describe(),
             source.session,
             source.first_cycle,
             source.last_cycle
             ));
    end
  endtask

  // stalls of pair 1 by line and frame id, and the cycles at which each line's duplicates rose
  longint stall_from[int];
  longint stall_until[int];
  longint duplicate_seen[4][$];
  // the forks read a class member, because they would keep their own copy of a task's variable
  bit watching;

  // Each feed's opener line loses [h, h+2), and its next frame [h+2, h+7), which opens that hole,
  // ends bad. The offset of the other line's copy of [h, h+2) is measured from the bad frame's
  // tlast to the copy's word 7. It runs from -3 to 15 cycles in each of four phases, so the
  // copy's word 7, and also its first beat, come 0 to 8 cycles after the tlast, and the copy is
  // decided around the END bad that reverts the feed. Line A opens the holes in phases 1 and 3
  // and line B in phases 2 and 4. In phases 3 and 4 both lines have lost [s, s+2) before them,
  // which the server fills only after the last round, so every frame is appended behind that
  // head gap. Feed 0 runs on pair 0 with its output ready, and feed 1 on pair 1, whose output is
  // held low from the first beat of every bad frame to 60 cycles after its tlast.
  task automatic test_abort_hole_copy();
    int rounds = 19;
    int phases = 4;
    watching = 1'b1;
    review_start("abort_hole_copy", 1'b1, 12000);
    fork
      while (watching) begin
        jfh_frame current;
        @(negedge env.vif.clk);
        for (int line = 2; line < 4; line++) begin
          current = env.macs[line].current;
          if (current != null && current.fcs && !stall_from.exists(line * 100000 + current.id))
          begin
            env.outs[1].stall_left = (current.data.size() + 7) / 8 + 60;
            stall_from[line*100000+current.id] = cycle;
            stall_until[line*100000+current.id] = cycle + env.outs[1].stall_left;
          end
        end
      end
      begin
        logic [31:0] seen[4] = '{default: '0};
        while (watching) begin
          for (int line = 0; line < 4; line++) begin
            logic [31:0] value;
            env.apb.read(env.line_reg(line, LINE_DUPLICATES), value);
            for (logic [31:0] count = seen[line]; count < value; count++)
              duplicate_seen[line].push_back(cycle);
            seen[line] = value;
          end
        end
      end
    join_none
    env.drain(20000, 2000000);
    watching = 1'b0;
    repeat (20) @(negedge env.vif.clk);
    finish_checks();
    check_status_idle();
    if (env.server.requests != 2)
      fail($sformatf("abort hole: %0d requests, expected one per feed", env.server.requests));

    for (int f = 0; f < 2; f++) begin
      int lines[longint];
      int round = 0;
      longint last_bad = 0;
      jfh_frame fill;
      review_expect_stream(f, review_range(1000, 1000 + phases * rounds * 11 + 5));
      review_committed_lines(f, lines);
      foreach (env.ingress_log[i]) begin
        jfh_frame bad = env.ingress_log[i];
        jfh_frame copy;
        int opener;
        int offset;
        int key;
        if (bad.kind == FRAME_COUNTED && bad.feed == f && bad.line == REC_LINE && fill == null)
          fill = bad;
        if (bad.kind != FRAME_COUNTED || bad.feed != f || !bad.fcs_error) continue;
        opener = 2 * f + (round / rounds) % 2;
        offset = round % rounds - 3;
        round++;
        last_bad = bad.last_cycle;
        if (bad.line != opener) begin
          fail($sformatf("abort hole: %s is not the bad frame of round %0d", bad.describe(),
                         round));
          continue;
        end
        foreach (env.ingress_log[j]) begin
          jfh_frame frame = env.ingress_log[j];
          if (frame.kind == FRAME_COUNTED && frame.feed == f && frame.line == (opener ^ 1) &&
              frame.seq == bad.seq - 2)
            copy = frame;
        end
        if (copy == null) begin
          fail($sformatf("abort hole: no copy of the hole before %s", bad.describe()));
          continue;
        end
        note($sformatf(
             "abort hole: feed %0d, %s ends at %0d, copy %s word 7 at %0d",
             f,
             bad.describe(),
             bad.last_cycle,
             copy.describe(),
             copy.word7_cycle
             ));
        if (copy.word7_cycle - bad.last_cycle != offset)
          fail($sformatf(
               "abort hole: the copy's word 7 is %0d cycles after the bad tlast, expected %0d",
               copy.word7_cycle - bad.last_cycle,
               offset
               ));
        // a counter read sees a decision a few cycles after it, and the lines are read in turn
        begin
          longint from = (copy.word7_cycle < bad.last_cycle ? copy.word7_cycle : bad.last_cycle) - 2;
          longint upto = (copy.word7_cycle > bad.last_cycle ? copy.word7_cycle : bad.last_cycle) + 30;
          foreach (duplicate_seen[copy.line][d])
            if (duplicate_seen[copy.line][d] >= from && duplicate_seen[copy.line][d] <= upto)
              fail($sformatf(
                   "abort hole: feed %0d, phase %0d, %s with word 7 %0d cycles after the bad tlast was counted as a duplicate",
                   f,
                   (round - 1) / rounds + 1,
                   copy.describe(),
                   offset
                   ));
        end
        for (longint seq = copy.seq; seq < copy.seq + 2; seq++)
          if (!lines.exists(seq) || lines[seq] != copy.line)
            fail($sformatf(
                 "abort hole: feed %0d sequence %0d was not delivered from line %0d's copy",
                 f,
                 seq,
                 copy.line
                 ));

        // pair 1 is held from the bad frame's first beat until the copy has ended
        key = bad.line * 100000 + bad.id;
        if (f == 1 && (!stall_from.exists(key) || stall_from[key] > bad.first_cycle ||
                       stall_until[key] <= copy.last_cycle))
          fail($sformatf("abort hole: pair 1 was not stalled through %s and its copy",
                         bad.describe()));
      end
      if (round != phases * rounds)
        fail($sformatf("abort hole: feed %0d had %0d bad frames, expected %0d", f, round,
                       phases * rounds));

      // the head gap of phases 3 and 4 stays open through their rounds
      if (fill == null || fill.word7_cycle <= last_bad)
        fail($sformatf("abort hole: feed %0d's head gap was filled before its last round", f));
      else if (!lines.exists(fill.seq) || lines[fill.seq] != REC_LINE)
        fail($sformatf("abort hole: feed %0d sequence %0d did not come from the server", f,
                       fill.seq));
    end
  endtask

  task automatic run_hazard(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "hazard_latency": test_hazard_latency();
      "hazard_tail": test_hazard_tail();
      "hazard_quota": test_hazard_quota(name, 1'b0);
      "hazard_quotabad": test_hazard_quota(name, 1'b1);
      "hazard_epoch": test_hazard_epoch(name, 1'b0);
      "hazard_epochfill": test_hazard_epoch(name, 1'b1);
      "hazard_sessions": test_hazard_sessions();
      "abort_hole_copy": test_abort_hole_copy();
      default: handled = 1'b0;
    endcase
  endtask
