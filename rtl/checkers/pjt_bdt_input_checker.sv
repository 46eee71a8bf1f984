// =============================================================================
// pjt_bdt_input_checker.sv : classifier beat stream, verdict and pulse assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_bdt_input_checker
  import pjt_pkg::BC_W;
  import pjt_pkg::RING_W;
  import pjt_pkg::ring_ctl_t;
  import pjt_pkg::timer_status_t;
  import pjt_pkg::xing_t;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    // The stream checks key on the valid, first and ring fields
    /* verilator lint_off UNUSEDSIGNAL */
    input ring_ctl_t                                                timer_read_ctl_s1,
    input timer_status_t                                            input_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                     timer_rx_flush,
    input logic          [NUM_INPUTS-1:0][     SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input logic          [NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_tag_valid,
    input logic          [NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_good,
    input logic          [NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_empty,
    input logic          [     SLOTS-1:0][   IN_JETS-1:0]           read_rx_jet_select,
    input logic          [     SLOTS-1:0]                           read_rx_clear,
    input logic          [           1:0][NUM_INPUTS-1:0]           regs_read_input_mask,
    input logic                                                     input_merge_valid_s2,
    input logic                                                     input_merge_first_s2,
    input logic                                                     input_merge_last_s2,
    input xing_t                                                    input_merge_xing_s2,
    input in_jet_t       [NUM_INPUTS-1:0]                           input_merge_jet_s2,
    input logic                                                     input_out_verdict_valid_s8,
    input bdt_verdict_t                                             input_out_verdict_s8,
    input logic          [NUM_INPUTS-1:0]                           input_regs_framing_error,
    input logic          [NUM_INPUTS-1:0]                           input_regs_align_error,
    input logic          [NUM_INPUTS-1:0]                           input_regs_upstream_empty
);

  localparam logic [INPUTS_MAX-1:0] INPUTS_PRESENT = INPUTS_MAX'((1 << NUM_INPUTS) - 1);
  localparam logic [RING_W-1:0] RING_CHECK = RING_W'(IN_JETS);
  localparam int unsigned CHECK_DELAY = IN_JETS;
  localparam int unsigned VERDICT_DELAY = IN_JETS + 1;

  logic                    crossing_first;
  logic                    crossing_check;
  logic [SLOT_INDEX_W-1:0] crossing_slot;
  logic [  NUM_INPUTS-1:0] merge_mask;
  logic [  NUM_INPUTS-1:0] check_mask;

  assign crossing_first = timer_read_ctl_s1.valid && timer_read_ctl_s1.first;
  assign crossing_check = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring == RING_CHECK);
  assign crossing_slot  = timer_read_ctl_s1.xing.bc[SLOT_INDEX_W-1:0];
  assign merge_mask     = regs_read_input_mask[input_merge_xing_s2.epoch];
  assign check_mask     = regs_read_input_mask[timer_read_ctl_s1.xing.epoch];

  // ---------------------------------------------------------------------------
  // Reference slot checks
  // ---------------------------------------------------------------------------
  // Every slot's tag is sampled each cycle, so the value at s(b) is at hand in
  // s(b) + 1 without the timer's slot pointer.
  logic [NUM_INPUTS-1:0][SLOTS-1:0][BC_W-1:0] tag_prev_q;
  logic [NUM_INPUTS-1:0][SLOTS-1:0]           tag_valid_prev_q;
  logic [NUM_INPUTS-1:0]                      start_ok;
  logic [NUM_INPUTS-1:0]                      start_ok_q;
  logic [NUM_INPUTS-1:0]                      check_tag_ok;
  logic [NUM_INPUTS-1:0]                      check_align_error;
  logic [NUM_INPUTS-1:0]                      check_upstream;
  logic [NUM_INPUTS-1:0]                      check_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_prev_q       <= '0;
      tag_valid_prev_q <= '0;
      start_ok_q       <= '0;
    end else begin
      tag_prev_q       <= rx_read_tag;
      tag_valid_prev_q <= rx_read_tag_valid;
      if (crossing_first) begin
        start_ok_q <= start_ok;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      start_ok[p] = tag_valid_prev_q[p][crossing_slot] &&
          (tag_prev_q[p][crossing_slot] == timer_read_ctl_s1.xing.bc);
      check_tag_ok[p] = rx_read_tag_valid[p][crossing_slot] &&
          (rx_read_tag[p][crossing_slot] == timer_read_ctl_s1.xing.bc);
      check_align_error[p] = !start_ok_q[p] || !check_tag_ok[p];
      check_upstream[p] = !check_align_error[p] && rx_read_good[p][crossing_slot] &&
          rx_read_empty[p][crossing_slot];
      check_bad[p] = check_align_error[p] || !rx_read_good[p][crossing_slot] ||
          rx_read_empty[p][crossing_slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Beat stream
  // ---------------------------------------------------------------------------
  a_first_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_first |=> input_merge_valid_s2 && input_merge_first_s2 &&
      input_merge_xing_s2 == $past(
      timer_read_ctl_s1.xing
  ))
  else $error("first beat not one cycle after the crossing start");

  a_first_needs_start :
  assert property (@(posedge clk) disable iff (!rst_n) input_merge_first_s2 |-> $past(
      crossing_first
  ))
  else $error("first beat without a crossing start");

  a_six_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_merge_first_s2 |-> (input_merge_valid_s2 && !input_merge_last_s2) [* IN_JETS - 1] ##1
      (input_merge_valid_s2 && input_merge_last_s2) ##1 !input_merge_valid_s2)
  else $error("beat stream not six beats closed by last");

  a_beats_hold_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_merge_valid_s2 && !input_merge_last_s2 |=> input_merge_valid_s2 &&
      !input_merge_first_s2 && $stable(
      input_merge_xing_s2
  ))
  else $error("gap or crossing change inside the beat stream");

  a_stream_opens_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !input_merge_valid_s2 ##1 input_merge_valid_s2 |-> input_merge_first_s2)
  else $error("beat stream opened without first");

  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_merge_first_s2 || input_merge_last_s2 |-> input_merge_valid_s2)
  else $error("first or last without valid");

  a_one_jet_select :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_rx_jet_select))
  else $error("more than one jet selected");

  // ---------------------------------------------------------------------------
  // Zeroed inputs
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_INPUTS; p++) begin : g_input
    a_bad_start_zeroed :
    assert property (@(posedge clk) disable iff (!rst_n)
      input_merge_valid_s2 && !start_ok_q[p] |-> input_merge_jet_s2[p] == '0)
    else $error("input %0d failed the first tag check but its jet is not zero", p);

    a_masked_zeroed :
    assert property (@(posedge clk) disable iff (!rst_n)
      input_merge_valid_s2 && merge_mask[p] |-> input_merge_jet_s2[p] == '0)
    else $error("masked input %0d reached the beat stream", p);

    cov_zeroed_unmasked :
    cover property (@(posedge clk) disable iff (!rst_n)
      input_merge_first_s2 && !start_ok_q[p] && !merge_mask[p]);

    cov_good_after_bad :
    cover property (@(posedge clk) disable iff (!rst_n)
      input_out_verdict_valid_s8 && input_out_verdict_s8.bad_mask[p] ##14
        input_out_verdict_valid_s8 && !input_out_verdict_s8.bad_mask[p]);
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  a_verdict_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_first |-> ##VERDICT_DELAY input_out_verdict_valid_s8 &&
      input_out_verdict_s8.xing == $past(
      timer_read_ctl_s1.xing, VERDICT_DELAY
  ))
  else $error("crossing without its verdict in s(b) + 8");

  a_verdict_needs_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) input_out_verdict_valid_s8 |-> $past(
      crossing_first, VERDICT_DELAY
  ))
  else $error("verdict without a crossing");

  a_check_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n) crossing_check |-> $past(
      crossing_first, CHECK_DELAY
  ))
  else $error("second check off s(b) + 7");

  a_verdict_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_check |=> INPUTS_MAX'(input_out_verdict_s8.bad_mask) == INPUTS_MAX'($past(
      check_bad
  )) && input_out_verdict_s8.input_mask == INPUTS_MAX'($past(
      check_mask
  )))
  else $error("verdict masks differ from the slot checks");

  a_verdict_above_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_out_verdict_valid_s8 |-> ((input_out_verdict_s8.bad_mask |
      input_out_verdict_s8.input_mask) & ~INPUTS_PRESENT) == '0)
  else $error("mask bit set above the inputs");

  a_verdict_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_out_verdict_valid_s8 |-> input_out_verdict_s8.empty == |(
      input_out_verdict_s8.bad_mask & ~input_out_verdict_s8.input_mask
  ))
  else $error("EMPTY differs from the unmasked bad inputs");

  a_slot_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_check |-> read_rx_clear == SLOTS'(1 << crossing_slot))
  else $error("second check did not clear its slot");

  a_clear_only_at_check :
  assert property (@(posedge clk) disable iff (!rst_n) read_rx_clear != '0 |-> crossing_check)
  else $error("slot cleared outside the second check");

  // ---------------------------------------------------------------------------
  // Event pulses
  // ---------------------------------------------------------------------------
  a_pulses_match_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_check |=> input_regs_align_error == $past(
      check_align_error
  ) && input_regs_upstream_empty == $past(
      check_upstream
  ))
  else $error("alignment or upstream-empty pulse differs from the slot checks");

  a_pulses_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    (input_regs_align_error | input_regs_upstream_empty) != '0 |-> input_out_verdict_valid_s8)
  else $error("alignment or upstream-empty pulse outside the verdict cycle");

  a_pulses_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    (input_regs_align_error & input_regs_upstream_empty) == '0)
  else $error("input both misaligned and upstream-empty");

  a_flush_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    timer_rx_flush |-> !input_regs_status.draining && $past(
      input_regs_status.draining
  ))
  else $error("flush outside the end of a drain");

  a_no_crossing_at_flush :
  assert property (@(posedge clk) disable iff (!rst_n) timer_rx_flush |-> !timer_read_ctl_s1.valid)
  else $error("flush during a crossing");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_all_good :
  cover property (@(posedge clk) disable iff (!rst_n)
    input_out_verdict_valid_s8 && input_out_verdict_s8.bad_mask == '0);

  cov_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
    input_out_verdict_valid_s8 && input_out_verdict_s8.empty);

  cov_bad_only_masked :
  cover property (@(posedge clk) disable iff (!rst_n)
    input_out_verdict_valid_s8 && input_out_verdict_s8.bad_mask != '0 &&
      !input_out_verdict_s8.empty);

  cov_align_error :
  cover property (@(posedge clk) disable iff (!rst_n) input_regs_align_error != '0);

  cov_late_header :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_check && (~start_ok_q & check_tag_ok) != '0);

  cov_overwritten_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_check && (start_ok_q & ~check_tag_ok) != '0);

  cov_upstream_empty :
  cover property (@(posedge clk) disable iff (!rst_n) input_regs_upstream_empty != '0);

  cov_framing_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_check && (~check_align_error & check_bad & ~check_upstream) != '0);

  cov_framing_error :
  cover property (@(posedge clk) disable iff (!rst_n) input_regs_framing_error != '0);

  cov_orbit_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    input_merge_first_s2 && input_merge_xing_s2.orbit_start);

  cov_flush :
  cover property (@(posedge clk) disable iff (!rst_n) timer_rx_flush);

endmodule

bind pjt_bdt_input pjt_bdt_input_checker #(
    .NUM_INPUTS(NUM_INPUTS)
) u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .timer_read_ctl_s1         (timer_read_ctl_s1),
    .input_regs_status         (input_regs_status),
    .timer_rx_flush            (timer_rx_flush),
    .rx_read_tag               (rx_read_tag),
    .rx_read_tag_valid         (rx_read_tag_valid),
    .rx_read_good              (rx_read_good),
    .rx_read_empty             (rx_read_empty),
    .read_rx_jet_select        (read_rx_jet_select),
    .read_rx_clear             (read_rx_clear),
    .regs_read_input_mask      (regs_read_input_mask),
    .input_merge_valid_s2      (input_merge_valid_s2),
    .input_merge_first_s2      (input_merge_first_s2),
    .input_merge_last_s2       (input_merge_last_s2),
    .input_merge_xing_s2       (input_merge_xing_s2),
    .input_merge_jet_s2        (input_merge_jet_s2),
    .input_out_verdict_valid_s8(input_out_verdict_valid_s8),
    .input_out_verdict_s8      (input_out_verdict_s8),
    .input_regs_framing_error  (input_regs_framing_error),
    .input_regs_align_error    (input_regs_align_error),
    .input_regs_upstream_empty (input_regs_upstream_empty)
);
/* verilator lint_on SYNCASYNCNET */
