// =============================================================================
// pjt_pf_regs_counters.sv : correlator error and frame counters, sticky flags
// =============================================================================
module pjt_pf_regs_counters
  import pjt_pf_pkg::*;
#(
    parameter  int unsigned NUM_CALO      = 2,
    parameter  int unsigned NUM_TRACK     = 2,
    localparam int unsigned ERROR_COUNT_W = 16,
    localparam int unsigned EVENT_COUNT_W = 32
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         regs_counters_clear,
    input  logic [      NUM_CALO-1:0]                    regs_counters_calo_framing_clear,
    input  logic [      NUM_CALO-1:0]                    regs_counters_calo_align_clear,
    input  logic [      NUM_CALO-1:0]                    regs_counters_calo_upstream_clear,
    input  logic [     NUM_TRACK-1:0]                    regs_counters_track_framing_clear,
    input  logic [     NUM_TRACK-1:0]                    regs_counters_track_crc_clear,
    input  logic [     NUM_TRACK-1:0]                    regs_counters_track_align_clear,
    input  logic                                         input_regs_orbit_error,
    input  logic [      NUM_CALO-1:0]                    input_regs_calo_framing_error,
    input  logic [      NUM_CALO-1:0]                    input_regs_calo_align_error,
    input  logic [      NUM_CALO-1:0]                    input_regs_calo_upstream_empty,
    input  logic [     NUM_TRACK-1:0]                    input_regs_track_framing_error,
    input  logic [     NUM_TRACK-1:0]                    input_regs_track_crc_error,
    input  logic [     NUM_TRACK-1:0]                    input_regs_track_align_error,
    input  logic                                         out_regs_frame,
    input  logic                                         out_regs_empty,
    input  logic                                         out_regs_no_vertex,
    input  logic                                         out_regs_overflow,
    input  logic [PILEUP_COUNT_W-1:0]                    out_regs_pileup_count,
    output logic [      NUM_CALO-1:0]                    counters_regs_calo_framing_sticky,
    output logic [      NUM_CALO-1:0]                    counters_regs_calo_align_sticky,
    output logic [      NUM_CALO-1:0]                    counters_regs_calo_upstream_sticky,
    output logic [     NUM_TRACK-1:0]                    counters_regs_track_framing_sticky,
    output logic [     NUM_TRACK-1:0]                    counters_regs_track_crc_sticky,
    output logic [     NUM_TRACK-1:0]                    counters_regs_track_align_sticky,
    output logic [      NUM_CALO-1:0][ERROR_COUNT_W-1:0] counters_regs_calo_framing_count,
    output logic [      NUM_CALO-1:0][ERROR_COUNT_W-1:0] counters_regs_calo_align_count,
    output logic [      NUM_CALO-1:0][ERROR_COUNT_W-1:0] counters_regs_calo_upstream_count,
    output logic [     NUM_TRACK-1:0][ERROR_COUNT_W-1:0] counters_regs_track_framing_count,
    output logic [     NUM_TRACK-1:0][ERROR_COUNT_W-1:0] counters_regs_track_crc_count,
    output logic [     NUM_TRACK-1:0][ERROR_COUNT_W-1:0] counters_regs_track_align_count,
    output logic [ EVENT_COUNT_W-1:0]                    counters_regs_crossing_count,
    output logic [ EVENT_COUNT_W-1:0]                    counters_regs_empty_count,
    output logic [ ERROR_COUNT_W-1:0]                    counters_regs_orbit_error_count,
    output logic [ EVENT_COUNT_W-1:0]                    counters_regs_no_vertex_count,
    output logic [ EVENT_COUNT_W-1:0]                    counters_regs_overflow_count,
    output logic [ EVENT_COUNT_W-1:0]                    counters_regs_pileup_count
);

  // ---------------------------------------------------------------------------
  // Calorimeter inputs
  // ---------------------------------------------------------------------------
  pjt_error_log #(
      .SOURCES(NUM_CALO),
      .COUNT_W(ERROR_COUNT_W)
  ) u_calo_framing_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_calo_framing_clear),
      .unit_log_error       (input_regs_calo_framing_error),
      .log_regs_sticky      (counters_regs_calo_framing_sticky),
      .log_regs_count       (counters_regs_calo_framing_count)
  );

  pjt_error_log #(
      .SOURCES(NUM_CALO),
      .COUNT_W(ERROR_COUNT_W)
  ) u_calo_align_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_calo_align_clear),
      .unit_log_error       (input_regs_calo_align_error),
      .log_regs_sticky      (counters_regs_calo_align_sticky),
      .log_regs_count       (counters_regs_calo_align_count)
  );

  pjt_error_log #(
      .SOURCES(NUM_CALO),
      .COUNT_W(ERROR_COUNT_W)
  ) u_calo_upstream_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_calo_upstream_clear),
      .unit_log_error       (input_regs_calo_upstream_empty),
      .log_regs_sticky      (counters_regs_calo_upstream_sticky),
      .log_regs_count       (counters_regs_calo_upstream_count)
  );

  // ---------------------------------------------------------------------------
  // Track links
  // ---------------------------------------------------------------------------
  pjt_error_log #(
      .SOURCES(NUM_TRACK),
      .COUNT_W(ERROR_COUNT_W)
  ) u_track_framing_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_track_framing_clear),
      .unit_log_error       (input_regs_track_framing_error),
      .log_regs_sticky      (counters_regs_track_framing_sticky),
      .log_regs_count       (counters_regs_track_framing_count)
  );

  pjt_error_log #(
      .SOURCES(NUM_TRACK),
      .COUNT_W(ERROR_COUNT_W)
  ) u_track_crc_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_track_crc_clear),
      .unit_log_error       (input_regs_track_crc_error),
      .log_regs_sticky      (counters_regs_track_crc_sticky),
      .log_regs_count       (counters_regs_track_crc_count)
  );

  pjt_error_log #(
      .SOURCES(NUM_TRACK),
      .COUNT_W(ERROR_COUNT_W)
  ) u_track_align_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_track_align_clear),
      .unit_log_error       (input_regs_track_align_error),
      .log_regs_sticky      (counters_regs_track_align_sticky),
      .log_regs_count       (counters_regs_track_align_count)
  );

  // ---------------------------------------------------------------------------
  // Frame and orbit counters
  // ---------------------------------------------------------------------------
  logic [PILEUP_COUNT_W-1:0] pileup_step;

  assign pileup_step = out_regs_frame ? out_regs_pileup_count : '0;

  pjt_counter #(
      .COUNT_W(EVENT_COUNT_W),
      .STEP_W (1)
  ) u_crossing_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (out_regs_frame),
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
  ) u_orbit_error_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (input_regs_orbit_error),
      .count(counters_regs_orbit_error_count)
  );

  pjt_counter #(
      .COUNT_W(EVENT_COUNT_W),
      .STEP_W (1)
  ) u_no_vertex_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (out_regs_no_vertex),
      .count(counters_regs_no_vertex_count)
  );

  pjt_counter #(
      .COUNT_W(EVENT_COUNT_W),
      .STEP_W (1)
  ) u_overflow_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (out_regs_overflow),
      .count(counters_regs_overflow_count)
  );

  pjt_counter #(
      .COUNT_W(EVENT_COUNT_W),
      .STEP_W (PILEUP_COUNT_W)
  ) u_pileup_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (pileup_step),
      .count(counters_regs_pileup_count)
  );

endmodule
