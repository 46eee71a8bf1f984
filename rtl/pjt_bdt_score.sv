// =============================================================================
// pjt_bdt_score.sv : engine sums, bias and decision thresholds
// =============================================================================
module pjt_bdt_score
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          feature_engine_valid_s17,
    input  xing_t                                         feature_score_xing_s17,
    input  logic      [NUM_ENGINES-1:0]                   engine_score_valid_s40,
    input  logic      [NUM_ENGINES-1:0][ENGINE_SUM_W-1:0] engine_score_sum_s40,
    input  bdt_bank_t [            1:0]                   regs_bank,
    output logic                                          score_out_valid,
    output xing_t                                         score_out_xing,
    output logic                                          score_out_disabled,
    output logic      [BDT_SCORE_W-1:0]                   score_out_score,
    output logic      [  DECISIONS-1:0]                   score_out_decision
);

  localparam int unsigned OPERANDS = NUM_ENGINES + 1;
  localparam int unsigned SUM_LEVELS = score_levels(NUM_ENGINES);
  localparam int unsigned STORE_DEPTH = 2;
  localparam int unsigned STORE_PTR_W = 2;

  function automatic int unsigned level_terms(int unsigned level);
    int unsigned terms;
    terms = OPERANDS;
    for (int unsigned step = 0; step < level; step++) begin
      terms = (terms + 1) >> 1;
    end
    return terms;
  endfunction

  function automatic int unsigned level_offset(int unsigned level);
    int unsigned offset;
    offset = 0;
    for (int unsigned step = 0; step < level; step++) begin
      offset += level_terms(step);
    end
    return offset;
  endfunction

  localparam int unsigned TERMS = level_offset(SUM_LEVELS + 1);
  localparam int unsigned SCORE_TERM = level_offset(SUM_LEVELS);

  if (NUM_ENGINES < 1 || NUM_ENGINES > ENGINES_MAX) begin : g_bad_engines
    $error("pjt_bdt_score: NUM_ENGINES %0d is outside 1 to %0d", NUM_ENGINES, ENGINES_MAX);
  end
  if (level_terms(SUM_LEVELS) != 1) begin : g_bad_levels
    $error("pjt_bdt_score: %0d adder levels leave more than one term", SUM_LEVELS);
  end

  // ---------------------------------------------------------------------------
  // Crossing store
  // ---------------------------------------------------------------------------
  // A crossing stays 23 cycles in the engines and crossings start 14 cycles
  // apart, so two entries hold every crossing in flight. The pointers carry a
  // wrap bit to tell a full store from an empty one. The engines run in step,
  // so their pulses are taken together.
  xing_t                   xing_store_q      [STORE_DEPTH];
  logic  [STORE_PTR_W-1:0] store_write_q;
  logic  [STORE_PTR_W-1:0] store_read_q;
  logic                    engines_valid_s40;
  xing_t                   xing_s40;

  assign engines_valid_s40 = &engine_score_valid_s40;
  assign xing_s40 = xing_store_q[store_read_q[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_write_q <= '0;
      store_read_q  <= '0;
    end else begin
      if (feature_engine_valid_s17) begin
        store_write_q <= store_write_q + 1'b1;
      end
      if (engines_valid_s40) begin
        store_read_q <= store_read_q + 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < STORE_DEPTH; entry++) begin : g_store
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        xing_store_q[entry] <= '0;
      end else if (feature_engine_valid_s17 && (store_write_q[0] == 1'(entry))) begin
        xing_store_q[entry] <= feature_score_xing_s17;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  // Terms are numbered level by level: the engine sums and the bias first,
  // then the registered sums of each level. Level n is visible in s40 + n.
  // The bank of an epoch is loaded only at the start of an orbit of the other
  // epoch, at least eight crossings after its last crossing, so it is read
  // directly while the crossing is in the tree.
  logic signed [BDT_SCORE_W-1:0] term        [TERMS];
  logic        [   SUM_LEVELS:0] level_valid;
  xing_t       [   SUM_LEVELS:0] level_xing;
  logic signed [ BDT_BIAS_W-1:0] bias_s40;

  assign bias_s40 = regs_bank[xing_s40.epoch].bias;
  assign level_valid[0] = engines_valid_s40;
  assign level_xing[0] = xing_s40;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_operand
    assign term[engine] = BDT_SCORE_W'($signed(engine_score_sum_s40[engine]));
  end
  assign term[NUM_ENGINES] = BDT_SCORE_W'(bias_s40);

  for (genvar level = 1; level <= SUM_LEVELS; level++) begin : g_level
    localparam int unsigned IN_TERMS = level_terms(level - 1);
    localparam int unsigned IN_OFFSET = level_offset(level - 1);
    localparam int unsigned OUT_OFFSET = level_offset(level);

    logic  valid_q;
    xing_t xing_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        xing_q  <= '0;
      end else begin
        valid_q <= level_valid[level-1];
        if (level_valid[level-1]) begin
          xing_q <= level_xing[level-1];
        end
      end
    end

    assign level_valid[level] = valid_q;
    assign level_xing[level]  = xing_q;

    for (genvar pair = 0; pair < level_terms(level); pair++) begin : g_pair
      localparam int unsigned LEFT = IN_OFFSET + 2 * pair;

      logic signed [BDT_SCORE_W-1:0] sum_d;
      logic signed [BDT_SCORE_W-1:0] sum_q;

      if (2 * pair + 1 < IN_TERMS) begin : g_add
        assign sum_d = term[LEFT] + term[LEFT+1];
      end else begin : g_pass
        assign sum_d = term[LEFT];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_q <= '0;
        end else if (level_valid[level-1]) begin
          sum_q <= sum_d;
        end
      end

      assign term[OUT_OFFSET+pair] = sum_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Thresholds and output register
  // ---------------------------------------------------------------------------
  logic signed [BDT_SCORE_W-1:0]                  score;
  logic        [  DECISIONS-1:0][BDT_SCORE_W-1:0] threshold;
  logic                                           enable;
  logic        [  DECISIONS-1:0]                  decision;

  assign score = term[SCORE_TERM];
  assign threshold = regs_bank[level_xing[SUM_LEVELS].epoch].threshold;
  assign enable = regs_bank[level_xing[SUM_LEVELS].epoch].enable;

  always_comb begin
    for (int k = 0; k < DECISIONS; k++) begin
      decision[k] = score >= $signed(threshold[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_out_valid    <= 1'b0;
      score_out_xing     <= '0;
      score_out_disabled <= 1'b0;
      score_out_score    <= '0;
      score_out_decision <= '0;
    end else begin
      score_out_valid <= level_valid[SUM_LEVELS];
      if (level_valid[SUM_LEVELS]) begin
        score_out_xing     <= level_xing[SUM_LEVELS];
        score_out_disabled <= !enable;
        score_out_score    <= enable ? score : '0;
        score_out_decision <= enable ? decision : '0;
      end
    end
  end

endmodule
