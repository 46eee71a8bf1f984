// =============================================================================
// pjt_tag.sv : integer network tagger on the four leading jets
// =============================================================================
module pjt_tag
  import pjt_pkg::*;
  import pjt_tag_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      sort_tag_valid_s16,
    input  top_t                                      sort_tag_top_s16,
    input  logic                                      map_tag_patch_valid,
    input  patch_t                                    map_tag_patch,
    input  logic      [    WEIGHTS-1:0][WEIGHT_W-1:0] regs_tag_weight,
    input  tag_bank_t [            1:0]               regs_tag_bank,
    output logic                                      tag_map_read_valid,
    output logic                                      tag_map_read_half,
    output logic      [     RING_W-1:0]               tag_map_read_eta,
    output logic      [      PHI_W-1:0]               tag_map_read_phi,
    output logic      [   TAG_JETS-1:0]               tag_out_score_valid,
    output logic      [   TAG_JETS-1:0][ SCORE_W-1:0] tag_out_score,
    output logic                                      tag_regs_weights_loaded,
    output logic      [MAC_COUNT_W-1:0]               tag_regs_mac_ops
);

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  patch_source_e schedule_conv_source;
  op_tag_t       schedule_conv_op;
  op_tag_t       schedule_block_dense_op;
  op_tag_t       schedule_side_op;
  op_tag_t       schedule_output_op;
  logic          schedule_hold_first;
  logic          schedule_hold_second;
  logic          schedule_conv_load;
  logic          schedule_conv_epoch;
  logic          schedule_dense_load;
  logic          schedule_dense_epoch;
  logic          schedule_output_load;
  logic          schedule_output_epoch;

  pjt_tag_schedule u_schedule (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sort_tag_valid_s16     (sort_tag_valid_s16),
      .sort_tag_top_s16       (sort_tag_top_s16),
      .schedule_fetch_valid   (tag_map_read_valid),
      .schedule_fetch_half    (tag_map_read_half),
      .schedule_fetch_eta     (tag_map_read_eta),
      .schedule_fetch_phi     (tag_map_read_phi),
      .schedule_hold_first    (schedule_hold_first),
      .schedule_hold_second   (schedule_hold_second),
      .schedule_conv_source   (schedule_conv_source),
      .schedule_conv_op       (schedule_conv_op),
      .schedule_block_dense_op(schedule_block_dense_op),
      .schedule_side_op       (schedule_side_op),
      .schedule_output_op     (schedule_output_op),
      .schedule_conv_load     (schedule_conv_load),
      .schedule_conv_epoch    (schedule_conv_epoch),
      .schedule_dense_load    (schedule_dense_load),
      .schedule_dense_epoch   (schedule_dense_epoch),
      .schedule_output_load   (schedule_output_load),
      .schedule_output_epoch  (schedule_output_epoch)
  );

  // ---------------------------------------------------------------------------
  // Weights
  // ---------------------------------------------------------------------------
  logic [  CONV_WEIGHTS-1:0][WEIGHT_W-1:0] weights_conv;
  logic [ DENSE_WEIGHTS-1:0][WEIGHT_W-1:0] weights_dense;
  logic [OUTPUT_WEIGHTS-1:0][WEIGHT_W-1:0] weights_output;

  pjt_tag_weights u_weights (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_tag_weight      (regs_tag_weight),
      .weights_conv_load    (schedule_conv_load),
      .weights_conv_epoch   (schedule_conv_epoch),
      .weights_dense_load   (schedule_dense_load),
      .weights_dense_epoch  (schedule_dense_epoch),
      .weights_output_load  (schedule_output_load),
      .weights_output_epoch (schedule_output_epoch),
      .weights_conv         (weights_conv),
      .weights_dense        (weights_dense),
      .weights_output       (weights_output),
      .weights_output_loaded(tag_regs_weights_loaded)
  );

  // ---------------------------------------------------------------------------
  // Operand select
  // ---------------------------------------------------------------------------
  logic    [    CONV_OUTPUTS-1:0][            ACT_W-1:0]               conv_activation_q;
  logic    [   DENSE_OUTPUTS-1:0][            ACT_W-1:0]               dense_activation_q;
  // The operand records carry every field for the checker, and the datapath
  // reads only the ones its layer needs.
  /* verilator lint_off UNUSEDSIGNAL */
  op_tag_t                                                             block_op_q;
  op_tag_t                                                             side_op_q;
  op_tag_t                                                             output_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                block_dense_q;
  logic    [      CONV_LANES-1:0][            ACT_W-1:0]               block_activation_q;
  logic    [CONV_TAP_WEIGHTS-1:0][         WEIGHT_W-1:0]               block_conv_weight_q;
  logic    [   DENSE_OUTPUTS-1:0][BLOCK_DENSE_LANES-1:0][WEIGHT_W-1:0] block_member_weight_q;
  logic    [  CONV_POSITIONS-1:0][            ACT_W-1:0]               side_activation_q;
  logic    [       SIDE_MACS-1:0][         WEIGHT_W-1:0]               side_weight_q;
  logic    [   DENSE_OUTPUTS-1:0][            ACT_W-1:0]               output_activation_q;
  logic    [   DENSE_OUTPUTS-1:0][         WEIGHT_W-1:0]               output_weight_q;

  pjt_tag_operands u_operands (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .map_tag_patch_valid    (map_tag_patch_valid),
      .map_tag_patch          (map_tag_patch),
      .schedule_hold_first    (schedule_hold_first),
      .schedule_hold_second   (schedule_hold_second),
      .schedule_conv_source   (schedule_conv_source),
      .schedule_conv_op       (schedule_conv_op),
      .schedule_block_dense_op(schedule_block_dense_op),
      .schedule_side_op       (schedule_side_op),
      .schedule_output_op     (schedule_output_op),
      .weights_conv           (weights_conv),
      .weights_dense          (weights_dense),
      .weights_output         (weights_output),
      .conv_activation        (conv_activation_q),
      .dense_activation       (dense_activation_q),
      .block_op_q             (block_op_q),
      .block_dense_q          (block_dense_q),
      .block_activation_q     (block_activation_q),
      .block_conv_weight_q    (block_conv_weight_q),
      .block_member_weight_q  (block_member_weight_q),
      .side_op_q              (side_op_q),
      .side_activation_q      (side_activation_q),
      .side_weight_q          (side_weight_q),
      .output_op_q            (output_op_q),
      .output_activation_q    (output_activation_q),
      .output_weight_q        (output_weight_q)
  );

  // ---------------------------------------------------------------------------
  // MAC array
  // ---------------------------------------------------------------------------
  logic [MACS-1:0]                mac_enable;
  logic [MACS-1:0]                mac_first;
  logic [MACS-1:0][    ACT_W-1:0] mac_activation;
  logic [MACS-1:0][ WEIGHT_W-1:0] mac_weight;
  logic [MACS-1:0][PARTIAL_W-1:0] mac_partial;

  always_comb begin
    for (int o = 0; o < CONV_CHANNELS; o++) begin
      for (int y = 0; y < KERNEL; y++) begin
        for (int x = 0; x < KERNEL; x++) begin
          for (int ky = 0; ky < KERNEL; ky++) begin
            for (int c = 0; c < PATCH_CHANNELS; c++) begin
              mac_activation[conv_mac(o, y, x, ky, c)] = block_activation_q[conv_lane(y, x, ky, c)];
              mac_first[conv_mac(o, y, x, ky, c)] = block_op_q.tap == '0;
              if (block_dense_member(ky, c)) begin
                mac_enable[conv_mac(o, y, x, ky, c)] = block_op_q.valid;
                mac_weight[conv_mac(o, y, x, ky, c)] =
                    block_member_weight_q[o][block_dense_lane(y, x, ky)];
              end else begin
                mac_enable[conv_mac(o, y, x, ky, c)] = block_op_q.valid && !block_dense_q;
                mac_weight[conv_mac(o, y, x, ky, c)] =
                    block_conv_weight_q[(o*KERNEL+ky)*PATCH_CHANNELS+c];
              end
            end
          end
        end
      end
    end
    for (int m = 0; m < SIDE_MACS; m++) begin
      mac_enable[SIDE_BASE+m]     = side_op_q.valid;
      mac_first[SIDE_BASE+m]      = side_op_q.tap == '0;
      mac_activation[SIDE_BASE+m] = side_activation_q[m%CONV_POSITIONS];
      mac_weight[SIDE_BASE+m]     = side_weight_q[m];
    end
    for (int j = 0; j < DENSE_OUTPUTS; j++) begin
      mac_enable[OUTPUT_BASE+j]     = output_op_q.valid;
      mac_first[OUTPUT_BASE+j]      = 1'b1;
      mac_activation[OUTPUT_BASE+j] = output_activation_q[j];
      mac_weight[OUTPUT_BASE+j]     = output_weight_q[j];
    end
  end

  pjt_tag_mac_array #(
      .NUM_MACS (MACS),
      .PARTIAL_W(PARTIAL_W)
  ) u_mac_array (
      .clk           (clk),
      .mac_enable    (mac_enable),
      .mac_first     (mac_first),
      .mac_activation(mac_activation),
      .mac_weight    (mac_weight),
      .mac_partial   (mac_partial)
  );

  // ---------------------------------------------------------------------------
  // Operation count
  // ---------------------------------------------------------------------------
  localparam logic [MAC_COUNT_W-1:0] CONV_OPS = MAC_COUNT_W'(CONV_MACS);
  localparam logic [MAC_COUNT_W-1:0] BLOCK_DENSE_OPS = MAC_COUNT_W'(DENSE_OUTPUTS * BLOCK_DENSE_LANES);
  localparam logic [MAC_COUNT_W-1:0] SIDE_OPS = MAC_COUNT_W'(SIDE_MACS);
  localparam logic [MAC_COUNT_W-1:0] OUTPUT_OPS = MAC_COUNT_W'(DENSE_OUTPUTS);

  logic [MAC_COUNT_W-1:0] block_ops;

  assign block_ops = block_dense_q ? BLOCK_DENSE_OPS : CONV_OPS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_regs_mac_ops <= '0;
    end else begin
      tag_regs_mac_ops <= (block_op_q.valid ? block_ops : '0) +
                          (side_op_q.valid ? SIDE_OPS : '0) +
                          (output_op_q.valid ? OUTPUT_OPS : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Tags of finished partials
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    logic                   epoch;
    logic                   present;
    logic [JET_INDEX_W-1:0] jet;
  } partial_tag_t;

  typedef struct packed {
    logic valid;
    logic epoch;
  } sum_tag_t;

  sum_tag_t     block_partial_q;
  logic         block_partial_dense_q;
  sum_tag_t     side_partial_q;
  partial_tag_t output_partial_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_partial_q       <= '0;
      block_partial_dense_q <= 1'b0;
      side_partial_q        <= '0;
      output_partial_q      <= '0;
    end else begin
      block_partial_q <= '{block_op_q.valid && block_op_q.last, block_op_q.epoch};
      block_partial_dense_q <= block_dense_q;
      side_partial_q <= '{side_op_q.valid && side_op_q.last, side_op_q.epoch};
      output_partial_q <= '{
          output_op_q.valid && output_op_q.last,
          output_op_q.epoch,
          output_op_q.present,
          output_op_q.jet
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Convolution combine and requantization
  // ---------------------------------------------------------------------------
  logic                               conv_combine;
  logic                               conv_sum_valid_q;
  logic                               conv_sum_epoch_q;
  logic [CONV_OUTPUTS-1:0][SUM_W-1:0] conv_sum_q;

  assign conv_combine = block_partial_q.valid && !block_partial_dense_q;

  for (genvar o = 0; o < CONV_CHANNELS; o++) begin : g_conv_channel
    for (genvar p = 0; p < CONV_POSITIONS; p++) begin : g_conv_position
      localparam int unsigned Y = p / KERNEL;
      localparam int unsigned X = p % KERNEL;
      logic [CONV_PARTIALS-1:0][PARTIAL_W-1:0] partial;

      for (genvar ky = 0; ky < KERNEL; ky++) begin : g_row
        for (genvar c = 0; c < PATCH_CHANNELS; c++) begin : g_channel
          assign partial[ky*PATCH_CHANNELS+c] = mac_partial[conv_mac(o, Y, X, ky, c)];
        end
      end

      pjt_tag_combine #(
          .PARTS    (CONV_PARTIALS),
          .PARTIAL_W(PARTIAL_W),
          .SUM_W    (SUM_W)
      ) u_combine (
          .clk            (clk),
          .combine_enable (conv_combine),
          .combine_partial(partial),
          .combine_bias   (regs_tag_bank[block_partial_q.epoch].bias_conv[o]),
          .combine_shift  (regs_tag_bank[block_partial_q.epoch].shift_conv),
          .combine_sum    (conv_sum_q[o*CONV_POSITIONS+p])
      );

      pjt_tag_requant #(
          .SUM_W(SUM_W)
      ) u_requant (
          .clk           (clk),
          .requant_enable(conv_sum_valid_q),
          .requant_zero  (1'b0),
          .requant_sum   (conv_sum_q[o*CONV_POSITIONS+p]),
          .requant_shift (regs_tag_bank[conv_sum_epoch_q].shift_conv),
          .requant_value (conv_activation_q[o*CONV_POSITIONS+p])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_sum_valid_q <= 1'b0;
      conv_sum_epoch_q <= 1'b0;
    end else begin
      conv_sum_valid_q <= conv_combine;
      conv_sum_epoch_q <= block_partial_q.epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Dense combine and requantization
  // ---------------------------------------------------------------------------
  // The block's 18 partials per output are added in two steps, which the
  // schedule allows because jet 2 leaves its output slot one cycle later.
  logic                                           block_dense_combine;
  logic                                           side_combine;
  logic                                           block_half_valid_q;
  logic                                           block_half_epoch_q;
  logic                                           block_sum_valid_q;
  logic                                           block_sum_epoch_q;
  logic                                           side_sum_valid_q;
  logic                                           side_sum_epoch_q;
  logic                                           dense_sum_epoch;
  logic [DENSE_OUTPUTS-1:0][      1:0][SUM_W-1:0] block_half_q;
  logic [DENSE_OUTPUTS-1:0][SUM_W-1:0]            block_sum_q;
  logic [DENSE_OUTPUTS-1:0][SUM_W-1:0]            side_sum_q;

  assign block_dense_combine = block_partial_q.valid && block_partial_dense_q;
  assign side_combine        = side_partial_q.valid;
  assign dense_sum_epoch     = side_sum_valid_q ? side_sum_epoch_q : block_sum_epoch_q;

  for (genvar o = 0; o < DENSE_OUTPUTS; o++) begin : g_dense_output
    logic [CONV_POSITIONS-1:0][PARTIAL_W-1:0] side_partial;

    for (genvar h = 0; h < 2; h++) begin : g_half
      logic [BLOCK_DENSE_HALF-1:0][PARTIAL_W-1:0] half_partial;

      for (genvar n = 0; n < BLOCK_DENSE_HALF; n++) begin : g_lane
        localparam int unsigned LANE = h * BLOCK_DENSE_HALF + n;
        localparam int unsigned KY = LANE % BLOCK_DENSE_TAPS;
        localparam int unsigned Y = (LANE / BLOCK_DENSE_TAPS) / KERNEL;
        localparam int unsigned X = (LANE / BLOCK_DENSE_TAPS) % KERNEL;
        assign half_partial[n] = mac_partial[conv_mac(o, Y, X, KY, 0)];
      end

      pjt_tag_combine #(
          .PARTS    (BLOCK_DENSE_HALF),
          .PARTIAL_W(PARTIAL_W),
          .SUM_W    (SUM_W)
      ) u_half (
          .clk            (clk),
          .combine_enable (block_dense_combine),
          .combine_partial(half_partial),
          .combine_bias   ('0),
          .combine_shift  ('0),
          .combine_sum    (block_half_q[o][h])
      );
    end

    pjt_tag_combine #(
        .PARTS    (2),
        .PARTIAL_W(SUM_W),
        .SUM_W    (SUM_W)
    ) u_block (
        .clk            (clk),
        .combine_enable (block_half_valid_q),
        .combine_partial(block_half_q[o]),
        .combine_bias   (regs_tag_bank[block_half_epoch_q].bias_dense[o]),
        .combine_shift  (regs_tag_bank[block_half_epoch_q].shift_dense),
        .combine_sum    (block_sum_q[o])
    );

    for (genvar p = 0; p < CONV_POSITIONS; p++) begin : g_side_position
      assign side_partial[p] = mac_partial[SIDE_BASE+o*CONV_POSITIONS+p];
    end

    pjt_tag_combine #(
        .PARTS    (CONV_POSITIONS),
        .PARTIAL_W(PARTIAL_W),
        .SUM_W    (SUM_W)
    ) u_side (
        .clk            (clk),
        .combine_enable (side_combine),
        .combine_partial(side_partial),
        .combine_bias   (regs_tag_bank[side_partial_q.epoch].bias_dense[o]),
        .combine_shift  (regs_tag_bank[side_partial_q.epoch].shift_dense),
        .combine_sum    (side_sum_q[o])
    );

    pjt_tag_requant #(
        .SUM_W(SUM_W)
    ) u_requant (
        .clk           (clk),
        .requant_enable(side_sum_valid_q || block_sum_valid_q),
        .requant_zero  (1'b0),
        .requant_sum   (side_sum_valid_q ? side_sum_q[o] : block_sum_q[o]),
        .requant_shift (regs_tag_bank[dense_sum_epoch].shift_dense),
        .requant_value (dense_activation_q[o])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_half_valid_q <= 1'b0;
      block_half_epoch_q <= 1'b0;
      block_sum_valid_q  <= 1'b0;
      block_sum_epoch_q  <= 1'b0;
      side_sum_valid_q   <= 1'b0;
      side_sum_epoch_q   <= 1'b0;
    end else begin
      block_half_valid_q <= block_dense_combine;
      block_half_epoch_q <= block_partial_q.epoch;
      block_sum_valid_q  <= block_half_valid_q;
      block_sum_epoch_q  <= block_half_epoch_q;
      side_sum_valid_q   <= side_combine;
      side_sum_epoch_q   <= side_partial_q.epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Output layer combine and score
  // ---------------------------------------------------------------------------
  logic                                    output_combine;
  logic                                    output_sum_valid_q;
  logic                                    output_sum_epoch_q;
  logic                                    output_sum_present_q;
  logic [  JET_INDEX_W-1:0]                output_sum_jet_q;
  logic                                    score_valid_q;
  logic [  JET_INDEX_W-1:0]                score_jet_q;
  logic [        SUM_W-1:0]                output_sum_q;
  logic [      SCORE_W-1:0]                score_q;
  logic [DENSE_OUTPUTS-1:0][PARTIAL_W-1:0] output_partial;

  assign output_combine = output_partial_q.valid;

  for (genvar j = 0; j < DENSE_OUTPUTS; j++) begin : g_output_partial
    assign output_partial[j] = mac_partial[OUTPUT_BASE+j];
  end

  pjt_tag_combine #(
      .PARTS    (DENSE_OUTPUTS),
      .PARTIAL_W(PARTIAL_W),
      .SUM_W    (SUM_W)
  ) u_output_combine (
      .clk            (clk),
      .combine_enable (output_combine),
      .combine_partial(output_partial),
      .combine_bias   (regs_tag_bank[output_partial_q.epoch].bias_output),
      .combine_shift  (regs_tag_bank[output_partial_q.epoch].shift_output),
      .combine_sum    (output_sum_q)
  );

  pjt_tag_requant #(
      .SUM_W(SUM_W)
  ) u_output_requant (
      .clk           (clk),
      .requant_enable(output_sum_valid_q),
      .requant_zero  (!output_sum_present_q),
      .requant_sum   (output_sum_q),
      .requant_shift (regs_tag_bank[output_sum_epoch_q].shift_output),
      .requant_value (score_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_sum_valid_q   <= 1'b0;
      output_sum_epoch_q   <= 1'b0;
      output_sum_present_q <= 1'b0;
      output_sum_jet_q     <= '0;
      score_valid_q        <= 1'b0;
      score_jet_q          <= '0;
    end else begin
      output_sum_valid_q   <= output_combine;
      output_sum_epoch_q   <= output_partial_q.epoch;
      output_sum_present_q <= output_partial_q.present;
      output_sum_jet_q     <= output_partial_q.jet;
      score_valid_q        <= output_sum_valid_q;
      score_jet_q          <= output_sum_jet_q;
    end
  end

  // One score register serves all four jets, which leave in different cycles.
  always_comb begin
    for (int j = 0; j < TAG_JETS; j++) begin
      tag_out_score_valid[j] = score_valid_q && (score_jet_q == JET_INDEX_W'(j));
      tag_out_score[j]       = score_q;
    end
  end

endmodule
