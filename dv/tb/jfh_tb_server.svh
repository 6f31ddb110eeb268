// retransmit server on the recovery line
class jfh_server;
  jfh_mac          mac;
  jfh_global_cfg_t global_cfg;
  int              nfeeds;
  bytes_t          store[string];
  u64_t            feed_session[int];

  bit              answer;
  longint          round_trip;
  longint          late_cycles;
  int              drop_percent;
  int              messages_per_frame;
  int              split_percent;
  int              fcs_percent;
  jfh_response     pending                 [$];
  longint          requests;
  longint          responses;
  longint          dropped;
  u64_t            last_request_first[int];
  int              last_request_count[int];
  int              feed_requests[int];
  int              request_feeds[$];
  u64_t            request_firsts[$];
  int              request_counts[$];

  // Per-gap answers: a request that follows the feed's previous one within gap_window is taken
  // as a retry of the same gap and keeps its mode, any other draws a mode from the feed's
  // choices. A late gap answers its first request late and its retries early.
  bit              per_gap;
  longint          gap_window;
  int              gap_choices[int][$];
  longint          mode_low[4];
  longint          mode_high[4];
  int              gap_mode[int];
  longint          gap_last[int];
  longint          mode_requests[4];

  function new(jfh_mac mac, int nfeeds);
    this.mac = mac;
    this.nfeeds = nfeeds;
    answer = 1'b1;
    round_trip = 200;
    messages_per_frame = 16;
  endfunction

  // the proof build carries only the low bits of session and sequence
  function string key(int feed, u64_t session, u64_t seq);
    if (SEQ_W < 64) seq = seq & ((u64_t'(1) << SEQ_W) - 1);
    if (SESSION_W < 64) session = session & ((u64_t'(1) << SESSION_W) - 1);
    return $sformatf("%0d:%h:%0d", feed, session, seq);
  endfunction

  function void learn(int feed, u64_t session, u64_t seq, const ref bytes_t message);
    store[key(feed, session, seq)] = message;
    feed_session[feed] = session;
  endfunction

  // a request frame as captured at fh_req
  function void request(const ref bytes_t frame, input longint at_cycle);
    int offset;
    int feed;
    u64_t session;
    u64_t first;
    int count;
    u64_t chunk_first;
    bytes_t area;
    int messages;
    int limit;
    longint delay;

    requests++;
    offset = (get16(frame, 12) == 'h8100) ? 18 : 14;
    feed = get16(frame, offset + 20) - int'(global_cfg.recov_port_base);
    session = get64(frame, offset + 28);
    first = get64(frame, offset + 36);
    count = get16(frame, offset + 44);
    last_request_first[feed] = first;
    last_request_count[feed] = count;
    if (feed_requests.exists(feed)) feed_requests[feed]++;
    else feed_requests[feed] = 1;
    request_feeds.push_back(feed);
    request_firsts.push_back(first);
    request_counts.push_back(count);
    if (!answer) return;
    if (feed < 0 || feed >= nfeeds) return;
    if (!respond(feed, at_cycle, delay)) return;
    // an answer after the loss carries the first sequence only, which the loss covered, so that
    // it cannot fill a later hole of the request's range while that hole's own loss falls due
    if (per_gap && gap_mode.exists(feed) && gap_mode[feed] == GAP_AFTER_LOSS) count = 1;

    // pack the stored messages of the range into response frames
    chunk_first = first;
    messages = 0;
    limit = messages_per_frame;
    for (int i = 0; i < count; i++) begin
      string k = key(feed, session, first + u64_t'(i));
      if (!store.exists(k) || messages >= limit || area.size() + 2 + store[k].size() > 1400) begin
        if (messages > 0) schedule(feed, session, chunk_first, messages, area, at_cycle + delay);
        messages = 0;
        area.delete();
        limit = (split_percent > 0 && $urandom_range(99) < split_percent) ? 1 : messages_per_frame;
      end
      if (!store.exists(k)) continue;
      if (messages == 0) chunk_first = first + u64_t'(i);
      put16(area, store[k].size());
      foreach (store[k][j]) area.push_back(store[k][j]);
      messages++;
    end
    if (messages > 0) schedule(feed, session, chunk_first, messages, area, at_cycle + delay);
  endfunction

  function bit respond(int feed, longint at_cycle, output longint delay);
    bit retry;
    int mode;
    delay = round_trip + late_cycles;
    if (!per_gap || !gap_choices.exists(feed)) return 1'b1;
    retry = gap_last.exists(feed) && at_cycle - gap_last[feed] < gap_window;
    gap_last[feed] = at_cycle;
    if (!retry)
      gap_mode[feed] = gap_choices[feed][$urandom_range(gap_choices[feed].size() - 1)];
    mode = gap_mode[feed];
    if (mode == GAP_LATE && retry) mode = GAP_EARLY;
    mode_requests[mode]++;
    if (mode == GAP_SILENT) return 1'b0;
    delay = mode_low[mode] + longint'($urandom_range(int'(mode_high[mode] - mode_low[mode])));
    return 1'b1;
  endfunction

  function void schedule(int feed, u64_t session, u64_t seq, int count, const ref bytes_t area,
                         input longint due_cycle);
    jfh_response response = new();
    bytes_t data;
    bytes_t ip;
    logic [15:0] checksum;
    int total = 20 + 8 + 20 + area.size();

    if (drop_percent > 0 && $urandom_range(99) < drop_percent) begin
      dropped++;
      return;
    end
    put48(data, global_cfg.local_mac);
    put48(data, global_cfg.server_mac);
    put16(data, 'h0800);
    put16(ip, 'h4500);
    put16(ip, total);
    put16(ip, 16'(responses));
    put16(ip, 'h4000);
    put16(ip, 'h4011);
    put16(ip, 0);
    put32(ip, global_cfg.server_ip);
    put32(ip, global_cfg.local_ip);
    checksum = ip_checksum(ip, 0, 20);
    ip[10]   = checksum[15:8];
    ip[11]   = checksum[7:0];
    foreach (ip[i]) data.push_back(ip[i]);
    put16(data, global_cfg.server_port);
    put16(data, int'(global_cfg.recov_port_base) + feed);
    put16(data, total - 20);
    put16(data, 0);
    put64(data, session);
    put64(data, seq);
    put16(data, count);
    put16(data, 0);
    foreach (area[i]) data.push_back(area[i]);
    response.data = data;
    response.due_cycle = due_cycle;
    // responses leave in due order, a later one never holding back an earlier one
    begin
      int index = pending.size();
      while (index > 0 && pending[index-1].due_cycle > response.due_cycle) index--;
      pending.insert(index, response);
    end
    responses++;
  endfunction

  function void tick();
    while (pending.size() > 0 && pending[0].due_cycle <= cycle) begin
      jfh_response response = pending.pop_front();
      jfh_frame frame = new();
      frame.line = mac.line;
      frame.gap  = 2;
      frame.data = response.data;
      frame.id   = -1;
      frame.fcs  = fcs_percent > 0 && $urandom_range(99) < fcs_percent;
      mac.queue.push_back(frame);
    end
  endfunction
endclass
