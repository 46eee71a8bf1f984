// =============================================================================
// pjt_link_checker.sv : link ring stream, verdict and status assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_link_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        regs_link_resync,
    input cfg_bank_t     [            1:0]                             regs_cfg_bank,
    input ring_ctl_t                                                   link_ring_ctl_s3,
    input region_t       [NUM_SECTORS-1:0]                             link_pileup_region_s3,
    input logic                                                        link_out_verdict_valid,
    input verdict_t                                                    link_out_verdict,
    input timer_status_t                                               link_regs_status,
    input logic                                                        link_regs_apply,
    input logic                                                        link_regs_apply_epoch,
    input logic          [NUM_SECTORS-1:0]                             link_regs_crc_error,
    input logic          [NUM_SECTORS-1:0]                             link_regs_incomplete,
    input logic          [NUM_SECTORS-1:0]                             link_regs_align_error,
    input logic          [NUM_SECTORS-1:0][      HALF_W-1:0]           rx_read_region_s3,
    input logic          [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input logic          [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0]           rx_read_tag_valid
);

  localparam logic [MASK_W-1:0] SECTOR_MASK = MASK_W'((1 << NUM_SECTORS) - 1);
  localparam logic [RING_W-1:0] RING_LAST = RING_W'(NUM_RINGS - 1);

  logic                   ring_first;
  logic                   ring_last;
  logic [NUM_SECTORS-1:0] ring_link_mask;

  assign ring_first = link_ring_ctl_s3.valid && link_ring_ctl_s3.first;
  assign ring_last = link_ring_ctl_s3.valid && link_ring_ctl_s3.last;
  assign ring_link_mask = regs_cfg_bank[link_ring_ctl_s3.xing.epoch].link_mask[NUM_SECTORS-1:0];

  // ---------------------------------------------------------------------------
  // Ring stream
  // ---------------------------------------------------------------------------
  a_first_ring :
  assert property (@(posedge clk) disable iff (!rst_n) ring_first |-> link_ring_ctl_s3.ring == '0)
  else $error("first flag off ring 0");

  a_last_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_ring_ctl_s3.valid |-> link_ring_ctl_s3.last == (link_ring_ctl_s3.ring == RING_LAST))
  else $error("last flag off the last ring");

  a_ring_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_ring_ctl_s3.valid && !link_ring_ctl_s3.last |=>
      link_ring_ctl_s3.valid && !link_ring_ctl_s3.first &&
      link_ring_ctl_s3.ring == $past(
      link_ring_ctl_s3.ring
  ) + 1'b1 && link_ring_ctl_s3.xing == $past(
      link_ring_ctl_s3.xing
  ))
  else $error("gap or context change inside a crossing");

  a_crossings_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_last && link_regs_status.locked |=> ring_first)
  else $error("locked timer left a gap between crossings");

  a_bunch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_last && link_regs_status.locked |=>
      link_ring_ctl_s3.xing.orbit_start ||
      link_ring_ctl_s3.xing.bc == $past(
      link_ring_ctl_s3.xing.bc
  ) + 1'b1)
  else $error("bunch counter skipped inside an orbit");

  a_orbit_start_bc :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_ring_ctl_s3.valid && link_ring_ctl_s3.xing.orbit_start |-> link_ring_ctl_s3.xing.bc == '0)
  else $error("orbit start with a nonzero bunch counter");

  a_start_locked :
  assert property (@(posedge clk) disable iff (!rst_n) ring_first |-> $past(
      link_regs_status.locked
  ))
  else $error("crossing started while unlocked");

  a_no_start_after_resync :
  assert property (@(posedge clk) disable iff (!rst_n) link_regs_status.draining |=> !ring_first)
  else $error("crossing started during a resync drain");

  a_epoch_only_at_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_first && !link_ring_ctl_s3.xing.orbit_start |->
      link_ring_ctl_s3.xing.epoch == $past(
      link_regs_status.epoch, 2
  ))
  else $error("epoch changed without an orbit start");

  a_apply_starts_orbit :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_regs_apply |=> ring_first && link_ring_ctl_s3.xing.orbit_start &&
      link_ring_ctl_s3.xing.epoch == $past(
      link_regs_apply_epoch
  ))
  else $error("apply outside the start of an orbit");

  for (genvar l = 0; l < NUM_SECTORS; l++) begin : g_masked
    a_masked_region_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_ring_ctl_s3.valid && ring_link_mask[l] |-> link_pileup_region_s3[l] == '0)
    else $error("masked link %0d carries region data", l);
  end

  // ---------------------------------------------------------------------------
  // Region zeroing by the ring 0 tag check
  // ---------------------------------------------------------------------------
  logic [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0][BC_W-1:0] read_tag;
  logic [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0]           read_tag_valid;
  logic [     SLOT_W-1:0]                             ring_slot;
  logic [NUM_SECTORS-1:0]                             start_tag_ok;
  logic [NUM_SECTORS-1:0]                             start_tag_ok_q;
  logic [NUM_SECTORS-1:0]                             ring_tag_ok;

  // Ring k of a crossing is read one cycle before it shows on the ring
  // stream, so the tags are delayed by one cycle to line up with ring 0.
  always_ff @(posedge clk) begin
    read_tag       <= rx_read_tag;
    read_tag_valid <= rx_read_tag_valid;
  end

  assign ring_slot = link_ring_ctl_s3.xing.bc[SLOT_W-1:0];

  always_comb begin
    for (int l = 0; l < NUM_SECTORS; l++) begin
      start_tag_ok[l] = read_tag_valid[l][ring_slot] &&
          (read_tag[l][ring_slot] == link_ring_ctl_s3.xing.bc);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_tag_ok_q <= '0;
    end else if (ring_first) begin
      start_tag_ok_q <= start_tag_ok;
    end
  end

  assign ring_tag_ok = ring_first ? start_tag_ok : start_tag_ok_q;

  for (genvar l = 0; l < NUM_SECTORS; l++) begin : g_tag_zero
    a_untagged_region_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_ring_ctl_s3.valid && !ring_tag_ok[l] |-> link_pileup_region_s3[l] == '0)
    else $error("link %0d carries region data without a matching ring 0 tag", l);

    a_tagged_region_passed :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_ring_ctl_s3.valid && ring_tag_ok[l] && !ring_link_mask[l] |->
        link_pileup_region_s3[l] == region_t'(rx_read_region_s3[l]))
    else $error("link %0d region differs from its buffer read", l);
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  a_verdict_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_last |=> link_out_verdict_valid && link_out_verdict.xing == $past(
      link_ring_ctl_s3.xing
  ))
  else $error("crossing without its verdict");

  a_verdict_has_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) link_out_verdict_valid |-> $past(ring_last))
  else $error("verdict without a crossing");

  a_verdict_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_out_verdict_valid |->
      link_out_verdict.empty == |(link_out_verdict.bad_mask & ~link_out_verdict.link_mask))
  else $error("empty flag disagrees with the masks");

  a_verdict_mask_width :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_out_verdict_valid |->
      ((link_out_verdict.bad_mask | link_out_verdict.link_mask) & ~SECTOR_MASK) == '0)
  else $error("mask bit above the last sector");

  a_align_error_is_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
    |link_regs_align_error |-> link_out_verdict_valid &&
      (MASK_W'(link_regs_align_error) & ~link_out_verdict.bad_mask) == '0)
  else $error("alignment error on a good link");

  // ---------------------------------------------------------------------------
  // Error pulses and status
  // ---------------------------------------------------------------------------
  a_frame_pulses_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    (link_regs_crc_error & link_regs_incomplete) == '0)
  else $error("frame both incomplete and with a CRC error");

  a_frame_pulses_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    |(link_regs_crc_error | link_regs_incomplete) |=>
      ((link_regs_crc_error | link_regs_incomplete) & $past(
      link_regs_crc_error | link_regs_incomplete
  )) == '0)
  else $error("two frame pulses of one link in consecutive cycles");

  a_locked_not_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(link_regs_status.locked && link_regs_status.draining))
  else $error("timer locked while draining");

  a_resync_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_link_resync |-> !link_regs_status.locked && !link_regs_status.marker_pending &&
      link_regs_status.draining && !link_regs_apply)
  else $error("resync left the timer running");

  // ---------------------------------------------------------------------------
  // Cover points: error pulses
  // ---------------------------------------------------------------------------
  cov_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) |link_regs_crc_error);

  cov_incomplete_frame :
  cover property (@(posedge clk) disable iff (!rst_n) |link_regs_incomplete);

  cov_align_error :
  cover property (@(posedge clk) disable iff (!rst_n) |link_regs_align_error);

  // ---------------------------------------------------------------------------
  // Cover points: ring 0 tag check
  // ---------------------------------------------------------------------------
  cov_untagged_link_zeroed :
  cover property (@(posedge clk) disable iff (!rst_n)
    ring_first && (~start_tag_ok & ~ring_link_mask) != '0);

  // ---------------------------------------------------------------------------
  // Cover points: verdict
  // ---------------------------------------------------------------------------
  logic [MASK_W-1:0] masked_bad;
  logic [MASK_W-1:0] unmasked_bad;

  assign masked_bad   = link_out_verdict.bad_mask & link_out_verdict.link_mask;
  assign unmasked_bad = link_out_verdict.bad_mask & ~link_out_verdict.link_mask;

  cov_verdict_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
    link_out_verdict_valid && link_out_verdict.bad_mask == '0);

  cov_masked_bad_link :
  cover property (@(posedge clk) disable iff (!rst_n) link_out_verdict_valid && masked_bad != '0);

  cov_bad_only_masked :
  cover property (@(posedge clk) disable iff (!rst_n)
    link_out_verdict_valid && masked_bad != '0 && unmasked_bad == '0);

  cov_bad_only_unmasked :
  cover property (@(posedge clk) disable iff (!rst_n)
    link_out_verdict_valid && masked_bad == '0 && unmasked_bad != '0);

  cov_bad_masked_and_unmasked :
  cover property (@(posedge clk) disable iff (!rst_n)
    link_out_verdict_valid && masked_bad != '0 && unmasked_bad != '0);

endmodule

bind pjt_link pjt_link_checker #(
    .NUM_RINGS  (NUM_RINGS),
    .NUM_SECTORS(NUM_SECTORS)
) u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_link_resync      (regs_link_resync),
    .regs_cfg_bank         (regs_cfg_bank),
    .link_ring_ctl_s3      (link_ring_ctl_s3),
    .link_pileup_region_s3 (link_pileup_region_s3),
    .link_out_verdict_valid(link_out_verdict_valid),
    .link_out_verdict      (link_out_verdict),
    .link_regs_status      (link_regs_status),
    .link_regs_apply       (link_regs_apply),
    .link_regs_apply_epoch (link_regs_apply_epoch),
    .link_regs_crc_error   (link_regs_crc_error),
    .link_regs_incomplete  (link_regs_incomplete),
    .link_regs_align_error (link_regs_align_error),
    .rx_read_region_s3     (rx_read_region_s3),
    .rx_read_tag           (rx_read_tag),
    .rx_read_tag_valid     (rx_read_tag_valid)
);
/* verilator lint_on SYNCASYNCNET */
