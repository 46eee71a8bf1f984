// =============================================================================
// pjt_pf_system_tb.sv : jet processor feeding a one-input correlator
// =============================================================================
module pjt_pf_system_tb
  import pjt_pkg::*;
  import pjt_pf_pkg::PF_ADDR_W;
  import pjt_pf_pkg::PF_BEAT_W;
#(
    localparam int unsigned NUM_CALO  = 1,
    localparam int unsigned NUM_TRACK = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                orbit_marker,
    input  logic [  SECTORS-1:0]                cluster_link_valid,
    input  logic [  SECTORS-1:0][   LINK_W-1:0] cluster_link_data,
    input  logic                                cluster_apb_psel,
    input  logic                                cluster_apb_penable,
    input  logic                                cluster_apb_pwrite,
    input  logic [   ADDR_W-1:0]                cluster_apb_paddr,
    input  logic [   DATA_W-1:0]                cluster_apb_pwdata,
    input  logic [ DATA_W/8-1:0]                cluster_apb_pstrb,
    input  logic [          2:0]                cluster_apb_pprot,
    output logic [   DATA_W-1:0]                cluster_apb_prdata,
    output logic                                cluster_apb_pready,
    output logic                                cluster_apb_pslverr,
    output logic                                cluster_out_valid,
    output logic [   BEAT_W-1:0]                cluster_out_data,
    input  logic [NUM_TRACK-1:0]                track_valid,
    input  logic [NUM_TRACK-1:0][PF_BEAT_W-1:0] track_data,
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
    output logic [ NUM_CALO-1:0]                calo_valid,
    output logic [ NUM_CALO-1:0][PF_BEAT_W-1:0] calo_data,
    output logic                                out_valid,
    output logic [PF_BEAT_W-1:0]                out_data
);

  // ---------------------------------------------------------------------------
  // Jet processor
  // ---------------------------------------------------------------------------
  pjt_top #(
      .TAG_BUILD(1'b0)
  ) u_cluster (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_valid  (cluster_link_valid),
      .link_data   (cluster_link_data),
      .orbit_marker(orbit_marker),
      .apb_psel    (cluster_apb_psel),
      .apb_penable (cluster_apb_penable),
      .apb_pwrite  (cluster_apb_pwrite),
      .apb_paddr   (cluster_apb_paddr),
      .apb_pwdata  (cluster_apb_pwdata),
      .apb_pstrb   (cluster_apb_pstrb),
      .apb_pprot   (cluster_apb_pprot),
      .apb_prdata  (cluster_apb_prdata),
      .apb_pready  (cluster_apb_pready),
      .apb_pslverr (cluster_apb_pslverr),
      .out_valid   (cluster_out_valid),
      .out_data    (cluster_out_data)
  );

  // ---------------------------------------------------------------------------
  // Correlator
  // ---------------------------------------------------------------------------
  assign calo_valid = cluster_out_valid;
  assign calo_data  = cluster_out_data;

  pjt_pf_top #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_correlator (
      .clk         (clk),
      .rst_n       (rst_n),
      .calo_valid  (calo_valid),
      .calo_data   (calo_data),
      .track_valid (track_valid),
      .track_data  (track_data),
      .orbit_marker(orbit_marker),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (apb_pprot),
      .apb_prdata  (apb_prdata),
      .apb_pready  (apb_pready),
      .apb_pslverr (apb_pslverr),
      .out_valid   (out_valid),
      .out_data    (out_data)
  );

endmodule
