// =============================================================================
// pjt_counter.sv : saturating counter with synchronous clear
// =============================================================================
module pjt_counter #(
    parameter int unsigned COUNT_W = 16,
    parameter int unsigned STEP_W  = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic [ STEP_W-1:0] step,
    output logic [COUNT_W-1:0] count
);

  if (STEP_W > COUNT_W) begin : g_bad_step
    $error("pjt_counter: STEP_W %0d is wider than COUNT_W %0d", STEP_W, COUNT_W);
  end

  logic [COUNT_W-1:0] count_q;
  logic [  COUNT_W:0] sum;
  logic [COUNT_W-1:0] count_next;
  logic               count_enable;

  // Saturating sum
  assign sum = {1'b0, count_q} + (COUNT_W + 1)'(step);
  assign count_next = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];

  assign count_enable = clear | (|step);

  // Clear wins over a step in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_enable) begin
      count_q <= clear ? '0 : count_next;
    end
  end

  assign count = count_q;

endmodule
