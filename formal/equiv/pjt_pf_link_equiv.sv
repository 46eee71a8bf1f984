// =============================================================================
// pjt_pf_link_equiv.sv : link unit against its mutant copy
// =============================================================================
`define SAME(name) (u_original.name == u_mutant.name)

module pjt_pf_link_equiv
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input stream_ctl_t                 input_link_cluster_ctl_s8,
    input pf_cluster_t [ NUM_CALO-1:0] input_link_cluster_s8,
    input stream_ctl_t                 vertex_link_ctl_s15,
    input pf_track_t   [NUM_TRACK-1:0] vertex_link_track_s15,
    input logic                        vertex_link_found_s19,
    input pf_vertex_t                  vertex_link_vertex_s19,
    input pf_bank_t    [          1:0] regs_bank
);

  localparam int unsigned NUM_CLUSTERS = CALO_JETS * NUM_CALO;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    stream_ctl_t                   sort_ctl;
    pf_cand_t [NUM_TRACK-1:0]      sort_cand;
    pf_context_t                   sort_context;
    logic                          puppi_valid;
    xing_t                         puppi_xing;
    pf_finish_t [NUM_CLUSTERS-1:0] puppi_finish;
  } link_ports_t;

  link_ports_t original;
  link_ports_t mutant;

  pjt_pf_link #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_original (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .input_link_cluster_ctl_s8(input_link_cluster_ctl_s8),
      .input_link_cluster_s8    (input_link_cluster_s8),
      .vertex_link_ctl_s15      (vertex_link_ctl_s15),
      .vertex_link_track_s15    (vertex_link_track_s15),
      .vertex_link_found_s19    (vertex_link_found_s19),
      .vertex_link_vertex_s19   (vertex_link_vertex_s19),
      .regs_bank                (regs_bank),
      .link_sort_ctl_s21        (original.sort_ctl),
      .link_sort_cand_s21       (original.sort_cand),
      .link_sort_context_s21    (original.sort_context),
      .link_puppi_valid_s33     (original.puppi_valid),
      .link_puppi_xing_s33      (original.puppi_xing),
      .link_puppi_finish_s33    (original.puppi_finish)
  );

  pjt_pf_link_mutant #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_mutant (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .input_link_cluster_ctl_s8(input_link_cluster_ctl_s8),
      .input_link_cluster_s8    (input_link_cluster_s8),
      .vertex_link_ctl_s15      (vertex_link_ctl_s15),
      .vertex_link_track_s15    (vertex_link_track_s15),
      .vertex_link_found_s19    (vertex_link_found_s19),
      .vertex_link_vertex_s19   (vertex_link_vertex_s19),
      .regs_bank                (regs_bank),
      .link_sort_ctl_s21        (mutant.sort_ctl),
      .link_sort_cand_s21       (mutant.sort_cand),
      .link_sort_context_s21    (mutant.sort_context),
      .link_puppi_valid_s33     (mutant.puppi_valid),
      .link_puppi_xing_s33      (mutant.puppi_xing),
      .link_puppi_finish_s33    (mutant.puppi_finish)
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
  // Track stream as the vertex unit sends it
  // ---------------------------------------------------------------------------
  // An entry that is not the first of its crossing follows one that is not
  // the last, in the cycle before, so a run is broken only by a reset.
  localparam int unsigned REPLAY_STAGES = CHARGED_CYCLE - REPLAY_CYCLE;

  stream_ctl_t previous;
  stream_ctl_t sort_previous_q;

  assign previous = u_original.replay_ctl[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_previous_q <= '0;
    end else begin
      sort_previous_q <= original.sort_ctl;
    end
  end

  always_comb begin
    if (rst_n && vertex_link_ctl_s15.valid && !vertex_link_ctl_s15.first) begin
      assume (previous.valid && !previous.last);
    end
  end

  // ---------------------------------------------------------------------------
  // Every output in every cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!initial_q) begin
      assert (original == mutant);
    end
  end

  // ---------------------------------------------------------------------------
  // Inductive strengthening
  // ---------------------------------------------------------------------------
  // Every register agrees in both copies, and the accumulators whenever the
  // entry before the current one was not the last of its crossing. Both
  // copies start from the same contents of their unreset registers.
  localparam int unsigned UNIT_REGS = 27;
  localparam int unsigned PAIR_REGS = 11;

  logic [UNIT_REGS-1:0] unit_same;
  logic [NUM_TRACK-1:0][NUM_CLUSTERS-1:0] pair_same;
  logic same_state;
  logic same_sums;

  assign unit_same[0]  = `SAME(staging_q);
  assign unit_same[1]  = `SAME(staging_xing_q);
  assign unit_same[2]  = `SAME(staging_done_q);
  assign unit_same[3]  = `SAME(cluster_q);
  assign unit_same[4]  = `SAME(cluster_xing_q);
  assign unit_same[5]  = `SAME(replay_ctl);
  assign unit_same[6]  = `SAME(replay_track);
  assign unit_same[7]  = `SAME(puppi_pt_s16);
  assign unit_same[8]  = `SAME(square_s17);
  assign unit_same[9]  = `SAME(square_s18);
  assign unit_same[10] = `SAME(group_best_s18);
  assign unit_same[11] = `SAME(track_link_s19);
  assign unit_same[12] = `SAME(track_link_s20);
  assign unit_same[13] = `SAME(track_hit_s20);
  assign unit_same[14] = `SAME(from_vertex_s20);
  assign unit_same[15] = `SAME(puppi_gate_s20);
  assign unit_same[16] = `SAME(track_pair_s21);
  assign unit_same[17] = `SAME(puppi_pair_s21);
  assign unit_same[18] = `SAME(link_sort_cand_s21);
  assign unit_same[19] = `SAME(pileup_count_q);
  assign unit_same[20] = `SAME(link_sort_context_s21);
  assign unit_same[21] = `SAME(finish_cluster_q);
  assign unit_same[22] = `SAME(finish_cluster_xing_q);
  assign unit_same[23] = `SAME(finish_track_sum_q);
  assign unit_same[24] = `SAME(finish_puppi_sum_q);
  assign unit_same[25] = `SAME(link_puppi_xing_s33);
  assign unit_same[26] = `SAME(link_puppi_valid_s33);

  for (genvar t = 0; t < NUM_TRACK; t++) begin : g_track
    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      logic [PAIR_REGS-1:0] same;

      assign same[0] = `SAME(g_track[t].g_cluster[c].u_pair.counts_s16);
      assign same[1] = `SAME(g_track[t].g_cluster[c].u_pair.deta_s16);
      assign same[2] = `SAME(g_track[t].g_cluster[c].u_pair.dphi_s16);
      assign same[3] = `SAME(g_track[t].g_cluster[c].u_pair.pair_link_dr2_s17);
      assign same[4] = `SAME(g_track[t].g_cluster[c].u_pair.pair_link_ok_s17);
      assign same[5] = `SAME(g_track[t].g_cluster[c].u_pair.puppi_ok_s17);
      assign same[6] = `SAME(g_track[t].g_cluster[c].u_pair.below_min_s17);
      assign same[7] = `SAME(g_track[t].g_cluster[c].u_pair.recip_s18);
      assign same[8] = `SAME(g_track[t].g_cluster[c].u_pair.partial_low_s19);
      assign same[9] = `SAME(g_track[t].g_cluster[c].u_pair.partial_high_s19);
      assign same[10] = `SAME(g_track[t].g_cluster[c].u_pair.pair_link_term_s20);
      assign pair_same[t][c] = &same;
    end
  end

  assign same_state = &unit_same && &pair_same;
  assign same_sums  = `SAME(track_acc_q) && `SAME(puppi_acc_q);

  always_comb begin
    if (initial_q) begin
      assume (same_state);
      assume (same_sums);
    end else begin
      assert (same_state);
      if (sort_previous_q.valid && !sort_previous_q.last) begin
        assert (same_sums);
      end
      for (int unsigned stage = 1; stage < REPLAY_STAGES; stage++) begin
        if (u_original.replay_ctl[stage].valid && !u_original.replay_ctl[stage].first) begin
          assert (u_original.replay_ctl[stage+1].valid && !u_original.replay_ctl[stage+1].last);
        end
      end
      if (original.sort_ctl.valid && !original.sort_ctl.first) begin
        assert (sort_previous_q.valid && !sort_previous_q.last);
      end
    end
  end

endmodule
