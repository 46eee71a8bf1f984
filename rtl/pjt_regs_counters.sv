// =============================================================================
// pjt_regs_counters.sv : error counters, frame counters and sticky flags
// =============================================================================
module pjt_regs_counters
  import pjt_pkg::*;
#(
    parameter  bit          TAG_BUILD     = 1'b0,
    parameter  int unsigned NUM_SECTORS   = SECTORS,
    localparam int unsigned ERROR_COUNT_W = 16,
    localparam int unsigned FRAME_COUNT_W = 32
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        regs_counters_clear,
    input  logic [  NUM_SECTORS-1:0]                    regs_counters_crc_sticky_clear,
    input  logic [  NUM_SECTORS-1:0]                    regs_counters_align_sticky_clear,
    input  logic [  NUM_SECTORS-1:0]                    regs_counters_incomplete_sticky_clear,
    input  logic [  NUM_SECTORS-1:0]                    link_regs_crc_error,
    input  logic [  NUM_SECTORS-1:0]                    link_regs_incomplete,
    input  logic [  NUM_SECTORS-1:0]                    link_regs_align_error,
    input  logic                                        link_regs_orbit_error,
    input  logic                                        out_regs_frame,
    input  logic                                        out_regs_empty,
    input  logic [  MAC_COUNT_W-1:0]                    tag_regs_mac_ops,
    output logic [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] counters_regs_crc_count,
    output logic [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] counters_regs_align_count,
    output logic [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] counters_regs_incomplete_count,
    output logic [  NUM_SECTORS-1:0]                    counters_regs_crc_sticky,
    output logic [  NUM_SECTORS-1:0]                    counters_regs_align_sticky,
    output logic [  NUM_SECTORS-1:0]                    counters_regs_incomplete_sticky,
    output logic [FRAME_COUNT_W-1:0]                    counters_regs_crossing_count,
    output logic [FRAME_COUNT_W-1:0]                    counters_regs_empty_count,
    output logic [ERROR_COUNT_W-1:0]                    counters_regs_orbit_count,
    output logic [FRAME_COUNT_W-1:0]                    counters_regs_mac_count
);

  // ---------------------------------------------------------------------------
  // Per-link sticky flags and error counters
  // ---------------------------------------------------------------------------
  pjt_error_log #(
      .SOURCES(NUM_SECTORS),
      .COUNT_W(ERROR_COUNT_W)
  ) u_crc_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_crc_sticky_clear),
      .unit_log_error       (link_regs_crc_error),
      .log_regs_sticky      (counters_regs_crc_sticky),
      .log_regs_count       (counters_regs_crc_count)
  );

  pjt_error_log #(
      .SOURCES(NUM_SECTORS),
      .COUNT_W(ERROR_COUNT_W)
  ) u_align_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_align_sticky_clear),
      .unit_log_error       (link_regs_align_error),
      .log_regs_sticky      (counters_regs_align_sticky),
      .log_regs_count       (counters_regs_align_count)
  );

  pjt_error_log #(
      .SOURCES(NUM_SECTORS),
      .COUNT_W(ERROR_COUNT_W)
  ) u_incomplete_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_counters_clear),
      .regs_log_sticky_clear(regs_counters_incomplete_sticky_clear),
      .unit_log_error       (link_regs_incomplete),
      .log_regs_sticky      (counters_regs_incomplete_sticky),
      .log_regs_count       (counters_regs_incomplete_count)
  );

  // ---------------------------------------------------------------------------
  // Frame and orbit counters
  // ---------------------------------------------------------------------------
  pjt_counter #(
      .COUNT_W(FRAME_COUNT_W),
      .STEP_W (1)
  ) u_crossing_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(regs_counters_clear),
      .step (out_regs_frame),
      .count(counters_regs_crossing_count)
  );

  pjt_counter #(
      .COUNT_W(FRAME_COUNT_W),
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
      .step (link_regs_orbit_error),
      .count(counters_regs_orbit_count)
  );

  // ---------------------------------------------------------------------------
  // Multiply-accumulate counter
  // ---------------------------------------------------------------------------
  if (TAG_BUILD) begin : g_mac
    logic [MAC_COUNT_W-1:0] mac_ops_q;

    // The operation count is staged for one cycle to keep the wide add off
    // the tagger's path. A clear also drops the staged count, so clear still
    // wins over an increment presented in its cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mac_ops_q <= '0;
      end else begin
        mac_ops_q <= regs_counters_clear ? '0 : tag_regs_mac_ops;
      end
    end

    pjt_counter #(
        .COUNT_W(FRAME_COUNT_W),
        .STEP_W (MAC_COUNT_W)
    ) u_mac_count (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(regs_counters_clear),
        .step (mac_ops_q),
        .count(counters_regs_mac_count)
    );
  end else begin : g_no_mac
    logic unused_mac_ops;

    assign unused_mac_ops          = ^tag_regs_mac_ops;
    assign counters_regs_mac_count = '0;
  end

endmodule
