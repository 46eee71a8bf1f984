// =============================================================================
// pjt_pf_sort_formal.sv : chained top 13 against a full sort
// =============================================================================
module pjt_pf_sort_formal
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 1,
    parameter int unsigned NUM_TRACK = 1
) (
    input logic                           clk,
    // The reset also disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input stream_ctl_t                    link_sort_ctl_s21,
    input pf_cand_t    [   NUM_TRACK-1:0] link_sort_cand_s21,
    input pf_context_t                    link_sort_context_s21,
    input stream_ctl_t                    puppi_sort_ctl_s37,
    input pf_cand_t    [FINISH_GROUP-1:0] puppi_sort_cand_s37
);

  localparam int unsigned GROUPS = finish_groups(NUM_CALO);
  localparam int unsigned CLUSTERS = CALO_JETS * NUM_CALO;
  localparam int unsigned CHARGED_ENTRIES = LINK_TRACKS * NUM_TRACK;
  localparam int unsigned POOL_ENTRIES = CHARGED_ENTRIES + GROUPS * FINISH_GROUP;
  localparam int unsigned UNION_ENTRIES = TOP_CANDIDATES + FINISH_GROUP;
  localparam int unsigned RANK_W = $clog2(POOL_ENTRIES + 1);
  localparam int unsigned STEP_W = TRACK_SLOT_INDEX_W;
  localparam int unsigned GROUP_W = $clog2(GROUPS + 1);
  localparam int unsigned CHARGED_LAST = CHARGED_CYCLE + LINK_TRACKS - 1;
  localparam int unsigned NEUTRAL_DELAY = NEUTRAL_CYCLE - CHARGED_LAST;
  localparam int unsigned RESULT_DELAY = list_cycle(NUM_CALO) - CHARGED_LAST;
  localparam int unsigned SPACING_W = $clog2(PF_CROSSING_CLOCKS + 1);
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(LINK_TRACKS - 1);

  if (NUM_TRACK > FINISH_GROUP) begin : g_bad_track
    $error("pjt_pf_sort_formal: the harness ranks at most %0d candidates per step", FINISH_GROUP);
  end

  typedef pf_cand_t [TOP_CANDIDATES-1:0] list_t;
  typedef pf_cand_t [FINISH_GROUP-1:0] group_t;
  typedef pf_cand_t [UNION_ENTRIES-1:0] union_t;
  typedef pf_cand_t [POOL_ENTRIES-1:0] pool_t;

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [STEP_W-1:0] step;
  } charged_ctl_t;

  typedef struct packed {
    logic               valid;
    logic               last;
    logic [GROUP_W-1:0] group;
  } neutral_ctl_t;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                             sort_out_valid;
  pf_context_t                      sort_out_context;
  pf_sums_t                         sort_out_sums;
  pf_cand_t    [TOP_CANDIDATES-1:0] sort_out_cand;

  pjt_pf_sort #(
      .NUM_TRACK(NUM_TRACK)
  ) u_sort (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_sort_ctl_s21    (link_sort_ctl_s21),
      .link_sort_cand_s21   (link_sort_cand_s21),
      .link_sort_context_s21(link_sort_context_s21),
      .puppi_sort_ctl_s37   (puppi_sort_ctl_s37),
      .puppi_sort_cand_s37  (puppi_sort_cand_s37),
      .sort_out_valid       (sort_out_valid),
      .sort_out_context     (sort_out_context),
      .sort_out_sums        (sort_out_sums),
      .sort_out_cand        (sort_out_cand)
  );

  // Group stages and held lists inside the unit
  logic                         charged_group_valid;
  logic                         charged_group_first;
  logic                         charged_group_last;
  group_t                       charged_group;
  logic   [        PF_HT_W-1:0] charged_group_ht;
  logic   [        GROUP_W+1:0] charged_group_count;
  list_t                        charged_held;
  logic   [        PF_HT_W-1:0] charged_held_ht;
  logic   [CHARGED_COUNT_W-1:0] charged_held_count;
  list_t                        charged_next;
  logic                         neutral_group_valid;
  logic                         neutral_group_first;
  logic                         neutral_group_last;
  group_t                       neutral_group;
  logic   [        PF_HT_W-1:0] neutral_group_ht;
  logic   [        GROUP_W+1:0] neutral_group_count;
  list_t                        neutral_held;
  logic   [        PF_HT_W-1:0] neutral_held_ht;
  logic   [NEUTRAL_COUNT_W-1:0] neutral_held_count;
  list_t                        neutral_next;
  logic                         neutral_load;

  always_comb begin
    charged_group = '0;
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      charged_group[t] = u_sort.u_charged.group_sorted_q[t];
    end
  end

  assign charged_group_valid = u_sort.u_charged.group_valid_q;
  assign charged_group_first = u_sort.u_charged.group_first_q;
  assign charged_group_last  = u_sort.u_charged.group_last_q;
  assign charged_group_ht    = PF_HT_W'(u_sort.u_charged.group_ht_q);
  assign charged_group_count = (GROUP_W + 2)'(u_sort.u_charged.group_count_q);
  assign charged_held        = u_sort.u_charged.list_q;
  assign charged_held_ht     = u_sort.u_charged.ht_q;
  assign charged_held_count  = u_sort.u_charged.count_q;
  assign charged_next        = u_sort.u_charged.next_list;
  assign neutral_group_valid = u_sort.u_neutral.group_valid_q;
  assign neutral_group_first = u_sort.u_neutral.group_first_q;
  assign neutral_group_last  = u_sort.u_neutral.group_last_q;
  assign neutral_group       = u_sort.u_neutral.group_sorted_q;
  assign neutral_group_ht    = PF_HT_W'(u_sort.u_neutral.group_ht_q);
  assign neutral_group_count = (GROUP_W + 2)'(u_sort.u_neutral.group_count_q);
  assign neutral_held        = u_sort.u_neutral.list_q;
  assign neutral_held_ht     = u_sort.u_neutral.ht_q;
  assign neutral_held_count  = u_sort.u_neutral.count_q;
  assign neutral_next        = u_sort.u_neutral.next_list;
  assign neutral_load        = u_sort.neutral_load_s34;

  // ---------------------------------------------------------------------------
  // Reference order
  // ---------------------------------------------------------------------------
  // Written field by field from the candidate order of the interface: weighted
  // pT, then the lower candidate index. Present candidates go ahead of absent
  // ones.
  // The order reads only the key fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic beats(pf_cand_t challenger, pf_cand_t holder);
    return (challenger.valid != holder.valid) ? challenger.valid :
        (challenger.pt != holder.pt) ? challenger.pt > holder.pt : challenger.index < holder.index;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic same_key(pf_cand_t first, pf_cand_t second);
    return !beats(first, second) && !beats(second, first);
  endfunction

  // The reference proofs keep only the key fields (valid, pT and index) of
  // the harness copies, which drops the other bits from the induction. The
  // reference functions move candidates whole and read only the key, so the
  // result for any other field values follows place by place.
  function automatic pf_cand_t keyed(pf_cand_t cand);
