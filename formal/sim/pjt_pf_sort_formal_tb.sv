// =============================================================================
// pjt_pf_sort_formal_tb.sv : random legal stimulus for the sort properties
// =============================================================================
module pjt_pf_sort_formal_tb;
  import pjt_pf_pkg::*;

  localparam int unsigned NUM_CALO = 1;
  localparam int unsigned NUM_TRACK = 1;
  localparam int unsigned CROSSINGS = 3000;
  localparam int unsigned GROUPS = finish_groups(NUM_CALO);
  localparam int unsigned CLUSTERS = CALO_JETS * NUM_CALO;
  localparam int unsigned NEUTRAL_START = NEUTRAL_CYCLE - CHARGED_CYCLE;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  stream_ctl_t                    charged_ctl;
  pf_cand_t    [   NUM_TRACK-1:0] charged_cand;
  pf_context_t                    charged_context;
  stream_ctl_t                    neutral_ctl;
  pf_cand_t    [FINISH_GROUP-1:0] neutral_cand;

  pjt_pf_sort_formal #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_sort_ctl_s21    (charged_ctl),
      .link_sort_cand_s21   (charged_cand),
      .link_sort_context_s21(charged_context),
      .puppi_sort_ctl_s37   (neutral_ctl),
      .puppi_sort_cand_s37  (neutral_cand)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  // Every place holds a candidate with probability three in four. The weighted
  // pT is drawn over the full width or from 0 to 3, so ties broken by the index
  // are frequent. The other fields are random, and an absent candidate is all
  // zero.
  function automatic pf_cand_t make_cand(int unsigned index, int unsigned style);
    pf_cand_t cand;
    cand = pf_cand_t'({$urandom, $urandom});
    if ($urandom % 4 == 0) begin
      return '0;
    end
    cand.valid = 1'b1;
    cand.index = CAND_INDEX_W'(index);
    cand.pt    = (style == 0) ? CAND_PT_W'($urandom) : CAND_PT_W'($urandom % 4);
    return cand;
  endfunction

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------
  // The charged steps of a crossing run for twelve cycles and its neutral
  // groups start NEUTRAL_START cycles after its first step. Most crossings
  // follow 14 cycles apart, and some after a gap, as after a resync.
  int unsigned    style          [2];
  int unsigned    cycle;
  int unsigned    since_first;
  int unsigned    crossings;
  int unsigned    neutral_age;
  logic           neutral_active;
  pjt_pkg::xing_t neutral_xing;

  initial begin
    charged_ctl     = '0;
    charged_cand    = '0;
    charged_context = '0;
    neutral_ctl     = '0;
    neutral_cand    = '0;
    crossings       = 0;
    since_first     = PF_CROSSING_CLOCKS;
    neutral_active  = 1'b0;
    neutral_age     = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    cycle = 0;
    while (crossings < CROSSINGS || neutral_active || charged_ctl.valid) begin
      @(negedge clk);
      charged_cand    = pf_cand_t'({$urandom, $urandom});
      charged_context = pf_context_t'({$urandom, $urandom});
      neutral_cand    = pf_cand_t'({$urandom, $urandom});

      // Charged stream
      if (charged_ctl.valid && !charged_ctl.last) begin
        charged_ctl.first = 1'b0;
        charged_ctl.index = charged_ctl.index + 1'b1;
        charged_ctl.last  = charged_ctl.index == TRACK_SLOT_INDEX_W'(LINK_TRACKS - 1);
      end else if (crossings < CROSSINGS && since_first >= PF_CROSSING_CLOCKS &&
                   ($urandom % 8 != 0)) begin
        charged_ctl       = '0;
        charged_ctl.valid = 1'b1;
        charged_ctl.first = 1'b1;
        charged_ctl.xing  = pjt_pkg::xing_t'($urandom);
        style[0]          = $urandom % 2;
        since_first       = 0;
        crossings++;
      end else begin
        charged_ctl = '0;
      end
      charged_context.xing = charged_ctl.xing;
      if (charged_ctl.valid) begin
        for (int unsigned t = 0; t < NUM_TRACK; t++) begin
          charged_cand[t] = make_cand(LINK_TRACKS * t + int'(charged_ctl.index), style[0]);
        end
        if (charged_ctl.last) begin
          neutral_active = 1'b1;
          neutral_age    = 0;
          style[1]       = style[0];
          neutral_xing   = charged_ctl.xing;
        end
      end
      if (since_first < PF_CROSSING_CLOCKS) begin
        since_first++;
      end

      // Neutral stream, a fixed distance behind the last charged step
      neutral_ctl = '0;
      if (neutral_active && !(charged_ctl.valid && charged_ctl.last)) begin
        neutral_age++;
        if (neutral_age >= NEUTRAL_START - (LINK_TRACKS - 1)) begin
          int unsigned group;
          group             = neutral_age - (NEUTRAL_START - (LINK_TRACKS - 1));
          neutral_ctl.valid = 1'b1;
          neutral_ctl.first = group == 0;
          neutral_ctl.last  = group == GROUPS - 1;
          neutral_ctl.index = TRACK_SLOT_INDEX_W'(group);
          neutral_ctl.xing  = neutral_xing;
          for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
            neutral_cand[lane] = (group * FINISH_GROUP + lane < CLUSTERS) ?
                make_cand(NEUTRAL_INDEX_BASE + group * FINISH_GROUP + lane, style[1]) : '0;
          end
          if (neutral_ctl.last) begin
            neutral_active = 1'b0;
          end
        end
      end
      cycle++;
    end

    @(negedge clk);
    charged_ctl = '0;
    neutral_ctl = '0;
    repeat (20) @(negedge clk);
    $display("pjt_pf_sort_formal_tb: %0d crossings in %0d cycles", crossings, cycle);
    $finish;
  end

endmodule
