// =============================================================================
// pjt_tag_weights.sv : active weight copies of the three layers
// =============================================================================
module pjt_tag_weights
  import pjt_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [       WEIGHTS-1:0][WEIGHT_W-1:0] regs_tag_weight,
    input  logic                                    weights_conv_load,
    input  logic                                    weights_conv_epoch,
    input  logic                                    weights_dense_load,
    input  logic                                    weights_dense_epoch,
    input  logic                                    weights_output_load,
    input  logic                                    weights_output_epoch,
    output logic [  CONV_WEIGHTS-1:0][WEIGHT_W-1:0] weights_conv,
    output logic [ DENSE_WEIGHTS-1:0][WEIGHT_W-1:0] weights_dense,
    output logic [OUTPUT_WEIGHTS-1:0][WEIGHT_W-1:0] weights_output,
    output logic                                    weights_output_loaded
);

  localparam int unsigned DENSE_BASE = CONV_WEIGHTS;
  localparam int unsigned OUTPUT_BASE = CONV_WEIGHTS + DENSE_WEIGHTS;

  // ---------------------------------------------------------------------------
  // Layer state
  // ---------------------------------------------------------------------------
  // A layer copies the shadow when its next crossing carries another epoch.
  // Epoch 0 before the first apply runs with the weights' reset value of
  // zero, so a first load in the reset epoch clears the copy instead.
  logic conv_loaded_q;
  logic conv_epoch_q;
  logic dense_loaded_q;
  logic dense_epoch_q;
  logic output_loaded_q;
  logic output_epoch_q;
  logic conv_copy;
  logic dense_copy;
  logic output_copy;
  logic conv_clear;
  logic dense_clear;
  logic output_clear;

  assign conv_copy = weights_conv_load && (!conv_loaded_q || (conv_epoch_q != weights_conv_epoch));
  assign dense_copy  = weights_dense_load &&
                       (!dense_loaded_q || (dense_epoch_q != weights_dense_epoch));
  assign output_copy = weights_output_load &&
                       (!output_loaded_q || (output_epoch_q != weights_output_epoch));

  assign conv_clear = !conv_loaded_q && (conv_epoch_q == weights_conv_epoch);
  assign dense_clear = !dense_loaded_q && (dense_epoch_q == weights_dense_epoch);
  assign output_clear = !output_loaded_q && (output_epoch_q == weights_output_epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_loaded_q         <= 1'b0;
      conv_epoch_q          <= 1'b0;
      dense_loaded_q        <= 1'b0;
      dense_epoch_q         <= 1'b0;
      output_loaded_q       <= 1'b0;
      output_epoch_q        <= 1'b0;
      weights_output_loaded <= 1'b0;
    end else begin
      if (conv_copy) begin
        conv_loaded_q <= 1'b1;
        conv_epoch_q  <= weights_conv_epoch;
      end
      if (dense_copy) begin
        dense_loaded_q <= 1'b1;
        dense_epoch_q  <= weights_dense_epoch;
      end
      if (output_copy) begin
        output_loaded_q <= 1'b1;
        output_epoch_q  <= weights_output_epoch;
      end
      weights_output_loaded <= output_copy && !output_clear;
    end
  end

  // ---------------------------------------------------------------------------
  // Active copies
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (conv_copy) begin
      weights_conv <= conv_clear ? '0 : regs_tag_weight[CONV_WEIGHTS-1:0];
    end
    if (dense_copy) begin
      weights_dense <= dense_clear ? '0 : regs_tag_weight[DENSE_BASE+:DENSE_WEIGHTS];
    end
    if (output_copy) begin
      weights_output <= output_clear ? '0 : regs_tag_weight[OUTPUT_BASE+:OUTPUT_WEIGHTS];
    end
  end

endmodule
