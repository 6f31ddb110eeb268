localparam int LINE_A = 0;
localparam int LINE_B = 1;
localparam session_t SESSION_ONE = session_t'(64'h5E55);
localparam session_t SESSION_TWO = session_t'(64'hA11C_E000_0000_0002);

task automatic wait_rx(int extra = 20);
  while (!rx_idle()) tick();
  tick(extra);
endtask

task automatic wait_decided(jfh_arb_frame frame);
  while (!frame.decided) tick();
endtask

task automatic wait_ended(jfh_arb_frame frame);
  while (!frame.ended) tick();
endtask

function automatic jfh_arb_frame copy_frame(jfh_arb_frame frame, int line);
  jfh_arb_frame other;
  other = make_frame(line, frame.feed, frame.seq, frame.count, frame.session);
  other.area_len = frame.area_len;
  other.data = frame.data;
  other.words_to_send = frame.words_to_send;
  return other;
endfunction

function automatic jfh_arb_frame sized_frame(int line, int f, seq_t seq, int count, int area_len,
                                             session_t session = SESSION_ONE);
  jfh_arb_frame frame;
  frame = make_frame(line, f, seq, count, session);
  frame.area_len = area_len;
  frame.fill_random();
  return frame;
endfunction

task automatic test_in_order();
  seq_t s;
  enable_feed(0, 0);
  s = 1000;
  for (int i = 0; i < 20; i++) begin
    jfh_arb_frame frame;
    frame = make_frame(LINE_A, 0, s, $urandom_range(6, 1));
    send(frame);
    send(copy_frame(frame, LINE_B), $urandom_range(12, 1));
    s += seq_t'(frame.count);
  end
  settle();
  expect_delivered(0, s, "in order");
  checkpoint("in order");
endtask

task automatic test_straddle();
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  wait_rx();
  send_new(LINE_B, 0, 1005, 10);
  wait_rx();
  send_new(LINE_A, 0, 1015, 5);
  settle();
  checkpoint("straddle cut through");

  // straddling appends behind a busy output
  out_hold[0] = 1'b1;
  send_new(LINE_A, 0, 1020, 10);
  wait_rx();
  send_new(LINE_B, 0, 1025, 10);
  wait_rx();
  send_new(LINE_B, 0, 1020, 10);
  wait_rx(60);
  out_hold[0] = 1'b0;
  settle();
  expect_delivered(0, 1035, "straddle");
  checkpoint("straddle append");
endtask

task automatic test_replay();
  jfh_arb_frame frame;
  enable_feed(0, 0);

  // the cut-through winner aborts after several messages went out
  frame = sized_frame(LINE_A, 0, 1000, 8, 200);
  frame.fcs_error = 1'b1;
  send(frame);
  send(copy_frame(frame, LINE_B), 2);
  settle();
  expect_delivered(0, 1008, "replay after cut-through abort");
  checkpoint("replay cut-through");

  // a framing error ends the winner early
  frame = sized_frame(LINE_A, 0, 1008, 6, 120);
  send(copy_frame(frame, LINE_B), 3);
  frame.framing_error = 1'b1;
  frame.words_to_send = 4;
  send(frame);
  settle();
  expect_delivered(0, 1014, "replay after framing error");
  checkpoint("replay framing");

  // the winner is buffered and aborts
  out_hold[0] = 1'b1;
  frame = sized_frame(LINE_A, 0, 1014, 6, 100);
  frame.fcs_error = 1'b1;
  send(frame);
  send(copy_frame(frame, LINE_B), 3);
  wait_rx(60);
  out_hold[0] = 1'b0;
  settle();
  expect_delivered(0, 1020, "replay after buffered abort");
  checkpoint("replay buffered");

  // the winner ends good and the deferred copy is a duplicate
  frame = sized_frame(LINE_B, 0, 1020, 6, 100);
  send(frame);
  send(copy_frame(frame, LINE_A), 1);
  settle();
  expect_delivered(0, 1026, "deferred duplicate");
  checkpoint("replay good");
endtask

task automatic test_fill();
  jfh_arb_frame frame;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  send_new(LINE_A, 0, 1020, 10);
  wait_rx();
  send_new(LINE_B, 0, 1010, 10);
  settle();
  send_new(LINE_A, 0, 1030, 10);
  settle();
  expect_delivered(0, 1040, "live fill");
  checkpoint("live fill");

  // recovery fills only at the head gap
  send_new(LINE_A, 0, 1040, 10);
  send_new(LINE_A, 0, 1060, 10);
  wait_rx();
  send_new(REC_LINE, 0, 1045, 15);
  settle();
  send_new(REC_LINE, 0, 1045, 15);
  send(make_frame(REC_LINE, 0, 1070, 5, SESSION_TWO));
  send_new(REC_LINE, 0, 2000, 5);
  settle();
  expect_delivered(0, 1070, "recovery fill");
  checkpoint("recovery fill");
endtask

task automatic test_overflow();
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  send_new(LINE_A, 0, 1012, 8);
  send_new(LINE_A, 0, 1022, 8);
  send_new(LINE_A, 0, 1032, 8);
  wait_rx();
  send_new(LINE_B, 0, 1010, 2);
  wait_rx();
  send_new(LINE_B, 0, 1020, 2);
  wait_rx(300);
  if (!arb_feed_view[0].hole_overflow) fail("hole FIFO overflow not shown in the view");
  if (arb_feed_view[0].hole_valid) fail("hole FIFO not empty after two fills");
  report_hole(0, 1030, 1032);
  tick(20);
  send_new(LINE_B, 0, 1030, 2);
  settle();
  expect_delivered(0, 1040, "overflow");
  checkpoint("overflow");
  if (arb_feed_view[0].hole_overflow) fail("overflow flag not cleared with the backlog empty");
endtask

task automatic test_heartbeat();
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  send_new(LINE_A, 0, 1020, 0);
  send_new(LINE_A, 0, 1015, 0);
  wait_rx();
  send_new(LINE_B, 0, 1010, 10);
  wait_rx();
  send_new(LINE_A, 0, 1020, 10);
  settle();
  checkpoint("heartbeat fill");

  send_new(LINE_A, 0, 1040, 0);
  wait_rx(40);
  declare_loss(0);
  settle();
  send_new(LINE_A, 0, 1040, 5);
  settle();
  expect_delivered(0, 1045, "heartbeat");
  checkpoint("heartbeat loss");
endtask

