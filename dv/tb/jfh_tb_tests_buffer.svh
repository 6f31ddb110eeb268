// request and gap monitor
longint request_at[int][$];
longint request_hole_at[int][$];
longint gap_at[int][$];
longint gap_hole_at[int][$];
bit monitor_on;
longint monitor_requests[NFEEDS];
longint monitor_gaps[NFEEDS];
longint monitor_hole[NFEEDS];

function automatic longint ns_cycles(longint ns);
  return (ns * 25) / 64;
endfunction

// a request is seen in the cycle after its last beat, 8 beats after its first
task automatic monitor_recovery();
  monitor_on = 1'b1;
  request_at.delete();
  request_hole_at.delete();
  gap_at.delete();
  gap_hole_at.delete();
  foreach (monitor_requests[f]) begin
    monitor_requests[f] = 0;
    monitor_gaps[f] = 0;
    monitor_hole[f] = -1;
  end
  fork
    while (monitor_on) begin
      @(negedge env.vif.clk);
      for (int f = 0; f < NFEEDS; f++) begin
        longint requests = env.server.feed_requests.exists(f) ? env.server.feed_requests[f] : 0;
        if (env.model.state[f].hole_open_valid)
          monitor_hole[f] = env.model.state[f].hole_open_cycle;
        while (requests > monitor_requests[f]) begin
          request_at[f].push_back(cycle - 9);
          request_hole_at[f].push_back(monitor_hole[f]);
          monitor_requests[f]++;
        end
        while (env.board.gap_records[f] > monitor_gaps[f]) begin
          gap_at[f].push_back(cycle);
          gap_hole_at[f].push_back(monitor_hole[f]);
          monitor_gaps[f]++;
        end
      end
    end
  join_none
endtask

task automatic read_buffer_status(output int free, output int pool);
  logic [31:0] value;
  env.apb.read(REG_BUF_STATUS, value);
  free = int'(value[15:0]);
  pool = int'(value[31:16]);
endtask

// samples BUF_STATUS every 200 cycles and keeps the lowest free count
int lowest_free;
bit sampling_on;

task automatic sample_buffer();
  lowest_free = NPAGES;
  sampling_on = 1'b1;
  fork
    while (sampling_on) begin
      int free;
      int pool;
      repeat (200) @(negedge env.vif.clk);
      read_buffer_status(free, pool);
      if (free < lowest_free) lowest_free = free;
    end
  join_none
endtask

// the overflow counters of some lines, read throughout a test, tell the model which frames
// were dropped at their header
bit overflow_polling;

