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
    parameter int unsigned BUFFER_ADDR_W = $clog2(BUFFER_SLOTS * NUM_RINGS)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     regs_link_resync,
    input logic                     marker_lock,
    input logic                     marker_accept,
    input logic                     lock_pending_q,
    input logic                     accept_pending_q,
    input logic [      DELAY_W-1:0] pending_count_q,
    input logic [      DELAY_W-1:0] delay_q,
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

endmodule

bind pjt_link_timer pjt_link_timer_checker #(
    .NUM_RINGS    (NUM_RINGS),
    .BUFFER_ADDR_W(BUFFER_ADDR_W)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_link_resync  (regs_link_resync),
    .marker_lock       (marker_lock),
    .marker_accept     (marker_accept),
    .lock_pending_q    (lock_pending_q),
    .accept_pending_q  (accept_pending_q),
    .pending_count_q   (pending_count_q),
    .delay_q           (delay_q),
    .run_q             (run_q),
    .continue_q        (continue_q),
    .ring_q            (ring_q),
    .draining          (draining),
    .lock_start        (lock_start),
    .accept_now        (accept_now),
    .accept_due        (accept_due),
    .crossing_start    (crossing_start),
    .crossing_apply    (crossing_apply),
    .orbit_start       (orbit_start),
    .read_valid        (read_valid),
    .start_slot        (start_xing.bc[SLOT_W-1:0]),
    .timer_rx_read_addr(timer_rx_read_addr),
    .timer_read_slot   (timer_read_slot)
);
/* verilator lint_on SYNCASYNCNET */
