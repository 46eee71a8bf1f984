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
  // Sticky flags
  // ---------------------------------------------------------------------------
  // A new error in the cycle of a write 1 to clear keeps its bit set.
  logic [ NUM_CALO-1:0] calo_framing_sticky_q;
  logic [ NUM_CALO-1:0] calo_align_sticky_q;
  logic [ NUM_CALO-1:0] calo_upstream_sticky_q;
  logic [NUM_TRACK-1:0] track_framing_sticky_q;
  logic [NUM_TRACK-1:0] track_crc_sticky_q;
  logic [NUM_TRACK-1:0] track_align_sticky_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calo_framing_sticky_q  <= '0;
      calo_align_sticky_q    <= '0;
      calo_upstream_sticky_q <= '0;
    end else begin
      calo_framing_sticky_q  <= (calo_framing_sticky_q & ~regs_counters_calo_framing_clear) |
          input_regs_calo_framing_error;
      calo_align_sticky_q    <= (calo_align_sticky_q & ~regs_counters_calo_align_clear) |
          input_regs_calo_align_error;
      calo_upstream_sticky_q <= (calo_upstream_sticky_q & ~regs_counters_calo_upstream_clear) |
          input_regs_calo_upstream_empty;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_framing_sticky_q <= '0;
      track_crc_sticky_q     <= '0;
      track_align_sticky_q   <= '0;
    end else begin
      track_framing_sticky_q <= (track_framing_sticky_q & ~regs_counters_track_framing_clear) |
          input_regs_track_framing_error;
      track_crc_sticky_q     <= (track_crc_sticky_q & ~regs_counters_track_crc_clear) |
          input_regs_track_crc_error;
      track_align_sticky_q   <= (track_align_sticky_q & ~regs_counters_track_align_clear) |
          input_regs_track_align_error;
    end
  end

  assign counters_regs_calo_framing_sticky  = calo_framing_sticky_q;
  assign counters_regs_calo_align_sticky    = calo_align_sticky_q;
  assign counters_regs_calo_upstream_sticky = calo_upstream_sticky_q;
  assign counters_regs_track_framing_sticky = track_framing_sticky_q;
  assign counters_regs_track_crc_sticky     = track_crc_sticky_q;
  assign counters_regs_track_align_sticky   = track_align_sticky_q;

  // ---------------------------------------------------------------------------
  // Per-input counters
  // ---------------------------------------------------------------------------

  for (genvar source = 0; source < NUM_CALO; source++) begin : g_calo
    pjt_counter #(
        .COUNT_W(ERROR_COUNT_W),
        .STEP_W (1)
    ) u_framing_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_counters_clear),
        .step (input_regs_calo_framing_error[source]),
        .count(counters_regs_calo_framing_count[source])
    );

    pjt_counter #(
        .COUNT_W(ERROR_COUNT_W),
        .STEP_W (1)
    ) u_align_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_counters_clear),
        .step (input_regs_calo_align_error[source]),
        .count(counters_regs_calo_align_count[source])
    );

    pjt_counter #(
        .COUNT_W(ERROR_COUNT_W),
        .STEP_W (1)
    ) u_upstream_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_counters_clear),
        .step (input_regs_calo_upstream_empty[source]),
        .count(counters_regs_calo_upstream_count[source])
    );
  end

  for (genvar link = 0; link < NUM_TRACK; link++) begin : g_track
    pjt_counter #(
        .COUNT_W(ERROR_COUNT_W),
        .STEP_W (1)
    ) u_framing_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_counters_clear),
        .step (input_regs_track_framing_error[link]),
        .count(counters_regs_track_framing_count[link])
    );

    pjt_counter #(
        .COUNT_W(ERROR_COUNT_W),
        .STEP_W (1)
    ) u_crc_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_counters_clear),
        .step (input_regs_track_crc_error[link]),
        .count(counters_regs_track_crc_count[link])
    );

    pjt_counter #(
        .COUNT_W(ERROR_COUNT_W),
        .STEP_W (1)
    ) u_align_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_counters_clear),
        .step (input_regs_track_align_error[link]),
        .count(counters_regs_track_align_count[link])
    );
  end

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
