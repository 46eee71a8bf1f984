// =============================================================================
// pjt_input_timer.sv : crossing timer of the frame inputs with drain flush
// =============================================================================
module pjt_input_timer
  import pjt_pkg::BUFFER_SLOTS;
  import pjt_pkg::SLOT_W;
  import pjt_pkg::ring_ctl_t;
  import pjt_pkg::timer_status_t;
#(
    parameter int unsigned CROSSING_CLOCKS = 14,
    parameter int unsigned ALIGN_DELAY_W   = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              orbit_marker,
    input  logic          [ALIGN_DELAY_W-1:0] regs_input_align_delay,
    input  logic                              regs_input_resync,
    input  logic                              regs_input_apply_block,
    output logic                              timer_rx_flush,
    output logic                              timer_read_tag_capture,
    output logic          [       SLOT_W-1:0] timer_read_slot,
    output ring_ctl_t                         timer_read_ctl_s1,
    output timer_status_t                     input_regs_status,
    output logic                              input_regs_apply,
    output logic                              input_regs_apply_epoch,
    output logic                              input_regs_orbit_error
);

  // ---------------------------------------------------------------------------
  // Crossing timer
  // ---------------------------------------------------------------------------
  localparam int unsigned TIMER_ADDR_W = $clog2(BUFFER_SLOTS * CROSSING_CLOCKS);

  // The timer's buffer address serves the jet processor's ring RAM. The
  // frame inputs select their slot and beat flops directly.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    timer_read_enable;
  logic [TIMER_ADDR_W-1:0] timer_read_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  pjt_link_timer #(
      .NUM_RINGS    (CROSSING_CLOCKS),
      .ALIGN_DELAY_W(ALIGN_DELAY_W),
      .BUFFER_ADDR_W(TIMER_ADDR_W)
  ) u_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .orbit_marker          (orbit_marker),
      .regs_link_align_delay (regs_input_align_delay),
      .regs_link_resync      (regs_input_resync),
      .regs_link_apply_block (regs_input_apply_block),
      .timer_rx_read_enable  (timer_read_enable),
      .timer_rx_read_addr    (timer_read_addr),
      .timer_read_tag_capture(timer_read_tag_capture),
      .timer_read_slot       (timer_read_slot),
      .timer_read_ctl_s3     (timer_read_ctl_s1),
      .link_regs_status      (input_regs_status),
      .link_regs_apply       (input_regs_apply),
      .link_regs_apply_epoch (input_regs_apply_epoch),
      .link_regs_orbit_error (input_regs_orbit_error)
  );

  // ---------------------------------------------------------------------------
  // Drain flush
  // ---------------------------------------------------------------------------
  // Every slot tag and flag of the receivers is cleared in the cycle after the
  // last drain cycle. A resync inside a drain restarts it, so only its end
  // flushes.
  logic draining_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
    end else begin
      draining_q <= input_regs_status.draining;
    end
  end

  assign timer_rx_flush = draining_q && !input_regs_status.draining;

endmodule
