// =============================================================================
// pjt_pf_link_checker.sv : assertions on the link unit
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_pf_link_checker
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input logic clk,
    input logic rst_n,
    input stream_ctl_t input_link_cluster_ctl_s8,
    input stream_ctl_t vertex_link_ctl_s15,
    input logic vertex_link_found_s19,
    input pf_vertex_t vertex_link_vertex_s19,
    input stream_ctl_t link_sort_ctl_s21,
    input pf_cand_t [NUM_TRACK-1:0] link_sort_cand_s21,
    input pf_context_t link_sort_context_s21,
    input logic link_puppi_valid_s33,
    input xing_t link_puppi_xing_s33,
    input pf_finish_t [CALO_JETS*NUM_CALO-1:0] link_puppi_finish_s33,
    input xing_t staging_xing_q,
    input logic staging_done_q,
    input pf_cluster_t [CALO_JETS*NUM_CALO-1:0] cluster_q,
    input xing_t cluster_xing_q,
    input xing_t finish_cluster_xing_q,
    input logic finish_cluster_load,
    // Each check reads only the fields of the stages it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input stream_ctl_t [CHARGED_CYCLE-REPLAY_CYCLE:0] replay_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CHARGED_CYCLE-REPLAY_CYCLE-1:0][NUM_TRACK-1:0][PT_W+ETA_FINE_W+PHI_FINE_W+Z0_W+1:0] replay_track,
    input logic [NUM_TRACK-1:0][CALO_JETS*NUM_CALO-1:0] pair_ok_s17,
    input logic [NUM_TRACK-1:0][CALO_JETS*NUM_CALO-1:0][DR2_W-1:0] pair_dr2_s17,
    input logic [NUM_TRACK-1:0][CLUSTER_INDEX_W:0] track_link_s19,
    input logic [NUM_TRACK-1:0][CLUSTER_INDEX_W:0] track_link_s20,
    input logic [NUM_TRACK-1:0] from_vertex_s20,
    input logic [NUM_TRACK-1:0][CALO_JETS*NUM_CALO-1:0] puppi_gate_s20,
    input logic [NUM_TRACK-1:0][CALO_JETS*NUM_CALO-1:0] track_hit_s20
);

  localparam int unsigned NUM_CLUSTERS = CALO_JETS * NUM_CALO;
  localparam int unsigned REPLAY_STAGES = CHARGED_CYCLE - REPLAY_CYCLE;
  // The fields are reloaded in s + 42, the last cycle the neutral finish reads
  localparam int unsigned FINISH_HOLD =
      REPLAY_CYCLE + 2 + LINK_TRACKS - 1 + PF_CROSSING_CLOCKS - FINISH_CYCLE;

  // Same layout as the unit's own track record
  typedef struct packed {
    logic                  present;
    logic [PT_W-1:0]       pt;
    logic [ETA_FINE_W-1:0] eta;
    logic [PHI_FINE_W-1:0] phi;
    logic [Z0_W-1:0]       z0;
    logic                  charge;
  } track_fields_t;

  typedef struct packed {
    logic                       linked;
    logic [CLUSTER_INDEX_W-1:0] cluster;
  } track_link_t;

  /* verilator lint_off UNUSEDSIGNAL */
  track_fields_t [REPLAY_STAGES-1:0][NUM_TRACK-1:0] track;
  /* verilator lint_on UNUSEDSIGNAL */
  track_link_t   [    NUM_TRACK-1:0]                link_s19;
  track_link_t   [    NUM_TRACK-1:0]                link_s20;

  assign track    = replay_track;
  assign link_s19 = track_link_s19;
  assign link_s20 = track_link_s20;

  // ---------------------------------------------------------------------------
  // Stream schedules
  // ---------------------------------------------------------------------------
  // Each stream has one entry a clock from its first to its last, in order.
  a_cluster_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_link_cluster_ctl_s8.valid && input_link_cluster_ctl_s8.first |->
      input_link_cluster_ctl_s8.index == '0 ##1
      (input_link_cluster_ctl_s8.valid && !input_link_cluster_ctl_s8.first &&
       input_link_cluster_ctl_s8.index == $past(
      input_link_cluster_ctl_s8.index
  ) + 1'b1) [* CALO_JETS - 1] ##0 input_link_cluster_ctl_s8.last)
  else $error("cluster stream off its schedule");

  a_replay_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    vertex_link_ctl_s15.valid && vertex_link_ctl_s15.first |->
      vertex_link_ctl_s15.index == '0 ##1
      (vertex_link_ctl_s15.valid && !vertex_link_ctl_s15.first &&
       vertex_link_ctl_s15.index == $past(
      vertex_link_ctl_s15.index
  ) + 1'b1) [* LINK_TRACKS - 1] ##0 vertex_link_ctl_s15.last)
  else $error("replay stream off its schedule");

  a_replay_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    vertex_link_ctl_s15.valid && vertex_link_ctl_s15.last |=>
      !vertex_link_ctl_s15.valid [* PF_CROSSING_CLOCKS - LINK_TRACKS])
  else $error("replay of the next crossing starts early");

  a_sort_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    vertex_link_ctl_s15.valid |-> ##REPLAY_STAGES
      link_sort_ctl_s21 == $past(
      vertex_link_ctl_s15, REPLAY_STAGES
  ))
  else $error("candidate control is not the replay control %0d cycles on", REPLAY_STAGES);

  a_sort_source :
  assert property (@(posedge clk) disable iff (!rst_n) link_sort_ctl_s21.valid |-> $past(
      vertex_link_ctl_s15.valid, REPLAY_STAGES
  ))
  else $error("candidates without a replayed track");

  a_found_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    vertex_link_found_s19 == (replay_ctl[4].valid && replay_ctl[4].first))
  else $error("vertex pulse is not with the replay's fifth stage of track 0");

  a_vertex_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    (replay_ctl[4].valid && !replay_ctl[4].first) || (replay_ctl[5].valid && replay_ctl[5].last)
      |-> $stable(
      vertex_link_vertex_s19
  ))
  else $error("vertex changed while the crossing reads it");

  a_finish_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) link_puppi_valid_s33 == $past(
      link_sort_ctl_s21.valid && link_sort_ctl_s21.last
  ))
  else $error("finish pulse not in the cycle after the last candidates");

  a_finish_pulse_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_puppi_valid_s33 |=> !link_puppi_valid_s33 [* PF_CROSSING_CLOCKS - 1])
  else $error("two finish pulses within one crossing");

  // ---------------------------------------------------------------------------
  // Staged copies and their crossings
  // ---------------------------------------------------------------------------
  a_staging_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    staging_done_q |->
      !input_link_cluster_ctl_s8.valid || input_link_cluster_ctl_s8.xing == staging_xing_q)
  else $error("staging loaded for another crossing while the cluster registers copy it");

  a_cluster_hold :
  assert property (@(posedge clk) disable iff (!rst_n) staging_done_q |=> ##1 ($stable(
      cluster_q
  ) && $stable(
      cluster_xing_q
  )) [* LINK_TRACKS + 1])
  else $error("cluster registers changed during the replay");

  a_cluster_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    staging_done_q |=> !staging_done_q [* PF_CROSSING_CLOCKS - 1])
  else $error("cluster registers loaded twice for one crossing");

  a_replay_reads_own_clusters :
  assert property (@(posedge clk) disable iff (!rst_n)
    replay_ctl[0].valid |-> cluster_xing_q == replay_ctl[0].xing)
  else $error("replay reads the clusters of another crossing");

  a_finish_fields_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    finish_cluster_load |-> cluster_xing_q == replay_ctl[2].xing)
  else $error("finish fields taken from another crossing's clusters");

  a_finish_same_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_puppi_valid_s33 |-> finish_cluster_xing_q == link_puppi_xing_s33)
  else $error("finish fields and sums of different crossings");

  a_finish_holds :
  assert property (@(posedge clk) disable iff (!rst_n) link_puppi_valid_s33 |=> ($stable(
      link_puppi_finish_s33
  ) && $stable(
      link_puppi_xing_s33
  )) [* FINISH_HOLD])
  else $error("finish record changed before the neutral finish read it");

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------
  // Expected link from the pair results, lowest dr2 first, then lowest index
  track_link_t [NUM_TRACK-1:0] expected_link;
  logic        [NUM_TRACK-1:0] ok_on_absent;
  logic        [NUM_TRACK-1:0] tie;
  logic        [NUM_TRACK-1:0] wrap_link;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      int unsigned best_dr2;
      int unsigned best_count;
      int          distance;
      expected_link[t] = '0;
      ok_on_absent[t]  = 1'b0;
      best_dr2         = 0;
      best_count       = 0;
      for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
        if (pair_ok_s17[t][c]) begin
          if (!cluster_q[c].present) begin
            ok_on_absent[t] = 1'b1;
          end
          if (!expected_link[t].linked || int'(pair_dr2_s17[t][c]) < best_dr2) begin
            expected_link[t].linked  = 1'b1;
            expected_link[t].cluster = CLUSTER_INDEX_W'(c);
            best_dr2                 = int'(pair_dr2_s17[t][c]);
            best_count               = 1;
          end else if (int'(pair_dr2_s17[t][c]) == best_dr2) begin
            best_count++;
          end
        end
      end
      tie[t] = best_count > 1;
      distance = int'(track[2][t].phi) - int'(cluster_q[expected_link[t].cluster].phi);
      wrap_link[t] = expected_link[t].linked &&
          (distance > int'(PHI_FINE_PERIOD / 2) || -distance > int'(PHI_FINE_PERIOD / 2));
    end
  end

  a_ok_on_present :
  assert property (@(posedge clk) disable iff (!rst_n) replay_ctl[2].valid |-> ok_on_absent == '0)
  else $error("pair within the link limit on an absent cluster");

  for (genvar t = 0; t < NUM_TRACK; t++) begin : g_track
    // The cluster of an unlinked track is cleared one stage later.
    a_link_result :
    assert property (@(posedge clk) disable iff (!rst_n)
      replay_ctl[2].valid |-> ##2
        link_s19[t].linked == $past(
        expected_link[t].linked, 2
    ) && (!link_s19[t].linked || link_s19[t].cluster == $past(
        expected_link[t].cluster, 2
    )))
    else $error("track %0d not linked to the nearest cluster, lower index first", t);

    a_link_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      replay_ctl[4].valid && link_s19[t].linked |-> link_s19[t].cluster < CLUSTER_INDEX_W'(NUM_CLUSTERS))
    else $error("track %0d linked past the last cluster", t);

    a_hit_is_link :
    assert property (@(posedge clk) disable iff (!rst_n)
      replay_ctl[5].valid |-> track_hit_s20[t] == (link_s20[t].linked ?
        (CALO_JETS * NUM_CALO)'(1) << link_s20[t].cluster : '0))
    else $error("cluster hits of track %0d do not match its link", t);

    a_gate_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
      replay_ctl[5].valid |-> puppi_gate_s20[t] == {(CALO_JETS * NUM_CALO) {from_vertex_s20[t]}})
    else $error("a from-vertex copy of track %0d differs", t);

    a_cand_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_sort_ctl_s21.valid && !link_sort_cand_s21[t].valid |-> link_sort_cand_s21[t] == '0)
    else $error("absent candidate %0d not all zero", t);

    a_cand_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_sort_ctl_s21.valid && link_sort_cand_s21[t].valid |->
        !link_sort_cand_s21[t].neutral &&
        link_sort_cand_s21[t].index == CAND_INDEX_W'(LINK_TRACKS * t) +
          CAND_INDEX_W'(link_sort_ctl_s21.index) &&
        link_sort_cand_s21[t].cluster < CLUSTER_INDEX_W'(NUM_CLUSTERS) &&
        (link_sort_cand_s21[t].linked || link_sort_cand_s21[t].cluster == '0))
    else $error("charged candidate %0d has a wrong index, flag or cluster", t);
  end

  a_context_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_sort_ctl_s21.valid && link_sort_ctl_s21.last |->
      link_sort_context_s21.pileup_count <= PILEUP_COUNT_W'(LINK_TRACKS * NUM_TRACK) &&
      link_sort_context_s21.xing == link_sort_ctl_s21.xing &&
      link_sort_context_s21.vertex == vertex_link_vertex_s19)
  else $error("crossing context out of range or of another crossing");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic track_saturated;
  logic puppi_saturated;
  logic vertex_and_pileup;

  always_comb begin
    track_saturated = 1'b0;
    puppi_saturated = 1'b0;
    for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
      track_saturated |= link_puppi_finish_s33[c].track_sum == '1;
      puppi_saturated |= link_puppi_finish_s33[c].puppi_sum == '1;
    end
  end

  always_comb begin
    vertex_and_pileup = 1'b0;
    for (int unsigned a = 0; a < NUM_TRACK; a++) begin
      for (int unsigned b = 0; b < NUM_TRACK; b++) begin
        if (from_vertex_s20[a] && track[5][b].present && !from_vertex_s20[b] &&
            link_s20[a].linked && link_s20[b].linked &&
            link_s20[a].cluster == link_s20[b].cluster) begin
          vertex_and_pileup = 1'b1;
        end
      end
    end
  end

  cov_tie :
  cover property (@(posedge clk) disable iff (!rst_n) replay_ctl[2].valid && tie != '0);

  cov_link_across_phi_zero :
  cover property (@(posedge clk) disable iff (!rst_n) replay_ctl[2].valid && wrap_link != '0);

  cov_puppi_sum_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) link_puppi_valid_s33 && puppi_saturated);

  cov_track_sum_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) link_puppi_valid_s33 && track_saturated);

  cov_vertex_and_pileup_on_one_cluster :
  cover property (@(posedge clk) disable iff (!rst_n) replay_ctl[5].valid && vertex_and_pileup);

