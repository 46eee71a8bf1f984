// =============================================================================
// pjt_sort_formal.sv : streaming merge against a full ranking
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
  localparam int unsigned CROSSING_CANDIDATES = NUM_RINGS * NUM_CANDIDATES;
  localparam int unsigned RANK_W = $clog2(CROSSING_CANDIDATES + 1);
  localparam int unsigned RING_USED_W = $clog2(NUM_RINGS);

  typedef jet_t [NUM_CANDIDATES-1:0] ring_cands_t;
  typedef jet_t [JETS-1:0] list_t;

  // ---------------------------------------------------------------------------
  // Stimulus seen by the unit
  // ---------------------------------------------------------------------------
  // The proof builds every legal candidate from its free bits, with ET cut to
  // ET_FREE_W low bits and the rest zero. With a wider ET the solver did not
  // finish within the time allowed. Four ET values among twelve candidates
  // keep ties on ET common, so the eta and phi order is exercised.
  ring_ctl_t   ctl_s10;
  ring_cands_t cand_s10;

`ifdef FORMAL
  localparam int unsigned ET_FREE_W = 2;

  always_comb begin
    ctl_s10      = seed_sort_ctl_s10;
    ctl_s10.ring = RING_W'(seed_sort_ctl_s10.ring[RING_USED_W-1:0]);
    for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
      cand_s10[i] = '0;
      if (seed_sort_cand_s10[i].valid) begin
        cand_s10[i].valid = 1'b1;
        cand_s10[i].eta   = ctl_s10.ring;
        cand_s10[i].phi   = {(PHI_W - 1)'(i), seed_sort_cand_s10[i].phi[0]};
        cand_s10[i].et    = JET_ET_W'(seed_sort_cand_s10[i].et[ET_FREE_W-1:0]);
      end
    end
  end
`else
  assign ctl_s10  = seed_sort_ctl_s10;
  assign cand_s10 = seed_sort_cand_s10;
