module jfh_gapbuf
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jfh_global_cfg_t              csr_cfg,
    input jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    input logic            [NFEEDS-1:0] csr_feed_clear,
    input jfh_feed_view_t  [NFEEDS-1:0] arb_feed_view,

    input  logic         [NLANES-1:0] arb_gb_rsv_valid,
    input  jfh_rsv_req_t [NLANES-1:0] arb_gb_rsv,
    output logic         [NLANES-1:0] gb_arb_rsv_ok,
    input  logic         [NLANES-1:0] arb_gb_wr_hdr_valid,
    input  jfh_wr_hdr_t  [NLANES-1:0] arb_gb_wr_hdr,
    output logic         [NLANES-1:0] gb_arb_wr_hdr_ready,
    input  logic         [NLANES-1:0] arb_gb_wr_word_valid,
    input  jfh_word_t    [NLANES-1:0] arb_gb_wr_word,
    output logic         [NLANES-1:0] gb_arb_wr_word_ready,
    output logic         [NLANES-1:0] gb_arb_retire_valid,
    output jfh_retire_t  [NLANES-1:0] gb_arb_retire,
    output logic         [NPAIRS-1:0] gb_arb_drained_valid,
    output feed_t        [NPAIRS-1:0] gb_arb_drained_feed,
    output seq_t         [NFEEDS-1:0] gb_arb_drain_seq,
    output logic         [NFEEDS-1:0] gb_arb_drain_epoch,
    input  logic         [NLANES-1:0] arb_gb_dset_valid,
    input  jfh_dset_t    [NLANES-1:0] arb_gb_dset,
    input  logic                      arb_gb_close_valid,
    input  jfh_close_t                arb_gb_close,
    output logic         [NFEEDS-1:0] gb_arb_loss_pending,
    output logic                      gb_arb_hole_valid,
    output jfh_hole_t                 gb_arb_hole,

    output logic         [NPAIRS-1:0] gb_out_hdr_valid,
    output jfh_seg_hdr_t [NPAIRS-1:0] gb_out_hdr,
    input  logic         [NPAIRS-1:0] out_gb_hdr_ready,
    output logic         [NPAIRS-1:0] gb_out_word_valid,
    output jfh_word_t    [NPAIRS-1:0] gb_out_word,
    input  logic         [NPAIRS-1:0] out_gb_word_ready,

    output logic [NFEEDS-1:0] gb_rec_pressure,
    output logic [NFEEDS-1:0] gb_csr_feed_busy,
    output logic [  PAGE_W:0] gb_csr_free_pages,
    output logic [  PAGE_W:0] gb_csr_pool_pages
);

  import jfh_gapbuf_pkg::*;

  localparam int NSOURCES = NLANES + 3 * NPAIRS + 1;
  localparam int NRELEASE = 3 * NPAIRS + 1;
  localparam int MANAGER = NLANES + 3 * NPAIRS;
  localparam int NREAD = 2 * NPAIRS;

  // list and feed state
  list_t [NFEEDS-1:0][1:0] list_q;
  logic [NFEEDS-1:0][1:0] orphan_valid_q;
  logic [NFEEDS-1:0][1:0][PAGE_W-1:0] orphan_page_q;
  seq_t [NFEEDS-1:0] drain_point_q;
  logic [NFEEDS-1:0] drain_epoch_q;
  logic [NFEEDS-1:0] loss_pending_q;
  logic [NFEEDS-1:0] loss_issued_q;
  seq_t [NFEEDS-1:0] loss_first_q;
  seq_t [NFEEDS-1:0] loss_end_q;
  logic [NFEEDS-1:0] epoch_close_q;
  logic [NFEEDS-1:0] disable_q;
  logic [NFEEDS-1:0] flush_q;
  session_t [NFEEDS-1:0] session_q;
  logic [NFEEDS-1:0] hole_reported_q;
  act_t [NFEEDS-1:0] act_q;
  logic hole_valid_q;
  jfh_hole_t hole_q;
  logic [NFEEDS-1:0] busy_q;

  // write ports
  list_t [NLANES-1:0] list_write_state;
  logic [NLANES-1:0] write_list_claim;
  logic [NLANES-1:0] write_list_active;
  feed_t [NLANES-1:0] write_list_feed;
  jfh_list_e [NLANES-1:0] write_list_list;
  logic [NLANES-1:0] write_list_held;
  logic [NLANES-1:0] write_list_commit;
  feed_t [NLANES-1:0] write_list_commit_feed;
  jfh_list_e [NLANES-1:0] write_list_commit_list;
  pos_t [NLANES-1:0] write_list_start;
  pos_t [NLANES-1:0] write_list_end;
  head_t [NLANES-1:0] write_list_head;
  logic [NLANES-1:0] write_free_alloc;
  logic [NLANES-1:0] free_write_grant;
  logic [PAGE_W-1:0] free_write_page;
  logic [NLANES-1:0] write_link_valid;
  logic [NLANES-1:0][PAGE_W-1:0] write_link_page;
  logic [NLANES-1:0][PAGE_W-1:0] write_link_next;
  logic [NLANES-1:0] link_write_grant;
  logic [NLANES-1:0] write_store_valid;
  logic [NLANES-1:0][ROW_ADDR_W-1:0] write_store_row;
  logic [NLANES-1:0][ROW_W-1:0] write_store_data;
  logic [NLANES-1:0] store_write_grant;
  logic [NLANES-1:0] write_release_valid;
  logic [NLANES-1:0][PAGE_W-1:0] write_release_page;
  logic [NLANES-1:0] write_rsv_return_valid;
  feed_t [NLANES-1:0] write_rsv_return_feed;
  logic [NLANES-1:0][RSV_W-1:0] write_rsv_return_pages;

  // drains
  act_t [NPAIRS-1:0][NFEEDS-1:0] pair_act;
  logic [NPAIRS-1:0][NFEEDS-1:0] drain_feed_busy;
  logic [NFEEDS-1:0] feed_loss_stop;
  logic [NFEEDS-1:0] feed_plain;
  logic [NPAIRS-1:0] drain_feed_dset_valid;
  jfh_dset_t [NPAIRS-1:0] drain_feed_dset;
  logic [NPAIRS-1:0] drain_feed_loss_issued;
  feed_t [NPAIRS-1:0] drain_feed_loss_issued_feed;
  logic [NPAIRS-1:0] drain_feed_loss_done;
  feed_t [NPAIRS-1:0] drain_feed_loss_done_feed;
  logic [NPAIRS-1:0] drain_feed_mode_done;
  logic [NPAIRS-1:0] drain_feed_mode_ses;
  feed_t [NPAIRS-1:0] drain_feed_mode_feed;
  logic [NPAIRS-1:0] drain_list_update_valid;
  feed_t [NPAIRS-1:0] drain_list_update_feed;
  jfh_list_e [NPAIRS-1:0] drain_list_update_list;
  pos_t [NPAIRS-1:0] drain_list_update_pos;
  logic [NPAIRS-1:0] drain_list_update_known;
  head_t [NPAIRS-1:0] drain_list_update_cache;
  logic [NPAIRS-1:0] drain_store_read_valid;
  logic [NPAIRS-1:0][ROW_ADDR_W-1:0] drain_store_read_row;
  logic [NPAIRS-1:0][DR_TAG_W-1:0] drain_store_read_tag;
  logic [NPAIRS-1:0] drain_link_valid;
  logic [NPAIRS-1:0][PAGE_W-1:0] drain_link_page;
  logic [PAGE_W-1:0] link_drain_next;
  logic [NPAIRS-1:0][1:0] drain_release_valid;
  logic [NPAIRS-1:0][1:0][PAGE_W-1:0] drain_release_page;
  logic [NPAIRS-1:0][1:0] drain_rsv_release_valid;
  feed_t [NPAIRS-1:0][1:0] drain_rsv_release_feed;

  // walkers
  logic [NFEEDS-1:0][1:0] walk_ok_q;
  logic [NPAIRS-1:0] drain_walk_start;
  feed_t [NPAIRS-1:0] drain_walk_feed;
  jfh_list_e [NPAIRS-1:0] drain_walk_list;
  logic [NPAIRS-1:0] walk_drain_idle;
  feed_t [NPAIRS-1:0] walk_drain_feed;
  logic [NPAIRS-1:0] walk_drain_skip_valid;
  feed_t [NPAIRS-1:0] walk_drain_skip_feed;
  logic [NPAIRS-1:0] drain_walk_skip_ready;
  logic [NPAIRS-1:0] walk_store_read_valid;
  logic [NPAIRS-1:0][ROW_ADDR_W-1:0] walk_store_read_row;
  logic [NPAIRS-1:0][WK_TAG_W-1:0] walk_store_read_tag;
  logic [NPAIRS-1:0] walk_link_valid;
  logic [NPAIRS-1:0][PAGE_W-1:0] walk_link_page;
  logic [NPAIRS-1:0] walk_release_valid;
  logic [NPAIRS-1:0][PAGE_W-1:0] walk_release_page;
  logic [NPAIRS-1:0] walk_rsv_release_valid;
  feed_t [NPAIRS-1:0] walk_rsv_release_feed;
  logic [NPAIRS-1:0] walk_list_update_valid;
  feed_t [NPAIRS-1:0] walk_list_update_feed;
  jfh_list_e [NPAIRS-1:0] walk_list_update_list;
  pos_t [NPAIRS-1:0] walk_list_update_pos;
  logic [NPAIRS-1:0] walk_list_update_known;
  head_t [NPAIRS-1:0] walk_list_update_cache;

  // store and link readers, drains first
  logic [NREAD-1:0] read_valid;
  logic [NREAD-1:0][ROW_ADDR_W-1:0] read_row;
  logic [NREAD-1:0][DR_TAG_W-1:0] read_tag;
  logic [NREAD-1:0] read_grant;
  logic [NREAD-1:0] read_data_valid;
  logic [NREAD-1:0][DR_TAG_W-1:0] read_data_tag;
  logic [NREAD-1:0][ROW_W-1:0] read_data;
  logic [NREAD-1:0] link_read_valid;
  logic [NREAD-1:0][PAGE_W-1:0] link_read_page;
  logic [NREAD-1:0] link_read_grant;
  logic [NREAD-1:0] link_read_data_valid;

  // free list and accounting
  logic [NSOURCES-1:0] release_free_valid;
  logic [NSOURCES-1:0][PAGE_W-1:0] release_free_page;
  logic [NSOURCES-1:0] free_release_ready;
  logic [NRELEASE-1:0] release_rsv_valid;
  feed_t [NRELEASE-1:0] release_rsv_feed;
  logic [NFEEDS-1:0] feed_active;
  logic [NFEEDS-1:0] serving;
  logic [NFEEDS-1:0] dset_seen;
  logic [NFEEDS-1:0][1:0] writer_busy;
  logic [NFEEDS-1:0][1:0] list_nonempty;
  logic manager_valid;
  feed_t manager_feed;
  logic manager_list;
  logic manager_orphan;
  logic [PAGE_W-1:0] manager_page;
  logic manager_take;

  // configuration fields and close fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{csr_cfg, arb_gb_close.epoch};

  // write port per lane
  for (genvar lane = 0; lane < NLANES; lane++) begin : g_write
    assign list_write_state[lane] = list_q[arb_gb_wr_hdr[lane].feed][arb_gb_wr_hdr[lane].list];

    jfh_gapbuf_write u_write (
        .clk(clk),
        .rst_n(rst_n),
        .arb_gb_wr_hdr_valid(arb_gb_wr_hdr_valid[lane]),
        .arb_gb_wr_hdr(arb_gb_wr_hdr[lane]),
        .gb_arb_wr_hdr_ready(gb_arb_wr_hdr_ready[lane]),
        .arb_gb_wr_word_valid(arb_gb_wr_word_valid[lane]),
        .arb_gb_wr_word(arb_gb_wr_word[lane]),
        .gb_arb_wr_word_ready(gb_arb_wr_word_ready[lane]),
        .gb_arb_retire_valid(gb_arb_retire_valid[lane]),
        .gb_arb_retire(gb_arb_retire[lane]),
        .list_write_state(list_write_state[lane]),
        .write_list_claim(write_list_claim[lane]),
        .write_list_active(write_list_active[lane]),
        .write_list_feed(write_list_feed[lane]),
        .write_list_list(write_list_list[lane]),
        .write_list_held(write_list_held[lane]),
        .write_list_commit(write_list_commit[lane]),
        .write_list_commit_feed(write_list_commit_feed[lane]),
        .write_list_commit_list(write_list_commit_list[lane]),
        .write_list_start(write_list_start[lane]),
        .write_list_end(write_list_end[lane]),
        .write_list_head(write_list_head[lane]),
        .write_free_alloc(write_free_alloc[lane]),
        .free_write_grant(free_write_grant[lane]),
        .free_write_page(free_write_page),
        .write_link_valid(write_link_valid[lane]),
        .write_link_page(write_link_page[lane]),
        .write_link_next(write_link_next[lane]),
        .link_write_grant(link_write_grant[lane]),
        .write_store_valid(write_store_valid[lane]),
        .write_store_row(write_store_row[lane]),
        .write_store_data(write_store_data[lane]),
        .store_write_grant(store_write_grant[lane]),
        .write_release_valid(write_release_valid[lane]),
        .write_release_page(write_release_page[lane]),
        .release_write_ready(free_release_ready[lane]),
        .write_rsv_return_valid(write_rsv_return_valid[lane]),
        .write_rsv_return_feed(write_rsv_return_feed[lane]),
        .write_rsv_return_pages(write_rsv_return_pages[lane])
    );
  end

  // drain engine per pair
  for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_drain
    always_comb begin
      for (int f = 0; f < NFEEDS; f++) begin
        pair_act[pair][f] = act_q[f];
        if (csr_feed_cfg[f].pair != pair_t'(pair)) begin
          pair_act[pair][f].kind = ACT_NONE;
        end
      end
    end

    jfh_gapbuf_drain u_drain (
        .clk(clk),
        .rst_n(rst_n),
        .feed_drain_act(pair_act[pair]),
        .list_drain_state(list_q),
        .feed_drain_point(drain_point_q),
        .feed_drain_epoch(drain_epoch_q),
        .feed_drain_session(session_q),
        .feed_drain_loss_stop(feed_loss_stop),
        .feed_drain_plain(feed_plain),
        .feed_drain_loss_first(loss_first_q),
        .list_drain_walk_ok(walk_ok_q),
        .drain_walk_start(drain_walk_start[pair]),
        .drain_walk_feed(drain_walk_feed[pair]),
        .drain_walk_list(drain_walk_list[pair]),
        .walk_drain_idle(walk_drain_idle[pair]),
        .walk_drain_feed(walk_drain_feed[pair]),
        .walk_drain_skip_valid(walk_drain_skip_valid[pair]),
        .walk_drain_skip_feed(walk_drain_skip_feed[pair]),
        .drain_walk_skip_ready(drain_walk_skip_ready[pair]),
        .drain_feed_busy(drain_feed_busy[pair]),
        .drain_feed_dset_valid(drain_feed_dset_valid[pair]),
        .drain_feed_dset(drain_feed_dset[pair]),
        .drain_feed_loss_issued(drain_feed_loss_issued[pair]),
        .drain_feed_loss_issued_feed(drain_feed_loss_issued_feed[pair]),
        .drain_feed_loss_done(drain_feed_loss_done[pair]),
        .drain_feed_loss_done_feed(drain_feed_loss_done_feed[pair]),
        .drain_feed_mode_done(drain_feed_mode_done[pair]),
        .drain_feed_mode_ses(drain_feed_mode_ses[pair]),
        .drain_feed_mode_feed(drain_feed_mode_feed[pair]),
        .drain_list_update_valid(drain_list_update_valid[pair]),
        .drain_list_update_feed(drain_list_update_feed[pair]),
        .drain_list_update_list(drain_list_update_list[pair]),
        .drain_list_update_pos(drain_list_update_pos[pair]),
        .drain_list_update_known(drain_list_update_known[pair]),
        .drain_list_update_cache(drain_list_update_cache[pair]),
        .drain_store_read_valid(drain_store_read_valid[pair]),
        .drain_store_read_row(drain_store_read_row[pair]),
        .drain_store_read_tag(drain_store_read_tag[pair]),
        .store_drain_read_grant(read_grant[pair]),
        .store_drain_data_valid(read_data_valid[pair]),
        .store_drain_data_tag(read_data_tag[pair]),
        .store_drain_data(read_data[pair]),
        .drain_link_valid(drain_link_valid[pair]),
        .drain_link_page(drain_link_page[pair]),
        .link_drain_grant(link_read_grant[pair]),
        .link_drain_data_valid(link_read_data_valid[pair]),
        .link_drain_next(link_drain_next),
        .drain_release_valid(drain_release_valid[pair]),
        .drain_release_page(drain_release_page[pair]),
        .release_drain_ready(free_release_ready[NLANES+2*pair+:2]),
        .drain_rsv_release_valid(drain_rsv_release_valid[pair]),
        .drain_rsv_release_feed(drain_rsv_release_feed[pair]),
        .gb_arb_drained_valid(gb_arb_drained_valid[pair]),
        .gb_arb_drained_feed(gb_arb_drained_feed[pair]),
        .gb_out_hdr_valid(gb_out_hdr_valid[pair]),
        .gb_out_hdr(gb_out_hdr[pair]),
        .out_gb_hdr_ready(out_gb_hdr_ready[pair]),
        .gb_out_word_valid(gb_out_word_valid[pair]),
        .gb_out_word(gb_out_word[pair]),
        .out_gb_word_ready(out_gb_word_ready[pair])
    );

    jfh_gapbuf_walk u_walk (
        .clk(clk),
        .rst_n(rst_n),
        .drain_walk_start(drain_walk_start[pair]),
        .drain_walk_feed(drain_walk_feed[pair]),
        .drain_walk_list(drain_walk_list[pair]),
        .walk_drain_idle(walk_drain_idle[pair]),
        .walk_drain_feed(walk_drain_feed[pair]),
        .list_walk_state(list_q),
        .feed_walk_point(drain_point_q),
        .feed_walk_epoch(drain_epoch_q),
        .walk_store_read_valid(walk_store_read_valid[pair]),
        .walk_store_read_row(walk_store_read_row[pair]),
        .walk_store_read_tag(walk_store_read_tag[pair]),
        .store_walk_read_grant(read_grant[NPAIRS+pair]),
        .store_walk_data_valid(read_data_valid[NPAIRS+pair]),
        .store_walk_data_tag(read_data_tag[NPAIRS+pair][WK_TAG_W-1:0]),
        .store_walk_data(read_data[NPAIRS+pair]),
        .walk_link_valid(walk_link_valid[pair]),
        .walk_link_page(walk_link_page[pair]),
        .link_walk_grant(link_read_grant[NPAIRS+pair]),
        .link_walk_data_valid(link_read_data_valid[NPAIRS+pair]),
        .link_walk_next(link_drain_next),
        .walk_release_valid(walk_release_valid[pair]),
        .walk_release_page(walk_release_page[pair]),
        .release_walk_ready(free_release_ready[NLANES+2*NPAIRS+pair]),
        .walk_rsv_release_valid(walk_rsv_release_valid[pair]),
        .walk_rsv_release_feed(walk_rsv_release_feed[pair]),
        .walk_drain_skip_valid(walk_drain_skip_valid[pair]),
        .walk_drain_skip_feed(walk_drain_skip_feed[pair]),
        .drain_walk_skip_ready(drain_walk_skip_ready[pair]),
        .walk_list_update_valid(walk_list_update_valid[pair]),
        .walk_list_update_feed(walk_list_update_feed[pair]),
        .walk_list_update_list(walk_list_update_list[pair]),
        .walk_list_update_pos(walk_list_update_pos[pair]),
        .walk_list_update_known(walk_list_update_known[pair]),
        .walk_list_update_cache(walk_list_update_cache[pair])
    );

    assign read_valid[pair] = drain_store_read_valid[pair];
    assign read_row[pair] = drain_store_read_row[pair];
    assign read_tag[pair] = drain_store_read_tag[pair];
    assign read_valid[NPAIRS+pair] = walk_store_read_valid[pair];
    assign read_row[NPAIRS+pair] = walk_store_read_row[pair];
    assign read_tag[NPAIRS+pair] = DR_TAG_W'(walk_store_read_tag[pair]);
    assign link_read_valid[pair] = drain_link_valid[pair];
    assign link_read_page[pair] = drain_link_page[pair];
    assign link_read_valid[NPAIRS+pair] = walk_link_valid[pair];
    assign link_read_page[NPAIRS+pair] = walk_link_page[pair];
  end

  // shared store, links and free list
  jfh_gapbuf_store #(
      .NREAD(NREAD),
      .TAG_W(DR_TAG_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .drain_store_read_valid(read_valid),
      .drain_store_read_row(read_row),
      .drain_store_read_tag(read_tag),
      .store_drain_read_grant(read_grant),
      .store_drain_data_valid(read_data_valid),
      .store_drain_data_tag(read_data_tag),
      .store_drain_data(read_data),
      .write_store_valid(write_store_valid),
      .write_store_row(write_store_row),
      .write_store_data(write_store_data),
      .store_write_grant(store_write_grant)
  );

  jfh_gapbuf_link #(
      .NREAD(NREAD)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .write_link_valid(write_link_valid),
      .write_link_page(write_link_page),
      .write_link_next(write_link_next),
      .link_write_grant(link_write_grant),
      .drain_link_valid(link_read_valid),
      .drain_link_page(link_read_page),
      .link_drain_grant(link_read_grant),
      .link_drain_data_valid(link_read_data_valid),
      .link_drain_next(link_drain_next)
  );

  always_comb begin
    for (int lane = 0; lane < NLANES; lane++) begin
      release_free_valid[lane] = write_release_valid[lane];
      release_free_page[lane]  = write_release_page[lane];
    end
    for (int pair = 0; pair < NPAIRS; pair++) begin
      for (int k = 0; k < 2; k++) begin
        release_free_valid[NLANES+2*pair+k] = drain_release_valid[pair][k];
        release_free_page[NLANES+2*pair+k] = drain_release_page[pair][k];
        release_rsv_valid[2*pair+k] = drain_rsv_release_valid[pair][k];
        release_rsv_feed[2*pair+k] = drain_rsv_release_feed[pair][k];
      end
    end
    for (int pair = 0; pair < NPAIRS; pair++) begin
      release_free_valid[NLANES+2*NPAIRS+pair] = walk_release_valid[pair];
      release_free_page[NLANES+2*NPAIRS+pair] = walk_release_page[pair];
      release_rsv_valid[2*NPAIRS+pair] = walk_rsv_release_valid[pair];
      release_rsv_feed[2*NPAIRS+pair] = walk_rsv_release_feed[pair];
    end
    release_free_valid[MANAGER] = manager_valid;
    release_free_page[MANAGER]  = manager_page;
    release_rsv_valid[3*NPAIRS] = manager_take && !flush_q[manager_feed];
    release_rsv_feed[3*NPAIRS]  = manager_feed;
  end

  jfh_gapbuf_free #(
      .NSOURCES(NSOURCES)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .write_free_alloc(write_free_alloc),
      .free_write_grant(free_write_grant),
      .free_write_page(free_write_page),
      .release_free_valid(release_free_valid),
      .release_free_page(release_free_page),
      .free_release_ready(free_release_ready),
      .free_count(gb_csr_free_pages)
  );

  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      feed_active[f] = csr_feed_cfg[f].enable || busy_q[f] || arb_feed_view[f].busy;
    end
  end

  jfh_gapbuf_rsv #(
      .NRELEASE(NRELEASE)
  ) u_rsv (
      .clk(clk),
      .rst_n(rst_n),
      .csr_floor_pages(csr_cfg.floor_pages),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .feed_active(feed_active),
      .arb_gb_rsv_valid(arb_gb_rsv_valid),
      .arb_gb_rsv(arb_gb_rsv),
      .gb_arb_rsv_ok(gb_arb_rsv_ok),
      .gb_rec_pressure(gb_rec_pressure),
      .write_rsv_return_valid(write_rsv_return_valid),
      .write_rsv_return_feed(write_rsv_return_feed),
      .write_rsv_return_pages(write_rsv_return_pages),
      .release_rsv_valid(release_rsv_valid),
      .release_rsv_feed(release_rsv_feed),
      .gb_csr_pool_pages(gb_csr_pool_pages)
  );

  // a reported hole stays reported until the drain point moves or a loss arrives
  always_comb begin
    dset_seen = '0;
    for (int pair = 0; pair < NPAIRS; pair++) begin
      if (drain_feed_dset_valid[pair]) begin
        dset_seen[drain_feed_dset[pair].feed] = 1'b1;
      end
    end
    for (int lane = 0; lane < NLANES; lane++) begin
      if (arb_gb_dset_valid[lane]) begin
        dset_seen[arb_gb_dset[lane].feed] = 1'b1;
      end
    end
  end

  // who is working on a list or feed
  always_comb begin
    serving = '0;
    writer_busy = '0;
    for (int pair = 0; pair < NPAIRS; pair++) begin
      serving = serving | drain_feed_busy[pair];
    end
    for (int lane = 0; lane < NLANES; lane++) begin
      if (write_list_active[lane] || write_list_claim[lane]) begin
        writer_busy[write_list_feed[lane]][write_list_list[lane]] = 1'b1;
      end
      if (write_list_held[lane]) begin
        writer_busy[write_list_commit_feed[lane]][write_list_commit_list[lane]] = 1'b1;
      end
    end
    for (int f = 0; f < NFEEDS; f++) begin
      for (int l = 0; l < 2; l++) begin
        list_nonempty[f][l] = list_q[f][l].has_page && (list_q[f][l].head != list_q[f][l].tail);
      end
    end
  end

  assign feed_loss_stop = loss_pending_q & ~loss_issued_q;
  assign feed_plain = ~(loss_pending_q | epoch_close_q | disable_q | flush_q);

  // pages of empty lists return when no writer holds the list
  always_comb begin
    manager_valid  = 1'b0;
    manager_feed   = '0;
    manager_list   = 1'b0;
    manager_orphan = 1'b0;
    manager_page   = '0;
    for (int f = NFEEDS - 1; f >= 0; f--) begin
      for (int l = 1; l >= 0; l--) begin
        if (orphan_valid_q[f][l]) begin
          manager_valid  = 1'b1;
          manager_feed   = feed_t'(f);
          manager_list   = l[0];
          manager_orphan = 1'b1;
          manager_page   = orphan_page_q[f][l];
        end else if (list_q[f][l].has_page && !list_nonempty[f][l] &&
                     !writer_busy[f][l] && !serving[f]) begin
          manager_valid  = 1'b1;
          manager_feed   = feed_t'(f);
          manager_list   = l[0];
          manager_orphan = 1'b0;
          manager_page   = list_q[f][l].tail.page;
        end
      end
    end
  end

  assign manager_take = manager_valid && free_release_ready[MANAGER];

  // list state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q <= '0;
      orphan_valid_q <= '0;
      orphan_page_q <= '0;
    end else begin
      for (int pair = 0; pair < NPAIRS; pair++) begin
        if (drain_list_update_valid[pair]) begin
          list_q[drain_list_update_feed[pair]][drain_list_update_list[pair]].head <=
              drain_list_update_pos[pair];
          list_q[drain_list_update_feed[pair]][drain_list_update_list[pair]].known <=
              drain_list_update_known[pair];
          list_q[drain_list_update_feed[pair]][drain_list_update_list[pair]].cache <=
              drain_list_update_cache[pair];
        end
      end

      for (int pair = 0; pair < NPAIRS; pair++) begin
        if (walk_list_update_valid[pair]) begin
          list_q[walk_list_update_feed[pair]][walk_list_update_list[pair]].head <=
              walk_list_update_pos[pair];
          list_q[walk_list_update_feed[pair]][walk_list_update_list[pair]].known <=
              walk_list_update_known[pair];
          list_q[walk_list_update_feed[pair]][walk_list_update_list[pair]].cache <=
              walk_list_update_cache[pair];
        end
      end

      if (manager_take) begin
        if (manager_orphan) begin
          orphan_valid_q[manager_feed][manager_list] <= 1'b0;
        end else begin
          list_q[manager_feed][manager_list].has_page <= 1'b0;
        end
      end

      for (int lane = 0; lane < NLANES; lane++) begin
        if (write_list_commit[lane]) begin
          logic now_has_page;
          pos_t now_tail;
          pos_t head_now;
          logic empty_now;
          now_has_page = list_q[write_list_commit_feed[lane]][write_list_commit_list[lane]].has_page;
          now_tail = list_q[write_list_commit_feed[lane]][write_list_commit_list[lane]].tail;
          head_now = list_q[write_list_commit_feed[lane]][write_list_commit_list[lane]].head;
          for (int pair = 0; pair < NPAIRS; pair++) begin
            if (drain_list_update_valid[pair] &&
                (drain_list_update_feed[pair] == write_list_commit_feed[lane]) &&
                (drain_list_update_list[pair] == write_list_commit_list[lane])) begin
              head_now = drain_list_update_pos[pair];
            end
            if (walk_list_update_valid[pair] &&
                (walk_list_update_feed[pair] == write_list_commit_feed[lane]) &&
                (walk_list_update_list[pair] == write_list_commit_list[lane])) begin
              head_now = walk_list_update_pos[pair];
            end
          end
          empty_now = !now_has_page || (head_now == now_tail);
          list_q[write_list_commit_feed[lane]][write_list_commit_list[lane]].has_page <= 1'b1;
          list_q[write_list_commit_feed[lane]][write_list_commit_list[lane]].tail <= write_list_end[lane];
          if (empty_now) begin
            list_q[write_list_commit_feed[lane]][write_list_commit_list[lane]].head  <= write_list_start[lane];
            list_q[write_list_commit_feed[lane]][write_list_commit_list[lane]].known <= 1'b1;
            list_q[write_list_commit_feed[lane]][write_list_commit_list[lane]].cache <= write_list_head[lane];
            if (now_has_page && (write_list_start[lane].page != now_tail.page)) begin
              orphan_valid_q[write_list_commit_feed[lane]][write_list_commit_list[lane]] <= 1'b1;
              orphan_page_q[write_list_commit_feed[lane]][write_list_commit_list[lane]]  <= now_tail.page;
            end
          end
        end
      end
    end
  end

  // drain point, losses and close modes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_point_q <= '0;
      drain_epoch_q <= '0;
      loss_pending_q <= '0;
      loss_issued_q <= '0;
      loss_first_q <= '0;
      loss_end_q <= '0;
      epoch_close_q <= '0;
      disable_q <= '0;
      flush_q <= '0;
      session_q <= '0;
      hole_reported_q <= '0;
    end else begin
      for (int pair = 0; pair < NPAIRS; pair++) begin
        if (drain_feed_dset_valid[pair]) begin
          drain_point_q[drain_feed_dset[pair].feed] <= drain_feed_dset[pair].seq;
          drain_epoch_q[drain_feed_dset[pair].feed] <= drain_feed_dset[pair].epoch;
        end
        if (drain_feed_loss_issued[pair]) begin
          loss_issued_q[drain_feed_loss_issued_feed[pair]] <= 1'b1;
        end
        if (drain_feed_loss_done[pair]) begin
          loss_pending_q[drain_feed_loss_done_feed[pair]] <= 1'b0;
          loss_issued_q[drain_feed_loss_done_feed[pair]]  <= 1'b0;
        end
        if (drain_feed_mode_done[pair]) begin
          if (drain_feed_mode_ses[pair]) begin
            epoch_close_q[drain_feed_mode_feed[pair]] <= 1'b0;
          end else begin
            disable_q[drain_feed_mode_feed[pair]] <= 1'b0;
            flush_q[drain_feed_mode_feed[pair]]   <= 1'b0;
          end
        end
      end

      // a set from jfh_arb wins over a drain advance in the same cycle
      for (int lane = 0; lane < NLANES; lane++) begin
        if (arb_gb_dset_valid[lane]) begin
          drain_point_q[arb_gb_dset[lane].feed] <= arb_gb_dset[lane].seq;
          drain_epoch_q[arb_gb_dset[lane].feed] <= arb_gb_dset[lane].epoch;
        end
      end

      if (arb_gb_close_valid) begin
        case (arb_gb_close.kind)
          CLOSE_LOSS: begin
            loss_pending_q[arb_gb_close.feed] <= 1'b1;
            loss_issued_q[arb_gb_close.feed] <= 1'b0;
            loss_first_q[arb_gb_close.feed] <= arb_gb_close.first;
            loss_end_q[arb_gb_close.feed] <= arb_gb_close.last_end;
          end
          CLOSE_EPOCH: begin
            epoch_close_q[arb_gb_close.feed] <= 1'b1;
            session_q[arb_gb_close.feed] <= arb_gb_close.session;
          end
          CLOSE_DISABLE: begin
            disable_q[arb_gb_close.feed] <= 1'b1;
          end
          default: ;
        endcase
      end

      for (int f = 0; f < NFEEDS; f++) begin
        if (loss_pending_q[f] || dset_seen[f] || !arb_feed_view[f].hole_overflow) begin
          hole_reported_q[f] <= 1'b0;
        end
        if (hole_valid_q && (hole_q.feed == feed_t'(f))) begin
          hole_reported_q[f] <= 1'b1;
        end
        if (csr_feed_clear[f]) begin
          drain_point_q[f] <= '0;
          drain_epoch_q[f] <= 1'b0;
          loss_pending_q[f] <= 1'b0;
          loss_issued_q[f] <= 1'b0;
          epoch_close_q[f] <= 1'b0;
          disable_q[f] <= 1'b0;
          flush_q[f] <= list_q[f][0].has_page || list_q[f][1].has_page;
          hole_reported_q[f] <= 1'b0;
        end
      end
    end
  end

  // next drain action per feed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= '0;
    end else begin
      for (int f = 0; f < NFEEDS; f++) begin
        act_t act;
        logic [1:0] unknown;
        logic [1:0] current;
        logic [1:0] ready;
        logic sel;
        logic lower;
        seq_t frame_end;
        seq_t next_start;
        seq_t point;
        seq_t head_seq;
        logic [COUNT_W-1:0] head_count;

        point = drain_point_q[f];
        for (int l = 0; l < 2; l++) begin
          unknown[l] = list_nonempty[f][l] && !list_q[f][l].known;
          current[l] = list_nonempty[f][l] && list_q[f][l].known &&
              (list_q[f][l].cache.epoch == drain_epoch_q[f]);
          ready[l] = current[l] && seq_at_or_before(list_q[f][l].cache.seq, point);
        end
        sel = ready[1] &&
            !(ready[0] && seq_at_or_before(list_q[f][0].cache.seq, list_q[f][1].cache.seq));
        lower = current[1] &&
            !(current[0] && seq_at_or_before(list_q[f][0].cache.seq, list_q[f][1].cache.seq));
        head_seq = list_q[f][sel].cache.seq;
        head_count = list_q[f][sel].cache.count;
        frame_end = head_seq + seq_t'(head_count);
        next_start = list_q[f][lower].cache.seq;

        act = '0;
        act.kind = ACT_NONE;
        if (serving[f]) begin
          act.kind = ACT_NONE;
        end else if (flush_q[f]) begin
          act.silent = 1'b1;
          if (unknown != '0) begin
            act.kind = ACT_FETCH;
            act.list = jfh_list_e'(unknown[1] && !unknown[0]);
          end else if (list_nonempty[f] != '0) begin
            act.kind = ACT_SKIP;
            act.list = jfh_list_e'(list_nonempty[f][1] && !list_nonempty[f][0]);
          end else begin
            act.kind = ACT_DONE;
          end
        end else if (loss_pending_q[f] && !loss_issued_q[f] && seq_at_or_before(
                loss_first_q[f], point
            )) begin
          act.kind = ACT_GAP;
          act.loss = 1'b1;
          act.target = seq_before(point, loss_end_q[f]) ? loss_end_q[f] : point;
          act.gap_count = act.target - point;
        end else if (unknown != '0) begin
          act.kind = ACT_FETCH;
          act.list = jfh_list_e'(unknown[1] && !unknown[0]);
        end else if (ready != '0) begin
          act.list = jfh_list_e'(sel);
          if ((head_count == '0) || seq_at_or_before(frame_end, point)) begin
            act.kind = ACT_SKIP;
          end else begin
            act.kind   = ACT_FRAME;

            act.target = frame_end;
          end
        end else if ((epoch_close_q[f] || disable_q[f]) && (current != '0)) begin
          act.kind = ACT_GAP;
          act.target = next_start;
          act.gap_count = next_start - point;
        end else if (epoch_close_q[f]) begin
          act.kind = ACT_SES;
        end else if (disable_q[f] && (list_nonempty[f] == '0)) begin
          act.kind = ACT_DONE;
        end
        act_q[f] <= act;
      end
    end
  end

  // lists whose head is already covered by the drain point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ok_q <= '0;
    end else begin
      for (int f = 0; f < NFEEDS; f++) begin
        for (int l = 0; l < 2; l++) begin
          seq_t head_seq;
          logic [COUNT_W-1:0] head_count;
          logic head_epoch;
          head_seq   = list_q[f][l].cache.seq;
          head_count = list_q[f][l].cache.count;
          head_epoch = list_q[f][l].cache.epoch;
          walk_ok_q[f][l] <= list_nonempty[f][l] && list_q[f][l].known && !flush_q[f] &&
              (head_epoch == drain_epoch_q[f]) &&
              (((head_count == '0) && seq_at_or_before(
              head_seq, drain_point_q[f]
          )) || ((head_count != '0) && seq_at_or_before(
              head_seq + seq_t'(head_count), drain_point_q[f]
          )));
        end
      end
    end
  end

  // unknown hole ahead of a buffered head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hole_valid_q <= 1'b0;
      hole_q <= '0;
    end else begin
      hole_valid_q <= 1'b0;
      for (int f = NFEEDS - 1; f >= 0; f--) begin
        logic [1:0] current;
        logic lower;
        seq_t next_start;
        for (int l = 0; l < 2; l++) begin
          current[l] = list_nonempty[f][l] && list_q[f][l].known &&
              (list_q[f][l].cache.epoch == drain_epoch_q[f]);
        end
        lower = current[1] &&
            !(current[0] && seq_at_or_before(list_q[f][0].cache.seq, list_q[f][1].cache.seq));
        next_start = list_q[f][lower].cache.seq;
        if (!serving[f] && !flush_q[f] && !loss_pending_q[f] && !epoch_close_q[f] &&
            !disable_q[f] && (act_q[f].kind == ACT_NONE) && (current != '0) &&
            seq_before(
                drain_point_q[f], next_start
            ) && !hole_reported_q[f] && !(hole_valid_q && hole_q.feed == feed_t'(f)) &&
                arb_feed_view[f].hole_overflow && !arb_feed_view[f].hole_valid &&
                !arb_feed_view[f].head_locked) begin
          hole_valid_q <= 1'b1;
          hole_q <= '{
              feed: feed_t'(f),
              epoch: drain_epoch_q[f],
              first: drain_point_q[f],
              last_end: next_start
          };
        end
      end
    end
  end

  // feed busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int f = 0; f < NFEEDS; f++) begin
        busy_q[f] <= list_q[f][0].has_page || list_q[f][1].has_page ||
            (writer_busy[f] != '0) || (orphan_valid_q[f] != '0) || loss_pending_q[f] ||
            epoch_close_q[f] || disable_q[f] || flush_q[f];
      end
    end
  end

  assign gb_csr_feed_busy = busy_q;
  assign gb_arb_drain_seq = drain_point_q;
  assign gb_arb_drain_epoch = drain_epoch_q;
  assign gb_arb_loss_pending = loss_pending_q;
  assign gb_arb_hole_valid = hole_valid_q;
  assign gb_arb_hole = hole_q;

endmodule
