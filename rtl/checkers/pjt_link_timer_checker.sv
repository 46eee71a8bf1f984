// =============================================================================
// pjt_link_timer_checker.sv : crossing timer and marker assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_link_timer_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS     = RINGS,
    parameter int unsigned ALIGN_DELAY_W = DELAY_W,
    parameter int unsigned BUFFER_ADDR_W = $clog2(BUFFER_SLOTS * NUM_RINGS)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     regs_link_resync,
    input logic                     regs_link_apply_block,
    input logic [ALIGN_DELAY_W-1:0] regs_link_align_delay,
    input logic                     orbit_marker,
    input logic                     marker_q,
    input logic                     marker_error,
    input logic [       RING_W-1:0] ahead_ring_q,
    input logic [         BC_W-1:0] ahead_bc_q,
    input logic                     drain_active,
    input logic                     marker_lock,
    input logic                     marker_accept,
    input logic                     lock_pending_q,
    input logic                     accept_pending_q,
    input logic [ALIGN_DELAY_W-1:0] pending_count_q,
    input logic [ALIGN_DELAY_W-1:0] delay_q,
    input logic                     run_q,
    input logic                     continue_q,
    input logic [       RING_W-1:0] ring_q,
    input logic                     draining,
    input logic                     lock_start,
    input logic                     accept_now,
    input logic                     accept_due,
    input logic                     crossing_start,
    input logic                     crossing_apply,
    input logic                     orbit_start,
    input logic                     read_valid,
    input logic [       SLOT_W-1:0] start_slot,
    input logic [BUFFER_ADDR_W-1:0] timer_rx_read_addr,
    input logic [       SLOT_W-1:0] timer_read_slot
);

  // ---------------------------------------------------------------------------
  // Pending marker
  // ---------------------------------------------------------------------------
  a_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !(lock_pending_q && accept_pending_q))
  else $error("lock and accepted marker pending together");

  a_accept_none_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    marker_accept |-> !lock_pending_q && !accept_pending_q)
  else $error("marker accepted while another is pending");

  a_lock_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    marker_lock |-> !run_q && !lock_pending_q && !accept_pending_q)
  else $error("marker locked a running timer");

  a_pending_within_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_pending_q || accept_pending_q |-> pending_count_q < delay_q)
  else $error("pending marker beyond the alignment delay");

  // ---------------------------------------------------------------------------
  // Crossing start
  // ---------------------------------------------------------------------------
  a_accept_on_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (accept_now || accept_due) && !regs_link_resync |->
      run_q && ring_q == '0 && timer_read_slot == '0)
  else $error("accepted marker off a crossing start of slot 0");

  a_lock_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_start |-> !run_q && !continue_q && ring_q == '0 &&
      timer_rx_read_addr == '0 && timer_read_slot == '0)
  else $error("lock start while a crossing is read");

  a_start_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_start |-> timer_read_slot == start_slot)
  else $error("crossing read from the wrong slot");

  a_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> timer_rx_read_addr ==
      BUFFER_ADDR_W'(timer_read_slot * NUM_RINGS) + BUFFER_ADDR_W'(ring_q))
  else $error("read address off slot and ring");

  a_run_reads :
  assert property (@(posedge clk) disable iff (!rst_n) run_q && !regs_link_resync |-> read_valid)
  else $error("running timer skipped a read");

  a_no_start_draining :
  assert property (@(posedge clk) disable iff (!rst_n) crossing_start |-> !draining)
  else $error("crossing started while draining");

  a_apply_at_orbit_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_apply |-> crossing_start && orbit_start)
  else $error("apply outside an orbit start");

  // ---------------------------------------------------------------------------
  // Cover points: markers
  // ---------------------------------------------------------------------------
  localparam logic [BC_W-1:0] ORBIT_MIN_CROSSINGS = BC_W'(8);

  logic ahead_on_start;

  assign ahead_on_start = ahead_ring_q == '0;

  cov_marker_lock :
  cover property (@(posedge clk) disable iff (!rst_n) marker_lock && !regs_link_resync);

  cov_lock_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    marker_lock && !regs_link_resync && regs_link_align_delay != '0);

  cov_marker_accept :
  cover property (@(posedge clk) disable iff (!rst_n) marker_accept && !regs_link_resync);

  cov_accept_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
    marker_accept && !regs_link_resync && delay_q != '0);

  cov_marker_while_draining :
  cover property (@(posedge clk) disable iff (!rst_n) orbit_marker && drain_active);

  // ---------------------------------------------------------------------------
  // Cover points: orbit error reasons
  // ---------------------------------------------------------------------------
  cov_orbit_error_off_phase :
  cover property (@(posedge clk) disable iff (!rst_n) marker_error && !ahead_on_start);

  cov_orbit_error_not_multiple_of_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
    marker_error && ahead_on_start && ahead_bc_q[SLOT_W-1:0] != '0);

  cov_orbit_error_short_orbit :
  cover property (@(posedge clk) disable iff (!rst_n)
    marker_error && ahead_on_start && ahead_bc_q[SLOT_W-1:0] == '0 &&
      ahead_bc_q < ORBIT_MIN_CROSSINGS);

  cov_orbit_error_lock_pending :
  cover property (@(posedge clk) disable iff (!rst_n) marker_error && lock_pending_q);

  cov_orbit_error_accept_pending :
  cover property (@(posedge clk) disable iff (!rst_n) marker_error && accept_pending_q);

  // ---------------------------------------------------------------------------
  // Cover points: resync and apply
  // ---------------------------------------------------------------------------
  cov_resync_unlocked :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_link_resync && !run_q && !lock_pending_q && !drain_active);

  cov_resync_lock_pending :
  cover property (@(posedge clk) disable iff (!rst_n) regs_link_resync && lock_pending_q);

  cov_resync_locked :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_link_resync && run_q && !accept_pending_q);

  cov_resync_accept_pending :
  cover property (@(posedge clk) disable iff (!rst_n) regs_link_resync && accept_pending_q);

  cov_resync_mid_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) regs_link_resync && continue_q);

  cov_resync_draining :
  cover property (@(posedge clk) disable iff (!rst_n) regs_link_resync && drain_active);

  cov_resync_meets_marker :
  cover property (@(posedge clk) disable iff (!rst_n) regs_link_resync && marker_q);

  cov_apply :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_apply);

  cov_apply_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_start && orbit_start && regs_link_apply_block);

  // ---------------------------------------------------------------------------
  // Alignment delay taken at lock
  // ---------------------------------------------------------------------------
  covergroup cg_align_delay;
    cp_delay: coverpoint regs_link_align_delay {
      bins zero = {0}; bins low = {[1 : 31]}; bins high = {[32 : 62]}; bins maximum = {63};
    }
  endgroup

  cg_align_delay align_delay_cover = new();

  always_ff @(posedge clk) begin
    if (rst_n && marker_lock && !regs_link_resync) begin
      align_delay_cover.sample();
    end
  end

