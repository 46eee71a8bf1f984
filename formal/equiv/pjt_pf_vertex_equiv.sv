// =============================================================================
// pjt_pf_vertex_equiv.sv : vertex unit against its mutant copy
// =============================================================================
`define SAME(name) (u_original.name == u_mutant.name)

module pjt_pf_vertex_equiv
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_TRACK = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input stream_ctl_t                 input_vertex_ctl_s3,
    input pf_track_t   [NUM_TRACK-1:0] input_vertex_track_s3,
    input pf_bank_t    [          1:0] regs_bank
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    stream_ctl_t               ctl;
    pf_track_t [NUM_TRACK-1:0] track;
    logic                      found;
    pf_vertex_t                vertex;
  } vertex_ports_t;

  vertex_ports_t original;
  vertex_ports_t mutant;

  pjt_pf_vertex #(
      .NUM_TRACK(NUM_TRACK)
  ) u_original (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .input_vertex_ctl_s3   (input_vertex_ctl_s3),
      .input_vertex_track_s3 (input_vertex_track_s3),
      .regs_bank             (regs_bank),
      .vertex_link_ctl_s15   (original.ctl),
      .vertex_link_track_s15 (original.track),
      .vertex_link_found_s19 (original.found),
      .vertex_link_vertex_s19(original.vertex)
  );

  pjt_pf_vertex_mutant #(
      .NUM_TRACK(NUM_TRACK)
  ) u_mutant (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .input_vertex_ctl_s3   (input_vertex_ctl_s3),
      .input_vertex_track_s3 (input_vertex_track_s3),
      .regs_bank             (regs_bank),
      .vertex_link_ctl_s15   (mutant.ctl),
      .vertex_link_track_s15 (mutant.track),
      .vertex_link_found_s19 (mutant.found),
      .vertex_link_vertex_s19(mutant.vertex)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) !initial_q || !rst_n);

  // ---------------------------------------------------------------------------
  // Track stream as the input unit sends it
  // ---------------------------------------------------------------------------
  // Runs of LINK_TRACKS entries with consecutive indices, first and last on
  // the end entries, broken only by a reset. Every unreset register of both
  // copies starts from the same contents.
  localparam int unsigned INDEX_LAST = LINK_TRACKS - 1;

  stream_ctl_t previous;

  assign previous = u_original.replay_ctl_q[0];

  always_comb begin
    if (rst_n) begin
      if (input_vertex_ctl_s3.valid) begin
        assume (input_vertex_ctl_s3.index <= INDEX_LAST);
        assume (input_vertex_ctl_s3.first == (input_vertex_ctl_s3.index == '0));
        assume (input_vertex_ctl_s3.last == (input_vertex_ctl_s3.index == INDEX_LAST));
      end
      if (previous.valid && !previous.last) begin
        assume (input_vertex_ctl_s3.valid);
        assume (input_vertex_ctl_s3.index == previous.index + 1'b1);
      end else begin
        assume (!input_vertex_ctl_s3.valid || input_vertex_ctl_s3.first);
      end
    end
    if (initial_q) begin
      assume (`SAME(hist_q));
      assume (`SAME(vertex_min_q));
      assume (`SAME(window_sum_s16));
      assume (`SAME(window_centre_s16));
      assume (`SAME(stage1_peak_s17));
      assume (`SAME(stage2_peak_s18));
      assume (`SAME(replay_track_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Reads of the vertex by the link unit
  // ---------------------------------------------------------------------------
  // The link takes the vertex with the fourth and fifth stages of its own
  // replay of the track stream, whose registers are reset.
  localparam int unsigned READ_STAGES = 5;

  stream_ctl_t [READ_STAGES:1] read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[READ_STAGES-1:1], original.ctl};
    end
  end

  // ---------------------------------------------------------------------------
  // Every output in every cycle, and the vertex whenever it is read
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!initial_q) begin
      assert (original.ctl == mutant.ctl);
      assert (original.track == mutant.track);
      assert (original.found == mutant.found);
      if (read_q[4].valid || read_q[5].valid) begin
        assert (original.vertex == mutant.vertex);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // Every register agrees in both copies, except the vertex before its first
  // load after a reset. A track entry of age a cycles since the input, at
  // index i, belongs to a run whose last entry has age a - 11 + i, and the
  // vertex of that run loads when the last entry has age 5.
  localparam int unsigned REPLAY_DEPTH = REPLAY_CYCLE - TRACK_STREAM_CYCLE;
  localparam int unsigned AGES = REPLAY_DEPTH + READ_STAGES;

  stream_ctl_t [AGES:1] aged;
  logic                 loaded_q;

  always_comb begin
    for (int unsigned age = 1; age <= REPLAY_DEPTH; age++) begin
      aged[age] = u_original.replay_ctl_q[age-1];
    end
    for (int unsigned age = REPLAY_DEPTH + 1; age <= AGES; age++) begin
      aged[age] = read_q[age-REPLAY_DEPTH];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (u_original.tree_valid_s18) begin
      loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (!initial_q) begin
      assert (`SAME(hist_q));
      assert (`SAME(vertex_min_q));
      assert (`SAME(sums_load_s15));
      assert (`SAME(tree_valid_s16));
      assert (`SAME(tree_valid_s17));
      assert (`SAME(tree_valid_s18));
      assert (`SAME(window_sum_s16));
      assert (`SAME(window_centre_s16));
      assert (`SAME(stage1_peak_s17));
      assert (`SAME(stage2_peak_s18));
      assert (`SAME(replay_ctl_q));
      assert (`SAME(replay_track_q));
      if (loaded_q) begin
        assert (original.vertex == mutant.vertex);
      end
      for (int age = 1; age <= AGES; age++) begin
        if (aged[age].valid) begin
          assert (aged[age].index <= INDEX_LAST);
          assert (aged[age].last == (aged[age].index == INDEX_LAST));
          if (age > 1 && !aged[age].last) begin
            assert (aged[age-1].valid && aged[age-1].index == aged[age].index + 1'b1);
          end
          if (age - int'(INDEX_LAST) + int'(aged[age].index) >= 5) begin
            assert (loaded_q);
          end
          if (age - int'(INDEX_LAST) + int'(aged[age].index) == 4) begin
            assert (u_original.tree_valid_s18);
          end
          if (age - int'(INDEX_LAST) + int'(aged[age].index) == 3) begin
            assert (u_original.tree_valid_s17);
          end
          if (age - int'(INDEX_LAST) + int'(aged[age].index) == 2) begin
            assert (u_original.tree_valid_s16);
          end
          if (age - int'(INDEX_LAST) + int'(aged[age].index) == 1) begin
            assert (u_original.sums_load_s15);
          end
        end
      end
    end
  end

endmodule
