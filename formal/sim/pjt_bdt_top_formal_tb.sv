// =============================================================================
// pjt_bdt_top_formal_tb.sv : random markers, resyncs and frames at the top
// =============================================================================
module pjt_bdt_top_formal_tb;
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;

  localparam int unsigned NUM_INPUTS = 2;
  localparam int unsigned NUM_ENGINES = 1;
  localparam int unsigned CYCLES = 60000;

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic [NUM_INPUTS-1:0]                in_valid;
  logic [NUM_INPUTS-1:0][IN_BEAT_W-1:0] in_data;
  logic                                 orbit_marker;
  logic                                 apb_psel;
  logic                                 apb_penable;
  logic                                 apb_pwrite;
  logic [BDT_ADDR_W-1:0]                apb_paddr;
  logic [    DATA_W-1:0]                apb_pwdata;
  logic [  DATA_W/8-1:0]                apb_pstrb;
  logic                                 track_pick;

  pjt_bdt_top_formal #(
      .NUM_INPUTS (NUM_INPUTS),
      .NUM_ENGINES(NUM_ENGINES)
  ) dut (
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
      .apb_pprot   (3'b000),
      .track_pick  (track_pick)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  task automatic apb_access(logic write, logic [BDT_ADDR_W-1:0] addr, logic [DATA_W-1:0] data);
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
        marker_wait = CROSSING_CLOCKS * 4 * (2 + $urandom % 9) - 1;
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
  // Runs of seven beats with random content, and now and then a short or long
  // run. The property is about control, so framing and alignment errors are
  // welcome. A jet slot with no jet is all zero, as the jet processor sends it.
  int unsigned run_beat  [NUM_INPUTS];
  int unsigned run_length[NUM_INPUTS];

  initial begin
    in_valid = '0;
    in_data  = '0;
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      run_beat[p]   = 0;
      run_length[p] = 0;
    end
    forever begin
      @(negedge clk);
      for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
        in_valid[p] = 1'b0;
        in_data[p]  = '0;
        if (run_beat[p] < run_length[p]) begin
          in_valid[p] = 1'b1;
          if (run_beat[p] == 0) begin
            in_data[p] = {$urandom, $urandom};
          end else if ($urandom % 4 != 0) begin
            in_data[p] = IN_BEAT_W'({$urandom} | 32'd1);
          end
          run_beat[p]++;
        end else if ($urandom % 4 == 0) begin
          run_beat[p]   = 0;
          run_length[p] = ($urandom % 8 == 0) ? 1 + $urandom % 9 : IN_JETS + 1;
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
        0: apb_access(1'b1, BDT_ADDR_ALIGN_DELAY, DATA_W'($urandom % 64));
        1: begin
          apb_access(1'b1, BDT_ADDR_CONTROL, DATA_W'(1));
          resyncs++;
        end
        2: apb_access(1'b1, BDT_ADDR_CONTROL, DATA_W'($urandom % 2) << 2);
        3: apb_access(1'b1, BDT_ADDR_ENABLE, DATA_W'($urandom % 2));
        default: apb_access(1'b0, BDT_ADDR_STATUS, '0);
      endcase
    end
    repeat (100) @(negedge clk);
    $display("pjt_bdt_top_formal_tb: %0d markers, %0d resyncs, %0d decision beats", markers,
             resyncs, beats);
    $finish;
  end

endmodule
