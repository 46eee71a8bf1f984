// =============================================================================
// pjt_out_checker.sv : assertions on frame assembly and its store
// =============================================================================
module pjt_out_checker
  import pjt_pkg::*;
#(
    parameter bit TAG_BUILD = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    frame_reference,
    input logic                    link_out_verdict_valid,
    input verdict_t                link_out_verdict,
    input logic                    sort_out_valid_s16,
    input xing_t                   sort_out_xing_s16,
    input logic                    seed_out_veto_valid_s17,
    input logic     [TAG_JETS-1:0] tag_out_score_valid,
    input logic                    out_valid,
    input logic     [  BEAT_W-1:0] out_data,
    input logic                    out_regs_frame,
    input logic                    out_regs_empty,
    input logic                    frame_start,
    input logic                    frame_done,
    input logic                    seq_active_q,
    input logic     [         2:0] load_beat
);

  localparam int unsigned HEADER_DELAY = TAG_BUILD ? HEADER_DELAY_TAG : HEADER_DELAY_CLUSTER;
  localparam int unsigned TALLY_W = 8;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned HISTORY_W = $clog2(HISTORY);

  typedef logic [TALLY_W-1:0] tally_t;

  // ---------------------------------------------------------------------------
  // Piece and frame tallies
  // ---------------------------------------------------------------------------
  tally_t                  verdict_tally_q;
  tally_t                  top_tally_q;
  tally_t                  veto_tally_q;
  tally_t   [TAG_JETS-1:0] score_tally_q;
  tally_t                  start_tally_q;
  tally_t                  done_tally_q;
  verdict_t                verdict_history_q[HISTORY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_tally_q <= '0;
      top_tally_q     <= '0;
      veto_tally_q    <= '0;
      score_tally_q   <= '0;
      start_tally_q   <= '0;
      done_tally_q    <= '0;
    end else begin
      verdict_tally_q <= verdict_tally_q + tally_t'(link_out_verdict_valid);
      top_tally_q     <= top_tally_q + tally_t'(sort_out_valid_s16);
      veto_tally_q    <= veto_tally_q + tally_t'(seed_out_veto_valid_s17);
      for (int unsigned j = 0; j < TAG_JETS; j++) begin
        score_tally_q[j] <= score_tally_q[j] + tally_t'(tag_out_score_valid[j]);
      end
      start_tally_q <= start_tally_q + tally_t'(frame_start);
      done_tally_q  <= done_tally_q + tally_t'(frame_done);
    end
  end

  always_ff @(posedge clk) begin
    if (link_out_verdict_valid) begin
      verdict_history_q[verdict_tally_q[HISTORY_W-1:0]] <= link_out_verdict;
    end
  end

  // ---------------------------------------------------------------------------
  // Store occupancy
  // ---------------------------------------------------------------------------
  // A piece may be written only while fewer than OUT_ENTRIES crossings hold
  // an entry, counted from the oldest frame not yet sent.
  function automatic logic fits(tally_t written, tally_t released);
    tally_t held;
    held = written - released;
    return held < tally_t'(OUT_ENTRIES);
  endfunction

  a_verdict_fits :
  assert property (@(posedge clk) disable iff (!rst_n) link_out_verdict_valid |-> fits(
      verdict_tally_q, done_tally_q
  ))
  else $error("store overflow on a verdict");

  a_top_fits :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 |-> fits(
      top_tally_q, done_tally_q
  ))
  else $error("store overflow on a top six");

  a_veto_fits :
  assert property (@(posedge clk) disable iff (!rst_n) seed_out_veto_valid_s17 |-> fits(
      veto_tally_q, done_tally_q
  ))
  else $error("store overflow on veto flags");

  for (genvar j = 0; j < TAG_JETS; j++) begin : g_score_fits
    a_score_fits :
    assert property (@(posedge clk) disable iff (!rst_n) tag_out_score_valid[j] |-> fits(
        score_tally_q[j], done_tally_q
    ))
    else $error("store overflow on score %0d", j);
  end

  // ---------------------------------------------------------------------------
  // Pieces present at their beats
  // ---------------------------------------------------------------------------
  // The frame being sent is number start_tally_q at its header and one less
  // during its jet beats. A piece is present when more of its kind have been
  // written than that number. Top six and veto flags may arrive in the load
  // cycle itself.
  function automatic logic present(tally_t written, tally_t frame);
    tally_t ahead;
    ahead = written - frame;
    return ahead != '0 && ahead <= tally_t'(OUT_ENTRIES);
  endfunction

  tally_t sending_frame;
  tally_t top_seen;
  tally_t veto_seen;

  assign sending_frame = frame_start ? start_tally_q : start_tally_q - 1'b1;
  assign top_seen      = top_tally_q + tally_t'(sort_out_valid_s16);
  assign veto_seen     = veto_tally_q + tally_t'(seed_out_veto_valid_s17);

  a_verdict_present :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> present(
      verdict_tally_q, sending_frame
  ))
  else $error("header loaded before its verdict");

  a_top_present :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start || seq_active_q |-> present(
      top_seen, sending_frame
  ))
  else $error("beat loaded before its top six");

  a_veto_present :
  assert property (@(posedge clk) disable iff (!rst_n) seq_active_q |-> present(
      veto_seen, sending_frame
  ))
  else $error("jet beat loaded before its veto flags");

  if (TAG_BUILD) begin : g_score_present
    for (genvar j = 0; j < TAG_JETS; j++) begin : g_jet
      localparam logic [2:0] BEAT = 3'(j + 1);

      a_score_present :
      assert property (@(posedge clk) disable iff (!rst_n)
        seq_active_q && load_beat == BEAT |-> present(
          score_tally_q[j], sending_frame
      ))
      else $error("jet beat %0d loaded before its score", j + 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing context
  // ---------------------------------------------------------------------------
  a_top_context :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 && present(
      verdict_tally_q, top_tally_q
  ) |-> sort_out_xing_s16 == verdict_history_q[top_tally_q[HISTORY_W-1:0]].xing)
  else $error("top six context differs from the verdict");

  a_top_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid_s16 |-> present(
      verdict_tally_q, top_tally_q
  ))
  else $error("top six ahead of its verdict");

  // ---------------------------------------------------------------------------
  // Frame shape and timing
  // ---------------------------------------------------------------------------
  header_beat_t out_header;

  assign out_header = out_data;

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !seq_active_q)
  else $error("frames overlap");

  logic [HEADER_DELAY-1:0] reference_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_history_q <= '0;
    end else begin
      reference_history_q <= {reference_history_q[HEADER_DELAY-2:0], frame_reference};
    end
  end

  a_header_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_regs_frame == reference_history_q[HEADER_DELAY-1])
  else $error("header not at its latency after the last ring");

  a_load_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_start || seq_active_q |-> load_beat < 3'(FRAME_BEATS))
  else $error("beat index out of range");

  a_frame_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_regs_frame |-> out_valid [* FRAME_BEATS] ##1 !out_valid)
  else $error("frame is not seven beats");

  a_frame_begins :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(out_valid) |-> out_regs_frame)
  else $error("beat outside a frame");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_data == '0)
  else $error("out_data not zero while idle");

  a_empty_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_regs_empty |-> out_regs_frame && out_header.empty)
  else $error("empty pulse off its header");

  a_header_tag_build :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_regs_frame |-> out_header.tag_build == TAG_BUILD &&
      out_header.reserved == '0)
  else $error("header build flag or reserved bits wrong");

  // The header just sent belongs to frame start_tally_q - 1.
  verdict_t sent_verdict;

  assign sent_verdict = verdict_history_q[HISTORY_W'(start_tally_q-1'b1)];

  a_header_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_regs_frame |-> out_header.bc == sent_verdict.xing.bc &&
      out_header.orbit_start == sent_verdict.xing.orbit_start &&
      out_header.epoch == sent_verdict.xing.epoch && out_header.empty == sent_verdict.empty &&
      out_header.bad_mask == sent_verdict.bad_mask &&
      out_header.link_mask == sent_verdict.link_mask)
  else $error("header differs from the verdict of its crossing");

  a_header_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_regs_frame |-> out_header.jet_count <= 3'(JETS) &&
      (!out_header.empty || out_header.jet_count == '0))
  else $error("header jet count out of range");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // A crossing holds its entry from the clock after its verdict to the end of
  // its frame, HEADER_DELAY + FRAME_BEATS - 3 clocks, and crossings start 14
  // clocks apart. Back-to-back crossings therefore fill the store to
  // STORE_DEEPEST entries, fewer than OUT_ENTRIES in both builds.
  localparam int unsigned CROSSING_CLOCKS = RINGS;
  localparam int unsigned STORE_HELD_CLOCKS = HEADER_DELAY + FRAME_BEATS - 3;
  localparam int unsigned STORE_DEEPEST = (STORE_HELD_CLOCKS + CROSSING_CLOCKS - 1) / CROSSING_CLOCKS;

  tally_t store_depth;

  assign store_depth = verdict_tally_q - done_tally_q;

  cov_out_store_deepest :
  cover property (@(posedge clk) disable iff (!rst_n) store_depth == tally_t'(STORE_DEEPEST));

endmodule

bind pjt_out pjt_out_checker #(
    .TAG_BUILD(TAG_BUILD)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .frame_reference        (frame_reference),
    .link_out_verdict_valid (link_out_verdict_valid),
    .link_out_verdict       (link_out_verdict),
    .sort_out_valid_s16     (sort_out_valid_s16),
    .sort_out_xing_s16      (sort_out_top_s16.xing),
    .seed_out_veto_valid_s17(seed_out_veto_valid_s17),
    .tag_out_score_valid    (tag_out_score_valid),
    .out_valid              (out_valid),
    .out_data               (out_data),
    .out_regs_frame         (out_regs_frame),
    .out_regs_empty         (out_regs_empty),
    .frame_start            (frame_start),
    .frame_done             (frame_done),
    .seq_active_q           (seq_active_q),
    .load_beat              (load_beat)
);
