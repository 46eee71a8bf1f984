// =============================================================================
// pjt_pf_input_track_rx.sv : track frame receiver and four-slot buffer
// =============================================================================
module pjt_pf_input_track_rx
  import pjt_pkg::BC_W;
  import pjt_pkg::CRC_W;
  import pjt_pkg::CRC_INIT;
  import pjt_pf_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       track_valid,
    input  logic      [PF_BEAT_W-1:0]                  track_data,
    input  logic      [ PF_SLOTS-1:0][LINK_TRACKS-1:0] read_rx_track_select,
    input  logic      [ PF_SLOTS-1:0]                  read_rx_clear,
    input  logic                                       timer_rx_flush,
    output logic      [ PF_SLOTS-1:0][       BC_W-1:0] rx_read_tag,
    output logic      [ PF_SLOTS-1:0]                  rx_read_tag_valid,
    output logic      [ PF_SLOTS-1:0]                  rx_read_good,
    output logic      [ PF_SLOTS-1:0]                  rx_read_open,
    output in_track_t                                  rx_read_track,
    output logic                                       rx_regs_framing_error,
    output logic                                       rx_regs_crc_error
);

  localparam int unsigned POSITION_W = 4;
  localparam logic [POSITION_W-1:0] POSITION_TRAILER = POSITION_W'(TRACK_FRAME_BEATS - 1);

  typedef enum logic [1:0] {
    RX_HUNT,
    RX_IDLE,
    RX_FRAME
  } rx_state_e;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                     beat_valid_q;
  logic [  BEAT_TYPE_W-1:0] beat_type_q;
  logic [BEAT_TYPE_LSB-1:0] beat_body_q;
  logic [    PF_BEAT_W-1:0] beat;

  // Valid leaves reset high with the never-valid type 00, so the hunt only
  // ends on a cycle sampled from the pins, not on the reset value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b1;
      beat_type_q  <= '0;
    end else begin
      beat_valid_q <= track_valid;
      beat_type_q  <= track_data[BEAT_TYPE_LSB+:BEAT_TYPE_W];
    end
  end

  always_ff @(posedge clk) begin
    beat_body_q <= track_data[BEAT_TYPE_LSB-1:0];
  end

  assign beat = {beat_type_q, beat_body_q};

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  rx_state_e                  state_q;
  rx_state_e                  state_d;
  logic      [POSITION_W-1:0] position_q;
  logic      [POSITION_W-1:0] position_d;
  logic      [ PF_SLOT_W-1:0] frame_slot_q;

  logic                       beat_header;
  logic                       beat_track;
  logic                       beat_trailer;
  logic                       header_write;
  logic                       track_write;
  logic                       trailer_end;
  logic                       framing_error;
  logic                       frame_close;

  assign beat_header  = beat_valid_q && (beat_type_q == BEAT_HEADER);
  assign beat_track   = beat_valid_q && (beat_type_q == BEAT_TRACK);
  assign beat_trailer = beat_valid_q && (beat_type_q == BEAT_TRAILER);

  always_comb begin
    state_d       = state_q;
    position_d    = position_q;
    header_write  = 1'b0;
    track_write   = 1'b0;
    trailer_end   = 1'b0;
    framing_error = 1'b0;

    unique case (state_q)
      RX_HUNT: begin
        if (!beat_valid_q || beat_trailer) begin
          state_d = RX_IDLE;
        end
      end

      RX_IDLE: begin
        if (beat_header) begin
          state_d      = RX_FRAME;
          position_d   = POSITION_W'(1);
          header_write = 1'b1;
        end else if (beat_valid_q) begin
          state_d       = RX_HUNT;
          framing_error = 1'b1;
        end
      end

      RX_FRAME: begin
        if (!beat_valid_q) begin
          state_d       = RX_IDLE;
          framing_error = 1'b1;
        end else if (position_q == POSITION_TRAILER) begin
          if (beat_trailer) begin
            state_d     = RX_IDLE;
            trailer_end = 1'b1;
          end else begin
            state_d       = RX_HUNT;
            framing_error = 1'b1;
          end
        end else if (beat_track) begin
          position_d  = position_q + 1'b1;
          track_write = 1'b1;
        end else begin
          state_d       = RX_HUNT;
          framing_error = 1'b1;
        end
      end

      default: begin
        state_d = RX_HUNT;
      end
    endcase
  end

  // A stray beat while idle is a framing error with no frame to close
  assign frame_close = (state_q == RX_FRAME) && (trailer_end || framing_error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q               <= RX_HUNT;
      position_q            <= '0;
      frame_slot_q          <= '0;
      rx_regs_framing_error <= 1'b0;
    end else begin
      state_q               <= state_d;
      position_q            <= position_d;
      rx_regs_framing_error <= framing_error;
      if (header_write) begin
        frame_slot_q <= beat[PF_SLOT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CRC
  // ---------------------------------------------------------------------------
  // The CRC step is linear, so each output bit is taken as an XOR of register
  // and beat bits under a mask found by stepping unit vectors through
  // crc16_beat. Synthesis balances these reductions, where the bit-serial loop
  // left an XOR chain about 16 gates deep.
  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_state_mask_t;
  typedef logic [CRC_W-1:0][PF_BEAT_W-1:0] crc_beat_mask_t;

  function automatic crc_state_mask_t crc_state_masks();
    crc_state_mask_t masks;
    logic [CRC_W-1:0] column;
    for (int j = 0; j < CRC_W; j++) begin
      column = crc16_beat(CRC_W'(1) << j, '0);
      for (int i = 0; i < CRC_W; i++) begin
        masks[i][j] = column[i];
      end
    end
    return masks;
  endfunction

  function automatic crc_beat_mask_t crc_beat_masks();
    crc_beat_mask_t masks;
    logic [CRC_W-1:0] column;
    for (int j = 0; j < PF_BEAT_W; j++) begin
      column = crc16_beat('0, PF_BEAT_W'(1) << j);
      for (int i = 0; i < CRC_W; i++) begin
        masks[i][j] = column[i];
      end
    end
    return masks;
  endfunction

  localparam crc_state_mask_t CRC_STATE_MASK = crc_state_masks();
  localparam crc_beat_mask_t CRC_BEAT_MASK = crc_beat_masks();

  logic [    CRC_W-1:0] crc_q;
  logic [    CRC_W-1:0] crc_beat;
  logic                 crc_match;
  logic                 good_set_q;
  logic                 close_q;
  logic [PF_SLOT_W-1:0] end_slot_q;

  // The register returns to the initial value on every cycle outside a frame,
  // which keeps the restart select off the front of the XOR trees.
  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      crc_beat[i] = ^(crc_q & CRC_STATE_MASK[i]) ^ ^(beat & CRC_BEAT_MASK[i]);
    end
  end

  assign crc_match = crc_q == beat[CRC_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q             <= CRC_INIT;
      good_set_q        <= 1'b0;
      close_q           <= 1'b0;
      end_slot_q        <= '0;
      rx_regs_crc_error <= 1'b0;
    end else begin
      crc_q             <= (header_write || track_write) ? crc_beat : CRC_INIT;
      good_set_q        <= trailer_end && crc_match;
      close_q           <= frame_close;
      rx_regs_crc_error <= trailer_end && !crc_match;
      if (frame_close) begin
        end_slot_q <= frame_slot_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot tags and flags
  // ---------------------------------------------------------------------------
  logic [PF_SLOTS-1:0] header_slot;
  logic [PF_SLOTS-1:0] good_slot;
  logic [PF_SLOTS-1:0] close_slot;

  always_comb begin
    for (int s = 0; s < PF_SLOTS; s++) begin
      header_slot[s] = header_write && (beat[PF_SLOT_W-1:0] == PF_SLOT_W'(s));
      good_slot[s]   = good_set_q && (end_slot_q == PF_SLOT_W'(s));
      close_slot[s]  = close_q && (end_slot_q == PF_SLOT_W'(s));
    end
  end

  // A header keeps its tag valid against the read-side clear of the same slot
  // because the earliest header of crossing b + 4 is written in the cycle of
  // the check of crossing b. The good flag is only set on a valid tag, so a
  // frame whose tag was cleared while it arrived leaves no stray flag behind.
  // The open flag follows the frame alone. The read-side clear leaves it set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_read_tag       <= '0;
      rx_read_tag_valid <= '0;
      rx_read_good      <= '0;
      rx_read_open      <= '0;
    end else begin
      for (int s = 0; s < PF_SLOTS; s++) begin
        if (header_slot[s]) begin
          rx_read_tag[s] <= beat[BC_W-1:0];
        end

        if (timer_rx_flush) begin
          rx_read_tag_valid[s] <= 1'b0;
        end else if (header_slot[s]) begin
          rx_read_tag_valid[s] <= 1'b1;
        end else if (read_rx_clear[s]) begin
          rx_read_tag_valid[s] <= 1'b0;
        end

        if (timer_rx_flush || read_rx_clear[s] || header_slot[s]) begin
          rx_read_good[s] <= 1'b0;
        end else if (good_slot[s] && rx_read_tag_valid[s]) begin
          rx_read_good[s] <= 1'b1;
        end

        if (timer_rx_flush) begin
          rx_read_open[s] <= 1'b0;
        end else if (header_slot[s]) begin
          rx_read_open[s] <= 1'b1;
        end else if (close_slot[s]) begin
          rx_read_open[s] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Track storage
  // ---------------------------------------------------------------------------
  in_track_t [PF_SLOTS-1:0][LINK_TRACKS-1:0] slot_track_q;
  logic      [PF_SLOTS-1:0][LINK_TRACKS-1:0] track_slot_write;

  always_comb begin
    for (int s = 0; s < PF_SLOTS; s++) begin
      for (int k = 0; k < LINK_TRACKS; k++) begin
        track_slot_write[s][k] = track_write && (frame_slot_q == PF_SLOT_W'(s)) &&
            (position_q == POSITION_W'(k + 1));
      end
    end
  end

  // A header clears only the VALID bits of its slot, so a cut frame never
  // leaves an older frame's tracks behind.
  always_ff @(posedge clk) begin
    for (int s = 0; s < PF_SLOTS; s++) begin
      for (int k = 0; k < LINK_TRACKS; k++) begin
        if (track_slot_write[s][k]) begin
          slot_track_q[s][k] <= in_track_t'(beat[IN_TRACK_W-1:0]);
        end else if (header_slot[s]) begin
          slot_track_q[s][k].valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  always_comb begin
    rx_read_track = '0;
    for (int s = 0; s < PF_SLOTS; s++) begin
      for (int k = 0; k < LINK_TRACKS; k++) begin
        rx_read_track = rx_read_track |
            (slot_track_q[s][k] & {IN_TRACK_W{read_rx_track_select[s][k]}});
      end
    end
  end

endmodule
