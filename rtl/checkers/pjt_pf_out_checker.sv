// =============================================================================
// pjt_pf_out_checker.sv : assertions on the output frame and verdict store
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_pf_out_checker
  import pjt_pkg::BC_W;
  import pjt_pf_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             input_out_verdict_valid_s14,
    input pf_verdict_t                      input_out_verdict_s14,
    input logic                             sort_out_valid,
    input pf_context_t                      sort_out_context,
    input pf_sums_t                         sort_out_sums,
    input pf_cand_t    [TOP_CANDIDATES-1:0] sort_out_cand,
    input logic                             out_valid,
    input logic        [     PF_BEAT_W-1:0] out_data,
    input logic                             out_regs_frame,
    input logic                             out_regs_empty,
    input logic                             out_regs_no_vertex,
    input logic                             out_regs_overflow,
    input logic        [PILEUP_COUNT_W-1:0] out_regs_pileup_count
);

  localparam int unsigned FRAME_BEATS = TOP_CANDIDATES + 1;
  localparam int unsigned BEAT_INDEX_W = $clog2(FRAME_BEATS);

  // A verdict waits for its list at most this many cycles, at the largest size.
  localparam int unsigned VERDICT_WAIT_MAX = list_cycle(CALO_MAX) - VERDICT_CYCLE;
  localparam int unsigned AGE_W = $clog2(VERDICT_WAIT_MAX + 2);

  pf_header_beat_t                 header;
  // Waiver: only the valid bit of a candidate beat is read here, because the
  // beat is compared whole with the list.
  /* verilator lint_off UNUSEDSIGNAL */
  pf_cand_t                        cand;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [PF_SLOT_W-1:0] verdict_slot;
  logic            [PF_SLOT_W-1:0] frame_slot;

  assign header       = pf_header_beat_t'(out_data);
  assign cand         = pf_cand_t'(out_data);
  assign verdict_slot = input_out_verdict_s14.xing.bc[PF_SLOT_W-1:0];
  assign frame_slot   = sort_out_context.xing.bc[PF_SLOT_W-1:0];

  // ---------------------------------------------------------------------------
  // Verdict store
  // ---------------------------------------------------------------------------
  logic [PF_SLOTS-1:0]            pending_q;
  logic [PF_SLOTS-1:0][AGE_W-1:0] age_q;
  logic [PF_SLOTS-1:0][ BC_W-1:0] written_bc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= '0;
      age_q        <= '0;
      written_bc_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < PF_SLOTS; slot++) begin
        if (input_out_verdict_valid_s14 && verdict_slot == PF_SLOT_W'(slot)) begin
          pending_q[slot]    <= 1'b1;
          age_q[slot]        <= '0;
          written_bc_q[slot] <= input_out_verdict_s14.xing.bc;
        end else if (sort_out_valid && frame_slot == PF_SLOT_W'(slot)) begin
          pending_q[slot] <= 1'b0;
        end else if (pending_q[slot] && !(&age_q[slot])) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
    end
  end

  a_store_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      input_out_verdict_valid_s14 |-> !pending_q[verdict_slot])
  else $error("verdict store slot %0d overwritten before its frame", verdict_slot);

  a_frame_reads_own_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_out_valid |-> pending_q[frame_slot] &&
      (written_bc_q[frame_slot] == sort_out_context.xing.bc))
  else
    $error(
        "frame of bc %0d reads a verdict written for bc %0d",
        sort_out_context.xing.bc,
        written_bc_q[frame_slot]
    );

  for (genvar slot = 0; slot < PF_SLOTS; slot++) begin : g_slot
    a_verdict_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_q[slot] |-> 32'(age_q[slot]) <= VERDICT_WAIT_MAX)
    else $error("verdict in slot %0d waits past %0d cycles", slot, VERDICT_WAIT_MAX);
  end

  // ---------------------------------------------------------------------------
  // Frame length and order
  // ---------------------------------------------------------------------------
  logic [BEAT_INDEX_W-1:0] beat_index_q;
  logic                    header_beat;

  assign header_beat = out_valid && (beat_index_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (out_valid) begin
      beat_index_q <= (beat_index_q == BEAT_INDEX_W'(FRAME_BEATS - 1)) ? '0 : beat_index_q + 1'b1;
    end
  end

  a_frame_not_cut :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> beat_index_q == '0)
  else $error("frame ended after %0d beats", beat_index_q);

  a_header_follows_list :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |=> header_beat)
  else $error("no header beat in the cycle after the list");

  a_header_from_list :
  assert property (@(posedge clk) disable iff (!rst_n) header_beat |-> $past(sort_out_valid))
  else $error("header beat without a list");

  a_frame_after_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_out_valid |-> !out_valid || (beat_index_q == BEAT_INDEX_W'(FRAME_BEATS - 1)))
  else $error("list given while beat %0d of the previous frame is out", beat_index_q);

  logic            frame_seen_q;
  logic [BC_W-1:0] last_bc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_seen_q <= 1'b0;
      last_bc_q    <= '0;
    end else if (header_beat) begin
      frame_seen_q <= 1'b1;
      last_bc_q    <= header.bc;
    end
  end

  a_bc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_beat && frame_seen_q |-> (header.bc == last_bc_q + 1'b1) || header.orbit_start)
  else $error("frame of bc %0d follows bc %0d", header.bc, last_bc_q);

  // ---------------------------------------------------------------------------
  // Beat contents
  // ---------------------------------------------------------------------------
  pf_header_beat_t                      expected_header;
  pf_header_beat_t                      expected_header_q;
  pf_cand_t        [TOP_CANDIDATES-1:0] cand_q;
  logic                                 frame_empty_q;
  logic            [ CHARGED_COUNT_W:0] candidate_count;
  pf_verdict_t                          store_copy_q      [PF_SLOTS];

  always_ff @(posedge clk) begin
    if (input_out_verdict_valid_s14) begin
      store_copy_q[verdict_slot] <= input_out_verdict_s14;
    end
  end

  always_comb begin
    expected_header                = '0;
    expected_header.bc             = sort_out_context.xing.bc;
    expected_header.orbit_start    = sort_out_context.xing.orbit_start;
    expected_header.epoch          = sort_out_context.xing.epoch;
    expected_header.empty          = store_copy_q[frame_slot].empty;
    expected_header.calo_bad_mask  = store_copy_q[frame_slot].calo_bad_mask;
    expected_header.track_bad_mask = store_copy_q[frame_slot].track_bad_mask;
    if (!store_copy_q[frame_slot].empty) begin
      expected_header.vertex_valid  = sort_out_context.vertex.valid;
      expected_header.vertex_bin    = sort_out_context.vertex.bin;
      expected_header.charged_count = sort_out_sums.charged_count;
      expected_header.neutral_count = sort_out_sums.neutral_count;
      expected_header.ht            = sort_out_sums.ht;
    end
  end

  always_ff @(posedge clk) begin
    cand_q <= sort_out_cand;
    if (sort_out_valid) begin
      expected_header_q <= expected_header;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_empty_q <= 1'b0;
    end else if (header_beat) begin
      frame_empty_q <= header.empty;
    end
  end

  assign candidate_count = (CHARGED_COUNT_W + 1)'(header.charged_count) +
      (CHARGED_COUNT_W + 1)'(header.neutral_count);

  a_header_contents :
  assert property (@(posedge clk) disable iff (!rst_n) header_beat |-> header == expected_header_q)
  else $error("header of bc %0d differs from its verdict and list", header.bc);

  a_cand_contents :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !header_beat |->
      out_data == (frame_empty_q ? '0 : PF_BEAT_W'(cand_q[beat_index_q-1'b1])))
  else $error("candidate beat %0d differs from the list", beat_index_q);

  a_empty_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_beat && header.empty |-> !header.vertex_valid && (header.vertex_bin == '0) &&
      (header.charged_count == '0) && (header.neutral_count == '0) && (header.ht == '0))
  else $error("EMPTY frame of bc %0d carries a vertex, counts or HT", header.bc);

  a_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) header_beat |-> header.reserved == '0);

  a_data_zero_without_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_data == '0);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_valid && (out_data == '0));

  // ---------------------------------------------------------------------------
  // Counter pulses
  // ---------------------------------------------------------------------------
  a_frame_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) out_regs_frame == header_beat);

  a_empty_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_regs_empty == (header_beat && header.empty));

  a_no_vertex_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_regs_no_vertex == (header_beat && !header.empty && !header.vertex_valid));

  a_overflow_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_regs_overflow == (header_beat && !header.empty &&
      (candidate_count > (CHARGED_COUNT_W + 1)'(TOP_CANDIDATES))));

  a_pileup_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !header_beat || header.empty |-> out_regs_pileup_count == '0);

  a_pileup_from_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_beat && !header.empty |-> out_regs_pileup_count == $past(
      sort_out_context.pileup_count
  ));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic [BEAT_INDEX_W-1:0] valid_cands_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_cands_q <= '0;
    end else if (header_beat) begin
      valid_cands_q <= '0;
    end else if (out_valid && cand.valid) begin
      valid_cands_q <= valid_cands_q + 1'b1;
    end
  end

  cov_empty_frame :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && header.empty);

  cov_thirteen_candidates :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_valid && (beat_index_q == BEAT_INDEX_W'(FRAME_BEATS - 1)) && cand.valid &&
      (valid_cands_q == BEAT_INDEX_W'(TOP_CANDIDATES - 1)));

  cov_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) out_regs_overflow);

  cov_no_vertex :
  cover property (@(posedge clk) disable iff (!rst_n) out_regs_no_vertex);

  cov_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      sort_out_valid && out_valid && (beat_index_q == BEAT_INDEX_W'(FRAME_BEATS - 1)));

  cov_orbit_start :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && header.orbit_start);

  cov_two_pending :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(pending_q) >= 2);

endmodule

bind pjt_pf_out pjt_pf_out_checker u_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .input_out_verdict_valid_s14(input_out_verdict_valid_s14),
    .input_out_verdict_s14      (input_out_verdict_s14),
    .sort_out_valid             (sort_out_valid),
    .sort_out_context           (sort_out_context),
    .sort_out_sums              (sort_out_sums),
    .sort_out_cand              (sort_out_cand),
    .out_valid                  (out_valid),
    .out_data                   (out_data),
    .out_regs_frame             (out_regs_frame),
    .out_regs_empty             (out_regs_empty),
    .out_regs_no_vertex         (out_regs_no_vertex),
    .out_regs_overflow          (out_regs_overflow),
    .out_regs_pileup_count      (out_regs_pileup_count)
);
/* verilator lint_on SYNCASYNCNET */
