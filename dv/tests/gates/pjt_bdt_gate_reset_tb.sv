// =============================================================================
// pjt_bdt_gate_reset_tb.sv : classifier netlist leaves reset with known outputs
// =============================================================================
`timescale 1ns / 1ps
module pjt_bdt_gate_reset_tb
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS  = 4,
    parameter int unsigned NUM_ENGINES = 4
);
  localparam int RESET_CYCLES = 4;
  localparam int SYNC_EDGES = 2;
  localparam int ID_READ_CYCLE = 20;
  localparam int SIZE_READ_CYCLE = 30;
  localparam int MARKER_CYCLE = 40;
  localparam int RUN_CYCLES = 320;
  localparam int MIN_BEATS = 15;
  localparam int EMPTY_BIT = 12;
  localparam int BAD_MASK_LSB = 16;
  localparam int DECISION_LSB = 32;

  localparam logic [DATA_W-1:0] EXPECTED_SIZE = DATA_W'(NUM_INPUTS) | (DATA_W'(NUM_ENGINES) << 8) |
                                                (DATA_W'(ROWS * NUM_ENGINES) << 16);

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic [NUM_INPUTS-1:0]                in_valid;
  logic [NUM_INPUTS-1:0][IN_BEAT_W-1:0] in_data;
  logic                                 orbit_marker;
  logic                                 apb_psel;
  logic                                 apb_penable;
  logic                                 apb_pwrite;
  logic [BDT_ADDR_W-1:0]                apb_paddr;
  logic [    DATA_W-1:0]                apb_pwdata;
  logic [  DATA_W/8-1:0]                apb_pstrb;
  logic [           2:0]                apb_pprot;
  wire  [    DATA_W-1:0]                apb_prdata;
  wire                                  apb_pready;
  wire                                  apb_pslverr;
  wire                                  out_valid;
  wire  [    BEAT_W-1:0]                out_data;

  pjt_bdt_top dut (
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

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Inputs idle, reset asserted from an unknown start
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int reads_done = 0;
  int beats = 0;
  int last_beat_cycle = -1;
  logic [DATA_W-1:0] read_expected;

  initial begin
    #0.25;
    rst_n = 1'b0;
    in_valid = '0;
    in_data = '0;
    orbit_marker = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    read_expected = '0;
  end

  // ---------------------------------------------------------------------------
  // Stimulus on the falling edge, half a period from the sampling edge
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_CYCLES) rst_n <= 1'b1;
    orbit_marker <= cycle == MARKER_CYCLE;

    if (cycle == ID_READ_CYCLE || cycle == SIZE_READ_CYCLE) begin
      apb_psel      <= 1'b1;
      apb_paddr     <= cycle == ID_READ_CYCLE ? BDT_ADDR_ID : BDT_ADDR_SIZE;
      read_expected <= cycle == ID_READ_CYCLE ? BDT_BLOCK_ID : EXPECTED_SIZE;
    end
    if (cycle == ID_READ_CYCLE + 1 || cycle == SIZE_READ_CYCLE + 1) apb_penable <= 1'b1;

    if (apb_psel && apb_penable && apb_pready === 1'b1) begin
      if (apb_prdata !== read_expected || apb_pslverr !== 1'b0) begin
        $error("cycle %0d: read of %h gave %h, expected %h, PSLVERR %b", cycle, apb_paddr,
               apb_prdata, read_expected, apb_pslverr);
        errors++;
      end
      reads_done <= reads_done + 1;
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs in reset and after it
  // ---------------------------------------------------------------------------
  // Samples fall mid-cycle, so rst_n rising at sample RESET_CYCLES leaves the
  // block in reset through sample RESET_CYCLES + SYNC_EDGES - 1.
  always @(negedge clk) begin
    checked++;
    if (cycle < RESET_CYCLES + SYNC_EDGES) begin
      if (out_valid !== 1'b0 || apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || out_data !== '0) begin
        $error("cycle %0d in reset: out_valid %b apb_pready %b apb_pslverr %b out_data %h", cycle,
               out_valid, apb_pready, apb_pslverr, out_data);
        errors++;
      end
    end else if ($isunknown({out_valid, apb_pready, apb_pslverr, out_data})) begin
      $error("cycle %0d after reset: out_valid %b apb_pready %b apb_pslverr %b out_data %h", cycle,
             out_valid, apb_pready, apb_pslverr, out_data);
      errors++;
    end else if (!out_valid && out_data !== '0) begin
      $error("cycle %0d: out_data %h with out_valid low", cycle, out_data);
      errors++;
    end

    // Every input is silent and unmasked, so each beat is EMPTY with every
    // input bad, and the score and decision bits are zero.
    if (out_valid === 1'b1) begin
      if (out_data[EMPTY_BIT] !== 1'b1 ||
          out_data[BAD_MASK_LSB+:NUM_INPUTS] !== {NUM_INPUTS{1'b1}} ||
          out_data[BEAT_W-1:DECISION_LSB] !== '0) begin
        $error("cycle %0d: beat %h is not an EMPTY beat with every input bad", cycle, out_data);
        errors++;
      end
      if (last_beat_cycle >= 0 && cycle - last_beat_cycle != CROSSING_CLOCKS) begin
        $error("cycle %0d: beat %0d cycles after the one before", cycle, cycle - last_beat_cycle);
        errors++;
      end
      last_beat_cycle <= cycle;
      beats++;
    end

    if (cycle == RUN_CYCLES) begin
      if (reads_done != 2) begin
        $error("%0d of the ID and SIZE reads after reset completed", reads_done);
        errors++;
      end
      if (beats < MIN_BEATS) begin
        $error("%0d decision beats after the marker, expected at least %0d", beats, MIN_BEATS);
        errors++;
      end
      $display("reset from X: %0d cycles checked, %0d beats, %0d errors", checked, beats, errors);
      $finish;
    end
  end

endmodule
