// =============================================================================
// pjt_out_formal.sv : one frame per crossing at its fixed latency
// =============================================================================
module pjt_out_formal
  import pjt_pkg::*;
#(
    parameter bit TAG_BUILD = 1'b0
) (
    input logic                                  clk,
    // The reset also disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input ring_ctl_t                             link_ring_ctl_s3,
    input logic                                  link_out_verdict_valid,
    input verdict_t                              link_out_verdict,
    input logic                                  sort_out_valid_s16,
    input top_t                                  sort_out_top_s16,
    input logic                                  seed_out_veto_valid_s17,
    input logic      [    JETS-1:0]              seed_out_veto_s17,
    input logic      [TAG_JETS-1:0]              tag_out_score_valid,
    input logic      [TAG_JETS-1:0][SCORE_W-1:0] tag_out_score,
    input logic                                  track_pick
);

  // ---------------------------------------------------------------------------
  // Arrival windows
  // ---------------------------------------------------------------------------
  // Cycles are counted from s(b). The last ring is on the s3 stream at s(b) +
  // 14, and every age below is counted from that cycle.
  localparam int unsigned LAST_RING = RINGS - 1 + 3 - 2;
  localparam int unsigned SPACING = RINGS;
  localparam int unsigned VERDICT_LAST = 20 - LAST_RING;
  localparam int unsigned TOP_AGE = 27 - LAST_RING;
  localparam int unsigned VETO_AGE = 28 - LAST_RING;
  localparam int unsigned SCORE_FIRST = 28 - LAST_RING;
  localparam int unsigned SCORE_LAST = 51 - LAST_RING;
  localparam int unsigned HEADER_DELAY = TAG_BUILD ? HEADER_DELAY_TAG : HEADER_DELAY_CLUSTER;
  localparam int unsigned FRAME_END = HEADER_DELAY + FRAME_BEATS - 1;
  localparam int unsigned HISTORY = FRAME_END;
  localparam int unsigned AGE_W = $clog2(FRAME_END + 1);
  localparam int unsigned PENDING_W = 2;
  localparam int unsigned JET_COUNT_W = 3;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic              out_valid;
  logic [BEAT_W-1:0] out_data;
  logic              out_regs_frame;
  logic              out_regs_empty;

  pjt_out #(
      .TAG_BUILD(TAG_BUILD)
  ) u_out (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_ring_ctl_s3       (link_ring_ctl_s3),
      .link_out_verdict_valid (link_out_verdict_valid),
      .link_out_verdict       (link_out_verdict),
      .sort_out_valid_s16     (sort_out_valid_s16),
      .sort_out_top_s16       (sort_out_top_s16),
      .seed_out_veto_valid_s17(seed_out_veto_valid_s17),
      .seed_out_veto_s17      (seed_out_veto_s17),
      .tag_out_score_valid    (tag_out_score_valid),
      .tag_out_score          (tag_out_score),
      .out_valid              (out_valid),
      .out_data               (out_data),
      .out_regs_frame         (out_regs_frame),
      .out_regs_empty         (out_regs_empty)
  );

  // ---------------------------------------------------------------------------
  // Crossing history
  // ---------------------------------------------------------------------------
  // Bit a-1 of the history is set when a crossing's last ring was a cycles ago.
  logic                 last_ring;
  logic [HISTORY-1:0]   last_history_q;
  logic [HISTORY:0]     age_hit;
  xing_t                latest_xing_q;
  xing_t                latest_xing;

  assign last_ring = link_ring_ctl_s3.valid && link_ring_ctl_s3.last;
  assign age_hit   = {last_history_q, last_ring};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_history_q <= '0;
    end else begin
      last_history_q <= {last_history_q[HISTORY-2:0], last_ring};
    end
  end

  always_ff @(posedge clk) begin
    if (last_ring) begin
      latest_xing_q <= link_ring_ctl_s3.xing;
    end
  end

  assign latest_xing = last_ring ? link_ring_ctl_s3.xing : latest_xing_q;

  // ---------------------------------------------------------------------------
  // Verdict owed
  // ---------------------------------------------------------------------------
  logic verdict_owed_q;
  logic verdict_open;

  assign verdict_open = verdict_owed_q || last_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_owed_q <= 1'b0;
    end else begin
      verdict_owed_q <= verdict_open && !link_out_verdict_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Scores owed
  // ---------------------------------------------------------------------------
  // Score windows of consecutive crossings overlap, so each score port keeps
  // the number of crossings whose window is open and whose score is still
  // owed. Scores arrive in crossing order.
  logic                                score_opening;
  logic [TAG_JETS-1:0][PENDING_W-1:0] score_pending_q;
  logic [TAG_JETS-1:0][PENDING_W-1:0] score_owed;
  logic [TAG_JETS-1:0][PENDING_W-1:0] score_pending_next;
  logic [TAG_JETS-1:0][PENDING_W-1:0] score_younger;

  assign score_opening = age_hit[SCORE_FIRST];

  always_comb begin
    for (int unsigned j = 0; j < TAG_JETS; j++) begin
      score_owed[j]         = score_pending_q[j] + PENDING_W'(score_opening);
      score_pending_next[j] = score_owed[j] - PENDING_W'(tag_out_score_valid[j]);
      score_younger[j]      = '0;
      for (int unsigned age = SCORE_FIRST; age < SCORE_LAST + j; age++) begin
        score_younger[j] = score_younger[j] + PENDING_W'(age_hit[age]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_pending_q <= '0;
    end else begin
      score_pending_q <= score_pending_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  logic spacing_legal;
  logic verdict_legal;
  logic top_legal;
  logic veto_legal;
  logic score_legal;

  assign spacing_legal = !last_ring || last_history_q[SPACING-2:0] == '0;

  assign verdict_legal = (!link_out_verdict_valid || verdict_open) &&
      (!(age_hit[VERDICT_LAST] && verdict_owed_q) || link_out_verdict_valid) &&
      (!link_out_verdict_valid || link_out_verdict.xing == latest_xing);

  assign top_legal = sort_out_valid_s16 == age_hit[TOP_AGE] &&
      (!sort_out_valid_s16 || sort_out_top_s16.xing == latest_xing);

  assign veto_legal = seed_out_veto_valid_s17 == age_hit[VETO_AGE];

  always_comb begin
    score_legal = 1'b1;
    if (TAG_BUILD) begin
      for (int unsigned j = 0; j < TAG_JETS; j++) begin
        if (tag_out_score_valid[j] && score_owed[j] == '0) begin
          score_legal = 1'b0;
        end
        if (age_hit[SCORE_LAST+j] && score_pending_next[j] > score_younger[j]) begin
          score_legal = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked crossing
  // ---------------------------------------------------------------------------
  logic                                track_q;
  logic [AGE_W-1:0]                    track_age_q;
  logic                                track_start;
  logic                                track_live;
  logic [AGE_W-1:0]                    track_age;
  xing_t                               track_xing_q;
  // The header context comes from the ring stream, and the verdict's copy
  // of it is held equal by the input rules.
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t                            track_verdict_q;
  /* verilator lint_on UNUSEDSIGNAL */
  jet_t         [    JETS-1:0]         track_jet_q;
  logic         [    JETS-1:0]         track_veto_q;
  logic         [TAG_JETS-1:0][SCORE_W-1:0] track_score_q;
  logic                                track_verdict_seen_q;
  logic                                track_top_seen_q;
  logic                                track_veto_seen_q;
  logic         [TAG_JETS-1:0]         track_score_seen_q;
  logic         [TAG_JETS-1:0][PENDING_W-1:0] track_ahead_q;
  logic         [TAG_JETS-1:0]         track_score_take;
  logic         [TAG_JETS-1:0][PENDING_W-1:0] track_ahead_next;

  assign track_start = last_ring && track_pick && !track_q;
  assign track_live  = track_q || track_start;
  assign track_age   = track_q ? track_age_q : '0;

  // At its opening the tracked crossing waits behind every older score still
  // owed. The pulse that finds none ahead is its own.
  always_comb begin
    for (int unsigned j = 0; j < TAG_JETS; j++) begin
      logic [PENDING_W-1:0] ahead;
      ahead = (track_age == AGE_W'(SCORE_FIRST)) ? score_pending_q[j] : track_ahead_q[j];
      track_score_take[j] = track_live && track_age >= AGE_W'(SCORE_FIRST) &&
          !track_score_seen_q[j] && tag_out_score_valid[j] && ahead == '0;
      track_ahead_next[j] = (tag_out_score_valid[j] && ahead != '0) ? ahead - 1'b1 : ahead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q              <= 1'b0;
      track_age_q          <= '0;
      track_verdict_seen_q <= 1'b0;
      track_top_seen_q     <= 1'b0;
      track_veto_seen_q    <= 1'b0;
      track_score_seen_q   <= '0;
      track_ahead_q        <= '0;
    end else begin
      if (track_live) begin
        track_q     <= track_age != AGE_W'(FRAME_END);
        track_age_q <= track_age + 1'b1;
      end
      if (track_start) begin
        track_verdict_seen_q <= 1'b0;
        track_top_seen_q     <= 1'b0;
        track_veto_seen_q    <= 1'b0;
        track_score_seen_q   <= '0;
      end
      if (track_live && link_out_verdict_valid && track_age <= AGE_W'(VERDICT_LAST)) begin
        track_verdict_seen_q <= 1'b1;
      end
      if (track_live && sort_out_valid_s16 && track_age == AGE_W'(TOP_AGE)) begin
        track_top_seen_q <= 1'b1;
      end
      if (track_live && seed_out_veto_valid_s17 && track_age == AGE_W'(VETO_AGE)) begin
        track_veto_seen_q <= 1'b1;
      end
      for (int unsigned j = 0; j < TAG_JETS; j++) begin
        if (track_score_take[j]) begin
          track_score_seen_q[j] <= 1'b1;
        end
        if (track_live && track_age >= AGE_W'(SCORE_FIRST)) begin
          track_ahead_q[j] <= track_ahead_next[j];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      track_xing_q <= link_ring_ctl_s3.xing;
    end
    if (track_live && link_out_verdict_valid && track_age <= AGE_W'(VERDICT_LAST)) begin
      track_verdict_q <= link_out_verdict;
    end
    if (track_live && sort_out_valid_s16 && track_age == AGE_W'(TOP_AGE)) begin
      track_jet_q <= sort_out_top_s16.jet;
    end
    if (track_live && seed_out_veto_valid_s17 && track_age == AGE_W'(VETO_AGE)) begin
      track_veto_q <= seed_out_veto_s17;
    end
    for (int unsigned j = 0; j < TAG_JETS; j++) begin
      if (track_score_take[j]) begin
        track_score_q[j] <= tag_out_score[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected frame of the tracked crossing
  // ---------------------------------------------------------------------------
  header_beat_t                                    expect_header;
  logic         [FRAME_BEATS-1:0][BEAT_W-1:0]      expect_beat;
  logic         [JET_COUNT_W-1:0]                  expect_count;
  logic         [BEAT_W-1:0]                       expect_data;
  logic                                            track_in_frame;
  logic                                            track_pieces;

  always_comb begin
    expect_count = '0;
    for (int unsigned i = 0; i < JETS; i++) begin
      expect_count = expect_count + JET_COUNT_W'(track_jet_q[i].valid);
    end

    expect_header             = '0;
    expect_header.bc          = track_xing_q.bc;
    expect_header.empty       = track_verdict_q.empty;
    expect_header.orbit_start = track_xing_q.orbit_start;
    expect_header.tag_build   = TAG_BUILD;
    expect_header.epoch       = track_xing_q.epoch;
    expect_header.bad_mask    = track_verdict_q.bad_mask;
    expect_header.link_mask   = track_verdict_q.link_mask;
    expect_header.jet_count   = track_verdict_q.empty ? '0 : expect_count;

    expect_beat    = '0;
    expect_beat[0] = expect_header;
    for (int unsigned i = 0; i < JETS; i++) begin
      jet_beat_t beat;
      beat = '0;
      if (track_jet_q[i].valid && !track_verdict_q.empty) begin
        beat.valid = 1'b1;
        beat.eta   = track_jet_q[i].eta;
        beat.phi   = track_jet_q[i].phi;
        beat.et    = track_jet_q[i].et;
        beat.veto  = track_veto_q[i];
        if (TAG_BUILD && i < TAG_JETS) begin
          beat.score = track_score_q[i];
        end
      end
      expect_beat[i+1] = beat;
    end
  end

  assign track_in_frame = track_q && track_age_q >= AGE_W'(HEADER_DELAY);
  assign expect_data = expect_beat[track_age_q-AGE_W'(HEADER_DELAY)];
  // The header needs the verdict and the jet list, the jet beats also the
  // veto flags, and jet j+1 its score.
  always_comb begin
    track_pieces = track_verdict_seen_q && track_top_seen_q;
    if (track_age_q > AGE_W'(HEADER_DELAY) && !track_veto_seen_q) begin
      track_pieces = 1'b0;
    end
    for (int unsigned j = 0; j < TAG_JETS; j++) begin
      if (TAG_BUILD && track_age_q > AGE_W'(HEADER_DELAY + j) && !track_score_seen_q[j]) begin
        track_pieces = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame position of every crossing
  // ---------------------------------------------------------------------------
  logic         frame_due;
  logic         header_due;
  // Only the empty flag of the header is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  header_beat_t out_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign frame_due  = |age_hit[FRAME_END:HEADER_DELAY];
  assign header_due = age_hit[HEADER_DELAY];
  assign out_header = out_data;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // The proof starts from this value, and reset is held in that first cycle.
  /* verilator lint_off PROCASSINIT */
  logic initial_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  m_reset :
  assume property (@(posedge clk) rst_n == !initial_q);
  m_idle_in_reset :
  assume property (@(posedge clk) rst_n || !(link_ring_ctl_s3.valid || link_out_verdict_valid ||
                   sort_out_valid_s16 || seed_out_veto_valid_s17 || tag_out_score_valid != '0));
  m_spacing :
  assume property (@(posedge clk) !rst_n || spacing_legal);
  m_verdict :
  assume property (@(posedge clk) !rst_n || verdict_legal);
  m_top :
  assume property (@(posedge clk) !rst_n || top_legal);
  m_veto :
  assume property (@(posedge clk) !rst_n || veto_legal);
  m_score :
  assume property (@(posedge clk) !rst_n || score_legal);

  a_frame_beats :
  assert property (@(posedge clk) !rst_n || out_valid == frame_due);
  a_idle_zero :
  assert property (@(posedge clk) !rst_n || out_valid || out_data == '0);
  a_frame_pulse :
  assert property (@(posedge clk) !rst_n || out_regs_frame == header_due);
  a_empty_pulse :
  assert property (@(posedge clk) !rst_n ||
                   out_regs_empty == (header_due && out_header.empty));
  a_track_pieces :
  assert property (@(posedge clk) !rst_n || !track_in_frame || track_pieces);
  a_track_beat :
  assert property (@(posedge clk) !rst_n || !track_in_frame || out_data == expect_data);

  c_tracked_frame :
  cover property (@(posedge clk) rst_n && track_q && track_age_q == AGE_W'(FRAME_END) &&
                  !track_verdict_q.empty && track_jet_q[JETS-1].valid);
  c_back_to_back :
  cover property (@(posedge clk) rst_n && track_q && track_age_q == AGE_W'(FRAME_END) &&
                  age_hit[FRAME_END-SPACING]);
`else
  m_spacing :
  assume property (@(posedge clk) disable iff (!rst_n) spacing_legal);
  m_verdict :
  assume property (@(posedge clk) disable iff (!rst_n) verdict_legal);
  m_top :
  assume property (@(posedge clk) disable iff (!rst_n) top_legal);
  m_veto :
  assume property (@(posedge clk) disable iff (!rst_n) veto_legal);
  m_score :
  assume property (@(posedge clk) disable iff (!rst_n) score_legal);

  a_frame_beats :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == frame_due)
  else $error("frame beats off their crossing's latency");
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_data == '0)
  else $error("out_data not zero between frames");
  a_frame_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) out_regs_frame == header_due)
  else $error("frame pulse off the header");
  a_empty_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_regs_empty == (header_due && out_header.empty))
  else $error("empty pulse differs from the header");
  a_track_pieces :
  assert property (@(posedge clk) disable iff (!rst_n) track_in_frame |-> track_pieces)
  else $error("tracked crossing missed a piece");
  a_track_beat :
  assert property (@(posedge clk) disable iff (!rst_n) track_in_frame |-> out_data == expect_data)
  else $error("beat differs from the tracked crossing");
`endif

endmodule