endmodule

bind pjt_pf_link pjt_pf_link_checker #(
    .NUM_CALO (NUM_CALO),
    .NUM_TRACK(NUM_TRACK)
) u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .input_link_cluster_ctl_s8(input_link_cluster_ctl_s8),
    .vertex_link_ctl_s15      (vertex_link_ctl_s15),
    .vertex_link_found_s19    (vertex_link_found_s19),
    .vertex_link_vertex_s19   (vertex_link_vertex_s19),
    .link_sort_ctl_s21        (link_sort_ctl_s21),
    .link_sort_cand_s21       (link_sort_cand_s21),
    .link_sort_context_s21    (link_sort_context_s21),
    .link_puppi_valid_s33     (link_puppi_valid_s33),
    .link_puppi_xing_s33      (link_puppi_xing_s33),
    .link_puppi_finish_s33    (link_puppi_finish_s33),
    .staging_xing_q           (staging_xing_q),
    .staging_done_q           (staging_done_q),
    .cluster_q                (cluster_q),
    .cluster_xing_q           (cluster_xing_q),
    .finish_cluster_xing_q    (finish_cluster_xing_q),
    .finish_cluster_load      (finish_cluster_load),
    .replay_ctl               (replay_ctl),
    .replay_track             (replay_track),
    .pair_ok_s17              (pair_ok_s17),
    .pair_dr2_s17             (pair_dr2_s17),
    .track_link_s19           (track_link_s19),
    .track_link_s20           (track_link_s20),
    .from_vertex_s20          (from_vertex_s20),
    .puppi_gate_s20           (puppi_gate_s20),
    .track_hit_s20            (track_hit_s20)
);
