// =============================================================================
// pjt_bdt_gate_top.sv : classifier netlist with its size parameters
// =============================================================================
// A netlist carries no parameters, and the testbench reads NUM_ENGINES from
// its top, so the size of the synthesized netlist is given here again.
module pjt_bdt_gate_top
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS  = 4,
    parameter int unsigned NUM_ENGINES = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [NUM_INPUTS-1:0]                in_valid,
    input  logic [NUM_INPUTS-1:0][IN_BEAT_W-1:0] in_data,
    input  logic                                 orbit_marker,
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
    output logic                                 out_valid,
    output logic [    BEAT_W-1:0]                out_data
);

  pjt_bdt_top u_netlist (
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
