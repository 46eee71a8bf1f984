// =============================================================================
// pjt_sort_checker.sv : assertions on the streaming sort
// =============================================================================
module pjt_sort_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS      = RINGS,
    parameter int unsigned NUM_CANDIDATES = SECTORS / 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input ring_ctl_t                      seed_sort_ctl_s10,
    input jet_t      [NUM_CANDIDATES-1:0] seed_sort_cand_s10,
    input logic                           network_valid_s15,
    input logic                           network_first_s15,
    input jet_t      [          JETS-1:0] network_jet_s15,
    input logic                           sort_out_valid_s16,
    input top_t                           sort_out_top_s16
);

  localparam int unsigned SORT_EDGES = 6;
  localparam int unsigned KEY_W = 1 + JET_ET_W + RING_W + PHI_W;

  function automatic logic [KEY_W-1:0] sort_key(jet_t jet);
    return {jet.valid, jet.et, ~jet.eta, ~jet.phi};
  endfunction

  function automatic logic list_ordered(jet_t [JETS-1:0] list);
    logic ordered;
    ordered = 1'b1;
    for (int unsigned i = 0; i + 1 < JETS; i++) begin
      if (sort_key(list[i+1]) > sort_key(list[i])) begin
        ordered = 1'b0;
      end
    end
    return ordered;
  endfunction

  function automatic logic list_valid_first(jet_t [JETS-1:0] list);
    logic packed_first;
    packed_first = 1'b1;
    for (int unsigned i = 0; i + 1 < JETS; i++) begin
      if (!list[i].valid && list[i+1].valid) begin
        packed_first = 1'b0;
      end
    end
    return packed_first;
  endfunction

  function automatic logic list_invalid_zero(jet_t [JETS-1:0] list);
    logic clean;
    clean = 1'b1;
    for (int unsigned i = 0; i < JETS; i++) begin
      if (!list[i].valid && list[i] != '0) begin
        clean = 1'b0;
      end
    end
    return clean;
  endfunction

  function automatic logic list_unique(jet_t [JETS-1:0] list);
    logic unique_places;
    unique_places = 1'b1;
    for (int unsigned i = 0; i < JETS; i++) begin
      for (int unsigned j = i + 1; j < JETS; j++) begin
        if (list[i].valid && list[j].valid && list[i].eta == list[j].eta &&
            list[i].phi == list[j].phi) begin
          unique_places = 1'b0;
        end
      end
    end
    return unique_places;
  endfunction

  // ---------------------------------------------------------------------------
  // Input stream
  // ---------------------------------------------------------------------------
  logic cand_invalid_zero;

  always_comb begin
    cand_invalid_zero = 1'b1;
    for (int unsigned i = 0; i < NUM_CANDIDATES; i++) begin
      if (!seed_sort_cand_s10[i].valid && seed_sort_cand_s10[i] != '0) begin
        cand_invalid_zero = 1'b0;
      end
    end
  end

  a_cand_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_sort_ctl_s10.valid |-> cand_invalid_zero)
  else $error("invalid candidate is not all zero");

  a_first_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_sort_ctl_s10.valid && seed_sort_ctl_s10.first |-> seed_sort_ctl_s10.ring == '0)
  else $error("first flag off ring 0");

  a_last_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_sort_ctl_s10.valid |->
      seed_sort_ctl_s10.last == (seed_sort_ctl_s10.ring == RING_W'(NUM_RINGS - 1)))
  else $error("last flag off the last ring");

  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_sort_ctl_s10.valid && !seed_sort_ctl_s10.last |=>
      seed_sort_ctl_s10.valid && seed_sort_ctl_s10.ring == $past(
      seed_sort_ctl_s10.ring
  ) + 1'b1)
  else $error("ring stream gap inside a crossing");

  // ---------------------------------------------------------------------------
  // Ring network
  // ---------------------------------------------------------------------------
  a_network_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) network_valid_s15 |-> list_ordered(
      network_jet_s15
  ))
  else $error("ring network output out of order");

  // ---------------------------------------------------------------------------
  // Final list
  // ---------------------------------------------------------------------------
  a_top_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 |-> list_ordered(
      sort_out_top_s16.jet
  ))
  else $error("top six out of order");

  a_top_valid_first :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 |-> list_valid_first(
      sort_out_top_s16.jet
  ))
  else $error("invalid jet ahead of a valid one");

  a_top_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 |-> list_invalid_zero(
      sort_out_top_s16.jet
  ))
  else $error("unused jet slot is not zero");

  a_top_unique :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 |-> list_unique(
      sort_out_top_s16.jet
  ))
  else $error("duplicate jet position in top six");

  // ---------------------------------------------------------------------------
  // One result per crossing
  // ---------------------------------------------------------------------------
  a_result_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_sort_ctl_s10.valid && seed_sort_ctl_s10.last |-> ##SORT_EDGES sort_out_valid_s16)
  else $error("no result for a crossing");

  a_result_has_last :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 |-> $past(
      seed_sort_ctl_s10.valid && seed_sort_ctl_s10.last, SORT_EDGES
  ) && sort_out_top_s16.xing == $past(
      seed_sort_ctl_s10.xing, SORT_EDGES
  ))
  else $error("result without a crossing or with the wrong context");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // A tie between neighbours of the ordered list is settled by eta when the
  // etas differ and by phi otherwise.
  function automatic logic list_tie(jet_t [JETS-1:0] list, logic same_eta);
    logic found;
    found = 1'b0;
    for (int unsigned i = 0; i + 1 < JETS; i++) begin
      if (list[i].valid && list[i+1].valid && list[i].et == list[i+1].et &&
          (list[i].eta == list[i+1].eta) == same_eta) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic running_full_s15;
  logic running_beaten_s15;

  // The list is packed valid first, so its last slot tells that it is full.
  assign running_full_s15 = sort_out_top_s16.jet[JETS-1].valid;
  assign running_beaten_s15 = sort_key(network_jet_s15[0]) > sort_key(sort_out_top_s16.jet[JETS-1]);

  cov_tie_eta :
  cover property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 && list_tie(
      sort_out_top_s16.jet, 1'b0
  ));

  cov_tie_phi :
  cover property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 && list_tie(
      sort_out_top_s16.jet, 1'b1
  ));

  cov_running_list_replaced :
  cover property (@(posedge clk) disable iff (!rst_n)
    network_valid_s15 && !network_first_s15 && running_full_s15 && running_beaten_s15);

  cov_fewer_than_six_jets :
  cover property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid_s16 && sort_out_top_s16.jet[0].valid && !sort_out_top_s16.jet[JETS-1].valid);

  cov_no_jets :
  cover property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid_s16 && !sort_out_top_s16.jet[0].valid);

endmodule

bind pjt_sort pjt_sort_checker #(
    .NUM_RINGS     (NUM_RINGS),
    .NUM_CANDIDATES(NUM_CANDIDATES)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .seed_sort_ctl_s10 (seed_sort_ctl_s10),
    .seed_sort_cand_s10(seed_sort_cand_s10),
    .network_valid_s15 (network_ctl_s15.valid),
    .network_first_s15 (network_ctl_s15.first),
    .network_jet_s15   (network_jet_s15),
    .sort_out_valid_s16(sort_out_valid_s16),
    .sort_out_top_s16  (sort_out_top_s16)
);
