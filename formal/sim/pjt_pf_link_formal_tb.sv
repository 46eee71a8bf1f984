// =============================================================================
// pjt_pf_link_formal_tb.sv : random legal stimulus for the link properties
// =============================================================================
module pjt_pf_link_formal_tb;
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;

  localparam int unsigned NUM_CALO = 1;
  localparam int unsigned NUM_TRACK = 1;
  localparam int unsigned CROSSINGS = 4000;
  localparam int unsigned CLUSTERS = CALO_JETS * NUM_CALO;
  localparam int unsigned REPLAY_DELAY = REPLAY_CYCLE - CLUSTER_STREAM_CYCLE;
  localparam int unsigned FOUND_DELAY = VERTEX_CYCLE - CLUSTER_STREAM_CYCLE;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  stream_ctl_t                 cluster_ctl;
  pf_cluster_t [ NUM_CALO-1:0] cluster;
  stream_ctl_t                 replay_ctl;
  pf_track_t   [NUM_TRACK-1:0] track;
  logic                        found;
  pf_vertex_t                  vertex;
  pf_bank_t    [          1:0] bank;

  pjt_pf_link_formal #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .input_link_cluster_ctl_s8(cluster_ctl),
      .input_link_cluster_s8    (cluster),
      .vertex_link_ctl_s15      (replay_ctl),
      .vertex_link_track_s15    (track),
      .vertex_link_found_s19    (found),
      .vertex_link_vertex_s19   (vertex),
      .regs_bank                (bank)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Crossing contents
  // ---------------------------------------------------------------------------
  // Clusters sit at the centres of their regions. Most tracks are placed
  // within a few fine steps of a cluster, across the phi wrap as well, so
  // links, ties and misses are all frequent. The vertex is valid with the
  // widest DZ_MAX in most crossings, which makes every present track a
  // candidate.
  typedef struct {
    xing_t                                      xing;
    pf_cluster_t [CALO_JETS-1:0][NUM_CALO-1:0]  clusters;
    pf_track_t [LINK_TRACKS-1:0][NUM_TRACK-1:0] tracks;
    pf_vertex_t                                 vertex;
  } crossing_t;

  function automatic crossing_t make_crossing();
    crossing_t crossing;
    crossing.xing = xing_t'($urandom);
    crossing.vertex.valid = $urandom % 8 != 0;
    crossing.vertex.bin = VERTEX_BIN_W'($urandom);
    for (int unsigned j = 0; j < CALO_JETS; j++) begin
      for (int unsigned p = 0; p < NUM_CALO; p++) begin
        crossing.clusters[j][p] = pf_cluster_t'({$urandom, $urandom});
        crossing.clusters[j][p].present = $urandom % 4 != 0;
        crossing.clusters[j][p].eta = ETA_FINE_W'(8 * ($urandom % 6) + 4);
        crossing.clusters[j][p].phi = PHI_FINE_W'(8 * (($urandom % 2) ? $urandom % 3 : 15 + $urandom % 3) + 4);
      end
    end
    for (int unsigned k = 0; k < LINK_TRACKS; k++) begin
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        pf_track_t track_in;
        int        phi;
        track_in = pf_track_t'({$urandom, $urandom, $urandom});
        track_in.present = $urandom % 8 != 0;
        track_in.eta = ETA_FINE_W'($urandom % 56);
        phi = ($urandom % 2) ? $urandom % 40 : 104 + $urandom % 40;
        track_in.phi = PHI_FINE_W'(phi % PHI_FINE_PERIOD);
        crossing.tracks[k][t] = track_in;
      end
    end
    return crossing;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The cluster stream of a crossing starts in s + 8 and its replay in
  // s + 15. Crossings start 14 cycles apart, with a longer gap now and then.
  // The banks change only while no track is replayed.
  crossing_t   flight  [$];
  int unsigned started;
  int unsigned age     [$];

  task automatic drive_cycle();
    cluster_ctl = '0;
    replay_ctl  = '0;
    cluster     = pf_cluster_t'({$urandom, $urandom});
    track       = pf_track_t'({$urandom, $urandom, $urandom});
    found       = 1'b0;
    for (int unsigned n = 0; n < flight.size(); n++) begin
      int unsigned step;
      step = age[n];
      if (step < CALO_JETS) begin
        cluster_ctl.valid = 1'b1;
        cluster_ctl.first = step == 0;
        cluster_ctl.last  = step == CALO_JETS - 1;
        cluster_ctl.index = TRACK_SLOT_INDEX_W'(step);
        cluster_ctl.xing  = flight[n].xing;
        cluster           = flight[n].clusters[step];
      end
      if (step >= REPLAY_DELAY && step < REPLAY_DELAY + LINK_TRACKS) begin
        replay_ctl.valid = 1'b1;
        replay_ctl.first = step == REPLAY_DELAY;
        replay_ctl.last  = step == REPLAY_DELAY + LINK_TRACKS - 1;
        replay_ctl.index = TRACK_SLOT_INDEX_W'(step - REPLAY_DELAY);
        replay_ctl.xing  = flight[n].xing;
        track            = flight[n].tracks[step-REPLAY_DELAY];
      end
      if (step == FOUND_DELAY) begin
        found  = 1'b1;
        vertex = flight[n].vertex;
      end
    end
  endtask

  initial begin
    cluster_ctl = '0;
    cluster     = '0;
    replay_ctl  = '0;
    track       = '0;
    found       = 1'b0;
    vertex      = '0;
    bank        = '0;
    for (int epoch = 0; epoch < 2; epoch++) begin
      bank[epoch].dr2_link = DR2_LINK_RESET;
      bank[epoch].dz_max   = '1;
    end
    started = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    while (started < CROSSINGS || flight.size() != 0) begin
      int unsigned gap;
      gap = ($urandom % 8 == 0) ? PF_CROSSING_CLOCKS + $urandom % 30 : PF_CROSSING_CLOCKS;
      if (started < CROSSINGS) begin
        flight.push_back(make_crossing());
        age.push_back(0);
        started++;
      end
      for (int unsigned cycle = 0; cycle < gap; cycle++) begin
        @(negedge clk);
        drive_cycle();
        if (!replay_ctl.valid && !dut.replay_valid_q && $urandom % 16 == 0) begin
          for (int epoch = 0; epoch < 2; epoch++) begin
            bank[epoch].dr2_link = ($urandom % 4 == 0) ? DR2_W'($urandom) : DR2_W'($urandom % 80);
            bank[epoch].dz_max   = ($urandom % 4 == 0) ? DZ_W'($urandom) : '1;
          end
        end
        for (int unsigned n = 0; n < age.size(); n++) begin
          age[n]++;
        end
        while (age.size() != 0 && age[0] > REPLAY_DELAY + LINK_TRACKS + 20) begin
          void'(age.pop_front());
          void'(flight.pop_front());
        end
        if (started >= CROSSINGS && flight.size() == 0) begin
          break;
        end
      end
    end

    repeat (40) @(negedge clk);
    $display("pjt_pf_link_formal_tb: %0d crossings", started);
    $finish;
  end

endmodule
