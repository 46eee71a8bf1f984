// =============================================================================
// pjt_error_log_formal.sv : sticky flags and error counts against their rules
// =============================================================================
module pjt_error_log_formal #(
    parameter int unsigned SOURCES = 2,
    parameter int unsigned COUNT_W = 16
) (
    input logic               clk,
    // Sampled by the properties as well
    /* verilator lint_off SYNCASYNCNET */
    input logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic               regs_log_count_clear,
    input logic [SOURCES-1:0] regs_log_sticky_clear,
    input logic [SOURCES-1:0] unit_log_error
);

  localparam logic [COUNT_W:0] COUNT_MAX = {1'b0, {COUNT_W{1'b1}}};

  // ---------------------------------------------------------------------------
  // Log under proof
  // ---------------------------------------------------------------------------
  logic [SOURCES-1:0]              log_regs_sticky;
  logic [SOURCES-1:0][COUNT_W-1:0] log_regs_count;

  pjt_error_log #(
      .SOURCES(SOURCES),
      .COUNT_W(COUNT_W)
  ) u_log (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_log_count_clear (regs_log_count_clear),
      .regs_log_sticky_clear(regs_log_sticky_clear),
      .unit_log_error       (unit_log_error),
      .log_regs_sticky      (log_regs_sticky),
      .log_regs_count       (log_regs_count)
  );

  // ---------------------------------------------------------------------------
  // Reference count
  // ---------------------------------------------------------------------------
  // min(count + error, 2^COUNT_W - 1), taken over COUNT_W + 1 bits
  function automatic logic [COUNT_W-1:0] saturated_sum(logic [COUNT_W-1:0] count_now,
                                                       logic error_now);
    logic [COUNT_W:0] total;
    total = (COUNT_W + 1)'(count_now) + (COUNT_W + 1)'(error_now);
    return total > COUNT_MAX ? COUNT_MAX[COUNT_W-1:0] : total[COUNT_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // The proof starts from this value, and reset is held in that first cycle.
  /* verilator lint_off PROCASSINIT */
  logic initial_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  // Previous cycle
  logic                            running_q;
  logic                            count_clear_q;
  logic [SOURCES-1:0]              sticky_clear_q;
  logic [SOURCES-1:0]              error_q;
  logic [SOURCES-1:0]              sticky_q;
  logic [SOURCES-1:0][COUNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    count_clear_q  <= regs_log_count_clear;
    sticky_clear_q <= regs_log_sticky_clear;
    error_q        <= unit_log_error;
    sticky_q       <= log_regs_sticky;
    count_q        <= log_regs_count;
  end

  // Reset is free after the first cycle, so the proof covers a reset at any time.
  m_reset :
  assume property (@(posedge clk) !initial_q || !rst_n);

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    a_sticky_reset :
    assert property (@(posedge clk) running_q || !log_regs_sticky[source]);
    a_sticky_set :
    assert property (@(posedge clk) !running_q || !error_q[source] || log_regs_sticky[source]);
    a_sticky_clear :
    assert property (@(posedge clk)
      !running_q || !sticky_clear_q[source] || error_q[source] || !log_regs_sticky[source]);
    a_sticky_hold :
    assert property (@(posedge clk)
      !running_q || sticky_clear_q[source] || error_q[source] ||
      log_regs_sticky[source] == sticky_q[source]);

    a_reset :
    assert property (@(posedge clk) running_q || log_regs_count[source] == '0);
    a_step :
    assert property (@(posedge clk)
      !running_q || count_clear_q ||
      log_regs_count[source] == saturated_sum(
        count_q[source], error_q[source]
    ));
    a_hold :
    assert property (@(posedge clk)
      !running_q || count_clear_q || count_q[source] != '1 || log_regs_count[source] == '1);
    a_clear :
    assert property (@(posedge clk) !running_q || !count_clear_q || log_regs_count[source] == '0);
  end
`else
  a_sticky_reset :
  assert property (@(posedge clk) !rst_n |-> log_regs_sticky == '0 ##1 log_regs_sticky == '0)
  else $error("sticky flags %b in or after reset", $sampled(log_regs_sticky));

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    a_sticky_set :
    assert property (@(posedge clk) disable iff (!rst_n)
      unit_log_error[source] |=> log_regs_sticky[source])
    else $error("source %0d error left its sticky flag clear", source);
    a_sticky_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_log_sticky_clear[source] && !unit_log_error[source] |=> !log_regs_sticky[source])
    else $error("source %0d sticky flag still set after a clear", source);
    a_sticky_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      !regs_log_sticky_clear[source] && !unit_log_error[source] |=> $stable(
        log_regs_sticky[source]
    ))
    else $error("source %0d sticky flag changed without an error or a clear", source);

    a_reset :
    assert property (@(posedge clk) !rst_n |-> log_regs_count[source] == '0 ##1
      log_regs_count[source] == '0)
    else $error("source %0d count %0d in or after reset", source, $sampled(log_regs_count[source]));
    a_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      !regs_log_count_clear |=> log_regs_count[source] == saturated_sum(
        $past(log_regs_count[source]), $past(unit_log_error[source])
    ))
    else $error("source %0d count %0d after an error", source, $sampled(log_regs_count[source]));
    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      !regs_log_count_clear && log_regs_count[source] == '1 |=> log_regs_count[source] == '1)
    else $error("source %0d count %0d left all ones", source, $sampled(log_regs_count[source]));
    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_log_count_clear |=> log_regs_count[source] == '0)
    else $error("source %0d count %0d after a clear", source, $sampled(log_regs_count[source]));
  end
`endif

endmodule
