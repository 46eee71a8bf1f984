// =============================================================================
// pjt_top.sv : jet trigger processor top, cluster and tag builds
// =============================================================================
module pjt_top
  import pjt_pkg::*;
#(
    parameter bit          TAG_BUILD   = 1'b0,
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [NUM_SECTORS-1:0]             link_valid,
    input  logic [NUM_SECTORS-1:0][LINK_W-1:0] link_data,
    input  logic                               orbit_marker,
    input  logic                               apb_psel,
    input  logic                               apb_penable,
    input  logic                               apb_pwrite,
    input  logic [     ADDR_W-1:0]             apb_paddr,
    input  logic [     DATA_W-1:0]             apb_pwdata,
    input  logic [   DATA_W/8-1:0]             apb_pstrb,
    input  logic [            2:0]             apb_pprot,
    output logic [     DATA_W-1:0]             apb_prdata,
    output logic                               apb_pready,
    output logic                               apb_pslverr,
    output logic                               out_valid,
    output logic [     BEAT_W-1:0]             out_data
);

  localparam int unsigned CANDIDATES = NUM_SECTORS / 2;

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
  logic          [    DELAY_W-1:0]                            regs_link_align_delay;
  logic                                                       regs_link_resync;
  logic                                                       regs_link_apply_block;
  cfg_bank_t     [            1:0]                            regs_cfg_bank;
  logic          [    WEIGHTS-1:0][   WEIGHT_W-1:0]           regs_tag_weight;
  tag_bank_t     [            1:0]                            regs_tag_bank;

  ring_ctl_t                                                  link_ring_ctl_s3;
  region_t       [NUM_SECTORS-1:0]                            link_pileup_region_s3;
  logic                                                       link_out_verdict_valid;
  verdict_t                                                   link_out_verdict;
  timer_status_t                                              link_regs_status;
  logic                                                       link_regs_apply;
  logic                                                       link_regs_apply_epoch;
  logic          [NUM_SECTORS-1:0]                            link_regs_crc_error;
  logic          [NUM_SECTORS-1:0]                            link_regs_incomplete;
  logic          [NUM_SECTORS-1:0]                            link_regs_align_error;
  logic                                                       link_regs_orbit_error;

  ring_ctl_t                                                  pileup_window_ctl_s7;
  logic          [NUM_SECTORS-1:0][       ET_W-1:0]           pileup_window_et_s7;
  region_t       [NUM_SECTORS-1:0]                            pileup_map_region_s7;

  ring_ctl_t                                                  window_seed_ctl_s9;
  logic          [            2:0][NUM_SECTORS-1:0][ET_W-1:0] window_seed_et_s9;
  logic          [NUM_SECTORS-1:0][     SUM3_W-1:0]           window_seed_sum3_s9;
  logic          [NUM_SECTORS-1:0][     SUM5_W-1:0]           window_seed_sum5_s10;

  ring_ctl_t                                                  seed_sort_ctl_s10;
  jet_t          [ CANDIDATES-1:0]                            seed_sort_cand_s10;
  logic                                                       seed_out_veto_valid_s17;
  logic          [       JETS-1:0]                            seed_out_veto_s17;

  logic                                                       sort_out_valid_s16;
  top_t                                                       sort_out_top_s16;

  logic          [   TAG_JETS-1:0]                            tag_out_score_valid;
  logic          [   TAG_JETS-1:0][    SCORE_W-1:0]           tag_out_score;
  logic                                                       tag_regs_weights_loaded;
  logic          [MAC_COUNT_W-1:0]                            tag_regs_mac_ops;

  logic                                                       out_regs_frame;
  logic                                                       out_regs_empty;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  pjt_regs #(
      .TAG_BUILD  (TAG_BUILD),
      .NUM_RINGS  (NUM_RINGS),
      .NUM_SECTORS(NUM_SECTORS)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .link_regs_status       (link_regs_status),
      .link_regs_apply        (link_regs_apply),
      .link_regs_apply_epoch  (link_regs_apply_epoch),
      .link_regs_crc_error    (link_regs_crc_error),
      .link_regs_incomplete   (link_regs_incomplete),
      .link_regs_align_error  (link_regs_align_error),
      .link_regs_orbit_error  (link_regs_orbit_error),
      .out_regs_frame         (out_regs_frame),
      .out_regs_empty         (out_regs_empty),
      .tag_regs_weights_loaded(tag_regs_weights_loaded),
      .tag_regs_mac_ops       (tag_regs_mac_ops),
      .regs_link_align_delay  (regs_link_align_delay),
      .regs_link_resync       (regs_link_resync),
      .regs_link_apply_block  (regs_link_apply_block),
      .regs_cfg_bank          (regs_cfg_bank),
      .regs_tag_weight        (regs_tag_weight),
      .regs_tag_bank          (regs_tag_bank)
  );

  // ---------------------------------------------------------------------------
  // Links, crossing timer and verdict
  // ---------------------------------------------------------------------------
  pjt_link #(
      .NUM_RINGS  (NUM_RINGS),
      .NUM_SECTORS(NUM_SECTORS)
  ) u_link (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .link_valid            (link_valid),
      .link_data             (link_data),
      .orbit_marker          (orbit_marker),
      .regs_link_align_delay (regs_link_align_delay),
      .regs_link_resync      (regs_link_resync),
      .regs_link_apply_block (regs_link_apply_block),
      .regs_cfg_bank         (regs_cfg_bank),
      .link_ring_ctl_s3      (link_ring_ctl_s3),
      .link_pileup_region_s3 (link_pileup_region_s3),
      .link_out_verdict_valid(link_out_verdict_valid),
      .link_out_verdict      (link_out_verdict),
      .link_regs_status      (link_regs_status),
      .link_regs_apply       (link_regs_apply),
      .link_regs_apply_epoch (link_regs_apply_epoch),
      .link_regs_crc_error   (link_regs_crc_error),
      .link_regs_incomplete  (link_regs_incomplete),
      .link_regs_align_error (link_regs_align_error),
      .link_regs_orbit_error (link_regs_orbit_error)
  );

  // ---------------------------------------------------------------------------
  // Clustering
  // ---------------------------------------------------------------------------
  pjt_pileup #(
      .NUM_RINGS  (NUM_RINGS),
      .NUM_SECTORS(NUM_SECTORS)
  ) u_pileup (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .link_ring_ctl_s3     (link_ring_ctl_s3),
      .link_pileup_region_s3(link_pileup_region_s3),
      .regs_cfg_bank        (regs_cfg_bank),
      .pileup_window_ctl_s7 (pileup_window_ctl_s7),
      .pileup_window_et_s7  (pileup_window_et_s7),
      .pileup_map_region_s7 (pileup_map_region_s7)
  );

  pjt_window #(
      .NUM_RINGS  (NUM_RINGS),
      .NUM_SECTORS(NUM_SECTORS)
  ) u_window (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .pileup_window_ctl_s7(pileup_window_ctl_s7),
      .pileup_window_et_s7 (pileup_window_et_s7),
      .window_seed_ctl_s9  (window_seed_ctl_s9),
      .window_seed_et_s9   (window_seed_et_s9),
      .window_seed_sum3_s9 (window_seed_sum3_s9),
      .window_seed_sum5_s10(window_seed_sum5_s10)
  );

  pjt_seed #(
      .NUM_RINGS  (NUM_RINGS),
      .NUM_SECTORS(NUM_SECTORS)
  ) u_seed (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .window_seed_ctl_s9     (window_seed_ctl_s9),
      .window_seed_et_s9      (window_seed_et_s9),
      .window_seed_sum3_s9    (window_seed_sum3_s9),
      .window_seed_sum5_s10   (window_seed_sum5_s10),
      .regs_cfg_bank          (regs_cfg_bank),
      .sort_out_valid_s16     (sort_out_valid_s16),
      .sort_out_top_s16       (sort_out_top_s16),
      .seed_sort_ctl_s10      (seed_sort_ctl_s10),
      .seed_sort_cand_s10     (seed_sort_cand_s10),
      .seed_out_veto_valid_s17(seed_out_veto_valid_s17),
      .seed_out_veto_s17      (seed_out_veto_s17)
  );

  pjt_sort #(
      .NUM_RINGS     (NUM_RINGS),
      .NUM_CANDIDATES(CANDIDATES)
  ) u_sort (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .seed_sort_ctl_s10 (seed_sort_ctl_s10),
      .seed_sort_cand_s10(seed_sort_cand_s10),
      .sort_out_valid_s16(sort_out_valid_s16),
      .sort_out_top_s16  (sort_out_top_s16)
  );

  // ---------------------------------------------------------------------------
  // Tagger
  // ---------------------------------------------------------------------------
  if (TAG_BUILD) begin : g_tag
    logic                                                                 tag_map_read_valid;
    logic                                                                 tag_map_read_half;
    logic [        RING_W-1:0]                                            tag_map_read_eta;
    logic [         PHI_W-1:0]                                            tag_map_read_phi;
    logic                                                                 map_tag_patch_valid;
    logic [PATCH_CHANNELS-1:0][PATCH_ROWS-1:0][PATCH_COLS-1:0][ACT_W-1:0] map_tag_patch;

    pjt_map #(
        .NUM_RINGS  (NUM_RINGS),
        .NUM_SECTORS(NUM_SECTORS)
    ) u_map (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .pileup_map_ctl_s7   (pileup_window_ctl_s7),
        .pileup_map_region_s7(pileup_map_region_s7),
        .tag_map_read_valid  (tag_map_read_valid),
        .tag_map_read_half   (tag_map_read_half),
        .tag_map_read_eta    (tag_map_read_eta),
        .tag_map_read_phi    (tag_map_read_phi),
        .map_tag_patch_valid (map_tag_patch_valid),
        .map_tag_patch       (map_tag_patch)
    );

    pjt_tag u_tag (
        .clk                    (clk),
        .rst_n                  (rst_sync_n),
        .sort_tag_valid_s16     (sort_out_valid_s16),
        .sort_tag_top_s16       (sort_out_top_s16),
        .map_tag_patch_valid    (map_tag_patch_valid),
        .map_tag_patch          (map_tag_patch),
        .regs_tag_weight        (regs_tag_weight),
        .regs_tag_bank          (regs_tag_bank),
        .tag_map_read_valid     (tag_map_read_valid),
        .tag_map_read_half      (tag_map_read_half),
        .tag_map_read_eta       (tag_map_read_eta),
        .tag_map_read_phi       (tag_map_read_phi),
        .tag_out_score_valid    (tag_out_score_valid),
        .tag_out_score          (tag_out_score),
        .tag_regs_weights_loaded(tag_regs_weights_loaded),
        .tag_regs_mac_ops       (tag_regs_mac_ops)
    );
  end else begin : g_cluster
    assign tag_out_score_valid     = '0;
    assign tag_out_score           = '0;
    assign tag_regs_weights_loaded = 1'b0;
    assign tag_regs_mac_ops        = '0;
  end

  // ---------------------------------------------------------------------------
  // Output frame
  // ---------------------------------------------------------------------------
  pjt_out #(
      .TAG_BUILD(TAG_BUILD)
  ) u_out (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .link_ring_ctl_s3       (link_ring_ctl_s3),
      .link_out_verdict_valid (link_out_verdict_valid),
      .link_out_verdict       (link_out_verdict),
      .sort_out_valid_s16     (sort_out_valid_s16),
      .sort_out_top_s16       (sort_out_top_s16),
      .seed_out_veto_valid_s17(seed_out_veto_valid_s17),
      .seed_out_veto_s17      (seed_out_veto_s17),
      .tag_out_score_valid    (tag_out_score_valid),
      .tag_out_score          (tag_out_score),
      .out_valid              (out_valid),
      .out_data               (out_data),
      .out_regs_frame         (out_regs_frame),
      .out_regs_empty         (out_regs_empty)
  );

endmodule
