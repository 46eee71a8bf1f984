// =============================================================================
// pjt_sort.sv : streaming top six of a crossing
// =============================================================================
module pjt_sort
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS      = RINGS,
    parameter int unsigned NUM_CANDIDATES = SECTORS / 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ring_ctl_t                      seed_sort_ctl_s10,
    input  jet_t      [NUM_CANDIDATES-1:0] seed_sort_cand_s10,
    output logic                           sort_out_valid_s16,
    output top_t                           sort_out_top_s16
);

  localparam int unsigned NETWORK_EDGES = 5;
  localparam int unsigned KEY_W = 1 + JET_ET_W + RING_W + PHI_W;

  if (NUM_RINGS < 1 || NUM_RINGS > (1 << RING_W)) begin : g_bad_rings
    $error("pjt_sort: %0d rings do not fit the ring field", NUM_RINGS);
  end

  function automatic logic [KEY_W-1:0] sort_key(jet_t jet);
    return {jet.valid, jet.et, ~jet.eta, ~jet.phi};
  endfunction

  // ---------------------------------------------------------------------------
  // Ring network
  // ---------------------------------------------------------------------------
  ring_ctl_t            network_ctl_s15;
  jet_t      [JETS-1:0] network_jet_s15;

  pjt_sort_network #(
      .NUM_INPUTS (NUM_CANDIDATES),
      .NUM_OUTPUTS(JETS),
      .EDGES      (NETWORK_EDGES)
  ) u_network (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_ctl (seed_sort_ctl_s10),
      .in_jet (seed_sort_cand_s10),
      .out_ctl(network_ctl_s15),
      .out_jet(network_jet_s15)
  );

  // ---------------------------------------------------------------------------
  // Merge into the running top six
  // ---------------------------------------------------------------------------
  jet_t [JETS-1:0]           running_s15;
  logic [JETS-1:0][JETS-1:0] ring_beats_s15;
  jet_t [JETS-1:0]           merged_s15;

  always_comb begin
    if (network_ctl_s15.first) begin
      running_s15 = '0;
    end else begin
      running_s15 = sort_out_top_s16.jet;
    end
  end

  // Entry [j][i] is set when ring jet j beats running jet i. Both lists are
  // sorted, so each row and column is a thermometer code.
  always_comb begin
    for (int unsigned j = 0; j < JETS; j++) begin
      for (int unsigned i = 0; i < JETS; i++) begin
        ring_beats_s15[j][i] = sort_key(network_jet_s15[j]) > sort_key(running_s15[i]);
      end
    end
  end

  // Running jet i lands at slot i plus the number of ring jets that beat it,
  // and ring jet j at slot j plus the number of running jets that do not, so
  // exactly one source is selected for every slot. Running jets win ties.
  always_comb begin
    merged_s15 = '0;
    for (int unsigned slot = 0; slot < JETS; slot++) begin
      for (int unsigned i = 0; i <= slot; i++) begin
        logic take;
        if (slot == i) begin
          take = !ring_beats_s15[0][i];
        end else begin
          take = ring_beats_s15[slot-i-1][i] && !ring_beats_s15[slot-i][i];
        end
        if (take) begin
          merged_s15[slot] = merged_s15[slot] | running_s15[i];
        end
      end
      for (int unsigned j = 0; j <= slot; j++) begin
        logic take;
        if (slot == j) begin
          take = ring_beats_s15[j][0];
        end else begin
          take = !ring_beats_s15[j][slot-j-1] && ring_beats_s15[j][slot-j];
        end
        if (take) begin
          merged_s15[slot] = merged_s15[slot] | network_jet_s15[j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Running top six
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_out_valid_s16 <= 1'b0;
    end else begin
      sort_out_valid_s16 <= network_ctl_s15.valid && network_ctl_s15.last;
    end
  end

  always_ff @(posedge clk) begin
    if (network_ctl_s15.valid) begin
      sort_out_top_s16.xing <= network_ctl_s15.xing;
      sort_out_top_s16.jet  <= merged_s15;
    end
  end

  logic unused_ring;

  assign unused_ring = ^network_ctl_s15.ring;

endmodule
