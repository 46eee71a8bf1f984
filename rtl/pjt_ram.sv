// =============================================================================
// pjt_ram.sv : one-write one-read storage wrapper
// =============================================================================
module pjt_ram #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 56,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Arrays above the flop limit need a memory macro, which no unit uses yet.
  if (WIDTH * DEPTH > FLOP_LIMIT_BITS) begin : g_too_large
    $error("pjt_ram: %0d bits exceeds the flop limit", WIDTH * DEPTH);
  end

  logic [WIDTH-1:0] mem_q       [DEPTH];

  logic             wr_in_range;
  logic [WIDTH-1:0] rd_word;

  // An address past the last entry drops its write and reads zero.
  assign wr_in_range = 32'(wr_addr) < DEPTH;

  always_ff @(posedge clk) begin
    if (wr_en && wr_in_range) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  // One-hot AND-OR read, so the select is a balanced tree and not a chain
  always_comb begin
    rd_word = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      rd_word |= mem_q[entry] & {WIDTH{rd_addr == ADDR_W'(entry)}};
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= rd_word;
    end
  end

endmodule
