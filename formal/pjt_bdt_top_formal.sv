// =============================================================================
// pjt_bdt_top_formal.sv : one decision beat per started crossing
// =============================================================================
module pjt_bdt_top_formal
  import pjt_pkg::*;
  import pjt_bdt_pkg::*;
#(
    parameter int unsigned NUM_INPUTS  = 2,
    parameter int unsigned NUM_ENGINES = 1
) (
    input logic                                 clk,
    // The reset also disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_INPUTS-1:0]                in_valid,
    input logic [NUM_INPUTS-1:0][IN_BEAT_W-1:0] in_data,
    input logic                                 orbit_marker,
    input logic                                 apb_psel,
    input logic                                 apb_penable,
    input logic                                 apb_pwrite,
    input logic [BDT_ADDR_W-1:0]                apb_paddr,
    input logic [    DATA_W-1:0]                apb_pwdata,
    input logic [  DATA_W/8-1:0]                apb_pstrb,
    input logic [           2:0]                apb_pprot,
    input logic                                 track_pick
);

  // Decision beat of crossing b in s(b) + 4 + L
  localparam int unsigned LATENCY = LAST_BEAT_CYCLE + bdt_latency(NUM_INPUTS, NUM_ENGINES);
  localparam int unsigned AGE_W = $clog2(LATENCY + 1);

  // ---------------------------------------------------------------------------
  // Block under proof
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] apb_prdata;
  logic              apb_pready;
  logic              apb_pslverr;
  logic              out_valid;
  logic [BEAT_W-1:0] out_data;

  pjt_bdt_top #(
      .NUM_INPUTS (NUM_INPUTS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_top (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .orbit_marker(orbit_marker),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (apb_pprot),
      .apb_prdata  (apb_prdata),
      .apb_pready  (apb_pready),
      .apb_pslverr (apb_pslverr),
      .out_valid   (out_valid),
      .out_data    (out_data)
  );

  // Crossing start at the timer, which defines s(b)
  logic            timer_start;
  logic [BC_W-1:0] timer_start_bc;

  assign timer_start    = u_top.u_input.u_timer.u_timer.crossing_start;
  assign timer_start_bc = u_top.u_input.u_timer.u_timer.start_xing.bc;

  decision_beat_t beat;

  assign beat = decision_beat_t'(out_data);

  // ---------------------------------------------------------------------------
  // APB4 requester rules
  // ---------------------------------------------------------------------------
  // A setup cycle is followed by its access, and an access that is not ready
  // is held with the same request.
  logic                  apb_hold_q;
  logic                  apb_write_q;
  logic [BDT_ADDR_W-1:0] apb_addr_q;
  logic [    DATA_W-1:0] apb_wdata_q;
  logic [  DATA_W/8-1:0] apb_strb_q;
  logic                  apb_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_hold_q <= 1'b0;
    end else begin
      apb_hold_q <= apb_psel && !(apb_penable && apb_pready);
    end
  end

  always_ff @(posedge clk) begin
    apb_write_q <= apb_pwrite;
    apb_addr_q  <= apb_paddr;
    apb_wdata_q <= apb_pwdata;
    apb_strb_q  <= apb_pstrb;
  end

  assign apb_legal = (apb_psel || !apb_penable) &&
      (apb_hold_q ? (apb_psel && apb_penable && apb_pwrite == apb_write_q &&
                     apb_paddr == apb_addr_q && (!apb_write_q || apb_pwdata == apb_wdata_q) &&
                     apb_pstrb == apb_strb_q) :
                    !apb_penable);

  // ---------------------------------------------------------------------------
  // Started crossings
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] start_history_q;
  logic               beat_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_history_q <= '0;
    end else begin
      start_history_q <= {start_history_q[LATENCY-2:0], timer_start};
    end
  end

  assign beat_due = start_history_q[LATENCY-1];

  // One tracked crossing, picked freely at its start
  logic             tracking_q;
  logic [AGE_W-1:0] tracked_age_q;
  logic [ BC_W-1:0] tracked_bc_q;
  logic             tracked_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      tracked_age_q <= '0;
      tracked_bc_q  <= '0;
    end else if (!tracking_q) begin
      if (timer_start && track_pick) begin
        tracking_q    <= 1'b1;
        tracked_age_q <= AGE_W'(1);
        tracked_bc_q  <= timer_start_bc;
      end
    end else if (tracked_due) begin
      tracking_q <= 1'b0;
    end else begin
      tracked_age_q <= tracked_age_q + 1'b1;
    end
  end

  assign tracked_due = tracking_q && tracked_age_q == AGE_W'(LATENCY);

  // Harness invariants that keep the induction short
  logic tracker_legal;

  assign tracker_legal = !tracking_q ||
      (tracked_age_q != '0 && tracked_age_q <= AGE_W'(LATENCY) &&
       start_history_q[tracked_age_q-1'b1]);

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

  m_reset :
  assume property (@(posedge clk) rst_n == !initial_q);
  m_apb :
  assume property (@(posedge clk) !rst_n || apb_legal);

  a_tracker_legal :
  assert property (@(posedge clk) !rst_n || tracker_legal);
  a_beat_timing :
  assert property (@(posedge clk) !rst_n || out_valid == beat_due);
  a_beat_bc :
  assert property (@(posedge clk) !rst_n || !tracked_due || (out_valid && beat.bc == tracked_bc_q));
`else
  m_apb :
  assume property (@(posedge clk) disable iff (!rst_n) apb_legal);

  a_tracker_legal :
  assert property (@(posedge clk) disable iff (!rst_n) tracker_legal)
  else $error("tracked crossing lost its start");
  a_beat_timing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == beat_due)
  else $error("decision beat not %0d cycles after its crossing start", LATENCY);
  a_beat_bc :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_due |-> out_valid && beat.bc == tracked_bc_q)
  else $error("decision beat carries BC %0d, not %0d", $sampled(beat.bc), $sampled(tracked_bc_q));
  s_beat_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    timer_start |-> ##LATENCY out_valid && beat.bc == $past(
      timer_start_bc, LATENCY
  ))
  else $error("crossing started %0d cycles ago has no beat with its BC", LATENCY);
`endif

endmodule
