// Tree pseudo-LRU state per set and victim choice among the ways a request may use.
module wh_icache_plru #(
    parameter  int unsigned WAYS   = 8,
    parameter  int unsigned SETS   = 128,
    parameter  int unsigned NTOUCH = 3,
    parameter  int unsigned NVIC   = 2,
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAY_W  = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned LEVELS = WAY_W,
    localparam int unsigned NODES  = WAYS - 1
) (
    input logic clk,
    input logic rst_n,

    // Touches, applied in port order
    input logic [NTOUCH-1:0] touch_valid,
    input logic [NTOUCH-1:0][SET_W-1:0] touch_set,
    input logic [NTOUCH-1:0][WAY_W-1:0] touch_way,

    // Victim choice: an invalid allowed way first, then the tree
    input logic [NVIC-1:0][SET_W-1:0] vic_set,
    input logic [NVIC-1:0][WAYS-1:0] vic_allow,
    input logic [NVIC-1:0][WAYS-1:0] vic_valid,
    output logic [NVIC-1:0] vic_found,
    output logic [NVIC-1:0][WAY_W-1:0] vic_way
);

  // ---------------------------------------------------------------------------
  // TREE HELPERS
  // ---------------------------------------------------------------------------
  // Node n (heap order, root 1) sits at bit n-1. A bit of 0 sends the victim
  // search to the lower-numbered half.
  function automatic logic [NODES-1:0] touch_tree(logic [NODES-1:0] tree, logic [WAY_W-1:0] way);
    logic [NODES-1:0] t;
    int unsigned node;
    t = tree;
    node = 1;
    for (int l = 0; l < LEVELS; l++) begin
      logic dir;
      dir = way[LEVELS-1-l];
      t[node-1] = ~dir;
      node = 2 * node + 32'(dir);
    end
    return t;
  endfunction

  function automatic logic any_in_range(logic [WAYS-1:0] mask, int unsigned lo, int unsigned size);
    logic any;
    any = 1'b0;
    for (int unsigned i = 0; i < WAYS; i++) begin
      if (i >= lo && i < lo + size) begin
        any = any | mask[i];
      end
    end
    return any;
  endfunction

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic [SETS-1:0][NODES-1:0] tree_q;
  logic [SETS-1:0][NODES-1:0] tree_d;

  always_comb begin
    tree_d = tree_q;
    for (int s = 0; s < SETS; s++) begin
      for (int p = 0; p < NTOUCH; p++) begin
        if (touch_valid[p] && touch_set[p] == SET_W'(s)) begin
          tree_d[s] = touch_tree(tree_d[s], touch_way[p]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_q <= '0;
    end else begin
      tree_q <= tree_d;
    end
  end

  // ---------------------------------------------------------------------------
  // VICTIM CHOICE
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NVIC; p++) begin
      logic [WAYS-1:0] empty;
      logic [NODES-1:0] tree;
      int unsigned node;
      int unsigned lo;
      int unsigned size;
      logic dir;

      dir = 1'b0;
      node = 1;
      lo = 0;
      size = WAYS;
      empty = vic_allow[p] & ~vic_valid[p];
      tree = tree_q[vic_set[p]];
      vic_found[p] = |vic_allow[p];
      vic_way[p] = '0;

      if (|empty) begin
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (empty[w]) begin
            vic_way[p] = WAY_W'(w);
          end
        end
      end else begin
        for (int l = 0; l < LEVELS; l++) begin
          size = size / 2;
          dir  = tree[node-1];
          // Step away from a half with no allowed way.
          if (!any_in_range(vic_allow[p], lo + (dir ? size : 0), size)) begin
            dir = ~dir;
          end
          lo   = lo + (dir ? size : 0);
          node = 2 * node + 32'(dir);
        end
        vic_way[p] = WAY_W'(lo);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reset as seen by the checks, kept apart from the flops' asynchronous reset
  logic in_reset;
  assign in_reset = !rst_n;

  for (genvar p = 0; p < NVIC; p++) begin : g_vic_check
    a_victim_allowed :
    assert property (@(posedge clk) disable iff (in_reset)
      vic_found[p] |-> vic_allow[p][vic_way[p]]);
  end
`endif

endmodule
