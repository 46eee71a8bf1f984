// =============================================================================
// pjt_apb_port.sv : APB4 access control, byte lanes and read data
// =============================================================================
module pjt_apb_port
  import pjt_pkg::DATA_W;
#(
    parameter  int unsigned ADDR_W      = 12,
    parameter  int unsigned LATE_CYCLES = 0,
    localparam int unsigned STROBE_W    = DATA_W / 8,
    localparam int unsigned WORD_LSB    = $clog2(STROBE_W),
    localparam int unsigned WORD_W      = ADDR_W - WORD_LSB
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
    input  logic                regs_port_hold,
    input  logic                regs_port_cancel,
    input  logic                regs_port_late,
    input  logic [  DATA_W-1:0] regs_port_late_data,
    output logic                port_regs_start,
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
  // Late read wait states
  // ---------------------------------------------------------------------------
  // A late read waits LATE_CYCLES more cycles for data that the register file
  // fetches from a unit. No access starts while one is waiting.
  logic late_busy;
  logic late_done;
  logic late_error_q;

  if (LATE_CYCLES > 0) begin : g_late
    logic [LATE_CYCLES-1:0] late_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_wait_q <= '0;
      end else begin
        late_wait_q <= LATE_CYCLES'({late_wait_q, port_regs_start & regs_port_late});
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_error_q <= 1'b0;
      end else if (port_regs_start) begin
        late_error_q <= regs_port_error;
      end
    end

    assign late_busy = |late_wait_q;
    assign late_done = late_wait_q[LATE_CYCLES-1];
  end else begin : g_no_late
    logic unused_late;

    assign unused_late  = ^{regs_port_late, regs_port_late_data};
    assign late_busy    = 1'b0;
    assign late_done    = 1'b0;
    assign late_error_q = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Access control
  // ---------------------------------------------------------------------------
  // The access is taken in its first cycle and completes in the next. The
  // error and the read value are sampled from the register file in the first
  // cycle, so its decode and read mux have a whole cycle from the pins. A
  // hold keeps the access from starting, and a cancel takes PREADY back in
  // the completion cycle so that the access starts again after the hold.
  logic              apb_access;
  logic              start_late;
  logic              access_ready_q;
  logic              access_error_q;
  logic              access_write_q;
  logic [WORD_W-1:0] access_word_q;
  logic [DATA_W-1:0] read_data_q;

  assign apb_access      = apb_psel & apb_penable;
  assign port_regs_start = apb_access & ~apb_pready & ~late_busy & ~regs_port_hold;
  assign start_late      = (LATE_CYCLES > 0) & regs_port_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_ready_q <= 1'b0;
      access_error_q <= 1'b0;
    end else begin
      access_ready_q <= (port_regs_start & ~start_late) | late_done;
      access_error_q <= (port_regs_start & ~start_late & regs_port_error) |
          (late_done & late_error_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_write_q <= 1'b0;
      access_word_q  <= '0;
    end else if (port_regs_start) begin
      access_write_q <= apb_pwrite & ~regs_port_error;
      access_word_q  <= port_regs_word;
    end
  end

  // A refused or unmapped read returns zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (port_regs_start & ~apb_pwrite) begin
      read_data_q <= regs_port_error ? '0 : regs_port_read_data;
    end else if (late_done) begin
      read_data_q <= late_error_q ? '0 : regs_port_late_data;
    end
  end

  assign apb_pready           = access_ready_q & ~regs_port_cancel;
  assign apb_pslverr          = access_error_q;
  assign apb_prdata           = read_data_q;

  assign port_regs_write      = apb_pready & access_write_q;
  assign port_regs_write_word = access_word_q;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_bus_bits;

  assign unused_bus_bits = ^{apb_paddr[WORD_LSB-1:0], apb_pprot};

endmodule
