// =============================================================================
// pjt_pf_pkg.sv : correlator widths, records, timing and register map
// =============================================================================
package pjt_pf_pkg;

  import pjt_pkg::BC_W;
  import pjt_pkg::JET_ET_W;
  import pjt_pkg::xing_t;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CALO_MAX = 4;
  localparam int unsigned CALO_INDEX_W = 2;
  localparam int unsigned TRACK_MAX = 4;
  localparam int unsigned TRACK_INDEX_W = 2;
  localparam int unsigned PF_BEAT_W = 64;
  localparam int unsigned CALO_JETS = 6;
  localparam int unsigned CLUSTER_MAX = CALO_JETS * CALO_MAX;
  localparam int unsigned CLUSTER_INDEX_W = 5;
  localparam int unsigned LINK_TRACKS = 12;
  localparam int unsigned TRACK_SLOT_INDEX_W = 4;
  localparam int unsigned TRACK_FRAME_BEATS = LINK_TRACKS + 2;
  localparam int unsigned PF_SLOTS = 4;
  localparam int unsigned PF_SLOT_W = 2;
  localparam int unsigned PF_ALIGN_DELAY_W = 8;
  localparam int unsigned PF_CROSSING_CLOCKS = 14;
  localparam int unsigned FINISH_GROUP = 4;

  // ---------------------------------------------------------------------------
  // Track and cluster fields
  // ---------------------------------------------------------------------------
  localparam int unsigned PT_W = JET_ET_W;
  localparam int unsigned ETA_FINE_W = 10;
  localparam int unsigned PHI_FINE_W = 8;
  localparam int unsigned Z0_W = 10;
  localparam int unsigned QUALITY_W = 3;
  localparam int unsigned PF_ETA_W = 7;
  localparam int unsigned PF_ETA_OFFSET_MAX = 114;
  localparam int unsigned PHI_FINE_PERIOD = 144;
  localparam int unsigned FINE_SHIFT = 3;
  localparam int unsigned FINE_CENTRE = 4;

  // Track beat types in bits [63:62]
  localparam int unsigned BEAT_TYPE_LSB = 62;
  localparam int unsigned BEAT_TYPE_W = 2;
  localparam logic [BEAT_TYPE_W-1:0] BEAT_HEADER = 2'b01;
  localparam logic [BEAT_TYPE_W-1:0] BEAT_TRACK = 2'b10;
  localparam logic [BEAT_TYPE_W-1:0] BEAT_TRAILER = 2'b11;

  // A track as it stands in bits [45:0] of a track beat
  typedef struct packed {
    logic [QUALITY_W-1:0]  quality;
    logic                  charge;
    logic [Z0_W-1:0]       z0;
    logic [PHI_FINE_W-1:0] phi;
    logic [ETA_FINE_W-1:0] eta;
    logic [PT_W-1:0]       pt;
    logic                  valid;
  } in_track_t;

  localparam int unsigned IN_TRACK_W = $bits(in_track_t);

  // A track after the cuts; present is clear for every absent track
  typedef struct packed {
    logic                  present;
    logic [PT_W-1:0]       pt;
    logic [PT_W-1:0]       vertex_pt;
    logic [ETA_FINE_W-1:0] eta;
    logic [PHI_FINE_W-1:0] phi;
    logic [Z0_W-1:0]       z0;
    logic                  charge;
  } pf_track_t;

  // A cluster in the fine grid; present is clear for every absent cluster
  typedef struct packed {
    logic                  present;
    logic [ETA_FINE_W-1:0] eta;
    logic [PHI_FINE_W-1:0] phi;
    logic [JET_ET_W-1:0]   et;
  } pf_cluster_t;

  // Track stream control: one entry per clock, track k of every link
  typedef struct packed {
    logic                          valid;
    logic                          first;
    logic                          last;
    logic [TRACK_SLOT_INDEX_W-1:0] index;
    xing_t                         xing;
  } stream_ctl_t;

  // ---------------------------------------------------------------------------
  // Vertex, link and PUPPI arithmetic
  // ---------------------------------------------------------------------------
  localparam int unsigned VERTEX_BINS = 32;
  localparam int unsigned VERTEX_BIN_W = 5;
  localparam int unsigned VERTEX_BIN_SHIFT = 5;
  localparam int unsigned HIST_W = 20;
  localparam int unsigned HIST_SUM_W = 22;
  localparam int unsigned DZ_W = 10;
  localparam int unsigned DELTA_MAX = 16;
  localparam int unsigned DELTA_W = 5;
  localparam int unsigned DR2_W = 10;
  localparam int unsigned DR2_LIMIT_MAX = 255;
  localparam int unsigned RECIP_ENTRIES = 256;
  localparam int unsigned RECIP_INDEX_W = 8;
  localparam int unsigned PF_RECIP_W = 13;
  localparam int unsigned PUPPI_PT_W = 8;
  localparam int unsigned PUPPI_SQUARE_W = 2 * PUPPI_PT_W;
  localparam int unsigned PUPPI_TERM_W = PUPPI_SQUARE_W + PF_RECIP_W - 1;
  localparam int unsigned PUPPI_SUM_W = 32;
  localparam int unsigned TRACK_SUM_W = 14;
  localparam int unsigned CALO_SCALE_W = 8;
  localparam int unsigned CALO_SCALE_SHIFT = 7;
  localparam int unsigned ENERGY_W = 14;
  localparam int unsigned ALPHA_W = 9;
  localparam int unsigned WEIGHT_ENTRIES = 64;
  localparam int unsigned WEIGHT_INDEX_W = 6;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned WEIGHT_ONE = 256;
  localparam int unsigned WEIGHT_SHIFT = 8;

  // ---------------------------------------------------------------------------
  // Candidates, sums and output frame
  // ---------------------------------------------------------------------------
  localparam int unsigned TOP_CANDIDATES = 13;
  localparam int unsigned CAND_PT_W = ENERGY_W;
  localparam int unsigned CAND_INDEX_W = 7;
  localparam int unsigned NEUTRAL_INDEX_BASE = LINK_TRACKS * TRACK_MAX;
  localparam int unsigned PF_HT_W = 20;
  localparam int unsigned CHARGED_COUNT_W = 6;
  localparam int unsigned NEUTRAL_COUNT_W = 5;
  localparam int unsigned PILEUP_COUNT_W = 6;

  // A candidate as it stands in a candidate beat; absent candidates are zero.
  // A charged candidate carries z0 in z0_weight, a neutral one its weight.
  typedef struct packed {
    logic [5:0]                 reserved;
    logic [CAND_INDEX_W-1:0]    index;
    logic [CLUSTER_INDEX_W-1:0] cluster;
    logic                       charge;
    logic [Z0_W-1:0]            z0_weight;
    logic [PHI_FINE_W-1:0]      phi;
    logic [ETA_FINE_W-1:0]      eta;
    logic [CAND_PT_W-1:0]       pt;
    logic                       linked;
    logic                       neutral;
    logic                       valid;
  } pf_cand_t;

  // Sort key, highest first: validity, weighted pT, then the lower index
  localparam int unsigned CAND_KEY_W = 1 + CAND_PT_W + CAND_INDEX_W;

  function automatic logic [CAND_KEY_W-1:0] cand_key(input logic valid,
                                                     input logic [CAND_PT_W-1:0] pt,
                                                     input logic [CAND_INDEX_W-1:0] index);
    return {valid, pt, ~index};
  endfunction

  // Vertex found for a crossing
  typedef struct packed {
    logic                    valid;
    logic [VERTEX_BIN_W-1:0] bin;
  } pf_vertex_t;

  // Crossing context that travels with the candidates to the output frame
  typedef struct packed {
    xing_t                      xing;
    pf_vertex_t                 vertex;
    logic [PILEUP_COUNT_W-1:0]  pileup_count;
  } pf_context_t;

  typedef struct packed {
    logic [PF_HT_W-1:0]         ht;
    logic [CHARGED_COUNT_W-1:0] charged_count;
    logic [NEUTRAL_COUNT_W-1:0] neutral_count;
  } pf_sums_t;

  // Input verdict of a crossing
  typedef struct packed {
    xing_t                 xing;
    logic                  empty;
    logic [CALO_MAX-1:0]   calo_bad_mask;
    logic [TRACK_MAX-1:0]  track_bad_mask;
  } pf_verdict_t;

  typedef struct packed {
    logic [3:0]                 reserved;
    logic [PF_HT_W-1:0]         ht;
    logic [NEUTRAL_COUNT_W-1:0] neutral_count;
    logic [CHARGED_COUNT_W-1:0] charged_count;
    logic [VERTEX_BIN_W-1:0]    vertex_bin;
    logic [TRACK_MAX-1:0]       track_bad_mask;
    logic [CALO_MAX-1:0]        calo_bad_mask;
    logic                       vertex_valid;
    logic                       epoch;
    logic                       orbit_start;
    logic                       empty;
    logic [BC_W-1:0]            bc;
  } pf_header_beat_t;

  // Finish record of one cluster, read by the neutral finish
  typedef struct packed {
    pf_cluster_t                cluster;
    logic [TRACK_SUM_W-1:0]     track_sum;
    logic [PUPPI_SUM_W-1:0]     puppi_sum;
  } pf_finish_t;

  // ---------------------------------------------------------------------------
  // Configuration bank, one per epoch
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CALO_MAX-1:0]                      calo_mask;
    logic [TRACK_MAX-1:0]                     track_mask;
    logic [CALO_MAX-1:0][PF_ETA_W-1:0]        eta_offset;
    logic [QUALITY_W-1:0]                     quality_min;
    logic [PT_W-1:0]                          pt_min;
    logic [PT_W-1:0]                          vertex_pt_cap;
    logic [HIST_SUM_W-1:0]                    vertex_min;
    logic [DZ_W-1:0]                          dz_max;
    logic [DR2_W-1:0]                         dr2_link;
    logic [CALO_SCALE_W-1:0]                  calo_scale;
    logic [ENERGY_W-1:0]                      neutral_min;
    logic [DR2_W-1:0]                         dr2_puppi;
    logic [DR2_W-1:0]                         dr2_min;
    logic [PUPPI_PT_W-1:0]                    puppi_pt_cap;
    logic [ALPHA_W-1:0]                       alpha_offset;
    logic [CAND_PT_W-1:0]                     puppi_min;
    logic [WEIGHT_ENTRIES-1:0][WEIGHT_W-1:0]  weight;
  } pf_bank_t;

  // ---------------------------------------------------------------------------
  // Pipeline timing, in cycles after the crossing start s(b)
  // ---------------------------------------------------------------------------
  // Track k of every link is read in s(b) + 1 + k and leaves the cut stage in
  // s(b) + 3 + k. Jet j of every calorimeter input is read in s(b) + 7 + j.
  // Both kinds are checked in s(b) + 13 and the verdict stands in s(b) + 14.
  localparam int unsigned TRACK_READ_CYCLE = 1;
  localparam int unsigned TRACK_STREAM_CYCLE = 3;
  localparam int unsigned JET_READ_CYCLE = 7;
  localparam int unsigned CLUSTER_STREAM_CYCLE = 8;
  localparam int unsigned CHECK_CYCLE = 13;
  localparam int unsigned VERDICT_CYCLE = 14;
  localparam int unsigned VERTEX_CYCLE = 19;
  localparam int unsigned REPLAY_CYCLE = 15;
  localparam int unsigned CHARGED_CYCLE = 21;
  localparam int unsigned FINISH_CYCLE = 33;
  localparam int unsigned NEUTRAL_CYCLE = 37;
  localparam int unsigned LAST_INPUT_CYCLE = 10;

  // Groups of four clusters in the neutral finish
  function automatic int unsigned finish_groups(int unsigned calo_inputs);
    return (calo_inputs * CALO_JETS + FINISH_GROUP - 1) / FINISH_GROUP;
  endfunction

  // The neutral list is final in s(b) + 38 + G, the header is on the pins
  // one cycle later and the last candidate beat 13 cycles after it.
  function automatic int unsigned list_cycle(int unsigned calo_inputs);
    return NEUTRAL_CYCLE + 1 + finish_groups(calo_inputs);
  endfunction

  function automatic int unsigned header_cycle(int unsigned calo_inputs);
    return list_cycle(calo_inputs) + 1;
  endfunction

  // From the last beat of the latest input, at s(b) + 10, to the last beat
  function automatic int unsigned pf_latency(int unsigned calo_inputs);
    return header_cycle(calo_inputs) + TOP_CANDIDATES - LAST_INPUT_CYCLE;
  endfunction

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned PF_ADDR_W = 12;
  localparam logic [31:0] PF_BLOCK_ID = 32'h504A_5046;
  localparam logic [31:0] PF_BLOCK_VERSION = 32'h0001_0001;

  localparam logic [PF_ADDR_W-1:0] PF_ADDR_ID = 12'h000;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_VERSION = 12'h004;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_SIZE = 12'h008;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_CONTROL = 12'h010;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_ALIGN_DELAY = 12'h014;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_STATUS = 12'h018;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_CALO_MASK = 12'h020;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_TRACK_MASK = 12'h024;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_QUALITY_MIN = 12'h028;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_PT_MIN = 12'h02C;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_VERTEX_PT_CAP = 12'h030;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_VERTEX_MIN = 12'h034;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_DZ_MAX = 12'h038;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_DR2_LINK = 12'h03C;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_CALO_SCALE = 12'h040;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_NEUTRAL_MIN = 12'h044;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_DR2_PUPPI = 12'h048;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_DR2_MIN = 12'h04C;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_PUPPI_PT_CAP = 12'h050;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_ALPHA_OFFSET = 12'h054;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_PUPPI_MIN = 12'h058;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_ETA_OFFSET = 12'h060;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_FRAMING_STICKY = 12'h080;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_CRC_STICKY = 12'h084;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_ALIGN_STICKY = 12'h088;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_UPSTREAM_STICKY = 12'h08C;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_CROSSING_COUNT = 12'h0A0;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_EMPTY_COUNT = 12'h0A4;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_ORBIT_ERROR_COUNT = 12'h0A8;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_NO_VERTEX_COUNT = 12'h0AC;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_OVERFLOW_COUNT = 12'h0B0;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_PILEUP_COUNT = 12'h0B4;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_CALO_FRAMING_COUNT = 12'h100;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_CALO_ALIGN_COUNT = 12'h110;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_CALO_UPSTREAM_COUNT = 12'h120;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_TRACK_FRAMING_COUNT = 12'h140;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_TRACK_CRC_COUNT = 12'h150;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_TRACK_ALIGN_COUNT = 12'h160;
  localparam logic [PF_ADDR_W-1:0] PF_ADDR_WEIGHT = 12'h400;

  // Sticky registers hold calorimeter input p in bit p, track link t in bit 8 + t
  localparam int unsigned STICKY_TRACK_LSB = 8;

  // Reset values of the shadowed registers
  localparam logic [PT_W-1:0] VERTEX_PT_CAP_RESET = 13'h1FFF;
  localparam logic [HIST_SUM_W-1:0] VERTEX_MIN_RESET = 22'd1;
  localparam logic [DZ_W-1:0] DZ_MAX_RESET = 10'd32;
  localparam logic [DR2_W-1:0] DR2_LINK_RESET = 10'd64;
  localparam logic [CALO_SCALE_W-1:0] CALO_SCALE_RESET = 8'd128;
  localparam logic [ENERGY_W-1:0] NEUTRAL_MIN_RESET = 14'd1;
  localparam logic [DR2_W-1:0] DR2_PUPPI_RESET = 10'd255;
  localparam logic [DR2_W-1:0] DR2_MIN_RESET = 10'd1;
  localparam logic [PUPPI_PT_W-1:0] PUPPI_PT_CAP_RESET = 8'd255;
  localparam logic [CAND_PT_W-1:0] PUPPI_MIN_RESET = 14'd1;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 9'd256;

  // ---------------------------------------------------------------------------
  // CRC-16 of a 64-bit track beat, most significant bit first
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] crc16_beat(input logic [15:0] crc,
                                             input logic [PF_BEAT_W-1:0] data);
    logic [15:0] state;
    state = crc;
    for (int i = PF_BEAT_W - 1; i >= 0; i--) begin
      state = {state[14:0], 1'b0} ^ (pjt_pkg::CRC_POLY & {16{state[15] ^ data[i]}});
    end
    return state;
  endfunction

endpackage
