module jfh_gapbuf_tb;
  import jfh_pkg::*;
  import jfh_gapbuf_tb_pkg::*;

  localparam int QUIET_CYCLES = 8;
  localparam int ERROR_LIMIT = 30;
  localparam int PRESSURE_WINDOW = 3;
  localparam int HOLE_VIEW_LATENCY = 3;

  logic                         clk;
  logic                         rst_n;

  jfh_global_cfg_t              csr_cfg;
  jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg;
  logic            [NFEEDS-1:0] csr_feed_clear;
  jfh_feed_view_t  [NFEEDS-1:0] arb_feed_view;
  logic            [NLANES-1:0] arb_gb_rsv_valid;
  jfh_rsv_req_t    [NLANES-1:0] arb_gb_rsv;
  logic            [NLANES-1:0] gb_arb_rsv_ok;
  logic            [NLANES-1:0] arb_gb_wr_hdr_valid;
  jfh_wr_hdr_t     [NLANES-1:0] arb_gb_wr_hdr;
  logic            [NLANES-1:0] gb_arb_wr_hdr_ready;
  logic            [NLANES-1:0] arb_gb_wr_word_valid;
  jfh_word_t       [NLANES-1:0] arb_gb_wr_word;
  logic            [NLANES-1:0] gb_arb_wr_word_ready;
  logic            [NLANES-1:0] gb_arb_retire_valid;
  jfh_retire_t     [NLANES-1:0] gb_arb_retire;
  logic            [NPAIRS-1:0] gb_arb_drained_valid;
  feed_t           [NPAIRS-1:0] gb_arb_drained_feed;
  seq_t            [NFEEDS-1:0] gb_arb_drain_seq;
  logic            [NFEEDS-1:0] gb_arb_drain_epoch;
  logic            [NLANES-1:0] arb_gb_dset_valid;
  jfh_dset_t       [NLANES-1:0] arb_gb_dset;
  logic                         arb_gb_close_valid;
  jfh_close_t                   arb_gb_close;
  logic            [NFEEDS-1:0] gb_arb_loss_pending;
  logic                         gb_arb_hole_valid;
  jfh_hole_t                    gb_arb_hole;
  logic            [NPAIRS-1:0] gb_arb_pass_valid;
  jfh_pass_t       [NPAIRS-1:0] gb_arb_pass;
  logic            [NPAIRS-1:0] gb_out_hdr_valid;
  jfh_seg_hdr_t    [NPAIRS-1:0] gb_out_hdr;
  logic            [NPAIRS-1:0] out_gb_hdr_ready;
  logic            [NPAIRS-1:0] gb_out_word_valid;
  jfh_word_t       [NPAIRS-1:0] gb_out_word;
  logic            [NPAIRS-1:0] out_gb_word_ready;
  logic            [NFEEDS-1:0] gb_rec_pressure;
  logic            [NFEEDS-1:0] gb_csr_feed_busy;
  logic            [  PAGE_W:0] gb_csr_free_pages;
  logic            [  PAGE_W:0] gb_csr_pool_pages;

  jfh_gapbuf dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_cfg             (csr_cfg),
      .csr_feed_cfg        (csr_feed_cfg),
      .csr_feed_clear      (csr_feed_clear),
      .arb_feed_view       (arb_feed_view),
      .arb_gb_rsv_valid    (arb_gb_rsv_valid),
      .arb_gb_rsv          (arb_gb_rsv),
      .gb_arb_rsv_ok       (gb_arb_rsv_ok),
      .arb_gb_wr_hdr_valid (arb_gb_wr_hdr_valid),
      .arb_gb_wr_hdr       (arb_gb_wr_hdr),
      .gb_arb_wr_hdr_ready (gb_arb_wr_hdr_ready),
      .arb_gb_wr_word_valid(arb_gb_wr_word_valid),
      .arb_gb_wr_word      (arb_gb_wr_word),
      .gb_arb_wr_word_ready(gb_arb_wr_word_ready),
      .gb_arb_retire_valid (gb_arb_retire_valid),
      .gb_arb_retire       (gb_arb_retire),
      .gb_arb_drained_valid(gb_arb_drained_valid),
      .gb_arb_drained_feed (gb_arb_drained_feed),
      .gb_arb_drain_seq    (gb_arb_drain_seq),
      .gb_arb_drain_epoch  (gb_arb_drain_epoch),
      .arb_gb_dset_valid   (arb_gb_dset_valid),
      .arb_gb_dset         (arb_gb_dset),
      .arb_gb_close_valid  (arb_gb_close_valid),
      .arb_gb_close        (arb_gb_close),
      .gb_arb_loss_pending (gb_arb_loss_pending),
      .gb_arb_hole_valid   (gb_arb_hole_valid),
      .gb_arb_hole         (gb_arb_hole),
      .gb_arb_pass_valid   (gb_arb_pass_valid),
      .gb_arb_pass         (gb_arb_pass),
      .gb_out_hdr_valid    (gb_out_hdr_valid),
      .gb_out_hdr          (gb_out_hdr),
      .out_gb_hdr_ready    (out_gb_hdr_ready),
      .gb_out_word_valid   (gb_out_word_valid),
      .gb_out_word         (gb_out_word),
      .out_gb_word_ready   (out_gb_word_ready),
      .gb_rec_pressure     (gb_rec_pressure),
      .gb_csr_feed_busy    (gb_csr_feed_busy),
      .gb_csr_free_pages   (gb_csr_free_pages),
      .gb_csr_pool_pages   (gb_csr_pool_pages)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // test state
  longint cycle;
  int errors;
  string test_name;
  string run_name;
  longint last_drain_activity;
  longint last_retire;

  jfh_gb_feed_ref feed_ref[NFEEDS];
  bit feed_epoch[NFEEDS];
  seq_t feed_frontier[NFEEDS];

  // arb side of the feed view
  bit view_busy[NFEEDS];
  bit view_hole_valid[NFEEDS];
  seq_t view_hole_end[NFEEDS];
  bit view_hole_overflow[NFEEDS];
  bit view_head_locked[NFEEDS];
  longint view_hole_cycle[NFEEDS];
  int hole_reports;

  // pressure and refusals
  longint refusal_cycle[NFEEDS];
  bit refusal_open[NFEEDS];
  bit pressure_open[NFEEDS];
  longint pressure_cycle[NFEEDS];
  int refusals[NFEEDS];
  int grants[NFEEDS];
  longint last_gap_cycle[NFEEDS];

  // lane drivers
  jfh_gb_frame rsv_queue[NLANES][$];
  jfh_gb_frame rsv_current[NLANES];
  jfh_gb_frame rsv_previous[NLANES];
  bit rsv_strict[NLANES];
  bit rsv_expect[NLANES];
  bit rsv_may[NLANES];
  bit list_loose[NFEEDS][LIST_COUNT];
  bit list_was_full[NFEEDS][LIST_COUNT];
  jfh_gb_frame write_queue[NLANES][$];
  jfh_gb_frame write_frame[NLANES];
  int write_phase[NLANES];
  int write_index[NLANES];
  int write_hold[NLANES];
  jfh_gb_frame retire_queue[NLANES][$];
  jfh_gb_frame refused_frames[$];
  int write_gap_percent;
  int port_wait_run[NLANES];
  int port_wait_max[NLANES];
  jfh_dset_t dset_queue[NLANES][$];
  jfh_close_t close_queue[$];

  // drain sinks
  int hdr_ready_percent;
  int word_ready_percent;
  int busy_start_percent;
  int sink_busy[NPAIRS];
  bit sink_in_frame[NPAIRS];
  jfh_gb_frame sink_frame[NPAIRS];
  int sink_index[NPAIRS];
  bit sink_hdr_stall[NPAIRS];
  jfh_seg_hdr_t sink_hdr_prev[NPAIRS];
  bit sink_word_stall[NPAIRS];
  jfh_word_t sink_word_prev[NPAIRS];
  bit idle_run_active[NPAIRS];
  int idle_run[NPAIRS];
  int idle_max[NPAIRS];
  bit measure_idle;
  bit trace;

  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR %0d @%0d: %s", errors, cycle, message);
  endfunction

  function automatic int pair_of_feed(int f);
    return int'(csr_feed_cfg[f].pair);
  endfunction

  function automatic bit floor_active(int f);
    return csr_feed_cfg[f].enable || view_busy[f] || gb_csr_feed_busy[f];
  endfunction

  // An emptied list keeps its last page while a writer or a drain holds it, and frames that
  // join it then start in that page, so until the list has been given back its pages are known
  // only to within one.
  function automatic int used_pages(int f, bit high = 0);
    int loose;
    loose = 0;
    if (high) foreach (list_loose[f][l]) loose += int'(list_loose[f][l]);
    return feed_ref[f].held_pages() + feed_ref[f].reserved_pages + loose;
  endfunction

  function automatic int unused_floor(int f, bit high = 0);
    int floor_pages;
    floor_pages = int'(csr_cfg.floor_pages);
    if (!floor_active(f)) return 0;
    return (used_pages(f, high) < floor_pages) ? floor_pages - used_pages(f, high) : 0;
  endfunction

  function automatic int pool_pages(bit high = 0);
    int pool;
    pool = NPAGES;
    for (int g = 0; g < NFEEDS; g++) pool -= used_pages(g, high) + unused_floor(g, high);
    return pool;
  endfunction

  // one lane of a cycle: the quota sees the pages granted to the feed in lower lanes, the pool
  // sees the growth of every lower lane that passed its quota check; high gives whether the
  // request must be granted, low whether it may be
  function automatic bit reservation_fits(int f, int pages, int earlier, int pool_left,
                                          inout int ahead, input bit high);
    int low_used;
    int high_used;
    int used;
    int quota;
    int floor_pages;
    int growth;
    int lower;
    low_used = used_pages(f, 0) + earlier;
    high_used = used_pages(f, 1) + earlier;
    used = high ? high_used : low_used;
    quota = int'(csr_feed_cfg[f].quota_kib) * 4;
    floor_pages = floor_active(f) ? int'(csr_cfg.floor_pages) : 0;
    growth = ((used + pages > floor_pages) ? used + pages : floor_pages) -
        ((used > floor_pages) ? used : floor_pages);
    lower = ahead;
    if ((high ? low_used : high_used) + pages <= quota) ahead += growth;
    return used + pages <= quota && (growth == 0 || lower + growth <= pool_left);
  endfunction

  function automatic bit pair_has_work(int p);
    for (int f = 0; f < NFEEDS; f++) begin
      if (pair_of_feed(f) == p && feed_ref[f].has_work()) return 1;
    end
    return 0;
  endfunction

  // the arbiter's F: the contiguous run from D through every good frame buffered or on its way
  function automatic seq_t frontier_of(int f);
    jfh_gb_frame known[$];
    seq_t d;
    bit changed;
    jfh_gb_feed_ref r;
    r = feed_ref[f];
    d = r.drain_seq;
    if (seq_before(d, gb_arb_drain_seq[f])) d = gb_arb_drain_seq[f];
    for (int l = 0; l < LIST_COUNT; l++) foreach (r.lists[l][i]) known.push_back(r.lists[l][i]);
    for (int l = 0; l < NLANES; l++) begin
      foreach (rsv_queue[l][i]) known.push_back(rsv_queue[l][i]);
      foreach (write_queue[l][i]) known.push_back(write_queue[l][i]);
      foreach (retire_queue[l][i]) known.push_back(retire_queue[l][i]);
      if (rsv_current[l] != null) known.push_back(rsv_current[l]);
      if (rsv_previous[l] != null) known.push_back(rsv_previous[l]);
      if (write_phase[l] != 0) known.push_back(write_frame[l]);
    end
    do begin
      changed = 1'b0;
      foreach (known[i]) begin
        jfh_gb_frame frame;
        frame = known[i];
        if (frame.feed == f && frame.good && !frame.is_marker() && frame.epoch == r.drain_epoch &&
            seq_at_or_before(
                frame.seq, d
            ) && seq_before(
                d, frame.end_seq()
            )) begin
          d = frame.end_seq();
          changed = 1'b1;
        end
      end
      if (r.loss_pending && d == r.loss_first) begin
        d = r.loss_end;
        changed = 1'b1;
      end
    end while (changed);
    return d;
  endfunction

  // drain header against the reference
  function automatic void check_header(int p, jfh_seg_hdr_t hdr);
    int f;
    int l;
    jfh_gb_frame head;
    jfh_gb_feed_ref r;
    seq_t trim;
    f = int'(hdr.feed);
    r = feed_ref[f];
    last_drain_activity = cycle;
    if (pair_of_feed(f) != p) fail($sformatf("feed %0d drained on pair %0d", f, p));
    void'(r.skip_covered());
    case (hdr.kind)
      SEG_FRAME: begin
        if (r.close_mode != 0) begin
          l = r.lower_head();
          if (l >= 0 && seq_before(r.drain_seq, r.lists[l][0].seq)) begin
            fail($sformatf(
                 "feed %0d frame %0d drained across a discontinuity at D=%0d",
                 f,
                 hdr.seq,
                 r.drain_seq
                 ));
          end
        end else begin
          l = r.ready_head();
        end
        if (l < 0) begin
          fail($sformatf(
               "feed %0d frame seq %0d drained while no list head is ready (D=%0d)",
               f,
               hdr.seq,
               r.drain_seq
               ));
          return;
        end
        head = r.lists[l].pop_front();
        r.popped++;
        r.output_frames++;
        trim = seq_before(head.seq, r.drain_seq) ? r.drain_seq - head.seq : '0;
        if (hdr.seq != head.seq || int'(hdr.count) != head.count ||
            int'(hdr.area_len) != head.area_len || hdr.timestamp != head.timestamp) begin
          fail($sformatf(
               "feed %0d header seq %0d count %0d area %0d, expected %s",
               f,
               hdr.seq,
               hdr.count,
               hdr.area_len,
               head.describe()
               ));
        end
        if (64'(hdr.trim) != 64'(trim)) begin
          fail($sformatf(
               "feed %0d frame %0d trim %0d, expected %0d (D=%0d)",
               f,
               head.seq,
               hdr.trim,
               trim,
               r.drain_seq
               ));
        end
        if (!hdr.buffered) fail($sformatf("feed %0d drained frame without buffered", f));
        if (seq_before(r.drain_seq, head.end_seq())) r.drain_seq = head.end_seq();
        // trimmed messages are passed over in the buffer, so words start at the first kept length
        begin
          int start_word;
          int start_byte;
          head.start_of(int'(trim), start_word, start_byte);
          if (int'(hdr.value[15:0]) != start_word || int'(hdr.value[18:16]) != start_byte) begin
            fail($sformatf(
                 "%s trim %0d starts at word %0d byte %0d, expected word %0d byte %0d",
                 head.describe(),
                 trim,
                 hdr.value[15:0],
                 hdr.value[18:16],
                 start_word,
                 start_byte
                 ));
          end
          sink_index[p] = start_word;
        end
        sink_in_frame[p] = 1'b1;
        sink_frame[p] = head;
      end
      SEG_GAP: begin
        if (r.loss_pending && r.drain_seq == r.loss_first) begin
          if (hdr.seq != r.loss_first || hdr.value != 64'(seq_t'(r.loss_end - r.loss_first))) begin
            fail($sformatf(
                 "feed %0d GAP first %0d count %0d, expected loss %0d count %0d",
                 f,
                 hdr.seq,
                 hdr.value,
                 r.loss_first,
                 r.loss_end - r.loss_first
                 ));
          end
          r.drain_seq = r.loss_end;
          r.loss_pending = 1'b0;
        end else if (r.close_mode != 0 && r.lower_head() >= 0 && seq_before(
                r.drain_seq, r.lists[r.lower_head()][0].seq
            )) begin
          head = r.lists[r.lower_head()][0];
          if (hdr.seq != r.drain_seq || hdr.value != 64'(seq_t'(head.seq - r.drain_seq))) begin
            fail($sformatf(
                 "feed %0d close GAP first %0d count %0d, expected %0d count %0d",
                 f,
                 hdr.seq,
                 hdr.value,
                 r.drain_seq,
                 head.seq - r.drain_seq
                 ));
          end
          r.drain_seq = head.seq;
        end else begin
          fail($sformatf(
               "feed %0d unexpected GAP first %0d count %0d (D=%0d, loss %0d)",
               f,
               hdr.seq,
               hdr.value,
               r.drain_seq,
               r.loss_pending
               ));
        end
        r.gaps++;
        last_gap_cycle[f] = cycle;
      end
      SEG_SES: begin
        if (r.close_mode != 1 || r.old_epoch_left() || r.loss_pending) begin
          fail($sformatf(
               "feed %0d unexpected SES (close %0d, old data %0d)",
               f,
               r.close_mode,
               r.old_epoch_left()
               ));
        end else if (session_t'(hdr.value) != r.close_session) begin
          fail($sformatf("feed %0d SES value %h, expected %h", f, hdr.value, r.close_session));
        end
        r.drain_seq   = seq_t'(1);
        r.drain_epoch = ~r.drain_epoch;
        r.close_mode  = 0;
        r.sessions++;
      end
      default: fail($sformatf("feed %0d drain segment of unknown kind %0d", f, hdr.kind));
    endcase
    if (r.close_mode == 2) begin
      void'(r.skip_covered());
      if (r.entries() == 0) r.close_mode = 0;
    end
  endfunction

  function automatic void check_word(int p, jfh_word_t word);
    jfh_gb_frame frame;
    logic [KEEP_W-1:0] mask;
    bit last_expected;
    last_drain_activity = cycle;
    if (!sink_in_frame[p]) begin
      fail($sformatf("pair %0d drain word outside a frame", p));
      return;
    end
    frame = sink_frame[p];
    mask  = frame.valid_bytes(sink_index[p]);
    for (int b = 0; b < KEEP_W; b++) begin
      if (mask[b] && word.data[b*8+:8] !== frame.data[sink_index[p]][b*8+:8]) begin
        fail($sformatf(
             "%s word %0d byte %0d is %h, expected %h",
             frame.describe(),
             sink_index[p],
             b,
             word.data[b*8+:8],
             frame.data[sink_index[p]][b*8+:8]
             ));
        break;
      end
    end
    last_expected = (sink_index[p] == frame.area_words() - 1);
    if (word.last != last_expected) begin
      fail($sformatf("%s word %0d last=%0d", frame.describe(), sink_index[p], word.last));
    end
    if (word.last) begin
      if (word.status.fcs_error || word.status.framing_error) begin
        fail($sformatf("%s drained with a bad status", frame.describe()));
      end
      if (word.status.end_of_session != frame.end_of_session) begin
        fail($sformatf("%s end_of_session %0d", frame.describe(), word.status.end_of_session));
      end
      sink_in_frame[p] = 1'b0;
    end
    sink_index[p]++;
  endfunction

  function automatic void check_hole_report(jfh_hole_t hole);
    int f;
    int l;
    jfh_gb_feed_ref r;
    f = int'(hole.feed);
    r = feed_ref[f];
    if (view_hole_valid[f] && cycle - view_hole_cycle[f] <= HOLE_VIEW_LATENCY) return;
    void'(r.skip_covered());
    l = r.lower_head();
    if (trace) begin
      $display("@%0d hole report feed %0d [%0d,%0d) D=%0d entries %0d", cycle, f, hole.first,
               hole.last_end, r.drain_seq, r.entries());
    end
    if (view_hole_valid[f] || !view_hole_overflow[f] || view_head_locked[f]) begin
      fail($sformatf("feed %0d hole reported while the view forbids it", f));
    end else if (r.ready_head() >= 0 || r.loss_pending || r.close_mode != 0 || l < 0) begin
      fail($sformatf("feed %0d hole reported with a ready head, a loss or no head", f));
    end else if (hole.first != r.drain_seq || hole.last_end != r.lists[l][0].seq ||
                 hole.epoch != r.drain_epoch) begin
      fail($sformatf(
           "feed %0d hole [%0d,%0d) epoch %0d, expected [%0d,%0d) epoch %0d",
           f,
           hole.first,
           hole.last_end,
           hole.epoch,
           r.drain_seq,
           r.lists[l][0].seq,
           r.drain_epoch
           ));
    end
    hole_reports++;
    view_hole_valid[f] = 1'b1;
    view_hole_end[f]   = hole.last_end;
    view_hole_cycle[f] = cycle;
  endfunction

  // monitors and drivers, in the order outputs, inputs of the ended cycle, next inputs
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (rst_n) begin

      for (int l = 0; l < NLANES; l++) begin
        if (gb_arb_retire_valid[l]) begin
          jfh_gb_frame frame;
          last_retire = cycle;
          if (trace)
            $display(
                "@%0d lane %0d retire feed %0d good %0d",
                cycle,
                l,
                gb_arb_retire[l].feed,
                gb_arb_retire[l].good
            );
          if (retire_queue[l].size() == 0) begin
            fail($sformatf("lane %0d retire without a completed write", l));
          end else begin
            frame = retire_queue[l].pop_front();
            if (int'(gb_arb_retire[l].feed) != frame.feed || gb_arb_retire[l].list != frame.list ||
                gb_arb_retire[l].good != frame.good) begin
              fail($sformatf(
                   "lane %0d retire feed %0d list %0d good %0d, expected %s good %0d",
                   l,
                   gb_arb_retire[l].feed,
                   gb_arb_retire[l].list,
                   gb_arb_retire[l].good,
                   frame.describe(),
                   frame.good
                   ));
            end
            feed_ref[frame.feed].reserved_pages -= frame.pages;
            if (frame.good) feed_ref[frame.feed].join_frame(frame, cycle);
          end
        end
      end

      for (int p = 0; p < NPAIRS; p++) begin
        bit hdr_xfer;
        bit word_xfer;
        bit sink_ready;
        bit work;
        work = sink_in_frame[p] || pair_has_work(p);
        sink_ready = sink_in_frame[p] ? out_gb_word_ready[p] : out_gb_hdr_ready[p];
        hdr_xfer = gb_out_hdr_valid[p] && out_gb_hdr_ready[p];
        word_xfer = gb_out_word_valid[p] && out_gb_word_ready[p];
        if (sink_hdr_stall[p] && (!gb_out_hdr_valid[p] || gb_out_hdr[p] != sink_hdr_prev[p])) begin
          fail($sformatf("pair %0d drain header changed before it was taken", p));
        end
        if (sink_word_stall[p] && (!gb_out_word_valid[p] || gb_out_word[p] != sink_word_prev[p]))
        begin
          fail($sformatf("pair %0d drain word changed before it was taken", p));
        end
        sink_hdr_stall[p]  = gb_out_hdr_valid[p] && !out_gb_hdr_ready[p];
        sink_hdr_prev[p]   = gb_out_hdr[p];
        sink_word_stall[p] = gb_out_word_valid[p] && !out_gb_word_ready[p];
        sink_word_prev[p]  = gb_out_word[p];
        if (trace && hdr_xfer) begin
          $display("@%0d pair %0d hdr kind %0d feed %0d seq %0d count %0d trim %0d value %0d",
                   cycle, p, gb_out_hdr[p].kind, gb_out_hdr[p].feed, gb_out_hdr[p].seq,
                   gb_out_hdr[p].count, gb_out_hdr[p].trim, gb_out_hdr[p].value);
        end
        if (trace && word_xfer)
          $display("@%0d pair %0d word last %0d", cycle, p, gb_out_word[p].last);
        if (hdr_xfer) check_header(p, gb_out_hdr[p]);
        if (word_xfer) check_word(p, gb_out_word[p]);
        if (hdr_xfer || word_xfer) begin
          if (idle_run_active[p] && measure_idle && idle_run[p] > idle_max[p]) begin
            idle_max[p] = idle_run[p];
            if (trace) $display("@%0d pair %0d new idle maximum %0d", cycle, p, idle_run[p]);
          end
          idle_run[p] = 0;
          idle_run_active[p] = sink_in_frame[p] || pair_has_work(p);
        end else if (!work) begin
          idle_run_active[p] = 1'b0;
          idle_run[p] = 0;
        end else if (sink_ready && idle_run_active[p]) begin
          idle_run[p]++;
        end
      end

      for (int p = 0; p < NPAIRS; p++) begin
        if (gb_arb_drained_valid[p]) begin
          int f;
          jfh_gb_feed_ref r;
          f = int'(gb_arb_drained_feed[p]);
          r = feed_ref[f];
          last_drain_activity = cycle;
          if (trace) $display("@%0d pair %0d drained report feed %0d", cycle, p, f);
          if (pair_of_feed(f) != p) fail($sformatf("feed %0d reported drained on pair %0d", f, p));
          r.drained_events++;
          if (r.drained_events > r.popped + r.reachable_entries()) begin
            fail($sformatf(
                 "feed %0d drained report %0d before the drain reached the entry (D=%0d)",
                 f,
                 r.drained_events,
                 r.drain_seq
                 ));
          end
        end
      end

      if (gb_arb_hole_valid) check_hole_report(gb_arb_hole);

      for (int f = 0; f < NFEEDS; f++) begin
        jfh_gb_feed_ref r;
        r = feed_ref[f];
        if (r.loss_pending && cycle > r.loss_cycle + 1 && !gb_arb_loss_pending[f]) begin
          fail($sformatf("feed %0d loss pending low before its GAP", f));
        end
        if (!r.loss_pending && cycle > last_gap_cycle[f] + 1 && cycle > r.loss_cycle + 1 &&
            gb_arb_loss_pending[f]) begin
          fail($sformatf("feed %0d loss pending high with no loss open", f));
        end
      end

      // lists that have emptied, until their last page has surely been given back
      for (int f = 0; f < NFEEDS; f++) begin
        for (int l = 0; l < LIST_COUNT; l++) begin
          if (feed_ref[f].lists[l].size() != 0) begin
            list_was_full[f][l] = 1'b1;
          end else begin
            if (list_was_full[f][l]) list_loose[f][l] = 1'b1;
            list_was_full[f][l] = 1'b0;
            if (!writes_of_feed(f, 0) && cycle - last_drain_activity > QUIET_CYCLES) begin
              list_loose[f][l] = 1'b0;
            end
          end
        end
      end

      // reservation answers
      for (int l = 0; l < NLANES; l++) begin
        if (rsv_previous[l] != null) begin
          jfh_gb_frame frame;
          frame = rsv_previous[l];
          if (gb_arb_rsv_ok[l]) begin
            if (!rsv_may[l] && (rsv_strict[l] || used_pages(
                    frame.feed
                ) > int'(csr_feed_cfg[frame.feed].quota_kib) * 4)) begin
              fail($sformatf(
                   "lane %0d granted %0d pages beyond quota or pool: %s",
                   l,
                   frame.pages,
                   frame.describe()
                   ));
            end
            grants[frame.feed]++;
            write_queue[l].push_back(frame);
          end else begin
            feed_ref[frame.feed].reserved_pages -= frame.pages;
            if (rsv_expect[l] && rsv_strict[l]) begin
              fail($sformatf(
                   "lane %0d refused %0d pages within quota and pool: %s (used %0d pool %0d)",
                   l,
                   frame.pages,
                   frame.describe(),
                   used_pages(
                       frame.feed
                   ),
                   pool_pages()
                   ));
            end
            refusals[frame.feed]++;
            refusal_cycle[frame.feed] = cycle;
            refusal_open[frame.feed]  = 1'b1;
            refused_frames.push_back(frame);
          end
        end
        rsv_previous[l] = null;
      end

      // pressure and refusal pair up within a few cycles, in either order
      for (int f = 0; f < NFEEDS; f++) begin
        if (gb_rec_pressure[f]) begin
          if (refusal_open[f]) refusal_open[f] = 1'b0;
          else if (cycle - refusal_cycle[f] > PRESSURE_WINDOW) begin
            pressure_open[f]  = 1'b1;
            pressure_cycle[f] = cycle;
          end
        end
        if (refusal_open[f] && pressure_open[f]) begin
          refusal_open[f]  = 1'b0;
          pressure_open[f] = 1'b0;
        end
        if (pressure_open[f] && cycle - pressure_cycle[f] > PRESSURE_WINDOW) begin
          fail($sformatf("feed %0d pressure without a refusal", f));
          pressure_open[f] = 1'b0;
        end
        if (refusal_open[f] && cycle - refusal_cycle[f] > PRESSURE_WINDOW) begin
          fail($sformatf("feed %0d refusal without pressure", f));
          refusal_open[f] = 1'b0;
        end
      end

      // reservations presented in the ended cycle, decided together
      begin
        int earlier_must[NFEEDS];
        int earlier_may [NFEEDS];
        int pool_must;
        int pool_may;
        int ahead_must;
        int ahead_may;
        pool_must  = pool_pages(1);
        pool_may   = pool_pages(0);
        ahead_must = 0;
        ahead_may  = 0;
        foreach (earlier_must[f]) earlier_must[f] = 0;
        foreach (earlier_may[f]) earlier_may[f] = 0;
        for (int l = 0; l < NLANES; l++) begin
          if (rsv_current[l] != null) begin
            jfh_gb_frame frame;
            frame = rsv_current[l];
            rsv_expect[l] = reservation_fits(frame.feed, frame.pages, earlier_must[frame.feed],
                                             pool_must, ahead_must, 1);
            rsv_may[l] = reservation_fits(frame.feed, frame.pages, earlier_may[frame.feed],
                                          pool_may, ahead_may, 0);
            rsv_strict[l] = (cycle - last_drain_activity > QUIET_CYCLES) && (last_retire != cycle);
            if (rsv_may[l]) earlier_must[frame.feed] += frame.pages;
            if (rsv_expect[l]) earlier_may[frame.feed] += frame.pages;
          end
        end
        for (int l = 0; l < NLANES; l++) begin
          if (rsv_current[l] != null) begin
            jfh_gb_frame frame;
            frame = rsv_current[l];
            feed_ref[frame.feed].reserved_pages += frame.pages;
            if (trace) begin
              $display("@%0d lane %0d reserve %s: held %0d reserved %0d expect %0d strict %0d",
                       cycle, l, frame.describe(), feed_ref[frame.feed].held_pages(),
                       feed_ref[frame.feed].reserved_pages, rsv_expect[l], rsv_strict[l]);
            end
            rsv_previous[l] = frame;
            rsv_current[l]  = null;
          end
        end
      end

      // write ports
      for (int l = 0; l < NLANES; l++) begin
        bit waiting;
        waiting = (arb_gb_wr_hdr_valid[l] && !gb_arb_wr_hdr_ready[l]) ||
            (arb_gb_wr_word_valid[l] && !gb_arb_wr_word_ready[l]);
        if (waiting) begin
          port_wait_run[l]++;
          if (port_wait_run[l] > port_wait_max[l]) port_wait_max[l] = port_wait_run[l];
        end else begin
          port_wait_run[l] = 0;
        end
        if (arb_gb_wr_hdr_valid[l] && gb_arb_wr_hdr_ready[l]) begin
          if (write_frame[l].is_marker()) begin
            retire_queue[l].push_back(write_frame[l]);
            write_phase[l] = 0;
          end else begin
            write_phase[l] = 2;
            write_index[l] = 0;
            write_hold[l]  = 0;
          end
        end
        if (arb_gb_wr_word_valid[l] && gb_arb_wr_word_ready[l]) begin
          write_index[l]++;
          if (write_index[l] == write_frame[l].words_to_send) begin
            retire_queue[l].push_back(write_frame[l]);
            write_phase[l] = 0;
          end
        end
      end

      for (int l = 0; l < NLANES; l++) begin
        if (arb_gb_dset_valid[l]) begin
          jfh_gb_feed_ref r;
          r = feed_ref[arb_gb_dset[l].feed];
          r.drain_seq = arb_gb_dset[l].seq;
          r.drain_epoch = arb_gb_dset[l].epoch;
          r.drain_known = 1'b1;
        end
      end

      if (arb_gb_close_valid) begin
        jfh_gb_feed_ref r;
        r = feed_ref[arb_gb_close.feed];
        case (arb_gb_close.kind)
          CLOSE_LOSS: begin
            r.loss_pending = 1'b1;
            r.loss_first = arb_gb_close.first;
            r.loss_end = arb_gb_close.last_end;
            r.loss_cycle = cycle;
          end
          CLOSE_EPOCH: begin
            r.close_mode = 1;
            r.close_session = arb_gb_close.session;
          end
          default: begin
            r.close_mode = 2;
            void'(r.skip_covered());
            if (r.entries() == 0) r.close_mode = 0;
          end
        endcase
      end

      // next reservations
      for (int l = 0; l < NLANES; l++) begin
        if (rsv_queue[l].size() != 0) begin
          jfh_gb_frame frame;
          frame = rsv_queue[l].pop_front();
          rsv_current[l] = frame;
          arb_gb_rsv_valid[l] <= 1'b1;
          arb_gb_rsv[l].feed  <= feed_t'(frame.feed);
          arb_gb_rsv[l].pages <= frame.pages[RSV_W-1:0];
        end else begin
          arb_gb_rsv_valid[l] <= 1'b0;
        end
      end

      // next write port beats
      for (int l = 0; l < NLANES; l++) begin
        if (write_phase[l] == 0 && write_queue[l].size() != 0) begin
          jfh_gb_frame frame;
          frame = write_queue[l].pop_front();
          write_frame[l] = frame;
          write_phase[l] = 1;
        end
        if (write_phase[l] == 1) begin
          arb_gb_wr_hdr_valid[l] <= 1'b1;
          arb_gb_wr_hdr[l].feed <= feed_t'(write_frame[l].feed);
          arb_gb_wr_hdr[l].list <= write_frame[l].list;
          arb_gb_wr_hdr[l].epoch <= write_frame[l].epoch;
          arb_gb_wr_hdr[l].seq <= write_frame[l].seq;
          arb_gb_wr_hdr[l].count <= COUNT_W'(write_frame[l].count);
          arb_gb_wr_hdr[l].area_len <= AREA_LEN_W'(write_frame[l].area_len);
          arb_gb_wr_hdr[l].timestamp <= write_frame[l].timestamp;
          arb_gb_wr_hdr[l].pages <= write_frame[l].pages[RSV_W-1:0];
          arb_gb_wr_hdr[l].aborted <= write_frame[l].is_marker() && !write_frame[l].good;
        end else begin
          arb_gb_wr_hdr_valid[l] <= 1'b0;
        end
        if (write_phase[l] == 2) begin
          bit keep;
          bit last;
          last = (write_index[l] == write_frame[l].words_to_send - 1);
          keep = arb_gb_wr_word_valid[l] && !gb_arb_wr_word_ready[l];
          if (!keep) begin
            if (last && write_hold[l] < write_frame[l].last_delay) begin
              write_hold[l]++;
              arb_gb_wr_word_valid[l] <= 1'b0;
            end else if ($urandom_range(99) < write_gap_percent) begin
              arb_gb_wr_word_valid[l] <= 1'b0;
            end else begin
              arb_gb_wr_word_valid[l] <= 1'b1;
              arb_gb_wr_word[l].data <= write_frame[l].data[write_index[l]];
              arb_gb_wr_word[l].last <= last;
              arb_gb_wr_word[l].status.fcs_error <= last && !write_frame[l].good &&
                  write_frame[l].fcs_error;
              arb_gb_wr_word[l].status.framing_error <= last && !write_frame[l].good &&
                  !write_frame[l].fcs_error;
              arb_gb_wr_word[l].status.end_of_session <= last && write_frame[l].end_of_session;
            end
          end
        end else begin
          arb_gb_wr_word_valid[l] <= 1'b0;
        end
      end

      for (int l = 0; l < NLANES; l++) begin
        if (dset_queue[l].size() != 0) begin
          arb_gb_dset_valid[l] <= 1'b1;
          arb_gb_dset[l] <= dset_queue[l].pop_front();
        end else begin
          arb_gb_dset_valid[l] <= 1'b0;
        end
      end

      if (close_queue.size() != 0) begin
        arb_gb_close_valid <= 1'b1;
        arb_gb_close <= close_queue.pop_front();
      end else begin
        arb_gb_close_valid <= 1'b0;
      end

      // next drain sink readiness
      for (int p = 0; p < NPAIRS; p++) begin
        if (sink_busy[p] > 0) sink_busy[p]--;
        else if (!sink_in_frame[p] && $urandom_range(99) < busy_start_percent) begin
          sink_busy[p] = $urandom_range(40, 1);
        end
        out_gb_hdr_ready[p] <= !sink_in_frame[p] && sink_busy[p] == 0 && $urandom_range(
            99
        ) < hdr_ready_percent;
        out_gb_word_ready[p] <= sink_in_frame[p] && $urandom_range(99) < word_ready_percent;
      end

      for (int f = 0; f < NFEEDS; f++) begin
        arb_feed_view[f].enabled <= csr_feed_cfg[f].enable;
        arb_feed_view[f].busy <= view_busy[f];
        arb_feed_view[f].started <= feed_ref[f].drain_known;
        arb_feed_view[f].epoch <= feed_epoch[f];
        if (cycle % 4 == 0 || seq_before(
                feed_frontier[f], gb_arb_drain_seq[f]
            ) || seq_before(
                feed_frontier[f], feed_ref[f].drain_seq
            )) begin
          feed_frontier[f] = frontier_of(f);
        end
        arb_feed_view[f].frontier <= feed_frontier[f];
        arb_feed_view[f].expected <= feed_frontier[f];
        arb_feed_view[f].hole_valid <= view_hole_valid[f];
        arb_feed_view[f].hole_end <= view_hole_end[f];
        arb_feed_view[f].gap_hi <= view_hole_end[f];
        arb_feed_view[f].hole_overflow <= view_hole_overflow[f];
        arb_feed_view[f].head_locked <= view_head_locked[f];
      end
    end else begin
      arb_gb_rsv_valid <= '0;
      arb_gb_wr_hdr_valid <= '0;
      arb_gb_wr_word_valid <= '0;
      arb_gb_dset_valid <= '0;
      arb_gb_close_valid <= 1'b0;
      out_gb_hdr_ready <= '0;
      out_gb_word_ready <= '0;
    end
  end

  // helpers for the tests
  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic enable_feed(int f, int pair, int quota_kib);
    csr_feed_cfg[f].enable <= 1'b1;
    csr_feed_cfg[f].pair <= pair_t'(pair);
    csr_feed_cfg[f].quota_kib <= QUOTA_KIB_W'(quota_kib);
    csr_feed_cfg[f].group <= 32'hEF0A_0400 + 32'(f);
    csr_feed_cfg[f].port <= 16'd31000 + 16'(f);
    csr_feed_clear[f] <= 1'b1;
    tick();
    csr_feed_clear[f] <= 1'b0;
    feed_ref[f].clear();
    feed_epoch[f] = 1'b0;
    feed_frontier[f] = '0;
    view_hole_valid[f] = 1'b0;
    view_hole_overflow[f] = 1'b0;
    view_head_locked[f] = 1'b0;
    view_busy[f] = 1'b0;
  endtask

  function automatic jfh_gb_frame make_frame(int f, jfh_list_e list, seq_t seq, int count,
                                             int area_len = -1);
    jfh_gb_frame frame;
    frame = new();
    frame.feed = f;
    frame.list = list;
    frame.epoch = feed_epoch[f];
    frame.seq = seq;
    frame.count = count;
    if (count == 0) frame.area_len = 0;
    else if (area_len < 0) frame.area_len = count * 2 + count * $urandom_range(12, 1);
    else frame.area_len = area_len;
    frame.good = 1'b1;
    frame.fcs_error = 1'b0;
    frame.end_of_session = 1'b0;
    frame.last_delay = 0;
    frame.lane = (list == LIST_FILL) ? REC_LANE : pair_of_feed(f);
    frame.fill_random();
    return frame;
  endfunction

  function automatic void make_bad(jfh_gb_frame frame, bit truncate);
    frame.good = 1'b0;
    frame.fcs_error = !truncate;
    if (truncate && frame.words_to_send > 1) begin
      frame.words_to_send = $urandom_range(frame.words_to_send - 1, 1);
    end
  endfunction

  task automatic send(jfh_gb_frame frame, int lane = -1);
    if (lane >= 0) frame.lane = lane;
    rsv_queue[frame.lane].push_back(frame);
  endtask

  task automatic dset(int f, seq_t seq, int lane = -1);
    jfh_dset_t value;
    value.feed  = feed_t'(f);
    value.epoch = feed_epoch[f];
    value.seq   = seq;
    dset_queue[(lane<0)?pair_of_feed(f) : lane].push_back(value);
  endtask

  task automatic close(jfh_close_kind_e kind, int f, seq_t first = '0, seq_t last_end = '0,
                       session_t session = '0);
    jfh_close_t value;
    value = '0;
    value.kind = kind;
    value.feed = feed_t'(f);
    value.epoch = feed_epoch[f];
    value.first = first;
    value.last_end = last_end;
    value.session = session;
    close_queue.push_back(value);
  endtask

  function automatic bit writes_idle();
    for (int l = 0; l < NLANES; l++) begin
      if (rsv_queue[l].size() != 0 || rsv_current[l] != null || rsv_previous[l] != null ||
          write_queue[l].size() != 0 || write_phase[l] != 0 || retire_queue[l].size() != 0 ||
          dset_queue[l].size() != 0) begin
        return 0;
      end
    end
    return close_queue.size() == 0;
  endfunction

  function automatic bit drain_idle();
    for (int p = 0; p < NPAIRS; p++) if (sink_in_frame[p]) return 0;
    for (int f = 0; f < NFEEDS; f++) begin
      void'(feed_ref[f].skip_covered());
      if (feed_ref[f].entries() != 0 || feed_ref[f].loss_pending || feed_ref[f].close_mode != 0)
        return 0;
    end
    return 1;
  endfunction

  task automatic wait_written(int limit = 20000);
    int n;
    n = 0;
    while (!writes_idle() && n < limit) begin
      tick();
      n++;
    end
    if (!writes_idle()) fail("writes did not retire in time");
    tick(QUIET_CYCLES + 2);
  endtask

  task automatic wait_drained(int limit = 50000);
    int n;
    n = 0;
    while (!(writes_idle() && drain_idle()) && n < limit) begin
      tick();
      n++;
    end
    if (!(writes_idle() && drain_idle())) begin
      for (int f = 0; f < NFEEDS; f++) begin
        if (feed_ref[f].entries() != 0 || feed_ref[f].loss_pending || feed_ref[f].close_mode != 0)
        begin
          fail($sformatf(
               "feed %0d not drained: %0d entries, D=%0d, loss %0d, close %0d",
               f,
               feed_ref[f].entries(),
               feed_ref[f].drain_seq,
               feed_ref[f].loss_pending,
               feed_ref[f].close_mode
               ));
        end
      end
      if (!writes_idle()) fail("writes not finished");
    end
    tick(20);
  endtask

  // reset in mid-traffic drops every frame and list the bench knows of
  task automatic reset_block(int cycles);
    rst_n <= 1'b0;
    tick(cycles);
    for (int l = 0; l < NLANES; l++) begin
      rsv_queue[l].delete();
      rsv_current[l]  = null;
      rsv_previous[l] = null;
      write_queue[l].delete();
      write_phase[l] = 0;
      retire_queue[l].delete();
      dset_queue[l].delete();
    end
    close_queue.delete();
    refused_frames.delete();
    for (int p = 0; p < NPAIRS; p++) begin
      sink_in_frame[p]   = 1'b0;
      sink_hdr_stall[p]  = 1'b0;
      sink_word_stall[p] = 1'b0;
      idle_run_active[p] = 1'b0;
    end
    for (int f = 0; f < NFEEDS; f++) begin
      feed_ref[f].clear();
      refusal_open[f]  = 1'b0;
      pressure_open[f] = 1'b0;
      csr_feed_cfg[f].enable <= 1'b0;
      view_busy[f] = 1'b0;
      view_hole_valid[f] = 1'b0;
      view_hole_overflow[f] = 1'b0;
      view_head_locked[f] = 1'b0;
    end
    rst_n <= 1'b1;
  endtask

  // quiescent state: D exported, lists empty, every page back
  task automatic checkpoint(string where);
    int floors;
    floors = 0;
    for (int f = 0; f < NFEEDS; f++) begin
      jfh_gb_feed_ref r;
      r = feed_ref[f];
      if (floor_active(f)) floors += int'(csr_cfg.floor_pages);
      if (!csr_feed_cfg[f].enable && !view_busy[f]) continue;
      if (r.drain_known && (gb_arb_drain_seq[f] != r.drain_seq ||
                            gb_arb_drain_epoch[f] != r.drain_epoch)) begin
        fail($sformatf(
             "%s: feed %0d D=%0d epoch %0d, expected %0d epoch %0d",
             where,
             f,
             gb_arb_drain_seq[f],
             gb_arb_drain_epoch[f],
             r.drain_seq,
             r.drain_epoch
             ));
      end
      if (gb_csr_feed_busy[f] != (r.entries() != 0)) begin
        fail($sformatf(
             "%s: feed %0d busy %0d with %0d entries", where, f, gb_csr_feed_busy[f], r.entries()));
      end
      if (r.drained_events != r.popped || r.popped + r.entries() != r.joined) begin
        fail($sformatf(
             "%s: feed %0d drained reports %0d, left %0d, joined %0d",
             where,
             f,
             r.drained_events,
             r.popped,
             r.joined
             ));
      end
    end
    if (drain_idle()) begin
      if (int'(gb_csr_free_pages) != NPAGES) begin
        fail($sformatf("%s: %0d free pages, expected %0d", where, gb_csr_free_pages, NPAGES));
      end
      if (int'(gb_csr_pool_pages) != NPAGES - floors) begin
        fail($sformatf("%s: %0d pool pages, expected %0d", where, gb_csr_pool_pages, NPAGES - floors
             ));
      end
    end
  endtask

  task automatic hold_sinks(bit hold);
    hdr_ready_percent  = hold ? 0 : 100;
    word_ready_percent = hold ? 0 : 100;
    busy_start_percent = 0;
  endtask

  function automatic seq_t seq_base();
    return (SEQ_W == 8) ? seq_t'(0) : seq_t'(1000);
  endfunction

  `include "jfh_gapbuf_tests.svh"

  initial begin
    int seed;
    cycle = 0;
    errors = 0;
    hole_reports = 0;
    last_drain_activity = 0;
    last_retire = 0;
    list_loose = '{default: 0};
    list_was_full = '{default: 0};
    write_gap_percent = 10;
    hdr_ready_percent = 70;
    word_ready_percent = 80;
    busy_start_percent = 2;
    measure_idle = 1'b0;
    for (int f = 0; f < NFEEDS; f++) begin
      feed_ref[f] = new();
      feed_frontier[f] = '0;
      refusal_open[f] = 1'b0;
      pressure_open[f] = 1'b0;
      pressure_cycle[f] = -100;
      refusal_cycle[f] = -100;
      last_gap_cycle[f] = -100;
      view_hole_cycle[f] = -100;
      refusals[f] = 0;
      grants[f] = 0;
    end
    for (int l = 0; l < NLANES; l++) begin
      rsv_current[l]   = null;
      rsv_previous[l]  = null;
      write_phase[l]   = 0;
      port_wait_run[l] = 0;
      port_wait_max[l] = 0;
    end
    for (int p = 0; p < NPAIRS; p++) begin
      sink_busy[p] = 0;
      sink_in_frame[p] = 1'b0;
      sink_hdr_stall[p] = 1'b0;
      sink_word_stall[p] = 1'b0;
      idle_run_active[p] = 1'b0;
      idle_run[p] = 0;
      idle_max[p] = 0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("NAME=%s", run_name)) run_name = {"gapbuf_", test_name};
    void'($urandom(seed));

    csr_cfg = '0;
    csr_feed_cfg = '0;
    csr_feed_clear = '0;
    arb_feed_view = '0;
    arb_gb_rsv_valid = '0;
    arb_gb_rsv = '0;
    arb_gb_wr_hdr_valid = '0;
    arb_gb_wr_hdr = '0;
    arb_gb_wr_word_valid = '0;
    arb_gb_wr_word = '0;
    arb_gb_dset_valid = '0;
    arb_gb_dset = '0;
    arb_gb_close_valid = 1'b0;
    arb_gb_close = '0;
    out_gb_hdr_ready = '0;
    out_gb_word_ready = '0;

    rst_n = 1'b0;
    tick(5);
    rst_n = 1'b1;
    tick(3);
    if (int'(gb_csr_free_pages) != NPAGES) begin
      fail($sformatf("%0d free pages after reset", gb_csr_free_pages));
    end

    run_test(test_name);

    for (int p = 0; p < NPAIRS; p++) begin
      $display("measure %s: pair %0d drain idle max %0d cycles", test_name, p, idle_max[p]);
    end
    for (int l = 0; l < NLANES; l++) begin
      $display("measure %s: lane %0d write ready-low max %0d cycles", test_name, l,
               port_wait_max[l]);
    end
    if (errors == 0) $display("PASS %s", run_name);
    else $display("FAIL %s (%0d errors)", run_name, errors);
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("CYCLES=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    $display("ERROR: cycle limit reached");
    $display("FAIL %s (timeout)", run_name);
    $finish;
  end

endmodule
