// =============================================================================
// pjt_error_log.sv : per-source sticky flags and saturating error counters
// =============================================================================
module pjt_error_log #(
    parameter int unsigned SOURCES = 1,
    parameter int unsigned COUNT_W = 16
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            regs_log_count_clear,
    input  logic [SOURCES-1:0]              regs_log_sticky_clear,
    input  logic [SOURCES-1:0]              unit_log_error,
    output logic [SOURCES-1:0]              log_regs_sticky,
    output logic [SOURCES-1:0][COUNT_W-1:0] log_regs_count
);

  // ---------------------------------------------------------------------------
  // Sticky flags
  // ---------------------------------------------------------------------------
  // A new error in the cycle of a write 1 to clear keeps its bit set.
  logic [SOURCES-1:0] sticky_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= (sticky_q & ~regs_log_sticky_clear) | unit_log_error;
    end
  end

  assign log_regs_sticky = sticky_q;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    pjt_counter #(
        .COUNT_W(COUNT_W),
        .STEP_W (1)
    ) u_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_log_count_clear),
        .step (unit_log_error[source]),
        .count(log_regs_count[source])
    );
  end

endmodule
