// =============================================================================
// pjt_tag_operands.sv : patch registers and MAC operand select
// =============================================================================
module pjt_tag_operands
  import pjt_pkg::*;
  import pjt_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic map_tag_patch_valid,
    input patch_t map_tag_patch,
    input logic schedule_hold_first,
    input logic schedule_hold_second,
    input patch_source_e schedule_conv_source,
    input op_tag_t schedule_conv_op,
    input op_tag_t schedule_block_dense_op,
    input op_tag_t schedule_side_op,
    input op_tag_t schedule_output_op,
    input logic [CONV_WEIGHTS-1:0][WEIGHT_W-1:0] weights_conv,
    input logic [DENSE_WEIGHTS-1:0][WEIGHT_W-1:0] weights_dense,
    input logic [OUTPUT_WEIGHTS-1:0][WEIGHT_W-1:0] weights_output,
    input logic [CONV_OUTPUTS-1:0][ACT_W-1:0] conv_activation,
    input logic [DENSE_OUTPUTS-1:0][ACT_W-1:0] dense_activation,
    output op_tag_t block_op_q,
    output logic block_dense_q,
    output logic [CONV_LANES-1:0][ACT_W-1:0] block_activation_q,
    output logic [CONV_TAP_WEIGHTS-1:0][WEIGHT_W-1:0] block_conv_weight_q,
    output logic [DENSE_OUTPUTS-1:0][BLOCK_DENSE_LANES-1:0][WEIGHT_W-1:0] block_member_weight_q,
    output op_tag_t side_op_q,
    output logic [CONV_POSITIONS-1:0][ACT_W-1:0] side_activation_q,
    output logic [SIDE_MACS-1:0][WEIGHT_W-1:0] side_weight_q,
    output op_tag_t output_op_q,
    output logic [DENSE_OUTPUTS-1:0][ACT_W-1:0] output_activation_q,
    output logic [DENSE_OUTPUTS-1:0][WEIGHT_W-1:0] output_weight_q
);

  // ---------------------------------------------------------------------------
  // Patch registers for jets 1 and 2
  // ---------------------------------------------------------------------------
  patch_t held_first_q;
  patch_t held_second_q;

  always_ff @(posedge clk) begin
    if (schedule_hold_first && map_tag_patch_valid) begin
      held_first_q <= map_tag_patch;
    end
    if (schedule_hold_second && map_tag_patch_valid) begin
      held_second_q <= map_tag_patch;
    end
  end

  // ---------------------------------------------------------------------------
  // Convolution block operands
  // ---------------------------------------------------------------------------
  patch_t                                                             source;
  logic   [      CONV_LANES-1:0][            ACT_W-1:0]               conv_lane_activation;
  logic   [      CONV_LANES-1:0][            ACT_W-1:0]               dense_lane_activation;
  logic   [CONV_TAP_WEIGHTS-1:0][         WEIGHT_W-1:0]               conv_tap_weight;
  logic   [   DENSE_OUTPUTS-1:0][BLOCK_DENSE_LANES-1:0][WEIGHT_W-1:0] dense_lane_weight;
  logic   [   DENSE_OUTPUTS-1:0][BLOCK_DENSE_LANES-1:0][WEIGHT_W-1:0] conv_member_weight;

  always_comb begin
    unique case (schedule_conv_source)
      PATCH_FROM_FIRST:  source = held_first_q;
      PATCH_FROM_SECOND: source = held_second_q;
      default:           source = map_tag_patch;
    endcase
  end

  // conv lanes
  always_comb begin
    for (int y = 0; y < KERNEL; y++) begin
      for (int x = 0; x < KERNEL; x++) begin
        for (int ky = 0; ky < KERNEL; ky++) begin
          for (int c = 0; c < PATCH_CHANNELS; c++) begin
            unique case (schedule_conv_op.tap)
              2'd1:    conv_lane_activation[conv_lane(y, x, ky, c)] = source[c][y+ky][x+1];
              2'd2:    conv_lane_activation[conv_lane(y, x, ky, c)] = source[c][y+ky][x+2];
              default: conv_lane_activation[conv_lane(y, x, ky, c)] = source[c][y+ky][x];
            endcase
          end
        end
      end
    end
    for (int o = 0; o < CONV_CHANNELS; o++) begin
      for (int ky = 0; ky < KERNEL; ky++) begin
        for (int c = 0; c < PATCH_CHANNELS; c++) begin
          unique case (schedule_conv_op.tap)
            2'd1:
            conv_tap_weight[(o*KERNEL+ky)*PATCH_CHANNELS+c] =
                weights_conv[conv_weight_index(o, ky, 1, c)];
            2'd2:
            conv_tap_weight[(o*KERNEL+ky)*PATCH_CHANNELS+c] =
                weights_conv[conv_weight_index(o, ky, 2, c)];
            default:
            conv_tap_weight[(o*KERNEL+ky)*PATCH_CHANNELS+c] =
                weights_conv[conv_weight_index(o, ky, 0, c)];
          endcase
        end
      end
    end
  end

  // dense lanes of the block, input 2m + tap on lane m
  always_comb begin
    dense_lane_activation = '0;
    for (int y = 0; y < KERNEL; y++) begin
      for (int x = 0; x < KERNEL; x++) begin
        for (int ky = 0; ky < BLOCK_DENSE_TAPS; ky++) begin
          dense_lane_activation[conv_lane(y, x, ky, 0)] = schedule_block_dense_op.tap[0] ?
              conv_activation[block_dense_lane(y, x, ky)*BLOCK_DENSE_TAPS+1] :
              conv_activation[block_dense_lane(y, x, ky)*BLOCK_DENSE_TAPS];
        end
      end
    end
    for (int o = 0; o < DENSE_OUTPUTS; o++) begin
      for (int m = 0; m < BLOCK_DENSE_LANES; m++) begin
        dense_lane_weight[o][m] = schedule_block_dense_op.tap[0] ?
            weights_dense[o*CONV_OUTPUTS+m*BLOCK_DENSE_TAPS+1] :
            weights_dense[o*CONV_OUTPUTS+m*BLOCK_DENSE_TAPS];
      end
    end
  end

  // conv weights of the dense member lanes
  always_comb begin
    for (int o = 0; o < CONV_CHANNELS; o++) begin
      for (int y = 0; y < KERNEL; y++) begin
        for (int x = 0; x < KERNEL; x++) begin
          for (int ky = 0; ky < BLOCK_DENSE_TAPS; ky++) begin
            conv_member_weight[o][block_dense_lane(y, x, ky)] =
                conv_tap_weight[(o*KERNEL+ky)*PATCH_CHANNELS];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_op_q    <= '0;
      block_dense_q <= 1'b0;
    end else begin
      block_op_q    <= schedule_block_dense_op.valid ? schedule_block_dense_op : schedule_conv_op;
      block_dense_q <= schedule_block_dense_op.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (schedule_conv_op.valid) begin
      block_activation_q  <= conv_lane_activation;
      block_conv_weight_q <= conv_tap_weight;
    end else if (schedule_block_dense_op.valid) begin
      block_activation_q <= dense_lane_activation;
    end
  end

  // The member lanes take the weights of either block op here, so the MACs
  // see a register and no mode select ahead of the multiply.
  always_ff @(posedge clk) begin
    if (schedule_block_dense_op.valid) begin
      block_member_weight_q <= dense_lane_weight;
    end else if (schedule_conv_op.valid) begin
      block_member_weight_q <= conv_member_weight;
    end
  end

  // ---------------------------------------------------------------------------
  // Side dense operands
  // ---------------------------------------------------------------------------
  // The conversion result of a jet changes three slots after it appears, so
  // channels 1 to 3 are held here at the first dense tap.
  logic [     HELD_ACTS-1:0][   ACT_W-1:0] held_conv_q;
  logic [CONV_POSITIONS-1:0][   ACT_W-1:0] side_activation;
  logic [     SIDE_MACS-1:0][WEIGHT_W-1:0] side_weight;

  always_comb begin
    for (int p = 0; p < CONV_POSITIONS; p++) begin
      unique case (schedule_side_op.tap)
        2'd1:    side_activation[p] = held_conv_q[p];
        2'd2:    side_activation[p] = held_conv_q[CONV_POSITIONS+p];
        2'd3:    side_activation[p] = held_conv_q[2*CONV_POSITIONS+p];
        default: side_activation[p] = conv_activation[p];
      endcase
    end
    for (int o = 0; o < DENSE_OUTPUTS; o++) begin
      for (int p = 0; p < CONV_POSITIONS; p++) begin
        unique case (schedule_side_op.tap)
          2'd1: side_weight[o*CONV_POSITIONS+p] = weights_dense[o*CONV_OUTPUTS+CONV_POSITIONS+p];
          2'd2: side_weight[o*CONV_POSITIONS+p] = weights_dense[o*CONV_OUTPUTS+2*CONV_POSITIONS+p];
          2'd3: side_weight[o*CONV_POSITIONS+p] = weights_dense[o*CONV_OUTPUTS+3*CONV_POSITIONS+p];
          default: side_weight[o*CONV_POSITIONS+p] = weights_dense[o*CONV_OUTPUTS+p];
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (schedule_side_op.valid && (schedule_side_op.tap == '0)) begin
      held_conv_q <= conv_activation[CONV_OUTPUTS-1:CONV_POSITIONS];
    end
    if (schedule_side_op.valid) begin
      side_activation_q <= side_activation;
      side_weight_q     <= side_weight;
    end
    if (schedule_output_op.valid) begin
      output_activation_q <= dense_activation;
      output_weight_q     <= weights_output;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_op_q   <= '0;
      output_op_q <= '0;
    end else begin
      side_op_q   <= schedule_side_op;
      output_op_q <= schedule_output_op;
    end
  end

endmodule
