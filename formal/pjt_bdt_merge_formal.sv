// =============================================================================
// pjt_bdt_merge_formal.sv : running top four against a full sort
// =============================================================================
module pjt_bdt_merge_formal
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 2
) (
    input logic                       clk,
    // The reset also disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                       input_merge_valid_s2,
    input logic                       input_merge_first_s2,
    input logic                       input_merge_last_s2,
    input xing_t                      input_merge_xing_s2,
    input in_jet_t   [NUM_INPUTS-1:0] input_merge_jet_s2,
    input bdt_bank_t [           1:0] regs_bank
);

  localparam int unsigned NETWORK_DELAY = 1 + sort_clocks(NUM_INPUTS);
  localparam int unsigned RESULT_DELAY = merge_cycle(NUM_INPUTS) - (BEAT_FIRST_CYCLE + IN_JETS - 1);
  localparam int unsigned CROSSING_JETS = IN_JETS * NUM_INPUTS;
  localparam int unsigned UNION_JETS = 2 * TOP_JETS;
  localparam int unsigned BEAT_INDEX_W = $clog2(IN_JETS);
  localparam int unsigned BEAT_GAP = CROSSING_CLOCKS - IN_JETS;
  localparam int unsigned GAP_W = $clog2(BEAT_GAP + 1);
  localparam logic [BEAT_INDEX_W-1:0] BEAT_LAST = BEAT_INDEX_W'(IN_JETS - 1);
  localparam logic [RING_W-1:0] ETA_LAST = RING_W'(13);
  localparam logic [PHI_W-1:0] PHI_LAST = PHI_W'(SECTOR_COUNT - 1);

  if (NUM_INPUTS > TOP_JETS) begin : g_bad_inputs
    $error("pjt_bdt_merge_formal: the harness ranks at most %0d jets per beat", TOP_JETS);
  end

  typedef global_jet_t [NUM_INPUTS-1:0] beat_jets_t;
  typedef global_jet_t [TOP_JETS-1:0] list_t;
  typedef global_jet_t [CROSSING_JETS-1:0] pool_t;
  typedef global_jet_t [UNION_JETS-1:0] union_t;

  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic [BEAT_INDEX_W-1:0] beat;
    xing_t                   xing;
  } beat_ctl_t;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                       merge_feature_valid_s13;
  xing_t                      merge_feature_xing_s13;
  global_jet_t [TOP_JETS-1:0] merge_feature_top_s13;
  jet_sums_t                  merge_feature_sums_s13;

  pjt_bdt_merge #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_merge (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .input_merge_valid_s2   (input_merge_valid_s2),
      .input_merge_first_s2   (input_merge_first_s2),
      .input_merge_last_s2    (input_merge_last_s2),
      .input_merge_xing_s2    (input_merge_xing_s2),
      .input_merge_jet_s2     (input_merge_jet_s2),
      .regs_bank              (regs_bank),
      .merge_feature_valid_s13(merge_feature_valid_s13),
      .merge_feature_xing_s13 (merge_feature_xing_s13),
      .merge_feature_top_s13  (merge_feature_top_s13),
      .merge_feature_sums_s13 (merge_feature_sums_s13)
  );

  // Sort network output and the running list inside the unit
  logic  network_valid;
  logic  network_first;
  list_t network_jet;
  list_t running_top;
  list_t merged_top;

  assign network_valid = u_merge.network_merge_valid;
  assign network_first = u_merge.network_merge_first;
  assign network_jet   = u_merge.network_merge_jet;
  assign running_top   = u_merge.running_top_q;
  assign merged_top    = u_merge.merged_top;

  // ---------------------------------------------------------------------------
  // Reference order
  // ---------------------------------------------------------------------------
  // Written field by field from the sort key of the interface: ET, then lower
  // global eta, phi and input. Present jets go ahead of absent ones.
  function automatic logic beats(global_jet_t challenger, global_jet_t holder);
    if (challenger.valid != holder.valid) begin
      return challenger.valid;
    end
    if (challenger.et != holder.et) begin
      return challenger.et > holder.et;
    end
    if (challenger.eta != holder.eta) begin
      return challenger.eta < holder.eta;
    end
    if (challenger.phi != holder.phi) begin
      return challenger.phi < holder.phi;
    end
    return challenger.source < holder.source;
  endfunction

  function automatic logic same_key(global_jet_t first, global_jet_t second);
    return !beats(first, second) && !beats(second, first);
  endfunction

  // Present jets lead in order, and every slot after them is zero.
  function automatic logic packed_list(list_t list);
    packed_list = 1'b1;
    for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
      if (!list[slot].valid && list[slot] != '0) begin
        packed_list = 1'b0;
      end
      if (slot > 0 && list[slot].valid && !(list[slot-1].valid && !beats(
              list[slot], list[slot-1]
          ))) begin
        packed_list = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference sorts
  // ---------------------------------------------------------------------------
  // An entry's rank counts the entries that beat it and the entries of equal
  // key ahead of it, so ranks are a permutation.
  function automatic list_t top_of_union(union_t pool);
    top_of_union = '0;
    for (int unsigned entry = 0; entry < UNION_JETS; entry++) begin
      logic [$clog2(UNION_JETS)-1:0] rank;
      rank = '0;
      for (int unsigned other = 0; other < UNION_JETS; other++) begin
        if (beats(
                pool[other], pool[entry]
            ) || (other < entry && same_key(
                pool[other], pool[entry]
            ))) begin
          rank = rank + 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
        if (rank == $clog2(UNION_JETS)'(slot)) begin
          top_of_union[slot] = pool[entry];
        end
      end
    end
  endfunction

  function automatic list_t top_of_crossing(pool_t pool);
    top_of_crossing = '0;
    for (int unsigned entry = 0; entry < CROSSING_JETS; entry++) begin
      logic [$clog2(CROSSING_JETS)-1:0] rank;
      rank = '0;
      for (int unsigned other = 0; other < CROSSING_JETS; other++) begin
        if (beats(
                pool[other], pool[entry]
            ) || (other < entry && same_key(
                pool[other], pool[entry]
            ))) begin
          rank = rank + 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
        if (rank == $clog2(CROSSING_JETS)'(slot)) begin
          top_of_crossing[slot] = pool[entry];
        end
      end
    end
  endfunction

  function automatic list_t sorted_beat(beat_jets_t jets);
    union_t pool;
    pool = '0;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      pool[p] = jets[p];
    end
    return top_of_union(pool);
  endfunction

  function automatic list_t merge_lists(list_t running, list_t beat);
    union_t pool;
    for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
      pool[slot]          = running[slot];
      pool[TOP_JETS+slot] = beat[slot];
    end
    return top_of_union(pool);
  endfunction

  // One present jet goes in after every jet that beats it, and the last slot
  // falls off.
  function automatic list_t insert(list_t list, global_jet_t jet);
    insert = list;
    if (jet.valid) begin
      for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
        if (beats(jet, list[slot])) begin
          if (slot == 0 || !beats(jet, list[slot-1])) begin
            insert[slot] = jet;
          end else begin
            insert[slot] = list[slot-1];
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Global jets of the beat
  // ---------------------------------------------------------------------------
  logic       [INPUTS_MAX-1:0][ETA_W-1:0] beat_eta_offset;
  beat_jets_t                             beat_global;

  assign beat_eta_offset = regs_bank[input_merge_xing_s2.epoch].eta_offset;

  always_comb begin
    beat_global = '0;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      if (input_merge_jet_s2[p].valid) begin
        beat_global[p].valid  = 1'b1;
        beat_global[p].et     = input_merge_jet_s2[p].et;
        beat_global[p].eta    = ETA_W'(input_merge_jet_s2[p].eta) + beat_eta_offset[p];
        beat_global[p].phi    = input_merge_jet_s2[p].phi;
        beat_global[p].source = INPUT_W'(p);
        beat_global[p].veto   = input_merge_jet_s2[p].veto;
        beat_global[p].score  = input_merge_jet_s2[p].score;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beats in step with the merge
  // ---------------------------------------------------------------------------
  beat_ctl_t                     beat_ctl;
  beat_ctl_t                     ctl_q        [NETWORK_DELAY];
  beat_jets_t                    jet_q        [NETWORK_DELAY];
  logic       [BEAT_INDEX_W-1:0] beat_count_q;
  logic       [       GAP_W-1:0] gap_count_q;
  beat_ctl_t                     ctl_merge;
  beat_jets_t                    jet_merge;

  always_comb begin
    beat_ctl       = '0;
    beat_ctl.valid = input_merge_valid_s2;
    beat_ctl.first = input_merge_valid_s2 && input_merge_first_s2;
    beat_ctl.last  = input_merge_valid_s2 && input_merge_last_s2;
    beat_ctl.beat  = input_merge_first_s2 ? '0 : beat_count_q;
    beat_ctl.xing  = input_merge_xing_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      gap_count_q  <= GAP_W'(BEAT_GAP);
      for (int unsigned stage = 0; stage < NETWORK_DELAY; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else begin
      if (input_merge_valid_s2) begin
        beat_count_q <= beat_ctl.beat + 1'b1;
      end
      if (beat_ctl.last) begin
        gap_count_q <= '0;
      end else if (!input_merge_valid_s2 && gap_count_q != GAP_W'(BEAT_GAP)) begin
        gap_count_q <= gap_count_q + 1'b1;
      end
      ctl_q[0] <= beat_ctl;
      for (int unsigned stage = 1; stage < NETWORK_DELAY; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    jet_q[0] <= beat_global;
    for (int unsigned stage = 1; stage < NETWORK_DELAY; stage++) begin
      jet_q[stage] <= jet_q[stage-1];
    end
  end

  assign ctl_merge = ctl_q[NETWORK_DELAY-1];
  assign jet_merge = jet_q[NETWORK_DELAY-1];

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Six beats on consecutive cycles with one context, then at least eight
  // idle cycles, because crossings start 14 cycles apart. The bank does not
  // change inside a crossing.
  logic            in_crossing;
  logic            beat_order_legal;
  logic            bank_stable;
  bdt_bank_t [1:0] bank_q;

  always_ff @(posedge clk) begin
    bank_q <= regs_bank;
  end

  assign in_crossing = ctl_q[0].valid && !ctl_q[0].last;

  assign beat_order_legal = (in_crossing ?
      (input_merge_valid_s2 && !input_merge_first_s2 && input_merge_xing_s2 == ctl_q[0].xing) :
      (!input_merge_valid_s2 || (input_merge_first_s2 && gap_count_q == GAP_W'(BEAT_GAP)))) &&
      (!input_merge_valid_s2 || input_merge_last_s2 == (beat_ctl.beat == BEAT_LAST));

  assign bank_stable = !in_crossing || regs_bank == bank_q;

  // Present jets keep the input format: eta up to 13, phi up to 17 and an
  // eta offset up to 114.
  beat_jets_t [     IN_JETS-1:0] copy_q;
  logic       [BEAT_INDEX_W-1:0] copy_beat_q;
  logic                          list_seen_q;
  logic                          beat_format_legal;

  always_comb begin
    beat_format_legal = 1'b1;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      if (input_merge_valid_s2 && input_merge_jet_s2[p].valid) begin
        if (input_merge_jet_s2[p].eta > ETA_LAST || input_merge_jet_s2[p].phi > PHI_LAST ||
            beat_eta_offset[p] > ETA_W'(ETA_OFFSET_MAX)) begin
          beat_format_legal = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Network lemma
  // ---------------------------------------------------------------------------
  logic network_ctl_match;
  logic network_sorted;

  assign network_ctl_match = network_valid == ctl_merge.valid && network_first == ctl_merge.first;
  assign network_sorted    = network_jet == sorted_beat(jet_merge);

  // ---------------------------------------------------------------------------
  // Merge step lemma
  // ---------------------------------------------------------------------------
  list_t merge_running;
  logic  merge_inputs_sorted;
  logic  merge_matched;

  assign merge_running       = network_first ? list_t'('0) : running_top;
  assign merge_inputs_sorted = packed_list(merge_running) && packed_list(network_jet);
  assign merge_matched       = merged_top == merge_lists(merge_running, network_jet);

  // ---------------------------------------------------------------------------
  // Reference top four
  // ---------------------------------------------------------------------------
  // The jets of each beat are inserted in turn into the list of the beats
  // before, which is cleared at beat 0. A jet that falls off never returns.
  list_t reference_base;
  list_t reference_next;
  list_t reference_q;

  assign reference_base = ctl_merge.first ? list_t'('0) : reference_q;

  always_comb begin
    reference_next = reference_base;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      reference_next = insert(reference_next, jet_merge[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= '0;
      list_seen_q <= 1'b0;
    end else if (ctl_merge.valid) begin
      reference_q <= reference_next;
      list_seen_q <= 1'b1;
    end
  end

  // Result strobe and context of the last beat
  logic  [RESULT_DELAY-1:0] result_q;
  xing_t                    result_xing_q;
  logic                     result_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else begin
      result_q <= {result_q[RESULT_DELAY-2:0], beat_ctl.last};
    end
  end

  always_ff @(posedge clk) begin
    if (beat_ctl.last) begin
      result_xing_q <= input_merge_xing_s2;
    end
  end

  assign result_due = result_q[RESULT_DELAY-1];

  // ---------------------------------------------------------------------------
  // Crossing so far
  // ---------------------------------------------------------------------------
  // Every jet merged since beat 0 is kept at its beat and input. Beats after
  // the last one merged count as absent.
  pool_t crossing;

  always_ff @(posedge clk) begin
    if (ctl_merge.valid) begin
      copy_q[ctl_merge.beat] <= jet_merge;
      copy_beat_q            <= ctl_merge.beat;
    end
  end

  always_comb begin
    crossing = '0;
    for (int unsigned beat = 0; beat < IN_JETS; beat++) begin
      for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
        if (BEAT_INDEX_W'(beat) <= copy_beat_q) begin
          crossing[beat*NUM_INPUTS+p] = copy_q[beat][p];
        end
      end
    end
  end

  // A present jet never shares its key with another of the crossing.
  function automatic logic distinct_pool(pool_t pool);
    distinct_pool = 1'b1;
    for (int unsigned entry = 0; entry < CROSSING_JETS; entry++) begin
      for (int unsigned other = 0; other < entry; other++) begin
        if (pool[entry].valid && same_key(pool[entry], pool[other])) begin
          distinct_pool = 1'b0;
        end
      end
    end
  endfunction

  // A list is the top four of a pool of distinct keys when its present jets
  // are in strict order followed by zeros, each is in the pool, and every
  // present jet of the pool left out is beaten by the fourth.
  function automatic logic top_four_of(list_t list, pool_t pool);
    top_four_of = packed_list(list);
    for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
      logic found;
      if (slot > 0 && list[slot].valid && !beats(list[slot-1], list[slot])) begin
        top_four_of = 1'b0;
      end
      found = 1'b0;
      for (int unsigned entry = 0; entry < CROSSING_JETS; entry++) begin
        if (pool[entry] == list[slot]) begin
          found = 1'b1;
        end
      end
      if (list[slot].valid && !found) begin
        top_four_of = 1'b0;
      end
    end
    for (int unsigned entry = 0; entry < CROSSING_JETS; entry++) begin
      logic listed;
      listed = 1'b0;
      for (int unsigned slot = 0; slot < TOP_JETS; slot++) begin
        if (list[slot] == pool[entry]) begin
          listed = 1'b1;
        end
      end
      if (pool[entry].valid && !listed && !beats(list[TOP_JETS-1], pool[entry])) begin
        top_four_of = 1'b0;
      end
    end
  endfunction

  // A present jet shares its key with no jet of the pool.
  function automatic logic fresh(global_jet_t jet, pool_t pool);
    fresh = 1'b1;
    for (int unsigned entry = 0; entry < CROSSING_JETS; entry++) begin
      if (jet.valid && same_key(jet, pool[entry])) begin
        fresh = 1'b0;
      end
    end
  endfunction

  // Insertions of one beat, each with the pool it must rank
  logic [NUM_INPUTS-1:0] insert_kept;
  logic [NUM_INPUTS-1:0] jet_fresh;

  always_comb begin
    list_t list;
    pool_t pool;
    list = reference_base;
    pool = ctl_merge.first ? pool_t'('0) : crossing;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      int unsigned entry;
      list_t       next_list;
      pool_t       next_pool;
      entry = int'(ctl_merge.beat) * NUM_INPUTS + p;
      next_list = insert(list, jet_merge[p]);
      next_pool = pool;
      next_pool[entry] = jet_merge[p];
      jet_fresh[p] = fresh(jet_merge[p], pool);
      insert_kept[p] = !(ctl_merge.valid && ctl_merge.beat <= BEAT_LAST && pool[entry] == '0 &&
                         jet_fresh[p] && top_four_of(list, pool)) ||
          top_four_of(next_list, next_pool);
      list = next_list;
      pool = next_pool;
    end
  end

  // No two present jets of one input share a place in a crossing, and the
  // bank holds, so every key of the crossing is distinct.
  logic beat_distinct;

  assign beat_distinct = !ctl_merge.valid || jet_fresh == '1;

  // Every stage keeps the beat rules, and a beat other than beat 0 has its
  // predecessor one stage on or already merged.
  logic pipeline_legal;

  always_comb begin
    pipeline_legal = 1'b1;
    for (int unsigned stage = 0; stage < NETWORK_DELAY; stage++) begin
      if (ctl_q[stage].valid && !(ctl_q[stage].beat <= BEAT_LAST &&
                                  ctl_q[stage].first == (ctl_q[stage].beat == '0) &&
                                  ctl_q[stage].last == (ctl_q[stage].beat == BEAT_LAST))) begin
        pipeline_legal = 1'b0;
      end
      if (stage + 1 < NETWORK_DELAY && ctl_q[stage].valid && !ctl_q[stage].first &&
          !(ctl_q[stage+1].valid && ctl_q[stage].beat == ctl_q[stage+1].beat + 1'b1)) begin
        pipeline_legal = 1'b0;
      end
    end
    if (ctl_q[0].valid && beat_count_q != ctl_q[0].beat + 1'b1) begin
      pipeline_legal = 1'b0;
    end
    if (ctl_merge.valid && !ctl_merge.first &&
        !(list_seen_q && ctl_merge.beat == copy_beat_q + 1'b1)) begin
      pipeline_legal = 1'b0;
    end
    if (list_seen_q && copy_beat_q > BEAT_LAST) begin
      pipeline_legal = 1'b0;
    end
  end

  logic reference_packed;
  logic reference_top;
  logic reference_ranked;
  logic crossing_distinct;
  logic running_matched;
  logic result_matched;

  assign reference_packed = packed_list(reference_q);
  assign reference_top = top_four_of(reference_q, crossing);
  assign reference_ranked = reference_q == top_of_crossing(crossing);
  assign crossing_distinct = distinct_pool(crossing);
  assign running_matched = running_top == reference_q;
  assign result_matched    = merge_feature_top_s13 == reference_q &&
      merge_feature_xing_s13 == result_xing_q;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The network and merge lemmas are proved from the input rules alone. The
  // running proof assumes them over the same instance, and the reference
  // proof assumes the insertion lemma, which holds for every harness state.
`ifdef FORMAL
  // The proof starts from this value, and reset is held in that first cycle.
  /* verilator lint_off PROCASSINIT */
  logic initial_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  m_reset :
  assume property (@(posedge clk) rst_n == !initial_q);
  m_idle_in_reset :
  assume property (@(posedge clk) rst_n || !input_merge_valid_s2);
  m_beat_order :
  assume property (@(posedge clk) !rst_n || beat_order_legal);
  m_bank_stable :
  assume property (@(posedge clk) !rst_n || bank_stable);
  m_beat_format :
  assume property (@(posedge clk) !rst_n || beat_format_legal);

`ifdef PROVE_NETWORK
  l_network_ctl :
  assert property (@(posedge clk) !rst_n || network_ctl_match);
  l_network_sorted :
  assert property (@(posedge clk) !rst_n || !ctl_merge.valid || network_sorted);
`elsif PROVE_STEP
  l_merge_step :
  assert property (@(posedge clk) !rst_n || !network_valid || !merge_inputs_sorted || merge_matched);
`elsif PROVE_INSERT
  l_insert_kept :
  assert property (@(posedge clk) !rst_n || insert_kept == '1);
`elsif PROVE_REFERENCE
  m_beat_distinct :
  assume property (@(posedge clk) !rst_n || beat_distinct);
  m_insert_kept :
  assume property (@(posedge clk) !rst_n || insert_kept == '1);

  l_pipeline_legal :
  assert property (@(posedge clk) !rst_n || pipeline_legal);
  l_reference_top :
  assert property (@(posedge clk) !rst_n || !list_seen_q || reference_top);
`else
  m_network_ctl :
  assume property (@(posedge clk) !rst_n || network_ctl_match);
  m_network_sorted :
  assume property (@(posedge clk) !rst_n || !ctl_merge.valid || network_sorted);
  m_merge_step :
  assume property (@(posedge clk) !rst_n || !network_valid || !merge_inputs_sorted || merge_matched);

  a_pipeline_legal :
  assert property (@(posedge clk) !rst_n || pipeline_legal);
  a_reference_packed :
  assert property (@(posedge clk) !rst_n || reference_packed);
  a_running :
  assert property (@(posedge clk) !rst_n || !list_seen_q || running_matched);
  a_result_timing :
  assert property (@(posedge clk) !rst_n || merge_feature_valid_s13 == result_due);
  a_result :
  assert property (@(posedge clk) !rst_n || !merge_feature_valid_s13 || result_matched);

  c_full_list :
  cover property (@(posedge clk) rst_n && merge_feature_valid_s13 && merge_feature_top_s13[TOP_JETS-1].valid &&
                  merge_feature_top_s13[0].et == merge_feature_top_s13[TOP_JETS-1].et);
  c_short_list :
  cover property (@(posedge clk) rst_n && merge_feature_valid_s13 && merge_feature_top_s13[1].valid &&
                  !merge_feature_top_s13[2].valid);
`endif
`else
  m_beat_order :
  assume property (@(posedge clk) disable iff (!rst_n) beat_order_legal);
  m_bank_stable :
  assume property (@(posedge clk) disable iff (!rst_n) bank_stable);
  m_beat_format :
  assume property (@(posedge clk) disable iff (!rst_n) beat_format_legal);
  m_beat_distinct :
  assume property (@(posedge clk) disable iff (!rst_n) beat_distinct);

  l_network_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) network_ctl_match)
  else $error("sort network control out of step");
  l_network_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_merge.valid |-> network_sorted)
  else $error("sort network output is not the sorted beat");
  l_merge_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    network_valid && merge_inputs_sorted |-> merge_matched)
  else $error("merge differs from the top four of both lists");
  l_insert_kept :
  assert property (@(posedge clk) disable iff (!rst_n) insert_kept == '1)
  else $error("an insertion lost the top four of its pool");
  l_pipeline_legal :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_legal)
  else $error("beat stages break the input rules");
  l_crossing_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) list_seen_q |-> crossing_distinct)
  else $error("two jets of the crossing share a key");
  l_reference_top :
  assert property (@(posedge clk) disable iff (!rst_n) list_seen_q |-> reference_top)
  else $error("reference list is not the top four of the crossing");
  s_reference_ranked :
  assert property (@(posedge clk) disable iff (!rst_n) list_seen_q |-> reference_ranked)
  else $error("reference list is not the ranked crossing");
  a_reference_packed :
  assert property (@(posedge clk) disable iff (!rst_n) reference_packed)
  else $error("reference list out of order");
  a_running :
  assert property (@(posedge clk) disable iff (!rst_n) list_seen_q |-> running_matched)
  else $error("running list differs from the reference");
  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) merge_feature_valid_s13 == result_due)
  else $error("top four not %0d cycles after the last beat", RESULT_DELAY);
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) merge_feature_valid_s13 |-> result_matched)
  else $error("top four or context differs from the reference");
`endif

endmodule
