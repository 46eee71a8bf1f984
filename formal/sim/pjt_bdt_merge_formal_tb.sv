// =============================================================================
// pjt_bdt_merge_formal_tb.sv : random legal stimulus for the merge properties
// =============================================================================
module pjt_bdt_merge_formal_tb;
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;

  localparam int unsigned NUM_INPUTS = 2;
  localparam int unsigned CROSSINGS = 4000;
  localparam int unsigned PLACES = 14 * SECTOR_COUNT;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       valid;
  logic                       first;
  logic                       last;
  xing_t                      xing;
  in_jet_t   [NUM_INPUTS-1:0] jet;
  bdt_bank_t [           1:0] bank;

  pjt_bdt_merge_formal #(
      .NUM_INPUTS(NUM_INPUTS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .input_merge_valid_s2(valid),
      .input_merge_first_s2(first),
      .input_merge_last_s2 (last),
      .input_merge_xing_s2 (xing),
      .input_merge_jet_s2  (jet),
      .regs_bank           (bank)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Jets of one crossing
  // ---------------------------------------------------------------------------
  // Each input takes distinct places, eta 0 to 13 by phi 0 to 17. ET is drawn
  // from the full width or from a narrow range, so ties on ET, eta and phi
  // between the inputs are frequent. A slot with no jet is all zero, as the
  // jet processor sends it.
  in_jet_t [IN_JETS-1:0][NUM_INPUTS-1:0] crossing;

  function automatic void fill_crossing(int unsigned style);
    for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
      bit [PLACES-1:0] taken;
      taken = '0;
      for (int unsigned beat = 0; beat < IN_JETS; beat++) begin
        in_jet_t     jet_in;
        int unsigned place;
        jet_in = in_jet_t'($urandom);
        if ($urandom % 4 != 0) begin
          do begin
            place = (style == 0) ? $urandom % PLACES : $urandom % 6;
          end while (taken[place]);
          taken[place] = 1'b1;
          jet_in.valid = 1'b1;
          jet_in.eta   = RING_W'(place / SECTOR_COUNT);
          jet_in.phi   = PHI_W'(place % SECTOR_COUNT);
          jet_in.et    = (style == 2) ? JET_ET_W'($urandom) : JET_ET_W'($urandom % 4);
        end else begin
          jet_in = '0;
        end
        crossing[beat][p] = jet_in;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------
  int unsigned gap;

  initial begin
    valid = 1'b0;
    first = 1'b0;
    last  = 1'b0;
    xing  = '0;
    jet   = '0;
    bank  = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned count = 0; count < CROSSINGS; count++) begin
      gap = CROSSING_CLOCKS - IN_JETS + (($urandom % 4 == 0) ? $urandom % 10 : 0);
      for (int unsigned cycle = 0; cycle < gap; cycle++) begin
        @(negedge clk);
        valid = 1'b0;
        first = 1'b0;
        last  = 1'b0;
        jet   = in_jet_t'($urandom);
        xing  = xing_t'($urandom);
        if ($urandom % 8 == 0) begin
          for (int epoch = 0; epoch < 2; epoch++) begin
            for (int unsigned p = 0; p < NUM_INPUTS; p++) begin
              bank[epoch].eta_offset[p] = ETA_W'($urandom % (ETA_OFFSET_MAX + 1));
            end
            bank[epoch].ht_threshold = JET_ET_W'($urandom);
          end
        end
      end

      fill_crossing($urandom % 3);
      xing = xing_t'($urandom);
      for (int unsigned beat = 0; beat < IN_JETS; beat++) begin
        @(negedge clk);
        valid = 1'b1;
        first = beat == 0;
        last  = beat == IN_JETS - 1;
        jet   = crossing[beat];
      end
    end

    @(negedge clk);
    valid = 1'b0;
    repeat (20) @(negedge clk);
    $display("pjt_bdt_merge_formal_tb: %0d crossings", CROSSINGS);
    $finish;
  end

endmodule
