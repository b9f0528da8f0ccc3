// ============================================================================
// amb_cmd_snoop.sv : TDR and 1687 client commands seen at the pins
// ============================================================================

module amb_cmd_snoop
  import amb_tb_pkg::*;
(
  input  logic          rst_ni,
  input  longint        cycle_i,
  input  logic          tck_i,
  input  logic          tdi_i,
  input  logic          tdr_select_i,
  input  logic          capture_dr_i,
  input  logic          shift_dr_i,
  input  logic          update_dr_i,
  input  logic          tap_reset_i,
  input  logic          ijtag_tck_i,
  input  logic          ijtag_reset_ni,
  input  logic          ijtag_select_i,
  input  logic          ijtag_capture_en_i,
  input  logic          ijtag_shift_en_i,
  input  logic          ijtag_update_en_i,
  input  logic          ijtag_si_i,
  output scan_command_t command_o[SCAN_PORTS],
  output int unsigned   count_o  [SCAN_PORTS]
);

  // Cycles from the one in which TCK falls in the update to the one in which
  // the command is performed. A TCK edge inside the sampling window of the
  // first synchronizer flop makes it one cycle later, which users allow for.
  localparam int unsigned PERFORM_LAG = 4;

  // The counts run on through resets, so a user takes its own copy at reset
  initial begin
    foreach (count_o[port]) begin
      count_o[port]   = 0;
      command_o[port] = '0;
    end
  end

  // A refusal inside the block (a lock, or a command still in progress) does
  // not show here, so every update that the port acts on is reported
  function automatic void report(scan_port_e port, logic [49:0] bits);
    command_o[port] = '{
        port:      port,
        write:     bits[48],
        address:   bits[47:32],
        data:      bits[31:0],
        update:    cycle_i,
        performed: cycle_i + PERFORM_LAG
    };
    count_o[port]++;
  endfunction

  // Capture value after a command: no error, its address and write flag, and
  // zero data after a write. Read data does not reach these pins, so a read
  // keeps the bits shifted in with it.
  function automatic logic [49:0] result_of(logic [49:0] bits);
    return {1'b0, bits[48:32], bits[48] ? 32'd0 : bits[31:0]};
  endfunction

  // ==========================================================================
  // Test-data register
  // ==========================================================================

  // Update-DR acts only after a Capture-DR since the last reset
  logic [49:0] tdr_shift;
  logic [49:0] tdr_result;
  logic        tdr_captured;

  always @(posedge tck_i or posedge tap_reset_i or negedge rst_ni) begin
    if (tap_reset_i || !rst_ni) begin
      tdr_captured <= 1'b0;
    end else if (tdr_select_i && capture_dr_i) begin
      tdr_shift    <= tdr_result;
      tdr_captured <= 1'b1;
    end else if (tdr_select_i && shift_dr_i) begin
      tdr_shift <= {tdi_i, tdr_shift[49:1]};
    end
  end

  always @(negedge tck_i or posedge tap_reset_i or negedge rst_ni) begin
    if (tap_reset_i || !rst_ni) begin
      tdr_result <= '0;
    end else if (tdr_select_i && update_dr_i && tdr_captured) begin
      tdr_result <= result_of(tdr_shift);
      report(PORT_TDR, tdr_shift);
    end
  end

  // ==========================================================================
  // 1687 client
  // ==========================================================================

  // Scan path from ijtag_si_i: command, status, SIB. The command and status
  // registers take part only while the SIB's update stage is open.
  logic        sib_shift;
  logic        sib_open;
  logic [31:0] status_shift;
  logic [49:0] command_shift;
  logic [49:0] client_result;

  // A capture and then a shift with the client selected since the last
  // update or reset, which an update needs to act
  logic        client_captured;
  logic        client_scanned;

  // Select and update enable as held in the TCK high phase. The client takes
  // them before the falling edge, so a select that drops at that edge, as
  // behind a parent SIB, still lets the update act.
  logic        select_high;
  logic        update_high;

  always_latch begin
    if (ijtag_tck_i) begin
      select_high = ijtag_select_i;
      update_high = ijtag_update_en_i;
    end
  end

  always @(posedge ijtag_tck_i or negedge ijtag_tck_i or negedge ijtag_reset_ni or negedge rst_ni) begin
    if (!ijtag_reset_ni || !rst_ni) begin
      sib_shift       <= 1'b0;
      sib_open        <= 1'b0;
      command_shift   <= '0;
      client_result   <= '0;
      client_captured <= 1'b0;
      client_scanned  <= 1'b0;

    // Capture and shift
    end else if (ijtag_tck_i) begin
      if (ijtag_select_i && ijtag_capture_en_i) begin
        sib_shift       <= sib_open;
        client_captured <= 1'b1;
        if (sib_open) command_shift <= client_result;
      end else if (ijtag_select_i && ijtag_shift_en_i) begin
        client_scanned <= client_captured;
        if (sib_open) begin
          sib_shift     <= status_shift[0];
          status_shift  <= {command_shift[0], status_shift[31:1]};
          command_shift <= {ijtag_si_i, command_shift[49:1]};
        end else begin
          sib_shift <= ijtag_si_i;
        end
      end

    // Update, which clears the record whether it acts or not
    end else if (update_high) begin
      if (select_high && client_scanned) begin
        if (sib_open) begin
          client_result <= result_of(command_shift);
          report(PORT_CLIENT, command_shift);
        end
        sib_open <= sib_shift;
      end
      client_captured <= 1'b0;
      client_scanned  <= 1'b0;
    end
  end

  final begin
    $display("INFO command snoop: %0d TDR and %0d client commands decoded", count_o[PORT_TDR],
             count_o[PORT_CLIENT]);
  end

endmodule