`ifdef PROVE_REFERENCE
    keyed       = '0;
    keyed.valid = cand.valid;
    keyed.pt    = cand.pt;
    keyed.index = cand.index;
`else
    keyed = cand;
`endif
  endfunction

  function automatic group_t keyed_group(group_t group);
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      keyed_group[lane] = keyed(group[lane]);
    end
  endfunction

  function automatic list_t keyed_list(list_t list);
    for (int unsigned slot = 0; slot < TOP_CANDIDATES; slot++) begin
      keyed_list[slot] = keyed(list[slot]);
    end
  endfunction

  function automatic pool_t keyed_pool(pool_t pool);
    for (int unsigned entry = 0; entry < POOL_ENTRIES; entry++) begin
      keyed_pool[entry] = keyed(pool[entry]);
    end
  endfunction

  // Present candidates lead in order, and every slot after them is zero.
  function automatic logic packed_list(list_t list);
    packed_list = 1'b1;
    for (int unsigned slot = 0; slot < TOP_CANDIDATES; slot++) begin
      packed_list = packed_list && (list[slot].valid || list[slot] == '0);
      if (slot > 0) begin
        packed_list = packed_list &&
            (!list[slot].valid || (list[slot-1].valid && !beats(list[slot], list[slot-1])));
      end
    end
  endfunction

  function automatic logic packed_group(group_t group);
    packed_group = 1'b1;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      packed_group = packed_group && (group[lane].valid || group[lane] == '0);
      if (lane > 0) begin
        packed_group = packed_group &&
            (!group[lane].valid || (group[lane-1].valid && !beats(group[lane], group[lane-1])));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference sorts
  // ---------------------------------------------------------------------------
  // An entry's rank counts the entries that beat it and the entries of equal
  // key ahead of it, so ranks are a permutation.
  function automatic union_t rank_union(union_t pool);
    rank_union = '0;
    for (int unsigned entry = 0; entry < UNION_ENTRIES; entry++) begin
      logic [$clog2(UNION_ENTRIES)-1:0] rank;
      rank = '0;
      for (int unsigned other = 0; other < UNION_ENTRIES; other++) begin
        rank = rank + $clog2(UNION_ENTRIES)'(beats(pool[other], pool[entry]) ||
                                             (other < entry && same_key(pool[other], pool[entry])));
      end
      for (int unsigned slot = 0; slot < UNION_ENTRIES; slot++) begin
        rank_union[slot] = rank_union[slot] |
            (pool[entry] & {$bits(pf_cand_t) {rank == $clog2(UNION_ENTRIES)'(slot)}});
      end
    end
  endfunction

  function automatic group_t sorted_group(group_t lanes);
    union_t pool;
    union_t ranked;
    pool = '0;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      pool[lane] = lanes[lane];
    end
    ranked = rank_union(pool);
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      sorted_group[lane] = ranked[lane];
    end
  endfunction

  // One present candidate goes in after every candidate that beats it or ties
  // with it, and the last slot falls off.
  function automatic list_t insert(list_t list, pf_cand_t cand);
    logic [TOP_CANDIDATES-1:0] ahead;
    for (int unsigned slot = 0; slot < TOP_CANDIDATES; slot++) begin
      ahead[slot] = cand.valid && beats(cand, list[slot]);
    end
    insert[0] = ahead[0] ? cand : list[0];
    for (int unsigned slot = 1; slot < TOP_CANDIDATES; slot++) begin
      insert[slot] = !ahead[slot] ? list[slot] : ahead[slot-1] ? list[slot-1] : cand;
    end
  endfunction

  // The candidates of a sorted group go in one after the other.
  function automatic list_t merge_lists(list_t held, group_t group);
    merge_lists = held;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      merge_lists = insert(merge_lists, group[lane]);
    end
  endfunction

  function automatic logic [PF_HT_W-1:0] group_ht(group_t group);
    group_ht = '0;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      group_ht = group_ht + PF_HT_W'(group[lane].pt);
    end
  endfunction

  function automatic logic [GROUP_W+1:0] group_count(group_t group);
    group_count = '0;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      group_count = group_count + (GROUP_W + 2)'(group[lane].valid);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Streams in step with the merges
  // ---------------------------------------------------------------------------
  charged_ctl_t                    charged_ctl;
  group_t                          charged_lanes;
  logic         [      STEP_W-1:0] charged_next_step_q;
  logic         [   SPACING_W-1:0] spacing_q;
  logic         [RESULT_DELAY-1:0] last_history_q;
  neutral_ctl_t                    neutral_ctl;
  charged_ctl_t                    charged_merge_q;
  group_t                          charged_copy_q;
  group_t                          charged_cand_q;
  neutral_ctl_t                    neutral_merge_q;
  group_t                          neutral_copy_q;
  group_t                          neutral_cand_q;
  logic                            load_q;
  logic                            result_due;

  always_comb begin
    charged_ctl       = '0;
    charged_ctl.valid = link_sort_ctl_s21.valid;
    charged_ctl.first = link_sort_ctl_s21.valid && link_sort_ctl_s21.first;
    charged_ctl.last  = link_sort_ctl_s21.valid && link_sort_ctl_s21.last;
    charged_ctl.step  = link_sort_ctl_s21.first ? '0 : charged_next_step_q;
    charged_lanes     = '0;
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      charged_lanes[t] = link_sort_cand_s21[t];
    end
  end

  // Group g of a crossing is due NEUTRAL_DELAY + g cycles after its last
  // charged step.
  always_comb begin
    neutral_ctl = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (last_history_q[NEUTRAL_DELAY-1+g]) begin
        neutral_ctl.valid = 1'b1;
        neutral_ctl.last  = g == GROUPS - 1;
        neutral_ctl.group = GROUP_W'(g);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_next_step_q <= '0;
      spacing_q           <= SPACING_W'(PF_CROSSING_CLOCKS);
      last_history_q      <= '0;
      charged_merge_q     <= '0;
      neutral_merge_q     <= '0;
      load_q              <= 1'b0;
    end else begin
      if (charged_ctl.valid) begin
        charged_next_step_q <= charged_ctl.step + 1'b1;
      end
      if (charged_ctl.first) begin
        spacing_q <= SPACING_W'(1);
      end else if (spacing_q != SPACING_W'(PF_CROSSING_CLOCKS)) begin
        spacing_q <= spacing_q + 1'b1;
      end
      last_history_q  <= {last_history_q[RESULT_DELAY-2:0], charged_ctl.last};
      charged_merge_q <= charged_ctl;
      neutral_merge_q <= neutral_ctl;
      load_q          <= charged_merge_q.valid && charged_merge_q.last;
    end
  end

  always_ff @(posedge clk) begin
    charged_copy_q <= charged_lanes;
    neutral_copy_q <= puppi_sort_cand_s37;
  end

  assign charged_cand_q = keyed_group(charged_copy_q);
  assign neutral_cand_q = keyed_group(neutral_copy_q);

  assign result_due = last_history_q[RESULT_DELAY-1];

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Twelve charged steps on consecutive cycles, each crossing at least 14
  // cycles after the one before. The neutral groups follow at the fixed
  // distance of the pipeline, and absent candidates are all zero.
  logic charged_open;
  logic charged_order_legal;
  logic neutral_order_legal;
  logic lanes_absent_zero;
  logic lanes_placed;

  assign charged_open = charged_merge_q.valid && !charged_merge_q.last;

  assign charged_order_legal = (charged_open ?
      (link_sort_ctl_s21.valid && !link_sort_ctl_s21.first) :
      (!link_sort_ctl_s21.valid ||
       (link_sort_ctl_s21.first && spacing_q == SPACING_W'(PF_CROSSING_CLOCKS)))) &&
      (!link_sort_ctl_s21.valid || link_sort_ctl_s21.last == (charged_ctl.step == STEP_LAST));

  assign neutral_order_legal = puppi_sort_ctl_s37.valid == neutral_ctl.valid &&
      (!neutral_ctl.valid || puppi_sort_ctl_s37.last == neutral_ctl.last);

  always_comb begin
    lanes_absent_zero = 1'b1;
    lanes_placed      = 1'b1;
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      if (link_sort_ctl_s21.valid) begin
        if (!link_sort_cand_s21[t].valid && link_sort_cand_s21[t] != '0) begin
          lanes_absent_zero = 1'b0;
        end
        if (link_sort_cand_s21[t].valid &&
            link_sort_cand_s21[t].index != CAND_INDEX_W'(LINK_TRACKS * t) + CAND_INDEX_W'(charged_ctl.step)) begin
          lanes_placed = 1'b0;
        end
      end
    end
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      if (neutral_ctl.valid) begin
        if (!puppi_sort_cand_s37[lane].valid && puppi_sort_cand_s37[lane] != '0) begin
          lanes_absent_zero = 1'b0;
        end
        if (puppi_sort_cand_s37[lane].valid &&
            (int'(neutral_ctl.group) * FINISH_GROUP + lane >= CLUSTERS ||
             puppi_sort_cand_s37[lane].index != CAND_INDEX_W'(NEUTRAL_INDEX_BASE + lane) +
                 CAND_INDEX_W'(int'(neutral_ctl.group) * FINISH_GROUP))) begin
          lanes_placed = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group lemma
  // ---------------------------------------------------------------------------
  logic charged_group_matched;
  logic neutral_group_matched;
  logic stages_matched;

  assign charged_group_matched = charged_group == sorted_group(
      charged_cand_q
  ) && charged_group_ht == group_ht(
      charged_cand_q
  ) && charged_group_count == group_count(
      charged_cand_q
  );
  assign neutral_group_matched = neutral_group == sorted_group(
      neutral_cand_q
  ) && neutral_group_ht == group_ht(
      neutral_cand_q
  ) && neutral_group_count == group_count(
      neutral_cand_q
  );

  assign stages_matched = charged_group_valid == charged_merge_q.valid &&
      charged_group_first == charged_merge_q.first && charged_group_last == charged_merge_q.last &&
      neutral_group_valid == neutral_merge_q.valid && !neutral_group_first &&
      neutral_group_last == neutral_merge_q.last &&
      neutral_load == load_q && sort_out_valid == result_due;

  // ---------------------------------------------------------------------------
  // Merge step lemma
  // ---------------------------------------------------------------------------
  list_t charged_base;
  list_t neutral_base;
  logic  charged_inputs_sorted;
  logic  charged_step_matched;
  logic  neutral_inputs_sorted;
  logic  neutral_step_matched;

  assign charged_base          = charged_group_first ? list_t'('0) : charged_held;
  assign charged_inputs_sorted = packed_list(charged_base) && packed_group(charged_group);
  assign charged_step_matched  = charged_next == merge_lists(charged_base, charged_group);
  assign neutral_base          = neutral_group_first ? list_t'('0) : neutral_held;
  assign neutral_inputs_sorted = packed_list(neutral_base) && packed_group(neutral_group);
  assign neutral_step_matched  = neutral_next == merge_lists(neutral_base, neutral_group);

  // ---------------------------------------------------------------------------
  // Reference lists and sums
  // ---------------------------------------------------------------------------
  // The charged list is cleared at step 0 and takes every candidate of a step
  // in rank order. The neutral list starts from the final charged list and
  // takes the candidates of every group in rank order.
  list_t                             charged_reference_base;
  list_t                             charged_reference_next;
  list_t                             charged_list_q;
  list_t                             charged_reference_q;
  logic        [        PF_HT_W-1:0] charged_ht_base;
  logic        [CHARGED_COUNT_W-1:0] charged_count_base;
  logic        [        PF_HT_W-1:0] charged_ht_q;
  logic        [CHARGED_COUNT_W-1:0] charged_count_q;
  list_t                             neutral_reference_next;
  list_t                             neutral_list_q;
  list_t                             neutral_reference_q;
  logic        [        PF_HT_W-1:0] neutral_ht_q;
  logic        [NEUTRAL_COUNT_W-1:0] neutral_count_q;
  logic        [CHARGED_COUNT_W-1:0] result_charged_count_q;
  pf_context_t                       charged_context_q;
  pf_context_t                       neutral_context_q;
  logic                              charged_seen_q;
  logic                              neutral_seen_q;
  logic                              context_seen_q;

  assign charged_reference_base = charged_merge_q.first ? list_t'('0) : charged_reference_q;
  assign charged_ht_base        = charged_merge_q.first ? '0 : charged_ht_q;
  assign charged_count_base     = charged_merge_q.first ? '0 : charged_count_q;

  always_comb begin
    charged_reference_next = merge_lists(charged_reference_base, sorted_group(charged_cand_q));
    neutral_reference_next = merge_lists(neutral_reference_q, sorted_group(neutral_cand_q));
  end

  // The lists are reset because the packing invariant reads them at any time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_seen_q <= 1'b0;
      neutral_seen_q <= 1'b0;
      context_seen_q <= 1'b0;
      charged_list_q <= '0;
      neutral_list_q <= '0;
    end else begin
      if (charged_ctl.last) begin
        context_seen_q <= 1'b1;
      end
      if (charged_merge_q.valid) begin
        charged_seen_q <= 1'b1;
        charged_list_q <= charged_reference_next;
      end
      if (load_q) begin
        neutral_seen_q <= 1'b1;
        neutral_list_q <= charged_reference_q;
      end else if (neutral_merge_q.valid) begin
        neutral_list_q <= neutral_reference_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (charged_merge_q.valid) begin
      charged_ht_q    <= charged_ht_base + group_ht(charged_cand_q);
      charged_count_q <= charged_count_base + CHARGED_COUNT_W'(group_count(charged_cand_q));
    end
    if (load_q) begin
      neutral_ht_q           <= charged_ht_q;
      neutral_count_q        <= '0;
      result_charged_count_q <= charged_count_q;
      neutral_context_q      <= charged_context_q;
    end else if (neutral_merge_q.valid) begin
      neutral_ht_q    <= neutral_ht_q + group_ht(neutral_cand_q);
      neutral_count_q <= neutral_count_q + NEUTRAL_COUNT_W'(group_count(neutral_cand_q));
    end
    if (charged_ctl.last) begin
      charged_context_q <= link_sort_context_s21;
    end
  end

  assign charged_reference_q = keyed_list(charged_list_q);
  assign neutral_reference_q = keyed_list(neutral_list_q);

  // ---------------------------------------------------------------------------
  // Crossing so far
  // ---------------------------------------------------------------------------
  // Every candidate merged since step 0 is kept at the place of its index:
  // charged entry 12t + k and neutral entry 12T + c. Places not merged yet
  // are zero. The neutral pool takes the whole charged pool at the hand-over.
  logic  [ STEP_W-1:0] charged_copy_step_q;
  logic  [GROUP_W-1:0] neutral_groups_q;
  pool_t               charged_pool_q;
  pool_t               neutral_pool_q;
  pool_t               charged_pool_next;
  pool_t               neutral_pool_next;
  pool_t               charged_pool;
  pool_t               neutral_pool;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_pool_q <= '0;
      neutral_pool_q <= '0;
    end else begin
      if (charged_merge_q.valid) begin
        charged_pool_q <= charged_pool_next;
      end
      if (load_q) begin
        neutral_pool_q <= charged_pool;
      end else if (neutral_merge_q.valid) begin
        neutral_pool_q <= neutral_pool_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (charged_merge_q.valid) begin
      charged_copy_step_q <= charged_merge_q.step;
    end
    if (load_q) begin
      neutral_groups_q <= '0;
    end else if (neutral_merge_q.valid) begin
      neutral_groups_q <= neutral_merge_q.group + 1'b1;
    end
  end

  assign charged_pool = keyed_pool(charged_pool_q);
  assign neutral_pool = keyed_pool(neutral_pool_q);

  // Candidate index of every place of the pool
  function automatic logic [CAND_INDEX_W-1:0] place_index(int unsigned entry);
    if (entry < CHARGED_ENTRIES) begin
      return CAND_INDEX_W'(entry);
    end
    return CAND_INDEX_W'(NEUTRAL_INDEX_BASE + entry - CHARGED_ENTRIES);
  endfunction

  // Every present candidate stands at the place of its own index, so no two
  // share a key.
  function automatic logic placed_pool(pool_t pool);
    placed_pool = 1'b1;
    for (int unsigned entry = 0; entry < POOL_ENTRIES; entry++) begin
      placed_pool = placed_pool &&
          (pool[entry].valid ? pool[entry].index == place_index(entry) : pool[entry] == '0);
    end
  endfunction

  // Pool place of a present candidate, from its index alone
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned place_of(pf_cand_t cand);
    if (int'(cand.index) < NEUTRAL_INDEX_BASE) begin
      return int'(cand.index);
    end
    return CHARGED_ENTRIES + int'(cand.index) - NEUTRAL_INDEX_BASE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A present candidate fits when its index names a place of the pool.
  function automatic logic fits_pool(pf_cand_t cand);
    return place_of(cand) < POOL_ENTRIES && place_index(place_of(cand)) == cand.index;
  endfunction

  function automatic pool_t add_to_pool(pool_t pool, pf_cand_t cand);
    add_to_pool = pool;
    if (cand.valid && fits_pool(cand)) begin
      add_to_pool[place_of(cand)] = cand;
    end
  endfunction

  // A list is the top 13 of a placed pool when its present candidates are in
  // strict order followed by zeros, each stands in the pool at its own place,
  // and every present candidate of the pool whose index is not listed is
  // beaten by the last. Indices are unique in a placed pool, so a listed
  // index names the candidate.
  function automatic logic top_of(list_t list, pool_t pool);
    top_of = packed_list(list);
    for (int unsigned slot = 0; slot < TOP_CANDIDATES; slot++) begin
      if (slot > 0) begin
        top_of = top_of && (!list[slot].valid || beats(list[slot-1], list[slot]));
      end
      top_of = top_of && (!list[slot].valid || (place_of(list[slot]) < POOL_ENTRIES &&
                                                pool[place_of(list[slot])] == list[slot]));
    end
    for (int unsigned entry = 0; entry < POOL_ENTRIES; entry++) begin
      logic listed;
      listed = 1'b0;
      for (int unsigned slot = 0; slot < TOP_CANDIDATES; slot++) begin
        listed = listed || (list[slot].valid && list[slot].index == place_index(entry));
      end
      top_of = top_of &&
          (!pool[entry].valid || listed || beats(list[TOP_CANDIDATES-1], pool[entry]));
    end
  endfunction

  // A full ranking of a pool, for simulation only
  function automatic list_t top_of_pool(pool_t pool);
    top_of_pool = '0;
    for (int unsigned entry = 0; entry < POOL_ENTRIES; entry++) begin
      logic [RANK_W-1:0] rank;
      rank = '0;
      for (int unsigned other = 0; other < POOL_ENTRIES; other++) begin
        rank = rank + RANK_W'(beats(pool[other], pool[entry]) ||
                              (other < entry && same_key(pool[other], pool[entry])));
      end
      for (int unsigned slot = 0; slot < TOP_CANDIDATES; slot++) begin
        top_of_pool[slot] = top_of_pool[slot] |
            (pool[entry] & {$bits(pf_cand_t) {rank == RANK_W'(slot)}});
      end
    end
  endfunction

  // Insertions of one charged step and of one neutral group in rank order,
  // each with the pool it must rank
  function automatic logic kept(list_t list, pool_t pool, pf_cand_t cand);
    logic premise;
    premise = placed_pool(pool) && cand.valid && fits_pool(cand) && pool[place_of(cand)] == '0;
    premise = premise && top_of(list, pool);
    return !premise || top_of(insert(list, cand), add_to_pool(pool, cand));
  endfunction

  // Charged places after step k and every neutral place are still empty.
  function automatic logic steps_clear(pool_t pool, logic [STEP_W-1:0] steps);
    steps_clear = 1'b1;
    for (int unsigned entry = 0; entry < POOL_ENTRIES; entry++) begin
      if (entry >= CHARGED_ENTRIES || STEP_W'(entry % LINK_TRACKS) > steps) begin
        steps_clear = steps_clear && pool[entry] == '0;
      end
    end
  endfunction

  // Present lanes of step k stand at their own places.
  function automatic logic step_placed(group_t lanes, logic [STEP_W-1:0] step);
    step_placed = 1'b1;
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      if (lanes[t].valid && lanes[t].index != place_index(LINK_TRACKS * t + int'(step))) begin
        step_placed = 1'b0;
      end
    end
  endfunction

  // Absent lanes and the lanes past the last link are zero.
  function automatic logic step_absent_zero(group_t lanes);
    step_absent_zero = 1'b1;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      if ((lane >= NUM_TRACK || !lanes[lane].valid) && lanes[lane] != '0) begin
        step_absent_zero = 1'b0;
      end
    end
  endfunction

  // Neutral places of group g and later are still empty.
  function automatic logic groups_clear(pool_t pool, logic [GROUP_W-1:0] groups);
    groups_clear = 1'b1;
    for (int unsigned entry = CHARGED_ENTRIES; entry < POOL_ENTRIES; entry++) begin
      if (GROUP_W'((entry - CHARGED_ENTRIES) / FINISH_GROUP) >= groups) begin
        groups_clear = groups_clear && pool[entry] == '0;
      end
    end
  endfunction

  // Present lanes of group g stand at their own places.
  function automatic logic group_placed(group_t lanes, logic [GROUP_W-1:0] group);
    group_placed = 1'b1;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      if (lanes[lane].valid && (int'(group) * FINISH_GROUP + lane >= CLUSTERS ||
                                lanes[lane].index != place_index(
              CHARGED_ENTRIES + int'(group) * FINISH_GROUP + lane
          ))) begin
        group_placed = 1'b0;
      end
    end
  endfunction

  function automatic logic group_absent_zero(group_t lanes);
    group_absent_zero = 1'b1;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      if (!lanes[lane].valid && lanes[lane] != '0) begin
        group_absent_zero = 1'b0;
      end
    end
  endfunction

  // The insertions of one sorted group, each from the list and pool the
  // ones before it leave
  function automatic logic [FINISH_GROUP-1:0] group_insertions_kept(list_t list, pool_t pool,
                                                                    group_t sorted);
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      group_insertions_kept[lane] = kept(list, pool, sorted[lane]);
      list = insert(list, sorted[lane]);
      pool = add_to_pool(pool, sorted[lane]);
    end
  endfunction

  function automatic pool_t add_group(pool_t pool, group_t sorted);
    add_group = pool;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      add_group = add_to_pool(add_group, sorted[lane]);
    end
  endfunction

  // One charged step, from an empty list at step 0 and otherwise from any
  // reference state that is the top 13 of a placed pool, in the terms of the
  // charged invariant.
  function automatic logic step_kept(list_t list, pool_t pool, group_t lanes, logic first,
                                     logic [STEP_W-1:0] step, logic [STEP_W-1:0] steps, logic seen);
    list_t  base_list;
    pool_t  base_pool;
    group_t sorted;
    list_t  next_list;
    pool_t  next_pool;
    logic   premise;
    logic   result;
    base_list = first ? list_t'('0) : list;
    base_pool = first ? pool_t'('0) : pool;
    sorted = sorted_group(lanes);
    next_list = merge_lists(base_list, sorted);
    next_pool = add_group(base_pool, sorted);
    premise = step <= STEP_LAST && first == (step == '0) && step_placed(lanes, step) &&
        step_absent_zero(lanes) && (first || (seen && step == steps + 1'b1 && placed_pool(pool) &&
                                              steps_clear(pool, steps) && top_of(list, pool)));
    result = placed_pool(next_pool) && steps_clear(next_pool, step) && top_of(next_list, next_pool);
    return !premise || result;
  endfunction

  // One neutral group merged from any reference state that is the top 13 of
  // a placed pool keeps the list the top 13 of the pool with the group added.
  // Its premise and result are written with the terms of the neutral
  // invariant, so the reference proof only has to match them.
  function automatic logic group_kept(list_t list, pool_t pool, group_t lanes,
                                      logic [GROUP_W-1:0] group, logic [GROUP_W-1:0] groups);
    group_t sorted;
    list_t  next_list;
    pool_t  next_pool;
    logic   premise;
    logic   result;
    sorted = sorted_group(lanes);
    next_list = merge_lists(list, sorted);
    next_pool = add_group(pool, sorted);
    premise = group < GROUP_W'(GROUPS) && group == groups && group_placed(lanes, group) &&
        group_absent_zero(lanes) && placed_pool(pool) && groups_clear(pool, groups) &&
        top_of(list, pool);
    result = placed_pool(next_pool) && groups_clear(next_pool, group + 1'b1) &&
        top_of(next_list, next_pool);
    return !premise || result;
  endfunction

  group_t                    charged_sorted;
  group_t                    neutral_sorted;
  pool_t                     charged_pool_base;
  logic   [FINISH_GROUP-1:0] charged_insertions_kept;
  logic   [FINISH_GROUP-1:0] charged_kept;
  logic                      charged_step_kept;
  logic   [FINISH_GROUP-1:0] neutral_kept;
  logic                      neutral_group_kept;

  assign charged_sorted = sorted_group(charged_cand_q);
  assign neutral_sorted = sorted_group(neutral_cand_q);

  assign charged_pool_base = charged_merge_q.first ? pool_t'('0) : charged_pool;
  assign charged_insertions_kept = group_insertions_kept(
      charged_reference_base, charged_pool_base, charged_sorted
  );
  assign charged_kept = charged_merge_q.valid ? charged_insertions_kept : '1;
  assign charged_pool_next = add_group(charged_pool_base, charged_sorted);
  assign charged_step_kept = !charged_merge_q.valid || step_kept(
      charged_reference_q,
      charged_pool,
      charged_cand_q,
      charged_merge_q.first,
      charged_merge_q.step,
      charged_copy_step_q,
      charged_seen_q
  );

  assign neutral_kept = neutral_merge_q.valid ? group_insertions_kept(
      neutral_reference_q, neutral_pool, neutral_sorted
  ) : '1;
  assign neutral_pool_next = add_group(neutral_pool, neutral_sorted);
  assign neutral_group_kept = !neutral_merge_q.valid || group_kept(
      neutral_reference_q, neutral_pool, neutral_cand_q, neutral_merge_q.group, neutral_groups_q
  );

  // ---------------------------------------------------------------------------
  // Harness invariants
  // ---------------------------------------------------------------------------
  // The stages keep the stream rules, a step other than step 0 has its
  // predecessor already merged, and the copies hold candidates at their own
  // places.
  logic pipeline_legal;

  always_comb begin
    pipeline_legal = 1'b1;
    if (charged_merge_q.valid && !(charged_merge_q.step <= STEP_LAST &&
                                   charged_merge_q.first == (charged_merge_q.step == '0) &&
                                   charged_merge_q.last == (charged_merge_q.step == STEP_LAST))) begin
      pipeline_legal = 1'b0;
    end
    if (charged_merge_q.valid && charged_next_step_q != charged_merge_q.step + 1'b1) begin
      pipeline_legal = 1'b0;
    end
    if (charged_merge_q.valid && !charged_merge_q.first &&
        !(charged_seen_q && charged_merge_q.step == charged_copy_step_q + 1'b1)) begin
      pipeline_legal = 1'b0;
    end
    if (charged_seen_q && charged_copy_step_q > STEP_LAST) begin
      pipeline_legal = 1'b0;
    end
    if (charged_merge_q.valid && charged_merge_q.step != STEP_W'(spacing_q - 1'b1)) begin
      pipeline_legal = 1'b0;
    end
    // The last step of the crossing before is at least three cycles behind
    // step k of this one, and its groups follow in their own order.
    for (int unsigned i = 0; i < RESULT_DELAY; i++) begin
      if (last_history_q[i] && charged_merge_q.valid && i > 0 && i < int'(charged_merge_q.step) + 3) begin
        pipeline_legal = 1'b0;
      end
      if (last_history_q[i] && i >= 2 && !(neutral_seen_q && int'(neutral_groups_q) ==
                                            (i <= NEUTRAL_DELAY ? 0 : (i - NEUTRAL_DELAY > GROUPS ?
                                             GROUPS : i - NEUTRAL_DELAY)))) begin
        pipeline_legal = 1'b0;
      end
    end
    if ($countones(last_history_q) > 1) begin
      pipeline_legal = 1'b0;
    end
    if (neutral_merge_q.valid && !(neutral_merge_q.group < GROUP_W'(GROUPS) &&
                                   last_history_q[NEUTRAL_DELAY+int'(neutral_merge_q.group)] &&
                                   neutral_merge_q.last == (neutral_merge_q.group == GROUP_W'(GROUPS - 1)) &&
                                   neutral_seen_q && neutral_groups_q == neutral_merge_q.group)) begin
      pipeline_legal = 1'b0;
    end
    if (last_history_q[0] != (charged_merge_q.valid && charged_merge_q.last)) begin
      pipeline_legal = 1'b0;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (last_history_q[NEUTRAL_DELAY+g] &&
          !(neutral_merge_q.valid && neutral_merge_q.group == GROUP_W'(g))) begin
        pipeline_legal = 1'b0;
      end
    end
    if (last_history_q != '0 && !context_seen_q) begin
      pipeline_legal = 1'b0;
    end
    if (load_q != last_history_q[1]) begin
      pipeline_legal = 1'b0;
    end
    if (last_history_q[1] && !(charged_seen_q && charged_copy_step_q == STEP_LAST)) begin
      pipeline_legal = 1'b0;
    end
    if (neutral_seen_q && neutral_groups_q > GROUP_W'(GROUPS)) begin
      pipeline_legal = 1'b0;
    end
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      if (charged_merge_q.valid && (lane >= NUM_TRACK || !charged_cand_q[lane].valid) &&
          charged_cand_q[lane] != '0) begin
        pipeline_legal = 1'b0;
      end
      if (neutral_merge_q.valid && !neutral_cand_q[lane].valid && neutral_cand_q[lane] != '0) begin
        pipeline_legal = 1'b0;
      end
    end
  end

  // Candidates at the merge stage stand at their own places.
  logic stages_placed;

  always_comb begin
    stages_placed = 1'b1;
    if (charged_merge_q.valid && !step_placed(charged_cand_q, charged_merge_q.step)) begin
      stages_placed = 1'b0;
    end
    if (neutral_merge_q.valid && !group_placed(neutral_cand_q, neutral_merge_q.group)) begin
      stages_placed = 1'b0;
    end
  end

  logic charged_placed;
  logic neutral_placed;
  logic charged_reference_packed;
  logic neutral_reference_packed;
  logic charged_reference_top;
  logic neutral_reference_top;
  logic charged_reference_ranked;
  logic neutral_reference_ranked;
  logic charged_running;
  logic neutral_running;
  logic result_matched;
  logic charged_context_matched;
  logic context_matched;

  // Places not merged yet are zero: charged steps after the last one merged,
  // and neutral groups after the last one merged.
  always_comb begin
    charged_placed = placed_pool(charged_pool) && steps_clear(charged_pool, charged_copy_step_q);
    neutral_placed = placed_pool(neutral_pool) && groups_clear(neutral_pool, neutral_groups_q);
  end
  assign charged_reference_packed = packed_list(charged_reference_q);
  assign neutral_reference_packed = packed_list(neutral_reference_q);
  assign charged_reference_top = top_of(charged_reference_q, charged_pool);
  assign neutral_reference_top = top_of(neutral_reference_q, neutral_pool);
`ifndef FORMAL
  assign charged_reference_ranked = charged_reference_q == top_of_pool(charged_pool);
  assign neutral_reference_ranked = neutral_reference_q == top_of_pool(neutral_pool);