task automatic test_session();
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  send_new(LINE_A, 0, 1020, 10);
  wait_rx();
  send(make_frame(LINE_A, 0, 5, 3, SESSION_TWO));
  wait_rx();
  send_new(LINE_B, 0, 1000, 10);
  send_new(LINE_B, 0, 1020, 10);
  wait_rx(40);
  declare_loss(0);
  wait_rx(200);
  send(make_frame(LINE_A, 0, 8, 4, SESSION_TWO));
  settle();
  expect_delivered(0, 12, "session");
  if (stream_sessions[0] != 1 || closes_seen[0][int'(CLOSE_EPOCH)] != 1) begin
    fail($sformatf(
         "%0d SES and %0d epoch closes", stream_sessions[0], closes_seen[0][int'(CLOSE_EPOCH)]));
  end
  checkpoint("session");
endtask

task automatic test_enable();
  enable_feed(0, 0);
  send_new(REC_LINE, 0, 400, 5);
  wait_rx();
  send_new(LINE_B, 0, 500, 5);
  send_new(LINE_A, 0, 500, 5, 3);
  settle();
  checkpoint("first frame");

  out_hold[0] = 1'b1;
  send_new(LINE_A, 0, 505, 5);
  send_new(LINE_A, 0, 515, 5);
  wait_rx(40);
  disable_feed(0);
  tick(4);
  send_new(LINE_A, 0, 520, 5);
  wait_rx(40);
  out_hold[0] = 1'b0;
  settle();
  if (closes_seen[0][int'(CLOSE_DISABLE)] != 1) fail("no disable close");
  if (arb_feed_view[0].busy) fail("feed busy after its data drained");
  expect_delivered(0, 520, "disable");

  // the first frame after enable finds the output busy, so only D makes it drain
  enable_feed(0, 0);
  out_hold[0] = 1'b1;
  send_new(LINE_A, 0, 10, 5);
  wait_rx(40);
  out_hold[0] = 1'b0;
  settle();
  expect_delivered(0, 15, "enable again");
  checkpoint("enable again");

  // a frame in flight at the disable completes, and the next one is dropped
  begin
    jfh_arb_frame frame;
    frame = sized_frame(LINE_A, 0, 15, 6, 600);
    send(frame);
    send_new(LINE_A, 0, 21, 4);
    wait_decided(frame);
    tick(4);
    disable_feed(0);
    settle();
    expect_delivered(0, 21, "disable in flight");
    if (arb_feed_view[0].busy) fail("feed busy after the disable drained");
  end
endtask

task automatic test_loss();
  jfh_arb_frame frame;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  send_new(LINE_A, 0, 1020, 10);
  wait_rx();
  frame = sized_frame(LINE_B, 0, 1010, 5, 1000);
  send(frame);
  wait_decided(frame);
  tick(10);
  declare_loss(0);
  settle();
  expect_delivered(0, 1030, "loss after a partial fill");
  if (closes_seen[0][int'(CLOSE_LOSS)] != 1) fail("no loss close");
  checkpoint("loss");

  // a response after its gap was declared lost
  send_new(REC_LINE, 0, 1015, 5);
  settle();
  checkpoint("late response");
endtask

// line buffer overflow and reservation refusal, each repaired by the other line
task automatic test_overflow_count();
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 5);
  settle();

  // the output stalls inside a cut-through frame while line A keeps arriving
  ct_ready_percent = 0;
  for (int i = 0; i < 6; i++) send(sized_frame(LINE_A, 0, 1005 + seq_t'(10 * i), 10, 1400));
  wait_rx(20);
  ct_ready_percent = 100;
  for (int i = 0; i < 6; i++) send(sized_frame(LINE_B, 0, 1005 + seq_t'(10 * i), 10, 1400));
  settle();
  expect_delivered(0, 1065, "line buffer overflow");
  if (seen_overflows[LINE_A] == 0) fail("stalled line A never overflowed");
  seen_overflows[LINE_A] = 0;

  // a refused reservation drops the frame
  out_hold[0] = 1'b1;
  refuse_feed[0] = 1'b1;
  send_new(LINE_A, 0, 1065, 5);
  wait_rx(20);
  refuse_feed[0] = 1'b0;
  send_new(LINE_B, 0, 1065, 5);
  wait_rx(20);
  out_hold[0] = 1'b0;
  settle();
  expect_delivered(0, 1070, "refusal");
  if (refusals == 0) fail("no reservation was asked while refusals were on");
  if (seen_overflows[LINE_A] != refusals) begin
    fail($sformatf("%0d overflows counted for %0d refusals", seen_overflows[LINE_A], refusals));
  end
  seen_overflows[LINE_A] = 0;
  checkpoint("overflow count");
endtask

// A and B headers of one feed zero to three cycles apart
task automatic test_dr3();
  seq_t s;
  enable_feed(0, 0);
  s = 1000;
  send_new(LINE_A, 0, s, 5);
  settle();
  s += 5;
  for (int k = 0; k < 4; k++) begin
    jfh_arb_frame frame;
    frame = make_frame(LINE_A, 0, s, 5);
    send(frame);
    send(copy_frame(frame, LINE_B), k);
    settle();
    s += 5;
    frame = make_frame(LINE_B, 0, s, 5);
    send(frame);
    send(copy_frame(frame, LINE_A), k);
    settle();
    s += 5;
    send_new(LINE_A, 0, s, 6);
    send_new(LINE_B, 0, s + 3, 6, k);
    settle();
    s += 9;
  end
  expect_delivered(0, s, "dr3");
  checkpoint("dr3");
endtask

task automatic test_tail_rule();
  jfh_arb_frame frame;
  jfh_arb_frame fill;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  send_new(LINE_A, 0, 1020, 10);
  wait_rx();
  frame = sized_frame(LINE_A, 0, 1030, 10, 1200);
  fill  = make_frame(LINE_B, 0, 1010, 10);
  send(frame);
  send(fill, 10);
  wait_ended(fill);
  tick(8);
  if (frame.ended) begin
    fail("tail frame ended before the check");
  end else if (arb_feed_view[0].frontier != 1030 || arb_feed_view[0].expected != 1030) begin
    fail($sformatf(
         "under the tail lock the view shows F=%0d N=%0d, expected 1030 and 1030",
         arb_feed_view[0].frontier,
         arb_feed_view[0].expected
         ));
  end
  settle();
  expect_delivered(0, 1040, "tail rule");
  checkpoint("tail rule");
endtask

task automatic test_fill_owner();
  jfh_arb_frame fill;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  send_new(LINE_A, 0, 1030, 10);
  wait_rx();
  gb_ready_percent = 3;
  fill = make_frame(LINE_B, 0, 1010, 10);
  send(fill);
  wait_ended(fill);
  send_new(REC_LINE, 0, 1020, 10);
  wait_rx(20);
  gb_ready_percent = 80;
  settle();
  expect_delivered(0, 1040, "fill owner");
  checkpoint("fill owner");
endtask

task automatic test_line_buffer();
  ct_ready_percent = 100;
  enable_feed(0, 0);
  for (int i = 0; i < 3; i++) begin
    jfh_arb_frame frame;
    frame = sized_frame(LINE_A, 0, 1000 + seq_t'(10 * i), 10, 1400);
    send(frame);
    send(copy_frame(frame, LINE_B), (i == 0) ? 3 : 0);
  end
  settle();
  expect_delivered(0, 1030, "line buffer");
  checkpoint("line buffer");
endtask

// random A/B traffic on three feeds; every range reaches at least one line intact
task automatic test_random(int frames_per_feed);
  seq_t s[3];
  int feeds[3];
  check_decisions = 1'b0;
  feeds = '{0, 1, 2};
  enable_feed(0, 0);
  enable_feed(1, 0);
  enable_feed(2, 1 % NPAIRS);
  for (int k = 0; k < 3; k++) s[k] = seq_t'(5000 * (k + 1));
  for (int i = 0; i < frames_per_feed; i++) begin
    for (int k = 0; k < 3; k++) begin
      jfh_arb_frame frame;
      jfh_arb_frame other;
      int f;
      int line_a;
      int fate;
      f = feeds[k];
      line_a = 2 * pair_of_feed(f);
      frame = make_frame(line_a, f, s[k], $urandom_range(8, 1));
      other = copy_frame(frame, line_a + 1);
      fate = $urandom_range(19);
      if (fate == 0) frame.fcs_error = 1'b1;
      else if (fate == 1) other.fcs_error = 1'b1;
      if (fate != 2) send(frame, $urandom_range(3));
      if (fate != 3) send(other, $urandom_range(8));
      s[k] += seq_t'(frame.count);
    end
    if ($urandom_range(15) == 0) begin
      out_hold[$urandom_range(NPAIRS-1)] = 1'b1;
    end else if ($urandom_range(5) == 0) begin
      for (int p = 0; p < NPAIRS; p++) out_hold[p] = 1'b0;
    end
    while (rx_queue[0].size() > 6 || rx_queue[1].size() > 6) tick();
  end
  for (int p = 0; p < NPAIRS; p++) out_hold[p] = 1'b0;
  settle(100000);
  for (int k = 0; k < 3; k++) expect_delivered(feeds[k], s[k], "random");
  checkpoint("random");
endtask

// reset with frames in flight on every path, then a frame from the first cycle after it
task automatic test_reset();
  for (int round = 0; round < 3; round++) begin
    enable_feed(0, 0);
    if (round == 1) out_hold[0] = 1'b1;
    for (int i = 0; i < 6; i++) begin
      jfh_arb_frame frame;
      frame = make_frame(LINE_A, 0, 1000 + seq_t'(5 * i), 5);
      send(frame);
      send(copy_frame(frame, LINE_B), 3);
    end
    send_new(REC_LINE, 0, 990, 5);
    tick(30 + 25 * round);
    reset_block(3);
    out_hold[0] = 1'b0;
    if (arb_out_ct_start != '0 || arb_gb_rsv_valid != '0 || arb_gb_wr_hdr_valid != '0 ||
        arb_gb_close_valid || arb_gb_dset_valid != '0) begin
      fail("arbiter drives a transfer in the first cycle after reset");
    end
    enable_feed(0, 0);
    send_new(LINE_A, 0, 3000, 4);
    send_new(LINE_B, 0, 3000, 4, 1);
    settle();
    expect_delivered(0, 3004, "after reset");
    checkpoint("after reset");
  end
endtask

// rounds of A/B traffic where both lines sometimes lose a frame, repaired from the recovery
// line at the head gap or declared lost
task automatic test_random_recovery(int rounds);
  seq_t s;
  enable_feed(0, 0);
  s = seq_t'(64'hFFFF_FFFF_FFFF_FF00);
  for (int round = 0; round < rounds; round++) begin
    seq_t lost_first;
    int   lost_count;
    lost_count = 0;
    for (int i = 0; i < 5; i++) begin
      jfh_arb_frame frame;
      jfh_arb_frame other;
      int fate;
      frame = make_frame(LINE_A, 0, s, $urandom_range(6, 1));
      other = copy_frame(frame, LINE_B);
      fate  = $urandom_range(9);
      if (i == 2 && $urandom_range(1) == 0) begin
        lost_first = s;
        lost_count = frame.count;
      end else begin
        if (fate == 0) frame.fcs_error = 1'b1;
        else if (fate == 1) other.fcs_error = 1'b1;
        if (fate != 2) send(frame, $urandom_range(3));
        if (fate != 3) send(other, $urandom_range(10));
      end
      s += seq_t'(frame.count);
    end
    out_hold[0] = ($urandom_range(3) == 0);
    wait_rx(30);
    if (lost_count != 0) begin
      if ($urandom_range(2) == 0) begin
        declare_loss(0);
      end else begin
        jfh_arb_frame fill;
        // the response covers the whole request, which runs to the highest hole
        fill = make_frame(REC_LINE, 0, lost_first, span(lost_first, s));
        if ($urandom_range(3) == 0) begin
          jfh_arb_frame bad;
          bad = copy_frame(fill, REC_LINE);
          bad.fcs_error = 1'b1;
          send(bad);
        end
        send(fill);
      end
    end
    out_hold[0] = 1'b0;
    settle();
  end
  expect_delivered(0, s, "random recovery");
  checkpoint("random recovery");
endtask

// line A aborts every frame and line B, one cycle behind, carries the same frames intact; frames
// follow each other at the wire rate of 25 Gb/s and the write port takes a word every cycle
task automatic test_abort_stream(int area_len, int count, int total, bit stall,
                                 int cut_stall = 0);
  seq_t s;
  int closed_short;
  int wire_cycles;
  ct_ready_percent = 100;
  gb_ready_percent = 100;
  // Line A's later frames overflow its line buffer behind the held cut-through frame, as a stall
  // is allowed to, and the reference decisions do not model that, so only delivery is checked.
  if (cut_stall != 0) check_decisions = 1'b0;
  enable_feed(0, 0);
  out_hold[0] = stall;
  s = 1000;
  closed_short = 0;
  // Ethernet to flags, FCS, preamble and inter-frame gap
  wire_cycles = (62 + area_len + 4 + 20 + KEEP_W - 1) / KEEP_W;
  for (int i = 0; i < total; i++) begin
    jfh_arb_frame frame;
    jfh_arb_frame other;
    int pace;
    frame = sized_frame(LINE_A, 0, s, count, area_len);
    other = copy_frame(frame, LINE_B);
    frame.fcs_error = 1'b1;
    pace = wire_cycles - (2 + frame.words_to_send + MIN_FRAME_GAP);
    if (pace < 0) pace = 0;
    send(frame, pace);
    send(other, (i == 0) ? pace + 1 : pace);
    s += seq_t'(count);
  end
  // the output stops inside line A's first cut-through frame
  if (cut_stall != 0) begin
    tick(60);
    ct_ready_percent = 0;
    tick(cut_stall);
    ct_ready_percent = 100;
  end
  wait_rx(200);
  out_hold[0] = 1'b0;
  settle(200000);
  if (cut_stall != 0) begin
    if (seen_overflows[LINE_B] != 0) fail($sformatf("line B %0d overflows", seen_overflows[LINE_B]));
    seen_overflows[LINE_A] = 0;
  end
  expect_delivered(0, s, "aborted line A");
  if (seen_opened[0] != 0) fail($sformatf("%0d holes opened", seen_opened[0]));
  foreach (frames[i]) if (frames[i].closed_short) closed_short++;
  if (stall && closed_short == 0) fail("no aborted copy was closed short");
  checkpoint("aborted line A");
endtask

task automatic run_test(string name);
  case (name)
    "in_order": test_in_order();
    "straddle": test_straddle();
    "replay": test_replay();
    "fill": test_fill();
    "overflow": test_overflow();
    "heartbeat": test_heartbeat();
    "session": test_session();
    "enable": test_enable();
    "loss": test_loss();
    "dr3": test_dr3();
    "tail_rule": test_tail_rule();
    "fill_owner": test_fill_owner();
    "line_buffer": test_line_buffer();
    "overflow_count": test_overflow_count();
    "reset": test_reset();
    "random": test_random(150);
    "random_recovery": test_random_recovery(40);
    "abort_1514": test_abort_stream(1514 - 62, 8, 16, 1'b0);
    "abort_96": test_abort_stream(96 - 4 - 62, 4, 200, 1'b0);
    "abort_512": test_abort_stream(512 - 4 - 62, 6, 60, 1'b0);
    "abort_stalled": test_abort_stream(1514 - 62, 8, 16, 1'b1);
    "abort_cut_stalled": test_abort_stream(1514 - 62, 8, 16, 1'b0, 3000);
    default: run_decide_test(name);
  endcase
endtask

localparam session_t SESSION_OLDER = session_t'(64'h0000_0000_0000_5E00);
localparam session_t SESSION_THREE = session_t'(64'hA11C_E000_0000_0003);

// cycles from a line A header to its cut-through start, with line B silent or lagging
task automatic cut_latency_run(int skew, bit with_b, int area_len, ref seq_t s, output int worst);
  jfh_arb_frame sent[$];
  longint header_cycle[int];
  int started;
  worst = 0;
  for (int i = 0; i < 6; i++) begin
    jfh_arb_frame frame;
    frame = sized_frame(LINE_A, 0, s, 4, area_len);
    send(frame);
    if (with_b) send(copy_frame(frame, LINE_B), (i == 0) ? skew : 0);
    sent.push_back(frame);
    s += 4;
  end
  started = 0;
  for (int t = 0; t < 20000 && started < sent.size(); t++) begin
    tick();
    if (rx_arb_hdr_valid[LINE_A] && rx_frame[LINE_A] != null) begin
      header_cycle[rx_frame[LINE_A].id] = cycle;
    end
    if (arb_out_ct_start[0] && out_arb_idle[0]) begin
      jfh_arb_frame frame;
      frame = find_frame(0, arb_out_ct_hdr[0].timestamp);
      if (frame != null && frame.line == LINE_A && header_cycle.exists(frame.id)) begin
        int latency;
        latency = int'(cycle - header_cycle[frame.id]);
        if (latency > worst) worst = latency;
        started++;
      end
    end
  end
  if (started != sent.size()) begin
    fail($sformatf("skew %0d, %0d bytes: %0d of %0d line A frames cut through", skew, area_len,
                   started, sent.size()));
  end
  settle();
endtask

// a frame behind an open hole stays buffered, so these cases wait for the lines instead of
// the whole buffer
task automatic wait_lines(int extra = 60);
  wait_rx(extra);
  for (int t = 0; t < 5000 && (loss_active || loss_queue.size() != 0); t++) tick();
  tick(extra);
endtask

// a duplicate of the lagging line never delays the leading line's cut-through
task automatic test_skew_latency();
  int sizes[4];
  int limit;
  seq_t s;
  sizes = '{12, 120, 600, 1440};
  ct_ready_percent = 100;
  enable_feed(0, 0);
  s = 1000;
  limit = 0;
  foreach (sizes[k]) begin
    int worst;
    cut_latency_run(0, 1'b0, sizes[k], s, worst);
    if (worst > limit) limit = worst;
  end
  $display("single line: cut-through start %0d cycles after the header", limit);
  for (int skew = 0; skew <= 15; skew++) begin
    int skew_worst;
    skew_worst = 0;
    foreach (sizes[k]) begin
      int worst;
      cut_latency_run(skew, 1'b1, sizes[k], s, worst);
      if (worst > skew_worst) skew_worst = worst;
    end
    $display("skew %0d: cut-through start at most %0d cycles after the header", skew, skew_worst);
    if (skew_worst > limit) begin
      fail($sformatf("skew %0d: line A cut-through start %0d cycles after its header, %0d alone",
                     skew, skew_worst, limit));
    end
  end
  expect_delivered(0, s, "skew latency");
  checkpoint("skew latency");
endtask

// a fill of a hole that the tail-lock frame opened waits for that frame's END
task automatic test_tail_hole_fill();
  jfh_arb_frame cut;
  jfh_arb_frame append;
  jfh_arb_frame fill;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 90, 10);
  settle();
  cut = sized_frame(LINE_A, 0, 100, 10, 200);
  cut.fcs_error = 1'b1;
  append = sized_frame(LINE_A, 0, 110, 10, 1400);
  append.fcs_error = 1'b1;
  send(cut);
  send(append);
  wait_decided(append);
  tick(4);
  fill = sized_frame(LINE_B, 0, 100, 10, 100);
  send(fill);
  send(sized_frame(LINE_B, 0, 110, 10, 100));
  wait_decided(fill);
  tick(6);
  if (append.ended) begin
    fail("the tail frame ended before the fill could meet its lock");
  end else if (arb_feed_view[0].frontier != 100 || arb_feed_view[0].expected != 100) begin
    fail($sformatf("under the tail lock the view shows F=%0d N=%0d, expected 100 and 100",
                   arb_feed_view[0].frontier, arb_feed_view[0].expected));
  end
  settle();
  expect_delivered(0, 120, "tail hole fill");
  checkpoint("tail hole fill");
endtask

// holes [100,110) and [120,130); a loss declared for the first one while its fill is in flight
task automatic loss_during_fill(bit fill_good);
  jfh_arb_frame fill;
  for (int k = 0; k < 3; k++) closes_seen[0][k] = 0;
  losses_dropped = 0;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 90, 10);
  send_new(LINE_A, 0, 110, 10);
  send_new(LINE_A, 0, 130, 10);
  wait_rx(40);
  fill = sized_frame(REC_LINE, 0, 100, 10, 1400);
  fill.fcs_error = !fill_good;
  send(fill);
  wait_decided(fill);
  declare_loss_tagged(0, 1'b0, 100);
  tick(8);
  if (closes_seen[0][int'(CLOSE_LOSS)] != 0) fail("loss taken while the fill holds the head lock");
  wait_lines();
  if (fill_good) begin
    if (closes_seen[0][int'(CLOSE_LOSS)] != 0) fail("loss of a filled hole reached the drain");
    if (losses_dropped != 1) fail($sformatf("%0d declarations dropped, expected 1", losses_dropped));
    if (!arb_feed_view[0].hole_valid || arb_feed_view[0].hole_end != 130) begin
      fail("the next hole was popped by a loss meant for the filled one");
    end
  end else if (closes_seen[0][int'(CLOSE_LOSS)] != 1) begin
    fail("loss of a hole whose fill aborted did not reach the drain");
  end
  send_new(REC_LINE, 0, 120, 10);
  settle();
  expect_delivered(0, 140, "loss during fill");
  checkpoint("loss during fill");
endtask

task automatic test_loss_fill();
  loss_during_fill(1'b1);
  reset_block(3);
  loss_during_fill(1'b0);
endtask

// a loss of the old epoch, held until the session has changed, never pops the new epoch's hole
task automatic test_loss_epoch();
  jfh_arb_frame aborted;
  jfh_arb_frame change;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 90, 10);
  send_new(LINE_A, 0, 110, 10);
  wait_rx(40);
  aborted = sized_frame(LINE_A, 0, 1, 2, 400, SESSION_TWO);
  aborted.fcs_error = 1'b1;
  send(aborted);
  change = sized_frame(LINE_A, 0, 6, 4, 1400, SESSION_TWO);
  send(change);
  wait_decided(change);
  declare_loss_tagged(0, 1'b0, 100);
  wait_lines();
  if (losses_dropped != 1) fail($sformatf("%0d declarations dropped, expected 1", losses_dropped));
  if (closes_seen[0][int'(CLOSE_LOSS)] != 0) fail("a loss of the old epoch reached the drain");
  if (!arb_feed_view[0].hole_valid || arb_feed_view[0].hole_end != 6) begin
    fail("the new epoch's hole [1,6) was popped by a loss of the old epoch");
  end
  send(make_frame(REC_LINE, 0, 1, 5, SESSION_TWO));
  settle();
  expect_delivered(0, 10, "loss across an epoch");
  if (stream_sessions[0] != 1) fail($sformatf("%0d SES records", stream_sessions[0]));
  checkpoint("loss across an epoch");
endtask

// two session changes within one stalled drain: the third session is refused until SES
task automatic test_third_epoch();
  enable_feed(0, 0);
  send_new(LINE_A, 0, 100, 10);
  settle();
  out_hold[0] = 1'b1;
  send_new(LINE_A, 0, 110, 10);
  send(make_frame(LINE_A, 0, 1, 5, SESSION_TWO));
  send(make_frame(LINE_A, 0, 1, 3, SESSION_THREE));
  send(make_frame(LINE_A, 0, 4, 3, SESSION_THREE));
  wait_rx(60);
  if (arb_feed_view[0].session != SESSION_TWO) fail("a third session taken while the first drains");
  out_hold[0] = 1'b0;
  settle();
  expect_delivered(0, 6, "second session");
  send(make_frame(LINE_A, 0, 7, 3, SESSION_THREE));
  wait_lines();
  if (arb_feed_view[0].session != SESSION_THREE) fail("third session not taken after the drain");
  if (!arb_feed_view[0].hole_valid || arb_feed_view[0].hole_end != 7) begin
    fail("the third session's first sequences are not its head gap");
  end
  send(make_frame(REC_LINE, 0, 1, 6, SESSION_THREE));
  settle();
  expect_delivered(0, 10, "third session");
  if (stream_sessions[0] != 2) fail($sformatf("%0d SES records, expected 2", stream_sessions[0]));
  checkpoint("third epoch");
endtask

// A disable while the old epoch of a session change is held in the drain. The new epoch keeps
// hole [1,14), and the disable close that carries it waits for the SES record.
task automatic test_disable_old_epoch();
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1, 2);
  settle();
  out_hold[0] = 1'b1;
  send_new(LINE_A, 0, 3, 4);
  send_new(LINE_A, 0, 7, 4);
  wait_rx();
  send(make_frame(LINE_A, 0, 14, 2, SESSION_TWO));
  wait_lines();
  if (closes_seen[0][int'(CLOSE_EPOCH)] != 1) fail("no epoch close for the session change");
  disable_feed(0);
  tick(100);
  if (closes_seen[0][int'(CLOSE_DISABLE)] != 0) fail("disable close sent while the old epoch drains");
  if (!arb_feed_view[0].busy) fail("feed not busy while its disable close waits");
  out_hold[0] = 1'b0;
  settle();
  expect_delivered(0, 16, "disable behind the old epoch");
  expect_gaps(0, '{1}, '{14}, "disable behind the old epoch");
  if (stream_sessions[0] != 1 || closes_seen[0][int'(CLOSE_DISABLE)] != 1) begin
    fail($sformatf("%0d SES and %0d disable closes", stream_sessions[0],
                   closes_seen[0][int'(CLOSE_DISABLE)]));
  end
  if (arb_feed_view[0].busy) fail("feed busy after the disable drained");
  checkpoint("disable behind the old epoch");
endtask

// sessions are ordered by value: an older one is stale whichever line brings it first
task automatic test_session_order();
  enable_feed(0, 0);
  send(make_frame(LINE_B, 0, 1, 5, SESSION_TWO));
  wait_rx();
  send(make_frame(LINE_A, 0, 500, 5, SESSION_ONE));
  send(make_frame(LINE_A, 0, 505, 5, SESSION_ONE));
  wait_rx();
  send(make_frame(LINE_B, 0, 6, 5, SESSION_TWO));
  settle();
  expect_delivered(0, 11, "newer first");
  if (stream_sessions[0] != 0) fail($sformatf("%0d SES records, expected 0", stream_sessions[0]));
  checkpoint("newer first");

  enable_feed(1, 0);
  send(make_frame(LINE_A, 1, 500, 5, SESSION_ONE));
  wait_rx();
  send(make_frame(LINE_B, 1, 1, 5, SESSION_TWO));
  wait_rx();
  send(make_frame(LINE_A, 1, 505, 5, SESSION_ONE));
  send(make_frame(LINE_A, 1, 6, 5, SESSION_TWO));
  send(make_frame(LINE_B, 1, 1, 5, SESSION_OLDER));
  settle();
  expect_delivered(1, 11, "older first");
  if (stream_sessions[1] != 1) fail($sformatf("%0d SES records, expected 1", stream_sessions[1]));
  checkpoint("older first");

  // a heartbeat of a newer session changes it and reveals the new epoch's first hole
  send(make_frame(LINE_A, 1, 20, 0, SESSION_THREE));
  wait_lines();
  if (arb_feed_view[1].session != SESSION_THREE || arb_feed_view[1].expected != 20) begin
    fail("heartbeat of a newer session did not change the session");
  end
  if (!arb_feed_view[1].hole_valid || arb_feed_view[1].hole_end != 20) begin
    fail("heartbeat of a newer session did not open hole [1,20)");
  end
  send(make_frame(REC_LINE, 1, 1, 19, SESSION_THREE));
  settle();
  expect_delivered(1, 20, "newer heartbeat");
  if (stream_sessions[1] != 2) fail($sformatf("%0d SES records, expected 2", stream_sessions[1]));
  checkpoint("newer heartbeat");
endtask

// a header queued behind its own line's deferred copy is decided before the other line's later one
task automatic test_pick_order();
  seq_t s;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  s = 1000;
  for (int first = LINE_A; first <= LINE_B; first++) begin
    for (int lead = (first == LINE_A) ? 0 : 1; lead <= 3; lead++) begin
      for (int gap = 0; gap <= 10; gap++) begin
        jfh_arb_frame winner;
        jfh_arb_frame loser;
        jfh_arb_frame early;
        jfh_arb_frame late;
        int other;
        other = 1 - first;

        // the other line wins the first range and this line's copy ends bad
        winner = make_frame(other, 0, s, 5);
        loser = copy_frame(winner, first);
        loser.fcs_error = 1'b1;
        send(winner);
        send(loser, (first == LINE_A) ? 1 : 0);
        s += 5;

        // this line's next header comes first
        early = make_frame(first, 0, s, 3);
        late = copy_frame(early, other);
        send(early, gap);
        send(late, gap + lead + ((first == LINE_A) ? 1 : 0));
        s += 3;
        settle();
        if (!(early.seen_cut || early.seen_write) || late.seen_cut || late.seen_write) begin
          fail($sformatf("line %0d gap %0d lead %0d: %s delivered %0d, %s delivered %0d", first,
                         gap, lead, early.describe(), early.seen_cut || early.seen_write,
                         late.describe(), late.seen_cut || late.seen_write));
        end
      end
    end
  end
  expect_delivered(0, s, "pick order");
  checkpoint("pick order");
endtask

// a frame inside the hole that the other line's tail frame opened, arriving from two cycles
// before to three cycles after that frame's END bad; from its END on the frame is new data
task automatic test_end_race();
  seq_t s;
  enable_feed(0, 0);
  s = 1000;
  for (int holder = LINE_A; holder <= LINE_B; holder++) begin
    for (int offset = -2; offset <= 3; offset++) begin
      jfh_arb_frame start;
      jfh_arb_frame tail;
      jfh_arb_frame middle;
      jfh_arb_frame fill;
      int other;
      other = 1 - holder;

      // both lines deliver [s, s+2) and lose [s+2, s+3)
      start = make_frame(holder, 0, s, 2);
      send(start);
      send(copy_frame(start, other));
      wait_rx();

      // the holder loses [s+3, s+5) and its [s+5, s+10) opens hole [s+2, s+5) and ends bad
      tail = sized_frame(holder, 0, s + 5, 5, 200);
      tail.fcs_error = 1'b1;
      middle = make_frame(other, 0, s + 3, 2);
      send(tail);
      send(middle, tail.words_to_send + offset - 1);
      wait_rx();

      // the other line delivers the rest, and recovery fills from s+2
      send(copy_frame(tail, other));
      wait_rx();
      fill = make_frame(REC_LINE, 0, s + 2, 8);
      send(fill);
      settle();
      if (offset >= 0 && !middle.seen_write) begin
        fail($sformatf("holder %0d offset %0d: %s not written", holder, offset, middle.describe()));
      end
      s += 10;
    end
  end
  expect_delivered(0, s, "end race");
  checkpoint("end race");
endtask

// one fill closing two kept holes, once with adjacent holes and once ending inside the second
task automatic test_fill_two_holes();
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 10);
  send_new(LINE_A, 0, 1016, 0);
  send_new(LINE_A, 0, 1018, 0);
  wait_rx(40);
  send_new(REC_LINE, 0, 1010, 8);
  wait_rx(40);
  if (arb_feed_view[0].hole_valid || arb_feed_view[0].frontier != 1018 ||
      arb_feed_view[0].expected != 1018) begin
    fail($sformatf("a fill of [1010,1016) and [1016,1018) leaves hole %0d F=%0d N=%0d",
                   arb_feed_view[0].hole_valid, arb_feed_view[0].frontier,
                   arb_feed_view[0].expected));
  end
  settle();
  expect_delivered(0, 1018, "adjacent holes");
  checkpoint("adjacent holes");

  send_new(LINE_A, 0, 1030, 10);
  send_new(LINE_A, 0, 1046, 4);
  wait_rx(40);
  send_new(LINE_B, 0, 1018, 24);
  wait_rx(40);
  if (!arb_feed_view[0].hole_valid || arb_feed_view[0].frontier != 1042 ||
      arb_feed_view[0].hole_end != 1046) begin
    fail($sformatf("a fill to 1042 leaves hole %0d F=%0d H=%0d, expected F=1042 H=1046",
                   arb_feed_view[0].hole_valid, arb_feed_view[0].frontier,
                   arb_feed_view[0].hole_end));
  end
  send_new(REC_LINE, 0, 1042, 4);
  settle();
  expect_delivered(0, 1050, "fill into the next hole");
  checkpoint("fill into the next hole");
endtask

// A live head fill of the head gap holds the head lock, and the recovery response for the same
// range has its header while the fill is still arriving. The response waits for the fill's END,
// after END bad it is the fill of the gap and after END good a duplicate.
task automatic response_under_fill(bit fill_good, int offset, ref seq_t s);
  jfh_arb_frame fill;
  jfh_arb_frame response;
  longint fill_header;
  int duplicates;
  send_new(LINE_A, 0, s, 10);
  send_new(LINE_A, 0, s + 20, 10);
  wait_rx();
  fill = sized_frame(LINE_B, 0, s + 10, 10, 1200);
  fill.fcs_error = !fill_good;
  response = make_frame(REC_LINE, 0, s + 10, 10);
  send(fill);
  send(response, offset);
  wait_decided(fill);
  fill_header = cycle;
  wait_decided(response);
  if (cycle - fill_header != offset) begin
    fail($sformatf("response header %0d cycles after the fill's, meant %0d", cycle - fill_header,
                   offset));
  end
  duplicates = seen_duplicates[REC_LINE];
  wait_ended(fill);
  if (response.seen_write || seen_duplicates[REC_LINE] != duplicates) begin
    fail($sformatf("fill good %0d offset %0d: response decided before the fill's END", fill_good,
                   offset));
  end
  settle();
  if (fill_good == response.seen_write) begin
    fail($sformatf("fill good %0d offset %0d: response written %0d", fill_good, offset,
                   response.seen_write));
  end
  s += 30;
  expect_delivered(0, s, "response under a fill");
  checkpoint($sformatf("response under a fill, good %0d offset %0d", fill_good, offset));
endtask

task automatic test_response_under_fill();
  int offsets[5];
  seq_t s;
  offsets = '{0, 1, 2, 3, 8};
  ct_ready_percent = 100;
  enable_feed(0, 0);
  s = 1000;
  for (int good = 0; good <= 1; good++) begin
    foreach (offsets[k]) response_under_fill(1'(good), offsets[k], s);
  end
endtask

// the cycle in which a line's next header is presented has just ended
task automatic wait_early(int line);
  tick();
  while (!rx_arb_early_valid[line]) tick();
endtask

// Line B delivers a frame and line A's frame follows with its word 7 zero to two cycles after
// B's last word, so the rules decide it at word 7. The disable is seen one to four cycles after
// that word 7. A copy counts as a duplicate and new data is delivered before the drain.
task automatic test_disable_after_word7();
  seq_t s;
  s = 1000;
  for (int copy = 0; copy < 2; copy++) begin
    for (int offset = 0; offset <= 2; offset++) begin
      for (int delay = 0; delay <= 3; delay++) begin
        jfh_arb_frame first;
        jfh_arb_frame second;
        enable_feed(0, 0);
        first = make_frame(LINE_B, 0, s, 4);
        second = copy ? copy_frame(first, LINE_A) : make_frame(LINE_A, 0, s + 4, 3);
        send(first);
        send(second, first.words_to_send + offset);
        wait_early(LINE_A);
        tick(delay);
        disable_feed(0);
        settle();
        if (copy && second.outcome != OUT_DUPLICATE) begin
          fail($sformatf("offset %0d delay %0d: %s decided %s", offset, delay, second.describe(),
                         second.outcome.name()));
        end
        expect_delivered(0, copy ? s + 4 : s + 7, "disable after word 7");
        if (arb_feed_view[0].busy) fail("feed busy after the disable drained");
        if (closes_seen[0][int'(CLOSE_DISABLE)] != 1) fail("no disable close");
        closes_seen[0][int'(CLOSE_DISABLE)] = 0;
        checkpoint($sformatf("disable after word 7, copy %0d offset %0d delay %0d", copy, offset,
                             delay));
        s += 10;
      end
    end
  end
endtask

// A copy deferred behind the other line's frame is dropped when the disable is seen by the end
// of that frame at the ingress, and decided as a duplicate when the disable comes later.
task automatic test_disable_deferred();
  seq_t s;
  s = 2000;
  for (int seen = -2; seen <= 2; seen++) begin
    jfh_arb_frame first;
    jfh_arb_frame second;
    enable_feed(0, 0);
    first = sized_frame(LINE_B, 0, s, 8, 200);
    second = copy_frame(first, LINE_A);
    send(first);
    send(second, 8);
    wait_early(LINE_B);
    // the last word of the first frame is presented first.words_to_send cycles later
    tick(first.words_to_send + seen - 1);
    disable_feed(0);
    settle();
    if ((seen < 0) != (second.outcome == OUT_DROP) || (seen >= 0 && second.outcome != OUT_DUPLICATE))
    begin
      fail($sformatf("disable seen %0d: %s decided %s", seen, second.describe(),
                     second.outcome.name()));
    end
    expect_delivered(0, s + 8, "disable during a deferral");
    if (arb_feed_view[0].busy) fail("feed busy after the disable drained");
    closes_seen[0][int'(CLOSE_DISABLE)] = 0;
    checkpoint($sformatf("disable during a deferral, seen %0d", seen));
    s += 10;
  end
endtask

// Line A loses one message and sends the rest of the range, and line B's frame covers the lost
// message and one past A's frame. B's frame starts while A's frame arrives, or after A's END.
task automatic fill_past_expected(int offset, bit after_end, ref seq_t s);
  jfh_arb_frame start;
  jfh_arb_frame append;
  jfh_arb_frame fill;
  start = make_frame(LINE_A, 0, s, 2);
  send(start);
  send(copy_frame(start, LINE_B));
  wait_rx();
  append = sized_frame(LINE_A, 0, s + 3, 16, 16 * 32);
  fill = sized_frame(LINE_B, 0, s + 2, 18, 18 * 32);
  send(append);
  send(fill, after_end ? append.words_to_send + offset : offset);
  wait_rx();
  if (!fill.seen_write || arb_feed_view[0].hole_valid || arb_feed_view[0].expected != s + 20) begin
    fail($sformatf("offset %0d after END %0d: %s written %0d, hole %0d, N=%0d", offset, after_end,
                   fill.describe(), fill.seen_write, arb_feed_view[0].hole_valid,
                   arb_feed_view[0].expected));
  end
  settle();
  s += 20;
  expect_delivered(0, s, "fill past N");
  checkpoint($sformatf("fill past N, offset %0d after END %0d", offset, after_end));
endtask

task automatic test_fill_past_expected();
  seq_t s;
  int after[4];
  after = '{5, 20, 40, 65};
  ct_ready_percent = 100;
  enable_feed(0, 0);
  s = 1000;
  for (int offset = 1; offset <= 8; offset++) fill_past_expected(offset, 1'b0, s);
  foreach (after[k]) fill_past_expected(after[k], 1'b1, s);
  if (seen_opened[0] != 12 || seen_filled[0] != 12) begin
    fail($sformatf("%0d holes opened and %0d filled, expected 12 and 12", seen_opened[0],
                   seen_filled[0]));
  end
endtask

// Every reservation of the feed is refused, as with QUOTA_KIB 0. Both lines lose [1002,1004),
// then carry ten frames 60 cycles apart, line B 10 cycles behind. The bench stands in for
// jfh_recover and declares every head gap lost as soon as the view shows it.
task automatic test_quota_reveal();
  int gaps_declared;
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 2);
  send_new(LINE_B, 0, 1000, 2);
  settle();
  refuse_feed[0] = 1'b1;
  for (int i = 0; i < 10; i++) begin
    jfh_arb_frame frame;
    frame = make_frame(LINE_A, 0, 1004 + seq_t'(2 * i), 2);
    send(frame, (i == 0) ? 0 : 60 - MIN_FRAME_GAP);
    send(copy_frame(frame, LINE_B), (i == 0) ? 10 : 60 - MIN_FRAME_GAP);
  end
  gaps_declared = 0;
  for (int t = 0; t < 3000 && !(rx_idle() && stream_next[0] == 1024); t++) begin
    tick();
    if (arb_feed_view[0].hole_valid && !arb_feed_view[0].head_locked && !loss_active &&
        loss_queue.size() == 0 && !gb_loss[0]) begin
      if (!arb_feed_view[0].hole_lose) begin
        fail($sformatf("head gap to %0d revealed by a refused frame is not marked lost",
                       arb_feed_view[0].hole_end));
      end
      declare_loss(0);
      gaps_declared++;
    end
  end
  refuse_feed[0] = 1'b0;
  settle();
  expect_delivered(0, 1024, "quota refusal");
  if (gaps_declared == 0 || stream_gaps[0] == 0) begin
    fail($sformatf("%0d head gaps declared, %0d GAP records", gaps_declared, stream_gaps[0]));
  end
  if (arb_feed_view[0].expected != 1024 || arb_feed_view[0].frontier != 1024 ||
      arb_feed_view[0].hole_valid) begin
    fail($sformatf("feed stopped at F=%0d N=%0d hole %0d", arb_feed_view[0].frontier,
                   arb_feed_view[0].expected, arb_feed_view[0].hole_valid));
  end
  // a refused frame that waits for the GAP of the hole it opened is not counted, and each such
  // hole ends in a GAP record
  if (seen_overflows[LINE_A] + seen_overflows[LINE_B] > refusals ||
      refusals - (seen_overflows[LINE_A] + seen_overflows[LINE_B]) > stream_gaps[0]) begin
    fail($sformatf("%0d overflows counted for %0d refusals and %0d GAP records",
                   seen_overflows[LINE_A] + seen_overflows[LINE_B], refusals, stream_gaps[0]));
  end
  $display("quota refusal: %0d refusals, %0d overflows, %0d GAP records, %0d frames delivered",
           refusals, seen_overflows[LINE_A] + seen_overflows[LINE_B], stream_gaps[0],
           stream_frames[0]);
  seen_overflows[LINE_A] = 0;
  seen_overflows[LINE_B] = 0;
  checkpoint("quota refusal");
endtask

// Holes [1002,1003) and [1004,1005) are kept and [1006,1008) is not. Once recovery has filled
// the kept holes, F follows D to 1006, and responses [1006,1007) and [1007,1008) come back to
// back. The drain's report of [1006,1008) arrives offset cycles after the first response's
// header, before, during or after the second response's decision.
task automatic stale_report(int offset);
  jfh_arb_frame first;
  jfh_arb_frame second;
  longint header;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 2);
  send_new(LINE_A, 0, 1003, 1);
  send_new(LINE_A, 0, 1005, 1);
  send_new(LINE_A, 0, 1008, 2);
  wait_rx();
  send_new(REC_LINE, 0, 1002, 1);
  send_new(REC_LINE, 0, 1004, 1);
  wait_rx();
  for (int t = 0; t < 2000 && gb_drain[0] != 1006; t++) tick();
  if (gb_drain[0] != 1006 || !arb_feed_view[0].hole_overflow || arb_feed_view[0].hole_valid) begin
    fail($sformatf("offset %0d: D=%0d overflow %0d hole %0d before the responses", offset,
                   gb_drain[0], arb_feed_view[0].hole_overflow, arb_feed_view[0].hole_valid));
  end
  first  = make_frame(REC_LINE, 0, 1006, 1);
  second = make_frame(REC_LINE, 0, 1007, 1);
  send(first);
  send(second);
  wait_decided(first);
  header = cycle;
  tick(offset);
  begin
    jfh_hole_t hole;
    hole.feed = '0;
    hole.epoch = arb_feed_view[0].epoch;
    hole.first = 1006;
    hole.last_end = 1008;
    gb_arb_hole_valid <= 1'b1;
    gb_arb_hole <= hole;
    tick();
    gb_arb_hole_valid <= 1'b0;
  end
  for (int t = 0; t < 200; t++) begin
    tick();
    if (arb_feed_view[0].hole_valid &&
        !seq_before(arb_feed_view[0].frontier, arb_feed_view[0].hole_end)) begin
      fail($sformatf("offset %0d: F=%0d past the head hole ending at %0d", offset,
                     arb_feed_view[0].frontier, arb_feed_view[0].hole_end));
      break;
    end
  end
  settle();
  expect_delivered(0, 1010, $sformatf("stale report, offset %0d", offset));
  if (arb_feed_view[0].hole_valid || arb_feed_view[0].frontier != 1010 ||
      arb_feed_view[0].expected != 1010) begin
    fail($sformatf("offset %0d: hole %0d F=%0d N=%0d after the fills", offset,
                   arb_feed_view[0].hole_valid, arb_feed_view[0].frontier,
                   arb_feed_view[0].expected));
  end
  if (seen_opened[0] != 3 || seen_filled[0] != 3) begin
    fail($sformatf("offset %0d: %0d holes opened and %0d filled, expected 3 and 3", offset,
                   seen_opened[0], seen_filled[0]));
  end
  if (second.decide_cycle - header < 4) begin
    fail($sformatf("responses %0d cycles apart", second.decide_cycle - header));
  end
endtask

// The same hole past the FIFO, reported while a long response for it holds the head lock and
// then ends bad. The hole is declared lost and its GAP covers the whole report.
task automatic stale_report_abort(int offset);
  jfh_arb_frame fill;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 2);
  send_new(LINE_A, 0, 1003, 1);
  send_new(LINE_A, 0, 1005, 1);
  send_new(LINE_A, 0, 1008, 2);
  wait_rx();
  send_new(REC_LINE, 0, 1002, 1);
  send_new(REC_LINE, 0, 1004, 1);
  wait_rx();
  for (int t = 0; t < 2000 && gb_drain[0] != 1006; t++) tick();
  fill = sized_frame(REC_LINE, 0, 1006, 1, 1400);
  fill.fcs_error = 1'b1;
  send(fill);
  wait_decided(fill);
  tick(offset);
  begin
    jfh_hole_t hole;
    hole.feed = '0;
    hole.epoch = arb_feed_view[0].epoch;
    hole.first = 1006;
    hole.last_end = 1008;
    gb_arb_hole_valid <= 1'b1;
    gb_arb_hole <= hole;
    tick();
    gb_arb_hole_valid <= 1'b0;
  end
  wait_ended(fill);
  for (int t = 0; t < 200 && !(arb_feed_view[0].hole_valid && !arb_feed_view[0].head_locked); t++)
    tick();
  if (!arb_feed_view[0].hole_valid || arb_feed_view[0].frontier != 1006 ||
      arb_feed_view[0].hole_end != 1008) begin
    fail($sformatf("offset %0d: after the aborted fill hole %0d F=%0d H=%0d, expected [1006,1008)",
                   offset, arb_feed_view[0].hole_valid, arb_feed_view[0].frontier,
                   arb_feed_view[0].hole_end));
  end
  declare_loss(0);
  settle();
  expect_delivered(0, 1010, $sformatf("aborted fill under a report, offset %0d", offset));
  if (arb_feed_view[0].hole_valid || arb_feed_view[0].frontier != 1010) begin
    fail($sformatf("offset %0d: hole %0d F=%0d after the loss", offset,
                   arb_feed_view[0].hole_valid, arb_feed_view[0].frontier));
  end
endtask

task automatic test_stale_report();
  check_decisions = 1'b0;
  for (int offset = 1; offset <= 16; offset++) stale_report(offset);
  for (int offset = 1; offset <= 8; offset++) stale_report_abort(offset);
  checkpoint("stale report");
endtask

// the recovery unit declares a head gap lost once no declaration of the feed is pending
task automatic declare_head_gap(int f);
  if (arb_feed_view[f].hole_valid && !arb_feed_view[f].head_locked && !loss_active &&
      loss_queue.size() == 0 && !gb_loss[f]) begin
    declare_loss(f);
  end
endtask

// Line A alone carries [1000,1002), loses [1002,1004) and then sends frames of two messages 60
// cycles apart, while every reservation of the feed is refused and the output is idle. The first
// frame after the loss opens the hole and waits for its GAP, and is then cut through like every
// frame after it.
task automatic test_refused_wait();
  int refused_before;
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 1000, 2);
  settle();
  refuse_feed[0] = 1'b1;
  refused_before = refusals;
  for (int i = 0; i < 10; i++) begin
    send_new(LINE_A, 0, 1004 + seq_t'(2 * i), 2, (i == 0) ? 0 : 60 - MIN_FRAME_GAP);
  end
  for (int t = 0; t < 3000 && !(rx_idle() && stream_next[0] == 1024); t++) begin
    tick();
    declare_head_gap(0);
  end
  settle();
  refuse_feed[0] = 1'b0;
  expect_delivered(0, 1024, "refused wait");
  if (stream_frames[0] != 11 || stream_gaps[0] != 1) begin
    fail($sformatf("%0d frames and %0d GAP records delivered, expected 11 and 1",
                   stream_frames[0], stream_gaps[0]));
  end
  if (refusals == refused_before) fail("no reservation of the feed was refused");
  $display("refused wait: %0d reservations refused, %0d overflows", refusals - refused_before,
           seen_overflows[LINE_A]);
  checkpoint("refused wait");
endtask

// Feeds 0 and 1 on pair 0, every reservation of feed 0 refused. A refused heartbeat reveals feed
// 0's hole [1002,1004), which is declared lost while the output is stalled, so its GAP cannot be
// handed over. Both lines then carry in-order frames of feed 0 between frames of feed 1. Feed 0's
// frames would be buffered, so they are refused instead of waiting for the GAP, and feed 1's
// frames behind them are buffered with no header lost.
task automatic test_record_stall();
  localparam int ROUNDS = 45;
  seq_t s0;
  seq_t s1;
  int refused_before;
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  enable_feed(1, 0);
  begin
    jfh_arb_frame frame;
    frame = make_frame(LINE_A, 0, 1000, 2);
    send(frame);
    send(copy_frame(frame, LINE_B), 3);
    frame = make_frame(LINE_A, 1, 5000, 4);
    send(frame);
    send(copy_frame(frame, LINE_B), 3);
  end
  settle();

  out_hold[0] = 1'b1;
  refuse_feed[0] = 1'b1;
  refused_before = refusals;
  send_new(LINE_A, 0, 1004, 0);
  for (int t = 0; t < 2000 && closes_seen[0][int'(CLOSE_LOSS)] == 0; t++) begin
    tick();
    declare_head_gap(0);
  end
  if (closes_seen[0][int'(CLOSE_LOSS)] != 1) fail("the hole revealed by the heartbeat was not lost");

  s0 = 1004;
  s1 = 5004;
  for (int i = 0; i < ROUNDS; i++) begin
    jfh_arb_frame frame;
    frame = make_frame(LINE_A, 0, s0, 2);
    send(frame);
    send(copy_frame(frame, LINE_B), 2);
    frame = make_frame(LINE_A, 1, s1, 4);
    send(frame);
    send(copy_frame(frame, LINE_B), 2);
    s0 += 2;
    s1 += 4;
  end
  wait_rx(200);
  if (stream_gaps[0] != 0) fail("a GAP record left the stalled output");
  refuse_feed[0] = 1'b0;
  out_hold[0] = 1'b0;
  // the holes that the refusals opened and declared go out before the last frame reveals the
  // rest, so that frame's hole is kept
  for (int t = 0; t < 4000 && arb_feed_view[0].hole_valid; t++) begin
    tick();
    declare_head_gap(0);
  end
  send_new(LINE_A, 0, s0, 2);
  for (int t = 0; t < 20000 && !(rx_idle() && buffer_idle()); t++) begin
    tick();
    declare_head_gap(0);
  end
  settle();
  expect_delivered(0, s0 + 2, "record stall, feed 0");
  expect_delivered(1, s1, "record stall, feed 1");
  if (seen_overflows[LINE_A] + seen_overflows[LINE_B] != refusals - refused_before) begin
    fail($sformatf("%0d overflows counted for %0d refusals",
                   seen_overflows[LINE_A] + seen_overflows[LINE_B], refusals - refused_before));
  end
  seen_overflows[LINE_A] = 0;
  seen_overflows[LINE_B] = 0;
  checkpoint("record stall");
endtask

// Line A's frame [1, 3) of a newer session is refused with nothing of the feed buffered, and
// line B's copy follows 20 cycles later, ahead of the next frames of the session. Whichever
// frame changes the session, [1, 3) is delivered and no frame of the new session reaches the
// output ahead of its SES record.
task automatic test_refused_session();
  jfh_arb_frame change;
  int refused_before;
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  begin
    jfh_arb_frame frame;
    frame = make_frame(LINE_A, 0, 1000, 2);
    send(frame);
    send(copy_frame(frame, LINE_B), 3);
  end
  settle();
  refuse_feed[0] = 1'b1;
  refused_before = refusals;
  change = make_frame(LINE_A, 0, 1, 2, SESSION_TWO);
  send(change);
  send(copy_frame(change, LINE_B), 20);
  for (int t = 0; t < 200 && refusals == refused_before; t++) tick();
  refuse_feed[0] = 1'b0;
  if (refusals == refused_before) fail("the session change was not refused");
  wait_rx(60);
  for (int i = 0; i < 4; i++) begin
    jfh_arb_frame frame;
    frame = make_frame(LINE_A, 0, 3 + seq_t'(2 * i), 2, SESSION_TWO);
    send(frame, 20);
    send(copy_frame(frame, LINE_B), 20);
  end
  for (int t = 0; t < 5000 && !(rx_idle() && buffer_idle()); t++) begin
    tick();
    declare_head_gap(0);
  end
  settle();
  expect_delivered(0, 11, "refused session change");
  if (stream_sessions[0] != 1 || stream_gaps[0] != 0 || arb_feed_view[0].session != SESSION_TWO)
  begin
    fail($sformatf("%0d SES and %0d GAP records, session %h", stream_sessions[0], stream_gaps[0],
                   arb_feed_view[0].session));
  end
  if (seen_overflows[LINE_A] + seen_overflows[LINE_B] != 1) begin
    fail($sformatf("%0d overflows for the one refused frame",
                   seen_overflows[LINE_A] + seen_overflows[LINE_B]));
  end
  seen_overflows[LINE_A] = 0;
  seen_overflows[LINE_B] = 0;
  checkpoint("refused session change");
endtask


// The bench stands in for jfh_recover: it declares the head gap lost whenever the view shows it
// marked lost, one declaration at a time.
task automatic recover_marked(int f, int cycles);
  for (int t = 0; t < cycles; t++) begin
    tick();
    if (arb_feed_view[f].hole_valid && arb_feed_view[f].hole_lose &&
        !arb_feed_view[f].head_locked && !loss_active && loss_queue.size() == 0 && !gb_loss[f] &&
        !gb_loss_next[f]) begin
      declare_loss(f);
    end
  end
endtask

function automatic void expect_gaps(int f, seq_t first[$], seq_t last_end[$], string where);
  bit same;
  same = gap_log_first[f].size() == first.size();
  foreach (first[i]) begin
    if (same && (gap_log_first[f][i] != first[i] || gap_log_end[f][i] != last_end[i])) same = 1'b0;
  end
  if (!same) begin
    string seen;
    string wanted;
    seen = "";
    wanted = "";
    foreach (gap_log_first[f][i]) seen = {seen, $sformatf(" [%0d,%0d)", gap_log_first[f][i],
                                                          gap_log_end[f][i])};
    foreach (first[i]) wanted = {wanted, $sformatf(" [%0d,%0d)", first[i], last_end[i])};
    fail($sformatf("%s: feed %0d GAP records%s, expected%s", where, f, seen, wanted));
  end
  gap_log_first[f].delete();
  gap_log_end[f].delete();
endfunction

// Hole [s, s+2) is open when both copies of the frame [s+6, s+8) are refused, line B's offset
// cycles after line A's. The first refusal declares that hole lost, so the second copy reveals
// [s+4, s+6), and the two holes give two GAP records.
task automatic refused_copies(int offset, ref seq_t s);
  jfh_arb_frame first;
  jfh_arb_frame second;
  int marked;
  send_new(LINE_A, 0, s + 2, 2);
  wait_rx();
  if (!arb_feed_view[0].hole_valid || arb_feed_view[0].hole_lose) begin
    fail($sformatf("offset %0d: hole [%0d,%0d) not open before the refusals", offset, s, s + 2));
  end
  refuse_feed[0] = 1'b1;
  first = make_frame(LINE_A, 0, s + 6, 2);
  second = copy_frame(first, LINE_B);
  send(first);
  send(second, offset);
  wait_decided(first);
  marked = -1;
  for (int t = 0; t < 16 && marked < 0; t++) begin
    tick();
    if (arb_feed_view[0].hole_valid && arb_feed_view[0].hole_lose) marked = t;
  end
  if (marked < 0) begin
    fail($sformatf("offset %0d: the refusal of %s left the head gap unmarked", offset,
                   first.describe()));
  end
  wait_decided(second);
  tick(6);
  if (arb_feed_view[0].expected != s + 6) begin
    fail($sformatf("offset %0d: N=%0d after the second copy, expected %0d", offset,
                   arb_feed_view[0].expected, s + 6));
  end
  recover_marked(0, 300);
  wait_rx();
  refuse_feed[0] = 1'b0;
  send_new(LINE_A, 0, s + 8, 2);
  wait_rx();
  send_new(REC_LINE, 0, s + 6, 2);
  settle();
  expect_delivered(0, s + 10, $sformatf("refused copies, offset %0d", offset));
  expect_gaps(0, '{s, s + 4}, '{s + 2, s + 6}, $sformatf("refused copies, offset %0d", offset));
  s += 10;
endtask

task automatic test_refused_copies();
  seq_t s;
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  s = 1000;
  send_new(LINE_A, 0, s, 2);
  settle();
  s += 2;
  for (int offset = 0; offset <= 6; offset++) refused_copies(offset, s);
  seen_overflows[LINE_A] = 0;
  seen_overflows[LINE_B] = 0;
  checkpoint("refused copies");
endtask

// A refused frame's hole has committed, and the feed is disabled offset cycles after the
// frame's END, before any loss is declared. With two copies, the first refusal has marked the
// hole [s, s+2) before it, and the second copy's hole follows a buffered frame. Every hole gives
// its GAP record in sequence order.
task automatic disable_refused(int offset, bit copies);
  seq_t s;
  jfh_arb_frame first;
  jfh_arb_frame second;
  enable_feed(0, 0);
  gap_log_first[0].delete();
  gap_log_end[0].delete();
  s = 2000;
  send_new(LINE_A, 0, s, 2);
  settle();
  s += 2;
  if (copies) begin
    send_new(LINE_A, 0, s + 2, 2);
    wait_rx();
  end
  refuse_feed[0] = 1'b1;
  first = make_frame(LINE_A, 0, s + 6, 2);
  send(first);
  if (copies) begin
    second = copy_frame(first, LINE_B);
    send(second, 2);
    wait_ended(second);
  end else begin
    wait_ended(first);
  end
  tick(offset);
  disable_feed(0);
  // a copy still undecided when its END came is decided with the old enable, and refused
  settle();
  refuse_feed[0] = 1'b0;
  if (copies) begin
    expect_delivered(0, s + 6, $sformatf("disable after two refused copies, offset %0d", offset));
    expect_gaps(0, '{s, s + 4}, '{s + 2, s + 6}, $sformatf(
                "disable after two refused copies, offset %0d", offset));
  end else begin
    expect_delivered(0, s + 6, $sformatf("disable after a refused frame, offset %0d", offset));
    expect_gaps(0, '{s}, '{s + 6}, $sformatf("disable after a refused frame, offset %0d", offset));
  end
  if (arb_feed_view[0].busy) fail("feed busy after the disable drained");
  seen_overflows[LINE_A] = 0;
  seen_overflows[LINE_B] = 0;
endtask

task automatic test_disable_refused();
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  for (int offset = 0; offset <= 4; offset++) disable_refused(offset, 1'b0);
  for (int offset = 0; offset <= 4; offset++) disable_refused(offset, 1'b1);
  checkpoint("disable after refusals");
endtask

// Every reservation of the feed is refused when a session change arrives, as a frame and as a
// heartbeat, with a hole of the old epoch open in the second case. The change still takes
// effect at its END good: the old holes go out as GAP records, then SES, and the new epoch's
// hole [1, s) is lost at once.
task automatic session_refused(bit beat);
  jfh_arb_frame change;
  seq_t s;
  enable_feed(0, 0);
  gap_log_first[0].delete();
  gap_log_end[0].delete();
  stream_sessions[0] = 0;
  send_new(LINE_A, 0, 90, 10);
  settle();
  if (beat) begin
    send_new(LINE_A, 0, 102, 2);
    wait_rx();
  end
  refuse_feed[0] = 1'b1;
  s = beat ? 20 : 6;
  change = make_frame(LINE_A, 0, s, beat ? 0 : 4, SESSION_TWO);
  send(change);
  wait_ended(change);
  tick(4);
  if (arb_feed_view[0].session != SESSION_TWO || arb_feed_view[0].expected != s) begin
    fail($sformatf("beat %0d: session %h N=%0d after the refused change", beat,
                   arb_feed_view[0].session, arb_feed_view[0].expected));
  end
  recover_marked(0, 400);
  refuse_feed[0] = 1'b0;
  if (beat) begin
    send(make_frame(LINE_A, 0, s, 2, SESSION_TWO));
    settle();
    expect_delivered(0, s + 2, "refused session heartbeat");
    expect_gaps(0, '{100, 1}, '{102, s}, "refused session heartbeat");
  end else begin
    send(make_frame(LINE_A, 0, s + 4, 2, SESSION_TWO));
    wait_rx();
    send(make_frame(REC_LINE, 0, s, 4, SESSION_TWO));
    settle();
    expect_delivered(0, s + 6, "refused session frame");
    expect_gaps(0, '{1}, '{s}, "refused session frame");
  end
  if (stream_sessions[0] != 1) begin
    fail($sformatf("beat %0d: %0d SES records", beat, stream_sessions[0]));
  end
  seen_overflows[LINE_A] = 0;
endtask

task automatic test_session_refused();
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  session_refused(1'b0);
  session_refused(1'b1);
  checkpoint("refused session change");
endtask


// jfh_recover tags a declaration with the view of the cycle before its offer. Holes [100,110)
// and [120,130). A response fills [100, 100 + part) and ends good, and a declaration tagged
// with F = 100 from before that END is offered offset cycles after it. It applies to what is
// left of the first hole, or is dropped when the response closed it, and never reaches
// [120,130).
task automatic loss_stale_tag(int part, int offset);
  jfh_arb_frame fill;
  for (int k = 0; k < 3; k++) closes_seen[0][k] = 0;
  losses_dropped = 0;
  enable_feed(0, 0);
  send_new(LINE_A, 0, 90, 10);
  send_new(LINE_A, 0, 110, 10);
  send_new(LINE_A, 0, 130, 10);
  wait_rx(40);
  fill = sized_frame(REC_LINE, 0, 100, part, part * 40);
  send(fill);
  wait_ended(fill);
  tick(offset);
  declare_loss_tagged(0, arb_feed_view[0].epoch, 100);
  wait_lines();
  if (part < 10) begin
    if (closes_seen[0][int'(CLOSE_LOSS)] != 1) begin
      fail($sformatf("part %0d offset %0d: the rest of the first hole was not declared lost",
                     part, offset));
    end
  end else if (closes_seen[0][int'(CLOSE_LOSS)] != 0 || losses_dropped != 1) begin
    fail($sformatf("part %0d offset %0d: a stale declaration reached the drain", part, offset));
  end
  if (!arb_feed_view[0].hole_valid || arb_feed_view[0].hole_end != 130) begin
    fail($sformatf("part %0d offset %0d: the hole [120,130) was popped", part, offset));
  end
  send_new(REC_LINE, 0, 120, 10);
  settle();
  expect_delivered(0, 140, $sformatf("stale tag, part %0d offset %0d", part, offset));
  checkpoint($sformatf("stale tag, part %0d offset %0d", part, offset));
endtask

task automatic test_loss_stale_tag();
  for (int offset = 0; offset <= 2; offset++) begin
    loss_stale_tag(5, offset);
    loss_stale_tag(10, offset);
  end
endtask

// Holes [1002,1004) and [1006,1008) are open when both copies of [1010,1012) are refused,
// line B's offset cycles after line A's. The first refusal declares the head hole lost and the
// second the next one, so both give GAP records and the feed goes on in order.
task automatic refused_two_holes(int offset);
  jfh_arb_frame first;
  enable_feed(0, 0);
  gap_log_first[0].delete();
  gap_log_end[0].delete();
  send_new(LINE_A, 0, 1000, 2);
  send_new(LINE_A, 0, 1004, 2);
  send_new(LINE_A, 0, 1008, 2);
  wait_rx();
  refuse_feed[0] = 1'b1;
  first = make_frame(LINE_A, 0, 1010, 2);
  send(first);
  send(copy_frame(first, LINE_B), offset);
  recover_marked(0, 400);
  refuse_feed[0] = 1'b0;
  send_new(LINE_A, 0, 1010, 2);
  settle();
  expect_delivered(0, 1012, $sformatf("two holes, offset %0d", offset));
  expect_gaps(0, '{1002, 1006}, '{1004, 1008}, $sformatf("two holes, offset %0d", offset));
  seen_overflows[LINE_A] = 0;
  seen_overflows[LINE_B] = 0;
endtask

task automatic test_refused_two_holes();
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  for (int offset = 0; offset <= 3; offset++) refused_two_holes(offset);
  checkpoint("refused two holes");
endtask

// Hole [1002,1003) is open behind the buffered [1003,1004). Line A's [1004,1005) is refused and
// declares that hole lost. A long response for the hole is then granted, and line A's
// [1005,1006), which would reveal [1004,1005), is refused while that fill has not ended, so it
// opens no hole. The response ends bad, the
// declared hole goes out as a GAP, and a later frame reveals [1004,1006), which recovery fills.
task automatic test_refused_under_fill();
  jfh_arb_frame fill;
  jfh_arb_frame refused;
  check_decisions  = 1'b0;
  ct_ready_percent = 100;
  enable_feed(0, 0);
  gap_log_first[0].delete();
  gap_log_end[0].delete();
  send_new(LINE_A, 0, 1000, 2);
  send_new(LINE_A, 0, 1003, 1);
  wait_rx();
  refuse_feed[0] = 1'b1;
  send_new(LINE_A, 0, 1004, 1);
  wait_rx();
  if (!arb_feed_view[0].hole_lose) fail("the refusal did not declare the hole [1002,1003)");
  refuse_feed[0] = 1'b0;
  fill = sized_frame(REC_LINE, 0, 1002, 1, 1400);
  fill.fcs_error = 1'b1;
  send(fill);
  for (int t = 0; t < 200 && !arb_feed_view[0].head_locked; t++) tick();
  if (!arb_feed_view[0].head_locked) fail("the response for [1002,1003) holds no head lock");
  refuse_feed[0] = 1'b1;
  refused = make_frame(LINE_A, 0, 1005, 1);
  send(refused);
  wait_decided(refused);
  tick(8);
  if (fill.ended) fail("the fill ended before the second refusal was decided");
  wait_ended(fill);
  tick(4);
  if (!arb_feed_view[0].hole_valid || arb_feed_view[0].hole_end != 1003 ||
      arb_feed_view[0].expected != 1004) begin
    fail($sformatf("after the aborted fill hole %0d H=%0d N=%0d, expected [1002,1003) and 1004",
                   arb_feed_view[0].hole_valid, arb_feed_view[0].hole_end,
                   arb_feed_view[0].expected));
  end
  recover_marked(0, 400);
  refuse_feed[0] = 1'b0;
  send_new(LINE_A, 0, 1006, 1);
  wait_rx();
  send_new(REC_LINE, 0, 1004, 2);
  settle();
  expect_delivered(0, 1007, "refusal under a fill");
  expect_gaps(0, '{1002}, '{1003}, "refusal under a fill");
  if (seen_overflows[LINE_A] != 2) begin
    fail($sformatf("%0d overflows for the two refused frames", seen_overflows[LINE_A]));
  end
  seen_overflows[LINE_A] = 0;
  checkpoint("refusal under a fill");
endtask

// a heartbeat whose END comes some words after its header, padded on the wire
function automatic jfh_arb_frame long_beat(int line, seq_t seq, int words,
                                           session_t session = SESSION_ONE);
  jfh_arb_frame frame;
  frame = make_frame(line, 0, seq, 0, session);
  while (frame.data.size() < words) frame.data.push_back('0);
  frame.words_to_send = words;
  return frame;
endfunction

// A heartbeat is decided at its header, ahead of a frame of the other line whose header comes
// 1 to 6 cycles later, also when its END is still to come: as the first frame after enable, at
// N + 10 in a started feed, with a newer session, and ending bad after its decision.
task automatic test_beat_word7();
  int lengths[3];
  int sessions;
  lengths = '{2, 3, 6};
  for (int d = 1; d <= 6; d++) begin
    foreach (lengths[k]) begin
      string where;
      where = $sformatf("B %0d cycles behind a heartbeat of %0d words", d, lengths[k]);
      enable_feed(0, 0);
      send(long_beat(LINE_A, 1020, lengths[k]));
      send_new(LINE_B, 0, 1000, 20, d);
      wait_rx();
      send_new(LINE_A, 0, 1020, 2);
      settle();
      expect_delivered(0, 1022, {where, ", first frame"});
      checkpoint({where, ", first frame"});

      enable_feed(0, 0);
      send_new(LINE_A, 0, 1000, 10);
      wait_rx();
      send(long_beat(LINE_A, 1020, lengths[k]));
      send_new(LINE_B, 0, 1015, 7, d);
      wait_rx();
      send_new(LINE_B, 0, 1010, 10);
      wait_rx();
      send_new(LINE_A, 0, 1022, 2);
      settle();
      expect_delivered(0, 1024, {where, ", started"});
      if (seen_opened[0] != 1) fail($sformatf("%s: %0d holes opened", where, seen_opened[0]));
      checkpoint({where, ", started"});

      enable_feed(0, 0);
      sessions = stream_sessions[0];
      send_new(LINE_A, 0, 1000, 10);
      wait_rx();
      send(long_beat(LINE_A, 20, lengths[k], SESSION_TWO));
      send_new(LINE_B, 0, 1010, 5, d);
      wait_rx();
      send(make_frame(REC_LINE, 0, 1, 19, SESSION_TWO));
      settle();
      expect_delivered(0, 20, {where, ", newer session"});
      if (stream_sessions[0] != sessions + 1) begin
        fail($sformatf("%s: %0d SES records", where, stream_sessions[0] - sessions));
      end
      checkpoint({where, ", newer session"});
    end
  end

  // a heartbeat that ends bad after its decision leaves no hole, and as the first frame leaves
  // the feed to the other line's frame
  for (int d = 1; d <= 3; d++) begin
    jfh_arb_frame beat;
    enable_feed(0, 0);
    send_new(LINE_A, 0, 1000, 10);
    wait_rx();
    beat = long_beat(LINE_A, 1020, 6);
    beat.fcs_error = 1'b1;
    send(beat);
    send_new(LINE_B, 0, 1010, 5, d);
    settle();
    expect_delivered(0, 1015, $sformatf("bad heartbeat, B %0d cycles behind", d));
    if (seen_opened[0] != 0) fail($sformatf("bad heartbeat: %0d holes opened", seen_opened[0]));
    checkpoint($sformatf("bad heartbeat, B %0d cycles behind", d));

    enable_feed(0, 0);
    beat = long_beat(LINE_A, 1020, 6);
    beat.fcs_error = 1'b1;
    send(beat);
    send_new(LINE_B, 0, 1000, 20, d);
    settle();
    expect_delivered(0, 1020, $sformatf("bad first heartbeat, B %0d cycles behind", d));
    checkpoint($sformatf("bad first heartbeat, B %0d cycles behind", d));
  end
endtask

task automatic run_decide_test(string name);
  case (name)
    "beat_word7": test_beat_word7();
    "end_race": test_end_race();
    "skew_latency": test_skew_latency();
    "tail_hole_fill": test_tail_hole_fill();
    "loss_fill": test_loss_fill();
    "loss_epoch": test_loss_epoch();
    "third_epoch": test_third_epoch();
    "disable_old_epoch": test_disable_old_epoch();
    "session_order": test_session_order();
    "pick_order": test_pick_order();
    "fill_two_holes": test_fill_two_holes();
    "response_under_fill": test_response_under_fill();
    "disable_after_word7": test_disable_after_word7();
    "disable_deferred": test_disable_deferred();
    "fill_past_expected": test_fill_past_expected();
    "quota_reveal": test_quota_reveal();
    "stale_report": test_stale_report();
    "refused_wait": test_refused_wait();
    "record_stall": test_record_stall();
    "refused_session": test_refused_session();
    "refused_copies": test_refused_copies();
    "disable_refused": test_disable_refused();
    "session_refused": test_session_refused();
    "loss_stale_tag": test_loss_stale_tag();
    "refused_two_holes": test_refused_two_holes();
    "refused_under_fill": test_refused_under_fill();
    default: fail({"unknown test ", name});
  endcase
endtask
