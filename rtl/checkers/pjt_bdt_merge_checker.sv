// =============================================================================
// pjt_bdt_merge_checker.sv : assertions on the global merge and sums
// =============================================================================
module pjt_bdt_merge_checker
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         input_merge_valid_s2,
    input logic                         input_merge_first_s2,
    input logic                         input_merge_last_s2,
    input xing_t                        input_merge_xing_s2,
    input in_jet_t     [NUM_INPUTS-1:0] input_merge_jet_s2,
    input bdt_bank_t   [           1:0] regs_bank,
    input logic                         network_merge_valid,
    input logic                         network_merge_first,
    input global_jet_t [  TOP_JETS-1:0] network_merge_jet,
    input global_jet_t [  TOP_JETS-1:0] merged_top,
    input logic                         merge_feature_valid_s13,
    input xing_t                        merge_feature_xing_s13,
    input global_jet_t [  TOP_JETS-1:0] merge_feature_top_s13,
    input jet_sums_t                    merge_feature_sums_s13
);

  localparam int unsigned LAST_BEAT = BEAT_FIRST_CYCLE + IN_JETS - 1;
  localparam int unsigned OUT_DELAY = merge_cycle(NUM_INPUTS) - LAST_BEAT;
  localparam int unsigned CROSSING_JETS = IN_JETS * NUM_INPUTS;
  localparam int unsigned BEAT_COUNT_W = $clog2(IN_JETS + 1);

  typedef global_jet_t [TOP_JETS-1:0] top_t;

  localparam int unsigned JET_W = $bits(global_jet_t);
  localparam int unsigned TIE_W = ETA_W + PHI_W + INPUT_W;

  function automatic logic [SORT_KEY_W-1:0] sort_key(logic [SORT_KEY_W-1:0] lead);
    return {lead[SORT_KEY_W-1:TIE_W], ~lead[TIE_W-1:0]};
  endfunction

  function automatic logic list_ordered(top_t list);
    logic ordered;
    ordered = 1'b1;
    for (int unsigned i = 0; i + 1 < TOP_JETS; i++) begin
      if (sort_key(list[i+1][JET_W-1-:SORT_KEY_W]) > sort_key(list[i][JET_W-1-:SORT_KEY_W])) begin
        ordered = 1'b0;
      end
    end
    return ordered;
  endfunction

  function automatic logic list_absent_zero(top_t list);
    logic clean;
    clean = 1'b1;
    for (int unsigned i = 0; i < TOP_JETS; i++) begin
      if (!list[i].valid && list[i] != '0) begin
        clean = 1'b0;
      end
    end
    return clean;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of the crossing from the beat stream
  // ---------------------------------------------------------------------------
  global_jet_t                    seen_q         [CROSSING_JETS];
  logic        [BEAT_COUNT_W-1:0] beat_count_q;
  logic                           in_crossing_q;
  global_jet_t [  NUM_INPUTS-1:0] beat_global;
  logic        [    JET_ET_W-1:0] beat_threshold;
  longint                         sum_ht_q;
  longint                         sum_njet_q;
  longint                         sum_nveto_q;
  longint                         sum_x_q;
  longint                         sum_y_q;

  assign beat_threshold = regs_bank[input_merge_xing_s2.epoch].ht_threshold;

  always_comb begin
    beat_global = '0;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      if (input_merge_jet_s2[p].valid) begin
        beat_global[p].valid = 1'b1;
        beat_global[p].et = input_merge_jet_s2[p].et;
        beat_global[p].eta = ETA_W'(input_merge_jet_s2[p].eta +
                                    regs_bank[input_merge_xing_s2.epoch].eta_offset[p]);
        beat_global[p].phi = input_merge_jet_s2[p].phi;
        beat_global[p].source = INPUT_W'(p);
        beat_global[p].veto = input_merge_jet_s2[p].veto;
        beat_global[p].score = input_merge_jet_s2[p].score;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q  <= '0;
      in_crossing_q <= 1'b0;
    end else if (input_merge_valid_s2) begin
      beat_count_q  <= input_merge_first_s2 ? BEAT_COUNT_W'(1) : beat_count_q + 1'b1;
      in_crossing_q <= !input_merge_last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (input_merge_valid_s2) begin
      longint ht;
      longint njet;
      longint nveto;
      longint x;
      longint y;
      int     beat;
      beat = input_merge_first_s2 ? 0 : int'(beat_count_q);
      if (input_merge_first_s2) begin
        for (int unsigned k = 0; k < CROSSING_JETS; k++) begin
          seen_q[k] <= '0;
        end
        ht    = 0;
        njet  = 0;
        nveto = 0;
        x     = 0;
        y     = 0;
      end else begin
        ht    = sum_ht_q;
        njet  = sum_njet_q;
        nveto = sum_nveto_q;
        x     = sum_x_q;
        y     = sum_y_q;
      end
      for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
        if (beat < int'(IN_JETS)) begin
          seen_q[beat*NUM_INPUTS+p] <= beat_global[p];
        end
        if (beat_global[p].valid && beat_global[p].et >= beat_threshold) begin
          ht += longint'(beat_global[p].et);
          njet++;
          nveto += longint'(beat_global[p].veto);
          if (beat_global[p].phi < PHI_W'(SECTOR_COUNT)) begin
            x += longint'(beat_global[p].et) * longint'(COS_TABLE[beat_global[p].phi]);
            y += longint'(beat_global[p].et) * longint'(SIN_TABLE[beat_global[p].phi]);
          end
        end
      end
      sum_ht_q    <= ht;
      sum_njet_q  <= njet;
      sum_nveto_q <= nveto;
      sum_x_q     <= x;
      sum_y_q     <= y;
    end
  end

  // Full sort of the crossing, kept from its last beat to its result
  top_t      expected_top_q;
  jet_sums_t expected_sums_q;
  xing_t     expected_xing_q;
  logic      seen_result_q;

  function automatic top_t full_sort(global_jet_t list[CROSSING_JETS]);
    top_t                     top;
    logic [CROSSING_JETS-1:0] taken;
    top   = '0;
    taken = '0;
    for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
      int best;
      best = -1;
      for (int unsigned k = 0; k < CROSSING_JETS; k++) begin
        if (list[k].valid && !taken[k] && (best < 0 || sort_key(
                list[k][JET_W-1-:SORT_KEY_W]
            ) > sort_key(
                list[best][JET_W-1-:SORT_KEY_W]
            ))) begin
          best = int'(k);
        end
      end
      if (best >= 0) begin
        top[slot]   = list[best];
        taken[best] = 1'b1;
      end
    end
    return top;
  endfunction

  logic  last_beat_q;
  xing_t last_xing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_result_q <= 1'b0;
      last_beat_q   <= 1'b0;
    end else begin
      seen_result_q <= seen_result_q || merge_feature_valid_s13;
      last_beat_q   <= input_merge_valid_s2 && input_merge_last_s2;
    end
  end

  // The last beat is in the records one cycle after the stream has it.
  always_ff @(posedge clk) begin
    last_xing_q <= input_merge_xing_s2;
    if (last_beat_q) begin
      expected_top_q        <= full_sort(seen_q);
      expected_sums_q.ht    <= HT_W'(sum_ht_q);
      expected_sums_q.njet  <= JET_COUNT_W'(sum_njet_q);
      expected_sums_q.nveto <= JET_COUNT_W'(sum_nveto_q);
      expected_sums_q.mht_x <= MHT_SUM_W'(sum_x_q);
      expected_sums_q.mht_y <= MHT_SUM_W'(sum_y_q);
      expected_xing_q       <= last_xing_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat stream
  // ---------------------------------------------------------------------------
  logic beat_absent_zero;

  always_comb begin
    beat_absent_zero = 1'b1;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      if (!input_merge_jet_s2[p].valid && input_merge_jet_s2[p] != '0) begin
        beat_absent_zero = 1'b0;
      end
    end
  end

  a_absent_zero :
  assert property (@(posedge clk) disable iff (!rst_n) input_merge_valid_s2 |-> beat_absent_zero)
  else $error("absent input jet is not all zero");

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_merge_valid_s2 |-> input_merge_first_s2 == !in_crossing_q)
  else $error("first flag off the first beat of a crossing");

  a_six_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_merge_valid_s2 && input_merge_first_s2 |->
      (input_merge_valid_s2 && !input_merge_last_s2) [* IN_JETS - 1] ##1
      (input_merge_valid_s2 && input_merge_last_s2))
  else $error("crossing is not six consecutive beats");

  a_xing_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_merge_valid_s2 && !input_merge_first_s2 |-> $stable(
      input_merge_xing_s2
  ))
  else $error("crossing context changes between beats");

  // ---------------------------------------------------------------------------
  // Beat sort and running list
  // ---------------------------------------------------------------------------
  logic merged_from_crossing;

  // Every jet of the running list must be a jet of the crossing now merging.
  always_comb begin
    merged_from_crossing = 1'b1;
    for (int unsigned i = 0; i < TOP_JETS; i++) begin
      logic found;
      found = !merged_top[i].valid;
      for (int unsigned k = 0; k < CROSSING_JETS; k++) begin
        if (merged_top[i].valid && seen_q[k] == merged_top[i]) begin
          found = 1'b1;
        end
      end
      merged_from_crossing &= found;
    end
  end

  a_beat_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) network_merge_valid |-> list_ordered(
      network_merge_jet
  ))
  else $error("beat network output out of order");

  a_running_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) network_merge_valid |-> list_ordered(
      merged_top
  ) && list_absent_zero(
      merged_top
  ))
  else $error("running top four out of order or with a dirty empty slot");

  a_running_from_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) network_merge_valid |-> merged_from_crossing)
  else $error("running top four holds a jet of another crossing");

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  a_result_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_merge_valid_s2 && input_merge_last_s2 |-> ##OUT_DELAY merge_feature_valid_s13)
  else $error("no result %0d cycles after the last beat", OUT_DELAY);

  a_result_has_last :
  assert property (@(posedge clk) disable iff (!rst_n) merge_feature_valid_s13 |-> $past(
      input_merge_valid_s2 && input_merge_last_s2, OUT_DELAY
  ))
  else $error("result without a crossing");

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 |=> !merge_feature_valid_s13 [* CROSSING_CLOCKS - 1])
  else $error("two results within one crossing");

  a_result_top :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 |-> merge_feature_top_s13 == expected_top_q)
  else $error("top four differs from a full sort of the crossing");

  a_result_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 |-> merge_feature_sums_s13 == expected_sums_q)
  else $error("jet sums differ from the crossing's jets");

  a_result_xing :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 |-> merge_feature_xing_s13 == expected_xing_q)
  else $error("result carries another crossing's context");

  a_result_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen_result_q && !merge_feature_valid_s13 |->
      $stable(
      merge_feature_top_s13
  ) && $stable(
      merge_feature_sums_s13
  ) && $stable(
      merge_feature_xing_s13
  ))
  else $error("result changes between pulses");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_full_list_beaten :
  cover property (@(posedge clk) disable iff (!rst_n)
    network_merge_valid && !network_merge_first && merged_top[TOP_JETS-1].valid &&
      merged_top[0] == network_merge_jet[0]);

  cov_equal_et :
  cover property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 && merge_feature_top_s13[1].valid &&
      merge_feature_top_s13[0].et == merge_feature_top_s13[1].et);

  cov_fewer_than_four :
  cover property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 && merge_feature_top_s13[0].valid &&
      !merge_feature_top_s13[TOP_JETS-1].valid);

  cov_no_jets :
  cover property (@(posedge clk) disable iff (!rst_n)
    merge_feature_valid_s13 && !merge_feature_top_s13[0].valid);

endmodule

bind pjt_bdt_merge pjt_bdt_merge_checker #(
    .NUM_INPUTS(NUM_INPUTS)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .input_merge_valid_s2   (input_merge_valid_s2),
    .input_merge_first_s2   (input_merge_first_s2),
    .input_merge_last_s2    (input_merge_last_s2),
    .input_merge_xing_s2    (input_merge_xing_s2),
    .input_merge_jet_s2     (input_merge_jet_s2),
    .regs_bank              (regs_bank),
    .network_merge_valid    (network_merge_valid),
    .network_merge_first    (network_merge_first),
    .network_merge_jet      (network_merge_jet),
    .merged_top             (merged_top),
    .merge_feature_valid_s13(merge_feature_valid_s13),
    .merge_feature_xing_s13 (merge_feature_xing_s13),
    .merge_feature_top_s13  (merge_feature_top_s13),
    .merge_feature_sums_s13 (merge_feature_sums_s13)
);
