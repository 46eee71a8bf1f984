// =============================================================================
// pjt_pf_input.sv : correlator receivers, crossing timer and read side
// =============================================================================
module pjt_pf_input
  import pjt_pkg::BC_W;
  import pjt_pkg::ring_ctl_t;
  import pjt_pkg::timer_status_t;
  import pjt_bdt_pkg::in_jet_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic          [        NUM_CALO-1:0]                calo_valid,
    input  logic          [        NUM_CALO-1:0][PF_BEAT_W-1:0] calo_data,
    input  logic          [       NUM_TRACK-1:0]                track_valid,
    input  logic          [       NUM_TRACK-1:0][PF_BEAT_W-1:0] track_data,
    input  logic                                                orbit_marker,
    input  logic          [PF_ALIGN_DELAY_W-1:0]                regs_input_align_delay,
    input  logic                                                regs_input_resync,
    input  logic                                                regs_input_apply_block,
    input  pf_bank_t      [                 1:0]                regs_bank,
    output stream_ctl_t                                         input_vertex_ctl_s3,
    output pf_track_t     [       NUM_TRACK-1:0]                input_vertex_track_s3,
    output stream_ctl_t                                         input_link_cluster_ctl_s8,
    output pf_cluster_t   [        NUM_CALO-1:0]                input_link_cluster_s8,
    output logic                                                input_out_verdict_valid_s14,
    output pf_verdict_t                                         input_out_verdict_s14,
    output timer_status_t                                       input_regs_status,
    output logic                                                input_regs_apply,
    output logic                                                input_regs_apply_epoch,
    output logic                                                input_regs_orbit_error,
    output logic          [        NUM_CALO-1:0]                input_regs_calo_framing_error,
    output logic          [        NUM_CALO-1:0]                input_regs_calo_align_error,
    output logic          [        NUM_CALO-1:0]                input_regs_calo_upstream_empty,
    output logic          [       NUM_TRACK-1:0]                input_regs_track_framing_error,
    output logic          [       NUM_TRACK-1:0]                input_regs_track_crc_error,
    output logic          [       NUM_TRACK-1:0]                input_regs_track_align_error
);

  if (NUM_CALO < 1 || NUM_CALO > CALO_MAX) begin : g_bad_calo
    $error("pjt_pf_input: NUM_CALO %0d is outside 1 to %0d", NUM_CALO, CALO_MAX);
  end
  if (NUM_TRACK < 1 || NUM_TRACK > TRACK_MAX) begin : g_bad_track
    $error("pjt_pf_input: NUM_TRACK %0d is outside 1 to %0d", NUM_TRACK, TRACK_MAX);
  end

  // ---------------------------------------------------------------------------
  // Crossing timer and drain flush
  // ---------------------------------------------------------------------------
  ring_ctl_t                 timer_read_ctl_s1;
  logic                      timer_rx_flush;

  // The tag capture serves the classifier. Here the slot and ring index select
  // flops directly and the first checks compare the live tags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      timer_read_tag_capture;
  logic      [PF_SLOT_W-1:0] timer_read_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  pjt_input_timer #(
      .CROSSING_CLOCKS(PF_CROSSING_CLOCKS),
      .ALIGN_DELAY_W  (PF_ALIGN_DELAY_W)
  ) u_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .orbit_marker          (orbit_marker),
      .regs_input_align_delay(regs_input_align_delay),
      .regs_input_resync     (regs_input_resync),
      .regs_input_apply_block(regs_input_apply_block),
      .timer_rx_flush        (timer_rx_flush),
      .timer_read_tag_capture(timer_read_tag_capture),
      .timer_read_slot       (timer_read_slot),
      .timer_read_ctl_s1     (timer_read_ctl_s1),
      .input_regs_status     (input_regs_status),
      .input_regs_apply      (input_regs_apply),
      .input_regs_apply_epoch(input_regs_apply_epoch),
      .input_regs_orbit_error(input_regs_orbit_error)
  );

  // ---------------------------------------------------------------------------
  // Calorimeter receivers
  // ---------------------------------------------------------------------------
  logic    [NUM_CALO-1:0][ PF_SLOTS-1:0][BC_W-1:0] rx_read_calo_tag;
  logic    [NUM_CALO-1:0][ PF_SLOTS-1:0]           rx_read_calo_tag_valid;
  logic    [NUM_CALO-1:0][ PF_SLOTS-1:0]           rx_read_calo_good;
  logic    [NUM_CALO-1:0][ PF_SLOTS-1:0]           rx_read_calo_empty;
  in_jet_t [NUM_CALO-1:0]                          rx_read_jet;
  logic    [PF_SLOTS-1:0][CALO_JETS-1:0]           read_rx_jet_select;
  logic    [PF_SLOTS-1:0]                          read_rx_clear;

  for (genvar p = 0; p < NUM_CALO; p++) begin : g_calo_rx
    pjt_bdt_input_rx u_rx (
        .clk                  (clk),
        .rst_n                (rst_n),
        .in_valid             (calo_valid[p]),
        .in_data              (calo_data[p]),
        .read_rx_jet_select   (read_rx_jet_select),
        .read_rx_clear        (read_rx_clear),
        .timer_rx_flush       (timer_rx_flush),
        .rx_read_tag          (rx_read_calo_tag[p]),
        .rx_read_tag_valid    (rx_read_calo_tag_valid[p]),
        .rx_read_good         (rx_read_calo_good[p]),
        .rx_read_empty        (rx_read_calo_empty[p]),
        .rx_read_jet          (rx_read_jet[p]),
        .rx_regs_framing_error(input_regs_calo_framing_error[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Track receivers
  // ---------------------------------------------------------------------------
  logic      [NUM_TRACK-1:0][   PF_SLOTS-1:0][BC_W-1:0] rx_read_track_tag;
  logic      [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_tag_valid;
  logic      [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_good;
  logic      [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_open;
  in_track_t [NUM_TRACK-1:0]                            rx_read_track;
  logic      [ PF_SLOTS-1:0][LINK_TRACKS-1:0]           read_rx_track_select;

  for (genvar t = 0; t < NUM_TRACK; t++) begin : g_track_rx
    pjt_pf_input_track_rx u_rx (
        .clk                  (clk),
        .rst_n                (rst_n),
        .track_valid          (track_valid[t]),
        .track_data           (track_data[t]),
        .read_rx_track_select (read_rx_track_select),
        .read_rx_clear        (read_rx_clear),
        .timer_rx_flush       (timer_rx_flush),
        .rx_read_tag          (rx_read_track_tag[t]),
        .rx_read_tag_valid    (rx_read_track_tag_valid[t]),
        .rx_read_good         (rx_read_track_good[t]),
        .rx_read_open         (rx_read_track_open[t]),
        .rx_read_track        (rx_read_track[t]),
        .rx_regs_framing_error(input_regs_track_framing_error[t]),
        .rx_regs_crc_error    (input_regs_track_crc_error[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Read side and verdict
  // ---------------------------------------------------------------------------
  pjt_pf_input_read #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_read (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .timer_read_ctl_s1             (timer_read_ctl_s1),
      .rx_read_calo_tag              (rx_read_calo_tag),
      .rx_read_calo_tag_valid        (rx_read_calo_tag_valid),
      .rx_read_calo_good             (rx_read_calo_good),
      .rx_read_calo_empty            (rx_read_calo_empty),
      .rx_read_jet                   (rx_read_jet),
      .rx_read_track_tag             (rx_read_track_tag),
      .rx_read_track_tag_valid       (rx_read_track_tag_valid),
      .rx_read_track_good            (rx_read_track_good),
      .rx_read_track_open            (rx_read_track_open),
      .rx_read_track                 (rx_read_track),
      .regs_bank                     (regs_bank),
      .read_rx_jet_select            (read_rx_jet_select),
      .read_rx_track_select          (read_rx_track_select),
      .read_rx_clear                 (read_rx_clear),
      .input_vertex_ctl_s3           (input_vertex_ctl_s3),
      .input_vertex_track_s3         (input_vertex_track_s3),
      .input_link_cluster_ctl_s8     (input_link_cluster_ctl_s8),
      .input_link_cluster_s8         (input_link_cluster_s8),
      .input_out_verdict_valid_s14   (input_out_verdict_valid_s14),
      .input_out_verdict_s14         (input_out_verdict_s14),
      .input_regs_calo_align_error   (input_regs_calo_align_error),
      .input_regs_calo_upstream_empty(input_regs_calo_upstream_empty),
      .input_regs_track_align_error  (input_regs_track_align_error)
  );

endmodule
