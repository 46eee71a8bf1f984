// =============================================================================
// pjt_tag_reads.sv : layer results are read fresh from their requantizers
// =============================================================================
module pjt_tag_reads
  import pjt_pkg::*;
  import pjt_tag_pkg::*;
(
    // Only the valid, tap and epoch fields are read.
    input logic                   clk,
    input logic                   rst_n,
    input op_tag_t                schedule_block_dense_op,
    input op_tag_t                schedule_side_op,
    input op_tag_t                schedule_output_op,
    input logic                   conv_combine,
    input logic                   conv_sum_valid_q,
    input logic                   conv_sum_epoch_q,
    input logic                   side_sum_valid_q,
    input logic                   block_sum_valid_q,
    input logic                   output_sum_valid_q,
    input logic    [TAG_JETS-1:0] tag_out_score_valid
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
  // Freshness of each requantizer output
  // ---------------------------------------------------------------------------
  // A result is fresh when its requantizer loaded in the previous cycle, or
  // was fresh then and its sum register and shift select have not moved
  // since. The bank itself is stable over a crossing of its epoch.
  logic conv_fresh_q;
  logic conv_combine_q;
  logic conv_epoch_q;
  logic dense_fresh_q;
  logic output_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_fresh_q   <= 1'b0;
      conv_combine_q <= 1'b0;
      conv_epoch_q   <= 1'b0;
      dense_fresh_q  <= 1'b0;
      output_fresh_q <= 1'b0;
    end else begin
      conv_fresh_q   <= conv_sum_valid_q ||
                        (conv_fresh_q && !conv_combine_q && (conv_sum_epoch_q == conv_epoch_q));
      conv_combine_q <= conv_combine;
      conv_epoch_q <= conv_sum_epoch_q;
      dense_fresh_q <= side_sum_valid_q || block_sum_valid_q;
      output_fresh_q <= output_sum_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  logic conv_read;
  logic dense_read;
  logic score_read;

  assign conv_read  = (schedule_side_op.valid && (schedule_side_op.tap == '0)) ||
                      schedule_block_dense_op.valid;
  assign dense_read = schedule_output_op.valid;
  assign score_read = tag_out_score_valid != '0;

  assert property (@(posedge clk) !rst_n || !conv_read || conv_fresh_q);
  assert property (@(posedge clk) !rst_n || !dense_read || dense_fresh_q);
  assert property (@(posedge clk) !rst_n || !score_read || output_fresh_q);

endmodule

bind pjt_tag pjt_tag_reads u_reads (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .schedule_block_dense_op(schedule_block_dense_op),
    .schedule_side_op       (schedule_side_op),
    .schedule_output_op     (schedule_output_op),
    .conv_combine           (conv_combine),
    .conv_sum_valid_q       (conv_sum_valid_q),
    .conv_sum_epoch_q       (conv_sum_epoch_q),
    .side_sum_valid_q       (side_sum_valid_q),
    .block_sum_valid_q      (block_sum_valid_q),
    .output_sum_valid_q     (output_sum_valid_q),
    .tag_out_score_valid    (tag_out_score_valid)
);
