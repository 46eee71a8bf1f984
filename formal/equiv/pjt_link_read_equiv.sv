// =============================================================================
// pjt_link_read_equiv.sv : link read checks against their mutant copy
// =============================================================================
module pjt_link_read_equiv
  import pjt_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                timer_read_tag_capture,
    input logic      [ SLOT_W-1:0]                             timer_read_slot,
    input ring_ctl_t                                           timer_read_ctl_s3,
    input logic      [SECTORS-1:0][      HALF_W-1:0]           rx_read_region_s3,
    input logic      [SECTORS-1:0][BUFFER_SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input logic      [SECTORS-1:0][BUFFER_SLOTS-1:0]           rx_read_tag_valid,
    input logic      [SECTORS-1:0][BUFFER_SLOTS-1:0]           rx_read_good,
    input cfg_bank_t [        1:0]                             regs_cfg_bank
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    region_t [SECTORS-1:0] pileup_region_s3;
    logic                  verdict_valid;
    verdict_t              verdict;
    logic [SECTORS-1:0]    align_error;
  } link_read_ports_t;

  link_read_ports_t original;
  link_read_ports_t mutant;

  pjt_link_read u_original (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_read_tag_capture(timer_read_tag_capture),
      .timer_read_slot       (timer_read_slot),
      .timer_read_ctl_s3     (timer_read_ctl_s3),
      .rx_read_region_s3     (rx_read_region_s3),
      .rx_read_tag           (rx_read_tag),
      .rx_read_tag_valid     (rx_read_tag_valid),
      .rx_read_good          (rx_read_good),
      .regs_cfg_bank         (regs_cfg_bank),
      .link_pileup_region_s3 (original.pileup_region_s3),
      .link_out_verdict_valid(original.verdict_valid),
      .link_out_verdict      (original.verdict),
      .link_regs_align_error (original.align_error)
  );

  pjt_link_read_mutant u_mutant (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_read_tag_capture(timer_read_tag_capture),
      .timer_read_slot       (timer_read_slot),
      .timer_read_ctl_s3     (timer_read_ctl_s3),
      .rx_read_region_s3     (rx_read_region_s3),
      .rx_read_tag           (rx_read_tag),
      .rx_read_tag_valid     (rx_read_tag_valid),
      .rx_read_good          (rx_read_good),
      .regs_cfg_bank         (regs_cfg_bank),
      .link_pileup_region_s3 (mutant.pileup_region_s3),
      .link_out_verdict_valid(mutant.verdict_valid),
      .link_out_verdict      (mutant.verdict),
      .link_regs_align_error (mutant.align_error)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) rst_n == !initial_q);

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) original == mutant);

endmodule