task automatic poll_overflows(int lines[$]);
  overflow_polling = 1'b1;
  fork
    begin
      longint seen[int];
      foreach (lines[i]) seen[lines[i]] = 0;
      while (overflow_polling) begin
        foreach (lines[i]) begin
          logic [31:0] low;
          env.apb.read(env.line_reg(lines[i], LINE_OVERFLOWS), low);
          if (longint'(low) > seen[lines[i]])
            env.overflow_seen(lines[i], longint'(low) - seen[lines[i]], cycle - 1);
          seen[lines[i]] = longint'(low);
        end
      end
    end
  join_none
endtask

task automatic stop_sampling();
  sampling_on = 1'b0;
  repeat (300) @(negedge env.vif.clk);
endtask

// a gap recovered after a 20 us round trip at quota_kib 64
task automatic test_buffer_quota();
  setup("buffer_quota");
  // A's and B's copies held behind the fill's lock may be decided in either order
  loose_pair[0] = 1'b1;
  env.server.round_trip = 7813;
  monitor_recovery();
  sample_buffer();
  start_traffic();
  env.drain(20000, 2000000);
  stop_sampling();
  monitor_on = 1'b0;
  note($sformatf(
       "quota: %0d requests, lowest free %0d of %0d pages, quota %0d pages",
       env.server.requests,
       lowest_free,
       NPAGES,
       env.model.feed_setup[0].quota_kib * 4
       ));
  foreach (env.outs[0].records[i]) begin
    jfh_record record = env.outs[0].records[i];
    jfh_frame frame;
    if (record.user.kind != REC_END || !record.user.good) continue;
    frame = env.board.find(record.user.timestamp, 0, record.user.seq, 1'b1);
    if (frame != null && frame.line == 1)
      note($sformatf("quota: %s delivered from line B's %s", record.describe(), frame.describe()));
  end
  if (env.server.requests != 1)
    fail($sformatf("%0d requests for one gap, expected 1", env.server.requests));
  if (env.model.feed_recovered[0] != 1)
    fail($sformatf("%0d gaps recovered, expected 1", env.model.feed_recovered[0]));
  if (NPAGES - lowest_free < 100)
    fail($sformatf("only %0d pages were in use during the round trip", NPAGES - lowest_free));
  finish_checks(1'b1);
endtask

// requests of a silent server and the loss bound
task automatic test_buffer_retry();
  longint hold;
  longint timeout;
  longint bound;
  int retries;
  setup("buffer_retry");
  env.server.answer = 1'b0;
  hold = ns_cycles(env.model.feed_setup[0].hold_ns);
  timeout = ns_cycles(env.global_cfg.recov_timeout_ns);
  retries = env.model.feed_setup[0].retries;
  bound = hold + (retries + 1) * timeout;
  monitor_recovery();
  start_traffic();
  env.drain(20000, 2000000);
  monitor_on = 1'b0;
  finish_checks(1'b0);
  if (request_at[0].size() != retries + 1)
    fail($sformatf("%0d requests for the gap, expected %0d", request_at[0].size(), retries + 1));
  for (int i = 1; i < request_at[0].size(); i++) begin
    longint spacing = request_at[0][i] - request_at[0][i-1];
    note($sformatf("retry %0d after %0d cycles, timeout %0d", i, spacing, timeout));
    if (spacing < timeout - 4 || spacing > timeout + 32)
      fail($sformatf(
           "retry %0d %0d cycles after the one before, timeout %0d cycles", i, spacing, timeout));
  end
  if (gap_at[0].size() != 1) begin
    fail($sformatf("%0d GAP records, expected 1", gap_at[0].size()));
  end else begin
    longint taken = gap_at[0][0] - gap_hole_at[0][0];
    note($sformatf("retry: GAP %0d cycles after the gap opened, bound %0d", taken, bound));
    if (taken > bound + 32) fail($sformatf("GAP after %0d cycles, bound %0d", taken, bound));
    if (request_at[0].size() > 0 && gap_at[0][0] - request_at[0][0] < (retries + 1) * timeout - 4)
      fail($sformatf(
           "GAP %0d cycles after the first request, before %0d timeouts",
           gap_at[0][0] - request_at[0][0],
           retries + 1
           ));
  end
endtask

// hold ended by the timer with line B silent, by no other enabled line, and by B's progress
task automatic test_buffer_holdtimer();
  longint hold0;
  longint hold1;
  setup("buffer_holdtimer");
  hold0 = ns_cycles(env.model.feed_setup[0].hold_ns);
  hold1 = ns_cycles(env.model.feed_setup[1].hold_ns);
  monitor_recovery();
  start_traffic();

  // line 1 is silent but enabled for the first gap, then disabled
  while (request_at[0].size() == 0 && cycle < 200000) @(negedge env.vif.clk);
  repeat (200) @(negedge env.vif.clk);
  env.enable_line(1, 1'b0);
  note("line 1 disabled");
  env.drain(20000, 2000000);
  monitor_on = 1'b0;
  finish_checks(1'b1);

  if (request_at[0].size() != 2) begin
    fail($sformatf("feed 0: %0d requests, expected 2", request_at[0].size()));
  end else begin
    longint silent = request_at[0][0] - request_hole_at[0][0];
    longint disabled = request_at[0][1] - request_hole_at[0][1];
    note($sformatf(
         "holdtimer: line B silent, request %0d cycles after the gap, hold %0d", silent, hold0));
    note($sformatf("holdtimer: line B disabled, request %0d cycles after the gap", disabled));
    if (silent < hold0 || silent > hold0 + 32)
      fail($sformatf("line B silent: request %0d cycles after the gap, hold %0d", silent, hold0));
    if (disabled > 32)
      fail($sformatf("line B disabled: request %0d cycles after the gap, limit 32", disabled));
  end
  if (request_at[1].size() != 1) begin
    fail($sformatf("feed 1: %0d requests, expected 1", request_at[1].size()));
  end else begin
    longint lagging = request_at[1][0] - request_hole_at[1][0];
    note($sformatf(
         "holdtimer: line B lagging, request %0d cycles after the gap, hold %0d", lagging, hold1));
    if (lagging < 350 || lagging > 500)
      fail($sformatf(
           "line B lagging: request %0d cycles after the gap, expected at B's next frame", lagging
           ));
  end
endtask

// nearly every page in use behind a slow fill, then released with no leak
task automatic test_buffer_pages();
  int free;
  int pool;
  setup("buffer_pages");
  env.server.round_trip = 36000;
  sample_buffer();
  start_traffic();
  repeat (33000) @(negedge env.vif.clk);
  env.outs[0].stall_left = 4000;
  env.drain(20000, 2000000);
  stop_sampling();
  finish_checks(1'b1);
  note($sformatf("pages: lowest free %0d of %0d", lowest_free, NPAGES));
  if (NPAGES - lowest_free < NPAGES * 8 / 10)
    fail($sformatf("only %0d of %0d pages were in use", NPAGES - lowest_free, NPAGES));
  read_buffer_status(free, pool);
  note($sformatf("pages: after the drain FREE %0d POOL %0d", free, pool));
  if (free != NPAGES) fail($sformatf("FREE %0d after the drain, expected %0d", free, NPAGES));
  env.enable_feed(0, 1'b0);
  env.wait_feed_idle(0, 20000);
  read_buffer_status(free, pool);
  if (free != NPAGES || pool != NPAGES)
    fail($sformatf("BUF_STATUS FREE %0d POOL %0d with every feed idle", free, pool));
endtask

// request spacing against the token bucket
task automatic test_buffer_rate();
  longint at[$];
  longint rate;
  int burst;
  setup("buffer_rate");
  rate  = longint'(env.global_cfg.req_interval);
  burst = int'(env.global_cfg.req_burst);
  monitor_recovery();
  start_traffic();
  env.drain(20000, 2000000);
  monitor_on = 1'b0;
  finish_checks(1'b1);
  foreach (request_at[f]) foreach (request_at[f][i]) at.push_back(request_at[f][i]);
  at.sort();
  note($sformatf("rate: %0d requests, rate %0d cycles, burst %0d", at.size(), rate, burst));
  if (at.size() < NFEEDS) fail($sformatf("%0d requests for %0d gaps", at.size(), NFEEDS));
  for (int i = 0; i < at.size(); i++) begin
    for (int j = i + 1; j < at.size(); j++) begin
      longint allowed = burst + (at[j] - at[i]) / rate;
      if (j - i + 1 > allowed + 1) begin
        fail($sformatf(
             "requests %0d to %0d sent in %0d cycles, the bucket allows %0d",
             i,
             j,
             at[j] - at[i],
             allowed + 1
             ));
        break;
      end
    end
  end
  for (int i = burst; i < at.size() && i < NFEEDS; i++)
    note($sformatf("rate: request %0d at +%0d cycles", i, at[i] - at[0]));
  if (at.size() >= NFEEDS && at[NFEEDS-1] - at[0] > (NFEEDS - burst) * rate + 100)
    fail($sformatf(
         "%0d requests took %0d cycles, the bucket allows them in %0d",
         NFEEDS,
         at[NFEEDS-1] - at[0],
         (NFEEDS - burst) * rate
         ));
endtask

// the recovery MAC holds tready low while gaps wait for requests
task automatic test_buffer_txstall();
  setup("buffer_txstall");
  env.req.stall_left = 30000;
  monitor_recovery();
  start_traffic();
  env.drain(40000, 2000000);
  monitor_on = 1'b0;
  finish_checks(1'b0);
  if (env.server.requests == 0) fail("no request went out after the stall");
  note($sformatf(
       "txstall: %0d requests, %0d responses, %0d GAP records",
       env.server.requests,
       env.server.responses,
       env.board.gap_records[0]
       ));
endtask

// dropped, split and partial responses
task automatic test_buffer_partial();
  setup("buffer_partial");
  env.server.drop_percent = 30;
  env.server.split_percent = 50;
  env.server.messages_per_frame = 3;
  env.server.round_trip = 400;
  start_traffic();
  env.drain(20000, 2000000);
  finish_checks(1'b0);
  note($sformatf(
       "partial: %0d requests, %0d responses, %0d dropped, %0d recovered, %0d lost",
       env.server.requests,
       env.server.responses,
       env.server.dropped,
       env.model.feed_recovered[0],
       env.model.feed_lost[0]
       ));
  if (env.server.dropped == 0) fail("partial: the server dropped no response");
endtask

// quota exhaustion on pair 0, pool exhaustion on pair 1, and an enable whose floor does not fit
task automatic test_buffer_full();
  int free;
  int pool;
  logic [31:0] value;
  jfh_feed_setup extra;
  longint hold0;
  longint hold1;
  longint timeout;
  longint overflows[2];
  setup("buffer_full");
  hold0   = ns_cycles(env.model.feed_setup[0].hold_ns);
  hold1   = ns_cycles(env.model.feed_setup[1].hold_ns);
  timeout = ns_cycles(env.global_cfg.recov_timeout_ns);

  // a fourth floor does not fit
  repeat (10) @(negedge env.vif.clk);
  read_buffer_status(free, pool);
  note($sformatf("full: FREE %0d POOL %0d with three feeds enabled", free, pool));
  if (pool != NPAGES - 3 * int'(env.global_cfg.floor_pages))
    fail($sformatf("POOL %0d with three floors of %0d reserved", pool, env.global_cfg.floor_pages));
  extra = new();
  extra.pair = 1;
  extra.group = 32'hEF0A_0104;
  extra.port = 31003;
  extra.quota_kib = 64;
  extra.hold_ns = 2000;
  extra.retries = 1;
  env.apb.write(env.feed_reg(3, FEED_GROUP), extra.group);
  env.apb.write(env.feed_reg(3, FEED_PORT), 32'(extra.port));
  env.apb.write(env.feed_reg(3, FEED_CTRL), env.feed_ctrl_value(extra, 1'b1), 1'b1);
  env.apb.read(env.feed_reg(3, FEED_STATUS), value);
  if (value[STATUS_ENABLED_BIT]) fail("feed 3 enabled although its floor does not fit");

  // the model learns of frames dropped for lack of pages from the overflow counters
  env.commit_delay = 24;
  env.server.answer = 1'b0;
  monitor_recovery();
  poll_overflows('{0, 1, 2, 3});
  start_traffic();
  env.drain(20000, 2000000);
  monitor_on = 1'b0;
  overflow_polling = 1'b0;
  repeat (40) @(negedge env.vif.clk);
  final_phase = 1'b1;
  env.board.final_check(1'b1);
  check_counters();

  for (int p = 0; p < 2; p++) begin
    longint line_value;
    overflows[p] = 0;
    for (int line = 2 * p; line < 2 * p + 2; line++) begin
      env.read_counter(env.line_reg(line, LINE_OVERFLOWS), line_value);
      overflows[p] += line_value;
    end
    note($sformatf("full: pair %0d overflows %0d", p, overflows[p]));
    if (overflows[p] == 0) fail($sformatf("pair %0d: no overflow counted", p));
  end
  for (int f = 0; f < 2; f++) begin
    longint lost;
    longint limit = f == 0 ? hold0 : hold1 + timeout;
    env.read_counter(env.feed_reg(f, FEED_LOST), lost);
    note($sformatf(
         "full: feed %0d %0d GAP records, %0d lost, %0d requests, next %0d, model N %0d",
         f,
         env.board.gap_records[f],
         lost,
         request_at.exists(
             f
         ) ? request_at[f].size() : 0,
         env.board.next[f],
         env.model.state[f].expected
         ));
    if (lost == 0) fail($sformatf("feed %0d: FEED_LOST is zero", f));
    if (!gap_at.exists(f) || gap_at[f].size() == 0) begin
      fail($sformatf("feed %0d: no GAP record", f));
    end else begin
      longint taken = gap_at[f][0] - gap_hole_at[f][0];
      note($sformatf("full: feed %0d first GAP %0d cycles after the gap opened", f, taken));
      if (taken >= limit)
        fail($sformatf(
             "feed %0d: first GAP %0d cycles after the gap, not before the timers (%0d)",
             f,
             taken,
             limit
             ));
    end
    if (env.board.next[f] != env.model.state[f].expected)
      fail($sformatf(
           "feed %0d: delivery ends before %0d, model N %0d",
           f,
           env.board.next[f],
           env.model.state[f].expected
           ));
  end
  read_buffer_status(free, pool);
  if (free != NPAGES) fail($sformatf("FREE %0d after the drain, expected %0d", free, NPAGES));
endtask

// every pair drains at once with frames of one 1-byte message
task automatic test_buffer_alldrain();
  setup("buffer_alldrain");
  env.board.measure_drain = 1'b1;
  env.server.round_trip   = 1500;
  start_traffic();
  env.drain(20000, 2000000);
  finish_checks(1'b1);
  drain_report("alldrain");
  foreach (env.outs[p]) begin
    longint buffered = 0;
    foreach (env.outs[p].records[i]) if (env.outs[p].records[i].user.buffered) buffered++;
    note($sformatf("alldrain: pair %0d carried %0d drained records", p, buffered));
    if (buffered == 0) fail($sformatf("alldrain: pair %0d drained nothing", p));
  end
endtask

// disable with open gaps and buffered data, then disable in mid-frame and enable again
task automatic test_buffer_disable();
  logic [31:0] value;
  jfh_feed_setup setup0;
  jfh_feed_setup setup1;
  longint disable_cycle;
  longint records_at_idle;
  int busy_reads;
  int quota;
  setup("buffer_disable");
  env.server.answer = 1'b0;
  monitor_recovery();
  start_traffic();

  // feed 1 has two open gaps and buffered data behind them
  repeat (2000) @(negedge env.vif.clk);
  env.apb.read(env.feed_reg(1, FEED_STATUS), value);
  if (!value[STATUS_GAP_BIT]) fail($sformatf("feed 1 FEED_STATUS %h: no gap open", value));
  setup1 = env.model.feed_setup[1];
  env.enable_feed(1, 1'b0);
  disable_cycle = cycle;

  // every configuration write is refused while the drain runs
  env.apb.write(env.feed_reg(1, FEED_GROUP), 32'hEF0A_7777, 1'b1);
  env.apb.write(env.feed_reg(1, FEED_PORT), 32'd1234, 1'b1);
  env.apb.write(env.feed_reg(1, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b1), 1'b1);
  quota = setup1.quota_kib;
  setup1.quota_kib = 2;
  env.apb.write(env.feed_reg(1, FEED_CTRL), env.feed_ctrl_value(setup1, 1'b0), 1'b1);
  setup1.quota_kib = quota;
  env.apb.write(REG_FLOOR, 32'd6, 1'b1);
  note($sformatf("disable: refused writes done %0d cycles after disable", cycle - disable_cycle));
  busy_reads = 0;
  do begin
    env.feed_status(1, value);
    if (value[STATUS_BUSY_BIT]) busy_reads++;
  end while (value[STATUS_BUSY_BIT] && cycle - disable_cycle < 20000);
  note($sformatf(
       "disable: feed 1 idle %0d cycles after disable, %0d GAP records, busy in %0d reads",
       cycle - disable_cycle,
       env.board.gap_records[1],
       busy_reads
       ));
  if (busy_reads == 0) fail("feed 1 never read busy after disable with buffered data");
  if (env.board.gap_records[1] != 2)
    fail($sformatf("feed 1: %0d GAP records after disable, expected 2", env.board.gap_records[1]));
  if (env.board.next[1] != env.model.state[1].expected)
    fail($sformatf(
         "feed 1: idle with delivery at %0d, model N %0d",
         env.board.next[1],
         env.model.state[1].expected
         ));
  records_at_idle = env.board.committed[1] + env.board.gap_records[1];
  env.apb.read(env.feed_reg(1, FEED_GROUP), value);
  if (value != env.model.feed_setup[1].group)
    fail($sformatf("feed 1 FEED_GROUP %h after refused writes", value));

  // feed 0 disabled in mid-frame, reconfigured and enabled
  while (env.macs[0].current == null || env.macs[0].beat < 3) @(negedge env.vif.clk);
  setup0 = env.model.feed_setup[0];
  env.enable_feed(0, 1'b0);
  note("feed 0 disabled in mid-frame");
  env.wait_feed_idle(0, 20000);
  setup0.port = setup0.port + 100;
  env.enable_feed(0, 1'b1);
  env.board.fresh_after[0] = cycle;
  env.drain(20000, 2000000);
  monitor_on  = 1'b0;
  final_phase = 1'b1;
  env.board.final_check(1'b1);
  check_feeds();
  check_counters();
  if (env.board.committed[1] + env.board.gap_records[1] != records_at_idle)
    fail("feed 1 delivered records after it went idle");
endtask

// every counter against the model under mixed traffic, and the LO/HI latch
task automatic test_buffer_counters();
  logic [31:0] low;
  logic [31:0] high;
  u64_t session;
  longint sums[string];
  setup("buffer_counters");
  env.server.drop_percent = 40;
  env.server.round_trip   = 300;
  foreach (env.outs[p]) env.outs[p].ready_percent = 80;
  start_traffic();
  env.drain(20000, 2000000);
  finish_checks(1'b0);

  // every kind of event took place
  sums["duplicates"] = 0;
  sums["trimmed"] = 0;
  sums["fcs aborts"] = 0;
  sums["malformed"] = 0;
  for (int line = 0; line <= NLINES; line++) begin
    sums["duplicates"] += env.model.line_duplicates[line];
    sums["trimmed"] += env.model.line_trimmed[line];
    sums["fcs aborts"] += env.model.line_fcs_aborts[line];
    sums["malformed"] += env.model.line_malformed[line];
  end
  sums["gaps"] = 0;
  sums["recovered"] = 0;
  sums["lost"] = 0;
  for (int f = 0; f < NFEEDS; f++) begin
    sums["gaps"] += env.model.feed_gaps[f];
    sums["recovered"] += env.model.feed_recovered[f];
    sums["lost"] += env.model.feed_lost[f];
  end
  sums["requests"] = env.server.requests;
  foreach (sums[name]) begin
    note($sformatf("counters: %0d %s in all", sums[name], name));
    if (sums[name] == 0) fail($sformatf("counters: no %s event", name));
  end

  // a HI read returns the upper word latched by the last LO read
  session = env.model.state[0].session;
  env.apb.read(env.feed_reg(0, FEED_SESSION), low);
  env.apb.read(env.line_reg(0, LINE_FRAMES), low);
  env.apb.read(env.feed_reg(0, FEED_SESSION) + 4, high);
  if (high != 0)
    fail($sformatf("FEED_SESSION HI after a counter LO read returns %h, expected 0", high));
  env.apb.read(env.feed_reg(0, FEED_SESSION), low);
  env.apb.read(env.line_reg(0, LINE_FRAMES) + 4, high);
  if (high != session[63:32])
    fail($sformatf(
         "LINE_FRAMES HI after a FEED_SESSION LO read returns %h, expected %h", high, session[63:32]
         ));
  env.apb.read(env.feed_reg(0, FEED_SESSION) + 4, high);
  if ({high, low} != session)
    fail($sformatf("FEED_SESSION reads %h, model %h", {high, low}, session));
endtask

task automatic run_buffer(string name, output bit handled);
  handled = 1'b1;
  case (name)
    "buffer_quota": test_buffer_quota();
    "buffer_retry": test_buffer_retry();
    "buffer_holdtimer": test_buffer_holdtimer();
    "buffer_pages": test_buffer_pages();
    "buffer_rate": test_buffer_rate();
    "buffer_txstall": test_buffer_txstall();
    "buffer_partial": test_buffer_partial();
    "buffer_full": test_buffer_full();
    "buffer_alldrain": test_buffer_alldrain();
    "buffer_disable": test_buffer_disable();
    "buffer_counters": test_buffer_counters();
    default: handled = 1'b0;
  endcase
endtask
