class jfh_frame_list;
  jfh_frame frames[$];
endclass

typedef class jfh_env;

// per-feed order and content checks on the record streams
class jfh_scoreboard;
  jfh_model      model;
  int            nfeeds;
  jfh_record     pending          []      [$];
  bit            started          [];
  u64_t          next             [];
  u64_t          first_seq        [];
  longint        committed        [];
  longint        gap_records      [];
  longint        gap_sequences    [];
  longint        ses_records      [];
  longint        end_bad          [];
  jfh_frame_list by_timestamp     [u64_t];
  bit            check_model_gaps;
  // the MSG records of a frame with a framing error are checked too, with a frame that ends early
  // starting no record past its last whole length field and completing the last with zero bytes
  bit            check_early_end;
  longint        fresh_after      [];
  // records reach the scoreboard this many cycles after they leave the port
  longint        delay;
  jfh_env        env;

  // idle cycles between drained records with tready high, counted once the later record's
  // frame has had drain_reach cycles from its ingress tlast to reach the port
  bit            measure_drain;
  longint        drain_reach;
  longint        drain_reach_min;
  longint        drain_idle_max;
  longint        drain_count;
  jfh_record     last_record      [];

  // latency of the first message beat after ingress word 7
  bit            measure_latency;
  longint        latency_max;
  longint        latency_count;
  longint        latency_limit;
  longint        latency_misses;

  function new(jfh_model model, int npairs, int nfeeds);
    this.model = model;
    this.nfeeds = nfeeds;
    pending = new[npairs];
    last_record = new[npairs];
    latency_limit = 6;
    drain_reach = DRAIN_REACH;
    drain_reach_min = -1;
    check_model_gaps = 1'b1;
    check_early_end = 1'b1;
    clear();
  endfunction

  function void clear();
    foreach (pending[p]) pending[p].delete();
    started = new[nfeeds];
    next = new[nfeeds];
    first_seq = new[nfeeds];
    committed = new[nfeeds];
    gap_records = new[nfeeds];
    gap_sequences = new[nfeeds];
    ses_records = new[nfeeds];
    end_bad = new[nfeeds];
    fresh_after = new[nfeeds];
    by_timestamp.delete();
  endfunction

  function void ingress(jfh_frame frame);
    if (frame.kind != FRAME_COUNTED) return;
    if (!by_timestamp.exists(frame.timestamp)) by_timestamp[frame.timestamp] = new();
    by_timestamp[frame.timestamp].frames.push_back(frame);
  endfunction

  function jfh_frame find(u64_t timestamp, int feed, u64_t seq, bit any_seq);
    if (!by_timestamp.exists(timestamp)) return null;
    foreach (by_timestamp[timestamp].frames[i]) begin
      jfh_frame frame = by_timestamp[timestamp].frames[i];
      if (frame.feed != feed) continue;
      if (any_seq) return frame;
      if (model.not_later(frame.seq, seq) && model.earlier(seq, frame.end_seq())) return frame;
    end
    return null;
  endfunction

  // Copies of a frame that start in the same cycle on lines A and B share a timestamp, so an END
  // is matched to the copy whose status it reports when there is one.
  function jfh_frame find_end(jfh_record record, bit any_seq);
    jfh_frame first;
    u64_t timestamp = record.user.timestamp;
    int feed = int'(record.user.feed);
    if (!by_timestamp.exists(timestamp)) return null;
    foreach (by_timestamp[timestamp].frames[i]) begin
      jfh_frame frame = by_timestamp[timestamp].frames[i];
      if (frame.feed != feed) continue;
      if (!any_seq && !(model.not_later(frame.seq, record.user.seq) &&
                        model.earlier(record.user.seq, frame.end_seq())))
        continue;
      if (first == null) first = frame;
      if (record.user.good == frame.good() && record.user.fcs_error == frame.fcs_error &&
          record.user.framing_error == frame.framing_error)
        return frame;
    end
    return first;
  endfunction

  // copies of A and B that start in one cycle share a timestamp, so the earlier end is taken
  function longint frame_ended(jfh_record record);
    longint ended = -1;
    u64_t timestamp = record.user.timestamp;
    if (!by_timestamp.exists(timestamp)) return -1;
    foreach (by_timestamp[timestamp].frames[i]) begin
      jfh_frame frame = by_timestamp[timestamp].frames[i];
      if (frame.feed != int'(record.user.feed)) continue;
      if (ended < 0 || frame.last_cycle < ended) ended = frame.last_cycle;
    end
    return ended;
  endfunction

  function void measure_drained(jfh_record record);
    int p = record.pair;
    jfh_record previous = last_record[p];
    longint ended = frame_ended(record);
    longint reach;
    longint ready;
    longint idle;
    if (ended < 0) return;

    // no drained record may reach the port sooner than the depth that the window assumes
    reach = record.first_cycle - ended;
    if (drain_reach_min < 0 || reach < drain_reach_min) drain_reach_min = reach;
    if (reach < drain_reach)
      fail($sformatf(
           "%s: drained %0d cycles after its frame's tlast, sooner than the %0d cycles assumed",
           record.describe(),
           reach,
           drain_reach
           ));

    if (previous == null || !previous.user.buffered) return;
    if (record.ready_low_first != previous.ready_low_last) return;
    ready = previous.last_cycle + 1;
    if (ended + drain_reach > ready) ready = ended + drain_reach;
    idle = record.first_cycle - ready;
    drain_count++;
    if (idle > 2)
      note($sformatf(
           "drain: %0d idle cycles from cycle %0d to %s at cycle %0d (frame tlast at %0d), after %s",
           idle,
           ready,
           record.describe(),
           record.first_cycle,
           ended,
           previous.describe()
           ));
    if (idle > drain_idle_max) drain_idle_max = idle;
  endfunction

  function void check_message(jfh_record record, jfh_frame frame);
    int index = int'(model.wrap(record.user.seq - frame.seq));
    int length;
    bytes_t expected;
    if (index >= frame.message_length.size()) begin
      if (!frame.framing_error)
        fail($sformatf("%s: frame %s has no such message", record.describe(), frame.describe()));
      else if (check_early_end && frame.data.size() < frame.ip_end)
        fail($sformatf(
             "%s: frame %s ends at byte %0d, before this message's length field or its end within the IP total length",
             record.describe(),
             frame.describe(),
             frame.data.size()
             ));
      return;
    end
    length = frame.message_length[index];
    expected = model.message_bytes(frame, index);
    if (record.user.length != 16'(length)) begin
      fail($sformatf("%s: length differs from the frame's %0d", record.describe(), length));
      return;
    end
    if (record.data.size() != length) begin
      fail($sformatf(
           "%s: %0d payload bytes for length %0d", record.describe(), record.data.size(), length));
      return;
    end
    for (int i = 0; i < length; i++) begin
      if (record.data[i] != expected[i]) begin
        fail($sformatf(
             "%s: byte %0d is %02x, expected %02x", record.describe(), i, record.data[i],
             expected[i]));
        return;
      end
    end
  endfunction

  function void record_in(jfh_record record);
    int p = record.pair;
    int f = int'(record.user.feed);
    jfh_frame frame;

    if (f >= nfeeds) begin
      fail($sformatf("%s: no such feed", record.describe()));
      return;
    end
    if (model.feed_setup[f].pair != p && record.user.kind != REC_GAP && record.user.kind != REC_SES)
      fail($sformatf(
           "%s: feed %0d belongs to pair %0d", record.describe(), f, model.feed_setup[f].pair));

    if (record.user.kind == REC_MSG || record.user.kind == REC_END) begin
      jfh_frame source = find(record.user.timestamp, f, record.user.seq, 1'b1);
      if (source != null && fresh_after[f] > 0 && source.first_cycle < fresh_after[f])
        fail($sformatf("%s: a frame from before the feed was enabled again", record.describe()));
      if (measure_drain && record.user.buffered) measure_drained(record);
    end
    last_record[p] = record;

    case (record.user.kind)
      REC_MSG: begin
        if (pending[p].size() > 0) begin
          jfh_record previous = pending[p][$];
          if (previous.user.feed != record.user.feed)
            fail($sformatf("%s: feeds interleave inside a frame", record.describe()));
          if (model.wrap(previous.user.seq + 1) != record.user.seq)
            fail($sformatf("%s: follows seq %0d in its frame", record.describe(), previous.user.seq
                 ));
          if (previous.user.timestamp != record.user.timestamp)
            fail($sformatf("%s: timestamp changed inside a frame", record.describe()));
          if (previous.user.buffered != record.user.buffered)
            fail($sformatf("%s: buffered bit changed inside a frame", record.describe()));
        end
        frame = find(record.user.timestamp, f, record.user.seq, 1'b0);
        if (frame == null) begin
          fail($sformatf(
               "%s: no ingress frame of the feed has this timestamp and sequence", record.describe()
               ));
        end else begin
          // a frame that ended with an FCS error still carries its bytes
          if (!frame.framing_error || check_early_end) check_message(record, frame);
          if (measure_latency && pending[p].size() == 0 && !record.user.buffered) begin
            longint latency = record.first_cycle - frame.word7_cycle;
            latency_count++;
            if (latency > latency_max) latency_max = latency;
            if (latency > latency_limit) begin
              latency_misses++;
              fail($sformatf(
                   "%s: first message beat %0d cycles after word 7 (limit %0d)",
                   record.describe(),
                   latency,
                   latency_limit
                   ));
            end
          end
        end
        if (record.user.good || record.user.fcs_error || record.user.framing_error ||
            record.user.end_of_session)
          fail($sformatf("%s: END fields set on a MSG record", record.describe()));
        pending[p].push_back(record);
      end

      REC_END: begin
        if (pending[p].size() > 0 && pending[p][0].user.feed != record.user.feed)
          fail($sformatf("%s: END of another feed's frame", record.describe()));
        if (int'(record.user.length) != pending[p].size())
          fail($sformatf("%s: frame had %0d MSG records", record.describe(), pending[p].size()));
        if (pending[p].size() > 0 && record.user.seq != pending[p][0].user.seq)
          fail($sformatf("%s: first MSG seq was %0d", record.describe(), pending[p][0].user.seq));
        if (pending[p].size() > 0 && record.user.timestamp != pending[p][0].user.timestamp)
          fail($sformatf("%s: timestamp differs from its MSG records", record.describe()));
        if (pending[p].size() > 0 && record.user.buffered != pending[p][0].user.buffered)
          fail($sformatf("%s: buffered bit differs from its MSG records", record.describe()));
        if (record.word != 0) fail($sformatf("%s: END data not zero", record.describe()));
        frame = find_end(record, pending[p].size() == 0);
        if (frame == null) frame = find_end(record, 1'b1);
        if (frame == null) begin
          fail($sformatf("%s: no ingress frame of the feed has this timestamp", record.describe()));
        end else begin
          if (record.user.good != frame.good() || record.user.fcs_error != frame.fcs_error ||
              record.user.framing_error != frame.framing_error)
            fail($sformatf(
                 "%s: status differs from the frame's (%s)", record.describe(), frame.describe()));
          if (record.user.end_of_session != frame.flags[1])
            fail($sformatf(
                 "%s: end-of-session differs from flags %h", record.describe(), frame.flags));
        end
        if (record.user.buffered && !record.user.good)
          fail($sformatf("%s: a drained frame ended bad", record.describe()));
        if (record.user.buffered && record.user.good) model.release_pages(frame);
        // the first place where the block and the model part is often a frame that only one of
        // them delivers
        if (frame != null && record.user.good) frame.delivered = 1'b1;
        if (frame != null && record.user.good && record.user.length != 0 &&
            frame.decision inside {DECIDE_STALE, DECIDE_DUPLICATE, DECIDE_RECOVERY_DUPLICATE}) begin
          bit lead = model.lead_fill(frame, record.user.seq, record.user.length, cycle - delay);
          note($sformatf("%s: delivers %s, which the model decided %s%s", record.describe(),
                         frame.describe(), frame.decision.name(),
                         lead ? ", a head fill within the lead of D" : ""));
        end
        if (record.user.good) begin
          foreach (pending[p][i]) commit(pending[p][i]);
          if (started[f]) model.drain_seen(f, next[f], cycle - delay);
        end else begin
          end_bad[f]++;
        end
        pending[p].delete();
      end

      REC_GAP: begin
        u64_t count = record.word;
        if (pending[p].size() > 0) fail($sformatf("%s: inside a frame", record.describe()));
        // a first frame that the buffer refused starts the feed, so a GAP can come first
        if (!started[f] && !model.state[f].started)
          fail($sformatf("%s: before the feed's first frame", record.describe()));
        else if (started[f] && record.user.seq != next[f])
          fail($sformatf("%s: expected the next sequence %0d", record.describe(), next[f]));
        if (count == 0 || count > 64'h1_0000_0000)
          fail($sformatf("%s: implausible count", record.describe()));
        if (record.user.length != 0 || record.user.timestamp != 0 || record.user.good ||
            record.user.fcs_error || record.user.framing_error || record.user.end_of_session)
          fail($sformatf("%s: a field that a GAP does not use is not zero", record.describe()));
        check_gap(record, count);
        gap_records[f]++;
        gap_sequences[f] += count;
        next[f] = model.wrap(record.user.seq + count);
        started[f] = 1'b1;
        model.drain_seen(f, next[f], cycle - delay);
      end

      default: begin
        if (pending[p].size() > 0) fail($sformatf("%s: inside a frame", record.describe()));
        if (record.user.seq != 0 || record.user.length != 0 || record.user.timestamp != 0 ||
            record.user.good || record.user.fcs_error || record.user.framing_error ||
            record.user.end_of_session)
          fail($sformatf("%s: a field that an SES does not use is not zero", record.describe()));
        if (model.state[f].session != record.word)
          fail($sformatf("%s: the feed's session is %h", record.describe(), model.state[f].session
               ));
        ses_records[f]++;
        model.session_drained(f, record.first_cycle);
        next[f] = 1;
        started[f] = 1'b1;
        model.drain_seen(f, 1, cycle - delay);
      end
    endcase
  endfunction

  // a GAP covers what the model lost at a session change, or the model's head gap
  function void check_gap(jfh_record record, u64_t count);
    int f = int'(record.user.feed);
    jfh_feed_state st = model.state[f];
    u64_t first;
    u64_t last_end;
    if (!check_model_gaps) return;

    // A GAP record can reach the scoreboard before the commit of a frame that the block decided
    // ahead of the loss, so every such frame is committed first. A commit can replace the feed's
    // state object, so it is looked up again after each.
    while (model.state[f].loss_due.size() > 0 && model.state[f].loss_due[0] <= cycle - delay) begin
      longint due = model.state[f].loss_due[0];
      if (env != null) env.commit_before(f, due);
      model.apply_losses(f, due);
    end
    st = model.state[f];
    if (st.lost_first.size() > 0 && st.lost_first[0] == record.user.seq) begin
      first = st.lost_first.pop_front();
      last_end = st.lost_end.pop_front();
      if (model.wrap(last_end - first) != count)
        fail($sformatf("%s: the model lost [%0d, %0d)", record.describe(), first, last_end));
      return;
    end
    if (!model.has_hole(f) || model.frontier_at(f, cycle - delay) != record.user.seq) begin
      fail($sformatf(
           "%s: the model has no open gap there (F %0d)", record.describe(), model.frontier_at(
           f, cycle - delay)));
      return;
    end
    model.declare_loss(f, first, last_end);
    if (model.wrap(last_end - first) != count)
      fail($sformatf("%s: the model's head gap is [%0d, %0d)", record.describe(), first, last_end));
  endfunction

  function void commit(jfh_record record);
    int f = int'(record.user.feed);
    if (!started[f]) begin
      started[f] = 1'b1;
      next[f] = record.user.seq;
      first_seq[f] = record.user.seq;
    end
    if (record.user.seq != next[f]) begin
      fail($sformatf("%s: committed out of order, expected seq %0d", record.describe(), next[f]));
      next[f] = record.user.seq;
    end
    next[f] = model.wrap(next[f] + 1);
    committed[f]++;
  endfunction

  function void final_check(bit expect_quiet);
    int listed = 0;
    foreach (by_timestamp[timestamp]) begin
      foreach (by_timestamp[timestamp].frames[i]) begin
        jfh_frame frame = by_timestamp[timestamp].frames[i];
        if (listed < 10 && frame.good() && !frame.detached && !frame.delivered &&
            frame.trim < frame.count &&
            frame.decision inside {DECIDE_IN_ORDER, DECIDE_FILL, DECIDE_NEW, DECIDE_SESSION}) begin
          note($sformatf("%s (word 7 %0d) is %s in the model, and no END of it left the block",
                         frame.describe(), frame.word7_cycle, frame.decision.name()));
          listed++;
        end
      end
    end
    foreach (pending[p])
    if (pending[p].size() > 0)
      fail($sformatf("pair %0d: %0d MSG records without END at the end", p, pending[p].size()));
  endfunction
endclass

// Several losses can fall due in one call of the model, and each head gap between them stands
// for a request to match, so the views are taken after every one.
class jfh_request_tracker extends jfh_loss_listener;
  jfh_env env;

  function new(jfh_env env);
    this.env = env;
  endfunction

  virtual function void applied(int f);
    env.track_requests(env.scoring_records);
  endfunction
endclass

// the request that the model's head gap calls for, from cycle since on
class jfh_request_view;
  longint since;
  bit     valid;
  u64_t   first;
  int     count;
  u64_t   session;
  int     feed;
  // the view came from records at the output port, a GAP or a move of D
  bit     by_port;
endclass

class jfh_env;
  virtual jfh_tb_if        vif;
  jfh_mac                  macs                    [];
  jfh_apb                  apb;
  jfh_out_mon              outs                    [];
  jfh_req_mon              req;
  jfh_server               server;
  jfh_model                model;
  jfh_scoreboard           board;
  jfh_global_cfg_t         global_cfg;
  jfh_frame                ingress_log             [$ ];
  jfh_frame                in_progress             [$ ];
  jfh_frame                cut_log                 [$ ];
  jfh_frame                delayed                 [$ ];
  longint                  commit_delay;
  jfh_frame                deferred                [$ ];
  longint                  reset_release_cycle;
  string                   case_name;
  // +trace_feed=<n> notes every decision and record of one feed
  int                      trace_feed;
  int                      request_ids;
  bit                      request_id_known;
  logic             [15:0] request_next_id;
  bit                      measure_request_latency;
  longint                  request_latency_max;
  longint                  request_latency_count;
  jfh_request_view         request_views           [int][$];
  bytes_t                  request_checks          [$];
  jfh_request_view         range_checks            [$];
  longint                  request_check_cycles    [$];
  longint                  request_check_offers    [$];
  // cycles after the traffic starts at which a test compares BUF_STATUS with the model
  longint                  checkpoints             [$];
  jfh_frame                reserve_batch           [$];
  // with a commit delay, a test can hold the records back by as much so that the model sees
  // frames and records in the order the block saw them
  longint                  record_delay;
  // A hole that opens between a loss and its GAP record is already in the model's head gap when
  // the model sees the loss, so with request_upto a request may stop short of the view's end.
  bit                      request_upto;
  jfh_record               record_queue            [$];
  // cycles from a frame's word 7 to its end at most, for a frame of 1,514 bytes
  localparam longint LOSS_SETTLE = 200;
  // set while the records at the port are scored
  bit                      scoring_records;
  jfh_request_tracker      request_tracker;
  // With order_free, a frame deferred behind another line's frame and a fresh frame of a third
  // line may be decided in either order, and the counters may differ by the other order's
  // outcome. The specification bounds the wait only through the deferred frame's own line, whose
  // next header of the feed keeps its place and is decided before any later header.
  bit                      order_free;
  longint                  order_trimmed           [NRX];
  longint                  order_duplicates        [NRX];
  longint                  order_gaps              [NFEEDS];
  longint                  order_recovered         [NFEEDS];
  jfh_frame                recent                  [int][$];

  function new(virtual jfh_tb_if vif);
    this.vif = vif;
    macs = new[NRX];
    foreach (macs[i]) macs[i] = new(vif, i);
    apb  = new(vif);
    outs = new[NPAIRS];
    foreach (outs[p]) outs[p] = new(vif, p);
    req = new(vif);
    model = new(NLINES, NFEEDS, SEQ_W);
    board = new(model, NPAIRS, NFEEDS);
    board.env = this;
    request_tracker = new(this);
    model.loss_listener = request_tracker;
    server = new(macs[REC_LINE], NFEEDS);
    if (!$value$plusargs("trace_feed=%d", trace_feed)) trace_feed = -1;
    model.time_losses = 1'b1;
    vif.rst_n = 1'b1;
    vif.ptp_fh_time = PTP_START;
    vif.apb_fh_psel = 1'b0;
    vif.apb_fh_penable = 1'b0;
    vif.apb_fh_pwrite = 1'b0;
    vif.apb_fh_paddr = '0;
    vif.apb_fh_pwdata = '0;
    vif.apb_fh_pstrb = '0;
    vif.apb_fh_pprot = '0;
    vif.mac_fh_tvalid = '0;
    vif.mac_fh_tdata = '0;
    vif.mac_fh_tkeep = '0;
    vif.mac_fh_tlast = '0;
    vif.mac_fh_tuser = '0;
    vif.app_fh_tready = '0;
    vif.req_fh_tready = 1'b0;
  endfunction

  // one cycle: drive after the falling edge, sample just before the rising edge
  task automatic run();
    bit edge_seen = 1'b0;
    // From random initial state the outputs are undefined until the first rising edge clears
    // the flops, so the output and request monitors start after it.
    fork
      begin
        @(posedge vif.clk);
        edge_seen = 1'b1;
      end
    join_none
    forever begin
      @(negedge vif.clk);
      vif.ptp_fh_time = PTP_START + u64_t'(cycle * PTP_STEP);
      foreach (macs[i]) macs[i].drive();
      apb.drive();
      foreach (outs[p]) outs[p].drive();
      req.drive();
      #1.2ns;
      foreach (macs[i]) macs[i].sample();
      apb.sample();
      if (edge_seen) begin
        foreach (outs[p]) outs[p].sample();
        req.sample();
      end
      process_cycle();
      cycle++;
    end
  endtask

  function void process_cycle();
    // ingress frames finished this cycle, line A ahead of line B
    foreach (macs[i]) begin
      // a frame sees the enables as they stand in the cycle of its word 7
      while (macs[i].headers.size() > 0) begin
        model.note_start(macs[i].headers[0]);
        ingress_header(macs[i].headers.pop_front());
      end
    end
    if (reserve_batch.size() > 0) begin
      model.reserve_cycle(reserve_batch, cycle);
      foreach (reserve_batch[i]) begin
        jfh_frame frame = reserve_batch[i];
        if (frame.page_request > 0)
          note($sformatf(
               "model: %s %s %0d pages, feed holds %0d, pool %0d, free %0d",
               frame.describe(),
               frame.overflow ? "refused" : "granted",
               frame.page_request,
               model.feed_pages[frame.feed],
               model.pool_pages(),
               model.free_pages()
               ));
      end
      reserve_batch.delete();
    end
    foreach (macs[i]) begin
      while (macs[i].finished.size() > 0) begin
        jfh_frame frame = macs[i].finished.pop_front();
        ingress_end(frame);
      end
    end
    release_delayed();
    // a loss falls due in the model once every frame decided before it has ended
    for (int f = 0; f < NFEEDS; f++) model.apply_losses(f, cycle - commit_delay - LOSS_SETTLE);
    model.now = cycle - record_delay;
    board.delay = record_delay;
    foreach (outs[p]) while (outs[p].inbox.size() > 0) record_queue.push_back(outs[p].inbox.pop_front());
    scoring_records = 1'b1;
    while (record_queue.size() > 0 && record_queue[0].last_cycle + record_delay <= cycle) begin
      jfh_record record = record_queue.pop_front();
      if (int'(record.user.feed) == trace_feed && record.user.kind != REC_MSG)
        note($sformatf("record %s", record.describe()));
      board.record_in(record);
    end
    scoring_records = 1'b0;
    track_requests(1'b1);
    while (req.frames.size() > 0) begin
      bytes_t frame = req.frames.pop_front();
      longint at = req.frame_cycles.pop_front();
      longint offered = req.offer_cycles.pop_front();
      request_checks.push_back(frame);
      request_check_cycles.push_back(at);
      request_check_offers.push_back(offered);
      server.request(frame, at);
    end
    // with a commit delay the model's view of a request's issue comes that much later
    while (request_checks.size() > 0 && request_check_offers[0] + commit_delay < cycle) begin
      bytes_t frame = request_checks.pop_front();
      check_request(frame, request_check_cycles.pop_front(), request_check_offers.pop_front());
    end
    // a check that waits for records at the port holds none of the checks behind it
    for (int i = 0; i < range_checks.size(); i++) begin
      if (range_checks[i].since + REQUEST_LATE + commit_delay >= cycle) break;
      if (check_range(range_checks[i], 1'b0)) begin
        range_checks.delete(i);
        i--;
      end
    end
    server.tick();
  endfunction

  // the model classifies a frame at its word 7 and commits it at its end, in decision order
  function void ingress_header(jfh_frame frame);
    if (frame.cut_by_reset) return;
    model.classify(frame);
    frame.classified = 1'b1;
    board.ingress(frame);
    if (model.page_check && frame.kind == FRAME_COUNTED) reserve_batch.push_back(frame);
    if (frame.kind == FRAME_COUNTED) in_progress.push_back(frame);
  endfunction

  function void ingress_end(jfh_frame frame);
    foreach (in_progress[i]) begin
      if (in_progress[i] == frame) begin
        in_progress.delete(i);
        break;
      end
    end
    if (frame.cut_by_reset) begin
      cut_log.push_back(frame);
      return;
    end
    if (!frame.classified) begin
      model.classify(frame);
      board.ingress(frame);
    end
    model.count_ingress(frame);
    ingress_log.push_back(frame);
    if (frame.kind != FRAME_COUNTED) return;
    if (commit_delay > 0) begin
      delayed.push_back(frame);
      return;
    end
    deferred.push_back(frame);
    release_deferred();
  endfunction

  // A test that learns of overflows from the counters commits every frame commit_delay cycles
  // after its end, so that an overflow is known before the frame is decided.
  function void release_delayed();
    while (delayed.size() > 0 && delayed[0].last_cycle + commit_delay <= cycle) begin
      deferred.push_back(delayed.pop_front());
      release_deferred();
    end
  endfunction

  // Frames of a feed decided before one of its losses falls due are decided before that loss,
  // although a commit delay would otherwise commit them after it.
  function void commit_before(int f, longint due);
    bit moved = 1'b0;
    for (int i = 0; i < delayed.size(); i++) begin
      if (delayed[i].feed != f || delayed[i].word7_cycle <= 0 || delayed[i].word7_cycle >= due)
        continue;
      deferred.push_back(delayed[i]);
      delayed.delete(i);
      i--;
      moved = 1'b1;
    end
    if (moved) release_deferred();
  endfunction

  // an increase of a line's overflow counter belongs to the line's latest frame before the read
  function void overflow_seen(int line, longint increase, longint read_cycle);
    jfh_frame candidates[$];
    for (int i = in_progress.size() - 1; i >= 0; i--) candidates.push_back(in_progress[i]);
    for (int i = delayed.size() - 1; i >= 0; i--) candidates.push_back(delayed[i]);
    foreach (candidates[i]) begin
      jfh_frame frame = candidates[i];
      if (increase == 0) break;
      if (frame.line != line || frame.overflow || frame.word7_cycle >= read_cycle) continue;
      frame.overflow = 1'b1;
      frame.overflow_cycle = read_cycle;
      model.refusal_seen(frame);
      note($sformatf("%s dropped at its header, from the overflow counter", frame.describe()));
      increase--;
    end
    if (increase > 0)
      fail($sformatf(
           "line %0d: %0d overflows at cycle %0d match no frame still to be decided",
           line,
           increase,
           read_cycle
           ));
  endfunction

  // A frame decided while another line's frame of the feed was arriving waits for its end. The
  // recovery line takes part like a third line, after both live lines in a tie.
  function bit blocked(jfh_frame frame);
    foreach (in_progress[i]) if (blocks(in_progress[i], frame)) return 1'b1;
    foreach (delayed[i]) if (blocks(delayed[i], frame)) return 1'b1;
    // a blocker that has just ended waits in deferred too, and is still decided first
    foreach (deferred[i]) if (deferred[i] != frame && blocks(deferred[i], frame)) return 1'b1;
    return 1'b0;
  endfunction

  function bit blocks(jfh_frame other, jfh_frame frame);
    if (other.feed != frame.feed || other.line == frame.line) return 1'b0;
    return other.word7_cycle < frame.word7_cycle ||
        (other.word7_cycle == frame.word7_cycle && other.line < frame.line);
  endfunction

  function void release_deferred();
    bit progress = 1'b1;
    while (progress) begin
      progress = 1'b0;
      foreach (deferred[i]) begin
        if (!blocked(deferred[i])) begin
          jfh_frame waited;
          model.now = cycle - commit_delay;
          decision_port_view(deferred[i]);
          waited = waited_order(deferred[i]);
          if (order_free) other_order(deferred[i]);
          model.commit(deferred[i]);
          if (order_free || waited != null) order_outcome(deferred[i]);
          if (waited != null) begin
            order_trimmed[waited.line] += (waited.trim > waited.alt_trim) ?
                waited.trim - waited.alt_trim : waited.alt_trim - waited.trim;
            order_duplicates[waited.line] +=
                longint'(model.duplicate(waited.decision) != waited.alt_duplicate);
          end
          wait_bound(deferred[i]);
          // a hole that a frame opens and the next frame of the same cycle closes is still a
          // head gap that the block may request
          track_requests();
          if (deferred[i].line == REC_LINE || deferred[i].feed == trace_feed)
            note($sformatf(
                 "model: %s, word 7 at %0d, tlast at %0d, is %s, trim %0d, F %0d, N %0d, holes %0d",
                 deferred[i].describe(),
                 deferred[i].word7_cycle,
                 deferred[i].last_cycle,
                 deferred[i].decision.name(),
                 deferred[i].trim,
                 model.frontier_at(deferred[i].feed, cycle),
                 model.state[deferred[i].feed].expected,
                 model.state[deferred[i].feed].hole_start.size()
                 ));
          deferred.delete(i);
          progress = 1'b1;
          break;
        end
      end
    end
  endfunction

  // cycles before and after a frame's word 7 in which the port shows whether the output was idle
  localparam longint WAIT_QUIET = 8;
  // cycles after a waiting frame's tlast in which a frame of another line may be decided first
  localparam longint WAIT_WINDOW = 32;

  // The output as the port shows it around a frame's decision: quiet, with every record of the
  // feed before N already out, or holding a beat back throughout.
  function void decision_port_view(jfh_frame frame);
    int p;
    jfh_feed_state st;
    longint from;
    longint to;
    bit point_known = 1'b0;
    frame.port_quiet = 1'b0;
    frame.port_held = 1'b0;
    if (frame.kind != FRAME_COUNTED || frame.detached || frame.line >= NLINES) return;
    if (frame.word7_cycle <= 0) return;
    p = model.feed_setup[frame.feed].pair;
    st = model.state[frame.feed];
    from = frame.word7_cycle - WAIT_QUIET;
    to = frame.word7_cycle + WAIT_QUIET;
    if (to >= cycle) return;
    frame.port_held = outs[p].held(frame.word7_cycle, frame.word7_cycle + 6);
    if (!st.started || model.has_hole(frame.feed) || !outs[p].quiet(from, to)) return;
    for (int i = st.drain_point.size() - 1; i >= 0; i--) begin
      if (st.drain_cycle[i] > from) continue;
      point_known = st.drain_point[i] == st.expected;
      break;
    end
    frame.port_quiet = point_known;
  endfunction

  // A frame of another line decided while a refused frame waits for its hole's GAP may go before
  // the waiting frame's second decision, so the two outcomes of that order are kept as the other
  // order's. Returns the waiting frame when it applies.
  function jfh_frame waited_order(jfh_frame frame);
    jfh_frame waited;
    if (frame.kind != FRAME_COUNTED || frame.detached || frame.alt_valid) return null;
    if (!model.wait_frame.exists(frame.feed)) return null;
    waited = model.wait_frame[frame.feed];
    if (waited == frame || waited.line == frame.line) return null;
    if (frame.word7_cycle > waited.last_cycle + WAIT_WINDOW) begin
      model.wait_frame.delete(frame.feed);
      return null;
    end
    model.waited_other_order(waited, frame);
    model.wait_frame.delete(frame.feed);
    note($sformatf("model: %s may be decided before the second decision of %s", frame.describe(),
                   waited.describe()));
    return waited;
  endfunction

  // A refused frame that opens its hole waits only while nothing of its feed is buffered and the
  // output is idle, and one that changes the session is dropped. The port shows a held output,
  // and an idle one with every record of the feed out. A refusal counted before the frame's tlast
  // was counted at its first decision.
  function void wait_bound(jfh_frame frame);
    if (frame.waited && frame.port_held)
      fail($sformatf(
           "%s: not counted as an overflow and delivered after its hole's GAP, although the output held a beat back through its decision",
           frame.describe()));
    if (frame.overflow && frame.revealed && !frame.changed_session && frame.count > 0 &&
        frame.port_quiet && frame.overflow_cycle < frame.last_cycle)
      fail($sformatf(
           "%s: refused and counted at its decision (counter read at %0d, word 7 at %0d), although nothing of its feed was buffered and the output was idle",
           frame.describe(), frame.overflow_cycle, frame.word7_cycle));
  endfunction

  // The frame that held a frame's decision, and a fresh frame that may go ahead of it. A frame
  // waits behind a fill, and behind any other frame that changed the feed when it reaches past
  // that frame's start, as a fill below an append does not wait.
  function void other_order(jfh_frame frame);
    jfh_frame holder;
    jfh_frame fresh;
    jfh_frame successor;
    jfh_frame candidates[$];
    if (frame.alt_valid || frame.kind != FRAME_COUNTED || frame.detached || model.page_check) return;
    foreach (recent[frame.feed][i]) begin
      jfh_frame other = recent[frame.feed][i];
      if (other.line != frame.line && other.word7_cycle < frame.word7_cycle &&
          frame.word7_cycle <= other.last_cycle && other.good() &&
          (other.decision == DECIDE_FILL ||
           other.decision inside {DECIDE_IN_ORDER, DECIDE_NEW, DECIDE_SESSION,
                                  DECIDE_HEARTBEAT_HOLE} &&
           model.earlier(other.seq, frame.end_seq())))
        holder = other;
    end
    if (holder == null) return;
    foreach (in_progress[i]) candidates.push_back(in_progress[i]);
    foreach (delayed[i]) candidates.push_back(delayed[i]);
    foreach (deferred[i]) candidates.push_back(deferred[i]);

    // next header of the feed on the deferred frame's own line
    foreach (candidates[i]) begin
      jfh_frame other = candidates[i];
      if (other == frame || other.feed != frame.feed || other.line != frame.line ||
          other.word7_cycle <= frame.word7_cycle)
        continue;
      if (successor == null || other.word7_cycle < successor.word7_cycle) successor = other;
    end

    foreach (candidates[i]) begin
      jfh_frame other = candidates[i];
      if (other == frame || other.feed != frame.feed || other.line == frame.line ||
          other == holder || other.detached || other.alt_valid ||
          other.word7_cycle <= frame.word7_cycle)
        continue;
      if (successor != null && (other.word7_cycle > successor.word7_cycle ||
          other.word7_cycle == successor.word7_cycle && other.line > successor.line))
        continue;
      if (fresh == null || other.word7_cycle < fresh.word7_cycle) fresh = other;
    end
    if (fresh == null) return;
    model.commit_other_order(fresh, frame);
    if (frame.feed == trace_feed)
      note($sformatf("model: %s and %s may be decided in either order", frame.describe(),
                     fresh.describe()));
  endfunction

  function void order_outcome(jfh_frame frame);
    recent[frame.feed].push_back(frame);
    if (recent[frame.feed].size() > 8) void'(recent[frame.feed].pop_front());
    if (!frame.alt_valid) return;
    order_trimmed[frame.line] += (frame.trim > frame.alt_trim) ? frame.trim - frame.alt_trim :
        frame.alt_trim - frame.trim;
    order_duplicates[frame.line] += longint'(model.duplicate(frame.decision) != frame.alt_duplicate);
    if (!frame.alt_holes) return;
    order_gaps[frame.feed] += (frame.opened > frame.alt_opened) ? frame.opened - frame.alt_opened :
        frame.alt_opened - frame.opened;
    order_recovered[frame.feed] += (frame.filled > frame.alt_filled) ?
        frame.filled - frame.alt_filled : frame.alt_filled - frame.filled;
  endfunction

  function void forget_feed(int f);
    foreach (deferred[i]) if (deferred[i].feed == f) deferred[i].detached = 1'b1;
    foreach (in_progress[i]) if (in_progress[i].feed == f) in_progress[i].detached = 1'b1;
    foreach (macs[i]) begin
      if (macs[i].current != null && macs[i].current.enabled_at_start.size() > f)
        macs[i].current.enabled_at_start[f] = 1'b0;
    end
  endfunction

  // rst_n falls between clock edges, as an asynchronous reset does
  task automatic reset(int cycles = 8, bit flush = 1'b1);
    #0.3ns;
    vif.rst_n = 1'b0;
    foreach (macs[i]) macs[i].reset_window = 1'b1;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    reset_release_cycle = cycle;
    request_id_known = 1'b1;
    request_next_id = 0;
    repeat (2) @(negedge vif.clk);
    foreach (macs[i]) macs[i].reset_window = 1'b0;
    repeat (3) @(negedge vif.clk);
    if (flush) send_flush();
  endtask

  // an ARP frame on every line, so the first frame of a test never depends on how an ingress
  // treats its first tlast after reset
  function void send_flush();
    foreach (macs[i]) begin
      jfh_frame frame = new();
      frame.line = i;
      frame.flush = 1'b1;
      frame.id = -2;
      put48(frame.data, 48'hffff_ffff_ffff);
      put48(frame.data, 48'h0200_0000_1001);
      put16(frame.data, 'h0806);
      for (int j = 0; j < 46; j++) frame.data.push_back(8'(j));
      macs[i].queue.push_front(frame);
    end
  endfunction

  // registers
  function logic [ADDR_W-1:0] line_reg(int line, int offset);
    return ADDR_W'(LINE_BASE + line * LINE_STRIDE + offset);
  endfunction

  function logic [ADDR_W-1:0] feed_reg(int feed, int offset);
    return ADDR_W'(FEED_BASE + feed * FEED_STRIDE + offset);
  endfunction

  function logic [31:0] feed_ctrl_value(jfh_feed_setup setup, bit enable);
    logic [31:0] value = '0;
    value[CTRL_ENABLE_BIT] = enable;
    value[CTRL_PAIR_LSB+:CTRL_PAIR_W] = CTRL_PAIR_W'(setup.pair);
    value[CTRL_RETRIES_LSB+:CTRL_RETRIES_W] = CTRL_RETRIES_W'(setup.retries);
    value[CTRL_QUOTA_LSB+:CTRL_QUOTA_W] = CTRL_QUOTA_W'(setup.quota_kib);
    value[CTRL_HOLD_LSB+:CTRL_HOLD_W] = CTRL_HOLD_W'(setup.hold_ns);
    return value;
  endfunction

  task automatic write_globals();
    apb.write(REG_LOCAL_MAC_LO, global_cfg.local_mac[31:0]);
    apb.write(REG_LOCAL_MAC_HI, 32'(global_cfg.local_mac[47:32]));
    apb.write(REG_LOCAL_IP, global_cfg.local_ip);
    apb.write(REG_SERVER_MAC_LO, global_cfg.server_mac[31:0]);
    apb.write(REG_SERVER_MAC_HI, 32'(global_cfg.server_mac[47:32]));
    apb.write(REG_SERVER_IP, global_cfg.server_ip);
    apb.write(REG_SERVER_PORT, 32'(global_cfg.server_port));
    apb.write(REG_RECOV_PORT_BASE, 32'(global_cfg.recov_port_base));
    apb.write(REG_REQ_VLAN, {15'h0, global_cfg.req_vlan_enable, global_cfg.req_vlan_tci});
    apb.write(REG_RECOV_TIMEOUT, global_cfg.recov_timeout_ns);
    apb.write(REG_REQ_RATE, 32'(global_cfg.req_interval));
    apb.write(REG_REQ_BURST, 32'(global_cfg.req_burst));
    apb.write(REG_FLOOR, 32'(global_cfg.floor_pages));
    model.local_ip = global_cfg.local_ip;
    model.recov_port_base = int'(global_cfg.recov_port_base);
    model.timeout_cycles = (longint'(global_cfg.recov_timeout_ns) * 25 + 63) / 64;
    server.global_cfg = global_cfg;
  endtask

  task automatic enable_line(int line, bit enable);
    apb.write(line_reg(line, LINE_CTRL), 32'(enable));
    model.line_enable[line] = enable;
  endtask

  task automatic enable_feed(int f, bit enable, bit expect_error = 1'b0);
    jfh_feed_setup setup = model.feed_setup[f];
    if (enable) begin
      apb.write(feed_reg(f, FEED_GROUP), setup.group, expect_error);
      apb.write(feed_reg(f, FEED_PORT), 32'(setup.port), expect_error);
    end
    apb.write(feed_reg(f, FEED_CTRL), feed_ctrl_value(setup, enable), expect_error);
    if (expect_error) return;
    feed_written(f, enable);
  endtask

  // the model's side of an accepted FEED_CTRL write, at the end of its access phase
  function void feed_written(int f, bit enable);
    model.feed_setup[f].enable = enable;
    if (model.wait_frame.exists(f)) model.wait_frame.delete(f);
    if (enable) begin
      model.state[f] = new();
      forget_feed(f);
      board.started[f] = 1'b0;
    end else begin
      drop_deferred(f);
    end
  endfunction

  // A frame of the feed that is still deferred behind another line's frame when the disable's
  // access phase ends is dropped, though its word 7 came before the disable. The later frames of
  // its line wait behind it and are decided with the old enable. A frame is taken as deferred
  // when a frame of the feed still arriving on another line overlaps its range, opened a hole
  // that it reaches into, is the feed's first frame or brings a newer session. The other reasons
  // for a deferral depend on state that the model does not keep per frame.
  function void drop_deferred(int f);
    jfh_frame waiting[$];
    bit line_held[int];
    jfh_feed_state st = model.state[f];
    foreach (in_progress[i]) waiting.push_back(in_progress[i]);
    foreach (delayed[i]) waiting.push_back(delayed[i]);
    foreach (deferred[i]) waiting.push_back(deferred[i]);
    waiting.sort() with (item.word7_cycle * 64 + item.line);
    foreach (waiting[i]) begin
      jfh_frame frame = waiting[i];
      bit held = 1'b0;
      if (frame.feed != f || frame.enabled_at_start.size() <= f || !frame.enabled_at_start[f] ||
          line_held.exists(frame.line))
        continue;
      foreach (in_progress[j]) begin
        jfh_frame other = in_progress[j];
        if (other == frame || !blocks(other, frame)) continue;
        if (model.earlier(frame.seq, other.end_seq()) && model.earlier(other.seq, frame.end_seq()))
          held = 1'b1;
        if (!st.started || other.session > st.session) held = 1'b1;
        if (model.earlier(st.expected, other.seq) && model.earlier(frame.seq, other.seq) &&
            model.earlier(st.expected, frame.end_seq()))
          held = 1'b1;
      end
      if (!held) continue;
      line_held[frame.line] = 1'b1;
      frame.enabled_at_start[f] = 1'b0;
      note($sformatf("model: %s, still deferred at the disable, is dropped", frame.describe()));
    end
  endfunction

  task automatic feed_status(int f, output logic [31:0] value);
    apb.read(feed_reg(f, FEED_STATUS), value);
  endtask

  task automatic wait_feed_idle(int f, longint limit);
    logic [31:0] value;
    longint start = cycle;
    do begin
      feed_status(f, value);
      if (cycle - start > limit) begin
        fail($sformatf(
             "feed %0d still busy %0d cycles after disable (FEED_STATUS %h)", f, limit, value));
        return;
      end
    end while (value[STATUS_BUSY_BIT]);
    note($sformatf("feed %0d idle %0d cycles after disable", f, cycle - start));
  endtask

  // cycles that the check at rest waits for a feed with no hole open to leave busy
  localparam longint REST_WAIT = 5000;

  // At rest, not busy and with no hole open, every hole that a feed counted in FEED_GAPS has
  // closed by fills or been declared lost, and every loss has a GAP record of its own. An enable
  // does not clear the counters, so the GAP records are counted from the last reset on. A
  // disabled feed that is idle has declared every hole lost.
  task automatic check_rest();
    int skipped = 0;
    for (int f = 0; f < NFEEDS; f++) begin
      logic [31:0] status;
      longint gaps;
      longint recovered;
      longint lost;
      longint records = 0;
      longint start = cycle;
      jfh_feed_state st = model.state[f];
      if (model.feed_setup[f].enable && model.has_hole(f)) begin
        note($sformatf("rest check: feed %0d skipped, the model's hole [%0d, %0d) is open", f,
                       st.hole_start[0], st.hole_end[0]));
        skipped++;
        continue;
      end
      feed_status(f, status);
      while (status[STATUS_BUSY_BIT] && !(status[STATUS_ENABLED_BIT] && status[STATUS_GAP_BIT]) &&
             cycle - start < REST_WAIT) begin
        repeat (50) @(negedge vif.clk);
        feed_status(f, status);
      end
      if (status[STATUS_BUSY_BIT] || status[STATUS_ENABLED_BIT] && status[STATUS_GAP_BIT]) begin
        note($sformatf("rest check: feed %0d skipped, FEED_STATUS %h shows it %s", f, status,
                       status[STATUS_BUSY_BIT] ? "busy" : "with a head gap"));
        skipped++;
        continue;
      end
      if (status[STATUS_GAP_BIT])
        fail($sformatf("feed %0d disabled and idle: FEED_STATUS %h still shows a head gap", f,
                       status));
      if (!status[STATUS_ENABLED_BIT] && model.has_hole(f))
        fail($sformatf("feed %0d disabled and idle: the model's hole [%0d, %0d) had no GAP record",
                       f, st.hole_start[0], st.hole_end[0]));
      read_counter(feed_reg(f, FEED_GAPS), gaps);
      read_counter(feed_reg(f, FEED_RECOVERED), recovered);
      read_counter(feed_reg(f, FEED_LOST), lost);
      foreach (outs[p])
      foreach (outs[p].records[i])
      if (outs[p].records[i].user.kind == REC_GAP && int'(outs[p].records[i].user.feed) == f &&
          outs[p].records[i].last_cycle >= reset_release_cycle)
        records++;
      if (gaps == 0 && lost == 0 && records == 0) continue;
      note($sformatf("rest check: feed %0d FEED_GAPS %0d, FEED_RECOVERED %0d, FEED_LOST %0d, %0d GAP records",
                     f, gaps, recovered, lost, records));
      if (gaps != recovered + lost)
        fail($sformatf("feed %0d at rest: FEED_GAPS %0d is not FEED_RECOVERED %0d plus FEED_LOST %0d",
                       f, gaps, recovered, lost));
      if (lost != records)
        fail($sformatf("feed %0d at rest: FEED_LOST %0d against %0d GAP records at the output", f,
                       lost, records));
    end
    note($sformatf("rest check: %0d of %0d feeds at rest, %0d skipped", NFEEDS - skipped, NFEEDS,
                   skipped));
  endtask

  task automatic read_counter(logic [ADDR_W-1:0] addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    apb.read(addr, low);
    apb.read(addr + 4, high);
    value = longint'({high[15:0], low});
  endtask

  task automatic check_counter(string name, logic [ADDR_W-1:0] addr, longint expected);
    longint value;
    read_counter(addr, value);
    if (value != expected)
      fail($sformatf("counter %s reads %0d, model %0d", name, value, expected));
    else note($sformatf("counter %s = %0d", name, value));
  endtask

  // load a generated case file
  task automatic load_case(string path);
    int fd;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open case file %s", path));
      return;
    end
    case_name = path;
    while ($fgets(
        text, fd
    ) > 0) begin
      string tag;
      int fields;
      if (text.len() < 2 || text[0] == "#") continue;
      tag = text.substr(0, 0);
      if (tag == "G") begin
        string  name;
        longint value;
        fields = $sscanf(text, "G %s %h", name, value);
        set_global(name, value);
      end else if (tag == "C") begin
        int f;
        int pair;
        logic [31:0] group;
        int port;
        int quota;
        int hold;
        int retries;
        fields =
            $sscanf(text, "C %d %d %h %d %d %d %d", f, pair, group, port, quota, hold, retries);
        model.feed_setup[f].pair = pair;
        model.feed_setup[f].group = group;
        model.feed_setup[f].port = port;
        model.feed_setup[f].quota_kib = quota;
        model.feed_setup[f].hold_ns = hold;
        model.feed_setup[f].retries = retries;
      end else if (tag == "F") begin
        jfh_frame frame = new();
        int line;
        int gap;
        int fcs;
        string hex;
        fields = $sscanf(text, "F %d %d %d %s", line, gap, fcs, hex);
        frame.line = line;
        frame.gap = gap;
        frame.fcs = fcs != 0;
        frame.id = ingress_log.size() + macs[line].queue.size();
        parse_hex(hex, frame.data);
        macs[line].queue.push_back(frame);
      end else if (tag == "T") begin
        longint at;
        fields = $sscanf(text, "T %d", at);
        checkpoints.push_back(at);
      end else if (tag == "M") begin
        int f;
        u64_t session;
        u64_t seq;
        string hex;
        bytes_t message;
        fields = $sscanf(text, "M %d %h %h %s", f, session, seq, hex);
        parse_hex(hex, message);
        server.learn(f, session, seq, message);
      end
    end
    $fclose(fd);
  endtask

  function void parse_hex(string hex, ref bytes_t data);
    data.delete();
    for (int i = 0; i + 1 < hex.len(); i += 2) data.push_back(8'(hex.substr(i, i + 1).atohex()));
  endfunction

  function void set_global(string name, longint value);
    case (name)
      "LOCAL_MAC": global_cfg.local_mac = 48'(value);
      "LOCAL_IP": global_cfg.local_ip = 32'(value);
      "SERVER_MAC": global_cfg.server_mac = 48'(value);
      "SERVER_IP": global_cfg.server_ip = 32'(value);
      "SERVER_PORT": global_cfg.server_port = 16'(value);
      "RECOV_PORT_BASE": global_cfg.recov_port_base = 16'(value);
      "REQ_VLAN": {global_cfg.req_vlan_enable, global_cfg.req_vlan_tci} = 17'(value);
      "RECOV_TIMEOUT": global_cfg.recov_timeout_ns = 32'(value);
      "REQ_RATE": global_cfg.req_interval = 16'(value);
      "REQ_BURST": global_cfg.req_burst = 8'(value);
      "FLOOR": global_cfg.floor_pages = (PAGE_W + 1)'(value);
      default: fail($sformatf("unknown global %s in the case file", name));
    endcase
  endfunction

  // configure every line and every feed of the case
  task automatic configure();
    write_globals();
    for (int line = 0; line <= NLINES; line++) enable_line(line, 1'b1);
    for (int f = 0; f < NFEEDS; f++) if (model.feed_setup[f].port != 0) enable_feed(f, 1'b1);
  endtask

  function bit ingress_idle();
    foreach (macs[i]) if (!macs[i].idle()) return 1'b0;
    return server.pending.size() == 0;
  endfunction

  // wait for every line to finish and the outputs to stay quiet
  task automatic drain(longint quiet_cycles = 2000, longint limit = 400000);
    longint start = cycle;
    longint quiet_since = cycle;
    longint last_activity = -1;
    while (cycle - start < limit) begin
      longint activity = 0;
      @(negedge vif.clk);
      foreach (outs[p]) activity += outs[p].beats;
      activity += req.frames.size() + server.requests;
      if (!ingress_idle() || activity != last_activity) quiet_since = cycle;
      last_activity = activity;
      if (cycle - quiet_since >= quiet_cycles) return;
    end
    fail($sformatf("traffic still active after %0d cycles", limit));
  endtask

  // A request's range is fixed when it is issued, at most 6 cycles before it is offered, and a
  // request held by tready goes out unchanged. The model decides a frame at its ingress end, a
  // few cycles ahead of the block, so the views of 12 cycles before the offer are accepted.
  localparam longint REQUEST_ISSUE_WINDOW = 12;
  localparam longint WAITED_DECIDE_CYCLES = 200;

  function void track_requests(bit by_port = 1'b0);
    longint keep_margin = 4 * REQUEST_ISSUE_WINDOW + WAITED_DECIDE_CYCLES;
    longint keep_from = (req.offered ? req.offer_cycle : cycle) - keep_margin;
    if (request_check_offers.size() > 0 && request_check_offers[0] - keep_margin < keep_from)
      keep_from = request_check_offers[0] - keep_margin;
    if (range_checks.size() > 0 && range_checks[0].since - keep_margin < keep_from)
      keep_from = range_checks[0].since - keep_margin;
    for (int f = 0; f < NFEEDS; f++) begin
      jfh_feed_state st = model.state[f];
      jfh_request_view view;
      bit valid;
      u64_t first = 0;
      int count = 0;
      u64_t span;
      if (!model.feed_setup[f].enable && !request_views.exists(f)) continue;
      valid = model.has_hole(f);
      if (valid) begin
        first = model.frontier_at(f, cycle - record_delay);
        span = model.wrap(st.hole_end[$] - first);
        count = span > 65535 ? 65535 : int'(span);
      end
      if (request_views.exists(f) && request_views[f].size() > 0) begin
        view = request_views[f][$];
        if (view.valid == valid && view.first == first && view.count == count &&
            view.session == st.session)
          continue;
      end
      view = new();
      view.since = cycle;
      view.valid = valid;
      view.first = first;
      view.count = count;
      view.session = st.session;
      view.by_port = by_port;
      request_views[f].push_back(view);
      while (request_views[f].size() > 1 && request_views[f][1].since < keep_from)
        void'(request_views[f].pop_front());
    end
  endfunction

  // A GAP record, and the drain point in the record stream, show the model a loss or a move of
  // F only when the data before them has left the output, so the model's head gap follows the
  // block's by up to REQUEST_LATE cycles while the output keeps up.
  localparam longint REQUEST_LATE = 400;

  // A GAP record waits at the port behind every buffered record of its feed before it, so with
  // the output held back the model can learn of a loss any time later. A request that the
  // model's head gap matches only after the window is accepted when that head gap kept its first
  // sequence from the window's end until records at the port moved it to the request's range.
  // The check stays open, and the function returns 0, while the model still waits for them.
  function bit check_range(jfh_request_view check, bit closing);
    jfh_request_view view = matching_view(
        check.feed, check.since - REQUEST_ISSUE_WINDOW, check.since + REQUEST_LATE + commit_delay,
        check.first, check.count, check.session);
    if (view == null) begin
      int later = port_view(check, view);
      if (later < 0 && !closing) return 1'b0;
      if (later > 0) begin
        note($sformatf(
             "request of feed %0d first %0d offered at cycle %0d: the model's head gap matched it %0d cycles later, after records at the port",
             check.feed,
             check.first,
             check.since,
             view.since - check.since
             ));
        return 1'b1;
      end
    end
    if (view == null && check.feed == trace_feed)
      foreach (request_views[check.feed][i])
        note($sformatf("request view of feed %0d from cycle %0d: valid %0d first %0d count %0d",
                       check.feed, request_views[check.feed][i].since,
                       request_views[check.feed][i].valid, request_views[check.feed][i].first,
                       request_views[check.feed][i].count));
    if (view == null)
      fail($sformatf(
           "request of feed %0d first %0d count %0d session %h offered at cycle %0d: the model's head gap was never that from %0d cycles before to %0d after",
           check.feed,
           check.first,
           check.count,
           check.session,
           check.since,
           REQUEST_ISSUE_WINDOW,
           REQUEST_LATE
           ));
    else if (view.since > check.since)
      note($sformatf(
           "request of feed %0d first %0d offered at cycle %0d: the model's head gap matched it %0d cycles later",
           check.feed,
           check.first,
           check.since,
           view.since - check.since
           ));
    return 1'b1;
  endfunction

  // 1 when records at the port moved the model's head gap to the request's range after the
  // window, with its first sequence unchanged until then, -1 while it is still unchanged
  function int port_view(jfh_request_view check, output jfh_request_view found);
    longint window_end = check.since + REQUEST_LATE + commit_delay;
    int held = -1;
    found = null;
    if (!request_views.exists(check.feed)) return 0;
    foreach (request_views[check.feed][i])
    if (request_views[check.feed][i].since <= window_end) held = i;
    if (held < 0 || !request_views[check.feed][held].valid) return 0;
    for (int i = held + 1; i < request_views[check.feed].size(); i++) begin
      jfh_request_view view = request_views[check.feed][i];
      if (view.valid && view.first == request_views[check.feed][held].first &&
          view.session == request_views[check.feed][held].session)
        continue;
      if (view.by_port && view.valid && view.first == check.first &&
          view.session == check.session &&
          (view.count == check.count || request_upto && view.count > check.count)) begin
        found = view;
        return 1;
      end
      return 0;
    end
    return -1;
  endfunction

  function void flush_range_checks();
    while (range_checks.size() > 0) void'(check_range(range_checks.pop_front(), 1'b1));
  endfunction

  // the model's view in force at some cycle of [from, to] that matches the request, if any
  function jfh_request_view matching_view(int f, longint from, longint to, u64_t first, int count,
                                          u64_t session);
    if (!request_views.exists(f)) return null;
    foreach (request_views[f][i]) begin
      jfh_request_view view = request_views[f][i];
      longint upto = (i + 1 < request_views[f].size()) ? request_views[f][i+1].since - 1 : cycle;
      // Frames that wait for an END, and the frames queued behind them on their line, are decided
      // in turn within the bound that the register reference gives after a wait, while the model
      // decides each at its own end. A head gap that later holes only lengthened, with F
      // unchanged, therefore stays a possible request for that long.
      if (view.valid) begin
        longint grown = upto;
        for (int j = i + 1; j < request_views[f].size(); j++) begin
          jfh_request_view next = request_views[f][j];
          if (!next.valid || next.first != view.first || next.session != view.session ||
              next.count < view.count)
            break;
          grown = (j + 1 < request_views[f].size()) ? request_views[f][j+1].since - 1 : cycle;
        end
        if (grown > upto) upto = (grown < upto + WAITED_DECIDE_CYCLES) ? grown :
            upto + WAITED_DECIDE_CYCLES;
      end
      if (upto < from || view.since > to) continue;
      if (view.valid && view.first == first && view.session == session &&
          (view.count == count || request_upto && view.count > count))
        return view;
    end
    return null;
  endfunction

  // request frames against the specification and the model
  function void check_request(const ref bytes_t frame, input longint at_cycle,
                              input longint offer_cycle);
    int   offset = 14;
    int   feed;
    u64_t first;
    int   count;
    bit   vlan = global_cfg.req_vlan_enable;
    int   expected_length = vlan ? 64 : 60;
    if (frame.size() != expected_length) begin
      fail($sformatf("request of %0d bytes, expected %0d", frame.size(), expected_length));
      if (frame.size() < 60) return;
    end
    if (get64(frame, 0) >> 16 != 64'(global_cfg.server_mac))
      fail("request destination is not SERVER_MAC");
    if ((get64(frame, 6) >> 16) != 64'(global_cfg.local_mac))
      fail("request source is not LOCAL_MAC");
    if (vlan) begin
      if (get16(frame, 12) != 'h8100 || get16(frame, 14) != int'(global_cfg.req_vlan_tci))
        fail("request VLAN tag wrong");
      offset = 18;
    end
    if (get16(frame, offset - 2) != 'h0800) fail("request EtherType is not 0x0800");
    if (get16(frame, offset) != 'h4500) fail("request version, IHL or TOS wrong");
    if (get16(frame, offset + 2) != 46) fail("request IP total length is not 46");
    if (request_id_known && get16(frame, offset + 4) != int'(request_next_id))
      fail($sformatf(
           "request identification %0d, expected %0d", get16(frame, offset + 4), request_next_id));
    request_next_id = 16'(get16(frame, offset + 4) + 1);
    if (get16(frame, offset + 6) != 'h4000) fail("request flags are not DF");
    if (get16(frame, offset + 8) != 'h4011) fail("request TTL or protocol wrong");
    if (ip_checksum(frame, offset, 20) != 0) fail("request IPv4 header checksum wrong");
    if (32'(get64(frame, offset + 12) >> 32) != global_cfg.local_ip)
      fail("request source is not LOCAL_IP");
    if (32'(get64(frame, offset + 16) >> 32) != global_cfg.server_ip)
      fail("request destination is not SERVER_IP");
    feed = get16(frame, offset + 20) - int'(global_cfg.recov_port_base);
    if (feed < 0 || feed >= NFEEDS) begin
      fail($sformatf("request source port %0d is no feed's", get16(frame, offset + 20)));
      return;
    end
    if (get16(frame, offset + 22) != int'(global_cfg.server_port))
      fail("request destination port is not SERVER_PORT");
    if (get16(frame, offset + 24) != 26 || get16(frame, offset + 26) != 0)
      fail("request UDP length or checksum wrong");
    first = get64(frame, offset + 36);
    count = get16(frame, offset + 44);
    if (count == 0) fail($sformatf("request of feed %0d with count zero", feed));
    model.request_seen(feed, first, offer_cycle);
    begin
      jfh_request_view check = new();
      check.since = offer_cycle;
      check.valid = 1'b1;
      check.first = first;
      check.count = count;
      check.session = get64(frame, offset + 28);
      check.feed = feed;
      range_checks.push_back(check);
    end
    note($sformatf("request feed %0d first %0d count %0d", feed, first, count));
    if (measure_request_latency && model.state[feed].hole_open_valid) begin
      longint latency = at_cycle - model.state[feed].hole_open_cycle;
      model.state[feed].hole_open_valid = 1'b0;
      request_latency_count++;
      if (latency > request_latency_max) request_latency_max = latency;
    end
  endfunction
endclass