`else
  assign charged_reference_ranked = 1'b1;
  assign neutral_reference_ranked = 1'b1;
`endif
  assign charged_running = charged_held == charged_reference_q && charged_held_ht == charged_ht_q &&
      charged_held_count == charged_count_q;
  assign neutral_running = neutral_held == neutral_reference_q && neutral_held_ht == neutral_ht_q &&
      neutral_held_count == neutral_count_q;
  assign charged_context_matched = !context_seen_q || u_sort.charged_context_q == charged_context_q;
  assign context_matched = !neutral_seen_q || (u_sort.neutral_context_q == neutral_context_q &&
                                               u_sort.neutral_charged_count_q == result_charged_count_q);
  assign result_matched = sort_out_cand == neutral_reference_q && sort_out_sums.ht == neutral_ht_q &&
      sort_out_sums.charged_count == result_charged_count_q &&
      sort_out_sums.neutral_count == neutral_count_q && sort_out_context == neutral_context_q;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The group and step lemmas are proved from the input rules alone. The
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
  assume property (@(posedge clk) rst_n || (!link_sort_ctl_s21.valid && !puppi_sort_ctl_s37.valid));
  m_charged_order :
  assume property (@(posedge clk) !rst_n || charged_order_legal);
  m_neutral_order :
  assume property (@(posedge clk) !rst_n || neutral_order_legal);
  m_absent_zero :
  assume property (@(posedge clk) !rst_n || lanes_absent_zero);

