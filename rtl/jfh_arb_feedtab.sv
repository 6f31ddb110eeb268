module jfh_arb_feedtab
  import jfh_pkg::*;
  import jfh_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg,
    input logic          [NFEEDS-1:0] csr_feed_clear,

    input logic            [NLANES-1:0] lane_tab_update_valid_s3,
    input feed_t           [NLANES-1:0] lane_tab_update_feed_s3,
    input jfh_arb_update_t [NLANES-1:0] lane_tab_update_s3,
    input logic            [   NRX-1:0] lane_tab_read_valid,
    input feed_t           [   NRX-1:0] lane_tab_read_feed,
    input logic            [NLANES-1:0] lane_tab_valid_s2,
    input feed_t           [NLANES-1:0] lane_tab_feed_s2,
    input logic            [NLANES-1:0] lane_tab_valid_s3,
    input feed_t           [NLANES-1:0] lane_tab_feed_s3,
    input logic            [   NRX-1:0] lane_tab_end_valid,
    input jfh_arb_end_t    [   NRX-1:0] lane_tab_end,
    input logic            [   NRX-1:0] lane_tab_done_valid,
    input jfh_arb_end_t    [   NRX-1:0] lane_tab_done,

    output jfh_arb_feed_t [NFEEDS-1:0] tab_lane_state,
    output logic          [NFEEDS-1:0] tab_lane_dirty,
    output logic          [NFEEDS-1:0] tab_lane_close_pending,

    input  logic        [NLANES-1:0] gb_arb_retire_valid,
    input  jfh_retire_t [NLANES-1:0] gb_arb_retire,
    input  logic        [NPAIRS-1:0] gb_arb_drained_valid,
    input  feed_t       [NPAIRS-1:0] gb_arb_drained_feed,
    input  seq_t        [NFEEDS-1:0] gb_arb_drain_seq,
    input  logic        [NFEEDS-1:0] gb_arb_drain_epoch,
    output logic        [NLANES-1:0] arb_gb_dset_valid,
    output jfh_dset_t   [NLANES-1:0] arb_gb_dset,
    output logic                     arb_gb_close_valid,
    output jfh_close_t               arb_gb_close,
    input  logic        [NFEEDS-1:0] gb_arb_loss_pending,
    input  logic                     gb_arb_hole_valid,
    input  jfh_hole_t                gb_arb_hole,
    input  logic        [NPAIRS-1:0] gb_arb_pass_valid,
    input  jfh_pass_t   [NPAIRS-1:0] gb_arb_pass,

    output jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    output jfh_hole_evt_t  [NFEEDS-1:0] arb_rec_hole_evt,
    input  logic                        rec_arb_loss_valid,
    input  jfh_loss_t                   rec_arb_loss,
    output logic                        arb_rec_loss_ready
);

  jfh_arb_feed_t [NFEEDS-1:0] state;
  logic [NFEEDS-1:0] written;
  logic [NFEEDS-1:0] dirty_q;
  seq_t [NFEEDS-1:0] frontier;
  seq_t [NFEEDS-1:0] hole_end;
  logic [NFEEDS-1:0] epoch_pending;
  logic [NFEEDS-1:0] epoch_joined;
  logic [NFEEDS-1:0] epoch_ready;
  logic [NFEEDS-1:0] disable_pending;
  logic [NFEEDS-1:0] epoch_grant;
  logic [NFEEDS-1:0] disable_grant;
  logic [NFEEDS-1:0] loss_take;
  logic [NFEEDS-1:0] loss_match;
  logic [NFEEDS-1:0] report_pending;
  logic [NFEEDS-1:0] update_valid;
  jfh_arb_update_t [NFEEDS-1:0] update;
  logic [NFEEDS-1:0][LANE_W:0] drained;
  logic [NFEEDS-1:0][LANE_W:0] retire_bad;
  logic [NFEEDS-1:0][LANE_W:0] retire_fill;
  logic [NFEEDS-1:0][LANE_W:0] retire_all;
  logic [NFEEDS-1:0] update_dset_valid;
  jfh_dset_t [NFEEDS-1:0] update_dset;
  logic [NFEEDS-1:0] end_dset_valid;
  logic [NFEEDS-1:0][LANE_W-1:0] end_dset_lane;
  jfh_dset_t [NFEEDS-1:0] end_dset;

  // route the writes of every lane to its feed
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      update_valid[f] = 1'b0;
      update[f] = '0;
      drained[f] = '0;
      retire_bad[f] = '0;
      retire_fill[f] = '0;
      retire_all[f] = '0;
      for (int l = 0; l < NLANES; l++) begin
        if (lane_tab_update_valid_s3[l] && (lane_tab_update_feed_s3[l] == feed_t'(f))) begin
          update_valid[f] = 1'b1;
          update[f] = lane_tab_update_s3[l];
        end
        if (gb_arb_retire_valid[l] && (gb_arb_retire[l].feed == feed_t'(f))) begin
          retire_bad[f]  = retire_bad[f] + (LANE_W + 1)'(!gb_arb_retire[l].good);
          retire_fill[f] = retire_fill[f] + (LANE_W + 1)'(gb_arb_retire[l].list == LIST_FILL);
          retire_all[f]  = retire_all[f] + 1'b1;
        end
      end
      for (int p = 0; p < NPAIRS; p++) begin
        if (gb_arb_drained_valid[p] && (gb_arb_drained_feed[p] == feed_t'(f))) begin
          drained[f] = drained[f] + 1'b1;
        end
      end
    end
  end

  // loss close in flight to jfh_gapbuf
  logic loss_close_valid_q;
  jfh_close_t loss_close_q;
  logic loss_late_valid_q;
  feed_t loss_late_feed_q;
  logic [NFEEDS-1:0] loss_sent;
  always_comb begin
    loss_sent = '0;
    loss_sent[loss_close_q.feed] = loss_close_valid_q;
  end

  // a declared loss is decided like a frame, after the feed's decisions in flight and its fill
  // A line that has read the feed table for a frame of the feed blocks the loss, because its
  // decision may fire in this cycle. This keeps the header's admission off the loss path.
  logic  loss_busy;
  logic  loss_apply;
  feed_t loss_feed;
  assign loss_feed = rec_arb_loss.feed;
  always_comb begin
    loss_busy = state[loss_feed].head.valid || gb_arb_loss_pending[loss_feed] ||
        loss_sent[loss_feed] || epoch_pending[loss_feed] || update_valid[loss_feed] ||
        report_pending[loss_feed] ||
        (gb_arb_drain_epoch[loss_feed] != state[loss_feed].epoch);
    for (int i = 0; i < NRX; i++) begin
      if (lane_tab_read_valid[i] && (lane_tab_read_feed[i] == loss_feed)) begin
        loss_busy = 1'b1;
      end
    end
    for (int l = 0; l < NLANES; l++) begin
      if ((lane_tab_valid_s2[l] && (lane_tab_feed_s2[l] == loss_feed)) ||
          (lane_tab_valid_s3[l] && (lane_tab_feed_s3[l] == loss_feed))) begin
        loss_busy = 1'b1;
      end
    end
  end
  assign arb_rec_loss_ready = !loss_busy;
  assign loss_apply = rec_arb_loss_valid && !loss_busy && loss_match[loss_feed];

  // decisions in flight per feed
  logic [NFEEDS-1:0] decide_busy;
  logic [NFEEDS-1:0] read_busy;
  logic [NFEEDS-1:0] write_busy;
  logic [NFEEDS-1:0] stage2_busy;
  logic [NFEEDS-1:0] stage3_busy;
  always_comb begin
    read_busy   = '0;
    stage2_busy = '0;
    stage3_busy = '0;
    for (int i = 0; i < NRX; i++) begin
      if (lane_tab_read_valid[i]) begin
        read_busy[lane_tab_read_feed[i]] = 1'b1;
      end
    end
    for (int l = 0; l < NLANES; l++) begin
      if (lane_tab_valid_s2[l]) begin
        stage2_busy[lane_tab_feed_s2[l]] = 1'b1;
      end
      if (lane_tab_valid_s3[l]) begin
        stage3_busy[lane_tab_feed_s3[l]] = 1'b1;
      end
    end
  end

  assign decide_busy = read_busy | stage2_busy;
  assign write_busy  = stage2_busy | stage3_busy;

  // kept holes, captured until a session change or disable is pending
  // The close carries them as loss ranges, because a hole that a refused frame revealed has no
  // buffered frame behind it to end its GAP. An empty range means no such committed hole.
  seq_t [NFEEDS-1:0] close_first_q;
  seq_t [NFEEDS-1:0] close_end_q;
  seq_t [NFEEDS-1:0] close_next_first_q;
  seq_t [NFEEDS-1:0] close_next_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_first_q <= '0;
      close_end_q <= '0;
      close_next_first_q <= '0;
      close_next_end_q <= '0;
    end else begin
      for (int f = 0; f < NFEEDS; f++) begin
        if (!epoch_pending[f] && !disable_pending[f]) begin
          logic [HOLE_COUNT_W-1:0] committed;
          logic [  HOLE_PTR_W-1:0] next;
          committed = state[f].hole_count -
              HOLE_COUNT_W'(state[f].tail.valid && state[f].tail.pushed);
          next = (state[f].hole_head == HOLE_PTR_W'(HOLE_DEPTH - 1)) ? '0 :
              HOLE_PTR_W'(state[f].hole_head + 1'b1);
          close_first_q[f] <= frontier[f];
          close_end_q[f] <= (committed != '0) ? hole_end[f] : frontier[f];
          close_next_first_q[f] <= state[f].holes[next].first;
          close_next_end_q[f] <= (committed > HOLE_COUNT_W'(1)) ? state[f].holes[next].last_end :
              state[f].holes[next].first;
        end
      end
    end
  end

  // A close waits until the feed's last loss range has gone out, as the drain keeps two. The
  // pending flags are registered to keep jfh_gapbuf off the close's path, and the two cycles of
  // a loss close before its flag shows are covered by the close register and its late copy.
  logic [NFEEDS-1:0] loss_pending_q;
  logic [NFEEDS-1:0] loss_late;
  logic [NFEEDS-1:0] close_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_pending_q <= '0;
    end else begin
      loss_pending_q <= gb_arb_loss_pending;
    end
  end

  always_comb begin
    loss_late = '0;
    loss_late[loss_late_feed_q] = loss_late_valid_q;
  end

  assign close_free = ~loss_pending_q & ~loss_sent & ~loss_late;

  // A disable close carries holes of the feed's epoch, so it waits until the drain has reached
  // that epoch. The old epoch of a session change drains first, with its own close's ranges.
  logic [NFEEDS-1:0] drain_current;
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      drain_current[f] = gb_arb_drain_epoch[f] == state[f].epoch;
    end
  end

  // close events, a loss first, then session changes, then disables
  // A loss close leaves a register in the next cycle, because its declaration arrives late. A
  // session change or disable is granted only while that register is empty.
  always_comb begin
    loss_take = '0;
    epoch_grant = '0;
    disable_grant = '0;
    arb_gb_close_valid = 1'b0;
    arb_gb_close = '0;
    if (loss_apply) begin
      loss_take[loss_feed] = 1'b1;
    end
    if (loss_close_valid_q) begin
      arb_gb_close_valid = 1'b1;
      arb_gb_close = loss_close_q;
    end else begin
      for (int f = NFEEDS - 1; f >= 0; f--) begin
        if (disable_pending[f] && close_free[f] && drain_current[f]) begin
          disable_grant = '0;
          disable_grant[f] = 1'b1;
        end
      end
      for (int f = NFEEDS - 1; f >= 0; f--) begin
        if (epoch_pending[f] && epoch_ready[f] && close_free[f]) begin
          epoch_grant = '0;
          epoch_grant[f] = 1'b1;
        end
      end
      if (epoch_grant != '0) begin
        disable_grant = '0;
      end
      for (int f = 0; f < NFEEDS; f++) begin
        if (epoch_grant[f]) begin
          arb_gb_close_valid = 1'b1;
          arb_gb_close.kind = CLOSE_EPOCH;
          arb_gb_close.feed = feed_t'(f);
          arb_gb_close.epoch = state[f].epoch;
          arb_gb_close.first = close_first_q[f];
          arb_gb_close.last_end = close_end_q[f];
          arb_gb_close.next_first = close_next_first_q[f];
          arb_gb_close.next_last_end = close_next_end_q[f];
          arb_gb_close.joined = epoch_joined[f];
          arb_gb_close.session = state[f].session;
        end
        if (disable_grant[f]) begin
          arb_gb_close_valid = 1'b1;
          arb_gb_close.kind = CLOSE_DISABLE;
          arb_gb_close.feed = feed_t'(f);
          arb_gb_close.epoch = state[f].epoch;
          arb_gb_close.first = close_first_q[f];
          arb_gb_close.last_end = close_end_q[f];
          arb_gb_close.next_first = close_next_first_q[f];
          arb_gb_close.next_last_end = close_next_end_q[f];
        end
      end
    end
  end

  // The feed pops its hole at once, and loss_sent keeps a second loss of the feed waiting until
  // gb_arb_loss_pending follows. A clear of the feed in the cycle of the loss drops the close, as
  // it would in jfh_gapbuf.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_close_valid_q <= 1'b0;
      loss_close_q <= '0;
      loss_late_valid_q <= 1'b0;
      loss_late_feed_q <= '0;
    end else begin
      loss_close_valid_q <= loss_apply && !csr_feed_clear[loss_feed];
      if (loss_apply) begin
        loss_close_q <= '{
            kind: CLOSE_LOSS,
            feed: loss_feed,
            epoch: state[loss_feed].epoch,
            first: frontier[loss_feed],
            last_end: hole_end[loss_feed],
            next_first: '0,
            next_last_end: '0,
            joined: 1'b0,
            session: '0
        };
      end
      loss_late_valid_q <= loss_close_valid_q;
      if (loss_close_valid_q) begin
        loss_late_feed_q <= loss_close_q.feed;
      end
    end
  end

  // A hole report is formed from the drain state one cycle before it arrives. When a loss close of
  // the feed was still on its way then, the report may cover the range declared lost, so it is
  // ignored. The drain reports the hole again once it has taken the loss.
  logic hole_report_valid;
  assign hole_report_valid = gb_arb_hole_valid &&
      !(loss_late_valid_q && (loss_late_feed_q == gb_arb_hole.feed));

  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    jfh_arb_feed #(
        .FEED(f)
    ) u_feed (
        .clk(clk),
        .rst_n(rst_n),
        .csr_feed_cfg(csr_feed_cfg[f]),
        .csr_feed_clear(csr_feed_clear[f]),
        .lane_feed_update_valid_s3(update_valid[f]),
        .lane_feed_update_s3(update[f]),
        .lane_feed_end_valid(lane_tab_end_valid),
        .lane_feed_end(lane_tab_end),
        .line_feed_done_valid(lane_tab_done_valid),
        .line_feed_done(lane_tab_done),
        .tab_feed_loss_take(loss_take[f]),
        .tab_feed_loss_epoch(rec_arb_loss.epoch),
        .tab_feed_loss_first(rec_arb_loss.first),
        .feed_tab_loss_match(loss_match[f]),
        .tab_feed_loss_sent(loss_sent[f]),
        .gb_arb_loss_pending(gb_arb_loss_pending[f]),
        .feed_tab_report_pending(report_pending[f]),
        .gb_arb_hole_valid(hole_report_valid),
        .gb_arb_hole(gb_arb_hole),
        .gb_arb_pass_valid(gb_arb_pass_valid),
        .gb_arb_pass(gb_arb_pass),
        .gb_feed_drained(drained[f]),
        .gb_feed_retire_bad(retire_bad[f]),
        .gb_feed_retire_fill(retire_fill[f]),
        .gb_feed_retire_all(retire_all[f]),
        .gb_arb_drain_seq(gb_arb_drain_seq[f]),
        .gb_arb_drain_epoch(gb_arb_drain_epoch[f]),
        .tab_feed_epoch_grant(epoch_grant[f]),
        .tab_feed_disable_grant(disable_grant[f]),
        .tab_feed_decide_busy(decide_busy[f]),
        .tab_feed_read_busy(read_busy[f]),
        .tab_feed_write_busy(write_busy[f]),
        .feed_tab_state(state[f]),
        .feed_tab_written(written[f]),
        .feed_tab_frontier(frontier[f]),
        .feed_tab_hole_end(hole_end[f]),
        .feed_tab_epoch_pending(epoch_pending[f]),
        .feed_tab_epoch_joined(epoch_joined[f]),
        .feed_tab_epoch_ready(epoch_ready[f]),
        .feed_tab_disable_pending(disable_pending[f]),
        .feed_tab_update_dset_valid(update_dset_valid[f]),
        .feed_tab_update_dset(update_dset[f]),
        .feed_tab_end_dset_valid(end_dset_valid[f]),
        .feed_tab_end_dset_lane(end_dset_lane[f]),
        .feed_tab_end_dset(end_dset[f]),
        .arb_feed_view(arb_feed_view[f]),
        .arb_rec_hole_evt(arb_rec_hole_evt[f])
    );
  end

  // writes seen by a read one cycle old
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else begin
      dirty_q <= written;
    end
  end

  assign tab_lane_state = state;
  assign tab_lane_dirty = dirty_q;
  assign tab_lane_close_pending = epoch_pending;

  // drain point sets per lane, kept in order through a queue with two write ports
  localparam int DSET_DEPTH = 4;
  localparam int DSET_PTR_W = $clog2(DSET_DEPTH);

  for (genvar l = 0; l < NLANES; l++) begin : g_dset
    logic update_valid_l;
    jfh_dset_t update_data;
    logic end_valid_l;
    jfh_dset_t end_data;
    jfh_dset_t entry_q[DSET_DEPTH];
    logic [DSET_PTR_W-1:0] read_ptr_q;
    logic [DSET_PTR_W-1:0] write_ptr_q;
    logic [DSET_PTR_W:0] count_q;
    logic pop;
    logic [1:0] pushes;

    always_comb begin
      update_valid_l = 1'b0;
      update_data = '0;
      end_valid_l = 1'b0;
      end_data = '0;
      for (int f = 0; f < NFEEDS; f++) begin
        if (update_dset_valid[f] && (update[f].lane == LANE_W'(l))) begin
          update_valid_l = 1'b1;
          update_data = update_dset[f];
        end
        if (end_dset_valid[f] && (end_dset_lane[f] == LANE_W'(l))) begin
          end_valid_l = 1'b1;
          end_data = end_dset[f];
        end
      end
    end

    assign pop = count_q != '0;
    assign pushes = 2'(update_valid_l) + 2'(end_valid_l);
    assign arb_gb_dset_valid[l] = pop;
    assign arb_gb_dset[l] = entry_q[read_ptr_q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
        write_ptr_q <= '0;
        count_q <= '0;
      end else begin
        read_ptr_q <= read_ptr_q + DSET_PTR_W'(pop);
        write_ptr_q <= write_ptr_q + DSET_PTR_W'(pushes);
        count_q <= count_q + (DSET_PTR_W + 1)'(pushes) - (DSET_PTR_W + 1)'(pop);
      end
    end

    always_ff @(posedge clk) begin
      if (update_valid_l) begin
        entry_q[write_ptr_q] <= update_data;
      end
      if (end_valid_l) begin
        entry_q[write_ptr_q+DSET_PTR_W'(update_valid_l)] <= end_data;
      end
    end
  end

endmodule
