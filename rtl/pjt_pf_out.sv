// =============================================================================
// pjt_pf_out.sv : output frame from verdict store and top list
// =============================================================================
module pjt_pf_out
  import pjt_pf_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             input_out_verdict_valid_s14,
    input  pf_verdict_t                      input_out_verdict_s14,
    input  logic                             sort_out_valid,
    input  pf_context_t                      sort_out_context,
    input  pf_sums_t                         sort_out_sums,
    input  pf_cand_t    [TOP_CANDIDATES-1:0] sort_out_cand,
    output logic                             out_valid,
    output logic        [     PF_BEAT_W-1:0] out_data,
    output logic                             out_regs_frame,
    output logic                             out_regs_empty,
    output logic                             out_regs_no_vertex,
    output logic                             out_regs_overflow,
    output logic        [PILEUP_COUNT_W-1:0] out_regs_pileup_count
);

  localparam int unsigned COUNT_SUM_W = CHARGED_COUNT_W + 1;

  if ($bits(pf_header_beat_t) != PF_BEAT_W) begin : g_bad_header
    $error("pjt_pf_out: header beat is not %0d bits", PF_BEAT_W);
  end
  if ($bits(pf_cand_t) != PF_BEAT_W) begin : g_bad_cand
    $error("pjt_pf_out: candidate beat is not %0d bits", PF_BEAT_W);
  end

  // ---------------------------------------------------------------------------
  // Verdict store
  // ---------------------------------------------------------------------------
  // The entry of a crossing is its BC modulo 4. The verdict of crossing b + 4
  // is written 56 cycles after that of b, after the header of b at every size.
  pf_verdict_t                 store_verdict_q  [PF_SLOTS];
  logic        [PF_SLOT_W-1:0] store_write_slot;
  logic        [PF_SLOT_W-1:0] store_read_slot;

  assign store_write_slot = input_out_verdict_s14.xing.bc[PF_SLOT_W-1:0];
  assign store_read_slot  = sort_out_context.xing.bc[PF_SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (input_out_verdict_valid_s14) begin
      store_verdict_q[store_write_slot] <= input_out_verdict_s14;
    end
  end

  // ---------------------------------------------------------------------------
  // Header beat and counter pulses
  // ---------------------------------------------------------------------------
  pf_verdict_t                       view_verdict;
  pf_header_beat_t                   header;
  logic            [COUNT_SUM_W-1:0] candidate_count;
  logic                              crossing_good;

  assign view_verdict = store_verdict_q[store_read_slot];
  assign crossing_good = !view_verdict.empty;
  assign candidate_count = COUNT_SUM_W'(sort_out_sums.charged_count) +
      COUNT_SUM_W'(sort_out_sums.neutral_count);

  always_comb begin
    header                = '0;
    header.bc             = sort_out_context.xing.bc;
    header.orbit_start    = sort_out_context.xing.orbit_start;
    header.epoch          = sort_out_context.xing.epoch;
    header.empty          = view_verdict.empty;
    header.calo_bad_mask  = view_verdict.calo_bad_mask;
    header.track_bad_mask = view_verdict.track_bad_mask;
    if (crossing_good) begin
      header.vertex_valid  = sort_out_context.vertex.valid;
      header.vertex_bin    = sort_out_context.vertex.bin;
      header.charged_count = sort_out_sums.charged_count;
      header.neutral_count = sort_out_sums.neutral_count;
      header.ht            = sort_out_sums.ht;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_regs_frame        <= 1'b0;
      out_regs_empty        <= 1'b0;
      out_regs_no_vertex    <= 1'b0;
      out_regs_overflow     <= 1'b0;
      out_regs_pileup_count <= '0;
    end else begin
      out_regs_frame <= sort_out_valid;
      out_regs_empty <= sort_out_valid && view_verdict.empty;
      out_regs_no_vertex <= sort_out_valid && crossing_good && !sort_out_context.vertex.valid;
      out_regs_overflow  <= sort_out_valid && crossing_good &&
          (candidate_count > COUNT_SUM_W'(TOP_CANDIDATES));
      if (sort_out_valid || out_regs_frame) begin
        out_regs_pileup_count <= (sort_out_valid && crossing_good) ?
            sort_out_context.pileup_count : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate sequence
  // ---------------------------------------------------------------------------
  // One bit per candidate beat, shifted along the frame. The candidates are
  // held by the sort until its next pulse, so they are read in place.
  logic     [TOP_CANDIDATES-1:0] beat_select_q;
  logic                          frame_empty_q;
  logic                          cand_valid;
  pf_cand_t                      cand_beat;

  assign cand_valid = |beat_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_select_q <= '0;
      frame_empty_q <= 1'b0;
    end else begin
      beat_select_q <= {beat_select_q[TOP_CANDIDATES-2:0], sort_out_valid};
      if (sort_out_valid) begin
        frame_empty_q <= view_verdict.empty;
      end
    end
  end

  always_comb begin
    cand_beat = '0;
    for (int unsigned rank = 0; rank < TOP_CANDIDATES; rank++) begin
      cand_beat = cand_beat | (beat_select_q[rank] ? sort_out_cand[rank] : '0);
    end
    if (frame_empty_q) begin
      cand_beat = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  logic                 beat_valid;
  logic [PF_BEAT_W-1:0] beat;

  assign beat_valid = sort_out_valid || cand_valid;
  assign beat       = sort_out_valid ? PF_BEAT_W'(header) : PF_BEAT_W'(cand_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= '0;
    end else begin
      out_valid <= beat_valid;
      if (beat_valid || out_valid) begin
        out_data <= beat_valid ? beat : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_verdict_bits;

  assign unused_verdict_bits = ^view_verdict.xing;

endmodule