`ifdef PROVE_GROUP
  l_stages :
  assert property (@(posedge clk) !rst_n || pipeline_legal && stages_matched);
  l_charged_group :
  assert property (@(posedge clk) !rst_n || !charged_merge_q.valid || charged_group_matched);
  l_neutral_group :
  assert property (@(posedge clk) !rst_n || !neutral_merge_q.valid || neutral_group_matched);
`elsif PROVE_STEP
  l_charged_step :
  assert property (@(posedge clk) !rst_n || !charged_group_valid || !charged_inputs_sorted || charged_step_matched);
  l_neutral_step :
  assert property (@(posedge clk) !rst_n || !neutral_group_valid || !neutral_inputs_sorted || neutral_step_matched);
`elsif PROVE_INSERT
  // One insertion with a free list, pool and candidate, held from the first
  // cycle, so the lemma covers every instance that the reference proof takes.
  list_t    lemma_list_q;
  pool_t    lemma_pool_q;
  pf_cand_t lemma_cand_q;

  always_ff @(posedge clk) begin
    lemma_list_q <= lemma_list_q;
    lemma_pool_q <= lemma_pool_q;
    lemma_cand_q <= lemma_cand_q;
  end

  l_insert_kept :
  assert property (@(posedge clk) kept(lemma_list_q, lemma_pool_q, lemma_cand_q));
`elsif PROVE_REFERENCE
  m_placed :
  assume property (@(posedge clk) !rst_n || lanes_placed);
