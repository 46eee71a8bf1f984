// =============================================================================
// pjt_seed_equiv.sv : seed finder against its mutant copy
// =============================================================================
module pjt_seed_equiv
  import pjt_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input ring_ctl_t                                      window_seed_ctl_s9,
    input logic      [        2:0][SECTORS-1:0][ET_W-1:0] window_seed_et_s9,
    input logic      [SECTORS-1:0][ SUM3_W-1:0]           window_seed_sum3_s9,
    input logic      [SECTORS-1:0][ SUM5_W-1:0]           window_seed_sum5_s10,
    input cfg_bank_t [        1:0]                        regs_cfg_bank,
    input logic                                           sort_out_valid_s16,
    input top_t                                           sort_out_top_s16
);

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ring_ctl_t            sort_ctl_s10;
    jet_t [SECTORS/2-1:0] sort_cand_s10;
    logic                 veto_valid_s17;
    logic [JETS-1:0]      veto_s17;
  } seed_ports_t;

  seed_ports_t original;
  seed_ports_t mutant;

  pjt_seed u_original (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .window_seed_ctl_s9     (window_seed_ctl_s9),
      .window_seed_et_s9      (window_seed_et_s9),
      .window_seed_sum3_s9    (window_seed_sum3_s9),
      .window_seed_sum5_s10   (window_seed_sum5_s10),
      .regs_cfg_bank          (regs_cfg_bank),
      .sort_out_valid_s16     (sort_out_valid_s16),
      .sort_out_top_s16       (sort_out_top_s16),
      .seed_sort_ctl_s10      (original.sort_ctl_s10),
      .seed_sort_cand_s10     (original.sort_cand_s10),
      .seed_out_veto_valid_s17(original.veto_valid_s17),
      .seed_out_veto_s17      (original.veto_s17)
  );

  pjt_seed_mutant u_mutant (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .window_seed_ctl_s9     (window_seed_ctl_s9),
      .window_seed_et_s9      (window_seed_et_s9),
      .window_seed_sum3_s9    (window_seed_sum3_s9),
      .window_seed_sum5_s10   (window_seed_sum5_s10),
      .regs_cfg_bank          (regs_cfg_bank),
      .sort_out_valid_s16     (sort_out_valid_s16),
      .sort_out_top_s16       (sort_out_top_s16),
      .seed_sort_ctl_s10      (mutant.sort_ctl_s10),
      .seed_sort_cand_s10     (mutant.sort_cand_s10),
      .seed_out_veto_valid_s17(mutant.veto_valid_s17),
      .seed_out_veto_s17      (mutant.veto_s17)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  assume property (@(posedge clk) rst_n == !initial_q);

  // ---------------------------------------------------------------------------
  // Equal start of the veto map
  // ---------------------------------------------------------------------------
  // The map flops have no reset. Both copies start from the same arbitrary
  // contents, as two copies of the unchanged design would need as well.
  assume property (@(posedge clk) !initial_q ||
      (u_original.u_veto_map.flag_q == u_mutant.u_veto_map.flag_q));

  // ---------------------------------------------------------------------------
  // Equal outputs
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) original == mutant);

endmodule
