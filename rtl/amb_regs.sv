// ============================================================================
// amb_regs.sv : APB4 slave, TDR access port and store window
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
  parameter int unsigned SE_PIPE     = 2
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

  // Register access from the TDR, address bits 1:0 ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  bus_req_t tdr_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output bus_rsp_t tdr_rsp_o,

  // Session control
  input  logic               sm_start_i,
  input  logic               sm_abort_i,
  input  logic               busy_i,
  input  logic               shadow_load_i,
  input  status_t            status_i,
  output cfg_t               cfg_o,
  output cmd_t               cmd_o,
  output logic    [IRQS-1:0] irq_clear_o,
  output logic    [IRQS-1:0] irq_enable_o,

  // Store window
  output apb_store_req_t apb_store_req_o,
  input  apb_store_rsp_t apb_store_rsp_i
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

  logic                apb_take;
  logic                apb_commit;
  logic                apb_reg_error;
  logic [  APB_DW-1:0] apb_reg_rdata;
  logic                tdr_take;
  logic                tdr_commit;
  logic                tdr_reg_error;
  logic [  APB_DW-1:0] tdr_reg_rdata;

  logic [  APB_AW-2:2] apb_addr_q;
  logic                apb_write_q;
  logic [  APB_DW-1:0] apb_wdata_q;
  logic [APB_DW/8-1:0] apb_strb_q;
  logic                tdr_write_q;
  logic [  APB_AW-1:2] tdr_addr_q;
  logic [  APB_DW-1:0] tdr_wdata_q;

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
    .SE_PIPE    (SE_PIPE)
  ) u_regfile (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .apb_take_i     (apb_take),
    .apb_take_addr_i(paddr_i[APB_AW-1:2]),
    .apb_commit_i   (apb_commit),
    .apb_write_i    (apb_write_q),
    .apb_entry_i    (apb_addr_q[4:2]),
    .apb_wdata_i    (apb_wdata_q),
    .apb_strb_i     (apb_strb_q),
    .apb_error_o    (apb_reg_error),
    .apb_rdata_o    (apb_reg_rdata),
    .tdr_take_i     (tdr_take),
    .tdr_take_addr_i(tdr_req_i.addr[APB_AW-1:2]),
    .tdr_commit_i   (tdr_commit),
    .tdr_write_i    (tdr_write_q),
    .tdr_entry_i    (tdr_addr_q[4:2]),
    .tdr_wdata_i    (tdr_wdata_q),
    .tdr_error_o    (tdr_reg_error),
    .tdr_rdata_o    (tdr_reg_rdata),
    .sm_start_i     (sm_start_i),
    .sm_abort_i     (sm_abort_i),
    .busy_i         (busy_i),
    .shadow_load_i  (shadow_load_i),
    .status_i       (status_i),
    .cfg_o          (cfg_o),
    .cmd_o          (cmd_o),
    .irq_clear_o    (irq_clear_o),
    .irq_enable_o   (irq_enable_o)
  );

  // ==========================================================================
  // Store port
  // ==========================================================================

  // APB takes a free port before the TDR, and the owner keeps it until ready
  typedef enum logic {
    OWNER_APB,
    OWNER_TDR
  } owner_e;

  logic   apb_store_want;
  logic   tdr_store_want;
  logic   store_held_q;
  owner_e store_owner_q;
  owner_e store_owner;
  logic   apb_store_done;
  logic   tdr_store_done;

  always_comb begin
    if (store_held_q) store_owner = store_owner_q;
    else if (apb_store_want) store_owner = OWNER_APB;
    else store_owner = OWNER_TDR;

    if (store_owner == OWNER_APB) begin
      apb_store_req_o.valid = apb_store_want;
      apb_store_req_o.write = apb_write_q;
      apb_store_req_o.addr  = apb_addr_q[LANE_LSB+:STORE_AW+1];
      apb_store_req_o.wdata = apb_wdata_q;
    end else begin
      apb_store_req_o.valid = tdr_store_want;
      apb_store_req_o.write = tdr_write_q;
      apb_store_req_o.addr  = tdr_addr_q[LANE_LSB+:STORE_AW+1];
      apb_store_req_o.wdata = tdr_wdata_q;
    end
  end

  assign apb_store_done = apb_store_rsp_i.ready && store_owner == OWNER_APB;
  assign tdr_store_done = apb_store_rsp_i.ready && store_owner == OWNER_TDR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_held_q  <= 1'b0;
      store_owner_q <= OWNER_APB;
    end else begin
      store_held_q  <= apb_store_req_o.valid && !apb_store_rsp_i.ready;
      store_owner_q <= store_owner;
    end
  end

  // ==========================================================================
  // APB engine
  // ==========================================================================

  // The request is taken in the setup cycle and the register file is accessed
  // in the first access cycle, so PREADY rises in the second. A transfer that
  // was already in its access phase when reset ended is taken the same way.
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

  assign apb_take        = apb_state_q == APB_IDLE && psel_i;
  assign apb_beyond      = beyond_store(paddr_i[APB_AW-2:WORD_LSB]);
  assign apb_store_error = apb_beyond || (pwrite_i && (pstrb_i != '1 || busy_i));
  assign apb_commit      = apb_state_q == APB_ACCESS && !apb_window_q;
  assign apb_store_want  = apb_state_q == APB_STORE;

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
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (apb_take) begin
            apb_addr_q   <= paddr_i[APB_AW-2:2];
            apb_write_q  <= pwrite_i;
            apb_wdata_q  <= pwdata_i;
            apb_strb_q   <= pstrb_i;
            apb_window_q <= in_window(paddr_i[APB_AW-1:2]);
            if (in_window(paddr_i[APB_AW-1:2]) && !apb_store_error) apb_state_q <= APB_STORE;
            else apb_state_q <= APB_ACCESS;
          end
        end

        // A window access lands here only when it failed its checks
        APB_ACCESS: begin
          pready_q    <= 1'b1;
          pslverr_q   <= apb_window_q || apb_reg_error;
          prdata_q    <= (apb_window_q || apb_write_q || apb_reg_error) ? '0 : apb_reg_rdata;
          apb_state_q <= APB_RESPOND;
        end

        APB_STORE: begin
          if (apb_store_done) begin
            pready_q    <= 1'b1;
            pslverr_q   <= 1'b0;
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
  // TDR engine
  // ==========================================================================

  // A TDR read samples the register file one cycle after its commit cycle, so
  // it returns the value of an APB write committed in the same cycle.
  typedef enum logic [2:0] {
    TDR_IDLE,
    TDR_ACCESS,
    TDR_READ,
    TDR_STORE,
    TDR_RESPOND
  } tdr_state_e;

  tdr_state_e tdr_state_q;
  logic       tdr_error_q;
  bus_rsp_t   tdr_rsp_q;
  logic       tdr_window;
  logic       tdr_store_error;

  assign tdr_window      = in_window(tdr_addr_q);
  assign tdr_store_error = beyond_store(tdr_addr_q[APB_AW-2:WORD_LSB]) || (tdr_write_q && busy_i);
  assign tdr_take        = tdr_state_q == TDR_IDLE && tdr_req_i.valid;
  assign tdr_commit      = tdr_state_q == TDR_ACCESS && !tdr_window;
  assign tdr_store_want  = tdr_state_q == TDR_STORE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tdr_state_q <= TDR_IDLE;
      tdr_write_q <= 1'b0;
      tdr_addr_q  <= '0;
      tdr_wdata_q <= '0;
      tdr_error_q <= 1'b0;
      tdr_rsp_q   <= '0;
    end else begin
      unique case (tdr_state_q)
        TDR_IDLE: begin
          if (tdr_take) begin
            tdr_write_q <= tdr_req_i.write;
            tdr_addr_q  <= tdr_req_i.addr[APB_AW-1:2];
            tdr_wdata_q <= tdr_req_i.wdata;
            tdr_state_q <= TDR_ACCESS;
          end
        end

        // A window access goes to the store only when it passed its checks
        TDR_ACCESS: begin
          if (!tdr_window) begin
            tdr_error_q <= tdr_reg_error;
            tdr_state_q <= TDR_READ;
          end else if (tdr_store_error) begin
            tdr_error_q <= 1'b1;
            tdr_state_q <= TDR_READ;
          end else begin
            tdr_state_q <= TDR_STORE;
          end
        end

        TDR_READ: begin
          tdr_rsp_q.done  <= 1'b1;
          tdr_rsp_q.error <= tdr_error_q;
          tdr_rsp_q.rdata <= (tdr_write_q || tdr_error_q) ? '0 : tdr_reg_rdata;
          tdr_state_q     <= TDR_RESPOND;
        end

        TDR_STORE: begin
          if (tdr_store_done) begin
            tdr_rsp_q.done  <= 1'b1;
            tdr_rsp_q.error <= 1'b0;
            tdr_rsp_q.rdata <= tdr_write_q ? '0 : apb_store_rsp_i.rdata;
            tdr_state_q     <= TDR_RESPOND;
          end
        end

        TDR_RESPOND: begin
          tdr_rsp_q.done <= 1'b0;
          tdr_state_q    <= TDR_IDLE;
        end

        default: tdr_state_q <= TDR_IDLE;
      endcase
    end
  end

  assign tdr_rsp_o = tdr_rsp_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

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
  `AMB_ASSERT(tdr_done_one_cycle, tdr_rsp_o.done |=> !tdr_rsp_o.done)
  `AMB_ASSERT_KNOWN(pready_known, pready_o)
  `AMB_ASSERT_KNOWN(pslverr_known, pslverr_o)
  `AMB_ASSERT_KNOWN(store_valid_known, apb_store_req_o.valid)
  `AMB_COVER(store_port_contended, apb_store_want && tdr_store_want)
  `AMB_COVER(apb_error, pready_o && pslverr_o)

endmodule
