// =============================================================================
// pjt_bdt_top.sv : boosted-tree trigger classifier top
// =============================================================================
module pjt_bdt_top
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS  = 4,
    parameter int unsigned NUM_ENGINES = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [ NUM_INPUTS-1:0]               in_valid,
    input  logic [ NUM_INPUTS-1:0][IN_BEAT_W-1:0] in_data,
    input  logic                                 orbit_marker,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic [ BDT_ADDR_W-1:0]               apb_paddr,
    input  logic [     DATA_W-1:0]               apb_pwdata,
    input  logic [   DATA_W/8-1:0]               apb_pstrb,
    input  logic [            2:0]               apb_pprot,
    output logic [     DATA_W-1:0]               apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    output logic                                 out_valid,
    output logic [     BEAT_W-1:0]               out_data
);

  if (NUM_INPUTS < 2 || NUM_INPUTS > INPUTS_MAX) begin : g_bad_inputs
    $error("pjt_bdt_top: NUM_INPUTS %0d is outside 2 to %0d", NUM_INPUTS, INPUTS_MAX);
  end
  if (NUM_ENGINES < 1 || NUM_ENGINES > ENGINES_MAX) begin : g_bad_engines
    $error("pjt_bdt_top: NUM_ENGINES %0d is outside 1 to %0d", NUM_ENGINES, ENGINES_MAX);
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  pjt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  logic          [ALIGN_DELAY_W-1:0]                              regs_input_align_delay;
  logic                                                           regs_input_resync;
  logic                                                           regs_input_apply_block;
  bdt_bank_t     [             1:0]                               regs_bank;
  logic          [ TREE_COUNT_W-1:0]                              regs_engine_tree_count;
  table_req_t                                                     regs_engine_table_req;

  logic                                                           input_merge_valid_s2;
  logic                                                           input_merge_first_s2;
  logic                                                           input_merge_last_s2;
  xing_t                                                          input_merge_xing_s2;
  in_jet_t       [   NUM_INPUTS-1:0]                              input_merge_jet_s2;
  logic                                                           input_out_verdict_valid_s8;
  bdt_verdict_t                                                   input_out_verdict_s8;
  timer_status_t                                                  input_regs_status;
  logic                                                           input_regs_apply;
  logic                                                           input_regs_apply_epoch;
  logic                                                           input_regs_orbit_error;
  logic          [   NUM_INPUTS-1:0]                              input_regs_framing_error;
  logic          [   NUM_INPUTS-1:0]                              input_regs_align_error;
  logic          [   NUM_INPUTS-1:0]                              input_regs_upstream_empty;

  logic                                                           merge_feature_valid_s13;
  xing_t                                                          merge_feature_xing_s13;
  global_jet_t   [     TOP_JETS-1:0]                              merge_feature_top_s13;
  jet_sums_t                                                      merge_feature_sums_s13;

  logic                                                           feature_engine_valid_s17;
  xing_t                                                          feature_score_xing_s17;
  logic          [       LEVELS-1:0][FEATURES-1:0][FEATURE_W-1:0] feature_engine_copy;

  logic          [  NUM_ENGINES-1:0]                              engine_score_valid_s40;
  logic          [  NUM_ENGINES-1:0][ENGINE_SUM_W-1:0]            engine_score_sum_s40;
  logic          [  NUM_ENGINES-1:0][      NODE_W-1:0]            engine_regs_table_rdata;

  logic                                                           score_out_valid;
  xing_t                                                          score_out_xing;
  logic                                                           score_out_disabled;
  logic          [  BDT_SCORE_W-1:0]                              score_out_score;
  logic          [    DECISIONS-1:0]                              score_out_decision;

  logic                                                           out_regs_valid;
  logic                                                           out_regs_empty;
  logic          [    DECISIONS-1:0]                              out_regs_decision;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  pjt_bdt_regs #(
      .NUM_INPUTS (NUM_INPUTS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_regs (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .input_regs_status        (input_regs_status),
      .input_regs_apply         (input_regs_apply),
      .input_regs_apply_epoch   (input_regs_apply_epoch),
      .input_regs_orbit_error   (input_regs_orbit_error),
      .input_regs_framing_error (input_regs_framing_error),
      .input_regs_align_error   (input_regs_align_error),
      .input_regs_upstream_empty(input_regs_upstream_empty),
      .out_regs_valid           (out_regs_valid),
      .out_regs_empty           (out_regs_empty),
      .out_regs_decision        (out_regs_decision),
      .engine_regs_table_rdata  (engine_regs_table_rdata),
      .regs_input_align_delay   (regs_input_align_delay),
      .regs_input_resync        (regs_input_resync),
      .regs_input_apply_block   (regs_input_apply_block),
      .regs_bank                (regs_bank),
      .regs_engine_tree_count   (regs_engine_tree_count),
      .regs_engine_table_req    (regs_engine_table_req)
  );

  // ---------------------------------------------------------------------------
  // Receivers, crossing timer, read side and verdict
  // ---------------------------------------------------------------------------
  pjt_bdt_input #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_input (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .in_valid                  (in_valid),
      .in_data                   (in_data),
      .orbit_marker              (orbit_marker),
      .regs_input_align_delay    (regs_input_align_delay),
      .regs_input_resync         (regs_input_resync),
      .regs_input_apply_block    (regs_input_apply_block),
      .regs_bank                 (regs_bank),
      .input_merge_valid_s2      (input_merge_valid_s2),
      .input_merge_first_s2      (input_merge_first_s2),
      .input_merge_last_s2       (input_merge_last_s2),
      .input_merge_xing_s2       (input_merge_xing_s2),
      .input_merge_jet_s2        (input_merge_jet_s2),
      .input_out_verdict_valid_s8(input_out_verdict_valid_s8),
      .input_out_verdict_s8      (input_out_verdict_s8),
      .input_regs_status         (input_regs_status),
      .input_regs_apply          (input_regs_apply),
      .input_regs_apply_epoch    (input_regs_apply_epoch),
      .input_regs_orbit_error    (input_regs_orbit_error),
      .input_regs_framing_error  (input_regs_framing_error),
      .input_regs_align_error    (input_regs_align_error),
      .input_regs_upstream_empty (input_regs_upstream_empty)
  );

  // ---------------------------------------------------------------------------
  // Global merge, sums and features
  // ---------------------------------------------------------------------------
  pjt_bdt_merge #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_merge (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .input_merge_valid_s2   (input_merge_valid_s2),
      .input_merge_first_s2   (input_merge_first_s2),
      .input_merge_last_s2    (input_merge_last_s2),
      .input_merge_xing_s2    (input_merge_xing_s2),
      .input_merge_jet_s2     (input_merge_jet_s2),
      .regs_bank              (regs_bank),
      .merge_feature_valid_s13(merge_feature_valid_s13),
      .merge_feature_xing_s13 (merge_feature_xing_s13),
      .merge_feature_top_s13  (merge_feature_top_s13),
      .merge_feature_sums_s13 (merge_feature_sums_s13)
  );

  pjt_bdt_feature u_feature (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .merge_feature_valid_s13 (merge_feature_valid_s13),
      .merge_feature_xing_s13  (merge_feature_xing_s13),
      .merge_feature_top_s13   (merge_feature_top_s13),
      .merge_feature_sums_s13  (merge_feature_sums_s13),
      .regs_bank               (regs_bank),
      .feature_engine_valid_s17(feature_engine_valid_s17),
      .feature_score_xing_s17  (feature_score_xing_s17),
      .feature_engine_copy     (feature_engine_copy)
  );

  // ---------------------------------------------------------------------------
  // Tree engines and score
  // ---------------------------------------------------------------------------
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    pjt_bdt_engine #(
        .ENGINE_INDEX(engine)
    ) u_engine (
        .clk                     (clk),
        .rst_n                   (rst_sync_n),
        .feature_engine_valid_s17(feature_engine_valid_s17),
        .feature_engine_copy     (feature_engine_copy),
        .regs_engine_tree_count  (regs_engine_tree_count),
        .regs_engine_table_req   (regs_engine_table_req),
        .engine_score_valid_s40  (engine_score_valid_s40[engine]),
        .engine_score_sum_s40    (engine_score_sum_s40[engine]),
        .engine_regs_table_rdata (engine_regs_table_rdata[engine])
    );
  end

  pjt_bdt_score #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_score (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .feature_engine_valid_s17(feature_engine_valid_s17),
      .feature_score_xing_s17  (feature_score_xing_s17),
      .engine_score_valid_s40  (engine_score_valid_s40),
      .engine_score_sum_s40    (engine_score_sum_s40),
      .regs_bank               (regs_bank),
      .score_out_valid         (score_out_valid),
      .score_out_xing          (score_out_xing),
      .score_out_disabled      (score_out_disabled),
      .score_out_score         (score_out_score),
      .score_out_decision      (score_out_decision)
  );

  // ---------------------------------------------------------------------------
  // Decision beat
  // ---------------------------------------------------------------------------
  pjt_bdt_out u_out (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .input_out_verdict_valid_s8(input_out_verdict_valid_s8),
      .input_out_verdict_s8      (input_out_verdict_s8),
      .score_out_valid           (score_out_valid),
      .score_out_xing            (score_out_xing),
      .score_out_disabled        (score_out_disabled),
      .score_out_score           (score_out_score),
      .score_out_decision        (score_out_decision),
      .out_valid                 (out_valid),
      .out_data                  (out_data),
      .out_regs_valid            (out_regs_valid),
      .out_regs_empty            (out_regs_empty),
      .out_regs_decision         (out_regs_decision)
  );

endmodule
