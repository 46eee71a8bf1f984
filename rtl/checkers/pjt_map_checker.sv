// =============================================================================
// pjt_map_checker.sv : map write stream and patch read window
// =============================================================================
module pjt_map_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input logic                   clk,
    input logic                   rst_n,
    // The first and last flags are not checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input ring_ctl_t              pileup_map_ctl_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   tag_map_read_valid,
    input logic                   tag_map_read_half,
    input logic      [RING_W-1:0] tag_map_read_eta,
    input logic      [ PHI_W-1:0] tag_map_read_phi,
    input logic                   map_tag_patch_valid
);

  // ---------------------------------------------------------------------------
  // Complete halves
  // ---------------------------------------------------------------------------
  // A half may be read from the cycle after its last ring is written up to
  // the cycle in which ring 0 of the next crossing of that parity is written.
  logic [1:0] complete_q;
  logic       write_half;

  assign write_half = pileup_map_ctl_s7.xing.bc[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= '0;
    end else if (pileup_map_ctl_s7.valid) begin
      if (pileup_map_ctl_s7.ring == RING_W'(NUM_RINGS - 1)) begin
        complete_q[write_half] <= 1'b1;
      end else if (pileup_map_ctl_s7.ring == '0) begin
        complete_q[write_half] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_write_ring_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pileup_map_ctl_s7.valid |-> (pileup_map_ctl_s7.ring < RING_W'(NUM_RINGS)));

  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_map_read_valid |-> complete_q[tag_map_read_half]);

  a_read_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_map_read_valid |-> (tag_map_read_eta < RING_W'(NUM_RINGS)) &&
                             (tag_map_read_phi < PHI_W'(NUM_SECTORS)));

  a_patch_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) map_tag_patch_valid == $past(
      tag_map_read_valid
  ));

endmodule

bind pjt_map pjt_map_checker #(
    .NUM_RINGS  (NUM_RINGS),
    .NUM_SECTORS(NUM_SECTORS)
) u_map_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .pileup_map_ctl_s7  (pileup_map_ctl_s7),
    .tag_map_read_valid (tag_map_read_valid),
    .tag_map_read_half  (tag_map_read_half),
    .tag_map_read_eta   (tag_map_read_eta),
    .tag_map_read_phi   (tag_map_read_phi),
    .map_tag_patch_valid(map_tag_patch_valid)
);
