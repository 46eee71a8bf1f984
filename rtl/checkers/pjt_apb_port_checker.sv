// =============================================================================
// pjt_apb_port_checker.sv : APB4 protocol and access control assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_apb_port_checker
  import pjt_pkg::DATA_W;
#(
    parameter int unsigned ADDR_W      = 12,
    parameter int unsigned LATE_CYCLES = 0
) (
    input logic                clk,
    input logic                rst_n,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [  ADDR_W-1:0] apb_paddr,
    input logic [  DATA_W-1:0] apb_pwdata,
    input logic [DATA_W/8-1:0] apb_pstrb,
    input logic                apb_pready,
    input logic                apb_pslverr,
    input logic                regs_port_hold,
    input logic                regs_port_cancel,
    input logic                regs_port_late,
    input logic                port_regs_start,
    input logic                port_regs_write,
    input logic                access_ready_q,
    input logic                access_error_q
);

  logic apb_access;
  logic apb_setup;
  logic apb_waiting;
  logic request_stable;

  assign apb_access  = apb_psel & apb_penable;
  assign apb_setup   = apb_psel & ~apb_penable;
  assign apb_waiting = apb_access & ~apb_pready;

  // ---------------------------------------------------------------------------
  // Previous-cycle views
  // ---------------------------------------------------------------------------
  logic [  ADDR_W-1:0] paddr_q;
  logic                pwrite_q;
  logic [  DATA_W-1:0] pwdata_q;
  logic [DATA_W/8-1:0] pstrb_q;

  always_ff @(posedge clk) begin
    paddr_q  <= apb_paddr;
    pwrite_q <= apb_pwrite;
    pwdata_q <= apb_pwdata;
    pstrb_q  <= apb_pstrb;
  end

  // A read need not hold PWDATA, so only a write compares it.
  assign request_stable = (apb_paddr == paddr_q) && (apb_pwrite == pwrite_q) &&
      (!pwrite_q || (apb_pwdata == pwdata_q)) && (apb_pstrb == pstrb_q);

  // Two-cycle rules also sample rst_n in their antecedent, because the reset
  // of the design is released at a clock edge, where disable iff sees it high.

  // ---------------------------------------------------------------------------
  // Requester rules relied on
  // ---------------------------------------------------------------------------
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && apb_setup |=> apb_access);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (apb_setup || apb_waiting) |=> request_stable);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && apb_waiting |=> apb_access);

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_access && apb_pready |=> !apb_penable);

  // ---------------------------------------------------------------------------
  // Completer rules
  // ---------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) apb_pready |-> apb_access);

  a_error_with_ready :
  assert property (@(posedge clk) apb_pslverr |-> apb_pready);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready && !apb_pslverr);

  a_first_access_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && apb_setup |=> !apb_pready);

  a_write_completes :
  assert property (@(posedge clk) port_regs_write |-> apb_pready && apb_pwrite && !apb_pslverr);

  // ---------------------------------------------------------------------------
  // Access control
  // ---------------------------------------------------------------------------
  a_start_waits :
  assert property (@(posedge clk) port_regs_start |-> apb_waiting && !regs_port_hold);

  // An access completes in the cycle after it is taken, unless it is a late
  // read or a cancel takes PREADY back.
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && port_regs_start && !(LATE_CYCLES > 0 && regs_port_late) |=> access_ready_q);

  // A cancel is only given for an access without error.
  a_cancel_clean :
  assert property (@(posedge clk) access_ready_q && regs_port_cancel |-> !access_error_q);

  if (LATE_CYCLES > 0) begin : g_late
    a_late_is_read :
    assert property (@(posedge clk) port_regs_start && regs_port_late |-> !apb_pwrite);

    a_late_completes :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && port_regs_start && regs_port_late |-> ##(LATE_CYCLES + 1) access_ready_q);

    a_late_no_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && port_regs_start && regs_port_late |=> !port_regs_start [* LATE_CYCLES]);
  end

endmodule

bind pjt_apb_port pjt_apb_port_checker #(
    .ADDR_W     (ADDR_W),
    .LATE_CYCLES(LATE_CYCLES)
) u_port_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_paddr       (apb_paddr),
    .apb_pwdata      (apb_pwdata),
    .apb_pstrb       (apb_pstrb),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .regs_port_hold  (regs_port_hold),
    .regs_port_cancel(regs_port_cancel),
    .regs_port_late  (regs_port_late),
    .port_regs_start (port_regs_start),
    .port_regs_write (port_regs_write),
    .access_ready_q  (access_ready_q),
    .access_error_q  (access_error_q)
);