`ifdef PROVE_MERGE
  // One neutral group with a free list, pool and group, held from the first
  // cycle, so the lemma covers every merge that the neutral proof takes.
  list_t                lemma_list_q;
  pool_t                lemma_pool_q;
  group_t               lemma_lanes_q;
  logic   [GROUP_W-1:0] lemma_group_q;
  logic   [GROUP_W-1:0] lemma_groups_q;
  list_t                lemma_list;
  pool_t                lemma_pool;
  group_t               lemma_lanes;

  always_ff @(posedge clk) begin
    lemma_list_q   <= lemma_list_q;
    lemma_pool_q   <= lemma_pool_q;
    lemma_lanes_q  <= lemma_lanes_q;
    lemma_group_q  <= lemma_group_q;
    lemma_groups_q <= lemma_groups_q;
  end

  assign lemma_list  = keyed_list(lemma_list_q);
  assign lemma_pool  = keyed_pool(lemma_pool_q);
  assign lemma_lanes = keyed_group(lemma_lanes_q);

`ifdef PROVE_CHARGED
  logic              lemma_first_q;
  logic              lemma_seen_q;
  logic [STEP_W-1:0] lemma_step_q;
  logic [STEP_W-1:0] lemma_steps_q;

  always_ff @(posedge clk) begin
    lemma_first_q <= lemma_first_q;
    lemma_seen_q  <= lemma_seen_q;
    lemma_step_q  <= lemma_step_q;
    lemma_steps_q <= lemma_steps_q;
  end

  m_insertions_kept :
  assume property (@(posedge clk) group_insertions_kept(
      lemma_first_q ? list_t'('0) : lemma_list,
      lemma_first_q ? pool_t'('0) : lemma_pool,
      sorted_group(
          lemma_lanes)
  ) == '1);

  l_step_kept :
  assert property (@(posedge clk) step_kept(
      lemma_list, lemma_pool, lemma_lanes, lemma_first_q, lemma_step_q, lemma_steps_q, lemma_seen_q
  ));
