// Tree pseudo-LRU per set with victim choice limited to a candidate mask
//
// Each set keeps NUM_WAYS-1 node bits. A node bit of 0 points the victim walk to its
// lower half, 1 to its upper half. The walk follows the bits but turns to the other half
// whenever the pointed half holds no candidate, so the result always lies in the mask.
// A touch points every node on the way's path away from it.
module fl2_plru
  import fl2_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Victim choice
    input  set_idx_t  rd_set,
    input  way_mask_t candidates,
    output way_idx_t  victim,

    // Touch
    input logic touch,
    input set_idx_t touch_set,
    input way_idx_t touch_way
);

  localparam int unsigned NODES = NUM_WAYS - 1;

  logic [SETS_PER_BANK-1:0][NODES-1:0] tree;
  logic [NODES-1:0] rd_tree;

  assign rd_tree = tree[rd_set];

  // Candidate count per subtree, as an any-bit per heap node
  logic [2*NUM_WAYS-2:0] subtree_any;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      subtree_any[NODES+w] = candidates[w];
    end
    for (int node = int'(NODES) - 1; node >= 0; node--) begin
      subtree_any[node] = subtree_any[2*node+1] || subtree_any[2*node+2];
    end
  end

  // Victim walk
  always_comb begin
    int unsigned node;
    logic go_upper;
    node = 0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      go_upper = rd_tree[node];
      if (go_upper && !subtree_any[2*node+2]) begin
        go_upper = 1'b0;
      end else if (!go_upper && !subtree_any[2*node+1]) begin
        go_upper = 1'b1;
      end
      node = 2 * node + (go_upper ? 2 : 1);
    end
    victim = way_idx_t'(node - NODES);
  end

  // Touch
  logic [NODES-1:0] touched_tree;

  always_comb begin
    int unsigned node;
    logic upper;
    touched_tree = tree[touch_set];
    node = 0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      upper = touch_way[WAY_W-1-level];
      touched_tree[node] = !upper;
      node = 2 * node + (upper ? 2 : 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tree <= '0;
    end else if (touch) begin
      tree[touch_set] <= touched_tree;
    end
  end

endmodule
