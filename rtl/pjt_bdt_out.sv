// =============================================================================
// pjt_bdt_out.sv : decision beat from verdict store and score
// =============================================================================
module pjt_bdt_out
  import pjt_pkg::BEAT_W;
  import pjt_pkg::xing_t;
  import pjt_bdt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           input_out_verdict_valid_s8,
    input  bdt_verdict_t                   input_out_verdict_s8,
    input  logic                           score_out_valid,
    input  xing_t                          score_out_xing,
    input  logic                           score_out_disabled,
    input  logic         [BDT_SCORE_W-1:0] score_out_score,
    input  logic         [  DECISIONS-1:0] score_out_decision,
    output logic                           out_valid,
    output logic         [     BEAT_W-1:0] out_data,
    output logic                           out_regs_valid,
    output logic                           out_regs_empty,
    output logic         [  DECISIONS-1:0] out_regs_decision
);

  if ($bits(decision_beat_t) != BEAT_W) begin : g_bad_beat
    $error("pjt_bdt_out: decision beat is not %0d bits", BEAT_W);
  end

  // ---------------------------------------------------------------------------
  // Verdict store
  // ---------------------------------------------------------------------------
  // The entry of a crossing is its BC modulo 4. The verdict of crossing b + 4
  // arrives 56 cycles after that of b, later than the beat of b at every size.
  bdt_verdict_t                    store_verdict_q  [SLOTS];
  logic         [SLOT_INDEX_W-1:0] store_write_slot;
  logic         [SLOT_INDEX_W-1:0] store_read_slot;

  assign store_write_slot = input_out_verdict_s8.xing.bc[SLOT_INDEX_W-1:0];
  assign store_read_slot  = score_out_xing.bc[SLOT_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (input_out_verdict_valid_s8) begin
      store_verdict_q[store_write_slot] <= input_out_verdict_s8;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat contents
  // ---------------------------------------------------------------------------
  bdt_verdict_t   view_verdict;
  decision_beat_t beat;
  logic           beat_suppressed;

  assign view_verdict    = store_verdict_q[store_read_slot];
  assign beat_suppressed = view_verdict.empty | score_out_disabled;

  always_comb begin
    beat             = '0;
    beat.bc          = score_out_xing.bc;
    beat.empty       = view_verdict.empty;
    beat.disabled    = score_out_disabled;
    beat.orbit_start = score_out_xing.orbit_start;
    beat.epoch       = score_out_xing.epoch;
    beat.bad_mask    = view_verdict.bad_mask;
    beat.input_mask  = view_verdict.input_mask;
    if (!beat_suppressed) begin
      beat.decision = score_out_decision;
      beat.score    = score_out_score;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  decision_beat_t beat_q;
  logic           beat_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_q       <= '0;
    end else begin
      beat_valid_q <= score_out_valid;
      if (score_out_valid || beat_valid_q) begin
        beat_q <= score_out_valid ? beat : '0;
      end
    end
  end

  // The counters take their pulses from the output register itself, so they
  // count exactly the beats on the pins.
  assign out_valid         = beat_valid_q;
  assign out_data          = beat_q;
  assign out_regs_valid    = beat_valid_q;
  assign out_regs_empty    = beat_q.empty;
  assign out_regs_decision = beat_q.decision;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_verdict_bits;

  assign unused_verdict_bits = ^view_verdict.xing;

endmodule
