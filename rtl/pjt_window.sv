// =============================================================================
// pjt_window.sv : ring-serial 3x3 and 5x5 window sums
// =============================================================================
module pjt_window
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  ring_ctl_t                                              pileup_window_ctl_s7,
    input  logic      [NUM_SECTORS-1:0][       ET_W-1:0]           pileup_window_et_s7,
    output ring_ctl_t                                              window_seed_ctl_s9,
    output logic      [            2:0][NUM_SECTORS-1:0][ET_W-1:0] window_seed_et_s9,
    output logic      [NUM_SECTORS-1:0][     SUM3_W-1:0]           window_seed_sum3_s9,
    output logic      [NUM_SECTORS-1:0][     SUM5_W-1:0]           window_seed_sum5_s10
);

  localparam int unsigned PHI3_W = ET_W + 2;
  localparam int unsigned PHI5_W = ET_W + 3;
  localparam logic [RING_W-1:0] LAST_RING = RING_W'(NUM_RINGS - 1);

  if (NUM_RINGS < 3 || NUM_SECTORS < 5) begin : g_bad_size
    $error("pjt_window: map of %0d by %0d is below 3 by 5", NUM_RINGS, NUM_SECTORS);
  end

  function automatic int unsigned wrap(int unsigned sector, int signed offset);
    return (sector + NUM_SECTORS + offset) % NUM_SECTORS;
  endfunction

  // ---------------------------------------------------------------------------
  // Phi sums of the arriving ring
  // ---------------------------------------------------------------------------
  logic [NUM_SECTORS-1:0][PHI3_W-1:0] phi3_s7;
  logic [NUM_SECTORS-1:0][PHI5_W-1:0] phi5_s7;

  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      phi3_s7[sector] = PHI3_W'(pileup_window_et_s7[wrap(sector, -1)]) +
          PHI3_W'(pileup_window_et_s7[sector]) + PHI3_W'(pileup_window_et_s7[wrap(sector, 1)]);
      phi5_s7[sector] = PHI5_W'(pileup_window_et_s7[wrap(sector, -2)]) + PHI5_W
          '(pileup_window_et_s7[wrap(sector, -1)]) + PHI5_W'(pileup_window_et_s7[sector]) + PHI5_W
          '(pileup_window_et_s7[wrap(sector, 1)]) + PHI5_W'(pileup_window_et_s7[wrap(sector, 2)]);
    end
  end

  // ---------------------------------------------------------------------------
  // Ring history
  // ---------------------------------------------------------------------------
  // The history shifts while any ring is still waiting for its sums, so the
  // last ring of a crossing completes with no crossing behind it. Rows from
  // outside the target's crossing are masked by the target's ring number.
  ring_ctl_t                               ctl_s8;
  logic                                    history_shift_en;
  logic      [NUM_SECTORS-1:0][  ET_W-1:0] et_s8;
  logic      [NUM_SECTORS-1:0][PHI3_W-1:0] phi3_s8;
  logic      [NUM_SECTORS-1:0][PHI3_W-1:0] phi3_s9;
  logic      [NUM_SECTORS-1:0][PHI5_W-1:0] phi5_s8;
  logic      [NUM_SECTORS-1:0][PHI5_W-1:0] phi5_s9;
  logic      [NUM_SECTORS-1:0][PHI5_W-1:0] phi5_s10;

  assign history_shift_en = pileup_window_ctl_s7.valid | ctl_s8.valid | window_seed_ctl_s9.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s8             <= '0;
      window_seed_ctl_s9 <= '0;
    end else begin
      ctl_s8             <= pileup_window_ctl_s7;
      window_seed_ctl_s9 <= ctl_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (pileup_window_ctl_s7.valid) begin
      et_s8 <= pileup_window_et_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (history_shift_en) begin
      phi3_s8  <= phi3_s7;
      phi3_s9  <= phi3_s8;
      phi5_s8  <= phi5_s7;
      phi5_s9  <= phi5_s8;
      phi5_s10 <= phi5_s9;
    end
  end

  // ---------------------------------------------------------------------------
  // Eta edge enables, decoded a clock ahead
  // ---------------------------------------------------------------------------
  // Each enable tells whether a neighbouring row of the ring belongs to its
  // crossing. It is registered beside the ring control, so the sums do not
  // wait for a ring compare.
  logic upper1_en_s8;
  logic lower1_en_s8;
  logic lower2_en_s8;
  logic upper2_en_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper1_en_s8 <= 1'b1;
      lower1_en_s8 <= 1'b0;
      lower2_en_s8 <= 1'b0;
      upper2_en_s9 <= 1'b1;
    end else begin
      upper1_en_s8 <= pileup_window_ctl_s7.ring != LAST_RING;
      lower1_en_s8 <= pileup_window_ctl_s7.ring != '0;
      lower2_en_s8 <= pileup_window_ctl_s7.ring > RING_W'(1);
      upper2_en_s9 <= ctl_s8.ring < LAST_RING - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // 3x3 sum and rows of the ring at s8
  // ---------------------------------------------------------------------------
  // The arriving ring's phi sum and the ring sum are one five-operand add,
  // which maps to a carry-save tree ahead of a single 13-bit carry chain.
  logic [NUM_SECTORS-1:0][  ET_W-1:0] upper_et_s8;
  logic [NUM_SECTORS-1:0][PHI3_W-1:0] lower_phi3_s8;
  logic [NUM_SECTORS-1:0][SUM3_W-1:0] sum3_s8;

  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      upper_et_s8[sector]   = upper1_en_s8 ? pileup_window_et_s7[sector] : '0;
      lower_phi3_s8[sector] = lower1_en_s8 ? phi3_s9[sector] : '0;
    end
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      sum3_s8[sector] = SUM3_W'(upper_et_s8[wrap(sector, -1)]) + SUM3_W'(upper_et_s8[sector]) +
          SUM3_W'(upper_et_s8[wrap(sector, 1)]) + SUM3_W'(phi3_s8[sector]) +
          SUM3_W'(lower_phi3_s8[sector]);
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s8.valid) begin
      window_seed_sum3_s9  <= sum3_s8;
      window_seed_et_s9[2] <= upper_et_s8;
      window_seed_et_s9[1] <= et_s8;
      window_seed_et_s9[0] <= lower1_en_s8 ? window_seed_et_s9[1] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // 5x5 sum of the ring at s9
  // ---------------------------------------------------------------------------
  // Rows eta + 1 to eta - 2 are in the history while the ring is at s8, so
  // their sum is registered with the ring and only the arriving row eta + 2
  // is added at s9.
  logic [NUM_SECTORS-1:0][PHI5_W-1:0] upper1_phi5_s8;
  logic [NUM_SECTORS-1:0][PHI5_W-1:0] lower1_phi5_s8;
  logic [NUM_SECTORS-1:0][PHI5_W-1:0] lower2_phi5_s8;
  logic [NUM_SECTORS-1:0][SUM5_W-1:0] rows_phi5_s8;
  logic [NUM_SECTORS-1:0][SUM5_W-1:0] rows_phi5_s9;
  logic [NUM_SECTORS-1:0][  ET_W-1:0] upper2_et_s9;
  logic [NUM_SECTORS-1:0][SUM5_W-1:0] sum5_s9;

  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      upper1_phi5_s8[sector] = upper1_en_s8 ? phi5_s7[sector] : '0;
      lower1_phi5_s8[sector] = lower1_en_s8 ? phi5_s9[sector] : '0;
      lower2_phi5_s8[sector] = lower2_en_s8 ? phi5_s10[sector] : '0;
      rows_phi5_s8[sector] = SUM5_W'(upper1_phi5_s8[sector]) + SUM5_W'(phi5_s8[sector]) +
          SUM5_W'(lower1_phi5_s8[sector]) + SUM5_W'(lower2_phi5_s8[sector]);
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s8.valid) begin
      rows_phi5_s9 <= rows_phi5_s8;
    end
  end

  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      upper2_et_s9[sector] = upper2_en_s9 ? pileup_window_et_s7[sector] : '0;
    end
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      sum5_s9[sector] = SUM5_W'(upper2_et_s9[wrap(sector, -2)]) +
          SUM5_W'(upper2_et_s9[wrap(sector, -1)]) + SUM5_W'(upper2_et_s9[sector]) +
          SUM5_W'(upper2_et_s9[wrap(sector, 1)]) + SUM5_W'(upper2_et_s9[wrap(sector, 2)]) +
          rows_phi5_s9[sector];
    end
  end

  always_ff @(posedge clk) begin
    if (window_seed_ctl_s9.valid) begin
      window_seed_sum5_s10 <= sum5_s9;
    end
  end

endmodule
