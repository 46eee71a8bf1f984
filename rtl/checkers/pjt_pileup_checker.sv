// =============================================================================
// pjt_pileup_checker.sv : assertions on the pileup stage
// =============================================================================
module pjt_pileup_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_SECTORS = SECTORS,
    parameter int unsigned PRODUCT_W   = RING_SUM_W + RECIP_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input ring_ctl_t                                           link_ring_ctl_s3,
    input region_t   [              NUM_SECTORS-1:0]           link_pileup_region_s3,
    input logic                                                ctl_valid_s5,
    input logic      [PRODUCT_W-RECIP_FRAC-ET_W-1:0]           product_high_s5,
    input ring_ctl_t                                           pileup_window_ctl_s7,
    input logic      [              NUM_SECTORS-1:0][ET_W-1:0] pileup_window_et_s7,
    input region_t   [              NUM_SECTORS-1:0]           pileup_map_region_s7
);

  localparam int unsigned LATENCY = 4;

  // ---------------------------------------------------------------------------
  // History since reset
  // ---------------------------------------------------------------------------
  logic [2:0] cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (cycles_q != 3'(LATENCY)) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream timing
  // ---------------------------------------------------------------------------
  a_ctl_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_q == 3'(LATENCY) |-> pileup_window_ctl_s7 == $past(
      link_ring_ctl_s3, LATENCY
  ));

  // ---------------------------------------------------------------------------
  // Arithmetic ranges
  // ---------------------------------------------------------------------------
  a_mean_fits :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid_s5 |-> product_high_s5 == '0);

  for (genvar sector = 0; sector < NUM_SECTORS; sector++) begin : g_sector
    a_split_adds_up :
    assert property (@(posedge clk) disable iff (!rst_n)
      pileup_window_ctl_s7.valid |->
        ET_W'(pileup_map_region_s7[sector].ecal) + ET_W'(pileup_map_region_s7[sector].hcal)
          == pileup_window_et_s7[sector]);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_saturated_ring :
  cover property (@(posedge clk) disable iff (!rst_n)
    link_ring_ctl_s3.valid && (&link_pileup_region_s3));

endmodule

bind pjt_pileup pjt_pileup_checker #(
    .NUM_SECTORS(NUM_SECTORS),
    .PRODUCT_W  (PRODUCT_W)
) u_pileup_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_ring_ctl_s3     (link_ring_ctl_s3),
    .link_pileup_region_s3(link_pileup_region_s3),
    .ctl_valid_s5         (ctl_s5.valid),
    .product_high_s5      (product_total_s5[PRODUCT_W-1:RECIP_FRAC+ET_W]),
    .pileup_window_ctl_s7 (pileup_window_ctl_s7),
    .pileup_window_et_s7  (pileup_window_et_s7),
    .pileup_map_region_s7 (pileup_map_region_s7)
);
