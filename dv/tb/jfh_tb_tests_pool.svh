  // BUF_STATUS against the page model at the case's checkpoints
  task automatic pool_checkpoints(longint start);
    foreach (env.checkpoints[i]) begin
      int free;
      int pool;
      until_cycle(start + env.checkpoints[i]);
      read_buffer_status(free, pool);
      note($sformatf(
           "pool: checkpoint %0d, FREE %0d POOL %0d, model %0d and %0d",
           i,
           free,
           pool,
           env.model.free_pages(),
           env.model.pool_pages()
           ));
      if (free != env.model.free_pages() || pool != env.model.pool_pages())
        fail($sformatf(
             "BUF_STATUS FREE %0d POOL %0d at checkpoint %0d, model %0d and %0d",
             free,
             pool,
             i,
             env.model.free_pages(),
             env.model.pool_pages()
             ));
    end
  endtask

  // the pool tests refuse frames only while their feed has a gap, so every refusal is followed
  // by a GAP of its feed within the limit
  function automatic void pool_expect_losses(longint limit);
    foreach (env.model.pressure_cycle[f]) begin
      int next = 0;
      foreach (env.model.pressure_cycle[f][i]) begin
        longint refused = env.model.pressure_cycle[f][i];
        while (gap_at.exists(f) && next < gap_at[f].size() && gap_at[f][next] < refused) next++;
        if (!gap_at.exists(f) || next >= gap_at[f].size() || gap_at[f][next] > refused + limit)
          fail($sformatf(
               "feed %0d: no GAP within %0d cycles of the refusal at cycle %0d", f, limit, refused));
        else begin
          note($sformatf(
               "feed %0d: GAP %0d cycles after the refusal at cycle %0d",
               f,
               gap_at[f][next] - refused,
               refused
               ));
          next++;
        end
      end
    end
  endfunction

  task automatic pool_setup(string name);
    setup(name);
    env.model.page_check = 1'b1;
    env.model.npages = NPAGES;
    env.model.page_rows = PAGE_ROWS;
    env.model.floor_pages = int'(env.global_cfg.floor_pages);
    env.server.answer = 1'b0;
    monitor_recovery();
  endtask

  // refusals, floor grants and BUF_STATUS of a case against the page model
  task automatic pool_run(string name, int quota_refusals, int pool_refusals, int floor_grants);
    longint start;
    int free;
    int pool;
    pool_setup(name);
    start = cycle;
    start_traffic();
    pool_checkpoints(start);
    env.drain(3000, 400000);
    monitor_on = 1'b0;
    pool_expect_losses(400);
    finish_checks(1'b0);
    read_buffer_status(free, pool);
    if (free != NPAGES || pool != env.model.pool_pages())
      fail($sformatf(
           "BUF_STATUS FREE %0d POOL %0d after the drain, expected %0d and %0d",
           free,
           pool,
           NPAGES,
           env.model.pool_pages()
           ));
    note($sformatf(
         "pool: %0d quota refusals, %0d pool refusals, %0d floor grants with the pool empty",
         env.model.quota_refusals,
         env.model.pool_refusals,
         env.model.floor_grants_empty
         ));
    if (env.model.quota_refusals != quota_refusals || env.model.pool_refusals != pool_refusals ||
        env.model.floor_grants_empty != floor_grants)
      fail($sformatf(
           "pool: the case should reach %0d quota refusals, %0d pool refusals and %0d floor grants",
           quota_refusals,
           pool_refusals,
           floor_grants
           ));
  endtask

  // refusals swept across the end of the frame that opens a gap (pair 0) and across the
  // request of the gap (pair 1); every refusal declares the gap lost at once
  task automatic test_pool_race();
    pool_setup("pool_race");
    start_traffic();
    env.drain(3000, 400000);
    monitor_on = 1'b0;
    pool_expect_losses(200);
    finish_checks(1'b0);
    foreach (env.model.pressure_cycle[f])
      note($sformatf(
           "race: feed %0d, %0d refusals, %0d GAP records, %0d requests",
           f,
           env.model.pressure_cycle[f].size(),
           env.board.gap_records[f],
           env.server.feed_requests.exists(
               f
           ) ? env.server.feed_requests[f] : 0
           ));
    if (env.model.quota_refusals != 41)
      fail($sformatf("race: %0d quota refusals, expected 41", env.model.quota_refusals));
    if (env.board.gap_records[0] != 16 || env.board.gap_records[3] != 25)
      fail($sformatf(
           "race: %0d and %0d GAP records, expected 16 and 25",
           env.board.gap_records[0],
           env.board.gap_records[3]
           ));
  endtask

  task automatic run_pool(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "pool_pressure": pool_run(name, 1, 3, 9);
      "pool_samecycle": pool_run(name, 1, 4, 0);
      "pool_race": test_pool_race();
      default: handled = 1'b0;
    endcase
  endtask
