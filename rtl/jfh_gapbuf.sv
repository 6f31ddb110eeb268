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
    output logic         [NPAIRS-1:0] gb_arb_pass_valid,
    output jfh_pass_t    [NPAIRS-1:0] gb_arb_pass,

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

  localparam int NSOURCES = NLANES + NPAIRS + 1;
  localparam int NRELEASE = NPAIRS + 1;
  localparam int MANAGER = NLANES + NPAIRS;
  localparam int NREAD = 2 * NPAIRS;

  // list and feed state
  list_t [NFEEDS-1:0][1:0] list_q;
  logic [NFEEDS-1:0][1:0] orphan_valid_q;
  logic [NFEEDS-1:0][1:0][PAGE_W-1:0] orphan_page_q;
  seq_t [NFEEDS-1:0] drain_point_q;
  logic [NFEEDS-1:0] drain_epoch_q;
  seq_t [NFEEDS-1:0] run_point_q;
  logic [NFEEDS-1:0] run_epoch_q;
  logic [NFEEDS-1:0] loss_pending_q;
  logic [NFEEDS-1:0] loss_issued_q;
  seq_t [NFEEDS-1:0] loss_first_q;
  seq_t [NFEEDS-1:0] loss_end_q;
  logic [NFEEDS-1:0] loss_next_q;
  seq_t [NFEEDS-1:0] loss_next_first_q;
  seq_t [NFEEDS-1:0] loss_next_end_q;
  logic [NFEEDS-1:0] epoch_close_q;
  logic [NFEEDS-1:0] epoch_joined_q;
  logic [NFEEDS-1:0] disable_q;
  logic [NFEEDS-1:0] flush_q;
  session_t [NFEEDS-1:0] session_q;
  logic [NFEEDS-1:0] hole_reported_q;
  act_t [NFEEDS-1:0] act_q;
  logic hole_valid_q;
  jfh_hole_t hole_q;
  logic [NFEEDS-1:0] busy_q;
  logic [NFEEDS-1:0] rsv_floor_held;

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
  logic [NPAIRS-1:0][NFEEDS-1:0] drain_feed_output;
  logic [NFEEDS-1:0] feed_loss_stop;
  logic [NFEEDS-1:0] feed_reload;
  logic [NPAIRS-1:0] drain_feed_run_valid;
  jfh_dset_t [NPAIRS-1:0] drain_feed_run;
  logic [NPAIRS-1:0] drain_feed_dset_valid;
  jfh_dset_t [NPAIRS-1:0] drain_feed_dset;
  logic [NPAIRS-1:0] drain_feed_loss_issued;
  feed_t [NPAIRS-1:0] drain_feed_loss_issued_feed;
  logic [NPAIRS-1:0] drain_feed_loss_done;
  feed_t [NPAIRS-1:0] drain_feed_loss_done_feed;
  logic [NPAIRS-1:0] drain_feed_mode_done;
  logic [NPAIRS-1:0] drain_feed_mode_ses;
  feed_t [NPAIRS-1:0] drain_feed_mode_feed;
  logic [NPAIRS-1:0] drain_pass_valid;
  jfh_pass_t [NPAIRS-1:0] drain_pass;
  logic [NPAIRS-1:0] pass_valid_q;
  jfh_pass_t [NPAIRS-1:0] pass_q;
  logic [NPAIRS-1:0][1:0] drain_list_update_valid;
  feed_t [NPAIRS-1:0] drain_list_update_feed;
  pos_t [NPAIRS-1:0][1:0] drain_list_update_pos;
  logic [NPAIRS-1:0][1:0] drain_list_update_known;
  head_t [NPAIRS-1:0][1:0] drain_list_update_cache;
  logic [NPAIRS-1:0][1:0] drain_store_read_valid;
  logic [NPAIRS-1:0][1:0][ROW_ADDR_W-1:0] drain_store_read_row;
  logic [NPAIRS-1:0][1:0][DR_TAG_W-1:0] drain_store_read_tag;
  logic [NPAIRS-1:0][1:0] drain_read_grant;
  logic [NPAIRS-1:0][1:0] drain_data_valid;
  logic [NPAIRS-1:0][1:0][DR_TAG_W-1:0] drain_data_tag;
  logic [NPAIRS-1:0][1:0][ROW_W-1:0] drain_data;
  logic [NPAIRS-1:0][1:0] drain_link_valid;
  logic [NPAIRS-1:0][1:0][PAGE_W-1:0] drain_link_page;
  logic [NPAIRS-1:0][1:0] drain_link_grant;
  logic [NPAIRS-1:0][1:0] drain_link_data_valid;
  logic [PAGE_W-1:0] link_drain_next;
  logic [NPAIRS-1:0] drain_release_valid;
  logic [NPAIRS-1:0][PAGE_W-1:0] drain_release_page;
  logic [NPAIRS-1:0] drain_rsv_release_valid;
  feed_t [NPAIRS-1:0] drain_rsv_release_feed;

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
  logic [NFEEDS-1:0] output_pending;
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
        .feed_drain_point(run_point_q),
        .feed_drain_epoch(run_epoch_q),
        .feed_drain_reload(feed_reload),
        .feed_drain_session(session_q),
        .feed_drain_loss_stop(feed_loss_stop),
        .feed_drain_loss_first(loss_first_q),
        .feed_drain_loss_end(loss_end_q),
        .drain_feed_busy(drain_feed_busy[pair]),
        .drain_feed_output(drain_feed_output[pair]),
        .drain_feed_run_valid(drain_feed_run_valid[pair]),
        .drain_feed_run(drain_feed_run[pair]),
        .drain_feed_dset_valid(drain_feed_dset_valid[pair]),
        .drain_feed_dset(drain_feed_dset[pair]),
        .drain_feed_loss_issued(drain_feed_loss_issued[pair]),
        .drain_feed_loss_issued_feed(drain_feed_loss_issued_feed[pair]),
        .drain_feed_loss_done(drain_feed_loss_done[pair]),
        .drain_feed_loss_done_feed(drain_feed_loss_done_feed[pair]),
        .drain_feed_mode_done(drain_feed_mode_done[pair]),
        .drain_feed_mode_ses(drain_feed_mode_ses[pair]),
        .drain_feed_mode_feed(drain_feed_mode_feed[pair]),
        .drain_feed_pass_valid(drain_pass_valid[pair]),
        .drain_feed_pass(drain_pass[pair]),
        .drain_list_update_valid(drain_list_update_valid[pair]),
        .drain_list_update_feed(drain_list_update_feed[pair]),
        .drain_list_update_pos(drain_list_update_pos[pair]),
        .drain_list_update_known(drain_list_update_known[pair]),
        .drain_list_update_cache(drain_list_update_cache[pair]),
        .drain_store_read_valid(drain_store_read_valid[pair]),
        .drain_store_read_row(drain_store_read_row[pair]),
        .drain_store_read_tag(drain_store_read_tag[pair]),
        .store_drain_read_grant(drain_read_grant[pair]),
        .store_drain_data_valid(drain_data_valid[pair]),
        .store_drain_data_tag(drain_data_tag[pair]),
        .store_drain_data(drain_data[pair]),
        .drain_link_valid(drain_link_valid[pair]),
        .drain_link_page(drain_link_page[pair]),
        .link_drain_grant(drain_link_grant[pair]),
        .link_drain_data_valid(drain_link_data_valid[pair]),
        .link_drain_next(link_drain_next),
        .drain_release_valid(drain_release_valid[pair]),
        .drain_release_page(drain_release_page[pair]),
        .release_drain_ready(free_release_ready[NLANES+pair]),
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

    // reader l * NPAIRS + pair serves list l of the pair
    for (genvar l = 0; l < 2; l++) begin : g_port
      assign read_valid[l*NPAIRS+pair] = drain_store_read_valid[pair][l];
      assign read_row[l*NPAIRS+pair] = drain_store_read_row[pair][l];
      assign read_tag[l*NPAIRS+pair] = drain_store_read_tag[pair][l];
      assign drain_read_grant[pair][l] = read_grant[l*NPAIRS+pair];
      assign drain_data_valid[pair][l] = read_data_valid[l*NPAIRS+pair];
      assign drain_data_tag[pair][l] = read_data_tag[l*NPAIRS+pair];
      assign drain_data[pair][l] = read_data[l*NPAIRS+pair];
      assign link_read_valid[l*NPAIRS+pair] = drain_link_valid[pair][l];
      assign link_read_page[l*NPAIRS+pair] = drain_link_page[pair][l];
      assign drain_link_grant[pair][l] = link_read_grant[l*NPAIRS+pair];
      assign drain_link_data_valid[pair][l] = link_read_data_valid[l*NPAIRS+pair];
    end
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
      release_free_valid[NLANES+pair] = drain_release_valid[pair];
      release_free_page[NLANES+pair] = drain_release_page[pair];
      release_rsv_valid[pair] = drain_rsv_release_valid[pair];
      release_rsv_feed[pair] = drain_rsv_release_feed[pair];
    end
    release_free_valid[MANAGER] = manager_valid;
    release_free_page[MANAGER]  = manager_page;
    release_rsv_valid[NPAIRS]   = manager_take && !flush_q[manager_feed];
    release_rsv_feed[NPAIRS]    = manager_feed;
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
      .gb_csr_pool_pages(gb_csr_pool_pages),
      .gb_csr_floor_held(rsv_floor_held)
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
    output_pending = '0;
    for (int pair = 0; pair < NPAIRS; pair++) begin
      serving = serving | drain_feed_busy[pair];
      output_pending = output_pending | drain_feed_output[pair];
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

  // a drain point set from jfh_arb or a clear reloads a stream's running point
  always_comb begin
    feed_reload = csr_feed_clear;
    for (int lane = 0; lane < NLANES; lane++) begin
      if (arb_gb_dset_valid[lane]) begin
        feed_reload[arb_gb_dset[lane].feed] = 1'b1;
      end
    end
  end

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

  // list state, decoded per list so each list has its own write enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q <= '0;
      orphan_valid_q <= '0;
      orphan_page_q <= '0;
    end else begin
      for (int f = 0; f < NFEEDS; f++) begin
        for (int l = 0; l < 2; l++) begin
          pos_t head_now;
          head_now = list_q[f][l].head;
          for (int pair = 0; pair < NPAIRS; pair++) begin
            if (drain_list_update_valid[pair][l] &&
                (drain_list_update_feed[pair] == feed_t'(f))) begin
              list_q[f][l].head  <= drain_list_update_pos[pair][l];
              list_q[f][l].known <= drain_list_update_known[pair][l];
              list_q[f][l].cache <= drain_list_update_cache[pair][l];
              head_now = drain_list_update_pos[pair][l];
            end
          end

          if (manager_take && (manager_feed == feed_t'(f)) && (manager_list == l[0])) begin
            if (manager_orphan) begin
              orphan_valid_q[f][l] <= 1'b0;
            end else begin
              list_q[f][l].has_page <= 1'b0;
            end
          end

          for (int lane = 0; lane < NLANES; lane++) begin
            if (write_list_commit[lane] && (write_list_commit_feed[lane] == feed_t'(f)) &&
                (write_list_commit_list[lane] == jfh_list_e'(l))) begin
              logic empty_now;
              empty_now = !list_q[f][l].has_page || (head_now == list_q[f][l].tail);
              list_q[f][l].has_page <= 1'b1;
              list_q[f][l].tail <= write_list_end[lane];
              // A drain serving the feed has loaded the old tail as the list head, and
              // gives its page back when it follows the link, so the head stays there.
              if (empty_now) begin
                list_q[f][l].known <= 1'b1;
                list_q[f][l].cache <= write_list_head[lane];
                if (!list_q[f][l].has_page || !serving[f]) begin
                  list_q[f][l].head <= write_list_start[lane];
                end
                if (list_q[f][l].has_page && !serving[f] &&
                    (write_list_start[lane].page != list_q[f][l].tail.page)) begin
                  orphan_valid_q[f][l] <= 1'b1;
                  orphan_page_q[f][l]  <= list_q[f][l].tail.page;
                end
              end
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
      run_point_q <= '0;
      run_epoch_q <= '0;
      loss_pending_q <= '0;
      loss_issued_q <= '0;
      loss_first_q <= '0;
      loss_end_q <= '0;
      loss_next_q <= '0;
      loss_next_first_q <= '0;
      loss_next_end_q <= '0;
      epoch_close_q <= '0;
      epoch_joined_q <= '0;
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
        if (drain_feed_run_valid[pair]) begin
          run_point_q[drain_feed_run[pair].feed] <= drain_feed_run[pair].seq;
          run_epoch_q[drain_feed_run[pair].feed] <= drain_feed_run[pair].epoch;
        end
        if (drain_feed_loss_issued[pair]) begin
          loss_issued_q[drain_feed_loss_issued_feed[pair]] <= 1'b1;
        end
        // a close's second range follows its first
        if (drain_feed_loss_done[pair]) begin
          feed_t done_feed;
          done_feed = drain_feed_loss_done_feed[pair];
          loss_pending_q[done_feed] <= loss_next_q[done_feed];
          loss_issued_q[done_feed] <= 1'b0;
          loss_next_q[done_feed] <= 1'b0;
          if (loss_next_q[done_feed]) begin
            loss_first_q[done_feed] <= loss_next_first_q[done_feed];
            loss_end_q[done_feed]   <= loss_next_end_q[done_feed];
          end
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
          run_point_q[arb_gb_dset[lane].feed]   <= arb_gb_dset[lane].seq;
          run_epoch_q[arb_gb_dset[lane].feed]   <= arb_gb_dset[lane].epoch;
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
          CLOSE_EPOCH, CLOSE_DISABLE: begin
            if (arb_gb_close.kind == CLOSE_EPOCH) begin
              epoch_close_q[arb_gb_close.feed] <= 1'b1;
              session_q[arb_gb_close.feed] <= arb_gb_close.session;
            end else begin
              disable_q[arb_gb_close.feed] <= 1'b1;
            end
            // jfh_arb sends a close only once its earlier loss range has gone out
            if (arb_gb_close.first != arb_gb_close.last_end) begin
              loss_pending_q[arb_gb_close.feed] <= 1'b1;
              loss_issued_q[arb_gb_close.feed] <= 1'b0;
              loss_first_q[arb_gb_close.feed] <= arb_gb_close.first;
              loss_end_q[arb_gb_close.feed] <= arb_gb_close.last_end;
              loss_next_q[arb_gb_close.feed] <=
                  arb_gb_close.next_first != arb_gb_close.next_last_end;
              loss_next_first_q[arb_gb_close.feed] <= arb_gb_close.next_first;
              loss_next_end_q[arb_gb_close.feed] <= arb_gb_close.next_last_end;
            end
          end
          default: ;
        endcase
      end

      // new epoch's first append joined
      for (int lane = 0; lane < NLANES; lane++) begin
        if (write_list_commit[lane] && (write_list_commit_list[lane] == LIST_BUF) &&
            (write_list_head[lane].epoch != run_epoch_q[write_list_commit_feed[lane]])) begin
          epoch_joined_q[write_list_commit_feed[lane]] <= 1'b1;
        end
      end
      // a session change that was not buffered comes with its old appends all joined
      if (arb_gb_close_valid && (arb_gb_close.kind == CLOSE_EPOCH) && arb_gb_close.joined) begin
        epoch_joined_q[arb_gb_close.feed] <= 1'b1;
      end
      for (int pair = 0; pair < NPAIRS; pair++) begin
        if (drain_feed_mode_done[pair] && drain_feed_mode_ses[pair]) begin
          epoch_joined_q[drain_feed_mode_feed[pair]] <= 1'b0;
        end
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
          run_point_q[f] <= '0;
          run_epoch_q[f] <= 1'b0;
          loss_pending_q[f] <= 1'b0;
          loss_issued_q[f] <= 1'b0;
          loss_next_q[f] <= 1'b0;
          epoch_close_q[f] <= 1'b0;
          epoch_joined_q[f] <= 1'b0;
          disable_q[f] <= 1'b0;
          flush_q[f] <= list_q[f][0].has_page || list_q[f][1].has_page;
          hole_reported_q[f] <= 1'b0;
        end
      end
    end
  end

  // next drain action per feed, against the running drain point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= '0;
    end else begin
      for (int f = 0; f < NFEEDS; f++) begin
        act_t act;
        logic [1:0] unknown;
        logic [1:0] current;
        logic [1:0] covered;
        logic [1:0] ready;
        logic lower;
        logic epoch_ready;
        seq_t point;

        point = run_point_q[f];
        for (int l = 0; l < 2; l++) begin
          seq_t head_seq;
          logic [COUNT_W-1:0] head_count;
          head_seq = list_q[f][l].cache.seq;
          head_count = list_q[f][l].cache.count;
          unknown[l] = list_nonempty[f][l] && !list_q[f][l].known;
          current[l] = list_nonempty[f][l] && list_q[f][l].known &&
              (list_q[f][l].cache.epoch == run_epoch_q[f]);
          covered[l] = current[l] && ((head_count == '0) ? seq_at_or_before(head_seq, point) :
                                      seq_at_or_before(head_seq + seq_t'(head_count), point));
          ready[l] = current[l] && seq_at_or_before(head_seq, point);
        end
        lower = current[1] &&
            !(current[0] && seq_at_or_before(list_q[f][0].cache.seq, list_q[f][1].cache.seq));

        // An epoch close acts once the new epoch's first append has joined, because appends of
        // the old epoch that committed before the close can still be on their way to the list.
        epoch_ready = epoch_close_q[f] && epoch_joined_q[f];

        act = '0;
        act.kind = ACT_NONE;
        act.first = point;
        if (flush_q[f]) begin
          act.silent = 1'b1;
          act.kind   = (list_nonempty[f] != '0) ? ACT_RUN : ACT_DONE;
        end else if (loss_pending_q[f] && !loss_issued_q[f] && seq_at_or_before(
                loss_first_q[f], point
            )) begin
          act.kind   = ACT_GAP;
          act.loss   = 1'b1;
          act.target = seq_before(point, loss_end_q[f]) ? loss_end_q[f] : point;
        end else if ((unknown | covered | ready) != '0) begin
          act.kind = ACT_RUN;
        end else if ((disable_q[f] || epoch_ready) && (current != '0)) begin
          act.kind   = ACT_GAP;
          act.target = list_q[f][lower].cache.seq;
        end else if (epoch_ready && !loss_pending_q[f]) begin
          act.kind = ACT_SES;
        end else if (disable_q[f] && (list_nonempty[f] == '0) && !loss_pending_q[f]) begin
          act.kind = ACT_DONE;
        end
        act_q[f] <= act;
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
        if (!serving[f] && !output_pending[f] && (run_point_q[f] == drain_point_q[f]) &&
            (run_epoch_q[f] == drain_epoch_q[f]) && !flush_q[f] && !loss_pending_q[f] &&
            !epoch_close_q[f] &&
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
            (writer_busy[f] != '0) || (orphan_valid_q[f] != '0) || output_pending[f] ||
            serving[f] || loss_pending_q[f] || loss_next_q[f] ||
            epoch_close_q[f] || disable_q[f] || flush_q[f];
      end
    end
  end

  assign gb_csr_feed_busy = busy_q | rsv_floor_held;
  assign gb_arb_drain_seq = drain_point_q;
  assign gb_arb_drain_epoch = drain_epoch_q;
  assign gb_arb_loss_pending = loss_pending_q | loss_next_q;
  assign gb_arb_hole_valid = hole_valid_q;
  assign gb_arb_hole = hole_q;

  // drain passes, registered to keep the drain's decision off jfh_arb's hole counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q <= '0;
    end else begin
      pass_valid_q <= drain_pass_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < NPAIRS; pair++) begin
      if (drain_pass_valid[pair]) begin
        pass_q[pair] <= drain_pass[pair];
      end
    end
  end

  assign gb_arb_pass_valid = pass_valid_q;
  assign gb_arb_pass = pass_q;

endmodule
