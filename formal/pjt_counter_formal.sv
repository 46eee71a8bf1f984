// =============================================================================
// pjt_counter_formal.sv : saturating counter against its next-count rule
// =============================================================================
module pjt_counter_formal #(
    parameter int unsigned COUNT_W = 16,
    parameter int unsigned STEP_W  = 1
) (
    input logic              clk,
    // Sampled by the properties as well
    /* verilator lint_off SYNCASYNCNET */
    input logic              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic              clear,
    input logic [STEP_W-1:0] step
);

  localparam logic [COUNT_W:0] COUNT_MAX = {1'b0, {COUNT_W{1'b1}}};

  // ---------------------------------------------------------------------------
  // Counter under proof
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] count;

  pjt_counter #(
      .COUNT_W(COUNT_W),
      .STEP_W (STEP_W)
  ) u_counter (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .step (step),
      .count(count)
  );

  // ---------------------------------------------------------------------------
  // Reference count
  // ---------------------------------------------------------------------------
  // min(count + step, 2^COUNT_W - 1), taken over COUNT_W + 1 bits
  function automatic logic [COUNT_W-1:0] saturated_sum(logic [COUNT_W-1:0] count_now,
                                                       logic [STEP_W-1:0] step_now);
    logic [COUNT_W:0] total;
    total = (COUNT_W + 1)'(count_now) + (COUNT_W + 1)'(step_now);
    return total > COUNT_MAX ? COUNT_MAX[COUNT_W-1:0] : total[COUNT_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // The proof starts from this value, and reset is held in that first cycle.
  /* verilator lint_off PROCASSINIT */
  logic initial_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  // Previous cycle
  logic               running_q;
  logic               clear_q;
  logic [ STEP_W-1:0] step_q;
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    clear_q <= clear;
    step_q  <= step;
    count_q <= count;
  end

  // Reset is free after the first cycle, so the proof covers a reset at any time.
  m_reset :
  assume property (@(posedge clk) !initial_q || !rst_n);

  a_reset :
  assert property (@(posedge clk) running_q || count == '0);
  a_step :
  assert property (@(posedge clk) !running_q || clear_q || count == saturated_sum(count_q, step_q));
  a_hold :
  assert property (@(posedge clk) !running_q || clear_q || count_q != '1 || count == '1);
  a_clear :
  assert property (@(posedge clk) !running_q || !clear_q || count == '0);
`else
  a_reset :
  assert property (@(posedge clk) !rst_n |-> count == '0 ##1 count == '0)
  else $error("count %0d in or after reset", $sampled(count));
  a_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count == saturated_sum(
      $past(count), $past(step)
  ))
  else $error("count %0d after a step of %0d", $sampled(count), $past(step));
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && count == '1 |=> count == '1)
  else $error("count %0d left all ones", $sampled(count));
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0)
  else $error("count %0d after a clear", $sampled(count));
`endif

endmodule
