// =============================================================================
// pjt_bdt_input_read_equiv.sv : classifier read side against its mutant copy
// =============================================================================
`define SAME(name) (u_original.name == u_mutant.name)

module pjt_bdt_input_read_equiv
  import pjt_pkg::BC_W;
  import pjt_pkg::RING_W;
  import pjt_pkg::ring_ctl_t;
  import pjt_pkg::timer_status_t;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  orbit_marker,
    input logic    [ALIGN_DELAY_W-1:0]                           regs_input_align_delay,
    input logic                                                  regs_input_resync,
    input logic                                                  regs_input_apply_block,
    input logic    [   NUM_INPUTS-1:0][     SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input logic    [   NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_tag_valid,
    input logic    [   NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_good,
    input logic    [   NUM_INPUTS-1:0][     SLOTS-1:0]           rx_read_empty,
    input in_jet_t [   NUM_INPUTS-1:0]                           rx_read_jet,
    input logic    [              1:0][NUM_INPUTS-1:0]           regs_read_input_mask
);

  // ---------------------------------------------------------------------------
  // Crossing timer shared by both copies
  // ---------------------------------------------------------------------------
  // The buffer contents are free inputs, so the proof covers every frame the
  // receivers could hold.
  localparam int unsigned TIMER_ADDR_W = $clog2(SLOTS * CROSSING_CLOCKS);

  logic                             timer_read_tag_capture;
  logic          [SLOT_INDEX_W-1:0] timer_read_slot;
  ring_ctl_t                        timer_read_ctl_s1;
  logic                             timer_read_enable;
  logic          [TIMER_ADDR_W-1:0] timer_read_addr;
  timer_status_t                    timer_status;
  logic                             timer_apply;
  logic                             timer_apply_epoch;
  logic                             timer_orbit_error;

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
      .link_regs_status      (timer_status),
      .link_regs_apply       (timer_apply),
      .link_regs_apply_epoch (timer_apply_epoch),
      .link_regs_orbit_error (timer_orbit_error)
  );

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SLOTS-1:0][IN_JETS-1:0] jet_select;
    logic [SLOTS-1:0]              clear;
    logic                          merge_valid;
    logic                          merge_first;
    logic                          merge_last;
    pjt_pkg::xing_t                merge_xing;
    in_jet_t [NUM_INPUTS-1:0]      merge_jet;
    logic                          verdict_valid;
    bdt_verdict_t                  verdict;
    logic [NUM_INPUTS-1:0]         align_error;
    logic [NUM_INPUTS-1:0]         upstream_empty;
  } read_ports_t;

  read_ports_t original;
  read_ports_t mutant;

  pjt_bdt_input_read #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_original (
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
      .read_rx_jet_select        (original.jet_select),
      .read_rx_clear             (original.clear),
      .input_merge_valid_s2      (original.merge_valid),
      .input_merge_first_s2      (original.merge_first),
      .input_merge_last_s2       (original.merge_last),
      .input_merge_xing_s2       (original.merge_xing),
      .input_merge_jet_s2        (original.merge_jet),
      .input_out_verdict_valid_s8(original.verdict_valid),
      .input_out_verdict_s8      (original.verdict),
      .input_regs_align_error    (original.align_error),
      .input_regs_upstream_empty (original.upstream_empty)
  );

  pjt_bdt_input_read_mutant #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_mutant (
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
      .read_rx_jet_select        (mutant.jet_select),
      .read_rx_clear             (mutant.clear),
      .input_merge_valid_s2      (mutant.merge_valid),
      .input_merge_first_s2      (mutant.merge_first),
      .input_merge_last_s2       (mutant.merge_last),
      .input_merge_xing_s2       (mutant.merge_xing),
      .input_merge_jet_s2        (mutant.merge_jet),
      .input_out_verdict_valid_s8(mutant.verdict_valid),
      .input_out_verdict_s8      (mutant.verdict),
      .input_regs_align_error    (mutant.align_error),
      .input_regs_upstream_empty (mutant.upstream_empty)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  // Later resets are free like any other input.
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) !initial_q || !rst_n);

  // ---------------------------------------------------------------------------
  // Every output in every cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (original.jet_select == mutant.jet_select);
    assert (original.clear == mutant.clear);
    assert (original.merge_valid == mutant.merge_valid);
    assert (original.merge_first == mutant.merge_first);
    assert (original.merge_last == mutant.merge_last);
    assert (original.merge_xing == mutant.merge_xing);
    assert (original.merge_jet == mutant.merge_jet);
    assert (original.verdict_valid == mutant.verdict_valid);
    assert (original.verdict == mutant.verdict);
    assert (original.align_error == mutant.align_error);
    assert (original.upstream_empty == mutant.upstream_empty);
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // The ring control at the read side trails the timer by one cycle and
  // carries the crossing the timer holds. From the cycle after a crossing's
  // first ring to its second check no tag is captured, so the first match
  // held by the original equals the match of every cycle, which the mutant
  // holds one cycle later.
  localparam logic [RING_W-1:0] RING_CHECK = RING_W'(IN_JETS);
  localparam logic [RING_W-1:0] RING_LAST = RING_W'(CROSSING_CLOCKS - 1);

  logic between_checks;

  assign between_checks = timer_read_ctl_s1.valid && !timer_read_ctl_s1.first &&
      (timer_read_ctl_s1.ring != '0) && (timer_read_ctl_s1.ring <= RING_CHECK);

  // A crossing starts only at ring 0, because a crossing left running by a
  // resync ends inside the drain, which blocks every marker until then.
  always_comb begin
    assert (u_timer.ring_q <= RING_LAST);
    assert (u_timer.continue_q == (u_timer.ring_q != '0));
    assert (!(u_timer.run_q && u_timer.lock_pending_q));
    assert (!u_timer.continue_q || u_timer.run_q ||
        ((32'(u_timer.drain_count_q) + 32'(u_timer.ring_q) >= CROSSING_CLOCKS) &&
         !u_timer.marker_q && !u_timer.lock_pending_q));
    assert (!timer_read_ctl_s1.valid || (timer_read_ctl_s1.ring <= RING_LAST));
    assert (!timer_read_ctl_s1.valid || (timer_read_ctl_s1.first == (timer_read_ctl_s1.ring == '0)));
    assert (!u_timer.continue_q ||
        (timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring + 1'b1 == u_timer.ring_q)));
    assert (!timer_read_ctl_s1.valid || (timer_read_ctl_s1.xing == u_timer.xing_q));
    assert (`SAME(start_tag_s1));
    assert (`SAME(start_tag_valid_s1));
    if (between_checks) begin
      assert (u_original.start_match_q == u_original.start_match_s1);
      assert (`SAME(start_match_q));
    end
  end

endmodule
