// =============================================================================
// pjt_bdt_input_rx.sv : frame receiver and four-slot elastic buffer
// =============================================================================
module pjt_bdt_input_rx
  import pjt_pkg::BC_W;
  import pjt_pkg::FRAME_BEATS;
  import pjt_bdt_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    // Only the header fields and bits [31:0] of the jet beats are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [IN_BEAT_W-1:0]              in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [    SLOTS-1:0][IN_JETS-1:0] read_rx_jet_select,
    input  logic    [    SLOTS-1:0]              read_rx_clear,
    input  logic                                 timer_rx_flush,
    output logic    [    SLOTS-1:0][   BC_W-1:0] rx_read_tag,
    output logic    [    SLOTS-1:0]              rx_read_tag_valid,
    output logic    [    SLOTS-1:0]              rx_read_good,
    output logic    [    SLOTS-1:0]              rx_read_empty,
    output in_jet_t                              rx_read_jet,
    output logic                                 rx_regs_framing_error
);

  localparam int unsigned HEADER_EMPTY_BIT = 12;
  localparam int unsigned HEADER_JET_COUNT_LSB = 52;
  localparam int unsigned JET_COUNT_FIELD_W = 3;
  localparam int unsigned BEAT_COUNT_W = 4;
  localparam logic [BEAT_COUNT_W-1:0] RUN_COMPLETE = BEAT_COUNT_W'(FRAME_BEATS);
  localparam logic [BEAT_COUNT_W-1:0] RUN_DISCARD = BEAT_COUNT_W'(FRAME_BEATS + 1);

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                         in_valid_q;
  logic [         IN_JET_W-1:0] in_word_q;
  logic [JET_COUNT_FIELD_W-1:0] in_jet_count_q;

  // The valid bit leaves reset high, so the cycles before the first sampled
  // low are taken as the tail of a run that is already discarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b1;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_word_q      <= in_data[IN_JET_W-1:0];
    in_jet_count_q <= in_data[HEADER_JET_COUNT_LSB+:JET_COUNT_FIELD_W];
  end

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  logic [     BEAT_COUNT_W-1:0] beat_count_q;
  logic [     SLOT_INDEX_W-1:0] run_slot_q;
  logic [JET_COUNT_FIELD_W-1:0] run_jet_count_q;
  logic [          IN_JETS-1:0] run_jet_valid_q;

  logic                         beat_header;
  logic [          IN_JETS-1:0] beat_jet;
  logic                         beat_overrun;
  logic                         run_short;
  logic                         run_complete;
  logic [          IN_JETS-1:0] jet_valid_expected;
  logic                         run_well_formed;
  logic                         good_set;
  logic                         framing_error;

  assign beat_header  = in_valid_q && (beat_count_q == '0);
  assign beat_overrun = in_valid_q && (beat_count_q == RUN_COMPLETE);
  assign run_short    = !in_valid_q && (beat_count_q != '0) && (beat_count_q < RUN_COMPLETE);
  assign run_complete = !in_valid_q && (beat_count_q == RUN_COMPLETE);

  always_comb begin
    for (int j = 0; j < IN_JETS; j++) begin
      beat_jet[j] = in_valid_q && (beat_count_q == BEAT_COUNT_W'(j + 1));
      jet_valid_expected[j] = JET_COUNT_FIELD_W'(j) < run_jet_count_q;
    end
  end

  // The VALID bits of a well-formed frame form a prefix of the jet beats that
  // is exactly JET_COUNT long. A count of 7 can never match six jets.
  assign run_well_formed = (run_jet_count_q <= JET_COUNT_FIELD_W'(IN_JETS)) &&
      (run_jet_valid_q == jet_valid_expected);

  assign good_set = run_complete && run_well_formed;
  assign framing_error = run_short || beat_overrun || (run_complete && !run_well_formed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q          <= RUN_DISCARD;
      run_slot_q            <= '0;
      run_jet_count_q       <= '0;
      run_jet_valid_q       <= '0;
      rx_regs_framing_error <= 1'b0;
    end else begin
      rx_regs_framing_error <= framing_error;
      if (!in_valid_q) begin
        beat_count_q <= '0;
      end else if (beat_count_q != RUN_DISCARD) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
      if (beat_header) begin
        run_slot_q      <= in_word_q[SLOT_INDEX_W-1:0];
        run_jet_count_q <= in_jet_count_q;
      end
      for (int j = 0; j < IN_JETS; j++) begin
        if (beat_jet[j]) begin
          run_jet_valid_q[j] <= in_word_q[0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot tags and flags
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] header_slot;
  logic [SLOTS-1:0] run_slot;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      header_slot[s] = beat_header && (in_word_q[SLOT_INDEX_W-1:0] == SLOT_INDEX_W'(s));
      run_slot[s]    = run_slot_q == SLOT_INDEX_W'(s);
    end
  end

  // A header keeps its tag valid against the read-side clear of the same slot
  // because the earliest header of crossing b + 4 lands in the cycle of the
  // check of crossing b. The good flag is cleared by either. The flush at the
  // end of a drain overrides every write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_read_tag       <= '0;
      rx_read_tag_valid <= '0;
      rx_read_good      <= '0;
      rx_read_empty     <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (header_slot[s]) begin
          rx_read_tag[s]   <= in_word_q[BC_W-1:0];
          rx_read_empty[s] <= in_word_q[HEADER_EMPTY_BIT];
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
        end else if (good_set && run_slot[s]) begin
          rx_read_good[s] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Jet storage
  // ---------------------------------------------------------------------------
  in_jet_t [SLOTS-1:0][IN_JETS-1:0] slot_jet_q;
  in_jet_t                          jet_write_data;

  // A header clears the six jets of its slot, so a short run never leaves an
  // older frame's jets behind.
  assign jet_write_data = beat_header ? '0 : in_jet_t'(in_word_q);

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < IN_JETS; j++) begin
        if (header_slot[s] || (beat_jet[j] && run_slot[s])) begin
          slot_jet_q[s][j] <= jet_write_data;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  always_comb begin
    rx_read_jet = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < IN_JETS; j++) begin
        rx_read_jet = rx_read_jet | (slot_jet_q[s][j] & {IN_JET_W{read_rx_jet_select[s][j]}});
      end
    end
  end

endmodule
