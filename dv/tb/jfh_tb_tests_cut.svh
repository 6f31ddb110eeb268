  // MSG records of a frame as the wire carried it: whole messages, the cut message's bytes
  // followed by zeros, and no record from a length that did not arrive whole or that runs past
  // the IP total length
  function automatic int cut_expected(jfh_frame frame, ref int lengths[$], ref int starts[$]);
    int position = frame.area_offset;
    int arrived = frame.data.size();
    lengths.delete();
    starts.delete();
    for (int i = 0; i < frame.count; i++) begin
      int length;
      if (position + 2 > arrived || position + 2 > frame.ip_end) break;
      length = get16(frame.data, position);
      if (length <= 0 || position + 2 + length > frame.ip_end) break;
      lengths.push_back(length);
      starts.push_back(position + 2);
      if (position + 2 + length > arrived) break;
      position += 2 + length;
    end
    return lengths.size();
  endfunction

  function automatic void cut_check_frame(jfh_record end_record, jfh_record messages[$]);
    jfh_frame frame = env.board.find_end(end_record, 1'b1);
    int lengths[$];
    int starts[$];
    int first;
    int expected;
    if (frame == null) begin
      fail($sformatf("%s: no ingress frame", end_record.describe()));
      return;
    end
    expected = cut_expected(frame, lengths, starts);
    first = int'(env.model.wrap(end_record.user.seq - frame.seq));
    if (messages.size() != ((expected > first) ? expected - first : 0)) begin
      fail($sformatf(
           "%s: %0d MSG records from %s cut at %0d bytes, expected %0d",
           end_record.describe(),
           messages.size(),
           frame.describe(),
           frame.data.size(),
           (expected > first) ? expected - first : 0
           ));
      return;
    end
    foreach (messages[i]) begin
      int index = first + i;
      jfh_record record = messages[i];
      if (int'(record.user.length) != lengths[index] || record.data.size() != lengths[index]) begin
        fail($sformatf(
             "%s: length %0d, %0d bytes, expected %0d in %s cut at %0d bytes",
             record.describe(),
             record.user.length,
             record.data.size(),
             lengths[index],
             frame.describe(),
             frame.data.size()
             ));
        continue;
      end
      for (int b = 0; b < lengths[index]; b++) begin
        int at = starts[index] + b;
        byte unsigned wanted = (at < frame.data.size()) ? frame.data[at] : 8'h00;
        if (record.data[b] != wanted) begin
          fail($sformatf(
               "%s: byte %0d is %02x, expected %02x, %s cut at %0d bytes",
               record.describe(),
               b,
               record.data[b],
               wanted,
               frame.describe(),
               frame.data.size()
               ));
          break;
        end
      end
    end
  endfunction

  // Cut frames on both pairs, with bytes on the null lanes of every last beat. A cut frame whose
  // END arrives before its decision leaves no record. On pair 1 the cut frames follow the good
  // copy before them closely and find the output busy, so they are buffered and end there.
  task automatic test_cut_frame_bytes();
    jfh_frame cut[NPAIRS][$];
    bit ended[u64_t];
    int cut_ended[NPAIRS];
    bit through[$];
    int buffered = 0;
    int drained = 0;
    setup("cut_frame_bytes");
    foreach (env.macs[i]) env.macs[i].null_byte = 8'h05;
    env.outs[1].ready_percent = 20;
    start_traffic();
    env.drain(5000, 400000);
    finish_checks();

    foreach (env.ingress_log[i]) begin
      jfh_frame frame = env.ingress_log[i];
      if (frame.kind == FRAME_COUNTED && frame.framing_error && frame.line < NLINES)
        cut[frame.line/2].push_back(frame);
    end
    for (int p = 0; p < 2; p++) begin
      jfh_record messages[$];
      ended.delete();
      foreach (env.outs[p].records[i]) begin
        jfh_record record = env.outs[p].records[i];
        if (record.user.kind == REC_MSG) begin
          messages.push_back(record);
        end else if (record.user.kind == REC_END) begin
          if (record.user.framing_error) begin
            ended[record.user.timestamp] = 1'b1;
            cut_check_frame(record, messages);
          end
          if (record.user.buffered) drained++;
          messages.delete();
        end
      end
      foreach (cut[p][i]) if (ended.exists(cut[p][i].timestamp)) cut_ended[p]++;
      // a cut point that cut through on pair 0 and left no record on pair 1 was buffered there
      if (p == 0) foreach (cut[0][i]) through.push_back(ended.exists(cut[0][i].timestamp));
      else
        foreach (cut[1][i])
          if (i < through.size() && through[i] && !ended.exists(cut[1][i].timestamp)) buffered++;
      note($sformatf(
           "cut frames: pair %0d, %0d sent, %0d with records at the output", p, cut[p].size(),
           cut_ended[p]
           ));
    end
    note($sformatf("cut frames: %0d buffered on pair 1, %0d drained frames", buffered, drained));
    if (cut[0].size() == 0 || cut_ended[0] == 0) fail("pair 0: no cut frame reached the output");
    if (buffered == 0) fail("pair 1: no cut frame was buffered");
    if (drained == 0) fail("pair 1: no frame was drained");
  endtask

  task automatic run_cut(string name, output bit handled);
    handled = 1'b1;
    case (name)
      "cut_frame_bytes": test_cut_frame_bytes();
      default: handled = 1'b0;
    endcase
  endtask