`else
  m_insertions_kept :
  assume property (@(posedge clk) group_insertions_kept(
      lemma_list, lemma_pool, sorted_group(lemma_lanes)
  ) == '1);

  l_group_kept :
  assert property (@(posedge clk) group_kept(
      lemma_list, lemma_pool, lemma_lanes, lemma_group_q, lemma_groups_q
  ));
`endif
`elsif PROVE_CHARGED
  m_charged_step_kept :
  assume property (@(posedge clk) !rst_n || charged_step_kept);
  m_pipeline_legal :
  assume property (@(posedge clk) !rst_n || pipeline_legal);

  l_charged_placed :
  assert property (@(posedge clk) !rst_n || stages_placed && (!charged_seen_q || charged_placed));
  l_charged_reference_top :
  assert property (@(posedge clk) !rst_n || !charged_seen_q || charged_reference_top);
`else
  m_neutral_group_kept :
  assume property (@(posedge clk) !rst_n || neutral_group_kept);
  m_pipeline_legal :
  assume property (@(posedge clk) !rst_n || pipeline_legal);
  m_charged_placed :
  assume property (@(posedge clk) !rst_n || stages_placed && (!charged_seen_q || charged_placed));
  m_charged_reference_top :
  assume property (@(posedge clk) !rst_n || !charged_seen_q || charged_reference_top);

  l_neutral_placed :
  assert property (@(posedge clk) !rst_n || !neutral_seen_q || neutral_placed);
  l_neutral_reference_top :
  assert property (@(posedge clk) !rst_n || !neutral_seen_q || neutral_reference_top);
