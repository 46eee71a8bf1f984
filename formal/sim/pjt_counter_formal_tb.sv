// =============================================================================
// pjt_counter_formal_tb.sv : random legal stimulus for the counter properties
// =============================================================================
module pjt_counter_formal_tb;
  localparam int unsigned COUNTERS = 5;
  localparam int unsigned MIXED_CYCLES = 4000;
  localparam int unsigned CLIMB_CYCLES = 70000;

  // Counter sizes of the blocks, then a full-width step that saturates 32 bits
  localparam int unsigned COUNT_WIDTHS[COUNTERS] = '{16, 32, 32, 32, 32};
  localparam int unsigned STEP_WIDTHS[COUNTERS] = '{
      1,
      1,
      pjt_pkg::MAC_COUNT_W,
      pjt_pf_pkg::PILEUP_COUNT_W,
      32
  };

  typedef enum logic [1:0] {
    PHASE_MIXED,
    PHASE_CLIMB,
    PHASE_CLEAR
  } phase_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  phase_t phase = PHASE_MIXED;

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Counters and their stimulus
  // ---------------------------------------------------------------------------
  // Mixed cycles clear one time in eight and draw zero, all-ones or random
  // steps. Climb cycles never clear and step almost every cycle, which takes
  // the 16-bit counter to all ones and holds it there. The clear cycle then
  // clears with a nonzero step.
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    localparam int unsigned COUNT_W = COUNT_WIDTHS[index];
    localparam int unsigned STEP_W = STEP_WIDTHS[index];

    logic                      clear = 1'b0;
    logic        [ STEP_W-1:0] step = '0;
    logic        [COUNT_W-1:0] count;
    logic        [COUNT_W-1:0] highest = '0;
    int unsigned               full_cycles = 0;

    pjt_counter_formal #(
        .COUNT_W(COUNT_W),
        .STEP_W (STEP_W)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(clear),
        .step (step)
    );

    assign count = dut.u_counter.count;

    always @(negedge clk) begin
      case (phase)
        PHASE_MIXED: begin
          clear = $urandom % 8 == 0;
          case ($urandom % 4)
            0: step = '0;
            1: step = '1;
            default: step = STEP_W'({$urandom, $urandom});
          endcase
        end
        PHASE_CLIMB: begin
          clear = 1'b0;
          if ($urandom % 64 == 0) begin
            step = '0;
          end else if (STEP_W == 1 || $urandom % 2 == 0) begin
            step = '1;
          end else begin
            step = STEP_W'({$urandom, $urandom});
          end
        end
        default: begin
          clear = 1'b1;
          step  = '1;
        end
      endcase
    end

    always @(posedge clk) begin
      if (rst_n && count > highest) begin
        highest = count;
      end
      if (rst_n && count == '1) begin
        full_cycles++;
      end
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

    // The hold and clear-at-all-ones checks are empty unless the 16-bit and
    // full-step counters reach all ones.
    if (g_counter[0].full_cycles == 0 || g_counter[COUNTERS-1].full_cycles == 0) begin
      $error("pjt_counter_formal_tb: a counter that must saturate never reached all ones");
    end
    $display("pjt_counter_formal_tb: %0d cycles", 2 * MIXED_CYCLES + CLIMB_CYCLES + 1);
    $display("  %0d bits, step %0d bits: highest count %0d, %0d cycles at all ones",
             COUNT_WIDTHS[0], STEP_WIDTHS[0], g_counter[0].highest, g_counter[0].full_cycles);
    $display("  %0d bits, step %0d bits: highest count %0d, %0d cycles at all ones",
             COUNT_WIDTHS[1], STEP_WIDTHS[1], g_counter[1].highest, g_counter[1].full_cycles);
    $display("  %0d bits, step %0d bits: highest count %0d, %0d cycles at all ones",
             COUNT_WIDTHS[2], STEP_WIDTHS[2], g_counter[2].highest, g_counter[2].full_cycles);
    $display("  %0d bits, step %0d bits: highest count %0d, %0d cycles at all ones",
             COUNT_WIDTHS[3], STEP_WIDTHS[3], g_counter[3].highest, g_counter[3].full_cycles);
    $display("  %0d bits, step %0d bits: highest count %0d, %0d cycles at all ones",
             COUNT_WIDTHS[4], STEP_WIDTHS[4], g_counter[4].highest, g_counter[4].full_cycles);
    $finish;
  end

endmodule
