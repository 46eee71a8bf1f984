// =============================================================================
// pjt_bdt_out_checker.sv : assertions on the decision beat and verdict store
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_bdt_out_checker
  import pjt_pkg::BC_W;
  import pjt_pkg::BEAT_W;
  import pjt_pkg::xing_t;
  import pjt_bdt_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           input_out_verdict_valid_s8,
    input bdt_verdict_t                   input_out_verdict_s8,
    input logic                           score_out_valid,
    input xing_t                          score_out_xing,
    input logic                           score_out_disabled,
    input logic         [BDT_SCORE_W-1:0] score_out_score,
    input logic         [  DECISIONS-1:0] score_out_decision,
    input logic                           out_valid,
    input logic         [     BEAT_W-1:0] out_data,
    input logic                           out_regs_valid,
    input logic                           out_regs_empty,
    input logic         [  DECISIONS-1:0] out_regs_decision
);

  // The score follows the verdict by beat_cycle - 1 - VERDICT_CYCLE cycles,
  // at most this many at the largest size.
  localparam int unsigned SCORE_WAIT_MAX = beat_cycle(INPUTS_MAX, ENGINES_MAX) - 1 - VERDICT_CYCLE;
  localparam int unsigned AGE_W = $clog2(SCORE_WAIT_MAX + 2);
  localparam int unsigned TALLY_W = 8;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned HISTORY_W = $clog2(HISTORY);

  typedef logic [TALLY_W-1:0] tally_t;

  decision_beat_t beat;
  logic [SLOT_INDEX_W-1:0] verdict_slot;
  logic [SLOT_INDEX_W-1:0] score_slot;

  assign beat         = decision_beat_t'(out_data);
  assign verdict_slot = input_out_verdict_s8.xing.bc[SLOT_INDEX_W-1:0];
  assign score_slot   = score_out_xing.bc[SLOT_INDEX_W-1:0];

  // ---------------------------------------------------------------------------
  // Store occupancy
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0]            pending_q;
  logic [SLOTS-1:0][AGE_W-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      age_q     <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (input_out_verdict_valid_s8 && verdict_slot == SLOT_INDEX_W'(slot)) begin
          pending_q[slot] <= 1'b1;
          age_q[slot]     <= '0;
        end else if (score_out_valid && score_slot == SLOT_INDEX_W'(slot)) begin
          pending_q[slot] <= 1'b0;
        end else if (pending_q[slot] && !(&age_q[slot])) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
    end
  end

  a_store_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_out_verdict_valid_s8 |-> !pending_q[verdict_slot])
  else $error("verdict store slot %0d overwritten before its beat", verdict_slot);

  a_score_has_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) score_out_valid |-> pending_q[score_slot])
  else $error("score of bc %0d without a verdict", score_out_xing.bc);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_verdict_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_q[slot] |-> 32'(age_q[slot]) <= SCORE_WAIT_MAX)
    else $error("verdict in slot %0d waits past %0d cycles", slot, SCORE_WAIT_MAX);
  end

  // ---------------------------------------------------------------------------
  // Crossing order
  // ---------------------------------------------------------------------------
  tally_t       verdict_tally_q;
  tally_t       score_tally_q;
  bdt_verdict_t verdict_history_q[HISTORY];
  bdt_verdict_t oldest_verdict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_tally_q <= '0;
      score_tally_q   <= '0;
    end else begin
      verdict_tally_q <= verdict_tally_q + tally_t'(input_out_verdict_valid_s8);
      score_tally_q   <= score_tally_q + tally_t'(score_out_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (input_out_verdict_valid_s8) begin
      verdict_history_q[verdict_tally_q[HISTORY_W-1:0]] <= input_out_verdict_s8;
    end
  end

  assign oldest_verdict = verdict_history_q[score_tally_q[HISTORY_W-1:0]];

  a_score_in_verdict_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_out_valid |-> (score_tally_q != verdict_tally_q) &&
      (score_out_xing == oldest_verdict.xing))
  else $error("score of bc %0d out of verdict order", score_out_xing.bc);

  logic            beat_seen_q;
  logic [BC_W-1:0] last_bc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_seen_q <= 1'b0;
      last_bc_q   <= '0;
    end else if (out_valid) begin
      beat_seen_q <= 1'b1;
      last_bc_q   <= beat.bc;
    end
  end

  a_beat_bc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && beat_seen_q |-> (beat.bc == last_bc_q + 1'b1) ||
      ((beat.bc == '0) && beat.orbit_start))
  else $error("beat bc %0d follows bc %0d", beat.bc, last_bc_q);

  // ---------------------------------------------------------------------------
  // Beat timing and contents
  // ---------------------------------------------------------------------------
  decision_beat_t expected;
  decision_beat_t expected_q;

  always_comb begin
    expected             = '0;
    expected.bc          = score_out_xing.bc;
    expected.orbit_start = score_out_xing.orbit_start;
    expected.epoch       = score_out_xing.epoch;
    expected.empty       = oldest_verdict.empty;
    expected.disabled    = score_out_disabled;
    expected.bad_mask    = oldest_verdict.bad_mask;
    expected.input_mask  = oldest_verdict.input_mask;
    if (!oldest_verdict.empty && !score_out_disabled) begin
      expected.score    = score_out_score;
      expected.decision = score_out_decision;
    end
  end

  logic score_valid_q;

  always_ff @(posedge clk) begin
    expected_q    <= expected;
    score_valid_q <= score_out_valid;
  end

  a_beat_follows_score :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> out_valid == score_valid_q);

  a_beat_contents :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && score_out_valid |=> out_data == BEAT_W'(expected_q))
  else $error("beat of bc %0d differs from its verdict and score", beat.bc);

  a_data_zero_without_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_data == '0);

  a_suppressed_score_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (beat.empty || beat.disabled) |-> (beat.score == '0) && (beat.decision == '0));

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) beat.reserved == '0);

  a_counter_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_regs_valid == out_valid) && (out_regs_empty == (out_valid && beat.empty)) &&
      (out_regs_decision == (out_valid ? beat.decision : '0)));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid && (out_data == '0));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_beat_empty :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && beat.empty);

  cov_beat_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && beat.disabled && !beat.empty);

  cov_beat_decision :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && (|beat.decision));

  cov_three_pending :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(pending_q) == 3);

endmodule

bind pjt_bdt_out pjt_bdt_out_checker u_out_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .input_out_verdict_valid_s8(input_out_verdict_valid_s8),
    .input_out_verdict_s8      (input_out_verdict_s8),
    .score_out_valid           (score_out_valid),
    .score_out_xing            (score_out_xing),
    .score_out_disabled        (score_out_disabled),
    .score_out_score           (score_out_score),
    .score_out_decision        (score_out_decision),
    .out_valid                 (out_valid),
    .out_data                  (out_data),
    .out_regs_valid            (out_regs_valid),
    .out_regs_empty            (out_regs_empty),
    .out_regs_decision         (out_regs_decision)
);
/* verilator lint_on SYNCASYNCNET */
