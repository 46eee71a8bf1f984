// =============================================================================
// pjt_link.sv : sector link receivers, crossing timer and verdict
// =============================================================================
module pjt_link
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic          [NUM_SECTORS-1:0]             link_valid,
    input  logic          [NUM_SECTORS-1:0][LINK_W-1:0] link_data,
    input  logic                                        orbit_marker,
    input  logic          [    DELAY_W-1:0]             regs_link_align_delay,
    input  logic                                        regs_link_resync,
    input  logic                                        regs_link_apply_block,
    input  cfg_bank_t     [            1:0]             regs_cfg_bank,
    output ring_ctl_t                                   link_ring_ctl_s3,
    output region_t       [NUM_SECTORS-1:0]             link_pileup_region_s3,
    output logic                                        link_out_verdict_valid,
    output verdict_t                                    link_out_verdict,
    output timer_status_t                               link_regs_status,
    output logic                                        link_regs_apply,
    output logic                                        link_regs_apply_epoch,
    output logic          [NUM_SECTORS-1:0]             link_regs_crc_error,
    output logic          [NUM_SECTORS-1:0]             link_regs_incomplete,
    output logic          [NUM_SECTORS-1:0]             link_regs_align_error,
    output logic                                        link_regs_orbit_error
);

  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_SLOTS * NUM_RINGS);

  if (NUM_RINGS < 2 || NUM_RINGS > (1 << RING_W)) begin : g_bad_rings
    $error("pjt_link: NUM_RINGS %0d outside 2 to %0d", NUM_RINGS, 1 << RING_W);
  end
  if (NUM_SECTORS < 1 || NUM_SECTORS > MASK_W) begin : g_bad_sectors
    $error("pjt_link: NUM_SECTORS %0d outside 1 to %0d", NUM_SECTORS, MASK_W);
  end

  // ---------------------------------------------------------------------------
  // Crossing timer
  // ---------------------------------------------------------------------------
  logic                     timer_rx_read_enable;
  logic [BUFFER_ADDR_W-1:0] timer_rx_read_addr;
  logic                     timer_read_tag_capture;
  logic [       SLOT_W-1:0] timer_read_slot;

  pjt_link_timer #(
      .NUM_RINGS    (NUM_RINGS),
      .BUFFER_ADDR_W(BUFFER_ADDR_W)
  ) u_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .orbit_marker          (orbit_marker),
      .regs_link_align_delay (regs_link_align_delay),
      .regs_link_resync      (regs_link_resync),
      .regs_link_apply_block (regs_link_apply_block),
      .timer_rx_read_enable  (timer_rx_read_enable),
      .timer_rx_read_addr    (timer_rx_read_addr),
      .timer_read_tag_capture(timer_read_tag_capture),
      .timer_read_slot       (timer_read_slot),
      .timer_read_ctl_s3     (link_ring_ctl_s3),
      .link_regs_status      (link_regs_status),
      .link_regs_apply       (link_regs_apply),
      .link_regs_apply_epoch (link_regs_apply_epoch),
      .link_regs_orbit_error (link_regs_orbit_error)
  );

  // ---------------------------------------------------------------------------
  // Receivers
  // ---------------------------------------------------------------------------
  logic [NUM_SECTORS-1:0][      HALF_W-1:0]           rx_read_region_s3;
  logic [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0][BC_W-1:0] rx_read_tag;
  logic [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0]           rx_read_tag_valid;
  logic [NUM_SECTORS-1:0][BUFFER_SLOTS-1:0]           rx_read_good;

  for (genvar l = 0; l < NUM_SECTORS; l++) begin : g_rx
    pjt_link_rx #(
        .NUM_RINGS    (NUM_RINGS),
        .BUFFER_ADDR_W(BUFFER_ADDR_W)
    ) u_rx (
        .clk                 (clk),
        .rst_n               (rst_n),
        .link_valid          (link_valid[l]),
        .link_data           (link_data[l]),
        .timer_rx_read_enable(timer_rx_read_enable),
        .timer_rx_read_addr  (timer_rx_read_addr),
        .rx_read_region_s3   (rx_read_region_s3[l]),
        .rx_read_tag         (rx_read_tag[l]),
        .rx_read_tag_valid   (rx_read_tag_valid[l]),
        .rx_read_good        (rx_read_good[l]),
        .rx_regs_crc_error   (link_regs_crc_error[l]),
        .rx_regs_incomplete  (link_regs_incomplete[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Read checks and verdict
  // ---------------------------------------------------------------------------
  pjt_link_read #(
      .NUM_SECTORS(NUM_SECTORS)
  ) u_read (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_read_tag_capture(timer_read_tag_capture),
      .timer_read_slot       (timer_read_slot),
      .timer_read_ctl_s3     (link_ring_ctl_s3),
      .rx_read_region_s3     (rx_read_region_s3),
      .rx_read_tag           (rx_read_tag),
      .rx_read_tag_valid     (rx_read_tag_valid),
      .rx_read_good          (rx_read_good),
      .regs_cfg_bank         (regs_cfg_bank),
      .link_pileup_region_s3 (link_pileup_region_s3),
      .link_out_verdict_valid(link_out_verdict_valid),
      .link_out_verdict      (link_out_verdict),
      .link_regs_align_error (link_regs_align_error)
  );

endmodule
