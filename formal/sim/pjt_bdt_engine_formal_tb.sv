// =============================================================================
// pjt_bdt_engine_formal_tb.sv : random legal stimulus for the engine walk
// =============================================================================
module pjt_bdt_engine_formal_tb;
  import pjt_bdt_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned IDLE_AGE = TREE_CLOCKS;

  typedef logic [FEATURES-1:0][FEATURE_W-1:0] vector_t;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          pulse;
  vector_t                       vector;
  vector_t    [      LEVELS-1:0] copy;
  logic       [TREE_COUNT_W-1:0] tree_count;
  table_req_t                    req;

  pjt_bdt_engine_formal dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .feature_engine_valid_s17(pulse),
      .feature_vector_s17      (vector),
      .feature_engine_copy     (copy),
      .regs_engine_tree_count  (tree_count),
      .regs_engine_table_req   (req)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  // Small feature values and thresholds meet often, so both branches and the
  // equal case are taken.
  function automatic logic [FEATURE_W-1:0] random_value();
    case ($urandom % 4)
      0: return FEATURE_W'($urandom % 4);
      1: return '1;
      default: return FEATURE_W'($urandom);
    endcase
  endfunction

  function automatic table_req_t random_write(logic [TABLE_SEL_W-1:0] table_sel, int unsigned row,
                                              int unsigned index);
    table_req_t request;
    request           = '0;
    request.write     = 1'b1;
    request.table_sel = table_sel;
    request.row       = ROW_W'(row);
    request.index     = PATH_W'(index);
    request.data      = {FEATURE_INDEX_W'($urandom), random_value()};
    return request;
  endfunction

  // ---------------------------------------------------------------------------
  // Crossings, copies and table traffic
  // ---------------------------------------------------------------------------
  int unsigned age_latest;
  int unsigned age_previous;
  int unsigned gap;
  vector_t     vector_latest;
  vector_t     vector_previous;
  int unsigned crossings;

  initial begin
    pulse        = 1'b0;
    vector       = '0;
    copy         = '0;
    tree_count   = '0;
    req          = '0;
    age_latest   = 1000;
    age_previous = 1000;
    gap          = 0;
    crossings    = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Every entry written once, so no walk reads an unwritten entry
    for (int unsigned table_sel = 0; table_sel <= LEVELS; table_sel++) begin
      int unsigned entries;
      entries = (table_sel == LEVELS) ? LEAVES : (1 << table_sel);
      for (int unsigned row = 0; row < ROWS; row++) begin
        for (int unsigned index = 0; index < entries; index++) begin
          @(negedge clk);
          req = random_write(TABLE_SEL_W'(table_sel), row, index);
        end
      end
    end
    @(negedge clk);
    req = '0;
    tree_count = TREE_COUNT_W'($urandom % (ROWS + 1));

    repeat (CYCLES) begin
      @(negedge clk);
      age_latest++;
      age_previous++;
      pulse = 1'b0;
      req   = '0;

      if (age_latest >= gap) begin
        pulse           = 1'b1;
        age_previous    = age_latest;
        age_latest      = 0;
        vector_previous = vector_latest;
        for (int unsigned feature = 0; feature < FEATURES; feature++) begin
          vector_latest[feature] = random_value();
        end
        crossings++;
        gap = CROSSING_CLOCKS + (($urandom % 4 == 0) ? $urandom % 40 : 0);
      end
      vector = pulse ? vector_latest : vector_t'({$urandom, $urandom});

      // Level L holds its crossing from 2L + 1 to 2L + 14 cycles after the
      // vector and is driven with noise otherwise.
      for (int unsigned level = 0; level < LEVELS; level++) begin
        if (age_latest >= 2 * level + 1 && age_latest <= 2 * level + ROWS) begin
          copy[level] = vector_latest;
        end else if (age_previous >= 2 * level + 1 && age_previous <= 2 * level + ROWS) begin
          copy[level] = vector_previous;
        end else begin
          for (int unsigned feature = 0; feature < FEATURES; feature++) begin
            copy[level][feature] = FEATURE_W'($urandom);
          end
        end
      end

      // Table writes, reads and a new tree count only while nothing walks
      if (!pulse && age_latest >= IDLE_AGE) begin
        case ($urandom % 6)
          0: begin
            logic [TABLE_SEL_W-1:0] table_sel;
            table_sel = TABLE_SEL_W'($urandom % (LEVELS + 1));
            req = random_write(
                table_sel,
                $urandom % ROWS,
                $urandom % ((table_sel == TABLE_LEAF) ? LEAVES : (1 << table_sel))
            );
            req.engine = ($urandom % 4 == 0) ? ENGINE_W'(1) : '0;
          end
          1: begin
            req = random_write(TABLE_SEL_W'($urandom % (LEVELS + 1)), $urandom % ROWS,
                               $urandom % LEAVES);
            req.write = 1'b0;
            req.read = 1'b1;
          end
          2: tree_count = TREE_COUNT_W'($urandom % (ROWS + 1));
          default: ;
        endcase
      end
    end
    $display("pjt_bdt_engine_formal_tb: %0d crossings", crossings);
    $finish;
  end

endmodule
