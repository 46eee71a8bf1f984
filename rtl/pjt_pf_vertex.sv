// =============================================================================
// pjt_pf_vertex.sv : primary vertex histogram and track replay
// =============================================================================
module pjt_pf_vertex
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  stream_ctl_t                 input_vertex_ctl_s3,
    input  pf_track_t   [NUM_TRACK-1:0] input_vertex_track_s3,
    // Only VERTEX_MIN of the banks is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pf_bank_t    [          1:0] regs_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    output stream_ctl_t                 vertex_link_ctl_s15,
    output pf_track_t   [NUM_TRACK-1:0] vertex_link_track_s15,
    output logic                        vertex_link_found_s19,
    output pf_vertex_t                  vertex_link_vertex_s19
);

  localparam int unsigned REPLAY_DEPTH = REPLAY_CYCLE - TRACK_STREAM_CYCLE;
  localparam int unsigned STAGE1_PEAKS = VERTEX_BINS / 4;
  localparam int unsigned STAGE2_PEAKS = STAGE1_PEAKS / 4;

  if (NUM_TRACK < 1 || NUM_TRACK > TRACK_MAX) begin : g_bad_track
    $error("pjt_pf_vertex: NUM_TRACK %0d is outside 1 to %0d", NUM_TRACK, TRACK_MAX);
  end
  if (STAGE2_PEAKS != 2 || VERTEX_CYCLE != REPLAY_CYCLE + 4) begin : g_bad_tree
    $error(
        "pjt_pf_vertex: compare tree does not fit cycles %0d to %0d", REPLAY_CYCLE, VERTEX_CYCLE
    );
  end

  typedef struct packed {
    logic [HIST_SUM_W-1:0]   sum;
    logic [HIST_W-1:0]       centre;
    logic [VERTEX_BIN_W-1:0] bin;
  } peak_t;

  // Equal sums go to the larger centre bin, so a peak in one bin is not
  // reported a bin low. Lower bins sit on the left of every node, so keeping
  // the left one on a full tie gives the lower bin.
  function automatic peak_t larger(peak_t left, peak_t right);
    return ({right.sum, right.centre} > {left.sum, left.centre}) ? right : left;
  endfunction

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------
  logic [  NUM_TRACK-1:0][VERTEX_BIN_W-1:0] track_bin;
  logic [VERTEX_BINS-1:0][      HIST_W-1:0] hist_q;
  logic [VERTEX_BINS-1:0][      HIST_W-1:0] hist_d;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      track_bin[t] = {
        ~input_vertex_track_s3[t].z0[Z0_W-1], input_vertex_track_s3[t].z0[Z0_W-2-:VERTEX_BIN_W-1]
      };
    end
  end

  // The track terms are summed as a balanced tree before the accumulate, so
  // four tracks on one bin cost two short adds and one wide one.
  always_comb begin
    for (int unsigned bin = 0; bin < VERTEX_BINS; bin++) begin
      logic [TRACK_MAX-1:0][HIST_W-1:0] term;
      logic [HIST_W-1:0] base;
      term = '0;
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        if (input_vertex_track_s3[t].present && track_bin[t] == VERTEX_BIN_W'(bin)) begin
          term[t] = HIST_W'(input_vertex_track_s3[t].vertex_pt);
        end
      end
      base = input_vertex_ctl_s3.first ? '0 : hist_q[bin];
      hist_d[bin] = base + ((term[0] + term[1]) + (term[2] + term[3]));
    end
  end

  always_ff @(posedge clk) begin
    if (input_vertex_ctl_s3.valid) begin
      hist_q <= hist_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing control
  // ---------------------------------------------------------------------------
  logic                  sums_load_s15;
  logic                  tree_valid_s16;
  logic                  tree_valid_s17;
  logic                  tree_valid_s18;
  logic [HIST_SUM_W-1:0] vertex_min_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_load_s15  <= 1'b0;
      tree_valid_s16 <= 1'b0;
      tree_valid_s17 <= 1'b0;
      tree_valid_s18 <= 1'b0;
    end else begin
      sums_load_s15  <= input_vertex_ctl_s3.valid && input_vertex_ctl_s3.last;
      tree_valid_s16 <= sums_load_s15;
      tree_valid_s17 <= tree_valid_s16;
      tree_valid_s18 <= tree_valid_s17;
    end
  end

  // Taken with the last track and held through the tree, which ends well
  // before the next crossing's last track.
  always_ff @(posedge clk) begin
    if (input_vertex_ctl_s3.valid && input_vertex_ctl_s3.last) begin
      vertex_min_q <= regs_bank[input_vertex_ctl_s3.xing.epoch].vertex_min;
    end
  end

  // ---------------------------------------------------------------------------
  // Three-bin sums
  // ---------------------------------------------------------------------------
  // The next crossing's first track lands in s + 17, so the sums must be
  // taken from the histogram in s + 15 and not read from it later.
  logic [VERTEX_BINS-1:0][HIST_SUM_W-1:0] window_sum;
  logic [VERTEX_BINS-1:0][HIST_SUM_W-1:0] window_sum_s16;
  logic [VERTEX_BINS-1:0][    HIST_W-1:0] window_centre_s16;

  always_comb begin
    for (int unsigned bin = 0; bin < VERTEX_BINS; bin++) begin
      logic [HIST_SUM_W-1:0] below;
      logic [HIST_SUM_W-1:0] above;
      below = (bin > 0) ? HIST_SUM_W'(hist_q[bin-1]) : '0;
      above = (bin + 1 < VERTEX_BINS) ? HIST_SUM_W'(hist_q[bin+1]) : '0;
      window_sum[bin] = below + HIST_SUM_W'(hist_q[bin]) + above;
    end
  end

  always_ff @(posedge clk) begin
    if (sums_load_s15) begin
      window_sum_s16    <= window_sum;
      window_centre_s16 <= hist_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Compare tree
  // ---------------------------------------------------------------------------
  peak_t [STAGE1_PEAKS-1:0] stage1_peak;
  peak_t [STAGE1_PEAKS-1:0] stage1_peak_s17;
  peak_t [STAGE2_PEAKS-1:0] stage2_peak;
  peak_t [STAGE2_PEAKS-1:0] stage2_peak_s18;

  // Levels one and two
  always_comb begin
    for (int unsigned node = 0; node < STAGE1_PEAKS; node++) begin
      peak_t [3:0] leaf;
      for (int unsigned lane = 0; lane < 4; lane++) begin
        leaf[lane].sum    = window_sum_s16[4*node+lane];
        leaf[lane].centre = window_centre_s16[4*node+lane];
        leaf[lane].bin    = VERTEX_BIN_W'(4 * node + lane);
      end
      stage1_peak[node] = larger(larger(leaf[0], leaf[1]), larger(leaf[2], leaf[3]));
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid_s16) begin
      stage1_peak_s17 <= stage1_peak;
    end
  end

  // Levels three and four
  always_comb begin
    for (int unsigned node = 0; node < STAGE2_PEAKS; node++) begin
      stage2_peak[node] = larger(
        larger(
          stage1_peak_s17[4*node], stage1_peak_s17[4*node+1]
        ),
        larger(
          stage1_peak_s17[4*node+2], stage1_peak_s17[4*node+3])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid_s17) begin
      stage2_peak_s18 <= stage2_peak;
    end
  end

  // Last level and threshold
  // Both sides are held against VERTEX_MIN beside the final compare, so the
  // threshold adds a select and not a second compare in series.
  logic       right_wins;
  logic       left_passes;
  logic       right_passes;
  pf_vertex_t vertex;

  assign right_wins   = {stage2_peak_s18[1].sum, stage2_peak_s18[1].centre} >
      {stage2_peak_s18[0].sum, stage2_peak_s18[0].centre};
  assign left_passes = stage2_peak_s18[0].sum >= vertex_min_q;
  assign right_passes = stage2_peak_s18[1].sum >= vertex_min_q;

  assign vertex.valid = right_wins ? right_passes : left_passes;
  assign vertex.bin = right_wins ? stage2_peak_s18[1].bin : stage2_peak_s18[0].bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vertex_link_found_s19  <= 1'b0;
      vertex_link_vertex_s19 <= '0;
    end else begin
      vertex_link_found_s19 <= tree_valid_s18;
      if (tree_valid_s18) begin
        vertex_link_vertex_s19 <= vertex;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Track replay
  // ---------------------------------------------------------------------------
  // Shift register, as a circular buffer would need the same flops plus a 12-way read mux
  stream_ctl_t [REPLAY_DEPTH-1:0] replay_ctl_q;
  pf_track_t   [   NUM_TRACK-1:0] replay_track_q[REPLAY_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_ctl_q <= '0;
    end else begin
      replay_ctl_q <= {replay_ctl_q[REPLAY_DEPTH-2:0], input_vertex_ctl_s3};
    end
  end

  // Each track stage loads only behind a valid entry, so the two idle cycles
  // of a crossing leave the tracks in place.
  always_ff @(posedge clk) begin
    if (input_vertex_ctl_s3.valid) begin
      replay_track_q[0] <= input_vertex_track_s3;
    end
    for (int unsigned stage = 1; stage < REPLAY_DEPTH; stage++) begin
      if (replay_ctl_q[stage-1].valid) begin
        replay_track_q[stage] <= replay_track_q[stage-1];
      end
    end
  end

  assign vertex_link_ctl_s15   = replay_ctl_q[REPLAY_DEPTH-1];
  assign vertex_link_track_s15 = replay_track_q[REPLAY_DEPTH-1];

endmodule
