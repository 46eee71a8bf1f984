// =============================================================================
// pjt_pf_gate_reset_tb.sv : correlator netlist leaves reset with known outputs
// =============================================================================
`timescale 1ns / 1ps
module pjt_pf_gate_reset_tb
  import pjt_pkg::BC_W;
  import pjt_pkg::DATA_W;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
);
  localparam int RESET_CYCLES = 4;
  localparam int SYNC_EDGES = 2;
  localparam int ID_READ_CYCLE = 20;
  localparam int SIZE_READ_CYCLE = 30;
  localparam int MARKER_CYCLE = 40;
  localparam int RUN_CYCLES = 320;
  localparam int MIN_FRAMES = 15;
  localparam int FRAME_BEATS = TOP_CANDIDATES + 1;

  // Header fields
  localparam int BC_LSB = 0;
  localparam int EMPTY_BIT = 12;
  localparam int ORBIT_START_BIT = 13;
  localparam int VERTEX_VALID_BIT = 15;
  localparam int CALO_BAD_LSB = 16;
  localparam int TRACK_BAD_LSB = 20;
  localparam int SUMS_LSB = 24;

  localparam logic [DATA_W-1:0] EXPECTED_SIZE = DATA_W'(NUM_CALO) | (DATA_W'(NUM_TRACK) << 8);
  localparam logic [CALO_MAX-1:0] CALO_BAD = CALO_MAX'((1 << NUM_CALO) - 1);
  localparam logic [TRACK_MAX-1:0] TRACK_BAD = TRACK_MAX'((1 << NUM_TRACK) - 1);

  logic                                clk = 1'b0;
  logic                                rst_n;
  logic [ NUM_CALO-1:0]                calo_valid;
  logic [ NUM_CALO-1:0][PF_BEAT_W-1:0] calo_data;
  logic [NUM_TRACK-1:0]                track_valid;
  logic [NUM_TRACK-1:0][PF_BEAT_W-1:0] track_data;
  logic                                orbit_marker;
  logic                                apb_psel;
  logic                                apb_penable;
  logic                                apb_pwrite;
  logic [PF_ADDR_W-1:0]                apb_paddr;
  logic [   DATA_W-1:0]                apb_pwdata;
  logic [ DATA_W/8-1:0]                apb_pstrb;
  logic [          2:0]                apb_pprot;
  wire  [   DATA_W-1:0]                apb_prdata;
  wire                                 apb_pready;
  wire                                 apb_pslverr;
  wire                                 out_valid;
  wire  [PF_BEAT_W-1:0]                out_data;

  pjt_pf_top dut (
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

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Inputs idle, reset asserted from an unknown start
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int reads_done = 0;
  int frames = 0;
  int beat_index = -1;
  logic [DATA_W-1:0] read_expected;

  initial begin
    #0.25;
    rst_n = 1'b0;
    calo_valid = '0;
    calo_data = '0;
    track_valid = '0;
    track_data = '0;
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
      apb_paddr     <= cycle == ID_READ_CYCLE ? PF_ADDR_ID : PF_ADDR_SIZE;
      read_expected <= cycle == ID_READ_CYCLE ? PF_BLOCK_ID : EXPECTED_SIZE;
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

    // Once the first frame starts, frames run back to back
    if (beat_index >= 0 && out_valid !== 1'b1) begin
      $error("cycle %0d: out_valid low at beat %0d of frame %0d", cycle, beat_index, frames);
      errors++;
    end

    // Every input is silent and unmasked, so each frame is EMPTY with every
    // input bad, zero sums and zero candidates. The one marker locks the
    // timer, so the bunch counter runs up from zero with one orbit start.
    if (out_valid === 1'b1) begin
      automatic int beat = beat_index < 0 ? 0 : beat_index;
      if (beat == 0) begin
        if (out_data[BC_LSB+:BC_W] !== BC_W'(frames) ||
            out_data[EMPTY_BIT] !== 1'b1 ||
            out_data[ORBIT_START_BIT] !== (frames == 0) ||
            out_data[VERTEX_VALID_BIT] !== 1'b0 ||
            out_data[CALO_BAD_LSB+:CALO_MAX] !== CALO_BAD ||
            out_data[TRACK_BAD_LSB+:TRACK_MAX] !== TRACK_BAD ||
            out_data[PF_BEAT_W-1:SUMS_LSB] !== '0) begin
          $error("cycle %0d: header %h of frame %0d is not an EMPTY header with every input bad",
                 cycle, out_data, frames);
          errors++;
        end
      end else if (out_data !== '0) begin
        $error("cycle %0d: candidate beat %0d of frame %0d is %h, expected zero", cycle, beat,
               frames, out_data);
        errors++;
      end
      if (beat == FRAME_BEATS - 1) begin
        frames++;
        beat_index <= 0;
      end else begin
        beat_index <= beat + 1;
      end
    end

    if (cycle == RUN_CYCLES) begin
      if (reads_done != 2) begin
        $error("%0d of the ID and SIZE reads after reset completed", reads_done);
        errors++;
      end
      if (frames < MIN_FRAMES) begin
        $error("%0d frames after the marker, expected at least %0d", frames, MIN_FRAMES);
        errors++;
      end
      $display("reset from X: %0d cycles checked, %0d frames, %0d errors", checked, frames, errors);
      $finish;
    end
  end

endmodule
