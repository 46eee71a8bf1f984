// =============================================================================
// pjt_bdt_regs_shadow.sv : classifier shadow registers and epoch banks
// =============================================================================
module pjt_bdt_regs_shadow
  import pjt_pkg::DATA_W;
  import pjt_pkg::JET_ET_W;
  import pjt_bdt_pkg::*;
#(
    parameter  int unsigned NUM_INPUTS = 4,
    localparam int unsigned INDEX_W    = $clog2(INPUTS_MAX)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    regs_shadow_input_mask_write,
    input  logic                    regs_shadow_ht_threshold_write,
    input  logic                    regs_shadow_mass_shift_write,
    input  logic                    regs_shadow_enable_write,
    input  logic                    regs_shadow_bias_write,
    input  logic                    regs_shadow_threshold_write,
    input  logic                    regs_shadow_eta_offset_write,
    input  logic      [INDEX_W-1:0] regs_shadow_index,
    input  logic      [ DATA_W-1:0] regs_shadow_keep,
    input  logic      [ DATA_W-1:0] regs_shadow_bits,
    input  logic                    input_regs_apply,
    input  logic                    input_regs_apply_epoch,
    output bdt_bank_t               shadow_regs_shadow,
    output bdt_bank_t [        1:0] shadow_regs_bank
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned DECISION_INDEX_W = $clog2(DECISIONS);

  // ---------------------------------------------------------------------------
  // Shadow registers
  // ---------------------------------------------------------------------------
  logic [  NUM_INPUTS-1:0]                  input_mask_q;
  logic [  NUM_INPUTS-1:0][      ETA_W-1:0] eta_offset_q;
  logic [    JET_ET_W-1:0]                  ht_threshold_q;
  logic [MASS_SHIFT_W-1:0]                  mass_shift_q;
  logic                                     enable_q;
  logic [  BDT_BIAS_W-1:0]                  bias_q;
  logic [   DECISIONS-1:0][BDT_SCORE_W-1:0] threshold_q;
  logic [      DATA_W-1:0]                  keep;
  logic [      DATA_W-1:0]                  bits;

  assign keep = regs_shadow_keep;
  assign bits = regs_shadow_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_mask_q   <= '0;
      ht_threshold_q <= '0;
      mass_shift_q   <= '0;
      enable_q       <= 1'b0;
      bias_q         <= '0;
    end else begin
      if (regs_shadow_input_mask_write) begin
        input_mask_q <= (input_mask_q & keep[NUM_INPUTS-1:0]) | bits[NUM_INPUTS-1:0];
      end
      if (regs_shadow_ht_threshold_write) begin
        ht_threshold_q <= (ht_threshold_q & keep[JET_ET_W-1:0]) | bits[JET_ET_W-1:0];
      end
      if (regs_shadow_mass_shift_write) begin
        mass_shift_q <= (mass_shift_q & keep[MASS_SHIFT_W-1:0]) | bits[MASS_SHIFT_W-1:0];
      end
      if (regs_shadow_enable_write) begin
        enable_q <= (enable_q & keep[0]) | bits[0];
      end
      if (regs_shadow_bias_write) begin
        bias_q <= (bias_q & keep[BDT_BIAS_W-1:0]) | bits[BDT_BIAS_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= '0;
    end else begin
      for (int bit_index = 0; bit_index < DECISIONS; bit_index++) begin
        if (regs_shadow_threshold_write &&
            (regs_shadow_index[DECISION_INDEX_W-1:0] == DECISION_INDEX_W'(bit_index))) begin
          threshold_q[bit_index] <= (threshold_q[bit_index] & keep[BDT_SCORE_W-1:0]) |
              bits[BDT_SCORE_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eta_offset_q <= '0;
    end else begin
      for (int source = 0; source < NUM_INPUTS; source++) begin
        if (regs_shadow_eta_offset_write && (regs_shadow_index == INDEX_W'(source))) begin
          eta_offset_q[source] <= (eta_offset_q[source] & keep[ETA_W-1:0]) | bits[ETA_W-1:0];
        end
      end
    end
  end

  // Inputs past NUM_INPUTS stay zero in the shadow and in both banks.
  bdt_bank_t shadow;

  always_comb begin
    shadow              = '0;
    shadow.input_mask   = INPUTS_MAX'(input_mask_q);
    shadow.ht_threshold = ht_threshold_q;
    shadow.mass_shift   = mass_shift_q;
    shadow.bias         = bias_q;
    shadow.threshold    = threshold_q;
    shadow.enable       = enable_q;
    for (int source = 0; source < NUM_INPUTS; source++) begin
      shadow.eta_offset[source] = eta_offset_q[source];
    end
  end

  assign shadow_regs_shadow = shadow;

  // ---------------------------------------------------------------------------
  // Epoch banks
  // ---------------------------------------------------------------------------
  // The bank takes the shadow as it stands in the apply cycle, so a write
  // completing in that cycle waits for the next apply.
  bdt_bank_t [BANKS-1:0] bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= '0;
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
  // Unused lanes
  // ---------------------------------------------------------------------------
  logic unused_lanes;

  assign unused_lanes = ^{keep[DATA_W-1:BDT_SCORE_W], bits[DATA_W-1:BDT_SCORE_W]};

endmodule
