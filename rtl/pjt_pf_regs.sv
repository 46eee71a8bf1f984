// =============================================================================
// pjt_pf_regs.sv : correlator APB4 register file
// =============================================================================
module pjt_pf_regs
  import pjt_pkg::DATA_W;
  import pjt_pkg::timer_status_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 2,
    parameter int unsigned NUM_TRACK = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic          [       PF_ADDR_W-1:0] apb_paddr,
    input  logic          [          DATA_W-1:0] apb_pwdata,
    input  logic          [        DATA_W/8-1:0] apb_pstrb,
    input  logic          [                 2:0] apb_pprot,
    output logic          [          DATA_W-1:0] apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    input  timer_status_t                        input_regs_status,
    input  logic                                 input_regs_apply,
    input  logic                                 input_regs_apply_epoch,
    input  logic                                 input_regs_orbit_error,
    input  logic          [        NUM_CALO-1:0] input_regs_calo_framing_error,
    input  logic          [        NUM_CALO-1:0] input_regs_calo_align_error,
    input  logic          [        NUM_CALO-1:0] input_regs_calo_upstream_empty,
    input  logic          [       NUM_TRACK-1:0] input_regs_track_framing_error,
    input  logic          [       NUM_TRACK-1:0] input_regs_track_crc_error,
    input  logic          [       NUM_TRACK-1:0] input_regs_track_align_error,
    input  logic                                 out_regs_frame,
    input  logic                                 out_regs_empty,
    input  logic                                 out_regs_no_vertex,
    input  logic                                 out_regs_overflow,
    input  logic          [  PILEUP_COUNT_W-1:0] out_regs_pileup_count,
    output logic          [PF_ALIGN_DELAY_W-1:0] regs_input_align_delay,
    output logic                                 regs_input_resync,
    output logic                                 regs_input_apply_block,
    output pf_bank_t      [                 1:0] regs_bank
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned ERROR_COUNT_W = 16;
  localparam int unsigned EVENT_COUNT_W = 32;
  localparam int unsigned WORD_LSB = $clog2(DATA_W / 8);
  localparam int unsigned WORD_W = PF_ADDR_W - WORD_LSB;

  // Arrays sit on aligned blocks of words, so the index is the low word bits.
  localparam int unsigned CALO_BLOCK_W = WORD_W - CALO_INDEX_W;
  localparam int unsigned TRACK_BLOCK_W = WORD_W - TRACK_INDEX_W;
  localparam int unsigned WEIGHT_BLOCK_W = WORD_W - WEIGHT_INDEX_W;

  localparam logic [WORD_W-1:0] WORD_ID = PF_ADDR_ID[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_VERSION = PF_ADDR_VERSION[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_SIZE = PF_ADDR_SIZE[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CONTROL = PF_ADDR_CONTROL[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ALIGN_DELAY = PF_ADDR_ALIGN_DELAY[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_STATUS = PF_ADDR_STATUS[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CALO_MASK = PF_ADDR_CALO_MASK[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_TRACK_MASK = PF_ADDR_TRACK_MASK[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_QUALITY_MIN = PF_ADDR_QUALITY_MIN[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_PT_MIN = PF_ADDR_PT_MIN[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_VERTEX_PT_CAP = PF_ADDR_VERTEX_PT_CAP[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_VERTEX_MIN = PF_ADDR_VERTEX_MIN[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_DZ_MAX = PF_ADDR_DZ_MAX[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_DR2_LINK = PF_ADDR_DR2_LINK[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CALO_SCALE = PF_ADDR_CALO_SCALE[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_NEUTRAL_MIN = PF_ADDR_NEUTRAL_MIN[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_DR2_PUPPI = PF_ADDR_DR2_PUPPI[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_DR2_MIN = PF_ADDR_DR2_MIN[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_PUPPI_PT_CAP = PF_ADDR_PUPPI_PT_CAP[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ALPHA_OFFSET = PF_ADDR_ALPHA_OFFSET[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_PUPPI_MIN = PF_ADDR_PUPPI_MIN[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_FRAMING_STICKY = PF_ADDR_FRAMING_STICKY[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CRC_STICKY = PF_ADDR_CRC_STICKY[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ALIGN_STICKY = PF_ADDR_ALIGN_STICKY[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_UPSTREAM_STICKY =
      PF_ADDR_UPSTREAM_STICKY[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CROSSING_COUNT = PF_ADDR_CROSSING_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_EMPTY_COUNT = PF_ADDR_EMPTY_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ORBIT_ERROR_COUNT =
      PF_ADDR_ORBIT_ERROR_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_NO_VERTEX_COUNT =
      PF_ADDR_NO_VERTEX_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_OVERFLOW_COUNT = PF_ADDR_OVERFLOW_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_PILEUP_COUNT = PF_ADDR_PILEUP_COUNT[PF_ADDR_W-1:WORD_LSB];

  localparam logic [WORD_W-1:0] WORD_ETA_OFFSET = PF_ADDR_ETA_OFFSET[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CALO_FRAMING_COUNT =
      PF_ADDR_CALO_FRAMING_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CALO_ALIGN_COUNT =
      PF_ADDR_CALO_ALIGN_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CALO_UPSTREAM_COUNT =
      PF_ADDR_CALO_UPSTREAM_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_TRACK_FRAMING_COUNT =
      PF_ADDR_TRACK_FRAMING_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_TRACK_CRC_COUNT =
      PF_ADDR_TRACK_CRC_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_TRACK_ALIGN_COUNT =
      PF_ADDR_TRACK_ALIGN_COUNT[PF_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_WEIGHT = PF_ADDR_WEIGHT[PF_ADDR_W-1:WORD_LSB];

  localparam logic [CALO_BLOCK_W-1:0] BLOCK_ETA_OFFSET = WORD_ETA_OFFSET[WORD_W-1:CALO_INDEX_W];
  localparam logic [CALO_BLOCK_W-1:0] BLOCK_CALO_FRAMING_COUNT =
      WORD_CALO_FRAMING_COUNT[WORD_W-1:CALO_INDEX_W];
  localparam logic [CALO_BLOCK_W-1:0] BLOCK_CALO_ALIGN_COUNT =
      WORD_CALO_ALIGN_COUNT[WORD_W-1:CALO_INDEX_W];
  localparam logic [CALO_BLOCK_W-1:0] BLOCK_CALO_UPSTREAM_COUNT =
      WORD_CALO_UPSTREAM_COUNT[WORD_W-1:CALO_INDEX_W];
  localparam logic [TRACK_BLOCK_W-1:0] BLOCK_TRACK_FRAMING_COUNT =
      WORD_TRACK_FRAMING_COUNT[WORD_W-1:TRACK_INDEX_W];
  localparam logic [TRACK_BLOCK_W-1:0] BLOCK_TRACK_CRC_COUNT =
      WORD_TRACK_CRC_COUNT[WORD_W-1:TRACK_INDEX_W];
  localparam logic [TRACK_BLOCK_W-1:0] BLOCK_TRACK_ALIGN_COUNT =
      WORD_TRACK_ALIGN_COUNT[WORD_W-1:TRACK_INDEX_W];
  localparam logic [WEIGHT_BLOCK_W-1:0] BLOCK_WEIGHT = WORD_WEIGHT[WORD_W-1:WEIGHT_INDEX_W];

  // ---------------------------------------------------------------------------
  // Register layouts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DATA_W-13:0] reserved_high;
    logic [3:0]         tracks;
    logic [3:0]         reserved_calo;
    logic [3:0]         calo;
  } size_reg_t;

  typedef struct packed {
    logic [DATA_W-4:0] reserved;
    logic              apply_hold;
    logic              counter_clear;
    logic              resync;
  } control_reg_t;

  typedef struct packed {
    logic [DATA_W-5:0] reserved;
    logic              epoch;
    logic              marker_pending;
    logic              draining;
    logic              locked;
  } status_reg_t;

  typedef struct packed {
    logic id;
    logic version;
    logic size;
    logic control;
    logic align_delay;
    logic status;
    logic calo_mask;
    logic track_mask;
    logic quality_min;
    logic pt_min;
    logic vertex_pt_cap;
    logic vertex_min;
    logic dz_max;
    logic dr2_link;
    logic calo_scale;
    logic neutral_min;
    logic dr2_puppi;
    logic dr2_min;
    logic puppi_pt_cap;
    logic alpha_offset;
    logic puppi_min;
    logic eta_offset;
    logic framing_sticky;
    logic crc_sticky;
    logic align_sticky;
    logic upstream_sticky;
    logic crossing_count;
    logic empty_count;
    logic orbit_error_count;
    logic no_vertex_count;
    logic overflow_count;
    logic pileup_count;
    logic calo_framing_count;
    logic calo_align_count;
    logic calo_upstream_count;
    logic track_framing_count;
    logic track_crc_count;
    logic track_align_count;
    logic weight;
  } decode_t;

  typedef struct packed {
    logic vertex_min_zero;
    logic dr2_link_high;
    logic neutral_min_zero;
    logic dr2_puppi_high;
    logic dr2_min_zero;
    logic dr2_min_high;
    logic eta_offset_high;
    logic weight_high;
  } refusal_t;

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

  pjt_apb_port #(
      .ADDR_W(PF_ADDR_W)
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
      .regs_port_hold      (1'b0),
      .regs_port_cancel    (1'b0),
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
  // The pins are decoded in the first access cycle for the read value and
  // the error. The word registered by the port is decoded again for the
  // write, so no write enable depends on the address pins.
  logic     [  CALO_INDEX_W-1:0] bus_calo;
  logic     [ TRACK_INDEX_W-1:0] bus_track;
  logic     [WEIGHT_INDEX_W-1:0] bus_weight;
  decode_t                       bus_decode;
  decode_t                       write_decode;
  logic                          bus_read_only;
  refusal_t                      bus_refusal;

  assign bus_calo = bus_word[CALO_INDEX_W-1:0];
  assign bus_track = bus_word[TRACK_INDEX_W-1:0];
  assign bus_weight = bus_word[WEIGHT_INDEX_W-1:0];
  assign bus_decode = decode(bus_word);
  assign write_decode = write_commit ? decode(write_word) : '0;

  assign bus_read_only = bus_decode.id | bus_decode.version | bus_decode.size |
      bus_decode.status | bus_decode.crossing_count | bus_decode.empty_count |
      bus_decode.orbit_error_count | bus_decode.no_vertex_count | bus_decode.overflow_count |
      bus_decode.pileup_count | bus_decode.calo_framing_count | bus_decode.calo_align_count |
      bus_decode.calo_upstream_count | bus_decode.track_framing_count |
      bus_decode.track_crc_count | bus_decode.track_align_count;

  assign bus_error = ~(|bus_decode) | (apb_pwrite & bus_read_only) | (|bus_refusal);

  // ---------------------------------------------------------------------------
  // Refused values
  // ---------------------------------------------------------------------------
  // Range checks take the field after the byte strobes, and bits above the
  // field are ignored.
  pf_bank_t                  shadow;
  logic     [HIST_SUM_W-1:0] vertex_min_next;
  logic     [     DR2_W-1:0] dr2_link_next;
  logic     [  ENERGY_W-1:0] neutral_min_next;
  logic     [     DR2_W-1:0] dr2_puppi_next;
  logic     [     DR2_W-1:0] dr2_min_next;
  logic     [  PF_ETA_W-1:0] eta_offset_next;
  logic     [  WEIGHT_W-1:0] weight_next;

  assign vertex_min_next = (shadow.vertex_min & write_keep[HIST_SUM_W-1:0]) |
      write_bits[HIST_SUM_W-1:0];
  assign dr2_link_next = (shadow.dr2_link & write_keep[DR2_W-1:0]) | write_bits[DR2_W-1:0];
  assign neutral_min_next = (shadow.neutral_min & write_keep[ENERGY_W-1:0]) |
      write_bits[ENERGY_W-1:0];
  assign dr2_puppi_next = (shadow.dr2_puppi & write_keep[DR2_W-1:0]) | write_bits[DR2_W-1:0];
  assign dr2_min_next = (shadow.dr2_min & write_keep[DR2_W-1:0]) | write_bits[DR2_W-1:0];
  assign eta_offset_next = (shadow.eta_offset[bus_calo] & write_keep[PF_ETA_W-1:0]) |
      write_bits[PF_ETA_W-1:0];
  assign weight_next = (shadow.weight[bus_weight] & write_keep[WEIGHT_W-1:0]) |
      write_bits[WEIGHT_W-1:0];

  always_comb begin
    bus_refusal = '0;
    bus_refusal.vertex_min_zero = bus_decode.vertex_min && (vertex_min_next == '0);
    bus_refusal.dr2_link_high = bus_decode.dr2_link && (32'(dr2_link_next) > DR2_LIMIT_MAX);
    bus_refusal.neutral_min_zero = bus_decode.neutral_min && (neutral_min_next == '0);
    bus_refusal.dr2_puppi_high = bus_decode.dr2_puppi && (32'(dr2_puppi_next) > DR2_LIMIT_MAX);
    bus_refusal.dr2_min_zero = bus_decode.dr2_min && (dr2_min_next == '0);
    bus_refusal.dr2_min_high = bus_decode.dr2_min && (32'(dr2_min_next) > DR2_LIMIT_MAX);
    bus_refusal.eta_offset_high  =
        bus_decode.eta_offset && (32'(eta_offset_next) > PF_ETA_OFFSET_MAX);
    bus_refusal.weight_high = bus_decode.weight && (32'(weight_next) > WEIGHT_ONE);
    bus_refusal = apb_pwrite ? bus_refusal : '0;
  end

  // ---------------------------------------------------------------------------
  // Control and alignment delay
  // ---------------------------------------------------------------------------
  control_reg_t                        control_bits;
  control_reg_t                        control_keep;
  logic                                resync_q;
  logic                                counter_clear_q;
  logic                                apply_hold_q;
  logic         [PF_ALIGN_DELAY_W-1:0] align_delay_q;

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
      align_delay_q <= (align_delay_q & write_keep[PF_ALIGN_DELAY_W-1:0]) |
          write_bits[PF_ALIGN_DELAY_W-1:0];
    end
  end

  assign regs_input_resync      = resync_q;
  assign regs_input_apply_block = apply_hold_q;
  assign regs_input_align_delay = align_delay_q;

  // ---------------------------------------------------------------------------
  // Shadow registers and epoch banks
  // ---------------------------------------------------------------------------
  pf_bank_t [1:0] bank_q;

  pjt_pf_regs_shadow #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_shadow (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .regs_shadow_calo_mask_write    (write_decode.calo_mask),
      .regs_shadow_track_mask_write   (write_decode.track_mask),
      .regs_shadow_quality_min_write  (write_decode.quality_min),
      .regs_shadow_pt_min_write       (write_decode.pt_min),
      .regs_shadow_vertex_pt_cap_write(write_decode.vertex_pt_cap),
      .regs_shadow_vertex_min_write   (write_decode.vertex_min),
      .regs_shadow_dz_max_write       (write_decode.dz_max),
      .regs_shadow_dr2_link_write     (write_decode.dr2_link),
      .regs_shadow_calo_scale_write   (write_decode.calo_scale),
      .regs_shadow_neutral_min_write  (write_decode.neutral_min),
      .regs_shadow_dr2_puppi_write    (write_decode.dr2_puppi),
      .regs_shadow_dr2_min_write      (write_decode.dr2_min),
      .regs_shadow_puppi_pt_cap_write (write_decode.puppi_pt_cap),
      .regs_shadow_alpha_offset_write (write_decode.alpha_offset),
      .regs_shadow_puppi_min_write    (write_decode.puppi_min),
      .regs_shadow_eta_offset_write   (write_decode.eta_offset),
      .regs_shadow_weight_write       (write_decode.weight),
      .regs_shadow_index              (write_word[WEIGHT_INDEX_W-1:0]),
      .regs_shadow_keep               (write_keep),
      .regs_shadow_bits               (write_bits),
      .input_regs_apply               (input_regs_apply),
      .input_regs_apply_epoch         (input_regs_apply_epoch),
      .shadow_regs_shadow             (shadow),
      .shadow_regs_bank               (bank_q)
  );

  assign regs_bank = bank_q;

  // ---------------------------------------------------------------------------
  // Sticky clears
  // ---------------------------------------------------------------------------
  logic [ NUM_CALO-1:0] calo_clear_bits;
  logic [NUM_TRACK-1:0] track_clear_bits;
  logic [ NUM_CALO-1:0] calo_framing_sticky_clear;
  logic [ NUM_CALO-1:0] calo_align_sticky_clear;
  logic [ NUM_CALO-1:0] calo_upstream_sticky_clear;
  logic [NUM_TRACK-1:0] track_framing_sticky_clear;
  logic [NUM_TRACK-1:0] track_crc_sticky_clear;
  logic [NUM_TRACK-1:0] track_align_sticky_clear;
  logic [ NUM_CALO-1:0] calo_framing_sticky;
  logic [ NUM_CALO-1:0] calo_align_sticky;
  logic [ NUM_CALO-1:0] calo_upstream_sticky;
  logic [NUM_TRACK-1:0] track_framing_sticky;
  logic [NUM_TRACK-1:0] track_crc_sticky;
  logic [NUM_TRACK-1:0] track_align_sticky;

  assign calo_clear_bits = write_bits[NUM_CALO-1:0];
  assign track_clear_bits = write_bits[STICKY_TRACK_LSB+:NUM_TRACK];

  assign calo_framing_sticky_clear = {NUM_CALO{write_decode.framing_sticky}} & calo_clear_bits;
  assign calo_align_sticky_clear = {NUM_CALO{write_decode.align_sticky}} & calo_clear_bits;
  assign calo_upstream_sticky_clear = {NUM_CALO{write_decode.upstream_sticky}} & calo_clear_bits;
  assign track_framing_sticky_clear = {NUM_TRACK{write_decode.framing_sticky}} & track_clear_bits;
  assign track_crc_sticky_clear = {NUM_TRACK{write_decode.crc_sticky}} & track_clear_bits;
  assign track_align_sticky_clear = {NUM_TRACK{write_decode.align_sticky}} & track_clear_bits;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [NUM_CALO-1:0][ERROR_COUNT_W-1:0] calo_framing_count;
  logic [NUM_CALO-1:0][ERROR_COUNT_W-1:0] calo_align_count;
  logic [NUM_CALO-1:0][ERROR_COUNT_W-1:0] calo_upstream_count;
  logic [NUM_TRACK-1:0][ERROR_COUNT_W-1:0] track_framing_count;
  logic [NUM_TRACK-1:0][ERROR_COUNT_W-1:0] track_crc_count;
  logic [NUM_TRACK-1:0][ERROR_COUNT_W-1:0] track_align_count;
  logic [EVENT_COUNT_W-1:0] crossing_count;
  logic [EVENT_COUNT_W-1:0] empty_count;
  logic [ERROR_COUNT_W-1:0] orbit_error_count;
  logic [EVENT_COUNT_W-1:0] no_vertex_count;
  logic [EVENT_COUNT_W-1:0] overflow_count;
  logic [EVENT_COUNT_W-1:0] pileup_count;

  pjt_pf_regs_counters #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .regs_counters_clear(counter_clear_q),
      .regs_counters_calo_framing_clear(calo_framing_sticky_clear),
      .regs_counters_calo_align_clear(calo_align_sticky_clear),
      .regs_counters_calo_upstream_clear(calo_upstream_sticky_clear),
      .regs_counters_track_framing_clear(track_framing_sticky_clear),
      .regs_counters_track_crc_clear(track_crc_sticky_clear),
      .regs_counters_track_align_clear(track_align_sticky_clear),
      .input_regs_orbit_error(input_regs_orbit_error),
      .input_regs_calo_framing_error(input_regs_calo_framing_error),
      .input_regs_calo_align_error(input_regs_calo_align_error),
      .input_regs_calo_upstream_empty(input_regs_calo_upstream_empty),
      .input_regs_track_framing_error(input_regs_track_framing_error),
      .input_regs_track_crc_error(input_regs_track_crc_error),
      .input_regs_track_align_error(input_regs_track_align_error),
      .out_regs_frame(out_regs_frame),
      .out_regs_empty(out_regs_empty),
      .out_regs_no_vertex(out_regs_no_vertex),
      .out_regs_overflow(out_regs_overflow),
      .out_regs_pileup_count(out_regs_pileup_count),
      .counters_regs_calo_framing_sticky(calo_framing_sticky),
      .counters_regs_calo_align_sticky(calo_align_sticky),
      .counters_regs_calo_upstream_sticky(calo_upstream_sticky),
      .counters_regs_track_framing_sticky(track_framing_sticky),
      .counters_regs_track_crc_sticky(track_crc_sticky),
      .counters_regs_track_align_sticky(track_align_sticky),
      .counters_regs_calo_framing_count(calo_framing_count),
      .counters_regs_calo_align_count(calo_align_count),
      .counters_regs_calo_upstream_count(calo_upstream_count),
      .counters_regs_track_framing_count(track_framing_count),
      .counters_regs_track_crc_count(track_crc_count),
      .counters_regs_track_align_count(track_align_count),
      .counters_regs_crossing_count(crossing_count),
      .counters_regs_empty_count(empty_count),
      .counters_regs_orbit_error_count(orbit_error_count),
      .counters_regs_no_vertex_count(no_vertex_count),
      .counters_regs_overflow_count(overflow_count),
      .counters_regs_pileup_count(pileup_count)
  );

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  size_reg_t                                       size_read;
  status_reg_t                                     status_read;
  control_reg_t                                    control_read;
  logic         [   DATA_W-1:0]                    framing_sticky_read;
  logic         [   DATA_W-1:0]                    crc_sticky_read;
  logic         [   DATA_W-1:0]                    align_sticky_read;
  logic         [   DATA_W-1:0]                    upstream_sticky_read;
  logic         [ CALO_MAX-1:0][ERROR_COUNT_W-1:0] calo_framing_count_read;
  logic         [ CALO_MAX-1:0][ERROR_COUNT_W-1:0] calo_align_count_read;
  logic         [ CALO_MAX-1:0][ERROR_COUNT_W-1:0] calo_upstream_count_read;
  logic         [TRACK_MAX-1:0][ERROR_COUNT_W-1:0] track_framing_count_read;
  logic         [TRACK_MAX-1:0][ERROR_COUNT_W-1:0] track_crc_count_read;
  logic         [TRACK_MAX-1:0][ERROR_COUNT_W-1:0] track_align_count_read;

  // Per-input arrays are padded with zeros to the largest size, so that no
  // index leaves them. The decode already answers PSLVERR for the padding.
  assign calo_framing_count_read = (CALO_MAX * ERROR_COUNT_W)'(calo_framing_count);
  assign calo_align_count_read = (CALO_MAX * ERROR_COUNT_W)'(calo_align_count);
  assign calo_upstream_count_read = (CALO_MAX * ERROR_COUNT_W)'(calo_upstream_count);
  assign track_framing_count_read = (TRACK_MAX * ERROR_COUNT_W)'(track_framing_count);
  assign track_crc_count_read = (TRACK_MAX * ERROR_COUNT_W)'(track_crc_count);
  assign track_align_count_read = (TRACK_MAX * ERROR_COUNT_W)'(track_align_count);

  assign framing_sticky_read = sticky_word(
      CALO_MAX'(calo_framing_sticky), TRACK_MAX'(track_framing_sticky)
  );
  assign crc_sticky_read = sticky_word('0, TRACK_MAX'(track_crc_sticky));
  assign align_sticky_read = sticky_word(
      CALO_MAX'(calo_align_sticky), TRACK_MAX'(track_align_sticky)
  );
  assign upstream_sticky_read = sticky_word(CALO_MAX'(calo_upstream_sticky), '0);

  always_comb begin
    size_read                  = '0;
    size_read.calo             = 4'(NUM_CALO);
    size_read.tracks           = 4'(NUM_TRACK);

    status_read                = '0;
    status_read.locked         = input_regs_status.locked;
    status_read.draining       = input_regs_status.draining;
    status_read.marker_pending = input_regs_status.marker_pending;
    status_read.epoch          = input_regs_status.epoch;

    control_read               = '0;
    control_read.apply_hold    = apply_hold_q;
  end

  always_comb begin
    read_value = '0;
    read_value |= select(bus_decode.id, PF_BLOCK_ID);
    read_value |= select(bus_decode.version, PF_BLOCK_VERSION);
    read_value |= select(bus_decode.size, size_read);
    read_value |= select(bus_decode.control, control_read);
    read_value |= select(bus_decode.align_delay, DATA_W'(align_delay_q));
    read_value |= select(bus_decode.status, status_read);
    read_value |= select(bus_decode.calo_mask, DATA_W'(shadow.calo_mask));
    read_value |= select(bus_decode.track_mask, DATA_W'(shadow.track_mask));
    read_value |= select(bus_decode.quality_min, DATA_W'(shadow.quality_min));
    read_value |= select(bus_decode.pt_min, DATA_W'(shadow.pt_min));
    read_value |= select(bus_decode.vertex_pt_cap, DATA_W'(shadow.vertex_pt_cap));
    read_value |= select(bus_decode.vertex_min, DATA_W'(shadow.vertex_min));
    read_value |= select(bus_decode.dz_max, DATA_W'(shadow.dz_max));
    read_value |= select(bus_decode.dr2_link, DATA_W'(shadow.dr2_link));
    read_value |= select(bus_decode.calo_scale, DATA_W'(shadow.calo_scale));
    read_value |= select(bus_decode.neutral_min, DATA_W'(shadow.neutral_min));
    read_value |= select(bus_decode.dr2_puppi, DATA_W'(shadow.dr2_puppi));
    read_value |= select(bus_decode.dr2_min, DATA_W'(shadow.dr2_min));
    read_value |= select(bus_decode.puppi_pt_cap, DATA_W'(shadow.puppi_pt_cap));
    read_value |= select(bus_decode.alpha_offset, DATA_W'(shadow.alpha_offset));
    read_value |= select(bus_decode.puppi_min, DATA_W'(shadow.puppi_min));
    read_value |= select(bus_decode.eta_offset, DATA_W'(shadow.eta_offset[bus_calo]));
    read_value |= select(bus_decode.framing_sticky, framing_sticky_read);
    read_value |= select(bus_decode.crc_sticky, crc_sticky_read);
    read_value |= select(bus_decode.align_sticky, align_sticky_read);
    read_value |= select(bus_decode.upstream_sticky, upstream_sticky_read);
    read_value |= select(bus_decode.crossing_count, crossing_count);
    read_value |= select(bus_decode.empty_count, empty_count);
    read_value |= select(bus_decode.orbit_error_count, DATA_W'(orbit_error_count));
    read_value |= select(bus_decode.no_vertex_count, no_vertex_count);
    read_value |= select(bus_decode.overflow_count, overflow_count);
    read_value |= select(bus_decode.pileup_count, pileup_count);
    read_value |= select(bus_decode.calo_framing_count, DATA_W'(calo_framing_count_read[bus_calo]));
    read_value |= select(bus_decode.calo_align_count, DATA_W'(calo_align_count_read[bus_calo]));
    read_value |= select(
        bus_decode.calo_upstream_count, DATA_W'(calo_upstream_count_read[bus_calo])
    );
    read_value |= select(
        bus_decode.track_framing_count, DATA_W'(track_framing_count_read[bus_track])
    );
    read_value |= select(bus_decode.track_crc_count, DATA_W'(track_crc_count_read[bus_track]));
    read_value |= select(bus_decode.track_align_count, DATA_W'(track_align_count_read[bus_track]));
    read_value |= select(bus_decode.weight, DATA_W'(shadow.weight[bus_weight]));
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [DATA_W-1:0] select(input logic hit, input logic [DATA_W-1:0] value);
    return {DATA_W{hit}} & value;
  endfunction

  function automatic logic [DATA_W-1:0] sticky_word(input logic [CALO_MAX-1:0] calo,
                                                    input logic [TRACK_MAX-1:0] track);
    logic [DATA_W-1:0] word;
    word = DATA_W'(calo);
    word[STICKY_TRACK_LSB+:TRACK_MAX] = track;
    return word;
  endfunction

  // Per-input words exist for present inputs only.
  function automatic decode_t decode(input logic [WORD_W-1:0] word);
    decode_t hit;
    logic    calo_mapped;
    logic    track_mapped;
    calo_mapped = 32'(word[CALO_INDEX_W-1:0]) < NUM_CALO;
    track_mapped = 32'(word[TRACK_INDEX_W-1:0]) < NUM_TRACK;
    hit = '0;
    hit.id = word == WORD_ID;
    hit.version = word == WORD_VERSION;
    hit.size = word == WORD_SIZE;
    hit.control = word == WORD_CONTROL;
    hit.align_delay = word == WORD_ALIGN_DELAY;
    hit.status = word == WORD_STATUS;
    hit.calo_mask = word == WORD_CALO_MASK;
    hit.track_mask = word == WORD_TRACK_MASK;
    hit.quality_min = word == WORD_QUALITY_MIN;
    hit.pt_min = word == WORD_PT_MIN;
    hit.vertex_pt_cap = word == WORD_VERTEX_PT_CAP;
    hit.vertex_min = word == WORD_VERTEX_MIN;
    hit.dz_max = word == WORD_DZ_MAX;
    hit.dr2_link = word == WORD_DR2_LINK;
    hit.calo_scale = word == WORD_CALO_SCALE;
    hit.neutral_min = word == WORD_NEUTRAL_MIN;
    hit.dr2_puppi = word == WORD_DR2_PUPPI;
    hit.dr2_min = word == WORD_DR2_MIN;
    hit.puppi_pt_cap = word == WORD_PUPPI_PT_CAP;
    hit.alpha_offset = word == WORD_ALPHA_OFFSET;
    hit.puppi_min = word == WORD_PUPPI_MIN;
    hit.framing_sticky = word == WORD_FRAMING_STICKY;
    hit.crc_sticky = word == WORD_CRC_STICKY;
    hit.align_sticky = word == WORD_ALIGN_STICKY;
    hit.upstream_sticky = word == WORD_UPSTREAM_STICKY;
    hit.crossing_count = word == WORD_CROSSING_COUNT;
    hit.empty_count = word == WORD_EMPTY_COUNT;
    hit.orbit_error_count = word == WORD_ORBIT_ERROR_COUNT;
    hit.no_vertex_count = word == WORD_NO_VERTEX_COUNT;
    hit.overflow_count = word == WORD_OVERFLOW_COUNT;
    hit.pileup_count = word == WORD_PILEUP_COUNT;
    hit.eta_offset = (word[WORD_W-1:CALO_INDEX_W] == BLOCK_ETA_OFFSET) && calo_mapped;
    hit.calo_framing_count  =
        (word[WORD_W-1:CALO_INDEX_W] == BLOCK_CALO_FRAMING_COUNT) && calo_mapped;
    hit.calo_align_count = (word[WORD_W-1:CALO_INDEX_W] == BLOCK_CALO_ALIGN_COUNT) && calo_mapped;
    hit.calo_upstream_count =
        (word[WORD_W-1:CALO_INDEX_W] == BLOCK_CALO_UPSTREAM_COUNT) && calo_mapped;
    hit.track_framing_count =
        (word[WORD_W-1:TRACK_INDEX_W] == BLOCK_TRACK_FRAMING_COUNT) && track_mapped;
    hit.track_crc_count = (word[WORD_W-1:TRACK_INDEX_W] == BLOCK_TRACK_CRC_COUNT) && track_mapped;
    hit.track_align_count   =
        (word[WORD_W-1:TRACK_INDEX_W] == BLOCK_TRACK_ALIGN_COUNT) && track_mapped;
    hit.weight = word[WORD_W-1:WEIGHT_INDEX_W] == BLOCK_WEIGHT;
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // Unused bits
  // ---------------------------------------------------------------------------
  logic unused_bits;

  // Read-only registers never reach a write, so their write decode is dropped.
  assign unused_bits = ^{access_start, control_bits.reserved, control_keep.reserved,
      control_keep.resync, control_keep.counter_clear, write_keep[DATA_W-1:HIST_SUM_W],
      write_decode.id, write_decode.version, write_decode.size, write_decode.status, write_decode.crossing_count,
      write_decode.empty_count, write_decode.orbit_error_count, write_decode.no_vertex_count,
      write_decode.overflow_count, write_decode.pileup_count, write_decode.calo_framing_count,
      write_decode.calo_align_count, write_decode.calo_upstream_count,
      write_decode.track_framing_count, write_decode.track_crc_count,
      write_decode.track_align_count};

endmodule
