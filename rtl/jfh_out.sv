module jfh_out
  import jfh_pkg::*;
  import jfh_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         arb_out_ct_start,
    input  jfh_seg_hdr_t arb_out_ct_hdr,
    input  logic         arb_out_ct_valid,
    input  jfh_word_t    arb_out_ct_word,
    output logic         out_arb_ct_ready,
    output logic         out_arb_idle,

    input  logic         gb_out_hdr_valid,
    input  jfh_seg_hdr_t gb_out_hdr,
    output logic         out_gb_hdr_ready,
    input  logic         gb_out_word_valid,
    input  jfh_word_t    gb_out_word,
    output logic         out_gb_word_ready,

    output logic          [WORD_W-1:0] out_app_tdata,
    output logic          [KEEP_W-1:0] out_app_tkeep,
    output logic                       out_app_tlast,
    output jfh_out_user_t              out_app_tuser,
    output logic                       out_app_tvalid,
    input  logic                       app_out_tready,

    output logic [NFEEDS-1:0] out_csr_feed_busy
);

  localparam int TRACK_DEPTH = 2 ** $clog2(SEG_DEPTH + 2);
  localparam int TRACK_PTR_W = $clog2(TRACK_DEPTH);

  jfh_word_t [BUF_DEPTH-1:0] walk_beat_word;
  slot_t walk_beat_write_slot;
  slot_t walk_beat_walk_slot;
  slot_t beat_walk_release_slot;

  logic walk_fifo_item_valid;
  jfh_out_item_t walk_fifo_item;
  logic fifo_walk_item_ready;
  logic walk_fifo_seg_valid;
  jfh_out_seg_t walk_fifo_seg;
  logic fifo_walk_seg_ready;

  logic fifo_beat_item_valid;
  jfh_out_item_t fifo_beat_item;
  logic beat_fifo_item_pop;
  logic fifo_beat_seg_valid;
  jfh_out_seg_t fifo_beat_seg;
  logic beat_fifo_seg_pop;

  logic track_push;
  feed_t track_push_feed;
  logic track_pop;
  logic [TRACK_DEPTH-1:0] track_valid_q;
  feed_t [TRACK_DEPTH-1:0] track_feed_q;
  logic [TRACK_PTR_W-1:0] track_head_q;
  logic [TRACK_PTR_W-1:0] track_tail_q;
  logic [NFEEDS-1:0] track_busy;
  logic [NFEEDS-1:0] track_busy_q;

  // split the area into records
  jfh_out_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .arb_out_ct_start(arb_out_ct_start),
      .arb_out_ct_hdr(arb_out_ct_hdr),
      .arb_out_ct_valid(arb_out_ct_valid),
      .arb_out_ct_word(arb_out_ct_word),
      .out_arb_ct_ready(out_arb_ct_ready),
      .out_arb_idle(out_arb_idle),
      .gb_out_hdr_valid(gb_out_hdr_valid),
      .gb_out_hdr(gb_out_hdr),
      .out_gb_hdr_ready(out_gb_hdr_ready),
      .gb_out_word_valid(gb_out_word_valid),
      .gb_out_word(gb_out_word),
      .out_gb_word_ready(out_gb_word_ready),
      .walk_beat_word(walk_beat_word),
      .walk_beat_write_slot(walk_beat_write_slot),
      .walk_beat_walk_slot(walk_beat_walk_slot),
      .beat_walk_release_slot(beat_walk_release_slot),
      .walk_beat_item_valid(walk_fifo_item_valid),
      .walk_beat_item(walk_fifo_item),
      .beat_walk_item_ready(fifo_walk_item_ready),
      .walk_beat_seg_valid(walk_fifo_seg_valid),
      .walk_beat_seg(walk_fifo_seg),
      .beat_walk_seg_ready(fifo_walk_seg_ready)
  );

  // record and segment queues
  // the queue occupancy is not needed, their ready outputs carry it
  /* verilator lint_off PINCONNECTEMPTY */
  jfh_fifo #(
      .WIDTH($bits(jfh_out_item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_fifo_item_valid),
      .in_ready(fifo_walk_item_ready),
      .in_data(walk_fifo_item),
      .out_valid(fifo_beat_item_valid),
      .out_ready(beat_fifo_item_pop),
      .out_data(fifo_beat_item),
      .count()
  );

  jfh_fifo #(
      .WIDTH($bits(jfh_out_seg_t)),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_fifo_seg_valid),
      .in_ready(fifo_walk_seg_ready),
      .in_data(walk_fifo_seg),
      .out_valid(fifo_beat_seg_valid),
      .out_ready(beat_fifo_seg_pop),
      .out_data(fifo_beat_seg),
      .count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // realign and register the output
  jfh_out_beat u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .walk_beat_word(walk_beat_word),
      .walk_beat_write_slot(walk_beat_write_slot),
      .walk_beat_walk_slot(walk_beat_walk_slot),
      .beat_walk_release_slot(beat_walk_release_slot),
      .walk_beat_item_valid(fifo_beat_item_valid),
      .walk_beat_item(fifo_beat_item),
      .beat_walk_item_pop(beat_fifo_item_pop),
      .walk_beat_seg_valid(fifo_beat_seg_valid),
      .walk_beat_seg(fifo_beat_seg),
      .beat_walk_seg_pop(beat_fifo_seg_pop),
      .out_app_tdata(out_app_tdata),
      .out_app_tkeep(out_app_tkeep),
      .out_app_tlast(out_app_tlast),
      .out_app_tuser(out_app_tuser),
      .out_app_tvalid(out_app_tvalid),
      .app_out_tready(app_out_tready)
  );

  // feeds with a segment inside the lane
  // a segment counts from its accepted header until its END, GAP or SES beat transfers, so a
  // disabled feed stays busy until its last record has left the output register
  assign track_push = (arb_out_ct_start && out_arb_idle) || (gb_out_hdr_valid && out_gb_hdr_ready);
  assign track_push_feed = (arb_out_ct_start && out_arb_idle) ? arb_out_ct_hdr.feed
                                                               : gb_out_hdr.feed;
  assign track_pop = out_app_tvalid && app_out_tready && (out_app_tuser.kind != REC_MSG);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
      track_head_q  <= '0;
      track_tail_q  <= '0;
    end else begin
      if (track_push) begin
        track_valid_q[track_tail_q] <= 1'b1;
        track_tail_q <= track_tail_q + 1'b1;
      end
      if (track_pop) begin
        track_valid_q[track_head_q] <= 1'b0;
        track_head_q <= track_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_push) begin
      track_feed_q[track_tail_q] <= track_push_feed;
    end
  end

  always_comb begin
    track_busy = '0;
    for (int e = 0; e < TRACK_DEPTH; e++) begin
      if (track_valid_q[e]) begin
        track_busy[track_feed_q[e]] = 1'b1;
      end
    end
    if (track_push) begin
      track_busy[track_push_feed] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_busy_q <= '0;
    end else begin
      track_busy_q <= track_busy;
    end
  end

  assign out_csr_feed_busy = track_busy_q;

endmodule
