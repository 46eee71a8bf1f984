// =============================================================================
// pjt_pf_puppi.sv : neutral candidates and their PUPPI weights
// =============================================================================
module pjt_pf_puppi
  import pjt_pkg::JET_ET_W;
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 link_puppi_valid_s33,
    input  xing_t                                link_puppi_xing_s33,
    input  pf_finish_t  [CALO_JETS*NUM_CALO-1:0] link_puppi_finish_s33,
    input  pf_bank_t    [                   1:0] regs_bank,
    output stream_ctl_t                          puppi_sort_ctl_s37,
    output pf_cand_t    [      FINISH_GROUP-1:0] puppi_sort_cand_s37
);

  localparam int unsigned GROUPS = finish_groups(NUM_CALO);
  localparam int unsigned PADDED_CLUSTERS = GROUPS * FINISH_GROUP;
  localparam int unsigned SLOT_INDEX_W = $clog2(FINISH_GROUP);
  localparam int unsigned FINISH_W = $bits(pf_finish_t);
  localparam int unsigned SCALED_W = JET_ET_W + CALO_SCALE_W;
  localparam int unsigned SCALE_HALF_W = CALO_SCALE_W / 2;
  localparam int unsigned PARTIAL_W = JET_ET_W + SCALE_HALF_W;
  localparam int unsigned NEED_W = TRACK_SUM_W + 1;
  localparam int unsigned ALPHA_FRACTION_W = 3;
  localparam int unsigned ALPHA_EXPONENT_W = ALPHA_W - ALPHA_FRACTION_W;
  localparam int unsigned ALPHA_DELTA_W = ALPHA_W + 1;
  localparam int unsigned REMAINDER_W = ENERGY_W + 1;
  localparam int unsigned PRODUCT_W = ENERGY_W + WEIGHT_W;
  localparam logic [SCALED_W-1:0] SCALE_ROUND = SCALED_W'(1) << (CALO_SCALE_SHIFT - 1);
  localparam logic [PRODUCT_W-1:0] WEIGHT_ROUND = PRODUCT_W'(1) << (WEIGHT_SHIFT - 1);
  localparam logic signed [ALPHA_DELTA_W-1:0] INDEX_LAST = ALPHA_DELTA_W'(WEIGHT_ENTRIES - 1);

  if (NUM_CALO < 1 || NUM_CALO > CALO_MAX) begin : g_bad_calo
    $error("pjt_pf_puppi: NUM_CALO %0d is outside 1 to %0d", NUM_CALO, CALO_MAX);
  end
  if (GROUPS < 2 || GROUPS > (1 << TRACK_SLOT_INDEX_W)) begin : g_bad_groups
    $error("pjt_pf_puppi: %0d groups do not fit the stream index", GROUPS);
  end
  if ($bits(pf_cand_t) != PF_BEAT_W) begin : g_bad_cand
    $error("pjt_pf_puppi: candidate record is not %0d bits", PF_BEAT_W);
  end

  // The leading one is taken as a one-hot term per position, so the code is
  // a wide AND-OR rather than a 32-deep priority chain.
  function automatic logic [ALPHA_W-1:0] alpha_code(input logic [PUPPI_SUM_W-1:0] sum);
    logic [PUPPI_SUM_W+ALPHA_FRACTION_W-1:0] padded;
    logic [                     ALPHA_W-1:0] code;
    logic                                    higher;
    padded = {sum, {ALPHA_FRACTION_W{1'b0}}};
    code   = '0;
    higher = 1'b0;
    for (int position = PUPPI_SUM_W - 1; position >= 0; position--) begin
      if (sum[position] && !higher) begin
        code = code | {ALPHA_EXPONENT_W'(position + 1), padded[position+:ALPHA_FRACTION_W]};
      end
      higher = higher | sum[position];
    end
    return code;
  endfunction

  // ---------------------------------------------------------------------------
  // Group sequence
  // ---------------------------------------------------------------------------
  logic [GROUPS-1:0] group_active;
  logic [GROUPS-1:1] group_pulse_q;

  assign group_active = {group_pulse_q, link_puppi_valid_s33};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_pulse_q <= '0;
    end else begin
      group_pulse_q <= group_active[GROUPS-2:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Group select
  // ---------------------------------------------------------------------------
  // Group 0 is selected whenever no later group is running, so the select
  // comes from flops alone and the pulse only enables the stage registers.
  // Places at or past C are zero-filled by the widening, so they are absent.
  pf_finish_t [   PADDED_CLUSTERS-1:0] finish_padded;
  pf_finish_t [      FINISH_GROUP-1:0] slot_finish;
  logic       [TRACK_SLOT_INDEX_W-1:0] group_index;
  logic                                group_valid;
  logic                                group_first;

  assign finish_padded = (PADDED_CLUSTERS * FINISH_W)'(link_puppi_finish_s33);
  assign group_valid   = |group_active;
  assign group_first   = !(|group_pulse_q);

  always_comb begin
    slot_finish = '0;
    group_index = '0;
    for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
      slot_finish[slot] = group_first ? finish_padded[slot] : '0;
    end
    for (int unsigned group = 1; group < GROUPS; group++) begin
      for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
        slot_finish[slot] = slot_finish[slot] |
            (group_pulse_q[group] ? finish_padded[FINISH_GROUP*group+slot] : '0);
      end
      group_index = group_index | (group_pulse_q[group] ? TRACK_SLOT_INDEX_W'(group) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: scale products, energy needed and alpha code
  // ---------------------------------------------------------------------------
  // The calibration product is taken as two halves of the scale and summed in
  // stage 2, so the bank select and the group select fit ahead of it. The
  // neutral cut is moved onto the track sum for the same reason.
  logic [CALO_SCALE_W-1:0]                calo_scale;
  logic [    ENERGY_W-1:0]                neutral_min;
  logic [FINISH_GROUP-1:0][PARTIAL_W-1:0] partial_low;
  logic [FINISH_GROUP-1:0][PARTIAL_W-1:0] partial_high;
  logic [FINISH_GROUP-1:0][   NEED_W-1:0] need;
  logic [FINISH_GROUP-1:0][  ALPHA_W-1:0] alpha;

  assign calo_scale  = regs_bank[link_puppi_xing_s33.epoch].calo_scale;
  assign neutral_min = regs_bank[link_puppi_xing_s33.epoch].neutral_min;

  always_comb begin
    for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
      partial_low[slot] = PARTIAL_W'(slot_finish[slot].cluster.et) *
          PARTIAL_W'(calo_scale[SCALE_HALF_W-1:0]);
      partial_high[slot] = PARTIAL_W'(slot_finish[slot].cluster.et) *
          PARTIAL_W'(calo_scale[CALO_SCALE_W-1:SCALE_HALF_W]);
      need[slot] = NEED_W'(slot_finish[slot].track_sum) + NEED_W'(neutral_min);
      alpha[slot] = alpha_code(slot_finish[slot].puppi_sum);
    end
  end

  logic                                            valid_s34;
  xing_t                                           xing_s34;
  logic  [TRACK_SLOT_INDEX_W-1:0]                  group_s34;
  logic  [      FINISH_GROUP-1:0]                  present_s34;
  logic  [      FINISH_GROUP-1:0][ ETA_FINE_W-1:0] eta_s34;
  logic  [      FINISH_GROUP-1:0][ PHI_FINE_W-1:0] phi_s34;
  logic  [      FINISH_GROUP-1:0][  PARTIAL_W-1:0] partial_low_s34;
  logic  [      FINISH_GROUP-1:0][  PARTIAL_W-1:0] partial_high_s34;
  logic  [      FINISH_GROUP-1:0][     NEED_W-1:0] need_s34;
  logic  [      FINISH_GROUP-1:0][TRACK_SUM_W-1:0] track_sum_s34;
  logic  [      FINISH_GROUP-1:0][    ALPHA_W-1:0] alpha_s34;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s34 <= 1'b0;
    end else begin
      valid_s34 <= group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      xing_s34  <= link_puppi_xing_s33;
      group_s34 <= group_index;
      for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
        present_s34[slot]      <= slot_finish[slot].cluster.present;
        eta_s34[slot]          <= slot_finish[slot].cluster.eta;
        phi_s34[slot]          <= slot_finish[slot].cluster.phi;
        partial_low_s34[slot]  <= partial_low[slot];
        partial_high_s34[slot] <= partial_high[slot];
        need_s34[slot]         <= need[slot];
        track_sum_s34[slot]    <= slot_finish[slot].track_sum;
        alpha_s34[slot]        <= alpha[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: energy, remainder and weight
  // ---------------------------------------------------------------------------
  logic [  FINISH_GROUP-1:0][      ENERGY_W-1:0] energy;
  logic [       ALPHA_W-1:0]                     alpha_offset;
  logic [WEIGHT_ENTRIES-1:0][      WEIGHT_W-1:0] weight_table;
  logic [  FINISH_GROUP-1:0][   REMAINDER_W-1:0] remainder;
  logic [  FINISH_GROUP-1:0]                     accept;
  logic [  FINISH_GROUP-1:0][ ALPHA_DELTA_W-1:0] alpha_delta;
  logic [  FINISH_GROUP-1:0][WEIGHT_INDEX_W-1:0] weight_index;
  logic [  FINISH_GROUP-1:0][      WEIGHT_W-1:0] weight;

  // The bank of an epoch is never reloaded while one of its crossings is in
  // flight, so each stage reads it with its own copy of the epoch.
  assign alpha_offset = regs_bank[xing_s34.epoch].alpha_offset;
  assign weight_table = regs_bank[xing_s34.epoch].weight;

  always_comb begin
    for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
      energy[slot] = ENERGY_W'((SCALED_W'(partial_low_s34[slot]) +
          (SCALED_W'(partial_high_s34[slot]) << SCALE_HALF_W) + SCALE_ROUND) >> CALO_SCALE_SHIFT);
      remainder[slot] = {1'b0, energy[slot]} - {1'b0, track_sum_s34[slot]};
      accept[slot] = present_s34[slot] && ({1'b0, energy[slot]} >= need_s34[slot]);

      alpha_delta[slot] = {1'b0, alpha_s34[slot]} - {1'b0, alpha_offset};
      if (alpha_delta[slot][ALPHA_DELTA_W-1]) begin
        weight_index[slot] = '0;
      end else if ($signed(alpha_delta[slot]) > INDEX_LAST) begin
        weight_index[slot] = '1;
      end else begin
        weight_index[slot] = alpha_delta[slot][WEIGHT_INDEX_W-1:0];
      end
      weight[slot] = weight_table[weight_index[slot]];
    end
  end

  // Only an accepted remainder is kept. It is then at least zero, so its low
  // bits are the whole value and the product below is unsigned.
  logic                                           valid_s35;
  xing_t                                          xing_s35;
  logic  [TRACK_SLOT_INDEX_W-1:0]                 group_s35;
  logic  [      FINISH_GROUP-1:0]                 accept_s35;
  logic  [      FINISH_GROUP-1:0][ETA_FINE_W-1:0] eta_s35;
  logic  [      FINISH_GROUP-1:0][PHI_FINE_W-1:0] phi_s35;
  logic  [      FINISH_GROUP-1:0][  ENERGY_W-1:0] remainder_s35;
  logic  [      FINISH_GROUP-1:0][  WEIGHT_W-1:0] weight_s35;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s35 <= 1'b0;
    end else begin
      valid_s35 <= valid_s34;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s34) begin
      xing_s35  <= xing_s34;
      group_s35 <= group_s34;
      for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
        accept_s35[slot]    <= accept[slot];
        eta_s35[slot]       <= eta_s34[slot];
        phi_s35[slot]       <= phi_s34[slot];
        remainder_s35[slot] <= accept[slot] ? remainder[slot][ENERGY_W-1:0] : '0;
        weight_s35[slot]    <= weight[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: weighted pT
  // ---------------------------------------------------------------------------
  logic [FINISH_GROUP-1:0][CAND_PT_W-1:0] weighted_pt;

  always_comb begin
    for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
      weighted_pt[slot] = CAND_PT_W'((PRODUCT_W'(remainder_s35[slot]) * PRODUCT_W'(weight_s35[slot]) +
          WEIGHT_ROUND) >> WEIGHT_SHIFT);
    end
  end

  logic                                           valid_s36;
  xing_t                                          xing_s36;
  logic  [TRACK_SLOT_INDEX_W-1:0]                 group_s36;
  logic  [      FINISH_GROUP-1:0]                 accept_s36;
  logic  [      FINISH_GROUP-1:0][ETA_FINE_W-1:0] eta_s36;
  logic  [      FINISH_GROUP-1:0][PHI_FINE_W-1:0] phi_s36;
  logic  [      FINISH_GROUP-1:0][ CAND_PT_W-1:0] pt_s36;
  logic  [      FINISH_GROUP-1:0][  WEIGHT_W-1:0] weight_s36;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s36 <= 1'b0;
    end else begin
      valid_s36 <= valid_s35;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s35) begin
      xing_s36  <= xing_s35;
      group_s36 <= group_s35;
      for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
        accept_s36[slot] <= accept_s35[slot];
        eta_s36[slot]    <= eta_s35[slot];
        phi_s36[slot]    <= phi_s35[slot];
        pt_s36[slot]     <= weighted_pt[slot];
        weight_s36[slot] <= weight_s35[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: keep and candidate
  // ---------------------------------------------------------------------------
  logic        [   CAND_PT_W-1:0] puppi_min;
  logic        [FINISH_GROUP-1:0] keep;
  pf_cand_t    [FINISH_GROUP-1:0] cand;
  stream_ctl_t                    ctl;

  assign puppi_min = regs_bank[xing_s36.epoch].puppi_min;

  always_comb begin
    ctl       = '0;
    ctl.valid = 1'b1;
    ctl.first = group_s36 == '0;
    ctl.last  = group_s36 == TRACK_SLOT_INDEX_W'(GROUPS - 1);
    ctl.index = group_s36;
    ctl.xing  = xing_s36;
    for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
      logic [CLUSTER_INDEX_W-1:0] cluster;
      cluster    = CLUSTER_INDEX_W'({group_s36, SLOT_INDEX_W'(slot)});
      keep[slot] = accept_s36[slot] && (pt_s36[slot] >= puppi_min);
      cand[slot] = '0;
      if (keep[slot]) begin
        cand[slot].valid     = 1'b1;
        cand[slot].neutral   = 1'b1;
        cand[slot].linked    = 1'b1;
        cand[slot].pt        = pt_s36[slot];
        cand[slot].eta       = eta_s36[slot];
        cand[slot].phi       = phi_s36[slot];
        cand[slot].z0_weight = Z0_W'(weight_s36[slot]);
        cand[slot].cluster   = cluster;
        cand[slot].index     = CAND_INDEX_W'(NEUTRAL_INDEX_BASE) + CAND_INDEX_W'(cluster);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      puppi_sort_ctl_s37  <= '0;
      puppi_sort_cand_s37 <= '0;
    end else if (valid_s36 || puppi_sort_ctl_s37.valid) begin
      puppi_sort_ctl_s37  <= valid_s36 ? ctl : '0;
      puppi_sort_cand_s37 <= valid_s36 ? cand : '0;
    end
  end

endmodule
