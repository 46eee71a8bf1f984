// =============================================================================
// pjt_map.sv : ping-pong subtracted map with patch read port
// =============================================================================
module pjt_map
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input logic clk,
    input logic rst_n,
    // Rings are written by index, so the first and last flags are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input ring_ctl_t pileup_map_ctl_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input region_t [NUM_SECTORS-1:0] pileup_map_region_s7,
    input logic tag_map_read_valid,
    input logic tag_map_read_half,
    input logic [RING_W-1:0] tag_map_read_eta,
    input logic [PHI_W-1:0] tag_map_read_phi,
    output logic map_tag_patch_valid,
    output logic [PATCH_CHANNELS-1:0][PATCH_ROWS-1:0][PATCH_COLS-1:0][ACT_W-1:0] map_tag_patch
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned ROW_REACH = PATCH_ROWS / 2;
  localparam int unsigned COL_REACH = PATCH_COLS / 2;

  // ---------------------------------------------------------------------------
  // Storage, one ring per cycle into the half of the crossing parity
  // ---------------------------------------------------------------------------
  // Each half is 4,032 bits of flops with no reset, because a one-port macro
  // could not take a ring write and a patch read in the same cycle.
  region_t [HALVES-1:0][NUM_RINGS-1:0][NUM_SECTORS-1:0] map_q;

  always_ff @(posedge clk) begin
    for (int h = 0; h < HALVES; h++) begin
      for (int k = 0; k < NUM_RINGS; k++) begin
        if (pileup_map_ctl_s7.valid && (pileup_map_ctl_s7.xing.bc[0] == h[0]) &&
            (pileup_map_ctl_s7.ring == RING_W'(k))) begin
          map_q[h][k] <= pileup_map_region_s7;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Patch read: ring selects, then the phi rotation
  // ---------------------------------------------------------------------------
  region_t [NUM_RINGS-1:0][NUM_SECTORS-1:0]  half_map;
  region_t [PATCH_ROWS-1:0][NUM_SECTORS-1:0] rows;
  region_t [PATCH_ROWS-1:0][PATCH_COLS-1:0]  window;
  logic    [PATCH_CHANNELS-1:0][PATCH_ROWS-1:0][PATCH_COLS-1:0][ACT_W-1:0] patch;

  assign half_map = map_q[tag_map_read_half];

  // Row r holds ring eta + r - 2, so ring k lands in row r when
  // eta = k + 2 - r. Rows with no such ring stay zero at the eta edges.
  always_comb begin
    rows = '0;
    for (int r = 0; r < PATCH_ROWS; r++) begin
      for (int k = 0; k < NUM_RINGS; k++) begin
        if ((k + ROW_REACH >= r) && ({1'b0, tag_map_read_eta} == (RING_W + 1)'(k + ROW_REACH - r))) begin
          rows[r] = half_map[k];
        end
      end
    end
  end

  // Column p holds sector (phi + p - 2) mod NUM_SECTORS.
  always_comb begin
    window = '0;
    for (int p = 0; p < PATCH_COLS; p++) begin
      for (int k = 0; k < NUM_SECTORS; k++) begin
        if (tag_map_read_phi == PHI_W'((k + NUM_SECTORS + COL_REACH - p) % NUM_SECTORS)) begin
          for (int r = 0; r < PATCH_ROWS; r++) begin
            window[r][p] = rows[r][k];
          end
        end
      end
    end
    for (int r = 0; r < PATCH_ROWS; r++) begin
      for (int p = 0; p < PATCH_COLS; p++) begin
        patch[0][r][p] = window[r][p].ecal;
        patch[1][r][p] = window[r][p].hcal;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read register, held between requests
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_tag_patch_valid <= 1'b0;
    end else begin
      map_tag_patch_valid <= tag_map_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_map_read_valid) begin
      map_tag_patch <= patch;
    end
  end

endmodule
