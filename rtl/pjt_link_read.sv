// =============================================================================
// pjt_link_read.sv : buffer read checks, link masking and crossing verdict
// =============================================================================
module pjt_link_read
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    timer_read_tag_capture,
    input  logic      [     SLOT_W-1:0]                             timer_read_slot,
    // The checks use the first and last flags, not the ring index
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_ctl_t                                               timer_read_ctl_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NUM_SECTORS-1:0][      HALF_W-1:0]           rx_read_region_s3,
    input  logic      [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input  logic      [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0]           rx_read_tag_valid,
    input  logic      [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0]           rx_read_good,
    input  cfg_bank_t [            1:0]                             regs_cfg_bank,
    output region_t   [NUM_SECTORS-1:0]                             link_pileup_region_s3,
    output logic                                                    link_out_verdict_valid,
    output verdict_t                                                link_out_verdict,
    output logic      [NUM_SECTORS-1:0]                             link_regs_align_error
);

  localparam logic [MASK_W-1:0] SECTOR_MASK = MASK_W'((1 << NUM_SECTORS) - 1);

  // ---------------------------------------------------------------------------
  // Tag read register
  // ---------------------------------------------------------------------------
  logic [NUM_SECTORS-1:0][BC_W-1:0] tag_s3;
  logic [NUM_SECTORS-1:0]           tag_valid_s3;
  logic [NUM_SECTORS-1:0]           good_s3;

  // Tags and good flags are read beside ring 0 and the last ring.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s3       <= '0;
      tag_valid_s3 <= '0;
      good_s3      <= '0;
    end else if (timer_read_tag_capture) begin
      for (int l = 0; l < NUM_SECTORS; l++) begin
        tag_s3[l]       <= rx_read_tag[l][timer_read_slot];
        tag_valid_s3[l] <= rx_read_tag_valid[l][timer_read_slot];
        good_s3[l]      <= rx_read_good[l][timer_read_slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag checks at the first and last ring
  // ---------------------------------------------------------------------------
  logic                   check_first;
  logic                   check_last;
  logic [NUM_SECTORS-1:0] tag_match;
  logic [NUM_SECTORS-1:0] start_match_q;
  logic [NUM_SECTORS-1:0] start_match;
  logic [NUM_SECTORS-1:0] align_error;
  logic [NUM_SECTORS-1:0] link_bad;
  logic [     MASK_W-1:0] verdict_bad_mask;
  logic [     MASK_W-1:0] verdict_link_mask;

  assign check_first = timer_read_ctl_s3.valid && timer_read_ctl_s3.first;
  assign check_last  = timer_read_ctl_s3.valid && timer_read_ctl_s3.last;

  always_comb begin
    for (int l = 0; l < NUM_SECTORS; l++) begin
      tag_match[l] = tag_valid_s3[l] && (tag_s3[l] == timer_read_ctl_s3.xing.bc);
    end
  end

  assign start_match = timer_read_ctl_s3.first ? tag_match : start_match_q;
  assign align_error = ~(start_match & tag_match);
  assign link_bad = align_error | ~good_s3;

  assign verdict_bad_mask = MASK_W'(link_bad) & SECTOR_MASK;
  assign verdict_link_mask = regs_cfg_bank[timer_read_ctl_s3.xing.epoch].link_mask & SECTOR_MASK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_match_q <= '0;
    end else if (check_first) begin
      start_match_q <= tag_match;
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_out_verdict_valid <= 1'b0;
      link_out_verdict       <= '0;
      link_regs_align_error  <= '0;
    end else begin
      link_out_verdict_valid <= check_last;
      link_regs_align_error  <= check_last ? align_error : '0;
      if (check_last) begin
        link_out_verdict.xing      <= timer_read_ctl_s3.xing;
        link_out_verdict.empty     <= |(verdict_bad_mask & ~verdict_link_mask);
        link_out_verdict.bad_mask  <= verdict_bad_mask;
        link_out_verdict.link_mask <= verdict_link_mask;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring 0 tag check ahead of the read register
  // ---------------------------------------------------------------------------
  logic [       BC_W-1:0] next_bc_s3;
  logic [NUM_SECTORS-1:0] next_match_s3;
  logic [NUM_SECTORS-1:0] zero_match_s3;

  // The tag of ring 0 is compared in its capture cycle against both bunch
  // counters the crossing can carry, the successor of the running crossing
  // and 0 for an orbit start, so the zeroing of ring 0 costs only a select
  // behind the read register. A crossing without the orbit-start flag always
  // follows its predecessor back to back, so next_bc_s3 holds its counter.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_bc_s3 <= '0;
    end else if (timer_read_ctl_s3.valid) begin
      next_bc_s3 <= timer_read_ctl_s3.xing.bc + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_match_s3 <= '0;
      zero_match_s3 <= '0;
    end else if (timer_read_tag_capture) begin
      for (int l = 0; l < NUM_SECTORS; l++) begin
        next_match_s3[l] <= rx_read_tag[l][timer_read_slot] == next_bc_s3;
        zero_match_s3[l] <= rx_read_tag[l][timer_read_slot] == '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region zeroing after the buffer read register
  // ---------------------------------------------------------------------------
  logic [     MASK_W-1:0] region_link_mask;
  logic [NUM_SECTORS-1:0] first_ring_match;
  logic [NUM_SECTORS-1:0] region_keep;

  // The bank of a new epoch loads at the end of s(0), so the mask is applied
  // after the read register, where ring 0 appears in s(0) + 1.
  assign region_link_mask = regs_cfg_bank[timer_read_ctl_s3.xing.epoch].link_mask;

  assign first_ring_match = tag_valid_s3 &
      (timer_read_ctl_s3.xing.orbit_start ? zero_match_s3 : next_match_s3);

  // A link keeps its regions only when its tag passed the ring 0 check, so
  // storage that was never written, or holds another crossing, reads as zero.
  assign region_keep = (timer_read_ctl_s3.first ? first_ring_match : start_match_q) &
      ~region_link_mask[NUM_SECTORS-1:0];

  always_comb begin
    for (int l = 0; l < NUM_SECTORS; l++) begin
      link_pileup_region_s3[l] = region_keep[l] ? region_t'(rx_read_region_s3[l]) : '0;
    end
  end

endmodule
