// =============================================================================
// pjt_link_rx.sv : link receiver, CRC framing and elastic buffer
// =============================================================================
module pjt_link_rx
  import pjt_pkg::*;
#(
    parameter int unsigned NUM_RINGS     = RINGS,
    parameter int unsigned BUFFER_ADDR_W = $clog2(BUFFER_SLOTS * NUM_RINGS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               link_valid,
    input  logic [       LINK_W-1:0]           link_data,
    input  logic                               timer_rx_read_enable,
    input  logic [BUFFER_ADDR_W-1:0]           timer_rx_read_addr,
    output logic [       HALF_W-1:0]           rx_read_region_s3,
    output logic [ BUFFER_SLOTS-1:0][BC_W-1:0] rx_read_tag,
    output logic [ BUFFER_SLOTS-1:0]           rx_read_tag_valid,
    output logic [ BUFFER_SLOTS-1:0]           rx_read_good,
    output logic                               rx_regs_crc_error,
    output logic                               rx_regs_incomplete
);

  localparam int unsigned BUFFER_DEPTH = BUFFER_SLOTS * NUM_RINGS;
  localparam logic [RING_W-1:0] WORD_LAST = RING_W'(NUM_RINGS - 1);
  localparam int unsigned BC_LSB = HALF_W;

  typedef enum logic [1:0] {
    RX_HUNT,
    RX_SKIP,
    RX_SYNC
  } rx_state_e;

  // ---------------------------------------------------------------------------
  // CRC-16 CCITT, most significant bit first
  // ---------------------------------------------------------------------------
  function automatic logic [CRC_W-1:0] crc_next_word(input logic [CRC_W-1:0] crc,
                                                     input logic [LINK_W-1:0] data);
    logic [CRC_W-1:0] state;
    state = crc;
    for (int i = LINK_W - 1; i >= 0; i--) begin
      state = {state[CRC_W-2:0], 1'b0} ^ (CRC_POLY & {CRC_W{state[CRC_W-1] ^ data[i]}});
    end
    return state;
  endfunction

  function automatic logic [CRC_W-1:0] crc_next_half(input logic [CRC_W-1:0] crc,
                                                     input logic [HALF_W-1:0] data);
    logic [CRC_W-1:0] state;
    state = crc;
    for (int i = HALF_W - 1; i >= 0; i--) begin
      state = {state[CRC_W-2:0], 1'b0} ^ (CRC_POLY & {CRC_W{state[CRC_W-1] ^ data[i]}});
    end
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic              in_valid_q;
  logic [LINK_W-1:0] in_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= link_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_data_q <= link_data;
  end

  // ---------------------------------------------------------------------------
  // Frame check
  // ---------------------------------------------------------------------------
  rx_state_e state_q;
  rx_state_e state_d;
  logic [RING_W-1:0] word_q;
  logic [RING_W-1:0] word_d;
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot_d;
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_d;
  logic crc_restart;
  logic lost_q;
  logic lost_d;
  logic mismatch_q;
  logic mismatch_d;
  logic crc_error_d;
  logic incomplete_d;

  logic word_first;
  logic word_last;
  logic [CRC_W-1:0] crc_word;
  logic [CRC_W-1:0] crc_frame;
  logic crc_match;
  logic frame_complete;
  logic rx_in_sync;

  assign word_first = word_q == '0;
  assign word_last = word_q == WORD_LAST;
  assign rx_in_sync = state_q == RX_SYNC;

  // The frame check runs in the cycle after the pins, so the good flag of a
  // word 13 is written in time for the ring 13 read two cycles after the pins.
  // The CRC register is loaded with its initial value ahead of every word 0,
  // which keeps the select off the front of the XOR network.
  assign crc_word = crc_next_word(crc_q, in_data_q);
  assign crc_restart = word_last || (state_q == RX_SKIP) || (state_q == RX_HUNT && !in_valid_q);
  assign crc_d = crc_restart ? CRC_INIT : crc_word;
  assign crc_frame = crc_next_half(crc_q, in_data_q[HALF_W-1:0]);
  assign crc_match = crc_frame == in_data_q[LINK_W-1:HALF_W];
  assign frame_complete = !lost_q && in_valid_q;

  always_comb begin
    state_d      = state_q;
    word_d       = word_q;
    slot_d       = slot_q;
    lost_d       = lost_q;
    mismatch_d   = mismatch_q;
    crc_error_d  = 1'b0;
    incomplete_d = 1'b0;

    unique case (state_q)
      RX_HUNT: begin
        if (!in_valid_q) begin
          word_d = '0;
        end else if (!word_last) begin
          word_d = word_q + 1'b1;
          if (word_first) begin
            slot_d = in_data_q[BC_LSB+:SLOT_W] + 1'b1;
          end
        end else if (crc_match) begin
          state_d    = RX_SYNC;
          word_d     = '0;
          mismatch_d = 1'b0;
        end else begin
          state_d = RX_SKIP;
          word_d  = '0;
        end
      end

      RX_SKIP: begin
        state_d = RX_HUNT;
      end

      RX_SYNC: begin
        word_d = word_last ? '0 : word_q + 1'b1;
        lost_d = (lost_q && !word_first) || !in_valid_q;
        if (word_last) begin
          slot_d = slot_q + 1'b1;
          if (!frame_complete) begin
            incomplete_d = 1'b1;
          end else if (crc_match) begin
            mismatch_d = 1'b0;
          end else begin
            crc_error_d = 1'b1;
            mismatch_d  = !mismatch_q;
            if (mismatch_q) begin
              state_d = RX_HUNT;
            end
          end
        end
      end

      default: begin
        state_d = RX_HUNT;
        word_d  = '0;
      end
    endcase

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= RX_HUNT;
      word_q             <= '0;
      crc_q              <= CRC_INIT;
      slot_q             <= '0;
      lost_q             <= 1'b0;
      mismatch_q         <= 1'b0;
      rx_regs_crc_error  <= 1'b0;
      rx_regs_incomplete <= 1'b0;
    end else begin
      state_q            <= state_d;
      word_q             <= word_d;
      crc_q              <= crc_d;
      slot_q             <= slot_d;
      lost_q             <= lost_d;
      mismatch_q         <= mismatch_d;
      rx_regs_crc_error  <= crc_error_d;
      rx_regs_incomplete <= incomplete_d;
    end
  end


  // ---------------------------------------------------------------------------
  // Slot tags and good flags
  // ---------------------------------------------------------------------------
  logic tag_write;
  logic tag_clear;
  logic good_set;

  assign tag_write = rx_in_sync && word_first && in_valid_q;
  assign tag_clear = rx_in_sync && word_first && !in_valid_q;
  assign good_set  = rx_in_sync && word_last && frame_complete && crc_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_read_tag       <= '0;
      rx_read_tag_valid <= '0;
      rx_read_good      <= '0;
    end else begin
      if (tag_write) begin
        rx_read_tag[slot_q]       <= in_data_q[BC_LSB+:BC_W];
        rx_read_tag_valid[slot_q] <= 1'b1;
      end
      if (tag_clear) begin
        rx_read_tag_valid[slot_q] <= 1'b0;
      end
      if (tag_write || tag_clear) begin
        rx_read_good[slot_q] <= 1'b0;
      end
      if (good_set) begin
        rx_read_good[slot_q] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Region storage
  // ---------------------------------------------------------------------------
  logic                     buffer_write;
  logic [BUFFER_ADDR_W-1:0] buffer_write_addr;
  logic [       HALF_W-1:0] buffer_write_data;

  // A lost word writes zero, so every region word under a valid tag has been
  // written since word 0 and no unknown value from reset reaches the clustering.
  assign buffer_write = rx_in_sync;
  assign buffer_write_addr = BUFFER_ADDR_W'(slot_q * NUM_RINGS) + BUFFER_ADDR_W'(word_q);
  assign buffer_write_data = in_valid_q ? in_data_q[HALF_W-1:0] : '0;

  pjt_ram #(
      .WIDTH (HALF_W),
      .DEPTH (BUFFER_DEPTH),
      .ADDR_W(BUFFER_ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buffer_write),
      .wr_addr(buffer_write_addr),
      .wr_data(buffer_write_data),
      .rd_en  (timer_rx_read_enable),
      .rd_addr(timer_rx_read_addr),
      .rd_data(rx_read_region_s3)
  );

endmodule
