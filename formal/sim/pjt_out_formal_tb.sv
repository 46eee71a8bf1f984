// =============================================================================
// pjt_out_formal_tb.sv : random legal stimulus for the frame properties
// =============================================================================
module pjt_out_formal_tb #(
    parameter bit TAG_BUILD = 1'b0
);
  import pjt_pkg::*;
  localparam int HD = TAG_BUILD ? HEADER_DELAY_TAG : HEADER_DELAY_CLUSTER;
  logic clk = 0, rst_n = 0;
  ring_ctl_t ctl = '0;
  logic vv = 0;
  verdict_t v;
  logic tv = 0;
  top_t top;
  logic wv = 0;
  logic [5:0] w;
  logic [3:0] sv = 0;
  logic [3:0][7:0] sc;
  logic pick = 0;
  pjt_out_formal #(
      .TAG_BUILD(TAG_BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .link_ring_ctl_s3(ctl),
      .link_out_verdict_valid(vv),
      .link_out_verdict(v),
      .sort_out_valid_s16(tv),
      .sort_out_top_s16(top),
      .seed_out_veto_valid_s17(wv),
      .seed_out_veto_s17(w),
      .tag_out_score_valid(sv),
      .tag_out_score(sc),
      .track_pick(pick)
  );
  always #1 clk = ~clk;
  // Crossing schedule: verdict within six cycles of the last ring, top six 13
  // and veto flags 14 cycles after it, and scores in order inside their windows
  int unsigned cyc = 0, next_last = 20;
  xing_t xq[$];
  int verdict_at[$];
  xing_t vx[$];
  int top_at[$];
  xing_t tx[$];
  int veto_at[$];
  int score_at[4][$];
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1;
  end
  always @(negedge clk)
    if (rst_n) begin
      cyc++;
      ctl = '0;
      vv = 0;
      v = $urandom;
      tv = 0;
      top = {$urandom, $urandom, $urandom, $urandom, $urandom};
      wv = 0;
      w = $urandom;
      sv = 0;
      sc = $urandom;
      pick = $urandom;
      if (cyc == next_last) begin
        xing_t x;
        x = $urandom;
        ctl.valid = 1;
        ctl.last = 1;
        ctl.xing = x;
        verdict_at.push_back(cyc + $urandom % 7);
        vx.push_back(x);
        top_at.push_back(cyc + 13);
        tx.push_back(x);
        veto_at.push_back(cyc + 14);
        for (int j = 0; j < 4; j++) begin
          int t;
          t = cyc + 14 + $urandom % (24 + j);
          if (score_at[j].size() > 0 && t <= score_at[j][$]) t = score_at[j][$] + 1;
          score_at[j].push_back(t);
        end
        next_last = cyc + 14 + (($urandom % 4 == 0) ? $urandom % 30 : 0);
      end else ctl.valid = $urandom % 2;
      if (verdict_at.size() > 0 && verdict_at[0] == cyc) begin
        vv = 1;
        v.xing = vx[0];
        void'(verdict_at.pop_front());
        void'(vx.pop_front());
      end
      if (top_at.size() > 0 && top_at[0] == cyc) begin
        tv = 1;
        top.xing = tx[0];
        void'(top_at.pop_front());
        void'(tx.pop_front());
      end
      if (veto_at.size() > 0 && veto_at[0] == cyc) begin
        wv = 1;
        void'(veto_at.pop_front());
      end
      for (int j = 0; j < 4; j++)
      if (TAG_BUILD && score_at[j].size() > 0 && score_at[j][0] == cyc) begin
        sv[j] = 1;
        void'(score_at[j].pop_front());
      end
      if (cyc == 30000) $finish;
    end
endmodule
