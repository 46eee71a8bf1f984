// =============================================================================
// pjt_pf_regs_shadow.sv : correlator shadow registers and epoch banks
// =============================================================================
module pjt_pf_regs_shadow
  import pjt_pkg::DATA_W;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          regs_shadow_calo_mask_write,
    input  logic                          regs_shadow_track_mask_write,
    input  logic                          regs_shadow_quality_min_write,
    input  logic                          regs_shadow_pt_min_write,
    input  logic                          regs_shadow_vertex_pt_cap_write,
    input  logic                          regs_shadow_vertex_min_write,
    input  logic                          regs_shadow_dz_max_write,
    input  logic                          regs_shadow_dr2_link_write,
    input  logic                          regs_shadow_calo_scale_write,
    input  logic                          regs_shadow_neutral_min_write,
    input  logic                          regs_shadow_dr2_puppi_write,
    input  logic                          regs_shadow_dr2_min_write,
    input  logic                          regs_shadow_puppi_pt_cap_write,
    input  logic                          regs_shadow_alpha_offset_write,
    input  logic                          regs_shadow_puppi_min_write,
    input  logic                          regs_shadow_eta_offset_write,
    input  logic                          regs_shadow_weight_write,
    input  logic     [WEIGHT_INDEX_W-1:0] regs_shadow_index,
    input  logic     [        DATA_W-1:0] regs_shadow_keep,
    input  logic     [        DATA_W-1:0] regs_shadow_bits,
    input  logic                          input_regs_apply,
    input  logic                          input_regs_apply_epoch,
    output pf_bank_t                      shadow_regs_shadow,
    output pf_bank_t [               1:0] shadow_regs_bank
);

  localparam int unsigned BANKS = 2;
  localparam pf_bank_t BANK_RESET = bank_reset();

  logic [DATA_W-1:0] keep;
  logic [DATA_W-1:0] bits;

  assign keep = regs_shadow_keep;
  assign bits = regs_shadow_bits;

  // ---------------------------------------------------------------------------
  // Masks and cuts
  // ---------------------------------------------------------------------------
  logic [    NUM_CALO-1:0] calo_mask_q;
  logic [   NUM_TRACK-1:0] track_mask_q;
  logic [   QUALITY_W-1:0] quality_min_q;
  logic [        PT_W-1:0] pt_min_q;
  logic [        PT_W-1:0] vertex_pt_cap_q;
  logic [  HIST_SUM_W-1:0] vertex_min_q;
  logic [        DZ_W-1:0] dz_max_q;
  logic [       DR2_W-1:0] dr2_link_q;
  logic [CALO_SCALE_W-1:0] calo_scale_q;
  logic [    ENERGY_W-1:0] neutral_min_q;
  logic [       DR2_W-1:0] dr2_puppi_q;
  logic [       DR2_W-1:0] dr2_min_q;
  logic [  PUPPI_PT_W-1:0] puppi_pt_cap_q;
  logic [     ALPHA_W-1:0] alpha_offset_q;
  logic [   CAND_PT_W-1:0] puppi_min_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calo_mask_q     <= '0;
      track_mask_q    <= '0;
      quality_min_q   <= '0;
      pt_min_q        <= '0;
      vertex_pt_cap_q <= VERTEX_PT_CAP_RESET;
      vertex_min_q    <= VERTEX_MIN_RESET;
      dz_max_q        <= DZ_MAX_RESET;
      dr2_link_q      <= DR2_LINK_RESET;
      calo_scale_q    <= CALO_SCALE_RESET;
      neutral_min_q   <= NEUTRAL_MIN_RESET;
      dr2_puppi_q     <= DR2_PUPPI_RESET;
      dr2_min_q       <= DR2_MIN_RESET;
      puppi_pt_cap_q  <= PUPPI_PT_CAP_RESET;
      alpha_offset_q  <= '0;
      puppi_min_q     <= PUPPI_MIN_RESET;
    end else begin
      if (regs_shadow_calo_mask_write) begin
        calo_mask_q <= (calo_mask_q & keep[NUM_CALO-1:0]) | bits[NUM_CALO-1:0];
      end
      if (regs_shadow_track_mask_write) begin
        track_mask_q <= (track_mask_q & keep[NUM_TRACK-1:0]) | bits[NUM_TRACK-1:0];
      end
      if (regs_shadow_quality_min_write) begin
        quality_min_q <= (quality_min_q & keep[QUALITY_W-1:0]) | bits[QUALITY_W-1:0];
      end
      if (regs_shadow_pt_min_write) begin
        pt_min_q <= (pt_min_q & keep[PT_W-1:0]) | bits[PT_W-1:0];
      end
      if (regs_shadow_vertex_pt_cap_write) begin
        vertex_pt_cap_q <= (vertex_pt_cap_q & keep[PT_W-1:0]) | bits[PT_W-1:0];
      end
      if (regs_shadow_vertex_min_write) begin
        vertex_min_q <= (vertex_min_q & keep[HIST_SUM_W-1:0]) | bits[HIST_SUM_W-1:0];
      end
      if (regs_shadow_dz_max_write) begin
        dz_max_q <= (dz_max_q & keep[DZ_W-1:0]) | bits[DZ_W-1:0];
      end
      if (regs_shadow_dr2_link_write) begin
        dr2_link_q <= (dr2_link_q & keep[DR2_W-1:0]) | bits[DR2_W-1:0];
      end
      if (regs_shadow_calo_scale_write) begin
        calo_scale_q <= (calo_scale_q & keep[CALO_SCALE_W-1:0]) | bits[CALO_SCALE_W-1:0];
      end
      if (regs_shadow_neutral_min_write) begin
        neutral_min_q <= (neutral_min_q & keep[ENERGY_W-1:0]) | bits[ENERGY_W-1:0];
      end
      if (regs_shadow_dr2_puppi_write) begin
        dr2_puppi_q <= (dr2_puppi_q & keep[DR2_W-1:0]) | bits[DR2_W-1:0];
      end
      if (regs_shadow_dr2_min_write) begin
        dr2_min_q <= (dr2_min_q & keep[DR2_W-1:0]) | bits[DR2_W-1:0];
      end
      if (regs_shadow_puppi_pt_cap_write) begin
        puppi_pt_cap_q <= (puppi_pt_cap_q & keep[PUPPI_PT_W-1:0]) | bits[PUPPI_PT_W-1:0];
      end
      if (regs_shadow_alpha_offset_write) begin
        alpha_offset_q <= (alpha_offset_q & keep[ALPHA_W-1:0]) | bits[ALPHA_W-1:0];
      end
      if (regs_shadow_puppi_min_write) begin
        puppi_min_q <= (puppi_min_q & keep[CAND_PT_W-1:0]) | bits[CAND_PT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Eta offsets and weights
  // ---------------------------------------------------------------------------
  logic [      NUM_CALO-1:0][PF_ETA_W-1:0] eta_offset_q;
  logic [WEIGHT_ENTRIES-1:0][WEIGHT_W-1:0] weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eta_offset_q <= '0;
    end else begin
      for (int source = 0; source < NUM_CALO; source++) begin
        if (regs_shadow_eta_offset_write &&
            (regs_shadow_index[CALO_INDEX_W-1:0] == CALO_INDEX_W'(source))) begin
          eta_offset_q[source] <= (eta_offset_q[source] & keep[PF_ETA_W-1:0]) | bits[PF_ETA_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q <= {WEIGHT_ENTRIES{WEIGHT_RESET}};
    end else begin
      for (int entry = 0; entry < WEIGHT_ENTRIES; entry++) begin
        if (regs_shadow_weight_write && (regs_shadow_index == WEIGHT_INDEX_W'(entry))) begin
          weight_q[entry] <= (weight_q[entry] & keep[WEIGHT_W-1:0]) | bits[WEIGHT_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow view
  // ---------------------------------------------------------------------------
  // Inputs at or past NUM_CALO and NUM_TRACK stay zero in the shadow and in
  // both banks.
  pf_bank_t shadow;

  always_comb begin
    shadow               = '0;
    shadow.calo_mask     = CALO_MAX'(calo_mask_q);
    shadow.track_mask    = TRACK_MAX'(track_mask_q);
    shadow.quality_min   = quality_min_q;
    shadow.pt_min        = pt_min_q;
    shadow.vertex_pt_cap = vertex_pt_cap_q;
    shadow.vertex_min    = vertex_min_q;
    shadow.dz_max        = dz_max_q;
    shadow.dr2_link      = dr2_link_q;
    shadow.calo_scale    = calo_scale_q;
    shadow.neutral_min   = neutral_min_q;
    shadow.dr2_puppi     = dr2_puppi_q;
    shadow.dr2_min       = dr2_min_q;
    shadow.puppi_pt_cap  = puppi_pt_cap_q;
    shadow.alpha_offset  = alpha_offset_q;
    shadow.puppi_min     = puppi_min_q;
    shadow.weight        = weight_q;
    for (int source = 0; source < NUM_CALO; source++) begin
      shadow.eta_offset[source] = eta_offset_q[source];
    end
  end

  assign shadow_regs_shadow = shadow;

  // ---------------------------------------------------------------------------
  // Epoch banks
  // ---------------------------------------------------------------------------
  // The bank takes the shadow as it stands in the apply cycle, so a write
  // completing in that cycle waits for the next apply.
  pf_bank_t [BANKS-1:0] bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= {BANKS{BANK_RESET}};
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (input_regs_apply && (input_regs_apply_epoch == bank[0])) begin
          bank_q[bank] <= shadow;
        end
      end
    end
  end

  assign shadow_regs_bank = bank_q;

  // ---------------------------------------------------------------------------
  // Reset bank
  // ---------------------------------------------------------------------------
  function automatic pf_bank_t bank_reset();
    pf_bank_t reset_bank;
    reset_bank               = '0;
    reset_bank.vertex_pt_cap = VERTEX_PT_CAP_RESET;
    reset_bank.vertex_min    = VERTEX_MIN_RESET;
    reset_bank.dz_max        = DZ_MAX_RESET;
    reset_bank.dr2_link      = DR2_LINK_RESET;
    reset_bank.calo_scale    = CALO_SCALE_RESET;
    reset_bank.neutral_min   = NEUTRAL_MIN_RESET;
    reset_bank.dr2_puppi     = DR2_PUPPI_RESET;
    reset_bank.dr2_min       = DR2_MIN_RESET;
    reset_bank.puppi_pt_cap  = PUPPI_PT_CAP_RESET;
    reset_bank.puppi_min     = PUPPI_MIN_RESET;
    reset_bank.weight        = {WEIGHT_ENTRIES{WEIGHT_RESET}};
    return reset_bank;
  endfunction

  // ---------------------------------------------------------------------------
  // Unused lanes
  // ---------------------------------------------------------------------------
  logic unused_lanes;

  assign unused_lanes = ^{keep[DATA_W-1:HIST_SUM_W], bits[DATA_W-1:HIST_SUM_W]};

endmodule
