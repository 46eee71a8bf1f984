// =============================================================================
// pjt_bdt_regs_counters.sv : classifier error logs and beat counters
// =============================================================================
module pjt_bdt_regs_counters
  import pjt_bdt_pkg::*;
#(
    parameter  int unsigned NUM_INPUTS    = 4,
    localparam int unsigned ERROR_COUNT_W = 16,
    localparam int unsigned EVENT_COUNT_W = 32
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        regs_counters_clear,
    input  logic [   NUM_INPUTS-1:0]                    regs_counters_framing_sticky_clear,
    input  logic [   NUM_INPUTS-1:0]                    regs_counters_align_sticky_clear,
    input  logic [   NUM_INPUTS-1:0]                    regs_counters_upstream_sticky_clear,
    input  logic                                        input_regs_orbit_error,
    input  logic [   NUM_INPUTS-1:0]                    input_regs_framing_error,
    input  logic [   NUM_INPUTS-1:0]                    input_regs_align_error,
    input  logic [   NUM_INPUTS-1:0]                    input_regs_upstream_empty,
    input  logic                                        out_regs_valid,
    input  logic                                        out_regs_empty,
    input  logic [    DECISIONS-1:0]                    out_regs_decision,
    output logic [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] counters_regs_framing_count,
    output logic [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] counters_regs_align_count,
    output logic [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] counters_regs_upstream_count,
    output logic [   NUM_INPUTS-1:0]                    counters_regs_framing_sticky,
    output logic [   NUM_INPUTS-1:0]                    counters_regs_align_sticky,
    output logic [   NUM_INPUTS-1:0]                    counters_regs_upstream_sticky,
    output logic [EVENT_COUNT_W-1:0]                    counters_regs_crossing_count,
    output logic [EVENT_COUNT_W-1:0]                    counters_regs_empty_count,
    output logic [ERROR_COUNT_W-1:0]                    counters_regs_orbit_count,
    output logic [    DECISIONS-1:0][EVENT_COUNT_W-1:0] counters_regs_decision_count
);

  // ---------------------------------------------------------------------------
  // Per-input sticky flags and error counters
  // ---------------------------------------------------------------------------
  pjt_error_log #(
      .SOURCES(NUM_INPUTS),
      .COUNT_W(ERROR_COUNT_W)
  ) u_framing_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_framing_sticky_clear),
      .unit_log_error       (input_regs_framing_error),
      .log_regs_sticky      (counters_regs_framing_sticky),
      .log_regs_count       (counters_regs_framing_count)
  );

  pjt_error_log #(
      .SOURCES(NUM_INPUTS),
      .COUNT_W(ERROR_COUNT_W)
  ) u_align_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_align_sticky_clear),
      .unit_log_error       (input_regs_align_error),
      .log_regs_sticky      (counters_regs_align_sticky),
      .log_regs_count       (counters_regs_align_count)
  );

  pjt_error_log #(
      .SOURCES(NUM_INPUTS),
      .COUNT_W(ERROR_COUNT_W)
  ) u_upstream_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_upstream_sticky_clear),
      .unit_log_error       (input_regs_upstream_empty),
      .log_regs_sticky      (counters_regs_upstream_sticky),
      .log_regs_count       (counters_regs_upstream_count)
  );

  // ---------------------------------------------------------------------------
  // Beat and orbit counters
  // ---------------------------------------------------------------------------
  pjt_counter #(
      .COUNT_W(EVENT_COUNT_W),
      .STEP_W (1)
  ) u_crossing_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (out_regs_valid),
      .count(counters_regs_crossing_count)
  );

  pjt_counter #(
      .COUNT_W(EVENT_COUNT_W),
      .STEP_W (1)
  ) u_empty_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (out_regs_empty),
      .count(counters_regs_empty_count)
  );

  pjt_counter #(
      .COUNT_W(ERROR_COUNT_W),
      .STEP_W (1)
  ) u_orbit_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (input_regs_orbit_error),
      .count(counters_regs_orbit_count)
  );

  // ---------------------------------------------------------------------------
  // Decision bit counters
  // ---------------------------------------------------------------------------
  for (genvar bit_index = 0; bit_index < DECISIONS; bit_index++) begin : g_decision
    pjt_counter #(
        .COUNT_W(EVENT_COUNT_W),
        .STEP_W (1)
    ) u_decision_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_counters_clear),
        .step (out_regs_decision[bit_index]),
        .count(counters_regs_decision_count[bit_index])
    );
  end

endmodule
