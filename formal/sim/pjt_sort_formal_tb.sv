// =============================================================================
// pjt_sort_formal_tb.sv : random legal stimulus for the merge properties
// =============================================================================
module pjt_sort_formal_tb;
  import pjt_pkg::*;
  logic clk = 0, rst_n = 0;
  ring_ctl_t ctl;
  jet_t [2:0] cand;
  int unsigned ring, gap, n_results;
  xing_t xing;
  pjt_sort_formal dut (
      .clk(clk),
      .rst_n(rst_n),
      .seed_sort_ctl_s10(ctl),
      .seed_sort_cand_s10(cand)
  );
  always #1 clk = ~clk;
  initial begin
    ctl  = '0;
    cand = '0;
    ring = 0;
    gap  = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (20000) begin
      @(negedge clk);
      if (ring == 0 && gap > 0) begin
        gap--;
        ctl = '0;
        ctl.ring = $urandom;
        cand = $urandom;
      end else begin
        ctl = '0;
        ctl.valid = 1;
        ctl.ring = ring;
        ctl.first = ring == 0;
        ctl.last = ring == 3;
        if (ring == 0) xing = $urandom;
        ctl.xing = xing;
        for (int i = 0; i < 3; i++) begin
          cand[i] = '0;
          if ($urandom % 3 != 0) begin
            cand[i].valid = 1;
            cand[i].eta = ring;
            cand[i].phi = 2 * i + ($urandom % 2);
            cand[i].et = ($urandom % 2) ? ($urandom % 8) : $urandom;
          end
        end
        ring = (ring + 1) % 4;
        if (ring == 0) gap = ($urandom % 3 == 0) ? $urandom % 5 : 0;
      end
    end
    $finish;
  end
endmodule
