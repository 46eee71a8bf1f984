// =============================================================================
// pjt_link_rx_checker.sv : link receiver framing and buffer assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_link_rx_checker
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS     = RINGS,
    parameter int unsigned BUFFER_ADDR_W = $clog2(BUFFER_SLOTS * NUM_RINGS)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               in_valid_q,
    input logic                               rx_in_sync,
    input logic [       RING_W-1:0]           word_q,
    input logic [       SLOT_W-1:0]           slot_q,
    input logic                               word_last,
    input logic                               crc_match,
    input logic                               buffer_write,
    input logic [BUFFER_ADDR_W-1:0]           buffer_write_addr,
    input logic [       HALF_W-1:0]           buffer_write_data,
    input logic                               tag_write,
    input logic                               tag_clear,
    input logic                               good_set,
    input logic [ BUFFER_SLOTS-1:0][BC_W-1:0] rx_read_tag,
    input logic [ BUFFER_SLOTS-1:0]           rx_read_tag_valid,
    input logic [ BUFFER_SLOTS-1:0]           rx_read_good,
    input logic                               rx_regs_crc_error,
    input logic                               rx_regs_incomplete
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

  a_sync_writes_every_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_in_sync |-> buffer_write &&
      buffer_write_addr == BUFFER_ADDR_W'(slot_q * NUM_RINGS + word_q))
  else $error("word in sync not written to its slot and word");

  a_lost_word_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_write && !in_valid_q |-> buffer_write_data == '0)
  else $error("lost word wrote a nonzero region");

  a_write_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_write |-> !$isunknown(
      buffer_write_data
  ))
  else $error("unknown value written to the buffer");

  a_good_needs_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
    good_set |-> word_last && in_valid_q && crc_match)
  else $error("good flag set without a matching CRC");

  // ---------------------------------------------------------------------------
  // Region words written since word 0
  // ---------------------------------------------------------------------------
  localparam logic [NUM_RINGS-1:0] ALL_WORDS = '1;

  logic [BUFFER_SLOTS-1:0][NUM_RINGS-1:0] written_q;
  logic [   NUM_RINGS-1:0]                words_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (buffer_write && word_q == '0) begin
      written_q[slot_q] <= NUM_RINGS'(1);
    end else if (buffer_write) begin
      written_q[slot_q][word_q] <= 1'b1;
    end
  end

  assign words_before = ALL_WORDS >> (NUM_RINGS - 32'(word_q));

  // The slot being filled is complete only below the current word.
  for (genvar s = 0; s < BUFFER_SLOTS; s++) begin : g_slot_written
    a_tagged_slot_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_read_tag_valid[s] |->
        (rx_in_sync && slot_q == SLOT_W'(s) ?
           (written_q[s] & words_before) == words_before :
           written_q[s] == ALL_WORDS))
    else $error("slot %0d has a valid tag over a region word not written since word 0", s);
  end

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
    .NUM_RINGS    (NUM_RINGS),
    .BUFFER_ADDR_W(BUFFER_ADDR_W)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid_q        (in_valid_q),
    .rx_in_sync        (rx_in_sync),
    .word_q            (word_q),
    .slot_q            (slot_q),
    .word_last         (word_last),
    .crc_match         (crc_match),
    .buffer_write      (buffer_write),
    .buffer_write_addr (buffer_write_addr),
    .buffer_write_data (buffer_write_data),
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
