// =============================================================================
// pjt_ram_model.sv : storage wrapper with packed contents for proofs
// =============================================================================
// Stands in for rtl/pjt_ram.sv with the same behaviour. The contents are one
// packed vector, so that a proof can name them and start two copies equal.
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

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [WIDTH-1:0]            rd_word;

  always_ff @(posedge clk) begin
    if (wr_en && (32'(wr_addr) < DEPTH)) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  assign rd_word = (32'(rd_addr) < DEPTH) ? mem_q[rd_addr] : '0;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= rd_word;
    end
  end

endmodule
