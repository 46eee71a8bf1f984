// =============================================================================
// pjt_error_log_formal_tb.sv : random legal stimulus for the log properties
// =============================================================================
module pjt_error_log_formal_tb;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned MIXED_CYCLES = 4000;
  localparam int unsigned CLIMB_CYCLES = 70000;

  typedef enum logic [1:0] {
    PHASE_MIXED,
    PHASE_CLIMB,
    PHASE_CLEAR
  } phase_t;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b1;
  phase_t                                 phase = PHASE_MIXED;
  logic                                   count_clear = 1'b0;
  logic        [SOURCES-1:0]              sticky_clear = '0;
  logic        [SOURCES-1:0]              error = '0;
  logic        [SOURCES-1:0][COUNT_W-1:0] count;
  int unsigned                            full_cycles = 0;
  int unsigned                            clear_beaten = 0;

  pjt_error_log_formal #(
      .SOURCES(SOURCES),
      .COUNT_W(COUNT_W)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (count_clear),
      .regs_log_sticky_clear(sticky_clear),
      .unit_log_error       (error)
  );

  assign count = dut.log_regs_count;

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Mixed cycles clear the counts one time in eight and draw every sticky
  // clear and error at random. Climb cycles never clear the counts, and
  // source 0 has an error almost every cycle, which takes its count to all
  // ones and holds it there. The clear cycle then clears the counts with an
  // error on both sources.
  always @(negedge clk) begin
    sticky_clear = SOURCES'($urandom);
    case (phase)
      PHASE_MIXED: begin
        count_clear = $urandom % 8 == 0;
        error       = SOURCES'($urandom);
      end
      PHASE_CLIMB: begin
        count_clear = 1'b0;
        error[0]    = $urandom % 64 != 0;
        error[1]    = $urandom % 2 == 0;
      end
      default: begin
        count_clear = 1'b1;
        error       = '1;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst_n && count[0] == '1) begin
      full_cycles++;
    end
    if (rst_n && (sticky_clear & error) != '0) begin
      clear_beaten++;
    end
  end

  // ---------------------------------------------------------------------------
  // Phases and resets
  // ---------------------------------------------------------------------------
  // Phases change at a rising edge and the stimulus follows at the next
  // falling edge, so the single clear cycle is never missed.
  initial begin
    #0.5 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (MIXED_CYCLES) begin
      @(posedge clk);
      if ($urandom % 500 == 0) begin
        @(negedge clk) rst_n = 1'b0;
        repeat ($urandom % 3 + 1) @(negedge clk);
        rst_n = 1'b1;
      end
    end

    phase = PHASE_CLIMB;
    repeat (CLIMB_CYCLES) @(posedge clk);
    phase = PHASE_CLEAR;
    @(posedge clk);
    phase = PHASE_MIXED;
    repeat (MIXED_CYCLES) @(posedge clk);

    // The hold and clear-at-all-ones checks are empty unless a count reaches
    // all ones.
    if (full_cycles == 0) begin
      $error("pjt_error_log_formal_tb: the source 0 count never reached all ones");
    end
    $display(
        "pjt_error_log_formal_tb: %0d cycles, %0d at all ones, %0d sticky clears met by an error",
        2 * MIXED_CYCLES + CLIMB_CYCLES + 1, full_cycles, clear_beaten);
    $finish;
  end

endmodule
