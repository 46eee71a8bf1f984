// =============================================================================
// pjt_pf_sort_checker.sv : assertions on the candidate sort and sums
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_pf_sort_checker
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_TRACK = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input stream_ctl_t                      link_sort_ctl_s21,
    input pf_cand_t    [     NUM_TRACK-1:0] link_sort_cand_s21,
    // Only the crossing of each context is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input pf_context_t                      link_sort_context_s21,
    /* verilator lint_on UNUSEDSIGNAL */
    input stream_ctl_t                      puppi_sort_ctl_s37,
    input pf_cand_t    [  FINISH_GROUP-1:0] puppi_sort_cand_s37,
    input logic                             charged_step,
    input logic                             charged_step_first,
    input pf_cand_t    [TOP_CANDIDATES-1:0] charged_next_list,
    input pf_cand_t    [TOP_CANDIDATES-1:0] charged_list,
    input logic                             neutral_load_s34,
    input logic                             neutral_step,
    input logic                             neutral_done,
    input pf_cand_t    [TOP_CANDIDATES-1:0] neutral_next_list,
    input pf_cand_t    [TOP_CANDIDATES-1:0] neutral_list,
    /* verilator lint_off UNUSEDSIGNAL */
    input pf_context_t                      neutral_context_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             sort_out_valid,
    input pf_context_t                      sort_out_context,
    input pf_sums_t                         sort_out_sums,
    input pf_cand_t    [TOP_CANDIDATES-1:0] sort_out_cand
);

  localparam int unsigned CHARGED_MAX = LINK_TRACKS * NUM_TRACK;
  localparam int unsigned GROUPS_MAX = (CLUSTER_MAX + FINISH_GROUP - 1) / FINISH_GROUP;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUPS_MAX + 1);

  typedef pf_cand_t [TOP_CANDIDATES-1:0] list_t;

  function automatic logic list_ordered(list_t list);
    logic ordered;
    ordered = 1'b1;
    for (int unsigned i = 0; i + 1 < TOP_CANDIDATES; i++) begin
      if (cand_key(
              list[i+1].valid, list[i+1].pt, list[i+1].index
          ) > cand_key(
              list[i].valid, list[i].pt, list[i].index
          )) begin
        ordered = 1'b0;
      end
    end
    return ordered;
  endfunction

  function automatic logic list_absent_zero(list_t list);
    logic clean;
    clean = 1'b1;
    for (int unsigned i = 0; i < TOP_CANDIDATES; i++) begin
      if (!list[i].valid && list[i] != '0) begin
        clean = 1'b0;
      end
    end
    return clean;
  endfunction

  function automatic int list_valid(list_t list);
    int count;
    count = 0;
    for (int unsigned i = 0; i < TOP_CANDIDATES; i++) begin
      count += int'(list[i].valid);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream state
  // ---------------------------------------------------------------------------
  logic                     charged_open_q;
  logic                     neutral_open_q;
  logic [GROUP_COUNT_W-1:0] neutral_groups_q;
  logic                     charged_busy_q;
  logic                     neutral_busy_q;
  logic                     seen_out_q;
  logic                     charged_absent_zero;
  logic                     neutral_absent_zero;
  int                       out_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_open_q   <= 1'b0;
      neutral_open_q   <= 1'b0;
      neutral_groups_q <= '0;
      charged_busy_q   <= 1'b0;
      neutral_busy_q   <= 1'b0;
      seen_out_q       <= 1'b0;
    end else begin
      if (link_sort_ctl_s21.valid) begin
        charged_open_q <= !link_sort_ctl_s21.last;
      end
      if (puppi_sort_ctl_s37.valid) begin
        neutral_open_q   <= !puppi_sort_ctl_s37.last;
        neutral_groups_q <= puppi_sort_ctl_s37.first ? GROUP_COUNT_W'(1) : neutral_groups_q + 1'b1;
      end
      if (charged_step && charged_step_first) begin
        charged_busy_q <= 1'b1;
      end else if (neutral_load_s34) begin
        charged_busy_q <= 1'b0;
      end
      if (neutral_load_s34) begin
        neutral_busy_q <= 1'b1;
      end else if (neutral_done) begin
        neutral_busy_q <= 1'b0;
      end
      seen_out_q <= seen_out_q || sort_out_valid;
    end
  end

  always_comb begin
    charged_absent_zero = 1'b1;
    for (int unsigned t = 0; t < NUM_TRACK; t++) begin
      if (!link_sort_cand_s21[t].valid && link_sort_cand_s21[t] != '0) begin
        charged_absent_zero = 1'b0;
      end
    end
    neutral_absent_zero = 1'b1;
    for (int unsigned lane = 0; lane < FINISH_GROUP; lane++) begin
      if (!puppi_sort_cand_s37[lane].valid && puppi_sort_cand_s37[lane] != '0) begin
        neutral_absent_zero = 1'b0;
      end
    end
  end

  assign out_total = int'(sort_out_sums.charged_count) + int'(sort_out_sums.neutral_count);

  // ---------------------------------------------------------------------------
  // Candidate streams
  // ---------------------------------------------------------------------------
  a_charged_absent_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_sort_ctl_s21.valid |-> charged_absent_zero)
  else $error("absent charged candidate is not all zero");

  a_charged_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_sort_ctl_s21.valid |-> link_sort_ctl_s21.first == !charged_open_q)
  else $error("first flag off the first charged group of a crossing");

  a_charged_twelve :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_sort_ctl_s21.valid && link_sort_ctl_s21.first |=>
      (link_sort_ctl_s21.valid && !link_sort_ctl_s21.last) [* LINK_TRACKS - 2] ##1
      (link_sort_ctl_s21.valid && link_sort_ctl_s21.last))
  else $error("charged stream is not twelve consecutive groups");

  a_charged_xing_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_sort_ctl_s21.valid && !link_sort_ctl_s21.first |-> $stable(
      link_sort_ctl_s21.xing
  ))
  else $error("crossing context changes between charged groups");

  a_charged_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_sort_ctl_s21.valid && !link_sort_ctl_s21.last |=>
      link_sort_ctl_s21.index == $past(
      link_sort_ctl_s21.index
  ) + 1'b1)
  else $error("charged group index does not step by one");

  a_context_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_sort_ctl_s21.valid && link_sort_ctl_s21.last |->
      link_sort_context_s21.xing == link_sort_ctl_s21.xing)
  else $error("charged context carries another crossing");

  a_neutral_absent_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    puppi_sort_ctl_s37.valid |-> neutral_absent_zero)
  else $error("absent neutral candidate is not all zero");

  a_neutral_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    puppi_sort_ctl_s37.valid |-> puppi_sort_ctl_s37.first == !neutral_open_q)
  else $error("first flag off the first neutral group of a crossing");

  a_neutral_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    puppi_sort_ctl_s37.valid && !puppi_sort_ctl_s37.last |=> puppi_sort_ctl_s37.valid)
  else $error("gap in the neutral stream");

  a_neutral_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    puppi_sort_ctl_s37.valid |->
      puppi_sort_ctl_s37.index == (puppi_sort_ctl_s37.first ? '0 : $past(
      puppi_sort_ctl_s37.index
  ) + 1'b1))
  else $error("neutral group index does not step from zero");

  a_neutral_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    puppi_sort_ctl_s37.valid && !puppi_sort_ctl_s37.first |->
      neutral_groups_q < GROUP_COUNT_W'(GROUPS_MAX))
  else $error("more than %0d neutral groups", GROUPS_MAX);

  a_neutral_xing_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    puppi_sort_ctl_s37.valid && !puppi_sort_ctl_s37.first |-> $stable(
      puppi_sort_ctl_s37.xing
  ))
  else $error("crossing context changes between neutral groups");

  // ---------------------------------------------------------------------------
  // One crossing per register
  // ---------------------------------------------------------------------------
  a_charged_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    charged_step && charged_step_first |-> !charged_busy_q)
  else $error("charged register cleared before its crossing was handed on");

  a_charged_merges_own :
  assert property (@(posedge clk) disable iff (!rst_n)
    charged_step && !charged_step_first |-> charged_busy_q)
  else $error("charged merge without a crossing");

  a_neutral_free :
  assert property (@(posedge clk) disable iff (!rst_n) neutral_load_s34 |-> !neutral_busy_q)
  else $error("neutral register loaded before its crossing left");

  a_neutral_merges_own :
  assert property (@(posedge clk) disable iff (!rst_n) neutral_step |-> neutral_busy_q)
  else $error("neutral merge without a loaded crossing");

  a_neutral_same_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    puppi_sort_ctl_s37.valid |-> puppi_sort_ctl_s37.xing == neutral_context_q.xing)
  else $error("neutral group of another crossing than the neutral register");

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------
  a_charged_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) charged_step |-> list_ordered(
      charged_next_list
  ) && list_absent_zero(
      charged_next_list
  ))
  else $error("charged list out of order or with a dirty empty place");

  a_neutral_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) neutral_step |-> list_ordered(
      neutral_next_list
  ) && list_absent_zero(
      neutral_next_list
  ))
  else $error("neutral list out of order or with a dirty empty place");

  a_charged_held_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) charged_busy_q |-> list_ordered(
      charged_list
  ) && list_absent_zero(
      charged_list
  ))
  else $error("held charged list out of order or with a dirty empty place");

  a_neutral_loaded_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) neutral_busy_q |-> list_ordered(
      neutral_list
  ) && list_absent_zero(
      neutral_list
  ))
  else $error("held neutral list out of order or with a dirty empty place");

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  a_out_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    puppi_sort_ctl_s37.valid && puppi_sort_ctl_s37.last |-> ##2 sort_out_valid)
  else $error("no output two clocks after the last neutral group");

  a_out_has_last :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> $past(
      puppi_sort_ctl_s37.valid && puppi_sort_ctl_s37.last, 2
  ))
  else $error("output without a crossing");

  a_out_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> sort_out_context.xing == $past(
      puppi_sort_ctl_s37.xing, 2
  ))
  else $error("output carries another crossing's context");

  a_one_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid |=> !sort_out_valid [* PF_CROSSING_CLOCKS - 1])
  else $error("two outputs within one crossing");

  a_out_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> list_ordered(
      sort_out_cand
  ) && list_absent_zero(
      sort_out_cand
  ))
  else $error("output list out of order or with a dirty empty place");

  a_counts_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid |-> sort_out_sums.charged_count <= CHARGED_COUNT_W'(CHARGED_MAX) &&
      sort_out_sums.neutral_count <= NEUTRAL_COUNT_W'(CLUSTER_MAX))
  else $error("candidate count out of range");

  a_counts_listed :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> list_valid(
      sort_out_cand
  ) == ((out_total < int'(TOP_CANDIDATES)) ? out_total : int'(TOP_CANDIDATES)))
  else $error("listed candidates differ from the counts");

  a_out_holds :
  assert property (@(posedge clk) disable iff (!rst_n) seen_out_q && !sort_out_valid |-> $stable(
      sort_out_cand
  ) && $stable(
      sort_out_sums
  ) && $stable(
      sort_out_context
  ))
  else $error("output changes between pulses");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_more_than_13 :
  cover property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid && out_total > int'(TOP_CANDIDATES));

  cov_charged_all_above :
  cover property (@(posedge clk) disable iff (!rst_n)
    charged_step && !charged_step_first && charged_list[0].valid &&
      charged_next_list[NUM_TRACK-1].valid && charged_next_list[NUM_TRACK] == charged_list[0]);

  cov_neutral_all_above :
  cover property (@(posedge clk) disable iff (!rst_n)
    neutral_step && neutral_list[0].valid && neutral_next_list[FINISH_GROUP-1].valid &&
      neutral_next_list[FINISH_GROUP] == neutral_list[0]);

  cov_equal_pt :
  cover property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid && sort_out_cand[1].valid && sort_out_cand[0].pt == sort_out_cand[1].pt);

endmodule

bind pjt_pf_sort pjt_pf_sort_checker #(
    .NUM_TRACK(NUM_TRACK)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_sort_ctl_s21    (link_sort_ctl_s21),
    .link_sort_cand_s21   (link_sort_cand_s21),
    .link_sort_context_s21(link_sort_context_s21),
    .puppi_sort_ctl_s37   (puppi_sort_ctl_s37),
    .puppi_sort_cand_s37  (puppi_sort_cand_s37),
    .charged_step         (charged_step),
    .charged_step_first   (charged_step_first),
    .charged_next_list    (charged_next_list),
    .charged_list         (charged_list),
    .neutral_load_s34     (neutral_load_s34),
    .neutral_step         (neutral_step),
    .neutral_done         (neutral_done),
    .neutral_next_list    (neutral_next_list),
    .neutral_list         (neutral_list),
    .neutral_context_q    (neutral_context_q),
    .sort_out_valid       (sort_out_valid),
    .sort_out_context     (sort_out_context),
    .sort_out_sums        (sort_out_sums),
    .sort_out_cand        (sort_out_cand)
);
