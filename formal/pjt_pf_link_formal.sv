// =============================================================================
// pjt_pf_link_formal.sv : track links against a reference minimum
// =============================================================================
module pjt_pf_link_formal
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 1,
    parameter int unsigned NUM_TRACK = 1
) (
    input logic                        clk,
    // The reset also disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic                        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input stream_ctl_t                 input_link_cluster_ctl_s8,
    input pf_cluster_t [ NUM_CALO-1:0] input_link_cluster_s8,
    input stream_ctl_t                 vertex_link_ctl_s15,
    input pf_track_t   [NUM_TRACK-1:0] vertex_link_track_s15,
    input logic                        vertex_link_found_s19,
    input pf_vertex_t                  vertex_link_vertex_s19,
    input pf_bank_t    [          1:0] regs_bank
);

  localparam int unsigned CLUSTERS = CALO_JETS * NUM_CALO;
  localparam int unsigned REPLAY_DELAY = REPLAY_CYCLE - CLUSTER_STREAM_CYCLE;
  localparam int unsigned RESULT_DELAY = CHARGED_CYCLE - REPLAY_CYCLE;
  localparam int unsigned HISTORY = REPLAY_DELAY + LINK_TRACKS - 1;
  localparam int unsigned SPACING_W = $clog2(PF_CROSSING_CLOCKS + 1);
  localparam logic [TRACK_SLOT_INDEX_W-1:0] JET_LAST = TRACK_SLOT_INDEX_W'(CALO_JETS - 1);

  typedef pf_cluster_t [CLUSTERS-1:0] clusters_t;

  typedef struct packed {
    logic                          valid;
    logic [TRACK_SLOT_INDEX_W-1:0] index;
  } replay_ctl_t;

  typedef struct packed {
    logic                       present;
    logic                       linked;
    logic [CLUSTER_INDEX_W-1:0] cluster;
  } link_t;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  stream_ctl_t                 link_sort_ctl_s21;
  pf_cand_t    [NUM_TRACK-1:0] link_sort_cand_s21;
  pf_context_t                 link_sort_context_s21;
  logic                        link_puppi_valid_s33;
  xing_t                       link_puppi_xing_s33;
  pf_finish_t  [ CLUSTERS-1:0] link_puppi_finish_s33;

  pjt_pf_link #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_link (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .input_link_cluster_ctl_s8(input_link_cluster_ctl_s8),
      .input_link_cluster_s8    (input_link_cluster_s8),
      .vertex_link_ctl_s15      (vertex_link_ctl_s15),
      .vertex_link_track_s15    (vertex_link_track_s15),
      .vertex_link_found_s19    (vertex_link_found_s19),
      .vertex_link_vertex_s19   (vertex_link_vertex_s19),
      .regs_bank                (regs_bank),
      .link_sort_ctl_s21        (link_sort_ctl_s21),
      .link_sort_cand_s21       (link_sort_cand_s21),
      .link_sort_context_s21    (link_sort_context_s21),
      .link_puppi_valid_s33     (link_puppi_valid_s33),
      .link_puppi_xing_s33      (link_puppi_xing_s33),
      .link_puppi_finish_s33    (link_puppi_finish_s33)
  );

  // ---------------------------------------------------------------------------
  // Reference link
  // ---------------------------------------------------------------------------
  // Written from the interface: deta and dphi are clipped at 16, phi wraps at
  // 144, and the present cluster with the smallest dr2 within DR2_LINK wins,
  // the lower index on a tie.
  function automatic logic [DR2_W-1:0] distance2(
      logic [ETA_FINE_W-1:0] track_eta, logic [PHI_FINE_W-1:0] track_phi,
      logic [ETA_FINE_W-1:0] cluster_eta, logic [PHI_FINE_W-1:0] cluster_phi);
    logic [ETA_FINE_W-1:0] eta_gap;
    logic [PHI_FINE_W-1:0] phi_gap;
    logic [PHI_FINE_W-1:0] phi_around;
    logic [   DELTA_W-1:0] deta;
    logic [   DELTA_W-1:0] dphi;
    eta_gap = (track_eta > cluster_eta) ? track_eta - cluster_eta : cluster_eta - track_eta;
    phi_gap = (track_phi > cluster_phi) ? track_phi - cluster_phi : cluster_phi - track_phi;
    phi_around = PHI_FINE_W'(PHI_FINE_PERIOD) - phi_gap;
    deta = (eta_gap > ETA_FINE_W'(DELTA_MAX)) ? DELTA_W'(DELTA_MAX) : DELTA_W'(eta_gap);
    dphi = (phi_gap > PHI_FINE_W'(DELTA_MAX) && phi_around > PHI_FINE_W'(DELTA_MAX)) ?
        DELTA_W'(DELTA_MAX) : (phi_gap < phi_around) ? DELTA_W'(phi_gap) : DELTA_W'(phi_around);
    return DR2_W'(deta) * DR2_W'(deta) + DR2_W'(dphi) * DR2_W'(dphi);
  endfunction

  function automatic link_t nearest(pf_track_t track, clusters_t clusters, logic [DR2_W-1:0] limit);
    logic [DR2_W-1:0] best;
    nearest = '0;
    nearest.present = track.present;
    best = '0;
    for (int unsigned c = 0; c < CLUSTERS; c++) begin
      logic [DR2_W-1:0] dr2;
      dr2 = distance2(track.eta, track.phi, clusters[c].eta, clusters[c].phi);
      if (track.present && clusters[c].present && dr2 <= limit &&
          (!nearest.linked || dr2 < best)) begin
        nearest.linked  = 1'b1;
        nearest.cluster = CLUSTER_INDEX_W'(c);
        best            = dr2;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  // The clusters of a crossing arrive in six consecutive cycles, and its
  // tracks are replayed seven cycles after its first cluster, one per cycle.
  logic        [           HISTORY-1:0] first_history_q;
  logic        [         SPACING_W-1:0] spacing_q;
  logic        [TRACK_SLOT_INDEX_W-1:0] jet_next_q;
  xing_t       [           HISTORY-1:0] xing_history_q;
  logic                                 cluster_open;
  logic        [TRACK_SLOT_INDEX_W-1:0] jet_index;
  replay_ctl_t                          replay_due;
  xing_t                                replay_xing;
  stream_ctl_t                          cluster_ctl_q;

  assign cluster_open = cluster_ctl_q.valid && !cluster_ctl_q.last;
  assign jet_index    = input_link_cluster_ctl_s8.first ? '0 : jet_next_q;

  always_comb begin
    replay_due  = '0;
    replay_xing = '0;
    for (int unsigned k = 0; k < LINK_TRACKS; k++) begin
      if (first_history_q[REPLAY_DELAY-1+k]) begin
        replay_due.valid = 1'b1;
        replay_due.index = TRACK_SLOT_INDEX_W'(k);
        replay_xing      = xing_history_q[REPLAY_DELAY-1+k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_history_q <= '0;
      spacing_q       <= SPACING_W'(PF_CROSSING_CLOCKS);
      jet_next_q      <= '0;
      cluster_ctl_q   <= '0;
    end else begin
      first_history_q <= {
        first_history_q[HISTORY-2:0],
        input_link_cluster_ctl_s8.valid && input_link_cluster_ctl_s8.first
      };
      if (input_link_cluster_ctl_s8.valid && input_link_cluster_ctl_s8.first) begin
        spacing_q <= SPACING_W'(1);
      end else if (spacing_q != SPACING_W'(PF_CROSSING_CLOCKS)) begin
        spacing_q <= spacing_q + 1'b1;
      end
      if (input_link_cluster_ctl_s8.valid) begin
        jet_next_q <= jet_index + 1'b1;
      end
      cluster_ctl_q <= input_link_cluster_ctl_s8;
    end
  end

  always_ff @(posedge clk) begin
    xing_history_q <= {xing_history_q[HISTORY-2:0], input_link_cluster_ctl_s8.xing};
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Crossings start at least 14 cycles apart. Present tracks and clusters keep
  // the fine grid, phi below 144, and the bank holds while a track is read.
  pf_bank_t [1:0] bank_q;
  logic           replay_valid_q;
  logic           cluster_order_legal;
  logic           replay_legal;
  logic           fields_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
    end else begin
      replay_valid_q <= vertex_link_ctl_s15.valid;
    end
  end

  always_ff @(posedge clk) begin
    bank_q <= regs_bank;
  end

  assign cluster_order_legal = (cluster_open ?
      (input_link_cluster_ctl_s8.valid && !input_link_cluster_ctl_s8.first &&
       input_link_cluster_ctl_s8.xing == cluster_ctl_q.xing) :
      (!input_link_cluster_ctl_s8.valid ||
       (input_link_cluster_ctl_s8.first && spacing_q == SPACING_W'(PF_CROSSING_CLOCKS)))) &&
      (!input_link_cluster_ctl_s8.valid ||
       (input_link_cluster_ctl_s8.index == jet_index &&
        input_link_cluster_ctl_s8.last == (jet_index == JET_LAST)));

  assign replay_legal = vertex_link_ctl_s15.valid == replay_due.valid &&
      (!replay_due.valid ||
       (vertex_link_ctl_s15.index == replay_due.index &&
        vertex_link_ctl_s15.first == (replay_due.index == '0) &&
        vertex_link_ctl_s15.last == (replay_due.index == TRACK_SLOT_INDEX_W'(LINK_TRACKS - 1)) &&
        vertex_link_ctl_s15.xing == replay_xing)) &&
      (!replay_valid_q || regs_bank == bank_q);

  always_comb begin
    fields_legal = 1'b1;
    for (int unsigned p = 0; p < NUM_CALO; p++) begin
      if (input_link_cluster_ctl_s8.valid && input_link_cluster_s8[p].present &&
          input_link_cluster_s8[p].phi >= PHI_FINE_W'(PHI_FINE_PERIOD)) begin
        fields_legal = 1'b0;
      end
    end
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      if (vertex_link_ctl_s15.valid && vertex_link_track_s15[t].present &&
          vertex_link_track_s15[t].phi >= PHI_FINE_W'(PHI_FINE_PERIOD)) begin
        fields_legal = 1'b0;
      end
    end
  end

  // Harness invariants: the stream stages agree with the history of crossing
  // starts, which are at least 14 cycles apart.
  logic pipeline_legal;

  always_comb begin
    pipeline_legal = 1'b1;
    for (int unsigned i = 0; i < HISTORY; i++) begin
      if (first_history_q[i]) begin
        for (int unsigned other = i + 1; other < HISTORY; other++) begin
          if (other < i + PF_CROSSING_CLOCKS && first_history_q[other]) begin
            pipeline_legal = 1'b0;
          end
        end
        if (i + 1 < PF_CROSSING_CLOCKS && spacing_q != SPACING_W'(i + 1)) begin
          pipeline_legal = 1'b0;
        end
        if (i < CALO_JETS && !(cluster_ctl_q.valid && cluster_ctl_q.first == (i == 0) &&
                               cluster_ctl_q.index == TRACK_SLOT_INDEX_W'(i) &&
                               cluster_ctl_q.last == (i == CALO_JETS - 1) &&
                               jet_next_q == TRACK_SLOT_INDEX_W'(i + 1))) begin
          pipeline_legal = 1'b0;
        end
      end
    end
    if (first_history_q[PF_CROSSING_CLOCKS-2:0] == '0 &&
        spacing_q != SPACING_W'(PF_CROSSING_CLOCKS)) begin
      pipeline_legal = 1'b0;
    end
    if (cluster_ctl_q.valid && first_history_q[CALO_JETS-1:0] == '0) begin
      pipeline_legal = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Clusters of the crossing in replay
  // ---------------------------------------------------------------------------
  // The staging copy takes the cluster stream, and is reset as the unit's
  // own. The replay copy takes it at the first track, before the next
  // crossing's clusters arrive.
  clusters_t staging_q;
  clusters_t replay_q;
  clusters_t replay_clusters;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_CALO; p++) begin
        for (int unsigned j = 0; j < CALO_JETS; j++) begin
          if (input_link_cluster_ctl_s8.valid && jet_index == TRACK_SLOT_INDEX_W'(j)) begin
            staging_q[CALO_JETS*p+j] <= input_link_cluster_s8[p];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (replay_due.valid && replay_due.index == '0) begin
      replay_q <= staging_q;
    end
  end

  assign replay_clusters = (replay_due.index == '0) ? staging_q : replay_q;

  // ---------------------------------------------------------------------------
  // Expected links
  // ---------------------------------------------------------------------------
  link_t       [NUM_TRACK-1:0] replay_link;
  replay_ctl_t                 expected_ctl_q [RESULT_DELAY];
  link_t       [NUM_TRACK-1:0] expected_link_q[RESULT_DELAY];
  logic        [    DR2_W-1:0] replay_limit;

  assign replay_limit = regs_bank[vertex_link_ctl_s15.xing.epoch].dr2_link;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      replay_link[t] = nearest(vertex_link_track_s15[t], replay_clusters, replay_limit);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < RESULT_DELAY; stage++) begin
        expected_ctl_q[stage] <= '0;
      end
    end else begin
      expected_ctl_q[0] <= replay_due;
      for (int unsigned stage = 1; stage < RESULT_DELAY; stage++) begin
        expected_ctl_q[stage] <= expected_ctl_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_link_q[0] <= replay_link;
    for (int unsigned stage = 1; stage < RESULT_DELAY; stage++) begin
      expected_link_q[stage] <= expected_link_q[stage-1];
    end
  end

  // The unit's cluster registers, read by the pair stage, hold the clusters
  // of the crossing in replay. This keeps the induction to the pipeline depth.
  logic clusters_held;

  assign clusters_held = u_link.staging_q == staging_q &&
      u_link.staging_done_q == (cluster_ctl_q.valid && cluster_ctl_q.last) &&
      (!replay_due.valid || u_link.cluster_q == replay_clusters);

  replay_ctl_t                 expected_ctl;
  link_t       [NUM_TRACK-1:0] expected_link;
  logic                        ctl_matched;
  logic                        link_matched;

  assign expected_ctl = expected_ctl_q[RESULT_DELAY-1];
  assign expected_link = expected_link_q[RESULT_DELAY-1];
  assign ctl_matched = link_sort_ctl_s21.valid == expected_ctl.valid &&
      (!expected_ctl.valid || link_sort_ctl_s21.index == expected_ctl.index);

  always_comb begin
    link_matched = 1'b1;
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      if (link_sort_cand_s21[t].valid &&
          !(expected_link[t].present && link_sort_cand_s21[t].linked == expected_link[t].linked &&
            link_sort_cand_s21[t].cluster == expected_link[t].cluster)) begin
        link_matched = 1'b0;
      end
    end
  end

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
  assume property (@(posedge clk) rst_n || (!input_link_cluster_ctl_s8.valid && !vertex_link_ctl_s15.valid));
  m_cluster_order :
  assume property (@(posedge clk) !rst_n || cluster_order_legal);
  m_replay :
  assume property (@(posedge clk) !rst_n || replay_legal);
  m_fields :
  assume property (@(posedge clk) !rst_n || fields_legal);

  a_pipeline_legal :
  assert property (@(posedge clk) !rst_n || pipeline_legal);
  a_clusters_held :
  assert property (@(posedge clk) !rst_n || clusters_held);
  a_ctl :
  assert property (@(posedge clk) !rst_n || ctl_matched);
  a_link :
  assert property (@(posedge clk) !rst_n || !link_sort_ctl_s21.valid || link_matched);

  c_linked :
  cover property (@(posedge clk) rst_n && link_sort_ctl_s21.valid && link_sort_cand_s21[0].linked &&
                  link_sort_cand_s21[0].cluster == CLUSTER_INDEX_W'(CLUSTERS - 1));
  c_unlinked :
  cover property (@(posedge clk) rst_n && link_sort_ctl_s21.valid && link_sort_cand_s21[0].valid &&
                  !link_sort_cand_s21[0].linked);
`else
  m_cluster_order :
  assume property (@(posedge clk) disable iff (!rst_n) cluster_order_legal);
  m_replay :
  assume property (@(posedge clk) disable iff (!rst_n) replay_legal);
  m_fields :
  assume property (@(posedge clk) disable iff (!rst_n) fields_legal);

  a_pipeline_legal :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_legal)
  else $error("stream stages break the input rules");
  a_clusters_held :
  assert property (@(posedge clk) disable iff (!rst_n) clusters_held)
  else $error("cluster registers differ from the clusters of the crossing in replay");
  a_ctl :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_matched)
  else $error("charged stream not %0d cycles after the replay", RESULT_DELAY);
  a_link :
  assert property (@(posedge clk) disable iff (!rst_n) link_sort_ctl_s21.valid |-> link_matched)
  else
    $error(
        "track %0d linked to cluster %0d, expected linked %0d cluster %0d",
        $sampled(
            link_sort_ctl_s21.index
        ),
        $sampled(
            link_sort_cand_s21[0].cluster
        ),
        $sampled(
            expected_link[0].linked
        ),
        $sampled(
            expected_link[0].cluster
        )
    );
`endif

endmodule
