// =============================================================================
// pjt_sort_formal.sv : streaming merge against a reference top six
// =============================================================================
module pjt_sort_formal
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS      = 4,
    parameter int unsigned NUM_CANDIDATES = 3
) (
    input logic                           clk,
    // The reset also disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input ring_ctl_t                      seed_sort_ctl_s10,
    input jet_t      [NUM_CANDIDATES-1:0] seed_sort_cand_s10
);

  localparam int unsigned NETWORK_DELAY = 15 - 10;
  localparam int unsigned CROSSING = NUM_RINGS * NUM_CANDIDATES;
  localparam int unsigned POOL = CROSSING > 2 * JETS ? CROSSING : 2 * JETS;

  typedef jet_t [NUM_CANDIDATES-1:0] ring_cands_t;
  typedef jet_t [JETS-1:0] list_t;
  typedef jet_t [POOL-1:0] pool_t;

  if (NUM_CANDIDATES > JETS) begin : g_bad_candidates
    $error("pjt_sort_formal: more candidates per ring than list slots");
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic sort_out_valid_s16;
  top_t sort_out_top_s16;

  pjt_sort #(
      .NUM_RINGS     (NUM_RINGS),
      .NUM_CANDIDATES(NUM_CANDIDATES)
  ) u_sort (
      .clk               (clk),
      .rst_n             (rst_n),
      .seed_sort_ctl_s10 (seed_sort_ctl_s10),
      .seed_sort_cand_s10(seed_sort_cand_s10),
      .sort_out_valid_s16(sort_out_valid_s16),
      .sort_out_top_s16  (sort_out_top_s16)
  );

  // Ports of the ring network inside the unit
  ring_ctl_t network_ctl_s15;
  list_t     network_jet_s15;

  assign network_ctl_s15 = u_sort.u_network.out_ctl;
  assign network_jet_s15 = u_sort.u_network.out_jet;

  // ---------------------------------------------------------------------------
  // Reference order
  // ---------------------------------------------------------------------------
  // Written field by field rather than as the unit's packed key. Every field
  // takes part, so two jets tie only when they are equal.
  function automatic logic beats(jet_t challenger, jet_t holder);
    if (challenger.valid != holder.valid) begin
      return challenger.valid;
    end
    if (challenger.et != holder.et) begin
      return challenger.et > holder.et;
    end
    if (challenger.eta != holder.eta) begin
      return challenger.eta < holder.eta;
    end
    return challenger.phi < holder.phi;
  endfunction

  function automatic logic sorted(list_t list);
    sorted = 1'b1;
    for (int unsigned slot = 1; slot < JETS; slot++) begin
      if (beats(list[slot], list[slot-1])) begin
        sorted = 1'b0;
      end
    end
  endfunction

  // Valid jets lead in order, and every slot after them is zero.
  function automatic logic packed_list(list_t list);
    packed_list = 1'b1;
    for (int unsigned slot = 0; slot < JETS; slot++) begin
      if (!list[slot].valid && list[slot] != '0) begin
        packed_list = 1'b0;
      end
      if (slot > 0 && list[slot].valid &&
          !(list[slot-1].valid && !beats(list[slot], list[slot-1]))) begin
        packed_list = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference sorts
  // ---------------------------------------------------------------------------
  // A pool entry's rank is the number of entries that beat it, plus the equal
  // entries ahead of it in the pool, so ranks are a permutation and the top
  // of the pool needs no sorting network.
  function automatic list_t top_of_pool(pool_t pool);
    top_of_pool = '0;
    for (int unsigned entry = 0; entry < POOL; entry++) begin
      logic [$clog2(POOL)-1:0] rank;
      rank = '0;
      for (int unsigned other = 0; other < POOL; other++) begin
        if (beats(pool[other], pool[entry]) || (other < entry && pool[other] == pool[entry])) begin
          rank = rank + 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < JETS; slot++) begin
        if (rank == $clog2(POOL)'(slot)) begin
          top_of_pool[slot] = pool[entry];
        end
      end
    end
  endfunction

  function automatic list_t sorted_ring(ring_cands_t cands);
    pool_t pool;
    pool = '0;
    for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
      pool[i] = cands[i];
    end
    return top_of_pool(pool);
  endfunction

  function automatic list_t top_of_union(list_t first, list_t second);
    pool_t pool;
    pool = '0;
    for (int unsigned slot = 0; slot < JETS; slot++) begin
      pool[slot]      = first[slot];
      pool[JETS+slot] = second[slot];
    end
    return top_of_pool(pool);
  endfunction

  // One valid jet goes in after every jet that beats or equals it, and the
  // last slot falls off.
  function automatic list_t insert(list_t list, jet_t jet);
    insert = list;
    if (jet.valid) begin
      for (int unsigned slot = 0; slot < JETS; slot++) begin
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
  // Rings in step with the merge
  // ---------------------------------------------------------------------------
  ring_ctl_t   ctl_q [NETWORK_DELAY];
  ring_cands_t cand_q[NETWORK_DELAY];
  ring_ctl_t   ctl_s15;
  ring_cands_t cand_s15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < NETWORK_DELAY; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else begin
      ctl_q[0] <= seed_sort_ctl_s10;
      for (int unsigned stage = 1; stage < NETWORK_DELAY; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    cand_q[0] <= seed_sort_cand_s10;
    for (int unsigned stage = 1; stage < NETWORK_DELAY; stage++) begin
      cand_q[stage] <= cand_q[stage-1];
    end
  end

  assign ctl_s15  = ctl_q[NETWORK_DELAY-1];
  assign cand_s15 = cand_q[NETWORK_DELAY-1];

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  logic in_crossing;
  logic ring_flags_legal;
  logic ring_order_legal;
  logic cand_legal;

  assign in_crossing = ctl_q[0].valid && !ctl_q[0].last;

  assign ring_flags_legal = !seed_sort_ctl_s10.valid ||
      (seed_sort_ctl_s10.ring < RING_W'(NUM_RINGS) &&
       seed_sort_ctl_s10.first == (seed_sort_ctl_s10.ring == '0) &&
       seed_sort_ctl_s10.last == (seed_sort_ctl_s10.ring == RING_W'(NUM_RINGS - 1)));

  // Rings of a crossing are contiguous and share its context. A new crossing
  // opens at ring 0, after any gap.
  assign ring_order_legal = in_crossing ?
      (seed_sort_ctl_s10.valid && seed_sort_ctl_s10.ring == ctl_q[0].ring + 1'b1 &&
       seed_sort_ctl_s10.xing == ctl_q[0].xing) :
      (!seed_sort_ctl_s10.valid || seed_sort_ctl_s10.first);

  // Candidates that are not valid are all zero. Valid ones are free in every
  // field at full width, and may even repeat.
  function automatic logic cands_legal(logic ring_valid, ring_cands_t cands);
    cands_legal = 1'b1;
    for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
      if (ring_valid && !cands[i].valid && cands[i] != '0) begin
        cands_legal = 1'b0;
      end
    end
  endfunction

  assign cand_legal = cands_legal(seed_sort_ctl_s10.valid, seed_sort_cand_s10);

  // ---------------------------------------------------------------------------
  // Ring network lemma
  // ---------------------------------------------------------------------------
  logic network_ctl_match;
  logic network_sorted;

  assign network_ctl_match = network_ctl_s15 == ctl_s15;
  assign network_sorted    = network_jet_s15 == sorted_ring(cand_s15);

  // ---------------------------------------------------------------------------
  // Merge lemma
  // ---------------------------------------------------------------------------
  // The merge inputs are taken at s15 and the expected list is held for one
  // cycle, so the lemma needs no other cycle of the unit.
  list_t merge_running;
  logic  merge_check_q;
  list_t merge_expected_q;
  logic  merge_matched;

  assign merge_running = network_ctl_s15.first ? list_t'('0) : sort_out_top_s16.jet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_check_q <= 1'b0;
    end else begin
      merge_check_q <= network_ctl_s15.valid && sorted(merge_running) && sorted(network_jet_s15);
    end
  end

  always_ff @(posedge clk) begin
    merge_expected_q <= top_of_union(merge_running, network_jet_s15);
  end

  assign merge_matched = sort_out_top_s16.jet == merge_expected_q;

  // ---------------------------------------------------------------------------
  // Reference top six
  // ---------------------------------------------------------------------------
  // Each valid candidate of a ring is inserted in turn into the list of the
  // rings before, which is cleared at ring 0. A jet that falls off the end
  // never comes back, so six slots hold the top six of every ring so far.
  list_t reference_base;
  list_t reference_next;
  list_t reference_q;
  logic  list_seen_q;
  logic  list_valid_q;
  logic  list_last_q;
  xing_t list_xing_q;

  assign reference_base = ctl_s15.first ? list_t'('0) : reference_q;

  always_comb begin
    reference_next = reference_base;
    for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
      reference_next = insert(reference_next, cand_s15[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q  <= '0;
      list_seen_q  <= 1'b0;
      list_valid_q <= 1'b0;
    end else begin
      if (ctl_s15.valid) begin
        reference_q <= reference_next;
        list_seen_q <= 1'b1;
      end
      list_valid_q <= ctl_s15.valid;
    end
  end

  always_ff @(posedge clk) begin
    list_last_q <= ctl_s15.last;
    list_xing_q <= ctl_s15.xing;
  end

  // Every stage keeps the candidate rule, and a ring other than ring 0 has
  // its predecessor one stage on or already in the list. Proving this lets
  // the running proof close in one step instead of across the pipeline.
  logic pipeline_legal;

  always_comb begin
    pipeline_legal = 1'b1;
    for (int unsigned stage = 0; stage + 1 < NETWORK_DELAY; stage++) begin
      if (ctl_q[stage].valid && !ctl_q[stage].first && !ctl_q[stage+1].valid) begin
        pipeline_legal = 1'b0;
      end
    end
    for (int unsigned stage = 0; stage < NETWORK_DELAY; stage++) begin
      if (!cands_legal(ctl_q[stage].valid, cand_q[stage])) begin
        pipeline_legal = 1'b0;
      end
    end
    if (ctl_s15.valid && !ctl_s15.first && !list_seen_q) begin
      pipeline_legal = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing so far
  // ---------------------------------------------------------------------------
  // Every candidate merged since ring 0 is kept at its place. Rings after
  // the last one merged count as empty.
  localparam int unsigned RING_USED_W = NUM_RINGS > 1 ? $clog2(NUM_RINGS) : 1;

  ring_cands_t [NUM_RINGS-1:0] copy_q;
  logic        [   RING_W-1:0] copy_ring_q;
  pool_t                       crossing;
  logic                        reference_ranked;

  always_ff @(posedge clk) begin
    if (ctl_s15.valid) begin
      copy_q[ctl_s15.ring[RING_USED_W-1:0]] <= cand_s15;
      copy_ring_q                          <= ctl_s15.ring;
    end
  end

  always_comb begin
    crossing = '0;
    for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
      for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
        if (RING_W'(ring) <= copy_ring_q) begin
          crossing[ring*NUM_CANDIDATES+i] = copy_q[ring][i];
        end
      end
    end
  end

  assign reference_ranked = reference_q == top_of_pool(crossing);

  // Places keep the valid candidates of a crossing distinct.
  logic crossing_placed;

  always_comb begin
    crossing_placed = 1'b1;
    for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
      for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
        if (crossing[ring*NUM_CANDIDATES+i].valid &&
            !(crossing[ring*NUM_CANDIDATES+i].eta == RING_W'(ring) &&
              crossing[ring*NUM_CANDIDATES+i].phi[PHI_W-1:1] == (PHI_W - 1)'(i))) begin
          crossing_placed = 1'b0;
        end
      end
    end
  end

  // Candidate i of ring r sits at eta r and phi 2i or 2i + 1. Only the
  // reference proofs need this rule, because they find a jet by its place.
  function automatic logic cands_placed(logic ring_valid, logic [RING_W-1:0] ring,
                                        ring_cands_t cands);
    cands_placed = 1'b1;
    for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
      if (ring_valid && cands[i].valid &&
          !(cands[i].eta == ring && cands[i].phi[PHI_W-1:1] == (PHI_W - 1)'(i))) begin
        cands_placed = 1'b0;
      end
    end
  endfunction

  logic cand_placed;

  assign cand_placed = cands_placed(seed_sort_ctl_s10.valid, seed_sort_ctl_s10.ring, seed_sort_cand_s10);

  // Ring numbers and places stay legal down the pipeline, and each ring
  // after ring 0 follows the one before it.
  logic rings_in_order;

  always_comb begin
    rings_in_order = 1'b1;
    for (int unsigned stage = 0; stage < NETWORK_DELAY; stage++) begin
      if (ctl_q[stage].valid &&
          !(ctl_q[stage].ring < RING_W'(NUM_RINGS) &&
            ctl_q[stage].first == (ctl_q[stage].ring == '0))) begin
        rings_in_order = 1'b0;
      end
      if (!cands_placed(ctl_q[stage].valid, ctl_q[stage].ring, cand_q[stage])) begin
        rings_in_order = 1'b0;
      end
      if (stage + 1 < NETWORK_DELAY && ctl_q[stage].valid && !ctl_q[stage].first &&
          ctl_q[stage].ring != ctl_q[stage+1].ring + 1'b1) begin
        rings_in_order = 1'b0;
      end
    end
    if (list_seen_q && !(copy_ring_q < RING_W'(NUM_RINGS))) begin
      rings_in_order = 1'b0;
    end
    if (ctl_s15.valid && !ctl_s15.first && ctl_s15.ring != copy_ring_q + 1'b1) begin
      rings_in_order = 1'b0;
    end
  end

  // A list is the top six of a pool of distinct placed candidates when its
  // valid jets are in strict order followed by zeros, each is the pool entry
  // at its own place, and every valid entry left out is beaten by the sixth.
  function automatic logic top_six_of(list_t list, pool_t pool);
    top_six_of = packed_list(list);
    for (int unsigned slot = 0; slot < JETS; slot++) begin
      jet_t                   jet;
      logic [RING_USED_W-1:0] ring;
      logic [PHI_W-2:0]       pair;
      jet  = list[slot];
      ring = jet.eta[RING_USED_W-1:0];
      pair = jet.phi[PHI_W-1:1];
      if (slot > 0 && jet.valid && !beats(list[slot-1], jet)) begin
        top_six_of = 1'b0;
      end
      if (jet.valid &&
          !(jet.eta < RING_W'(NUM_RINGS) && pair < (PHI_W - 1)'(NUM_CANDIDATES) &&
            pool[int'(ring)*NUM_CANDIDATES+int'(pair)] == jet)) begin
        top_six_of = 1'b0;
      end
    end
    for (int unsigned entry = 0; entry < CROSSING; entry++) begin
      logic listed;
      listed = 1'b0;
      for (int unsigned slot = 0; slot < JETS; slot++) begin
        if (list[slot] == pool[entry]) begin
          listed = 1'b1;
        end
      end
      if (pool[entry].valid && !listed &&
          !(list[JETS-1].valid && beats(list[JETS-1], pool[entry]))) begin
        top_six_of = 1'b0;
      end
    end
  endfunction

  // Insertions of one ring, each with the pool it must rank
  logic [NUM_CANDIDATES-1:0] insert_kept;

  always_comb begin
    list_t list;
    pool_t pool;
    list = reference_base;
    pool = ctl_s15.first ? pool_t'('0) : crossing;
    for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
      int unsigned entry;
      list_t       next_list;
      pool_t       next_pool;
      entry            = int'(ctl_s15.ring[RING_USED_W-1:0]) * NUM_CANDIDATES + i;
      next_list        = insert(list, cand_s15[i]);
      next_pool        = pool;
      next_pool[entry] = cand_s15[i];
      insert_kept[i] = !(ctl_s15.valid && ctl_s15.ring < RING_W'(NUM_RINGS) && pool[entry] == '0 &&
                         cands_legal(1'b1, cand_s15) &&
                         cands_placed(1'b1, ctl_s15.ring, cand_s15) &&
                         top_six_of(list, pool)) ||
          top_six_of(next_list, next_pool);
      list = next_list;
      pool = next_pool;
    end
  end

  logic reference_top;

  assign reference_top = top_six_of(reference_q, crossing);

  logic reference_packed;
  logic running_matched;
  logic result_due;

  assign reference_packed = packed_list(reference_q);
  assign running_matched  = sort_out_top_s16.jet == reference_q;
  assign result_due       = list_valid_q && list_last_q;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The two lemmas are proved on their own, from the input rules alone. The
  // running proof then assumes them over the same instance, which is sound
  // because each lemma holds on every trace that keeps the input rules.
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
  assume property (@(posedge clk) rst_n || !seed_sort_ctl_s10.valid);
  m_ring_flags :
  assume property (@(posedge clk) !rst_n || ring_flags_legal);
  m_ring_order :
  assume property (@(posedge clk) !rst_n || ring_order_legal);
  m_cand :
  assume property (@(posedge clk) !rst_n || cand_legal);

`ifdef PROVE_NETWORK
  l_network_ctl :
  assert property (@(posedge clk) !rst_n || network_ctl_match);
  l_network_sorted :
  assert property (@(posedge clk) !rst_n || !ctl_s15.valid || network_sorted);
`elsif PROVE_MERGE
  l_merge :
  assert property (@(posedge clk) !rst_n || !merge_check_q || merge_matched);
`elsif PROVE_INSERT
  l_insert_kept :
  assert property (@(posedge clk) !rst_n || insert_kept == '1);
`elsif PROVE_REFERENCE
  m_cand_placed :
  assume property (@(posedge clk) !rst_n || cand_placed);
  m_insert_kept :
  assume property (@(posedge clk) !rst_n || insert_kept == '1);

  l_pipeline_legal :
  assert property (@(posedge clk) !rst_n || pipeline_legal);
  l_rings_in_order :
  assert property (@(posedge clk) !rst_n || rings_in_order);
  l_crossing_placed :
  assert property (@(posedge clk) !rst_n || !list_seen_q || crossing_placed);
  l_reference_top :
  assert property (@(posedge clk) !rst_n || !list_seen_q || reference_top);
`else
  m_network_ctl :
  assume property (@(posedge clk) !rst_n || network_ctl_match);
  m_network_sorted :
  assume property (@(posedge clk) !rst_n || !ctl_s15.valid || network_sorted);
  m_merge :
  assume property (@(posedge clk) !rst_n || !merge_check_q || merge_matched);

  a_pipeline_legal :
  assert property (@(posedge clk) !rst_n || pipeline_legal);
  a_reference_packed :
  assert property (@(posedge clk) !rst_n || reference_packed);
  a_running :
  assert property (@(posedge clk) !rst_n || !list_seen_q || running_matched);
  a_result_timing :
  assert property (@(posedge clk) !rst_n || sort_out_valid_s16 == result_due);
  a_result_list :
  assert property (@(posedge clk) !rst_n || !sort_out_valid_s16 || running_matched);
  a_result_xing :
  assert property (@(posedge clk) !rst_n || !sort_out_valid_s16 ||
                   sort_out_top_s16.xing == list_xing_q);

  c_full_list_with_tie :
  cover property (@(posedge clk) rst_n && sort_out_valid_s16 && sort_out_top_s16.jet[JETS-1].valid &&
                  sort_out_top_s16.jet[0].et == sort_out_top_s16.jet[JETS-1].et);
  c_short_list :
  cover property (@(posedge clk) rst_n && sort_out_valid_s16 && sort_out_top_s16.jet[1].valid &&
                  !sort_out_top_s16.jet[2].valid);
  c_back_to_back :
  cover property (@(posedge clk) rst_n && sort_out_valid_s16 && ctl_q[1].valid && ctl_q[1].last);
`endif
`else
  m_ring_flags :
  assume property (@(posedge clk) disable iff (!rst_n) ring_flags_legal);
  m_ring_order :
  assume property (@(posedge clk) disable iff (!rst_n) ring_order_legal);
  m_cand :
  assume property (@(posedge clk) disable iff (!rst_n) cand_legal);

  l_network_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) network_ctl_match)
  else $error("ring network control out of step");
  l_network_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_s15.valid |-> network_sorted)
  else $error("ring network output is not the sorted ring");
  l_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_check_q |-> merge_matched)
  else $error("merge differs from the top six of both lists");
  a_pipeline_legal :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_legal)
  else $error("ring stages break the input rules");
  a_reference_packed :
  assert property (@(posedge clk) disable iff (!rst_n) reference_packed)
  else $error("reference list out of order");
  m_cand_placed :
  assume property (@(posedge clk) disable iff (!rst_n) cand_placed);

  l_insert_kept :
  assert property (@(posedge clk) disable iff (!rst_n) insert_kept == '1)
  else $error("an insertion lost the top six of its pool");
  l_rings_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rings_in_order)
  else $error("ring stages out of order");
  l_crossing_placed :
  assert property (@(posedge clk) disable iff (!rst_n) list_seen_q |-> crossing_placed)
  else $error("crossing copy holds a candidate off its place");
  l_reference_top :
  assert property (@(posedge clk) disable iff (!rst_n) list_seen_q |-> reference_top)
  else $error("reference list is not the top six of the crossing");
  s_reference_ranked :
  assert property (@(posedge clk) disable iff (!rst_n) list_seen_q |-> reference_ranked)
  else $error("reference list is not the ranked crossing");
  a_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_seen_q |-> running_matched)
  else $error("running list differs from the reference");
  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 == result_due)
  else $error("top six not six cycles after the last ring");
  a_result_list :
  assert property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid_s16 |-> running_matched)
  else $error("top six differs from the reference");
  a_result_xing :
  assert property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid_s16 |-> sort_out_top_s16.xing == list_xing_q)
  else $error("top six carries another crossing's context");
`endif

endmodule
