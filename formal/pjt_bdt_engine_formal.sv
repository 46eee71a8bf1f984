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

  // Cycles after the feature vector: level L compares row r in 2L + 1 + r,
  // row r is added in LEAF_AGE + r, and the sum follows the last row.
  localparam int unsigned LEAF_AGE = TREE_CLOCKS - ROWS;
  localparam int unsigned HISTORY = TREE_CLOCKS;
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

  // Rows at the compare and after it in each level, the node read for the
  // compare, the row sequencer and the running sum
  typedef struct packed {
    logic              valid;
    logic              live;
    logic [ROW_W-1:0]  row;
    logic [PATH_W-1:0] path;
  } stage_t;

  stage_t     [      LEVELS-1:0] compare_stage;
  stage_t     [      LEVELS-1:0] next_stage;
  node_word_t [      LEVELS-1:0] compare_node;
  logic                          sequencer_active;
  logic       [       ROW_W-1:0] sequencer_row;
  logic       [ENGINE_SUM_W-1:0] running_sum;

  assign compare_stage[0] = u_engine.g_level[0].walk_compare_q;
  assign compare_stage[1] = u_engine.g_level[1].walk_compare_q;
  assign compare_stage[2] = u_engine.g_level[2].walk_compare_q;
  assign compare_stage[3] = u_engine.g_level[3].walk_compare_q;
  assign next_stage[0]    = u_engine.g_level[0].walk_next_q;
  assign next_stage[1]    = u_engine.g_level[1].walk_next_q;
  assign next_stage[2]    = u_engine.g_level[2].walk_next_q;
  assign next_stage[3]    = u_engine.g_level[3].walk_next_q;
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

  function automatic node_word_t node_in_row(node_tables_t tables, int unsigned level,
                                             int unsigned row, logic [PATH_W-1:0] node);
    node_in_row = '0;
    for (int unsigned entry_node = 0; entry_node < (1 << level); entry_node++) begin
      if (node == PATH_W'(entry_node)) begin
        node_in_row = tables[level][(row<<level)+entry_node];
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

  function automatic logic [LEAF_W-1:0] leaf_in_row(leaf_table_t leaves, int unsigned row,
                                                    logic [PATH_W-1:0] leaf);
    leaf_in_row = '0;
    for (int unsigned entry_leaf = 0; entry_leaf < LEAVES; entry_leaf++) begin
      if (leaf == PATH_W'(entry_leaf)) begin
        leaf_in_row = leaves[row*LEAVES+entry_leaf];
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

  // Walk of every row of a crossing: the node read at each level, the leaf
  // index and the leaf. Feature [20:16] and threshold [15:0] as in the table
  // words. Each row is walked with its own constant row index, which keeps
  // every lookup small.
  typedef struct packed {
    node_word_t [ROWS-1:0][LEVELS-1:0] node;
    logic [ROWS-1:0][PATH_W-1:0]       path;
    logic [ROWS-1:0][LEAF_W-1:0]       leaf;
  } rows_walk_t;

  function automatic rows_walk_t walk_rows(node_tables_t tables, leaf_table_t leaves,
                                           vector_t vector);
    for (int unsigned row = 0; row < ROWS; row++) begin
      logic [PATH_W-1:0] path;
      path = '0;
      for (int unsigned level = 0; level < LEVELS; level++) begin
        node_word_t word;
        logic       right;
        word = node_in_row(tables, level, row, path);
        right = feature_of(vector, word[NODE_W-1:NODE_THRESHOLD_W]) > word[NODE_THRESHOLD_W-1:0];
        walk_rows.node[row][level] = word;
        path = {path[PATH_W-2:0], right};
      end
      walk_rows.path[row] = path;
      walk_rows.leaf[row] = leaf_in_row(leaves, row, path);
    end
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
  // vector reaches the registers at the end of its cycle.
  logic    [HISTORY:0] crossing_at;
  vector_t [HISTORY:0] vector_at;

  assign crossing_at = {pulse_q, feature_engine_valid_s17};

  always_comb begin
    logic younger;
    younger      = 1'b0;
    vector_at[0] = feature_vector_s17;
    for (int unsigned age = 1; age <= HISTORY; age++) begin
      vector_at[age] = younger ? vector_previous_q : vector_q;
      younger        = younger | crossing_at[age];
    end
  end

  // Reference walks of the two crossings that can be in flight
  rows_walk_t latest_walk;
  rows_walk_t previous_walk;

  assign latest_walk   = walk_rows(node_tables, leaf_table, vector_q);
  assign previous_walk = walk_rows(node_tables, leaf_table, vector_previous_q);

  // Level L compares row r of a crossing 2L + 1 + r cycles after its vector.
  logic [LEVELS-1:0] copy_due;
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
  // Reference sum
  // ---------------------------------------------------------------------------
  // The rows of a crossing are walked one a cycle in step with the adder, and
  // rows at or past the tree count add zero.
  logic        [      LEAF_W-1:0] reference_leaf;
  logic                           reference_live;
  logic signed [ENGINE_SUM_W-1:0] reference_sum_q;

  always_comb begin
    logic younger;
    younger        = 1'b0;
    reference_leaf = '0;
    for (int unsigned age = 1; age <= HISTORY; age++) begin
      if (age >= LEAF_AGE && age < LEAF_AGE + ROWS && crossing_at[age]) begin
        reference_leaf = younger ? previous_walk.leaf[age-LEAF_AGE] :
            latest_walk.leaf[age-LEAF_AGE];
      end
      younger = younger | crossing_at[age];
    end
  end
  assign reference_live = TREE_COUNT_W'(leaf_due_row) < regs_engine_tree_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_sum_q <= '0;
    end else if (leaf_due) begin
      reference_sum_q <= ((leaf_due_row == '0) ? '0 : reference_sum_q) +
          (reference_live ? ENGINE_SUM_W'($signed(reference_leaf)) : '0);
    end
  end

  logic leaf_order;
  logic leaf_matched;
  logic sum_matched;
  logic running_matched;

  assign leaf_order = leaf_valid == leaf_due && (!leaf_due || leaf_row == leaf_due_row);
  assign leaf_matched = !leaf_due || (leaf_live == reference_live &&
                                      (!reference_live || leaf_value == reference_leaf));
  assign sum_matched = engine_score_sum_s40 == reference_sum_q;

  // ---------------------------------------------------------------------------
  // Walk in flight
  // ---------------------------------------------------------------------------
  // Every row in the level pipeline stands where its crossing's age puts it,
  // on the reference node. These invariants keep the induction to a few
  // steps instead of the 23 cycles of a crossing.
  // The row and its crossing are found from the ages first.
  function automatic logic stage_matched(stage_t stage, int unsigned first_age, int unsigned levels,
                                         logic [HISTORY:0] crossings, rows_walk_t latest,
                                         rows_walk_t previous, logic [TREE_COUNT_W-1:0] tree_count,
                                         node_word_t node, logic check_node);
    logic                    due;
    logic                    younger;
    logic       [ ROW_W-1:0] row;
    rows_walk_t              walk;
    logic       [PATH_W-1:0] path;
    node_word_t              expected_node;
    due           = 1'b0;
    younger       = 1'b0;
    row           = '0;
    path          = '0;
    expected_node = '0;
    for (int unsigned age = 1; age <= HISTORY; age++) begin
      if (age >= first_age && age < first_age + ROWS && crossings[age]) begin
        walk          = younger ? previous : latest;
        due           = 1'b1;
        row           = ROW_W'(age - first_age);
        path          = walk.path[age-first_age] >> (LEVELS - levels);
        expected_node = walk.node[age-first_age][levels%LEVELS];
      end
      younger = younger | crossings[age];
    end
    return stage.valid == due &&
        (!due || (stage.row == row && stage.live == (TREE_COUNT_W'(row) < tree_count) &&
                  (!stage.live || (stage.path == path && (!check_node || node == expected_node)))));
  endfunction

  logic walk_matched;
  logic spacing_kept;
  logic sequencer_matched;

  always_comb begin
    walk_matched = 1'b1;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (!stage_matched(
              compare_stage[level],
              2 * level + 1,
              level,
              crossing_at,
              latest_walk,
              previous_walk,
              regs_engine_tree_count,
              compare_node[level],
              1'b1
          ) || !stage_matched(
              next_stage[level],
              2 * level + 2,
              level + 1,
              crossing_at,
              latest_walk,
              previous_walk,
              regs_engine_tree_count,
              '0,
              1'b0
          )) begin
        walk_matched = 1'b0;
      end
    end
  end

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
  assume property (@(posedge clk) rst_n || !feature_engine_valid_s17);
  m_spacing :
  assume property (@(posedge clk) !rst_n || spacing_legal);
  m_copies :
  assume property (@(posedge clk) !rst_n || copies_legal);
  m_table :
  assume property (@(posedge clk) !rst_n || table_legal);

  a_leaf_order :
  assert property (@(posedge clk) !rst_n || leaf_order);
  a_leaf :
  assert property (@(posedge clk) !rst_n || leaf_matched);
  a_sum_timing :
  assert property (@(posedge clk) !rst_n || engine_score_valid_s40 == sum_due);
  a_sum :
  assert property (@(posedge clk) !rst_n || !sum_due || sum_matched);
  a_table_port :
  assert property (@(posedge clk) !rst_n || access_matched);

  a_spacing_kept :
  assert property (@(posedge clk) !rst_n || spacing_kept);
  a_sequencer :
  assert property (@(posedge clk) !rst_n || sequencer_matched);
  a_walk :
  assert property (@(posedge clk) !rst_n || walk_matched);
  a_running :
  assert property (@(posedge clk) !rst_n || running_matched);
`else
  m_spacing :
  assume property (@(posedge clk) disable iff (!rst_n) spacing_legal);
  m_copies :
  assume property (@(posedge clk) disable iff (!rst_n) copies_legal);
  m_table :
  assume property (@(posedge clk) disable iff (!rst_n) table_legal);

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
  a_table_port :
  assert property (@(posedge clk) disable iff (!rst_n) access_matched)
  else $error("table access missed its entry");

  a_spacing_kept :
  assert property (@(posedge clk) disable iff (!rst_n) spacing_kept)
  else $error("two crossings closer than %0d cycles", CROSSING_CLOCKS);
  a_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n) sequencer_matched)
  else $error("row sequencer out of step");
  a_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_matched)
  else $error("a level holds a row off its reference node");
  a_running :
  assert property (@(posedge clk) disable iff (!rst_n) running_matched)
  else $error("running engine sum differs from the reference");
`endif

endmodule
