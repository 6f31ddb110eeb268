package jfh_gapbuf_tb_pkg;
  import jfh_pkg::*;

  localparam int LIST_COUNT = 2;

  class jfh_gb_frame;
    int feed;
    int lane;
    jfh_list_e list;
    bit epoch;
    seq_t seq;
    int count;
    int area_len;
    logic [TS_W-1:0] timestamp;
    int pages;
    bit good;
    bit fcs_error;
    bit end_of_session;
    int words_to_send;
    int last_delay;
    logic [WORD_W-1:0] data[$];
    int msg_len[$];

    // reference bookkeeping
    int start_row;
    int rows;
    longint join_cycle;

    function int area_words();
      return (count == 0) ? 0 : (area_len + 6 + KEEP_W - 1) / KEEP_W;
    endfunction

    function int stored_rows();
      return (count == 0) ? 1 : (2 + area_words() + ROW_WORDS - 1) / ROW_WORDS;
    endfunction

    function int needed_pages();
      return (stored_rows() + PAGE_ROWS - 1) / PAGE_ROWS;
    endfunction

    function seq_t end_seq();
      return seq + seq_t'(count);
    endfunction

    function bit is_marker();
      return count == 0;
    endfunction

    // length-prefixed messages of at least one byte that fill the area exactly
    function void fill_random();
      int spare;
      msg_len.delete();
      spare = area_len - 3 * count;
      for (int m = 0; m < count; m++) begin
        int extra;
        extra = (m == count - 1) ? spare : $urandom_range(spare, 0) / 2;
        spare -= extra;
        msg_len.push_back(1 + extra);
      end
      fill_messages();
    endfunction

    // area of the messages in msg_len, with random payload
    function void fill_messages();
      logic [7:0] area[$];
      count = msg_len.size();
      area_len = 0;
      foreach (msg_len[m]) area_len += 2 + msg_len[m];
      foreach (msg_len[m]) begin
        area.push_back(8'(msg_len[m] >> 8));
        area.push_back(8'(msg_len[m]));
        for (int b = 0; b < msg_len[m]; b++) area.push_back(8'($urandom()));
      end
      data.delete();
      for (int i = 0; i < area_words(); i++) begin
        logic [WORD_W-1:0] word;
        word = {$urandom(), $urandom()};
        for (int b = 0; b < KEEP_W; b++) begin
          int a;
          a = i * KEEP_W + b - 6;
          if (a >= 0 && a < area.size()) word[b*8+:8] = area[a];
        end
        data.push_back(word);
      end
      words_to_send = area_words();
      rows = stored_rows();
      pages = needed_pages();
      timestamp = {$urandom(), $urandom()};
    endfunction

    // area word and byte of the first length after trim messages
    function void start_of(int trim, output int word, output int byte_index);
      int a;
      a = 0;
      for (int m = 0; m < trim && m < msg_len.size(); m++) a += 2 + msg_len[m];
      word = (a + 6) / KEEP_W;
      byte_index = (a + 6) % KEEP_W;
    endfunction

    // bytes of the area in word i that the drain must reproduce
    function logic [KEEP_W-1:0] valid_bytes(int i);
      int first_byte;
      int end_byte;
      logic [KEEP_W-1:0] mask;
      first_byte = (i == 0) ? 6 : 0;
      end_byte = area_len + 6 - i * KEEP_W;
      mask = '0;
      for (int b = 0; b < KEEP_W; b++) begin
        if (b >= first_byte && b < end_byte) mask[b] = 1'b1;
      end
      return mask;
    endfunction

    function string describe();
      return $sformatf(
          "feed %0d list %0d epoch %0d [%0d,%0d) area %0d",
          feed,
          list,
          epoch,
          seq,
          end_seq(),
          area_len
      );
    endfunction
  endclass

  // drain-side reference of one feed
  class jfh_gb_feed_ref;
    jfh_gb_frame lists[LIST_COUNT][$];
    int list_next_row[LIST_COUNT];
    seq_t drain_seq;
    bit drain_epoch;
    bit drain_known;
    bit loss_pending;
    seq_t loss_first;
    seq_t loss_end;
    longint loss_cycle;
    int close_mode;
    session_t close_session;
    int reserved_pages;
    int joined;
    int popped;
    int drained_events;
    int output_frames;
    int gaps;
    int sessions;

    function void clear();
      for (int l = 0; l < LIST_COUNT; l++) begin
        lists[l].delete();
        list_next_row[l] = 0;
      end
      drain_seq = '0;
      drain_epoch = 1'b0;
      drain_known = 1'b0;
      loss_pending = 1'b0;
      close_mode = 0;
      reserved_pages = 0;
      joined = 0;
      popped = 0;
      drained_events = 0;
      output_frames = 0;
      gaps = 0;
      sessions = 0;
    endfunction

    function new();
      clear();
    endfunction

    function int entries();
      return lists[0].size() + lists[1].size();
    endfunction

    // pages held by the lists when packed at row granularity
    function int held_pages();
      int total;
      int first_page;
      int last_page;
      total = 0;
      for (int l = 0; l < LIST_COUNT; l++) begin
        if (lists[l].size() != 0) begin
          first_page = lists[l][0].start_row / PAGE_ROWS;
          last_page  = (list_next_row[l] - 1) / PAGE_ROWS;
          total += last_page - first_page + 1;
        end
      end
      return total;
    endfunction

    function void join_frame(jfh_gb_frame frame, longint cycle);
      int l;
      l = int'(frame.list);
      if (lists[l].size() == 0) list_next_row[l] = 0;
      frame.start_row = list_next_row[l];
      list_next_row[l] += frame.rows;
      frame.join_cycle = cycle;
      lists[l].push_back(frame);
      joined++;
    endfunction

    // an entry is usable by the drain when it belongs to the epoch being drained
    function bit head_usable(int l);
      return lists[l].size() != 0 && lists[l][0].epoch == drain_epoch;
    endfunction

    function bit head_skippable(int l);
      jfh_gb_frame head;
      if (!head_usable(l)) return 0;
      head = lists[l][0];
      if (head.is_marker()) return seq_at_or_before(head.seq, drain_seq);
      return seq_at_or_before(head.end_seq(), drain_seq);
    endfunction

    function int skip_covered();
      int skipped;
      bit again;
      skipped = 0;
      do begin
        again = 0;
        for (int l = 0; l < LIST_COUNT; l++) begin
          if (head_skippable(l)) begin
            void'(lists[l].pop_front());
            popped++;
            skipped++;
            again = 1;
          end
        end
      end while (again);
      return skipped;
    endfunction

    // lower usable head, ready or not; -1 when none
    function int lower_head();
      int best;
      best = -1;
      for (int l = 0; l < LIST_COUNT; l++) begin
        if (head_usable(l)) begin
          if (best < 0) best = l;
          else if (seq_before(lists[l][0].seq, lists[best][0].seq)) best = l;
        end
      end
      return best;
    endfunction

    function int ready_head();
      int best;
      best = -1;
      for (int l = 0; l < LIST_COUNT; l++) begin
        if (head_usable(l) && seq_at_or_before(lists[l][0].seq, drain_seq)) begin
          if (best < 0) best = l;
          else if (seq_before(lists[l][0].seq, lists[best][0].seq)) best = l;
        end
      end
      return best;
    endfunction

    function bit old_epoch_left();
      return head_usable(0) || head_usable(1);
    endfunction

    // whether the drain has something it must hand over now
    function bit has_work();
      void'(skip_covered());
      if (ready_head() >= 0) return 1;
      if (loss_pending && drain_seq == loss_first) return 1;
      if (close_mode != 0 && (old_epoch_left() || close_mode == 1)) return 1;
      return 0;
    endfunction

    // entries the drain may already have passed legitimately
    function int reachable_entries();
      int index[LIST_COUNT];
      seq_t d;
      bit loss_used;
      int count;
      bit progress;
      if (close_mode != 0) return entries();
      d = drain_seq;
      loss_used = 0;
      count = 0;
      index[0] = 0;
      index[1] = 0;
      do begin
        int best;
        progress = 0;
        best = -1;
        for (int l = 0; l < LIST_COUNT; l++) begin
          if (index[l] < lists[l].size() && lists[l][index[l]].epoch == drain_epoch) begin
            jfh_gb_frame head;
            head = lists[l][index[l]];
            if (head.is_marker() ? seq_at_or_before(
                    head.seq, d
                ) : seq_at_or_before(
                    head.end_seq(), d
                )) begin
              index[l]++;
              count++;
              progress = 1;
            end else if (!head.is_marker() && seq_at_or_before(head.seq, d)) begin
              if (best < 0) best = l;
              else if (seq_before(head.seq, lists[best][index[best]].seq)) best = l;
            end
          end
        end
        if (!progress && best >= 0) begin
          d = lists[best][index[best]].end_seq();
          index[best]++;
          count++;
          progress = 1;
        end
        if (!progress && loss_pending && !loss_used && d == loss_first) begin
          d = loss_end;
          loss_used = 1;
          progress = 1;
        end
      end while (progress);
      return count;
    endfunction
  endclass

endpackage
