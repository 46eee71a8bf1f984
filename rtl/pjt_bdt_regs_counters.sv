// =============================================================================
// pjt_bdt_regs_counters.sv : classifier error counters, beat counters, sticky flags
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
  // Per-input error counters
  // ---------------------------------------------------------------------------
  logic [NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] framing_count_q;
  logic [NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] align_count_q;
  logic [NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] upstream_count_q;

  for (genvar source = 0; source < NUM_INPUTS; source++) begin : g_input
    logic framing_enable;
    logic align_enable;
    logic upstream_enable;

    assign framing_enable  = regs_counters_clear | input_regs_framing_error[source];
    assign align_enable    = regs_counters_clear | input_regs_align_error[source];
    assign upstream_enable = regs_counters_clear | input_regs_upstream_empty[source];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        framing_count_q[source] <= '0;
      end else if (framing_enable) begin
        framing_count_q[source] <= step_error(framing_count_q[source], regs_counters_clear);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        align_count_q[source] <= '0;
      end else if (align_enable) begin
        align_count_q[source] <= step_error(align_count_q[source], regs_counters_clear);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        upstream_count_q[source] <= '0;
      end else if (upstream_enable) begin
        upstream_count_q[source] <= step_error(upstream_count_q[source], regs_counters_clear);
      end
    end
  end

  assign counters_regs_framing_count  = framing_count_q;
  assign counters_regs_align_count    = align_count_q;
  assign counters_regs_upstream_count = upstream_count_q;

  // ---------------------------------------------------------------------------
  // Sticky flags
  // ---------------------------------------------------------------------------
  // A new error in the cycle of a write 1 to clear keeps its bit set.
  logic [NUM_INPUTS-1:0] framing_sticky_q;
  logic [NUM_INPUTS-1:0] align_sticky_q;
  logic [NUM_INPUTS-1:0] upstream_sticky_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_sticky_q  <= '0;
      align_sticky_q    <= '0;
      upstream_sticky_q <= '0;
    end else begin
      framing_sticky_q  <= (framing_sticky_q & ~regs_counters_framing_sticky_clear) |
          input_regs_framing_error;
      align_sticky_q    <= (align_sticky_q & ~regs_counters_align_sticky_clear) |
          input_regs_align_error;
      upstream_sticky_q <= (upstream_sticky_q & ~regs_counters_upstream_sticky_clear) |
          input_regs_upstream_empty;
    end
  end

  assign counters_regs_framing_sticky  = framing_sticky_q;
  assign counters_regs_align_sticky    = align_sticky_q;
  assign counters_regs_upstream_sticky = upstream_sticky_q;

  // ---------------------------------------------------------------------------
  // Beat and orbit counters
  // ---------------------------------------------------------------------------
  logic [EVENT_COUNT_W-1:0] crossing_count_q;
  logic [EVENT_COUNT_W-1:0] empty_count_q;
  logic [ERROR_COUNT_W-1:0] orbit_count_q;
  logic                     crossing_enable;
  logic                     empty_enable;
  logic                     orbit_enable;

  assign crossing_enable = regs_counters_clear | out_regs_valid;
  assign empty_enable    = regs_counters_clear | out_regs_empty;
  assign orbit_enable    = regs_counters_clear | input_regs_orbit_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing_count_q <= '0;
    end else if (crossing_enable) begin
      crossing_count_q <= step_event(crossing_count_q, regs_counters_clear);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_count_q <= '0;
    end else if (empty_enable) begin
      empty_count_q <= step_event(empty_count_q, regs_counters_clear);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orbit_count_q <= '0;
    end else if (orbit_enable) begin
      orbit_count_q <= step_error(orbit_count_q, regs_counters_clear);
    end
  end

  assign counters_regs_crossing_count = crossing_count_q;
  assign counters_regs_empty_count    = empty_count_q;
  assign counters_regs_orbit_count    = orbit_count_q;

  // ---------------------------------------------------------------------------
  // Decision bit counters
  // ---------------------------------------------------------------------------
  logic [DECISIONS-1:0][EVENT_COUNT_W-1:0] decision_count_q;

  for (genvar bit_index = 0; bit_index < DECISIONS; bit_index++) begin : g_decision
    logic decision_enable;

    assign decision_enable = regs_counters_clear | out_regs_decision[bit_index];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decision_count_q[bit_index] <= '0;
      end else if (decision_enable) begin
        decision_count_q[bit_index] <= step_event(decision_count_q[bit_index], regs_counters_clear);
      end
    end
  end

  assign counters_regs_decision_count = decision_count_q;

  // ---------------------------------------------------------------------------
  // Saturating steps
  // ---------------------------------------------------------------------------
  function automatic logic [ERROR_COUNT_W-1:0] step_error(input logic [ERROR_COUNT_W-1:0] count,
                                                          input logic clear);
    if (clear) begin
      return '0;
    end
    return count + {{(ERROR_COUNT_W - 1) {1'b0}}, ~&count};
  endfunction

  function automatic logic [EVENT_COUNT_W-1:0] step_event(input logic [EVENT_COUNT_W-1:0] count,
                                                          input logic clear);
    if (clear) begin
      return '0;
    end
    return count + {{(EVENT_COUNT_W - 1) {1'b0}}, ~&count};
  endfunction

endmodule
