  // A's session change lands while B's append behind the old hole is still on its way to the buffer
  task automatic test_session_skew();
    review_start("session_skew", 1'b1, 300);
    env.drain(5000, 400000);
    finish_checks(1'b0);
    review_expect_stream(0, {"1 G2+1 3 S ", review_range(1, 7)});
    if (env.board.ses_records[0] != 1)
      fail($sformatf("session_skew: %0d SES records, expected 1", env.board.ses_records[0]));
    if (review_source_line(0, 3) != 1) fail("session_skew: old-epoch 3 was not B's copy");
  endtask

  task automatic run_session(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "session_skew": test_session_skew();
      default: handled = 1'b0;
    endcase
  endtask