`endif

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
      .seed_sort_ctl_s10 (ctl_s10),
      .seed_sort_cand_s10(cand_s10),
      .sort_out_valid_s16(sort_out_valid_s16),
      .sort_out_top_s16  (sort_out_top_s16)
  );

  // ---------------------------------------------------------------------------
  // Previous ring
  // ---------------------------------------------------------------------------
  logic              previous_valid_q;
  logic              previous_last_q;
  logic [RING_W-1:0] previous_ring_q;
  xing_t             previous_xing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
    end else begin
      previous_valid_q <= ctl_s10.valid;
    end
  end

  always_ff @(posedge clk) begin
    previous_last_q <= ctl_s10.last;
    previous_ring_q <= ctl_s10.ring;
    previous_xing_q <= ctl_s10.xing;
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  logic in_crossing;
  logic ring_flags_legal;
  logic ring_order_legal;
  logic cand_legal;

  assign in_crossing = previous_valid_q && !previous_last_q;

  assign ring_flags_legal = !ctl_s10.valid ||
      (ctl_s10.ring < RING_W'(NUM_RINGS) && ctl_s10.first == (ctl_s10.ring == '0) &&
       ctl_s10.last == (ctl_s10.ring == RING_W'(NUM_RINGS - 1)));

  // Rings of a crossing are contiguous and share its context. A new crossing
  // opens at ring 0, after any gap.
  assign ring_order_legal = in_crossing ?
      (ctl_s10.valid && ctl_s10.ring == previous_ring_q + 1'b1 &&
       ctl_s10.xing == previous_xing_q) :
      (!ctl_s10.valid || ctl_s10.first);

  // Candidate i of a ring sits at eta = ring and phi 2i or 2i+1, so every
  // valid candidate of a crossing has its own position.
  always_comb begin
    cand_legal = 1'b1;
    for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
      if (cand_s10[i].valid) begin
        if (cand_s10[i].eta != ctl_s10.ring ||
            cand_s10[i].phi[PHI_W-1:1] != (PHI_W - 1)'(i)) begin
          cand_legal = 1'b0;
        end
      end else if (cand_s10[i] != '0) begin
        cand_legal = 1'b0;
      end
    end
    if (!ctl_s10.valid) begin
      cand_legal = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rings in step with the merge
  // ---------------------------------------------------------------------------
  ring_ctl_t   ctl_q [NETWORK_DELAY];
  ring_cands_t cand_q[NETWORK_DELAY];
  // The first-ring flag is checked at the input only.
  /* verilator lint_off UNUSEDSIGNAL */
  ring_ctl_t   ctl_s15;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_cands_t cand_s15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < NETWORK_DELAY; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else begin
      ctl_q[0] <= ctl_s10;
      for (int unsigned stage = 1; stage < NETWORK_DELAY; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    cand_q[0] <= cand_s10;
    for (int unsigned stage = 1; stage < NETWORK_DELAY; stage++) begin
      cand_q[stage] <= cand_q[stage-1];
    end
  end

  assign ctl_s15  = ctl_q[NETWORK_DELAY-1];
  assign cand_s15 = cand_q[NETWORK_DELAY-1];

  // ---------------------------------------------------------------------------
  // Copy of the crossing
  // ---------------------------------------------------------------------------
  ring_cands_t [NUM_RINGS-1:0] copy_q;
  logic                        list_valid_q;
  logic                        list_last_q;
  logic        [ RING_W-1:0]   list_ring_q;
  xing_t                       list_xing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= 1'b0;
    end else begin
      list_valid_q <= ctl_s15.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s15.valid) begin
      copy_q[ctl_s15.ring[RING_USED_W-1:0]] <= cand_s15;
    end
    list_last_q <= ctl_s15.last;
    list_ring_q <= ctl_s15.ring;
    list_xing_q <= ctl_s15.xing;
  end

  // ---------------------------------------------------------------------------
  // Reference ranking
  // ---------------------------------------------------------------------------
  // A candidate's slot is the number of valid candidates that beat it, so
  // the reference needs no sorting network. Rings not yet merged count as
  // empty, which gives the running list after every ring.
  // Callers test the valid bits themselves.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic beats(jet_t challenger, jet_t holder);
    if (challenger.et != holder.et) begin
      return challenger.et > holder.et;
    end
    if (challenger.eta != holder.eta) begin
      return challenger.eta < holder.eta;
    end
    return challenger.phi < holder.phi;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  jet_t  [CROSSING_CANDIDATES-1:0]             crossing;

  always_comb begin
    for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
      for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
        if (RING_W'(ring) <= list_ring_q) begin
          crossing[ring*NUM_CANDIDATES+i] = copy_q[ring][i];
        end else begin
          crossing[ring*NUM_CANDIDATES+i] = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Running list lemmas
  // ---------------------------------------------------------------------------
  // These hold for the merge register of this design, which carries the top
  // six of the rings merged so far. Each is local to one merge, so the
  // induction never has to count.
  list_t running;
  logic  running_sorted;
  logic  running_placed;
  logic  running_complete;

  assign running = sort_out_top_s16.jet;

  always_comb begin
    running_sorted = 1'b1;
    running_placed = 1'b1;
    for (int unsigned slot = 0; slot < JETS; slot++) begin
      logic [RING_USED_W-1:0] ring;
      logic [PHI_W-2:0]       pair;
      ring = running[slot].eta[RING_USED_W-1:0];
      pair = running[slot].phi[PHI_W-1:1];
      if (!running[slot].valid && running[slot] != '0) begin
        running_sorted = 1'b0;
      end
      if (slot + 1 < JETS && running[slot+1].valid &&
          !(running[slot].valid && beats(running[slot], running[slot+1]))) begin
        running_sorted = 1'b0;
      end
      if (running[slot].valid &&
          !(running[slot].eta < RING_W'(NUM_RINGS) && pair < (PHI_W - 1)'(NUM_CANDIDATES) &&
            crossing[int'(ring)*NUM_CANDIDATES+int'(pair)] == running[slot])) begin
        running_placed = 1'b0;
      end
    end
  end

  always_comb begin
    running_complete = 1'b1;
    for (int unsigned c = 0; c < CROSSING_CANDIDATES; c++) begin
      logic listed;
      listed = 1'b0;
      for (int unsigned slot = 0; slot < JETS; slot++) begin
        if (running[slot].valid && running[slot].eta == crossing[c].eta &&
            running[slot].phi == crossing[c].phi) begin
          listed = 1'b1;
        end
      end
      if (crossing[c].valid && !listed &&
          !(running[JETS-1].valid && beats(running[JETS-1], crossing[c]))) begin
        running_complete = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reported list against the ranking
  // ---------------------------------------------------------------------------
  // The reported list and the crossing are held for one cycle and ranked
  // there. Slot s must hold the valid candidate that exactly s valid
  // candidates beat, and is zero once every valid candidate has a slot.
  logic                           report_q;
  list_t                          report_list_q;
  jet_t  [CROSSING_CANDIDATES-1:0] report_crossing_q;
  logic  [RANK_W-1:0]             report_count;
  logic  [JETS-1:0]               report_ranked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= 1'b0;
    end else begin
      report_q <= sort_out_valid_s16;
    end
  end

  always_ff @(posedge clk) begin
    if (sort_out_valid_s16) begin
      report_list_q     <= sort_out_top_s16.jet;
      report_crossing_q <= crossing;
    end
  end

  always_comb begin
    report_count = '0;
    for (int unsigned c = 0; c < CROSSING_CANDIDATES; c++) begin
      report_count = report_count + RANK_W'(report_crossing_q[c].valid);
    end

    for (int unsigned slot = 0; slot < JETS; slot++) begin
      jet_t                   reported;
      logic [RANK_W-1:0]      rank;
      logic [RING_USED_W-1:0] ring;
      logic [PHI_W-2:0]       pair;
      logic                   placed;

      reported = report_list_q[slot];
      rank     = '0;
      for (int unsigned d = 0; d < CROSSING_CANDIDATES; d++) begin
        if (report_crossing_q[d].valid && beats(report_crossing_q[d], reported)) begin
          rank = rank + 1'b1;
        end
      end

      ring   = reported.eta[RING_USED_W-1:0];
      pair   = reported.phi[PHI_W-1:1];
      placed = reported.eta < RING_W'(NUM_RINGS) && pair < (PHI_W - 1)'(NUM_CANDIDATES) &&
          report_crossing_q[int'(ring)*NUM_CANDIDATES+int'(pair)] == reported;

      if (reported.valid) begin
        report_ranked[slot] = placed && rank == RANK_W'(slot);
      end else begin
        report_ranked[slot] = reported == '0 && report_count <= RANK_W'(slot);
      end
    end
  end

  logic result_due;

  assign result_due = list_valid_q && list_last_q;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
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
  assume property (@(posedge clk) rst_n || !ctl_s10.valid);
  m_ring_flags :
  assume property (@(posedge clk) !rst_n || ring_flags_legal);
  m_ring_order :
  assume property (@(posedge clk) !rst_n || ring_order_legal);
  m_cand :
  assume property (@(posedge clk) !rst_n || cand_legal);

  a_result_timing :
  assert property (@(posedge clk) !rst_n || sort_out_valid_s16 == result_due);
  a_result_list :
  assert property (@(posedge clk) !rst_n || !report_q || report_ranked == '1);
  a_result_xing :
  assert property (@(posedge clk) !rst_n || !sort_out_valid_s16 ||
                   sort_out_top_s16.xing == list_xing_q);

  l_running_sorted :
  assert property (@(posedge clk) !rst_n || !list_valid_q || running_sorted);
  l_running_placed :
  assert property (@(posedge clk) !rst_n || !list_valid_q || running_placed);
  l_running_complete :
  assert property (@(posedge clk) !rst_n || !list_valid_q || running_complete);

  c_full_list_with_tie :
  cover property (@(posedge clk) rst_n && sort_out_valid_s16 && sort_out_top_s16.jet[JETS-1].valid &&
                  sort_out_top_s16.jet[0].et == sort_out_top_s16.jet[JETS-1].et);
  c_short_list :
  cover property (@(posedge clk) rst_n && sort_out_valid_s16 && sort_out_top_s16.jet[1].valid &&
                  !sort_out_top_s16.jet[2].valid);
  c_back_to_back :
  cover property (@(posedge clk) rst_n && sort_out_valid_s16 && ctl_q[1].valid && ctl_q[1].last);
`else
  m_ring_flags :
  assume property (@(posedge clk) disable iff (!rst_n) ring_flags_legal);
  m_ring_order :
  assume property (@(posedge clk) disable iff (!rst_n) ring_order_legal);
  m_cand :
  assume property (@(posedge clk) disable iff (!rst_n) cand_legal);

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 == result_due)
  else $error("top six not six cycles after the last ring");
  a_result_list :
  assert property (@(posedge clk) disable iff (!rst_n) report_q |-> report_ranked == '1)
  else $error("top six differs from the ranking");
  a_result_xing :
  assert property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid_s16 |-> sort_out_top_s16.xing == list_xing_q)
  else $error("top six carries another crossing's context");
  l_running_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid_q |-> running_sorted)
  else $error("running list out of order");
  l_running_placed :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid_q |-> running_placed)
  else $error("running list holds a jet that was not merged");
  l_running_complete :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid_q |-> running_complete)
  else $error("running list lost a jet that belongs in it");
`endif

endmodule
