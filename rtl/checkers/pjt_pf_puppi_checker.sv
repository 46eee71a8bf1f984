// =============================================================================
// pjt_pf_puppi_checker.sv : assertions on the neutral groups and candidates
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_pf_puppi_checker
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO = 2
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               link_puppi_valid_s33,
    input xing_t                                              link_puppi_xing_s33,
    input pf_finish_t  [CALO_JETS*NUM_CALO-1:0]               link_puppi_finish_s33,
    input pf_bank_t    [                   1:0]               regs_bank,
    input logic        [      FINISH_GROUP-1:0][   ALPHA_W:0] alpha_delta,
    input logic                                               valid_s34,
    input logic        [      FINISH_GROUP-1:0]               present_s34,
    input logic        [      FINISH_GROUP-1:0][  ENERGY_W:0] remainder,
    input logic        [      FINISH_GROUP-1:0][WEIGHT_W-1:0] weight,
    input logic                                               valid_s36,
    input logic        [      FINISH_GROUP-1:0]               accept_s36,
    input logic        [      FINISH_GROUP-1:0][WEIGHT_W-1:0] weight_s36,
    input logic        [      FINISH_GROUP-1:0]               keep,
    input stream_ctl_t                                        puppi_sort_ctl_s37,
    input pf_cand_t    [      FINISH_GROUP-1:0]               puppi_sort_cand_s37
);

  localparam int unsigned NUM_CLUSTERS = CALO_JETS * NUM_CALO;
  localparam int unsigned GROUPS = finish_groups(NUM_CALO);
  localparam int unsigned OUT_DELAY = NEUTRAL_CYCLE - FINISH_CYCLE;
  localparam int unsigned HISTORY = OUT_DELAY + GROUPS;

  stream_ctl_t ctl;
  logic [CAND_PT_W-1:0] out_puppi_min;

  assign ctl = puppi_sort_ctl_s37;
  assign out_puppi_min = regs_bank[ctl.xing.epoch].puppi_min;

  // ---------------------------------------------------------------------------
  // Pulse history
  // ---------------------------------------------------------------------------
  logic [HISTORY-1:1] pulse_history_q;
  logic [HISTORY-1:0] pulse_history;

  assign pulse_history = {pulse_history_q, link_puppi_valid_s33};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_history_q <= '0;
    end else begin
      pulse_history_q <= pulse_history[HISTORY-2:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Input contract
  // ---------------------------------------------------------------------------
  a_pulse_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_puppi_valid_s33 |-> !(|pulse_history[GROUPS-1:1]))
  else $error("finish pulse before the %0d groups of the last one", GROUPS);

  a_finish_held :
  assert property (@(posedge clk) disable iff (!rst_n) (|pulse_history[GROUPS-1:1]) |-> $stable(
      link_puppi_finish_s33
  ) && $stable(
      link_puppi_xing_s33
  ))
  else $error("finish records changed while their groups are read");

  for (genvar slot = 0; slot < FINISH_GROUP; slot++) begin : g_weight
    a_weight_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_s34 && present_s34[slot] |-> weight[slot] <= WEIGHT_W'(WEIGHT_ONE))
    else $error("weight %0d of slot %0d is above one", weight[slot], slot);
  end

  // ---------------------------------------------------------------------------
  // Group schedule
  // ---------------------------------------------------------------------------
  a_valid_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl.valid == (|pulse_history[HISTORY-1:OUT_DELAY]))
  else $error("neutral group valid off its schedule");

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    a_group_in_place :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_puppi_valid_s33 |-> ##(OUT_DELAY + group)
        ctl.valid && (ctl.index == TRACK_SLOT_INDEX_W'(group)) &&
        (ctl.first == (group == 0)) && (ctl.last == (group == GROUPS - 1)) &&
        (ctl.xing == $past(
        link_puppi_xing_s33, OUT_DELAY + group
    )))
    else $error("group %0d out of place", group);
  end

  logic [TRACK_SLOT_INDEX_W-1:0] groups_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_seen_q <= '0;
    end else if (ctl.valid) begin
      groups_seen_q <= ctl.last ? '0 : groups_seen_q + 1'b1;
    end
  end

  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl.valid |-> (ctl.index == groups_seen_q) &&
      (ctl.first == (groups_seen_q == '0)) &&
      (ctl.last == (groups_seen_q == TRACK_SLOT_INDEX_W'(GROUPS - 1))))
  else $error("crossing of bc %0d does not have %0d groups", ctl.xing.bc, GROUPS);

  a_quiet_between_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctl.valid |-> (ctl == '0) && (puppi_sort_cand_s37 == '0))
  else $error("neutral outputs not zero between groups");

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  for (genvar slot = 0; slot < FINISH_GROUP; slot++) begin : g_cand
    pf_cand_t                       cand;
    logic     [CLUSTER_INDEX_W-1:0] cluster;

    assign cand    = puppi_sort_cand_s37[slot];
    assign cluster = CLUSTER_INDEX_W'(FINISH_GROUP * ctl.index + slot);

    a_dropped_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !cand.valid |-> cand == '0)
    else $error("dropped candidate in slot %0d is not zero", slot);

    a_kept_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        cand.valid |-> ctl.valid && cand.neutral && cand.linked && !cand.charge &&
        (cand.reserved == '0) && (cand.cluster == cluster) &&
        (32'(cluster) < NUM_CLUSTERS) &&
        (cand.index == CAND_INDEX_W'(NEUTRAL_INDEX_BASE + cluster)))
    else $error("candidate fields of cluster %0d wrong", cluster);

    a_kept_above_minimum :
    assert property (@(posedge clk) disable iff (!rst_n)
        cand.valid |-> (cand.pt >= out_puppi_min) && (cand.z0_weight <= Z0_W'(WEIGHT_ONE)))
    else $error("candidate of cluster %0d below PUPPI_MIN or above weight one", cluster);

    a_kept_as_stage :
    assert property (@(posedge clk) disable iff (!rst_n) valid_s36 |=> cand.valid == $past(
        keep[slot]
    ))
    else $error("candidate of slot %0d differs from its keep", slot);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic [FINISH_GROUP-1:0] clamped_low;
  logic [FINISH_GROUP-1:0] clamped_high;
  logic [FINISH_GROUP-1:0] negative_remainder;
  logic [FINISH_GROUP-1:0] zero_weight_dropped;

  always_comb begin
    for (int unsigned slot = 0; slot < FINISH_GROUP; slot++) begin
      clamped_low[slot] = valid_s34 && present_s34[slot] && alpha_delta[slot][ALPHA_W];
      clamped_high[slot] = valid_s34 && present_s34[slot] &&
          !alpha_delta[slot][ALPHA_W] && (alpha_delta[slot] >= (ALPHA_W + 1)'(WEIGHT_ENTRIES));
      negative_remainder[slot] = valid_s34 && present_s34[slot] && remainder[slot][ENERGY_W];
      zero_weight_dropped[slot] = valid_s36 && accept_s36[slot] && (weight_s36[slot] == '0) &&
          !keep[slot];
    end
  end

  cov_alpha_clamped_low :
  cover property (@(posedge clk) disable iff (!rst_n) |clamped_low);

  cov_alpha_clamped_high :
  cover property (@(posedge clk) disable iff (!rst_n) |clamped_high);

  cov_negative_remainder :
  cover property (@(posedge clk) disable iff (!rst_n) |negative_remainder);

  cov_zero_weight_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) |zero_weight_dropped);

  cov_four_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctl.valid && (puppi_sort_cand_s37[0].valid && puppi_sort_cand_s37[1].valid &&
      puppi_sort_cand_s37[2].valid && puppi_sort_cand_s37[3].valid));

endmodule

bind pjt_pf_puppi pjt_pf_puppi_checker #(
    .NUM_CALO(NUM_CALO)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_puppi_valid_s33 (link_puppi_valid_s33),
    .link_puppi_xing_s33  (link_puppi_xing_s33),
    .link_puppi_finish_s33(link_puppi_finish_s33),
    .regs_bank            (regs_bank),
    .valid_s34            (valid_s34),
    .present_s34          (present_s34),
    .alpha_delta          (alpha_delta),
    .remainder            (remainder),
    .weight               (weight),
    .valid_s36            (valid_s36),
    .accept_s36           (accept_s36),
    .weight_s36           (weight_s36),
    .keep                 (keep),
    .puppi_sort_ctl_s37   (puppi_sort_ctl_s37),
    .puppi_sort_cand_s37  (puppi_sort_cand_s37)
);
/* verilator lint_on SYNCASYNCNET */
