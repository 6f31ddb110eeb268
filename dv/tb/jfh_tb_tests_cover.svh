  // requests carry the REQ_VLAN tag, and tagged fills arrive on the recovery line
  task automatic test_cover_reqvlan();
    test_recovery("cover_reqvlan", 1'b1, 400);
    if (env.server.requests == 0) fail("cover_reqvlan: no tagged request reached the server");
    review_expect_register(env.feed_reg(0, FEED_GAPS), 4, "feed 0 gaps");
  endtask

  task automatic run_cover(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "cover_reqvlan": test_cover_reqvlan();
      default: handled = 1'b0;
    endcase
  endtask
