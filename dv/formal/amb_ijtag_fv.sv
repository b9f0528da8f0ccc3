// ============================================================================
// amb_ijtag_fv.sv : formal harness of the 1687 client
// ============================================================================

module amb_ijtag_fv
  import amb_pkg::*;
(
  input logic              clk_i,
  input logic              tck_i,
  input logic              reset_ni,
  input logic              select_i,
  input logic              capture_en_i,
  input logic              shift_en_i,
  input logic              update_en_i,
  input logic              si_i,
  input status_t           status_i,
  input logic              done_i,
  input logic              error_i,
  input logic [APB_DW-1:0] rdata_i
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic     so;
  bus_req_t req;
  bus_rsp_t rsp;

  assign rsp = '{done: done_i, error: error_i, rdata: rdata_i};

  amb_ijtag u_ijtag (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .tck_i       (tck_i),
    .reset_ni    (reset_ni),
    .select_i    (select_i),
    .capture_en_i(capture_en_i),
    .shift_en_i  (shift_en_i),
    .update_en_i (update_en_i),
    .si_i        (si_i),
    .so_o        (so),
    .status_i    (status_i),
    .bus_req_o   (req),
    .bus_rsp_i   (rsp)
  );

  // The register block answers a held request once
  always_comb begin
    if (rst_n) assume (!done_i || req.valid);
  end

  // ==========================================================================
  // Synchronized view
  // ==========================================================================

  // Two flops and edge detection, as the specification states them, kept
  // apart from the unit's own. Select and the enables come from the sample
  // taken with the last high TCK sample.
  logic [1:0] tck_s;
  logic [1:0] select_s;
  logic [1:0] capture_s;
  logic [1:0] shift_s;
  logic [1:0] update_s;
  logic [1:0] reset_n_s;
  logic       tck_s_q;
  logic       select_h;
  logic       capture_h;
  logic       shift_h;
  logic       update_h;
  logic       capture_latched_q;
  logic       shift_latched_q;
  logic       captured_q;
  logic       shifted_q;
  logic       seen_at_update_q;
  logic       update_event_q;
  logic       req_valid_q;
  logic       sync_rise;
  logic       sync_fall;
  logic       sync_update;

  assign sync_rise   = tck_s[1] && !tck_s_q;
  assign sync_fall   = !tck_s[1] && tck_s_q;
  assign sync_update = sync_fall && select_h && update_h;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      tck_s             <= '0;
      select_s          <= '0;
      capture_s         <= '0;
      shift_s           <= '0;
      update_s          <= '0;
      reset_n_s         <= '0;
      tck_s_q           <= 1'b0;
      select_h          <= 1'b0;
      capture_h         <= 1'b0;
      shift_h           <= 1'b0;
      update_h          <= 1'b0;
      capture_latched_q <= 1'b0;
      shift_latched_q   <= 1'b0;
      captured_q        <= 1'b0;
      shifted_q         <= 1'b0;
      seen_at_update_q  <= 1'b0;
      update_event_q    <= 1'b0;
      req_valid_q       <= 1'b0;
    end else begin
      tck_s             <= {tck_s[0], tck_i};
      select_s          <= {select_s[0], select_i};
      capture_s         <= {capture_s[0], capture_en_i};
      shift_s           <= {shift_s[0], shift_en_i};
      update_s          <= {update_s[0], update_en_i};
      reset_n_s         <= {reset_n_s[0], reset_ni};
      tck_s_q           <= tck_s[1];
      select_h          <= select_s[1];
      capture_h         <= capture_s[1];
      shift_h           <= shift_s[1];
      update_h          <= update_s[1];
      if (sync_fall) begin
        capture_latched_q <= select_h && capture_h;
        shift_latched_q   <= select_h && shift_h;
      end

      // Capture, then shift, since the last update or client reset
      if (!reset_n_s[1] || (sync_fall && update_h)) begin
        captured_q <= 1'b0;
        shifted_q  <= 1'b0;
      end else if (sync_rise && capture_latched_q) begin
        captured_q <= 1'b1;
        shifted_q  <= 1'b0;
      end else if (sync_rise && shift_latched_q && captured_q) begin
        shifted_q <= 1'b1;
      end
      seen_at_update_q  <= shifted_q && reset_n_s[1];
      update_event_q    <= sync_update;
      req_valid_q       <= req.valid;
    end
  end

  logic req_rose;
  assign req_rose = rst_n && req.valid && !req_valid_q;

`ifdef CHECK_NO_COMMAND_BEFORE_CAPTURE
  no_command_before_capture :
  assert property (@(posedge clk_i) !req_rose || seen_at_update_q);
`endif

`ifdef CHECK_ONE_COMMAND_PER_UPDATE
  one_command_per_update :
  assert property (@(posedge clk_i) !req_rose || update_event_q);
`endif

  // ==========================================================================
  // Closed segment at the ports
  // ==========================================================================

`ifdef CHECK_CLOSED_SEGMENT_ONE_BIT
  // The network around the client: every TCK level lasts at least two
  // cycles, the segment ahead changes the scan input only while TCK is high,
  // and the TAP changes select and the enables right after a rising edge
  logic [1:0] tck_h;
  logic [3:0] enables_h;
  logic       si_h;
  logic [1:0] warm_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      tck_h     <= '0;
      enables_h <= '0;
      si_h      <= 1'b0;
      warm_q    <= '0;
    end else begin
      tck_h     <= {tck_h[0], tck_i};
      enables_h <= {select_i, capture_en_i, shift_en_i, update_en_i};
      si_h      <= si_i;
      if (warm_q != 2'd3) warm_q <= warm_q + 2'd1;
    end
  end

  logic raw_rise;
  logic raw_fall;

  assign raw_rise = tck_i && !tck_h[0];
  assign raw_fall = !tck_i && tck_h[0];

  always_comb begin
    if (rst_n) begin
      assume (!(tck_h[0] != tck_h[1] && tck_i != tck_h[0]));
      assume (si_i == si_h || tck_i);
      assume ({select_i, capture_en_i, shift_en_i, update_en_i} == enables_h || raw_rise);
    end
  end

  // A bit is taken at a rising edge that shifts the closed segment. The
  // unit acts on the edge two cycles later, when its SIB state is read.
  logic raw_shift_q;
  logic fall_seen_q;
  logic [1:0] pending_q;
  logic candidate_q;
  logic bit_q;
  logic tracked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      raw_shift_q     <= 1'b0;
      fall_seen_q     <= 1'b0;
      pending_q       <= '0;
      candidate_q     <= 1'b0;
      bit_q           <= 1'b0;
      tracked_q       <= 1'b0;
    end else begin
      if (raw_fall && warm_q == 2'd3) begin
        raw_shift_q     <= select_i && shift_en_i && !capture_en_i;
        fall_seen_q     <= 1'b1;
      end
      pending_q <= {pending_q[0], raw_rise && fall_seen_q && raw_shift_q && reset_ni};
      if (raw_rise) candidate_q <= si_h;
      if (raw_rise) tracked_q <= 1'b0;
      if (pending_q[1]) begin
        bit_q     <= candidate_q;
        tracked_q <= !u_ijtag.sib_update_q;
      end

      // A client reset clears the latched enables and the segment
      if (!reset_ni) begin
        raw_shift_q     <= 1'b0;
        pending_q       <= '0;
        tracked_q       <= 1'b0;
      end
    end
  end

  closed_segment_one_bit :
  assert property (@(posedge clk_i) !(rst_n && raw_rise && tracked_q) || so == bit_q);
`endif

endmodule
