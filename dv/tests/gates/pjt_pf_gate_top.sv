// =============================================================================
// pjt_pf_gate_top.sv : correlator netlist with the RTL port shapes
// =============================================================================
// The netlist flattens the per-input ports into plain vectors, so they are
// given back their packed shape here and the testbench reads the size from
// the port widths as it does on the RTL.
module pjt_pf_gate_top
  import pjt_pkg::DATA_W;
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

  pjt_pf_top u_netlist (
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
