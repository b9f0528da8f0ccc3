// ============================================================================
// amb_ijtag_net.sv : 1687 test network around the client
// ============================================================================

`timescale 1ps / 1ps

module amb_ijtag_net
  import amb_tb_pkg::tb_error;
#(
    parameter int unsigned BEFORE   = 3,
    parameter int unsigned AFTER    = 4,
    parameter int unsigned CLOCK_PS = 3125
) (
    output logic tck_o,
    output logic reset_no,
    output logic select_o,
    output logic capture_en_o,
    output logic shift_en_o,
    output logic update_en_o,
    output logic si_o,
    input  logic so_i,
    output logic tdo_o,
    input  logic rst_ni
);

  // ==========================================================================
  // TCK generator
  // ==========================================================================

  // Phases in clk_i cycles, offset in ps from the clk_i rising edges
  int unsigned high_cycles = 2;
  int unsigned low_cycles = 2;
  int unsigned phase_ps = 0;
  int unsigned skew_ps = 0;

  // Delay in ps from a TCK rising edge to the change of si_o. A value above
  // three clk_i cycles stands for another client of this design in front.
  int unsigned si_lag_ps = 0;

  initial begin
    void'($value$plusargs("IJTAG_TCK_HIGH=%d", high_cycles));
    void'($value$plusargs("IJTAG_TCK_LOW=%d", low_cycles));
    void'($value$plusargs("IJTAG_PHASE=%d", phase_ps));
    void'($value$plusargs("IJTAG_SI_LAG=%d", si_lag_ps));
    tck_o = 1'b0;
    #(CLOCK_PS + phase_ps % CLOCK_PS);
    forever begin
      tck_o = 1'b1;
      #(high_cycles * CLOCK_PS);
      tck_o = 1'b0;
      #(low_cycles * CLOCK_PS + skew_ps);
      skew_ps = 0;
    end
  end

  // Moves every later TCK edge by ps, at the next low phase
  function automatic void delay_tck(int unsigned ps);
    skew_ps  = ps;
    phase_ps = (phase_ps + ps) % CLOCK_PS;
  endfunction

  // ==========================================================================
  // Tester side
  // ==========================================================================

  logic tdi = 1'b0;
  logic net_reset_n = 1'b1;

  initial begin
    select_o     = 1'b0;
    capture_en_o = 1'b0;
    shift_en_o   = 1'b0;
    update_en_o  = 1'b0;
  end

  assign reset_no = net_reset_n;

  // ==========================================================================
  // Plain segments and the TDO flop
  // ==========================================================================

  logic [BEFORE-1:0] before_q;
  logic [ AFTER-1:0] after_q;
  logic              tdo_q;

  always @(posedge tck_o or negedge net_reset_n) begin
    if (!net_reset_n) begin
      before_q <= '0;
      after_q  <= '0;
    end else if (shift_en_o) begin
      before_q <= {tdi, before_q[BEFORE-1:1]};
      after_q  <= {so_i, after_q[AFTER-1:1]};
    end
  end

  // Retiming flop of the TAP, outside the network reset
  always @(negedge tck_o) tdo_q <= after_q[0];

  logic si_late = 1'b0;

  always @(posedge tck_o or negedge net_reset_n) begin
    if (!net_reset_n) begin
      si_late = 1'b0;
    end else if (si_lag_ps > 0) begin
      #(si_lag_ps);
      si_late = before_q[0];
    end
  end

  assign si_o  = si_lag_ps > 0 ? si_late : before_q[0];
  assign tdo_o = tdo_q;

  // ==========================================================================
  // Scan output timing
  // ==========================================================================

  // ijtag_so_o may change only two to three clk_i cycles after a TCK rising
  // edge, or fall while a reset is low or within four cycles after it, because
  // ijtag_reset_ni is synchronized too. With a high phase of four cycles a
  // falling-edge TDO flop right after the client takes the same bit as the
  // after segment takes at the next rising edge.
  realtime rise_time = 0;
  realtime fall_time = 0;
  realtime reset_time = 0;
  logic    falling_q;

  always @(posedge net_reset_n or negedge net_reset_n or posedge rst_ni or negedge rst_ni) begin
    reset_time = $realtime;
  end

  always @(negedge tck_o) begin
    falling_q = so_i;
    fall_time = $realtime;
  end

  always @(posedge tck_o) begin
    if (high_cycles >= 4 && shift_en_o && net_reset_n && rst_ni && reset_time < fall_time &&
        fall_time > rise_time && so_i !== falling_q) begin
      tb_error($sformatf("ijtag_so_o %0b at a TCK rising edge, %0b at the falling edge before it",
                         so_i, falling_q));
    end
    rise_time = $realtime;
  end

  always @(so_i) begin
    realtime delay;
    delay = $realtime - rise_time;
    if (net_reset_n && rst_ni && !(so_i == 1'b0 && $realtime - reset_time <= 4 * CLOCK_PS) &&
        (delay < 2 * CLOCK_PS || delay > 3 * CLOCK_PS)) begin
      tb_error($sformatf("ijtag_so_o changed to %0b %0.0f ps after the TCK rising edge, %0d to %0d expected",
                         so_i, delay, 2 * CLOCK_PS, 3 * CLOCK_PS));
    end
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================

  localparam int OP_FULL           = 0;
  localparam int OP_NO_CAPTURE     = 1;
  localparam int OP_NO_SHIFT       = 2;
  localparam int OP_NO_UPDATE      = 3;
  localparam int OP_CAPTURE_ONLY   = 4;
  localparam int OP_UPDATE_ONLY    = 5;
  localparam int OP_SHIFT_ONLY     = 6;
  localparam int OP_SHORT          = 7;
  localparam int OP_LONG           = 8;

  localparam int AT_IDLE_CLOSED    = 0;
  localparam int AT_IDLE_OPEN      = 1;
  localparam int AT_SHIFT_CLOSED   = 2;
  localparam int AT_SHIFT_OPEN     = 3;
  localparam int AT_UPDATE_CLOSED  = 4;
  localparam int AT_COMMAND        = 5;

  localparam int MEET_CLIENT       = 0;
  localparam int MEET_APB          = 1;
  localparam int MEET_CROSSED      = 2;

  covergroup cg_ijtag_scan with function sample (int open, int operation);
    cp_sib : coverpoint open {
      bins closed = {0};
      bins open   = {1};
    }
    cp_operation : coverpoint operation {
      bins capture_shift_update = {OP_FULL};
      bins shift_update         = {OP_NO_CAPTURE};
      bins capture_update       = {OP_NO_SHIFT};
      bins capture_shift        = {OP_NO_UPDATE};
      bins capture_only         = {OP_CAPTURE_ONLY};
      bins update_only          = {OP_UPDATE_ONLY};
      bins shift_only           = {OP_SHIFT_ONLY};
      bins short_shift          = {OP_SHORT};
      bins long_shift           = {OP_LONG};
    }
    sib_x_operation : cross cp_sib, cp_operation;
  endgroup

  covergroup cg_ijtag_reset with function sample (int domain, int activity);
    cp_domain : coverpoint domain {
      bins ijtag_reset_ni = {0};
      bins rst_ni         = {1};
    }
    cp_activity : coverpoint activity {
      bins idle_closed   = {AT_IDLE_CLOSED};
      bins idle_open     = {AT_IDLE_OPEN};
      bins shift_closed  = {AT_SHIFT_CLOSED};
      bins shift_open    = {AT_SHIFT_OPEN};
      bins update_closed = {AT_UPDATE_CLOSED};
      bins command       = {AT_COMMAND};
    }
    domain_x_activity : cross cp_domain, cp_activity;
  endgroup

  covergroup cg_ijtag_meet with function sample (int store, int outcome);
    cp_target : coverpoint store {
      bins register = {0};
      bins store    = {1};
    }
    cp_outcome : coverpoint outcome {
      bins client  = {MEET_CLIENT};
      bins apb     = {MEET_APB};
      bins crossed = {MEET_CROSSED};
    }
    target_x_outcome : cross cp_target, cp_outcome;
  endgroup

  cg_ijtag_scan  scan_cg  = new();
  cg_ijtag_reset reset_cg = new();
  cg_ijtag_meet  meet_cg  = new();

  function automatic void sample_scan(bit open, bit capture, int unsigned shift, bit update,
                                      int unsigned length);
    int operation;
    if (capture && shift == length && update) operation = OP_FULL;
    else if (capture && shift > 0 && shift < length && update) operation = OP_SHORT;
    else if (capture && shift > length && update) operation = OP_LONG;
    else if (!capture && shift > 0 && update) operation = OP_NO_CAPTURE;
    else if (capture && shift == 0 && update) operation = OP_NO_SHIFT;
    else if (capture && shift > 0 && !update) operation = OP_NO_UPDATE;
    else if (capture && shift == 0 && !update) operation = OP_CAPTURE_ONLY;
    else if (!capture && shift == 0 && update) operation = OP_UPDATE_ONLY;
    else if (!capture && shift > 0 && !update) operation = OP_SHIFT_ONLY;
    else return;
    scan_cg.sample(int'(open), operation);
  endfunction

  function automatic void sample_reset(bit block, int activity);
    reset_cg.sample(int'(block), activity);
  endfunction

  function automatic void sample_meet(bit store, int outcome);
    meet_cg.sample(int'(store), outcome);
  endfunction

endmodule
