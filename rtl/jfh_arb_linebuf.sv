module jfh_arb_linebuf
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input arrival_t arrival,

    input logic           rx_arb_early_valid,
    input feed_t          rx_arb_early_feed,
    input logic           rx_arb_hdr_valid,
    input jfh_frame_hdr_t rx_arb_hdr,
    input logic           rx_arb_word_valid,
    input jfh_word_t      rx_arb_word,

    output logic linebuf_csr_overflow,

    output logic                        cand_valid,
    output jfh_frame_hdr_t              cand_hdr,
    output logic                        cand_ended,
    output logic                        cand_good,
    output logic                        cand_ended_now,
    output logic                        cand_good_now,
    output logic                        cand_retry,
    output logic           [HDRQ_W-1:0] cand_entry,
    output arrival_t                    cand_arrival,
    output logic                        early_read,
    output feed_t                       early_feed,
    output logic                        undecided,

    input  logic barrier_set,
    output logic barrier_pending,

    input logic                      decide_done,
    input logic                      decide_advance,
    input logic                      decide_defer,
    input jfh_arb_kind_e             decide_kind,
    input jfh_list_e                 decide_list,
    input logic                      decide_epoch,
    input logic                      decide_marker,
    input logic          [RSV_W-1:0] decide_pages,

    output logic                             head_valid,
    output logic          [      HDRQ_W-1:0] head_entry,
    output jfh_arb_kind_e                    head_kind,
    output logic                             head_sent,
    output logic                             head_ended,
    output jfh_status_t                      head_status,
    output logic          [AREA_WORDS_W-1:0] head_words,
    output logic          [AREA_WORDS_W-1:0] head_avail,

    output logic                           buf_wr_hdr_valid,
    output logic        [      HDRQ_W-1:0] buf_wr_hdr_entry,
    output jfh_wr_hdr_t                    buf_wr_hdr,
    input  logic                           buf_wr_hdr_taken,
    input  logic        [      HDRQ_W-1:0] buf_entry,
    input  logic                           buf_done,
    output logic                           buf_marker,
    output logic                           buf_ended,
    output jfh_status_t                    buf_status,
    output logic        [AREA_WORDS_W-1:0] buf_words,
    output logic        [AREA_WORDS_W-1:0] buf_avail,

    input  logic                    read,
    input  logic                    read_buffered,
    // the proof build's buffer is shorter than a full area, whose frames are dropped at the header
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AREA_WORDS_W-1:0] read_index,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [      WORD_W-1:0] read_data,
    input  logic                    retire,

    output logic         end_valid,
    output jfh_arb_end_t end_info
);

  localparam int PTR_W = HDRQ_W + 1;
  localparam int FILL_W = LB_ADDR_W + 1;
  localparam int ROW_SEL_W = 2;
  localparam int HDR_RAM_DEPTH = HDRQ_DEPTH << ROW_SEL_W;
  localparam int HDR_RAM_ADDR_W = HDRQ_W + ROW_SEL_W;

  // rows of a header in the header RAM
  typedef enum logic [ROW_SEL_W-1:0] {
    ROW_SESSION = 2'd0,
    ROW_SEQ = 2'd1,
    ROW_TIME = 2'd2
  } row_e;

  typedef struct packed {
    session_t session;
    seq_t seq;
    logic [TS_W-1:0] timestamp;
  } wide_t;

  typedef struct packed {
    seq_t seq;
    logic [TS_W-1:0] timestamp;
  } stamp_t;

  // header queue, with session, sequence and timestamp in RAM
  feed_t feed_q[HDRQ_DEPTH];
  logic [COUNT_W-1:0] count_q[HDRQ_DEPTH];
  logic [AREA_LEN_W-1:0] area_len_q[HDRQ_DEPTH];
  logic [LB_ADDR_W-1:0] start_q[HDRQ_DEPTH];
  logic [AREA_WORDS_W-1:0] alloc_q[HDRQ_DEPTH];
  logic [AREA_WORDS_W-1:0] words_q[HDRQ_DEPTH];
  jfh_status_t status_q[HDRQ_DEPTH];
  jfh_arb_kind_e kind_q[HDRQ_DEPTH];
  jfh_list_e list_q[HDRQ_DEPTH];
  logic [RSV_W-1:0] pages_q[HDRQ_DEPTH];
  arrival_t arrived_q[HDRQ_DEPTH];
  logic [HDRQ_DEPTH-1:0] ended_q;
  logic [HDRQ_DEPTH-1:0] retry_q;
  logic [HDRQ_DEPTH-1:0] epoch_q;
  logic [HDRQ_DEPTH-1:0] marker_q;
  logic [HDRQ_DEPTH-1:0] sent_q;

  logic [PTR_W-1:0] tail_q;
  logic [PTR_W-1:0] decide_q;
  logic [PTR_W-1:0] head_q;
  logic [FILL_W-1:0] alloc_ptr_q;
  logic [FILL_W-1:0] free_ptr_q;
  logic recv_active_q;
  logic recv_drop_q;
  logic [HDRQ_W-1:0] recv_entry_q;
  logic [AREA_WORDS_W-1:0] recv_count_q;
  feed_t recv_feed_q;
  seq_t recv_seq_q;

  logic [HDRQ_W-1:0] tail_index;
  logic [HDRQ_W-1:0] decide_index;
  logic [HDRQ_W-1:0] head_index;
  logic queue_full;
  logic [FILL_W-1:0] space_used;
  logic [AREA_WORDS_W-1:0] need_words;
  logic accept;
  logic drop_hdr;
  logic word_old;
  logic word_new;
  logic word_skip;
  logic cand_end_now;
  logic cand_fcs_error;
  logic cand_framing_error;
  logic cand_ended_q;
  logic cand_good_q;
  logic [HDRQ_W-1:0] next_index;
  logic next_ended;
  logic next_bad;
  logic word_write;
  logic word_last;
  logic [AREA_WORDS_W-1:0] word_count;
  logic [LB_ADDR_W-1:0] write_addr;
  logic [PTR_W-1:0] decide_next;
  logic [PTR_W-1:0] read_next;
  logic [LB_ADDR_W-1:0] read_start;

  // header RAM writes, candidate and write-header fields, fetch sequencer
  wide_t last_wide_q;
  logic [HDRQ_W-1:0] last_entry_q;
  logic store_pending_q;
  row_e store_row_q;
  logic hdr_write;
  logic [HDR_RAM_ADDR_W-1:0] hdr_write_addr;
  logic [WORD_W-1:0] hdr_write_data;
  wide_t cand_wide_q;
  logic cand_wide_valid_q;
  logic cand_fetch_q;
  logic cand_change;
  logic next_is_tail;
  logic next_is_last;
  stamp_t write_wide_q;
  logic write_wide_valid_q;
  logic write_fetch_q;
  logic write_fetch_busy_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [HDRQ_W-1:0] write_index;
  logic write_decided;
  logic write_wanted;
  logic write_skip;
  logic write_advance;
  logic fetch_busy_q;
  logic fetch_for_write_q;
  row_e fetch_row_q;
  logic [HDRQ_W-1:0] fetch_entry_q;
  logic fetch_free;
  logic fetch_start;
  logic return_valid_q;
  logic return_for_write_q;
  row_e return_row_q;
  logic [WORD_W-1:0] hdr_read_data;

  assign tail_index = tail_q[HDRQ_W-1:0];
  assign decide_index = decide_q[HDRQ_W-1:0];
  assign head_index = head_q[HDRQ_W-1:0];
  assign queue_full = (tail_q - head_q) == PTR_W'(HDRQ_DEPTH);
  assign space_used = alloc_ptr_q - free_ptr_q;
  assign need_words = area_words(rx_arb_hdr.area_len);

  // admission at the header
  assign accept = rx_arb_hdr_valid && !queue_full &&
      ((FILL_W'(LB_WORDS) - space_used) >= FILL_W'(need_words));
  assign drop_hdr = rx_arb_hdr_valid && !accept;
  assign linebuf_csr_overflow = drop_hdr;

  // word steering, an older frame in progress owns the word
  assign word_old = rx_arb_word_valid && recv_active_q;
  assign word_skip = rx_arb_word_valid && !recv_active_q && recv_drop_q;
  assign word_new = rx_arb_word_valid && !recv_active_q && !recv_drop_q && accept;
  assign word_count = word_old ? recv_count_q : '0;
  assign word_write = (word_old || word_new) &&
      (word_count < (word_old ? alloc_q[recv_entry_q] : need_words));
  assign word_last = (word_old || word_new) && rx_arb_word.last;
  assign write_addr = (word_old ? start_q[recv_entry_q] : alloc_ptr_q[LB_ADDR_W-1:0]) +
      LB_ADDR_W'(word_count);

  // frame end
  assign end_valid = word_last;
  assign end_info.feed = word_old ? recv_feed_q : rx_arb_hdr.feed;
  assign end_info.seq = word_old ? recv_seq_q : rx_arb_hdr.seq;
  assign end_info.good = !rx_arb_word.status.fcs_error && !rx_arb_word.status.framing_error;

  // candidate for the decision
  // The end state is read only at s2 and s3, when the frame already sits in the queue, so a
  // fresh header's admission stays off the table write.
  always_comb begin
    cand_valid = 1'b0;
    cand_hdr = rx_arb_hdr;
    cand_ended_now = 1'b0;
    cand_good_now = 1'b0;
    cand_retry = 1'b0;
    cand_end_now = 1'b0;
    cand_fcs_error = rx_arb_word.status.fcs_error;
    cand_framing_error = rx_arb_word.status.framing_error;
    if (decide_q != tail_q) begin
      cand_valid = cand_wide_valid_q;
      cand_hdr.feed = feed_q[decide_index];
      cand_hdr.session = cand_wide_q.session;
      cand_hdr.seq = cand_wide_q.seq;
      cand_hdr.count = count_q[decide_index];
      cand_hdr.area_len = area_len_q[decide_index];
      cand_hdr.timestamp = cand_wide_q.timestamp;
      cand_retry = retry_q[decide_index];
      cand_end_now = word_old && rx_arb_word.last && (recv_entry_q == decide_index);
      cand_ended_now = ended_q[decide_index] || cand_end_now;
      if (!cand_end_now) begin
        cand_fcs_error = status_q[decide_index].fcs_error;
        cand_framing_error = status_q[decide_index].framing_error;
      end
      cand_good_now = !cand_fcs_error && !cand_framing_error;
    end else if (accept) begin
      cand_valid = 1'b1;
    end
  end

  // The end state that s2 sees is registered, as it stands at the start of the cycle, to keep the
  // ingress and the receive entry off the cut-through start. An END in the cycle of s2 is seen at
  // s3. The register follows the entry that is the candidate in the next cycle.
  always_comb begin
    next_index = decide_next[HDRQ_W-1:0];
    next_ended = ended_q[next_index];
    next_bad   = status_q[next_index].fcs_error || status_q[next_index].framing_error;
    if (word_old && (recv_entry_q == next_index)) begin
      next_ended = next_ended || word_last;
      next_bad   = rx_arb_word.status.fcs_error || rx_arb_word.status.framing_error;
    end
    // Only a header taken in this cycle can become the next candidate of an empty queue, so its
    // word is used without the admission, which stays off this register.
    if (decide_next == tail_q) begin
      next_ended = rx_arb_word_valid && !recv_active_q && !recv_drop_q && rx_arb_word.last;
      next_bad   = rx_arb_word.status.fcs_error || rx_arb_word.status.framing_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_ended_q <= 1'b0;
      cand_good_q  <= 1'b0;
    end else begin
      cand_ended_q <= next_ended;
      cand_good_q  <= !next_bad;
    end
  end

  assign cand_ended  = cand_ended_q;
  assign cand_good   = cand_good_q;

  // feed to read ahead for the next candidate
  // The read follows the decision as known before the reservation answer. A frame held back by
  // that answer is read again in its backoff.
  assign decide_next = decide_q + PTR_W'(decide_done);
  assign read_next   = decide_q + PTR_W'(decide_advance);
  assign early_read  = (read_next != tail_q) || accept || rx_arb_early_valid;
  always_comb begin
    if (read_next != tail_q) begin
      early_feed = feed_q[read_next[HDRQ_W-1:0]];
    end else if (accept) begin
      early_feed = rx_arb_hdr.feed;
    end else begin
      early_feed = rx_arb_early_feed;
    end
  end

  // headers taken before the latest disable and not yet decided
  logic barrier_valid_q;
  logic [PTR_W-1:0] barrier_q;
  logic [PTR_W-1:0] tail_next;
  assign tail_next = tail_q + PTR_W'(accept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barrier_valid_q <= 1'b0;
      barrier_q <= '0;
    end else if (barrier_set) begin
      barrier_valid_q <= tail_next != decide_next;
      barrier_q <= tail_next;
    end else if (decide_next == barrier_q) begin
      barrier_valid_q <= 1'b0;
    end
  end

  assign barrier_pending = barrier_valid_q;
  assign undecided = (decide_q != tail_q) || rx_arb_hdr_valid;

  // consumer side
  assign cand_entry = decide_index;
  assign cand_arrival = (decide_q != tail_q) ? arrived_q[decide_index] : arrival;
  assign head_entry = head_index;
  assign head_valid = head_q != decide_q;
  assign head_kind = kind_q[head_index];
  assign head_sent = sent_q[head_index] || (buf_done && (buf_entry == head_index));
  assign head_ended = ended_q[head_index];
  assign head_status = status_q[head_index];
  assign head_words = words_q[head_index];
  assign head_avail = (recv_active_q && (recv_entry_q == head_index)) ? recv_count_q :
      words_q[head_index];

  // buffered frame at its own entry
  // A marker goes to the write port only once its heartbeat has ended, because the gap buffer
  // links a marker as soon as it takes the header. One that ended bad is sent to be released.
  assign buf_wr_hdr_valid = write_wide_valid_q && (!marker_q[write_index] || ended_q[write_index]);
  assign buf_wr_hdr_entry = write_index;
  assign buf_wr_hdr.feed = feed_q[write_index];
  assign buf_wr_hdr.list = list_q[write_index];
  assign buf_wr_hdr.epoch = epoch_q[write_index];
  assign buf_wr_hdr.seq = write_wide_q.seq;
  assign buf_wr_hdr.count = marker_q[write_index] ? '0 : count_q[write_index];
  assign buf_wr_hdr.area_len = marker_q[write_index] ? '0 : area_len_q[write_index];
  assign buf_wr_hdr.timestamp = write_wide_q.timestamp;
  assign buf_wr_hdr.pages = pages_q[write_index];
  assign buf_wr_hdr.aborted = marker_q[write_index] &&
      (status_q[write_index].fcs_error || status_q[write_index].framing_error);
  assign buf_marker = marker_q[buf_entry];
  assign buf_ended = ended_q[buf_entry];
  assign buf_status = status_q[buf_entry];
  assign buf_words = words_q[buf_entry];
  assign buf_avail = (recv_active_q && (recv_entry_q == buf_entry)) ? recv_count_q :
      words_q[buf_entry];

  // header RAM writes, the session with the header and the other rows after it
  always_comb begin
    hdr_write = accept || store_pending_q;
    hdr_write_addr = {tail_index, ROW_SESSION};
    hdr_write_data = WORD_W'(rx_arb_hdr.session);
    if (!accept) begin
      hdr_write_addr = {last_entry_q, store_row_q};
      hdr_write_data = (store_row_q == ROW_SEQ) ? WORD_W'(last_wide_q.seq) :
          WORD_W'(last_wide_q.timestamp);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_pending_q <= 1'b0;
      store_row_q <= ROW_SEQ;
    end else begin
      if (accept) begin
        store_pending_q <= 1'b1;
        store_row_q <= ROW_SEQ;
      end else if (store_pending_q) begin
        store_pending_q <= store_row_q != ROW_TIME;
        store_row_q <= ROW_TIME;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      last_wide_q.session <= rx_arb_hdr.session;
      last_wide_q.seq <= rx_arb_hdr.seq;
      last_wide_q.timestamp <= rx_arb_hdr.timestamp;
      last_entry_q <= tail_index;
    end
  end

  // candidate fields come from the ingress, the last header or a fetch
  assign cand_change = decide_done || (decide_q == tail_q);
  assign next_is_tail = decide_next == tail_q;
  assign next_is_last = decide_next == (tail_q - 1'b1);

  // write-header fields of the oldest buffered entry not yet sent
  assign write_index = write_ptr_q[HDRQ_W-1:0];
  assign write_decided = write_ptr_q != decide_q;
  assign write_wanted = write_decided && (kind_q[write_index] == KIND_BUF);
  assign write_skip = write_decided && (kind_q[write_index] != KIND_BUF);
  assign write_advance = write_skip || (write_wide_valid_q && buf_wr_hdr_taken) ||
      (retire && (write_ptr_q == head_q));

  // fetch sequencer, one row a cycle, candidate first
  assign fetch_free = !fetch_busy_q || (fetch_row_q == ROW_TIME);
  assign fetch_start = fetch_free && (cand_fetch_q || write_fetch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_wide_valid_q <= 1'b0;
      cand_fetch_q <= 1'b0;
      write_wide_valid_q <= 1'b0;
      write_fetch_q <= 1'b0;
      write_fetch_busy_q <= 1'b0;
      write_ptr_q <= '0;
      fetch_busy_q <= 1'b0;
      fetch_for_write_q <= 1'b0;
      fetch_row_q <= ROW_SESSION;
      fetch_entry_q <= '0;
      return_valid_q <= 1'b0;
      return_for_write_q <= 1'b0;
      return_row_q <= ROW_SESSION;
    end else begin
      if (cand_change) begin
        cand_wide_valid_q <= next_is_tail ? accept : next_is_last;
        cand_fetch_q <= !next_is_tail && !next_is_last;
      end else if (return_valid_q && !return_for_write_q && (return_row_q == ROW_TIME)) begin
        cand_wide_valid_q <= 1'b1;
      end

      if (write_advance) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        write_wide_valid_q <= 1'b0;
      end else if (write_wanted && !write_wide_valid_q && !write_fetch_busy_q) begin
        if (write_ptr_q == (tail_q - 1'b1)) begin
          write_wide_valid_q <= 1'b1;
        end else begin
          write_fetch_q <= 1'b1;
          write_fetch_busy_q <= 1'b1;
        end
      end else if (return_valid_q && return_for_write_q && (return_row_q == ROW_TIME)) begin
        write_wide_valid_q <= 1'b1;
        write_fetch_busy_q <= 1'b0;
      end

      if (fetch_start) begin
        fetch_busy_q <= 1'b1;
        fetch_for_write_q <= !cand_fetch_q;
        fetch_row_q <= cand_fetch_q ? ROW_SESSION : ROW_SEQ;
        fetch_entry_q <= cand_fetch_q ? decide_index : write_index;
        if (cand_fetch_q) begin
          cand_fetch_q <= 1'b0;
        end else begin
          write_fetch_q <= 1'b0;
        end
      end else if (fetch_busy_q) begin
        fetch_busy_q <= fetch_row_q != ROW_TIME;
        fetch_row_q  <= (fetch_row_q == ROW_SESSION) ? ROW_SEQ : ROW_TIME;
      end
      return_valid_q <= fetch_busy_q;
      return_for_write_q <= fetch_for_write_q;
      return_row_q <= fetch_row_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_change && next_is_tail) begin
      cand_wide_q.session <= rx_arb_hdr.session;
      cand_wide_q.seq <= rx_arb_hdr.seq;
      cand_wide_q.timestamp <= rx_arb_hdr.timestamp;
    end else if (cand_change) begin
      cand_wide_q <= last_wide_q;
    end else if (return_valid_q && !return_for_write_q) begin
      case (return_row_q)
        ROW_SESSION: cand_wide_q.session <= session_t'(hdr_read_data);
        ROW_SEQ: cand_wide_q.seq <= seq_t'(hdr_read_data);
        default: cand_wide_q.timestamp <= hdr_read_data[TS_W-1:0];
      endcase
    end
    if (!write_advance && write_wanted && !write_wide_valid_q && !write_fetch_busy_q) begin
      write_wide_q.seq <= last_wide_q.seq;
      write_wide_q.timestamp <= last_wide_q.timestamp;
    end else if (return_valid_q && return_for_write_q) begin
      if (return_row_q == ROW_SEQ) begin
        write_wide_q.seq <= seq_t'(hdr_read_data);
      end else begin
        write_wide_q.timestamp <= hdr_read_data[TS_W-1:0];
      end
    end
  end

  jfh_ram_1r1w #(
      .DEPTH(HDR_RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_hdr_ram (
      .clk(clk),
      .write(hdr_write),
      .write_addr(hdr_write_addr),
      .write_data(hdr_write_data),
      .write_mask({WORD_W{1'b1}}),
      .read(fetch_busy_q),
      .read_addr({fetch_entry_q, fetch_row_q}),
      .read_data(hdr_read_data)
  );

  assign read_start = read_buffered ? start_q[buf_entry] : start_q[head_index];

  jfh_ram_1r1w #(
      .DEPTH(LB_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk(clk),
      .write(word_write),
      .write_addr(write_addr),
      .write_data(rx_arb_word.data),
      .write_mask({WORD_W{1'b1}}),
      .read(read),
      .read_addr(read_start + LB_ADDR_W'(read_index)),
      .read_data(read_data)
  );

  // pointers and receive state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      decide_q <= '0;
      head_q <= '0;
      alloc_ptr_q <= '0;
      free_ptr_q <= '0;
      recv_active_q <= 1'b0;
      recv_drop_q <= 1'b0;
      recv_entry_q <= '0;
      recv_count_q <= '0;
      ended_q <= '0;
      retry_q <= '0;
      sent_q <= '0;
    end else begin
      if (accept) begin
        tail_q <= tail_q + 1'b1;
        alloc_ptr_q <= alloc_ptr_q + FILL_W'(need_words);
        ended_q[tail_index] <= word_new && word_last;
        retry_q[tail_index] <= 1'b0;
        sent_q[tail_index] <= 1'b0;
      end
      if (decide_done) begin
        decide_q <= decide_q + 1'b1;
      end
      if (decide_defer) begin
        retry_q[decide_index] <= 1'b1;
      end
      if (buf_done) begin
        sent_q[buf_entry] <= 1'b1;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
        free_ptr_q <= free_ptr_q + FILL_W'(alloc_q[head_index]);
      end

      if (word_old) begin
        if (word_write) begin
          recv_count_q <= recv_count_q + 1'b1;
        end
        if (word_last) begin
          recv_active_q <= 1'b0;
          ended_q[recv_entry_q] <= 1'b1;
        end
      end else if (word_skip && rx_arb_word.last) begin
        recv_drop_q <= 1'b0;
      end

      if (accept && !(word_new && word_last)) begin
        recv_active_q <= 1'b1;
        recv_entry_q  <= tail_index;
        recv_count_q  <= AREA_WORDS_W'(word_new && word_write);
      end
      if (drop_hdr && !(rx_arb_word_valid && !recv_active_q && !recv_drop_q && rx_arb_word.last)) begin
        recv_drop_q <= 1'b1;
      end
    end
  end

  // header fields and decision results
  always_ff @(posedge clk) begin
    if (accept) begin
      feed_q[tail_index] <= rx_arb_hdr.feed;
      count_q[tail_index] <= rx_arb_hdr.count;
      area_len_q[tail_index] <= rx_arb_hdr.area_len;
      arrived_q[tail_index] <= arrival;
      recv_feed_q <= rx_arb_hdr.feed;
      recv_seq_q <= rx_arb_hdr.seq;
      start_q[tail_index] <= alloc_ptr_q[LB_ADDR_W-1:0];
      alloc_q[tail_index] <= need_words;
      words_q[tail_index] <= AREA_WORDS_W'(word_new && word_write);
      status_q[tail_index] <= rx_arb_word.status;
    end
    if (word_old) begin
      words_q[recv_entry_q]  <= recv_count_q + AREA_WORDS_W'(word_write);
      status_q[recv_entry_q] <= rx_arb_word.status;
    end
    if (decide_done) begin
      kind_q[decide_index]   <= decide_kind;
      list_q[decide_index]   <= decide_list;
      epoch_q[decide_index]  <= decide_epoch;
      pages_q[decide_index]  <= decide_pages;
      marker_q[decide_index] <= decide_marker;
    end
  end

endmodule
