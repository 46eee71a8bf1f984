// =============================================================================
// pjt_bdt_merge_network_equiv.sv : beat sort network against its mutant copy
// =============================================================================
module pjt_bdt_merge_network_equiv
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         global_network_valid,
    input logic                         global_network_first,
    input global_jet_t [NUM_INPUTS-1:0] global_network_jet
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       valid;
    logic                       first;
    global_jet_t [TOP_JETS-1:0] jet;
  } network_ports_t;

  network_ports_t original;
  network_ports_t mutant;

  pjt_bdt_merge_network #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_original (
      .clk                 (clk),
      .rst_n               (rst_n),
      .global_network_valid(global_network_valid),
      .global_network_first(global_network_first),
      .global_network_jet  (global_network_jet),
      .network_merge_valid (original.valid),
      .network_merge_first (original.first),
      .network_merge_jet   (original.jet)
  );

  pjt_bdt_merge_network_mutant #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .global_network_valid(global_network_valid),
      .global_network_first(global_network_first),
      .global_network_jet  (global_network_jet),
      .network_merge_valid (mutant.valid),
      .network_merge_first (mutant.first),
      .network_merge_jet   (mutant.jet)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) rst_n == !initial_q);

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  // The lane registers have no reset and the proof cannot tie the power-up
  // contents of two memories together, so the jets are compared only with
  // valid set. The merge reads them only then.
  assert property (@(posedge clk) original.valid == mutant.valid);
  assert property (@(posedge clk) original.first == mutant.first);
  assert property (@(posedge clk) !original.valid || (original.jet == mutant.jet));

endmodule
