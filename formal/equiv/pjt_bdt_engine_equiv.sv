// =============================================================================
// pjt_bdt_engine_equiv.sv : tree engine against its mutant copy
// =============================================================================
`define SAME(name) (u_original.name == u_mutant.name)

module pjt_bdt_engine_equiv
  import pjt_bdt_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       feature_engine_valid_s17,
    input logic       [      LEVELS-1:0][FEATURES-1:0][FEATURE_W-1:0] feature_engine_copy,
    input logic       [TREE_COUNT_W-1:0]                              regs_engine_tree_count,
    input table_req_t                                                 regs_engine_table_req
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    score_valid;
    logic [ENGINE_SUM_W-1:0] score_sum;
    logic [NODE_W-1:0]       table_rdata;
  } engine_ports_t;

  engine_ports_t original;
  engine_ports_t mutant;

  pjt_bdt_engine u_original (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .feature_engine_valid_s17(feature_engine_valid_s17),
      .feature_engine_copy     (feature_engine_copy),
      .regs_engine_tree_count  (regs_engine_tree_count),
      .regs_engine_table_req   (regs_engine_table_req),
      .engine_score_valid_s40  (original.score_valid),
      .engine_score_sum_s40    (original.score_sum),
      .engine_regs_table_rdata (original.table_rdata)
  );

  pjt_bdt_engine_mutant u_mutant (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .feature_engine_valid_s17(feature_engine_valid_s17),
      .feature_engine_copy     (feature_engine_copy),
      .regs_engine_tree_count  (regs_engine_tree_count),
      .regs_engine_table_req   (regs_engine_table_req),
      .engine_score_valid_s40  (mutant.score_valid),
      .engine_score_sum_s40    (mutant.score_sum),
      .engine_regs_table_rdata (mutant.table_rdata)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  // Later resets are free like any other input.
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // One power-up state for both copies
  // ---------------------------------------------------------------------------
  // The tables and their read registers have no reset. Both copies start from
  // the same contents, because they stand for one device with and without the
  // fault.
  always_comb begin
    if (initial_q) begin
      assume (`SAME(g_level[0].u_node_table.mem_q));
      assume (`SAME(g_level[1].u_node_table.mem_q));
      assume (`SAME(g_level[2].u_node_table.mem_q));
      assume (`SAME(g_level[3].u_node_table.mem_q));
      assume (`SAME(u_leaf_table.mem_q));
      assume (`SAME(g_level[0].u_node_table.rd_data));
      assume (`SAME(g_level[1].u_node_table.rd_data));
      assume (`SAME(g_level[2].u_node_table.rd_data));
      assume (`SAME(g_level[3].u_node_table.rd_data));
      assume (`SAME(u_leaf_table.rd_data));
    end
  end

  // ---------------------------------------------------------------------------
  // Every output in every cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (original == mutant);
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // Every register agrees in both copies, except the row, live flag and path
  // of a level's next register while its valid bit is clear.
  always_comb begin
    assert (`SAME(table_read_q));
    assert (`SAME(walk_active_q));
    assert (`SAME(walk_row_q));
    assert (`SAME(leaf_add_valid_q));
    assert (`SAME(leaf_add_live_q));
    assert (`SAME(leaf_add_row_q));
    assert (`SAME(sum_q));
    assert (`SAME(sum_valid_q));
    assert (`SAME(u_leaf_table.mem_q));
    assert (`SAME(u_leaf_table.rd_data));
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    always_comb begin
      assert (`SAME(g_level[level].u_node_table.mem_q));
      assert (`SAME(g_level[level].u_node_table.rd_data));
      assert (`SAME(g_level[level].walk_compare_q));
      assert (`SAME(g_level[level].walk_next_q.valid));
      if (u_original.g_level[level].walk_next_q.valid) begin
        assert (`SAME(g_level[level].walk_next_q));
      end
    end
  end

endmodule
