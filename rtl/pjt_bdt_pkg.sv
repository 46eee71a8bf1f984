// =============================================================================
// pjt_bdt_pkg.sv : trigger classifier widths, records and register map
// =============================================================================
package pjt_bdt_pkg;

  import pjt_pkg::BC_W;
  import pjt_pkg::JET_ET_W;
  import pjt_pkg::PHI_W;
  import pjt_pkg::RING_W;
  import pjt_pkg::SCORE_W;
  import pjt_pkg::xing_t;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned INPUTS_MAX = 8;
  localparam int unsigned INPUT_W = 3;
  localparam int unsigned ENGINES_MAX = 8;
  localparam int unsigned ENGINE_W = 3;
  localparam int unsigned IN_BEAT_W = 64;
  localparam int unsigned IN_JETS = 6;
  localparam int unsigned IN_JET_W = 32;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_INDEX_W = 2;
  localparam int unsigned ALIGN_DELAY_W = 8;
  localparam int unsigned CROSSING_CLOCKS = 14;

  // ---------------------------------------------------------------------------
  // Merge and sums
  // ---------------------------------------------------------------------------
  localparam int unsigned ETA_W = 7;
  localparam int unsigned ETA_OFFSET_MAX = 114;
  localparam int unsigned TOP_JETS = 4;
  localparam int unsigned HT_W = 19;
  localparam int unsigned JET_COUNT_W = 6;
  localparam int unsigned TRIG_W = 12;
  localparam int unsigned TRIG_PRODUCT_W = JET_ET_W + TRIG_W;
  localparam int unsigned MHT_SUM_W = 31;
  localparam int unsigned MHT_SHIFT = 11;
  localparam int unsigned SECTOR_COUNT = 18;

  // Sector-centre COS and SIN, 2047 full scale, phi 0 to 17
  localparam logic signed [TRIG_W-1:0] COS_TABLE[SECTOR_COUNT] = '{
      12'sd2016, 12'sd1773, 12'sd1316, 12'sd700, 12'sd0, -12'sd700,
      -12'sd1316, -12'sd1773, -12'sd2016, -12'sd2016, -12'sd1773, -12'sd1316,
      -12'sd700, 12'sd0, 12'sd700, 12'sd1316, 12'sd1773, 12'sd2016
  };
  localparam logic signed [TRIG_W-1:0] SIN_TABLE[SECTOR_COUNT] = '{
      12'sd355, 12'sd1023, 12'sd1568, 12'sd1924, 12'sd2047, 12'sd1924,
      12'sd1568, 12'sd1023, 12'sd355, -12'sd355, -12'sd1024, -12'sd1568,
      -12'sd1924, -12'sd2047, -12'sd1924, -12'sd1568, -12'sd1024, -12'sd355
  };

  // ---------------------------------------------------------------------------
  // Features
  // ---------------------------------------------------------------------------
  localparam int unsigned FEATURES = 32;
  localparam int unsigned FEATURE_W = 16;
  localparam int unsigned FEATURE_INDEX_W = 5;
  localparam int unsigned MASS_W = 16;
  localparam int unsigned MASS_ETA_ROWS = 32;
  localparam int unsigned MASS_PHI_COLS = 10;
  localparam int unsigned MASS_SHIFT_W = 5;
  localparam int unsigned PAIR_PRODUCT_W = 2 * JET_ET_W;
  localparam int unsigned MASS_PRODUCT_W = PAIR_PRODUCT_W + MASS_W;

  localparam int unsigned F_ET = 0;
  localparam int unsigned F_ETA = 4;
  localparam int unsigned F_PHI = 8;
  localparam int unsigned F_SCORE = 12;
  localparam int unsigned F_VETO = 16;
  localparam int unsigned F_HT = 20;
  localparam int unsigned F_MHT = 21;
  localparam int unsigned F_NJET = 22;
  localparam int unsigned F_NVETO = 23;
  localparam int unsigned F_DETA = 24;
  localparam int unsigned F_DPHI = 27;
  localparam int unsigned F_MASS = 30;

  // ---------------------------------------------------------------------------
  // Trees
  // ---------------------------------------------------------------------------
  localparam int unsigned LEVELS = 4;
  localparam int unsigned NODES = 15;
  localparam int unsigned LEAVES = 16;
  localparam int unsigned ROWS = 14;
  localparam int unsigned ROW_W = 4;
  localparam int unsigned PATH_W = LEVELS;
  localparam int unsigned NODE_THRESHOLD_W = 16;
  localparam int unsigned NODE_W = FEATURE_INDEX_W + NODE_THRESHOLD_W;
  localparam int unsigned LEAF_W = 16;
  localparam int unsigned TREE_COUNT_W = 7;
  localparam int unsigned ENGINE_SUM_W = 20;
  localparam int unsigned BDT_BIAS_W = 22;
  localparam int unsigned BDT_SCORE_W = 24;
  localparam int unsigned DECISIONS = 4;

  // Table select of a tree table access: levels 0 to 3, then the leaves
  localparam int unsigned TABLE_SEL_W = 3;
  localparam logic [TABLE_SEL_W-1:0] TABLE_LEAF = 3'd4;

  // ---------------------------------------------------------------------------
  // Pipeline timing, in cycles after the crossing start s(b)
  // ---------------------------------------------------------------------------
  // Beat k of the inputs is read in s(b) + k and leaves the read register in
  // s(b) + k + 1. The verdict follows the check in s(b) + 7.
  localparam int unsigned BEAT_FIRST_CYCLE = 2;
  localparam int unsigned VERDICT_CYCLE = 8;
  localparam int unsigned FEATURE_CLOCKS = 4;
  localparam int unsigned TREE_CLOCKS = 23;
  localparam int unsigned OUT_CLOCKS = 2;
  localparam int unsigned LAST_BEAT_CYCLE = 4;

  function automatic int unsigned sort_clocks(int unsigned inputs);
    if (inputs <= 2) return 1;
    if (inputs <= 4) return 2;
    return 6;
  endfunction

  function automatic int unsigned merge_cycle(int unsigned inputs);
    return (inputs <= 4) ? 13 : 15;
  endfunction

  function automatic int unsigned score_levels(int unsigned engines);
    return $clog2(engines + 1);
  endfunction

  // Cycle of the feature vector, of the engine sums and of the decision beat
  function automatic int unsigned feature_cycle(int unsigned inputs);
    return merge_cycle(inputs) + FEATURE_CLOCKS;
  endfunction

  function automatic int unsigned engine_cycle(int unsigned inputs);
    return feature_cycle(inputs) + TREE_CLOCKS;
  endfunction

  function automatic int unsigned beat_cycle(int unsigned inputs, int unsigned engines);
    return engine_cycle(inputs) + score_levels(engines) + OUT_CLOCKS;
  endfunction

  // From the last beat of the latest input, at s(b) + 4, to the decision beat
  function automatic int unsigned bdt_latency(int unsigned inputs, int unsigned engines);
    return beat_cycle(inputs, engines) - LAST_BEAT_CYCLE;
  endfunction

  // ---------------------------------------------------------------------------
  // Jet records
  // ---------------------------------------------------------------------------
  // A jet as it stands in bits [31:0] of a jet beat
  typedef struct packed {
    logic [SCORE_W-1:0]  score;
    logic                veto;
    logic [JET_ET_W-1:0] et;
    logic [PHI_W-1:0]    phi;
    logic [RING_W-1:0]   eta;
    logic                valid;
  } in_jet_t;

  // A jet in global coordinates with its input
  typedef struct packed {
    logic                valid;
    logic [JET_ET_W-1:0] et;
    logic [ETA_W-1:0]    eta;
    logic [PHI_W-1:0]    phi;
    logic [INPUT_W-1:0]  source;
    logic                veto;
    logic [SCORE_W-1:0]  score;
  } global_jet_t;

  // Sort key, highest first: validity, ET, then lower eta, phi and input
  localparam int unsigned SORT_KEY_W = 1 + JET_ET_W + ETA_W + PHI_W + INPUT_W;

  typedef struct packed {
    logic [HT_W-1:0]             ht;
    logic [JET_COUNT_W-1:0]      njet;
    logic [JET_COUNT_W-1:0]      nveto;
    logic signed [MHT_SUM_W-1:0] mht_x;
    logic signed [MHT_SUM_W-1:0] mht_y;
  } jet_sums_t;

  // ---------------------------------------------------------------------------
  // Input verdict
  // ---------------------------------------------------------------------------
  typedef struct packed {
    xing_t                 xing;
    logic                  empty;
    logic [INPUTS_MAX-1:0] bad_mask;
    logic [INPUTS_MAX-1:0] input_mask;
  } bdt_verdict_t;

  // ---------------------------------------------------------------------------
  // Configuration bank, one per epoch
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [INPUTS_MAX-1:0]                         input_mask;
    logic [INPUTS_MAX-1:0][ETA_W-1:0]              eta_offset;
    logic [JET_ET_W-1:0]                           ht_threshold;
    logic [MASS_SHIFT_W-1:0]                       mass_shift;
    logic signed [BDT_BIAS_W-1:0]                  bias;
    logic [DECISIONS-1:0][BDT_SCORE_W-1:0]         threshold;
    logic                                          enable;
  } bdt_bank_t;

  // ---------------------------------------------------------------------------
  // Tree table access from the register file
  // ---------------------------------------------------------------------------
  // Node j of level L is entry row x 2^L + j of that level's table, and leaf l
  // is entry row x 16 + l of the leaf table.
  typedef struct packed {
    logic                   write;
    logic                   read;
    logic [ENGINE_W-1:0]    engine;
    logic [TABLE_SEL_W-1:0] table_sel;
    logic [ROW_W-1:0]       row;
    logic [PATH_W-1:0]      index;
    logic [NODE_W-1:0]      data;
  } table_req_t;

  // ---------------------------------------------------------------------------
  // Decision beat
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]                   reserved;
    logic signed [BDT_SCORE_W-1:0] score;
    logic [DECISIONS-1:0]         decision;
    logic [INPUTS_MAX-1:0]        input_mask;
    logic [INPUTS_MAX-1:0]        bad_mask;
    logic                         epoch;
    logic                         orbit_start;
    logic                         disabled;
    logic                         empty;
    logic [BC_W-1:0]              bc;
  } decision_beat_t;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned BDT_ADDR_W = 16;
  localparam logic [31:0] BDT_BLOCK_ID = 32'h504A_4254;
  localparam logic [31:0] BDT_BLOCK_VERSION = 32'h0001_0002;

  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_ID = 16'h0000;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_VERSION = 16'h0004;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_SIZE = 16'h0008;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_CONTROL = 16'h0010;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_ALIGN_DELAY = 16'h0014;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_STATUS = 16'h0018;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_TREE_COUNT = 16'h001C;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_INPUT_MASK = 16'h0020;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_HT_THRESHOLD = 16'h0024;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_MASS_SHIFT = 16'h0028;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_ENABLE = 16'h002C;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_BIAS = 16'h0030;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_THRESHOLD = 16'h0040;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_ETA_OFFSET = 16'h0060;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_FRAMING_STICKY = 16'h0080;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_ALIGN_STICKY = 16'h0084;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_UPSTREAM_STICKY = 16'h0088;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_CROSSING_COUNT = 16'h00A0;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_EMPTY_COUNT = 16'h00A4;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_ORBIT_ERROR_COUNT = 16'h00A8;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_DECISION_COUNT = 16'h00B0;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_FRAMING_COUNT = 16'h0100;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_ALIGN_COUNT = 16'h0120;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_UPSTREAM_COUNT = 16'h0140;
  localparam logic [BDT_ADDR_W-1:0] BDT_ADDR_TREE = 16'h4000;

  // A tree takes 32 words: nodes in words 0 to 14, leaves in words 16 to 31.
  // Engine e holds trees 14e to 14e + 13 on a block of 2 KiB.
  localparam int unsigned TREE_BYTES_LOG2 = 7;
  localparam int unsigned ENGINE_BYTES_LOG2 = 11;
  localparam int unsigned TREE_LEAF_WORD = 16;

endpackage
