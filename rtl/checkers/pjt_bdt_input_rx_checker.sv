// =============================================================================
// pjt_bdt_input_rx_checker.sv : classifier receiver framing and slot assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_bdt_input_rx_checker
  import pjt_pkg::BC_W;
  import pjt_pkg::FRAME_BEATS;
  import pjt_bdt_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              in_valid_q,
    input logic [        BC_W-1:0]           header_tag,
    input logic [       SLOTS-1:0]           header_slot,
    input logic                              good_set,
    input logic [SLOT_INDEX_W-1:0]           run_slot_q,
    input logic [       SLOTS-1:0]           read_rx_clear,
    input logic                              timer_rx_flush,
    input logic [       SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input logic [       SLOTS-1:0]           rx_read_tag_valid,
    input logic [       SLOTS-1:0]           rx_read_good,
    input logic                              rx_regs_framing_error
);

  localparam int unsigned RUN_W = 4;
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(FRAME_BEATS);

  // ---------------------------------------------------------------------------
  // Run length seen at the input register
  // ---------------------------------------------------------------------------
  // Counted here from the valid bit alone, apart from the receiver's own
  // counter. A run is only judged once a low cycle has been seen before it.
  logic             seen_low_q;
  logic [RUN_W-1:0] run_length_q;
  logic             run_ends;
  logic             run_overruns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_low_q   <= 1'b0;
      run_length_q <= '0;
    end else begin
      if (!in_valid_q) begin
        seen_low_q   <= 1'b1;
        run_length_q <= '0;
      end else if (run_length_q <= RUN_FULL) begin
        run_length_q <= run_length_q + 1'b1;
      end
    end
  end

  assign run_ends = seen_low_q && !in_valid_q && (run_length_q != '0) && (run_length_q <= RUN_FULL);
  assign run_overruns = seen_low_q && in_valid_q && (run_length_q == RUN_FULL);

  // ---------------------------------------------------------------------------
  // Frame handshake
  // ---------------------------------------------------------------------------
  a_good_after_seven :
  assert property (@(posedge clk) disable iff (!rst_n)
    good_set |-> seen_low_q && !in_valid_q && run_length_q == RUN_FULL)
  else $error("good flag set without a seven-beat run");

  a_good_or_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_ends && run_length_q == RUN_FULL |=> rx_regs_framing_error != $past(
      good_set
  ))
  else $error("seven-beat run neither good nor a framing error");

  a_short_run_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_ends && run_length_q < RUN_FULL |=> rx_regs_framing_error)
  else $error("short run not reported");

  a_overrun_error :
  assert property (@(posedge clk) disable iff (!rst_n) run_overruns |=> rx_regs_framing_error)
  else $error("eighth beat not reported");

  a_error_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rx_regs_framing_error |-> $past(
      run_ends || run_overruns
  ))
  else $error("framing error without a run that ends or overruns");

  // ---------------------------------------------------------------------------
  // Slot flags
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_good_rises_on_set :
    assert property (@(posedge clk) disable iff (!rst_n)
      !rx_read_good[s] ##1 rx_read_good[s] |-> $past(
        good_set && run_slot_q == SLOT_INDEX_W'(s)
    ))
    else $error("good flag of slot %0d set other than by a good run", s);

    a_header_writes_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      header_slot[s] && !timer_rx_flush |=> rx_read_tag_valid[s] && !rx_read_good[s] &&
        rx_read_tag[s] == $past(
        header_tag
    ))
    else $error("header of slot %0d not written", s);

    a_read_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_rx_clear[s] |=> !rx_read_good[s] && (rx_read_tag_valid[s] == $past(
        header_slot[s] && !timer_rx_flush
    )))
    else $error("read-side clear of slot %0d not applied", s);

    cov_header_meets_clear :
    cover property (@(posedge clk) disable iff (!rst_n) header_slot[s] && read_rx_clear[s]);

    cov_good_meets_clear :
    cover property (@(posedge clk) disable iff (!rst_n)
      good_set && run_slot_q == SLOT_INDEX_W'(s) && read_rx_clear[s]);
  end

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    timer_rx_flush |=> rx_read_tag_valid == '0 && rx_read_good == '0)
  else $error("flush left a tag or good flag set");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_good_frame :
  cover property (@(posedge clk) disable iff (!rst_n) good_set);

  cov_short_run :
  cover property (@(posedge clk) disable iff (!rst_n) run_ends && run_length_q < RUN_FULL);

  cov_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) run_overruns);

  cov_bad_valid_bits :
  cover property (@(posedge clk) disable iff (!rst_n)
    run_ends && run_length_q == RUN_FULL && !good_set);

  cov_back_to_back_frames :
  cover property (@(posedge clk) disable iff (!rst_n) good_set ##8 good_set);

  cov_flush_drops_header :
  cover property (@(posedge clk) disable iff (!rst_n) timer_rx_flush && header_slot != '0);

endmodule

bind pjt_bdt_input_rx pjt_bdt_input_rx_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .in_valid_q           (in_valid_q),
    .header_tag           (in_word_q[BC_W-1:0]),
    .header_slot          (header_slot),
    .good_set             (good_set),
    .run_slot_q           (run_slot_q),
    .read_rx_clear        (read_rx_clear),
    .timer_rx_flush       (timer_rx_flush),
    .rx_read_tag          (rx_read_tag),
    .rx_read_tag_valid    (rx_read_tag_valid),
    .rx_read_good         (rx_read_good),
    .rx_regs_framing_error(rx_regs_framing_error)
);
/* verilator lint_on SYNCASYNCNET */
