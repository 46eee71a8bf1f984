// =============================================================================
// pjt_pf_link_pair.sv : distance, link test and PUPPI term of one pair
// =============================================================================
module pjt_pf_link_pair
  import pjt_pf_pkg::*;
(
    input  logic                      clk,
    input  logic                      link_pair_load_s15,
    input  logic                      link_pair_load_s16,
    input  logic                      link_pair_load_s17,
    input  logic                      link_pair_load_s18,
    input  logic                      link_pair_load_s19,
    input  logic                      link_pair_track_present_s15,
    input  logic [    ETA_FINE_W-1:0] link_pair_track_eta_s15,
    input  logic [    PHI_FINE_W-1:0] link_pair_track_phi_s15,
    input  logic                      link_pair_cluster_present,
    input  logic [    ETA_FINE_W-1:0] link_pair_cluster_eta,
    input  logic [    PHI_FINE_W-1:0] link_pair_cluster_phi,
    input  logic [         DR2_W-1:0] link_pair_dr2_link_s16,
    input  logic [         DR2_W-1:0] link_pair_dr2_puppi_s16,
    input  logic [         DR2_W-1:0] link_pair_dr2_min_s16,
    // The register file refuses DR2_MIN above 255, so the top bits stay clear
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         DR2_W-1:0] link_pair_dr2_min_s17,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [PUPPI_SQUARE_W-1:0] link_pair_square_s18,
    output logic                      pair_link_ok_s17,
    output logic [         DR2_W-1:0] pair_link_dr2_s17,
    output logic [  PUPPI_TERM_W-1:0] pair_link_term_s20
);

  localparam int unsigned RECIP_LOW_W = 6;
  localparam int unsigned RECIP_HIGH_W = PF_RECIP_W - 1 - RECIP_LOW_W;
  localparam int unsigned PARTIAL_LOW_W = PUPPI_SQUARE_W + RECIP_LOW_W;
  localparam int unsigned PARTIAL_HIGH_W = PUPPI_SQUARE_W + RECIP_HIGH_W;
  localparam int unsigned PHI_WRAP_MIN = PHI_FINE_PERIOD - DELTA_MAX;

  // ---------------------------------------------------------------------------
  // Eta and phi distances
  // ---------------------------------------------------------------------------
  logic [ETA_FINE_W:0] eta_ahead;
  logic [ETA_FINE_W-1:0] eta_behind;
  logic [ETA_FINE_W-1:0] eta_distance;
  logic [PHI_FINE_W:0] phi_ahead;
  logic [PHI_FINE_W-1:0] phi_behind;
  logic [PHI_FINE_W-1:0] phi_distance;
  logic [DELTA_W-1:0] phi_wrapped;
  logic counts;
  logic [DELTA_W-1:0] deta;
  logic [DELTA_W-1:0] dphi;

  logic counts_s16;
  logic [DELTA_W-1:0] deta_s16;
  logic [DELTA_W-1:0] dphi_s16;

  assign counts = link_pair_track_present_s15 && link_pair_cluster_present;

  assign eta_ahead = {1'b0, link_pair_track_eta_s15} - {1'b0, link_pair_cluster_eta};
  assign eta_behind = link_pair_cluster_eta - link_pair_track_eta_s15;
  assign eta_distance = eta_ahead[ETA_FINE_W] ? eta_behind : eta_ahead[ETA_FINE_W-1:0];

  assign phi_ahead = {1'b0, link_pair_track_phi_s15} - {1'b0, link_pair_cluster_phi};
  assign phi_behind = link_pair_cluster_phi - link_pair_track_phi_s15;
  assign phi_distance = phi_ahead[PHI_FINE_W] ? phi_behind : phi_ahead[PHI_FINE_W-1:0];
  assign phi_wrapped = DELTA_W'(PHI_FINE_W'(PHI_FINE_PERIOD) - phi_distance);

  // Distances of a pair that does not count are forced to zero, so nothing
  // downstream depends on the position of an absent track or cluster.
  always_comb begin
    deta = '0;
    dphi = '0;
    if (counts) begin
      deta = (eta_distance > ETA_FINE_W'(DELTA_MAX)) ? DELTA_W'(DELTA_MAX) : DELTA_W'(eta_distance);
      if (phi_distance <= PHI_FINE_W'(DELTA_MAX)) begin
        dphi = DELTA_W'(phi_distance);
      end else if (phi_distance >= PHI_FINE_W'(PHI_WRAP_MIN) &&
                   phi_distance <= PHI_FINE_W'(PHI_FINE_PERIOD)) begin
        dphi = phi_wrapped;
      end else begin
        dphi = DELTA_W'(DELTA_MAX);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_pair_load_s15) begin
      counts_s16 <= counts;
      deta_s16   <= deta;
      dphi_s16   <= dphi;
    end
  end

  // ---------------------------------------------------------------------------
  // Squared distance and limits
  // ---------------------------------------------------------------------------
  logic [DR2_W-1:0] dr2;
  logic puppi_ok_s17;
  logic below_min_s17;

  assign dr2 = DR2_W'(deta_s16 * deta_s16) + DR2_W'(dphi_s16 * dphi_s16);

  always_ff @(posedge clk) begin
    if (link_pair_load_s16) begin
      pair_link_dr2_s17 <= dr2;
      pair_link_ok_s17  <= counts_s16 && (dr2 <= link_pair_dr2_link_s16);
      puppi_ok_s17      <= counts_s16 && (dr2 <= link_pair_dr2_puppi_s16);
      below_min_s17     <= dr2 < link_pair_dr2_min_s16;
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal lookup
  // ---------------------------------------------------------------------------
  logic [RECIP_INDEX_W-1:0] recip_index;
  logic [   PF_RECIP_W-1:0] recip;
  logic [   PF_RECIP_W-1:0] recip_s18;

  // A pair within DR2_PUPPI has dr2 of 255 at most, so the low bits index the
  // table. The index of any other pair is a don't-care.
  assign recip_index = below_min_s17 ?
      link_pair_dr2_min_s17[RECIP_INDEX_W-1:0] : pair_link_dr2_s17[RECIP_INDEX_W-1:0];

  pjt_pf_recip_table u_recip (
      .index(recip_index),
      .recip(recip)
  );

  always_ff @(posedge clk) begin
    if (link_pair_load_s17) begin
      recip_s18 <= puppi_ok_s17 ? recip : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // PUPPI term
  // ---------------------------------------------------------------------------
  logic [ PARTIAL_LOW_W-1:0] partial_low_s19;
  logic [PARTIAL_HIGH_W-1:0] partial_high_s19;
  logic [  PUPPI_TERM_W-1:0] term;

  // RECIP[1] = 4096 is the only entry with its top bit set, and its other
  // bits are clear, so its product is the shifted square put in the high
  // partial. This keeps both multipliers at six rows.
  always_ff @(posedge clk) begin
    if (link_pair_load_s18) begin
      partial_low_s19 <= link_pair_square_s18 * recip_s18[RECIP_LOW_W-1:0];
      partial_high_s19 <= recip_s18[PF_RECIP_W-1] ?
          PARTIAL_HIGH_W'(link_pair_square_s18) << RECIP_LOW_W :
          link_pair_square_s18 * recip_s18[PF_RECIP_W-2:RECIP_LOW_W];
    end
  end

  // A term is at most 255^2 x 4096, below 2^28, so the product is cut to
  // 28 bits with nothing lost.
  assign term = PUPPI_TERM_W'(partial_low_s19) + (PUPPI_TERM_W'(partial_high_s19) << RECIP_LOW_W);

  always_ff @(posedge clk) begin
    if (link_pair_load_s19) begin
      pair_link_term_s20 <= term;
    end
  end

endmodule
