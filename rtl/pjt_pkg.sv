// =============================================================================
// pjt_pkg.sv : shared widths, records and frame formats
// =============================================================================
package pjt_pkg;

  // ---------------------------------------------------------------------------
  // Map geometry and link format
  // ---------------------------------------------------------------------------
  localparam int unsigned RINGS = 14;
  localparam int unsigned SECTORS = 18;
  localparam int unsigned MASK_W = 18;
  localparam int unsigned RING_W = 4;
  localparam int unsigned PHI_W = 5;
  localparam int unsigned LINK_W = 32;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned CHAN_W = 8;
  localparam int unsigned BC_W = 12;
  localparam int unsigned CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;
  localparam int unsigned BUFFER_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;

  // ---------------------------------------------------------------------------
  // Clustering arithmetic
  // ---------------------------------------------------------------------------
  localparam int unsigned ET_W = 9;
  localparam int unsigned SUM3_W = 13;
  localparam int unsigned SUM5_W = 14;
  localparam int unsigned JET_ET_W = SUM3_W;
  localparam int unsigned RING_SUM_W = 14;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned RECIP_W = 13;
  localparam int unsigned RECIP_FRAC = 12;
  localparam int unsigned THRESHOLD_W = 9;
  localparam int unsigned VETO_FRACTION_W = 8;
  localparam int unsigned VETO_SCALE_LOG2 = 6;
  localparam int unsigned JETS = 6;

  // ---------------------------------------------------------------------------
  // Tagger network
  // ---------------------------------------------------------------------------
  localparam int unsigned TAG_JETS = 4;
  localparam int unsigned PATCH_ROWS = 5;
  localparam int unsigned PATCH_COLS = 5;
  localparam int unsigned PATCH_CHANNELS = 2;
  localparam int unsigned KERNEL = 3;
  localparam int unsigned CONV_CHANNELS = 4;
  localparam int unsigned CONV_OUTPUTS = CONV_CHANNELS * KERNEL * KERNEL;
  localparam int unsigned DENSE_OUTPUTS = 4;
  localparam int unsigned CONV_WEIGHTS = CONV_CHANNELS * KERNEL * KERNEL * PATCH_CHANNELS;
  localparam int unsigned DENSE_WEIGHTS = DENSE_OUTPUTS * CONV_OUTPUTS;
  localparam int unsigned OUTPUT_WEIGHTS = DENSE_OUTPUTS;
  localparam int unsigned WEIGHTS = CONV_WEIGHTS + DENSE_WEIGHTS + OUTPUT_WEIGHTS;
  localparam int unsigned BIASES = CONV_CHANNELS + DENSE_OUTPUTS + 1;
  localparam int unsigned MACS = 256;
  localparam int unsigned MAC_COUNT_W = 9;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned ACT_W = 8;
  localparam int unsigned ACC_W = 24;
  localparam int unsigned BIAS_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SCORE_W = 8;

  // ---------------------------------------------------------------------------
  // Timing
  // ---------------------------------------------------------------------------
  localparam int unsigned DELAY_W = 6;
  localparam int unsigned FRAME_BEATS = 7;
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned LATENCY_CLUSTER = 23;
  localparam int unsigned LATENCY_TAG = 47;
  localparam int unsigned HEADER_DELAY_CLUSTER = 14;
  localparam int unsigned HEADER_DELAY_TAG = 38;
  localparam int unsigned DRAIN_CLOCKS = 64;
  localparam int unsigned OUT_ENTRIES = 4;

  // ---------------------------------------------------------------------------
  // Ring stream
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CHAN_W-1:0] hcal;
    logic [CHAN_W-1:0] ecal;
  } region_t;

  typedef struct packed {
    logic [BC_W-1:0] bc;
    logic            orbit_start;
    logic            epoch;
  } xing_t;

  typedef struct packed {
    logic              valid;
    logic              first;
    logic              last;
    logic [RING_W-1:0] ring;
    xing_t             xing;
  } ring_ctl_t;

  // ---------------------------------------------------------------------------
  // Jet records
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic [RING_W-1:0]   eta;
    logic [PHI_W-1:0]    phi;
    logic [JET_ET_W-1:0] et;
  } jet_t;

  typedef struct packed {
    xing_t           xing;
    jet_t [JETS-1:0] jet;
  } top_t;

  // ---------------------------------------------------------------------------
  // Link verdict
  // ---------------------------------------------------------------------------
  typedef struct packed {
    xing_t             xing;
    logic              empty;
    logic [MASK_W-1:0] bad_mask;
    logic [MASK_W-1:0] link_mask;
  } verdict_t;

  typedef struct packed {
    logic locked;
    logic draining;
    logic marker_pending;
    logic epoch;
  } timer_status_t;

  // ---------------------------------------------------------------------------
  // Configuration banks
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [MASK_W-1:0]          link_mask;
    logic [THRESHOLD_W-1:0]     seed_threshold;
    logic [VETO_FRACTION_W-1:0] veto_fraction;
  } cfg_bank_t;

  typedef struct packed {
    logic [SHIFT_W-1:0]                   shift_conv;
    logic [SHIFT_W-1:0]                   shift_dense;
    logic [SHIFT_W-1:0]                   shift_output;
    logic [CONV_CHANNELS-1:0][BIAS_W-1:0] bias_conv;
    logic [DENSE_OUTPUTS-1:0][BIAS_W-1:0] bias_dense;
    logic [BIAS_W-1:0]                    bias_output;
  } tag_bank_t;

  // ---------------------------------------------------------------------------
  // Output frame beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [8:0]        reserved;
    logic [2:0]        jet_count;
    logic [MASK_W-1:0] link_mask;
    logic [MASK_W-1:0] bad_mask;
    logic              epoch;
    logic              tag_build;
    logic              orbit_start;
    logic              empty;
    logic [BC_W-1:0]   bc;
  } header_beat_t;

  typedef struct packed {
    logic [31:0]         reserved;
    logic [SCORE_W-1:0]  score;
    logic                veto;
    logic [JET_ET_W-1:0] et;
    logic [PHI_W-1:0]    phi;
    logic [RING_W-1:0]   eta;
    logic                valid;
  } jet_beat_t;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam logic [DATA_W-1:0] BLOCK_ID = 32'h504A_5450;
  localparam logic [DATA_W-1:0] BLOCK_VERSION = 32'h0001_0001;

  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_BUILD = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_CONTROL = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_ALIGN_DELAY = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_LINK_MASK = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_SEED_THRESHOLD = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_VETO_FRACTION = 12'h028;
  localparam logic [ADDR_W-1:0] ADDR_TAG_SHIFT = 12'h02C;
  localparam logic [ADDR_W-1:0] ADDR_CRC_STICKY = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_ALIGN_STICKY = 12'h034;
  localparam logic [ADDR_W-1:0] ADDR_INCOMPLETE_STICKY = 12'h038;
  localparam logic [ADDR_W-1:0] ADDR_CROSSING_COUNT = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_EMPTY_COUNT = 12'h044;
  localparam logic [ADDR_W-1:0] ADDR_ORBIT_ERROR_COUNT = 12'h048;
  localparam logic [ADDR_W-1:0] ADDR_MAC_OP_COUNT = 12'h04C;
  localparam logic [ADDR_W-1:0] ADDR_CRC_COUNT = 12'h100;
  localparam logic [ADDR_W-1:0] ADDR_ALIGN_COUNT = 12'h180;
  localparam logic [ADDR_W-1:0] ADDR_INCOMPLETE_COUNT = 12'h200;
  localparam logic [ADDR_W-1:0] ADDR_TAG_BIAS = 12'h300;
  localparam logic [ADDR_W-1:0] ADDR_TAG_WEIGHT = 12'h400;

  localparam logic [THRESHOLD_W-1:0] SEED_THRESHOLD_RESET = 9'd16;
  localparam logic [VETO_FRACTION_W-1:0] VETO_FRACTION_RESET = 8'd64;

endpackage
