// =============================================================================
// pjt_tag_pkg.sv : tagger schedule constants and records
// =============================================================================
package pjt_tag_pkg;
  import pjt_pkg::*;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  localparam int unsigned PERIOD_SLOTS = RINGS;
  localparam int unsigned PERIOD_SLOT_W = 4;
  localparam int unsigned TAP_W = 2;
  localparam int unsigned JET_INDEX_W = 2;

  // ---------------------------------------------------------------------------
  // MAC array layout
  // ---------------------------------------------------------------------------
  localparam int unsigned CONV_POSITIONS = KERNEL * KERNEL;
  localparam int unsigned CONV_LANES = CONV_POSITIONS * KERNEL * PATCH_CHANNELS;
  localparam int unsigned CONV_MACS = CONV_CHANNELS * CONV_LANES;
  localparam int unsigned CONV_TAP_WEIGHTS = CONV_CHANNELS * KERNEL * PATCH_CHANNELS;
  localparam int unsigned CONV_PARTIALS = KERNEL * PATCH_CHANNELS;
  localparam int unsigned BLOCK_DENSE_TAPS = 2;
  localparam int unsigned BLOCK_DENSE_LANES = CONV_OUTPUTS / BLOCK_DENSE_TAPS;
  localparam int unsigned BLOCK_DENSE_HALF = BLOCK_DENSE_LANES / 2;
  localparam int unsigned SIDE_MACS = DENSE_OUTPUTS * CONV_POSITIONS;
  localparam int unsigned SIDE_BASE = CONV_MACS;
  localparam int unsigned OUTPUT_BASE = CONV_MACS + SIDE_MACS;
  localparam int unsigned HELD_ACTS = CONV_OUTPUTS - CONV_POSITIONS;
  localparam int unsigned DENSE_TAPS = CONV_CHANNELS;

  // Every MAC keeps its own 24-bit accumulator, as the block is specified,
  // although its four taps never leave 18 signed bits.
  localparam int unsigned PARTIAL_W = ACC_W;
  localparam int unsigned SUM_W = ACC_W + 1;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PATCH_FROM_MAP    = 2'd0,
    PATCH_FROM_FIRST  = 2'd1,
    PATCH_FROM_SECOND = 2'd2
  } patch_source_e;

  typedef logic [PATCH_CHANNELS-1:0][PATCH_ROWS-1:0][PATCH_COLS-1:0][ACT_W-1:0] patch_t;

  typedef struct packed {
    logic                   valid;
    logic                   epoch;
    logic                   present;
    logic [JET_INDEX_W-1:0] jet;
    logic [TAP_W-1:0]       tap;
    logic                   last;
  } op_tag_t;

  // ---------------------------------------------------------------------------
  // Index helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned conv_mac(int unsigned o, int unsigned y, int unsigned x,
                                           int unsigned ky, int unsigned c);
    return (((o * KERNEL + y) * KERNEL + x) * KERNEL + ky) * PATCH_CHANNELS + c;
  endfunction

  function automatic int unsigned conv_lane(int unsigned y, int unsigned x, int unsigned ky,
                                            int unsigned c);
    return ((y * KERNEL + x) * KERNEL + ky) * PATCH_CHANNELS + c;
  endfunction

  function automatic int unsigned conv_weight_index(int unsigned o, int unsigned ky,
                                                    int unsigned kx, int unsigned c);
    return ((o * KERNEL + ky) * KERNEL + kx) * PATCH_CHANNELS + c;
  endfunction

  // The dense layer of the block runs on the lanes with c = 0 and ky < 2.
  function automatic bit block_dense_member(int unsigned ky, int unsigned c);
    return (c == 0) && (ky < BLOCK_DENSE_TAPS);
  endfunction

  function automatic int unsigned block_dense_lane(int unsigned y, int unsigned x, int unsigned ky);
    return (y * KERNEL + x) * BLOCK_DENSE_TAPS + ky;
  endfunction

endpackage
