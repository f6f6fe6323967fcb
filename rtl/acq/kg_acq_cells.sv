// Search cells with fan-out tree and delay line

module kg_acq_cells
  import kg_pkg::*;
  import kg_acq_pkg::*;
#(
    parameter  int NUM_CELLS  = 1024,
    parameter  int GROUP      = 16,
    parameter  int FANOUT     = 4,
    localparam int NUM_LEAVES = (NUM_CELLS + GROUP - 1) / GROUP
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // tree root, replica one step ahead of the sample
    input  logic                      root_shift,
    input  logic                      root_replica,
    input  logic                      root_valid,
    input  logic                      root_first,
    input  logic                      root_last,
    input  logic                      root_drain,
    input  logic signed [WIPED_W-1:0] root_wiped_i,
    input  logic signed [WIPED_W-1:0] root_wiped_q,
    // shadow of cell 0 and its drain
    output psum_t                     head,
    output logic                      head_drain
);

  typedef struct packed {
    logic                      shift;
    logic                      valid;
    logic                      first;
    logic                      last;
    logic                      drain;
    logic signed [WIPED_W-1:0] wiped_i;
    logic signed [WIPED_W-1:0] wiped_q;
  } token_t;

  typedef logic signed [PSUM_W-1:0] acc_t;

  function automatic int tree_levels();
    int levels;
    int span;
    levels = 1;
    span   = FANOUT;
    while (span < NUM_LEAVES) begin
      levels++;
      span = span * FANOUT;
    end
    return levels;
  endfunction

  localparam int LEVELS = tree_levels();

  // Nodes of a level, the last level being the leaves
  function automatic int level_nodes(input int level);
    int span;
    span = 1;
    for (int index = level; index < LEVELS; index++) span = span * FANOUT;
    return (NUM_LEAVES + span - 1) / span;
  endfunction

  function automatic int level_base(input int level);
    int base;
    base = 0;
    for (int index = 1; index < level; index++) base += level_nodes(index);
    return base;
  endfunction

  localparam int NODES = level_base(LEVELS + 1);
  localparam int LEAF_BASE = level_base(LEVELS);

  token_t root;
  // Keep the copies apart, so synthesis does not join registers with equal inputs
  (* keep *) token_t node[NODES];
  token_t leaf[NUM_LEAVES];
  logic replica_pipe[LEVELS];
  logic [NUM_CELLS-1:0] replica;
  logic [NUM_CELLS-1:0] replica_next;
  acc_t shadow_next_i[NUM_CELLS];
  acc_t shadow_next_q[NUM_CELLS];
  acc_t acc_i[NUM_CELLS];
  acc_t acc_q[NUM_CELLS];
  acc_t shadow_i[NUM_CELLS];
  acc_t shadow_q[NUM_CELLS];

  assign root = '{
          shift: root_shift,
          valid: root_valid,
          first: root_first,
          last: root_last,
          drain: root_drain,
          wiped_i: root_wiped_i,
          wiped_q: root_wiped_q
      };

  // Copy the token down the tree, one register level per fan-out step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < NODES; index++) node[index] <= '0;
    end else begin
      for (int level = 1; level <= LEVELS; level++) begin
        for (int index = 0; index < level_nodes(level); index++) begin
          if (level == 1) node[index] <= root;
          else node[level_base(level)+index] <= node[level_base(level-1)+index/FANOUT];
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_LEAVES; index++) leaf[index] = node[LEAF_BASE+index];
  end

  // Carry the replica bit to the leaf of the last cell
  always_ff @(posedge clk) begin
    replica_pipe[0] <= root_replica;
    for (int index = 1; index < LEVELS; index++) replica_pipe[index] <= replica_pipe[index-1];
  end

  // Shift the delay line towards cell 0
  assign replica_next = {replica_pipe[LEVELS-1], replica[NUM_CELLS-1:1]};

  always_ff @(posedge clk) begin
    for (int hyp = 0; hyp < NUM_CELLS; hyp++) begin
      if (leaf[hyp/GROUP].shift) replica[hyp] <= replica_next[hyp];
    end
  end

  // Pass shadows towards cell 0, zero behind the last
  always_comb begin
    for (int hyp = 0; hyp < NUM_CELLS - 1; hyp++) begin
      shadow_next_i[hyp] = shadow_i[hyp+1];
      shadow_next_q[hyp] = shadow_q[hyp+1];
    end
    shadow_next_i[NUM_CELLS-1] = '0;
    shadow_next_q[NUM_CELLS-1] = '0;
  end

  // Accumulate, hand over at the millisecond end and drain
  always_ff @(posedge clk) begin
    for (int hyp = 0; hyp < NUM_CELLS; hyp++) begin
      acc_t term_i;
      acc_t term_q;
      acc_t sum_i;
      acc_t sum_q;
      term_i = replica[hyp] ? -acc_t'(leaf[hyp/GROUP].wiped_i) : acc_t'(leaf[hyp/GROUP].wiped_i);
      term_q = replica[hyp] ? -acc_t'(leaf[hyp/GROUP].wiped_q) : acc_t'(leaf[hyp/GROUP].wiped_q);
      sum_i  = (leaf[hyp/GROUP].first ? acc_t'(0) : acc_i[hyp]) + term_i;
      sum_q  = (leaf[hyp/GROUP].first ? acc_t'(0) : acc_q[hyp]) + term_q;
      if (leaf[hyp/GROUP].valid) begin
        acc_i[hyp] <= sum_i;
        acc_q[hyp] <= sum_q;
      end
      if (leaf[hyp/GROUP].valid && leaf[hyp/GROUP].last) begin
        shadow_i[hyp] <= sum_i;
        shadow_q[hyp] <= sum_q;
      end else if (leaf[hyp/GROUP].drain) begin
        shadow_i[hyp] <= shadow_next_i[hyp];
        shadow_q[hyp] <= shadow_next_q[hyp];
      end
    end
  end

  assign head.i     = shadow_i[0];
  assign head.q     = shadow_q[0];
  assign head_drain = leaf[0].drain;

endmodule
