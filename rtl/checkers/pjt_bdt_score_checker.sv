// =============================================================================
// pjt_bdt_score_checker.sv : score sum, thresholds and latency assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_bdt_score_checker
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 4,
    parameter int unsigned STORE_PTR_W = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          feature_engine_valid_s17,
    input logic      [NUM_ENGINES-1:0]                   engine_score_valid_s40,
    input logic      [NUM_ENGINES-1:0][ENGINE_SUM_W-1:0] engine_score_sum_s40,
    input bdt_bank_t [            1:0]                   regs_bank,
    input logic      [STORE_PTR_W-1:0]                   store_write_q,
    input logic      [STORE_PTR_W-1:0]                   store_read_q,
    input xing_t                                         xing_s40,
    input logic                                          score_out_valid,
    input xing_t                                         score_out_xing,
    input logic                                          score_out_disabled,
    input logic      [BDT_SCORE_W-1:0]                   score_out_score,
    input logic      [  DECISIONS-1:0]                   score_out_decision
);

  localparam int unsigned SUM_LEVELS = score_levels(NUM_ENGINES);
  localparam int unsigned STORE_DEPTH = 2;

  logic        [STORE_PTR_W-1:0]                  store_used;
  logic signed [BDT_SCORE_W-1:0]                  reference_s40;
  logic        [  DECISIONS-1:0][BDT_SCORE_W-1:0] out_threshold;
  logic                                           out_enable;

  assign store_used = store_write_q - store_read_q;
  assign out_threshold = regs_bank[score_out_xing.epoch].threshold;
  assign out_enable = regs_bank[score_out_xing.epoch].enable;

  always_comb begin
    reference_s40 = BDT_SCORE_W'($signed(regs_bank[xing_s40.epoch].bias));
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      reference_s40 += BDT_SCORE_W'($signed(engine_score_sum_s40[engine]));
    end
  end

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  a_engines_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_score_valid_s40 == '0 || engine_score_valid_s40 == '1)
  else $error("engine sums not valid in one cycle");

  a_out_after_engines :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_score_valid_s40[0] |-> ##(SUM_LEVELS + 1) score_out_valid)
  else $error("no score %0d cycles after the engine sums", SUM_LEVELS + 1);

  a_out_from_engines :
  assert property (@(posedge clk) disable iff (!rst_n) score_out_valid |-> $past(
      engine_score_valid_s40[0], SUM_LEVELS + 1
  ))
  else $error("score without engine sums");

  // ---------------------------------------------------------------------------
  // Crossing store
  // ---------------------------------------------------------------------------
  a_store_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 |-> store_used < STORE_PTR_W'(STORE_DEPTH) || engine_score_valid_s40[0])
  else $error("crossing store overflow");

  a_store_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_score_valid_s40[0] |-> store_used != '0)
  else $error("engine sums with no crossing stored");

  a_store_bound :
  assert property (@(posedge clk) disable iff (!rst_n) store_used <= STORE_PTR_W'(STORE_DEPTH))
  else $error("crossing store holds more than %0d entries", STORE_DEPTH);

  // ---------------------------------------------------------------------------
  // Score and decision bits
  // ---------------------------------------------------------------------------
  a_score_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    score_out_valid && !score_out_disabled |->
      $signed(
      score_out_score
  ) == $past(
      reference_s40, SUM_LEVELS + 1
  ))
  else $error("score differs from the engine sums and bias");

  a_xing_carried :
  assert property (@(posedge clk) disable iff (!rst_n) score_out_valid |-> score_out_xing == $past(
      xing_s40, SUM_LEVELS + 1
  ))
  else $error("score carries another crossing");

  a_disabled_from_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    score_out_valid |-> score_out_disabled == !out_enable)
  else $error("DISABLED differs from the bank enable");

  a_disabled_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    score_out_valid && score_out_disabled |-> score_out_score == '0 && score_out_decision == '0)
  else $error("disabled crossing with a score or decision bits");

  for (genvar k = 0; k < DECISIONS; k++) begin : g_decision
    a_decision :
    assert property (@(posedge clk) disable iff (!rst_n)
      score_out_valid && !score_out_disabled |->
        score_out_decision[k] == ($signed(
        score_out_score
    ) >= $signed(
        out_threshold[k]
    )))
    else $error("decision bit %0d differs from its threshold", k);

    cov_decision_set :
    cover property (@(posedge clk) disable iff (!rst_n)
      score_out_valid && !score_out_disabled && score_out_decision[k]);

    cov_decision_clear :
    cover property (@(posedge clk) disable iff (!rst_n)
      score_out_valid && !score_out_disabled && !score_out_decision[k]);

    cov_score_at_threshold :
    cover property (@(posedge clk) disable iff (!rst_n)
      score_out_valid && !score_out_disabled && score_out_score == out_threshold[k]);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) score_out_valid && score_out_disabled);

  cov_negative_score :
  cover property (@(posedge clk) disable iff (!rst_n)
    score_out_valid && !score_out_disabled && score_out_score[BDT_SCORE_W-1]);

  cov_two_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) store_used == STORE_PTR_W'(STORE_DEPTH));

  cov_both_epochs :
  cover property (@(posedge clk) disable iff (!rst_n)
    score_out_valid && score_out_xing.epoch ##[1:$] score_out_valid && !score_out_xing.epoch);

endmodule

bind pjt_bdt_score pjt_bdt_score_checker #(
    .NUM_ENGINES(NUM_ENGINES),
    .STORE_PTR_W(STORE_PTR_W)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .feature_engine_valid_s17(feature_engine_valid_s17),
    .engine_score_valid_s40  (engine_score_valid_s40),
    .engine_score_sum_s40    (engine_score_sum_s40),
    .regs_bank               (regs_bank),
    .store_write_q           (store_write_q),
    .store_read_q            (store_read_q),
    .xing_s40                (xing_s40),
    .score_out_valid         (score_out_valid),
    .score_out_xing          (score_out_xing),
    .score_out_disabled      (score_out_disabled),
    .score_out_score         (score_out_score),
    .score_out_decision      (score_out_decision)
);
/* verilator lint_on SYNCASYNCNET */
