// =============================================================================
// pjt_pf_sort.sv : top 13 candidates, event sums and counts
// =============================================================================
module pjt_pf_sort
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Only valid, first and last of the stream controls are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stream_ctl_t                      link_sort_ctl_s21,
    input  pf_cand_t    [     NUM_TRACK-1:0] link_sort_cand_s21,
    input  pf_context_t                      link_sort_context_s21,
    input  stream_ctl_t                      puppi_sort_ctl_s37,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pf_cand_t    [  FINISH_GROUP-1:0] puppi_sort_cand_s37,
    output logic                             sort_out_valid,
    output pf_context_t                      sort_out_context,
    output pf_sums_t                         sort_out_sums,
    output pf_cand_t    [TOP_CANDIDATES-1:0] sort_out_cand
);

  if (NUM_TRACK < 1 || NUM_TRACK > TRACK_MAX) begin : g_bad_track
    $error("pjt_pf_sort: NUM_TRACK %0d is outside 1 to %0d", NUM_TRACK, TRACK_MAX);
  end

  // ---------------------------------------------------------------------------
  // Charged register
  // ---------------------------------------------------------------------------
  logic                              charged_done_s33;
  pf_cand_t    [ TOP_CANDIDATES-1:0] charged_list;
  logic        [        PF_HT_W-1:0] charged_ht;
  logic        [CHARGED_COUNT_W-1:0] charged_count;
  pf_context_t                       charged_context_q;

  // Merge steps and results that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              charged_step;
  logic                              charged_step_first;
  pf_cand_t    [ TOP_CANDIDATES-1:0] charged_next_list;
  logic        [        PF_HT_W-1:0] charged_next_ht;
  logic        [CHARGED_COUNT_W-1:0] charged_next_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pjt_pf_sort_merge #(
      .GROUP_SIZE(NUM_TRACK),
      .COUNT_W   (CHARGED_COUNT_W)
  ) u_charged (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sort_merge_valid     (link_sort_ctl_s21.valid),
      .sort_merge_first     (link_sort_ctl_s21.first),
      .sort_merge_last      (link_sort_ctl_s21.last),
      .sort_merge_cand      (link_sort_cand_s21),
      .sort_merge_load      (1'b0),
      .sort_merge_load_list ('0),
      .sort_merge_load_ht   ('0),
      .merge_sort_step      (charged_step),
      .merge_sort_step_first(charged_step_first),
      .merge_sort_step_last (charged_done_s33),
      .merge_sort_next_list (charged_next_list),
      .merge_sort_next_ht   (charged_next_ht),
      .merge_sort_next_count(charged_next_count),
      .merge_sort_list      (charged_list),
      .merge_sort_ht        (charged_ht),
      .merge_sort_count     (charged_count)
  );

  always_ff @(posedge clk) begin
    if (link_sort_ctl_s21.valid && link_sort_ctl_s21.last) begin
      charged_context_q <= link_sort_context_s21;
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------
  // The neutral register takes the charged list in s + 34, the clock after
  // its last merge. The next crossing's first charged merge is two clocks
  // later, and this crossing's first neutral merge three.
  logic                              neutral_load_s34;
  pf_context_t                       neutral_context_q;
  logic        [CHARGED_COUNT_W-1:0] neutral_charged_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neutral_load_s34 <= 1'b0;
    end else begin
      neutral_load_s34 <= charged_done_s33;
    end
  end

  always_ff @(posedge clk) begin
    if (neutral_load_s34) begin
      neutral_context_q       <= charged_context_q;
      neutral_charged_count_q <= charged_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Neutral register
  // ---------------------------------------------------------------------------
  logic                           neutral_done;
  pf_cand_t [ TOP_CANDIDATES-1:0] neutral_next_list;
  logic     [        PF_HT_W-1:0] neutral_next_ht;
  logic     [NEUTRAL_COUNT_W-1:0] neutral_next_count;

  // The neutral register always starts from the loaded charged list, so its
  // first flag is tied low. The held state is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           neutral_step;
  logic                           neutral_step_first;
  pf_cand_t [ TOP_CANDIDATES-1:0] neutral_list;
  logic     [        PF_HT_W-1:0] neutral_ht;
  logic     [NEUTRAL_COUNT_W-1:0] neutral_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pjt_pf_sort_merge #(
      .GROUP_SIZE(FINISH_GROUP),
      .COUNT_W   (NEUTRAL_COUNT_W)
  ) u_neutral (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sort_merge_valid     (puppi_sort_ctl_s37.valid),
      .sort_merge_first     (1'b0),
      .sort_merge_last      (puppi_sort_ctl_s37.last),
      .sort_merge_cand      (puppi_sort_cand_s37),
      .sort_merge_load      (neutral_load_s34),
      .sort_merge_load_list (charged_list),
      .sort_merge_load_ht   (charged_ht),
      .merge_sort_step      (neutral_step),
      .merge_sort_step_first(neutral_step_first),
      .merge_sort_step_last (neutral_done),
      .merge_sort_next_list (neutral_next_list),
      .merge_sort_next_ht   (neutral_next_ht),
      .merge_sort_next_count(neutral_next_count),
      .merge_sort_list      (neutral_list),
      .merge_sort_ht        (neutral_ht),
      .merge_sort_count     (neutral_count)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // The output takes the last neutral merge in the same edge as the neutral
  // register, which is reloaded for the next crossing before this one leaves
  // the output.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_out_valid <= 1'b0;
    end else begin
      sort_out_valid <= neutral_done;
    end
  end

  always_ff @(posedge clk) begin
    if (neutral_done) begin
      sort_out_context            <= neutral_context_q;
      sort_out_sums.ht            <= neutral_next_ht;
      sort_out_sums.charged_count <= neutral_charged_count_q;
      sort_out_sums.neutral_count <= neutral_next_count;
      sort_out_cand               <= neutral_next_list;
    end
  end

endmodule
