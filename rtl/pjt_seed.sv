// =============================================================================
// pjt_seed.sv : local-maximum seeds, pair reduction and activity veto
// =============================================================================
module pjt_seed
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  ring_ctl_t                                                window_seed_ctl_s9,
    input  logic      [              2:0][NUM_SECTORS-1:0][ET_W-1:0] window_seed_et_s9,
    input  logic      [  NUM_SECTORS-1:0][     SUM3_W-1:0]           window_seed_sum3_s9,
    input  logic      [  NUM_SECTORS-1:0][     SUM5_W-1:0]           window_seed_sum5_s10,
    input  cfg_bank_t [              1:0]                            regs_cfg_bank,
    input  logic                                                     sort_out_valid_s16,
    // Only the jet positions, valid bits and the half are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  top_t                                                     sort_out_top_s16,
    /* verilator lint_on UNUSEDSIGNAL */
    output ring_ctl_t                                                seed_sort_ctl_s10,
    output jet_t      [NUM_SECTORS/2-1:0]                            seed_sort_cand_s10,
    output logic                                                     seed_out_veto_valid_s17,
    output logic      [         JETS-1:0]                            seed_out_veto_s17
);

  localparam int unsigned CANDIDATES = NUM_SECTORS / 2;
  localparam int unsigned VETO_LIMIT_W = VETO_FRACTION_W + 1 + SUM3_W;
  localparam int unsigned VETO_SCALE = 2 ** VETO_SCALE_LOG2;

  if (NUM_SECTORS % 2 != 0 || NUM_SECTORS < 3) begin : g_bad_sectors
    $error("pjt_seed: %0d sectors do not pair up", NUM_SECTORS);
  end

  if (NUM_RINGS > 2 ** RING_W) begin : g_bad_rings
    $error("pjt_seed: %0d rings do not fit the ring field", NUM_RINGS);
  end

  function automatic int unsigned wrap(int unsigned sector, int signed offset);
    return (sector + NUM_SECTORS + offset) % NUM_SECTORS;
  endfunction

  // ---------------------------------------------------------------------------
  // Local maximum
  // ---------------------------------------------------------------------------
  localparam int unsigned LOWER = 0;
  localparam int unsigned CENTER = 1;
  localparam int unsigned UPPER = 2;

  logic [THRESHOLD_W-1:0] threshold_s9;
  logic [NUM_SECTORS-1:0] seed_s9;

  assign threshold_s9 = regs_cfg_bank[window_seed_ctl_s9.xing.epoch].seed_threshold;

  // Strictly above the earlier neighbours, at least equal to the later ones
  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      logic        [ET_W-1:0] et;
      int unsigned            minus;
      int unsigned            plus;
      et = window_seed_et_s9[CENTER][sector];
      minus = wrap(sector, -1);
      plus = wrap(sector, 1);
      seed_s9[sector] = window_seed_ctl_s9.valid
                      && et >= threshold_s9
                      && et > window_seed_et_s9[LOWER][minus]
                      && et > window_seed_et_s9[LOWER][sector]
                      && et > window_seed_et_s9[LOWER][plus]
                      && et > window_seed_et_s9[CENTER][minus]
                      && et >= window_seed_et_s9[CENTER][plus]
                      && et >= window_seed_et_s9[UPPER][minus]
                      && et >= window_seed_et_s9[UPPER][sector]
                      && et >= window_seed_et_s9[UPPER][plus];
    end
  end

  // ---------------------------------------------------------------------------
  // Pair reduction
  // ---------------------------------------------------------------------------
  // Neighbours never both seed, so each sector pair holds at most one seed.
  jet_t [CANDIDATES-1:0] cand_s9;
  logic                  cand_en_s9;

  always_comb begin
    for (int unsigned pair = 0; pair < CANDIDATES; pair++) begin
      cand_s9[pair] = '0;
      if (seed_s9[2*pair]) begin
        cand_s9[pair].valid = 1'b1;
        cand_s9[pair].eta   = window_seed_ctl_s9.ring;
        cand_s9[pair].phi   = PHI_W'(2 * pair);
        cand_s9[pair].et    = window_seed_sum3_s9[2*pair];
      end else if (seed_s9[2*pair+1]) begin
        cand_s9[pair].valid = 1'b1;
        cand_s9[pair].eta   = window_seed_ctl_s9.ring;
        cand_s9[pair].phi   = PHI_W'(2 * pair + 1);
        cand_s9[pair].et    = window_seed_sum3_s9[2*pair+1];
      end
    end
  end

  // Records clear once after the last ring, then hold.
  assign cand_en_s9 = window_seed_ctl_s9.valid | seed_sort_ctl_s10.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_sort_ctl_s10  <= '0;
      seed_sort_cand_s10 <= '0;
    end else begin
      seed_sort_ctl_s10 <= window_seed_ctl_s9;
      if (cand_en_s9) begin
        seed_sort_cand_s10 <= cand_s9;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Activity veto
  // ---------------------------------------------------------------------------
  // 64 x (T - S) > f x S is taken as 64 x T > (f + 64) x S. The product is
  // formed from S a clock before T arrives, so only the compare is left in
  // the clock of T.
  logic [VETO_FRACTION_W-1:0]                   veto_fraction_s9;
  logic [  VETO_FRACTION_W:0]                   veto_scale_s9;
  logic [    NUM_SECTORS-1:0][VETO_LIMIT_W-1:0] veto_limit_s9;
  logic [    NUM_SECTORS-1:0][VETO_LIMIT_W-1:0] veto_limit_s10;
  logic [    NUM_SECTORS-1:0]                   veto_s10;

  assign veto_fraction_s9 = regs_cfg_bank[window_seed_ctl_s9.xing.epoch].veto_fraction;
  assign veto_scale_s9 = {1'b0, veto_fraction_s9} + (VETO_FRACTION_W + 1)'(VETO_SCALE);

  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      veto_limit_s9[sector] = VETO_LIMIT_W'(veto_scale_s9)
                            * VETO_LIMIT_W'(window_seed_sum3_s9[sector]);
    end
  end

  always_ff @(posedge clk) begin
    if (window_seed_ctl_s9.valid) begin
      veto_limit_s10 <= veto_limit_s9;
    end
  end

  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      veto_s10[sector] = (VETO_LIMIT_W'(window_seed_sum5_s10[sector]) << VETO_SCALE_LOG2)
                       > veto_limit_s10[sector];
    end
  end

  // ---------------------------------------------------------------------------
  // Veto map and read of the six jets
  // ---------------------------------------------------------------------------
  logic [JETS-1:0][RING_W-1:0] read_eta_s16;
  logic [JETS-1:0][ PHI_W-1:0] read_phi_s16;
  logic [JETS-1:0]             read_flag_s16;

  always_comb begin
    for (int unsigned jet = 0; jet < JETS; jet++) begin
      read_eta_s16[jet] = sort_out_top_s16.jet[jet].eta;
      read_phi_s16[jet] = sort_out_top_s16.jet[jet].phi;
    end
  end

  pjt_seed_veto_map #(
      .NUM_RINGS  (NUM_RINGS),
      .NUM_SECTORS(NUM_SECTORS),
      .READS      (JETS)
  ) u_veto_map (
      .clk       (clk),
      .write_en  (seed_sort_ctl_s10.valid),
      .write_half(seed_sort_ctl_s10.xing.bc[0]),
      .write_ring(seed_sort_ctl_s10.ring),
      .write_flag(veto_s10),
      .read_half (sort_out_top_s16.xing.bc[0]),
      .read_eta  (read_eta_s16),
      .read_phi  (read_phi_s16),
      .read_flag (read_flag_s16)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_out_veto_valid_s17 <= 1'b0;
      seed_out_veto_s17       <= '0;
    end else begin
      seed_out_veto_valid_s17 <= sort_out_valid_s16;
      if (sort_out_valid_s16) begin
        for (int unsigned jet = 0; jet < JETS; jet++) begin
          seed_out_veto_s17[jet] <= sort_out_top_s16.jet[jet].valid & read_flag_s16[jet];
        end
      end
    end
  end

endmodule
