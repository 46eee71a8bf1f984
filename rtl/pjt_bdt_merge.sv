// =============================================================================
// pjt_bdt_merge.sv : global top four and jet sums of a crossing
// =============================================================================
module pjt_bdt_merge
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         input_merge_valid_s2,
    input  logic                         input_merge_first_s2,
    input  logic                         input_merge_last_s2,
    input  xing_t                        input_merge_xing_s2,
    input  in_jet_t     [NUM_INPUTS-1:0] input_merge_jet_s2,
    input  bdt_bank_t   [           1:0] regs_bank,
    output logic                         merge_feature_valid_s13,
    output xing_t                        merge_feature_xing_s13,
    output global_jet_t [  TOP_JETS-1:0] merge_feature_top_s13,
    output jet_sums_t                    merge_feature_sums_s13
);

  // ---------------------------------------------------------------------------
  // Stage cycles after the crossing start, for the last beat
  // ---------------------------------------------------------------------------
  localparam int unsigned LAST_BEAT = BEAT_FIRST_CYCLE + IN_JETS - 1;
  localparam int unsigned NEXT_FIRST_BEAT = BEAT_FIRST_CYCLE + CROSSING_CLOCKS;
  localparam int unsigned SORT_CLOCKS = sort_clocks(NUM_INPUTS);
  localparam int unsigned MERGE_LAST = LAST_BEAT + 1 + SORT_CLOCKS;
  localparam int unsigned SUM_LEVELS = $clog2(NUM_INPUTS);
  localparam int unsigned SUMS_READY = LAST_BEAT + 3 + SUM_LEVELS;
  localparam int unsigned OUT_LOAD = merge_cycle(NUM_INPUTS) - 1;
  localparam int unsigned STROBE_DELAY = OUT_LOAD - LAST_BEAT;

  // At the largest sizes the last merge and the output load share a cycle, so
  // the output takes the merge result. Otherwise it takes the running list,
  // which holds until the next crossing's first merge.
  localparam bit TOP_FROM_MERGE = MERGE_LAST == OUT_LOAD;

  if (NUM_INPUTS < 2 || NUM_INPUTS > INPUTS_MAX) begin : g_bad_inputs
    $error("pjt_bdt_merge: NUM_INPUTS %0d is outside 2 to %0d", NUM_INPUTS, INPUTS_MAX);
  end
  if (MERGE_LAST > OUT_LOAD || OUT_LOAD > NEXT_FIRST_BEAT + 1 + SORT_CLOCKS) begin : g_bad_top
    $error("pjt_bdt_merge: top four not held in output load cycle %0d", OUT_LOAD);
  end
  if (SUMS_READY > OUT_LOAD || OUT_LOAD > NEXT_FIRST_BEAT + 2 + SUM_LEVELS) begin : g_bad_sums
    $error("pjt_bdt_merge: sums not held in output load cycle %0d", OUT_LOAD);
  end

  // The key fields lead the record, so the key is its top bits with the
  // tie-break fields inverted.
  localparam int unsigned JET_W = $bits(global_jet_t);
  localparam int unsigned TIE_W = ETA_W + PHI_W + INPUT_W;

  function automatic logic [SORT_KEY_W-1:0] sort_key(logic [SORT_KEY_W-1:0] lead);
    return {lead[SORT_KEY_W-1:TIE_W], ~lead[TIE_W-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Global coordinates
  // ---------------------------------------------------------------------------
  logic        [INPUTS_MAX-1:0][ETA_W-1:0] beat_eta_offset;
  logic        [  JET_ET_W-1:0]            beat_ht_threshold;
  global_jet_t [NUM_INPUTS-1:0]            global_jet;
  logic                                    global_valid_s3;
  logic                                    global_first_s3;
  global_jet_t [NUM_INPUTS-1:0]            global_jet_s3;

  assign beat_eta_offset   = regs_bank[input_merge_xing_s2.epoch].eta_offset;
  assign beat_ht_threshold = regs_bank[input_merge_xing_s2.epoch].ht_threshold;

  always_comb begin
    global_jet = '0;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      if (input_merge_jet_s2[p].valid) begin
        global_jet[p].valid  = 1'b1;
        global_jet[p].et     = input_merge_jet_s2[p].et;
        global_jet[p].eta    = ETA_W'(input_merge_jet_s2[p].eta) + beat_eta_offset[p];
        global_jet[p].phi    = input_merge_jet_s2[p].phi;
        global_jet[p].source = INPUT_W'(p);
        global_jet[p].veto   = input_merge_jet_s2[p].veto;
        global_jet[p].score  = input_merge_jet_s2[p].score;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_valid_s3 <= 1'b0;
      global_first_s3 <= 1'b0;
    end else begin
      global_valid_s3 <= input_merge_valid_s2;
      global_first_s3 <= input_merge_valid_s2 && input_merge_first_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (input_merge_valid_s2) begin
      global_jet_s3 <= global_jet;
    end
  end

  // ---------------------------------------------------------------------------
  // Sort of each beat
  // ---------------------------------------------------------------------------
  logic                       network_merge_valid;
  logic                       network_merge_first;
  global_jet_t [TOP_JETS-1:0] network_merge_jet;

  pjt_bdt_merge_network #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_network (
      .clk                 (clk),
      .rst_n               (rst_n),
      .global_network_valid(global_valid_s3),
      .global_network_first(global_first_s3),
      .global_network_jet  (global_jet_s3),
      .network_merge_valid (network_merge_valid),
      .network_merge_first (network_merge_first),
      .network_merge_jet   (network_merge_jet)
  );

  // ---------------------------------------------------------------------------
  // Merge into the running top four
  // ---------------------------------------------------------------------------
  global_jet_t [TOP_JETS-1:0]               running_top_q;
  logic        [TOP_JETS-1:0][TOP_JETS-1:0] beat_wins;
  global_jet_t [TOP_JETS-1:0]               merged_top;

  // Entry [j][i] is set when beat jet j goes ahead of running jet i. The first
  // beat of a crossing goes ahead of every running jet, which clears the list
  // without a mux on the feedback path. Both lists are sorted, so every row
  // and column is a thermometer code.
  always_comb begin
    for (int unsigned j = 0; j < TOP_JETS; j++) begin
      for (int unsigned i = 0; i < TOP_JETS; i++) begin
        beat_wins[j][i] = network_merge_first ||
            (sort_key(network_merge_jet[j][JET_W-1-:SORT_KEY_W]) >
             sort_key(running_top_q[i][JET_W-1-:SORT_KEY_W]));
      end
    end
  end

  // Running jet i moves down by the number of beat jets ahead of it, and beat
  // jet j by the number of running jets ahead of it, so every slot has
  // exactly one source. Running jets win ties.
  always_comb begin
    merged_top = '0;
    for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
      for (int unsigned i = 0; i <= slot; i++) begin
        logic take;
        take = !beat_wins[slot-i][i];
        if (slot != i) begin
          take = take && beat_wins[slot-i-1][i];
        end
        if (take) begin
          merged_top[slot] = merged_top[slot] | running_top_q[i];
        end
      end
      for (int unsigned j = 0; j <= slot; j++) begin
        logic take;
        take = beat_wins[j][slot-j];
        if (slot != j) begin
          take = take && !beat_wins[j][slot-j-1];
        end
        if (take) begin
          merged_top[slot] = merged_top[slot] | network_merge_jet[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (network_merge_valid) begin
      running_top_q <= merged_top;
    end
  end

  // ---------------------------------------------------------------------------
  // Jet sums
  // ---------------------------------------------------------------------------
  jet_sums_t sums_merge_total;

  pjt_bdt_merge_sums #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_sums (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .input_merge_valid_s2      (input_merge_valid_s2),
      .input_merge_first_s2      (input_merge_first_s2),
      .input_merge_jet_s2        (input_merge_jet_s2),
      .merge_sums_ht_threshold_s2(beat_ht_threshold),
      .sums_merge_total          (sums_merge_total)
  );

  // ---------------------------------------------------------------------------
  // Output load
  // ---------------------------------------------------------------------------
  logic  [STROBE_DELAY-1:0] last_q;
  logic                     out_load;
  xing_t                    last_xing_q;

  assign out_load = last_q[STROBE_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q                  <= '0;
      merge_feature_valid_s13 <= 1'b0;
    end else begin
      last_q <= {last_q[STROBE_DELAY-2:0], input_merge_valid_s2 && input_merge_last_s2};
      merge_feature_valid_s13 <= out_load;
    end
  end

  always_ff @(posedge clk) begin
    if (input_merge_valid_s2 && input_merge_last_s2) begin
      last_xing_q <= input_merge_xing_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      merge_feature_xing_s13 <= last_xing_q;
      merge_feature_top_s13  <= TOP_FROM_MERGE ? merged_top : running_top_q;
      merge_feature_sums_s13 <= sums_merge_total;
    end
  end

endmodule
