// =============================================================================
// pjt_link_timer.sv : crossing timer, orbit markers and buffer read control
// =============================================================================
module pjt_link_timer
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS     = RINGS,
    parameter int unsigned ALIGN_DELAY_W = DELAY_W,
    parameter int unsigned BUFFER_ADDR_W = $clog2(BUFFER_SLOTS * NUM_RINGS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              orbit_marker,
    input  logic          [ALIGN_DELAY_W-1:0] regs_link_align_delay,
    input  logic                              regs_link_resync,
    input  logic                              regs_link_apply_block,
    output logic                              timer_rx_read_enable,
    output logic          [BUFFER_ADDR_W-1:0] timer_rx_read_addr,
    output logic                              timer_read_tag_capture,
    output logic          [       SLOT_W-1:0] timer_read_slot,
    output ring_ctl_t                         timer_read_ctl_s3,
    output timer_status_t                     link_regs_status,
    output logic                              link_regs_apply,
    output logic                              link_regs_apply_epoch,
    output logic                              link_regs_orbit_error
);

  localparam logic [RING_W-1:0] RING_LAST = RING_W'(NUM_RINGS - 1);
  localparam int unsigned DRAIN_CYCLES = 80;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam logic [BC_W-1:0] ORBIT_MIN_CROSSINGS = BC_W'(8);

  // ---------------------------------------------------------------------------
  // Marker register and drain
  // ---------------------------------------------------------------------------
  logic               marker_q;
  logic [DRAIN_W-1:0] drain_count_q;
  logic               draining;

  // The resync pulse arrives in the first drain cycle, so it blocks a marker
  // at the pins in that cycle directly.
  assign draining = regs_link_resync || (drain_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q      <= 1'b0;
      drain_count_q <= '0;
    end else begin
      marker_q <= orbit_marker && !draining;
      if (regs_link_resync) begin
        drain_count_q <= DRAIN_W'(DRAIN_CYCLES - 1);
      end else if (drain_count_q != '0) begin
        drain_count_q <= drain_count_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Marker decode
  // ---------------------------------------------------------------------------
  logic               run_q;
  logic               lock_pending_q;
  logic               accept_pending_q;
  logic [ALIGN_DELAY_W-1:0] pending_count_q;
  logic [ALIGN_DELAY_W-1:0] delay_q;
  logic [ RING_W-1:0] ahead_ring_q;
  logic [   BC_W-1:0] ahead_bc_q;

  logic               timer_active;
  logic               ahead_ready;
  logic               marker_lock;
  logic               marker_accept;
  logic               marker_error;
  logic               lock_now;
  logic               accept_now;
  logic               pending_due;
  logic               lock_due;
  logic               accept_due;

  // The ahead counter runs the alignment delay ahead of the read side, so a
  // marker is checked against the crossing that it names.
  assign timer_active = run_q || lock_pending_q;
  assign ahead_ready = (ahead_ring_q == '0) && (ahead_bc_q[SLOT_W-1:0] == '0) &&
      (ahead_bc_q >= ORBIT_MIN_CROSSINGS) && !lock_pending_q && !accept_pending_q;

  // A marker in the cycle of the resync write arrives here with the resync
  // pulse. It is dropped without an orbit error, as the markers of the drain.
  assign marker_lock = marker_q && !timer_active;
  assign marker_accept = marker_q && timer_active && ahead_ready;
  assign marker_error = marker_q && timer_active && !ahead_ready && !regs_link_resync;
  assign lock_now = marker_lock && (regs_link_align_delay == '0);
  assign accept_now = marker_accept && (delay_q == '0);

  assign pending_due = pending_count_q == '0;
  assign lock_due = lock_pending_q && pending_due;
  assign accept_due = accept_pending_q && pending_due;

  // ---------------------------------------------------------------------------
  // Crossing start
  // ---------------------------------------------------------------------------
  logic  [RING_W-1:0] ring_q;
  logic               continue_q;
  xing_t              xing_q;

  logic               lock_start;
  logic               orbit_start;
  logic               crossing_start;
  logic               crossing_apply;
  logic               read_valid;
  logic               read_last;
  xing_t              start_xing;
  xing_t              read_xing;
  logic               run_d;

  // A resync pulse cancels a crossing due in its own cycle. An accepted
  // marker always lands on a crossing that the running timer starts anyway.
  assign lock_start = lock_now || lock_due;
  assign orbit_start = lock_start || accept_now || accept_due;
  assign crossing_start = ((run_q && (ring_q == '0)) || lock_start) && !regs_link_resync;
  assign crossing_apply = crossing_start && orbit_start && !regs_link_apply_block;

  assign start_xing.bc = orbit_start ? '0 : xing_q.bc + 1'b1;
  assign start_xing.orbit_start = orbit_start;
  assign start_xing.epoch = xing_q.epoch ^ crossing_apply;

  assign read_valid = crossing_start || continue_q;
  assign read_last = continue_q && (ring_q == RING_LAST);
  assign read_xing = crossing_start ? start_xing : xing_q;

  always_comb begin
    run_d = run_q;
    if (regs_link_resync) begin
      run_d = 1'b0;
    end else if (lock_start) begin
      run_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      ring_q     <= '0;
      continue_q <= 1'b0;
      xing_q     <= '0;
    end else begin
      run_q <= run_d;
      if (read_valid) begin
        ring_q     <= (ring_q == RING_LAST) ? '0 : ring_q + 1'b1;
        continue_q <= ring_q != RING_LAST;
      end
      if (crossing_start) begin
        xing_q <= start_xing;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending marker and ahead counter
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_pending_q   <= 1'b0;
      accept_pending_q <= 1'b0;
      pending_count_q  <= '0;
      delay_q          <= '0;
      ahead_ring_q     <= '0;
      ahead_bc_q       <= '0;
    end else if (regs_link_resync) begin
      lock_pending_q   <= 1'b0;
      accept_pending_q <= 1'b0;
    end else begin
      if (marker_lock) begin
        delay_q      <= regs_link_align_delay;
        ahead_ring_q <= RING_W'(1);
        ahead_bc_q   <= '0;
      end else if (timer_active) begin
        ahead_ring_q <= (ahead_ring_q == RING_LAST) ? '0 : ahead_ring_q + 1'b1;
        if (marker_accept) begin
          ahead_bc_q <= '0;
        end else if (ahead_ring_q == RING_LAST) begin
          ahead_bc_q <= ahead_bc_q + 1'b1;
        end
      end

      if (marker_lock && !lock_now) begin
        lock_pending_q  <= 1'b1;
        pending_count_q <= regs_link_align_delay - 1'b1;
      end else if (marker_accept && !accept_now) begin
        accept_pending_q <= 1'b1;
        pending_count_q  <= delay_q - 1'b1;
      end else if (lock_due || accept_due) begin
        lock_pending_q   <= 1'b0;
        accept_pending_q <= 1'b0;
      end else if (lock_pending_q || accept_pending_q) begin
        pending_count_q <= pending_count_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer read address
  // ---------------------------------------------------------------------------
  logic [       SLOT_W-1:0] read_slot_q;
  logic [BUFFER_ADDR_W-1:0] read_addr_q;
  logic [       SLOT_W-1:0] read_slot_d;
  logic [BUFFER_ADDR_W-1:0] read_addr_d;

  // The address is registered one cycle ahead. An idle timer points at ring 0
  // of slot 0, where a lock with no alignment delay reads in the marker's
  // next cycle.
  always_comb begin
    if (read_valid && (ring_q != RING_LAST)) begin
      read_slot_d = read_slot_q;
      read_addr_d = read_addr_q + 1'b1;
    end else begin
      read_slot_d = run_d ? read_xing.bc[SLOT_W-1:0] + 1'b1 : '0;
      read_addr_d = BUFFER_ADDR_W'(read_slot_d * NUM_RINGS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= '0;
      read_addr_q <= '0;
    end else begin
      read_slot_q <= read_slot_d;
      read_addr_q <= read_addr_d;
    end
  end

  assign timer_rx_read_enable   = read_valid;
  assign timer_rx_read_addr     = read_addr_q;
  assign timer_read_tag_capture = crossing_start || read_last;
  assign timer_read_slot        = read_slot_q;

  // ---------------------------------------------------------------------------
  // Ring control at the buffer read register
  // ---------------------------------------------------------------------------
  ring_ctl_t read_ctl;

  always_comb begin
    read_ctl = '0;
    if (read_valid) begin
      read_ctl.valid = 1'b1;
      read_ctl.first = crossing_start;
      read_ctl.last  = read_last;
      read_ctl.ring  = ring_q;
      read_ctl.xing  = read_xing;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_read_ctl_s3 <= '0;
    end else begin
      timer_read_ctl_s3 <= read_ctl;
    end
  end

  // ---------------------------------------------------------------------------
  // Register file outputs
  // ---------------------------------------------------------------------------
  logic marker_pending_new;

  assign marker_pending_new = (marker_lock && (regs_link_align_delay != '0)) ||
      (marker_accept && (delay_q != '0));

  assign link_regs_status.locked = (run_q || lock_start) && !regs_link_resync;
  assign link_regs_status.draining = draining;
  assign link_regs_status.marker_pending = !regs_link_resync &&
      (((lock_pending_q || accept_pending_q) && !pending_due) || marker_pending_new);
  assign link_regs_status.epoch = xing_q.epoch ^ crossing_apply;

  assign link_regs_apply = crossing_apply;
  assign link_regs_apply_epoch = !xing_q.epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_regs_orbit_error <= 1'b0;
    end else begin
      link_regs_orbit_error <= marker_error;
    end
  end

endmodule
