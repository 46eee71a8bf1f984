// =============================================================================
// pjt_bdt_engine_formal.sv : engine sum against a reference walk
// =============================================================================
module pjt_bdt_engine_formal
  import pjt_bdt_pkg::*;
(
    input logic                                                        clk,
    // The reset also disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                                        feature_engine_valid_s17,
    input logic       [    FEATURES-1:0][FEATURE_W-1:0]                feature_vector_s17,
    input logic       [      LEVELS-1:0][ FEATURES-1:0][FEATURE_W-1:0] feature_engine_copy,
    input logic       [TREE_COUNT_W-1:0]                               regs_engine_tree_count,
    input table_req_t                                                  regs_engine_table_req
);

  // Cycles after the feature vector: stage s of the level pipeline holds row
  // r in s + 1 + r, row r is added in LEAF_AGE + r, and the sum follows the
  // last row. Stage 2L is the compare of level L and stage 2L + 1 its output.
  localparam int unsigned LEAF_AGE = TREE_CLOCKS - ROWS;
  localparam int unsigned HISTORY = TREE_CLOCKS;
  localparam int unsigned STAGES = 2 * LEVELS;
  localparam int unsigned LEAF_ENTRIES = ROWS * LEAVES;

  typedef logic [FEATURES-1:0][FEATURE_W-1:0] vector_t;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                    engine_score_valid_s40;
  logic [ENGINE_SUM_W-1:0] engine_score_sum_s40;
  logic [      NODE_W-1:0] engine_regs_table_rdata;

  pjt_bdt_engine #(
      .ENGINE_INDEX(0)
  ) u_engine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .feature_engine_valid_s17(feature_engine_valid_s17),
      .feature_engine_copy     (feature_engine_copy),
      .regs_engine_tree_count  (regs_engine_tree_count),
      .regs_engine_table_req   (regs_engine_table_req),
      .engine_score_valid_s40  (engine_score_valid_s40),
      .engine_score_sum_s40    (engine_score_sum_s40),
      .engine_regs_table_rdata (engine_regs_table_rdata)
  );

  // Tree table contents, node j of level L of row r at entry r x 2^L + j and
  // leaf l of row r at entry r x 16 + l. Every level is padded to the size of
  // level 3.
  localparam int unsigned LEVEL_ENTRIES = ROWS << (LEVELS - 1);

  typedef logic [NODE_W-1:0] node_word_t;
  typedef node_word_t [LEVELS-1:0][LEVEL_ENTRIES-1:0] node_tables_t;
  typedef logic [LEAF_ENTRIES-1:0][LEAF_W-1:0] leaf_table_t;

  node_tables_t node_tables;
  leaf_table_t  leaf_table;

  always_comb begin
    node_tables = '0;
    for (int unsigned entry = 0; entry < LEVEL_ENTRIES; entry++) begin
      if (entry < ROWS) begin
        node_tables[0][entry] = u_engine.g_level[0].u_node_table.mem_q[entry];
      end
      if (entry < 2 * ROWS) begin
        node_tables[1][entry] = u_engine.g_level[1].u_node_table.mem_q[entry];
      end
      if (entry < 4 * ROWS) begin
        node_tables[2][entry] = u_engine.g_level[2].u_node_table.mem_q[entry];
      end
      node_tables[3][entry] = u_engine.g_level[3].u_node_table.mem_q[entry];
    end
    for (int unsigned entry = 0; entry < LEAF_ENTRIES; entry++) begin
      leaf_table[entry] = u_engine.u_leaf_table.mem_q[entry];
    end
  end

  // Row at the adder inside the engine
  logic              leaf_valid;
  logic              leaf_live;
  logic [ ROW_W-1:0] leaf_row;
  logic [LEAF_W-1:0] leaf_value;

  assign leaf_valid = u_engine.leaf_add_valid_q;
  assign leaf_live  = u_engine.leaf_add_live_q;
  assign leaf_row   = u_engine.leaf_add_row_q;
  assign leaf_value = u_engine.leaf_rdata;

  // Rows in the level pipeline, the node read for each compare, the row
  // sequencer and the running sum
  typedef struct packed {
    logic              valid;
    logic              live;
    logic [ROW_W-1:0]  row;
    logic [PATH_W-1:0] path;
  } stage_t;

  stage_t     [      STAGES-1:0] walk_stage;
  node_word_t [      LEVELS-1:0] compare_node;
  logic                          sequencer_active;
  logic       [       ROW_W-1:0] sequencer_row;
  logic       [ENGINE_SUM_W-1:0] running_sum;

  assign walk_stage[0]    = u_engine.g_level[0].walk_compare_q;
  assign walk_stage[1]    = u_engine.g_level[0].walk_next_q;
  assign walk_stage[2]    = u_engine.g_level[1].walk_compare_q;
  assign walk_stage[3]    = u_engine.g_level[1].walk_next_q;
  assign walk_stage[4]    = u_engine.g_level[2].walk_compare_q;
  assign walk_stage[5]    = u_engine.g_level[2].walk_next_q;
  assign walk_stage[6]    = u_engine.g_level[3].walk_compare_q;
  assign walk_stage[7]    = u_engine.g_level[3].walk_next_q;
  assign compare_node[0]  = u_engine.table_rdata[0];
  assign compare_node[1]  = u_engine.table_rdata[1];
  assign compare_node[2]  = u_engine.table_rdata[2];
  assign compare_node[3]  = u_engine.table_rdata[3];
  assign sequencer_active = u_engine.walk_active_q;
  assign sequencer_row    = u_engine.walk_row_q;
  assign running_sum      = u_engine.sum_q;

  // ---------------------------------------------------------------------------
  // Reference walk
  // ---------------------------------------------------------------------------
  // Lookups compare the index with every entry rather than shift a packed
  // array, which the solvers handle far better at these widths.
  function automatic node_word_t node_of(node_tables_t tables, int unsigned level,
                                         logic [ROW_W-1:0] row, logic [PATH_W-1:0] node);
    node_of = '0;
    for (int unsigned entry_row = 0; entry_row < ROWS; entry_row++) begin
      for (int unsigned entry_node = 0; entry_node < (1 << level); entry_node++) begin
        if (row == ROW_W'(entry_row) && node == PATH_W'(entry_node)) begin
          node_of = tables[level][(entry_row<<level)+entry_node];
        end
      end
    end
  endfunction

  function automatic logic [FEATURE_W-1:0] feature_of(vector_t vector,
                                                      logic [FEATURE_INDEX_W-1:0] index);
    feature_of = '0;
    for (int unsigned feature = 0; feature < FEATURES; feature++) begin
      if (index == FEATURE_INDEX_W'(feature)) begin
        feature_of = vector[feature];
      end
    end
  endfunction

  function automatic logic [LEAF_W-1:0] leaf_of(leaf_table_t leaves, logic [ROW_W-1:0] row,
                                                logic [PATH_W-1:0] leaf);
    leaf_of = '0;
    for (int unsigned entry_row = 0; entry_row < ROWS; entry_row++) begin
      for (int unsigned entry_leaf = 0; entry_leaf < LEAVES; entry_leaf++) begin
        if (row == ROW_W'(entry_row) && leaf == PATH_W'(entry_leaf)) begin
          leaf_of = leaves[entry_row*LEAVES+entry_leaf];
        end
      end
    end
  endfunction

  // Walk of one row from node 0 of level 0: the node read at each level, the
  // leaf index and the leaf. Feature [20:16] and threshold [15:0] as in the
  // table words.
  typedef struct packed {
    node_word_t [LEVELS-1:0] node;
    logic [PATH_W-1:0]       path;
    logic [LEAF_W-1:0]       leaf;
  } row_walk_t;

  function automatic row_walk_t walk_row(node_tables_t tables, leaf_table_t leaves, vector_t vector,
                                         logic [ROW_W-1:0] row);
    logic [PATH_W-1:0] path;
    path = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      node_word_t word;
      logic       right;
      word = node_of(tables, level, row, path);
      right = feature_of(vector, word[NODE_W-1:NODE_THRESHOLD_W]) > word[NODE_THRESHOLD_W-1:0];
      walk_row.node[level] = word;
      path = {path[PATH_W-2:0], right};
    end
    walk_row.path = path;
    walk_row.leaf = leaf_of(leaves, row, path);
  endfunction

  // ---------------------------------------------------------------------------
  // Crossings in flight
  // ---------------------------------------------------------------------------
  // Bit i is set when a feature vector came i + 1 cycles ago.
  logic [HISTORY-1:0] pulse_q;
  logic               walking;
  logic               sum_due;
  logic               leaf_due;
  logic [  ROW_W-1:0] leaf_due_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q <= '0;
    end else begin
      pulse_q <= {pulse_q[HISTORY-2:0], feature_engine_valid_s17};
    end
  end

  assign walking = feature_engine_valid_s17 || (pulse_q[HISTORY-2:0] != '0);
  assign sum_due = pulse_q[HISTORY-1];

  always_comb begin
    leaf_due     = 1'b0;
    leaf_due_row = '0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      if (pulse_q[LEAF_AGE-1+row]) begin
        leaf_due     = 1'b1;
        leaf_due_row = ROW_W'(row);
      end
    end
  end

  // Vectors of the latest crossing and of the one before it. Crossings are
  // at least 14 cycles apart, so at most two are in flight.
  vector_t vector_q;
  vector_t vector_previous_q;

  always_ff @(posedge clk) begin
    if (feature_engine_valid_s17) begin
      vector_q          <= feature_vector_s17;
      vector_previous_q <= vector_q;
    end
  end

  // Crossing and vector by age, age 0 being the cycle of the vector. A new
  // vector reaches the registers at the end of its cycle, so a crossing
  // older than another one in flight is held in the previous registers.
  logic    [HISTORY:0] crossing_at;
  logic    [HISTORY:0] previous_at;
  vector_t [HISTORY:0] vector_at;

  assign crossing_at = {pulse_q, feature_engine_valid_s17};

  always_comb begin
    logic younger;
    younger        = 1'b0;
    previous_at[0] = 1'b0;
    vector_at[0]   = feature_vector_s17;
    for (int unsigned age = 1; age <= HISTORY; age++) begin
      previous_at[age] = younger;
      vector_at[age]   = younger ? vector_previous_q : vector_q;
      younger          = younger | crossing_at[age];
    end
  end

  // Level L compares row r of a crossing 2L + 1 + r cycles after its vector.
  logic    [LEVELS-1:0] copy_due;
  vector_t [LEVELS-1:0] copy_vector;

  always_comb begin
    for (int unsigned level = 0; level < LEVELS; level++) begin
      copy_due[level]    = 1'b0;
      copy_vector[level] = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (crossing_at[2*level+1+row]) begin
          copy_due[level]    = 1'b1;
          copy_vector[level] = vector_at[2*level+1+row];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Crossings come at least 14 cycles apart. Each level copy holds the
  // crossing's vector while that level walks it, and is free otherwise. The
  // table port and the tree count are idle while a crossing walks.
  logic [TREE_COUNT_W-1:0] tree_count_q;
  logic                    spacing_legal;
  logic                    copies_legal;
  logic                    table_legal;

  always_ff @(posedge clk) begin
    tree_count_q <= regs_engine_tree_count;
  end

  assign spacing_legal = !feature_engine_valid_s17 || pulse_q[CROSSING_CLOCKS-2:0] == '0;

  always_comb begin
    copies_legal = 1'b1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (copy_due[level] && feature_engine_copy[level] != copy_vector[level]) begin
        copies_legal = 1'b0;
      end
    end
  end

  assign table_legal = !(regs_engine_table_req.write && regs_engine_table_req.read) &&
      regs_engine_table_req.row < ROW_W'(ROWS) &&
      regs_engine_table_req.table_sel <= TABLE_LEAF &&
      (!walking || (!regs_engine_table_req.write && !regs_engine_table_req.read &&
                    (pulse_q == '0 || regs_engine_tree_count == tree_count_q)));

  // ---------------------------------------------------------------------------
  // Row pipeline
  // ---------------------------------------------------------------------------
  // Every stage holds the row that the ages of the crossings put there, with
  // its live flag. These invariants carry no table contents.
  logic spacing_kept;
  logic sequencer_matched;
  logic stages_matched;

  always_comb begin
    spacing_kept = 1'b1;
    for (int unsigned age = 1; age < HISTORY; age++) begin
      for (int unsigned other = 1; other < CROSSING_CLOCKS; other++) begin
        if (age + other <= HISTORY && pulse_q[age-1] && pulse_q[age+other-1]) begin
          spacing_kept = 1'b0;
        end
      end
    end
  end

  always_comb begin
    sequencer_matched = !sequencer_active && sequencer_row == '0;
    for (int unsigned row = 1; row < ROWS; row++) begin
      if (crossing_at[row]) begin
        sequencer_matched = sequencer_active && sequencer_row == ROW_W'(row);
      end
    end
  end

  always_comb begin
    stages_matched = 1'b1;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      logic             due;
      logic [ROW_W-1:0] row;
      due = 1'b0;
      row = '0;
      for (int unsigned age_row = 0; age_row < ROWS; age_row++) begin
        if (crossing_at[stage+1+age_row]) begin
          due = 1'b1;
          row = ROW_W'(age_row);
        end
      end
      if (walk_stage[stage].valid != due || (due && (walk_stage[stage].row != row ||
          walk_stage[stage].live != (TREE_COUNT_W'(row) < regs_engine_tree_count)))) begin
        stages_matched = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference walks
  // ---------------------------------------------------------------------------
  // Each row is walked when its vector arrives and the walk is held, because
  // the tables cannot change while a crossing walks. The walk proof follows
  // one row, free in the first cycle and held after it, which proves every
  // row. Every other check walks all fourteen.
`ifdef PROVE_WALK
  localparam int unsigned WALKS = 1;
  localparam bit CHECK_WALKS = 1'b1;
`elsif FORMAL
  localparam int unsigned WALKS = ROWS;
  localparam bit CHECK_WALKS = 1'b0;
`else
  localparam int unsigned WALKS = ROWS;
  localparam bit CHECK_WALKS = 1'b1;
`endif

  function automatic int unsigned walk_of(logic [ROW_W-1:0] row);
    return (WALKS == 1) ? 0 : 32'(row);
  endfunction

`ifdef FORMAL
  // The proof starts from this value, and reset is held in that first cycle.
  /* verilator lint_off PROCASSINIT */
  logic initial_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end
`endif

  logic      [WALKS-1:0][ROW_W-1:0] walk_row_index;
  row_walk_t [WALKS-1:0]            walk_latest_q;
  row_walk_t [WALKS-1:0]            walk_previous_q;

`ifdef PROVE_WALK
  // A register that only holds itself would be folded into a free value per
  // cycle, so the row is loaded once from a free input under reset.
  logic [ROW_W-1:0] tracked_row_q;

  always_ff @(posedge clk) begin
    if (initial_q) begin
      tracked_row_q <= regs_engine_table_req.row;
    end
  end

  assign walk_row_index[0] = tracked_row_q;
`else
  always_comb begin
    for (int unsigned row = 0; row < WALKS; row++) begin
      walk_row_index[row] = ROW_W'(row);
    end
  end
`endif

  // A held walk still agrees with the tables and its vector, checked one
  // level at a time so that no step of the proof walks the tree again.
  function automatic logic walk_consistent(node_tables_t tables, leaf_table_t leaves,
                                           vector_t vector, logic [ROW_W-1:0] row, row_walk_t walk);
    walk_consistent = walk.leaf == leaf_of(leaves, row, walk.path);
    for (int unsigned level = 0; level < LEVELS; level++) begin
      node_word_t word;
      logic       right;
      word  = walk.node[level];
      right = feature_of(vector, word[NODE_W-1:NODE_THRESHOLD_W]) > word[NODE_THRESHOLD_W-1:0];
      if (word != node_of(
              tables, level, row, walk.path >> (LEVELS - level)
          ) || walk.path[LEVELS-1-level] != right) begin
        walk_consistent = 1'b0;
      end
    end
  endfunction

  // The latest walk holds while its crossing is in flight, and the previous
  // one while two are.
  logic             latest_in_flight;
  logic             previous_in_flight;
  logic [WALKS-1:0] walk_consistent_each;
  logic             walks_consistent;

  always_comb begin
    latest_in_flight   = 1'b0;
    previous_in_flight = 1'b0;
    for (int unsigned age = 1; age <= HISTORY; age++) begin
      if (crossing_at[age]) begin
        previous_in_flight = latest_in_flight;
        latest_in_flight   = 1'b1;
      end
    end
  end

  for (genvar walk = 0; walk < WALKS; walk++) begin : g_walk
    row_walk_t walk_next;
    row_walk_t latest_q;
    row_walk_t previous_q;

    assign walk_next = walk_row(node_tables, leaf_table, feature_vector_s17, walk_row_index[walk]);

    always_ff @(posedge clk) begin
      if (feature_engine_valid_s17) begin
        latest_q   <= walk_next;
        previous_q <= latest_q;
      end
    end

    assign walk_latest_q[walk]   = latest_q;
    assign walk_previous_q[walk] = previous_q;

    // The sum proof assumes the walk lemma and leaves this check out.
    if (CHECK_WALKS) begin : g_check
      logic latest_consistent;
      logic previous_consistent;

      assign latest_consistent = walk_consistent(
          node_tables, leaf_table, vector_q, walk_row_index[walk], latest_q
      );
      assign previous_consistent = walk_consistent(
          node_tables, leaf_table, vector_previous_q, walk_row_index[walk], previous_q
      );
      assign walk_consistent_each[walk] = (!latest_in_flight || latest_consistent) &&
          (!previous_in_flight || previous_consistent);
    end else begin : g_no_check
      assign walk_consistent_each[walk] = 1'b1;
    end
  end

  assign walks_consistent = &walk_consistent_each;

  // ---------------------------------------------------------------------------
  // Walk in flight
  // ---------------------------------------------------------------------------
  // A live row holds the path of its reference walk so far, and a compare
  // stage also holds the reference node of its level. Stage s holds row r of
  // the crossing s + 1 + r cycles old.
  logic walk_matched;

  always_comb begin
    walk_matched = 1'b1;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      stage_t    held;
      row_walk_t walk;
      held = walk_stage[stage];
      walk = previous_at[stage+1+held.row] ? walk_previous_q[walk_of(held.row)] :
          walk_latest_q[walk_of(held.row)];
      if (held.valid && held.live && held.row == walk_row_index[walk_of(held.row)]) begin
        if (held.path != (walk.path >> (LEVELS - (stage + 1) / 2))) begin
          walk_matched = 1'b0;
        end
        if (stage % 2 == 0 && compare_node[stage/2] != walk.node[stage/2]) begin
          walk_matched = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference sum
  // ---------------------------------------------------------------------------
  // The rows of a crossing are added one a cycle in step with the adder, and
  // rows at or past the tree count add zero.
  int unsigned                    leaf_walk_index;
  row_walk_t                      leaf_walk;
  logic                           reference_live;
  logic signed [ENGINE_SUM_W-1:0] reference_sum_q;
  logic                           leaf_order;
  logic                           leaf_matched;
  logic                           sum_matched;
  logic                           running_matched;

  assign leaf_walk_index = walk_of(leaf_due_row);
  assign leaf_walk = previous_at[LEAF_AGE+leaf_due_row] ? walk_previous_q[leaf_walk_index] :
      walk_latest_q[leaf_walk_index];
  assign reference_live = TREE_COUNT_W'(leaf_due_row) < regs_engine_tree_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_sum_q <= '0;
    end else if (leaf_due) begin
      reference_sum_q <= ((leaf_due_row == '0) ? '0 : reference_sum_q) +
          (reference_live ? ENGINE_SUM_W'($signed(leaf_walk.leaf)) : '0);
    end
  end

  assign leaf_order = leaf_valid == leaf_due &&
      (!leaf_due || (leaf_row == leaf_due_row && leaf_live == reference_live));
  assign leaf_matched = !leaf_due || !reference_live ||
      leaf_due_row != walk_row_index[leaf_walk_index] || leaf_value == leaf_walk.leaf;
  assign sum_matched = engine_score_sum_s40 == reference_sum_q;
  assign running_matched = running_sum == reference_sum_q;

  // ---------------------------------------------------------------------------
  // Table port
  // ---------------------------------------------------------------------------
  // A write lands on the entry of its row and node, and a read returns that
  // entry a cycle later.
  table_req_t access_q;
  node_word_t access_entry;
  logic       access_seen_q;
  logic       access_matched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_seen_q <= 1'b0;
    end else begin
      access_seen_q <= (regs_engine_table_req.write || regs_engine_table_req.read) &&
          regs_engine_table_req.engine == '0;
    end
  end

  always_ff @(posedge clk) begin
    access_q <= regs_engine_table_req;
  end

  always_comb begin
    access_entry = NODE_W'(leaf_of(leaf_table, access_q.row, access_q.index));
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (access_q.table_sel == TABLE_SEL_W'(level)) begin
        access_entry =
            node_of(node_tables, level, access_q.row, access_q.index & PATH_W'((1 << level) - 1));
      end
    end
  end

  assign access_matched = !access_seen_q ||
      (access_q.write ? access_entry == (access_q.table_sel == TABLE_LEAF ?
                                         NODE_W'(access_q.data[LEAF_W-1:0]) : access_q.data) :
                        engine_regs_table_rdata == access_entry);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Each lemma holds for every row and every trace that keeps the input
  // rules, so the walk proof may assume the held walks and the sum proof the
  // leaf of the row at the adder.
`ifdef FORMAL
  m_reset :
  assume property (@(posedge clk) rst_n == !initial_q);
  m_idle_in_reset :
  assume property (@(posedge clk) rst_n || !feature_engine_valid_s17);
  m_spacing :
  assume property (@(posedge clk) !rst_n || spacing_legal);
  m_copies :
  assume property (@(posedge clk) !rst_n || copies_legal);
  m_table :
  assume property (@(posedge clk) !rst_n || table_legal);

`ifdef PROVE_TABLES
  l_consistent :
  assert property (@(posedge clk) !rst_n || walks_consistent);
`elsif PROVE_WALK
  m_consistent :
  assume property (@(posedge clk) !rst_n || walks_consistent);

  l_spacing_kept :
  assert property (@(posedge clk) !rst_n || spacing_kept);
  l_sequencer :
  assert property (@(posedge clk) !rst_n || sequencer_matched);
  l_stages :
  assert property (@(posedge clk) !rst_n || stages_matched);
  l_walk :
  assert property (@(posedge clk) !rst_n || walk_matched);
  l_leaf_order :
  assert property (@(posedge clk) !rst_n || leaf_order);
  l_leaf :
  assert property (@(posedge clk) !rst_n || leaf_matched);
`else
  m_leaf_order :
  assume property (@(posedge clk) !rst_n || leaf_order);
  m_leaf :
  assume property (@(posedge clk) !rst_n || leaf_matched);

  a_sum_timing :
  assert property (@(posedge clk) !rst_n || engine_score_valid_s40 == sum_due);
  a_sum :
  assert property (@(posedge clk) !rst_n || !sum_due || sum_matched);
  a_running :
  assert property (@(posedge clk) !rst_n || running_matched);
  a_table_port :
  assert property (@(posedge clk) !rst_n || access_matched);
`endif
`else
  m_spacing :
  assume property (@(posedge clk) disable iff (!rst_n) spacing_legal);
  m_copies :
  assume property (@(posedge clk) disable iff (!rst_n) copies_legal);
  m_table :
  assume property (@(posedge clk) disable iff (!rst_n) table_legal);

  a_spacing_kept :
  assert property (@(posedge clk) disable iff (!rst_n) spacing_kept)
  else $error("two crossings closer than %0d cycles", CROSSING_CLOCKS);
  a_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n) sequencer_matched)
  else $error("row sequencer out of step");
  a_stages :
  assert property (@(posedge clk) disable iff (!rst_n) stages_matched)
  else $error("a level stage holds the wrong row or live flag");
  a_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) walks_consistent)
  else $error("a held reference walk no longer matches the tables");
  a_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_matched)
  else $error("a level holds a row off its reference path or node");
  a_leaf_order :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_order)
  else $error("row %0d at the adder out of step", $sampled(leaf_row));
  a_leaf :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_matched)
  else $error("row %0d adds the wrong leaf", $sampled(leaf_due_row));
  a_sum_timing :
  assert property (@(posedge clk) disable iff (!rst_n) engine_score_valid_s40 == sum_due)
  else $error("engine sum not %0d cycles after its feature vector", TREE_CLOCKS);
  a_sum :
  assert property (@(posedge clk) disable iff (!rst_n) sum_due |-> sum_matched)
  else
    $error(
        "engine sum %0d differs from the reference walk %0d",
        $signed(
            $sampled(engine_score_sum_s40)
        ),
        $sampled(
            reference_sum_q
        )
    );
  a_running :
  assert property (@(posedge clk) disable iff (!rst_n) running_matched)
  else $error("running engine sum differs from the reference");
  a_table_port :
  assert property (@(posedge clk) disable iff (!rst_n) access_matched)
  else $error("table access missed its entry");
`endif

endmodule
