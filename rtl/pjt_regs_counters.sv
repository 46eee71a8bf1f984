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
  // Per-link error counters
  // ---------------------------------------------------------------------------
  logic [NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] crc_count_q;
  logic [NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] align_count_q;
  logic [NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] incomplete_count_q;

  for (genvar link = 0; link < NUM_SECTORS; link++) begin : g_link
    logic crc_enable;
    logic align_enable;
    logic incomplete_enable;

    assign crc_enable        = regs_counters_clear | link_regs_crc_error[link];
    assign align_enable      = regs_counters_clear | link_regs_align_error[link];
    assign incomplete_enable = regs_counters_clear | link_regs_incomplete[link];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        crc_count_q[link] <= '0;
      end else if (crc_enable) begin
        crc_count_q[link] <= saturate_error(crc_count_q[link], regs_counters_clear);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        align_count_q[link] <= '0;
      end else if (align_enable) begin
        align_count_q[link] <= saturate_error(align_count_q[link], regs_counters_clear);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        incomplete_count_q[link] <= '0;
      end else if (incomplete_enable) begin
        incomplete_count_q[link] <= saturate_error(incomplete_count_q[link], regs_counters_clear);
      end
    end
  end

  assign counters_regs_crc_count        = crc_count_q;
  assign counters_regs_align_count      = align_count_q;
  assign counters_regs_incomplete_count = incomplete_count_q;

  // ---------------------------------------------------------------------------
  // Sticky flags
  // ---------------------------------------------------------------------------
  // A new error in the cycle of a write 1 to clear keeps its bit set.
  logic [NUM_SECTORS-1:0] crc_sticky_q;
  logic [NUM_SECTORS-1:0] align_sticky_q;
  logic [NUM_SECTORS-1:0] incomplete_sticky_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_sticky_q        <= '0;
      align_sticky_q      <= '0;
      incomplete_sticky_q <= '0;
    end else begin
      crc_sticky_q <= (crc_sticky_q & ~regs_counters_crc_sticky_clear) | link_regs_crc_error;
      align_sticky_q      <= (align_sticky_q & ~regs_counters_align_sticky_clear) |
          link_regs_align_error;
      incomplete_sticky_q <= (incomplete_sticky_q & ~regs_counters_incomplete_sticky_clear) |
          link_regs_incomplete;
    end
  end

  assign counters_regs_crc_sticky        = crc_sticky_q;
  assign counters_regs_align_sticky      = align_sticky_q;
  assign counters_regs_incomplete_sticky = incomplete_sticky_q;

  // ---------------------------------------------------------------------------
  // Frame and orbit counters
  // ---------------------------------------------------------------------------
  logic [FRAME_COUNT_W-1:0] crossing_count_q;
  logic [FRAME_COUNT_W-1:0] empty_count_q;
  logic [ERROR_COUNT_W-1:0] orbit_count_q;
  logic                     crossing_enable;
  logic                     empty_enable;
  logic                     orbit_enable;

  assign crossing_enable = regs_counters_clear | out_regs_frame;
  assign empty_enable    = regs_counters_clear | out_regs_empty;
  assign orbit_enable    = regs_counters_clear | link_regs_orbit_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crossing_count_q <= '0;
    end else if (crossing_enable) begin
      crossing_count_q <= saturate_frame(crossing_count_q, regs_counters_clear);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_count_q <= '0;
    end else if (empty_enable) begin
      empty_count_q <= saturate_frame(empty_count_q, regs_counters_clear);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orbit_count_q <= '0;
    end else if (orbit_enable) begin
      orbit_count_q <= saturate_error(orbit_count_q, regs_counters_clear);
    end
  end

  assign counters_regs_crossing_count = crossing_count_q;
  assign counters_regs_empty_count    = empty_count_q;
  assign counters_regs_orbit_count    = orbit_count_q;

  // ---------------------------------------------------------------------------
  // Multiply-accumulate counter
  // ---------------------------------------------------------------------------
  if (TAG_BUILD) begin : g_mac
    logic [  MAC_COUNT_W-1:0] mac_ops_q;
    logic [FRAME_COUNT_W-1:0] mac_count_q;
    logic [  FRAME_COUNT_W:0] mac_sum;
    logic                     mac_enable;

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

    assign mac_sum    = {1'b0, mac_count_q} + (FRAME_COUNT_W + 1)'(mac_ops_q);
    assign mac_enable = regs_counters_clear | (|mac_ops_q);

    // The carry out of the add is the saturation flag.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mac_count_q <= '0;
      end else if (mac_enable) begin
        if (regs_counters_clear) begin
          mac_count_q <= '0;
        end else if (mac_sum[FRAME_COUNT_W]) begin
          mac_count_q <= '1;
        end else begin
          mac_count_q <= mac_sum[FRAME_COUNT_W-1:0];
        end
      end
    end

    assign counters_regs_mac_count = mac_count_q;
  end else begin : g_no_mac
    logic unused_mac_ops;

    assign unused_mac_ops          = ^tag_regs_mac_ops;
    assign counters_regs_mac_count = '0;
  end

  // ---------------------------------------------------------------------------
  // Saturating steps
  // ---------------------------------------------------------------------------
  function automatic logic [ERROR_COUNT_W-1:0] saturate_error(input logic [ERROR_COUNT_W-1:0] count,
                                                              input logic clear);
    if (clear) begin
      return '0;
    end
    return count + {{(ERROR_COUNT_W - 1) {1'b0}}, ~&count};
  endfunction

  function automatic logic [FRAME_COUNT_W-1:0] saturate_frame(input logic [FRAME_COUNT_W-1:0] count,
                                                              input logic clear);
    if (clear) begin
      return '0;
    end
    return count + {{(FRAME_COUNT_W - 1) {1'b0}}, ~&count};
  endfunction

endmodule
