// =============================================================================
// pjt_pileup.sv : per-ring pileup mean and subtraction
// =============================================================================
module pjt_pileup
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  ring_ctl_t                             link_ring_ctl_s3,
    input  region_t   [NUM_SECTORS-1:0]           link_pileup_region_s3,
    input  cfg_bank_t [            1:0]           regs_cfg_bank,
    output ring_ctl_t                             pileup_window_ctl_s7,
    output logic      [NUM_SECTORS-1:0][ET_W-1:0] pileup_window_et_s7,
    output region_t   [NUM_SECTORS-1:0]           pileup_map_region_s7
);

  localparam int unsigned RECIP_ENTRIES = 2 ** COUNT_W;
  localparam int unsigned PRODUCT_W = RING_SUM_W + RECIP_W;
  localparam int unsigned PRODUCT_OPERANDS = 2 * RECIP_W + 1;
  localparam logic [PRODUCT_W-1:0] ROUNDING = PRODUCT_W'(1) << (RECIP_FRAC - 1);

  if (NUM_SECTORS >= RECIP_ENTRIES) begin : g_bad_sectors
    $error("pjt_pileup: %0d sectors do not fit the region count", NUM_SECTORS);
  end

  if (NUM_RINGS > 2 ** RING_W) begin : g_bad_rings
    $error("pjt_pileup: %0d rings do not fit the ring field", NUM_RINGS);
  end

  // ---------------------------------------------------------------------------
  // Reciprocal table
  // ---------------------------------------------------------------------------
  // R[n] = round(4096 / n) with halves up, R[0] = 0, built at elaboration.
  function automatic logic [RECIP_ENTRIES-1:0][RECIP_W-1:0] recip_table();
    logic [RECIP_ENTRIES-1:0][RECIP_W-1:0] table_value;
    table_value = '0;
    for (int unsigned count = 1; count <= NUM_SECTORS; count++) begin
      table_value[count] = RECIP_W'(((2 << RECIP_FRAC) + count) / (2 * count));
    end
    return table_value;
  endfunction

  localparam logic [RECIP_ENTRIES-1:0][RECIP_W-1:0] RECIP_TABLE = recip_table();

  // ---------------------------------------------------------------------------
  // Stage 4: threshold, count and carry-save sum
  // ---------------------------------------------------------------------------
  logic      [NUM_SECTORS-1:0][       ET_W-1:0] raw_s3;
  logic      [            1:0][NUM_SECTORS-1:0] below_bank_s3;
  logic      [NUM_SECTORS-1:0]                  below_s3;
  logic      [NUM_SECTORS-1:0][ RING_SUM_W-1:0] below_et_s3;
  logic      [    COUNT_W-1:0]                  below_count_s3;
  logic      [            1:0][ RING_SUM_W-1:0] below_sum_s3;

  ring_ctl_t                                    ctl_s4;
  region_t   [NUM_SECTORS-1:0]                  region_s4;
  logic      [    COUNT_W-1:0]                  below_count_s4;
  logic      [            1:0][ RING_SUM_W-1:0] below_sum_s4;

  // Both banks' thresholds are compared and the epoch picks a result, so the
  // epoch select is not ahead of the compares.
  always_comb begin
    below_count_s3 = '0;
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      raw_s3[sector] = ET_W'(link_pileup_region_s3[sector].ecal)
                     + ET_W'(link_pileup_region_s3[sector].hcal);
      for (int unsigned bank = 0; bank < 2; bank++) begin
        below_bank_s3[bank][sector] = raw_s3[sector] < regs_cfg_bank[bank].seed_threshold;
      end
      below_s3[sector] = below_bank_s3[link_ring_ctl_s3.xing.epoch][sector];
      below_et_s3[sector] = below_s3[sector] ? RING_SUM_W'(raw_s3[sector]) : '0;
      below_count_s3 = below_count_s3 + COUNT_W'(below_s3[sector]);
    end
  end

  pjt_pileup_carry_save #(
      .OPERANDS(NUM_SECTORS),
      .WIDTH   (RING_SUM_W)
  ) u_below_sum (
      .operand(below_et_s3),
      .vector (below_sum_s3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s4 <= '0;
    end else begin
      ctl_s4 <= link_ring_ctl_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (link_ring_ctl_s3.valid) begin
      region_s4      <= link_pileup_region_s3;
      below_count_s4 <= below_count_s3;
      below_sum_s4   <= below_sum_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: reciprocal lookup and partial products
  // ---------------------------------------------------------------------------
  // The sum stays in carry-save form, so both of its vectors are multiplied
  // and the product is left as a carry-save pair for the next stage.
  logic      [         RECIP_W-1:0]                recip_s4;
  logic      [PRODUCT_OPERANDS-1:0][PRODUCT_W-1:0] product_row_s4;
  logic      [                 1:0][PRODUCT_W-1:0] product_s4;

  ring_ctl_t                                       ctl_s5;
  region_t   [     NUM_SECTORS-1:0]                region_s5;
  logic      [                 1:0][PRODUCT_W-1:0] product_s5;

  assign recip_s4 = RECIP_TABLE[below_count_s4];

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < RECIP_W; bit_index++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        product_row_s4[2*bit_index+half] =
            recip_s4[bit_index] ? PRODUCT_W'(below_sum_s4[half]) << bit_index : '0;
      end
    end
    product_row_s4[PRODUCT_OPERANDS-1] = ROUNDING;
  end

  pjt_pileup_carry_save #(
      .OPERANDS(PRODUCT_OPERANDS),
      .WIDTH   (PRODUCT_W)
  ) u_product (
      .operand(product_row_s4),
      .vector (product_s4)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s5 <= '0;
    end else begin
      ctl_s5 <= ctl_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s4.valid) begin
      region_s5  <= region_s4;
      product_s5 <= product_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: mean
  // ---------------------------------------------------------------------------
  // Bits of the product outside the mean are zero or below the rounding
  // point. The checker reads the upper ones.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [  PRODUCT_W-1:0] product_total_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [       ET_W-1:0] mean_s5;

  ring_ctl_t                   ctl_s6;
  region_t   [NUM_SECTORS-1:0] region_s6;
  logic      [       ET_W-1:0] mean_s6;

  assign product_total_s5 = product_s5[0] + product_s5[1];
  assign mean_s5 = product_total_s5[RECIP_FRAC+:ET_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s6 <= '0;
    end else begin
      ctl_s6 <= ctl_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s5.valid) begin
      region_s6 <= region_s5;
      mean_s6   <= mean_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: subtraction and channel split
  // ---------------------------------------------------------------------------
  logic    [NUM_SECTORS-1:0][ET_W-1:0] raw_s6;
  logic    [NUM_SECTORS-1:0][ET_W-1:0] et_s6;
  logic    [NUM_SECTORS-1:0][ET_W-1:0] deficit_s6;
  region_t [NUM_SECTORS-1:0]           split_s6;

  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      raw_s6[sector] = ET_W'(region_s6[sector].ecal) + ET_W'(region_s6[sector].hcal);
      et_s6[sector]  = (raw_s6[sector] > mean_s6) ? raw_s6[sector] - mean_s6 : '0;

      // ECAL first, the remainder of the mean comes off HCAL
      if (ET_W'(region_s6[sector].ecal) > mean_s6) begin
        split_s6[sector].ecal = CHAN_W'(ET_W'(region_s6[sector].ecal) - mean_s6);
        deficit_s6[sector] = '0;
      end else begin
        split_s6[sector].ecal = '0;
        deficit_s6[sector] = mean_s6 - ET_W'(region_s6[sector].ecal);
      end

      if (ET_W'(region_s6[sector].hcal) > deficit_s6[sector]) begin
        split_s6[sector].hcal = CHAN_W'(ET_W'(region_s6[sector].hcal) - deficit_s6[sector]);
      end else begin
        split_s6[sector].hcal = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pileup_window_ctl_s7 <= '0;
    end else begin
      pileup_window_ctl_s7 <= ctl_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s6.valid) begin
      pileup_window_et_s7  <= et_s6;
      pileup_map_region_s7 <= split_s6;
    end
  end

endmodule
