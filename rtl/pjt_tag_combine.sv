// =============================================================================
// pjt_tag_combine.sv : partial sum, bias and rounding term
// =============================================================================
module pjt_tag_combine
  import pjt_pkg::*;
#(
    parameter int unsigned PARTS     = 6,
    parameter int unsigned PARTIAL_W = 18,
    parameter int unsigned SUM_W     = ACC_W + 1
) (
    input  logic                              clk,
    input  logic                              combine_enable,
    input  logic [  PARTS-1:0][PARTIAL_W-1:0] combine_partial,
    input  logic [ BIAS_W-1:0]                combine_bias,
    input  logic [SHIFT_W-1:0]                combine_shift,
    output logic [  SUM_W-1:0]                combine_sum
);

  // The rounding term 2^(s-1) is dropped for s of 24 and more, where the
  // requantized value of any 24-bit sum is zero with or without it.
  logic signed [SUM_W-1:0] rounding;
  logic signed [SUM_W-1:0] total;

  always_comb begin
    rounding = '0;
    if ((combine_shift != '0) && (combine_shift < SHIFT_W'(ACC_W))) begin
      rounding = SUM_W'(1) << (combine_shift - 1'b1);
    end
    total = rounding + SUM_W'($signed(combine_bias));
    for (int p = 0; p < PARTS; p++) begin
      total = total + SUM_W'($signed(combine_partial[p]));
    end
  end

  always_ff @(posedge clk) begin
    if (combine_enable) begin
      combine_sum <= total;
    end
  end

endmodule
