localparam int ONE_PAGE_AREA = (4 * PAGE_ROWS - 2) * KEEP_W - KEEP_W;

// sequence distance in serial order, at any SEQ_W
function automatic int span(seq_t first, seq_t last_end);
  seq_t distance;
  distance = last_end - first;
  return int'(distance);
endfunction

function automatic int small_count();
  return (SEQ_W == 8) ? 2 : 8;
endfunction

function automatic int random_area(int count);
  if (SEQ_W == 8) return count * 2 + count * $urandom_range(8, 1);
  if ($urandom_range(9) == 0) return count * 2 + count * $urandom_range(180, 40);
  return count * 2 + count * $urandom_range(24, 1);
endfunction

function automatic int big_quota_kib();
  return (SEQ_W == 8) ? 2 : 64;
endfunction

function automatic int feed_lane(int f);
  return pair_of_feed(f);
endfunction

// pages of a feed still waiting for their reservation
function automatic int queued_pages(int f);
  int total;
  total = 0;
  for (int l = 0; l < NLANES; l++) begin
    foreach (rsv_queue[l][i]) if (rsv_queue[l][i].feed == f) total += rsv_queue[l][i].pages;
    if (rsv_current[l] != null && rsv_current[l].feed == f) total += rsv_current[l].pages;
  end
  return total;
endfunction

function automatic bit writes_of_feed(int f, bit fills_only);
  for (int l = 0; l < NLANES; l++) begin
    foreach (rsv_queue[l][i]) begin
      if (rsv_queue[l][i].feed == f && (!fills_only || rsv_queue[l][i].list == LIST_FILL)) return 1;
    end
    foreach (write_queue[l][i]) begin
      if (write_queue[l][i].feed == f && (!fills_only || write_queue[l][i].list == LIST_FILL))
        return 1;
    end
    foreach (retire_queue[l][i]) begin
      if (retire_queue[l][i].feed == f && (!fills_only || retire_queue[l][i].list == LIST_FILL))
        return 1;
    end
    if (rsv_current[l] != null && rsv_current[l].feed == f &&
          (!fills_only || rsv_current[l].list == LIST_FILL))
      return 1;
    if (rsv_previous[l] != null && rsv_previous[l].feed == f &&
          (!fills_only || rsv_previous[l].list == LIST_FILL))
      return 1;
    if (write_phase[l] != 0 && write_frame[l].feed == f &&
          (!fills_only || write_frame[l].list == LIST_FILL))
      return 1;
  end
  return 0;
endfunction

task automatic expect_quiet(int f, int cycles, string where);
  int before_frames;
  int before_drained;
  before_frames  = feed_ref[f].output_frames + feed_ref[f].gaps;
  before_drained = feed_ref[f].drained_events;
  tick(cycles);
  if (feed_ref[f].output_frames + feed_ref[f].gaps != before_frames ||
        feed_ref[f].drained_events != before_drained) begin
    fail($sformatf("%s: feed %0d drained while it had to wait", where, f));
  end
endtask

task automatic test_basic();
  seq_t next[NFEEDS];
  csr_cfg.floor_pages <= (SEQ_W == 8) ? '0 : 4;
  for (int f = 0; f < NFEEDS; f++) begin
    enable_feed(f, f % NPAIRS, big_quota_kib());
    next[f] = seq_base() + seq_t'(f * 7);
    dset(f, next[f]);
  end
  tick(2);
  for (int i = 0; i < 24; i++) begin
    for (int f = 0; f < NFEEDS; f++) begin
      int count;
      count = $urandom_range(small_count(), 1);
      send(make_frame(f, LIST_BUF, next[f], count, random_area(count)));
      next[f] += seq_t'(count);
    end
    if (SEQ_W == 8) wait_drained();
  end
  wait_drained();
  checkpoint("basic");
endtask

