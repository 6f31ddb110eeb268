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

    // pack the stored messages of the range into response frames
    chunk_first = first;
    messages = 0;
    limit = messages_per_frame;
    for (int i = 0; i < count; i++) begin
      string k = key(feed, session, first + u64_t'(i));
      if (!store.exists(k) || messages >= limit || area.size() + 2 + store[k].size() > 1400) begin
        if (messages > 0) schedule(feed, session, chunk_first, messages, area, at_cycle);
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
    if (messages > 0) schedule(feed, session, chunk_first, messages, area, at_cycle);
  endfunction

  function void schedule(int feed, u64_t session, u64_t seq, int count, const ref bytes_t area,
                         input longint at_cycle);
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
    response.due_cycle = at_cycle + round_trip + late_cycles;
    pending.push_back(response);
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
