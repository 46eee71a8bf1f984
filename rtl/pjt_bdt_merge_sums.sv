// =============================================================================
// pjt_bdt_merge_sums.sv : streaming HT, jet counts and MHT components
// =============================================================================
module pjt_bdt_merge_sums
  import pjt_pkg::PHI_W;
  import pjt_pkg::JET_ET_W;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       input_merge_valid_s2,
    input  logic                       input_merge_first_s2,
    input  in_jet_t   [NUM_INPUTS-1:0] input_merge_jet_s2,
    input  logic      [  JET_ET_W-1:0] merge_sums_ht_threshold_s2,
    output jet_sums_t                  sums_merge_total
);

  localparam int unsigned TREE_LEVELS = $clog2(NUM_INPUTS);
  localparam int unsigned TREE_LEAVES = 1 << TREE_LEVELS;
  localparam int unsigned CTL_STAGES = 2 + TREE_LEVELS;

  function automatic jet_sums_t add_sums(jet_sums_t a, jet_sums_t b);
    jet_sums_t sum;
    sum.ht    = a.ht + b.ht;
    sum.njet  = a.njet + b.njet;
    sum.nveto = a.nveto + b.nveto;
    sum.mht_x = a.mht_x + b.mht_x;
    sum.mht_y = a.mht_y + b.mht_y;
    return sum;
  endfunction

  // Phi above 17 is outside the input format and weighs zero.
  function automatic logic signed [TRIG_W-1:0] trig_lookup(logic [PHI_W-1:0] phi, logic sine);
    logic signed [TRIG_W-1:0] value;
    value = '0;
    for (int unsigned sector = 0; sector < SECTOR_COUNT; sector++) begin
      if (phi == PHI_W'(sector)) begin
        value = sine ? SIN_TABLE[sector] : COS_TABLE[sector];
      end
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat control
  // ---------------------------------------------------------------------------
  logic valid_q[CTL_STAGES];
  logic first_q[CTL_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < CTL_STAGES; stage++) begin
        valid_q[stage] <= 1'b0;
        first_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[0] <= input_merge_valid_s2;
      first_q[0] <= input_merge_valid_s2 && input_merge_first_s2;
      for (int unsigned stage = 1; stage < CTL_STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        first_q[stage] <= first_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counted jets and trig operands
  // ---------------------------------------------------------------------------
  logic        [NUM_INPUTS-1:0]               counted;
  logic        [NUM_INPUTS-1:0]               counted_s3;
  logic        [NUM_INPUTS-1:0]               vetoed_s3;
  logic        [NUM_INPUTS-1:0][JET_ET_W-1:0] et_s3;
  logic signed [    TRIG_W-1:0]               cos_s3     [NUM_INPUTS];
  logic signed [    TRIG_W-1:0]               sin_s3     [NUM_INPUTS];

  always_comb begin
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      counted[p] = input_merge_jet_s2[p].valid &&
          (input_merge_jet_s2[p].et >= merge_sums_ht_threshold_s2);
    end
  end

  always_ff @(posedge clk) begin
    if (input_merge_valid_s2) begin
      counted_s3 <= counted;
      for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
        vetoed_s3[p] <= counted[p] && input_merge_jet_s2[p].veto;
        et_s3[p]     <= counted[p] ? input_merge_jet_s2[p].et : '0;
        cos_s3[p]    <= trig_lookup(input_merge_jet_s2[p].phi, 1'b0);
        sin_s3[p]    <= trig_lookup(input_merge_jet_s2[p].phi, 1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Trig products
  // ---------------------------------------------------------------------------
  logic        [    NUM_INPUTS-1:0]               counted_s4;
  logic        [    NUM_INPUTS-1:0]               vetoed_s4;
  logic        [    NUM_INPUTS-1:0][JET_ET_W-1:0] et_s4;
  logic signed [TRIG_PRODUCT_W-1:0]               x_product_s4[NUM_INPUTS];
  logic signed [TRIG_PRODUCT_W-1:0]               y_product_s4[NUM_INPUTS];

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      counted_s4 <= counted_s3;
      vetoed_s4  <= vetoed_s3;
      et_s4      <= et_s3;
      for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
        x_product_s4[p] <= $signed({1'b0, et_s3[p]}) * cos_s3[p];
        y_product_s4[p] <= $signed({1'b0, et_s3[p]}) * sin_s3[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum over the inputs, one adder level per clock
  // ---------------------------------------------------------------------------
  jet_sums_t [TREE_LEAVES-1:0] leaf_s4;

  always_comb begin
    leaf_s4 = '0;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      leaf_s4[p].ht    = HT_W'(et_s4[p]);
      leaf_s4[p].njet  = JET_COUNT_W'(counted_s4[p]);
      leaf_s4[p].nveto = JET_COUNT_W'(vetoed_s4[p]);
      leaf_s4[p].mht_x = MHT_SUM_W'(x_product_s4[p]);
      leaf_s4[p].mht_y = MHT_SUM_W'(y_product_s4[p]);
    end
  end

  for (genvar level = 0; level < TREE_LEVELS; level++) begin : g_level
    localparam int unsigned LEVEL_NODES = TREE_LEAVES >> (level + 1);

    jet_sums_t [  LEVEL_NODES-1:0] node_q;
    jet_sums_t [2*LEVEL_NODES-1:0] child;

    if (level == 0) begin : g_leaves
      assign child = leaf_s4;
    end else begin : g_nodes
      assign child = g_level[level-1].node_q;
    end

    always_ff @(posedge clk) begin
      if (valid_q[1+level]) begin
        for (int unsigned node = 0; node < LEVEL_NODES; node++) begin
          node_q[node] <= add_sums(child[2*node], child[2*node+1]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing total
  // ---------------------------------------------------------------------------
  jet_sums_t beat_sum;
  jet_sums_t total_q;

  assign beat_sum = g_level[TREE_LEVELS-1].node_q[0];

  always_ff @(posedge clk) begin
    if (valid_q[CTL_STAGES-1]) begin
      total_q <= first_q[CTL_STAGES-1] ? beat_sum : add_sums(total_q, beat_sum);
    end
  end

  assign sums_merge_total = total_q;

endmodule
