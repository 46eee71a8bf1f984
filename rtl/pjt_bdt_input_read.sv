// =============================================================================
// pjt_bdt_input_read.sv : slot checks, jet read register and verdict
// =============================================================================
module pjt_bdt_input_read
  import pjt_pkg::BC_W;
  import pjt_pkg::RING_W;
  import pjt_pkg::ring_ctl_t;
  import pjt_pkg::xing_t;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      timer_read_tag_capture,
    input  logic         [SLOT_INDEX_W-1:0]                           timer_read_slot,
    // The read side keys on the ring index, not on the last flag
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_ctl_t                                                 timer_read_ctl_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  NUM_INPUTS-1:0][     SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input  logic         [  NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_tag_valid,
    input  logic         [  NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_good,
    input  logic         [  NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_empty,
    input  in_jet_t      [  NUM_INPUTS-1:0]                           rx_read_jet,
    input  logic         [             1:0][NUM_INPUTS-1:0]           regs_read_input_mask,
    output logic         [       SLOTS-1:0][   IN_JETS-1:0]           read_rx_jet_select,
    output logic         [       SLOTS-1:0]                           read_rx_clear,
    output logic                                                      input_merge_valid_s2,
    output logic                                                      input_merge_first_s2,
    output logic                                                      input_merge_last_s2,
    output xing_t                                                     input_merge_xing_s2,
    output in_jet_t      [  NUM_INPUTS-1:0]                           input_merge_jet_s2,
    output logic                                                      input_out_verdict_valid_s8,
    output bdt_verdict_t                                              input_out_verdict_s8,
    output logic         [  NUM_INPUTS-1:0]                           input_regs_align_error,
    output logic         [  NUM_INPUTS-1:0]                           input_regs_upstream_empty
);

  localparam logic [RING_W-1:0] RING_BEAT_LAST = RING_W'(IN_JETS - 1);
  localparam logic [RING_W-1:0] RING_CHECK = RING_W'(IN_JETS);

  // ---------------------------------------------------------------------------
  // Crossing phase
  // ---------------------------------------------------------------------------
  // Ring r of the timer stands here in s(b) + r + 1, so ring k - 1 reads jet
  // beat k and ring 6 is the second check.
  logic             beat_read_s1;
  logic             check_first_s1;
  logic             check_last_s1;
  logic [SLOTS-1:0] slot_select_s1;

  assign beat_read_s1   = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring <= RING_BEAT_LAST);
  assign check_first_s1 = timer_read_ctl_s1.valid && timer_read_ctl_s1.first;
  assign check_last_s1  = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring == RING_CHECK);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_select_s1[s] = timer_read_ctl_s1.xing.bc[SLOT_INDEX_W-1:0] == SLOT_INDEX_W'(s);
      read_rx_clear[s]  = check_last_s1 && slot_select_s1[s];
      for (int j = 0; j < IN_JETS; j++) begin
        read_rx_jet_select[s][j] = timer_read_ctl_s1.valid && slot_select_s1[s] &&
            (timer_read_ctl_s1.ring == RING_W'(j));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First tag check
  // ---------------------------------------------------------------------------
  // The slot's tag is captured in s(b), as the timer starts the crossing, and
  // compared in s(b) + 1, where the crossing's bunch counter is registered.
  logic [NUM_INPUTS-1:0][BC_W-1:0] start_tag_s1;
  logic [NUM_INPUTS-1:0]           start_tag_valid_s1;
  logic [NUM_INPUTS-1:0]           start_match_s1;
  logic [NUM_INPUTS-1:0]           start_match_q;
  logic [NUM_INPUTS-1:0]           start_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_tag_s1       <= '0;
      start_tag_valid_s1 <= '0;
    end else if (timer_read_tag_capture) begin
      for (int p = 0; p < NUM_INPUTS; p++) begin
        start_tag_s1[p]       <= rx_read_tag[p][timer_read_slot];
        start_tag_valid_s1[p] <= rx_read_tag_valid[p][timer_read_slot];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      start_match_s1[p] = start_tag_valid_s1[p] && (start_tag_s1[p] == timer_read_ctl_s1.xing.bc);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_match_q <= '0;
    end else if (check_first_s1) begin
      start_match_q <= start_match_s1;
    end
  end

  assign start_match = check_first_s1 ? start_match_s1 : start_match_q;

  // ---------------------------------------------------------------------------
  // Jet read register
  // ---------------------------------------------------------------------------
  // The bank of a new epoch loads at the end of s(0), so the input mask is
  // taken from s(0) + 1 on, beside the first beat.
  logic [NUM_INPUTS-1:0] input_mask_s1;
  logic [NUM_INPUTS-1:0] jet_zero_s1;

  assign input_mask_s1 = regs_read_input_mask[timer_read_ctl_s1.xing.epoch];
  assign jet_zero_s1   = input_mask_s1 | ~start_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_merge_valid_s2 <= 1'b0;
      input_merge_first_s2 <= 1'b0;
      input_merge_last_s2  <= 1'b0;
      input_merge_xing_s2  <= '0;
      input_merge_jet_s2   <= '0;
    end else begin
      input_merge_valid_s2 <= beat_read_s1;
      input_merge_first_s2 <= beat_read_s1 && (timer_read_ctl_s1.ring == '0);
      input_merge_last_s2  <= beat_read_s1 && (timer_read_ctl_s1.ring == RING_BEAT_LAST);
      if (beat_read_s1) begin
        input_merge_xing_s2 <= timer_read_ctl_s1.xing;
        for (int p = 0; p < NUM_INPUTS; p++) begin
          input_merge_jet_s2[p] <= (jet_zero_s1[p] || !rx_read_jet[p].valid) ? '0 : rx_read_jet[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Second check
  // ---------------------------------------------------------------------------
  logic [NUM_INPUTS-1:0][BC_W-1:0] check_tag_s1;
  logic [NUM_INPUTS-1:0]           check_tag_valid_s1;
  logic [NUM_INPUTS-1:0]           check_good_s1;
  logic [NUM_INPUTS-1:0]           check_empty_s1;
  logic [NUM_INPUTS-1:0]           align_error_s1;
  logic [NUM_INPUTS-1:0]           upstream_empty_s1;
  logic [NUM_INPUTS-1:0]           input_bad_s1;

  always_comb begin
    for (int p = 0; p < NUM_INPUTS; p++) begin
      check_tag_s1[p]       = '0;
      check_tag_valid_s1[p] = 1'b0;
      check_good_s1[p]      = 1'b0;
      check_empty_s1[p]     = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        check_tag_s1[p] = check_tag_s1[p] | (rx_read_tag[p][s] & {BC_W{slot_select_s1[s]}});
        check_tag_valid_s1[p] = check_tag_valid_s1[p] |
            (rx_read_tag_valid[p][s] & slot_select_s1[s]);
        check_good_s1[p] = check_good_s1[p] | (rx_read_good[p][s] & slot_select_s1[s]);
        check_empty_s1[p] = check_empty_s1[p] | (rx_read_empty[p][s] & slot_select_s1[s]);
      end

      align_error_s1[p] = !start_match_q[p] || !check_tag_valid_s1[p] ||
          (check_tag_s1[p] != timer_read_ctl_s1.xing.bc);
      upstream_empty_s1[p] = !align_error_s1[p] && check_good_s1[p] && check_empty_s1[p];
      input_bad_s1[p] = align_error_s1[p] || !check_good_s1[p] || check_empty_s1[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict and error pulses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_out_verdict_valid_s8 <= 1'b0;
      input_out_verdict_s8       <= '0;
      input_regs_align_error     <= '0;
      input_regs_upstream_empty  <= '0;
    end else begin
      input_out_verdict_valid_s8 <= check_last_s1;
      input_regs_align_error     <= check_last_s1 ? align_error_s1 : '0;
      input_regs_upstream_empty  <= check_last_s1 ? upstream_empty_s1 : '0;
      if (check_last_s1) begin
        input_out_verdict_s8.xing       <= timer_read_ctl_s1.xing;
        input_out_verdict_s8.empty      <= |(input_bad_s1 & ~input_mask_s1);
        input_out_verdict_s8.bad_mask   <= INPUTS_MAX'(input_bad_s1);
        input_out_verdict_s8.input_mask <= INPUTS_MAX'(input_mask_s1);
      end
    end
  end

endmodule
