// =============================================================================
// pjt_tag_tb.sv : map and tagger with flat ports for the testbench
// =============================================================================
module pjt_tag_tb
  import pjt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           map_valid,
    input  logic [             RING_W-1:0] map_ring,
    input  logic [               BC_W-1:0] map_bc,
    input  logic                           map_epoch,
    input  logic [     SECTORS*HALF_W-1:0] map_regions,
    input  logic                           sort_valid,
    input  logic [       $bits(top_t)-1:0] sort_top,
    input  logic [   WEIGHTS*WEIGHT_W-1:0] weights,
    input  logic [2*$bits(tag_bank_t)-1:0] banks,
    output logic [           TAG_JETS-1:0] score_valid,
    output logic [   TAG_JETS*SCORE_W-1:0] score,
    output logic                           weights_loaded,
    output logic [        MAC_COUNT_W-1:0] mac_ops
);

  ring_ctl_t                                                                 map_ctl;
  logic                                                                      read_valid;
  logic                                                                      read_half;
  logic      [        RING_W-1:0]                                            read_eta;
  logic      [         PHI_W-1:0]                                            read_phi;
  logic                                                                      patch_valid;
  logic      [PATCH_CHANNELS-1:0][PATCH_ROWS-1:0][PATCH_COLS-1:0][ACT_W-1:0] patch;

  always_comb begin
    map_ctl                  = '0;
    map_ctl.valid            = map_valid;
    map_ctl.first            = map_valid && (map_ring == '0);
    map_ctl.last             = map_valid && (map_ring == RING_W'(RINGS - 1));
    map_ctl.ring             = map_ring;
    map_ctl.xing.bc          = map_bc;
    map_ctl.xing.orbit_start = 1'b0;
    map_ctl.xing.epoch       = map_epoch;
  end

  pjt_map u_map (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pileup_map_ctl_s7   (map_ctl),
      .pileup_map_region_s7(map_regions),
      .tag_map_read_valid  (read_valid),
      .tag_map_read_half   (read_half),
      .tag_map_read_eta    (read_eta),
      .tag_map_read_phi    (read_phi),
      .map_tag_patch_valid (patch_valid),
      .map_tag_patch       (patch)
  );

  pjt_tag u_tag (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sort_tag_valid_s16     (sort_valid),
      .sort_tag_top_s16       (sort_top),
      .map_tag_patch_valid    (patch_valid),
      .map_tag_patch          (patch),
      .regs_tag_weight        (weights),
      .regs_tag_bank          (banks),
      .tag_map_read_valid     (read_valid),
      .tag_map_read_half      (read_half),
      .tag_map_read_eta       (read_eta),
      .tag_map_read_phi       (read_phi),
      .tag_out_score_valid    (score_valid),
      .tag_out_score          (score),
      .tag_regs_weights_loaded(weights_loaded),
      .tag_regs_mac_ops       (mac_ops)
  );

endmodule
