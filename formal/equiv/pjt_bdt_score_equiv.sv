// =============================================================================
// pjt_bdt_score_equiv.sv : score adder tree against its mutant copy
// =============================================================================
`define SAME(name) (u_original.name == u_mutant.name)

module pjt_bdt_score_equiv
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          feature_engine_valid_s17,
    input xing_t                                         feature_score_xing_s17,
    input logic      [NUM_ENGINES-1:0]                   engine_score_valid_s40,
    input logic      [NUM_ENGINES-1:0][ENGINE_SUM_W-1:0] engine_score_sum_s40,
    input bdt_bank_t [            1:0]                   regs_bank
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    xing_t                  xing;
    logic                   disabled;
    logic [BDT_SCORE_W-1:0] score;
    logic [DECISIONS-1:0]   decision;
  } score_ports_t;

  score_ports_t original;
  score_ports_t mutant;

  pjt_bdt_score #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_original (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .feature_engine_valid_s17(feature_engine_valid_s17),
      .feature_score_xing_s17  (feature_score_xing_s17),
      .engine_score_valid_s40  (engine_score_valid_s40),
      .engine_score_sum_s40    (engine_score_sum_s40),
      .regs_bank               (regs_bank),
      .score_out_valid         (original.valid),
      .score_out_xing          (original.xing),
      .score_out_disabled      (original.disabled),
      .score_out_score         (original.score),
      .score_out_decision      (original.decision)
  );

  pjt_bdt_score_mutant #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_mutant (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .feature_engine_valid_s17(feature_engine_valid_s17),
      .feature_score_xing_s17  (feature_score_xing_s17),
      .engine_score_valid_s40  (engine_score_valid_s40),
      .engine_score_sum_s40    (engine_score_sum_s40),
      .regs_bank               (regs_bank),
      .score_out_valid         (mutant.valid),
      .score_out_xing          (mutant.xing),
      .score_out_disabled      (mutant.disabled),
      .score_out_score         (mutant.score),
      .score_out_decision      (mutant.decision)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  // Later resets are free like any other input.
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) !initial_q || !rst_n);

  // ---------------------------------------------------------------------------
  // Every output in every cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (original == mutant);
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // Every register agrees in both copies, except the sums of a level that
  // has not loaded since the last reset. A level's valid bit is set only
  // after its sums have loaded.
  localparam int unsigned SUM_LEVELS = score_levels(NUM_ENGINES);

  function automatic int unsigned level_terms(int unsigned level);
    int unsigned terms;
    terms = NUM_ENGINES + 1;
    for (int unsigned step = 0; step < level; step++) begin
      terms = (terms + 1) >> 1;
    end
    return terms;
  endfunction

  always_comb begin
    assert (`SAME(store_write_q));
    assert (`SAME(store_read_q));
    assert (`SAME(xing_s40));
    assert (`SAME(xing_store_q[0]));
    assert (`SAME(xing_store_q[1]));
  end

  logic [SUM_LEVELS:1] loaded_q;

  for (genvar level = 1; level <= SUM_LEVELS; level++) begin : g_level
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loaded_q[level] <= 1'b0;
      end else if (u_original.level_valid[level-1]) begin
        loaded_q[level] <= 1'b1;
      end
    end

    always_comb begin
      assert (`SAME(g_level[level].valid_q));
      assert (`SAME(g_level[level].xing_q));
      assert (!u_original.g_level[level].valid_q || loaded_q[level]);
    end

    for (genvar pair = 0; pair < level_terms(level); pair++) begin : g_pair
      always_comb begin
        if (loaded_q[level]) begin
          assert (`SAME(g_level[level].g_pair[pair].sum_q));
        end
      end
    end
  end

endmodule
