// =============================================================================
// pjt_link_rx_checker.sv : link receiver framing and buffer assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_link_rx_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS = RINGS
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              in_valid_q,
    input logic                              rx_in_sync,
    input logic [      RING_W-1:0]           word_q,
    input logic                              word_last,
    input logic                              crc_match,
    input logic                              buffer_write,
    input logic                              tag_write,
    input logic                              tag_clear,
    input logic                              good_set,
    input logic [BUFFER_SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input logic [BUFFER_SLOTS-1:0]           rx_read_tag_valid,
    input logic [BUFFER_SLOTS-1:0]           rx_read_good,
    input logic                              rx_regs_crc_error,
    input logic                              rx_regs_incomplete
);

  localparam logic [RING_W-1:0] WORD_LAST = RING_W'(NUM_RINGS - 1);

  // ---------------------------------------------------------------------------
  // Buffer writes
  // ---------------------------------------------------------------------------
  a_write_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_write |-> rx_in_sync)
  else $error("hunting receiver wrote the buffer");

  a_slot_state_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_write || tag_clear || good_set |-> rx_in_sync)
  else $error("hunting receiver wrote a tag or good flag");

  a_hunting_holds_slots :
  assert property (@(posedge clk) disable iff (!rst_n) !rx_in_sync |=> $stable(
      rx_read_tag
  ) && $stable(
      rx_read_tag_valid
  ) && $stable(
      rx_read_good
  ))
  else $error("slot state changed while hunting");

  a_good_needs_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
    good_set |-> word_last && in_valid_q && crc_match)
  else $error("good flag set without a matching CRC");

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) word_q <= WORD_LAST)
  else $error("word counter out of range");

  a_phase_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_in_sync && !word_last |=> rx_in_sync && word_q == $past(
      word_q
  ) + 1'b1)
  else $error("word counter lost its phase in sync");

  a_sync_on_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rx_in_sync ##1 rx_in_sync |-> word_q == '0 && $past(
      word_last && in_valid_q && crc_match
  ))
  else $error("sync entered without a matching candidate");

  a_hunt_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) rx_in_sync ##1 !rx_in_sync |-> $past(
      word_last
  ) && rx_regs_crc_error)
  else $error("sync left other than at a mismatching last word");

  a_frame_pulse_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_regs_crc_error && rx_regs_incomplete))
  else $error("frame both incomplete and with a CRC error");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic synced_once_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced_once_q <= 1'b0;
    end else if (rx_in_sync) begin
      synced_once_q <= 1'b1;
    end
  end

  // The pulse follows the failing last word by a cycle, so the next frame's
  // good flag is set 13 cycles after it.
  cov_crc_error_then_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
    rx_regs_crc_error ##13 good_set ##14 good_set);

  cov_rx_hunt :
  cover property (@(posedge clk) disable iff (!rst_n) rx_in_sync ##1 !rx_in_sync);

  cov_rx_relock :
  cover property (@(posedge clk) disable iff (!rst_n) synced_once_q && !rx_in_sync ##1 rx_in_sync);

  cov_lost_word :
  cover property (@(posedge clk) disable iff (!rst_n) rx_in_sync && !in_valid_q);

  cov_lost_word_first :
  cover property (@(posedge clk) disable iff (!rst_n) rx_in_sync && !in_valid_q && word_q == '0);

  cov_lost_word_last :
  cover property (@(posedge clk) disable iff (!rst_n) rx_in_sync && !in_valid_q && word_last);

endmodule

bind pjt_link_rx pjt_link_rx_checker #(
    .NUM_RINGS(NUM_RINGS)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid_q        (in_valid_q),
    .rx_in_sync        (rx_in_sync),
    .word_q            (word_q),
    .word_last         (word_last),
    .crc_match         (crc_match),
    .buffer_write      (buffer_write),
    .tag_write         (tag_write),
    .tag_clear         (tag_clear),
    .good_set          (good_set),
    .rx_read_tag       (rx_read_tag),
    .rx_read_tag_valid (rx_read_tag_valid),
    .rx_read_good      (rx_read_good),
    .rx_regs_crc_error (rx_regs_crc_error),
    .rx_regs_incomplete(rx_regs_incomplete)
);
/* verilator lint_on SYNCASYNCNET */
