package jfh_model_pkg;
  import jfh_pkg::*;

  typedef byte unsigned bytes_t[$];
  typedef logic [63:0] u64_t;

  typedef enum int {
    FRAME_IGNORED,
    FRAME_MALFORMED,
    FRAME_COUNTED
  } frame_class_e;

  typedef enum int {
    DECIDE_NONE,
    DECIDE_DISABLED,
    DECIDE_STALE,
    DECIDE_DUPLICATE,
    DECIDE_IN_ORDER,
    DECIDE_FILL,
    DECIDE_NEW,
    DECIDE_HEARTBEAT_HOLE,
    DECIDE_HEARTBEAT_DROP,
    DECIDE_SESSION,
    DECIDE_RECOVERY_DUPLICATE,
    DECIDE_OVERFLOW
  } decision_e;

  function automatic int get16(const ref bytes_t data, input int offset);
    if (offset + 1 >= data.size()) return -1;
    return (int'(data[offset]) << 8) | int'(data[offset+1]);
  endfunction

  function automatic u64_t get64(const ref bytes_t data, input int offset);
    u64_t value = '0;
    for (int i = 0; i < 8; i++) begin
      value = (value << 8) | u64_t'((offset + i < data.size()) ? data[offset+i] : 8'h00);
    end
    return value;
  endfunction

  function automatic logic [15:0] ip_checksum(const ref bytes_t data, input int offset,
                                              input int length);
    logic [31:0] sum = '0;
    for (int i = 0; i < length; i += 2) begin
      sum += {16'h0, data[offset+i], data[offset+i+1]};
    end
    while (sum[31:16] != 0) sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
    return ~sum[15:0];
  endfunction

  // a frame on one ingress line, with what the testbench saw of it
  class jfh_frame;
    int           id;
    int           line;
    int           gap;
    bit           fcs;
    bytes_t       data;
    // bytes driven in the lanes of the last beat that tkeep leaves out
    bytes_t       stray;

    bit           sent;
    bit           cut_by_reset;
    bit           classified;
    bit           refused;
    bit           flush;
    bit           detached;
    bit           overflow;
    // cycle of the counter read that showed the overflow
    longint       overflow_cycle;
    // refused, opened its hole, waited for the hole's GAP and was decided again
    bit           waited;
    // brought a newer session that the feed took
    bit           changed_session;
    // the output at the port around its decision: quiet with the feed's data all out, or held
    bit           port_quiet;
    bit           port_held;
    int           pages;
    int           page_request;
    bit           pages_held;
    bit           page_fill_list;
    // decided while the drain point could enter the rules (a hole not kept, or a session refusal)
    bit           lead_exposed;
    // the outcome had it been decided in the other order of a pair whose order is free
    bit           alt_valid;
    bit           delivered;
    int           alt_trim;
    bit           alt_duplicate;
    // holes that its commit opened and that its fill closed, and the same in the other order
    int           opened;
    int           filled;
    bit           alt_holes;
    int           alt_opened;
    int           alt_filled;
    bit           enabled_at_start[];
    longint       first_cycle;
    longint       word7_cycle;
    longint       last_cycle;
    u64_t         timestamp;

    frame_class_e kind;
    int           feed;
    int           area_offset;
    int           ip_end;
    u64_t         session;
    u64_t         seq;
    int           count;
    int           flags;
    bit           fcs_error;
    bit           framing_error;
    int           message_offset  [$ ];
    int           message_length  [$ ];

    decision_e    decision;
    int           trim;
    bit           committed;
    // its own refusal declared a head gap lost before the frame was committed
    bit           declared_early;
    // the hole that this frame opened, when it opened one
    bit           revealed;
    u64_t         reveal_first;
    u64_t         reveal_end;

    function bit good();
      return !fcs_error && !framing_error;
    endfunction

    function u64_t end_seq();
      return seq + u64_t'(count);
    endfunction

    function string describe();
      return $sformatf(
          "frame %0d line %0d feed %0d seq %0d count %0d%s%s",
          id,
          line,
          feed,
          seq,
          count,
          fcs_error ? " fcs" : "",
          framing_error ? " framing" : ""
      );
    endfunction
  endclass

  class jfh_feed_setup;
    bit          enable;
    int          pair;
    logic [31:0] group;
    int          port;
    int          quota_kib;
    int          hold_ns;
    int          retries;
  endclass

  // told of every loss the model applies, so that a caller can see each head gap in turn
  virtual class jfh_loss_listener;
    pure virtual function void applied(int f);
  endclass

  // per-feed state of the reference model
  class jfh_feed_state;
    bit started;
    bit epoch;
    u64_t session;
    bit epoch_draining;
    longint epoch_drained_cycle;
    u64_t expected;
    u64_t frontier;
    u64_t hole_start[$];
    u64_t hole_end[$];
    bit hole_in_fifo[$];
    int hole_id[$];
    int hole_serial;
    bit hole_overflow;
    // the last hole past the FIFO that became the head gap, and the port cycle of that D
    int promoted_hole;
    longint promoted_cycle;
    longint drain_cycle[$];
    u64_t drain_point[$];
    u64_t lost_first[$];
    u64_t lost_end[$];
    bit hole_open_valid;
    longint hole_open_cycle;
    u64_t last_progress[2];
    bit progress_valid[2];
    // requests of the head gap, and the loss they lead to
    bit request_valid;
    int request_hole;
    int request_count;
    longint loss_due[$];
    int loss_hole[$];
    jfh_frame loss_frame[$];
    // holes opened by a refused frame, declared lost when they become the head gap
    int refused_hole[$];
    // the latest fill, whose hole counts as open for a refused frame until the fill has ended
    bit fill_valid;
    longint fill_word7_cycle;
    longint fill_end_cycle;
  endclass

  class jfh_model;
    int                   nlines;
    int                   nfeeds;
    int                   seq_bits;
    bit                   line_enable     [];
    jfh_feed_setup        feed_setup      [];
    logic          [31:0] local_ip;
    int                   recov_port_base;
    longint               timeout_cycles;
    // with time_losses a loss is declared when it falls due, otherwise when its GAP record is seen
    bit                   time_losses;
    jfh_loss_listener     loss_listener;

    jfh_feed_state        state           [];
    longint               line_frames     [];
    longint               line_duplicates [];
    longint               line_trimmed    [];
    longint               line_fcs_aborts [];
    longint               line_malformed  [];
    longint               line_overflows  [];
    longint               feed_gaps       [];
    longint               feed_lost       [];
    longint               feed_recovered  [];
    // holes revealed while the hole FIFO was full, or after it overflowed, per feed
    longint               feed_unkept     [];
    string                notes           [$ ];

    // page accounting of the gap buffer, for tests whose buffered frames fill whole pages
    bit                   page_check;
    int                   npages;
    int                   page_rows;
    int                   floor_pages;
    int                   feed_pages      [];
    int                   pool_refusals;
    int                   quota_refusals;
    int                   floor_grants_empty;
    longint               pressure_cycle  [int][$];
    // the feed's state after a waiting frame's refusal and before its second decision
    jfh_feed_state        wait_state      [int];
    jfh_frame             wait_frame      [int];
    jfh_frame             list_frames     [int][$];
    bit                   list_pinned     [int];

    function new(int nlines, int nfeeds, int seq_bits);
      this.nlines = nlines;
      this.nfeeds = nfeeds;
      this.seq_bits = seq_bits;
      line_enable = new[nlines + 1];
      feed_setup = new[nfeeds];
      foreach (feed_setup[f]) feed_setup[f] = new();
      clear();
    endfunction

    function void clear();
      state = new[nfeeds];
      foreach (state[f]) state[f] = new();
      line_frames = new[nlines + 1];
      line_duplicates = new[nlines + 1];
      line_trimmed = new[nlines + 1];
      line_fcs_aborts = new[nlines + 1];
      line_malformed = new[nlines + 1];
      line_overflows = new[nlines + 1];
      feed_gaps = new[nfeeds];
      feed_lost = new[nfeeds];
      feed_recovered = new[nfeeds];
      feed_unkept = new[nfeeds];
      feed_pages = new[nfeeds];
      wait_state.delete();
      wait_frame.delete();
    endfunction

    function u64_t wrap(u64_t value);
      if (seq_bits >= 64) return value;
      return value & ((u64_t'(1) << seq_bits) - 1);
    endfunction

    function bit earlier(u64_t a, u64_t b);
      u64_t diff = wrap(b - a);
      return diff != 0 && diff[seq_bits-1] == 1'b0;
    endfunction

    function bit not_later(u64_t a, u64_t b);
      return wrap(a) == wrap(b) || earlier(a, b);
    endfunction

    // a frame that passed its word 7 before a disable completes normally
    function void note_start(jfh_frame frame);
      frame.enabled_at_start = new[nfeeds];
      foreach (feed_setup[f]) frame.enabled_at_start[f] = feed_setup[f].enable;
    endfunction

    function bit enabled(jfh_frame frame, int f);
      if (feed_setup[f].enable) return 1'b1;
      return frame.enabled_at_start.size() == nfeeds && frame.enabled_at_start[f];
    endfunction

    // parse and filter
    function void classify(jfh_frame frame);
      int offset;
      int ether_type;
      logic [31:0] dst_ip;
      int dst_port;
      int total;
      int udp_length;
      int position;
      int payload_end;

      frame.kind = FRAME_IGNORED;
      frame.feed = -1;
      frame.message_offset.delete();
      frame.message_length.delete();
      if (!line_enable[frame.line]) return;
      ether_type = get16(frame.data, 12);
      offset = 14;
      if (ether_type == 'h8100) begin
        ether_type = get16(frame.data, 16);
        offset = 18;
      end
      if (ether_type != 'h0800) return;
      if (frame.data.size() < offset + 24) return;
      dst_ip   = 32'(get64(frame.data, offset + 16) >> 32);
      dst_port = get16(frame.data, offset + 22);

      // feed match
      if (frame.line == nlines) begin
        if (dst_ip == local_ip && dst_port >= recov_port_base &&
            dst_port < recov_port_base + nfeeds && enabled(
                frame, dst_port - recov_port_base
            ))
          frame.feed = dst_port - recov_port_base;
      end else begin
        for (int f = nfeeds - 1; f >= 0; f--) begin
          if (enabled(
                  frame, f
              ) && feed_setup[f].pair == frame.line / 2 && feed_setup[f].group == dst_ip &&
                  feed_setup[f].port == dst_port)
            frame.feed = f;
        end
      end
      if (frame.feed < 0) return;

      // ipv4 and udp checks
      frame.kind = FRAME_MALFORMED;
      total = get16(frame.data, offset + 2);
      udp_length = get16(frame.data, offset + 24);
      if (frame.data.size() < offset + 46) return;
      if (frame.data[offset] != 8'h45) return;
      if ((get16(frame.data, offset + 6) & 'h3fff) != 0) return;
      if (frame.data[offset+9] != 8'd17) return;
      if (ip_checksum(frame.data, offset, 20) != 16'h0) return;
      if (total < 48 || total > 1500) return;
      if (udp_length != total - 20) return;
      frame.kind = FRAME_COUNTED;

      // feed framing
      frame.area_offset = offset + 48;
      frame.ip_end = offset + total;
      frame.session = get64(frame.data, offset + 28);
      frame.seq = wrap(get64(frame.data, offset + 36));
      if (seq_bits < 64) frame.session = frame.session & ((u64_t'(1) << seq_bits) - 1);
      frame.count = get16(frame.data, offset + 44);
      frame.flags = get16(frame.data, offset + 46);
      frame.fcs_error = frame.fcs;
      frame.framing_error = frame.data.size() < frame.ip_end || frame.flags < 0;
      position = frame.area_offset;
      payload_end = frame.ip_end;
      // A message gets a MSG record once its 2-byte length is on the wire and the message fits
      // in the IP total length. get16 returns -1 for a length cut by the frame's end.
      for (int i = 0; i < frame.count; i++) begin
        int length;
        length = (position + 2 <= payload_end) ? get16(frame.data, position) : -1;
        if (length <= 0 || position + 2 + length > payload_end) begin
          frame.framing_error = 1'b1;
          break;
        end
        frame.message_offset.push_back(position + 2);
        frame.message_length.push_back(length);
        position += 2 + length;
      end
      if (position != payload_end) frame.framing_error = 1'b1;
    endfunction

    function void count_ingress(jfh_frame frame);
      case (frame.kind)
        FRAME_MALFORMED: line_malformed[frame.line]++;
        FRAME_COUNTED: begin
          line_frames[frame.line]++;
          if (frame.fcs_error) line_fcs_aborts[frame.line]++;
          if (frame.framing_error) line_malformed[frame.line]++;
        end
        default: ;
      endcase
    endfunction

    // The bytes of a message's MSG record. A record of a frame that ends early is completed with
    // zero bytes past the frame's last byte.
    function bytes_t message_bytes(jfh_frame frame, int index);
      bytes_t body;
      int offset = frame.message_offset[index];
      for (int i = 0; i < frame.message_length[index]; i++)
        body.push_back((offset + i < frame.data.size()) ? frame.data[offset+i] : 8'h00);
      return body;
    endfunction

    // a bad frame whose tlast came no later than the beat after word 7 may leave no record
    function bit may_leave_no_record(jfh_frame frame);
      return !frame.good() && frame.data.size() <= 9 * KEEP_W;
    endfunction

    // close holes that the frontier has reached
    function void advance_frontier(int f, bit by_fill);
      jfh_feed_state st = state[f];
      while (st.hole_start.size() > 0 && not_later(
          st.hole_end[0], st.frontier
      )) begin
        void'(st.hole_start.pop_front());
        void'(st.hole_end.pop_front());
        void'(st.hole_in_fifo.pop_front());
        void'(st.hole_id.pop_front());
        if (by_fill) feed_recovered[f]++;
        // a fill can reach past the start of the next hole, so F only moves forward
        if (st.hole_start.size() == 0) begin
          if (!st.hole_overflow) st.frontier = st.expected;
        end else if (st.hole_in_fifo[0] && earlier(st.frontier, st.hole_start[0])) begin
          st.frontier = st.hole_start[0];
        end
      end
      if (st.hole_start.size() == 0) st.hole_open_valid = 1'b0;
      if (st.hole_start.size() > 0 && st.hole_in_fifo[0] && earlier(
              st.frontier, st.hole_start[0]
          ))
        st.frontier = st.hole_start[0];
      follow_drain(f);
    endfunction

    // Past the hole FIFO's depth F follows the drain point D, and a hole waiting outside the
    // FIFO becomes the head gap when D reaches it. D is taken from the record stream, and the
    // frontier field then holds F_fill.
    function u64_t frontier_at(int f, longint at);
      jfh_feed_state st = state[f];
      u64_t target;
      if (!st.hole_overflow || st.epoch_draining) return st.frontier;
      for (int i = st.drain_cycle.size() - 1; i >= 0; i--) begin
        if (st.drain_cycle[i] > at) continue;
        target = (st.hole_start.size() > 0) ? st.hole_start[0] : st.expected;
        if (!earlier(st.frontier, st.drain_point[i])) return st.frontier;
        return not_later(st.drain_point[i], target) ? st.drain_point[i] : target;
      end
      return st.frontier;
    endfunction

    function void follow_drain(int f);
      jfh_feed_state st = state[f];
      u64_t reached;
      if (!st.hole_overflow || st.epoch_draining || st.drain_point.size() == 0) return;
      reached = frontier_at(f, st.drain_cycle[$]);
      // A loss or fill of the kept hole before it takes F_fill to its start at once, but the
      // hole becomes the head gap only when D reaches its start.
      if (st.hole_start.size() > 0 && !st.hole_in_fifo[0] && reached == st.hole_start[0] &&
          not_later(st.hole_start[0], st.drain_point[$])) begin
        st.hole_in_fifo[0] = 1'b1;
        st.promoted_hole = st.hole_id[0];
        st.promoted_cycle = st.drain_cycle[$];
        st.frontier = reached;
        if (!st.hole_open_valid) begin
          st.hole_open_valid = 1'b1;
          st.hole_open_cycle = now;
        end
        if (refused(st, st.hole_id[0])) due_loss(f, now, st.hole_id[0]);
      end
      if (st.hole_start.size() == 0 && reached == st.expected) begin
        st.frontier = reached;
        st.hole_overflow = 1'b0;
      end
    endfunction

    function void drain_seen(int f, u64_t point, longint at_cycle);
      jfh_feed_state st = state[f];
      st.drain_cycle.push_back(at_cycle);
      st.drain_point.push_back(point);
      while (st.drain_cycle.size() > 64) begin
        void'(st.drain_cycle.pop_front());
        void'(st.drain_point.pop_front());
      end
      follow_drain(f);
    endfunction

    function int holes_in_fifo(int f);
      int count = 0;
      foreach (state[f].hole_in_fifo[i]) count += state[f].hole_in_fifo[i];
      return count;
    endfunction

    longint now;

    function void open_hole(int f, u64_t first, u64_t last_end);
      jfh_feed_state st = state[f];
      if (st.hole_start.size() == 0 && !st.hole_open_valid) begin
        st.hole_open_valid = 1'b1;
        st.hole_open_cycle = now;
      end
      st.hole_start.push_back(first);
      st.hole_end.push_back(last_end);
      st.hole_id.push_back(++st.hole_serial);
      st.hole_in_fifo.push_back(!st.hole_overflow && holes_in_fifo(f) < HOLE_DEPTH);
      if (!st.hole_in_fifo[$]) begin
        st.hole_overflow = 1'b1;
        feed_unkept[f]++;
      end
      feed_gaps[f]++;
    endfunction

    // A further session change is refused until the old epoch has drained. The drain's end is
    // seen at the output as the SES record, so a frame decided before that record is stale.
    function bit epoch_draining(jfh_feed_state st, jfh_frame frame);
      if (st.epoch_draining) return 1'b1;
      return frame.word7_cycle > 0 && frame.word7_cycle < st.epoch_drained_cycle;
    endfunction

    function void session_drained(int f, longint at_cycle);
      state[f].epoch_draining = 1'b0;
      state[f].epoch_drained_cycle = at_cycle;
    endfunction

    // the decision of a frame, with its effect applied as if it ends good
    function decision_e decide(jfh_frame frame);
      jfh_feed_state st = state[frame.feed];
      u64_t s = frame.seq;
      u64_t e = wrap(frame.end_seq());
      bit recovery = frame.line == nlines;
      u64_t fr;

      frame.trim = 0;
      if (!enabled(frame, frame.feed)) return DECIDE_DISABLED;
      if (!st.started && !recovery) begin
        st.started  = 1'b1;
        st.session  = frame.session;
        st.expected = s;
        st.frontier = s;
      end
      if (!st.started) return DECIDE_RECOVERY_DUPLICATE;
      fr = frontier_at(frame.feed, frame.word7_cycle > 0 ? frame.word7_cycle : now);
      if (frame.session != st.session) begin
        if (recovery) return DECIDE_RECOVERY_DUPLICATE;
        if (frame.session < st.session) return DECIDE_STALE;
        if (epoch_draining(st, frame)) return DECIDE_STALE;
        return DECIDE_SESSION;
      end
      if (recovery) begin
        if (!(not_later(
                s, fr
            ) && earlier(
                fr, st.expected
            ) && earlier(
                fr, e
            ) && not_later(
                e, st.expected
            )))
          return DECIDE_RECOVERY_DUPLICATE;
      end
      if (frame.count == 0) begin
        if (earlier(st.expected, s)) return DECIDE_HEARTBEAT_HOLE;
        return DECIDE_HEARTBEAT_DROP;
      end
      if (not_later(e, fr)) return DECIDE_DUPLICATE;
      if (not_later(s, fr)) begin
        frame.trim = int'(wrap(fr - s));
        if (fr == st.expected) return DECIDE_IN_ORDER;
        return DECIDE_FILL;
      end
      if (not_later(st.expected, s)) return DECIDE_NEW;
      if (earlier(st.expected, e)) begin
        frame.trim = int'(wrap(st.expected - s));
        return DECIDE_NEW;
      end
      return DECIDE_DUPLICATE;
    endfunction

    // the decision a frame would get now, with the feed's state left unchanged
    function decision_e preview(jfh_frame frame);
      jfh_feed_state st = state[frame.feed];
      bit started = st.started;
      u64_t session = st.session;
      u64_t expected = st.expected;
      u64_t frontier = st.frontier;
      int trim = frame.trim;
      decision_e decision = decide(frame);
      st.started = started;
      st.session = session;
      st.expected = expected;
      st.frontier = frontier;
      frame.trim = trim;
      return decision;
    endfunction

    // For the hole of a refused frame, a hole whose fill has not yet ended counts as open. The
    // model commits such a fill before the refused frame, so the fill's own cycles tell.
    function bit hole_open_for_refusal(jfh_frame frame);
      jfh_feed_state st = state[frame.feed];
      if (has_hole(frame.feed)) return 1'b1;
      return st.fill_valid && st.fill_word7_cycle < frame.word7_cycle &&
          st.fill_end_cycle >= frame.word7_cycle;
    endfunction

    // A frame that needs more pages than its feed's quota is refused whenever it must be buffered.
    function bit refusal_certain(jfh_frame frame);
      int rows_per_page = (page_rows > 0) ? page_rows : PAGE_ROWS;
      int area = frame.ip_end - frame.area_offset;
      int words = (frame.count == 0) ? 1 : (area + 6 + 7) / 8;
      int rows = (16 + 8 * words + 31) / 32;
      return (rows + rows_per_page - 1) / rows_per_page > feed_setup[frame.feed].quota_kib * 4;
    endfunction

    // A refused frame that starts after N still reveals the hole [N, s), which the refusal then
    // declares lost, so that no quota can stop a feed. The hole opens only while the feed has no
    // other hole open, and otherwise a later frame reveals the same range.
    function bit reveals_hole(jfh_frame frame);
      decision_e decision;
      if (!state[frame.feed].started || frame.line == nlines) return 1'b0;
      decision = preview(frame);
      return decision inside {DECIDE_NEW, DECIDE_HEARTBEAT_HOLE} &&
          earlier(state[frame.feed].expected, frame.seq);
    endfunction

    // A good frame that reveals a hole while no other hole is open, that its quota cannot hold and
    // whose refusal no overflow count showed, was refused at an idle output with nothing of its
    // feed buffered. It waited for its hole's GAP and is decided again as an in-order frame. A
    // frame that the quota could hold may have waited too, with the same counts and records, and
    // is taken as granted new data whose hole's GAP is applied when it is seen.
    function bit waits(jfh_frame frame);
      decision_e decision;
      if (frame.overflow || frame.count == 0 || frame.line == nlines || !frame.good()) return 1'b0;
      if (!state[frame.feed].started || !refusal_certain(frame)) return 1'b0;
      decision = preview(frame);
      return decision == DECIDE_NEW && earlier(state[frame.feed].expected, frame.seq) &&
          !hole_open_for_refusal(frame);
    endfunction

    // A frame of another line decided while a refused frame waits may go before its second
    // decision. Decide the two in that order on the state the refusal left, keep their outcomes
    // as the other order's, and leave the model as it was.
    function void waited_other_order(jfh_frame waited, jfh_frame other);
      int f = waited.feed;
      jfh_feed_state current = state[f];
      longint duplicates[] = line_duplicates;
      longint trimmed[] = line_trimmed;
      longint overflows[] = line_overflows;
      longint gaps[] = feed_gaps;
      longint lost[] = feed_lost;
      longint recovered[] = feed_recovered;
      longint unkept[] = feed_unkept;
      decision_e decision[2] = '{waited.decision, other.decision};
      int trim[2] = '{waited.trim, other.trim};
      bit flags[2] = '{waited.waited, other.committed};
      bit revealed = other.revealed;
      u64_t reveal_first = other.reveal_first;
      u64_t reveal_end = other.reveal_end;
      jfh_feed_state source = wait_state[f];
      jfh_feed_state copy = new source;
      jfh_loss_listener listener = loss_listener;
      // a head gap of the other order is no view that a request may match
      loss_listener = null;
      state[f] = copy;
      commit(other);
      waited.decision = decide(waited);
      other.alt_valid = 1'b1;
      other.alt_trim = other.trim;
      other.alt_duplicate = duplicate(other.decision);
      waited.alt_valid = 1'b1;
      waited.alt_trim = waited.trim;
      waited.alt_duplicate = duplicate(waited.decision);
      state[f] = current;
      line_duplicates = duplicates;
      line_trimmed = trimmed;
      line_overflows = overflows;
      feed_gaps = gaps;
      feed_lost = lost;
      feed_recovered = recovered;
      feed_unkept = unkept;
      loss_listener = listener;
      waited.decision = decision[0];
      other.decision = decision[1];
      waited.trim = trim[0];
      other.trim = trim[1];
      waited.waited = flags[0];
      other.committed = flags[1];
      other.revealed = revealed;
      other.reveal_first = reveal_first;
      other.reveal_end = reveal_end;
    endfunction

    // pages a frame can need: its header words and area words packed into 256-bit rows
    function int frame_pages(jfh_frame frame);
      int area = frame.ip_end - frame.area_offset;
      int words = (frame.count == 0) ? 1 : (area + 6 + 7) / 8;
      int rows = (16 + 8 * words + 31) / 32;
      return (rows + page_rows - 1) / page_rows;
    endfunction

    function int page_floor(int f);
      return feed_setup[f].enable ? floor_pages : 0;
    endfunction

    function int pool_pages();
      int sum = 0;
      foreach (feed_pages[f]) sum += (feed_pages[f] > page_floor(f)) ? feed_pages[f] : page_floor(f);
      return npages - sum;
    endfunction

    function int free_pages();
      int sum = 0;
      foreach (feed_pages[f]) sum += feed_pages[f];
      return npages - sum;
    endfunction

    // The pages a frame reserves at its decision, or zero when it is not buffered. An in-order
    // frame is taken as cut through unless its feed holds pages.
    function int wanted_pages(jfh_frame frame);
      decision_e decision;
      if (!page_check || frame.kind != FRAME_COUNTED || frame.detached) return 0;
      if (!enabled(frame, frame.feed)) return 0;
      decision = preview(frame);
      if (decision == DECIDE_IN_ORDER && feed_pages[frame.feed] == 0) return 0;
      if (!(decision inside {DECIDE_IN_ORDER, DECIDE_FILL, DECIDE_NEW, DECIDE_SESSION,
                             DECIDE_HEARTBEAT_HOLE}))
        return 0;
      frame.page_fill_list = decision == DECIDE_FILL;
      return frame_pages(frame);
    endfunction

    // The reservations of one cycle, in lane order, are decided together from the counts at the
    // start of the cycle. A request within its quota whose pages come from the feed's unused
    // floor is granted. Any other is granted when its growth, with the growth of every lower
    // lane that passed its quota check, fits in the pool. A recovery-lane request is checked on
    // top of the pages just granted to the same feed.
    function void reserve_cycle(jfh_frame frames[$], longint at_cycle);
      int pool = pool_pages();
      int lower_growth = 0;
      int granted[int];
      foreach (frames[i]) begin
        jfh_frame frame = frames[i];
        int f = frame.feed;
        int pages = wanted_pages(frame);
        int held;
        int growth;
        int floor_now;
        if (pages == 0) continue;
        held = feed_pages[f] + (granted.exists(f) ? granted[f] : 0);
        floor_now = page_floor(f);
        growth = ((held + pages > floor_now) ? held + pages : floor_now) -
            ((held > floor_now) ? held : floor_now);
        if (held + pages > feed_setup[f].quota_kib * 4) begin
          quota_refusals++;
          frame.overflow = 1'b1;
        end else if (growth > 0 && growth + lower_growth > pool) begin
          pool_refusals++;
          frame.overflow = 1'b1;
          lower_growth += growth;
        end else begin
          if (growth == 0 && pool == 0) floor_grants_empty++;
          lower_growth += growth;
          granted[f] = (granted.exists(f) ? granted[f] : 0) + pages;
          frame.pages = pages;
          frame.pages_held = 1'b1;
          list_frames[2*f+int'(frame.page_fill_list)].push_back(frame);
        end
        frame.page_request = pages;
        if (frame.overflow) begin
          pressure_cycle[f].push_back(at_cycle);
          refusal_seen(frame);
        end
      end
      foreach (granted[f]) feed_pages[f] += granted[f];
    endfunction

    // A drained frame gives its pages back, except that the list keeps the page its head sits
    // in while frames remain behind it. A frame that ends bad rewinds and gives all back.
    function void release_pages(jfh_frame frame, bit drained = 1'b1);
      int key;
      if (frame == null || !frame.pages_held) return;
      key = 2 * frame.feed + int'(frame.page_fill_list);
      frame.pages_held = 1'b0;
      feed_pages[frame.feed] -= frame.pages;
      foreach (list_frames[key][i]) begin
        if (list_frames[key][i] == frame) begin
          list_frames[key].delete(i);
          break;
        end
      end
      if (!drained) return;
      if (!list_pinned.exists(key)) list_pinned[key] = 1'b0;
      if (list_frames[key].size() > 0 && !list_pinned[key]) begin
        list_pinned[key] = 1'b1;
        feed_pages[frame.feed]++;
      end else if (list_frames[key].size() == 0 && list_pinned[key]) begin
        list_pinned[key] = 1'b0;
        feed_pages[frame.feed]--;
      end
    endfunction

    function void mark_reveal(jfh_frame frame, u64_t first, u64_t last_end);
      frame.revealed = 1'b1;
      frame.reveal_first = first;
      frame.reveal_end = last_end;
    endfunction

    function bit refused(jfh_feed_state st, int hole);
      foreach (st.refused_hole[i]) if (st.refused_hole[i] == hole) return 1'b1;
      return 1'b0;
    endfunction

    // The hole that a refused frame opened is declared lost by the refusal when it is the head gap
    // at once, and otherwise when D reaches it.
    function void refused_opened(jfh_frame frame);
      jfh_feed_state st = state[frame.feed];
      st.refused_hole.push_back(st.hole_id[$]);
      while (st.refused_hole.size() > 8) void'(st.refused_hole.pop_front());
      if (st.hole_in_fifo[$] && st.hole_start.size() == 1)
        due_loss(frame.feed, frame.word7_cycle > 0 ? frame.word7_cycle : now, st.hole_id[$]);
    endfunction

    // a newer session that the feed takes, refused by the buffer or not
    function bit changes_session(jfh_frame frame);
      if (!state[frame.feed].started || frame.line == nlines) return 1'b0;
      return preview(frame) == DECIDE_SESSION;
    endfunction

    // The session changes at the END good of its frame. Every hole of the old epoch is lost, and
    // the new epoch expects sequence 1.
    function void change_session(jfh_frame frame);
      jfh_feed_state st = state[frame.feed];
      foreach (st.hole_start[i]) begin
        u64_t first = st.hole_start[i];
        // a partial fill leaves F inside the first hole, while past the FIFO's depth F can
        // still trail the hole's start
        if (i == 0 && earlier(first, frontier_at(frame.feed, now)))
          first = frontier_at(frame.feed, now);
        feed_lost[frame.feed]++;
        st.lost_first.push_back(first);
        st.lost_end.push_back(st.hole_end[i]);
      end
      st.hole_start.delete();
      st.hole_end.delete();
      st.hole_in_fifo.delete();
      st.hole_id.delete();
      st.refused_hole.delete();
      st.loss_due.delete();
      st.loss_hole.delete();
      st.loss_frame.delete();
      st.hole_overflow = 1'b0;
      st.drain_cycle.delete();
      st.drain_point.delete();
      st.hole_open_valid = 1'b0;
      st.epoch_draining = 1'b1;
      st.session = frame.session;
      st.epoch = !st.epoch;
      st.expected = 1;
      st.frontier = 1;
    endfunction

    // commit a frame that ended, in decision order
    function void commit(jfh_frame frame);
      longint gaps;
      longint recovered;
      gaps = feed_gaps[frame.feed];
      recovered = feed_recovered[frame.feed];
      commit_decision(frame);
      frame.opened = int'(feed_gaps[frame.feed] - gaps);
      frame.filled = int'(feed_recovered[frame.feed] - recovered);
    endfunction

    function void commit_decision(jfh_frame frame);
      jfh_feed_state st;
      u64_t s;
      u64_t e;
      int pair_line;
      if (frame.kind != FRAME_COUNTED || frame.detached) return;
      frame.committed = 1'b1;
      st = state[frame.feed];
      s = frame.seq;
      e = wrap(frame.end_seq());
      // a refusal is applied after the hole that its own frame reveals
      apply_losses(frame.feed, (frame.word7_cycle > 0 ? frame.word7_cycle : now) -
                   longint'(frame.overflow));
      frame.lead_exposed = st.hole_overflow || (st.started && frame.session > st.session &&
                                                epoch_draining(st, frame));

      // dropped at its header for lack of space, as the line's overflow counter showed
      if (frame.overflow) begin
        frame.decision = DECIDE_OVERFLOW;
        line_overflows[frame.line]++;
        // the first frame after enable is decided, and so starts the feed, before its pages are
        // refused
        if (!st.started && frame.line != nlines && enabled(frame, frame.feed)) begin
          st.started  = 1'b1;
          st.session  = frame.session;
          st.expected = s;
          st.frontier = s;
        end else if (frame.good() && changes_session(frame)) begin
          // the session changes all the same, and N becomes s
          frame.changed_session = 1'b1;
          change_session(frame);
          if (earlier(1, s)) begin
            mark_reveal(frame, 1, s);
            open_hole(frame.feed, 1, s);
            refused_opened(frame);
          end
          st.expected = s;
        end else if (frame.good() && reveals_hole(frame) && !hole_open_for_refusal(frame) &&
                     !frame.declared_early) begin
          mark_reveal(frame, st.expected, s);
          open_hole(frame.feed, st.expected, s);
          refused_opened(frame);
          st.expected = s;
        end
        apply_losses(frame.feed, frame.word7_cycle > 0 ? frame.word7_cycle : now);
        return;
      end
      // a frame that ends bad is counted by its decision and leaves no other trace
      if (!frame.good()) begin
        bit started = st.started;
        u64_t session = st.session;
        u64_t expected = st.expected;
        u64_t frontier = st.frontier;
        release_pages(frame, 1'b0);
        frame.decision = decide(frame);
        if (frame.decision inside {DECIDE_STALE, DECIDE_DUPLICATE, DECIDE_RECOVERY_DUPLICATE})
          line_duplicates[frame.line]++;
        if (frame.trim > 0) line_trimmed[frame.line] += frame.trim;
        st.started = started;
        st.session = session;
        st.expected = expected;
        st.frontier = frontier;
        return;
      end
      if (waits(frame)) begin
        jfh_feed_state snapshot;
        // the refusal opens the hole and declares it lost, then the frame is decided again
        frame.waited = 1'b1;
        mark_reveal(frame, st.expected, s);
        open_hole(frame.feed, st.expected, s);
        refused_opened(frame);
        st.expected = s;
        apply_losses(frame.feed, frame.word7_cycle > 0 ? frame.word7_cycle : now);
        snapshot = new st;
        wait_state[frame.feed] = snapshot;
        wait_frame[frame.feed] = frame;
      end
      frame.decision = decide(frame);
      case (frame.decision)
        DECIDE_STALE, DECIDE_DUPLICATE, DECIDE_RECOVERY_DUPLICATE: line_duplicates[frame.line]++;
        DECIDE_HEARTBEAT_HOLE: begin
          mark_reveal(frame, st.expected, s);
          open_hole(frame.feed, st.expected, s);
          st.expected = s;
        end
        DECIDE_IN_ORDER: begin
          st.expected = e;
          st.frontier = e;
        end
        DECIDE_FILL: begin
          st.fill_valid = 1'b1;
          st.fill_word7_cycle = frame.word7_cycle;
          st.fill_end_cycle = frame.last_cycle;
          // a live head fill that reaches past N carries new data from N on
          if (earlier(st.expected, e)) st.expected = e;
          st.frontier = e;
          advance_frontier(frame.feed, 1'b1);
        end
        DECIDE_NEW: begin
          if (earlier(st.expected, s)) begin
            mark_reveal(frame, st.expected, s);
            open_hole(frame.feed, st.expected, s);
          end
          st.expected = e;
          if (frontier_at(frame.feed, frame.word7_cycle) == s) st.frontier = e;
          advance_frontier(frame.feed, 1'b0);
        end
        DECIDE_SESSION: begin
          frame.changed_session = 1'b1;
          change_session(frame);
          if (earlier(1, s)) begin
            mark_reveal(frame, 1, s);
            open_hole(frame.feed, 1, s);
          end
          st.expected = e;
          if (s == 1) st.frontier = e;
        end
        default: ;
      endcase
      if (frame.trim > 0) line_trimmed[frame.line] += frame.trim;
      if (frame.line < nlines) begin
        pair_line = frame.line % 2;
        st.last_progress[pair_line] = s;
        st.progress_valid[pair_line] = 1'b1;
      end
    endfunction

    // Recovery frames are accepted against D, which the block moves when it hands a record to
    // jfh_out and the model only when the record leaves the port. A recovery frame that the model
    // took for a duplicate while a hole was not kept, and whose END the block sends from the
    // model's F on, was a head fill within that lead, so it is applied as one when seen.
    function bit lead_fill(jfh_frame frame, u64_t first, u64_t count, longint at);
      jfh_feed_state st = state[frame.feed];
      u64_t e = wrap(frame.end_seq());
      if (frame.line != nlines || frame.decision != DECIDE_RECOVERY_DUPLICATE ||
          !frame.lead_exposed || !st.hole_overflow)
        return 1'b0;
      if (frontier_at(frame.feed, at) != first || wrap(first + count) != e ||
          !not_later(frame.seq, first) || !earlier(first, e) || !not_later(e, st.expected))
        return 1'b0;
      st.frontier = e;
      advance_frontier(frame.feed, 1'b1);
      return 1'b1;
    endfunction

    // a head gap declared lost
    function void declare_loss(int f, output u64_t first, output u64_t last_end,
                               input longint at = now);
      jfh_feed_state st = state[f];
      first = frontier_at(f, at);
      last_end = first;
      if (st.hole_start.size() == 0) return;
      last_end = st.hole_end[0];
      st.frontier = last_end;
      feed_lost[f]++;
      advance_frontier(f, 1'b0);
    endfunction

    function bit duplicate(decision_e decision);
      return decision inside {DECIDE_STALE, DECIDE_DUPLICATE, DECIDE_RECOVERY_DUPLICATE};
    endfunction

    // Decide two frames of a feed in the other order on a copy of the feed's state, keep their
    // outcomes on the frames, and leave the model as it was.
    function void commit_other_order(jfh_frame first, jfh_frame second);
      int f = first.feed;
      jfh_feed_state current = state[f];
      jfh_feed_state saved = new current;
      longint duplicates[] = line_duplicates;
      longint trimmed[] = line_trimmed;
      longint overflows[] = line_overflows;
      longint gaps[] = feed_gaps;
      longint lost[] = feed_lost;
      longint recovered[] = feed_recovered;
      longint unkept[] = feed_unkept;
      decision_e decision[2] = '{first.decision, second.decision};
      int trim[2] = '{first.trim, second.trim};
      bit exposed[2] = '{first.lead_exposed, second.lead_exposed};
      bit revealed[2] = '{first.revealed, second.revealed};
      u64_t reveal_first[2] = '{first.reveal_first, second.reveal_first};
      u64_t reveal_end[2] = '{first.reveal_end, second.reveal_end};
      bit committed[2] = '{first.committed, second.committed};
      bit early[2] = '{first.declared_early, second.declared_early};
      int opened[2] = '{first.opened, second.opened};
      int filled[2] = '{first.filled, second.filled};
      commit(first);
      commit(second);
      first.alt_valid = 1'b1;
      first.alt_trim = first.trim;
      first.alt_duplicate = duplicate(first.decision);
      second.alt_valid = 1'b1;
      second.alt_trim = second.trim;
      second.alt_duplicate = duplicate(second.decision);
      // Decided first, the fresh frame can start past an N that the deferred frame has not yet
      // moved, so it opens a hole that the deferred frame then fills.
      first.alt_holes = 1'b1;
      first.alt_opened = first.opened;
      first.alt_filled = first.filled;
      second.alt_holes = 1'b1;
      second.alt_opened = second.opened;
      second.alt_filled = second.filled;
      first.opened = opened[0];
      second.opened = opened[1];
      first.filled = filled[0];
      second.filled = filled[1];
      state[f] = saved;
      line_duplicates = duplicates;
      line_trimmed = trimmed;
      line_overflows = overflows;
      feed_gaps = gaps;
      feed_lost = lost;
      feed_recovered = recovered;
      feed_unkept = unkept;
      first.decision = decision[0];
      second.decision = decision[1];
      first.trim = trim[0];
      second.trim = trim[1];
      first.lead_exposed = exposed[0];
      second.lead_exposed = exposed[1];
      first.revealed = revealed[0];
      second.revealed = revealed[1];
      first.reveal_first = reveal_first[0];
      second.reveal_first = reveal_first[1];
      first.reveal_end = reveal_end[0];
      second.reveal_end = reveal_end[1];
      first.committed = committed[0];
      second.committed = committed[1];
      first.declared_early = early[0];
      second.declared_early = early[1];
    endfunction

    function bit has_hole(int f);
      return state[f].hole_start.size() > 0;
    endfunction

    // The head gap is declared lost at a quota refusal, or when the timeout of its last request
    // runs out. The declaration moves F at once, and its GAP record follows the data before it.
    // A hole of -1 stands for the head gap as it is when the declaration falls due, after every
    // declaration due before it, so a refusal just after another names the next hole.
    function void due_loss(int f, longint at, int hole, jfh_frame refused_frame = null);
      jfh_feed_state st = state[f];
      int i = st.loss_due.size();
      if (!time_losses) return;
      while (i > 0 && st.loss_due[i-1] > at) i--;
      st.loss_due.insert(i, at);
      st.loss_hole.insert(i, hole);
      st.loss_frame.insert(i, refused_frame);
    endfunction

    // a frame refused at its header for lack of pages, known from the overflow counter
    function void refusal_seen(jfh_frame frame);
      if (frame.kind != FRAME_COUNTED || frame.detached || frame.feed < 0) return;
      if (!enabled(frame, frame.feed)) return;
      due_loss(frame.feed, frame.word7_cycle, -1, frame);
    endfunction

    // A request offered in cycle at_cycle counts for the head gap it starts in. One that starts
    // before it was issued for a gap that a fill has closed since.
    function void request_seen(int f, u64_t first, longint at_cycle);
      jfh_feed_state st = state[f];
      apply_losses(f, at_cycle);
      if (!has_hole(f) || earlier(first, st.hole_start[0])) return;
      if (!st.request_valid || st.request_hole != st.hole_id[0]) begin
        st.request_valid = 1'b1;
        st.request_hole = st.hole_id[0];
        st.request_count = 0;
      end
      st.request_count++;
      if (st.request_count == feed_setup[f].retries + 1)
        due_loss(f, at_cycle + timeout_cycles, st.hole_id[0]);
    endfunction

    // a declaration that has fallen due by cycle at, dropped when a fill closed its gap
    function void apply_losses(int f, longint at);
      jfh_feed_state st = state[f];
      u64_t first;
      u64_t last_end;
      u64_t start;
      while (st.loss_due.size() > 0 && st.loss_due[0] <= at) begin
        longint due = st.loss_due.pop_front();
        int hole = st.loss_hole.pop_front();
        jfh_frame refused_frame = st.loss_frame.pop_front();
        if (!has_hole(f) || (hole >= 0 && st.hole_id[0] != hole)) continue;
        // A hole past the FIFO's depth is no head gap until D reaches it, so a refusal before
        // then declares nothing. The port shows D late, and a GAP record that the block sent on
        // its earlier D is applied when it is seen.
        if (hole < 0 && (!st.hole_in_fifo[0] || earlier(frontier_at(f, due), st.hole_start[0]) ||
                         (st.hole_id[0] == st.promoted_hole && due < st.promoted_cycle)))
          continue;
        start = st.hole_start[0];
        declare_loss(f, first, last_end, due);
        // A record at the port can bring a refusal's declaration ahead of its frame's commit, and
        // the frame was then decided while the gap it declared was open.
        if (refused_frame != null && !refused_frame.committed) refused_frame.declared_early = 1'b1;
        // The GAP starts where D stands when it is handed over. F, taken from the port's D past
        // the FIFO's depth, can still trail the hole then, and a partial fill leaves it inside.
        if (earlier(first, start)) first = start;
        st.lost_first.push_back(first);
        st.lost_end.push_back(last_end);
        if (loss_listener != null) loss_listener.applied(f);
      end
    endfunction
  endclass

endpackage
