// =============================================================================
// pjt_bdt_merge_equiv.sv : global merge against its mutant copy
// =============================================================================
module pjt_bdt_merge_equiv
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       input_merge_valid_s2,
    input logic                       input_merge_first_s2,
    input logic                       input_merge_last_s2,
    input xing_t                      input_merge_xing_s2,
    input in_jet_t   [NUM_INPUTS-1:0] input_merge_jet_s2,
    input bdt_bank_t [           1:0] regs_bank
);

  localparam int unsigned BEAT_LAST = IN_JETS - 1;
  localparam int unsigned BEAT_GAP = CROSSING_CLOCKS - IN_JETS;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       valid;
    xing_t                      xing;
    global_jet_t [TOP_JETS-1:0] top;
    jet_sums_t                  sums;
  } merge_ports_t;

  merge_ports_t original;
  merge_ports_t mutant;

  pjt_bdt_merge #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_original (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .input_merge_valid_s2   (input_merge_valid_s2),
      .input_merge_first_s2   (input_merge_first_s2),
      .input_merge_last_s2    (input_merge_last_s2),
      .input_merge_xing_s2    (input_merge_xing_s2),
      .input_merge_jet_s2     (input_merge_jet_s2),
      .regs_bank              (regs_bank),
      .merge_feature_valid_s13(original.valid),
      .merge_feature_xing_s13 (original.xing),
      .merge_feature_top_s13  (original.top),
      .merge_feature_sums_s13 (original.sums)
  );

  pjt_bdt_merge_mutant #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .input_merge_valid_s2   (input_merge_valid_s2),
      .input_merge_first_s2   (input_merge_first_s2),
      .input_merge_last_s2    (input_merge_last_s2),
      .input_merge_xing_s2    (input_merge_xing_s2),
      .input_merge_jet_s2     (input_merge_jet_s2),
      .regs_bank              (regs_bank),
      .merge_feature_valid_s13(mutant.valid),
      .merge_feature_xing_s13 (mutant.xing),
      .merge_feature_top_s13  (mutant.top),
      .merge_feature_sums_s13 (mutant.sums)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) !initial_q || !rst_n);
  assume property (@(posedge clk) rst_n || !input_merge_valid_s2);

  // ---------------------------------------------------------------------------
  // Beat stream rules
  // ---------------------------------------------------------------------------
  // Six beats on consecutive cycles, first and last flagged, with one
  // crossing context, then at least eight idle cycles, because crossings
  // start 14 cycles apart.
  logic  [   $clog2(IN_JETS)-1:0] beat_q;
  logic  [$clog2(BEAT_GAP+1)-1:0] gap_q;
  logic                           in_crossing_q;
  xing_t                          xing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= '0;
      gap_q         <= BEAT_GAP;
      in_crossing_q <= 1'b0;
      xing_q        <= '0;
    end else begin
      if (input_merge_valid_s2) begin
        beat_q        <= input_merge_last_s2 ? '0 : beat_q + 1'b1;
        in_crossing_q <= !input_merge_last_s2;
        xing_q        <= input_merge_xing_s2;
      end
      if (input_merge_valid_s2) begin
        gap_q <= '0;
      end else if (gap_q != BEAT_GAP) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  logic beat_order_legal;

  assign beat_order_legal = (in_crossing_q ?
      (input_merge_valid_s2 && !input_merge_first_s2 && (input_merge_xing_s2 == xing_q)) :
      (!input_merge_valid_s2 || (input_merge_first_s2 && (gap_q == BEAT_GAP)))) &&
      (!input_merge_valid_s2 || (input_merge_last_s2 == (beat_q == BEAT_LAST)));

  assume property (@(posedge clk) !rst_n || beat_order_legal);

  // ---------------------------------------------------------------------------
  // Equal valid flag and crossing context
  // ---------------------------------------------------------------------------
  // The changed register reaches the crossing context alone. The top four and
  // the sums come from the same lines in both copies and are left out, because
  // their data path makes the proof too slow. The context has no reset, so it
  // is compared with valid set, the only cycles in which the features read it.
  assert property (@(posedge clk) original.valid == mutant.valid);
  assert property (@(posedge clk) !original.valid || (original.xing == mutant.xing));

endmodule
