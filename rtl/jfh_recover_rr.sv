module jfh_recover_rr #(
    parameter  int WIDTH   = 8,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] pick_request,
    input  logic [INDEX_W-1:0] pick_last,
    output logic               pick_valid,
    output logic [INDEX_W-1:0] pick_index
);

  localparam int LEAVES = 2 ** $clog2(2 * WIDTH);
  localparam int LEVELS = $clog2(LEAVES);
  localparam int LEAF_W = $clog2(LEAVES);

  logic [WIDTH-1:0] after_last;
  logic [LEAVES-1:0] leaf_request;
  logic [LEVELS:0][LEAVES-1:0] node_valid;
  logic [LEVELS:0][LEAVES-1:0][LEAF_W-1:0] node_index;
  logic [LEAF_W-1:0] winner;

  // requests after the last grant take the low half
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      after_last[i] = (INDEX_W'(i) > pick_last);
    end
  end

  always_comb begin
    leaf_request = '0;
    leaf_request[WIDTH-1:0] = pick_request & after_last;
    leaf_request[2*WIDTH-1:WIDTH] = pick_request;
  end

  // lowest leaf wins, one level per stage of the tree
  always_comb begin
    node_valid = '0;
    node_index = '0;
    for (int i = 0; i < LEAVES; i++) begin
      node_valid[0][i] = leaf_request[i];
      node_index[0][i] = LEAF_W'(i);
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int i = 0; i < (LEAVES >> level); i++) begin
        node_valid[level][i] = node_valid[level-1][2*i] || node_valid[level-1][2*i+1];
        node_index[level][i] = node_valid[level-1][2*i] ? node_index[level-1][2*i]
                                                       : node_index[level-1][2*i+1];
      end
    end
  end

  assign winner = node_index[LEVELS][0];
  assign pick_valid = node_valid[LEVELS][0];
  assign pick_index = (winner >= LEAF_W'(WIDTH)) ? INDEX_W'(winner - LEAF_W'(WIDTH))
                                                 : INDEX_W'(winner);

endmodule
