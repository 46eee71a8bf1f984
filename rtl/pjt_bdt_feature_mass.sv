// =============================================================================
// pjt_bdt_feature_mass.sv : mass feature of one jet pair
// =============================================================================
module pjt_bdt_feature_mass
  import pjt_pkg::JET_ET_W;
  import pjt_pkg::PHI_W;
  import pjt_bdt_pkg::*;
(
    input  logic                    clk,
    input  logic                    feature_mass_load_s13,
    input  logic                    feature_mass_load_s14,
    input  logic                    feature_mass_load_s15,
    input  logic [    JET_ET_W-1:0] feature_mass_et_a_s13,
    input  logic [    JET_ET_W-1:0] feature_mass_et_b_s13,
    input  logic [       ETA_W-1:0] feature_mass_deta_s13,
    input  logic [       PHI_W-1:0] feature_mass_dphi_s13,
    input  logic [MASS_SHIFT_W-1:0] feature_mass_shift,
    output logic [   FEATURE_W-1:0] mass_feature_value_s16
);

  localparam int unsigned DETA_INDEX_W = $clog2(MASS_ETA_ROWS);
  localparam int unsigned DPHI_INDEX_W = $clog2(MASS_PHI_COLS);
  localparam int unsigned FACTOR_HALF_W = MASS_W / 2;
  localparam int unsigned PARTIAL_W = PAIR_PRODUCT_W + FACTOR_HALF_W;
  localparam int unsigned ROUND_W = 1 << MASS_SHIFT_W;
  localparam int unsigned LOW_SUM_W = PARTIAL_W + 1;

  // The rounding term can carry the 42-bit product past its own width.
  localparam int unsigned SUM_W = MASS_PRODUCT_W + 1;

  // ---------------------------------------------------------------------------
  // Pair product and table factor
  // ---------------------------------------------------------------------------
  logic [  DETA_INDEX_W-1:0] deta_index;
  logic [  DPHI_INDEX_W-1:0] dphi_index;
  logic [        MASS_W-1:0] factor;

  logic [PAIR_PRODUCT_W-1:0] et_product_s14;
  logic [        MASS_W-1:0] factor_s14;

  // Eta distances past 31 read row 31. A phi distance past 15 is outside the
  // input format and is sent to an empty column.
  assign deta_index = (feature_mass_deta_s13 >= ETA_W'(MASS_ETA_ROWS)) ?
      DETA_INDEX_W'(MASS_ETA_ROWS - 1) : DETA_INDEX_W'(feature_mass_deta_s13);
  assign dphi_index = (feature_mass_dphi_s13 >= PHI_W'(1 << DPHI_INDEX_W)) ?
      '1 : DPHI_INDEX_W'(feature_mass_dphi_s13);

  pjt_bdt_mass_table u_table (
      .deta       (deta_index),
      .dphi       (dphi_index),
      .mass_factor(factor)
  );

  always_ff @(posedge clk) begin
    if (feature_mass_load_s13) begin
      et_product_s14 <= feature_mass_et_a_s13 * feature_mass_et_b_s13;
      factor_s14     <= factor;
    end
  end

  // ---------------------------------------------------------------------------
  // Mass product, first half
  // ---------------------------------------------------------------------------
  // The rounding term rides in the low partial product, so the last stage
  // only shifts and saturates.
  logic [  ROUND_W-1:0] round_term;
  logic [LOW_SUM_W-1:0] partial_low_s15;
  logic [PARTIAL_W-1:0] partial_high_s15;

  always_comb begin
    round_term = '0;
    if (feature_mass_shift != '0) begin
      round_term[feature_mass_shift-1'b1] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (feature_mass_load_s14) begin
      partial_low_s15 <= LOW_SUM_W'(et_product_s14 * factor_s14[FACTOR_HALF_W-1:0]) +
          LOW_SUM_W'(round_term);
      partial_high_s15 <= et_product_s14 * factor_s14[MASS_W-1:FACTOR_HALF_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Mass product, second half
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] product_s16;

  always_ff @(posedge clk) begin
    if (feature_mass_load_s15) begin
      product_s16 <= SUM_W'(partial_low_s15) + (SUM_W'(partial_high_s15) << FACTOR_HALF_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding shift and saturation
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] shifted;

  assign shifted = product_s16 >> feature_mass_shift;
  assign mass_feature_value_s16 = (shifted[SUM_W-1:FEATURE_W] != '0) ? '1 : shifted[FEATURE_W-1:0];

endmodule