// frames on every write port, markers and rewound frames
task automatic test_ports();
  seq_t next[NFEEDS];
  seq_t hole_start[NFEEDS][$];
  seq_t hole_end[NFEEDS][$];
  csr_cfg.floor_pages <= 4;
  for (int f = 0; f < NFEEDS; f++) begin
    enable_feed(f, f % NPAIRS, big_quota_kib());
    next[f] = seq_base() + seq_t'(100 * f);
    dset(f, next[f]);
  end
  for (int round = 0; round < 8; round++) begin
    for (int i = 0; i < 6; i++) begin
      for (int f = 0; f < NFEEDS; f++) begin
        int action;
        int count;
        int skip;
        jfh_gb_frame frame;
        action = $urandom_range(9);
        count  = $urandom_range(small_count(), 1);
        skip   = $urandom_range(4, 1);
        if (action < 5) begin
          send(make_frame(f, LIST_BUF, next[f], count, random_area(count)));
          next[f] += seq_t'(count);
        end else if (action < 7) begin
          hole_start[f].push_back(next[f]);
          hole_end[f].push_back(next[f] + seq_t'(skip));
          send(make_frame(f, LIST_BUF, next[f] + seq_t'(skip), count, random_area(count)));
          next[f] += seq_t'(skip + count);
        end else if (action < 8) begin
          hole_start[f].push_back(next[f]);
          hole_end[f].push_back(next[f] + seq_t'(skip));
          next[f] += seq_t'(skip);
          send(make_frame(f, LIST_BUF, next[f], 0));
        end else begin
          frame = make_frame(f, LIST_BUF, next[f], count, random_area(count));
          make_bad(frame, action == 9);
          send(frame);
        end
      end
    end
    // fills of this round on one lane per feed, alternating with the round
    for (int f = 0; f < NFEEDS; f++) begin
      while (hole_start[f].size() != 0) begin
        seq_t first;
        seq_t last_end;
        jfh_gb_frame frame;
        first = hole_start[f].pop_front();
        last_end = hole_end[f].pop_front();
        frame = make_frame(f, LIST_FILL, first, span(first, last_end),
                           random_area(span(first, last_end)));
        send(frame, (round % 2 == 0) ? REC_LANE : feed_lane(f));
      end
    end
    wait_written();
  end
  wait_drained();
  checkpoint("ports");
endtask

task automatic test_dr1();
  seq_t base;
  base = seq_base();
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, base);
  hold_sinks(1);
  send(make_frame(0, LIST_BUF, base, 10, 40));
  send(make_frame(0, LIST_BUF, base + 20, 10, 40));
  wait_written();
  send(make_frame(0, LIST_FILL, base + 10, 10, 40));
  wait_written();
  tick(50);
  hold_sinks(0);
  wait_drained();
  checkpoint("dr1 buffered first");

  // the fill joins before the buffered frame below it
  hold_sinks(1);
  send(make_frame(0, LIST_FILL, base + 40, 10, 40));
  wait_written();
  send(make_frame(0, LIST_BUF, base + 30, 10, 40));
  send(make_frame(0, LIST_BUF, base + 50, 10, 40));
  wait_written();
  tick(50);
  hold_sinks(0);
  wait_drained();
  checkpoint("dr1 fill first");
endtask

task automatic test_dr2();
  seq_t base;
  base = (SEQ_W == 8) ? seq_t'(250) : seq_t'(64'hFFFF_FFFF_FFFF_FFF8);
  csr_cfg.floor_pages <= '0;
  enable_feed(0, 0, big_quota_kib());

  // first frame cut through, then an appended one must follow it
  dset(0, base);
  tick(4);
  dset(0, base + 4);
  tick(4);
  send(make_frame(0, LIST_BUF, base + 4, 3, 20));
  wait_drained();
  checkpoint("dr2 after cut-through");

  dset(0, base + 10);
  tick(4);
  send(make_frame(0, LIST_BUF, base + 14, 3, 20));
  wait_written();
  expect_quiet(0, 100, "dr2 hole");
  close(CLOSE_LOSS, 0, base + 10, base + 14);
  wait_drained();
  checkpoint("dr2 loss");

  // a loss ahead of D waits until a cut-through END brings D to it
  close(CLOSE_LOSS, 0, base + 20, base + 24);
  send(make_frame(0, LIST_BUF, base + 24, 2, 10));
  wait_written();
  expect_quiet(0, 100, "dr2 loss ahead of D");
  dset(0, base + 20);
  wait_drained();
  checkpoint("dr2 late loss");
endtask

task automatic test_dr4();
  seq_t base;
  jfh_gb_frame frame;
  base = seq_base();
  csr_cfg.floor_pages <= '0;
  enable_feed(0, 0, big_quota_kib());
  dset(0, base);

  // heartbeat marker, then fill of the hole below it
  send(make_frame(0, LIST_BUF, base + 10, 0));
  send(make_frame(0, LIST_BUF, base + 10, 4, 20));
  wait_written();
  expect_quiet(0, 300, "dr4 marker before fill");
  send(make_frame(0, LIST_FILL, base, 10, 40));
  wait_drained();
  checkpoint("dr4 fill");

  // heartbeat marker, then loss of the hole below it
  send(make_frame(0, LIST_BUF, base + 20, 0));
  send(make_frame(0, LIST_BUF, base + 20, 2, 10));
  wait_written();
  expect_quiet(0, 300, "dr4 marker before loss");
  close(CLOSE_LOSS, 0, base + 14, base + 20);
  wait_drained();
  checkpoint("dr4 loss");

  // a fill that reaches past the marker, straddling D
  send(make_frame(0, LIST_BUF, base + 30, 0));
  wait_written();
  expect_quiet(0, 100, "dr4 lone marker");
  send(make_frame(0, LIST_FILL, base + 20, 12, 40));
  send(make_frame(0, LIST_BUF, base + 30, 4, 20));
  wait_drained();
  checkpoint("dr4 straddling fill");

  // the marker of a heartbeat that ended bad takes no place in the list and returns its page
  frame = make_frame(0, LIST_BUF, base + 40, 0);
  make_bad(frame, 0);
  send(frame);
  send(make_frame(0, LIST_BUF, base + 34, 4, 20));
  wait_drained();
  checkpoint("dr4 aborted marker");
endtask

task automatic test_dr8();
  seq_t next[NFEEDS];
  jfh_gb_frame frame;
  csr_cfg.floor_pages <= 4;
  for (int f = 0; f < NFEEDS; f++) begin
    enable_feed(f, f % NPAIRS, big_quota_kib());
    next[f] = seq_base();
    dset(f, next[f]);
  end
  write_gap_percent = 0;

  // background load on the other ports
  for (int i = 0; i < 40; i++) begin
    send(make_frame(1, LIST_BUF, next[1], 8, 400 + 20 * i));
    next[1] += 8;
    send(make_frame(2, LIST_FILL, next[2], 8, 300 + 25 * i), REC_LANE);
    next[2] += 8;
  end

  // late END, good
  frame = make_frame(0, LIST_BUF, next[0], 6, 600);
  frame.last_delay = 400;
  send(frame);
  next[0] += 6;
  wait_written();
  wait_drained();
  checkpoint("dr8 late good END");

  // late END, bad, then the replay of the same range
  for (int i = 0; i < 30; i++) begin
    send(make_frame(1, LIST_BUF, next[1], 8, 500));
    next[1] += 8;
    send(make_frame(2, LIST_FILL, next[2], 8, 500), REC_LANE);
    next[2] += 8;
  end
  frame = make_frame(0, LIST_BUF, next[0], 6, 900);
  make_bad(frame, 0);
  frame.last_delay = 300;
  send(frame);
  frame = make_frame(0, LIST_BUF, next[0], 6, 700);
  make_bad(frame, 1);
  frame.last_delay = 100;
  send(frame);
  send(make_frame(0, LIST_BUF, next[0], 6, 120));
  next[0] += 6;

  // rewound fill, then the good fill
  send(make_frame(0, LIST_BUF, next[0] + 5, 3, 30));
  frame = make_frame(0, LIST_FILL, next[0], 5, 300);
  make_bad(frame, 0);
  frame.last_delay = 200;
  send(frame);
  wait_written();
  send(make_frame(0, LIST_FILL, next[0], 5, 50));
  next[0] += 8;
  wait_drained();
  checkpoint("dr8 bad END");
endtask

task automatic test_dr13();
  seq_t base;
  int   covered;
  base = seq_base();
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, base);
  hold_sinks(0);
  write_gap_percent = 0;

  // 47 buffered frames behind a hole, then one fill covering them all
  covered = 47;
  for (int i = 0; i < covered; i++) begin
    send(make_frame(0, LIST_BUF, base + 10 + seq_t'(10 * i), 10, 60));
  end
  send(make_frame(0, LIST_BUF, base + 10 + seq_t'(10 * covered), 10, 60));
  send(make_frame(0, LIST_BUF, base + 20 + seq_t'(10 * covered), 10, 60));
  wait_written();
  expect_quiet(0, 50, "dr13 before the fill");
  measure_idle = 1'b1;
  send(make_frame(0, LIST_FILL, base, 10 + 10 * covered, 3 * (10 + 10 * covered)), REC_LANE);
  wait_drained();
  measure_idle = 1'b0;
  checkpoint("dr13");
  if (idle_max[0] > 2) fail($sformatf("drain idled %0d cycles between records", idle_max[0]));
endtask

// every write and drain port at minimum frames
task automatic test_dr12();
  seq_t next[NFEEDS];
  int frames;
  csr_cfg.floor_pages <= 4;
  for (int f = 0; f < NFEEDS; f++) begin
    enable_feed(f, f % NPAIRS, big_quota_kib());
    next[f] = seq_base();
    dset(f, next[f]);
  end
  hold_sinks(0);
  write_gap_percent = 0;
  frames = 160;
  tick(4);
  measure_idle = 1'b1;
  for (int i = 0; i < frames; i++) begin
    for (int f = 0; f < NFEEDS; f++) begin
      // even sequences from the pair lane, odd ones as fills from the recovery lane
      send(make_frame(f, LIST_BUF, next[f], 1, 3));
      send(make_frame(f, LIST_FILL, next[f] + 1, 1, 3), REC_LANE);
      next[f] += 2;
    end
    while (rsv_queue[REC_LANE].size() + write_queue[REC_LANE].size() > 8) tick();
  end
  wait_drained(200000);
  measure_idle = 1'b0;
  checkpoint("dr12");
  for (int p = 0; p < NPAIRS; p++) begin
    if (idle_max[p] > 2) begin
      fail($sformatf("pair %0d drain idled %0d cycles between records", p, idle_max[p]));
    end
  end
endtask

// A stream that stops at a frame which is not ready leaves a full row queue behind, and three
// loss streams of other feeds follow it at once, so the next stream id comes round while those
// rows are still queued.
task automatic test_stream_tags();
  localparam int LOSS_FEEDS = 3;
  seq_t next[NFEEDS];
  int rounds_seen;
  bit seen;
  csr_cfg.floor_pages <= 4;
  for (int k = 0; k <= LOSS_FEEDS; k++) begin
    enable_feed(2 * k, 0, big_quota_kib());
    next[2*k] = seq_base() + seq_t'(1000 * k);
    dset(2 * k, next[2*k]);
  end
  tick(4);
  rounds_seen = 0;
  for (int round = 0; round < 12; round++) begin
    int   ready_frames;
    int   waiting_frames;
    seq_t hole;
    ready_frames = 5 + round % 3;
    waiting_frames = 12 + round % 4;
    hole = next[0] + seq_t'(ready_frames);

    // ready one-row frames ahead of a hole, then one-row frames behind it
    hold_sinks(1);
    for (int i = 0; i < ready_frames; i++) begin
      send(make_frame(0, LIST_BUF, next[0] + seq_t'(i), 1, 3));
    end
    for (int i = 0; i < waiting_frames; i++) begin
      send(make_frame(0, LIST_BUF, hole + seq_t'(5 + i), 1, 3));
    end
    wait_written();

    // losses on the other feeds of the pair, picked as soon as the stream of feed 0 ends
    for (int k = 1; k <= LOSS_FEEDS; k++) begin
      close(CLOSE_LOSS, 2 * k, next[2*k], next[2*k] + 3);
      next[2*k] += 3;
    end
    tick(8 + round % 5);
    hold_sinks(0);
    seen = 1'b0;
    for (int i = 0; i < 80; i++) begin
      tick();
      if (dut.g_drain[0].u_drain.u_jfh_gapbuf_stream_chk.tag_round) seen = 1'b1;
    end
    if (seen) rounds_seen++;
    expect_quiet(0, 20, "stream tags hole");

    // the fill closes the hole and every frame behind it drains
    send(make_frame(0, LIST_FILL, hole, 5, 20), REC_LANE);
    next[0] = hole + seq_t'(5 + waiting_frames);
    wait_drained();
    checkpoint($sformatf("stream tags round %0d", round));
  end
  $display("measure %s: %0d of 12 rounds reached a stream id due with rows of its last use queued",
           test_name, rounds_seen);
  if (rounds_seen == 0) fail("no round reached a stream id due while its old rows were queued");
endtask

// frame of the given message lengths
function automatic jfh_gb_frame messages_frame(int f, jfh_list_e list, seq_t seq, int first_len,
                                               int more = 0, int more_len = 1);
  jfh_gb_frame frame;
  frame = make_frame(f, list, seq, 1, 3);
  frame.msg_len.delete();
  frame.msg_len.push_back(first_len);
  for (int m = 0; m < more; m++) frame.msg_len.push_back(more_len);
  frame.fill_messages();
  return frame;
endfunction

// one-message frame of the given number of stored rows
function automatic jfh_gb_frame rows_frame(int f, jfh_list_e list, seq_t seq, int rows);
  return messages_frame(f, list, seq, (rows == 1) ? 1 : 32 * rows - 24);
endfunction

// A fill that D trims walks over its long first message while the buffered list skips the frames
// that the fill covers, and the output rows are full. The walk drops the first row of a new page
// of the fill list in the cycle in which a two-row covered frame that opens a page of the
// buffered list is at its head. The covered frame at the fill list's head moves the fill's start
// in its page, and so the cycle of that page change, over the skips of the buffered list.
task automatic test_skip_head();
  seq_t base;
  int rounds_seen;
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, seq_base());
  write_gap_percent = 0;
  rounds_seen = 0;
  for (int round = 0; round < 2 * PAGE_ROWS; round++) begin
    int lead_rows;
    int between_rows;
    bit seen;
    lead_rows = 1 + round % PAGE_ROWS;
    between_rows = (round < PAGE_ROWS) ? 4 : 4 + PAGE_ROWS;
    base = seq_base() + seq_t'(100 * (round + 1));
    hold_sinks(1);

    // fill list: a covered frame, then [base+3, base+30) with a first message of ten rows
    send(rows_frame(0, LIST_FILL, base, lead_rows), REC_LANE);
    send(messages_frame(0, LIST_FILL, base + 3, 300, 26, 3), REC_LANE);

    // buffered list: a four-row frame that fills the output rows, one-row frames up to the page
    // end, and a two-row frame at the start of the next page, all but the first covered by the
    // fill; then frames that must drain after them
    send(messages_frame(0, LIST_BUF, base + 2, 51, 1, 51));
    for (int i = 0; i < between_rows; i++) send(rows_frame(0, LIST_BUF, base + 5 + seq_t'(i), 1));
    send(messages_frame(0, LIST_BUF, base + 20, 10, 1, 10));
    send(make_frame(0, LIST_BUF, base + 30, 2, 20));
    send(make_frame(0, LIST_BUF, base + 32, 2, 20));
    wait_written();

    // a cut-through END brings D to the four-row frame
    dset(0, base + 2);
    seen = 1'b0;
    for (int i = 0; i < 80; i++) begin
      tick();
      if (dut.g_drain[0].u_drain.u_jfh_gapbuf_drain_chk.skip_meets_walk) seen = 1'b1;
    end
    if (seen) rounds_seen++;
    hold_sinks(0);
    wait_drained();
    checkpoint($sformatf("skip head round %0d", round));
  end
  $display("measure %s: %0d of %0d rounds met a covered head with the walk's page change",
           test_name, rounds_seen, 2 * PAGE_ROWS);
  if (rounds_seen == 0) fail("no round met a covered head with the walk's page change");
endtask

// A cut-through END sets D while a stream is skipping a covered frame across a page. The
// stream keeps the row after the last one it took as the list head, not the row of its last page
// change. The END comes at each cycle offset from the skip, so one lands as the skip ends.
task automatic test_reload_head();
  seq_t base;
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, seq_base());
  hold_sinks(0);
  write_gap_percent = 0;
  for (int offset = 0; offset < 2 * PAGE_ROWS; offset++) begin
    int waited;
    base = seq_base() + seq_t'(100 * (offset + 1));
    dset(0, base);

    // a twelve-row buffered frame behind a hole, then the fill that covers it
    send(rows_frame(0, LIST_BUF, base + 1, 12 * PAGE_ROWS / 8));
    wait_written();
    send(messages_frame(0, LIST_FILL, base, 1, 1, 1), REC_LANE);
    waited = 0;
    while (!(dut.g_drain[0].u_drain.do_skip && dut.g_drain[0].u_drain.sel) && waited < 2000) begin
      tick();
      waited++;
    end
    if (waited == 2000) fail("the covered frame was not skipped");

    // [base+2, base+4) cut through, then a frame that must drain
    tick(offset);
    dset(0, base + 4);
    wait_written();
    send(make_frame(0, LIST_BUF, base + 4, 2, 20));
    wait_drained();
    checkpoint($sformatf("reload head offset %0d", offset));
  end
endtask

// buffered frames that a fill covers in part, trimmed over long messages
task automatic test_trim();
  seq_t base;
  int long_area;
  base = seq_base();
  long_area = (SEQ_W == 8) ? 60 : 1200;
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, base);
  hold_sinks(0);
  write_gap_percent = 0;

  // a hole, then frames that start inside the range the fill will bring
  for (int i = 0; i < 4; i++) begin
    send(make_frame(0, LIST_BUF, base + 3 + seq_t'(6 * i), 6, long_area));
  end
  wait_written();
  expect_quiet(0, 30, "trim before the fill");
  measure_idle = 1'b1;
  send(make_frame(0, LIST_FILL, base, 6, long_area), REC_LANE);
  wait_drained();
  measure_idle = 1'b0;
  checkpoint("trim");
  if (feed_ref[0].output_frames != 5) begin
    fail($sformatf("trim: %0d frames went out, expected 5", feed_ref[0].output_frames));
  end
  if (idle_max[0] > 2) fail($sformatf("drain idled %0d cycles between records", idle_max[0]));
endtask

// pages per frame exactly one, so quota arithmetic is exact
seq_t page_next[NFEEDS];

task automatic fill_pages(int f, int lane, jfh_list_e list, int frames);
  for (int i = 0; i < frames; i++) begin
    send(make_frame(f, list, page_next[f], 10, ONE_PAGE_AREA), lane);
    page_next[f] += 10;
    if (i % 8 == 7) tick(20);
  end
  wait_written();
endtask

task automatic test_quota();
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, 4);
  enable_feed(1, 1 % NPAIRS, 4);
  dset(0, seq_base());
  dset(1, seq_base());

  // quota of 16 pages, frames held behind a hole
  page_next[0] = seq_base() + 100;
  fill_pages(0, 0, LIST_BUF, 16);
  if (refusals[0] != 0) fail($sformatf("%0d refusals within the quota", refusals[0]));
  send(make_frame(0, LIST_BUF, page_next[0], 10, ONE_PAGE_AREA));
  wait_written();
  tick(10);
  if (refusals[0] != 1) fail("frame beyond the quota was not refused");

  // half-page frames share pages and unused pages return at retire, so 31 fit in 16 pages
  // and the 32nd is refused because its reservation assumes a fresh page
  page_next[1] = seq_base() + 100;
  for (int i = 0; i < 31; i++) begin
    send(make_frame(1, LIST_BUF, page_next[1], 4, ONE_PAGE_AREA / 2 - 10), 1 % NPAIRS);
    page_next[1] += 4;
    wait_written();
  end
  if (refusals[1] != 0) fail($sformatf("feed 1 refused %0d packed frames", refusals[1]));
  send(make_frame(1, LIST_BUF, page_next[1], 4, ONE_PAGE_AREA / 2 - 10), 1 % NPAIRS);
  wait_written();
  tick(10);
  if (refusals[1] != 1) fail("packed frame beyond the quota was not refused");

  // release through D and check that every page returns
  dset(0, seq_base() + 100);
  dset(1, seq_base() + 100);
  wait_drained();
  checkpoint("quota");
endtask

task automatic test_floor();
  int floor_pages;
  int pool;
  floor_pages = 100;
  csr_cfg.floor_pages <= (PAGE_W + 1)'(floor_pages);
  for (int f = 0; f < NFEEDS; f++) begin
    enable_feed(f, f % NPAIRS, 1023);
    page_next[f] = seq_base() + 100;
    dset(f, seq_base());
  end
  tick(10);
  pool = NPAGES - NFEEDS * floor_pages;
  if (int'(gb_csr_pool_pages) != pool) begin
    fail($sformatf("pool %0d pages with %0d floors, expected %0d", gb_csr_pool_pages, NFEEDS, pool
         ));
  end

  // one feed takes its floor and the whole pool
  fill_pages(0, 0, LIST_BUF, floor_pages + pool);
  if (refusals[0] != 0)
    fail($sformatf("feed 0 refused %0d frames within floor and pool", refusals[0]));
  send(make_frame(0, LIST_BUF, page_next[0], 10, ONE_PAGE_AREA));
  wait_written();
  tick(10);
  if (refusals[0] != 1) fail("feed 0 beyond floor and pool was not refused");
  if (int'(gb_csr_pool_pages) != 0)
    fail($sformatf("pool %0d pages, expected 0", gb_csr_pool_pages));

  // another feed still gets exactly its floor
  fill_pages(1, 1 % NPAIRS, LIST_BUF, floor_pages);
  if (refusals[1] != 0) fail($sformatf("feed 1 refused %0d frames within its floor", refusals[1]));
  send(make_frame(1, LIST_BUF, page_next[1], 10, ONE_PAGE_AREA));
  wait_written();
  tick(10);
  if (refusals[1] != 1) fail("feed 1 beyond its floor was not refused");
  if (int'(gb_csr_free_pages) != NPAGES - 2 * floor_pages - pool) begin
    fail($sformatf(
         "%0d free pages, expected %0d", gb_csr_free_pages, NPAGES - 2 * floor_pages - pool));
  end

  dset(0, seq_base() + 100);
  dset(1, seq_base() + 100);
  wait_drained();
  checkpoint("floor");
endtask

// every page of the store in use, then all of them back
task automatic test_all_pages();
  int per_feed;
  int feeds;
  csr_cfg.floor_pages <= '0;
  feeds = (NFEEDS < 4) ? NFEEDS : 4;
  for (int f = 0; f < feeds; f++) begin
    enable_feed(f, f % NPAIRS, 1023);
    page_next[f] = seq_base() + 100;
    dset(f, seq_base());
  end
  per_feed = NPAGES / feeds;
  for (int f = 0; f < feeds; f++) begin
    fill_pages(f, (f == 0) ? REC_LANE : f % NPAIRS, (f == 0) ? LIST_FILL : LIST_BUF, per_feed);
  end
  for (int f = 0; f < feeds; f++) begin
    if (refusals[f] != 0) fail($sformatf("feed %0d refused %0d frames", f, refusals[f]));
  end
  if (int'(gb_csr_free_pages) != 0 || int'(gb_csr_pool_pages) != 0) begin
    fail($sformatf(
         "store full but %0d free and %0d pool pages", gb_csr_free_pages, gb_csr_pool_pages));
  end
  send(make_frame(1, LIST_BUF, page_next[1], 1, 3), 1 % NPAIRS);
  wait_written();
  tick(10);
  if (refusals[1] != 1) fail("reservation with the store full was not refused");
  for (int f = 0; f < feeds; f++) dset(f, seq_base() + 100);
  wait_drained(200000);
  checkpoint("all pages");
endtask

task automatic test_close_loss();
  seq_t base;
  base = seq_base();
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, base);
  hold_sinks(1);
  send(make_frame(0, LIST_BUF, base, 10, 40));
  send(make_frame(0, LIST_BUF, base + 20, 10, 40));
  wait_written();
  close(CLOSE_LOSS, 0, base + 10, base + 20);
  tick(40);
  if (feed_ref[0].gaps != 0) fail("GAP before the data below the lost range");
  hold_sinks(0);
  wait_drained();
  checkpoint("loss after data");

  // data below the range arrives after the loss
  close(CLOSE_LOSS, 0, base + 40, base + 50);
  send(make_frame(0, LIST_BUF, base + 50, 5, 30));
  wait_written();
  expect_quiet(0, 100, "loss above a hole");
  send(make_frame(0, LIST_FILL, base + 30, 10, 40), REC_LANE);
  wait_drained();
  checkpoint("loss after fill");
endtask

task automatic test_close_epoch();
  seq_t base;
  session_t session;
  base = seq_base();
  session = session_t'(64'h0123_4567_89AB_CDEF);
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, base);
  hold_sinks(1);

  // old epoch with a hole and a heartbeat hole
  send(make_frame(0, LIST_BUF, base, 10, 40));
  send(make_frame(0, LIST_BUF, base + 20, 10, 40));
  send(make_frame(0, LIST_BUF, base + 40, 0));
  wait_written();

  // the new session's first frame, then the close
  feed_epoch[0] = ~feed_epoch[0];
  begin
    jfh_gb_frame frame;
    frame = make_frame(0, LIST_BUF, 1, 4, 20);
    send(frame);
  end
  wait_written();
  close(CLOSE_EPOCH, 0, '0, '0, session);
  tick(20);
  hold_sinks(0);
  wait_drained();
  if (feed_ref[0].sessions != 1 || feed_ref[0].gaps != 2) begin
    fail($sformatf(
         "epoch close gave %0d SES and %0d GAP, expected 1 and 2",
         feed_ref[0].sessions,
         feed_ref[0].gaps
         ));
  end
  checkpoint("epoch");

  // the new epoch continues
  send(make_frame(0, LIST_BUF, 5, 4, 20));
  wait_drained();
  checkpoint("epoch continues");
endtask

task automatic test_close_disable();
  seq_t base;
  base = seq_base();
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, base);
  hold_sinks(1);
  send(make_frame(0, LIST_BUF, base + 5, 10, 40));
  send(make_frame(0, LIST_BUF, base + 20, 0));
  send(make_frame(0, LIST_BUF, base + 30, 10, 40));
  send(make_frame(0, LIST_FILL, base, 3, 20), REC_LANE);
  wait_written();
  tick(20);
  if (!gb_csr_feed_busy[0]) fail("feed with buffered data not busy");
  csr_feed_cfg[0].enable <= 1'b0;
  view_busy[0] = 1'b1;
  close(CLOSE_DISABLE, 0);
  hold_sinks(0);
  wait_drained();
  view_busy[0] = 1'b0;
  tick(4);
  if (feed_ref[0].gaps != 3) fail($sformatf("disable gave %0d GAP, expected 3", feed_ref[0].gaps));
  if (gb_csr_feed_busy[0]) fail("feed still busy after its lists drained");
  checkpoint("disable");

  // enable again and start fresh
  enable_feed(0, 0, big_quota_kib());
  dset(0, base + 500);
  send(make_frame(0, LIST_BUF, base + 500, 4, 20));
  wait_drained();
  checkpoint("enable after disable");
endtask

task automatic test_hole_report();
  seq_t base;
  base = seq_base();
  csr_cfg.floor_pages <= 4;
  enable_feed(0, 0, big_quota_kib());
  dset(0, base);
  view_hole_overflow[0] = 1'b1;
  send(make_frame(0, LIST_BUF, base + 20, 4, 20));
  wait_written();
  tick(40);
  if (hole_reports != 1) fail($sformatf("%0d hole reports, expected 1", hole_reports));
  close(CLOSE_LOSS, 0, base, base + 20);
  view_hole_valid[0] = 1'b0;
  wait_drained();
  checkpoint("hole report");

  // no report while the head lock is held
  view_head_locked[0] = 1'b1;
  send(make_frame(0, LIST_BUF, base + 40, 4, 20));
  wait_written();
  tick(60);
  if (hole_reports != 1) fail("hole reported while the head lock was held");
  view_head_locked[0] = 1'b0;
  tick(40);
  if (hole_reports != 2) fail($sformatf("%0d hole reports, expected 2", hole_reports));
  view_hole_overflow[0] = 1'b0;
  close(CLOSE_LOSS, 0, base + 24, base + 40);
  view_hole_valid[0] = 1'b0;
  wait_drained();
  checkpoint("hole report after lock");
endtask

// random traffic shaped like the arbiter's, with fixed seeds
task automatic test_random(int rounds);
  seq_t next[NFEEDS];
  seq_t hole_start[NFEEDS][$];
  seq_t hole_end[NFEEDS][$];
  int last_count[NFEEDS];
  int limit;
  csr_cfg.floor_pages <= (SEQ_W == 8) ? '0 : 8;
  limit = (SEQ_W == 8) ? 2 : 64;
  hdr_ready_percent = 60;
  word_ready_percent = 75;
  busy_start_percent = 3;
  for (int f = 0; f < NFEEDS; f++) begin
    enable_feed(f, f % NPAIRS, big_quota_kib());
    next[f] = (SEQ_W == 8) ? seq_t'(200 + 20 * f) : seq_t'(64'h7FFF_FFFF_FFFF_FF00);
    last_count[f] = 0;
    dset(f, next[f]);
  end
  for (int round = 0; round < rounds; round++) begin
    for (int f = 0; f < NFEEDS; f++) begin
      int action;
      int count;
      int skip;
      bit throttled;
      jfh_gb_frame frame;
      action = $urandom_range(99);
      count = $urandom_range(small_count(), 1);
      skip = $urandom_range(3, 1);
      throttled = used_pages(f) + queued_pages(f) >= limit;
      if (action < 45 && !throttled) begin
        int overlap;
        overlap = 0;
        if (last_count[f] > 1 && count > 1 && $urandom_range(4) == 0) begin
          overlap = $urandom_range((count < last_count[f] ? count : last_count[f]) - 1, 1);
        end
        send(make_frame(f, LIST_BUF, next[f] - seq_t'(overlap), count, random_area(count)));
        next[f] += seq_t'(count - overlap);
        last_count[f] = count;
      end else if (action < 55 && !throttled && hole_start[f].size() < 3) begin
        hole_start[f].push_back(next[f]);
        hole_end[f].push_back(next[f] + seq_t'(skip));
        send(make_frame(f, LIST_BUF, next[f] + seq_t'(skip), count, random_area(count)));
        next[f] += seq_t'(skip + count);
        last_count[f] = count;
      end else if (action < 60 && !throttled && hole_start[f].size() < 3) begin
        hole_start[f].push_back(next[f]);
        hole_end[f].push_back(next[f] + seq_t'(skip));
        next[f] += seq_t'(skip);
        send(make_frame(f, LIST_BUF, next[f], 0));
        last_count[f] = 0;
      end else if (action < 75 && hole_start[f].size() != 0 && !writes_of_feed(f, 1)) begin
        seq_t first;
        int   length;
        first  = hole_start[f][0];
        length = span(first, hole_end[f][0]);
        if (length > 1 && $urandom_range(2) == 0) begin
          length = $urandom_range(length - 1, 1);
          hole_start[f][0] = first + seq_t'(length);
        end else begin
          void'(hole_start[f].pop_front());
          void'(hole_end[f].pop_front());
        end
        frame = make_frame(f, LIST_FILL, first, length, random_area(length));
        if ($urandom_range(5) == 0) begin
          jfh_gb_frame bad;
          bad = make_frame(f, LIST_FILL, first, length, random_area(length));
          make_bad(bad, $urandom_range(1));
          frame.lane = $urandom_range(1) ? REC_LANE : feed_lane(f);
          send(bad, frame.lane);
        end else begin
          frame.lane = $urandom_range(1) ? REC_LANE : feed_lane(f);
        end
        send(frame);
      end else if (action < 80 && hole_start[f].size() != 0 && !writes_of_feed(
              f, 1
          ) && !feed_ref[f].loss_pending && close_queue.size() == 0) begin
        close(CLOSE_LOSS, f, hole_start[f][0], hole_end[f][0]);
        void'(hole_start[f].pop_front());
        void'(hole_end[f].pop_front());
        // the arbiter sends no second loss until the first GAP went out
        tick(2);
      end else if (action < 88 && !throttled) begin
        frame = make_frame(f, LIST_BUF, next[f], count, random_area(count));
        make_bad(frame, $urandom_range(1));
        frame.last_delay = $urandom_range(30);
        send(frame);
      end else if (action < 94 && hole_start[f].size() == 0 && !writes_of_feed(
              f, 0
          ) && !feed_ref[f].loss_pending && feed_ref[f].entries() == 0 &&
              feed_ref[f].drain_seq == next[f] && !sink_in_frame[pair_of_feed(
              f
          )]) begin
        // a cut-through frame ends good
        next[f] += seq_t'(count);
        dset(f, next[f]);
        last_count[f] = 0;
      end
    end
    tick($urandom_range(12));

    // a refused frame leaves its range open, as a loss or a later fill would
    while (refused_frames.size() != 0) begin
      jfh_gb_frame refused;
      int f;
      int at;
      refused = refused_frames.pop_front();
      f = refused.feed;
      if (refused.is_marker()) continue;
      at = hole_start[f].size();
      for (int i = hole_start[f].size() - 1; i >= 0; i--) begin
        if (seq_before(refused.seq, hole_start[f][i])) at = i;
      end
      hole_start[f].insert(at, refused.seq);
      hole_end[f].insert(at, refused.end_seq());
    end
  end

  // close every remaining hole, again for any fill that was refused
  for (int attempt = 0; attempt < 8; attempt++) begin
    for (int f = 0; f < NFEEDS; f++) begin
      while (hole_start[f].size() != 0) begin
        seq_t first;
        seq_t last_end;
        first = hole_start[f].pop_front();
        last_end = hole_end[f].pop_front();
        while (writes_of_feed(f, 1)) tick();
        send(make_frame(
             f, LIST_FILL, first, span(first, last_end), random_area(span(first, last_end))),
             REC_LANE);
      end
    end
    wait_written();
    while (refused_frames.size() != 0) begin
      jfh_gb_frame refused;
      refused = refused_frames.pop_front();
      if (refused.is_marker()) continue;
      hole_start[refused.feed].push_front(refused.seq);
      hole_end[refused.feed].push_front(refused.end_seq());
    end
  end
  wait_drained(200000);
  checkpoint("random");
  // the small build keeps every feed far below its quota
  for (int f = 0; f < NFEEDS; f++) begin
    if (SEQ_W != 8 && refusals[f] != 0)
      fail($sformatf("feed %0d refused %0d frames under its limit", f, refusals[f]));
  end
endtask

// reset with writes, drains and reservations in flight, then traffic from the first cycle
task automatic test_reset();
  seq_t base;
  base = seq_base();
  csr_cfg.floor_pages <= 4;
  for (int round = 0; round < 3; round++) begin
    for (int f = 0; f < NFEEDS; f++) begin
      enable_feed(f, f % NPAIRS, big_quota_kib());
      dset(f, base);
    end
    for (int i = 0; i < 12; i++) begin
      for (int f = 0; f < NFEEDS; f++) begin
        send(make_frame(f, LIST_BUF, base + seq_t'(4 * i), 4, random_area(4)));
      end
    end
    tick(60 + 40 * round);
    reset_block(3);
    if (int'(gb_csr_free_pages) != NPAGES || gb_csr_feed_busy != '0 || gb_out_hdr_valid != '0) begin
      fail($sformatf(
           "after reset: %0d free pages, busy %b, drain valid %b",
           gb_csr_free_pages,
           gb_csr_feed_busy,
           gb_out_hdr_valid
           ));
    end

    // traffic in the first cycle after reset
    csr_feed_cfg[0].enable <= 1'b1;
    csr_feed_cfg[0].pair <= '0;
    csr_feed_cfg[0].quota_kib <= QUOTA_KIB_W'(big_quota_kib());
    csr_feed_clear[0] <= 1'b1;
    dset(0, base + 500);
    send(make_frame(0, LIST_BUF, base + 500, 3, 12));
    tick();
    csr_feed_clear[0] <= 1'b0;
    wait_drained();
    checkpoint("after reset");
  end
endtask

task automatic run_test(string name);
  case (name)
    "basic": test_basic();
    "ports": test_ports();
    "dr1": test_dr1();
    "dr2": test_dr2();
    "dr4": test_dr4();
    "dr8": test_dr8();
    "dr12": test_dr12();
    "dr13": test_dr13();
    "stream_tags": test_stream_tags();
    "skip_head": test_skip_head();
    "reload_head": test_reload_head();
    "trim": test_trim();
    "quota": test_quota();
    "floor": test_floor();
    "all_pages": test_all_pages();
    "rsv_cycle": test_rsv_cycle();
    "close_loss": test_close_loss();
    "close_epoch": test_close_epoch();
    "close_disable": test_close_disable();
    "hole_report": test_hole_report();
    "reset": test_reset();
    "random": test_random(400);
    default: fail({"unknown test ", name});
  endcase
endtask

// requests of one cycle: the quota is exact over a feed's pair lane and the recovery lane, the
// pool counts the growth of every lower lane within its quota, and a floor request always fits
task automatic test_rsv_cycle();
  int floor_pages;
  int pool;
  int expected[NFEEDS];
  seq_t start;

  // quota of 16 pages: the pair lane fits and takes the last page the recovery lane asks for
  csr_cfg.floor_pages <= '0;
  enable_feed(0, 0, 4);
  start = seq_base();
  dset(0, start);
  page_next[0] = start + 100;
  fill_pages(0, 0, LIST_BUF, 14);
  send(make_frame(0, LIST_BUF, page_next[0], 10, 2 * ONE_PAGE_AREA));
  page_next[0] += 10;
  send(make_frame(0, LIST_FILL, start, 2, ONE_PAGE_AREA), REC_LANE);
  wait_written();
  tick(10);
  if (refusals[0] != 1 || refused_frames.size() != 1 || refused_frames[0].list != LIST_FILL) begin
    fail($sformatf("%0d refusals, expected the fill behind the granted pair lane", refusals[0]));
  end
  dset(0, start + 100);
  wait_drained();

  // a pair lane refused for its quota leaves the page to the recovery lane of the same cycle
  refused_frames.delete();
  start = page_next[0];
  page_next[0] = start + 100;
  fill_pages(0, 0, LIST_BUF, 15);
  send(make_frame(0, LIST_BUF, page_next[0], 10, 2 * ONE_PAGE_AREA));
  page_next[0] += 10;
  send(make_frame(0, LIST_FILL, start, 2, ONE_PAGE_AREA), REC_LANE);
  wait_written();
  tick(10);
  if (refusals[0] != 2 || refused_frames.size() != 1 || refused_frames[0].list != LIST_BUF) begin
    fail($sformatf("%0d refusals, expected the pair lane over its quota only", refusals[0]));
  end
  dset(0, start + 100);
  wait_drained();
  checkpoint("rsv cycle quota");

  // every feed holds its floor, feed 0 leaves one pool page and feed 1 sits at its floor
  refused_frames.delete();
  floor_pages = 120;
  csr_cfg.floor_pages <= (PAGE_W + 1)'(floor_pages);
  for (int f = 0; f < NFEEDS; f++) begin
    enable_feed(f, f % NPAIRS, 1023);
    page_next[f] = seq_base() + 100;
    dset(f, seq_base());
    refusals[f] = 0;
  end
  tick(10);
  pool = NPAGES - NFEEDS * floor_pages;
  fill_pages(0, 0, LIST_BUF, floor_pages + pool - 1);
  fill_pages(1, 1 % NPAIRS, LIST_BUF, floor_pages);
  for (int f = 0; f < NFEEDS; f++) begin
    if (refusals[f] != 0) fail($sformatf("feed %0d refused %0d frames", f, refusals[f]));
  end

  // lane 0 needs two pool pages and is refused; lane 1 needs the one page left, but lane 0
  // passed its quota and asked first, so it is refused too; the fill comes from its floor
  send(make_frame(0, LIST_BUF, page_next[0], 10, 2 * ONE_PAGE_AREA), 0);
  page_next[0] += 10;
  send(make_frame(1, LIST_BUF, page_next[1], 10, ONE_PAGE_AREA), 1 % NPAIRS);
  send(make_frame(2, LIST_FILL, seq_base(), 2, ONE_PAGE_AREA), REC_LANE);
  wait_written();
  tick(10);
  expected = '{default: 0};
  expected[0] = 1;
  expected[1] = 1;
  for (int f = 0; f < NFEEDS; f++) begin
    if (refusals[f] != expected[f]) begin
      fail($sformatf("feed %0d: %0d refusals in the shared cycle, expected %0d", f, refusals[f],
                     expected[f]));
    end
  end

  // alone, the same frame of lane 1 gets the last pool page
  send(make_frame(1, LIST_BUF, page_next[1], 10, ONE_PAGE_AREA), 1 % NPAIRS);
  page_next[1] += 10;
  wait_written();
  tick(10);
  if (refusals[1] != expected[1]) fail("the last pool page was refused to a request alone");
  if (int'(gb_csr_pool_pages) != 0) fail($sformatf("pool %0d pages, expected 0", gb_csr_pool_pages));

  dset(0, seq_base() + 100);
  dset(1, seq_base() + 100);
  wait_drained(200000);
  checkpoint("rsv cycle pool");
endtask
