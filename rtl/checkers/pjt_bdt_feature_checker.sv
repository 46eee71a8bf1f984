// =============================================================================
// pjt_bdt_feature_checker.sv : assertions on the feature vector and copies
// =============================================================================
module pjt_bdt_feature_checker
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     merge_feature_valid_s13,
    input xing_t                                                    merge_feature_xing_s13,
    input global_jet_t [TOP_JETS-1:0]                               merge_feature_top_s13,
    input jet_sums_t                                                merge_feature_sums_s13,
    input bdt_bank_t   [         1:0]                               regs_bank,
    input logic        [FEATURES-1:0][FEATURE_W-1:0]                feature_vector_s17,
    input logic                                                     feature_engine_valid_s17,
    input xing_t                                                    feature_score_xing_s17,
    input logic        [  LEVELS-1:0][ FEATURES-1:0][FEATURE_W-1:0] feature_engine_copy
);

  localparam int unsigned MASS_PAIRS = 2;
  localparam int unsigned PAIRS = 3;
  localparam int unsigned PAIR_A[PAIRS] = '{0, 0, 1};
  localparam int unsigned PAIR_B[PAIRS] = '{1, 2, 2};
  localparam longint FEATURE_MAX = (1 << FEATURE_W) - 1;

  typedef logic [FEATURES-1:0][FEATURE_W-1:0] vector_t;

  function automatic logic [FEATURE_W-1:0] saturate(longint value);
    return (value > FEATURE_MAX) ? FEATURE_W'(FEATURE_MAX) : FEATURE_W'(value);
  endfunction

  function automatic longint abs_distance(longint a, longint b);
    return (a > b) ? a - b : b - a;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference vector, in wide arithmetic
  // ---------------------------------------------------------------------------
  logic    [MASS_PAIRS-1:0][ 4:0] table_deta;
  logic    [MASS_PAIRS-1:0][ 3:0] table_dphi;
  logic    [MASS_PAIRS-1:0][15:0] table_factor;
  vector_t                        reference;
  vector_t                        expected_q;
  xing_t                          expected_xing_q;
  logic                           phi_in_format;
  logic                           phi_in_format_q;

  for (genvar pair = 0; pair < MASS_PAIRS; pair++) begin : g_table
    pjt_bdt_mass_table u_table (
        .deta       (table_deta[pair]),
        .dphi       (table_dphi[pair]),
        .mass_factor(table_factor[pair])
    );
  end

  logic   [PAIRS-1:0] pair_present;
  longint             pair_deta    [PAIRS];
  longint             pair_dphi    [PAIRS];

  always_comb begin
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      longint distance;
      pair_present[pair] = merge_feature_top_s13[PAIR_A[pair]].valid &&
          merge_feature_top_s13[PAIR_B[pair]].valid;
      pair_deta[pair] = abs_distance(
        longint'(merge_feature_top_s13[PAIR_A[pair]].eta),
        longint'(merge_feature_top_s13[PAIR_B[pair]].eta)
      );
      distance = abs_distance(
        longint'(merge_feature_top_s13[PAIR_A[pair]].phi),
        longint'(merge_feature_top_s13[PAIR_B[pair]].phi)
      );
      pair_dphi[pair] = (distance > 18 - distance) ? 18 - distance : distance;
    end
    for (int unsigned pair = 0; pair < MASS_PAIRS; pair++) begin
      table_deta[pair] = 5'((pair_deta[pair] > 31) ? 31 : pair_deta[pair]);
      table_dphi[pair] = 4'(pair_dphi[pair]);
    end
  end

  always_comb begin
    longint mass;
    longint shift;
    longint x_round;
    longint y_round;
    longint x_abs;
    longint y_abs;
    longint larger;
    longint smaller;

    reference     = '0;
    phi_in_format = 1'b1;
    shift         = longint'(regs_bank[merge_feature_xing_s13.epoch].mass_shift);

    for (int unsigned jet = 0; jet < TOP_JETS; jet++) begin
      reference[F_ET+jet]    = FEATURE_W'(merge_feature_top_s13[jet].et);
      reference[F_ETA+jet]   = FEATURE_W'(merge_feature_top_s13[jet].eta);
      reference[F_PHI+jet]   = FEATURE_W'(merge_feature_top_s13[jet].phi);
      reference[F_SCORE+jet] = FEATURE_W'(merge_feature_top_s13[jet].score);
      reference[F_VETO+jet]  = FEATURE_W'(merge_feature_top_s13[jet].veto);
      if (merge_feature_top_s13[jet].phi >= PHI_W'(SECTOR_COUNT)) begin
        phi_in_format = 1'b0;
      end
    end

    reference[F_HT]    = saturate(longint'(merge_feature_sums_s13.ht));
    reference[F_NJET]  = FEATURE_W'(merge_feature_sums_s13.njet);
    reference[F_NVETO] = FEATURE_W'(merge_feature_sums_s13.nveto);

    x_round            = (longint'(merge_feature_sums_s13.mht_x) + 1024) >>> MHT_SHIFT;
    y_round            = (longint'(merge_feature_sums_s13.mht_y) + 1024) >>> MHT_SHIFT;
    x_abs              = (x_round < 0) ? -x_round : x_round;
    y_abs              = (y_round < 0) ? -y_round : y_round;
    larger             = (x_abs > y_abs) ? x_abs : y_abs;
    smaller            = (x_abs > y_abs) ? y_abs : x_abs;
    reference[F_MHT]   = saturate(larger + ((3 * smaller) >> 3));

    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      if (pair_present[pair]) begin
        reference[F_DETA+pair] = FEATURE_W'(pair_deta[pair]);
        reference[F_DPHI+pair] = FEATURE_W'(pair_dphi[pair]);
      end
    end
    for (int unsigned pair = 0; pair < MASS_PAIRS; pair++) begin
      mass = longint'(merge_feature_top_s13[PAIR_A[pair]].et) *
          longint'(merge_feature_top_s13[PAIR_B[pair]].et) * longint'(table_factor[pair]);
      if (shift > 0) begin
        mass = mass + (longint'(1) << (shift - 1));
      end
      if (pair_present[pair]) begin
        reference[F_MASS+pair] = saturate(mass >> shift);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_feature_valid_s13) begin
      expected_q      <= reference;
      expected_xing_q <= merge_feature_xing_s13;
      phi_in_format_q <= phi_in_format;
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse
  // ---------------------------------------------------------------------------
  a_one_input_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 |=> !merge_feature_valid_s13 [* CROSSING_CLOCKS - 1])
  else $error("two merge results within one crossing");

  a_pulse_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 |-> ##FEATURE_CLOCKS feature_engine_valid_s17)
  else $error("no feature vector %0d cycles after the merge result", FEATURE_CLOCKS);

  a_pulse_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) feature_engine_valid_s17 |-> $past(
      merge_feature_valid_s13, FEATURE_CLOCKS
  ))
  else $error("feature vector without a merge result");

  // ---------------------------------------------------------------------------
  // Vector
  // ---------------------------------------------------------------------------
  // Phi above 17 is outside the input format and leaves the pair features
  // unspecified.
  a_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 && phi_in_format_q |-> feature_vector_s17 == expected_q)
  else $error("feature vector differs from the reference");

  a_vector_xing :
  assert property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 |-> feature_score_xing_s17 == expected_xing_q)
  else $error("feature vector carries another crossing's context");

  a_vector_holds :
  assert property (@(posedge clk) disable iff (!rst_n) feature_engine_valid_s17 |=> $stable(
      feature_vector_s17
  ) [* CROSSING_CLOCKS - 1])
  else $error("feature vector changed within its 14 cycles");

  // Saturated features stay within their sources' ranges.
  a_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 |->
      feature_vector_s17[F_NJET] <= FEATURE_W'(IN_JETS * INPUTS_MAX) &&
      feature_vector_s17[F_NVETO] <= feature_vector_s17[F_NJET] &&
      feature_vector_s17[F_VETO+:TOP_JETS] <= {TOP_JETS{FEATURE_W'(1)}})
  else $error("feature outside its range");

  // ---------------------------------------------------------------------------
  // Level copies
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level < LEVELS; level++) begin : g_copy
    a_copy_value :
    assert property (@(posedge clk) disable iff (!rst_n)
      feature_engine_valid_s17 |-> ##(2 * level + 1)
        feature_engine_copy[level] == $past(
        feature_vector_s17, 2 * level + 1
    ))
    else $error("copy %0d is not the crossing's feature vector", level);

    a_copy_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
      feature_engine_valid_s17 |-> ##(2 * level + 2)
        $stable(
        feature_engine_copy[level]
    ) [* CROSSING_CLOCKS - 1])
    else $error("copy %0d changed within its 14 cycles", level);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_ht_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 && feature_vector_s17[F_HT] == '1);

  cov_mht_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 && feature_vector_s17[F_MHT] == '1);

  cov_mass_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 && feature_vector_s17[F_MASS] == '1);

  cov_phi_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 && merge_feature_top_s13[1].valid &&
      abs_distance(
      longint'(merge_feature_top_s13[0].phi), longint'(merge_feature_top_s13[1].phi)
  ) > 9);

endmodule

bind pjt_bdt_feature pjt_bdt_feature_checker u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .merge_feature_valid_s13 (merge_feature_valid_s13),
    .merge_feature_xing_s13  (merge_feature_xing_s13),
    .merge_feature_top_s13   (merge_feature_top_s13),
    .merge_feature_sums_s13  (merge_feature_sums_s13),
    .regs_bank               (regs_bank),
    .feature_vector_s17      (feature_vector_s17),
    .feature_engine_valid_s17(feature_engine_valid_s17),
    .feature_score_xing_s17  (feature_score_xing_s17),
    .feature_engine_copy     (feature_engine_copy)
);
