// ============================================================================
// miter_regs.sv : original and mutated amb_regs side by side
// ============================================================================

// Smallest build of every parameter
module miter_regs
  import amb_pkg::*;
#(
  parameter int unsigned CHAINS      = 8,
  parameter int unsigned MAX_LEN     = 16,
  parameter int unsigned PRPG_W      = 24,
  parameter int unsigned MISR_W      = 16,
  parameter int unsigned GROUPS      = 1,
  parameter int unsigned CHANNELS    = 1,
  parameter int unsigned SEEDS       = 1,
  parameter int unsigned INTERVALS   = 1,
  parameter int unsigned STORE_WORDS = 512,
  parameter int unsigned SE_PIPE     = 0,
  parameter int unsigned PHASES      = 1,
  parameter int unsigned TP_CTRL     = 1,
  parameter int unsigned TP_OBS      = 1
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                psel_i,
  input logic                penable_i,
  input logic                pwrite_i,
  input logic [  APB_AW-1:0] paddr_i,
  input logic [  APB_DW-1:0] pwdata_i,
  input logic [APB_DW/8-1:0] pstrb_i,
  input logic [         2:0] pprot_i,
  input bus_req_t            tdr_req_i,
  input bus_req_t            ijtag_req_i,
  input logic                sm_start_i,
  input logic                sm_abort_i,
  input logic                busy_i,
  input logic                shadow_load_i,
  input status_t             status_i,
  input apb_store_rsp_t      apb_store_rsp_i
);

  logic              pready        [2];
  logic [APB_DW-1:0] prdata        [2];
  logic              pslverr       [2];
  bus_rsp_t          tdr_rsp       [2];
  bus_rsp_t          ijtag_rsp     [2];
  cfg_t              cfg           [2];
  cmd_t              cmd           [2];
  logic [  IRQS-1:0] irq_clear     [2];
  logic [  IRQS-1:0] irq_enable    [2];
  apb_store_req_t    apb_store_req [2];

  for (genvar v = 0; v < 2; v++) begin : g_version
    if (v == 0) begin : g_original
      amb_regs #(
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
        .TP_OBS     (TP_OBS)
      ) u_regs (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .psel_i         (psel_i),
        .penable_i      (penable_i),
        .pwrite_i       (pwrite_i),
        .paddr_i        (paddr_i),
        .pwdata_i       (pwdata_i),
        .pstrb_i        (pstrb_i),
        .pprot_i        (pprot_i),
        .pready_o       (pready[v]),
        .prdata_o       (prdata[v]),
        .pslverr_o      (pslverr[v]),
        .tdr_req_i      (tdr_req_i),
        .tdr_rsp_o      (tdr_rsp[v]),
        .ijtag_req_i    (ijtag_req_i),
        .ijtag_rsp_o    (ijtag_rsp[v]),
        .sm_start_i     (sm_start_i),
        .sm_abort_i     (sm_abort_i),
        .busy_i         (busy_i),
        .shadow_load_i  (shadow_load_i),
        .status_i       (status_i),
        .cfg_o          (cfg[v]),
        .cmd_o          (cmd[v]),
        .irq_clear_o    (irq_clear[v]),
        .irq_enable_o   (irq_enable[v]),
        .apb_store_req_o(apb_store_req[v]),
        .apb_store_rsp_i(apb_store_rsp_i)
      );
    end else begin : g_mutant
      amb_regs_mutant #(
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
        .TP_OBS     (TP_OBS)
      ) u_regs (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .psel_i         (psel_i),
        .penable_i      (penable_i),
        .pwrite_i       (pwrite_i),
        .paddr_i        (paddr_i),
        .pwdata_i       (pwdata_i),
        .pstrb_i        (pstrb_i),
        .pprot_i        (pprot_i),
        .pready_o       (pready[v]),
        .prdata_o       (prdata[v]),
        .pslverr_o      (pslverr[v]),
        .tdr_req_i      (tdr_req_i),
        .tdr_rsp_o      (tdr_rsp[v]),
        .ijtag_req_i    (ijtag_req_i),
        .ijtag_rsp_o    (ijtag_rsp[v]),
        .sm_start_i     (sm_start_i),
        .sm_abort_i     (sm_abort_i),
        .busy_i         (busy_i),
        .shadow_load_i  (shadow_load_i),
        .status_i       (status_i),
        .cfg_o          (cfg[v]),
        .cmd_o          (cmd[v]),
        .irq_clear_o    (irq_clear[v]),
        .irq_enable_o   (irq_enable[v]),
        .apb_store_req_o(apb_store_req[v]),
        .apb_store_rsp_i(apb_store_rsp_i)
      );
    end
  end

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_comb begin
    if (reset_seen) begin
      assert (pready[0] == pready[1]);
      assert (prdata[0] == prdata[1]);
      assert (pslverr[0] == pslverr[1]);
      assert (tdr_rsp[0] == tdr_rsp[1]);
      assert (ijtag_rsp[0] == ijtag_rsp[1]);
      assert (cfg[0] == cfg[1]);
      assert (cmd[0] == cmd[1]);
      assert (irq_clear[0] == irq_clear[1]);
      assert (irq_enable[0] == irq_enable[1]);
      assert (apb_store_req[0].valid == apb_store_req[1].valid);

      // The store samples the rest of the request only with valid
      if (apb_store_req[0].valid) assert (apb_store_req[0] == apb_store_req[1]);
    end
  end

endmodule
