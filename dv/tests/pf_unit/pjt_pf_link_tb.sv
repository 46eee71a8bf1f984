// =============================================================================
// pjt_pf_link_tb.sv : link unit with flat ports for the testbench
// =============================================================================
module pjt_pf_link_tb
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [                  $bits(stream_ctl_t)-1:0] cluster_ctl,
    input  logic [         NUM_CALO*$bits(pf_cluster_t)-1:0] cluster,
    input  logic [                  $bits(stream_ctl_t)-1:0] track_ctl,
    input  logic [          NUM_TRACK*$bits(pf_track_t)-1:0] track,
    input  logic                                             vertex_found,
    input  logic [                   $bits(pf_vertex_t)-1:0] vertex,
    input  logic [                   2*$bits(pf_bank_t)-1:0] bank,
    output logic [                  $bits(stream_ctl_t)-1:0] cand_ctl,
    output logic [           NUM_TRACK*$bits(pf_cand_t)-1:0] cand,
    output logic [                  $bits(pf_context_t)-1:0] crossing_context,
    output logic                                             puppi_valid,
    output logic [                        $bits(xing_t)-1:0] puppi_xing,
    output logic [CALO_JETS*NUM_CALO*$bits(pf_finish_t)-1:0] finish
);

  localparam int unsigned NUM_CLUSTER = CALO_JETS * NUM_CALO;

  // Packed views of the flat ports
  stream_ctl_t                   cluster_ctl_view;
  pf_cluster_t [   NUM_CALO-1:0] cluster_view;
  stream_ctl_t                   track_ctl_view;
  pf_track_t   [  NUM_TRACK-1:0] track_view;
  pf_vertex_t                    vertex_view;
  pf_bank_t    [            1:0] bank_view;
  stream_ctl_t                   cand_ctl_view;
  pf_cand_t    [  NUM_TRACK-1:0] cand_view;
  pf_context_t                   crossing_context_view;
  xing_t                         puppi_xing_view;
  pf_finish_t  [NUM_CLUSTER-1:0] finish_view;

  assign cluster_ctl_view = cluster_ctl;
  assign cluster_view     = cluster;
  assign track_ctl_view   = track_ctl;
  assign track_view       = track;
  assign vertex_view      = vertex;
  assign bank_view        = bank;

  assign cand_ctl         = cand_ctl_view;
  assign cand             = cand_view;
  assign crossing_context = crossing_context_view;
  assign puppi_xing       = puppi_xing_view;
  assign finish           = finish_view;

  pjt_pf_link #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_link (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .input_link_cluster_ctl_s8(cluster_ctl_view),
      .input_link_cluster_s8    (cluster_view),
      .vertex_link_ctl_s15      (track_ctl_view),
      .vertex_link_track_s15    (track_view),
      .vertex_link_found_s19    (vertex_found),
      .vertex_link_vertex_s19   (vertex_view),
      .regs_bank                (bank_view),
      .link_sort_ctl_s21        (cand_ctl_view),
      .link_sort_cand_s21       (cand_view),
      .link_sort_context_s21    (crossing_context_view),
      .link_puppi_valid_s33     (puppi_valid),
      .link_puppi_xing_s33      (puppi_xing_view),
      .link_puppi_finish_s33    (finish_view)
  );

endmodule
