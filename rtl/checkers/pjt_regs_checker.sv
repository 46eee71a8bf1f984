// =============================================================================
// pjt_regs_checker.sv : register file hold, bank and counter assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_regs_checker
  import pjt_pkg::*;
#(
    parameter bit          TAG_BUILD     = 1'b0,
    parameter int unsigned NUM_SECTORS   = SECTORS,
    parameter int unsigned ERROR_COUNT_W = 16,
    parameter int unsigned FRAME_COUNT_W = 32
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 apb_psel,
    input logic                                                 apb_penable,
    input logic                                                 apb_pwrite,
    input logic                                                 apb_pready,
    input logic                                                 apb_pslverr,
    input logic                                                 link_regs_apply,
    input logic                                                 link_regs_apply_epoch,
    input timer_status_t                                        link_regs_status,
    input logic          [  NUM_SECTORS-1:0]                    link_regs_crc_error,
    input logic          [  NUM_SECTORS-1:0]                    link_regs_incomplete,
    input logic          [  NUM_SECTORS-1:0]                    link_regs_align_error,
    input logic                                                 link_regs_orbit_error,
    input logic                                                 out_regs_frame,
    input logic                                                 out_regs_empty,
    input logic                                                 tag_regs_weights_loaded,
    input logic                                                 regs_link_resync,
    input logic                                                 regs_link_apply_block,
    input cfg_bank_t     [              1:0]                    regs_cfg_bank,
    input tag_bank_t     [              1:0]                    regs_tag_bank,
    input logic                                                 bus_weight_write,
    input logic                                                 bus_read_only,
    input logic                                                 access_start,
    input logic                                                 weight_hold,
    input logic                                                 counter_clear_q,
    input logic          [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] crc_count,
    input logic          [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] align_count,
    input logic          [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] incomplete_count,
    input logic          [  NUM_SECTORS-1:0]                    crc_sticky,
    input logic          [  NUM_SECTORS-1:0]                    align_sticky,
    input logic          [  NUM_SECTORS-1:0]                    incomplete_sticky,
    input logic          [  NUM_SECTORS-1:0]                    crc_sticky_clear,
    input logic          [  NUM_SECTORS-1:0]                    align_sticky_clear,
    input logic          [  NUM_SECTORS-1:0]                    incomplete_sticky_clear,
    input logic          [FRAME_COUNT_W-1:0]                    crossing_count,
    input logic          [FRAME_COUNT_W-1:0]                    empty_count,
    input logic          [ERROR_COUNT_W-1:0]                    orbit_error_count
);

  localparam int unsigned HOLD_WINDOW_MAX = 48;

  logic                                        apb_access;
  logic                                        apb_waiting;
  logic [              1:0]                    bank_loaded;
  logic [              1:0]                    cfg_bank_stable;
  logic [              1:0]                    tag_bank_stable;
  logic [FRAME_COUNT_W-1:0]                    crossing_count_next;
  logic [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] crc_count_next;

  assign apb_access  = apb_psel & apb_penable;
  assign apb_waiting = apb_access & ~apb_pready;

  // ---------------------------------------------------------------------------
  // Previous-cycle views
  // ---------------------------------------------------------------------------
  cfg_bank_t [              1:0]                    cfg_bank_q;
  tag_bank_t [              1:0]                    tag_bank_q;
  logic      [FRAME_COUNT_W-1:0]                    crossing_count_q;
  logic      [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] crc_count_q;

  always_ff @(posedge clk) begin
    cfg_bank_q       <= regs_cfg_bank;
    tag_bank_q       <= regs_tag_bank;
    crossing_count_q <= crossing_count;
    crc_count_q      <= crc_count;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_view
    assign bank_loaded[bank]     = link_regs_apply && (link_regs_apply_epoch == bank[0]);
    assign cfg_bank_stable[bank] = regs_cfg_bank[bank] == cfg_bank_q[bank];
    assign tag_bank_stable[bank] = regs_tag_bank[bank] == tag_bank_q[bank];
  end

  assign crossing_count_next = crossing_count_q + FRAME_COUNT_W'(~&crossing_count_q);

  for (genvar link = 0; link < NUM_SECTORS; link++) begin : g_link_view
    assign crc_count_next[link] = crc_count_q[link] + ERROR_COUNT_W'(~&crc_count_q[link]);
  end

  // Two-cycle rules also sample rst_n in their antecedent, because the reset
  // of the design is released at a clock edge, where disable iff sees it high.

  // ---------------------------------------------------------------------------
  // Weight hold window
  // ---------------------------------------------------------------------------
  // Only a weight write waits more than one cycle: held in the window, or
  // cut by an apply in the cycle after it was taken.
  a_only_weight_writes_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_waiting && !(bus_weight_write && weight_hold) |=>
      apb_pready || (bus_weight_write && link_regs_apply));

  a_held_write_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && bus_weight_write |-> !weight_hold);

  a_hold_closes_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && tag_regs_weights_loaded && !link_regs_apply |=> !weight_hold || link_regs_apply);

  a_hold_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_regs_apply |-> ##[1:HOLD_WINDOW_MAX+1] !weight_hold);

  if (TAG_BUILD) begin : g_tag_hold
    a_hold_opens_at_apply :
    assert property (@(posedge clk) disable iff (!rst_n) link_regs_apply |-> weight_hold);
  end else begin : g_cluster_hold
    a_weight_write_tag_only :
    assert property (@(posedge clk) disable iff (!rst_n) !bus_weight_write);

    a_hold_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !weight_hold);

    a_tag_bank_zero :
    assert property (@(posedge clk) disable iff (!rst_n) regs_tag_bank == '0);
  end

  // ---------------------------------------------------------------------------
  // Apply and banks
  // ---------------------------------------------------------------------------
  a_apply_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) !(link_regs_apply && regs_link_apply_block));

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_cfg_bank_on_apply :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !bank_loaded[bank] |=> cfg_bank_stable[bank]);

    a_tag_bank_on_apply :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !bank_loaded[bank] |=> tag_bank_stable[bank]);
  end

  // ---------------------------------------------------------------------------
  // Pulses and counters
  // ---------------------------------------------------------------------------
  a_resync_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && regs_link_resync |=> !regs_link_resync);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && counter_clear_q |=>
      (crossing_count == '0) && (empty_count == '0) && (orbit_error_count == '0));

  a_crossing_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !counter_clear_q |=>
      (crossing_count == crossing_count_q) || (crossing_count == crossing_count_next));

  a_empty_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !counter_clear_q && (&empty_count) |=> &empty_count);

  a_orbit_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !counter_clear_q && (&orbit_error_count) |=> &orbit_error_count);

  for (genvar link = 0; link < NUM_SECTORS; link++) begin : g_link
    a_crc_count_steps :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !counter_clear_q |=>
        (crc_count[link] == crc_count_q[link]) || (crc_count[link] == crc_count_next[link]));
  end

  // ---------------------------------------------------------------------------
  // Cover points: bus
  // ---------------------------------------------------------------------------
  cov_apb_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) apb_waiting);

  cov_apb_extra_wait_states :
  cover property (@(posedge clk) disable iff (!rst_n) apb_waiting ##1 apb_waiting);

  cov_pslverr_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pslverr && !bus_read_only);

  cov_pslverr_read_only_write :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pslverr && apb_pwrite && bus_read_only);

  // ---------------------------------------------------------------------------
  // Cover points: weight writes
  // ---------------------------------------------------------------------------
  logic weight_held_q;
  logic access_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_taken_q <= 1'b0;
    end else begin
      access_taken_q <= access_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_held_q <= 1'b0;
    end else if (apb_pready) begin
      weight_held_q <= 1'b0;
    end else if (apb_waiting && bus_weight_write && weight_hold) begin
      weight_held_q <= 1'b1;
    end
  end

  cov_weight_write_mid_orbit :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_pready && bus_weight_write && link_regs_status.locked && !weight_hold);

  cov_weight_write_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_waiting && bus_weight_write && weight_hold);

  cov_weight_write_cut_by_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_taken_q && bus_weight_write && link_regs_apply);

  cov_weight_write_after_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_pready && bus_weight_write && weight_held_q);

  cov_resync_in_weight_window :
  cover property (@(posedge clk) disable iff (!rst_n) regs_link_resync && weight_hold);

  // ---------------------------------------------------------------------------
  // Cover points: counters and sticky flags
  // ---------------------------------------------------------------------------
  logic error_count_saturated;

  always_comb begin
    error_count_saturated = (&orbit_error_count) && link_regs_orbit_error;
    for (int unsigned link = 0; link < NUM_SECTORS; link++) begin
      if (((&crc_count[link]) && link_regs_crc_error[link]) ||
          ((&align_count[link]) && link_regs_align_error[link]) ||
          ((&incomplete_count[link]) && link_regs_incomplete[link])) begin
        error_count_saturated = 1'b1;
      end
    end
  end

  cov_counter_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) !counter_clear_q && error_count_saturated);

  cov_counter_clear_meets_increment :
  cover property (@(posedge clk) disable iff (!rst_n)
      counter_clear_q && (out_regs_frame || out_regs_empty || link_regs_orbit_error ||
      |link_regs_crc_error || |link_regs_align_error || |link_regs_incomplete));

  logic sticky_cleared;
  logic sticky_set_meets_clear;

  assign sticky_cleared = |{
    crc_sticky & crc_sticky_clear,
    align_sticky & align_sticky_clear,
    incomplete_sticky & incomplete_sticky_clear
  };
  assign sticky_set_meets_clear = |{
    crc_sticky_clear & link_regs_crc_error,
    align_sticky_clear & link_regs_align_error,
    incomplete_sticky_clear & link_regs_incomplete
  };

  cov_sticky_clear :
  cover property (@(posedge clk) disable iff (!rst_n) sticky_cleared);

  cov_sticky_set_meets_clear :
  cover property (@(posedge clk) disable iff (!rst_n) sticky_set_meets_clear);

