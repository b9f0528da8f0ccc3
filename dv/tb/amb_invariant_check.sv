// ============================================================================
// amb_invariant_check.sv : session invariants at the ports
// ============================================================================

module amb_invariant_check
  import amb_pkg::REG_CAPTURE;
  import amb_pkg::REG_MODE;
  import amb_tb_pkg::SCAN_PORTS;
  import amb_tb_pkg::scan_command_t;
  import amb_tb_pkg::tb_error;
#(
    parameter int unsigned CHAINS  = 256,
    parameter int unsigned GROUPS  = 8,
    parameter int unsigned SE_PIPE = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input logic [      15:0] paddr_i,
    input logic [      31:0] pwdata_i,
    input logic [       3:0] pstrb_i,
    input logic              pready_i,
    input logic              pslverr_i,
    input scan_command_t     scan_command_i[SCAN_PORTS],
    input int unsigned       scan_count_i  [SCAN_PORTS],
    input logic              scan_en_i,
    input logic              se_i,
    input logic [CHAINS-1:0] chain_shift_en_i,
    input logic [GROUPS-1:0] capture_en_i,
    input logic              sm_busy_i
);

  localparam logic [3:0]        SETTLE_RESET = 4'd2;
  localparam logic [GROUPS-1:0] ALL_GROUPS   = '1;
  localparam int unsigned       RUN_LIMIT    = 4095;

  // Set by a test whose upset may act on the units for two cycles before the
  // shadow check ends the session
  bit excused = 0;

  // ==========================================================================
  // Programmed capture settings
  // ==========================================================================

  // TDR and client writes are taken from amb_cmd_snoop in the cycle after
  // their update. A programming register is locked in a session, so a write
  // decoded while sm_busy_o is high is taken as refused. Writes of one cycle
  // apply in the order APB, TDR, client.
  logic [3:0]        settle_q;
  logic [1:0]        divider_q;
  logic              launch_on_shift_q;
  logic [GROUPS-1:0] group_enable_q;
  logic              write_ok;
  int unsigned       scan_taken_q[SCAN_PORTS];

  assign write_ok = psel_i && penable_i && pwrite_i && pready_i && !pslverr_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q          <= SETTLE_RESET;
      divider_q         <= '0;
      launch_on_shift_q <= 1'b0;
      group_enable_q    <= ALL_GROUPS;
      scan_taken_q      <= scan_count_i;
    end else begin
      logic [47:0] command;
      logic [3:0]  strobe;
      logic        taken;
      taken = 1'b0;
      if (write_ok) begin
        command = {paddr_i, pwdata_i};
        strobe  = pstrb_i;
        taken   = 1'b1;
      end
      for (int unsigned port = 0; port < SCAN_PORTS; port++) begin
        if (scan_taken_q[port] != scan_count_i[port]) begin
          scan_taken_q[port] <= scan_count_i[port];
          if (!sm_busy_i && scan_command_i[port].write) begin
            command = {scan_command_i[port].address, scan_command_i[port].data};
            strobe  = 4'b1111;
            taken   = 1'b1;
          end
        end
      end
      if (taken && command[47:34] == REG_CAPTURE[15:2]) begin
        if (strobe[0]) settle_q <= command[3:0];
      end else if (taken && command[47:34] == REG_MODE[15:2]) begin
        if (strobe[0]) begin
          divider_q         <= command[3:2];
          launch_on_shift_q <= command[6];
        end
        if (strobe[2]) group_enable_q <= command[16+:GROUPS];
      end
    end
  end

  // ==========================================================================
  // Cycle counts
  // ==========================================================================

  logic        se_q;
  logic        scan_en_q;
  logic        tick_q;
  int unsigned se_steady_q;
  int unsigned se_steady;
  int unsigned fall_age_q;
  int unsigned fall_age;
  int unsigned tick_gap_q;
  int unsigned tick_gap;
  logic        tick;

  assign tick = |chain_shift_en_i;

  // Zero in the first cycle with the new level of se
  assign se_steady = se_i != se_q ? 0 : se_steady_q + 1;

  // Zero in the first cycle after scan_en_o fell, counting on through its rise
  assign fall_age = scan_en_q && !scan_en_i ? 0 : fall_age_q + 1;

  // Cycles since the previous tick of the same load, RUN_LIMIT when none
  assign tick_gap = tick_gap_q == RUN_LIMIT ? RUN_LIMIT : tick_gap_q + 1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      se_q        <= 1'b0;
      scan_en_q   <= 1'b0;
      tick_q      <= 1'b0;
      se_steady_q <= RUN_LIMIT;
      fall_age_q  <= RUN_LIMIT;
      tick_gap_q  <= RUN_LIMIT;
    end else begin
      se_q        <= se_i;
      scan_en_q   <= scan_en_i;
      tick_q      <= tick;
      se_steady_q <= se_steady < RUN_LIMIT ? se_steady : RUN_LIMIT;
      fall_age_q  <= fall_age < RUN_LIMIT ? fall_age : RUN_LIMIT;
      if (!se_i) tick_gap_q <= RUN_LIMIT;
      else if (tick) tick_gap_q <= 0;
      else tick_gap_q <= tick_gap < RUN_LIMIT ? tick_gap : RUN_LIMIT;
    end
  end

  // ==========================================================================
  // Loads since each chain last shifted
  // ==========================================================================

  logic [CHAINS-1:0] shifted_q;
  int unsigned       idle_loads_q[CHAINS];
  int unsigned       longest_idle_q;
  int unsigned       loads_checked;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shifted_q      <= '0;
      longest_idle_q <= 0;
      foreach (idle_loads_q[c]) idle_loads_q[c] <= 0;
    end else if (!sm_busy_i) begin
      shifted_q      <= '0;
      longest_idle_q <= 0;
      foreach (idle_loads_q[c]) idle_loads_q[c] <= 0;
    end else if (se_q && !se_i) begin
      // Declared without initializers, which a static block would run only once
      int unsigned longest;
      int unsigned idle;
      longest = 0;
      for (int unsigned c = 0; c < CHAINS; c++) begin
        idle = shifted_q[c] ? 0 : idle_loads_q[c] + 1;
        idle_loads_q[c] <= idle;
        if (idle > longest) longest = idle;
      end
      longest_idle_q <= longest;
      shifted_q      <= '0;
      loads_checked++;
    end else begin
      shifted_q <= shifted_q | chain_shift_en_i;
    end
  end

  // ==========================================================================
  // Rules of every capture mode
  // ==========================================================================

  property every_chain_shifts;
    @(posedge clk_i) disable iff (!rst_ni || excused) $fell(se_i) && sm_busy_i |=> longest_idle_q < CHAINS;
  endproperty
  assert_every_chain_shifts :
  assert property (every_chain_shifts)
  else tb_error($sformatf("rotation invariant: a chain not shifted in %0d consecutive loads",
                          longest_idle_q));

  property shift_inside_scan;
    @(posedge clk_i) disable iff (!rst_ni || excused) tick |-> se_i;
  endproperty
  assert_shift_inside_scan :
  assert property (shift_inside_scan)
  else tb_error("scan invariant: chain_shift_en_o high while se is low");

  property capture_outside_scan;
    @(posedge clk_i) disable iff (!rst_ni || excused) (|capture_en_i) |-> !se_i;
  endproperty
  assert_capture_outside_scan :
  assert property (capture_outside_scan)
  else tb_error("settle invariant: capture_en_o high while se is high");

  // A tick due while scan_en_o is low and se still high is committed
  property committed_tick_on_time;
    @(posedge clk_i) disable iff (!rst_ni || excused)
      tick && !scan_en_i && tick_gap != RUN_LIMIT |-> tick_gap <= (1 << divider_q);
  endproperty
  assert_committed_tick_on_time :
  assert property (committed_tick_on_time)
  else tb_error($sformatf("committed tick held back: %0d cycles after the previous tick while scan_en_o is low, d %0d",
                          tick_gap, 1 << divider_q));

  // ==========================================================================
  // Stuck-at and launch-on-capture
  // ==========================================================================

  property capture_after_settle;
    @(posedge clk_i) disable iff (!rst_ni || excused)
      (|capture_en_i) && !launch_on_shift_q |-> se_steady >= settle_q;
  endproperty
  assert_capture_after_settle :
  assert property (capture_after_settle)
  else tb_error($sformatf("settle invariant: capture_en_o %0d cycles after se changed, SETTLE %0d",
                          se_steady, settle_q));

  // ==========================================================================
  // Launch-on-shift
  // ==========================================================================

  // se falls at the launch edge, so the cycle before the capture is a tick with se high
  property capture_after_launch;
    @(posedge clk_i) disable iff (!rst_ni || excused) (|capture_en_i) && launch_on_shift_q |-> se_q && tick_q;
  endproperty
  assert_capture_after_launch :
  assert property (capture_after_launch)
  else tb_error("launch-on-shift: capture_en_o not in the cycle after a tick with se high");

  property capture_on_enabled_groups;
    @(posedge clk_i) disable iff (!rst_ni || excused)
      (|capture_en_i) && launch_on_shift_q |-> capture_en_i == group_enable_q;
  endproperty
  assert_capture_on_enabled_groups :
  assert property (capture_on_enabled_groups)
  else tb_error($sformatf("launch-on-shift: capture_en_o %0h, enabled groups %0h", capture_en_i,
                          group_enable_q));

  // The settle of a launch-on-shift capture is kept at scan_en_o
  property capture_after_port_settle;
    @(posedge clk_i) disable iff (!rst_ni || excused)
      (|capture_en_i) && launch_on_shift_q |-> fall_age >= settle_q;
  endproperty
  assert_capture_after_port_settle :
  assert property (capture_after_port_settle)
  else tb_error($sformatf("launch-on-shift: capture_en_o %0d cycles after scan_en_o fell, SETTLE %0d",
                          fall_age, settle_q));

  final $display("INFO invariants: %0d loads checked for chain rotation", loads_checked);

endmodule
