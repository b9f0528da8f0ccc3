// ============================================================================
// amb_cut_replay_tb.sv : CUT stitching export and stimulus replay
// ============================================================================

module amb_cut_replay_tb;
  import amb_cut_pkg::*;

  parameter int unsigned CHAINS = 256;
  parameter int unsigned GROUPS = 8;
  parameter int unsigned MAX_LEN = 512;
  parameter int unsigned TP_CTRL = 16;
  parameter int unsigned TP_OBS = 16;

  localparam int unsigned LANES = lanes_for(CHAINS, MAX_LEN);
  localparam int unsigned FLOPS = flop_count(LANES);
  localparam amb_pkg::group_first_t GROUP_FIRST = amb_pkg::even_group_first(CHAINS, GROUPS);

  typedef logic [CHAINS-1:0] chains_t;
  typedef logic [GROUPS-1:0] groups_t;
  typedef logic [TP_CTRL-1:0] ctrl_t;
  typedef logic [TP_OBS-1:0] observe_t;

  // ==========================================================================
  // CUT
  // ==========================================================================

  logic                 clk = 1'b0;
  logic                 scan_en = 1'b1;
  chains_t              scan_in = '0;
  chains_t              scan_out;
  chains_t              chain_shift_en = '0;
  groups_t              capture_en = '0;
  ctrl_t                tp_ctrl_en = '0;
  observe_t             tp_obs_en = '0;
  chains_t              x_out;

  // The replay reads the scan outputs only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [FLOPS-1:0] state;
  logic     [FLOPS-1:0] x_flag;
  observe_t             obs_state;
  observe_t             obs_x_flag;
  /* verilator lint_on UNUSEDSIGNAL */

  amb_cut #(
      .CHAINS           (CHAINS),
      .GROUPS           (GROUPS),
      .GROUP_FIRST_CHAIN(GROUP_FIRST),
      .LANES            (LANES),
      .TP_CTRL          (TP_CTRL),
      .TP_OBS           (TP_OBS)
  ) u_cut (
      .clk_i           (clk),
      .scan_en_i       (scan_en),
      .scan_in_i       (scan_in),
      .scan_out_o      (scan_out),
      .chain_shift_en_i(chain_shift_en),
      .capture_en_i    (capture_en),
      .tp_ctrl_en_i    (tp_ctrl_en),
      .tp_obs_en_i     (tp_obs_en),
      .x_out_o         (x_out),
      .state_o         (state),
      .x_flag_o        (x_flag),
      .obs_state_o     (obs_state),
      .obs_x_flag_o    (obs_x_flag)
  );

  task automatic pulse();
    #5 clk = 1'b1;
    #5 clk = 1'b0;
  endtask

  // ==========================================================================
  // Stitching table
  // ==========================================================================

  // One chain per line: index, group, X chain, length, then the flop of
  // every cell from the scan-in end, observe cell j being flop FLOPS + j.
  // The tp line gives the test-point counts and the site parameters of
  // amb_cut_logic in hex.
  function automatic void write_table(string path);
    int          fd;
    chain_mask_t x_chains = x_chain_mask(CHAINS, LANES);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "amb_cut_replay_tb: cannot write %s", path);
    $fdisplay(fd, "build %0d %0d %0d %0d %0d %0d", CHAINS, GROUPS, MAX_LEN, LANES, FLOPS,
              functional_count(LANES));
    $fdisplay(fd, "ram %0d %0d %0d", ram_data_flop(LANES, 0), ram_stage_flop(LANES, 0), RAM_W);
    $fdisplay(fd, "tp %0d %0d %h %h %h", TP_CTRL, TP_OBS, ctrl_sites(LANES, TP_CTRL), ctrl_ones(
              LANES, TP_CTRL), obs_sites(LANES, TP_OBS));
    for (int unsigned c = 0; c < CHAINS; c++) begin
      $fwrite(fd, "chain %0d %0d %0d %0d", c, amb_pkg::group_of(c, GROUP_FIRST, GROUPS),
              x_chains[c], scan_length(CHAINS, LANES, TP_OBS, c));
      for (int unsigned i = 0; i < scan_length(CHAINS, LANES, TP_OBS, c); i++) begin
        $fwrite(fd, " %0d", scan_cell_flop(CHAINS, LANES, TP_OBS, c, i));
      end
      $fwrite(fd, "\n");
    end
    $fclose(fd);
  endfunction

  // ==========================================================================
  // Replay
  // ==========================================================================

  // Input lines are "S <shift_en> <scan_in>" for a shift tick and
  // "C <capture_en> <tp_ctrl_en> <tp_obs_en>" for one capture pulse, in hex. Every tick writes
  // "<scan_out> <x_out>" as sampled at the edge that ends it.
  task automatic replay(string stimulus_path, string response_path);
    int       stimulus;
    int       response;
    int       count;
    string    kind;
    chains_t  shift_value;
    chains_t  scan_value;
    groups_t  capture_value;
    ctrl_t    ctrl_value;
    observe_t observe_value;
    int       ticks = 0;
    int       captures = 0;

    stimulus = $fopen(stimulus_path, "r");
    response = $fopen(response_path, "w");
    if (stimulus == 0) $fatal(1, "amb_cut_replay_tb: cannot read %s", stimulus_path);
    if (response == 0) $fatal(1, "amb_cut_replay_tb: cannot write %s", response_path);

    count = $fscanf(stimulus, " %s", kind);
    while (count == 1) begin
      if (kind == "S") begin
        count = $fscanf(stimulus, " %h %h", shift_value, scan_value);
        if (count != 2) $fatal(1, "amb_cut_replay_tb: bad shift line after tick %0d", ticks);
        scan_en = 1'b1;
        capture_en = '0;
        chain_shift_en = shift_value;
        scan_in = scan_value;
        #1;
        $fdisplay(response, "%h %h", scan_out, x_out);
        pulse();
        ticks++;
      end else if (kind == "C") begin
        count = $fscanf(stimulus, " %h %h %h", capture_value, ctrl_value, observe_value);
        if (count != 3) $fatal(1, "amb_cut_replay_tb: bad capture line after tick %0d", ticks);
        scan_en = 1'b0;
        chain_shift_en = '0;
        capture_en = capture_value;
        tp_ctrl_en = ctrl_value;
        tp_obs_en = observe_value;
        pulse();
        captures++;
      end else begin
        $fatal(1, "amb_cut_replay_tb: unknown line kind %s", kind);
      end
      count = $fscanf(stimulus, " %s", kind);
    end
    chain_shift_en = '0;
    capture_en = '0;
    $fclose(stimulus);
    $fclose(response);
    $display("amb_cut_replay_tb: %0d ticks and %0d captures replayed", ticks, captures);
  endtask

  initial begin
    string path;
    string response_path;
    if ($value$plusargs("table=%s", path)) write_table(path);
    if ($value$plusargs("stimulus=%s", path)) begin
      if (!$value$plusargs("response=%s", response_path)) begin
        $fatal(1, "amb_cut_replay_tb: +stimulus needs +response");
      end
      replay(path, response_path);
    end
    $display("amb_cut_replay_tb: done");
    $finish;
  end

endmodule
