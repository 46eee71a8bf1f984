// =============================================================================
// pjt_pf_top_formal.sv : one output frame per started crossing
// =============================================================================
module pjt_pf_top_formal
  import pjt_pkg::BC_W;
  import pjt_pkg::DATA_W;
  import pjt_pkg::xing_t;
  import pjt_pf_pkg::*;
#(
    parameter int unsigned NUM_CALO  = 1,
    parameter int unsigned NUM_TRACK = 1
) (
    input logic                                clk,
    // The reset also disables the properties.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [ NUM_CALO-1:0]                calo_valid,
    input logic [ NUM_CALO-1:0][PF_BEAT_W-1:0] calo_data,
    input logic [NUM_TRACK-1:0]                track_valid,
    input logic [NUM_TRACK-1:0][PF_BEAT_W-1:0] track_data,
    input logic                                orbit_marker,
    input logic                                apb_psel,
    input logic                                apb_penable,
    input logic                                apb_pwrite,
    input logic [PF_ADDR_W-1:0]                apb_paddr,
    input logic [   DATA_W-1:0]                apb_pwdata,
    input logic [ DATA_W/8-1:0]                apb_pstrb,
    input logic [          2:0]                apb_pprot,
    input logic                                track_pick
);

  // Header of crossing b in s(b) + 39 + G, last candidate beat 13 cycles later
  localparam int unsigned HEADER_DELAY = header_cycle(NUM_CALO);
  localparam int unsigned FRAME_BEATS = TOP_CANDIDATES + 1;
  localparam int unsigned HISTORY = HEADER_DELAY + TOP_CANDIDATES;
  localparam int unsigned AGE_W = $clog2(HEADER_DELAY + 1);

  // ---------------------------------------------------------------------------
  // Block under proof
  // ---------------------------------------------------------------------------
  logic [   DATA_W-1:0] apb_prdata;
  logic                 apb_pready;
  logic                 apb_pslverr;
  logic                 out_valid;
  logic [PF_BEAT_W-1:0] out_data;

  pjt_pf_top #(
      .NUM_CALO (NUM_CALO),
      .NUM_TRACK(NUM_TRACK)
  ) u_top (
      .clk         (clk),
      .rst_n       (rst_n),
      .calo_valid  (calo_valid),
      .calo_data   (calo_data),
      .track_valid (track_valid),
      .track_data  (track_data),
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
  logic  timer_start;
  xing_t timer_start_xing;

  assign timer_start      = u_top.u_input.u_timer.u_timer.crossing_start;
  assign timer_start_xing = u_top.u_input.u_timer.u_timer.start_xing;

  pf_header_beat_t header;

  assign header = pf_header_beat_t'(out_data);

  // ---------------------------------------------------------------------------
  // APB4 requester rules
  // ---------------------------------------------------------------------------
  // A setup cycle is followed by its access, and an access that is not ready
  // is held with the same request.
  logic                 apb_hold_q;
  logic                 apb_write_q;
  logic [PF_ADDR_W-1:0] apb_addr_q;
  logic [   DATA_W-1:0] apb_wdata_q;
  logic [ DATA_W/8-1:0] apb_strb_q;
  logic                 apb_legal;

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
  // A beat is due in every cycle from s(b) + 39 + G to s(b) + 52 + G of every
  // started crossing, and the header in the first of them.
  logic [HISTORY-1:0] start_history_q;
  logic               frame_due;
  logic               header_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_history_q <= '0;
    end else begin
      start_history_q <= {start_history_q[HISTORY-2:0], timer_start};
    end
  end

  assign frame_due  = |start_history_q[HISTORY-1:HEADER_DELAY-1];
  assign header_due = start_history_q[HEADER_DELAY-1];

  // One tracked crossing, picked freely at its start
  logic              tracking_q;
  logic  [AGE_W-1:0] tracked_age_q;
  xing_t             tracked_xing_q;
  logic              tracked_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q     <= 1'b0;
      tracked_age_q  <= '0;
      tracked_xing_q <= '0;
    end else if (!tracking_q) begin
      if (timer_start && track_pick) begin
        tracking_q     <= 1'b1;
        tracked_age_q  <= AGE_W'(1);
        tracked_xing_q <= timer_start_xing;
      end
    end else if (tracked_due) begin
      tracking_q <= 1'b0;
    end else begin
      tracked_age_q <= tracked_age_q + 1'b1;
    end
  end

  assign tracked_due = tracking_q && tracked_age_q == AGE_W'(HEADER_DELAY);

  logic tracker_legal;
  logic header_matched;

  assign tracker_legal = !tracking_q ||
      (tracked_age_q != '0 && tracked_age_q <= AGE_W'(HEADER_DELAY) &&
       start_history_q[tracked_age_q-1'b1]);

  assign header_matched = out_valid && header.bc == tracked_xing_q.bc &&
      header.orbit_start == tracked_xing_q.orbit_start && header.epoch == tracked_xing_q.epoch &&
      header.reserved == '0;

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
  a_frame_timing :
  assert property (@(posedge clk) !rst_n || out_valid == frame_due);
  a_header :
  assert property (@(posedge clk) !rst_n || !tracked_due || header_matched);
`else
  m_apb :
  assume property (@(posedge clk) disable iff (!rst_n) apb_legal);

  a_tracker_legal :
  assert property (@(posedge clk) disable iff (!rst_n) tracker_legal)
  else $error("tracked crossing lost its start");
  a_frame_timing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == frame_due)
  else $error("output beat not in cycles %0d to %0d after a crossing start", HEADER_DELAY, HISTORY);
  a_header :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_due |-> header_matched)
  else $error("header carries BC %0d, not %0d", $sampled(header.bc), $sampled(tracked_xing_q.bc));
  s_frame_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    timer_start |-> ##HEADER_DELAY out_valid && header.bc == $past(
      timer_start_xing.bc, HEADER_DELAY
  ) ##1 out_valid [* FRAME_BEATS - 1])
  else $error("crossing started %0d cycles ago has no frame with its BC", HEADER_DELAY);
`endif

endmodule
