module jfh_gapbuf_free
  import jfh_pkg::*;
#(
    parameter int NSOURCES = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic [NLANES-1:0] write_free_alloc,
    output logic [NLANES-1:0] free_write_grant,
    output logic [PAGE_W-1:0] free_write_page,

    input  logic [NSOURCES-1:0]             release_free_valid,
    input  logic [NSOURCES-1:0][PAGE_W-1:0] release_free_page,
    output logic [NSOURCES-1:0]             free_release_ready,

    output logic [PAGE_W:0] free_count
);

  localparam int LANE_IDX_W = (NLANES > 1) ? $clog2(NLANES) : 1;
  localparam int SOURCE_W = (NSOURCES > 1) ? $clog2(NSOURCES) : 1;
  localparam int OUT_COUNT_W = $clog2(3);

  logic [PAGE_W:0] fresh_q;
  logic [PAGE_W:0] ring_count_q;
  logic [PAGE_W-1:0] ring_read_q;
  logic [PAGE_W-1:0] ring_write_q;
  logic [PAGE_W:0] free_count_q;
  logic [LANE_IDX_W-1:0] alloc_rr_q;
  logic [SOURCE_W-1:0] release_rr_q;
  logic read_inflight_q;
  logic push_q;
  logic [PAGE_W-1:0] push_page_q;

  logic fresh_left;
  logic pop;
  logic push;
  logic [PAGE_W-1:0] push_page;
  logic ring_read;
  logic [PAGE_W-1:0] ring_data;
  logic out_in_valid;
  logic [PAGE_W-1:0] out_in_page;
  logic out_valid;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_in_ready;

  assign fresh_left = (fresh_q != (PAGE_W + 1)'(NPAGES));

  // allocation, one page a cycle round robin
  always_comb begin
    logic done;
    done = 1'b0;
    free_write_grant = '0;
    for (int k = 0; k < NLANES; k++) begin
      logic [LANE_IDX_W-1:0] l;
      l = LANE_IDX_W'((int'(alloc_rr_q) + k >= NLANES) ? int'(alloc_rr_q) + k - NLANES : int'(alloc_rr_q) + k);
      if (!done && out_valid && write_free_alloc[l]) begin
        free_write_grant[l] = 1'b1;
        done = 1'b1;
      end
    end
    pop = done;
  end

  // release, one page a cycle round robin
  always_comb begin
    logic done;
    done = 1'b0;
    free_release_ready = '0;
    for (int k = 0; k < NSOURCES; k++) begin
      logic [SOURCE_W-1:0] s;
      s = SOURCE_W'((int'(release_rr_q) + k >= NSOURCES) ? int'(release_rr_q) + k - NSOURCES : int'(release_rr_q) + k);
      if (!done && release_free_valid[s]) begin
        free_release_ready[s] = 1'b1;
        done = 1'b1;
      end
    end
    push = done;
    push_page = '0;
    for (int s = 0; s < NSOURCES; s++) begin
      push_page = push_page | (free_release_ready[s] ? release_free_page[s] : '0);
    end
  end

  // pages never used since reset come first, so the ring needs no initialization
  assign ring_read = !fresh_left && (ring_count_q != '0) &&
      ((32'(out_count) + 32'(read_inflight_q)) < 2);
  assign out_in_valid = read_inflight_q || (fresh_left && !read_inflight_q);
  assign out_in_page = read_inflight_q ? ring_data : fresh_q[PAGE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      ring_count_q <= '0;
      ring_read_q <= '0;
      ring_write_q <= '0;
      free_count_q <= (PAGE_W + 1)'(NPAGES);
      alloc_rr_q <= '0;
      release_rr_q <= '0;
      read_inflight_q <= 1'b0;
      push_q <= 1'b0;
    end else begin
      if (fresh_left && !read_inflight_q && out_in_ready) begin
        fresh_q <= fresh_q + 1'b1;
      end
      read_inflight_q <= ring_read;
      if (ring_read) begin
        ring_read_q <= ring_read_q + 1'b1;
      end
      push_q <= push;
      if (push_q) begin
        ring_write_q <= ring_write_q + 1'b1;
      end
      if (push_q != ring_read) begin
        ring_count_q <= push_q ? ring_count_q + 1'b1 : ring_count_q - 1'b1;
      end
      if (push_q != pop) begin
        free_count_q <= push_q ? free_count_q + 1'b1 : free_count_q - 1'b1;
      end
      for (int l = 0; l < NLANES; l++) begin
        if (free_write_grant[l]) begin
          alloc_rr_q <= (l == NLANES - 1) ? '0 : LANE_IDX_W'(l + 1);
        end
      end
      for (int s = 0; s < NSOURCES; s++) begin
        if (free_release_ready[s]) begin
          release_rr_q <= (s == NSOURCES - 1) ? '0 : SOURCE_W'(s + 1);
        end
      end
    end
  end

  // the ring is written a cycle after the release, off the release arbitration path
  always_ff @(posedge clk) begin
    if (push) begin
      push_page_q <= push_page;
    end
  end

  jfh_ram_1r1w #(
      .DEPTH(NPAGES),
      .WIDTH(PAGE_W)
  ) u_ring (
      .clk(clk),
      .write(push_q),
      .write_addr(ring_write_q),
      .write_data(push_page_q),
      .write_mask({PAGE_W{1'b1}}),
      .read(ring_read),
      .read_addr(ring_read_q),
      .read_data(ring_data)
  );

  // two-entry prefetch covers the ring read latency
  jfh_fifo #(
      .WIDTH(PAGE_W),
      .DEPTH(2)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_in_valid),
      .in_ready(out_in_ready),
      .in_data(out_in_page),
      .out_valid(out_valid),
      .out_ready(pop),
      .out_data(free_write_page),
      .count(out_count)
  );

  // a page waiting for its ring write is already free
  assign free_count = free_count_q + (PAGE_W + 1)'(push_q);

endmodule
