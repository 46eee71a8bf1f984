// =============================================================================
// pjt_bdt_regs_checker.sv : classifier wait state, table rule and counter assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_bdt_regs_checker
  import pjt_pkg::DATA_W;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS    = 4,
    parameter int unsigned NUM_ENGINES   = 4,
    parameter int unsigned ERROR_COUNT_W = 16,
    parameter int unsigned EVENT_COUNT_W = 32
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              apb_psel,
    input logic                                              apb_penable,
    input logic                                              apb_pwrite,
    input logic       [   BDT_ADDR_W-1:0]                    apb_paddr,
    input logic       [       DATA_W-1:0]                    apb_pwdata,
    input logic       [       DATA_W-1:0]                    apb_prdata,
    input logic                                              apb_pready,
    input logic                                              apb_pslverr,
    input logic                                              input_regs_apply,
    input logic                                              input_regs_apply_epoch,
    input logic                                              input_regs_orbit_error,
    input logic       [   NUM_INPUTS-1:0]                    input_regs_framing_error,
    input logic       [   NUM_INPUTS-1:0]                    input_regs_align_error,
    input logic       [   NUM_INPUTS-1:0]                    input_regs_upstream_empty,
    input logic                                              out_regs_valid,
    input logic                                              out_regs_empty,
    input logic       [    DECISIONS-1:0]                    out_regs_decision,
    input logic                                              regs_input_resync,
    input logic                                              regs_input_apply_block,
    input bdt_bank_t  [              1:0]                    regs_bank,
    input logic       [ TREE_COUNT_W-1:0]                    regs_engine_tree_count,
    input table_req_t                                        regs_engine_table_req,
    input logic       [  NUM_ENGINES-1:0][       NODE_W-1:0] engine_regs_table_rdata,
    input bdt_bank_t                                         shadow,
    input logic                                              table_idle,
    input logic                                              bus_table_read,
    input logic                                              bus_read_only,
    input logic                                              counter_clear_q,
    input logic       [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] framing_count,
    input logic       [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] align_count,
    input logic       [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] upstream_count,
    input logic       [   NUM_INPUTS-1:0]                    framing_sticky,
    input logic       [   NUM_INPUTS-1:0]                    align_sticky,
    input logic       [   NUM_INPUTS-1:0]                    upstream_sticky,
    input logic       [   NUM_INPUTS-1:0]                    framing_sticky_clear,
    input logic       [   NUM_INPUTS-1:0]                    align_sticky_clear,
    input logic       [   NUM_INPUTS-1:0]                    upstream_sticky_clear,
    input logic       [EVENT_COUNT_W-1:0]                    crossing_count,
    input logic       [EVENT_COUNT_W-1:0]                    empty_count,
    input logic       [ERROR_COUNT_W-1:0]                    orbit_error_count,
    input logic       [    DECISIONS-1:0][EVENT_COUNT_W-1:0] decision_count
);

  localparam int unsigned TREES = ROWS * NUM_ENGINES;
  localparam int unsigned STICKY_W = 3 * NUM_INPUTS;
  localparam int unsigned EVENT_COUNTERS = 2 + DECISIONS;
  localparam int unsigned ERROR_COUNTERS = 1 + 3 * NUM_INPUTS;
  localparam int unsigned ENGINE_ENTRIES = 2 ** ENGINE_W;
  localparam int unsigned WORD_LSB = $clog2(DATA_W / 8);
  localparam int unsigned TREE_WORD_W = TREE_BYTES_LOG2 - WORD_LSB;
  localparam int unsigned REGION_LSB = ENGINE_BYTES_LOG2 + ENGINE_W;
  localparam int unsigned REGION_W = BDT_ADDR_W - REGION_LSB;
  localparam logic [REGION_W-1:0] TREE_REGION = BDT_ADDR_TREE[BDT_ADDR_W-1:REGION_LSB];

  logic apb_access;
  logic apb_setup;
  logic apb_waiting;

  assign apb_access  = apb_psel & apb_penable;
  assign apb_setup   = apb_psel & ~apb_penable;
  assign apb_waiting = apb_access & ~apb_pready;

  // ---------------------------------------------------------------------------
  // Tree table address
  // ---------------------------------------------------------------------------
  logic [   ENGINE_W-1:0] paddr_engine;
  logic [      ROW_W-1:0] paddr_row;
  logic [TREE_WORD_W-1:0] paddr_word;
  logic [   REGION_W-1:0] paddr_region;
  logic                   paddr_tree;

  assign paddr_engine = apb_paddr[ENGINE_BYTES_LOG2+:ENGINE_W];
  assign paddr_row = apb_paddr[TREE_BYTES_LOG2+:ROW_W];
  assign paddr_word = apb_paddr[WORD_LSB+:TREE_WORD_W];
  assign paddr_region = apb_paddr[BDT_ADDR_W-1:REGION_LSB];
  assign paddr_tree = (paddr_region == TREE_REGION) &&
      (32'(paddr_engine) < NUM_ENGINES) && (32'(paddr_row) < ROWS) &&
      (32'(paddr_word) != NODES);

  // Word of the request: leaves from word 16, node j of level L at 2^L - 1 + j
  logic [TREE_WORD_W-1:0] request_word;
  logic                   request_leaf;
  logic                   request_index_valid;

  assign request_leaf = regs_engine_table_req.table_sel == TABLE_LEAF;
  assign request_word = request_leaf ?
      TREE_WORD_W'(TREE_LEAF_WORD + 32'(regs_engine_table_req.index)) :
      TREE_WORD_W'((1 << regs_engine_table_req.table_sel) - 1 +
      32'(regs_engine_table_req.index));
  assign request_index_valid = request_leaf ||
      (32'(regs_engine_table_req.index) < (1 << regs_engine_table_req.table_sel));

  // ---------------------------------------------------------------------------
  // Counter and sticky views
  // ---------------------------------------------------------------------------
  logic [EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] event_counts;
  logic [ERROR_COUNTERS-1:0][ERROR_COUNT_W-1:0] error_counts;
  logic [      STICKY_W-1:0]                    sticky;
  logic [      STICKY_W-1:0]                    sticky_clear;
  logic [      STICKY_W-1:0]                    sticky_set;

  assign event_counts = {decision_count, empty_count, crossing_count};
  assign error_counts = {upstream_count, align_count, framing_count, orbit_error_count};
  assign sticky = {upstream_sticky, align_sticky, framing_sticky};
  assign sticky_clear = {upstream_sticky_clear, align_sticky_clear, framing_sticky_clear};
  assign sticky_set = {input_regs_upstream_empty, input_regs_align_error, input_regs_framing_error};

  // ---------------------------------------------------------------------------
  // Previous-cycle views
  // ---------------------------------------------------------------------------
  logic      [    BDT_ADDR_W-1:0]                    paddr_q;
  bdt_bank_t [               1:0]                    bank_q;
  bdt_bank_t                                         shadow_q;
  logic      [  TREE_COUNT_W-1:0]                    tree_count_q;
  logic                                              table_idle_q;
  logic      [EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] event_counts_q;
  logic      [ERROR_COUNTERS-1:0][ERROR_COUNT_W-1:0] error_counts_q;
  logic      [      STICKY_W-1:0]                    sticky_q;
  logic      [      STICKY_W-1:0]                    sticky_clear_q;
  logic      [      STICKY_W-1:0]                    sticky_set_q;
  logic                                              access_open_q;
  logic                                              table_read_due_q;
  logic                                              table_write_due;
  logic      [      ENGINE_W-1:0]                    read_engine_q;
  logic                                              read_leaf_q;
  logic      [        NODE_W-1:0]                    read_entry_q;
  logic      [ENGINE_ENTRIES-1:0][       NODE_W-1:0] table_rdata;
  logic                                              access_first;

  // An access cycle is the first of its access unless the cycle before was a
  // waiting access cycle out of reset. Only the pins are used.
  assign access_first    = apb_access && !access_open_q;
  assign table_rdata     = (ENGINE_ENTRIES * NODE_W)'(engine_regs_table_rdata);
  assign table_write_due = apb_pready && apb_pwrite && !apb_pslverr && paddr_tree;

  always_ff @(posedge clk) begin
    access_open_q    <= rst_n && apb_waiting;
    table_read_due_q <= rst_n && access_first && !apb_pwrite && paddr_tree && table_idle;
    read_engine_q    <= regs_engine_table_req.engine;
    read_leaf_q      <= request_leaf;
    read_entry_q     <= table_rdata[read_engine_q] & (read_leaf_q ? NODE_W'({LEAF_W{1'b1}}) : '1);
  end

  always_ff @(posedge clk) begin
    paddr_q        <= apb_paddr;
    bank_q         <= regs_bank;
    shadow_q       <= shadow;
    tree_count_q   <= regs_engine_tree_count;
    table_idle_q   <= table_idle;
    event_counts_q <= event_counts;
    error_counts_q <= error_counts;
    sticky_q       <= sticky;
    sticky_clear_q <= sticky_clear;
    sticky_set_q   <= sticky_set;
  end

  logic [1:0] bank_loaded;
  logic [1:0] bank_stable;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_view
    assign bank_loaded[bank] = input_regs_apply && (input_regs_apply_epoch == bank[0]);
    assign bank_stable[bank] = regs_bank[bank] == bank_q[bank];
  end

  // Two-cycle rules also sample rst_n in their antecedent, because the reset
  // of the design is released at a clock edge, where disable iff sees it high.

  // ---------------------------------------------------------------------------
  // Wait states and responses
  // ---------------------------------------------------------------------------
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && apb_pready |=> !apb_pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_setup && !bus_table_read |=> !apb_pready ##1 apb_pready);

  a_table_read_three_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_setup && bus_table_read |=>
      !apb_pready ##1 !apb_pready ##1 !apb_pready ##1 apb_pready);

  a_table_read_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_table_read == (paddr_tree && !apb_pwrite));

  a_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr && !apb_pwrite |-> apb_prdata == '0);

  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && apb_pwrite && bus_read_only |-> apb_pslverr);

  // ---------------------------------------------------------------------------
  // Tree table rule
  // ---------------------------------------------------------------------------
  a_table_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_engine_table_req.write |-> table_idle);

  a_table_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_engine_table_req.read |-> table_idle);

  // A read leaves in the cycle after its first access cycle, from the address
  // of that cycle. A write leaves in its completion cycle, with the address
  // and data at the pins.
  a_table_read_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_engine_table_req.read == table_read_due_q);

  a_table_write_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_engine_table_req.write == table_write_due);

  a_table_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(regs_engine_table_req.read && regs_engine_table_req.write));

  a_table_read_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_engine_table_req.read |-> apb_waiting && !apb_pwrite && bus_table_read);

  a_table_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_engine_table_req.read |->
      (regs_engine_table_req.engine == paddr_q[ENGINE_BYTES_LOG2+:ENGINE_W]) &&
      (regs_engine_table_req.row == paddr_q[TREE_BYTES_LOG2+:ROW_W]) &&
      (request_word == paddr_q[WORD_LSB+:TREE_WORD_W]) && request_index_valid);

  a_table_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_engine_table_req.write |->
      (regs_engine_table_req.engine == paddr_engine) && (regs_engine_table_req.row == paddr_row) &&
      (request_word == paddr_word) && request_index_valid);

  a_table_write_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_engine_table_req.write |-> regs_engine_table_req.data ==
      (apb_pwdata[NODE_W-1:0] & (request_leaf ? NODE_W'({LEAF_W{1'b1}}) : '1)));

  a_table_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && !apb_pwrite && !apb_pslverr && paddr_tree |->
      apb_prdata == DATA_W'(read_entry_q));

  a_table_port_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_engine_table_req.read || regs_engine_table_req.write |->
      (32'(regs_engine_table_req.engine) < NUM_ENGINES) &&
      (32'(regs_engine_table_req.row) < ROWS) &&
      (regs_engine_table_req.table_sel <= TABLE_LEAF));

  a_tree_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> (regs_engine_tree_count == tree_count_q) || table_idle_q);

  a_tree_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(regs_engine_tree_count) <= TREES);

  for (genvar source = 0; source < NUM_INPUTS; source++) begin : g_eta_range
    a_eta_offset_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(shadow.eta_offset[source]) <= ETA_OFFSET_MAX) &&
        (32'(regs_bank[0].eta_offset[source]) <= ETA_OFFSET_MAX) &&
        (32'(regs_bank[1].eta_offset[source]) <= ETA_OFFSET_MAX));
  end

  // ---------------------------------------------------------------------------
  // Apply and banks
  // ---------------------------------------------------------------------------
  a_apply_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(input_regs_apply && regs_input_apply_block));

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_bank_on_apply :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !bank_loaded[bank] |=> bank_stable[bank]);

    a_bank_loads_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && bank_loaded[bank] |=> regs_bank[bank] == shadow_q);
  end

  // ---------------------------------------------------------------------------
  // Pulses, counters and sticky flags
  // ---------------------------------------------------------------------------
  a_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && regs_input_resync |=> !regs_input_resync);

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && counter_clear_q |=> !counter_clear_q);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && counter_clear_q |=> (event_counts == '0) && (error_counts == '0));

  for (genvar index = 0; index < EVENT_COUNTERS; index++) begin : g_event_count
    a_event_count_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !counter_clear_q |=> (event_counts[index] == event_counts_q[index]) ||
        (event_counts[index] == event_counts_q[index] + EVENT_COUNT_W'(~&event_counts_q[index])));
  end

  for (genvar index = 0; index < ERROR_COUNTERS; index++) begin : g_error_count
    a_error_count_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !counter_clear_q |=> (error_counts[index] == error_counts_q[index]) ||
        (error_counts[index] == error_counts_q[index] + ERROR_COUNT_W'(~&error_counts_q[index])));
  end

  a_beat_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_regs_valid && !counter_clear_q && !(&crossing_count) |=>
      crossing_count == event_counts_q[0] + 1'b1);

  a_sticky_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> sticky == ((sticky_q & ~sticky_clear_q) | sticky_set_q));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_table_read :
  cover property (@(posedge clk) disable iff (!rst_n) regs_engine_table_req.read);

  cov_table_write :
  cover property (@(posedge clk) disable iff (!rst_n) regs_engine_table_req.write);

  cov_table_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr && (paddr_q[BDT_ADDR_W-1:BDT_ADDR_W-2] == 2'b01) && !table_idle);

  cov_table_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      regs_engine_table_req.write ##3 regs_engine_table_req.read);

  cov_table_access_at_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_waiting && bus_table_read && input_regs_apply);

  cov_pslverr_read_only_write :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pslverr && apb_pwrite && bus_read_only);

  cov_counter_clear_meets_increment :
  cover property (@(posedge clk) disable iff (!rst_n)
      counter_clear_q && (out_regs_valid || out_regs_empty || (|out_regs_decision) ||
      input_regs_orbit_error || (|sticky_set)));

  cov_sticky_set_meets_clear :
  cover property (@(posedge clk) disable iff (!rst_n) |(sticky_set & sticky_clear));

