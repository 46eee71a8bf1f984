// =============================================================================
// pjt_bdt_engine_tb.sv : tree engines with flat ports for the testbench
// =============================================================================
module pjt_bdt_engine_tb
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 feature_valid,
    input  logic [LEVELS*FEATURES*FEATURE_W-1:0] feature_copy,
    input  logic [             TREE_COUNT_W-1:0] tree_count,
    input  logic [       $bits(table_req_t)-1:0] table_req,
    output logic [              NUM_ENGINES-1:0] score_valid,
    output logic [ NUM_ENGINES*ENGINE_SUM_W-1:0] score_sum,
    output logic [       NUM_ENGINES*NODE_W-1:0] table_rdata
);

  logic       [LEVELS-1:0][FEATURES-1:0][FEATURE_W-1:0] copy;
  table_req_t                                           req;

  assign copy = feature_copy;
  assign req  = table_req;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    pjt_bdt_engine #(
        .ENGINE_INDEX(engine)
    ) u_engine (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .feature_engine_valid_s17(feature_valid),
        .feature_engine_copy     (copy),
        .regs_engine_tree_count  (tree_count),
        .regs_engine_table_req   (req),
        .engine_score_valid_s40  (score_valid[engine]),
        .engine_score_sum_s40    (score_sum[engine*ENGINE_SUM_W+:ENGINE_SUM_W]),
        .engine_regs_table_rdata (table_rdata[engine*NODE_W+:NODE_W])
    );
  end

endmodule
