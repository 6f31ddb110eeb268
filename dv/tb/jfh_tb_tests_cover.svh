  // requests carry the REQ_VLAN tag, and tagged fills arrive on the recovery line
  task automatic test_cover_reqvlan();
    test_recovery("cover_reqvlan", 1'b1, 400);
    if (env.server.requests == 0) fail("cover_reqvlan: no tagged request reached the server");
    review_expect_register(env.feed_reg(0, FEED_GAPS), 4, "feed 0 gaps");
  endtask

  // recovery copies deferred behind line B's fills, heartbeat starts, one-byte trims and short
  // tagged frames, all against the model
  task automatic test_cover_rules();
    test_arbitration("cover_rules", 100);
    if (env.model.line_duplicates[REC_LINE] != 2)
      fail($sformatf(
           "cover_rules: %0d recovery copies were duplicates, expected 2",
           env.model.line_duplicates[REC_LINE]
           ));
    if (env.model.line_fcs_aborts[REC_LINE] != 1)
      fail($sformatf(
           "cover_rules: %0d recovery copies ended bad, expected 1",
           env.model.line_fcs_aborts[REC_LINE]
           ));
    if (env.model.line_malformed[2] != 4)
      fail($sformatf(
           "cover_rules: %0d short tagged frames were malformed, expected 4",
           env.model.line_malformed[2]
           ));
    if (env.model.line_trimmed[3] != 40)
      fail($sformatf(
           "cover_rules: %0d messages trimmed on line 3, expected 40", env.model.line_trimmed[3]));
  endtask

  // requests under a slow tready while line B's late copies fill their gaps, so some requests
  // are taken back before they leave
  task automatic test_cover_withdraw();
    test_recovery("cover_withdraw", 1'b1, 400, 10, 100);
    note($sformatf(
         "cover_withdraw: %0d requests for %0d gaps, %0d recovered",
         env.server.requests,
         env.model.feed_gaps[0],
         env.model.feed_recovered[0]
         ));
    if (env.model.feed_gaps[0] < 6)
      fail($sformatf("cover_withdraw: %0d gaps, expected at least 6", env.model.feed_gaps[0]));
  endtask

  task automatic run_cover(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "cover_reqvlan": test_cover_reqvlan();
      "cover_rules": test_cover_rules();
      "cover_withdraw": test_cover_withdraw();
      default: handled = 1'b0;
    endcase
  endtask
