// =============================================================================
// pjt_pf_regs_checker.sv : correlator bus refusal, bank and counter assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_pf_regs_checker
  import pjt_pkg::DATA_W;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO      = 2,
    parameter int unsigned NUM_TRACK     = 2,
    parameter int unsigned REFUSALS      = 8,
    parameter int unsigned ERROR_COUNT_W = 16,
    parameter int unsigned EVENT_COUNT_W = 32
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             apb_psel,
    input logic                                             apb_penable,
    input logic                                             apb_pwrite,
    input logic     [        DATA_W-1:0]                    apb_prdata,
    input logic                                             apb_pready,
    input logic                                             apb_pslverr,
    input logic                                             input_regs_apply,
    input logic                                             input_regs_apply_epoch,
    input logic                                             input_regs_orbit_error,
    input logic     [      NUM_CALO-1:0]                    input_regs_calo_framing_error,
    input logic     [      NUM_CALO-1:0]                    input_regs_calo_align_error,
    input logic     [      NUM_CALO-1:0]                    input_regs_calo_upstream_empty,
    input logic     [     NUM_TRACK-1:0]                    input_regs_track_framing_error,
    input logic     [     NUM_TRACK-1:0]                    input_regs_track_crc_error,
    input logic     [     NUM_TRACK-1:0]                    input_regs_track_align_error,
    input logic                                             out_regs_frame,
    input logic                                             out_regs_empty,
    input logic                                             out_regs_no_vertex,
    input logic                                             out_regs_overflow,
    input logic     [PILEUP_COUNT_W-1:0]                    out_regs_pileup_count,
    input logic                                             regs_input_resync,
    input pf_bank_t [               1:0]                    regs_bank,
    input pf_bank_t                                         shadow,
    input logic                                             bus_mapped,
    input logic                                             bus_read_only,
    input logic     [      REFUSALS-1:0]                    bus_refusal,
    input logic                                             counter_clear_q,
    input logic     [      NUM_CALO-1:0]                    calo_framing_sticky,
    input logic     [      NUM_CALO-1:0]                    calo_align_sticky,
    input logic     [      NUM_CALO-1:0]                    calo_upstream_sticky,
    input logic     [     NUM_TRACK-1:0]                    track_framing_sticky,
    input logic     [     NUM_TRACK-1:0]                    track_crc_sticky,
    input logic     [     NUM_TRACK-1:0]                    track_align_sticky,
    input logic     [      NUM_CALO-1:0]                    calo_framing_sticky_clear,
    input logic     [      NUM_CALO-1:0]                    calo_align_sticky_clear,
    input logic     [      NUM_CALO-1:0]                    calo_upstream_sticky_clear,
    input logic     [     NUM_TRACK-1:0]                    track_framing_sticky_clear,
    input logic     [     NUM_TRACK-1:0]                    track_crc_sticky_clear,
    input logic     [     NUM_TRACK-1:0]                    track_align_sticky_clear,
    input logic     [      NUM_CALO-1:0][ERROR_COUNT_W-1:0] calo_framing_count,
    input logic     [      NUM_CALO-1:0][ERROR_COUNT_W-1:0] calo_align_count,
    input logic     [      NUM_CALO-1:0][ERROR_COUNT_W-1:0] calo_upstream_count,
    input logic     [     NUM_TRACK-1:0][ERROR_COUNT_W-1:0] track_framing_count,
    input logic     [     NUM_TRACK-1:0][ERROR_COUNT_W-1:0] track_crc_count,
    input logic     [     NUM_TRACK-1:0][ERROR_COUNT_W-1:0] track_align_count,
    input logic     [ EVENT_COUNT_W-1:0]                    crossing_count,
    input logic     [ EVENT_COUNT_W-1:0]                    empty_count,
    input logic     [ ERROR_COUNT_W-1:0]                    orbit_error_count,
    input logic     [ EVENT_COUNT_W-1:0]                    no_vertex_count,
    input logic     [ EVENT_COUNT_W-1:0]                    overflow_count,
    input logic     [ EVENT_COUNT_W-1:0]                    pileup_count
);

  localparam int unsigned STICKY_W = 3 * NUM_CALO + 3 * NUM_TRACK;
  localparam int unsigned EVENT_COUNTERS = 5;
  localparam int unsigned ERROR_COUNTERS = 1 + 3 * NUM_CALO + 3 * NUM_TRACK;

  logic apb_access;
  logic apb_setup;
  logic apb_waiting;
  logic write_done;

  assign apb_access  = apb_psel & apb_penable;
  assign apb_setup   = apb_psel & ~apb_penable;
  assign apb_waiting = apb_access & ~apb_pready;
  assign write_done  = apb_pready & apb_pwrite & ~apb_pslverr;

  // ---------------------------------------------------------------------------
  // Counter and sticky views
  // ---------------------------------------------------------------------------
  logic [EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] event_counts;
  logic [EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] event_steps;
  logic [ERROR_COUNTERS-1:0][ERROR_COUNT_W-1:0] error_counts;
  logic [ERROR_COUNTERS-1:0]                    error_steps;
  logic [      STICKY_W-1:0]                    sticky;
  logic [      STICKY_W-1:0]                    sticky_clear;
  logic [      STICKY_W-1:0]                    sticky_set;

  assign event_counts = {
    pileup_count, overflow_count, no_vertex_count, empty_count, crossing_count
  };
  assign event_steps = {
    EVENT_COUNT_W'(out_regs_frame ? out_regs_pileup_count : '0),
    EVENT_COUNT_W'(out_regs_overflow),
    EVENT_COUNT_W'(out_regs_no_vertex),
    EVENT_COUNT_W'(out_regs_empty),
    EVENT_COUNT_W'(out_regs_frame)
  };
  assign error_counts = {
    track_align_count,
    track_crc_count,
    track_framing_count,
    calo_upstream_count,
    calo_align_count,
    calo_framing_count,
    orbit_error_count
  };
  assign error_steps = {
    input_regs_track_align_error,
    input_regs_track_crc_error,
    input_regs_track_framing_error,
    input_regs_calo_upstream_empty,
    input_regs_calo_align_error,
    input_regs_calo_framing_error,
    input_regs_orbit_error
  };
  assign sticky = {
    track_align_sticky,
    track_crc_sticky,
    track_framing_sticky,
    calo_upstream_sticky,
    calo_align_sticky,
    calo_framing_sticky
  };
  assign sticky_clear = {
    track_align_sticky_clear,
    track_crc_sticky_clear,
    track_framing_sticky_clear,
    calo_upstream_sticky_clear,
    calo_align_sticky_clear,
    calo_framing_sticky_clear
  };
  assign sticky_set = {
    input_regs_track_align_error,
    input_regs_track_crc_error,
    input_regs_track_framing_error,
    input_regs_calo_upstream_empty,
    input_regs_calo_align_error,
    input_regs_calo_framing_error
  };

  // ---------------------------------------------------------------------------
  // Previous-cycle views
  // ---------------------------------------------------------------------------
  pf_bank_t [               1:0]                    bank_q;
  pf_bank_t                                         shadow_q;
  logic     [EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] event_counts_q;
  logic     [EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] event_steps_q;
  logic     [ERROR_COUNTERS-1:0][ERROR_COUNT_W-1:0] error_counts_q;
  logic     [ERROR_COUNTERS-1:0]                    error_steps_q;
  logic     [      STICKY_W-1:0]                    sticky_q;
  logic     [      STICKY_W-1:0]                    sticky_clear_q;
  logic     [      STICKY_W-1:0]                    sticky_set_q;

  always_ff @(posedge clk) begin
    bank_q         <= regs_bank;
    shadow_q       <= shadow;
    event_counts_q <= event_counts;
    event_steps_q  <= event_steps;
    error_counts_q <= error_counts;
    error_steps_q  <= error_steps;
    sticky_q       <= sticky;
    sticky_clear_q <= sticky_clear;
    sticky_set_q   <= sticky_set;
  end

  logic [1:0] bank_loaded;
  logic [1:0] bank_stable;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_view
    assign bank_loaded[bank] = input_regs_apply && (input_regs_apply_epoch == bank[0]);
    assign bank_stable[bank] = regs_bank[bank] == bank_q[bank];
  end

  // Two-cycle rules also sample rst_n in their antecedent, because the reset
  // of the design is released at a clock edge, where disable iff sees it high.

  // ---------------------------------------------------------------------------
  // Completer rules
  // ---------------------------------------------------------------------------
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && apb_pready |=> !apb_pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_setup |=> !apb_pready ##1 apb_pready);

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr && !apb_pwrite |-> apb_prdata == '0);

  a_unmapped_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_waiting && !bus_mapped |=> apb_pslverr);

  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_waiting && apb_pwrite && bus_read_only |=> apb_pslverr);

  a_value_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_waiting && (|bus_refusal) |=> apb_pslverr);

  a_refusal_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) |bus_refusal |-> apb_pwrite);

  // ---------------------------------------------------------------------------
  // Shadow, apply and banks
  // ---------------------------------------------------------------------------
  a_shadow_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !write_done |=> shadow == shadow_q);

  a_shadow_limits :
  assert property (@(posedge clk) disable iff (!rst_n) legal(shadow));

  a_shadow_absent_inputs :
  assert property (@(posedge clk) disable iff (!rst_n) absent_clear(shadow));

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_bank_on_apply :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !bank_loaded[bank] |=> bank_stable[bank]);

    a_bank_loads_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && bank_loaded[bank] |=> regs_bank[bank] == shadow_q);

    a_bank_limits :
    assert property (@(posedge clk) disable iff (!rst_n) legal(
        regs_bank[bank]
    ) && absent_clear(
        regs_bank[bank]
    ));
  end

  // ---------------------------------------------------------------------------
  // Pulses, counters and sticky flags
  // ---------------------------------------------------------------------------
  a_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && regs_input_resync |=> !regs_input_resync);

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && counter_clear_q |=> !counter_clear_q);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && counter_clear_q |=> (event_counts == '0) && (error_counts == '0));

  for (genvar index = 0; index < EVENT_COUNTERS; index++) begin : g_event_count
    a_event_count_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !counter_clear_q |=> event_counts[index] >= event_counts_q[index]);

    a_event_count_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !counter_clear_q |=>
        event_counts[index] == saturate(
        event_counts_q[index], event_steps_q[index]
    ));
  end

  for (genvar index = 0; index < ERROR_COUNTERS; index++) begin : g_error_count
    a_error_count_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !counter_clear_q |=> error_counts[index] >= error_counts_q[index]);

    a_error_count_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !counter_clear_q |=> (error_counts[index] == error_counts_q[index] +
        ERROR_COUNT_W'(error_steps_q[index] && !(&error_counts_q[index]))));
  end

  a_sticky_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> sticky == ((sticky_q & ~sticky_clear_q) | sticky_set_q));

  a_sticky_clear_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) |sticky_clear |-> write_done);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_unmapped_write :
  cover property (@(posedge clk) disable iff (!rst_n) apb_waiting && apb_pwrite && !bus_mapped);

  cov_unmapped_read :
  cover property (@(posedge clk) disable iff (!rst_n) apb_waiting && !apb_pwrite && !bus_mapped);

  cov_read_only_write :
  cover property (@(posedge clk) disable iff (!rst_n) apb_waiting && apb_pwrite && bus_read_only);

  for (genvar index = 0; index < REFUSALS; index++) begin : g_refusal
    cov_value_refused :
    cover property (@(posedge clk) disable iff (!rst_n) apb_waiting && bus_refusal[index]);
  end

  cov_counter_clear_meets_increment :
  cover property (@(posedge clk) disable iff (!rst_n)
      counter_clear_q && ((|event_steps) || (|error_steps)));

  cov_counter_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      !counter_clear_q && input_regs_orbit_error && (&orbit_error_count));

  cov_sticky_set_meets_clear :
  cover property (@(posedge clk) disable iff (!rst_n) |(sticky_set & sticky_clear));

  cov_write_at_apply :
  cover property (@(posedge clk) disable iff (!rst_n) write_done && input_regs_apply);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [EVENT_COUNT_W-1:0] saturate(input logic [EVENT_COUNT_W-1:0] count,
                                                        input logic [EVENT_COUNT_W-1:0] step);
    logic [EVENT_COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[EVENT_COUNT_W] ? '1 : sum[EVENT_COUNT_W-1:0];
  endfunction

  // Waiver: the limit checks read only the fields that carry a limit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic legal(input pf_bank_t bank);
    logic ok;
    ok = (bank.vertex_min != '0) && (bank.neutral_min != '0) && (bank.dr2_min != '0) &&
        (32'(bank.dr2_link) <= DR2_LIMIT_MAX) && (32'(bank.dr2_puppi) <= DR2_LIMIT_MAX) &&
        (32'(bank.dr2_min) <= DR2_LIMIT_MAX);
    for (int source = 0; source < CALO_MAX; source++) begin
      ok &= 32'(bank.eta_offset[source]) <= PF_ETA_OFFSET_MAX;
    end
    for (int entry = 0; entry < WEIGHT_ENTRIES; entry++) begin
      ok &= 32'(bank.weight[entry]) <= WEIGHT_ONE;
    end
    return ok;
  endfunction

  function automatic logic absent_clear(input pf_bank_t bank);
    logic ok;
    ok = 1'b1;
    for (int source = NUM_CALO; source < CALO_MAX; source++) begin
      ok &= !bank.calo_mask[source] && (bank.eta_offset[source] == '0);
    end
    for (int link = NUM_TRACK; link < TRACK_MAX; link++) begin
      ok &= !bank.track_mask[link];
    end
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind pjt_pf_regs pjt_pf_regs_checker #(
    .NUM_CALO (NUM_CALO),
    .NUM_TRACK(NUM_TRACK),
    .REFUSALS ($bits(bus_refusal))
) u_regs_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .apb_psel                      (apb_psel),
    .apb_penable                   (apb_penable),
    .apb_pwrite                    (apb_pwrite),
    .apb_prdata                    (apb_prdata),
    .apb_pready                    (apb_pready),
    .apb_pslverr                   (apb_pslverr),
    .input_regs_apply              (input_regs_apply),
    .input_regs_apply_epoch        (input_regs_apply_epoch),
    .input_regs_orbit_error        (input_regs_orbit_error),
    .input_regs_calo_framing_error (input_regs_calo_framing_error),
    .input_regs_calo_align_error   (input_regs_calo_align_error),
    .input_regs_calo_upstream_empty(input_regs_calo_upstream_empty),
    .input_regs_track_framing_error(input_regs_track_framing_error),
    .input_regs_track_crc_error    (input_regs_track_crc_error),
    .input_regs_track_align_error  (input_regs_track_align_error),
    .out_regs_frame                (out_regs_frame),
    .out_regs_empty                (out_regs_empty),
    .out_regs_no_vertex            (out_regs_no_vertex),
    .out_regs_overflow             (out_regs_overflow),
    .out_regs_pileup_count         (out_regs_pileup_count),
    .regs_input_resync             (regs_input_resync),
    .regs_bank                     (regs_bank),
    .shadow                        (shadow),
    .bus_mapped                    (|bus_decode),
    .bus_read_only                 (bus_read_only),
    .bus_refusal                   (bus_refusal),
    .counter_clear_q               (counter_clear_q),
    .calo_framing_sticky           (calo_framing_sticky),
    .calo_align_sticky             (calo_align_sticky),
    .calo_upstream_sticky          (calo_upstream_sticky),
    .track_framing_sticky          (track_framing_sticky),
    .track_crc_sticky              (track_crc_sticky),
    .track_align_sticky            (track_align_sticky),
    .calo_framing_sticky_clear     (calo_framing_sticky_clear),
    .calo_align_sticky_clear       (calo_align_sticky_clear),
    .calo_upstream_sticky_clear    (calo_upstream_sticky_clear),
    .track_framing_sticky_clear    (track_framing_sticky_clear),
    .track_crc_sticky_clear        (track_crc_sticky_clear),
    .track_align_sticky_clear      (track_align_sticky_clear),
    .calo_framing_count            (calo_framing_count),
    .calo_align_count              (calo_align_count),
    .calo_upstream_count           (calo_upstream_count),
    .track_framing_count           (track_framing_count),
    .track_crc_count               (track_crc_count),
    .track_align_count             (track_align_count),
    .crossing_count                (crossing_count),
    .empty_count                   (empty_count),
    .orbit_error_count             (orbit_error_count),
    .no_vertex_count               (no_vertex_count),
    .overflow_count                (overflow_count),
    .pileup_count                  (pileup_count)
);
/* verilator lint_on SYNCASYNCNET */
