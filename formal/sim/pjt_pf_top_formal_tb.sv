// =============================================================================
// pjt_pf_top_formal_tb.sv : random markers, resyncs and frames at the top
// =============================================================================
module pjt_pf_top_formal_tb;
  import pjt_pkg::DATA_W;
  import pjt_pf_pkg::*;

  localparam int unsigned NUM_CALO = 1;
  localparam int unsigned NUM_TRACK = 1;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned CALO_FRAME_BEATS = CALO_JETS + 1;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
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
  logic                                track_pick;

  pjt_pf_top_formal #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) dut (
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
      .apb_pprot   (3'b000),
      .track_pick  (track_pick)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  task automatic apb_access(logic write, logic [PF_ADDR_W-1:0] addr, logic [DATA_W-1:0] data);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = data;
    apb_pstrb   = '1;
    @(negedge clk);
    apb_penable = 1'b1;
    do begin
      @(posedge clk);
    end while (!dut.apb_pready);
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Orbit markers
  // ---------------------------------------------------------------------------
  // Orbits of 8 to 40 crossings in steps of 4, with an odd marker now and
  // then to raise orbit errors.
  int unsigned marker_wait;
  int unsigned markers;

  initial begin
    orbit_marker = 1'b0;
    markers      = 0;
    marker_wait  = 5;
    forever begin
      @(negedge clk);
      orbit_marker = 1'b0;
      if (marker_wait == 0) begin
        orbit_marker = 1'b1;
        markers++;
        marker_wait = PF_CROSSING_CLOCKS * 4 * (2 + $urandom % 9) - 1;
      end else begin
        marker_wait--;
        if ($urandom % 3000 == 0) begin
          orbit_marker = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input traffic
  // ---------------------------------------------------------------------------
  // Runs of a frame's length with random content, and now and then a short or
  // long run. The properties are about control, so framing, CRC and
  // alignment errors are welcome.
  int unsigned calo_beat [ NUM_CALO];
  int unsigned calo_run  [ NUM_CALO];
  int unsigned track_beat[NUM_TRACK];
  int unsigned track_run [NUM_TRACK];

  initial begin
    calo_valid  = '0;
    calo_data   = '0;
    track_valid = '0;
    track_data  = '0;
    for (int unsigned p = 0; p < NUM_CALO; p++) begin
      calo_beat[p] = 0;
      calo_run[p]  = 0;
    end
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      track_beat[t] = 0;
      track_run[t]  = 0;
    end
    forever begin
      @(negedge clk);
      for (int unsigned p = 0; p < NUM_CALO; p++) begin
        calo_valid[p] = 1'b0;
        calo_data[p]  = '0;
        if (calo_beat[p] < calo_run[p]) begin
          calo_valid[p] = 1'b1;
          calo_data[p]  = {$urandom, $urandom};
          calo_beat[p]++;
        end else if ($urandom % 4 == 0) begin
          calo_beat[p] = 0;
          calo_run[p]  = ($urandom % 8 == 0) ? 1 + $urandom % 9 : CALO_FRAME_BEATS;
        end
      end
      for (int unsigned t = 0; t < NUM_TRACK; t++) begin
        track_valid[t] = 1'b0;
        track_data[t]  = '0;
        if (track_beat[t] < track_run[t]) begin
          track_valid[t] = 1'b1;
          track_data[t]  = {$urandom, $urandom};
          if (track_beat[t] == 0) begin
            track_data[t][BEAT_TYPE_LSB+:BEAT_TYPE_W] = BEAT_HEADER;
          end else if (track_beat[t] + 1 == track_run[t]) begin
            track_data[t][BEAT_TYPE_LSB+:BEAT_TYPE_W] = BEAT_TRAILER;
          end else begin
            track_data[t][BEAT_TYPE_LSB+:BEAT_TYPE_W] = BEAT_TRACK;
          end
          track_beat[t]++;
        end else if ($urandom % 4 == 0) begin
          track_beat[t] = 0;
          track_run[t]  = ($urandom % 8 == 0) ? 1 + $urandom % 17 : TRACK_FRAME_BEATS;
        end
      end
    end
  end

  initial begin
    track_pick = 1'b0;
    forever begin
      @(negedge clk);
      track_pick = $urandom % 4 == 0;
    end
  end

  int unsigned beats = 0;

  always @(posedge clk) begin
    if (dut.out_valid) begin
      beats++;
    end
  end

  // ---------------------------------------------------------------------------
  // Register traffic and run length
  // ---------------------------------------------------------------------------
  int unsigned resyncs;

  initial begin
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    resyncs     = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    while ($time < 2 * CYCLES) begin
      repeat ($urandom % 400) @(negedge clk);
      case ($urandom % 6)
        0: apb_access(1'b1, PF_ADDR_ALIGN_DELAY, DATA_W'($urandom % 64));
        1: begin
          apb_access(1'b1, PF_ADDR_CONTROL, DATA_W'(1));
          resyncs++;
        end
        2: apb_access(1'b1, PF_ADDR_CONTROL, DATA_W'($urandom % 2) << 2);
        3: apb_access(1'b1, PF_ADDR_CALO_MASK, DATA_W'($urandom % 2));
        default: apb_access(1'b0, PF_ADDR_STATUS, '0);
      endcase
    end
    repeat (100) @(negedge clk);
    $display("pjt_pf_top_formal_tb: %0d markers, %0d resyncs, %0d output beats", markers, resyncs,
             beats);
    $finish;
  end

endmodule
