// =============================================================================
// pjt_bdt_input.sv : input receivers, crossing timer and read side
// =============================================================================
module pjt_bdt_input
  import pjt_pkg::BC_W;
  import pjt_pkg::ring_ctl_t;
  import pjt_pkg::timer_status_t;
  import pjt_pkg::xing_t;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic          [   NUM_INPUTS-1:0]                in_valid,
    input  logic          [   NUM_INPUTS-1:0][IN_BEAT_W-1:0] in_data,
    input  logic                                             orbit_marker,
    input  logic          [ALIGN_DELAY_W-1:0]                regs_input_align_delay,
    input  logic                                             regs_input_resync,
    input  logic                                             regs_input_apply_block,
    // Only the input masks of the banks are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bdt_bank_t     [              1:0]                regs_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             input_merge_valid_s2,
    output logic                                             input_merge_first_s2,
    output logic                                             input_merge_last_s2,
    output xing_t                                            input_merge_xing_s2,
    output in_jet_t       [   NUM_INPUTS-1:0]                input_merge_jet_s2,
    output logic                                             input_out_verdict_valid_s8,
    output bdt_verdict_t                                     input_out_verdict_s8,
    output timer_status_t                                    input_regs_status,
    output logic                                             input_regs_apply,
    output logic                                             input_regs_apply_epoch,
    output logic                                             input_regs_orbit_error,
    output logic          [   NUM_INPUTS-1:0]                input_regs_framing_error,
    output logic          [   NUM_INPUTS-1:0]                input_regs_align_error,
    output logic          [   NUM_INPUTS-1:0]                input_regs_upstream_empty
);

  if (NUM_INPUTS < 2 || NUM_INPUTS > INPUTS_MAX) begin : g_bad_inputs
    $error("pjt_bdt_input: NUM_INPUTS %0d is outside 2 to %0d", NUM_INPUTS, INPUTS_MAX);
  end

  // ---------------------------------------------------------------------------
  // Crossing timer and drain flush
  // ---------------------------------------------------------------------------
  logic                         timer_rx_flush;
  logic                         timer_read_tag_capture;
  logic      [SLOT_INDEX_W-1:0] timer_read_slot;
  ring_ctl_t                    timer_read_ctl_s1;

  pjt_input_timer #(
      .CROSSING_CLOCKS(CROSSING_CLOCKS),
      .ALIGN_DELAY_W  (ALIGN_DELAY_W)
  ) u_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .orbit_marker          (orbit_marker),
      .regs_input_align_delay(regs_input_align_delay),
      .regs_input_resync     (regs_input_resync),
      .regs_input_apply_block(regs_input_apply_block),
      .timer_rx_flush        (timer_rx_flush),
      .timer_read_tag_capture(timer_read_tag_capture),
      .timer_read_slot       (timer_read_slot),
      .timer_read_ctl_s1     (timer_read_ctl_s1),
      .input_regs_status     (input_regs_status),
      .input_regs_apply      (input_regs_apply),
      .input_regs_apply_epoch(input_regs_apply_epoch),
      .input_regs_orbit_error(input_regs_orbit_error)
  );

  // ---------------------------------------------------------------------------
  // Receivers
  // ---------------------------------------------------------------------------
  logic    [NUM_INPUTS-1:0][  SLOTS-1:0][BC_W-1:0] rx_read_tag;
  logic    [NUM_INPUTS-1:0][  SLOTS-1:0]           rx_read_tag_valid;
  logic    [NUM_INPUTS-1:0][  SLOTS-1:0]           rx_read_good;
  logic    [NUM_INPUTS-1:0][  SLOTS-1:0]           rx_read_empty;
  in_jet_t [NUM_INPUTS-1:0]                        rx_read_jet;
  logic    [     SLOTS-1:0][IN_JETS-1:0]           read_rx_jet_select;
  logic    [     SLOTS-1:0]                        read_rx_clear;

  for (genvar p = 0; p < NUM_INPUTS; p++) begin : g_rx
    pjt_bdt_input_rx u_rx (
        .clk                  (clk),
        .rst_n                (rst_n),
        .in_valid             (in_valid[p]),
        .in_data              (in_data[p]),
        .read_rx_jet_select   (read_rx_jet_select),
        .read_rx_clear        (read_rx_clear),
        .timer_rx_flush       (timer_rx_flush),
        .rx_read_tag          (rx_read_tag[p]),
        .rx_read_tag_valid    (rx_read_tag_valid[p]),
        .rx_read_good         (rx_read_good[p]),
        .rx_read_empty        (rx_read_empty[p]),
        .rx_read_jet          (rx_read_jet[p]),
        .rx_regs_framing_error(input_regs_framing_error[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Read side and verdict
  // ---------------------------------------------------------------------------
  logic [1:0][NUM_INPUTS-1:0] regs_read_input_mask;

  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      regs_read_input_mask[epoch] = regs_bank[epoch].input_mask[NUM_INPUTS-1:0];
    end
  end

  pjt_bdt_input_read #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_read (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .timer_read_tag_capture    (timer_read_tag_capture),
      .timer_read_slot           (timer_read_slot),
      .timer_read_ctl_s1         (timer_read_ctl_s1),
      .rx_read_tag               (rx_read_tag),
      .rx_read_tag_valid         (rx_read_tag_valid),
      .rx_read_good              (rx_read_good),
      .rx_read_empty             (rx_read_empty),
      .rx_read_jet               (rx_read_jet),
      .regs_read_input_mask      (regs_read_input_mask),
      .read_rx_jet_select        (read_rx_jet_select),
      .read_rx_clear             (read_rx_clear),
      .input_merge_valid_s2      (input_merge_valid_s2),
      .input_merge_first_s2      (input_merge_first_s2),
      .input_merge_last_s2       (input_merge_last_s2),
      .input_merge_xing_s2       (input_merge_xing_s2),
      .input_merge_jet_s2        (input_merge_jet_s2),
      .input_out_verdict_valid_s8(input_out_verdict_valid_s8),
      .input_out_verdict_s8      (input_out_verdict_s8),
      .input_regs_align_error    (input_regs_align_error),
      .input_regs_upstream_empty (input_regs_upstream_empty)
  );

endmodule
