// =============================================================================
// pjt_pf_input_read.sv : slot checks, track cuts, clusters and verdict
// =============================================================================
module pjt_pf_input_read
  import pjt_pkg::BC_W;
  import pjt_pkg::RING_W;
  import pjt_pkg::ring_ctl_t;
  import pjt_pkg::xing_t;
  import pjt_bdt_pkg::in_jet_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // The read side keys on the ring index, not on the first and last flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  ring_ctl_t                                              timer_read_ctl_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ NUM_CALO-1:0][   PF_SLOTS-1:0][BC_W-1:0] rx_read_calo_tag,
    input  logic        [ NUM_CALO-1:0][   PF_SLOTS-1:0]           rx_read_calo_tag_valid,
    input  logic        [ NUM_CALO-1:0][   PF_SLOTS-1:0]           rx_read_calo_good,
    input  logic        [ NUM_CALO-1:0][   PF_SLOTS-1:0]           rx_read_calo_empty,
    // Score and veto of the jets are not used by the correlator
    /* verilator lint_off UNUSEDSIGNAL */
    input  in_jet_t     [ NUM_CALO-1:0]                            rx_read_jet,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NUM_TRACK-1:0][   PF_SLOTS-1:0][BC_W-1:0] rx_read_track_tag,
    input  logic        [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_tag_valid,
    input  logic        [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_good,
    input  logic        [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_open,
    input  in_track_t   [NUM_TRACK-1:0]                            rx_read_track,
    // Only the masks, eta offsets and track cuts of the banks are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pf_bank_t    [          1:0]                            regs_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ PF_SLOTS-1:0][  CALO_JETS-1:0]           read_rx_jet_select,
    output logic        [ PF_SLOTS-1:0][LINK_TRACKS-1:0]           read_rx_track_select,
    output logic        [ PF_SLOTS-1:0]                            read_rx_clear,
    output stream_ctl_t                                            input_vertex_ctl_s3,
    output pf_track_t   [NUM_TRACK-1:0]                            input_vertex_track_s3,
    output stream_ctl_t                                            input_link_cluster_ctl_s8,
    output pf_cluster_t [ NUM_CALO-1:0]                            input_link_cluster_s8,
    output logic                                                   input_out_verdict_valid_s14,
    output pf_verdict_t                                            input_out_verdict_s14,
    output logic        [ NUM_CALO-1:0]                            input_regs_calo_align_error,
    output logic        [ NUM_CALO-1:0]                            input_regs_calo_upstream_empty,
    output logic        [NUM_TRACK-1:0]                            input_regs_track_align_error
);

  localparam logic [RING_W-1:0] RING_TRACK_LAST = RING_W'(LINK_TRACKS - 1);
  localparam logic [RING_W-1:0] RING_CALO_CHECK = RING_W'(JET_READ_CYCLE - 2);
  localparam logic [RING_W-1:0] RING_JET_FIRST = RING_W'(JET_READ_CYCLE - 1);
  localparam logic [RING_W-1:0] RING_JET_LAST = RING_W'(JET_READ_CYCLE + CALO_JETS - 2);
  localparam logic [RING_W-1:0] RING_CHECK = RING_W'(CHECK_CYCLE - 1);
  localparam logic [TRACK_SLOT_INDEX_W-1:0] TRACK_INDEX_LAST = TRACK_SLOT_INDEX_W'(LINK_TRACKS - 1);
  localparam logic [TRACK_SLOT_INDEX_W-1:0] JET_INDEX_LAST = TRACK_SLOT_INDEX_W'(CALO_JETS - 1);
  localparam logic [FINE_SHIFT-1:0] FINE_LOW = FINE_SHIFT'(FINE_CENTRE);

  // ---------------------------------------------------------------------------
  // Crossing phase
  // ---------------------------------------------------------------------------
  // Ring r of the timer stands here in s(b) + 1 + r. Rings 0 to 11 read the
  // tracks, ring 5 is the first calorimeter check, rings 6 to 11 read the jets
  // and ring 12 is the second check.
  logic                                        track_read_s1;
  logic                                        track_first_s1;
  logic                                        calo_check_s6;
  logic                                        jet_read_s7;
  logic                                        jet_first_s7;
  logic                                        check_s13;
  logic [TRACK_SLOT_INDEX_W-1:0]               jet_index_s7;
  logic [          PF_SLOTS-1:0]               slot_select;
  logic [          NUM_CALO-1:0]               read_calo_mask;
  logic [         NUM_TRACK-1:0]               read_track_mask;
  logic [          NUM_CALO-1:0][PF_ETA_W-1:0] read_eta_offset;

  assign track_read_s1 = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring <= RING_TRACK_LAST);
  assign track_first_s1 = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring == '0);
  assign calo_check_s6 = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring == RING_CALO_CHECK);
  assign jet_read_s7 = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring >= RING_JET_FIRST) &&
      (timer_read_ctl_s1.ring <= RING_JET_LAST);
  assign jet_first_s7 = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring == RING_JET_FIRST);
  assign check_s13 = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring == RING_CHECK);
  assign jet_index_s7 = TRACK_SLOT_INDEX_W'(timer_read_ctl_s1.ring - RING_JET_FIRST);
  assign read_calo_mask = regs_bank[timer_read_ctl_s1.xing.epoch].calo_mask[NUM_CALO-1:0];
  assign read_track_mask = regs_bank[timer_read_ctl_s1.xing.epoch].track_mask[NUM_TRACK-1:0];
  assign read_eta_offset = regs_bank[timer_read_ctl_s1.xing.epoch].eta_offset[NUM_CALO-1:0];

  always_comb begin
    for (int s = 0; s < PF_SLOTS; s++) begin
      slot_select[s]   = timer_read_ctl_s1.xing.bc[PF_SLOT_W-1:0] == PF_SLOT_W'(s);
      read_rx_clear[s] = check_s13 && slot_select[s];
      for (int k = 0; k < LINK_TRACKS; k++) begin
        read_rx_track_select[s][k] = timer_read_ctl_s1.valid && slot_select[s] &&
            (timer_read_ctl_s1.ring == RING_W'(k));
      end
      for (int j = 0; j < CALO_JETS; j++) begin
        read_rx_jet_select[s][j] = timer_read_ctl_s1.valid && slot_select[s] &&
            (timer_read_ctl_s1.ring == RING_JET_FIRST + RING_W'(j));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot state of the crossing
  // ---------------------------------------------------------------------------
  logic [ NUM_CALO-1:0][BC_W-1:0] calo_tag;
  logic [ NUM_CALO-1:0]           calo_tag_valid;
  logic [ NUM_CALO-1:0]           calo_good;
  logic [ NUM_CALO-1:0]           calo_empty;
  logic [NUM_TRACK-1:0][BC_W-1:0] track_tag;
  logic [NUM_TRACK-1:0]           track_tag_valid;
  logic [NUM_TRACK-1:0]           track_good;
  logic [NUM_TRACK-1:0]           track_open;
  logic [ NUM_CALO-1:0]           calo_tag_match;
  logic [NUM_TRACK-1:0]           track_tag_match;

  always_comb begin
    for (int p = 0; p < NUM_CALO; p++) begin
      calo_tag[p]       = '0;
      calo_tag_valid[p] = 1'b0;
      calo_good[p]      = 1'b0;
      calo_empty[p]     = 1'b0;
      for (int s = 0; s < PF_SLOTS; s++) begin
        calo_tag[p] = calo_tag[p] | (rx_read_calo_tag[p][s] & {BC_W{slot_select[s]}});
        calo_tag_valid[p] = calo_tag_valid[p] | (rx_read_calo_tag_valid[p][s] & slot_select[s]);
        calo_good[p] = calo_good[p] | (rx_read_calo_good[p][s] & slot_select[s]);
        calo_empty[p] = calo_empty[p] | (rx_read_calo_empty[p][s] & slot_select[s]);
      end
      calo_tag_match[p] = calo_tag_valid[p] && (calo_tag[p] == timer_read_ctl_s1.xing.bc);
    end

    for (int t = 0; t < NUM_TRACK; t++) begin
      track_tag[t]       = '0;
      track_tag_valid[t] = 1'b0;
      track_good[t]      = 1'b0;
      track_open[t]      = 1'b0;
      for (int s = 0; s < PF_SLOTS; s++) begin
        track_tag[t] = track_tag[t] | (rx_read_track_tag[t][s] & {BC_W{slot_select[s]}});
        track_tag_valid[t] = track_tag_valid[t] | (rx_read_track_tag_valid[t][s] & slot_select[s]);
        track_good[t] = track_good[t] | (rx_read_track_good[t][s] & slot_select[s]);
        track_open[t] = track_open[t] | (rx_read_track_open[t][s] & slot_select[s]);
      end
      track_tag_match[t] = track_tag_valid[t] && (track_tag[t] == timer_read_ctl_s1.xing.bc);
    end
  end

  // ---------------------------------------------------------------------------
  // First checks
  // ---------------------------------------------------------------------------
  logic [ NUM_CALO-1:0] calo_start_match_q;
  logic [NUM_TRACK-1:0] track_start_match_q;
  logic [NUM_TRACK-1:0] track_start_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calo_start_match_q  <= '0;
      track_start_match_q <= '0;
    end else begin
      if (calo_check_s6) begin
        calo_start_match_q <= calo_tag_match;
      end
      if (track_first_s1) begin
        track_start_match_q <= track_tag_match;
      end
    end
  end

  assign track_start_match = track_first_s1 ? track_tag_match : track_start_match_q;

  // ---------------------------------------------------------------------------
  // Track read register
  // ---------------------------------------------------------------------------
  logic                               track_read_valid_s2;
  logic      [TRACK_SLOT_INDEX_W-1:0] track_read_index_s2;
  xing_t                              track_read_xing_s2;
  in_track_t [         NUM_TRACK-1:0] track_read_s2;
  logic      [         NUM_TRACK-1:0] track_zero_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_read_valid_s2 <= 1'b0;
    end else begin
      track_read_valid_s2 <= track_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (track_read_s1) begin
      track_read_index_s2 <= TRACK_SLOT_INDEX_W'(timer_read_ctl_s1.ring);
      track_read_xing_s2  <= timer_read_ctl_s1.xing;
      track_read_s2       <= rx_read_track;
      track_zero_s2       <= read_track_mask | ~track_start_match;
    end
  end

  // ---------------------------------------------------------------------------
  // Track cuts
  // ---------------------------------------------------------------------------
  logic      [QUALITY_W-1:0] quality_min_s2;
  logic      [     PT_W-1:0] pt_min_s2;
  logic      [     PT_W-1:0] vertex_pt_cap_s2;
  logic      [NUM_TRACK-1:0] track_present_s2;
  pf_track_t [NUM_TRACK-1:0] track_cut_s2;

  assign quality_min_s2   = regs_bank[track_read_xing_s2.epoch].quality_min;
  assign pt_min_s2        = regs_bank[track_read_xing_s2.epoch].pt_min;
  assign vertex_pt_cap_s2 = regs_bank[track_read_xing_s2.epoch].vertex_pt_cap;

  always_comb begin
    for (int t = 0; t < NUM_TRACK; t++) begin
      track_present_s2[t] = track_read_s2[t].valid && !track_zero_s2[t] &&
          (track_read_s2[t].quality >= quality_min_s2) &&
          (track_read_s2[t].pt >= pt_min_s2);
      track_cut_s2[t] = '0;
      if (track_present_s2[t]) begin
        track_cut_s2[t].present = 1'b1;
        track_cut_s2[t].pt = track_read_s2[t].pt;
        track_cut_s2[t].vertex_pt = (track_read_s2[t].pt > vertex_pt_cap_s2) ?
            vertex_pt_cap_s2 : track_read_s2[t].pt;
        track_cut_s2[t].eta = track_read_s2[t].eta;
        track_cut_s2[t].phi = track_read_s2[t].phi;
        track_cut_s2[t].z0 = track_read_s2[t].z0;
        track_cut_s2[t].charge = track_read_s2[t].charge;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_vertex_ctl_s3   <= '0;
      input_vertex_track_s3 <= '0;
    end else begin
      input_vertex_ctl_s3 <= '0;
      if (track_read_valid_s2) begin
        input_vertex_ctl_s3.valid <= 1'b1;
        input_vertex_ctl_s3.first <= track_read_index_s2 == '0;
        input_vertex_ctl_s3.last  <= track_read_index_s2 == TRACK_INDEX_LAST;
        input_vertex_ctl_s3.index <= track_read_index_s2;
        input_vertex_ctl_s3.xing  <= track_read_xing_s2;
        input_vertex_track_s3     <= track_cut_s2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clusters
  // ---------------------------------------------------------------------------
  // The eta sum is kept to seven bits, which covers ring 13 plus the largest
  // offset and gives the ten-bit fine eta once shifted.
  logic        [NUM_CALO-1:0]               jet_present_s7;
  logic        [NUM_CALO-1:0][PF_ETA_W-1:0] jet_eta_sum_s7;
  pf_cluster_t [NUM_CALO-1:0]               cluster_s7;

  always_comb begin
    for (int p = 0; p < NUM_CALO; p++) begin
      jet_present_s7[p] = rx_read_jet[p].valid && !read_calo_mask[p] && calo_start_match_q[p];
      jet_eta_sum_s7[p] = PF_ETA_W'(rx_read_jet[p].eta) + read_eta_offset[p];
      cluster_s7[p] = '0;
      if (jet_present_s7[p]) begin
        cluster_s7[p].present = 1'b1;
        cluster_s7[p].eta = {jet_eta_sum_s7[p], FINE_LOW};
        cluster_s7[p].phi = {rx_read_jet[p].phi, FINE_LOW};
        cluster_s7[p].et = rx_read_jet[p].et;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_link_cluster_ctl_s8 <= '0;
      input_link_cluster_s8     <= '0;
    end else begin
      input_link_cluster_ctl_s8 <= '0;
      if (jet_read_s7) begin
        input_link_cluster_ctl_s8.valid <= 1'b1;
        input_link_cluster_ctl_s8.first <= jet_first_s7;
        input_link_cluster_ctl_s8.last  <= jet_index_s7 == JET_INDEX_LAST;
        input_link_cluster_ctl_s8.index <= jet_index_s7;
        input_link_cluster_ctl_s8.xing  <= timer_read_ctl_s1.xing;
        input_link_cluster_s8           <= cluster_s7;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Second check
  // ---------------------------------------------------------------------------
  logic [ NUM_CALO-1:0] calo_align_error_s13;
  logic [ NUM_CALO-1:0] calo_upstream_empty_s13;
  logic [ NUM_CALO-1:0] calo_bad_s13;
  logic [NUM_TRACK-1:0] track_align_error_s13;
  logic [NUM_TRACK-1:0] track_bad_s13;
  logic                 empty_s13;

  assign calo_align_error_s13 = ~calo_start_match_q | ~calo_tag_match;
  assign calo_upstream_empty_s13 = ~calo_align_error_s13 & calo_good & calo_empty;
  assign calo_bad_s13 = calo_align_error_s13 | ~calo_good | calo_empty;
  assign track_align_error_s13 = ~track_start_match_q | ~track_tag_match | track_open;
  assign track_bad_s13 = track_align_error_s13 | ~track_good;

  assign empty_s13 = |(calo_bad_s13 & ~read_calo_mask) || |(track_bad_s13 & ~read_track_mask);

  // ---------------------------------------------------------------------------
  // Verdict and error pulses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_out_verdict_valid_s14    <= 1'b0;
      input_out_verdict_s14          <= '0;
      input_regs_calo_align_error    <= '0;
      input_regs_calo_upstream_empty <= '0;
      input_regs_track_align_error   <= '0;
    end else begin
      input_out_verdict_valid_s14    <= check_s13;
      input_regs_calo_align_error    <= check_s13 ? calo_align_error_s13 : '0;
      input_regs_calo_upstream_empty <= check_s13 ? calo_upstream_empty_s13 : '0;
      input_regs_track_align_error   <= check_s13 ? track_align_error_s13 : '0;
      if (check_s13) begin
        input_out_verdict_s14.xing           <= timer_read_ctl_s1.xing;
        input_out_verdict_s14.empty          <= empty_s13;
        input_out_verdict_s14.calo_bad_mask  <= CALO_MAX'(calo_bad_s13);
        input_out_verdict_s14.track_bad_mask <= TRACK_MAX'(track_bad_s13);
      end
    end
  end

endmodule
