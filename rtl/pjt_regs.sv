// =============================================================================
// pjt_regs.sv : APB4 register file with shadowed configuration
// =============================================================================
module pjt_regs
  import pjt_pkg::*;
#(
    parameter bit          TAG_BUILD   = 1'b0,
    parameter int unsigned NUM_RINGS   = RINGS,
    parameter int unsigned NUM_SECTORS = SECTORS
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          apb_psel,
    input  logic                                          apb_penable,
    input  logic                                          apb_pwrite,
    input  logic          [     ADDR_W-1:0]               apb_paddr,
    input  logic          [     DATA_W-1:0]               apb_pwdata,
    input  logic          [   DATA_W/8-1:0]               apb_pstrb,
    input  logic          [            2:0]               apb_pprot,
    output logic          [     DATA_W-1:0]               apb_prdata,
    output logic                                          apb_pready,
    output logic                                          apb_pslverr,
    input  timer_status_t                                 link_regs_status,
    input  logic                                          link_regs_apply,
    input  logic                                          link_regs_apply_epoch,
    input  logic          [NUM_SECTORS-1:0]               link_regs_crc_error,
    input  logic          [NUM_SECTORS-1:0]               link_regs_incomplete,
    input  logic          [NUM_SECTORS-1:0]               link_regs_align_error,
    input  logic                                          link_regs_orbit_error,
    input  logic                                          out_regs_frame,
    input  logic                                          out_regs_empty,
    input  logic                                          tag_regs_weights_loaded,
    input  logic          [MAC_COUNT_W-1:0]               tag_regs_mac_ops,
    output logic          [    DELAY_W-1:0]               regs_link_align_delay,
    output logic                                          regs_link_resync,
    output logic                                          regs_link_apply_block,
    output cfg_bank_t     [            1:0]               regs_cfg_bank,
    output logic          [    WEIGHTS-1:0][WEIGHT_W-1:0] regs_tag_weight,
    output tag_bank_t     [            1:0]               regs_tag_bank
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned ERROR_COUNT_W = 16;
  localparam int unsigned FRAME_COUNT_W = 32;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned STROBE_W = DATA_W / BYTE_W;
  localparam int unsigned WORD_LSB = $clog2(STROBE_W);
  localparam int unsigned WORD_W = ADDR_W - WORD_LSB;
  localparam int unsigned WEIGHT_WORDS = WEIGHTS / STROBE_W;
  localparam int unsigned BANKS = 2;

  // Arrays sit on aligned blocks of words, so the index is the low word bits.
  localparam int unsigned LINK_BLOCK_LOG2 = 5;
  localparam int unsigned BIAS_BLOCK_LOG2 = 4;
  localparam int unsigned WEIGHT_BLOCK_LOG2 = 6;
  localparam int unsigned LINK_INDEX_W = $clog2(NUM_SECTORS);
  localparam int unsigned BIAS_INDEX_W = $clog2(BIASES);
  localparam int unsigned WEIGHT_INDEX_W = $clog2(WEIGHT_WORDS);
  localparam int unsigned LINK_ENTRIES = 2 ** LINK_INDEX_W;
  localparam int unsigned BIAS_ENTRIES = 2 ** BIAS_INDEX_W;
  localparam int unsigned WEIGHT_ENTRIES = 2 ** WEIGHT_INDEX_W;

  localparam logic [WORD_W-1:0] WORD_ID = ADDR_ID[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_VERSION = ADDR_VERSION[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_BUILD = ADDR_BUILD[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CONTROL = ADDR_CONTROL[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ALIGN_DELAY = ADDR_ALIGN_DELAY[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_STATUS = ADDR_STATUS[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_LINK_MASK = ADDR_LINK_MASK[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_SEED_THRESHOLD = ADDR_SEED_THRESHOLD[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_VETO_FRACTION = ADDR_VETO_FRACTION[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_TAG_SHIFT = ADDR_TAG_SHIFT[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CRC_STICKY = ADDR_CRC_STICKY[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ALIGN_STICKY = ADDR_ALIGN_STICKY[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_INCOMPLETE_STICKY = ADDR_INCOMPLETE_STICKY[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CROSSING_COUNT = ADDR_CROSSING_COUNT[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_EMPTY_COUNT = ADDR_EMPTY_COUNT[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ORBIT_ERROR_COUNT = ADDR_ORBIT_ERROR_COUNT[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_MAC_OP_COUNT = ADDR_MAC_OP_COUNT[ADDR_W-1:WORD_LSB];

  localparam int unsigned LINK_BLOCK_W = WORD_W - LINK_BLOCK_LOG2;
  localparam int unsigned BIAS_BLOCK_W = WORD_W - BIAS_BLOCK_LOG2;
  localparam int unsigned WEIGHT_BLOCK_W = WORD_W - WEIGHT_BLOCK_LOG2;
  localparam logic [LINK_BLOCK_W-1:0] BLOCK_CRC_COUNT =
      ADDR_CRC_COUNT[ADDR_W-1:WORD_LSB+LINK_BLOCK_LOG2];
  localparam logic [LINK_BLOCK_W-1:0] BLOCK_ALIGN_COUNT =
      ADDR_ALIGN_COUNT[ADDR_W-1:WORD_LSB+LINK_BLOCK_LOG2];
  localparam logic [LINK_BLOCK_W-1:0] BLOCK_INCOMPLETE_COUNT =
      ADDR_INCOMPLETE_COUNT[ADDR_W-1:WORD_LSB+LINK_BLOCK_LOG2];
  localparam logic [BIAS_BLOCK_W-1:0] BLOCK_TAG_BIAS =
      ADDR_TAG_BIAS[ADDR_W-1:WORD_LSB+BIAS_BLOCK_LOG2];
  localparam logic [WEIGHT_BLOCK_W-1:0] BLOCK_TAG_WEIGHT =
      ADDR_TAG_WEIGHT[ADDR_W-1:WORD_LSB+WEIGHT_BLOCK_LOG2];

  localparam cfg_bank_t CFG_RESET = '{
      link_mask: '0,
      seed_threshold: SEED_THRESHOLD_RESET,
      veto_fraction: VETO_FRACTION_RESET
  };

  // ---------------------------------------------------------------------------
  // Register layouts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] reserved_high;
    logic [7:0] sectors;
    logic [7:0] rings;
    logic [6:0] reserved_low;
    logic       tag_build;
  } build_reg_t;

  typedef struct packed {
    logic [DATA_W-4:0] reserved;
    logic              apply_hold;
    logic              counter_clear;
    logic              resync;
  } control_reg_t;

  typedef struct packed {
    logic [DATA_W-6:0] reserved;
    logic              epoch;
    logic              weight_hold;
    logic              marker_pending;
    logic              draining;
    logic              locked;
  } status_reg_t;

  typedef struct packed {
    logic [10:0]        reserved_output;
    logic [SHIFT_W-1:0] shift_output;
    logic [2:0]         reserved_dense;
    logic [SHIFT_W-1:0] shift_dense;
    logic [2:0]         reserved_conv;
    logic [SHIFT_W-1:0] shift_conv;
  } tag_shift_reg_t;

  typedef struct packed {
    logic id;
    logic version;
    logic build;
    logic control;
    logic align_delay;
    logic status;
    logic link_mask;
    logic seed_threshold;
    logic veto_fraction;
    logic tag_shift;
    logic crc_sticky;
    logic align_sticky;
    logic incomplete_sticky;
    logic crossing_count;
    logic empty_count;
    logic orbit_error_count;
    logic mac_op_count;
    logic crc_count;
    logic align_count;
    logic incomplete_count;
    logic tag_bias;
    logic tag_weight;
  } decode_t;

  // ---------------------------------------------------------------------------
  // Access control
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] bus_word;
  logic [WORD_W-1:0] write_word;
  logic              bus_error;
  logic [DATA_W-1:0] read_value;
  logic              access_start;
  logic              write_commit;
  logic [DATA_W-1:0] write_keep;
  logic [DATA_W-1:0] write_bits;
  logic              weight_hold;
  logic              weight_port_hold;
  logic              weight_port_cancel;

  pjt_apb_port #(
      .ADDR_W     (ADDR_W),
      .LATE_CYCLES(0)
  ) u_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .regs_port_error     (bus_error),
      .regs_port_read_data (read_value),
      .regs_port_hold      (weight_port_hold),
      .regs_port_cancel    (weight_port_cancel),
      .regs_port_late      (1'b0),
      .regs_port_late_data ('0),
      .port_regs_start     (access_start),
      .port_regs_word      (bus_word),
      .port_regs_write     (write_commit),
      .port_regs_write_word(write_word),
      .port_regs_keep      (write_keep),
      .port_regs_bits      (write_bits)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  // The pins are decoded for the read value and the error, which the port
  // samples in the first access cycle. Write enables decode the word that the
  // port registered when the access was taken.
  logic    [  LINK_INDEX_W-1:0] bus_link;
  logic    [  BIAS_INDEX_W-1:0] bus_bias;
  logic    [WEIGHT_INDEX_W-1:0] bus_weight;
  decode_t                      bus_decode;
  decode_t                      write_decode;
  logic                         bus_read_only;
  logic                         bus_weight_write;

  assign bus_link = bus_word[LINK_INDEX_W-1:0];
  assign bus_bias = bus_word[BIAS_INDEX_W-1:0];
  assign bus_weight = bus_word[WEIGHT_INDEX_W-1:0];
  assign bus_decode = decode(bus_word);
  assign write_decode = write_commit ? decode(write_word) : '0;

  // The cluster build keeps the tag registers in the map, as zeros that take
  // writes without error, so MAC_OP_COUNT is read-only in the tag build only.
  assign bus_read_only = bus_decode.id | bus_decode.version | bus_decode.build |
      bus_decode.status | bus_decode.crossing_count | bus_decode.empty_count |
      bus_decode.orbit_error_count | (TAG_BUILD & bus_decode.mac_op_count) |
      bus_decode.crc_count | bus_decode.align_count | bus_decode.incomplete_count;

  assign bus_error = ~(|bus_decode) | (apb_pwrite & bus_read_only);
  assign bus_weight_write = TAG_BUILD & apb_pwrite & bus_decode.tag_weight;

  // ---------------------------------------------------------------------------
  // Weight write hold and cancel
  // ---------------------------------------------------------------------------
  // A weight write is not taken while the hold window is open. One taken in
  // the cycle before an apply loses its PREADY in the apply cycle and is taken
  // again after the window, so that it waits for the next apply.
  logic access_weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_weight_q <= 1'b0;
    end else if (access_start) begin
      access_weight_q <= bus_weight_write;
    end
  end

  assign weight_port_hold   = bus_weight_write & weight_hold;
  assign weight_port_cancel = access_weight_q & link_regs_apply;

  // ---------------------------------------------------------------------------
  // Control and alignment delay
  // ---------------------------------------------------------------------------
  control_reg_t               control_bits;
  control_reg_t               control_keep;
  logic                       resync_q;
  logic                       counter_clear_q;
  logic                       apply_hold_q;
  logic         [DELAY_W-1:0] align_delay_q;

  assign control_bits = control_reg_t'(write_bits);
  assign control_keep = control_reg_t'(write_keep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_q        <= 1'b0;
      counter_clear_q <= 1'b0;
    end else begin
      resync_q        <= write_decode.control & control_bits.resync;
      counter_clear_q <= write_decode.control & control_bits.counter_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_hold_q <= 1'b0;
    end else if (write_decode.control) begin
      apply_hold_q <= (apply_hold_q & control_keep.apply_hold) | control_bits.apply_hold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_delay_q <= '0;
    end else if (write_decode.align_delay) begin
      align_delay_q <= (align_delay_q & write_keep[DELAY_W-1:0]) | write_bits[DELAY_W-1:0];
    end
  end

  assign regs_link_resync      = resync_q;
  assign regs_link_apply_block = apply_hold_q;
  assign regs_link_align_delay = align_delay_q;

  // ---------------------------------------------------------------------------
  // Configuration shadows and banks
  // ---------------------------------------------------------------------------
  cfg_bank_t             cfg_shadow_q;
  cfg_bank_t [BANKS-1:0] cfg_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shadow_q <= CFG_RESET;
    end else begin
      if (write_decode.link_mask) begin
        cfg_shadow_q.link_mask <= (cfg_shadow_q.link_mask & write_keep[MASK_W-1:0]) |
            write_bits[MASK_W-1:0];
      end
      if (write_decode.seed_threshold) begin
        cfg_shadow_q.seed_threshold <= (cfg_shadow_q.seed_threshold &
            write_keep[THRESHOLD_W-1:0]) | write_bits[THRESHOLD_W-1:0];
      end
      if (write_decode.veto_fraction) begin
        cfg_shadow_q.veto_fraction <= (cfg_shadow_q.veto_fraction &
            write_keep[VETO_FRACTION_W-1:0]) | write_bits[VETO_FRACTION_W-1:0];
      end
    end
  end

  // The bank takes the shadow as it stands in the apply cycle, so a write
  // completing in that cycle waits for the next apply.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_bank_q <= {BANKS{CFG_RESET}};
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (link_regs_apply && (link_regs_apply_epoch == bank[0])) begin
          cfg_bank_q[bank] <= cfg_shadow_q;
        end
      end
    end
  end

  assign regs_cfg_bank = cfg_bank_q;

  // ---------------------------------------------------------------------------
  // Counters and sticky flags
  // ---------------------------------------------------------------------------
  logic [  NUM_SECTORS-1:0]                    crc_sticky_clear;
  logic [  NUM_SECTORS-1:0]                    align_sticky_clear;
  logic [  NUM_SECTORS-1:0]                    incomplete_sticky_clear;
  logic [  NUM_SECTORS-1:0]                    sticky_write_ones;
  logic [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] crc_count;
  logic [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] align_count;
  logic [  NUM_SECTORS-1:0][ERROR_COUNT_W-1:0] incomplete_count;
  logic [  NUM_SECTORS-1:0]                    crc_sticky;
  logic [  NUM_SECTORS-1:0]                    align_sticky;
  logic [  NUM_SECTORS-1:0]                    incomplete_sticky;
  logic [FRAME_COUNT_W-1:0]                    crossing_count;
  logic [FRAME_COUNT_W-1:0]                    empty_count;
  logic [ERROR_COUNT_W-1:0]                    orbit_error_count;
  logic [FRAME_COUNT_W-1:0]                    mac_op_count;

  assign sticky_write_ones = write_bits[NUM_SECTORS-1:0];
  assign crc_sticky_clear = {NUM_SECTORS{write_decode.crc_sticky}} & sticky_write_ones;
  assign align_sticky_clear = {NUM_SECTORS{write_decode.align_sticky}} & sticky_write_ones;
  assign incomplete_sticky_clear = {NUM_SECTORS{write_decode.incomplete_sticky}} &
      sticky_write_ones;

  pjt_regs_counters #(
      .TAG_BUILD  (TAG_BUILD),
      .NUM_SECTORS(NUM_SECTORS)
  ) u_counters (
      .clk                                  (clk),
      .rst_n                                (rst_n),
      .regs_counters_clear                  (counter_clear_q),
      .regs_counters_crc_sticky_clear       (crc_sticky_clear),
      .regs_counters_align_sticky_clear     (align_sticky_clear),
      .regs_counters_incomplete_sticky_clear(incomplete_sticky_clear),
      .link_regs_crc_error                  (link_regs_crc_error),
      .link_regs_incomplete                 (link_regs_incomplete),
      .link_regs_align_error                (link_regs_align_error),
      .link_regs_orbit_error                (link_regs_orbit_error),
      .out_regs_frame                       (out_regs_frame),
      .out_regs_empty                       (out_regs_empty),
      .tag_regs_mac_ops                     (tag_regs_mac_ops),
      .counters_regs_crc_count              (crc_count),
      .counters_regs_align_count            (align_count),
      .counters_regs_incomplete_count       (incomplete_count),
      .counters_regs_crc_sticky             (crc_sticky),
      .counters_regs_align_sticky           (align_sticky),
      .counters_regs_incomplete_sticky      (incomplete_sticky),
      .counters_regs_crossing_count         (crossing_count),
      .counters_regs_empty_count            (empty_count),
      .counters_regs_orbit_count            (orbit_error_count),
      .counters_regs_mac_count              (mac_op_count)
  );

  // ---------------------------------------------------------------------------
  // Tag shadows, banks and weight hold window
  // ---------------------------------------------------------------------------
  tag_shift_reg_t                                  tag_shift_read;
  logic           [  BIAS_ENTRIES-1:0][BIAS_W-1:0] tag_bias_read;
  logic           [WEIGHT_ENTRIES-1:0][DATA_W-1:0] tag_weight_read;

  if (TAG_BUILD) begin : g_tag
    logic           [     SHIFT_W-1:0]             shift_conv_q;
    logic           [     SHIFT_W-1:0]             shift_dense_q;
    logic           [     SHIFT_W-1:0]             shift_output_q;
    logic           [      BIASES-1:0][BIAS_W-1:0] bias_q;
    logic           [WEIGHT_WORDS-1:0][DATA_W-1:0] weight_q;
    tag_bank_t                                     tag_shadow;
    tag_bank_t      [       BANKS-1:0]             tag_bank_q;
    tag_shift_reg_t                                shift_keep;
    tag_shift_reg_t                                shift_bits;
    logic                                          hold_window_q;
    logic                                          unused_shift_bits;

    // Shifts
    assign shift_keep = tag_shift_reg_t'(write_keep);
    assign shift_bits = tag_shift_reg_t'(write_bits);

    assign unused_shift_bits = ^{shift_keep.reserved_output, shift_keep.reserved_dense,
        shift_keep.reserved_conv, shift_bits.reserved_output, shift_bits.reserved_dense,
        shift_bits.reserved_conv};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shift_conv_q   <= '0;
        shift_dense_q  <= '0;
        shift_output_q <= '0;
      end else if (write_decode.tag_shift) begin
        shift_conv_q   <= (shift_conv_q & shift_keep.shift_conv) | shift_bits.shift_conv;
        shift_dense_q  <= (shift_dense_q & shift_keep.shift_dense) | shift_bits.shift_dense;
        shift_output_q <= (shift_output_q & shift_keep.shift_output) | shift_bits.shift_output;
      end
    end

    // Biases
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bias_q <= '0;
      end else begin
        for (int bias = 0; bias < BIASES; bias++) begin
          if (write_decode.tag_bias && (write_word[BIAS_INDEX_W-1:0] == BIAS_INDEX_W'(bias))) begin
            bias_q[bias] <= (bias_q[bias] & write_keep[BIAS_W-1:0]) | write_bits[BIAS_W-1:0];
          end
        end
      end
    end

    // Weights
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        weight_q <= '0;
      end else begin
        for (int word = 0; word < WEIGHT_WORDS; word++) begin
          if (write_decode.tag_weight &&
              (write_word[WEIGHT_INDEX_W-1:0] == WEIGHT_INDEX_W'(word))) begin
            weight_q[word] <= (weight_q[word] & write_keep) | write_bits;
          end
        end
      end
    end

    // Shadow to bank
    always_comb begin
      tag_shadow              = '0;
      tag_shadow.shift_conv   = shift_conv_q;
      tag_shadow.shift_dense  = shift_dense_q;
      tag_shadow.shift_output = shift_output_q;
      for (int channel = 0; channel < CONV_CHANNELS; channel++) begin
        tag_shadow.bias_conv[channel] = bias_q[channel];
      end
      for (int output_index = 0; output_index < DENSE_OUTPUTS; output_index++) begin
        tag_shadow.bias_dense[output_index] = bias_q[CONV_CHANNELS+output_index];
      end
      tag_shadow.bias_output = bias_q[CONV_CHANNELS+DENSE_OUTPUTS];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_bank_q <= '0;
      end else begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (link_regs_apply && (link_regs_apply_epoch == bank[0])) begin
            tag_bank_q[bank] <= tag_shadow;
          end
        end
      end
    end

    // The hold window runs from the apply cycle to the cycle after the last
    // layer has loaded its weights.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_window_q <= 1'b0;
      end else if (link_regs_apply | tag_regs_weights_loaded) begin
        hold_window_q <= link_regs_apply;
      end
    end

    assign weight_hold = link_regs_apply | hold_window_q;

    // Read views
    always_comb begin
      tag_shift_read              = '0;
      tag_shift_read.shift_conv   = shift_conv_q;
      tag_shift_read.shift_dense  = shift_dense_q;
      tag_shift_read.shift_output = shift_output_q;
    end

    assign tag_bias_read   = (BIAS_ENTRIES * BIAS_W)'(bias_q);
    assign tag_weight_read = (WEIGHT_ENTRIES * DATA_W)'(weight_q);
    assign regs_tag_weight = weight_q;
    assign regs_tag_bank   = tag_bank_q;
  end else begin : g_cluster
    logic unused_tag_inputs;

    assign unused_tag_inputs = ^{tag_regs_weights_loaded, write_decode.tag_shift,
        write_decode.tag_bias, write_decode.tag_weight};
    assign weight_hold = 1'b0;
    assign tag_shift_read = '0;
    assign tag_bias_read = '0;
    assign tag_weight_read = '0;
    assign regs_tag_weight = '0;
    assign regs_tag_bank = '0;
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  // The port registers the value in the first access cycle, so the mux has a
  // whole cycle from the address pins.
  build_reg_t                                         build_read;
  status_reg_t                                        status_read;
  control_reg_t                                       control_read;
  logic         [LINK_ENTRIES-1:0][ERROR_COUNT_W-1:0] crc_count_read;
  logic         [LINK_ENTRIES-1:0][ERROR_COUNT_W-1:0] align_count_read;
  logic         [LINK_ENTRIES-1:0][ERROR_COUNT_W-1:0] incomplete_count_read;

  // Arrays read by index are padded with zeros to a power of two, so that no
  // index leaves them. The decode already answers PSLVERR for the padding.
  assign crc_count_read        = (LINK_ENTRIES * ERROR_COUNT_W)'(crc_count);
  assign align_count_read      = (LINK_ENTRIES * ERROR_COUNT_W)'(align_count);
  assign incomplete_count_read = (LINK_ENTRIES * ERROR_COUNT_W)'(incomplete_count);

  always_comb begin
    build_read                 = '0;
    build_read.sectors         = 8'(NUM_SECTORS);
    build_read.rings           = 8'(NUM_RINGS);
    build_read.tag_build       = TAG_BUILD;

    status_read                = '0;
    status_read.locked         = link_regs_status.locked;
    status_read.draining       = link_regs_status.draining;
    status_read.marker_pending = link_regs_status.marker_pending;
    status_read.weight_hold    = weight_hold;
    status_read.epoch          = link_regs_status.epoch;

    control_read               = '0;
    control_read.apply_hold    = apply_hold_q;
  end

  always_comb begin
    read_value = '0;
    read_value |= select(bus_decode.id, BLOCK_ID);
    read_value |= select(bus_decode.version, BLOCK_VERSION);
    read_value |= select(bus_decode.build, build_read);
    read_value |= select(bus_decode.control, control_read);
    read_value |= select(bus_decode.align_delay, DATA_W'(align_delay_q));
    read_value |= select(bus_decode.status, status_read);
    read_value |= select(bus_decode.link_mask, DATA_W'(cfg_shadow_q.link_mask));
    read_value |= select(bus_decode.seed_threshold, DATA_W'(cfg_shadow_q.seed_threshold));
    read_value |= select(bus_decode.veto_fraction, DATA_W'(cfg_shadow_q.veto_fraction));
    read_value |= select(bus_decode.tag_shift, tag_shift_read);
    read_value |= select(bus_decode.crc_sticky, DATA_W'(crc_sticky));
    read_value |= select(bus_decode.align_sticky, DATA_W'(align_sticky));
    read_value |= select(bus_decode.incomplete_sticky, DATA_W'(incomplete_sticky));
    read_value |= select(bus_decode.crossing_count, crossing_count);
    read_value |= select(bus_decode.empty_count, empty_count);
    read_value |= select(bus_decode.orbit_error_count, DATA_W'(orbit_error_count));
    read_value |= select(bus_decode.mac_op_count, mac_op_count);
    read_value |= select(bus_decode.crc_count, DATA_W'(crc_count_read[bus_link]));
    read_value |= select(bus_decode.align_count, DATA_W'(align_count_read[bus_link]));
    read_value |= select(bus_decode.incomplete_count, DATA_W'(incomplete_count_read[bus_link]));
    read_value |= select(bus_decode.tag_bias, DATA_W'(tag_bias_read[bus_bias]));
    read_value |= select(bus_decode.tag_weight, tag_weight_read[bus_weight]);
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [DATA_W-1:0] select(input logic hit, input logic [DATA_W-1:0] value);
    return {DATA_W{hit}} & value;
  endfunction

  function automatic decode_t decode(input logic [WORD_W-1:0] word);
    decode_t hit;
    hit = '0;
    hit.id = word == WORD_ID;
    hit.version = word == WORD_VERSION;
    hit.build = word == WORD_BUILD;
    hit.control = word == WORD_CONTROL;
    hit.align_delay = word == WORD_ALIGN_DELAY;
    hit.status = word == WORD_STATUS;
    hit.link_mask = word == WORD_LINK_MASK;
    hit.seed_threshold = word == WORD_SEED_THRESHOLD;
    hit.veto_fraction = word == WORD_VETO_FRACTION;
    hit.tag_shift = word == WORD_TAG_SHIFT;
    hit.crc_sticky = word == WORD_CRC_STICKY;
    hit.align_sticky = word == WORD_ALIGN_STICKY;
    hit.incomplete_sticky = word == WORD_INCOMPLETE_STICKY;
    hit.crossing_count = word == WORD_CROSSING_COUNT;
    hit.empty_count = word == WORD_EMPTY_COUNT;
    hit.orbit_error_count = word == WORD_ORBIT_ERROR_COUNT;
    hit.mac_op_count = word == WORD_MAC_OP_COUNT;
    hit.crc_count = (word[WORD_W-1:LINK_BLOCK_LOG2] == BLOCK_CRC_COUNT) &&
        (32'(word[LINK_BLOCK_LOG2-1:0]) < NUM_SECTORS);
    hit.align_count = (word[WORD_W-1:LINK_BLOCK_LOG2] == BLOCK_ALIGN_COUNT) &&
        (32'(word[LINK_BLOCK_LOG2-1:0]) < NUM_SECTORS);
    hit.incomplete_count = (word[WORD_W-1:LINK_BLOCK_LOG2] == BLOCK_INCOMPLETE_COUNT) &&
        (32'(word[LINK_BLOCK_LOG2-1:0]) < NUM_SECTORS);
    hit.tag_bias = (word[WORD_W-1:BIAS_BLOCK_LOG2] == BLOCK_TAG_BIAS) &&
        (32'(word[BIAS_BLOCK_LOG2-1:0]) < BIASES);
    hit.tag_weight = (word[WORD_W-1:WEIGHT_BLOCK_LOG2] == BLOCK_TAG_WEIGHT) &&
        (32'(word[WEIGHT_BLOCK_LOG2-1:0]) < WEIGHT_WORDS);
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // Unused bits
  // ---------------------------------------------------------------------------
  logic unused_bits;

  // Read-only registers never reach a write, so their write decode is dropped.
  assign unused_bits = ^{control_bits.reserved, control_keep.reserved, control_keep.resync,
      control_keep.counter_clear, write_decode.id,
      write_decode.version, write_decode.build, write_decode.status, write_decode.crossing_count,
      write_decode.empty_count, write_decode.orbit_error_count, write_decode.mac_op_count,
      write_decode.crc_count, write_decode.align_count, write_decode.incomplete_count};

endmodule
