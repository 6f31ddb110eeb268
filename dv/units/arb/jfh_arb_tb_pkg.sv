package jfh_arb_tb_pkg;
  import jfh_pkg::*;

  typedef enum int {
    OUT_PENDING,
    OUT_DROP,
    OUT_DUPLICATE,
    OUT_STALE,
    OUT_DEFER,
    OUT_IN_ORDER,
    OUT_CUT,
    OUT_APPEND,
    OUT_FILL,
    OUT_MARKER,
    OUT_SESSION
  } jfh_outcome_e;

  class jfh_arb_frame;
    int id;
    int line;
    int feed;
    session_t session;
    seq_t seq;
    int count;
    int area_len;
    logic [TS_W-1:0] timestamp;
    bit fcs_error;
    bit framing_error;
    bit end_of_session;
    int words_to_send;
    int gap_before;
    logic [WORD_W-1:0] data[$];

    // decision and what was seen of it
    jfh_outcome_e outcome;
    int trim;
    bit ended;
    bit decided;
    longint decide_cycle;
    bit seen_cut;
    bit seen_write;
    bit retired;
    bit lock_head;
    bit lock_tail;
    bit fill_owner;
    bit new_epoch;
    bit first_frame;
    bit expect_epoch;
    bit written_epoch;
    bit fill_in_tail;
    bit end_waiting;
    bit close_early;
    bit closed_short;
    // the line passed the frame, and a lock holder of its feed ended while the feed was disabled
    bit ignored;
    bit end_disabled;

    // values a lock saved
    seq_t saved_expected;
    seq_t saved_fill;
    seq_t saved_hole_start[$];
    seq_t saved_hole_end[$];
    bit saved_overflow;
    seq_t saved_gap_hi;
    int holes_opened;
    int holes_filled;

    function bit good();
      return !fcs_error && !framing_error;
    endfunction

    function seq_t end_seq();
      return seq + seq_t'(count);
    endfunction

    function int area_words();
      return (area_len + 6 + KEEP_W - 1) / KEEP_W;
    endfunction

    function int pages();
      int rows;
      if (count == 0) rows = 1;
      else rows = (16 + area_words() * KEEP_W + ROW_W / 8 - 1) / (ROW_W / 8);
      return (rows + PAGE_ROWS - 1) / PAGE_ROWS;
    endfunction

    // message lengths make a well-formed area
    function void fill_random();
      int lengths[$];
      int left;
      logic [7:0] bytes[$];
      data.delete();
      if (count == 0) begin
        area_len = 0;
        words_to_send = 1;
        data.push_back('0);
        return;
      end
      left = area_len - 2 * count;
      for (int i = 0; i < count; i++) begin
        int length;
        int most;
        most   = left - (count - 1 - i);
        length = (i == count - 1) ? left : 1 + $urandom_range((most < 8) ? most - 1 : 7);
        left -= length;
        lengths.push_back(length);
      end
      for (int i = 0; i < 6; i++) bytes.push_back(8'h00);
      foreach (lengths[i]) begin
        bytes.push_back(8'(lengths[i] >> 8));
        bytes.push_back(8'(lengths[i]));
        for (int b = 0; b < lengths[i]; b++) bytes.push_back(8'($urandom()));
      end
      while (bytes.size() % KEEP_W != 0) bytes.push_back(8'h00);
      for (int w = 0; w < bytes.size() / KEEP_W; w++) begin
        logic [WORD_W-1:0] word;
        for (int b = 0; b < KEEP_W; b++) word[b*8+:8] = bytes[w*KEEP_W+b];
        data.push_back(word);
      end
      words_to_send = data.size();
    endfunction

    function logic [KEEP_W-1:0] valid_bytes(int i);
      logic [KEEP_W-1:0] mask;
      int end_byte;
      mask = '0;
      end_byte = area_len + 6 - i * KEEP_W;
      for (int b = 0; b < KEEP_W; b++) begin
        if ((i != 0 || b >= 6) && b < end_byte) mask[b] = 1'b1;
      end
      return mask;
    endfunction

    function string describe();
      return $sformatf(
          "frame %0d line %0d feed %0d [%0d,%0d) session %0h",
          id,
          line,
          feed,
          seq,
          end_seq(),
          session
      );
    endfunction
  endclass

  // committed and speculative state of one feed, written from the decision table
  class jfh_arb_feed_model;
    bit enabled;
    bit started;
    session_t session;
    session_t previous_session;
    bit has_previous;
    bit epoch;
    seq_t expected;
    seq_t fill_end;
    seq_t hole_start[$];
    seq_t hole_end[$];
    bit overflow;
    seq_t gap_hi;
    jfh_arb_frame head_holder;
    jfh_arb_frame tail_holder;
    jfh_arb_frame fill_holder;
    int backlog;
    int opened;
    int filled;
    int dropped;
    int duplicates;

    function void clear();
      enabled = 1'b0;
      started = 1'b0;
      session = '0;
      previous_session = '0;
      has_previous = 1'b0;
      epoch = 1'b0;
      expected = '0;
      fill_end = '0;
      hole_start.delete();
      hole_end.delete();
      overflow = 1'b0;
      gap_hi = '0;
      head_holder = null;
      tail_holder = null;
      fill_holder = null;
      backlog = 0;
      opened = 0;
      filled = 0;
      dropped = 0;
      duplicates = 0;
    endfunction

    function new();
      clear();
    endfunction

    function seq_t frontier(seq_t drain_seq, bit drain_epoch);
      if (drain_epoch == epoch && seq_before(fill_end, drain_seq)) return drain_seq;
      return fill_end;
    endfunction

    function bit overlaps(jfh_arb_frame holder, jfh_arb_frame frame);
      if (holder == null || frame.count == 0 || holder.count == 0) return 0;
      return seq_before(frame.seq, holder.end_seq()) && seq_before(holder.seq, frame.end_seq());
    endfunction

    // the frontier moves to e, and closed holes leave the FIFO
    function void advance_fill(jfh_arb_frame frame, seq_t new_end, seq_t limit);
      if (seq_before(fill_end, new_end)) fill_end = new_end;
      while (hole_start.size() != 0 && seq_at_or_before(
          hole_end[0], fill_end
      )) begin
        void'(hole_start.pop_front());
        void'(hole_end.pop_front());
        if (frame != null) frame.holes_filled++;
        if (hole_start.size() != 0) begin
          if (seq_before(fill_end, hole_start[0])) fill_end = hole_start[0];
        end else if (!overflow) begin
          if (seq_before(fill_end, limit)) fill_end = limit;
        end
      end
    endfunction

    function void save(jfh_arb_frame frame);
      frame.saved_expected = expected;
      frame.saved_fill = fill_end;
      frame.saved_hole_start = hole_start;
      frame.saved_hole_end = hole_end;
      frame.saved_overflow = overflow;
      frame.saved_gap_hi = gap_hi;
    endfunction

    // only the frame's own changes revert, because a fill below the tail lock may have
    // closed a hole while the tail frame was still arriving
    function void restore(jfh_arb_frame frame);
      if (frame.lock_tail) begin
        expected = frame.saved_expected;
        gap_hi   = frame.saved_gap_hi;
        overflow = frame.saved_overflow;
        repeat (frame.holes_opened) begin
          void'(hole_start.pop_back());
          void'(hole_end.pop_back());
        end
      end
      if (frame.lock_head || frame.fill_in_tail) fill_end = frame.saved_fill;
      if (frame.lock_head) begin
        for (int i = frame.holes_filled - 1; i >= 0; i--) begin
          hole_start.push_front(frame.saved_hole_start[i]);
          hole_end.push_front(frame.saved_hole_end[i]);
        end
      end
    endfunction

    function void open_hole(jfh_arb_frame frame, seq_t first, seq_t last_end);
      if (hole_start.size() < HOLE_DEPTH && !overflow) begin
        hole_start.push_back(first);
        hole_end.push_back(last_end);
      end else begin
        overflow = 1'b1;
      end
      frame.holes_opened++;
      gap_hi = last_end;
    endfunction
  endclass

endpackage
