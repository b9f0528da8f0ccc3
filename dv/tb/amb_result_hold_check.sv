// ============================================================================
// amb_result_hold_check.sv : safety-manager result outputs held between postings
// ============================================================================

module amb_result_hold_check
  import amb_pkg::REG_CTRL;
  import amb_tb_pkg::SCAN_PORTS;
  import amb_tb_pkg::scan_command_t;
  import amb_tb_pkg::tb_error;
(
  input logic          clk_i,
  input logic          rst_ni,
  input longint        cycle_i,
  input logic          run_i,
  input logic          isolate_i,
  input logic          psel_i,
  input logic          penable_i,
  input logic          pwrite_i,
  input logic [ 15:0]  paddr_i,
  input logic [ 31:0]  pwdata_i,
  input logic [  3:0]  pstrb_i,
  input logic          pready_i,
  input scan_command_t scan_command_i[SCAN_PORTS],
  input int unsigned   scan_count_i  [SCAN_PORTS],
  input logic          sm_busy_i,
  input logic          sm_done_i,
  input logic          sm_pass_i,
  input logic          sm_fail_i,
  input logic          sm_error_i,
  input logic [  7:0]  sm_fail_interval_i,
  input logic [  2:0]  sm_source_i
);

  // A CTRL write acts two cycles after it is performed, and a TDR or client
  // write may be performed one cycle after the cycle that amb_cmd_snoop
  // gives. No cycle is given for a clear to reach the outputs, so the one
  // after it acts and the next are both taken.
  localparam int unsigned SCAN_ACT    = 2;
  localparam int unsigned ERROR_LIMIT = 5;

  typedef struct packed {
    logic       done;
    logic       pass;
    logic       fail;
    logic       error;
    logic [7:0] fail_interval;
    logic [2:0] source;
  } result_t;

  function automatic result_t cleared(result_t value);
    return '{done: 1'b0, pass: 1'b0, fail: 1'b0, error: 1'b0, fail_interval: 8'd0, source: value.source};
  endfunction

  function automatic string image(result_t value);
    return $sformatf("done %0b pass %0b fail %0b error %0b interval %0d source %0d", value.done, value.pass,
                     value.fail, value.error, value.fail_interval, value.source);
  endfunction

  int unsigned errors;
  int unsigned postings;
  int unsigned starts;
  int unsigned clears;

  function automatic void hold_error(string message);
    if (errors++ < ERROR_LIMIT) tb_error($sformatf("result hold, cycle %0d: %s", cycle_i, message));
  endfunction

  // ==========================================================================
  // Clear commands from the three ports
  // ==========================================================================

  function automatic bit clear_command(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
    return address[15:2] == REG_CTRL[15:2] && strobe[0] && data[2];
  endfunction

  // APB: the clear acts in the cycle after the last APB cycle
  longint apb_act = -1000;

  always @(negedge clk_i) begin
    if (rst_ni && psel_i && penable_i && pwrite_i && pready_i && clear_command(paddr_i, pwdata_i, pstrb_i)) begin
      apb_act = cycle_i + 1;
    end
  end

  // TDR and client clears by their performed cycle
  int unsigned scan_seen[SCAN_PORTS];
  longint      scan_performed[SCAN_PORTS] = '{default: -1000};

  always @(negedge clk_i) begin
    for (int unsigned port = 0; port < SCAN_PORTS; port++) begin
      if (scan_seen[port] != scan_count_i[port]) begin
        scan_command_t command;
        command         = scan_command_i[port];
        scan_seen[port] = scan_count_i[port];
        if (command.write && clear_command(command.address, command.data, 4'b1111)) begin
          scan_performed[port] = command.performed;
        end
      end
    end
  end

  // A clear that acts in cycle C may show in C + 1 or C + 2
  function automatic bit shows_now(longint acting);
    return cycle_i == acting + 1 || cycle_i == acting + 2;
  endfunction

  function automatic bit scan_clear_shows(longint performed);
    return cycle_i >= performed + SCAN_ACT + 1 && cycle_i <= performed + SCAN_ACT + 3;
  endfunction

  // ==========================================================================
  // Outputs from cycle to cycle
  // ==========================================================================

  // An rst_ni pulse between two falling edges clears the outputs unseen
  bit reset_seen = 1;

  always @(negedge rst_ni) reset_seen = 1;

  result_t    result;
  result_t    result_q;
  logic [1:0] busy_q;
  logic [2:0] run_q;
  logic [1:0] isolate_q;
  bit         start_open;

  assign result = '{
      done: sm_done_i,
      pass: sm_pass_i,
      fail: sm_fail_i,
      error: sm_error_i,
      fail_interval: sm_fail_interval_i,
      source: sm_source_i
  };

  always @(negedge clk_i) begin
    if (!rst_ni || reset_seen) begin
      if (rst_ni && result != '0) hold_error($sformatf("outputs %s in the first cycle after rst_ni", image(result)));
      reset_seen = !rst_ni;
      start_open = 0;
    end else begin
      bit started;
      bit posted;
      bit clear_shows;
      bit clear_due;
      started     = sm_busy_i && !busy_q[0];
      posted      = sm_done_i && !result_q.done;
      clear_shows = shows_now(apb_act);
      foreach (scan_performed[port]) clear_shows |= scan_clear_shows(scan_performed[port]);

      // An APB clear that acted two cycles ago while idle has shown by now.
      // The sequencer was idle if sm_busy_o was low in the cycle after. A
      // bisection run keeps sm_busy_o low, so isolate_o stands for it, and
      // the ends of a run, which no port shows, are left out.
      clear_due = cycle_i == apb_act + 2 && !busy_q[0] && !run_i && run_q == '0 && !isolate_q[1];

      if (started) begin
        starts++;
        if (result != cleared(result) || result.source == 0) begin
          hold_error($sformatf("accepted start shows %s as sm_busy_o rises, cleared outputs and a source expected",
                               image(result)));
        end
        if (start_open) hold_error("start accepted before the last accepted start posted its result");
        start_open = 1;
      end else if (posted) begin
        postings++;
        if (!start_open) hold_error($sformatf("result %s posted without an accepted start", image(result)));
        if (result.source != result_q.source) begin
          hold_error($sformatf("sm_source_o changed from %0d to %0d at the posting", result_q.source, result.source));
        end
        if ((result.pass && result.fail) || (result.pass && result.error) ||
            (!result.fail && result.fail_interval != 0)) begin
          hold_error($sformatf("inconsistent result posted: %s", image(result)));
        end
        start_open = 0;
      end else if (result != result_q) begin
        if (clear_shows && !sm_busy_i && !isolate_i && !isolate_q[0] && result == cleared(result_q)) begin
          clears++;
        end else begin
          hold_error($sformatf("outputs changed from %s to %s with no posting, accepted start or clear while idle",
                               image(result_q), image(result)));
        end
      end else if (clear_due && result != cleared(result)) begin
        hold_error($sformatf("CTRL clear acted in cycle %0d while idle, outputs still %s", apb_act, image(result)));
      end
    end
    result_q  = rst_ni ? result : '0;
    busy_q    = {busy_q[0], rst_ni && sm_busy_i};
    run_q     = {run_q[1:0], rst_ni && run_i};
    isolate_q = {isolate_q[0], rst_ni && isolate_i};
  end

  final begin
    $display("INFO result hold: %0d accepted starts, %0d postings and %0d clears seen, %0d violations",
             starts, postings, clears, errors);
  end

endmodule
