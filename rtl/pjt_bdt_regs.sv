// =============================================================================
// pjt_bdt_regs.sv : classifier APB4 register file and tree table port
// =============================================================================
module pjt_bdt_regs
  import pjt_pkg::DATA_W;
  import pjt_pkg::timer_status_t;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS  = 4,
    parameter int unsigned NUM_ENGINES = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          apb_psel,
    input  logic                                          apb_penable,
    input  logic                                          apb_pwrite,
    input  logic          [   BDT_ADDR_W-1:0]             apb_paddr,
    input  logic          [       DATA_W-1:0]             apb_pwdata,
    input  logic          [     DATA_W/8-1:0]             apb_pstrb,
    input  logic          [              2:0]             apb_pprot,
    output logic          [       DATA_W-1:0]             apb_prdata,
    output logic                                          apb_pready,
    output logic                                          apb_pslverr,
    input  timer_status_t                                 input_regs_status,
    input  logic                                          input_regs_apply,
    input  logic                                          input_regs_apply_epoch,
    input  logic                                          input_regs_orbit_error,
    input  logic          [   NUM_INPUTS-1:0]             input_regs_framing_error,
    input  logic          [   NUM_INPUTS-1:0]             input_regs_align_error,
    input  logic          [   NUM_INPUTS-1:0]             input_regs_upstream_empty,
    input  logic                                          out_regs_valid,
    input  logic                                          out_regs_empty,
    input  logic          [    DECISIONS-1:0]             out_regs_decision,
    input  logic          [  NUM_ENGINES-1:0][NODE_W-1:0] engine_regs_table_rdata,
    output logic          [ALIGN_DELAY_W-1:0]             regs_input_align_delay,
    output logic                                          regs_input_resync,
    output logic                                          regs_input_apply_block,
    output bdt_bank_t     [              1:0]             regs_bank,
    output logic          [ TREE_COUNT_W-1:0]             regs_engine_tree_count,
    output table_req_t                                    regs_engine_table_req
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned ERROR_COUNT_W = 16;
  localparam int unsigned EVENT_COUNT_W = 32;
  localparam int unsigned WORD_LSB = $clog2(DATA_W / 8);
  localparam int unsigned WORD_W = BDT_ADDR_W - WORD_LSB;
  localparam int unsigned BANKS = 2;
  localparam int unsigned TREES = ROWS * NUM_ENGINES;

  // Arrays sit on aligned blocks of words, so the index is the low word bits.
  localparam int unsigned INPUT_BLOCK_LOG2 = $clog2(INPUTS_MAX);
  localparam int unsigned DECISION_BLOCK_LOG2 = $clog2(DECISIONS);
  localparam int unsigned INPUT_BLOCK_W = WORD_W - INPUT_BLOCK_LOG2;
  localparam int unsigned DECISION_BLOCK_W = WORD_W - DECISION_BLOCK_LOG2;
  localparam int unsigned ENGINE_ENTRIES = 2 ** ENGINE_W;

  // Tree table: region, engine, row and word fields of the word address
  localparam int unsigned TREE_WORD_W = TREE_BYTES_LOG2 - WORD_LSB;
  localparam int unsigned ROW_LSB = TREE_BYTES_LOG2 - WORD_LSB;
  localparam int unsigned ENGINE_LSB = ENGINE_BYTES_LOG2 - WORD_LSB;
  localparam int unsigned REGION_LSB = ENGINE_LSB + ENGINE_W;
  localparam int unsigned REGION_W = WORD_W - REGION_LSB;
  localparam logic [TREE_WORD_W-1:0] TREE_WORD_UNMAPPED = TREE_WORD_W'(NODES);
  localparam logic [REGION_W-1:0] TREE_REGION = BDT_ADDR_TREE[BDT_ADDR_W-1:WORD_LSB+REGION_LSB];

  localparam logic [WORD_W-1:0] WORD_ID = BDT_ADDR_ID[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_VERSION = BDT_ADDR_VERSION[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_SIZE = BDT_ADDR_SIZE[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CONTROL = BDT_ADDR_CONTROL[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ALIGN_DELAY = BDT_ADDR_ALIGN_DELAY[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_STATUS = BDT_ADDR_STATUS[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_TREE_COUNT = BDT_ADDR_TREE_COUNT[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_INPUT_MASK = BDT_ADDR_INPUT_MASK[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_HT_THRESHOLD = BDT_ADDR_HT_THRESHOLD[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_MASS_SHIFT = BDT_ADDR_MASS_SHIFT[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ENABLE = BDT_ADDR_ENABLE[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_BIAS = BDT_ADDR_BIAS[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_FRAMING_STICKY =
      BDT_ADDR_FRAMING_STICKY[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ALIGN_STICKY = BDT_ADDR_ALIGN_STICKY[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_UPSTREAM_STICKY =
      BDT_ADDR_UPSTREAM_STICKY[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_CROSSING_COUNT =
      BDT_ADDR_CROSSING_COUNT[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_EMPTY_COUNT = BDT_ADDR_EMPTY_COUNT[BDT_ADDR_W-1:WORD_LSB];
  localparam logic [WORD_W-1:0] WORD_ORBIT_ERROR_COUNT =
      BDT_ADDR_ORBIT_ERROR_COUNT[BDT_ADDR_W-1:WORD_LSB];

  localparam logic [DECISION_BLOCK_W-1:0] BLOCK_THRESHOLD =
      BDT_ADDR_THRESHOLD[BDT_ADDR_W-1:WORD_LSB+DECISION_BLOCK_LOG2];
  localparam logic [DECISION_BLOCK_W-1:0] BLOCK_DECISION_COUNT =
      BDT_ADDR_DECISION_COUNT[BDT_ADDR_W-1:WORD_LSB+DECISION_BLOCK_LOG2];
  localparam logic [INPUT_BLOCK_W-1:0] BLOCK_ETA_OFFSET =
      BDT_ADDR_ETA_OFFSET[BDT_ADDR_W-1:WORD_LSB+INPUT_BLOCK_LOG2];
  localparam logic [INPUT_BLOCK_W-1:0] BLOCK_FRAMING_COUNT =
      BDT_ADDR_FRAMING_COUNT[BDT_ADDR_W-1:WORD_LSB+INPUT_BLOCK_LOG2];
  localparam logic [INPUT_BLOCK_W-1:0] BLOCK_ALIGN_COUNT =
      BDT_ADDR_ALIGN_COUNT[BDT_ADDR_W-1:WORD_LSB+INPUT_BLOCK_LOG2];
  localparam logic [INPUT_BLOCK_W-1:0] BLOCK_UPSTREAM_COUNT =
      BDT_ADDR_UPSTREAM_COUNT[BDT_ADDR_W-1:WORD_LSB+INPUT_BLOCK_LOG2];

  // ---------------------------------------------------------------------------
  // Register layouts
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] reserved_high;
    logic [7:0] trees;
    logic [3:0] reserved_engines;
    logic [3:0] engines;
    logic [3:0] reserved_inputs;
    logic [3:0] inputs;
  } size_reg_t;

  typedef struct packed {
    logic [DATA_W-4:0] reserved;
    logic              apply_hold;
    logic              counter_clear;
    logic              resync;
  } control_reg_t;

  typedef struct packed {
    logic [DATA_W-7:0] reserved;
    logic              epoch;
    logic              enable;
    logic              table_idle;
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
    logic tree_count;
    logic input_mask;
    logic ht_threshold;
    logic mass_shift;
    logic enable;
    logic bias;
    logic threshold;
    logic eta_offset;
    logic framing_sticky;
    logic align_sticky;
    logic upstream_sticky;
    logic crossing_count;
    logic empty_count;
    logic orbit_error_count;
    logic decision_count;
    logic framing_count;
    logic align_count;
    logic upstream_count;
    logic tree;
  } decode_t;

  // Table entry of a tree word: level table and node, or leaf table and leaf
  typedef struct packed {
    logic [TABLE_SEL_W-1:0] table_sel;
    logic [PATH_W-1:0]      index;
  } tree_slot_t;

  // ---------------------------------------------------------------------------
  // Access control
  // ---------------------------------------------------------------------------
  // A mapped tree table read, refused or not, is a late read with two more
  // wait states, because the request is registered and the engine answers a
  // cycle after it.
  logic [WORD_W-1:0] bus_word;
  logic [WORD_W-1:0] write_word;
  logic              bus_error;
  logic              bus_table_read;
  logic [DATA_W-1:0] read_value;
  logic [DATA_W-1:0] table_read_value;
  logic              access_start;
  logic              write_commit;
  logic [DATA_W-1:0] write_keep;
  logic [DATA_W-1:0] write_bits;

  pjt_apb_port #(
      .ADDR_W     (BDT_ADDR_W),
      .LATE_CYCLES(2)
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
      .regs_port_late      (bus_table_read),
      .regs_port_late_data (table_read_value),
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
  logic       [   INPUT_BLOCK_LOG2-1:0] bus_input;
  logic       [DECISION_BLOCK_LOG2-1:0] bus_decision;
  logic       [           ENGINE_W-1:0] bus_engine;
  logic       [              ROW_W-1:0] bus_row;
  logic       [        TREE_WORD_W-1:0] bus_tree_word;
  tree_slot_t                           bus_slot;
  decode_t                              bus_decode;
  decode_t                              write_decode;
  logic                                 bus_read_only;
  logic                                 bus_refused;

  assign bus_input = bus_word[INPUT_BLOCK_LOG2-1:0];
  assign bus_decision = bus_word[DECISION_BLOCK_LOG2-1:0];
  assign bus_engine = bus_word[ENGINE_LSB+:ENGINE_W];
  assign bus_row = bus_word[ROW_LSB+:ROW_W];
  assign bus_tree_word = bus_word[TREE_WORD_W-1:0];
  assign bus_slot = tree_slot(bus_tree_word);
  assign bus_decode = decode(bus_word);
  assign write_decode = write_commit ? decode(write_word) : '0;

  assign bus_read_only = bus_decode.id | bus_decode.version | bus_decode.size |
      bus_decode.status | bus_decode.crossing_count | bus_decode.empty_count |
      bus_decode.orbit_error_count | bus_decode.decision_count | bus_decode.framing_count |
      bus_decode.align_count | bus_decode.upstream_count;

  assign bus_error = ~(|bus_decode) | (apb_pwrite & bus_read_only) | bus_refused;
  assign bus_table_read = bus_decode.tree & ~apb_pwrite;

  // ---------------------------------------------------------------------------
  // Table rule and refused accesses
  // ---------------------------------------------------------------------------
  // Idle comes from the registered shadow and banks, so an apply in the first
  // access cycle only takes effect after the decision. Range checks take the
  // field after the byte strobes, and bits above the field are ignored.
  bdt_bank_t                    shadow;
  bdt_bank_t [       BANKS-1:0] bank_q;
  logic      [TREE_COUNT_W-1:0] tree_count_q;
  logic                         table_idle;
  logic      [TREE_COUNT_W-1:0] tree_count_next;
  logic      [       ETA_W-1:0] eta_offset_next;
  logic                         tree_count_refused;
  logic                         eta_offset_refused;

  assign table_idle = ~shadow.enable & ~bank_q[0].enable & ~bank_q[1].enable;

  assign tree_count_next = (tree_count_q & write_keep[TREE_COUNT_W-1:0]) |
      write_bits[TREE_COUNT_W-1:0];
  assign eta_offset_next = (shadow.eta_offset[bus_input] & write_keep[ETA_W-1:0]) |
      write_bits[ETA_W-1:0];

  assign tree_count_refused = bus_decode.tree_count & apb_pwrite &
      (~table_idle | (32'(tree_count_next) > TREES));
  assign eta_offset_refused = bus_decode.eta_offset & apb_pwrite &
      (32'(eta_offset_next) > ETA_OFFSET_MAX);
  assign bus_refused = (bus_decode.tree & ~table_idle) | tree_count_refused | eta_offset_refused;

  // ---------------------------------------------------------------------------
  // Tree table port
  // ---------------------------------------------------------------------------
  logic                                  table_read_q;
  logic [      ENGINE_W-1:0]             table_engine_q;
  logic [   TABLE_SEL_W-1:0]             table_sel_q;
  logic [         ROW_W-1:0]             table_row_q;
  logic [        PATH_W-1:0]             table_index_q;
  logic [        NODE_W-1:0]             table_data_q;
  logic                                  table_read_start;
  logic [ENGINE_ENTRIES-1:0][NODE_W-1:0] table_rdata;
  logic [        NODE_W-1:0]             table_read_data;

  assign table_read_start = access_start & bus_table_read & table_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_q <= 1'b0;
    end else begin
      table_read_q <= table_read_start;
    end
  end

  // Address and data are registered in the first access cycle, because the
  // pins hold them until completion, and the write goes out in the
  // completion cycle. They have no reset, because the table keeps its words
  // through a reset and a clear of the address or data could reach the table
  // ahead of the fall of the write enable. A reset then only drops the
  // enable. The table ignores the byte strobes and is always written whole.
  always_ff @(posedge clk) begin
    if (access_start) begin
      table_engine_q <= bus_engine;
      table_sel_q    <= bus_slot.table_sel;
      table_row_q    <= bus_row;
      table_index_q  <= bus_slot.index;
    end
    if (access_start & apb_pwrite) begin
      table_data_q <= field_mask(bus_slot.table_sel) & apb_pwdata[NODE_W-1:0];
    end
  end

  // A refused write ends with PSLVERR and no commit, so the write decode of
  // the registered word needs no idle term. No access starts in a completion
  // cycle, so a read and a write never meet.
  always_comb begin
    regs_engine_table_req.write     = write_decode.tree;
    regs_engine_table_req.read      = table_read_q;
    regs_engine_table_req.engine    = table_engine_q;
    regs_engine_table_req.table_sel = table_sel_q;
    regs_engine_table_req.row       = table_row_q;
    regs_engine_table_req.index     = table_index_q;
    regs_engine_table_req.data      = table_data_q;
  end

  // Padded to a power of two so that the registered engine never leaves the
  // array. Only mapped engines are ever read. The port returns zero for a
  // refused read.
  assign table_rdata = (ENGINE_ENTRIES * NODE_W)'(engine_regs_table_rdata);
  assign table_read_data = field_mask(table_sel_q) & table_rdata[table_engine_q];
  assign table_read_value = DATA_W'(table_read_data);

  // ---------------------------------------------------------------------------
  // Control, alignment delay and tree count
  // ---------------------------------------------------------------------------
  control_reg_t                     control_bits;
  control_reg_t                     control_keep;
  logic                             resync_q;
  logic                             counter_clear_q;
  logic                             apply_hold_q;
  logic         [ALIGN_DELAY_W-1:0] align_delay_q;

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
      align_delay_q <= (align_delay_q & write_keep[ALIGN_DELAY_W-1:0]) |
          write_bits[ALIGN_DELAY_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_count_q <= '0;
    end else if (write_decode.tree_count) begin
      tree_count_q <= tree_count_next;
    end
  end

  assign regs_input_resync      = resync_q;
  assign regs_input_apply_block = apply_hold_q;
  assign regs_input_align_delay = align_delay_q;
  assign regs_engine_tree_count = tree_count_q;

  // ---------------------------------------------------------------------------
  // Shadow registers and epoch banks
  // ---------------------------------------------------------------------------
  pjt_bdt_regs_shadow #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_shadow (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .regs_shadow_input_mask_write  (write_decode.input_mask),
      .regs_shadow_ht_threshold_write(write_decode.ht_threshold),
      .regs_shadow_mass_shift_write  (write_decode.mass_shift),
      .regs_shadow_enable_write      (write_decode.enable),
      .regs_shadow_bias_write        (write_decode.bias),
      .regs_shadow_threshold_write   (write_decode.threshold),
      .regs_shadow_eta_offset_write  (write_decode.eta_offset),
      .regs_shadow_index             (write_word[INPUT_BLOCK_LOG2-1:0]),
      .regs_shadow_keep              (write_keep),
      .regs_shadow_bits              (write_bits),
      .input_regs_apply              (input_regs_apply),
      .input_regs_apply_epoch        (input_regs_apply_epoch),
      .shadow_regs_shadow            (shadow),
      .shadow_regs_bank              (bank_q)
  );

  assign regs_bank = bank_q;

  // ---------------------------------------------------------------------------
  // Counters and sticky flags
  // ---------------------------------------------------------------------------
  logic [   NUM_INPUTS-1:0]                    sticky_write_ones;
  logic [   NUM_INPUTS-1:0]                    framing_sticky_clear;
  logic [   NUM_INPUTS-1:0]                    align_sticky_clear;
  logic [   NUM_INPUTS-1:0]                    upstream_sticky_clear;
  logic [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] framing_count;
  logic [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] align_count;
  logic [   NUM_INPUTS-1:0][ERROR_COUNT_W-1:0] upstream_count;
  logic [   NUM_INPUTS-1:0]                    framing_sticky;
  logic [   NUM_INPUTS-1:0]                    align_sticky;
  logic [   NUM_INPUTS-1:0]                    upstream_sticky;
  logic [EVENT_COUNT_W-1:0]                    crossing_count;
  logic [EVENT_COUNT_W-1:0]                    empty_count;
  logic [ERROR_COUNT_W-1:0]                    orbit_error_count;
  logic [    DECISIONS-1:0][EVENT_COUNT_W-1:0] decision_count;

  assign sticky_write_ones = write_bits[NUM_INPUTS-1:0];
  assign framing_sticky_clear  = {NUM_INPUTS{write_decode.framing_sticky}} &
      sticky_write_ones;
  assign align_sticky_clear    = {NUM_INPUTS{write_decode.align_sticky}} &
      sticky_write_ones;
  assign upstream_sticky_clear = {NUM_INPUTS{write_decode.upstream_sticky}} &
      sticky_write_ones;

  pjt_bdt_regs_counters #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_counters (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .regs_counters_clear                (counter_clear_q),
      .regs_counters_framing_sticky_clear (framing_sticky_clear),
      .regs_counters_align_sticky_clear   (align_sticky_clear),
      .regs_counters_upstream_sticky_clear(upstream_sticky_clear),
      .input_regs_orbit_error             (input_regs_orbit_error),
      .input_regs_framing_error           (input_regs_framing_error),
      .input_regs_align_error             (input_regs_align_error),
      .input_regs_upstream_empty          (input_regs_upstream_empty),
      .out_regs_valid                     (out_regs_valid),
      .out_regs_empty                     (out_regs_empty),
      .out_regs_decision                  (out_regs_decision),
      .counters_regs_framing_count        (framing_count),
      .counters_regs_align_count          (align_count),
      .counters_regs_upstream_count       (upstream_count),
      .counters_regs_framing_sticky       (framing_sticky),
      .counters_regs_align_sticky         (align_sticky),
      .counters_regs_upstream_sticky      (upstream_sticky),
      .counters_regs_crossing_count       (crossing_count),
      .counters_regs_empty_count          (empty_count),
      .counters_regs_orbit_count          (orbit_error_count),
      .counters_regs_decision_count       (decision_count)
  );

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  size_reg_t                                        size_read;
  status_reg_t                                      status_read;
  control_reg_t                                     control_read;
  logic                                             status_enable;
  logic         [INPUTS_MAX-1:0][ERROR_COUNT_W-1:0] framing_count_read;
  logic         [INPUTS_MAX-1:0][ERROR_COUNT_W-1:0] align_count_read;
  logic         [INPUTS_MAX-1:0][ERROR_COUNT_W-1:0] upstream_count_read;

  // In an apply cycle the status already names the new epoch, whose bank is
  // loaded at the end of the cycle, so its enable is taken from the shadow.
  assign status_enable = (input_regs_apply && (input_regs_apply_epoch == input_regs_status.epoch)) ?
      shadow.enable : bank_q[input_regs_status.epoch].enable;

  // Per-input arrays are padded with zeros to INPUTS_MAX entries, so that no
  // index leaves them. The decode already answers PSLVERR for the padding.
  assign framing_count_read = (INPUTS_MAX * ERROR_COUNT_W)'(framing_count);
  assign align_count_read = (INPUTS_MAX * ERROR_COUNT_W)'(align_count);
  assign upstream_count_read = (INPUTS_MAX * ERROR_COUNT_W)'(upstream_count);

  always_comb begin
    size_read                  = '0;
    size_read.inputs           = 4'(NUM_INPUTS);
    size_read.engines          = 4'(NUM_ENGINES);
    size_read.trees            = 8'(TREES);

    status_read                = '0;
    status_read.locked         = input_regs_status.locked;
    status_read.draining       = input_regs_status.draining;
    status_read.marker_pending = input_regs_status.marker_pending;
    status_read.table_idle     = table_idle;
    status_read.enable         = status_enable;
    status_read.epoch          = input_regs_status.epoch;

    control_read               = '0;
    control_read.apply_hold    = apply_hold_q;
  end

  always_comb begin
    read_value = '0;
    read_value |= select(bus_decode.id, BDT_BLOCK_ID);
    read_value |= select(bus_decode.version, BDT_BLOCK_VERSION);
    read_value |= select(bus_decode.size, size_read);
    read_value |= select(bus_decode.control, control_read);
    read_value |= select(bus_decode.align_delay, DATA_W'(align_delay_q));
    read_value |= select(bus_decode.status, status_read);
    read_value |= select(bus_decode.tree_count, DATA_W'(tree_count_q));
    read_value |= select(bus_decode.input_mask, DATA_W'(shadow.input_mask));
    read_value |= select(bus_decode.ht_threshold, DATA_W'(shadow.ht_threshold));
    read_value |= select(bus_decode.mass_shift, DATA_W'(shadow.mass_shift));
    read_value |= select(bus_decode.enable, DATA_W'(shadow.enable));
    read_value |= select(bus_decode.bias, DATA_W'(unsigned'(shadow.bias)));
    read_value |= select(bus_decode.threshold, DATA_W'(shadow.threshold[bus_decision]));
    read_value |= select(bus_decode.eta_offset, DATA_W'(shadow.eta_offset[bus_input]));
    read_value |= select(bus_decode.framing_sticky, DATA_W'(framing_sticky));
    read_value |= select(bus_decode.align_sticky, DATA_W'(align_sticky));
    read_value |= select(bus_decode.upstream_sticky, DATA_W'(upstream_sticky));
    read_value |= select(bus_decode.crossing_count, crossing_count);
    read_value |= select(bus_decode.empty_count, empty_count);
    read_value |= select(bus_decode.orbit_error_count, DATA_W'(orbit_error_count));
    read_value |= select(bus_decode.decision_count, decision_count[bus_decision]);
    read_value |= select(bus_decode.framing_count, DATA_W'(framing_count_read[bus_input]));
    read_value |= select(bus_decode.align_count, DATA_W'(align_count_read[bus_input]));
    read_value |= select(bus_decode.upstream_count, DATA_W'(upstream_count_read[bus_input]));
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [DATA_W-1:0] select(input logic hit, input logic [DATA_W-1:0] value);
    return {DATA_W{hit}} & value;
  endfunction

  // Word w below 15 is node w + 1 - 2^L of level L, numbered from 1 in heap
  // order; words 16 to 31 are the leaves.
  function automatic tree_slot_t tree_slot(input logic [TREE_WORD_W-1:0] word);
    logic       [PATH_W-1:0] heap;
    tree_slot_t              slot;
    heap = word[PATH_W-1:0] + 1'b1;
    slot = '0;
    if (word[PATH_W]) begin
      slot.table_sel = TABLE_LEAF;
      slot.index     = word[PATH_W-1:0];
    end else if (heap[3]) begin
      slot.table_sel = TABLE_SEL_W'(3);
      slot.index     = PATH_W'(heap[2:0]);
    end else if (heap[2]) begin
      slot.table_sel = TABLE_SEL_W'(2);
      slot.index     = PATH_W'(heap[1:0]);
    end else if (heap[1]) begin
      slot.table_sel = TABLE_SEL_W'(1);
      slot.index     = PATH_W'(heap[0]);
    end
    return slot;
  endfunction

  // Leaves keep VALUE only, nodes FEATURE and THRESHOLD.
  function automatic logic [NODE_W-1:0] field_mask(input logic [TABLE_SEL_W-1:0] table_sel);
    return (table_sel == TABLE_LEAF) ? NODE_W'({LEAF_W{1'b1}}) : '1;
  endfunction

  // Per-input words and tree table words exist for present inputs and
  // engines only.
  function automatic decode_t decode(input logic [WORD_W-1:0] word);
    decode_t hit;
    logic    input_mapped;
    input_mapped = 32'(word[INPUT_BLOCK_LOG2-1:0]) < NUM_INPUTS;
    hit = '0;
    hit.id = word == WORD_ID;
    hit.version = word == WORD_VERSION;
    hit.size = word == WORD_SIZE;
    hit.control = word == WORD_CONTROL;
    hit.align_delay = word == WORD_ALIGN_DELAY;
    hit.status = word == WORD_STATUS;
    hit.tree_count = word == WORD_TREE_COUNT;
    hit.input_mask = word == WORD_INPUT_MASK;
    hit.ht_threshold = word == WORD_HT_THRESHOLD;
    hit.mass_shift = word == WORD_MASS_SHIFT;
    hit.enable = word == WORD_ENABLE;
    hit.bias = word == WORD_BIAS;
    hit.framing_sticky = word == WORD_FRAMING_STICKY;
    hit.align_sticky = word == WORD_ALIGN_STICKY;
    hit.upstream_sticky = word == WORD_UPSTREAM_STICKY;
    hit.crossing_count = word == WORD_CROSSING_COUNT;
    hit.empty_count = word == WORD_EMPTY_COUNT;
    hit.orbit_error_count = word == WORD_ORBIT_ERROR_COUNT;
    hit.threshold = word[WORD_W-1:DECISION_BLOCK_LOG2] == BLOCK_THRESHOLD;
    hit.decision_count = word[WORD_W-1:DECISION_BLOCK_LOG2] == BLOCK_DECISION_COUNT;
    hit.eta_offset = (word[WORD_W-1:INPUT_BLOCK_LOG2] == BLOCK_ETA_OFFSET) && input_mapped;
    hit.framing_count = (word[WORD_W-1:INPUT_BLOCK_LOG2] == BLOCK_FRAMING_COUNT) && input_mapped;
    hit.align_count = (word[WORD_W-1:INPUT_BLOCK_LOG2] == BLOCK_ALIGN_COUNT) && input_mapped;
    hit.upstream_count = (word[WORD_W-1:INPUT_BLOCK_LOG2] == BLOCK_UPSTREAM_COUNT) && input_mapped;
    hit.tree = (word[WORD_W-1:REGION_LSB] == TREE_REGION) &&
        (32'(word[ENGINE_LSB+:ENGINE_W]) < NUM_ENGINES) && (32'(word[ROW_LSB+:ROW_W]) < ROWS) &&
        (word[TREE_WORD_W-1:0] != TREE_WORD_UNMAPPED);
    return hit;
  endfunction

  // ---------------------------------------------------------------------------
  // Unused bits
  // ---------------------------------------------------------------------------
  logic unused_bits;

  // Read-only registers never reach a write, so their write decode is dropped.
  assign unused_bits = ^{control_bits.reserved, control_keep.reserved, control_keep.resync,
      control_keep.counter_clear, write_keep[DATA_W-1:BDT_SCORE_W], write_decode.id,
      write_decode.version, write_decode.size, write_decode.status, write_decode.crossing_count,
      write_decode.empty_count, write_decode.orbit_error_count, write_decode.decision_count,
      write_decode.framing_count, write_decode.align_count, write_decode.upstream_count,
      write_word[WORD_W-1:INPUT_BLOCK_LOG2]};

endmodule
