// =============================================================================
// pjt_apb_port.sv : APB4 access control with one wait state
// =============================================================================
module pjt_apb_port
  import pjt_pkg::DATA_W;
#(
    parameter  int unsigned ADDR_W   = 12,
    localparam int unsigned STROBE_W = DATA_W / 8,
    localparam int unsigned WORD_LSB = $clog2(STROBE_W),
    localparam int unsigned WORD_W   = ADDR_W - WORD_LSB
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                apb_psel,
    input  logic                apb_penable,
    input  logic                apb_pwrite,
    input  logic [  ADDR_W-1:0] apb_paddr,
    input  logic [  DATA_W-1:0] apb_pwdata,
    input  logic [STROBE_W-1:0] apb_pstrb,
    input  logic [         2:0] apb_pprot,
    output logic [  DATA_W-1:0] apb_prdata,
    output logic                apb_pready,
    output logic                apb_pslverr,
    input  logic                regs_port_error,
    input  logic [  DATA_W-1:0] regs_port_read_data,
    output logic [  WORD_W-1:0] port_regs_word,
    output logic                port_regs_write,
    output logic [  WORD_W-1:0] port_regs_write_word,
    output logic [  DATA_W-1:0] port_regs_keep,
    output logic [  DATA_W-1:0] port_regs_bits
);

  localparam int unsigned BYTE_W = 8;

  // ---------------------------------------------------------------------------
  // Byte lanes
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] write_mask;

  always_comb begin
    for (int lane = 0; lane < STROBE_W; lane++) begin
      write_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{apb_pstrb[lane]}};
    end
  end

  assign port_regs_keep = ~write_mask;
  assign port_regs_bits = apb_pwdata & write_mask;
  assign port_regs_word = apb_paddr[ADDR_W-1:WORD_LSB];

  // ---------------------------------------------------------------------------
  // Access control
  // ---------------------------------------------------------------------------
  // The access is taken in its first cycle and completes in the next. The
  // error and the read value are sampled from the register file in the first
  // cycle, so its decode and read mux have a whole cycle from the pins.
  logic              apb_access;
  logic              access_start;
  logic              access_ready_q;
  logic              access_error_q;
  logic              access_write_q;
  logic [WORD_W-1:0] access_word_q;
  logic [DATA_W-1:0] read_data_q;

  assign apb_access   = apb_psel & apb_penable;
  assign access_start = apb_access & ~apb_pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_ready_q <= 1'b0;
      access_error_q <= 1'b0;
    end else begin
      access_ready_q <= access_start;
      access_error_q <= access_start & regs_port_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_write_q <= 1'b0;
      access_word_q  <= '0;
    end else if (access_start) begin
      access_write_q <= apb_pwrite & ~regs_port_error;
      access_word_q  <= port_regs_word;
    end
  end

  // A refused or unmapped read returns zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (access_start & ~apb_pwrite) begin
      read_data_q <= regs_port_error ? '0 : regs_port_read_data;
    end
  end

  assign apb_pready           = access_ready_q;
  assign apb_pslverr          = access_error_q;
  assign apb_prdata           = read_data_q;

  assign port_regs_write      = access_ready_q & access_write_q;
  assign port_regs_write_word = access_word_q;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_bus_bits;

  assign unused_bus_bits = ^{apb_paddr[WORD_LSB-1:0], apb_pprot};

endmodule
