// =============================================================================
// pjt_pf_top.sv : particle-flow and pile-up correlator top
// =============================================================================
module pjt_pf_top
  import pjt_pkg::DATA_W;
  import pjt_pkg::timer_status_t;
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [ NUM_CALO-1:0]                calo_valid,
    input  logic [ NUM_CALO-1:0][PF_BEAT_W-1:0] calo_data,
    input  logic [NUM_TRACK-1:0]                track_valid,
    input  logic [NUM_TRACK-1:0][PF_BEAT_W-1:0] track_data,
    input  logic                                orbit_marker,
    input  logic                                apb_psel,
    input  logic                                apb_penable,
    input  logic                                apb_pwrite,
    input  logic [PF_ADDR_W-1:0]                apb_paddr,
    input  logic [   DATA_W-1:0]                apb_pwdata,
    input  logic [ DATA_W/8-1:0]                apb_pstrb,
    input  logic [          2:0]                apb_pprot,
    output logic [   DATA_W-1:0]                apb_prdata,
    output logic                                apb_pready,
    output logic                                apb_pslverr,
    output logic                                out_valid,
    output logic [PF_BEAT_W-1:0]                out_data
);

  localparam int unsigned NUM_CLUSTERS = CALO_JETS * NUM_CALO;

  if (NUM_CALO < 1 || NUM_CALO > CALO_MAX) begin : g_bad_calo
    $error("pjt_pf_top: NUM_CALO %0d is outside 1 to %0d", NUM_CALO, CALO_MAX);
  end
  if (NUM_TRACK < 1 || NUM_TRACK > TRACK_MAX) begin : g_bad_track
    $error("pjt_pf_top: NUM_TRACK %0d is outside 1 to %0d", NUM_TRACK, TRACK_MAX);
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  pjt_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  logic          [PF_ALIGN_DELAY_W-1:0]                 regs_input_align_delay;
  logic                                                 regs_input_resync;
  logic                                                 regs_input_apply_block;
  pf_bank_t      [                 1:0]                 regs_bank;

  timer_status_t                                        input_regs_status;
  logic                                                 input_regs_apply;
  logic                                                 input_regs_apply_epoch;
  logic                                                 input_regs_orbit_error;
  logic          [        NUM_CALO-1:0]                 input_regs_calo_framing_error;
  logic          [        NUM_CALO-1:0]                 input_regs_calo_align_error;
  logic          [        NUM_CALO-1:0]                 input_regs_calo_upstream_empty;
  logic          [       NUM_TRACK-1:0]                 input_regs_track_framing_error;
  logic          [       NUM_TRACK-1:0]                 input_regs_track_crc_error;
  logic          [       NUM_TRACK-1:0]                 input_regs_track_align_error;
  stream_ctl_t                                          input_vertex_ctl_s3;
  pf_track_t     [       NUM_TRACK-1:0]                 input_vertex_track_s3;
  stream_ctl_t                                          input_link_cluster_ctl_s8;
  pf_cluster_t   [        NUM_CALO-1:0]                 input_link_cluster_s8;
  logic                                                 input_out_verdict_valid_s14;
  pf_verdict_t                                          input_out_verdict_s14;

  stream_ctl_t                                          vertex_link_ctl_s15;
  pf_track_t     [       NUM_TRACK-1:0]                 vertex_link_track_s15;
  logic                                                 vertex_link_found_s19;
  pf_vertex_t                                           vertex_link_vertex_s19;

  stream_ctl_t                                          link_sort_ctl_s21;
  pf_cand_t      [       NUM_TRACK-1:0]                 link_sort_cand_s21;
  pf_context_t                                          link_sort_context_s21;
  logic                                                 link_puppi_valid_s33;
  xing_t                                                link_puppi_xing_s33;
  pf_finish_t    [    NUM_CLUSTERS-1:0]                 link_puppi_finish_s33;

  stream_ctl_t                                          puppi_sort_ctl_s37;
  pf_cand_t      [    FINISH_GROUP-1:0]                 puppi_sort_cand_s37;

  logic                                                 sort_out_valid;
  pf_context_t                                          sort_out_context;
  pf_sums_t                                             sort_out_sums;
  pf_cand_t      [  TOP_CANDIDATES-1:0]                 sort_out_cand;

  logic                                                 out_regs_frame;
  logic                                                 out_regs_empty;
  logic                                                 out_regs_no_vertex;
  logic                                                 out_regs_overflow;
  logic          [  PILEUP_COUNT_W-1:0]                 out_regs_pileup_count;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  pjt_pf_regs #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_regs (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_pprot                     (apb_pprot),
      .apb_prdata                    (apb_prdata),
      .apb_pready                    (apb_pready),
      .apb_pslverr                   (apb_pslverr),
      .input_regs_status             (input_regs_status),
      .input_regs_apply              (input_regs_apply),
      .input_regs_apply_epoch        (input_regs_apply_epoch),
      .input_regs_orbit_error        (input_regs_orbit_error),
      .input_regs_calo_framing_error (input_regs_calo_framing_error),
      .input_regs_calo_align_error   (input_regs_calo_align_error),
      .input_regs_calo_upstream_empty(input_regs_calo_upstream_empty),
      .input_regs_track_framing_error(input_regs_track_framing_error),
      .input_regs_track_crc_error    (input_regs_track_crc_error),
      .input_regs_track_align_error  (input_regs_track_align_error),
      .out_regs_frame                (out_regs_frame),
      .out_regs_empty                (out_regs_empty),
      .out_regs_no_vertex            (out_regs_no_vertex),
      .out_regs_overflow             (out_regs_overflow),
      .out_regs_pileup_count         (out_regs_pileup_count),
      .regs_input_align_delay        (regs_input_align_delay),
      .regs_input_resync             (regs_input_resync),
      .regs_input_apply_block        (regs_input_apply_block),
      .regs_bank                     (regs_bank)
  );

  // ---------------------------------------------------------------------------
  // Receivers, crossing timer, read side, cuts and verdict
  // ---------------------------------------------------------------------------
  pjt_pf_input #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_input (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .calo_valid                    (calo_valid),
      .calo_data                     (calo_data),
      .track_valid                   (track_valid),
      .track_data                    (track_data),
      .orbit_marker                  (orbit_marker),
      .regs_input_align_delay        (regs_input_align_delay),
      .regs_input_resync             (regs_input_resync),
      .regs_input_apply_block        (regs_input_apply_block),
      .regs_bank                     (regs_bank),
      .input_vertex_ctl_s3           (input_vertex_ctl_s3),
      .input_vertex_track_s3         (input_vertex_track_s3),
      .input_link_cluster_ctl_s8     (input_link_cluster_ctl_s8),
      .input_link_cluster_s8         (input_link_cluster_s8),
      .input_out_verdict_valid_s14   (input_out_verdict_valid_s14),
      .input_out_verdict_s14         (input_out_verdict_s14),
      .input_regs_status             (input_regs_status),
      .input_regs_apply              (input_regs_apply),
      .input_regs_apply_epoch        (input_regs_apply_epoch),
      .input_regs_orbit_error        (input_regs_orbit_error),
      .input_regs_calo_framing_error (input_regs_calo_framing_error),
      .input_regs_calo_align_error   (input_regs_calo_align_error),
      .input_regs_calo_upstream_empty(input_regs_calo_upstream_empty),
      .input_regs_track_framing_error(input_regs_track_framing_error),
      .input_regs_track_crc_error    (input_regs_track_crc_error),
      .input_regs_track_align_error  (input_regs_track_align_error)
  );

  // ---------------------------------------------------------------------------
  // Primary vertex and track replay
  // ---------------------------------------------------------------------------
  pjt_pf_vertex #(
      .NUM_TRACK(NUM_TRACK)
  ) u_vertex (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .input_vertex_ctl_s3   (input_vertex_ctl_s3),
      .input_vertex_track_s3 (input_vertex_track_s3),
      .regs_bank             (regs_bank),
      .vertex_link_ctl_s15   (vertex_link_ctl_s15),
      .vertex_link_track_s15 (vertex_link_track_s15),
      .vertex_link_found_s19 (vertex_link_found_s19),
      .vertex_link_vertex_s19(vertex_link_vertex_s19)
  );

  // ---------------------------------------------------------------------------
  // Track to cluster link, track and PUPPI sums, charged candidates
  // ---------------------------------------------------------------------------
  pjt_pf_link #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_link (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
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
  // Neutral candidates and weights
  // ---------------------------------------------------------------------------
  pjt_pf_puppi #(
      .NUM_CALO(NUM_CALO)
  ) u_puppi (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .link_puppi_valid_s33 (link_puppi_valid_s33),
      .link_puppi_xing_s33  (link_puppi_xing_s33),
      .link_puppi_finish_s33(link_puppi_finish_s33),
      .regs_bank            (regs_bank),
      .puppi_sort_ctl_s37   (puppi_sort_ctl_s37),
      .puppi_sort_cand_s37  (puppi_sort_cand_s37)
  );

  // ---------------------------------------------------------------------------
  // Top 13, event sums and counts
  // ---------------------------------------------------------------------------
  pjt_pf_sort #(
      .NUM_TRACK(NUM_TRACK)
  ) u_sort (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .link_sort_ctl_s21    (link_sort_ctl_s21),
      .link_sort_cand_s21   (link_sort_cand_s21),
      .link_sort_context_s21(link_sort_context_s21),
      .puppi_sort_ctl_s37   (puppi_sort_ctl_s37),
      .puppi_sort_cand_s37  (puppi_sort_cand_s37),
      .sort_out_valid       (sort_out_valid),
      .sort_out_context     (sort_out_context),
      .sort_out_sums        (sort_out_sums),
      .sort_out_cand        (sort_out_cand)
  );

  // ---------------------------------------------------------------------------
  // Output frame
  // ---------------------------------------------------------------------------
  pjt_pf_out u_out (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .input_out_verdict_valid_s14(input_out_verdict_valid_s14),
      .input_out_verdict_s14      (input_out_verdict_s14),
      .sort_out_valid             (sort_out_valid),
      .sort_out_context           (sort_out_context),
      .sort_out_sums              (sort_out_sums),
      .sort_out_cand              (sort_out_cand),
      .out_valid                  (out_valid),
      .out_data                   (out_data),
      .out_regs_frame             (out_regs_frame),
      .out_regs_empty             (out_regs_empty),
      .out_regs_no_vertex         (out_regs_no_vertex),
      .out_regs_overflow          (out_regs_overflow),
      .out_regs_pileup_count      (out_regs_pileup_count)
  );

endmodule