endmodule

bind pjt_bdt_regs pjt_bdt_regs_checker #(
    .NUM_INPUTS (NUM_INPUTS),
    .NUM_ENGINES(NUM_ENGINES)
) u_regs_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .apb_psel                 (apb_psel),
    .apb_penable              (apb_penable),
    .apb_pwrite               (apb_pwrite),
    .apb_paddr                (apb_paddr),
    .apb_pwdata               (apb_pwdata),
    .apb_prdata               (apb_prdata),
    .apb_pready               (apb_pready),
    .apb_pslverr              (apb_pslverr),
    .input_regs_apply         (input_regs_apply),
    .input_regs_apply_epoch   (input_regs_apply_epoch),
    .input_regs_orbit_error   (input_regs_orbit_error),
    .input_regs_framing_error (input_regs_framing_error),
    .input_regs_align_error   (input_regs_align_error),
    .input_regs_upstream_empty(input_regs_upstream_empty),
    .out_regs_valid           (out_regs_valid),
    .out_regs_empty           (out_regs_empty),
    .out_regs_decision        (out_regs_decision),
    .regs_input_resync        (regs_input_resync),
    .regs_input_apply_block   (regs_input_apply_block),
    .regs_bank                (regs_bank),
    .regs_engine_tree_count   (regs_engine_tree_count),
    .regs_engine_table_req    (regs_engine_table_req),
    .engine_regs_table_rdata  (engine_regs_table_rdata),
    .shadow                   (shadow),
    .table_idle               (table_idle),
    .bus_table_read           (bus_table_read),
    .bus_read_only            (bus_read_only),
    .counter_clear_q          (counter_clear_q),
    .framing_count            (framing_count),
    .align_count              (align_count),
    .upstream_count           (upstream_count),
    .framing_sticky           (framing_sticky),
    .align_sticky             (align_sticky),
    .upstream_sticky          (upstream_sticky),
    .framing_sticky_clear     (framing_sticky_clear),
    .align_sticky_clear       (align_sticky_clear),
    .upstream_sticky_clear    (upstream_sticky_clear),
    .crossing_count           (crossing_count),
    .empty_count              (empty_count),
    .orbit_error_count        (orbit_error_count),
    .decision_count           (decision_count)
);
/* verilator lint_on SYNCASYNCNET */
