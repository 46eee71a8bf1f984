// =============================================================================
// pjt_tag_schedule.sv : tagger slot counter, crossing context and decode
// =============================================================================
module pjt_tag_schedule
  import pjt_pkg::*;
  import pjt_tag_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       sort_tag_valid_s16,
    input  top_t                       sort_tag_top_s16,
    output logic                       schedule_fetch_valid,
    output logic                       schedule_fetch_half,
    output logic          [RING_W-1:0] schedule_fetch_eta,
    output logic          [ PHI_W-1:0] schedule_fetch_phi,
    output logic                       schedule_hold_first,
    output logic                       schedule_hold_second,
    output patch_source_e              schedule_conv_source,
    output op_tag_t                    schedule_conv_op,
    output op_tag_t                    schedule_block_dense_op,
    output op_tag_t                    schedule_side_op,
    output op_tag_t                    schedule_output_op,
    output logic                       schedule_conv_load,
    output logic                       schedule_conv_epoch,
    output logic                       schedule_dense_load,
    output logic                       schedule_dense_epoch,
    output logic                       schedule_output_load,
    output logic                       schedule_output_epoch
);

  localparam logic [PERIOD_SLOT_W-1:0] LAST_SLOT = PERIOD_SLOT_W'(PERIOD_SLOTS - 1);

  typedef struct packed {
    logic                            valid;
    logic                            half;
    logic                            epoch;
    logic [TAG_JETS-1:0]             present;
    logic [TAG_JETS-1:1][RING_W-1:0] eta;
    logic [TAG_JETS-1:1][PHI_W-1:0]  phi;
  } current_t;

  typedef struct packed {
    logic                valid;
    logic                epoch;
    logic [TAG_JETS-1:0] present;
  } previous_t;

  // ---------------------------------------------------------------------------
  // Slot counter and crossing context
  // ---------------------------------------------------------------------------
  logic      [PERIOD_SLOT_W-1:0] slot_q;
  current_t                      current_q;
  previous_t                     previous_q;
  current_t                      captured;
  logic                          idle;
  logic                          capture;
  logic                          boundary;

  // A crossing is taken on slot 13 while work is in flight, and re-phases the
  // counter only when the array is idle.
  assign idle     = !current_q.valid && !previous_q.valid;
  assign capture  = sort_tag_valid_s16 && (idle || (slot_q == LAST_SLOT));
  assign boundary = capture || (slot_q == LAST_SLOT);

  always_comb begin
    captured       = '0;
    captured.valid = capture;
    captured.half  = sort_tag_top_s16.xing.bc[0];
    captured.epoch = sort_tag_top_s16.xing.epoch;
    for (int j = 0; j < TAG_JETS; j++) begin
      captured.present[j] = sort_tag_top_s16.jet[j].valid;
    end
    for (int j = 1; j < TAG_JETS; j++) begin
      if (sort_tag_top_s16.jet[j].valid) begin
        captured.eta[j] = sort_tag_top_s16.jet[j].eta;
        captured.phi[j] = sort_tag_top_s16.jet[j].phi;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q     <= LAST_SLOT;
      current_q  <= '0;
      previous_q <= '0;
    end else begin
      slot_q <= boundary ? '0 : slot_q + 1'b1;
      if (boundary) begin
        current_q          <= captured;
        previous_q.valid   <= current_q.valid;
        previous_q.epoch   <= current_q.epoch;
        previous_q.present <= current_q.present;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------
  logic                   conv_active;
  logic [JET_INDEX_W-1:0] conv_jet;
  logic [      TAP_W-1:0] conv_tap;
  logic                   block_dense_active;
  logic [      TAP_W-1:0] block_dense_tap;
  logic                   side_active;
  logic                   side_previous;
  logic [JET_INDEX_W-1:0] side_jet;
  logic [      TAP_W-1:0] side_tap;
  logic                   output_active;
  logic                   output_previous;
  logic [JET_INDEX_W-1:0] output_jet;
  logic                   fetch_active;
  logic [JET_INDEX_W-1:0] fetch_jet;

  always_comb begin
    conv_active          = 1'b0;
    conv_jet             = '0;
    conv_tap             = '0;
    schedule_conv_source = PATCH_FROM_MAP;
    block_dense_active   = 1'b0;
    block_dense_tap      = '0;
    side_active          = 1'b0;
    side_previous        = 1'b0;
    side_jet             = '0;
    side_tap             = '0;
    output_active        = 1'b0;
    output_previous      = 1'b0;
    output_jet           = '0;
    fetch_active         = 1'b0;
    fetch_jet            = '0;
    unique case (slot_q)
      4'd0: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd0, 2'd0};
      end
      4'd1: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd0, 2'd1};
        {side_active, side_previous, side_jet, side_tap} = {2'b11, 2'd3, 2'd0};
      end
      4'd2: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd0, 2'd2};
        {side_active, side_previous, side_jet, side_tap} = {2'b11, 2'd3, 2'd1};
        {fetch_active, fetch_jet} = {1'b1, 2'd1};
      end
      4'd3: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd1, 2'd0};
        {side_active, side_previous, side_jet, side_tap} = {2'b11, 2'd3, 2'd2};
        {output_active, output_previous, output_jet} = {2'b11, 2'd1};
        {fetch_active, fetch_jet} = {1'b1, 2'd2};
      end
      4'd4: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd1, 2'd1};
        schedule_conv_source = PATCH_FROM_FIRST;
        {side_active, side_previous, side_jet, side_tap} = {2'b11, 2'd3, 2'd3};
        {output_active, output_previous, output_jet} = {2'b11, 2'd2};
        {fetch_active, fetch_jet} = {1'b1, 2'd3};
      end
      4'd5: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd1, 2'd2};
        schedule_conv_source = PATCH_FROM_FIRST;
      end
      4'd6: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd2, 2'd0};
        schedule_conv_source = PATCH_FROM_SECOND;
        {side_active, side_previous, side_jet, side_tap} = {2'b10, 2'd0, 2'd0};
      end
      4'd7: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd2, 2'd1};
        schedule_conv_source = PATCH_FROM_SECOND;
        {side_active, side_previous, side_jet, side_tap} = {2'b10, 2'd0, 2'd1};
      end
      4'd8: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd2, 2'd2};
        schedule_conv_source = PATCH_FROM_SECOND;
        {side_active, side_previous, side_jet, side_tap} = {2'b10, 2'd0, 2'd2};
        {output_active, output_previous, output_jet} = {2'b11, 2'd3};
      end
      4'd9: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd3, 2'd0};
        {side_active, side_previous, side_jet, side_tap} = {2'b10, 2'd0, 2'd3};
      end
      4'd10: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd3, 2'd1};
        {side_active, side_previous, side_jet, side_tap} = {2'b10, 2'd1, 2'd0};
      end
      4'd11: begin
        {conv_active, conv_jet, conv_tap} = {1'b1, 2'd3, 2'd2};
        {side_active, side_previous, side_jet, side_tap} = {2'b10, 2'd1, 2'd1};
      end
      4'd12: begin
        {block_dense_active, block_dense_tap} = {1'b1, 2'd0};
        {side_active, side_previous, side_jet, side_tap} = {2'b10, 2'd1, 2'd2};
      end
      4'd13: begin
        {block_dense_active, block_dense_tap} = {1'b1, 2'd1};
        {side_active, side_previous, side_jet, side_tap} = {2'b10, 2'd1, 2'd3};
        {output_active, output_previous, output_jet} = {2'b10, 2'd0};
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Operations of the current slot
  // ---------------------------------------------------------------------------
  logic side_valid;
  logic side_epoch;
  logic side_present;
  logic output_valid;
  logic output_epoch;
  logic output_present;

  assign side_valid = side_active && (side_previous ? previous_q.valid : current_q.valid);
  assign side_epoch = side_previous ? previous_q.epoch : current_q.epoch;
  assign side_present = side_previous ? previous_q.present[side_jet] : current_q.present[side_jet];
  assign output_valid = output_active && (output_previous ? previous_q.valid : current_q.valid);
  assign output_epoch = output_previous ? previous_q.epoch : current_q.epoch;
  assign output_present = output_previous ? previous_q.present[output_jet]
                                          : current_q.present[output_jet];

  always_comb begin
    schedule_conv_op                = '0;
    schedule_conv_op.valid          = conv_active && current_q.valid;
    schedule_conv_op.epoch          = current_q.epoch;
    schedule_conv_op.present        = current_q.present[conv_jet];
    schedule_conv_op.jet            = conv_jet;
    schedule_conv_op.tap            = conv_tap;
    schedule_conv_op.last           = conv_tap == TAP_W'(KERNEL - 1);

    schedule_block_dense_op         = '0;
    schedule_block_dense_op.valid   = block_dense_active && current_q.valid;
    schedule_block_dense_op.epoch   = current_q.epoch;
    schedule_block_dense_op.present = current_q.present[2];
    schedule_block_dense_op.jet     = 2'd2;
    schedule_block_dense_op.tap     = block_dense_tap;
    schedule_block_dense_op.last    = block_dense_tap == TAP_W'(BLOCK_DENSE_TAPS - 1);

    schedule_side_op                = '0;
    schedule_side_op.valid          = side_valid;
    schedule_side_op.epoch          = side_epoch;
    schedule_side_op.present        = side_present;
    schedule_side_op.jet            = side_jet;
    schedule_side_op.tap            = side_tap;
    schedule_side_op.last           = side_tap == TAP_W'(DENSE_TAPS - 1);

    schedule_output_op              = '0;
    schedule_output_op.valid        = output_valid;
    schedule_output_op.epoch        = output_epoch;
    schedule_output_op.present      = output_present;
    schedule_output_op.jet          = output_jet;
    schedule_output_op.last         = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Patch fetch
  // ---------------------------------------------------------------------------
  // Jet 0 is requested straight from the sort record so that its patch is
  // on the map port in slot 0. The map port then holds jet 3 for slots 9 to
  // 11, so only jets 1 and 2 need patch registers here.
  always_comb begin
    schedule_fetch_valid = 1'b0;
    schedule_fetch_half  = current_q.half;
    schedule_fetch_eta   = '0;
    schedule_fetch_phi   = '0;
    if (capture) begin
      schedule_fetch_valid = 1'b1;
      schedule_fetch_half  = sort_tag_top_s16.xing.bc[0];
      if (sort_tag_top_s16.jet[0].valid) begin
        schedule_fetch_eta = sort_tag_top_s16.jet[0].eta;
        schedule_fetch_phi = sort_tag_top_s16.jet[0].phi;
      end
    end else if (fetch_active && current_q.valid) begin
      schedule_fetch_valid = 1'b1;
      for (int jet = 1; jet < TAG_JETS; jet++) begin
        if (fetch_jet == JET_INDEX_W'(jet)) begin
          schedule_fetch_eta = current_q.eta[jet];
          schedule_fetch_phi = current_q.phi[jet];
        end
      end
    end
  end

  assign schedule_hold_first  = current_q.valid && (slot_q == 4'd3);
  assign schedule_hold_second = current_q.valid && (slot_q == 4'd4);

  // ---------------------------------------------------------------------------
  // Weight loads, one slot ahead of each layer's first operand select
  // ---------------------------------------------------------------------------
  assign schedule_conv_load    = capture;
  assign schedule_conv_epoch   = sort_tag_top_s16.xing.epoch;
  assign schedule_dense_load   = current_q.valid && (slot_q == 4'd5);
  assign schedule_dense_epoch  = current_q.epoch;
  assign schedule_output_load  = current_q.valid && (slot_q == 4'd12);
  assign schedule_output_epoch = current_q.epoch;

endmodule
