// =============================================================================
// pjt_seed_veto_map.sv : double-buffered veto flags by position
// =============================================================================
module pjt_seed_veto_map
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS,
    parameter int unsigned READS       = JETS
) (
    input  logic                               clk,
    input  logic                               write_en,
    input  logic                               write_half,
    input  logic [     RING_W-1:0]             write_ring,
    input  logic [NUM_SECTORS-1:0]             write_flag,
    input  logic                               read_half,
    input  logic [      READS-1:0][RING_W-1:0] read_eta,
    input  logic [      READS-1:0][ PHI_W-1:0] read_phi,
    output logic [      READS-1:0]             read_flag
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Plain flops without reset: a crossing writes all of its rings into its
  // half before any jet of that crossing reads them.
  logic [NUM_SECTORS-1:0] flag_q[2][NUM_RINGS];

  always_ff @(posedge clk) begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
        if (write_en && write_half == half[0] && write_ring == RING_W'(ring)) begin
          flag_q[half][ring] <= write_flag;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads by position
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned read = 0; read < READS; read++) begin
      read_flag[read] = 1'b0;
      for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
        for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
          if (read_eta[read] == RING_W'(ring) && read_phi[read] == PHI_W'(sector)) begin
            read_flag[read] = flag_q[read_half][ring][sector];
          end
        end
      end
    end
  end

endmodule
