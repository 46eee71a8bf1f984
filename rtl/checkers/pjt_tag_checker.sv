// =============================================================================
// pjt_tag_checker.sv : tagger schedule, operands and accumulator bounds
// =============================================================================
module pjt_tag_checker
  import pjt_pkg::*;
  import pjt_tag_pkg::*;
(
    // Only some fields of each record are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             sort_tag_valid_s16,
    input top_t                                             sort_tag_top_s16,
    input logic                                             schedule_idle,
    input logic          [PERIOD_SLOT_W-1:0]                schedule_slot,
    input logic                                             schedule_capture,
    input logic          [  JET_INDEX_W-1:0]                schedule_fetch_jet,
    input logic                                             tag_map_read_valid,
    input logic                                             map_tag_patch_valid,
    input logic                                             schedule_hold_first,
    input logic                                             schedule_hold_second,
    input patch_source_e                                    schedule_conv_source,
    input op_tag_t                                          schedule_conv_op,
    input op_tag_t                                          schedule_block_dense_op,
    input op_tag_t                                          schedule_side_op,
    input op_tag_t                                          schedule_output_op,
    input logic                                             conv_loaded,
    input logic                                             conv_epoch,
    input logic                                             dense_loaded,
    input logic                                             dense_epoch,
    input logic                                             output_loaded,
    input logic                                             output_epoch,
    input op_tag_t                                          block_op_q,
    input logic                                             block_dense_q,
    input op_tag_t                                          side_op_q,
    input logic                                             conv_sum_valid_q,
    input logic                                             side_sum_valid_q,
    input logic                                             block_sum_valid_q,
    input logic          [         MACS-1:0]                mac_enable,
    input logic          [         MACS-1:0]                mac_first,
    input logic          [         MACS-1:0][    ACT_W-1:0] mac_activation,
    input logic          [         MACS-1:0][ WEIGHT_W-1:0] mac_weight,
    input logic          [         MACS-1:0][PARTIAL_W-1:0] mac_partial,
    input logic          [     TAG_JETS-1:0]                tag_out_score_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [PERIOD_SLOT_W-1:0] LAST_SLOT = PERIOD_SLOT_W'(PERIOD_SLOTS - 1);

  // ---------------------------------------------------------------------------
  // Schedule phase and slot use
  // ---------------------------------------------------------------------------
  a_crossing_on_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sort_tag_valid_s16 && !schedule_idle) |-> (schedule_slot == LAST_SLOT));

  a_block_one_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(schedule_conv_op.valid && schedule_block_dense_op.valid));

  a_one_score_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tag_out_score_valid));

  // ---------------------------------------------------------------------------
  // Patch readiness
  // ---------------------------------------------------------------------------
  logic [JET_INDEX_W-1:0] requested_jet_q;
  logic [JET_INDEX_W-1:0] port_jet_q;
  logic [JET_INDEX_W-1:0] first_jet_q;
  logic [JET_INDEX_W-1:0] second_jet_q;
  logic                   port_valid_q;
  logic                   first_valid_q;
  logic                   second_valid_q;
  logic [JET_INDEX_W-1:0] port_jet;
  logic                   port_valid;

  // The map port register is read in the cycle its patch arrives.
  assign port_jet   = map_tag_patch_valid ? requested_jet_q : port_jet_q;
  assign port_valid = map_tag_patch_valid || port_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_jet_q <= '0;
      port_jet_q      <= '0;
      first_jet_q     <= '0;
      second_jet_q    <= '0;
      port_valid_q    <= 1'b0;
      first_valid_q   <= 1'b0;
      second_valid_q  <= 1'b0;
    end else begin
      if (tag_map_read_valid) begin
        requested_jet_q <= schedule_capture ? '0 : schedule_fetch_jet;
      end
      if (map_tag_patch_valid) begin
        port_jet_q   <= requested_jet_q;
        port_valid_q <= 1'b1;
      end
      if (schedule_hold_first && map_tag_patch_valid) begin
        first_jet_q   <= requested_jet_q;
        first_valid_q <= 1'b1;
      end
      if (schedule_hold_second && map_tag_patch_valid) begin
        second_jet_q   <= requested_jet_q;
        second_valid_q <= 1'b1;
      end
    end
  end

  a_patch_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      schedule_conv_op.valid |->
      ((schedule_conv_source == PATCH_FROM_MAP) && port_valid &&
       (port_jet == schedule_conv_op.jet)) ||
      ((schedule_conv_source == PATCH_FROM_FIRST) && first_valid_q &&
       (first_jet_q == schedule_conv_op.jet)) ||
      ((schedule_conv_source == PATCH_FROM_SECOND) && second_valid_q &&
       (second_jet_q == schedule_conv_op.jet)));

  // ---------------------------------------------------------------------------
  // Layer results readiness
  // ---------------------------------------------------------------------------
  logic [JET_INDEX_W-1:0] conv_partial_jet_q;
  logic [JET_INDEX_W-1:0] conv_sum_jet_q;
  logic [JET_INDEX_W-1:0] conv_result_jet_q;
  logic                   conv_result_valid_q;
  logic [JET_INDEX_W-1:0] side_partial_jet_q;
  logic [JET_INDEX_W-1:0] side_sum_jet_q;
  logic [JET_INDEX_W-1:0] dense_result_jet_q;
  logic                   dense_result_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_partial_jet_q   <= '0;
      conv_sum_jet_q       <= '0;
      conv_result_jet_q    <= '0;
      conv_result_valid_q  <= 1'b0;
      side_partial_jet_q   <= '0;
      side_sum_jet_q       <= '0;
      dense_result_jet_q   <= '0;
      dense_result_valid_q <= 1'b0;
    end else begin
      conv_partial_jet_q <= block_op_q.jet;
      conv_sum_jet_q     <= conv_partial_jet_q;
      if (conv_sum_valid_q) begin
        conv_result_jet_q   <= conv_sum_jet_q;
        conv_result_valid_q <= 1'b1;
      end
      side_partial_jet_q <= side_op_q.jet;
      side_sum_jet_q     <= side_partial_jet_q;
      if (side_sum_valid_q) begin
        dense_result_jet_q   <= side_sum_jet_q;
        dense_result_valid_q <= 1'b1;
      end else if (block_sum_valid_q) begin
        dense_result_jet_q   <= 2'd2;
        dense_result_valid_q <= 1'b1;
      end
    end
  end

  a_dense_sums_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(side_sum_valid_q && block_sum_valid_q));

  a_conv_result_ready_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      (schedule_side_op.valid && (schedule_side_op.tap == '0)) |->
      conv_result_valid_q && (conv_result_jet_q == schedule_side_op.jet));

  a_conv_result_ready_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      schedule_block_dense_op.valid |->
      conv_result_valid_q && (conv_result_jet_q == schedule_block_dense_op.jet));

  a_dense_result_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      schedule_output_op.valid |->
      dense_result_valid_q && (dense_result_jet_q == schedule_output_op.jet));

  // ---------------------------------------------------------------------------
  // Weights in use
  // ---------------------------------------------------------------------------
  a_conv_weights_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      schedule_conv_op.valid |-> conv_loaded && (conv_epoch == schedule_conv_op.epoch));

  a_dense_weights_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (schedule_side_op.valid || schedule_block_dense_op.valid) |-> dense_loaded &&
      (dense_epoch == (schedule_side_op.valid ? schedule_side_op.epoch
                                              : schedule_block_dense_op.epoch)));

  a_output_weights_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      schedule_output_op.valid |-> output_loaded && (output_epoch == schedule_output_op.epoch));

  // ---------------------------------------------------------------------------
  // Accumulator bounds
  // ---------------------------------------------------------------------------
  // Every MAC is mirrored by a full 24-bit accumulator, which must match the
  // narrow partial and stay inside 24 signed bits.
  logic signed [MACS-1:0][ACC_W:0] mirror_q;
  logic        [MACS-1:0]          mirror_valid_q;

  for (genvar m = 0; m < MACS; m++) begin : g_mirror
    logic signed [ACC_W:0] product;
    logic signed [ACC_W:0] next;

    assign product = (ACC_W + 1)'($signed({1'b0, mac_activation[m]}) * $signed(mac_weight[m]));
    assign next    = (mac_first[m] ? '0 : mirror_q[m]) + product;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mirror_valid_q[m] <= 1'b0;
      end else if (mac_enable[m]) begin
        mirror_q[m]       <= next;
        mirror_valid_q[m] <= mac_first[m] || mirror_valid_q[m];
      end
    end

    a_accumulator_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        mac_enable[m] |-> (next < (1 <<< (ACC_W - 1))) && (next >= -(1 <<< (ACC_W - 1))));

    a_partial_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        mirror_valid_q[m] |-> ((ACC_W + 1)'($signed(
        mac_partial[m]
    )) == mirror_q[m]));
  end

  // ---------------------------------------------------------------------------
  // Block mode
  // ---------------------------------------------------------------------------
  a_block_mode_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_op_q.valid |-> (block_dense_q == (block_op_q.jet == 2'd2 &&
                                              $past(
      schedule_block_dense_op.valid
  ))));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  localparam logic [RING_W-1:0] LAST_RING = RING_W'(RINGS - 1);

  jet_t [TAG_JETS-1:0] captured_jet;

  assign captured_jet = sort_tag_top_s16.jet[TAG_JETS-1:0];

  cov_tag_jet1_absent :
  cover property (@(posedge clk) disable iff (!rst_n) schedule_capture && !captured_jet[0].valid);

  cov_tag_jet2_absent :
  cover property (@(posedge clk) disable iff (!rst_n)
      schedule_capture && captured_jet[0].valid && !captured_jet[1].valid);

  cov_tag_jet3_absent :
  cover property (@(posedge clk) disable iff (!rst_n)
      schedule_capture && captured_jet[1].valid && !captured_jet[2].valid);

  cov_tag_jet4_absent :
  cover property (@(posedge clk) disable iff (!rst_n)
      schedule_capture && captured_jet[2].valid && !captured_jet[3].valid);

  cov_tag_new_epoch :
  cover property (@(posedge clk) disable iff (!rst_n)
      schedule_capture && conv_loaded && sort_tag_top_s16.xing.epoch != conv_epoch);

  cov_lead_jet_eta_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      schedule_capture && captured_jet[0].valid && captured_jet[0].eta == '0);

  cov_lead_jet_eta_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      schedule_capture && captured_jet[0].valid && captured_jet[0].eta == LAST_RING);

