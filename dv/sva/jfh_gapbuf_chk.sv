// disable iff samples the reset that the design flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module jfh_gapbuf_chk
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
#(
    parameter int NSOURCES = 2,
    parameter int NREAD = 2
) (
    input logic clk,
    input logic rst_n,

    input jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    input logic           [NLANES-1:0] arb_gb_rsv_valid,
    input logic           [NLANES-1:0] gb_arb_rsv_ok,
    input logic           [NFEEDS-1:0] csr_feed_clear,

    input logic         [NPAIRS-1:0] gb_out_hdr_valid,
    input jfh_seg_hdr_t [NPAIRS-1:0] gb_out_hdr,
    input logic         [NPAIRS-1:0] out_gb_hdr_ready,
    input logic         [NPAIRS-1:0] gb_out_word_valid,
    input jfh_word_t    [NPAIRS-1:0] gb_out_word,
    input logic         [NPAIRS-1:0] out_gb_word_ready,

    input logic [NFEEDS-1:0] gb_arb_loss_pending,
    input logic [  PAGE_W:0] gb_csr_free_pages,

    input logic                    arb_gb_close_valid,
    input jfh_close_t              arb_gb_close,
    input logic       [NPAIRS-1:0] drain_pass_valid,
    input jfh_pass_t  [NPAIRS-1:0] drain_pass,

    input logic [  NLANES-1:0]             free_write_grant,
    input logic [  PAGE_W-1:0]             free_write_page,
    input logic [NSOURCES-1:0]             release_free_valid,
    input logic [NSOURCES-1:0][PAGE_W-1:0] release_free_page,
    input logic [NSOURCES-1:0]             free_release_ready,

    input logic [NLANES-1:0]                 write_store_valid,
    input logic [NLANES-1:0][ROW_ADDR_W-1:0] write_store_row,
    input logic [NLANES-1:0][     ROW_W-1:0] write_store_data,
    input logic [NLANES-1:0]                 store_write_grant,
    input logic [NLANES-1:0]                 write_list_commit,
    input pos_t [NLANES-1:0]                 write_list_start,
    input logic [NLANES-1:0]                 write_link_valid,
    input logic [NLANES-1:0][    PAGE_W-1:0] write_link_page,
    input logic [NLANES-1:0][    PAGE_W-1:0] write_link_next,
    input logic [NLANES-1:0]                 link_write_grant,
    input logic [ NREAD-1:0]                 read_valid,
    input logic [ NREAD-1:0][ROW_ADDR_W-1:0] read_row,
    input logic [ NREAD-1:0]                 read_grant,

    input list_t [NFEEDS-1:0][1:0] list_q,
    input logic  [NFEEDS-1:0]      serving,
    input seq_t  [NFEEDS-1:0]      drain_point_q,
    input logic  [NFEEDS-1:0]      drain_epoch_q
);

  localparam int STABLE = 3;

  logic [NPAGES-1:0] owned_q;
  logic [ROWS_TOTAL-1:0] written_q;
  logic [ROWS_TOTAL-1:0] frame_start_q;
  head_t row_head_q[ROWS_TOTAL];
  logic [PAGE_W-1:0] link_next_q[NPAGES];
  logic [NFEEDS-1:0][1:0] stable_q;
  logic push;
  logic [PAGE_W-1:0] push_page;
  logic pop;
  logic [NFEEDS-1:0] gap_handed;

  always_comb begin
    gap_handed = '0;
    for (int p = 0; p < NPAIRS; p++) begin
      if (gb_out_hdr_valid[p] && out_gb_hdr_ready[p] && (gb_out_hdr[p].kind == SEG_GAP)) begin
        gap_handed[gb_out_hdr[p].feed] = 1'b1;
      end
    end
  end

  // page ownership shadow
  always_comb begin
    push = 1'b0;
    push_page = '0;
    for (int s = 0; s < NSOURCES; s++) begin
      if (release_free_valid[s] && free_release_ready[s]) begin
        push = 1'b1;
        push_page = release_free_page[s];
      end
    end
    pop = (free_write_grant != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      if (push) begin
        owned_q[push_page] <= 1'b0;
      end
      if (pop) begin
        owned_q[free_write_page] <= 1'b1;
      end
    end
  end

  // rows written since their page was taken, cleared at allocation so no reset is needed
  always_ff @(posedge clk) begin
    if (rst_n && pop) begin
      for (int r = 0; r < PAGE_ROWS; r++) begin
        written_q[free_write_page*PAGE_ROWS+r] <= 1'b0;
      end
    end
    for (int l = 0; l < NLANES; l++) begin
      if (rst_n && write_store_valid[l] && store_write_grant[l]) begin
        written_q[write_store_row[l]] <= 1'b1;
      end
    end
  end

  // Stored headers, frame starts and page links. A row leaves the set of frame starts when it is
  // written and joins it when a frame that begins there commits, which is a cycle after its
  // header row is written.
  always_ff @(posedge clk) begin
    for (int l = 0; l < NLANES; l++) begin
      if (rst_n && write_store_valid[l] && store_write_grant[l]) begin
        frame_start_q[write_store_row[l]] <= 1'b0;
        row_head_q[write_store_row[l]] <= row_head(write_store_data[l]);
      end
      if (rst_n && write_list_commit[l]) begin
        frame_start_q[row_addr(write_list_start[l])] <= 1'b1;
      end
      if (rst_n && write_link_valid[l] && link_write_grant[l]) begin
        link_next_q[write_link_page[l]] <= write_link_next[l];
      end
    end
  end

  // feed started a few cycles ago, so the view has caught up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stable_q <= '0;
    end else begin
      for (int f = 0; f < NFEEDS; f++) begin
        if (!arb_feed_view[f].started) begin
          stable_q[f] <= '0;
        end else if (stable_q[f] != 2'(STABLE)) begin
          stable_q[f] <= stable_q[f] + 1'b1;
        end
      end
    end
  end

  // ownership and conservation
  a_alloc_free_page :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !owned_q[free_write_page]);

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free_write_grant));

  a_release_owned_page :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> owned_q[push_page]);

  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      release_free_valid & free_release_ready
  ));

  a_pages_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(gb_csr_free_pages) + $countones(
      owned_q
  ) == NPAGES);

  // every row a drain or walker reads belongs to a held page and was written since
  for (genvar r = 0; r < NREAD; r++) begin : g_read
    a_read_held_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[r] && read_grant[r] |-> owned_q[read_row[r][ROW_ADDR_W-1:ROW_IDX_W]]);

    a_read_written_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[r] && read_grant[r] |-> written_q[read_row[r]]);
  end

  for (genvar l = 0; l < NLANES; l++) begin : g_lane
    a_write_held_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_store_valid[l] && store_write_grant[l] |->
        owned_q[write_store_row[l][ROW_ADDR_W-1:ROW_IDX_W]]);

    a_rsv_answer :
    assert property (@(posedge clk) disable iff (!rst_n) gb_arb_rsv_ok[l] |-> $past(
        arb_gb_rsv_valid[l]
    ));
  end

  // lists own their pages, and the drain point never passes the frontier
  // A head at the end of a page may name a page the drain has already passed and returned.
  for (genvar f = 0; f < NFEEDS; f++) begin : g_feed
    for (genvar l = 0; l < 2; l++) begin : g_list
      a_list_page_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          list_q[f][l].has_page |-> owned_q[list_q[f][l].tail.page]);

      a_list_head_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          list_q[f][l].has_page && (list_q[f][l].head != list_q[f][l].tail) &&
          (list_q[f][l].head.row != POS_ROW_W'(PAGE_ROWS)) |->
          owned_q[list_q[f][l].head.page]);

      // a head at the end of a page stands for the first row of the linked page
      logic [ROW_ADDR_W-1:0] head_row;
      assign head_row = (list_q[f][l].head.row == POS_ROW_W'(PAGE_ROWS)) ?
          {link_next_q[list_q[f][l].head.page], ROW_IDX_W'(0)} : row_addr(
          list_q[f][l].head
      );

      // A list head that no drain serves, or whose header is cached, is the first row of a
      // frame, and the cached header is that row's as stored.
      a_head_is_frame_start :
      assert property (@(posedge clk) disable iff (!rst_n)
          list_q[f][l].has_page && (list_q[f][l].head != list_q[f][l].tail) &&
          (list_q[f][l].known || !serving[f]) |-> frame_start_q[head_row])
      else
        $error(
            "feed %0d list %0d head page %0d row %0d (known %0d) is not the first row of a frame",
            f,
            l,
            list_q[f][l].head.page,
            list_q[f][l].head.row,
            list_q[f][l].known
        );

      a_known_head_header :
      assert property (@(posedge clk) disable iff (!rst_n)
          list_q[f][l].has_page && (list_q[f][l].head != list_q[f][l].tail) &&
          list_q[f][l].known |-> row_head_q[head_row] == list_q[f][l].cache)
      else
        $error(
            "feed %0d list %0d head cached seq %h, stored seq %h",
            f,
            l,
            list_q[f][l].cache.seq,
            row_head_q[head_row].seq
        );
    end

    // arb_feed_view is registered, so its frontier is max(F_fill, D) of the previous cycle. The
    // sample in which D or its epoch has just moved is skipped, because F follows D one cycle
    // later. The settle count only covers the start of the feed.
    a_drain_not_after_frontier :
    assert property (@(posedge clk) disable iff (!rst_n)
        arb_feed_view[f].started && (stable_q[f] == 2'(STABLE)) &&
        $stable(
        drain_point_q[f]
    ) && $stable(
        drain_epoch_q[f]
    ) && (arb_feed_view[f].epoch == drain_epoch_q[f]) |-> seq_at_or_before(
        drain_point_q[f], arb_feed_view[f].frontier
    ))
    else
      $error(
          "feed %0d drain point %0d after frontier %0d (expected %0d)",
          f,
          drain_point_q[f],
          arb_feed_view[f].frontier,
          arb_feed_view[f].expected
      );

    a_loss_pending_until_gap :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        gb_arb_loss_pending[f]
    ) |-> $past(
        gap_handed[f] || csr_feed_clear[f]
    ));
  end

  // epoch of the loss ranges last sent for each feed
  // An epoch close carries the new epoch, and its ranges are holes of the one before.
  logic [NFEEDS-1:0] range_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_epoch_q <= '0;
    end else if (arb_gb_close_valid && ((arb_gb_close.kind == CLOSE_LOSS) ||
                                        (arb_gb_close.first != arb_gb_close.last_end))) begin
      range_epoch_q[arb_gb_close.feed] <=
          (arb_gb_close.kind == CLOSE_EPOCH) ? !arb_gb_close.epoch : arb_gb_close.epoch;
    end
  end

  // drain channel handshakes
  for (genvar p = 0; p < NPAIRS; p++) begin : g_pair
    // a loss range becomes a GAP only in the epoch whose hole it is
    a_loss_own_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_pass_valid[p] && (drain_pass[p].kind == PASS_GAP) && drain_pass[p].loss |->
        drain_pass[p].epoch == range_epoch_q[drain_pass[p].feed])
    else
      $error(
          "feed %0d loss GAP at %0d in epoch %0d, its range is of epoch %0d",
          drain_pass[p].feed,
          drain_pass[p].first,
          drain_pass[p].epoch,
          range_epoch_q[drain_pass[p].feed]
      );

    a_hdr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        gb_out_hdr_valid[p] && !out_gb_hdr_ready[p] |=>
        gb_out_hdr_valid[p] && $stable(
        gb_out_hdr[p]
    ));

    a_word_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        gb_out_word_valid[p] && !out_gb_word_ready[p] |=>
        gb_out_word_valid[p] && $stable(
        gb_out_word[p]
    ));

    a_frame_words_good :
    assert property (@(posedge clk) disable iff (!rst_n)
        gb_out_word_valid[p] |-> !gb_out_word[p].status.fcs_error &&
        !gb_out_word[p].status.framing_error);
  end

endmodule

bind jfh_gapbuf jfh_gapbuf_chk #(
    .NSOURCES(NLANES + NPAIRS + 1),
    .NREAD(2 * NPAIRS)
) u_jfh_gapbuf_chk (.*);
