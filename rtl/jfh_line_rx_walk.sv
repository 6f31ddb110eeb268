module jfh_line_rx_walk
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               parse_walk_valid,
    input logic               parse_walk_first,
    input logic               parse_walk_final,
    input logic [ WORD_W-1:0] parse_walk_data,
    input logic [COUNT_W-1:0] parse_walk_count,
    input logic [        3:0] parse_walk_end,

    output logic              walk_parse_ok,
    output logic [KEEP_W-1:0] walk_parse_prefix
);

  localparam int BYTES = WORD_W / 8;
  localparam int SKIP_W = 17;
  localparam int STEPS = 3;

  // index BYTES is the prefix carried over from byte 7 of the previous word
  localparam int CARRIED = BYTES;
  localparam logic [2:0] FirstPrefix = 3'd6;

  logic [SKIP_W-1:0] skip_q;
  logic near_q;
  logic half_q;
  logic [7:0] half_byte_q;
  logic [COUNT_W-1:0] remaining_q;
  logic error_q;

  logic [7:0] data_byte[BYTES];
  logic [15:0] length[BYTES+1];
  logic [4:0] next_low[BYTES+1];
  logic next_small[BYTES+1];
  logic next_inside[BYTES+1];
  logic [SKIP_W-1:0] next_carry[BYTES+1];

  logic start_valid;
  logic start_carried;
  logic [2:0] start_position;
  logic [COUNT_W-1:0] remaining;
  logic [COUNT_W-1:0] remaining_less[STEPS+1];
  logic remaining_is[STEPS+1];

  logic [1:0] prefixes;
  logic [BYTES-1:0] prefix_at;
  logic zero_length;
  logic overrun;
  logic half_next;
  logic reached_end;
  logic [SKIP_W-1:0] skip_next;
  logic near_next;

  // next boundary from every byte offset
  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      data_byte[b] = parse_walk_data[8*b+:8];
    end

    for (int o = 0; o < BYTES; o++) begin
      length[o] = (o < BYTES - 1) ? {data_byte[o], data_byte[(o+1)%BYTES]} : '0;
      next_low[o] = 5'(length[o][3:0]) + 5'(o + 2);
      next_carry[o] = SKIP_W'(length[o]) + SKIP_W'(o + 2) - SKIP_W'(BYTES);
    end
    length[CARRIED] = {half_byte_q, data_byte[0]};
    next_low[CARRIED] = 5'(length[CARRIED][3:0]) + 5'd1;
    next_carry[CARRIED] = SKIP_W'(length[CARRIED]) + SKIP_W'(1) - SKIP_W'(BYTES);

    for (int o = 0; o <= BYTES; o++) begin
      next_small[o]  = (length[o][15:4] == '0) && !next_low[o][4];
      next_inside[o] = next_small[o] && (next_low[o][3:0] < 4'(BYTES));
    end
  end

  // where the walk enters this word
  always_comb begin
    start_valid = 1'b0;
    start_carried = 1'b0;
    start_position = '0;
    if (parse_walk_first) begin
      start_valid = 1'b1;
      start_position = FirstPrefix;
    end else if (half_q) begin
      start_valid   = 1'b1;
      start_carried = 1'b1;
    end else if (near_q) begin
      start_valid = 1'b1;
      start_position = skip_q[2:0];
    end
  end

  // message count after up to three prefixes, ahead of the walk
  always_comb begin
    remaining = parse_walk_first ? parse_walk_count : remaining_q;
    for (int k = 0; k <= STEPS; k++) begin
      remaining_less[k] = remaining - COUNT_W'(k);
      remaining_is[k]   = (remaining == COUNT_W'(k));
    end
  end

  // unrolled walk, at most three prefixes start in one word
  always_comb begin
    logic active;
    logic carried;
    logic [2:0] position;
    logic [3:0] index;

    index = '0;
    overrun = 1'b0;
    active = start_valid;
    carried = start_carried;
    position = start_position;
    prefixes = '0;
    prefix_at = '0;
    zero_length = 1'b0;
    half_next = 1'b0;
    reached_end = 1'b0;
    skip_next = skip_q - SKIP_W'(BYTES);
    near_next = (skip_q < SKIP_W'(2 * BYTES));
    if (!start_valid) begin
      reached_end = (skip_q == SKIP_W'(parse_walk_end));
    end

    for (int step = 0; step < STEPS; step++) begin
      if (active) begin
        index = carried ? 4'(CARRIED) : {1'b0, position};
        if (!carried && parse_walk_final && ({1'b0, position} >= parse_walk_end)) begin
          active = 1'b0;
          reached_end = ({1'b0, position} == parse_walk_end);
        end else if (!carried && (position == 3'(BYTES - 1))) begin
          active = 1'b0;
          prefixes = prefixes + 1'b1;
          prefix_at[position] = 1'b1;
          half_next = 1'b1;
        end else begin
          if (!carried) begin
            prefixes = prefixes + 1'b1;
            prefix_at[position] = 1'b1;
          end
          zero_length = zero_length || (length[index] == '0);
          if (next_inside[index]) begin
            carried  = 1'b0;
            position = next_low[index][2:0];
          end else begin
            active = 1'b0;
            skip_next = next_carry[index];
            near_next = next_small[index];
            reached_end = next_small[index] && (next_low[index][3:0] == parse_walk_end);
          end
        end
      end
    end
    overrun = active;
  end

  assign walk_parse_prefix = prefix_at;
  assign walk_parse_ok = reached_end && !half_next && !zero_length && !overrun &&
      !(error_q && !parse_walk_first) && remaining_is[prefixes];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
      near_q <= 1'b0;
      half_q <= 1'b0;
      remaining_q <= '0;
      error_q <= 1'b0;
    end else if (parse_walk_valid) begin
      skip_q <= skip_next;
      near_q <= near_next;
      half_q <= half_next;
      remaining_q <= remaining_less[prefixes];
      error_q <= (error_q && !parse_walk_first) || zero_length || overrun;
    end
  end

  always_ff @(posedge clk) begin
    if (parse_walk_valid) begin
      half_byte_q <= data_byte[BYTES-1];
    end
  end

endmodule
