// =============================================================================
// pjt_pf_input_checker.sv : correlator read schedule, records and verdict assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_pf_input_checker
  import pjt_pkg::BC_W;
  import pjt_pkg::RING_W;
  import pjt_pkg::ring_ctl_t;
  import pjt_pkg::timer_status_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    // The schedule checks key on the valid, ring and crossing fields
    /* verilator lint_off UNUSEDSIGNAL */
    input ring_ctl_t                                                timer_read_ctl_s1,
    input timer_status_t                                            input_regs_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                     timer_rx_flush,
    input logic          [ NUM_CALO-1:0][   PF_SLOTS-1:0][BC_W-1:0] rx_read_calo_tag,
    input logic          [ NUM_CALO-1:0][   PF_SLOTS-1:0]           rx_read_calo_tag_valid,
    input logic          [ NUM_CALO-1:0][   PF_SLOTS-1:0]           rx_read_calo_good,
    input logic          [ NUM_CALO-1:0][   PF_SLOTS-1:0]           rx_read_calo_empty,
    input logic          [NUM_TRACK-1:0][   PF_SLOTS-1:0][BC_W-1:0] rx_read_track_tag,
    input logic          [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_tag_valid,
    input logic          [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_good,
    input logic          [NUM_TRACK-1:0][   PF_SLOTS-1:0]           rx_read_track_open,
    input logic          [          1:0][   CALO_MAX-1:0]           bank_calo_mask,
    input logic          [          1:0][  TRACK_MAX-1:0]           bank_track_mask,
    input logic          [ PF_SLOTS-1:0][  CALO_JETS-1:0]           read_rx_jet_select,
    input logic          [ PF_SLOTS-1:0][LINK_TRACKS-1:0]           read_rx_track_select,
    input logic          [ PF_SLOTS-1:0]                            read_rx_clear,
    input stream_ctl_t                                              input_vertex_ctl_s3,
    input pf_track_t     [NUM_TRACK-1:0]                            input_vertex_track_s3,
    input stream_ctl_t                                              input_link_cluster_ctl_s8,
    input pf_cluster_t   [ NUM_CALO-1:0]                            input_link_cluster_s8,
    input logic                                                     input_out_verdict_valid_s14,
    input pf_verdict_t                                              input_out_verdict_s14,
    input logic          [ NUM_CALO-1:0]                            input_regs_calo_framing_error,
    input logic          [ NUM_CALO-1:0]                            input_regs_calo_align_error,
    input logic          [ NUM_CALO-1:0]                            input_regs_calo_upstream_empty,
    input logic          [NUM_TRACK-1:0]                            input_regs_track_framing_error,
    input logic          [NUM_TRACK-1:0]                            input_regs_track_crc_error,
    input logic          [NUM_TRACK-1:0]                            input_regs_track_align_error
);

  localparam logic [RING_W-1:0] RING_TRACK_LAST = RING_W'(LINK_TRACKS - 1);
  localparam logic [RING_W-1:0] RING_CALO_CHECK = RING_W'(JET_READ_CYCLE - 2);
  localparam logic [RING_W-1:0] RING_JET_FIRST = RING_W'(JET_READ_CYCLE - 1);
  localparam logic [RING_W-1:0] RING_JET_LAST = RING_W'(JET_READ_CYCLE + CALO_JETS - 2);
  localparam logic [RING_W-1:0] RING_CHECK = RING_W'(CHECK_CYCLE - 1);
  localparam int unsigned TRACK_DELAY = TRACK_STREAM_CYCLE - TRACK_READ_CYCLE;
  localparam int unsigned CLUSTER_DELAY = CLUSTER_STREAM_CYCLE - TRACK_READ_CYCLE;
  localparam int unsigned CHECK_DELAY = CHECK_CYCLE - TRACK_READ_CYCLE;
  localparam int unsigned VERDICT_DELAY = VERDICT_CYCLE - TRACK_READ_CYCLE;
  localparam logic [CALO_MAX-1:0] CALO_PRESENT = CALO_MAX'((1 << NUM_CALO) - 1);
  localparam logic [TRACK_MAX-1:0] TRACK_PRESENT = TRACK_MAX'((1 << NUM_TRACK) - 1);

  logic                 crossing_first;
  logic                 track_read;
  logic                 calo_first;
  logic                 jet_read;
  logic                 crossing_check;
  logic [PF_SLOT_W-1:0] crossing_slot;
  logic [ NUM_CALO-1:0] calo_mask;
  logic [NUM_TRACK-1:0] track_mask;

  assign crossing_first = timer_read_ctl_s1.valid && timer_read_ctl_s1.first;
  assign track_read = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring <= RING_TRACK_LAST);
  assign calo_first = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring == RING_CALO_CHECK);
  assign jet_read = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring >= RING_JET_FIRST) &&
      (timer_read_ctl_s1.ring <= RING_JET_LAST);
  assign crossing_check = timer_read_ctl_s1.valid && (timer_read_ctl_s1.ring == RING_CHECK);
  assign crossing_slot = timer_read_ctl_s1.xing.bc[PF_SLOT_W-1:0];
  assign calo_mask = bank_calo_mask[timer_read_ctl_s1.xing.epoch][NUM_CALO-1:0];
  assign track_mask = bank_track_mask[timer_read_ctl_s1.xing.epoch][NUM_TRACK-1:0];

  // ---------------------------------------------------------------------------
  // Reference slot checks
  // ---------------------------------------------------------------------------
  logic [ NUM_CALO-1:0] calo_tag_ok;
  logic [NUM_TRACK-1:0] track_tag_ok;
  logic [NUM_TRACK-1:0] track_open;
  logic [ NUM_CALO-1:0] calo_start_ok_q;
  logic [NUM_TRACK-1:0] track_start_ok_q;
  logic [NUM_TRACK-1:0] track_start_ok;
  logic [ NUM_CALO-1:0] calo_zero;
  logic [NUM_TRACK-1:0] track_zero;
  logic [ NUM_CALO-1:0] calo_align_error;
  logic [ NUM_CALO-1:0] calo_upstream;
  logic [ NUM_CALO-1:0] calo_bad;
  logic [NUM_TRACK-1:0] track_align_error;
  logic [NUM_TRACK-1:0] track_bad;

  always_comb begin
    for (int p = 0; p < NUM_CALO; p++) begin
      calo_tag_ok[p] = rx_read_calo_tag_valid[p][crossing_slot] &&
          (rx_read_calo_tag[p][crossing_slot] == timer_read_ctl_s1.xing.bc);
    end
    for (int t = 0; t < NUM_TRACK; t++) begin
      track_tag_ok[t] = rx_read_track_tag_valid[t][crossing_slot] &&
          (rx_read_track_tag[t][crossing_slot] == timer_read_ctl_s1.xing.bc);
      track_open[t] = rx_read_track_open[t][crossing_slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calo_start_ok_q  <= '0;
      track_start_ok_q <= '0;
    end else begin
      if (calo_first) begin
        calo_start_ok_q <= calo_tag_ok;
      end
      if (crossing_first) begin
        track_start_ok_q <= track_tag_ok;
      end
    end
  end

  assign track_start_ok = crossing_first ? track_tag_ok : track_start_ok_q;
  assign calo_zero = calo_mask | ~calo_start_ok_q;
  assign track_zero = track_mask | ~track_start_ok;

  always_comb begin
    for (int p = 0; p < NUM_CALO; p++) begin
      calo_align_error[p] = !calo_start_ok_q[p] || !calo_tag_ok[p];
      calo_upstream[p] = !calo_align_error[p] && rx_read_calo_good[p][crossing_slot] &&
          rx_read_calo_empty[p][crossing_slot];
      calo_bad[p] = calo_align_error[p] || !rx_read_calo_good[p][crossing_slot] ||
          rx_read_calo_empty[p][crossing_slot];
    end
    for (int t = 0; t < NUM_TRACK; t++) begin
      track_align_error[t] = !track_start_ok_q[t] || !track_tag_ok[t] || track_open[t];
      track_bad[t] = track_align_error[t] || !rx_read_track_good[t][crossing_slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Track stream
  // ---------------------------------------------------------------------------
  a_track_first_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_first |-> ##TRACK_DELAY input_vertex_ctl_s3.valid && input_vertex_ctl_s3.first &&
      input_vertex_ctl_s3.index == '0 && input_vertex_ctl_s3.xing == $past(
      timer_read_ctl_s1.xing, TRACK_DELAY
  ))
  else $error("track 0 not two cycles after ring 0");

  a_track_twelve :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_vertex_ctl_s3.valid && input_vertex_ctl_s3.first |->
      (input_vertex_ctl_s3.valid && !input_vertex_ctl_s3.last) [* LINK_TRACKS - 1] ##1
      (input_vertex_ctl_s3.valid && input_vertex_ctl_s3.last) ##1 !input_vertex_ctl_s3.valid)
  else $error("track stream not twelve entries closed by last");

  a_track_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_vertex_ctl_s3.valid && !input_vertex_ctl_s3.last |=> input_vertex_ctl_s3.valid &&
      !input_vertex_ctl_s3.first && input_vertex_ctl_s3.index == $past(
      input_vertex_ctl_s3.index
  ) + 1'b1 && $stable(
      input_vertex_ctl_s3.xing
  ))
  else $error("gap, index skip or crossing change inside the track stream");

  a_track_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) input_vertex_ctl_s3.valid |-> $past(
      track_read, TRACK_DELAY
  ))
  else $error("track stream valid off the read schedule");

  a_track_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !input_vertex_ctl_s3.valid |-> input_vertex_ctl_s3 == '0)
  else $error("track stream control not zero while idle");

  // ---------------------------------------------------------------------------
  // Cluster stream
  // ---------------------------------------------------------------------------
  a_cluster_first_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_first |-> ##CLUSTER_DELAY input_link_cluster_ctl_s8.valid &&
      input_link_cluster_ctl_s8.first && input_link_cluster_ctl_s8.index == '0 &&
      input_link_cluster_ctl_s8.xing == $past(
      timer_read_ctl_s1.xing, CLUSTER_DELAY
  ))
  else $error("cluster 0 not seven cycles after ring 0");

  a_cluster_six :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_link_cluster_ctl_s8.valid && input_link_cluster_ctl_s8.first |->
      (input_link_cluster_ctl_s8.valid && !input_link_cluster_ctl_s8.last) [* CALO_JETS - 1] ##1
      (input_link_cluster_ctl_s8.valid && input_link_cluster_ctl_s8.last) ##1
      !input_link_cluster_ctl_s8.valid)
  else $error("cluster stream not six entries closed by last");

  a_cluster_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_link_cluster_ctl_s8.valid && !input_link_cluster_ctl_s8.last |=>
      input_link_cluster_ctl_s8.valid && !input_link_cluster_ctl_s8.first &&
      input_link_cluster_ctl_s8.index == $past(
      input_link_cluster_ctl_s8.index
  ) + 1'b1 && $stable(
      input_link_cluster_ctl_s8.xing
  ))
  else $error("gap, index skip or crossing change inside the cluster stream");

  a_cluster_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) input_link_cluster_ctl_s8.valid |-> $past(
      jet_read
  ))
  else $error("cluster stream valid off the read schedule");

  a_cluster_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !input_link_cluster_ctl_s8.valid |-> input_link_cluster_ctl_s8 == '0)
  else $error("cluster stream control not zero while idle");

  // ---------------------------------------------------------------------------
  // Read selects and slot clear
  // ---------------------------------------------------------------------------
  a_one_track_select :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      read_rx_track_select
  ) && ((read_rx_track_select != '0) == track_read))
  else $error("track select not one entry on each track read");

  a_one_jet_select :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      read_rx_jet_select
  ) && ((read_rx_jet_select != '0) == jet_read))
  else $error("jet select not one entry on each jet read");

  a_slot_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_check |-> read_rx_clear == PF_SLOTS'(1 << crossing_slot))
  else $error("second check did not clear its slot");

  a_clear_only_at_check :
  assert property (@(posedge clk) disable iff (!rst_n) read_rx_clear != '0 |-> crossing_check)
  else $error("slot cleared outside the second check");

  a_check_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n) crossing_check |-> $past(
      crossing_first, CHECK_DELAY
  ))
  else $error("second check off s(b) + 13");

  // ---------------------------------------------------------------------------
  // Zeroed records
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < NUM_TRACK; t++) begin : g_track
    a_absent_track_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      input_vertex_ctl_s3.valid && !input_vertex_track_s3[t].present |->
        input_vertex_track_s3[t] == '0)
    else $error("absent track on link %0d is not all zero", t);

    a_zeroed_track :
    assert property (@(posedge clk) disable iff (!rst_n) input_vertex_ctl_s3.valid && $past(
        track_zero[t], TRACK_DELAY
    ) |-> input_vertex_track_s3[t] == '0)
    else $error("masked or misaligned link %0d reached the track stream", t);

    a_vertex_pt_capped :
    assert property (@(posedge clk) disable iff (!rst_n)
      input_vertex_ctl_s3.valid |-> input_vertex_track_s3[t].vertex_pt <=
        input_vertex_track_s3[t].pt)
    else $error("vertex pT above pT on link %0d", t);

    cov_track_zeroed_unmasked :
    cover property (@(posedge clk) disable iff (!rst_n)
      crossing_first && !track_tag_ok[t] && !track_mask[t]);
  end

  for (genvar p = 0; p < NUM_CALO; p++) begin : g_calo
    a_absent_cluster_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      input_link_cluster_ctl_s8.valid && !input_link_cluster_s8[p].present |->
        input_link_cluster_s8[p] == '0)
    else $error("absent cluster of input %0d is not all zero", p);

    a_zeroed_cluster :
    assert property (@(posedge clk) disable iff (!rst_n) input_link_cluster_ctl_s8.valid && $past(
        calo_zero[p]
    ) |-> input_link_cluster_s8[p] == '0)
    else $error("masked or misaligned input %0d reached the cluster stream", p);

    a_cluster_centred :
    assert property (@(posedge clk) disable iff (!rst_n)
      input_link_cluster_ctl_s8.valid && input_link_cluster_s8[p].present |->
        input_link_cluster_s8[p].eta[FINE_SHIFT-1:0] == FINE_SHIFT'(FINE_CENTRE) &&
        input_link_cluster_s8[p].phi[FINE_SHIFT-1:0] == FINE_SHIFT'(FINE_CENTRE))
    else $error("cluster of input %0d not at a cell centre", p);

    cov_calo_zeroed_unmasked :
    cover property (@(posedge clk) disable iff (!rst_n) calo_first && !calo_tag_ok[p] &&
      !calo_mask[p]);

    cov_calo_written_after_check :
    cover property (@(posedge clk) disable iff (!rst_n) calo_first && !calo_tag_ok[p] ##1
      calo_tag_ok[p]);
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  a_verdict_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_first |-> ##VERDICT_DELAY input_out_verdict_valid_s14 &&
      input_out_verdict_s14.xing == $past(
      timer_read_ctl_s1.xing, VERDICT_DELAY
  ))
  else $error("crossing without its verdict in s(b) + 14");

  a_verdict_needs_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) input_out_verdict_valid_s14 |-> $past(
      crossing_first, VERDICT_DELAY
  ))
  else $error("verdict without a crossing");

  a_verdict_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_check |=> input_out_verdict_s14.calo_bad_mask == CALO_MAX'($past(
      calo_bad
  )) && input_out_verdict_s14.track_bad_mask == TRACK_MAX'($past(
      track_bad
  )) && input_out_verdict_s14.empty == $past(
      |(calo_bad & ~calo_mask) || |(track_bad & ~track_mask)
  ))
  else $error("verdict differs from the slot checks");

  a_verdict_above_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    input_out_verdict_valid_s14 |-> (input_out_verdict_s14.calo_bad_mask & ~CALO_PRESENT) == '0 &&
      (input_out_verdict_s14.track_bad_mask & ~TRACK_PRESENT) == '0)
  else $error("bad-input bit set above the inputs");

  a_verdict_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !input_out_verdict_valid_s14 |-> $stable(
      input_out_verdict_s14
  ))
  else $error("verdict changed without its pulse");

  // ---------------------------------------------------------------------------
  // Event pulses
  // ---------------------------------------------------------------------------
  a_pulses_match_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
    crossing_check |=> input_regs_calo_align_error == $past(
      calo_align_error
  ) && input_regs_calo_upstream_empty == $past(
      calo_upstream
  ) && input_regs_track_align_error == $past(
      track_align_error
  ))
  else $error("alignment or upstream-empty pulse differs from the slot checks");

  a_pulses_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    (input_regs_calo_align_error | input_regs_calo_upstream_empty) != '0 ||
      input_regs_track_align_error != '0 |-> input_out_verdict_valid_s14)
  else $error("alignment or upstream-empty pulse outside the verdict cycle");

  a_pulses_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    (input_regs_calo_align_error & input_regs_calo_upstream_empty) == '0)
  else $error("input both misaligned and upstream-empty");

  a_flush_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    timer_rx_flush |-> !input_regs_status.draining && $past(
      input_regs_status.draining
  ))
  else $error("flush outside the end of a drain");

  a_no_crossing_at_flush :
  assert property (@(posedge clk) disable iff (!rst_n) timer_rx_flush |-> !timer_read_ctl_s1.valid)
  else $error("flush during a crossing");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_all_good :
  cover property (@(posedge clk) disable iff (!rst_n)
    input_out_verdict_valid_s14 && input_out_verdict_s14.calo_bad_mask == '0 &&
      input_out_verdict_s14.track_bad_mask == '0);

  cov_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
    input_out_verdict_valid_s14 && input_out_verdict_s14.empty);

  cov_bad_only_masked :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_check && (calo_bad != '0 || track_bad != '0) &&
      (calo_bad & ~calo_mask) == '0 && (track_bad & ~track_mask) == '0);

  cov_track_late_header :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_check && (~track_start_ok_q & track_tag_ok) != '0);

  cov_track_open_at_check :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_check && (track_start_ok_q & track_tag_ok & track_open) != '0);

  cov_calo_late_header :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_check && (~calo_start_ok_q & calo_tag_ok) != '0);

  cov_upstream_empty :
  cover property (@(posedge clk) disable iff (!rst_n) input_regs_calo_upstream_empty != '0);

  cov_track_crc_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
    crossing_check && (~track_align_error & track_bad) != '0);

  cov_calo_framing_error :
  cover property (@(posedge clk) disable iff (!rst_n) input_regs_calo_framing_error != '0);

  cov_track_framing_error :
  cover property (@(posedge clk) disable iff (!rst_n) input_regs_track_framing_error != '0);

  cov_track_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) input_regs_track_crc_error != '0);

  cov_flush :
  cover property (@(posedge clk) disable iff (!rst_n) timer_rx_flush);

endmodule

bind pjt_pf_input pjt_pf_input_checker #(
    .NUM_CALO (NUM_CALO),
    .NUM_TRACK(NUM_TRACK)
) u_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .timer_read_ctl_s1             (timer_read_ctl_s1),
    .input_regs_status             (input_regs_status),
    .timer_rx_flush                (timer_rx_flush),
    .rx_read_calo_tag              (rx_read_calo_tag),
    .rx_read_calo_tag_valid        (rx_read_calo_tag_valid),
    .rx_read_calo_good             (rx_read_calo_good),
    .rx_read_calo_empty            (rx_read_calo_empty),
    .rx_read_track_tag             (rx_read_track_tag),
    .rx_read_track_tag_valid       (rx_read_track_tag_valid),
    .rx_read_track_good            (rx_read_track_good),
    .rx_read_track_open            (rx_read_track_open),
    .bank_calo_mask                ({regs_bank[1].calo_mask, regs_bank[0].calo_mask}),
    .bank_track_mask               ({regs_bank[1].track_mask, regs_bank[0].track_mask}),
    .read_rx_jet_select            (read_rx_jet_select),
    .read_rx_track_select          (read_rx_track_select),
    .read_rx_clear                 (read_rx_clear),
    .input_vertex_ctl_s3           (input_vertex_ctl_s3),
    .input_vertex_track_s3         (input_vertex_track_s3),
    .input_link_cluster_ctl_s8     (input_link_cluster_ctl_s8),
    .input_link_cluster_s8         (input_link_cluster_s8),
    .input_out_verdict_valid_s14   (input_out_verdict_valid_s14),
    .input_out_verdict_s14         (input_out_verdict_s14),
    .input_regs_calo_framing_error (input_regs_calo_framing_error),
    .input_regs_calo_align_error   (input_regs_calo_align_error),
    .input_regs_calo_upstream_empty(input_regs_calo_upstream_empty),
    .input_regs_track_framing_error(input_regs_track_framing_error),
    .input_regs_track_crc_error    (input_regs_track_crc_error),
    .input_regs_track_align_error  (input_regs_track_align_error)
);
/* verilator lint_on SYNCASYNCNET */
