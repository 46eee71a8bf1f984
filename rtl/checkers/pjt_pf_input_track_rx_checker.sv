// =============================================================================
// pjt_pf_input_track_rx_checker.sv : track receiver framing and slot assertions
// =============================================================================
// Waiver: disable iff samples the asynchronous reset of the design, which
// lint reports as a net used both synchronously and asynchronously.
/* verilator lint_off SYNCASYNCNET */
module pjt_pf_input_track_rx_checker
  import pjt_pkg::BC_W;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned POSITION_W = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   beat_valid_q,
    input logic                                   state_hunt,
    input logic                                   state_idle,
    input logic                                   state_frame,
    input logic [POSITION_W-1:0]                  position_q,
    input logic [ PF_SLOT_W-1:0]                  frame_slot_q,
    input logic                                   header_write,
    input logic                                   track_write,
    input logic                                   trailer_end,
    input logic [      BC_W-1:0]                  header_tag,
    input logic [  PF_SLOTS-1:0]                  header_slot,
    input logic [  PF_SLOTS-1:0][LINK_TRACKS-1:0] track_slot_write,
    input logic                                   good_set_q,
    input logic                                   close_q,
    input logic [ PF_SLOT_W-1:0]                  end_slot_q,
    input logic [  PF_SLOTS-1:0]                  read_rx_clear,
    input logic                                   timer_rx_flush,
    input logic [  PF_SLOTS-1:0][       BC_W-1:0] rx_read_tag,
    input logic [  PF_SLOTS-1:0]                  rx_read_tag_valid,
    input logic [  PF_SLOTS-1:0]                  rx_read_good,
    input logic [  PF_SLOTS-1:0]                  rx_read_open,
    input logic                                   rx_regs_framing_error,
    input logic                                   rx_regs_crc_error
);

  localparam int unsigned COUNT_W = 4;
  localparam logic [COUNT_W-1:0] BEATS_BEFORE_TRAILER = COUNT_W'(TRACK_FRAME_BEATS - 1);
  localparam logic [COUNT_W-1:0] COUNT_STOP = COUNT_W'(TRACK_FRAME_BEATS);
  localparam logic [COUNT_W-1:0] TRACKS_PER_FRAME = COUNT_W'(LINK_TRACKS);

  // ---------------------------------------------------------------------------
  // Beats and tracks since the header
  // ---------------------------------------------------------------------------
  // Counted from the valid bit and the write strobes alone, apart from the
  // receiver's own position.
  logic [COUNT_W-1:0] beats_q;
  logic [COUNT_W-1:0] tracks_q;
  logic               frame_reported_q;
  logic               state_frame_q;
  logic               frame_pulse;
  logic               flushed_in_frame_q;

  assign frame_pulse = (rx_regs_framing_error || rx_regs_crc_error) && state_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q            <= '0;
      tracks_q           <= '0;
      frame_reported_q   <= 1'b0;
      state_frame_q      <= 1'b0;
      flushed_in_frame_q <= 1'b0;
    end else begin
      state_frame_q      <= state_frame;
      flushed_in_frame_q <= timer_rx_flush || (flushed_in_frame_q && !header_write);
      if (header_write) begin
        beats_q  <= COUNT_W'(1);
        tracks_q <= '0;
      end else if (!beat_valid_q) begin
        beats_q <= '0;
      end else if ((beats_q != '0) && (beats_q != COUNT_STOP)) begin
        beats_q <= beats_q + 1'b1;
      end
      if (track_write && !header_write && (tracks_q != COUNT_STOP)) begin
        tracks_q <= tracks_q + 1'b1;
      end
      frame_reported_q <= !header_write && (frame_reported_q || frame_pulse);
    end
  end

  // ---------------------------------------------------------------------------
  // State and framing
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      {state_hunt, state_idle, state_frame}
  ))
  else $error("receiver state outside HUNT, IDLE and FRAME");

  a_position_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_frame |-> position_q >= POSITION_W'(1) && position_q <= BEATS_BEFORE_TRAILER)
  else $error("frame position outside 1 to 13");

  a_header_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n) header_write |-> state_idle)
  else $error("header written outside IDLE");

  a_writes_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_write || track_slot_write != '0 |-> state_frame)
  else $error("track entry written outside a frame");

  a_one_entry_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      track_slot_write
  ) && (track_write == (track_slot_write != '0)))
  else $error("track write not to exactly one entry");

  a_trailer_after_fourteen :
  assert property (@(posedge clk) disable iff (!rst_n)
    trailer_end |-> beats_q == BEATS_BEFORE_TRAILER && tracks_q == TRACKS_PER_FRAME)
  else $error("trailer accepted without a header and twelve track beats before it");

  a_good_after_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) good_set_q |-> $past(
      trailer_end
  ) && !rx_regs_crc_error)
  else $error("good frame without a trailer");

  a_crc_error_after_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) rx_regs_crc_error |-> $past(trailer_end))
  else $error("CRC error without a trailer");

  a_framing_error_not_hunting :
  assert property (@(posedge clk) disable iff (!rst_n) rx_regs_framing_error |-> !$past(state_hunt))
  else $error("framing error reported while hunting");

  a_pulses_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rx_regs_framing_error && rx_regs_crc_error))
  else $error("framing and CRC error for one beat");

  a_one_pulse_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pulse |-> !frame_reported_q)
  else $error("two error pulses for one frame");

  // ---------------------------------------------------------------------------
  // Slot flags
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < PF_SLOTS; s++) begin : g_slot
    a_good_needs_tag :
    assert property (@(posedge clk) disable iff (!rst_n) rx_read_good[s] |-> rx_read_tag_valid[s])
    else $error("good flag of slot %0d set without a valid tag", s);

    a_good_rises_on_set :
    assert property (@(posedge clk) disable iff (!rst_n)
      !rx_read_good[s] ##1 rx_read_good[s] |-> $past(
        good_set_q && end_slot_q == PF_SLOT_W'(s)
    ))
    else $error("good flag of slot %0d set other than by a good frame", s);

    a_header_opens :
    assert property (@(posedge clk) disable iff (!rst_n)
      header_slot[s] && !timer_rx_flush |=> rx_read_open[s])
    else $error("header of slot %0d did not open it", s);

    a_close_applied :
    assert property (@(posedge clk) disable iff (!rst_n)
      close_q && end_slot_q == PF_SLOT_W'(s) && !header_slot[s] |=> !rx_read_open[s])
    else $error("end of the frame in slot %0d did not close it", s);

    a_open_rises_on_header :
    assert property (@(posedge clk) disable iff (!rst_n)
      !rx_read_open[s] ##1 rx_read_open[s] |-> $past(
        header_slot[s] && !timer_rx_flush
    ))
    else $error("slot %0d opened other than by a header", s);

    a_open_falls_on_close :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_read_open[s] ##1 !rx_read_open[s] |-> $past(
        timer_rx_flush || (close_q && end_slot_q == PF_SLOT_W'(s) && !header_slot[s])
    ))
    else $error("slot %0d closed other than by the end of its frame or a flush", s);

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
      good_set_q && end_slot_q == PF_SLOT_W'(s) && read_rx_clear[s]);

    cov_header_meets_close :
    cover property (@(posedge clk) disable iff (!rst_n)
      header_slot[s] && close_q && end_slot_q == PF_SLOT_W'(s));

    cov_open_at_clear :
    cover property (@(posedge clk) disable iff (!rst_n) rx_read_open[s] && read_rx_clear[s]);
  end

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    timer_rx_flush |=> rx_read_tag_valid == '0 && rx_read_good == '0 && rx_read_open == '0)
  else $error("flush left a tag, good flag or open flag set");

  // ---------------------------------------------------------------------------
  // Frame end
  // ---------------------------------------------------------------------------
  a_close_on_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_q == (good_set_q || rx_regs_crc_error || (rx_regs_framing_error && state_frame_q)))
  else $error("frame close differs from the trailer and framing results");

  a_close_slot :
  assert property (@(posedge clk) disable iff (!rst_n) close_q |-> end_slot_q == $past(
      frame_slot_q
  ))
  else $error("frame close not for the slot of the frame");

  // A flush in the middle of a frame closes its slot until the next header
  a_frame_slot_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_frame && !flushed_in_frame_q |-> rx_read_open[frame_slot_q])
  else $error("slot of the frame in progress is not open");

  cov_idle_error_no_close :
  cover property (@(posedge clk) disable iff (!rst_n) rx_regs_framing_error && !state_frame_q);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  cov_good_frame :
  cover property (@(posedge clk) disable iff (!rst_n) good_set_q);

  cov_back_to_back_frames :
  cover property (@(posedge clk) disable iff (!rst_n) good_set_q ##14 good_set_q);

  cov_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) rx_regs_crc_error);

  cov_valid_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) state_frame && !beat_valid_q);

  cov_wrong_type :
  cover property (@(posedge clk) disable iff (!rst_n) rx_regs_framing_error && $past(
      state_frame && beat_valid_q
  ));

  cov_flush_drops_header :
  cover property (@(posedge clk) disable iff (!rst_n) timer_rx_flush && header_slot != '0);

endmodule

bind pjt_pf_input_track_rx pjt_pf_input_track_rx_checker #(
    .POSITION_W(POSITION_W)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .beat_valid_q         (beat_valid_q),
    .state_hunt           (state_q == RX_HUNT),
    .state_idle           (state_q == RX_IDLE),
    .state_frame          (state_q == RX_FRAME),
    .position_q           (position_q),
    .frame_slot_q         (frame_slot_q),
    .header_write         (header_write),
    .track_write          (track_write),
    .trailer_end          (trailer_end),
    .header_tag           (beat[BC_W-1:0]),
    .header_slot          (header_slot),
    .track_slot_write     (track_slot_write),
    .good_set_q           (good_set_q),
    .close_q              (close_q),
    .end_slot_q           (end_slot_q),
    .read_rx_clear        (read_rx_clear),
    .timer_rx_flush       (timer_rx_flush),
    .rx_read_tag          (rx_read_tag),
    .rx_read_tag_valid    (rx_read_tag_valid),
    .rx_read_good         (rx_read_good),
    .rx_read_open         (rx_read_open),
    .rx_regs_framing_error(rx_regs_framing_error),
    .rx_regs_crc_error    (rx_regs_crc_error)
);
/* verilator lint_on SYNCASYNCNET */
