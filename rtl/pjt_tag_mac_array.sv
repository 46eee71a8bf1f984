// =============================================================================
// pjt_tag_mac_array.sv : multiply-accumulate units with own partials
// =============================================================================
module pjt_tag_mac_array
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_MACS  = MACS,
    parameter int unsigned PARTIAL_W = 18
) (
    input  logic                               clk,
    input  logic [NUM_MACS-1:0]                mac_enable,
    input  logic [NUM_MACS-1:0]                mac_first,
    input  logic [NUM_MACS-1:0][    ACT_W-1:0] mac_activation,
    input  logic [NUM_MACS-1:0][ WEIGHT_W-1:0] mac_weight,
    output logic [NUM_MACS-1:0][PARTIAL_W-1:0] mac_partial
);

  // Operands arrive from registers, so each MAC spends its whole cycle on
  // the multiply and the accumulate. The first tap replaces the partial, so
  // the partials need no reset.
  for (genvar m = 0; m < NUM_MACS; m++) begin : g_mac
    logic signed [ACT_W+WEIGHT_W-1:0] product;
    logic signed [     PARTIAL_W-1:0] base;

    assign product = $signed({1'b0, mac_activation[m]}) * $signed(mac_weight[m]);
    assign base    = mac_first[m] ? '0 : $signed(mac_partial[m]);

    always_ff @(posedge clk) begin
      if (mac_enable[m]) begin
        mac_partial[m] <= base + PARTIAL_W'(product);
      end
    end
  end

endmodule