endmodule

bind pjt_link_timer pjt_link_timer_checker #(
    .NUM_RINGS    (NUM_RINGS),
    .ALIGN_DELAY_W(ALIGN_DELAY_W),
    .BUFFER_ADDR_W(BUFFER_ADDR_W)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_link_resync     (regs_link_resync),
    .regs_link_apply_block(regs_link_apply_block),
    .regs_link_align_delay(regs_link_align_delay),
    .orbit_marker         (orbit_marker),
    .marker_q             (marker_q),
    .marker_error         (marker_error),
    .ahead_ring_q         (ahead_ring_q),
    .ahead_bc_q           (ahead_bc_q),
    .drain_active         (drain_count_q != '0),
    .marker_lock          (marker_lock),
    .marker_accept        (marker_accept),
    .lock_pending_q       (lock_pending_q),
    .accept_pending_q     (accept_pending_q),
    .pending_count_q      (pending_count_q),
    .delay_q              (delay_q),
    .run_q                (run_q),
    .continue_q           (continue_q),
    .ring_q               (ring_q),
    .draining             (draining),
    .lock_start           (lock_start),
    .accept_now           (accept_now),
    .accept_due           (accept_due),
    .crossing_start       (crossing_start),
    .crossing_apply       (crossing_apply),
    .orbit_start          (orbit_start),
    .read_valid           (read_valid),
    .start_slot           (start_xing.bc[SLOT_W-1:0]),
    .timer_rx_read_addr   (timer_rx_read_addr),
    .timer_read_slot      (timer_read_slot)
);
/* verilator lint_on SYNCASYNCNET */
