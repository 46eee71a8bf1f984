// =============================================================================
// pjt_pf_link.sv : track to cluster link, sums and charged candidates
// =============================================================================
module pjt_pf_link
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  stream_ctl_t                          input_link_cluster_ctl_s8,
    input  pf_cluster_t [          NUM_CALO-1:0] input_link_cluster_s8,
    input  stream_ctl_t                          vertex_link_ctl_s15,
    // The vertex pT is the histogram's and is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pf_track_t   [         NUM_TRACK-1:0] vertex_link_track_s15,
    /* verilator lint_on UNUSEDSIGNAL */
    // The pulse only times the checker, because the vertex holds through the
    // whole replay of its crossing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                 vertex_link_found_s19,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pf_vertex_t                           vertex_link_vertex_s19,
    // Only the link limits, the caps and DZ_MAX of the banks are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pf_bank_t    [                   1:0] regs_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    output stream_ctl_t                          link_sort_ctl_s21,
    output pf_cand_t    [         NUM_TRACK-1:0] link_sort_cand_s21,
    output pf_context_t                          link_sort_context_s21,
    output logic                                 link_puppi_valid_s33,
    output xing_t                                link_puppi_xing_s33,
    output pf_finish_t  [CALO_JETS*NUM_CALO-1:0] link_puppi_finish_s33
);

  localparam int unsigned NUM_CLUSTERS = CALO_JETS * NUM_CALO;
  localparam int unsigned JET_INDEX_W = 3;
  localparam int unsigned REPLAY_STAGES = CHARGED_CYCLE - REPLAY_CYCLE;
  localparam int unsigned TRACK_STAGES = REPLAY_STAGES - 1;
  localparam int unsigned TRACK_PAIRS = (NUM_TRACK + 1) / 2;
  localparam int unsigned TRACK_PAIR_W = PT_W + 1;
  localparam int unsigned PUPPI_PAIR_W = PUPPI_TERM_W + 1;
  localparam int unsigned CROSSING_TERMS_W = $clog2(LINK_TRACKS * TRACK_MAX);
  localparam int unsigned TRACK_ACC_W = PT_W + CROSSING_TERMS_W;
  localparam int unsigned PUPPI_ACC_W = PUPPI_TERM_W + CROSSING_TERMS_W;
  localparam int unsigned PILEUP_ADD_W = TRACK_INDEX_W + 1;
  localparam int unsigned KEY_W = 1 + DR2_W;

  if (NUM_CALO < 1 || NUM_CALO > CALO_MAX) begin : g_bad_calo
    $error("pjt_pf_link: NUM_CALO %0d is outside 1 to %0d", NUM_CALO, CALO_MAX);
  end
  if (NUM_TRACK < 1 || NUM_TRACK > TRACK_MAX) begin : g_bad_track
    $error("pjt_pf_link: NUM_TRACK %0d is outside 1 to %0d", NUM_TRACK, TRACK_MAX);
  end
  if (REPLAY_STAGES != 6 || VERTEX_CYCLE != REPLAY_CYCLE + 4) begin : g_bad_schedule
    $error("pjt_pf_link: pipeline does not fit cycles %0d to %0d", REPLAY_CYCLE, CHARGED_CYCLE);
  end

  typedef struct packed {
    logic                  present;
    logic [PT_W-1:0]       pt;
    logic [ETA_FINE_W-1:0] eta;
    logic [PHI_FINE_W-1:0] phi;
    logic [Z0_W-1:0]       z0;
    logic                  charge;
  } track_fields_t;

  // Best cluster of one calorimeter input for one track
  typedef struct packed {
    logic                   ok;
    logic [DR2_W-1:0]       dr2;
    logic [JET_INDEX_W-1:0] jet;
  } group_best_t;

  typedef struct packed {
    logic                       linked;
    logic [CLUSTER_INDEX_W-1:0] cluster;
  } track_link_t;

  // Ties go to the lower position, so the earlier key wins when equal.
  function automatic logic first_wins(logic [KEY_W-1:0] first, logic [KEY_W-1:0] second);
    return first <= second;
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster staging
  // ---------------------------------------------------------------------------
  pf_cluster_t [NUM_CLUSTERS-1:0] staging_q;
  xing_t                          staging_xing_q;
  logic                           staging_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_CALO; p++) begin
        for (int unsigned j = 0; j < CALO_JETS; j++) begin
          if (input_link_cluster_ctl_s8.valid &&
              input_link_cluster_ctl_s8.index == TRACK_SLOT_INDEX_W'(j)) begin
            staging_q[CALO_JETS*p+j] <= input_link_cluster_s8[p];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (input_link_cluster_ctl_s8.valid && input_link_cluster_ctl_s8.first) begin
      staging_xing_q <= input_link_cluster_ctl_s8.xing;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_done_q <= 1'b0;
    end else begin
      staging_done_q <= input_link_cluster_ctl_s8.valid && input_link_cluster_ctl_s8.last;
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster registers
  // ---------------------------------------------------------------------------
  // Loaded in s + 14 from the staging's last load, and held while the replay
  // reads them. The next crossing's staging loads overlap that hold.
  pf_cluster_t [NUM_CLUSTERS-1:0] cluster_q;
  xing_t                          cluster_xing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cluster_q <= '0;
    end else if (staging_done_q) begin
      cluster_q <= staging_q;
    end
  end

  always_ff @(posedge clk) begin
    if (staging_done_q) begin
      cluster_xing_q <= staging_xing_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay control and track fields
  // ---------------------------------------------------------------------------
  // replay_ctl[n] and replay_track[n] carry track k in cycle s + 15 + n + k.
  stream_ctl_t   [REPLAY_STAGES:0]                replay_ctl;
  track_fields_t [ TRACK_STAGES:0][NUM_TRACK-1:0] replay_track;

  assign replay_ctl[0] = vertex_link_ctl_s15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_ctl[REPLAY_STAGES:1] <= '0;
    end else begin
      replay_ctl[REPLAY_STAGES:1] <= replay_ctl[REPLAY_STAGES-1:0];
    end
  end

  // Stage 0 is driven by continuous assignments, as replay_ctl[0] is, so that
  // the registered stages of the same array take non-blocking ones only.
  for (genvar t = 0; t < NUM_TRACK; t++) begin : g_replay_fields
    assign replay_track[0][t].present = vertex_link_track_s15[t].present;
    assign replay_track[0][t].pt      = vertex_link_track_s15[t].pt;
    assign replay_track[0][t].eta     = vertex_link_track_s15[t].eta;
    assign replay_track[0][t].phi     = vertex_link_track_s15[t].phi;
    assign replay_track[0][t].z0      = vertex_link_track_s15[t].z0;
    assign replay_track[0][t].charge  = vertex_link_track_s15[t].charge;
  end

  for (genvar stage = 1; stage <= TRACK_STAGES; stage++) begin : g_track_stage
    always_ff @(posedge clk) begin
      if (replay_ctl[stage-1].valid) begin
        replay_track[stage] <= replay_track[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capped pT and its square
  // ---------------------------------------------------------------------------
  logic [ NUM_TRACK-1:0][    PUPPI_PT_W-1:0] puppi_pt_s16;
  logic [ NUM_TRACK-1:0][PUPPI_SQUARE_W-1:0] square_s17;
  logic [ NUM_TRACK-1:0][PUPPI_SQUARE_W-1:0] square_s18;
  logic [PUPPI_PT_W-1:0]                     puppi_pt_cap;

  assign puppi_pt_cap = regs_bank[replay_ctl[0].xing.epoch].puppi_pt_cap;

  always_ff @(posedge clk) begin
    if (replay_ctl[0].valid) begin
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        puppi_pt_s16[t] <= (replay_track[0][t].pt > PT_W'(puppi_pt_cap)) ?
            puppi_pt_cap : PUPPI_PT_W'(replay_track[0][t].pt);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replay_ctl[1].valid) begin
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        square_s17[t] <= puppi_pt_s16[t] * puppi_pt_s16[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replay_ctl[2].valid) begin
      square_s18 <= square_s17;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair units
  // ---------------------------------------------------------------------------
  logic [NUM_TRACK-1:0][NUM_CLUSTERS-1:0]                   pair_ok_s17;
  logic [NUM_TRACK-1:0][NUM_CLUSTERS-1:0][       DR2_W-1:0] pair_dr2_s17;
  logic [NUM_TRACK-1:0][NUM_CLUSTERS-1:0][PUPPI_TERM_W-1:0] pair_term_s20;

  for (genvar t = 0; t < NUM_TRACK; t++) begin : g_track
    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      pjt_pf_link_pair u_pair (
          .clk                        (clk),
          .link_pair_load_s15         (replay_ctl[0].valid),
          .link_pair_load_s16         (replay_ctl[1].valid),
          .link_pair_load_s17         (replay_ctl[2].valid),
          .link_pair_load_s18         (replay_ctl[3].valid),
          .link_pair_load_s19         (replay_ctl[4].valid),
          .link_pair_track_present_s15(replay_track[0][t].present),
          .link_pair_track_eta_s15    (replay_track[0][t].eta),
          .link_pair_track_phi_s15    (replay_track[0][t].phi),
          .link_pair_cluster_present  (cluster_q[c].present),
          .link_pair_cluster_eta      (cluster_q[c].eta),
          .link_pair_cluster_phi      (cluster_q[c].phi),
          .link_pair_dr2_link_s16     (regs_bank[replay_ctl[1].xing.epoch].dr2_link),
          .link_pair_dr2_puppi_s16    (regs_bank[replay_ctl[1].xing.epoch].dr2_puppi),
          .link_pair_dr2_min_s16      (regs_bank[replay_ctl[1].xing.epoch].dr2_min),
          .link_pair_dr2_min_s17      (regs_bank[replay_ctl[2].xing.epoch].dr2_min),
          .link_pair_square_s18       (square_s18[t]),
          .pair_link_ok_s17           (pair_ok_s17[t][c]),
          .pair_link_dr2_s17          (pair_dr2_s17[t][c]),
          .pair_link_term_s20         (pair_term_s20[t][c])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Link compare, best of each input
  // ---------------------------------------------------------------------------
  // Every cluster of an input is compared with every other one, and the one
  // that wins all its compares is taken, to keep a single compare level.
  group_best_t [NUM_TRACK-1:0][NUM_CALO-1:0] group_best;
  group_best_t [NUM_TRACK-1:0][NUM_CALO-1:0] group_best_s18;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      for (int unsigned p = 0; p < NUM_CALO; p++) begin
        logic [CALO_JETS-1:0]            wins;
        logic [CALO_JETS-1:0][KEY_W-1:0] key;
        for (int unsigned j = 0; j < CALO_JETS; j++) begin
          key[j] = {!pair_ok_s17[t][CALO_JETS*p+j], pair_dr2_s17[t][CALO_JETS*p+j]};
        end
        wins = '1;
        for (int unsigned i = 0; i < CALO_JETS; i++) begin
          for (int unsigned j = i + 1; j < CALO_JETS; j++) begin
            if (first_wins(key[i], key[j])) begin
              wins[j] = 1'b0;
            end else begin
              wins[i] = 1'b0;
            end
          end
        end
        group_best[t][p] = '0;
        for (int unsigned j = 0; j < CALO_JETS; j++) begin
          if (wins[j]) begin
            group_best[t][p].ok  = !key[j][KEY_W-1];
            group_best[t][p].dr2 = key[j][DR2_W-1:0];
            group_best[t][p].jet = JET_INDEX_W'(j);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replay_ctl[2].valid) begin
      group_best_s18 <= group_best;
    end
  end

  // ---------------------------------------------------------------------------
  // Link compare, best of the inputs
  // ---------------------------------------------------------------------------
  track_link_t [NUM_TRACK-1:0]                   track_link;
  track_link_t [NUM_TRACK-1:0]                   track_link_s19;
  track_link_t [NUM_TRACK-1:0]                   track_link_s20;
  logic        [NUM_TRACK-1:0][NUM_CLUSTERS-1:0] track_hit_s20;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      logic [NUM_CALO-1:0] wins;
      wins = '1;
      for (int unsigned i = 0; i < NUM_CALO; i++) begin
        for (int unsigned j = i + 1; j < NUM_CALO; j++) begin
          if (first_wins(
                  {
                    !group_best_s18[t][i].ok, group_best_s18[t][i].dr2
                  },
                  {
                    !group_best_s18[t][j].ok, group_best_s18[t][j].dr2
                  }
              )) begin
            wins[j] = 1'b0;
          end else begin
            wins[i] = 1'b0;
          end
        end
      end
      track_link[t] = '0;
      for (int unsigned p = 0; p < NUM_CALO; p++) begin
        if (wins[p]) begin
          track_link[t].linked = group_best_s18[t][p].ok;
          track_link[t].cluster = CLUSTER_INDEX_W'(CALO_JETS * p) +
              CLUSTER_INDEX_W'(group_best_s18[t][p].jet);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replay_ctl[3].valid) begin
      track_link_s19 <= track_link;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_ctl[4].valid) begin
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        track_link_s20[t].linked  <= track_link_s19[t].linked;
        track_link_s20[t].cluster <= track_link_s19[t].linked ? track_link_s19[t].cluster : '0;
        for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
          track_hit_s20[t][c] <= track_link_s19[t].linked &&
              track_link_s19[t].cluster == CLUSTER_INDEX_W'(c);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // From-vertex flag
  // ---------------------------------------------------------------------------
  // The flag that gates the PUPPI terms is copied for every cluster, because
  // a single flag would drive all the terms of its track.
  logic        [NUM_TRACK-1:0]                   from_vertex_s20;
  logic        [NUM_TRACK-1:0][NUM_CLUSTERS-1:0] puppi_gate_s20;
  logic        [     DZ_W-1:0]                   dz_max;
  logic signed [     Z0_W-1:0]                   vertex_z;

  // z = 32 x bin + 16 - 512, in two's complement
  assign vertex_z = {
    ~vertex_link_vertex_s19.bin[VERTEX_BIN_W-1],
    vertex_link_vertex_s19.bin[VERTEX_BIN_W-2:0],
    1'b1,
    (VERTEX_BIN_SHIFT - 1)'(0)
  };
  assign dz_max = regs_bank[replay_ctl[4].xing.epoch].dz_max;

  always_ff @(posedge clk) begin
    if (replay_ctl[4].valid) begin
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        logic signed [Z0_W:0] ahead;
        logic signed [Z0_W:0] behind;
        logic        [Z0_W:0] distance;
        logic                 from_vertex;
        ahead = (Z0_W + 1)'($signed(replay_track[4][t].z0)) - (Z0_W + 1)'(vertex_z);
        behind = (Z0_W + 1)'(vertex_z) - (Z0_W + 1)'($signed(replay_track[4][t].z0));
        distance = ahead[Z0_W] ? behind : ahead;
        from_vertex = replay_track[4][t].present && vertex_link_vertex_s19.valid &&
            distance <= (Z0_W + 1)'(dz_max);
        from_vertex_s20[t] <= from_vertex;
        for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
          puppi_gate_s20[t][c] <= from_vertex;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gated sums of track pairs
  // ---------------------------------------------------------------------------
  // Tracks 2q and 2q + 1 add into pair q here, and the pairs are added to the
  // cluster sums in the next stage, to keep one adder level in each.
  logic [NUM_CLUSTERS-1:0][TRACK_PAIRS-1:0][TRACK_PAIR_W-1:0] track_pair_s21;
  logic [NUM_CLUSTERS-1:0][TRACK_PAIRS-1:0][PUPPI_PAIR_W-1:0] puppi_pair_s21;

  always_ff @(posedge clk) begin
    if (replay_ctl[5].valid) begin
      for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
        for (int unsigned q = 0; q < TRACK_PAIRS; q++) begin
          logic [TRACK_PAIR_W-1:0] track_pair;
          logic [PUPPI_PAIR_W-1:0] puppi_pair;
          track_pair = '0;
          puppi_pair = '0;
          for (int unsigned t = 0; t < NUM_TRACK; t++) begin
            if (t / 2 == q) begin
              track_pair = track_pair +
                  (TRACK_PAIR_W'(replay_track[5][t].pt) & {TRACK_PAIR_W{track_hit_s20[t][c]}});
              puppi_pair = puppi_pair +
                  (PUPPI_PAIR_W'(pair_term_s20[t][c]) & {PUPPI_PAIR_W{puppi_gate_s20[t][c]}});
            end
          end
          track_pair_s21[c][q] <= track_pair;
          puppi_pair_s21[c][q] <= puppi_pair;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Charged candidates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (replay_ctl[5].valid) begin
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        link_sort_cand_s21[t] <= '0;
        if (from_vertex_s20[t]) begin
          link_sort_cand_s21[t].valid <= 1'b1;
          link_sort_cand_s21[t].linked <= track_link_s20[t].linked;
          link_sort_cand_s21[t].pt <= CAND_PT_W'(replay_track[5][t].pt);
          link_sort_cand_s21[t].eta <= replay_track[5][t].eta;
          link_sort_cand_s21[t].phi <= replay_track[5][t].phi;
          link_sort_cand_s21[t].z0_weight <= replay_track[5][t].z0;
          link_sort_cand_s21[t].charge <= replay_track[5][t].charge;
          link_sort_cand_s21[t].cluster <= track_link_s20[t].cluster;
          link_sort_cand_s21[t].index     <= CAND_INDEX_W'(LINK_TRACKS * t) +
              CAND_INDEX_W'(replay_ctl[5].index);
        end
      end
    end
  end

  assign link_sort_ctl_s21 = replay_ctl[REPLAY_STAGES];

  // ---------------------------------------------------------------------------
  // Pile-up count and crossing context
  // ---------------------------------------------------------------------------
  // The count accumulates a stage ahead of the cluster sums, so its total
  // stands with the context in the cycle of the last candidates.
  logic [  PILEUP_ADD_W-1:0] pileup_add;
  logic [PILEUP_COUNT_W-1:0] pileup_total;
  logic [PILEUP_COUNT_W-1:0] pileup_count_q;

  always_comb begin
    pileup_add = '0;
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      pileup_add = pileup_add + PILEUP_ADD_W'(replay_track[5][t].present && !from_vertex_s20[t]);
    end
  end

  assign pileup_total = (replay_ctl[5].first ? '0 : pileup_count_q) + PILEUP_COUNT_W'(pileup_add);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pileup_count_q <= '0;
    end else if (replay_ctl[5].valid) begin
      pileup_count_q <= pileup_total;
    end
  end

  always_ff @(posedge clk) begin
    if (replay_ctl[5].valid && replay_ctl[5].last) begin
      link_sort_context_s21.xing         <= replay_ctl[5].xing;
      link_sort_context_s21.vertex       <= vertex_link_vertex_s19;
      link_sort_context_s21.pileup_count <= pileup_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Cluster sums
  // ---------------------------------------------------------------------------
  // The accumulators hold every term of a crossing without overflow, and only
  // the finish register saturates. Because every term is non-negative, this
  // equals saturating at every add.
  logic [NUM_CLUSTERS-1:0][TRACK_ACC_W-1:0] track_total;
  logic [NUM_CLUSTERS-1:0][PUPPI_ACC_W-1:0] puppi_total;
  logic [NUM_CLUSTERS-1:0][TRACK_ACC_W-1:0] track_acc_q;
  logic [NUM_CLUSTERS-1:0][PUPPI_ACC_W-1:0] puppi_acc_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
      track_total[c] = link_sort_ctl_s21.first ? '0 : track_acc_q[c];
      puppi_total[c] = link_sort_ctl_s21.first ? '0 : puppi_acc_q[c];
      for (int unsigned q = 0; q < TRACK_PAIRS; q++) begin
        track_total[c] = track_total[c] + TRACK_ACC_W'(track_pair_s21[c][q]);
        puppi_total[c] = puppi_total[c] + PUPPI_ACC_W'(puppi_pair_s21[c][q]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (link_sort_ctl_s21.valid) begin
      track_acc_q <= track_total;
      puppi_acc_q <= puppi_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Finish register
  // ---------------------------------------------------------------------------
  // The cluster fields are taken in s + 28, the last cycle the cluster
  // registers hold the crossing, and the sums at the last add in s + 32.
  pf_cluster_t [NUM_CLUSTERS-1:0]                  finish_cluster_q;
  logic        [NUM_CLUSTERS-1:0][TRACK_SUM_W-1:0] finish_track_sum_q;
  logic        [NUM_CLUSTERS-1:0][PUPPI_SUM_W-1:0] finish_puppi_sum_q;
  // The fields' crossing is compared with the sums' by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  xing_t                                           finish_cluster_xing_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            finish_cluster_load;
  logic                                            finish_sum_load;

  assign finish_cluster_load = replay_ctl[2].valid && replay_ctl[2].last;
  assign finish_sum_load = link_sort_ctl_s21.valid && link_sort_ctl_s21.last;

  always_ff @(posedge clk) begin
    if (finish_cluster_load) begin
      finish_cluster_q      <= cluster_q;
      finish_cluster_xing_q <= cluster_xing_q;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_sum_load) begin
      for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
        finish_track_sum_q[c] <= (track_total[c][TRACK_ACC_W-1:TRACK_SUM_W] != '0) ?
            '1 : track_total[c][TRACK_SUM_W-1:0];
        finish_puppi_sum_q[c] <= (puppi_total[c][PUPPI_ACC_W-1:PUPPI_SUM_W] != '0) ?
            '1 : puppi_total[c][PUPPI_SUM_W-1:0];
      end
      link_puppi_xing_s33 <= link_sort_ctl_s21.xing;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_puppi_valid_s33 <= 1'b0;
    end else begin
      link_puppi_valid_s33 <= finish_sum_load;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
      link_puppi_finish_s33[c].cluster   = finish_cluster_q[c];
      link_puppi_finish_s33[c].track_sum = finish_track_sum_q[c];
      link_puppi_finish_s33[c].puppi_sum = finish_puppi_sum_q[c];
    end
  end

endmodule