`endif
`else
  m_stages :
  assume property (@(posedge clk) !rst_n || pipeline_legal && stages_matched);
  m_charged_group :
  assume property (@(posedge clk) !rst_n || !charged_merge_q.valid || charged_group_matched);
  m_neutral_group :
  assume property (@(posedge clk) !rst_n || !neutral_merge_q.valid || neutral_group_matched);
  m_charged_step :
  assume property (@(posedge clk) !rst_n || !charged_group_valid || !charged_inputs_sorted || charged_step_matched);
  m_neutral_step :
  assume property (@(posedge clk) !rst_n || !neutral_group_valid || !neutral_inputs_sorted || neutral_step_matched);

`ifdef PROVE_CHARGED
  l_charged_packed :
  assert property (@(posedge clk) !rst_n || charged_reference_packed);
  l_charged_running :
  assert property (@(posedge clk) !rst_n || (!charged_seen_q || charged_running) && charged_context_matched);
`else
  m_charged_packed :
  assume property (@(posedge clk) !rst_n || charged_reference_packed);
  m_charged_running :
  assume property (@(posedge clk) !rst_n || (!charged_seen_q || charged_running) && charged_context_matched);

  a_neutral_packed :
  assert property (@(posedge clk) !rst_n || neutral_reference_packed);
  a_neutral_running :
  assert property (@(posedge clk) !rst_n || !neutral_seen_q || neutral_running);
  a_context :
  assert property (@(posedge clk) !rst_n || context_matched);
  a_result :
  assert property (@(posedge clk) !rst_n || !sort_out_valid || result_matched);

  c_full_list :
  cover property (@(posedge clk) rst_n && sort_out_valid && sort_out_cand[TOP_CANDIDATES-1].valid &&
                  sort_out_cand[TOP_CANDIDATES-1].neutral && !sort_out_cand[0].neutral);
  c_back_to_back :
  cover property (@(posedge clk) rst_n && sort_out_valid && charged_group_valid);