endmodule

bind pjt_regs pjt_regs_checker #(
    .TAG_BUILD  (TAG_BUILD),
    .NUM_SECTORS(NUM_SECTORS)
) u_regs_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .apb_psel               (apb_psel),
    .apb_penable            (apb_penable),
    .apb_pwrite             (apb_pwrite),
    .apb_pready             (apb_pready),
    .apb_pslverr            (apb_pslverr),
    .link_regs_apply        (link_regs_apply),
    .link_regs_apply_epoch  (link_regs_apply_epoch),
    .link_regs_status       (link_regs_status),
    .link_regs_crc_error    (link_regs_crc_error),
    .link_regs_incomplete   (link_regs_incomplete),
    .link_regs_align_error  (link_regs_align_error),
    .link_regs_orbit_error  (link_regs_orbit_error),
    .out_regs_frame         (out_regs_frame),
    .out_regs_empty         (out_regs_empty),
    .tag_regs_weights_loaded(tag_regs_weights_loaded),
    .regs_link_resync       (regs_link_resync),
    .regs_link_apply_block  (regs_link_apply_block),
    .regs_cfg_bank          (regs_cfg_bank),
    .regs_tag_bank          (regs_tag_bank),
    .bus_weight_write       (bus_weight_write),
    .bus_read_only          (bus_read_only),
    .access_start           (access_start),
    .weight_hold            (weight_hold),
    .counter_clear_q        (counter_clear_q),
    .crc_count              (crc_count),
    .align_count            (align_count),
    .incomplete_count       (incomplete_count),
    .crc_sticky             (crc_sticky),
    .align_sticky           (align_sticky),
    .incomplete_sticky      (incomplete_sticky),
    .crc_sticky_clear       (crc_sticky_clear),
    .align_sticky_clear     (align_sticky_clear),
    .incomplete_sticky_clear(incomplete_sticky_clear),
    .crossing_count         (crossing_count),
    .empty_count            (empty_count),
    .orbit_error_count      (orbit_error_count)
);
/* verilator lint_on SYNCASYNCNET */
