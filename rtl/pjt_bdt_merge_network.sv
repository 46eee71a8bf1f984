// =============================================================================
// pjt_bdt_merge_network.sv : pipelined bitonic sort of one beat
// =============================================================================
module pjt_bdt_merge_network
  import pjt_pkg::PHI_W;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         global_network_valid,
    input  logic                         global_network_first,
    input  global_jet_t [NUM_INPUTS-1:0] global_network_jet,
    output logic                         network_merge_valid,
    output logic                         network_merge_first,
    output global_jet_t [  TOP_JETS-1:0] network_merge_jet
);

  // ---------------------------------------------------------------------------
  // Network shape
  // ---------------------------------------------------------------------------
  localparam int unsigned STAGES = $clog2(NUM_INPUTS);
  localparam int unsigned LANES = 1 << STAGES;
  localparam int unsigned COMPARE_LEVELS = STAGES * (STAGES + 1) / 2;
  localparam int unsigned LEVELS_PER_CLOCK = (LANES <= 4) ? 2 : 1;
  localparam int unsigned CLOCKS = (COMPARE_LEVELS + LEVELS_PER_CLOCK - 1) / LEVELS_PER_CLOCK;

  if (CLOCKS != sort_clocks(NUM_INPUTS)) begin : g_bad_clocks
    $error("pjt_bdt_merge_network: %0d clocks differ from the package timing", CLOCKS);
  end

  typedef global_jet_t [LANES-1:0] lanes_t;

  // The key fields lead the record, so the key is its top bits with the
  // tie-break fields inverted. Absent jets are all zero and go last.
  localparam int unsigned JET_W = $bits(global_jet_t);
  localparam int unsigned TIE_W = ETA_W + PHI_W + INPUT_W;

  function automatic logic [SORT_KEY_W-1:0] sort_key(logic [SORT_KEY_W-1:0] lead);
    return {lead[SORT_KEY_W-1:TIE_W], ~lead[TIE_W-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Compare and exchange
  // ---------------------------------------------------------------------------
  // Levels run in the usual bitonic order. Stage s works on blocks of 2^s
  // lanes and holds levels s(s-1)/2 to s(s+1)/2 - 1 with halving spans.
  function automatic lanes_t compare_level(lanes_t data, int unsigned level);
    int unsigned stage;
    int unsigned span;
    int unsigned partner;
    logic        descending;
    logic        swap;
    lanes_t      result;

    stage = 1;
    for (int unsigned s = 1; s <= STAGES; s++) begin
      if (level >= s * (s - 1) / 2) begin
        stage = s;
      end
    end
    span   = 1 << (stage - 1 - (level - stage * (stage - 1) / 2));
    result = data;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      partner = lane ^ span;
      if (partner > lane) begin
        descending = (lane & (1 << stage)) == 0;
        if (descending) begin
          swap = sort_key(data[partner][JET_W-1-:SORT_KEY_W]) >
              sort_key(data[lane][JET_W-1-:SORT_KEY_W]);
        end else begin
          swap = sort_key(data[lane][JET_W-1-:SORT_KEY_W]) >
              sort_key(data[partner][JET_W-1-:SORT_KEY_W]);
        end
        if (swap) begin
          result[lane]    = data[partner];
          result[partner] = data[lane];
        end
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Padding to a power of two
  // ---------------------------------------------------------------------------
  lanes_t lanes_in;

  always_comb begin
    lanes_in = '0;
    for (int unsigned lane = 0; lane < NUM_INPUTS; lane++) begin
      lanes_in[lane] = global_network_jet[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  logic   valid_q [CLOCKS];
  logic   first_q [CLOCKS];
  lanes_t lanes_q [CLOCKS];
  lanes_t lanes_d [CLOCKS];
  logic   lanes_en[CLOCKS];

  always_comb begin
    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      lanes_t data;
      if (clock == 0) begin
        data            = lanes_in;
        lanes_en[clock] = global_network_valid;
      end else begin
        data            = lanes_q[clock-1];
        lanes_en[clock] = valid_q[clock-1];
      end
      for (int unsigned step = 0; step < LEVELS_PER_CLOCK; step++) begin
        if (clock * LEVELS_PER_CLOCK + step < COMPARE_LEVELS) begin
          data = compare_level(data, clock * LEVELS_PER_CLOCK + step);
        end
      end
      lanes_d[clock] = data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
        valid_q[clock] <= 1'b0;
        first_q[clock] <= 1'b0;
      end
    end else begin
      valid_q[0] <= global_network_valid;
      first_q[0] <= global_network_valid && global_network_first;
      for (int unsigned clock = 1; clock < CLOCKS; clock++) begin
        valid_q[clock] <= valid_q[clock-1];
        first_q[clock] <= first_q[clock-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned clock = 0; clock < CLOCKS; clock++) begin
      if (lanes_en[clock]) begin
        lanes_q[clock] <= lanes_d[clock];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Leading lanes
  // ---------------------------------------------------------------------------
  assign network_merge_valid = valid_q[CLOCKS-1];
  assign network_merge_first = first_q[CLOCKS-1];

  always_comb begin
    network_merge_jet = '0;
    for (int unsigned slot = 0; slot < TOP_JETS && slot < LANES; slot++) begin
      network_merge_jet[slot] = lanes_q[CLOCKS-1][slot];
    end
  end

endmodule