`endif
`endif
`else
  m_charged_order :
  assume property (@(posedge clk) disable iff (!rst_n) charged_order_legal);
  m_neutral_order :
  assume property (@(posedge clk) disable iff (!rst_n) neutral_order_legal);
  m_absent_zero :
  assume property (@(posedge clk) disable iff (!rst_n) lanes_absent_zero);
  m_placed :
  assume property (@(posedge clk) disable iff (!rst_n) lanes_placed);

  l_stages :
  assert property (@(posedge clk) disable iff (!rst_n) stages_matched)
  else $error("merge stages out of step with the streams");
  l_pipeline_legal :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_legal)
  else $error("stream stages break the input rules");
  l_charged_group :
  assert property (@(posedge clk) disable iff (!rst_n) charged_merge_q.valid |-> charged_group_matched)
  else $error("charged group stage is not its sorted step");
  l_neutral_group :
  assert property (@(posedge clk) disable iff (!rst_n) neutral_merge_q.valid |-> neutral_group_matched)
  else $error("neutral group stage is not its sorted group");
  l_charged_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    charged_group_valid && charged_inputs_sorted |-> charged_step_matched)
  else $error("charged merge differs from the top 13 of both lists");
  l_neutral_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    neutral_group_valid && neutral_inputs_sorted |-> neutral_step_matched)
  else $error("neutral merge differs from the top 13 of both lists");
  l_insert_kept :
  assert property (@(posedge clk) disable iff (!rst_n) {charged_kept, neutral_kept} == '1)
  else $error("an insertion lost the top 13 of its pool");
  l_merge_kept :
  assert property (@(posedge clk) disable iff (!rst_n) charged_step_kept && neutral_group_kept)
  else $error("a charged step or neutral group lost the top 13 of its pool");
  l_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
    stages_placed && (!charged_seen_q || charged_placed) && (!neutral_seen_q || neutral_placed))
  else $error("a copied candidate is off its place");
  l_reference_top :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!charged_seen_q || charged_reference_top) && (!neutral_seen_q || neutral_reference_top))
  else $error("reference list is not the top 13 of the crossing");
  s_reference_ranked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!charged_seen_q || charged_reference_ranked) && (!neutral_seen_q || neutral_reference_ranked))
  else $error("reference list is not the ranked crossing");
  a_reference_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
    charged_reference_packed && neutral_reference_packed)
  else $error("reference list out of order");
  a_charged_running :
  assert property (@(posedge clk) disable iff (!rst_n) charged_seen_q |-> charged_running)
  else $error("charged register differs from the reference");
  a_neutral_running :
  assert property (@(posedge clk) disable iff (!rst_n) neutral_seen_q |-> neutral_running)
  else $error("neutral register differs from the reference");
  a_context :
  assert property (@(posedge clk) disable iff (!rst_n) charged_context_matched && context_matched)
  else $error("held context differs from the reference");
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> result_matched)
  else $error("top 13, sums or context differ from the reference");
`endif

endmodule
