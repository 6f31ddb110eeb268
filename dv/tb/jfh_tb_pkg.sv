package jfh_tb_pkg;
  import jfh_pkg::*;
  import jfh_reg_pkg::*;
  import jfh_model_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // ptp_fh_time counts picoseconds, 2,560 per cycle
  localparam longint PTP_STEP = 2560;
  localparam longint PTP_START = 64'h0000_0100_0000_0000;
  // The fewest cycles from a drained frame's ingress tlast to its first record at the port in
  // the drain tests. Idle cycles before a record are counted from then at the latest.
  localparam longint DRAIN_REACH = 20;

  longint cycle;
  int errors;
  int shown;
  bit final_phase;

  // traffic errors are shown up to a limit, final checks always
  function automatic void fail(string message);
    errors++;
    if (shown < 40 || final_phase) begin
      $display("ERROR   cycle %0d: %s", cycle, message);
      shown++;
      if (shown == 40 && !final_phase) $display("NOTE    further traffic errors are counted only");
    end
  endfunction

  function automatic void note(string message);
    $display("NOTE    cycle %0d: %s", cycle, message);
  endfunction

  function automatic void put16(ref bytes_t data, input int value);
    data.push_back(8'(value >> 8));
    data.push_back(8'(value));
  endfunction

  function automatic void put32(ref bytes_t data, input logic [31:0] value);
    for (int i = 3; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  function automatic void put64(ref bytes_t data, input u64_t value);
    for (int i = 7; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  function automatic void put48(ref bytes_t data, input logic [47:0] value);
    for (int i = 5; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  // an output record
  class jfh_record;
    int            pair;
    jfh_out_user_t user;
    bytes_t        data;
    u64_t          word;
    longint        first_cycle;
    longint        last_cycle;
    int            beats;
    // cycles with tready low on the pair before the first beat and up to the last beat
    longint        ready_low_first;
    longint        ready_low_last;

    function string describe();
      string kind_name;
      case (user.kind)
        REC_MSG: kind_name = "MSG";
        REC_END: kind_name = "END";
        REC_GAP: kind_name = "GAP";
        default: kind_name = "SES";
      endcase
      return $sformatf(
          "pair %0d %s feed %0d seq %0d length %0d ts %h good %0b fcs %0b framing %0b eos %0b buf %0b word %h",
          pair,
          kind_name,
          user.feed,
          user.seq,
          user.length,
          user.timestamp,
          user.good,
          user.fcs_error,
          user.framing_error,
          user.end_of_session,
          user.buffered,
          word
      );
    endfunction
  endclass

  // behavioral mac, one per line
  class jfh_mac;
    virtual jfh_tb_if vif;
    int               line;
    jfh_frame         queue        [$];
    jfh_frame         current;
    jfh_frame         finished     [$];
    jfh_frame         headers      [$];
    int               beat;
    int               gap_left;
    bit               reset_window;
    bit               unsynced;
    bit               enabled;
    longint           lost_beats;
    // driven on the lanes of a last beat that tkeep marks null
    logic [7:0]       null_byte = 8'h00;

    function new(virtual jfh_tb_if vif, int line);
      this.vif  = vif;
      this.line = line;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    function void flush();
      queue.delete();
      current = null;
    endfunction

    function void drive();
      logic [WORD_W-1:0] data = '0;
      logic [KEEP_W-1:0] keep = '0;
      bit last;
      vif.mac_fh_tvalid[line] = 1'b0;
      vif.mac_fh_tlast[line]  = 1'b0;
      vif.mac_fh_tuser[line]  = 1'b0;
      if (current == null && queue.size() > 0 && (enabled || queue[0].flush)) begin
        current = queue.pop_front();
        gap_left = current.gap;
        beat = 0;
      end
      if (current == null) return;
      if (gap_left > 0) begin
        gap_left--;
        return;
      end
      for (int i = 0; i < KEEP_W; i++) begin
        int index = beat * KEEP_W + i;
        if (index < current.data.size()) begin
          data[8*i+:8] = current.data[index];
          keep[i] = 1'b1;
        end else if (index - current.data.size() < current.stray.size()) begin
          data[8*i+:8] = current.stray[index-current.data.size()];
        end else begin
          data[8*i+:8] = null_byte;
        end
      end
      last = (beat + 1) * KEEP_W >= current.data.size();
      vif.mac_fh_tdata[line] = data;
      vif.mac_fh_tkeep[line] = keep;
      vif.mac_fh_tlast[line] = last;
      vif.mac_fh_tuser[line] = last && current.fcs;
      vif.mac_fh_tvalid[line] = 1'b1;
    endfunction

    function void sample ();
      // the ingress drops beats up to and including its first tlast after reset
      if (!vif.fh_mac_tready[line]) unsynced = 1'b1;
      if (!vif.mac_fh_tvalid[line] || current == null) return;
      if (unsynced && vif.fh_mac_tready[line]) begin
        current.cut_by_reset = 1'b1;
        if (vif.mac_fh_tlast[line]) unsynced = 1'b0;
      end
      // outside reset a refused beat is flagged and the frame is still followed by the model
      if (!vif.fh_mac_tready[line]) begin
        lost_beats++;
        if (reset_window) current.cut_by_reset = 1'b1;
        else if (!current.refused)
          fail(
              $sformatf(
              "line %0d frame %0d: beat %0d sent while fh_mac_tready is low", line, current.id, beat
              ));
        current.refused = 1'b1;
      end
      if (beat == 0) begin
        current.first_cycle = cycle;
        current.timestamp   = vif.ptp_fh_time;
      end
      if (beat == 7) begin
        current.word7_cycle = cycle;
        headers.push_back(current);
      end
      beat++;
      if (vif.mac_fh_tlast[line]) begin
        current.last_cycle = cycle;
        current.sent = 1'b1;
        finished.push_back(current);
        current = null;
      end
    endfunction
  endclass

  // apb4 requester
  class jfh_apb;
    virtual jfh_tb_if vif;
    typedef enum int {
      APB_IDLE,
      APB_SETUP,
      APB_ACCESS
    } apb_state_e;
    apb_state_e              state;
    bit                      busy;
    bit                      done;
    bit                      op_write;
    logic       [ADDR_W-1:0] op_addr;
    logic       [      31:0] op_wdata;
    logic       [       3:0] op_strb   = 4'hf;
    logic       [      31:0] op_rdata;
    bit                      op_error;
    int                      op_waits;
    bit                      pending;
    longint                  accesses;
    longint                  setup_cycle;
    longint                  done_cycle;

    function new(virtual jfh_tb_if vif);
      this.vif = vif;
    endfunction

    function void drive();
      case (state)
        APB_IDLE: begin
          vif.apb_fh_psel = 1'b0;
          vif.apb_fh_penable = 1'b0;
          if (pending) begin
            pending = 1'b0;
            setup_cycle = cycle;
            vif.apb_fh_psel = 1'b1;
            vif.apb_fh_pwrite = op_write;
            vif.apb_fh_paddr = op_addr;
            vif.apb_fh_pwdata = op_wdata;
            vif.apb_fh_pstrb = op_write ? op_strb : 4'h0;
            vif.apb_fh_pprot = 3'b000;
            state = APB_SETUP;
          end
        end
        APB_SETUP: begin
          vif.apb_fh_penable = 1'b1;
          state = APB_ACCESS;
        end
        default: ;
      endcase
    endfunction

    function void sample ();
      if (state != APB_ACCESS) return;
      if (vif.fh_apb_pready === 1'b1) begin
        op_rdata = vif.fh_apb_prdata;
        op_error = vif.fh_apb_pslverr === 1'b1;
        if (!op_write && $isunknown(vif.fh_apb_prdata))
          fail($sformatf("apb read of %h returned unknown data", op_addr));
        done = 1'b1;
        done_cycle = cycle;
        accesses++;
        state = APB_IDLE;
      end else begin
        op_waits++;
      end
    endfunction

    task automatic transfer(bit write, logic [ADDR_W-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error,
                            input logic [3:0] strobe = 4'hf);
      while (busy) @(negedge vif.clk);
      busy = 1'b1;
      op_write = write;
      op_addr = addr;
      op_wdata = wdata;
      op_strb = strobe;
      op_waits = 0;
      done = 1'b0;
      pending = 1'b1;
      while (!done) begin
        @(negedge vif.clk);
        if (op_waits > 64) begin
          fail($sformatf("apb access to %h never completed", addr));
          done = 1'b1;
          state = APB_IDLE;
          op_error = 1'b1;
        end
      end
      rdata = op_rdata;
      error = op_error;
      busy  = 1'b0;
    endtask

    task automatic write(logic [ADDR_W-1:0] addr, logic [31:0] wdata, bit expect_error = 1'b0);
      logic [31:0] rdata;
      bit error;
      transfer(1'b1, addr, wdata, rdata, error);
      if (error != expect_error)
        fail($sformatf(
             "apb write %h <= %h: pslverr %0b, expected %0b", addr, wdata, error, expect_error));
    endtask

    task automatic read(logic [ADDR_W-1:0] addr, output logic [31:0] rdata);
      bit error;
      transfer(1'b0, addr, '0, rdata, error);
      if (error) fail($sformatf("apb read %h: unexpected pslverr", addr));
    endtask
  endclass

  // record stream monitor, one per pair
  class jfh_out_mon;
    virtual jfh_tb_if vif;
    int               pair;
    int               ready_percent;
    longint           stall_left;
    jfh_record        current;
    jfh_record        records         [$];
    jfh_record        inbox           [$];
    longint           beats;
    longint           last_beat_cycle;
    longint           ready_low;
    // cycles of the last few thousand in which the port offered a beat or held tready low, and
    // in which it offered one with tready low
    bit               busy_at         [longint];
    bit               held_at         [longint];

    function new(virtual jfh_tb_if vif, int pair);
      this.vif = vif;
      this.pair = pair;
      ready_percent = 100;
    endfunction

    // no beat offered and tready high in every cycle of [from, to]
    function bit quiet(longint from, longint to);
      for (longint c = from; c <= to; c++) if (busy_at.exists(c)) return 1'b0;
      return 1'b1;
    endfunction

    // a beat offered and held back in every cycle of [from, to]
    function bit held(longint from, longint to);
      for (longint c = from; c <= to; c++) if (!held_at.exists(c)) return 1'b0;
      return 1'b1;
    endfunction

    function void drive();
      bit ready;
      if (stall_left > 0) begin
        stall_left--;
        ready = 1'b0;
      end else begin
        ready = ready_percent >= 100 || ($urandom_range(99) < ready_percent);
      end
      vif.app_fh_tready[pair] = ready;
    endfunction

    function void sample ();
      // reset cuts the record in flight, and its tail never comes
      if (vif.rst_n !== 1'b1 && current != null) begin
        note($sformatf(
             "pair %0d: record seq %0d from cycle %0d cut by reset after %0d beats",
             pair,
             current.user.seq,
             current.first_cycle,
             current.beats
             ));
        current = null;
      end
      if (!vif.app_fh_tready[pair]) ready_low++;
      if (vif.fh_app_tvalid[pair] === 1'b1 || !vif.app_fh_tready[pair]) busy_at[cycle] = 1'b1;
      if (vif.fh_app_tvalid[pair] === 1'b1 && !vif.app_fh_tready[pair]) held_at[cycle] = 1'b1;
      if (cycle % 1024 == 0) begin
        longint oldest;
        while (busy_at.first(oldest) && oldest < cycle - 8192) busy_at.delete(oldest);
        while (held_at.first(oldest) && oldest < cycle - 8192) held_at.delete(oldest);
      end
      if (!(vif.fh_app_tvalid[pair] === 1'b1 && vif.app_fh_tready[pair])) return;
      beats++;
      last_beat_cycle = cycle;
      if (current == null) begin
        current = new();
        current.pair = pair;
        current.user = vif.fh_app_tuser[pair];
        current.first_cycle = cycle;
        current.word = vif.fh_app_tdata[pair];
        current.ready_low_first = ready_low;
      end
      for (int i = 0; i < KEEP_W; i++)
      if (vif.fh_app_tkeep[pair][i]) current.data.push_back(vif.fh_app_tdata[pair][8*i+:8]);
      current.beats++;
      if (vif.fh_app_tlast[pair]) begin
        current.last_cycle = cycle;
        current.ready_low_last = ready_low;
        records.push_back(current);
        inbox.push_back(current);
        current = null;
      end
    endfunction
  endclass

  // retransmission request monitor with a pcap capture
  class jfh_req_mon;
    virtual jfh_tb_if vif;
    int               ready_percent;
    longint           stall_left;
    bytes_t           current;
    longint           first_cycle;
    bit               offered;
    longint           offer_cycle;
    bytes_t           frames        [$];
    longint           frame_cycles  [$];
    longint           offer_cycles  [$];
    int               pcap;

    function new(virtual jfh_tb_if vif);
      this.vif = vif;
      ready_percent = 100;
    endfunction

    function void open(string path);
      pcap = $fopen(path, "wb");
      if (pcap == 0) begin
        fail($sformatf("cannot open %s", path));
        return;
      end
      // pcap global header, little endian, linktype ethernet
      write32(32'ha1b2c3d4);
      write16(16'd2);
      write16(16'd4);
      write32(0);
      write32(0);
      write32(65535);
      write32(1);
    endfunction

    function void write16(logic [15:0] value);
      $fwrite(pcap, "%c%c", value[7:0], value[15:8]);
    endfunction

    function void write32(logic [31:0] value);
      $fwrite(pcap, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    function void capture(const ref bytes_t frame, input longint at_cycle);
      longint picoseconds = at_cycle * PTP_STEP;
      if (pcap == 0) return;
      write32(32'(picoseconds / 64'd1_000_000_000_000));
      write32(32'((picoseconds / 64'd1_000_000) % 64'd1_000_000));
      write32(frame.size());
      write32(frame.size());
      foreach (frame[i]) $fwrite(pcap, "%c", frame[i]);
    endfunction

    function void close();
      if (pcap != 0) $fclose(pcap);
      pcap = 0;
    endfunction

    function void drive();
      bit ready;
      if (stall_left > 0) begin
        stall_left--;
        ready = 1'b0;
      end else begin
        ready = ready_percent >= 100 || ($urandom_range(99) < ready_percent);
      end
      vif.req_fh_tready = ready;
    endfunction

    function void sample ();
      if (vif.rst_n !== 1'b1) begin
        current.delete();
        offered = 1'b0;
      end
      // the cycle a request is first offered, however long tready holds it
      if (vif.fh_req_tvalid === 1'b1 && !offered) begin
        offered = 1'b1;
        offer_cycle = cycle;
      end
      if (!(vif.fh_req_tvalid === 1'b1 && vif.req_fh_tready)) return;
      if (current.size() == 0) first_cycle = cycle;
      for (int i = 0; i < KEEP_W; i++)
      if (vif.fh_req_tkeep[i]) current.push_back(vif.fh_req_tdata[8*i+:8]);
      if (vif.fh_req_tlast) begin
        capture(current, cycle);
        frames.push_back(current);
        frame_cycles.push_back(first_cycle);
        offer_cycles.push_back(offer_cycle);
        offered = 1'b0;
        current.delete();
      end
    endfunction
  endclass

  // how the server answers the requests of one gap
  localparam int GAP_EARLY = 0;
  localparam int GAP_LATE = 1;
  localparam int GAP_SILENT = 2;
  localparam int GAP_AFTER_LOSS = 3;

  // one pending response of the server
  class jfh_response;
    longint due_cycle;
    bytes_t data;
  endclass

  `include "jfh_tb_server.svh"
  `include "jfh_tb_env.svh"
  `include "jfh_tb_tests.svh"

endpackage
