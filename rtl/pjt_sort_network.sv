// =============================================================================
// pjt_sort_network.sv : pipelined bitonic sort of one ring
// =============================================================================
module pjt_sort_network
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS  = SECTORS / 2,
    parameter int unsigned NUM_OUTPUTS = JETS,
    parameter int unsigned EDGES       = 5
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  ring_ctl_t                   in_ctl,
    input  jet_t      [ NUM_INPUTS-1:0] in_jet,
    output ring_ctl_t                   out_ctl,
    output jet_t      [NUM_OUTPUTS-1:0] out_jet
);

  // ---------------------------------------------------------------------------
  // Network shape
  // ---------------------------------------------------------------------------
  localparam int unsigned STAGES = $clog2(NUM_INPUTS);
  localparam int unsigned LANES = 1 << STAGES;
  localparam int unsigned LEVELS = STAGES * (STAGES + 1) / 2;
  localparam int unsigned LEVELS_PER_EDGE = 2;
  localparam int unsigned SORT_EDGES = (LEVELS + LEVELS_PER_EDGE - 1) / LEVELS_PER_EDGE;
  localparam int unsigned KEY_W = 1 + JET_ET_W + RING_W + PHI_W;

  if (NUM_INPUTS < 2) begin : g_too_few_inputs
    $error("pjt_sort_network: needs at least two inputs");
  end
  if (SORT_EDGES > EDGES) begin : g_too_few_edges
    $error("pjt_sort_network: %0d compare levels do not fit in %0d edges", LEVELS, EDGES);
  end

  typedef jet_t [LANES-1:0] lanes_t;

  // ---------------------------------------------------------------------------
  // Compare and exchange
  // ---------------------------------------------------------------------------
  // Invalid records are all zero, so the valid bit on top sends them last.
  function automatic logic [KEY_W-1:0] sort_key(jet_t jet);
    return {jet.valid, jet.et, ~jet.eta, ~jet.phi};
  endfunction

  // Level numbering follows the usual bitonic order: stage s (blocks of 2^s
  // lanes) holds levels s(s-1)/2 to s(s+1)/2 - 1, with halving spans.
  function automatic lanes_t compare_level(lanes_t data, int unsigned level);
    int unsigned stage;
    int unsigned span;
    int unsigned block;
    int unsigned partner;
    logic        descending;
    logic        swap;
    lanes_t      result;

    stage = 1;
    for (int unsigned s = 1; s <= STAGES; s++) begin
      if (level >= s * (s - 1) / 2) begin
        stage = s;
      end
    end
    span   = 1 << (stage - 1 - (level - stage * (stage - 1) / 2));
    block  = 1 << stage;
    result = data;

    for (int unsigned i = 0; i < LANES; i++) begin
      partner = i ^ span;
      if (partner > i) begin
        descending = (i & block) == 0;
        if (descending) begin
          swap = sort_key(data[partner]) > sort_key(data[i]);
        end else begin
          swap = sort_key(data[i]) > sort_key(data[partner]);
        end
        if (swap) begin
          result[i]       = data[partner];
          result[partner] = data[i];
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Input padding
  // ---------------------------------------------------------------------------
  lanes_t lanes_in;

  always_comb begin
    lanes_in = '0;
    for (int unsigned i = 0; i < NUM_INPUTS; i++) begin
      lanes_in[i] = in_jet[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  ring_ctl_t ctl_q   [EDGES];
  lanes_t    lanes_q [EDGES];
  lanes_t    lanes_d [EDGES];
  logic      lanes_en[EDGES];

  // Two compare levels per edge, then plain delay to a fixed edge count.
  always_comb begin
    for (int unsigned edge_index = 0; edge_index < EDGES; edge_index++) begin
      lanes_t data;
      if (edge_index == 0) begin
        data = lanes_in;
        lanes_en[edge_index] = in_ctl.valid;
      end else begin
        data = lanes_q[edge_index-1];
        lanes_en[edge_index] = ctl_q[edge_index-1].valid;
      end
      for (int unsigned step = 0; step < LEVELS_PER_EDGE; step++) begin
        if (edge_index * LEVELS_PER_EDGE + step < LEVELS) begin
          data = compare_level(data, edge_index * LEVELS_PER_EDGE + step);
        end
      end
      lanes_d[edge_index] = data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned edge_index = 0; edge_index < EDGES; edge_index++) begin
        ctl_q[edge_index] <= '0;
      end
    end else begin
      ctl_q[0] <= in_ctl;
      for (int unsigned edge_index = 1; edge_index < EDGES; edge_index++) begin
        ctl_q[edge_index] <= ctl_q[edge_index-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned edge_index = 0; edge_index < EDGES; edge_index++) begin
      if (lanes_en[edge_index]) begin
        lanes_q[edge_index] <= lanes_d[edge_index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Leading lanes
  // ---------------------------------------------------------------------------
  assign out_ctl = ctl_q[EDGES-1];

  always_comb begin
    out_jet = '0;
    for (int unsigned i = 0; i < NUM_OUTPUTS && i < LANES; i++) begin
      out_jet[i] = lanes_q[EDGES-1][i];
    end
  end

endmodule
