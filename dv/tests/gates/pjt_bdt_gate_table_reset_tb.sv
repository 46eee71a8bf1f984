// =============================================================================
// pjt_bdt_gate_table_reset_tb.sv : tree table through a reset in a write
// =============================================================================
`timescale 1ns / 1ps
module pjt_bdt_gate_table_reset_tb;
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;

  localparam int NUM_ENGINES = 8;

  // The clock runs at 1,784 ps, the nearest even step under 560 MHz
  // (1,785.714 ps), because the simulator counts whole ps and halves the period.
  localparam int PERIOD_PS = 1784;
  localparam realtime PERIOD = PERIOD_PS * 1ps;

  // Inputs change inside the port delays of the constraints (100 to 357 ps
  // past the edge), because the netlist's clock tree places its own edge
  // later than the testbench's.
  localparam realtime INPUT_DELAY = 250ps;

  // Setup and hold of the slow corner's flops are under 30 ps. The netlist's
  // outputs hold 50 ps past the edge, which no zero-delay netlist meets.
  localparam int EDGE_WINDOW_PS = 30;
  localparam int OUTPUT_HOLD_PS = 50;

  localparam int RESET_CYCLES = 3;
  localparam int SETTLE_CYCLES = 3;
  localparam int ACCESS_CYCLES_MAX = 16;
  localparam int WORDS_PER_TREE = 32;
  localparam int UNMAPPED_WORD = 15;
  localparam int ENGINE_BYTES = 2 ** ENGINE_BYTES_LOG2;
  localparam int TREE_BYTES = 2 ** TREE_BYTES_LOG2;
  localparam int TABLE_WORDS = NUM_ENGINES * ROWS * WORDS_PER_TREE;

  // ---------------------------------------------------------------------------
  // Reset instants, in ps before the edge that ends the completion cycle
  // ---------------------------------------------------------------------------
  // The reset tree of the routed register file takes over 400 ps at the slow
  // corner, so the dense steps start well before the last 400 ps.
  localparam int DENSE_FROM_PS = 700;
  localparam int DENSE_STEP_PS = 5;
  localparam int COARSE_STEP_PS = 100;

  // Target words as engine, row and word, spread over every address bit and
  // every table, and never engine 0 row 0 word 0
  localparam int TARGETS = 8;
  localparam int TARGET_ENGINE[TARGETS] = '{7, 5, 2, 6, 1, 3, 4, 0};
  localparam int TARGET_ROW[TARGETS] = '{13, 6, 9, 11, 2, 12, 5, 7};
  localparam int TARGET_WORD[TARGETS] = '{30, 9, 4, 1, 0, 17, 14, 19};

  // ---------------------------------------------------------------------------
  // Register file netlist and RTL engines
  // ---------------------------------------------------------------------------
  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic                                  apb_psel = 1'b0;
  logic                                  apb_penable = 1'b0;
  logic                                  apb_pwrite = 1'b0;
  logic       [        BDT_ADDR_W-1:0]   apb_paddr = '0;
  logic       [            DATA_W-1:0]   apb_pwdata = '0;
  logic       [          DATA_W/8-1:0]   apb_pstrb = '1;
  wire        [            DATA_W-1:0]   apb_prdata;
  wire                                   apb_pready;
  wire                                   apb_pslverr;
  wire        [      TREE_COUNT_W-1:0]   tree_count;
  table_req_t                            table_req;
  wire        [       NUM_ENGINES-1:0][NODE_W-1:0] engine_rdata;
  logic       [       NUM_ENGINES-1:0][NODE_W-1:0] engine_rdata_late;

  always #(PERIOD / 2) clk = ~clk;

  // The engine outputs change on the testbench's edge, ahead of the netlist's
  // own, so they reach the netlist with an input delay to meet its hold.
  always @(engine_rdata) engine_rdata_late <= #(INPUT_DELAY) engine_rdata;

  pjt_bdt_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (3'b000),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .input_regs_status        ('0),
      .input_regs_apply         (1'b0),
      .input_regs_apply_epoch   (1'b0),
      .input_regs_orbit_error   (1'b0),
      .input_regs_framing_error ('0),
      .input_regs_align_error   ('0),
      .input_regs_upstream_empty('0),
      .out_regs_valid           (1'b0),
      .out_regs_empty           (1'b0),
      .out_regs_decision        ('0),
      .engine_regs_table_rdata  (engine_rdata_late),
      .regs_input_align_delay   (),
      .regs_input_resync        (),
      .regs_input_apply_block   (),
      .regs_bank                (),
      .regs_engine_tree_count   (tree_count),
      .regs_engine_table_req    (table_req)
  );

  // The real engines hold the table, so a write is decoded and landed exactly
  // as in the block. Their walk stays idle, because no feature vector comes.
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    pjt_bdt_engine #(
        .ENGINE_INDEX(engine)
    ) u_engine (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .feature_engine_valid_s17(1'b0),
        .feature_engine_copy     ('0),
        .regs_engine_tree_count  (tree_count),
        .regs_engine_table_req   (table_req),
        .engine_score_valid_s40  (),
        .engine_score_sum_s40    (),
        .engine_regs_table_rdata (engine_rdata[engine])
    );
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int watchdog_cycles = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog_cycles > 0 && cycle > watchdog_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Request movement at the table's edge
  // ---------------------------------------------------------------------------
  // The engines' table is zero-delay RTL, which lands a write whole or not at
  // all. A real flop array can take an undefined word where the request moves
  // inside its setup and hold window, so such edges are recorded here.
  realtime    last_change = 0;
  realtime    last_edge = 0;
  logic       write_before = 1'b0;
  logic       write_at_edge = 1'b0;
  logic       edge_window_hit = 1'b0;
  logic       request_unknown = 1'b0;
  table_req_t request_seen = '0;

  // Earliest move of the request after an edge while the table is filled
  logic    filling = 1'b0;
  longint  quickest_ps = PERIOD_PS;

  always @(table_req) begin
    if (filling) begin
      longint phase_ps;
      phase_ps = (longint'($realtime / 1ps) - PERIOD_PS / 2) % PERIOD_PS;
      if (phase_ps < quickest_ps) quickest_ps = phase_ps;
    end
    write_before = request_seen.write;
    request_seen = table_req;
    last_change  = $realtime;
    if (write_at_edge !== 1'b0 && $realtime - last_edge <= EDGE_WINDOW_PS * 1ps) begin
      edge_window_hit = 1'b1;
    end
  end

  always @(posedge clk) begin
    last_edge = $realtime;
    write_at_edge = table_req.write;
    if ((table_req.write !== 1'b0 || write_before !== 1'b0) &&
        $realtime - last_change <= EDGE_WINDOW_PS * 1ps) begin
      edge_window_hit = 1'b1;
    end
    if (table_req.write === 1'bx ||
        (table_req.write === 1'b1 && $isunknown({table_req.engine, table_req.table_sel,
                                                 table_req.row, table_req.index, table_req.data}))) begin
      request_unknown = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Table words and their pattern
  // ---------------------------------------------------------------------------
  function automatic logic word_mapped(int unsigned flat);
    return (flat % WORDS_PER_TREE) != UNMAPPED_WORD;
  endfunction

  function automatic logic [BDT_ADDR_W-1:0] word_address(int unsigned engine, int unsigned row,
                                                         int unsigned word);
    return BDT_ADDR_W'(BDT_ADDR_TREE + engine * ENGINE_BYTES + row * TREE_BYTES + word * 4);
  endfunction

  function automatic logic [BDT_ADDR_W-1:0] flat_address(int unsigned flat);
    return word_address(flat / (ROWS * WORDS_PER_TREE), (flat / WORDS_PER_TREE) % ROWS,
                        flat % WORDS_PER_TREE);
  endfunction

  function automatic logic [DATA_W-1:0] field_mask(int unsigned word);
    return (word >= WORDS_PER_TREE / 2) ? DATA_W'({LEAF_W{1'b1}}) : DATA_W'({NODE_W{1'b1}});
  endfunction

  // The address sits in the top bits of the field, so every word differs and
  // none is zero or all ones. The value of a trial's write is its complement.
  function automatic logic [DATA_W-1:0] pattern(int unsigned flat);
    logic [11:0] id;
    id = 12'(flat);
    if ((flat % WORDS_PER_TREE) >= WORDS_PER_TREE / 2) begin
      return DATA_W'({id, 4'(id ^ 12'ha5)});
    end
    return DATA_W'({id, 9'(id * 37 + 1)});
  endfunction

  function automatic logic [DATA_W-1:0] trial_value(int unsigned flat);
    return ~pattern(flat) & field_mask(flat % WORDS_PER_TREE);
  endfunction

  function automatic string word_name(int unsigned flat);
    return $sformatf("engine %0d row %0d word %0d (%h)", flat / (ROWS * WORDS_PER_TREE),
                     (flat / WORDS_PER_TREE) % ROWS, flat % WORDS_PER_TREE, flat_address(flat));
  endfunction

  // ---------------------------------------------------------------------------
  // APB accesses
  // ---------------------------------------------------------------------------
  // Setup cycle, then the first access cycle, whose edge starts the access.
  // A read drives PSTRB low.
  task automatic apb_start(input logic write, input logic [BDT_ADDR_W-1:0] address,
                           input logic [DATA_W-1:0] data);
    #(INPUT_DELAY);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = data;
    apb_pstrb   = write ? '1 : '0;
    @(posedge clk);
    #(INPUT_DELAY);
    apb_penable = 1'b1;
  endtask

  // Every access starts and ends on an edge and leaves PSEL high, so the
  // next one follows without an idle cycle.
  task automatic apb_access(input logic write, input logic [BDT_ADDR_W-1:0] address,
                            input logic [DATA_W-1:0] data, output logic [DATA_W-1:0] read_data);
    int waited;
    apb_start(write, address, data);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > ACCESS_CYCLES_MAX) begin
        $fatal(1, "access to %h: no PREADY after %0d cycles", address, waited);
      end
    end while (apb_pready !== 1'b1);
    read_data = apb_prdata;
    if (apb_pslverr !== 1'b0) begin
      $error("access to %h ended with PSLVERR %b", address, apb_pslverr);
    end
  endtask

  task automatic apb_idle();
    #(INPUT_DELAY);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    @(posedge clk);
  endtask

  task automatic table_write(int unsigned flat, logic [DATA_W-1:0] value);
    logic [DATA_W-1:0] unused;
    apb_access(1'b1, flat_address(flat), value, unused);
  endtask

  task automatic table_read(int unsigned flat, output logic [DATA_W-1:0] value);
    apb_access(1'b0, flat_address(flat), '0, value);
  endtask

  // Reset is held a few cycles and released mid-cycle, clear of the
  // netlist's recovery and removal checks.
  task automatic release_reset();
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // One trial: a table write with reset in its completion cycle
  // ---------------------------------------------------------------------------
  int trials = 0;
  int outcome_old = 0;
  int outcome_new = 0;
  int outcome_undefined = 0;
  int window_instants = 0;
  int bad_words = 0;
  int bad_trials = 0;

  task automatic write_with_reset(int unsigned flat, int lead_ps);
    apb_start(1'b1, flat_address(flat), trial_value(flat));

    // The access starts at the next edge, which opens the completion cycle
    @(posedge clk);
    edge_window_hit = 1'b0;
    request_unknown = 1'b0;
    #((PERIOD_PS - lead_ps) * 1ps);
    rst_n = 1'b0;
    @(posedge clk);
    #(INPUT_DELAY);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic run_trial(int unsigned target, int lead_ps);
    logic [DATA_W-1:0] seen;
    string             result;
    int                trial_bad;
    int unsigned       repair[$];

    write_with_reset(target, lead_ps);
    release_reset();

    trial_bad = 0;
    result = "";
    for (int unsigned flat = 0; flat < TABLE_WORDS; flat++) begin
      if (!word_mapped(flat)) continue;
      table_read(flat, seen);
      if (flat == target) begin
        if (seen === pattern(flat)) begin
          result = "old";
        end else if (seen === trial_value(flat)) begin
          result = "new";
          repair.push_back(flat);
        end else if ($isunknown(seen) && edge_window_hit) begin
          result = "undefined";
          repair.push_back(flat);
        end else begin
          $error("reset %0d ps before the edge: %s expected %h or %h, seen %h", lead_ps,
                 word_name(flat), pattern(flat), trial_value(flat), seen);
          result = "bad";
          trial_bad++;
          repair.push_back(flat);
        end
      end else if (seen !== pattern(flat)) begin
        $error("reset %0d ps before the edge, target %s: %s expected %h, seen %h", lead_ps,
               word_name(target), word_name(flat), pattern(flat), seen);
        trial_bad++;
        repair.push_back(flat);
      end
    end
    apb_idle();

    // An X in the request at an edge lands nowhere in the RTL table, so it
    // is a fault in its own right unless it fell inside the edge window.
    if (request_unknown && !edge_window_hit) begin
      $error("reset %0d ps before the edge: unknown table request at an edge", lead_ps);
      trial_bad++;
    end

    case (result)
      "old":       outcome_old++;
      "new":       outcome_new++;
      "undefined": outcome_undefined++;
      default:     ;
    endcase
    window_instants += edge_window_hit;
    bad_words += trial_bad;
    bad_trials += trial_bad > 0;
    trials++;

    $display("trial %0d: reset %0d ps before the edge, write to %s: %s, %0d bad words%s%s",
             trials, lead_ps, word_name(target), result, trial_bad,
             edge_window_hit ? ", request moved at the edge" : "",
             request_unknown ? ", unknown request" : "");

    foreach (repair[index]) table_write(repair[index], pattern(repair[index]));
    if (repair.size() > 0) apb_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Fill, sweep and summary
  // ---------------------------------------------------------------------------
  int leads[$];

  initial begin
    for (int lead = PERIOD_PS - COARSE_STEP_PS / 2; lead > DENSE_FROM_PS; lead -= COARSE_STEP_PS) begin
      leads.push_back(lead);
    end
    for (int lead = DENSE_FROM_PS; lead >= 0; lead -= DENSE_STEP_PS) leads.push_back(lead);

    // Each trial reads the table once and rewrites a few words, in 5 and 3
    // cycles an access.
    watchdog_cycles = (3 * TABLE_WORDS + leads.size() * (5 * TABLE_WORDS + 64)) * 5 / 4;

    release_reset();

    // ENABLE is clear from reset, so the table is idle and every write lands
    filling = 1'b1;
    for (int unsigned flat = 0; flat < TABLE_WORDS; flat++) begin
      if (word_mapped(flat)) table_write(flat, pattern(flat));
    end
    apb_idle();
    filling = 1'b0;
    $display("table filled: %0d words at cycle %0d, request moves %0d ps after the edge at the earliest",
             TABLE_WORDS / WORDS_PER_TREE * (WORDS_PER_TREE - 1), cycle, quickest_ps);
    if (quickest_ps < OUTPUT_HOLD_PS) begin
      $error("table request moved %0d ps after the edge, so the netlist runs without its delays",
             quickest_ps);
    end

    foreach (leads[index]) begin
      run_trial((TARGET_ENGINE[index % TARGETS] * ROWS + TARGET_ROW[index % TARGETS]) *
                WORDS_PER_TREE + TARGET_WORD[index % TARGETS], leads[index]);
    end

    $display("table reset sweep: %0d instants, %0d old, %0d new, %0d undefined, %0d with the request moving at the edge, %0d bad words in %0d trials",
             trials, outcome_old, outcome_new, outcome_undefined, window_instants, bad_words,
             bad_trials);
    if (bad_words > 0) begin
      $error("tree table corrupted by a reset in a write's completion cycle: %0d bad words in %0d of %0d trials",
             bad_words, bad_trials, trials);
    end
    $finish;
  end

endmodule
