// =============================================================================
// pjt_pileup_carry_save.sv : carry-save reduction of many operands
// =============================================================================
module pjt_pileup_carry_save #(
    parameter int unsigned OPERANDS = 18,
    parameter int unsigned WIDTH    = 14
) (
    input  logic [OPERANDS-1:0][WIDTH-1:0] operand,
    output logic [         1:0][WIDTH-1:0] vector
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_LEVELS = 32;

  function automatic int unsigned count_after(int unsigned level);
    int unsigned count;
    count = OPERANDS;
    for (int unsigned step = 0; step < MAX_LEVELS; step++) begin
      if (step < level) begin
        count = 2 * (count / 3) + count % 3;
      end
    end
    return count;
  endfunction

  function automatic int unsigned level_total();
    int unsigned count;
    int unsigned total;
    count = OPERANDS;
    total = 0;
    for (int unsigned step = 0; step < MAX_LEVELS; step++) begin
      if (count > 2) begin
        count = 2 * (count / 3) + count % 3;
        total++;
      end
    end
    return total;
  endfunction

  localparam int unsigned LEVELS = level_total();

  // The width must hold the full total: every group sum is then below
  // 2**WIDTH, no carry leaves the top bit, and the two vectors add up to
  // the exact total rather than the total modulo 2**WIDTH.
  logic [OPERANDS-1:0][WIDTH-1:0] work[LEVELS+1];

  assign work[0] = operand;

  // ---------------------------------------------------------------------------
  // Full-adder levels
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = count_after(level);
    localparam int unsigned GROUPS = COUNT / 3;
    localparam int unsigned NEXT = 2 * GROUPS + COUNT % 3;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [WIDTH-1:0] first;
      logic [WIDTH-1:0] second;
      logic [WIDTH-1:0] third;
      logic [WIDTH-2:0] majority;

      assign first = work[level][3*group];
      assign second = work[level][3*group+1];
      assign third = work[level][3*group+2];
      // the top carry is never set while the total fits the width
      assign majority = (first[WIDTH-2:0] & second[WIDTH-2:0])
                      | (first[WIDTH-2:0] & third[WIDTH-2:0])
                      | (second[WIDTH-2:0] & third[WIDTH-2:0]);
      assign work[level+1][2*group] = first ^ second ^ third;
      assign work[level+1][2*group+1] = {majority, 1'b0};
    end

    for (genvar index = 2 * GROUPS; index < NEXT; index++) begin : g_pass
      assign work[level+1][index] = work[level][index+GROUPS];
    end

    for (genvar index = NEXT; index < OPERANDS; index++) begin : g_unused
      assign work[level+1][index] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Result pair
  // ---------------------------------------------------------------------------
  assign vector[0] = work[LEVELS][0];

  if (OPERANDS > 1) begin : g_pair
    assign vector[1] = work[LEVELS][1];
  end else begin : g_single
    assign vector[1] = '0;
  end

endmodule
