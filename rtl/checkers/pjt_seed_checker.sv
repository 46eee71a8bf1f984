// =============================================================================
// pjt_seed_checker.sv : assertions on seeds, records and veto reads
// =============================================================================
module pjt_seed_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    // The checker reads only some fields of the records.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                     clk,
    input logic                                                     rst_n,
    input ring_ctl_t                                                window_seed_ctl_s9,
    input logic      [              2:0][NUM_SECTORS-1:0][ET_W-1:0] window_seed_et_s9,
    input logic      [  NUM_SECTORS-1:0]                            seed_s9,
    input ring_ctl_t                                                seed_sort_ctl_s10,
    input jet_t      [NUM_SECTORS/2-1:0]                            seed_sort_cand_s10,
    input logic                                                     sort_out_valid_s16,
    input top_t                                                     sort_out_top_s16,
    input logic                                                     seed_out_veto_valid_s17,
    input logic      [         JETS-1:0]                            seed_out_veto_s17
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CANDIDATES = NUM_SECTORS / 2;

  // ---------------------------------------------------------------------------
  // Seeds of the previous ring
  // ---------------------------------------------------------------------------
  logic [NUM_SECTORS-1:0] previous_seed_q;
  logic                   previous_valid_q;
  logic [       JETS-1:0] jet_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_seed_q  <= '0;
      previous_valid_q <= 1'b0;
      jet_valid_q      <= '0;
    end else begin
      previous_seed_q  <= seed_s9;
      previous_valid_q <= window_seed_ctl_s9.valid;
      for (int unsigned jet = 0; jet < JETS; jet++) begin
        jet_valid_q[jet] <= sort_out_top_s16.jet[jet].valid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbours never both seed
  // ---------------------------------------------------------------------------
  for (genvar sector = 0; sector < NUM_SECTORS; sector++) begin : g_sector
    localparam int unsigned MINUS = (sector + NUM_SECTORS - 1) % NUM_SECTORS;
    localparam int unsigned PLUS = (sector + 1) % NUM_SECTORS;

    a_no_phi_neighbour :
    assert property (@(posedge clk) disable iff (!rst_n) !(seed_s9[sector] && seed_s9[PLUS]));

    a_no_eta_neighbour :
    assert property (@(posedge clk) disable iff (!rst_n)
      window_seed_ctl_s9.valid && window_seed_ctl_s9.ring != '0 && previous_valid_q
        |-> !(seed_s9[sector]
              && (previous_seed_q[MINUS] || previous_seed_q[sector] || previous_seed_q[PLUS])));
  end

  // ---------------------------------------------------------------------------
  // Candidate records
  // ---------------------------------------------------------------------------
  for (genvar pair = 0; pair < CANDIDATES; pair++) begin : g_pair
    a_one_seed_per_pair :
    assert property (@(posedge clk) disable iff (!rst_n) !(seed_s9[2*pair] && seed_s9[2*pair+1]));

    a_record_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
      seed_sort_cand_s10[pair].valid
        |-> seed_sort_ctl_s10.valid
            && seed_sort_cand_s10[pair].eta == seed_sort_ctl_s10.ring
            && seed_sort_cand_s10[pair].phi[PHI_W-1:1] == (PHI_W - 1)'(pair));

    a_empty_record_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      !seed_sort_cand_s10[pair].valid |-> seed_sort_cand_s10[pair] == '0);
  end

  // ---------------------------------------------------------------------------
  // Veto read
  // ---------------------------------------------------------------------------
  a_veto_follows_top :
  assert property (@(posedge clk) disable iff (!rst_n)
    sort_out_valid_s16 |=> seed_out_veto_valid_s17);

  a_veto_only_after_top :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sort_out_valid_s16 |=> !seed_out_veto_valid_s17);

  a_veto_only_on_jets :
  assert property (@(posedge clk) disable iff (!rst_n)
    seed_out_veto_valid_s17 |-> (seed_out_veto_s17 & ~jet_valid_q) == '0);

  // ---------------------------------------------------------------------------
  // Cover points: seeds
  // ---------------------------------------------------------------------------
  localparam int unsigned LAST_SECTOR = NUM_SECTORS - 1;

  logic                   wrap_low_taken;
  logic                   wrap_high_taken;
  logic [NUM_SECTORS-1:0] plateau_seed;

  assign wrap_low_taken = (window_seed_et_s9[0][LAST_SECTOR] | window_seed_et_s9[1][LAST_SECTOR] |
      window_seed_et_s9[2][LAST_SECTOR]) != '0;
  assign wrap_high_taken = (window_seed_et_s9[0][0] | window_seed_et_s9[1][0] |
      window_seed_et_s9[2][0]) != '0;

  // Seeds may equal their later neighbours only.
  always_comb begin
    for (int unsigned sector = 0; sector < NUM_SECTORS; sector++) begin
      int unsigned minus;
      int unsigned plus;
      logic [ET_W-1:0] et;
      minus = (sector + NUM_SECTORS - 1) % NUM_SECTORS;
      plus = (sector + 1) % NUM_SECTORS;
      et = window_seed_et_s9[1][sector];
      plateau_seed[sector] = seed_s9[sector] && (et == window_seed_et_s9[1][plus] ||
          et == window_seed_et_s9[2][minus] || et == window_seed_et_s9[2][sector] ||
          et == window_seed_et_s9[2][plus]);
    end
  end

  cov_phi_wrap_low :
  cover property (@(posedge clk) disable iff (!rst_n) seed_s9[0] && wrap_low_taken);

  cov_phi_wrap_high :
  cover property (@(posedge clk) disable iff (!rst_n) seed_s9[LAST_SECTOR] && wrap_high_taken);

  cov_plateau_seed :
  cover property (@(posedge clk) disable iff (!rst_n) plateau_seed != '0);

  // ---------------------------------------------------------------------------
  // Cover points: veto
  // ---------------------------------------------------------------------------
  cov_veto_set :
  cover property (@(posedge clk) disable iff (!rst_n)
    seed_out_veto_valid_s17 && seed_out_veto_s17 != '0);

  cov_veto_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
    seed_out_veto_valid_s17 && (jet_valid_q & ~seed_out_veto_s17) != '0);

endmodule

bind pjt_seed pjt_seed_checker #(
    .NUM_SECTORS(NUM_SECTORS)
) u_seed_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .window_seed_ctl_s9     (window_seed_ctl_s9),
    .window_seed_et_s9      (window_seed_et_s9),
    .seed_s9                (seed_s9),
    .seed_sort_ctl_s10      (seed_sort_ctl_s10),
    .seed_sort_cand_s10     (seed_sort_cand_s10),
    .sort_out_valid_s16     (sort_out_valid_s16),
    .sort_out_top_s16       (sort_out_top_s16),
    .seed_out_veto_valid_s17(seed_out_veto_valid_s17),
    .seed_out_veto_s17      (seed_out_veto_s17)
);
