// =============================================================================
// pjt_tag_requant.sv : shift, ReLU and saturation to eight bits
// =============================================================================
module pjt_tag_requant
  import pjt_pkg::*;
#(
    parameter int unsigned SUM_W = ACC_W + 1
) (
    input  logic               clk,
    input  logic               requant_enable,
    input  logic               requant_zero,
    input  logic [  SUM_W-1:0] requant_sum,
    input  logic [SHIFT_W-1:0] requant_shift,
    output logic [  ACT_W-1:0] requant_value
);

  localparam int unsigned ACT_MAX = (1 << ACT_W) - 1;

  logic signed [SUM_W-1:0] shifted;
  logic        [ACT_W-1:0] clamped;

  always_comb begin
    shifted = $signed(requant_sum) >>> requant_shift;
    if (shifted < 0) begin
      clamped = '0;
    end else if (shifted > SUM_W'(ACT_MAX)) begin
      clamped = ACT_W'(ACT_MAX);
    end else begin
      clamped = shifted[ACT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (requant_enable) begin
      requant_value <= requant_zero ? '0 : clamped;
    end
  end

endmodule
