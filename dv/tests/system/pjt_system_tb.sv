// =============================================================================
// pjt_system_tb.sv : two jet processors feeding one classifier
// =============================================================================
module pjt_system_tb
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter  int unsigned NUM_ENGINES = 1,
    localparam int unsigned NUM_INPUTS  = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 orbit_marker,
    input  logic [   SECTORS-1:0]                cluster_link_valid,
    input  logic [   SECTORS-1:0][   LINK_W-1:0] cluster_link_data,
    input  logic                                 cluster_apb_psel,
    input  logic                                 cluster_apb_penable,
    input  logic                                 cluster_apb_pwrite,
    input  logic [    ADDR_W-1:0]                cluster_apb_paddr,
    input  logic [    DATA_W-1:0]                cluster_apb_pwdata,
    input  logic [  DATA_W/8-1:0]                cluster_apb_pstrb,
    input  logic [           2:0]                cluster_apb_pprot,
    output logic [    DATA_W-1:0]                cluster_apb_prdata,
    output logic                                 cluster_apb_pready,
    output logic                                 cluster_apb_pslverr,
    output logic                                 cluster_out_valid,
    output logic [    BEAT_W-1:0]                cluster_out_data,
    input  logic [   SECTORS-1:0]                tag_link_valid,
    input  logic [   SECTORS-1:0][   LINK_W-1:0] tag_link_data,
    input  logic                                 tag_apb_psel,
    input  logic                                 tag_apb_penable,
    input  logic                                 tag_apb_pwrite,
    input  logic [    ADDR_W-1:0]                tag_apb_paddr,
    input  logic [    DATA_W-1:0]                tag_apb_pwdata,
    input  logic [  DATA_W/8-1:0]                tag_apb_pstrb,
    input  logic [           2:0]                tag_apb_pprot,
    output logic [    DATA_W-1:0]                tag_apb_prdata,
    output logic                                 tag_apb_pready,
    output logic                                 tag_apb_pslverr,
    output logic                                 tag_out_valid,
    output logic [    BEAT_W-1:0]                tag_out_data,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic [BDT_ADDR_W-1:0]                apb_paddr,
    input  logic [    DATA_W-1:0]                apb_pwdata,
    input  logic [  DATA_W/8-1:0]                apb_pstrb,
    input  logic [           2:0]                apb_pprot,
    output logic [    DATA_W-1:0]                apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    output logic [NUM_INPUTS-1:0]                in_valid,
    output logic [NUM_INPUTS-1:0][IN_BEAT_W-1:0] in_data,
    output logic                                 out_valid,
    output logic [    BEAT_W-1:0]                out_data
);

  // ---------------------------------------------------------------------------
  // Jet processors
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

  pjt_top #(
      .TAG_BUILD(1'b1)
  ) u_tag (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_valid  (tag_link_valid),
      .link_data   (tag_link_data),
      .orbit_marker(orbit_marker),
      .apb_psel    (tag_apb_psel),
      .apb_penable (tag_apb_penable),
      .apb_pwrite  (tag_apb_pwrite),
      .apb_paddr   (tag_apb_paddr),
      .apb_pwdata  (tag_apb_pwdata),
      .apb_pstrb   (tag_apb_pstrb),
      .apb_pprot   (tag_apb_pprot),
      .apb_prdata  (tag_apb_prdata),
      .apb_pready  (tag_apb_pready),
      .apb_pslverr (tag_apb_pslverr),
      .out_valid   (tag_out_valid),
      .out_data    (tag_out_data)
  );

  // ---------------------------------------------------------------------------
  // Classifier inputs
  // ---------------------------------------------------------------------------
  assign in_valid = {tag_out_valid, cluster_out_valid};
  assign in_data  = {tag_out_data, cluster_out_data};

  pjt_bdt_top #(
      .NUM_INPUTS (NUM_INPUTS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_classifier (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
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
