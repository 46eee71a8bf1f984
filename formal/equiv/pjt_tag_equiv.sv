// =============================================================================
// pjt_tag_equiv.sv : whole tagger against its mutant copy
// =============================================================================
`define SAME(name) (u_original.name == u_mutant.name)

module pjt_tag_equiv
  import pjt_pkg::*;
  import pjt_tag_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      sort_tag_valid_s16,
    input top_t                                      sort_tag_top_s16,
    input logic                                      map_tag_patch_valid,
    input patch_t                                    map_tag_patch,
    input logic      [    WEIGHTS-1:0][WEIGHT_W-1:0] regs_tag_weight,
    input tag_bank_t [            1:0]               regs_tag_bank
);

  // ---------------------------------------------------------------------------
  // Both taggers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                               map_read_valid;
    logic                               map_read_half;
    logic [RING_W-1:0]                  map_read_eta;
    logic [PHI_W-1:0]                   map_read_phi;
    logic [TAG_JETS-1:0]                score_valid;
    logic [TAG_JETS-1:0][SCORE_W-1:0]   score;
    logic                               weights_loaded;
    logic [MAC_COUNT_W-1:0]             mac_ops;
  } tag_ports_t;

  tag_ports_t original;
  tag_ports_t mutant;

  pjt_tag u_original (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sort_tag_valid_s16     (sort_tag_valid_s16),
      .sort_tag_top_s16       (sort_tag_top_s16),
      .map_tag_patch_valid    (map_tag_patch_valid),
      .map_tag_patch          (map_tag_patch),
      .regs_tag_weight        (regs_tag_weight),
      .regs_tag_bank          (regs_tag_bank),
      .tag_map_read_valid     (original.map_read_valid),
      .tag_map_read_half      (original.map_read_half),
      .tag_map_read_eta       (original.map_read_eta),
      .tag_map_read_phi       (original.map_read_phi),
      .tag_out_score_valid    (original.score_valid),
      .tag_out_score          (original.score),
      .tag_regs_weights_loaded(original.weights_loaded),
      .tag_regs_mac_ops       (original.mac_ops)
  );

  pjt_tag_mutant u_mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sort_tag_valid_s16     (sort_tag_valid_s16),
      .sort_tag_top_s16       (sort_tag_top_s16),
      .map_tag_patch_valid    (map_tag_patch_valid),
      .map_tag_patch          (map_tag_patch),
      .regs_tag_weight        (regs_tag_weight),
      .regs_tag_bank          (regs_tag_bank),
      .tag_map_read_valid     (mutant.map_read_valid),
      .tag_map_read_half      (mutant.map_read_half),
      .tag_map_read_eta       (mutant.map_read_eta),
      .tag_map_read_phi       (mutant.map_read_phi),
      .tag_out_score_valid    (mutant.score_valid),
      .tag_out_score          (mutant.score),
      .tag_regs_weights_loaded(mutant.weights_loaded),
      .tag_regs_mac_ops       (mutant.mac_ops)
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
  // The registers without reset start from any value, the same in both
  // copies, because the copies stand for one device with and without the
  // fault.
  always_comb begin
    if (initial_q) begin
      assume (`SAME(u_operands.held_first_q));
      assume (`SAME(u_operands.held_second_q));
      assume (`SAME(block_activation_q));
      assume (`SAME(block_conv_weight_q));
      assume (`SAME(block_member_weight_q));
      assume (`SAME(u_operands.held_conv_q));
      assume (`SAME(side_activation_q));
      assume (`SAME(side_weight_q));
      assume (`SAME(output_activation_q));
      assume (`SAME(output_weight_q));
      assume (`SAME(weights_conv));
      assume (`SAME(weights_dense));
      assume (`SAME(weights_output));
      assume (`SAME(mac_partial));
      assume (`SAME(conv_sum_q));
      assume (`SAME(block_half_q));
      assume (`SAME(block_sum_q));
      assume (`SAME(side_sum_q));
      assume (`SAME(output_sum_q));
      assume (`SAME(conv_activation_q));
      assume (`SAME(dense_activation_q));
      assume (`SAME(score_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Every output in every cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (original.map_read_valid == mutant.map_read_valid);
    assert (original.map_read_half == mutant.map_read_half);
    assert (original.map_read_eta == mutant.map_read_eta);
    assert (original.map_read_phi == mutant.map_read_phi);
    assert (original.score_valid == mutant.score_valid);
    assert (original.score == mutant.score);
    assert (original.weights_loaded == mutant.weights_loaded);
    assert (original.mac_ops == mutant.mac_ops);
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // Every register agrees in both copies, except the conv sum valid flag
  // during a reset and in the cycle after it, and the conv activations until
  // the first conv load after a reset. No conv activation is read before it.
  logic settled_q;
  logic loaded_q;
  logic conv_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
      loaded_q  <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      loaded_q  <= loaded_q || u_original.conv_sum_valid_q;
    end
  end

  assign conv_read = u_original.schedule_block_dense_op.valid ||
                     (u_original.schedule_side_op.valid && (u_original.schedule_side_op.tap == '0));

  // schedule and weight copies
  always_comb begin
    assert (`SAME(u_schedule.slot_q));
    assert (`SAME(u_schedule.current_q));
    assert (`SAME(u_schedule.previous_q));
    assert (`SAME(u_weights.conv_loaded_q));
    assert (`SAME(u_weights.conv_epoch_q));
    assert (`SAME(u_weights.dense_loaded_q));
    assert (`SAME(u_weights.dense_epoch_q));
    assert (`SAME(u_weights.output_loaded_q));
    assert (`SAME(u_weights.output_epoch_q));
    assert (`SAME(weights_conv));
    assert (`SAME(weights_dense));
    assert (`SAME(weights_output));
  end

  // operands
  always_comb begin
    assert (`SAME(u_operands.held_first_q));
    assert (`SAME(u_operands.held_second_q));
    assert (`SAME(u_operands.held_conv_q));
    assert (`SAME(block_op_q));
    assert (`SAME(block_dense_q));
    assert (`SAME(block_activation_q));
    assert (`SAME(block_conv_weight_q));
    assert (`SAME(block_member_weight_q));
    assert (`SAME(side_op_q));
    assert (`SAME(side_activation_q));
    assert (`SAME(side_weight_q));
    assert (`SAME(output_op_q));
    assert (`SAME(output_activation_q));
    assert (`SAME(output_weight_q));
  end

  // MAC partials, sums and tags
  always_comb begin
    assert (`SAME(mac_partial));
    assert (`SAME(block_partial_q));
    assert (`SAME(block_partial_dense_q));
    assert (`SAME(side_partial_q));
    assert (`SAME(output_partial_q));
    assert (`SAME(conv_sum_q));
    assert (`SAME(conv_sum_epoch_q));
    assert (`SAME(block_half_q));
    assert (`SAME(block_half_valid_q));
    assert (`SAME(block_half_epoch_q));
    assert (`SAME(block_sum_q));
    assert (`SAME(block_sum_valid_q));
    assert (`SAME(block_sum_epoch_q));
    assert (`SAME(side_sum_q));
    assert (`SAME(side_sum_valid_q));
    assert (`SAME(side_sum_epoch_q));
    assert (`SAME(output_sum_q));
    assert (`SAME(output_sum_valid_q));
    assert (`SAME(output_sum_epoch_q));
    assert (`SAME(output_sum_present_q));
    assert (`SAME(output_sum_jet_q));
    assert (`SAME(dense_activation_q));
    assert (`SAME(score_q));
    assert (`SAME(score_valid_q));
    assert (`SAME(score_jet_q));
  end

  // conv valid flag and activations
  always_comb begin
    assert (!settled_q || `SAME(conv_sum_valid_q));
    assert (settled_q || !u_original.conv_sum_valid_q);
    assert (!loaded_q || settled_q);
    assert (!loaded_q || `SAME(conv_activation_q));
    assert (!conv_read || loaded_q);
  end

  // first conv load of a crossing, slot by slot
  logic       crossing_valid;
  logic [3:0] slot;

  assign crossing_valid = u_original.u_schedule.current_q.valid;
  assign slot           = u_original.u_schedule.slot_q;

  always_comb begin
    assert (slot <= 4'd13);
    if (crossing_valid && (slot == 4'd3)) begin
      assert (u_original.block_op_q.valid && u_original.block_op_q.last);
      assert (!u_original.block_dense_q);
    end
    if (crossing_valid && (slot == 4'd4)) begin
      assert (u_original.conv_combine);
    end
    if (crossing_valid && (slot == 4'd5)) begin
      assert (u_original.conv_sum_valid_q);
    end
    if (crossing_valid && (slot >= 4'd6)) begin
      assert (loaded_q);
    end
    assert (!u_original.u_schedule.previous_q.valid || loaded_q);
  end

endmodule

`undef SAME
