// =============================================================================
// pjt_window_checker.sv : assertions on the window sums
// =============================================================================
module pjt_window_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input ring_ctl_t                                              pileup_window_ctl_s7,
    input ring_ctl_t                                              window_seed_ctl_s9,
    input logic      [            2:0][NUM_SECTORS-1:0][ET_W-1:0] window_seed_et_s9,
    input logic      [NUM_SECTORS-1:0][     SUM3_W-1:0]           window_seed_sum3_s9,
    input logic      [NUM_SECTORS-1:0][     SUM5_W-1:0]           window_seed_sum5_s10
);

  localparam int unsigned LATENCY = 2;
  localparam int unsigned SUM3_MAX = 9 * ((2 ** CHAN_W - 1) * 2);
  localparam int unsigned SUM5_MAX = 25 * ((2 ** CHAN_W - 1) * 2);

  // ---------------------------------------------------------------------------
  // History since reset
  // ---------------------------------------------------------------------------
  logic [1:0] cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (cycles_q != 2'(LATENCY)) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream timing and eta edges
  // ---------------------------------------------------------------------------
  a_ctl_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_q == 2'(LATENCY) |-> window_seed_ctl_s9 == $past(
      pileup_window_ctl_s7, LATENCY
  ));

  a_lower_edge_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_seed_ctl_s9.valid && window_seed_ctl_s9.ring == '0 |-> window_seed_et_s9[0] == '0);

  a_upper_edge_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    window_seed_ctl_s9.valid && window_seed_ctl_s9.ring == RING_W'(NUM_RINGS - 1)
      |-> window_seed_et_s9[2] == '0);

  // ---------------------------------------------------------------------------
  // Sums against the rows
  // ---------------------------------------------------------------------------
  for (genvar sector = 0; sector < NUM_SECTORS; sector++) begin : g_sector
    localparam int unsigned MINUS = (sector + NUM_SECTORS - 1) % NUM_SECTORS;
    localparam int unsigned PLUS = (sector + 1) % NUM_SECTORS;

    logic [SUM3_W-1:0] rows_sum3;

    always_comb begin
      rows_sum3 = '0;
      for (int unsigned row = 0; row < 3; row++) begin
        rows_sum3 = rows_sum3 + SUM3_W'(window_seed_et_s9[row][MINUS])
                  + SUM3_W'(window_seed_et_s9[row][sector])
                  + SUM3_W'(window_seed_et_s9[row][PLUS]);
      end
    end

    a_sum3_matches_rows :
    assert property (@(posedge clk) disable iff (!rst_n)
      window_seed_ctl_s9.valid |-> window_seed_sum3_s9[sector] == rows_sum3);

    a_sum3_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      window_seed_ctl_s9.valid |-> window_seed_sum3_s9[sector] <= SUM3_W'(SUM3_MAX));

    a_sum5_covers_sum3 :
    assert property (@(posedge clk) disable iff (!rst_n)
      window_seed_ctl_s9.valid |=>
        window_seed_sum5_s10[sector] >= SUM5_W'($past(
        window_seed_sum3_s9[sector]
    )) && window_seed_sum5_s10[sector] <= SUM5_W'(SUM5_MAX));
  end

endmodule

bind pjt_window pjt_window_checker #(
    .NUM_RINGS  (NUM_RINGS),
    .NUM_SECTORS(NUM_SECTORS)
) u_window_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pileup_window_ctl_s7(pileup_window_ctl_s7),
    .window_seed_ctl_s9  (window_seed_ctl_s9),
    .window_seed_et_s9   (window_seed_et_s9),
    .window_seed_sum3_s9 (window_seed_sum3_s9),
    .window_seed_sum5_s10(window_seed_sum5_s10)
);
