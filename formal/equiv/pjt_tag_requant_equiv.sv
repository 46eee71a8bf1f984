// =============================================================================
// pjt_tag_requant_equiv.sv : requantizer against its mutant while fresh
// =============================================================================
module pjt_tag_requant_equiv
  import pjt_pkg::*;
#(
    parameter int unsigned SUM_W = ACC_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               requant_enable,
    input logic               requant_zero,
    input logic [  SUM_W-1:0] requant_sum,
    input logic [SHIFT_W-1:0] requant_shift
);

  logic [ACT_W-1:0] original_value;
  logic [ACT_W-1:0] mutant_value;

  pjt_tag_requant #(
      .SUM_W(SUM_W)
  ) u_original (
      .clk           (clk),
      .requant_enable(requant_enable),
      .requant_zero  (requant_zero),
      .requant_sum   (requant_sum),
      .requant_shift (requant_shift),
      .requant_value (original_value)
  );

  pjt_tag_requant_mutant #(
      .SUM_W(SUM_W)
  ) u_mutant (
      .clk           (clk),
      .requant_enable(requant_enable),
      .requant_zero  (requant_zero),
      .requant_sum   (requant_sum),
      .requant_shift (requant_shift),
      .requant_value (mutant_value)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) rst_n == !initial_q);

  // ---------------------------------------------------------------------------
  // Fresh output
  // ---------------------------------------------------------------------------
  // Fresh after a load, and for as long as the inputs stay as they were in
  // the cycle before.
  typedef struct packed {
    logic               zero;
    logic [SUM_W-1:0]   sum;
    logic [SHIFT_W-1:0] shift;
  } inputs_t;

  inputs_t inputs;
  inputs_t inputs_q;
  logic    fresh_q;

  assign inputs = '{requant_zero, requant_sum, requant_shift};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= requant_enable || (fresh_q && (inputs == inputs_q));
    end
  end

  always_ff @(posedge clk) begin
    inputs_q <= inputs;
  end

  assert property (@(posedge clk) !rst_n || !fresh_q || (original_value == mutant_value));

endmodule
