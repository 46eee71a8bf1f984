// =============================================================================
// pjt_bdt_feature.sv : feature vector and its per-level copies
// =============================================================================
module pjt_bdt_feature
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    merge_feature_valid_s13,
    input  xing_t                                                   merge_feature_xing_s13,
    input  global_jet_t [TOP_JETS-1:0]                              merge_feature_top_s13,
    input  jet_sums_t                                               merge_feature_sums_s13,
    input  bdt_bank_t   [         1:0]                              regs_bank,
    output logic                                                    feature_engine_valid_s17,
    output xing_t                                                   feature_score_xing_s17,
    output logic        [  LEVELS-1:0][FEATURES-1:0][FEATURE_W-1:0] feature_engine_copy
);

  // ---------------------------------------------------------------------------
  // Sizes and helpers
  // ---------------------------------------------------------------------------
  localparam int unsigned PAIRS = 3;
  localparam int unsigned MASS_PAIRS = 2;
  localparam int unsigned MHT_ROUND_W = MHT_SUM_W + 1 - MHT_SHIFT;
  localparam int unsigned MHT_MIX_W = MHT_ROUND_W + 1;
  localparam int unsigned SATURATE_W = 32;
  localparam logic signed [MHT_SUM_W:0] MHT_ROUND = (MHT_SUM_W + 1)'(1 << (MHT_SHIFT - 1));

  // Copy L is loaded in cycle X + 2L, so the pulse is kept for 2L more cycles.
  localparam int unsigned PULSE_STAGES = FEATURE_CLOCKS + 2 * (LEVELS - 1);

  // Pairs (1, 2), (1, 3) and (2, 3) of the top four, the first two with mass
  localparam int unsigned PAIR_A[PAIRS] = '{0, 0, 1};
  localparam int unsigned PAIR_B[PAIRS] = '{1, 2, 2};

  localparam int unsigned DPHI_HALF = SECTOR_COUNT / 2;

  function automatic logic [FEATURE_W-1:0] saturate(logic [SATURATE_W-1:0] value);
    return (value > SATURATE_W'({FEATURE_W{1'b1}})) ? '1 : value[FEATURE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing pulse
  // ---------------------------------------------------------------------------
  logic [PULSE_STAGES:1] pulse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q <= '0;
    end else begin
      pulse_q <= {pulse_q[PULSE_STAGES-1:1], merge_feature_valid_s13};
    end
  end

  // ---------------------------------------------------------------------------
  // Pair distances
  // ---------------------------------------------------------------------------
  logic [PAIRS-1:0]            pair_present;
  logic [PAIRS-1:0][ETA_W-1:0] pair_deta;
  logic [PAIRS-1:0][PHI_W-1:0] pair_dphi;

  logic [PAIRS-1:0]            pair_present_s14;
  logic [PAIRS-1:0][ETA_W-1:0] pair_deta_s14;
  logic [PAIRS-1:0][PHI_W-1:0] pair_dphi_s14;

  // The phi distance wraps at 18 sectors. Phi above 17 is outside the input
  // format and gives an unspecified distance.
  always_comb begin
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      logic [ETA_W-1:0] eta_a;
      logic [ETA_W-1:0] eta_b;
      logic [PHI_W-1:0] phi_a;
      logic [PHI_W-1:0] phi_b;
      logic [PHI_W-1:0] phi_distance;
      eta_a = merge_feature_top_s13[PAIR_A[pair]].eta;
      eta_b = merge_feature_top_s13[PAIR_B[pair]].eta;
      phi_a = merge_feature_top_s13[PAIR_A[pair]].phi;
      phi_b = merge_feature_top_s13[PAIR_B[pair]].phi;

      pair_present[pair] = merge_feature_top_s13[PAIR_A[pair]].valid &&
          merge_feature_top_s13[PAIR_B[pair]].valid;
      pair_deta[pair] = (eta_a > eta_b) ? eta_a - eta_b : eta_b - eta_a;
      phi_distance = (phi_a > phi_b) ? phi_a - phi_b : phi_b - phi_a;
      pair_dphi[pair] = (phi_distance > PHI_W'(DPHI_HALF)) ?
          PHI_W'(SECTOR_COUNT) - phi_distance : phi_distance;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_feature_valid_s13) begin
      pair_present_s14 <= pair_present;
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        pair_deta_s14[pair] <= pair_present[pair] ? pair_deta[pair] : '0;
        pair_dphi_s14[pair] <= pair_present[pair] ? pair_dphi[pair] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mass features
  // ---------------------------------------------------------------------------
  logic [MASS_SHIFT_W-1:0]                mass_shift;
  logic [  MASS_PAIRS-1:0][FEATURE_W-1:0] mass_feature_value_s16;

  // The bank of a crossing in flight is never reloaded, so the shift holds
  // from the pulse through the last stage.
  assign mass_shift = regs_bank[merge_feature_xing_s13.epoch].mass_shift;

  for (genvar pair = 0; pair < MASS_PAIRS; pair++) begin : g_mass
    pjt_bdt_feature_mass u_mass (
        .clk                   (clk),
        .feature_mass_load_s13 (merge_feature_valid_s13),
        .feature_mass_load_s14 (pulse_q[1]),
        .feature_mass_load_s15 (pulse_q[2]),
        .feature_mass_et_a_s13 (merge_feature_top_s13[PAIR_A[pair]].et),
        .feature_mass_et_b_s13 (merge_feature_top_s13[PAIR_B[pair]].et),
        .feature_mass_deta_s13 (pair_deta[pair]),
        .feature_mass_dphi_s13 (pair_dphi[pair]),
        .feature_mass_shift    (mass_shift),
        .mass_feature_value_s16(mass_feature_value_s16[pair])
    );
  end

  // ---------------------------------------------------------------------------
  // MHT magnitude
  // ---------------------------------------------------------------------------
  logic signed [MHT_ROUND_W-1:0] x_round;
  logic signed [MHT_ROUND_W-1:0] y_round;
  logic signed [MHT_ROUND_W-1:0] x_round_s14;
  logic signed [MHT_ROUND_W-1:0] y_round_s14;
  logic        [MHT_ROUND_W-1:0] x_abs_s15;
  logic        [MHT_ROUND_W-1:0] y_abs_s15;
  logic        [  MHT_MIX_W-1:0] x_triple;
  logic        [  MHT_MIX_W-1:0] y_triple;
  logic        [MHT_ROUND_W-1:0] mht_max_s16;
  logic        [  MHT_MIX_W-1:0] mht_minor_s16;
  logic        [  MHT_MIX_W-1:0] mht_sum;

  logic signed [    MHT_SUM_W:0] x_widened;
  logic signed [    MHT_SUM_W:0] y_widened;

  assign x_widened = (MHT_SUM_W + 1)'(merge_feature_sums_s13.mht_x);
  assign y_widened = (MHT_SUM_W + 1)'(merge_feature_sums_s13.mht_y);
  assign x_round   = MHT_ROUND_W'((x_widened + MHT_ROUND) >>> MHT_SHIFT);
  assign y_round   = MHT_ROUND_W'((y_widened + MHT_ROUND) >>> MHT_SHIFT);

  always_ff @(posedge clk) begin
    if (merge_feature_valid_s13) begin
      x_round_s14 <= x_round;
      y_round_s14 <= y_round;
    end
  end

  always_ff @(posedge clk) begin
    if (pulse_q[1]) begin
      x_abs_s15 <= x_round_s14[MHT_ROUND_W-1] ? -x_round_s14 : x_round_s14;
      y_abs_s15 <= y_round_s14[MHT_ROUND_W-1] ? -y_round_s14 : y_round_s14;
    end
  end

  // Both triples are formed ahead of the compare, which then only selects.
  assign x_triple = MHT_MIX_W'(x_abs_s15) + {x_abs_s15, 1'b0};
  assign y_triple = MHT_MIX_W'(y_abs_s15) + {y_abs_s15, 1'b0};

  always_ff @(posedge clk) begin
    if (pulse_q[2]) begin
      if (x_abs_s15 >= y_abs_s15) begin
        mht_max_s16   <= x_abs_s15;
        mht_minor_s16 <= y_triple >> 3;
      end else begin
        mht_max_s16   <= y_abs_s15;
        mht_minor_s16 <= x_triple >> 3;
      end
    end
  end

  assign mht_sum = MHT_MIX_W'(mht_max_s16) + mht_minor_s16;

  // ---------------------------------------------------------------------------
  // Feature vector
  // ---------------------------------------------------------------------------
  logic [FEATURES-1:0][FEATURE_W-1:0] feature_vector;
  logic [FEATURES-1:0][FEATURE_W-1:0] feature_vector_s17;

  // The top four, the sums and the stage-one pair distances all hold until
  // the next pulse, so the last stage reads them directly.
  always_comb begin
    feature_vector = '0;
    for (int unsigned jet = 0; jet < TOP_JETS; jet++) begin
      feature_vector[F_ET+jet]    = FEATURE_W'(merge_feature_top_s13[jet].et);
      feature_vector[F_ETA+jet]   = FEATURE_W'(merge_feature_top_s13[jet].eta);
      feature_vector[F_PHI+jet]   = FEATURE_W'(merge_feature_top_s13[jet].phi);
      feature_vector[F_SCORE+jet] = FEATURE_W'(merge_feature_top_s13[jet].score);
      feature_vector[F_VETO+jet]  = FEATURE_W'(merge_feature_top_s13[jet].veto);
    end
    feature_vector[F_HT]    = saturate(SATURATE_W'(merge_feature_sums_s13.ht));
    feature_vector[F_MHT]   = saturate(SATURATE_W'(mht_sum));
    feature_vector[F_NJET]  = FEATURE_W'(merge_feature_sums_s13.njet);
    feature_vector[F_NVETO] = FEATURE_W'(merge_feature_sums_s13.nveto);
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      feature_vector[F_DETA+pair] = FEATURE_W'(pair_deta_s14[pair]);
      feature_vector[F_DPHI+pair] = FEATURE_W'(pair_dphi_s14[pair]);
    end
    for (int unsigned pair = 0; pair < MASS_PAIRS; pair++) begin
      feature_vector[F_MASS+pair] = pair_present_s14[pair] ? mass_feature_value_s16[pair] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pulse_q[FEATURE_CLOCKS-1]) begin
      feature_vector_s17     <= feature_vector;
      feature_score_xing_s17 <= merge_feature_xing_s13;
    end
  end

  assign feature_engine_valid_s17 = pulse_q[FEATURE_CLOCKS];

  // ---------------------------------------------------------------------------
  // Level copies
  // ---------------------------------------------------------------------------
  // Level L walks row r of a crossing in cycle X + r + 2L + 1, so copy L is
  // loaded at the end of X + 2L and holds through the last row.
  always_ff @(posedge clk) begin
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (pulse_q[FEATURE_CLOCKS+2*level]) begin
        feature_engine_copy[level] <= feature_vector_s17;
      end
    end
  end

endmodule
