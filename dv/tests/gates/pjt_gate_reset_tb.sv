// =============================================================================
// pjt_gate_reset_tb.sv : netlist leaves reset with known control outputs
// =============================================================================
`timescale 1ns / 1ps
module pjt_gate_reset_tb;
  localparam int RESET_CYCLES = 4;
  localparam int SYNC_EDGES = 2;
  localparam int RUN_CYCLES = 200;
  localparam int READ_CYCLE = 20;
  localparam logic [31:0] BLOCK_ID = 32'h504A_5450;

  logic clk = 1'b0;
  logic rst_n;
  logic [17:0] link_valid;
  logic [575:0] link_data;
  logic orbit_marker;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire out_valid;
  wire [63:0] out_data;

  pjt_top dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_valid  (link_valid),
      .link_data   (link_data),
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

  always #1 clk = ~clk;

  // Inputs idle, reset asserted from an unknown start
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int read_done = 0;

  initial begin
    #0.25;
    rst_n = 1'b0;
    link_valid = '0;
    link_data = '0;
    orbit_marker = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
  end

  // Stimulus on the falling edge, half a period from the sampling edge
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CYCLES) rst_n <= 1'b1;
    if (cycle == READ_CYCLE) begin
      apb_psel  <= 1'b1;
      apb_paddr <= 12'h000;
    end
    if (cycle == READ_CYCLE + 1) apb_penable <= 1'b1;
    if (apb_psel && apb_penable && apb_pready === 1'b1) begin
      if (apb_prdata !== BLOCK_ID || apb_pslverr !== 1'b0) begin
        $error("cycle %0d: ID read gave %h, PSLVERR %b", cycle, apb_prdata, apb_pslverr);
        errors++;
      end
      read_done <= 1;
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
    end
  end

  // Outputs in reset and after it
  // Samples fall mid-cycle, so rst_n rising at sample RESET_CYCLES leaves the block in reset
  // through sample RESET_CYCLES + SYNC_EDGES - 1.
  always @(negedge clk) begin
    checked++;
    if (cycle < RESET_CYCLES + SYNC_EDGES) begin
      if (out_valid !== 1'b0 || apb_pready !== 1'b0 || apb_pslverr !== 1'b0) begin
        $error("cycle %0d in reset: out_valid %b apb_pready %b apb_pslverr %b", cycle, out_valid,
               apb_pready, apb_pslverr);
        errors++;
      end
    end else if ($isunknown({out_valid, apb_pready, apb_pslverr, out_data})) begin
      $error("cycle %0d after reset: out_valid %b apb_pready %b apb_pslverr %b out_data %h", cycle,
             out_valid, apb_pready, apb_pslverr, out_data);
      errors++;
    end
    if (cycle == RUN_CYCLES) begin
      if (!read_done) begin
        $error("the ID read after reset never completed");
        errors++;
      end
      $display("reset from X: %0d cycles checked, %0d errors", checked, errors);
      $finish;
    end
  end

endmodule
