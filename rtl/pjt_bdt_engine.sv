// =============================================================================
// pjt_bdt_engine.sv : level-pipelined walk of fourteen tree rows
// =============================================================================
module pjt_bdt_engine
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX = 0
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       feature_engine_valid_s17,
    input  logic       [      LEVELS-1:0][FEATURES-1:0][FEATURE_W-1:0] feature_engine_copy,
    input  logic       [TREE_COUNT_W-1:0]                              regs_engine_tree_count,
    input  table_req_t                                                 regs_engine_table_req,
    output logic                                                       engine_score_valid_s40,
    output logic       [ENGINE_SUM_W-1:0]                              engine_score_sum_s40,
    output logic       [      NODE_W-1:0]                              engine_regs_table_rdata
);

  localparam int unsigned TABLES = LEVELS + 1;
  localparam int unsigned ENTRY_W = ROW_W + PATH_W;
  localparam int unsigned COUNT_W = TREE_COUNT_W + 1;
  localparam logic [COUNT_W-1:0] FIRST_TREE = COUNT_W'(ROWS * ENGINE_INDEX);
  localparam logic [ROW_W-1:0] ROW_LAST = ROW_W'(ROWS - 1);

  if (ENGINE_INDEX >= ENGINES_MAX) begin : g_bad_index
    $error("pjt_bdt_engine: ENGINE_INDEX %0d is outside 0 to %0d", ENGINE_INDEX, ENGINES_MAX - 1);
  end
  if (TABLE_LEAF != TABLE_SEL_W'(LEVELS)) begin : g_bad_leaf_select
    $error("pjt_bdt_engine: the leaf table must follow the level tables");
  end

  typedef struct packed {
    logic [FEATURE_INDEX_W-1:0]  feature;
    logic [NODE_THRESHOLD_W-1:0] threshold;
  } node_t;

  // One tree row in flight. The path holds the bits of the levels passed so
  // far, the latest in bit 0, so it is the node index of the next level.
  typedef struct packed {
    logic              valid;
    logic              live;
    logic [ROW_W-1:0]  row;
    logic [PATH_W-1:0] path;
  } walk_t;

  // ---------------------------------------------------------------------------
  // Table port decode
  // ---------------------------------------------------------------------------
  logic               engine_selected;
  logic [ TABLES-1:0] table_write;
  logic [ TABLES-1:0] table_read;
  logic [ TABLES-1:0] table_read_q;
  logic [ TABLES-1:0] table_read_enable;
  logic [ENTRY_W-1:0] table_write_entry [TABLES];
  logic [ENTRY_W-1:0] table_read_entry  [TABLES];
  logic [ NODE_W-1:0] table_rdata       [TABLES];

  assign engine_selected = regs_engine_table_req.engine == ENGINE_W'(ENGINE_INDEX);

  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_decode
    logic table_selected;

    assign table_selected = engine_selected &&
        (regs_engine_table_req.table_sel == TABLE_SEL_W'(table_index));
    assign table_write[table_index] = regs_engine_table_req.write && table_selected;
    assign table_read[table_index] = regs_engine_table_req.read && table_selected;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_q <= '0;
    end else begin
      table_read_q <= table_read;
    end
  end

  // Only the table read in the previous cycle drives the read data, so the
  // register file can combine the engines with an OR.
  always_comb begin
    engine_regs_table_rdata = '0;
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      engine_regs_table_rdata |= table_rdata[table_index] & {NODE_W{table_read_q[table_index]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Row sequencer
  // ---------------------------------------------------------------------------
  logic              walk_active_q;
  logic  [ROW_W-1:0] walk_row_q;
  walk_t             walk_s17;

  always_comb begin
    walk_s17.valid = feature_engine_valid_s17 || walk_active_q;
    walk_s17.row = feature_engine_valid_s17 ? '0 : walk_row_q;
    walk_s17.live = walk_s17.valid &&
        ((FIRST_TREE + COUNT_W'(walk_s17.row)) < COUNT_W'(regs_engine_tree_count));
    walk_s17.path = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_row_q    <= '0;
    end else if (walk_s17.valid) begin
      walk_active_q <= walk_s17.row != ROW_LAST;
      walk_row_q    <= (walk_s17.row == ROW_LAST) ? '0 : walk_s17.row + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Node levels
  // ---------------------------------------------------------------------------
  // Level L reads its table in cycle s17 + 2L for row 0 and compares in the
  // next cycle, so walk_next[L] is the row as it enters the read of L + 1.
  walk_t [LEVELS-1:0] walk_next;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned DEPTH = ROWS << level;
    localparam int unsigned ADDR_W = ROW_W + level;
    localparam logic [ENTRY_W-1:0] INDEX_MASK = ENTRY_W'((1 << level) - 1);

    walk_t                 walk_read;
    walk_t                 walk_compare_q;
    walk_t                 walk_next_q;
    logic  [  ENTRY_W-1:0] walk_entry;
    node_t                 node;
    logic  [FEATURE_W-1:0] feature;
    logic                  go_right;

    if (level == 0) begin : g_first
      assign walk_read = walk_s17;
    end else begin : g_next
      assign walk_read = walk_next[level-1];
    end

    // Entry of node j of row r
    assign walk_entry = (ENTRY_W'(walk_read.row) << level) | ENTRY_W'(walk_read.path);
    assign table_write_entry[level] = (ENTRY_W'(regs_engine_table_req.row) << level) |
        (ENTRY_W'(regs_engine_table_req.index) & INDEX_MASK);

    // A table access takes the read port for a cycle. A write also holds the
    // walk off its table, because a memory macro behind the wrapper need not
    // define a read of the entry being written. The register file writes only
    // while no enabled crossing walks, so the rows skipped are never scored.
    assign table_read_entry[level] = table_read[level] ? table_write_entry[level] : walk_entry;
    assign table_read_enable[level] = table_read[level] ||
        (walk_read.valid && walk_read.live && !table_write[level]);

    pjt_ram #(
        .WIDTH (NODE_W),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_node_table (
        .clk    (clk),
        .wr_en  (table_write[level]),
        .wr_addr(table_write_entry[level][ADDR_W-1:0]),
        .wr_data(regs_engine_table_req.data),
        .rd_en  (table_read_enable[level]),
        .rd_addr(table_read_entry[level][ADDR_W-1:0]),
        .rd_data(table_rdata[level])
    );

    // Feature select and compare
    assign node = node_t'(table_rdata[level]);
    assign feature = feature_engine_copy[level][node.feature];
    assign go_right = feature > node.threshold;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_compare_q <= '0;
        walk_next_q    <= '0;
      end else begin
        walk_compare_q.valid <= walk_read.valid;
        if (walk_read.valid) begin
          walk_compare_q.live <= walk_read.live;
          walk_compare_q.row  <= walk_read.row;
          walk_compare_q.path <= walk_read.path;
        end

        walk_next_q.valid <= walk_compare_q.valid;
        if (walk_compare_q.valid) begin
          walk_next_q.live <= walk_compare_q.live;
          walk_next_q.row  <= walk_compare_q.row;
          walk_next_q.path <= {walk_compare_q.path[PATH_W-2:0], go_right};
        end
      end
    end

    assign walk_next[level] = walk_next_q;
  end

  // ---------------------------------------------------------------------------
  // Leaf table
  // ---------------------------------------------------------------------------
  localparam int unsigned LEAF_ENTRIES = ROWS * LEAVES;

  walk_t               leaf_read;
  logic                leaf_add_valid_q;
  logic                leaf_add_live_q;
  logic  [  ROW_W-1:0] leaf_add_row_q;
  logic  [ENTRY_W-1:0] leaf_walk_entry;
  logic  [ LEAF_W-1:0] leaf_rdata;

  assign leaf_read = walk_next[LEVELS-1];
  assign leaf_walk_entry = {leaf_read.row, leaf_read.path};
  assign table_write_entry[LEVELS] = {regs_engine_table_req.row, regs_engine_table_req.index};
  assign table_read_entry[LEVELS] = table_read[LEVELS] ? table_write_entry[LEVELS] :
      leaf_walk_entry;
  assign table_read_enable[LEVELS] = table_read[LEVELS] ||
      (leaf_read.valid && leaf_read.live && !table_write[LEVELS]);

  pjt_ram #(
      .WIDTH (LEAF_W),
      .DEPTH (LEAF_ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_leaf_table (
      .clk    (clk),
      .wr_en  (table_write[LEVELS]),
      .wr_addr(table_write_entry[LEVELS]),
      .wr_data(regs_engine_table_req.data[LEAF_W-1:0]),
      .rd_en  (table_read_enable[LEVELS]),
      .rd_addr(table_read_entry[LEVELS]),
      .rd_data(leaf_rdata)
  );

  assign table_rdata[LEVELS] = NODE_W'(leaf_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_add_valid_q <= 1'b0;
      leaf_add_live_q  <= 1'b0;
      leaf_add_row_q   <= '0;
    end else begin
      leaf_add_valid_q <= leaf_read.valid;
      if (leaf_read.valid) begin
        leaf_add_live_q <= leaf_read.live;
        leaf_add_row_q  <= leaf_read.row;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Engine sum
  // ---------------------------------------------------------------------------
  logic signed [ENGINE_SUM_W-1:0] leaf_value;
  logic signed [ENGINE_SUM_W-1:0] sum_base;
  logic signed [ENGINE_SUM_W-1:0] sum_d;
  logic signed [ENGINE_SUM_W-1:0] sum_q;
  logic                           sum_valid_q;

  assign leaf_value = leaf_add_live_q ? ENGINE_SUM_W'($signed(leaf_rdata)) : '0;
  assign sum_base = (leaf_add_row_q == '0) ? '0 : sum_q;
  assign sum_d = sum_base + leaf_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q       <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= leaf_add_valid_q && (leaf_add_row_q == ROW_LAST);
      if (leaf_add_valid_q) begin
        sum_q <= sum_d;
      end
    end
  end

  assign engine_score_valid_s40 = sum_valid_q;
  assign engine_score_sum_s40   = sum_q;

endmodule
