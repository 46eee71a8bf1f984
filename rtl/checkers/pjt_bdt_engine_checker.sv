// =============================================================================
// pjt_bdt_engine_checker.sv : tree engine walk and table port assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_bdt_engine_checker
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX = 0,
    parameter int unsigned TABLES       = LEVELS + 1,
    parameter int unsigned ENTRY_W      = ROW_W + PATH_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    feature_engine_valid_s17,
    input logic [TREE_COUNT_W-1:0] regs_engine_tree_count,
    input logic                    engine_score_valid_s40,
    input logic [      NODE_W-1:0] engine_regs_table_rdata,
    input logic                    walk_active_q,
    input logic [       ROW_W-1:0] walk_row_q,
    input logic                    walk_valid_s17,
    input logic                    walk_live_s17,
    input logic [       ROW_W-1:0] walk_row_s17,
    input logic                    leaf_add_valid_q,
    input logic                    leaf_add_live_q,
    input logic [       ROW_W-1:0] leaf_add_row_q,
    input logic [ENGINE_SUM_W-1:0] sum_q,
    input logic [ENGINE_SUM_W-1:0] sum_d,
    input logic [      TABLES-1:0] table_write,
    input logic [      TABLES-1:0] table_read,
    input logic [      TABLES-1:0] table_read_enable,
    input logic [     ENTRY_W-1:0] table_write_entry       [TABLES],
    input logic [     ENTRY_W-1:0] table_read_entry        [TABLES]
);

  localparam logic [ROW_W-1:0] ROW_LAST = ROW_W'(ROWS - 1);
  localparam int unsigned FIRST_TREE = ROWS * ENGINE_INDEX;

  // Feature pulses of the last TREE_CLOCKS cycles, bit k for k + 1 cycles ago
  logic [TREE_CLOCKS-1:0] feature_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feature_history_q <= '0;
    end else begin
      feature_history_q <= {feature_history_q[TREE_CLOCKS-2:0], feature_engine_valid_s17};
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing timing
  // ---------------------------------------------------------------------------
  a_score_after_feature :
  assert property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 |-> ##TREE_CLOCKS engine_score_valid_s40)
  else $error("engine %0d: no sum %0d cycles after the feature pulse", ENGINE_INDEX, TREE_CLOCKS);

  a_score_from_feature :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_score_valid_s40 |-> feature_history_q[TREE_CLOCKS-1])
  else $error("engine %0d: sum without a feature pulse", ENGINE_INDEX);

  a_crossing_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) feature_engine_valid_s17 |-> !walk_active_q)
  else $error("engine %0d: feature pulse while rows of a crossing remain", ENGINE_INDEX);

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) walk_row_q <= ROW_LAST)
  else $error("engine %0d: row counter past the last row", ENGINE_INDEX);

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid_s17 && walk_row_s17 != ROW_LAST |=> walk_valid_s17 &&
      walk_row_s17 == $past(
      walk_row_s17
  ) + 1'b1)
  else $error("engine %0d: rows of a crossing not consecutive", ENGINE_INDEX);

  // ---------------------------------------------------------------------------
  // Tree count
  // ---------------------------------------------------------------------------
  a_live_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid_s17 |-> walk_live_s17 == (FIRST_TREE + 32'(walk_row_s17) < 32'(regs_engine_tree_count)))
  else
    $error(
        "engine %0d: row %0d taken against TREE_COUNT %0d",
        ENGINE_INDEX,
        walk_row_s17,
        regs_engine_tree_count
    );

  a_dead_row_adds_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    leaf_add_valid_q && !leaf_add_live_q |->
      sum_d == ((leaf_add_row_q == '0) ? '0 : sum_q))
  else $error("engine %0d: row %0d past TREE_COUNT changed the sum", ENGINE_INDEX, leaf_add_row_q);

  // ---------------------------------------------------------------------------
  // Table port
  // ---------------------------------------------------------------------------
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !((|table_write) && (|table_read)))
  else $error("engine %0d: table read and write in one cycle", ENGINE_INDEX);

  a_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      |table_read
  ) |-> engine_regs_table_rdata == '0)
  else $error("engine %0d: table read data outside a read", ENGINE_INDEX);

  for (genvar table_index = 0; table_index < TABLES; table_index++) begin : g_table
    a_write_meets_walk :
    assert property (@(posedge clk) disable iff (!rst_n)
      table_write[table_index] && table_read_enable[table_index] && !table_read[table_index] |->
        table_write_entry[table_index] != table_read_entry[table_index])
    else
      $error(
          "engine %0d: table %0d entry written while the walk reads it", ENGINE_INDEX, table_index
      );

    a_port_read_served :
    assert property (@(posedge clk) disable iff (!rst_n)
      table_read[table_index] |-> table_read_enable[table_index] &&
        table_read_entry[table_index] == table_write_entry[table_index])
    else $error("engine %0d: table %0d read not served", ENGINE_INDEX, table_index);

    cov_table_write :
    cover property (@(posedge clk) disable iff (!rst_n) table_write[table_index]);

    cov_table_read :
    cover property (@(posedge clk) disable iff (!rst_n) table_read[table_index]);

    cov_write_during_walk :
    cover property (@(posedge clk) disable iff (!rst_n) table_write[table_index] && walk_valid_s17);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    feature_engine_valid_s17 ##CROSSING_CLOCKS feature_engine_valid_s17);

  cov_partial_engine :
  cover property (@(posedge clk) disable iff (!rst_n)
    walk_valid_s17 && walk_row_s17 == '0 && walk_live_s17 ##(ROWS - 1) !walk_live_s17);

  cov_engine_off :
  cover property (@(posedge clk) disable iff (!rst_n)
    walk_valid_s17 && walk_row_s17 == '0 && !walk_live_s17);

  cov_engine_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    walk_valid_s17 && walk_row_s17 == ROW_LAST && walk_live_s17);

  cov_negative_sum :
  cover property (@(posedge clk) disable iff (!rst_n) engine_score_valid_s40 && sum_q[ENGINE_SUM_W-1]);

endmodule

bind pjt_bdt_engine pjt_bdt_engine_checker #(
    .ENGINE_INDEX(ENGINE_INDEX),
    .TABLES      (TABLES),
    .ENTRY_W     (ENTRY_W)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .feature_engine_valid_s17(feature_engine_valid_s17),
    .regs_engine_tree_count  (regs_engine_tree_count),
    .engine_score_valid_s40  (engine_score_valid_s40),
    .engine_regs_table_rdata (engine_regs_table_rdata),
    .walk_active_q           (walk_active_q),
    .walk_row_q              (walk_row_q),
    .walk_valid_s17          (walk_s17.valid),
    .walk_live_s17           (walk_s17.live),
    .walk_row_s17            (walk_s17.row),
    .leaf_add_valid_q        (leaf_add_valid_q),
    .leaf_add_live_q         (leaf_add_live_q),
    .leaf_add_row_q          (leaf_add_row_q),
    .sum_q                   (sum_q),
    .sum_d                   (sum_d),
    .table_write             (table_write),
    .table_read              (table_read),
    .table_read_enable       (table_read_enable),
    .table_write_entry       (table_write_entry),
    .table_read_entry        (table_read_entry)
);
/* verilator lint_on SYNCASYNCNET */
