// =============================================================================
// pjt_pf_sort_merge.sv : running top 13 with group sort and merge
// =============================================================================
module pjt_pf_sort_merge
  import pjt_pf_pkg::*;
#(
    parameter int unsigned GROUP_SIZE = FINISH_GROUP,
    parameter int unsigned COUNT_W    = NEUTRAL_COUNT_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          sort_merge_valid,
    input  logic                          sort_merge_first,
    input  logic                          sort_merge_last,
    input  pf_cand_t [    GROUP_SIZE-1:0] sort_merge_cand,
    input  logic                          sort_merge_load,
    input  pf_cand_t [TOP_CANDIDATES-1:0] sort_merge_load_list,
    input  logic     [       PF_HT_W-1:0] sort_merge_load_ht,
    output logic                          merge_sort_step,
    output logic                          merge_sort_step_first,
    output logic                          merge_sort_step_last,
    output pf_cand_t [TOP_CANDIDATES-1:0] merge_sort_next_list,
    output logic     [       PF_HT_W-1:0] merge_sort_next_ht,
    output logic     [       COUNT_W-1:0] merge_sort_next_count,
    output pf_cand_t [TOP_CANDIDATES-1:0] merge_sort_list,
    output logic     [       PF_HT_W-1:0] merge_sort_ht,
    output logic     [       COUNT_W-1:0] merge_sort_count
);

  localparam int unsigned RANK_W = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_SIZE + 1);
  localparam int unsigned GROUP_HT_W = CAND_PT_W + RANK_W;

  if (GROUP_SIZE < 1 || GROUP_SIZE > TOP_CANDIDATES) begin : g_bad_group
    $error("pjt_pf_sort_merge: GROUP_SIZE %0d is outside 1 to %0d", GROUP_SIZE, TOP_CANDIDATES);
  end

  // ---------------------------------------------------------------------------
  // Group sort
  // ---------------------------------------------------------------------------
  // Every pair is compared at once and each candidate's rank picks its place,
  // which keeps the sort to one compare deep. Equal keys (absent candidates)
  // keep lane order, so the ranks are always a permutation.
  logic     [   GROUP_SIZE-1:0][CAND_KEY_W-1:0] lane_key;
  logic     [   GROUP_SIZE-1:0][GROUP_SIZE-1:0] lane_ahead;
  logic     [   GROUP_SIZE-1:0][    RANK_W-1:0] lane_rank;
  pf_cand_t [   GROUP_SIZE-1:0]                 group_sorted;
  logic     [   GROUP_HT_W-1:0]                 group_ht;
  logic     [GROUP_COUNT_W-1:0]                 group_count;

  always_comb begin
    for (int unsigned a = 0; a < GROUP_SIZE; a++) begin
      lane_key[a] =
          cand_key(sort_merge_cand[a].valid, sort_merge_cand[a].pt, sort_merge_cand[a].index);
    end
  end

  always_comb begin
    lane_ahead = '0;
    for (int unsigned a = 0; a < GROUP_SIZE; a++) begin
      for (int unsigned b = a + 1; b < GROUP_SIZE; b++) begin
        lane_ahead[a][b] = lane_key[a] >= lane_key[b];
        lane_ahead[b][a] = !lane_ahead[a][b];
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < GROUP_SIZE; a++) begin
      lane_rank[a] = '0;
      for (int unsigned b = 0; b < GROUP_SIZE; b++) begin
        lane_rank[a] = lane_rank[a] + RANK_W'(lane_ahead[b][a]);
      end
    end
  end

  always_comb begin
    group_sorted = '0;
    for (int unsigned place = 0; place < GROUP_SIZE; place++) begin
      for (int unsigned a = 0; a < GROUP_SIZE; a++) begin
        if (lane_rank[a] == RANK_W'(place)) begin
          group_sorted[place] = group_sorted[place] | sort_merge_cand[a];
        end
      end
    end
  end

  // Group sums
  always_comb begin
    group_ht    = '0;
    group_count = '0;
    for (int unsigned a = 0; a < GROUP_SIZE; a++) begin
      group_ht    = group_ht + GROUP_HT_W'(sort_merge_cand[a].pt);
      group_count = group_count + GROUP_COUNT_W'(sort_merge_cand[a].valid);
    end
  end

  logic                         group_valid_q;
  logic                         group_first_q;
  logic                         group_last_q;
  pf_cand_t [   GROUP_SIZE-1:0] group_sorted_q;
  logic     [   GROUP_HT_W-1:0] group_ht_q;
  logic     [GROUP_COUNT_W-1:0] group_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      group_first_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else begin
      group_valid_q <= sort_merge_valid;
      group_first_q <= sort_merge_valid && sort_merge_first;
      group_last_q  <= sort_merge_valid && sort_merge_last;
    end
  end

  always_ff @(posedge clk) begin
    if (sort_merge_valid) begin
      group_sorted_q <= group_sorted;
      group_ht_q     <= group_ht;
      group_count_q  <= group_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  pf_cand_t [TOP_CANDIDATES-1:0]                     list_q;
  logic     [       PF_HT_W-1:0]                     ht_q;
  logic     [       COUNT_W-1:0]                     count_q;
  logic     [    GROUP_SIZE-1:0][TOP_CANDIDATES-1:0] group_wins;
  pf_cand_t [TOP_CANDIDATES-1:0]                     next_list;
  logic     [    GROUP_SIZE-1:0][    CAND_KEY_W-1:0] group_key;
  logic     [TOP_CANDIDATES-1:0][    CAND_KEY_W-1:0] held_key;

  // Entry [j][i] is set when group candidate j goes ahead of held candidate i.
  // The first group of a crossing goes ahead of every held one and the held
  // ones are dropped from the selects below, which empties the list without a
  // mux in front of the compares. Both lists are sorted, so every row and
  // column is a thermometer code and held candidates win ties.
  always_comb begin
    for (int unsigned j = 0; j < GROUP_SIZE; j++) begin
      group_key[j] =
          cand_key(group_sorted_q[j].valid, group_sorted_q[j].pt, group_sorted_q[j].index);
    end
    for (int unsigned i = 0; i < TOP_CANDIDATES; i++) begin
      held_key[i] = cand_key(list_q[i].valid, list_q[i].pt, list_q[i].index);
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < GROUP_SIZE; j++) begin
      for (int unsigned i = 0; i < TOP_CANDIDATES; i++) begin
        group_wins[j][i] = group_first_q || (group_key[j] > held_key[i]);
      end
    end
  end

  // Held candidate i moves down by the group candidates ahead of it and group
  // candidate j by the held candidates ahead of it, so every place has at
  // most one source.
  always_comb begin
    next_list = '0;
    for (int unsigned place = 0; place < TOP_CANDIDATES; place++) begin
      for (int unsigned shift = 0; shift <= GROUP_SIZE && shift <= place; shift++) begin
        logic take;
        take = !group_first_q;
        if (shift > 0) begin
          take = take && group_wins[shift-1][place-shift];
        end
        if (shift < GROUP_SIZE) begin
          take = take && !group_wins[shift][place-shift];
        end
        if (take) begin
          next_list[place] = next_list[place] | list_q[place-shift];
        end
      end
      for (int unsigned j = 0; j < GROUP_SIZE && j <= place; j++) begin
        logic take;
        take = group_wins[j][place-j];
        if (place > j) begin
          take = take && !group_wins[j][place-j-1];
        end
        if (take) begin
          next_list[place] = next_list[place] | group_sorted_q[j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  logic [PF_HT_W-1:0] next_ht;
  logic [COUNT_W-1:0] next_count;

  always_comb begin
    if (group_first_q) begin
      next_ht    = PF_HT_W'(group_ht_q);
      next_count = COUNT_W'(group_count_q);
    end else begin
      next_ht    = ht_q + PF_HT_W'(group_ht_q);
      next_count = count_q + COUNT_W'(group_count_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Held list
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (sort_merge_load) begin
      list_q  <= sort_merge_load_list;
      ht_q    <= sort_merge_load_ht;
      count_q <= '0;
    end else if (group_valid_q) begin
      list_q  <= next_list;
      ht_q    <= next_ht;
      count_q <= next_count;
    end
  end

  assign merge_sort_step       = group_valid_q;
  assign merge_sort_step_first = group_first_q;
  assign merge_sort_step_last  = group_last_q;
  assign merge_sort_next_list  = next_list;
  assign merge_sort_next_ht    = next_ht;
  assign merge_sort_next_count = next_count;
  assign merge_sort_list       = list_q;
  assign merge_sort_ht         = ht_q;
  assign merge_sort_count      = count_q;

endmodule
