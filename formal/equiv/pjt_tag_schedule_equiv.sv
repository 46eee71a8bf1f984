// =============================================================================
// pjt_tag_schedule_equiv.sv : tagger schedule against its mutant copy
// =============================================================================
module pjt_tag_schedule_equiv
  import pjt_pkg::*;
  import pjt_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sort_tag_valid_s16,
    input top_t sort_tag_top_s16
);

  // ---------------------------------------------------------------------------
  // Both schedules
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              fetch_valid;
    logic              fetch_half;
    logic [RING_W-1:0] fetch_eta;
    logic [PHI_W-1:0]  fetch_phi;
    logic              hold_first;
    logic              hold_second;
    patch_source_e     conv_source;
    op_tag_t           conv_op;
    op_tag_t           block_dense_op;
    op_tag_t           side_op;
    op_tag_t           output_op;
    logic              conv_load;
    logic              conv_epoch;
    logic              dense_load;
    logic              dense_epoch;
    logic              output_load;
    logic              output_epoch;
  } schedule_ports_t;

  schedule_ports_t original;
  schedule_ports_t mutant;

  pjt_tag_schedule u_original (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sort_tag_valid_s16     (sort_tag_valid_s16),
      .sort_tag_top_s16       (sort_tag_top_s16),
      .schedule_fetch_valid   (original.fetch_valid),
      .schedule_fetch_half    (original.fetch_half),
      .schedule_fetch_eta     (original.fetch_eta),
      .schedule_fetch_phi     (original.fetch_phi),
      .schedule_hold_first    (original.hold_first),
      .schedule_hold_second   (original.hold_second),
      .schedule_conv_source   (original.conv_source),
      .schedule_conv_op       (original.conv_op),
      .schedule_block_dense_op(original.block_dense_op),
      .schedule_side_op       (original.side_op),
      .schedule_output_op     (original.output_op),
      .schedule_conv_load     (original.conv_load),
      .schedule_conv_epoch    (original.conv_epoch),
      .schedule_dense_load    (original.dense_load),
      .schedule_dense_epoch   (original.dense_epoch),
      .schedule_output_load   (original.output_load),
      .schedule_output_epoch  (original.output_epoch)
  );

  pjt_tag_schedule_mutant u_mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sort_tag_valid_s16     (sort_tag_valid_s16),
      .sort_tag_top_s16       (sort_tag_top_s16),
      .schedule_fetch_valid   (mutant.fetch_valid),
      .schedule_fetch_half    (mutant.fetch_half),
      .schedule_fetch_eta     (mutant.fetch_eta),
      .schedule_fetch_phi     (mutant.fetch_phi),
      .schedule_hold_first    (mutant.hold_first),
      .schedule_hold_second   (mutant.hold_second),
      .schedule_conv_source   (mutant.conv_source),
      .schedule_conv_op       (mutant.conv_op),
      .schedule_block_dense_op(mutant.block_dense_op),
      .schedule_side_op       (mutant.side_op),
      .schedule_output_op     (mutant.output_op),
      .schedule_conv_load     (mutant.conv_load),
      .schedule_conv_epoch    (mutant.conv_epoch),
      .schedule_dense_load    (mutant.dense_load),
      .schedule_dense_epoch   (mutant.dense_epoch),
      .schedule_output_load   (mutant.output_load),
      .schedule_output_epoch  (mutant.output_epoch)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) rst_n == !initial_q);

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  // The side operation's jet and present fields are compared only while it is
  // valid. The tagger datapath never reads them, which the structural check
  // of the same proof confirms.
  schedule_ports_t original_masked;
  schedule_ports_t mutant_masked;

  always_comb begin
    original_masked                 = original;
    mutant_masked                   = mutant;
    original_masked.side_op.jet     = '0;
    original_masked.side_op.present = 1'b0;
    mutant_masked.side_op.jet       = '0;
    mutant_masked.side_op.present   = 1'b0;
  end

  assert property (@(posedge clk) !rst_n || (original_masked == mutant_masked));
  assert property (@(posedge clk) !rst_n || !original.side_op.valid ||
      ((original.side_op.jet == mutant.side_op.jet) &&
       (original.side_op.present == mutant.side_op.present)));

endmodule
