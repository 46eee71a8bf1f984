// =============================================================================
// pjt_out.sv : output frame assembly at fixed latency
// =============================================================================
module pjt_out
  import pjt_pkg::*;
#(
    parameter bit TAG_BUILD = 1'b0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  ring_ctl_t                             link_ring_ctl_s3,
    input  logic                                  link_out_verdict_valid,
    input  verdict_t                              link_out_verdict,
    input  logic                                  sort_out_valid_s16,
    input  top_t                                  sort_out_top_s16,
    input  logic                                  seed_out_veto_valid_s17,
    input  logic      [    JETS-1:0]              seed_out_veto_s17,
    input  logic      [TAG_JETS-1:0]              tag_out_score_valid,
    input  logic      [TAG_JETS-1:0][SCORE_W-1:0] tag_out_score,
    output logic                                  out_valid,
    output logic      [  BEAT_W-1:0]              out_data,
    output logic                                  out_regs_frame,
    output logic                                  out_regs_empty
);

  localparam int unsigned HEADER_DELAY = TAG_BUILD ? HEADER_DELAY_TAG : HEADER_DELAY_CLUSTER;
  localparam int unsigned START_DELAY = HEADER_DELAY - 1;
  localparam int unsigned PTR_W = $clog2(OUT_ENTRIES);
  localparam int unsigned BEAT_INDEX_W = $clog2(FRAME_BEATS);
  localparam int unsigned BEAT_SLOTS = 1 << BEAT_INDEX_W;
  localparam int unsigned JET_COUNT_W = $clog2(JETS + 1);

  if (OUT_ENTRIES != (1 << PTR_W)) begin : g_bad_entries
    $error("pjt_out: the store size must be a power of two");
  end
  if (START_DELAY < 2) begin : g_bad_delay
    $error("pjt_out: header delay too short");
  end

  // ---------------------------------------------------------------------------
  // Frame start
  // ---------------------------------------------------------------------------
  // The header is loaded START_DELAY cycles after the last ring leaves the
  // elastic buffers, so it is on the pins HEADER_DELAY cycles after it.
  logic                   frame_reference;
  logic [START_DELAY-1:0] start_delay_q;
  logic                   frame_start;

  assign frame_reference = link_ring_ctl_s3.valid && link_ring_ctl_s3.last;
  assign frame_start     = start_delay_q[START_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q <= '0;
    end else begin
      start_delay_q <= {start_delay_q[START_DELAY-2:0], frame_reference};
    end
  end

  // ---------------------------------------------------------------------------
  // Beat sequence
  // ---------------------------------------------------------------------------
  logic                    seq_active_q;
  logic [BEAT_INDEX_W-1:0] seq_beat_q;
  logic                    frame_done;
  logic                    load_valid;
  logic [BEAT_INDEX_W-1:0] load_beat;

  assign frame_done = seq_active_q && seq_beat_q == BEAT_INDEX_W'(FRAME_BEATS - 1);
  assign load_valid = frame_start || seq_active_q;
  assign load_beat  = frame_start ? '0 : seq_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active_q <= 1'b0;
      seq_beat_q   <= '0;
    end else if (load_valid) begin
      seq_active_q <= !frame_done;
      seq_beat_q   <= load_beat + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Store pointers
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0] verdict_ptr_q;
  logic [PTR_W-1:0] top_ptr_q;
  logic [PTR_W-1:0] veto_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_ptr_q <= '0;
      top_ptr_q     <= '0;
      veto_ptr_q    <= '0;
      read_ptr_q    <= '0;
    end else begin
      if (link_out_verdict_valid) begin
        verdict_ptr_q <= verdict_ptr_q + 1'b1;
      end
      if (sort_out_valid_s16) begin
        top_ptr_q <= top_ptr_q + 1'b1;
      end
      if (seed_out_veto_valid_s17) begin
        veto_ptr_q <= veto_ptr_q + 1'b1;
      end
      if (frame_done) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing store
  // ---------------------------------------------------------------------------
  verdict_t            store_verdict_q[OUT_ENTRIES];
  jet_t     [JETS-1:0] store_jet_q    [OUT_ENTRIES];
  logic     [JETS-1:0] store_veto_q   [OUT_ENTRIES];

  always_ff @(posedge clk) begin
    if (link_out_verdict_valid) begin
      store_verdict_q[verdict_ptr_q] <= link_out_verdict;
    end
    if (sort_out_valid_s16) begin
      store_jet_q[top_ptr_q] <= sort_out_top_s16.jet;
    end
    if (seed_out_veto_valid_s17) begin
      store_veto_q[veto_ptr_q] <= seed_out_veto_s17;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry being sent
  // ---------------------------------------------------------------------------
  verdict_t                             view_verdict;
  jet_t     [    JETS-1:0]              view_jet;
  logic     [    JETS-1:0]              view_veto;
  logic     [TAG_JETS-1:0][SCORE_W-1:0] view_score;

  // The top six lands in the cycle the header is loaded, and the veto flags
  // in the cycle of the first jet beat, so both bypass the store.
  assign view_verdict = store_verdict_q[read_ptr_q];
  assign view_jet = (sort_out_valid_s16 && top_ptr_q == read_ptr_q) ?
      sort_out_top_s16.jet : store_jet_q[read_ptr_q];
  assign view_veto = (seed_out_veto_valid_s17 && veto_ptr_q == read_ptr_q) ?
      seed_out_veto_s17 : store_veto_q[read_ptr_q];

  // ---------------------------------------------------------------------------
  // Scores
  // ---------------------------------------------------------------------------
  if (TAG_BUILD) begin : g_score
    logic [TAG_JETS-1:0][  PTR_W-1:0] score_ptr_q;
    logic [TAG_JETS-1:0][SCORE_W-1:0] store_score_q[OUT_ENTRIES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        score_ptr_q <= '0;
      end else begin
        for (int unsigned j = 0; j < TAG_JETS; j++) begin
          if (tag_out_score_valid[j]) begin
            score_ptr_q[j] <= score_ptr_q[j] + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned j = 0; j < TAG_JETS; j++) begin
        if (tag_out_score_valid[j]) begin
          store_score_q[score_ptr_q[j]][j] <= tag_out_score[j];
        end
      end
    end

    assign view_score = store_score_q[read_ptr_q];
  end else begin : g_no_score
    logic unused_score;

    assign unused_score = ^{tag_out_score_valid, tag_out_score};
    assign view_score   = '0;
  end

  // ---------------------------------------------------------------------------
  // Beat contents
  // ---------------------------------------------------------------------------
  logic         [JET_COUNT_W-1:0]             jet_count;
  header_beat_t                               header;
  logic         [ BEAT_SLOTS-1:0][BEAT_W-1:0] beats;

  always_comb begin
    jet_count = '0;
    for (int unsigned i = 0; i < JETS; i++) begin
      jet_count = jet_count + JET_COUNT_W'(view_jet[i].valid);
    end
  end

  always_comb begin
    header             = '0;
    header.bc          = view_verdict.xing.bc;
    header.empty       = view_verdict.empty;
    header.orbit_start = view_verdict.xing.orbit_start;
    header.tag_build   = TAG_BUILD;
    header.epoch       = view_verdict.xing.epoch;
    header.bad_mask    = view_verdict.bad_mask;
    header.link_mask   = view_verdict.link_mask;
    header.jet_count   = view_verdict.empty ? '0 : jet_count;
  end

  // Slots past the last beat read as zero, so the select is fully defined.
  always_comb begin
    beats    = '0;
    beats[0] = header;
    for (int unsigned i = 0; i < JETS; i++) begin
      jet_beat_t beat;
      beat = '0;
      if (view_jet[i].valid && !view_verdict.empty) begin
        beat.valid = 1'b1;
        beat.eta   = view_jet[i].eta;
        beat.phi   = view_jet[i].phi;
        beat.et    = view_jet[i].et;
        beat.veto  = view_veto[i];
        if (i < TAG_JETS) begin
          beat.score = view_score[i];
        end
      end
      beats[i+1] = beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid      <= 1'b0;
      out_data       <= '0;
      out_regs_frame <= 1'b0;
      out_regs_empty <= 1'b0;
    end else begin
      out_valid      <= load_valid;
      out_regs_frame <= frame_start;
      out_regs_empty <= frame_start && view_verdict.empty;
      if (load_valid || out_valid) begin
        out_data <= load_valid ? beats[load_beat] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{
    link_ring_ctl_s3.first,
    link_ring_ctl_s3.ring,
    link_ring_ctl_s3.xing,
    sort_out_top_s16.xing
  };

endmodule
