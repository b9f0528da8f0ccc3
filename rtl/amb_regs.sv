// ============================================================================
// amb_regs.sv : APB4 slave, TDR and 1687 client ports, store window
// ============================================================================

`include "amb_assert.svh"

module amb_regs
  import amb_pkg::*;
#(
  parameter int unsigned CHAINS      = 256,
  parameter int unsigned MAX_LEN     = 512,
  parameter int unsigned PRPG_W      = 64,
  parameter int unsigned MISR_W      = 64,
  parameter int unsigned GROUPS      = 8,
  parameter int unsigned CHANNELS    = 8,
  parameter int unsigned SEEDS       = 64,
  parameter int unsigned INTERVALS   = 64,
  parameter int unsigned STORE_WORDS = 512,
  parameter int unsigned SE_PIPE     = 2,
  parameter int unsigned PHASES      = 4,
  parameter int unsigned TP_CTRL     = 16,
  parameter int unsigned TP_OBS      = 16,
  parameter int unsigned PWR_LIMIT   = 255
) (
  input logic clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB4 slave
  input  logic                psel_i,
  input  logic                penable_i,
  input  logic                pwrite_i,
  // Registers are word aligned, so PADDR[1:0] is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [  APB_AW-1:0] paddr_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [  APB_DW-1:0] pwdata_i,
  input  logic [APB_DW/8-1:0] pstrb_i,
  // Protection attributes are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [         2:0] pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                pready_o,
  output logic [  APB_DW-1:0] prdata_o,
  output logic                pslverr_o,

  // Register and store commands of the TDR and the 1687 client
  input  bus_req_t tdr_req_i,
  output bus_rsp_t tdr_rsp_o,
  input  bus_req_t ijtag_req_i,
  output bus_rsp_t ijtag_rsp_o,

  // Session control
  input  logic                      sm_start_i,
  input  logic                      sm_abort_i,
  input  logic                      busy_i,
  input  logic                      shadow_load_i,
  input  status_t                   status_i,
  input  bisect_result_t            bisect_result_i,
  output cfg_t                      cfg_o,
  output cmd_t                      cmd_o,
  output logic           [IRQS-1:0] irq_clear_o,
  output logic           [IRQS-1:0] irq_enable_o,

  // Register parity
  output reg_parity_t       program_parity_o,
  output logic              shadow_timing_fail_o,
  output logic        [7:0] shadow_timing_index_o,
  output reg_parity_t       shadow_parity_o,
  output logic              dump_block_o,

  // Store window, and the log entry of a port read that fails its parity
  output apb_store_req_t apb_store_req_o,
  input  apb_store_rsp_t apb_store_rsp_i,
  output err_report_t    port_err_o
);

  if (STORE_WORDS != 512 && STORE_WORDS != 1024 && STORE_WORDS != 2048 && STORE_WORDS != 4096)
  begin : g_bad_store
    $error("STORE_WORDS must be 512, 1024, 2048 or 4096");
  end

  // ==========================================================================
  // Store window decode
  // ==========================================================================

  localparam int unsigned WORD_LSB = 3;
  localparam int unsigned LANE_LSB = 2;

  function automatic logic in_window(logic [APB_AW-1:2] index);
    return {index, 2'b00} >= STORE_WINDOW;
  endfunction

  // The window ends at word STORE_WORDS, below the end of the APB space
  function automatic logic beyond_store(logic [APB_AW-2:WORD_LSB] word);
    return 32'(word) >= STORE_WORDS;
  endfunction

  // ==========================================================================
  // Register file
  // ==========================================================================

  logic [   PORTS-1:0]               take;
  logic [   PORTS-1:0][  APB_AW-1:2] take_addr;
  logic [   PORTS-1:0]               commit;
  logic [   PORTS-1:0]               write;
  logic [   PORTS-1:0][         2:0] entry;
  logic [   PORTS-1:0][  APB_DW-1:0] wdata;
  logic [   PORTS-1:0][APB_DW/8-1:0] strb;
  logic [   PORTS-1:0]               reg_error;
  logic [   PORTS-1:0][  APB_DW-1:0] reg_rdata;

  logic                              apb_take;
  logic                              apb_commit;
  logic [  APB_AW-2:2]               apb_addr_q;
  logic                              apb_write_q;
  logic [  APB_DW-1:0]               apb_wdata_q;
  logic [APB_DW/8-1:0]               apb_strb_q;
  logic [         1:0]               store_inject;
  logic [         1:0]               store_injected;

  assign take[PORT_APB]      = apb_take;
  assign take_addr[PORT_APB] = paddr_i[APB_AW-1:2];
  assign commit[PORT_APB]    = apb_commit;
  assign write[PORT_APB]     = apb_write_q;
  assign entry[PORT_APB]     = apb_addr_q[4:2];
  assign wdata[PORT_APB]     = apb_wdata_q;
  assign strb[PORT_APB]      = apb_strb_q;
  assign strb[PORT_TDR]      = '1;
  assign strb[PORT_IJTAG]    = '1;

  amb_regfile #(
    .CHAINS     (CHAINS),
    .MAX_LEN    (MAX_LEN),
    .PRPG_W     (PRPG_W),
    .MISR_W     (MISR_W),
    .GROUPS     (GROUPS),
    .CHANNELS   (CHANNELS),
    .SEEDS      (SEEDS),
    .INTERVALS  (INTERVALS),
    .STORE_WORDS(STORE_WORDS),
    .SE_PIPE    (SE_PIPE),
    .PHASES     (PHASES),
    .TP_CTRL    (TP_CTRL),
    .TP_OBS     (TP_OBS),
    .PWR_LIMIT  (PWR_LIMIT)
  ) u_regfile (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .take_i               (take),
    .take_addr_i          (take_addr),
    .commit_i             (commit),
    .write_i              (write),
    .entry_i              (entry),
    .wdata_i              (wdata),
    .strb_i               (strb),
    .error_o              (reg_error),
    .rdata_o              (reg_rdata),
    .sm_start_i           (sm_start_i),
    .sm_abort_i           (sm_abort_i),
    .busy_i               (busy_i),
    .shadow_load_i        (shadow_load_i),
    .status_i             (status_i),
    .bisect_i             (bisect_result_i),
    .cfg_o                (cfg_o),
    .cmd_o                (cmd_o),
    .irq_clear_o          (irq_clear_o),
    .irq_enable_o         (irq_enable_o),
    .program_parity_o     (program_parity_o),
    .shadow_timing_fail_o (shadow_timing_fail_o),
    .shadow_timing_index_o(shadow_timing_index_o),
    .shadow_parity_o      (shadow_parity_o),
    .dump_block_o         (dump_block_o),
    .store_inject_o       (store_inject),
    .store_injected_i     (store_injected)
  );

  // ==========================================================================
  // TDR and 1687 client ports
  // ==========================================================================

  logic [PORTS-1:0]             store_want;
  logic [PORTS-1:0]             store_done;
  logic [PORTS-1:0][STORE_AW:0] store_addr;

  amb_bus_port #(
    .STORE_WORDS(STORE_WORDS)
  ) u_tdr_port (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .bus_req_i    (tdr_req_i),
    .bus_rsp_o    (tdr_rsp_o),
    .busy_i       (busy_i),
    .take_o       (take[PORT_TDR]),
    .take_addr_o  (take_addr[PORT_TDR]),
    .commit_o     (commit[PORT_TDR]),
    .write_o      (write[PORT_TDR]),
    .entry_o      (entry[PORT_TDR]),
    .wdata_o      (wdata[PORT_TDR]),
    .reg_error_i  (reg_error[PORT_TDR]),
    .reg_rdata_i  (reg_rdata[PORT_TDR]),
    .store_want_o (store_want[PORT_TDR]),
    .store_addr_o (store_addr[PORT_TDR]),
    .store_done_i (store_done[PORT_TDR]),
    .store_error_i(apb_store_rsp_i.error),
    .store_rdata_i(apb_store_rsp_i.rdata)
  );

  amb_bus_port #(
    .STORE_WORDS(STORE_WORDS)
  ) u_ijtag_port (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .bus_req_i    (ijtag_req_i),
    .bus_rsp_o    (ijtag_rsp_o),
    .busy_i       (busy_i),
    .take_o       (take[PORT_IJTAG]),
    .take_addr_o  (take_addr[PORT_IJTAG]),
    .commit_o     (commit[PORT_IJTAG]),
    .write_o      (write[PORT_IJTAG]),
    .entry_o      (entry[PORT_IJTAG]),
    .wdata_o      (wdata[PORT_IJTAG]),
    .reg_error_i  (reg_error[PORT_IJTAG]),
    .reg_rdata_i  (reg_rdata[PORT_IJTAG]),
    .store_want_o (store_want[PORT_IJTAG]),
    .store_addr_o (store_addr[PORT_IJTAG]),
    .store_done_i (store_done[PORT_IJTAG]),
    .store_error_i(apb_store_rsp_i.error),
    .store_rdata_i(apb_store_rsp_i.rdata)
  );

  // ==========================================================================
  // Store port
  // ==========================================================================

  // A free port goes to the first port that wants it, in access order, and
  // the owner keeps it until ready
  logic                                 store_held_q;
  logic        [$clog2(PORTS)-1:0]      store_owner_q;
  logic        [$clog2(PORTS)-1:0]      store_owner;
  logic        [        PORTS-1:0]      inject_take;
  logic        [        PORTS-1:0][1:0] inject_taken;
  logic        [        PORTS-1:0][1:0] inject_held_q;
  logic                                 apb_first_q;
  err_report_t                          port_err_q;

  assign store_addr[PORT_APB] = apb_addr_q[LANE_LSB+:STORE_AW+1];

  always_comb begin
    store_owner = store_owner_q;
    if (!store_held_q) begin
      store_owner = $clog2(PORTS)'(PORTS - 1);
      for (int p = PORTS - 1; p >= 0; p--) begin
        if (store_want[p]) store_owner = $clog2(PORTS)'(p);
      end
    end
  end

  // Store injection is taken when a write is presented: in the first access
  // cycle for APB unless the lock refuses it there, even while another port
  // holds the store port, and in the cycle in which it gets the port for the
  // TDR and the client. The bits are then held with the request until it is
  // ready.
  always_comb begin
    inject_take           = '0;
    inject_take[PORT_APB] = apb_first_q && apb_write_q && !busy_i;
    for (int p = 0; p < PORTS; p++) begin
      if (p != PORT_APB) begin
        inject_take[p] = !store_held_q && store_want[p] && write[p] && 32'(store_owner) == p;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      inject_taken[p] = inject_take[p] ? store_inject : inject_held_q[p];
    end
  end

  always_comb begin
    apb_store_req_o.valid  = store_want[store_owner];
    apb_store_req_o.write  = write[store_owner];
    apb_store_req_o.addr   = store_addr[store_owner];
    apb_store_req_o.wdata  = wdata[store_owner];
    apb_store_req_o.inject = apb_store_req_o.write ? inject_taken[store_owner] : '0;
  end

  // At most one write is presented per cycle, the APB one in its first
  // access cycle or another port at a free store port
  always_comb begin
    store_injected = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (inject_take[p]) store_injected = store_injected | store_inject;
    end
  end

  always_comb begin
    store_done              = '0;
    store_done[store_owner] = apb_store_rsp_i.ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_held_q  <= 1'b0;
      store_owner_q <= '0;
      inject_held_q <= '0;
    end else begin
      store_held_q  <= apb_store_req_o.valid && !apb_store_rsp_i.ready;
      store_owner_q <= store_owner;
      for (int p = 0; p < PORTS; p++) begin
        if (store_done[p]) inject_held_q[p] <= '0;
        else inject_held_q[p] <= inject_taken[p];
      end
    end
  end

  // Port read failures
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_err_q <= '0;
    end else begin
      port_err_q.valid <= apb_store_rsp_i.ready && !apb_store_req_o.write && apb_store_rsp_i.error;
      port_err_q.code  <= ERR_STORE_PARITY;
      unique case (32'(store_owner))
        PORT_APB: port_err_q.source <= SRC_APB;
        PORT_TDR: port_err_q.source <= SRC_TDR;
        default:  port_err_q.source <= SRC_IJTAG;
      endcase
      port_err_q.detail <= {3'b000, apb_store_req_o.addr[0], apb_store_req_o.addr[STORE_AW:1]};
    end
  end

  assign port_err_o = port_err_q;

  // ==========================================================================
  // APB engine
  // ==========================================================================

  // The request is taken in the setup cycle and the register file is accessed
  // in the first access cycle, so PREADY rises in the second. A transfer that
  // was already in its access phase when reset ended is taken the same way.
  // A store write is performed in its first access cycle, so the lock is
  // judged there and a locked write answers in the next cycle, like a
  // register write.
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_ACCESS,
    APB_STORE,
    APB_RESPOND
  } apb_state_e;

  apb_state_e              apb_state_q;
  logic                    apb_window_q;
  logic                    pready_q;
  logic       [APB_DW-1:0] prdata_q;
  logic                    pslverr_q;
  logic                    apb_beyond;
  logic                    apb_store_error;
  logic                    apb_to_store;
  logic                    apb_locked;

  assign apb_take             = apb_state_q == APB_IDLE && psel_i;
  assign apb_beyond           = beyond_store(paddr_i[APB_AW-2:WORD_LSB]);
  assign apb_store_error      = apb_beyond || (pwrite_i && pstrb_i != '1);
  assign apb_to_store         = in_window(paddr_i[APB_AW-1:2]) && !apb_store_error;
  assign apb_commit           = apb_state_q == APB_ACCESS && !apb_window_q;
  assign apb_locked           = apb_first_q && apb_write_q && busy_i;
  assign store_want[PORT_APB] = apb_state_q == APB_STORE && !apb_locked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q  <= APB_IDLE;
      apb_addr_q   <= '0;
      apb_write_q  <= 1'b0;
      apb_wdata_q  <= '0;
      apb_strb_q   <= '0;
      apb_window_q <= 1'b0;
      pready_q     <= 1'b0;
      prdata_q     <= '0;
      pslverr_q    <= 1'b0;
      apb_first_q  <= 1'b0;
    end else begin
      apb_first_q <= apb_take && apb_to_store;
      unique case (apb_state_q)
        APB_IDLE: begin
          if (apb_take) begin
            apb_addr_q   <= paddr_i[APB_AW-2:2];
            apb_write_q  <= pwrite_i;
            apb_wdata_q  <= pwdata_i;
            apb_strb_q   <= pstrb_i;
            apb_window_q <= in_window(paddr_i[APB_AW-1:2]);
            if (apb_to_store) apb_state_q <= APB_STORE;
            else apb_state_q <= APB_ACCESS;
          end
        end

        // A window access lands here only when it failed its checks
        APB_ACCESS: begin
          pready_q <= 1'b1;
          pslverr_q <= apb_window_q || reg_error[PORT_APB];
          prdata_q    <= (apb_window_q || apb_write_q || reg_error[PORT_APB]) ? '0 :
              reg_rdata[PORT_APB];
          apb_state_q <= APB_RESPOND;
        end

        APB_STORE: begin
          if (apb_locked) begin
            pready_q    <= 1'b1;
            pslverr_q   <= 1'b1;
            prdata_q    <= '0;
            apb_state_q <= APB_RESPOND;
          end else if (store_done[PORT_APB]) begin
            pready_q    <= 1'b1;
            pslverr_q   <= !apb_write_q && apb_store_rsp_i.error;
            prdata_q    <= apb_write_q ? '0 : apb_store_rsp_i.rdata;
            apb_state_q <= APB_RESPOND;
          end
        end

        APB_RESPOND: begin
          pready_q    <= 1'b0;
          pslverr_q   <= 1'b0;
          prdata_q    <= '0;
          apb_state_q <= APB_IDLE;
        end

        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Ports ahead of the owner in access order that also want the store
  logic [PORTS-1:0] store_want_ahead;

  assign store_want_ahead = store_want & ((PORTS'(1) << store_owner) - PORTS'(1));

  `AMB_ASSERT(apb_enable_needs_select, penable_i |-> psel_i)
  `AMB_ASSERT(apb_request_stable, psel_i && penable_i && !pready_o |=> $stable
                                  ({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `AMB_ASSERT(pready_one_cycle, pready_o |=> !pready_o)
  `AMB_ASSERT(pready_in_access, pready_o |-> psel_i && penable_i)
  `AMB_ASSERT(store_request_held,
              apb_store_req_o.valid && !apb_store_rsp_i.ready |=> apb_store_req_o.valid && $stable
              (apb_store_req_o))
  `AMB_ASSERT(store_ready_requested, apb_store_rsp_i.ready |-> apb_store_req_o.valid)
  `AMB_ASSERT(store_request_checked,
              apb_store_req_o.valid |-> 32'(apb_store_req_o.addr) < 2 * STORE_WORDS)
  `AMB_ASSERT(store_owner_kept,
              apb_store_req_o.valid && !apb_store_rsp_i.ready |=> store_owner == $past(store_owner))
  `AMB_ASSERT(
      store_owner_first,
      !store_held_q && store_want != '0 |-> store_want[store_owner] && store_want_ahead == '0)
  `AMB_ASSERT(store_done_one_port, $onehot0(store_done))
  `AMB_ASSERT(store_owner_in_range, 32'(store_owner) < PORTS)
  `AMB_ASSERT_KNOWN(pready_known, pready_o)
  `AMB_ASSERT_KNOWN(pslverr_known, pslverr_o)
  `AMB_ASSERT_KNOWN(store_valid_known, apb_store_req_o.valid)
  `AMB_COVER(store_port_contended, $countones(store_want) >= 2)
  `AMB_COVER(store_port_three_way, !store_held_q && store_want == '1)
  `AMB_ASSERT(inject_only_writes, apb_store_req_o.inject != '0 |-> apb_store_req_o.write)
  `AMB_ASSERT_KNOWN(port_err_known, port_err_o.valid)
  `AMB_COVER(apb_error, pready_o && pslverr_o)
  `AMB_COVER(store_read_parity_error, port_err_o.valid)
  `AMB_COVER(store_write_injected, store_injected != '0)
  `AMB_COVER(apb_injected_while_waiting,
             inject_take[PORT_APB] && 32'(store_owner) != PORT_APB && store_inject != '0)
  `AMB_ASSERT(one_store_take, $onehot0(inject_take))
  `AMB_ASSERT(locked_store_write_refused, apb_locked |=> pready_o && pslverr_o)
  `AMB_COVER(store_write_locked, apb_locked)

endmodule