endmodule

bind pjt_tag pjt_tag_checker u_tag_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sort_tag_valid_s16     (sort_tag_valid_s16),
    .sort_tag_top_s16       (sort_tag_top_s16),
    .schedule_idle          (u_schedule.idle),
    .schedule_slot          (u_schedule.slot_q),
    .schedule_capture       (u_schedule.capture),
    .schedule_fetch_jet     (u_schedule.fetch_jet),
    .tag_map_read_valid     (tag_map_read_valid),
    .map_tag_patch_valid    (map_tag_patch_valid),
    .schedule_hold_first    (schedule_hold_first),
    .schedule_hold_second   (schedule_hold_second),
    .schedule_conv_source   (schedule_conv_source),
    .schedule_conv_op       (schedule_conv_op),
    .schedule_block_dense_op(schedule_block_dense_op),
    .schedule_side_op       (schedule_side_op),
    .schedule_output_op     (schedule_output_op),
    .conv_loaded            (u_weights.conv_loaded_q),
    .conv_epoch             (u_weights.conv_epoch_q),
    .dense_loaded           (u_weights.dense_loaded_q),
    .dense_epoch            (u_weights.dense_epoch_q),
    .output_loaded          (u_weights.output_loaded_q),
    .output_epoch           (u_weights.output_epoch_q),
    .block_op_q             (block_op_q),
    .block_dense_q          (block_dense_q),
    .side_op_q              (side_op_q),
    .conv_sum_valid_q       (conv_sum_valid_q),
    .side_sum_valid_q       (side_sum_valid_q),
    .block_sum_valid_q      (block_sum_valid_q),
    .mac_enable             (mac_enable),
    .mac_first              (mac_first),
    .mac_activation         (mac_activation),
    .mac_weight             (mac_weight),
    .mac_partial            (mac_partial),
    .tag_out_score_valid    (tag_out_score_valid)
);
