// =============================================================================
// pjt_pf_vertex_checker.sv : assertions on the vertex finder and replay
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_pf_vertex_checker
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_TRACK = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input stream_ctl_t                 input_vertex_ctl_s3,
    input pf_track_t   [NUM_TRACK-1:0] input_vertex_track_s3,
    input pf_bank_t    [          1:0] regs_bank,
    input stream_ctl_t                 vertex_link_ctl_s15,
    input pf_track_t   [NUM_TRACK-1:0] vertex_link_track_s15,
    input logic                        vertex_link_found_s19,
    input pf_vertex_t                  vertex_link_vertex_s19
);

  localparam int unsigned REPLAY_DELAY = REPLAY_CYCLE - TRACK_STREAM_CYCLE;
  localparam int unsigned FOUND_DELAY = VERTEX_CYCLE - TRACK_STREAM_CYCLE;
  localparam int unsigned RESULT_DELAY = FOUND_DELAY - LINK_TRACKS + 1;
  localparam int unsigned IDLE_CLOCKS = PF_CROSSING_CLOCKS - LINK_TRACKS;
  localparam int unsigned AGE_W = $clog2(REPLAY_DELAY + 1);

  // ---------------------------------------------------------------------------
  // Reference histogram and peak
  // ---------------------------------------------------------------------------
  typedef longint bins_t[VERTEX_BINS];

  bins_t      hist_q;
  logic       stream_last;
  pf_vertex_t expected_q;
  logic       expected_tie_q;
  logic       seen_found_q;

  assign stream_last = input_vertex_ctl_s3.valid && input_vertex_ctl_s3.last;

  // The reference is kept in clocked code, so nothing relies on the
  // sensitivity of a combinational block to an unpacked array.
  always_ff @(posedge clk) begin
    if (input_vertex_ctl_s3.valid) begin
      bins_t                     hist;
      longint                    peak_sum;
      longint                    peak_centre;
      logic   [VERTEX_BIN_W-1:0] peak_bin;
      int                        peak_count;
      longint                    vertex_min;

      for (int unsigned bin = 0; bin < VERTEX_BINS; bin++) begin
        hist[bin] = input_vertex_ctl_s3.first ? 0 : hist_q[bin];
      end
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        if (input_vertex_track_s3[t].present) begin
          int z0;
          z0 = int'($signed(input_vertex_track_s3[t].z0)) + (1 << (Z0_W - 1));
          hist[z0>>VERTEX_BIN_SHIFT] += longint'(input_vertex_track_s3[t].vertex_pt);
        end
      end
      hist_q <= hist;

      peak_sum    = -1;
      peak_centre = -1;
      peak_bin    = '0;
      peak_count = 0;
      for (int bin = 0; bin < int'(VERTEX_BINS); bin++) begin
        longint window;
        window = hist[bin];
        if (bin > 0) begin
          window += hist[bin-1];
        end
        if (bin + 1 < int'(VERTEX_BINS)) begin
          window += hist[bin+1];
        end
        if (window > peak_sum || (window == peak_sum && hist[bin] > peak_centre)) begin
          peak_count  = (window == peak_sum) ? peak_count + 1 : 1;
          peak_sum    = window;
          peak_centre = hist[bin];
          peak_bin    = VERTEX_BIN_W'(bin);
        end else if (window == peak_sum) begin
          peak_count++;
        end
      end

      vertex_min = longint'(regs_bank[input_vertex_ctl_s3.xing.epoch].vertex_min);
      if (input_vertex_ctl_s3.last) begin
        expected_q.valid <= peak_sum >= vertex_min;
        expected_q.bin   <= peak_bin;
        expected_tie_q   <= peak_count > 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Track stream
  // ---------------------------------------------------------------------------
  logic        [      AGE_W-1:0] age_q;
  logic        [FOUND_DELAY-1:0] first_history_q;
  stream_ctl_t                   ctl_history_q   [REPLAY_DELAY];
  pf_track_t   [  NUM_TRACK-1:0] track_history_q [REPLAY_DELAY];
  logic                          in_crossing_q;
  logic                          absent_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q         <= '0;
      in_crossing_q <= 1'b0;
      seen_found_q  <= 1'b0;
    end else begin
      if (age_q < AGE_W'(REPLAY_DELAY)) begin
        age_q <= age_q + 1'b1;
      end
      if (input_vertex_ctl_s3.valid) begin
        in_crossing_q <= !input_vertex_ctl_s3.last;
      end
      seen_found_q <= seen_found_q || vertex_link_found_s19;
      first_history_q <= {
        first_history_q[FOUND_DELAY-2:0], input_vertex_ctl_s3.valid && input_vertex_ctl_s3.first
      };
    end
  end

  always_ff @(posedge clk) begin
    ctl_history_q[0]   <= input_vertex_ctl_s3;
    track_history_q[0] <= input_vertex_track_s3;
    for (int unsigned age = 1; age < REPLAY_DELAY; age++) begin
      ctl_history_q[age]   <= ctl_history_q[age-1];
      track_history_q[age] <= track_history_q[age-1];
    end
  end

  always_comb begin
    absent_zero = 1'b1;
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      if (!input_vertex_track_s3[t].present && input_vertex_track_s3[t] != '0) begin
        absent_zero = 1'b0;
      end
    end
  end

  a_absent_zero :
  assert property (@(posedge clk) disable iff (!rst_n) input_vertex_ctl_s3.valid |-> absent_zero)
  else $error("absent track is not all zero");

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_vertex_ctl_s3.valid |-> input_vertex_ctl_s3.first == !in_crossing_q)
  else $error("first flag off the first track of a crossing");

  a_twelve_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_vertex_ctl_s3.valid && input_vertex_ctl_s3.first |->
      input_vertex_ctl_s3.index == 0 ##1
      (input_vertex_ctl_s3.valid && !input_vertex_ctl_s3.last) [* LINK_TRACKS - 2] ##1
      (input_vertex_ctl_s3.valid && input_vertex_ctl_s3.last))
  else $error("crossing is not twelve consecutive tracks");

  a_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_vertex_ctl_s3.valid && !input_vertex_ctl_s3.last |=>
      input_vertex_ctl_s3.index == $past(
      input_vertex_ctl_s3.index
  ) + 1'b1)
  else $error("track index does not step by one");

  a_idle_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_last |=> !input_vertex_ctl_s3.valid [* IDLE_CLOCKS])
  else $error("next crossing starts fewer than %0d clocks after the last", PF_CROSSING_CLOCKS);

  a_xing_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_vertex_ctl_s3.valid && !input_vertex_ctl_s3.first |-> $stable(
      input_vertex_ctl_s3.xing
  ))
  else $error("crossing context changes between tracks");

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  a_replay_ctl :
  assert property (@(posedge clk) disable iff (!rst_n)
    age_q == AGE_W'(REPLAY_DELAY) |-> vertex_link_ctl_s15 == ctl_history_q[REPLAY_DELAY-1])
  else $error("replayed control differs from the stream %0d clocks earlier", REPLAY_DELAY);

  a_replay_track :
  assert property (@(posedge clk) disable iff (!rst_n)
    age_q == AGE_W'(REPLAY_DELAY) && vertex_link_ctl_s15.valid |-> vertex_link_track_s15 == track_history_q[REPLAY_DELAY-1])
  else $error("replayed tracks differ from the stream %0d clocks earlier", REPLAY_DELAY);

  // ---------------------------------------------------------------------------
  // Vertex
  // ---------------------------------------------------------------------------
  a_found_follows_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_vertex_ctl_s3.valid && input_vertex_ctl_s3.first |-> ##FOUND_DELAY vertex_link_found_s19)
  else $error("no vertex %0d clocks after the first track", FOUND_DELAY);

  a_found_has_first :
  assert property (@(posedge clk) disable iff (!rst_n) vertex_link_found_s19 |-> first_history_q[FOUND_DELAY-1])
  else $error("vertex without a crossing");

  a_one_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    vertex_link_found_s19 |=> !vertex_link_found_s19 [* PF_CROSSING_CLOCKS - 1])
  else $error("two vertices within one crossing");

  a_vertex_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_last |-> ##RESULT_DELAY vertex_link_vertex_s19 == expected_q)
  else $error("vertex differs from the histogram of the crossing");

  a_vertex_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen_found_q && !vertex_link_found_s19 |-> $stable(
      vertex_link_vertex_s19
  ))
  else $error("vertex changes between pulses");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
    vertex_link_found_s19 && vertex_link_vertex_s19.valid && expected_tie_q);

  cov_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
    vertex_link_found_s19 && !vertex_link_vertex_s19.valid);

  cov_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    vertex_link_found_s19 ##PF_CROSSING_CLOCKS vertex_link_found_s19);

endmodule

bind pjt_pf_vertex pjt_pf_vertex_checker #(
    .NUM_TRACK(NUM_TRACK)
) u_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .input_vertex_ctl_s3   (input_vertex_ctl_s3),
    .input_vertex_track_s3 (input_vertex_track_s3),
    .regs_bank             (regs_bank),
    .vertex_link_ctl_s15   (vertex_link_ctl_s15),
    .vertex_link_track_s15 (vertex_link_track_s15),
    .vertex_link_found_s19 (vertex_link_found_s19),
    .vertex_link_vertex_s19(vertex_link_vertex_s19)
);
