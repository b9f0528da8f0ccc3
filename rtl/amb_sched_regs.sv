// ============================================================================
// amb_sched_regs.sv : power scheduler APB4 registers and interrupt
// ============================================================================

`include "amb_assert.svh"

module amb_sched_regs
  import amb_pkg::PWR_UNITS_W;
  import amb_sched_pkg::*;
#(
    parameter int unsigned TILES       = 8,
    parameter int unsigned COST_LIMIT  = 255,
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic clk_i,
    // Reset also gates the assertions, which Verilator takes for a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB4, PADDR[1:0] and PPROT ignored
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SCHED_AW-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [SCHED_DW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    output logic                pready_o,
    output logic [SCHED_DW-1:0] prdata_o,
    output logic                pslverr_o,

    // Scheduler state
    input logic        [BUDGET_W-1:0]                  budget_i,
    input logic        [BUDGET_W-1:0]                  limit_i,
    input logic        [BUDGET_W-1:0]                  charged_sum_i,
    input logic        [BUDGET_W-1:0]                  granted_sum_i,
    input logic        [   TILES-1:0]                  grant_i,
    input tile_flags_t [   TILES-1:0]                  flags_i,
    input logic        [   TILES-1:0][PWR_UNITS_W-1:0] cost_i,
    input logic        [   TILES-1:0][     WAIT_W-1:0] wait_i,
    input over_event_t                                 over_event_i,
    input logic                                        withdraw_i,

    // Settings and interrupt
    output logic [BUDGET_W-1:0] cap_o,
    output logic [  WAIT_W-1:0] age_o,
    output logic [  HOLD_W-1:0] hold_o,
    output logic                irq_o
);

  localparam int unsigned TILE_W = (TILES > 1) ? $clog2(TILES) : 1;

  // ==========================================================================
  // APB transfer
  // ==========================================================================

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_ACCESS,
    APB_RESPOND
  } apb_state_e;

  apb_state_e                apb_state_q;
  logic       [SCHED_AW-1:2] addr_q;
  logic                      write_q;
  // Bits 30:16 and byte lane 2 hold no writable field
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [SCHED_DW-1:0] wdata_q;
  logic       [         3:0] strb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      pready_q;
  logic       [SCHED_DW-1:0] prdata_q;
  logic                      pslverr_q;

  logic                      commit;
  logic                      access_error;
  logic       [SCHED_DW-1:0] read_data;

  assign commit = apb_state_q == APB_ACCESS && write_q && !access_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q <= APB_IDLE;
      addr_q      <= '0;
      write_q     <= 1'b0;
      wdata_q     <= '0;
      strb_q      <= '0;
      pready_q    <= 1'b0;
      prdata_q    <= '0;
      pslverr_q   <= 1'b0;
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (psel_i) begin
            addr_q      <= paddr_i[SCHED_AW-1:2];
            write_q     <= pwrite_i;
            wdata_q     <= pwdata_i;
            strb_q      <= pstrb_i;
            apb_state_q <= APB_ACCESS;
          end
        end

        APB_ACCESS: begin
          pready_q    <= 1'b1;
          pslverr_q   <= access_error;
          prdata_q    <= (write_q || access_error) ? '0 : read_data;
          apb_state_q <= APB_RESPOND;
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
  // Decode
  // ==========================================================================

  logic [SCHED_AW-1:0] address;
  logic                tile_region;
  logic                tile_mapped;
  logic [  TILE_W-1:0] tile_index;
  logic                fixed_mapped;
  logic                writable;

  assign address = {addr_q, 2'b00};
  assign tile_region = address[SCHED_AW-1:8] == SCHED_TILE_BASE[SCHED_AW-1:8];
  assign tile_mapped = tile_region && 32'(address[7:3]) < TILES;
  assign tile_index = TILE_W'(address[7:3]);

  assign fixed_mapped = address inside {SCHED_ID, SCHED_BUILD, SCHED_CAP, SCHED_AGE, SCHED_LIMIT,
                                        SCHED_CHARGED, SCHED_GRANTS, SCHED_ERR_LOG,
                                        SCHED_IRQ_STATUS, SCHED_IRQ_ENABLE, SCHED_HOLD};
  assign writable = address inside {SCHED_CAP, SCHED_AGE, SCHED_ERR_LOG, SCHED_IRQ_STATUS,
                                    SCHED_IRQ_ENABLE, SCHED_HOLD};

  assign access_error = !(fixed_mapped || tile_mapped) || (write_q && !writable);

  // ==========================================================================
  // Settings
  // ==========================================================================

  logic [BUDGET_W-1:0] cap_q;
  logic [  WAIT_W-1:0] age_q;
  logic [  HOLD_W-1:0] hold_q;
  logic [IRQ_BITS-1:0] irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q        <= CAP_RESET;
      age_q        <= AGE_RESET;
      hold_q       <= HOLD_RESET;
      irq_enable_q <= '0;
    end else if (commit) begin
      if (address == SCHED_CAP) begin
        if (strb_q[0]) cap_q[7:0] <= wdata_q[7:0];
        if (strb_q[1]) cap_q[BUDGET_W-1:8] <= wdata_q[BUDGET_W-1:8];
      end
      if (address == SCHED_AGE) begin
        if (strb_q[0]) age_q[7:0] <= wdata_q[7:0];
        if (strb_q[1]) age_q[15:8] <= wdata_q[15:8];
      end
      if (address == SCHED_IRQ_ENABLE && strb_q[0]) begin
        irq_enable_q <= wdata_q[IRQ_BITS-1:0];
      end
      if (address == SCHED_HOLD && strb_q[0]) begin
        hold_q <= wdata_q[HOLD_W-1:0];
      end
    end
  end

  assign cap_o  = cap_q;
  assign age_o  = age_q;
  assign hold_o = hold_q;

  // ==========================================================================
  // Over-limit log
  // ==========================================================================

  logic                    err_valid_q;
  logic                    err_overflow_q;
  logic [TILE_INDEX_W-1:0] err_tile_q;
  logic [ PWR_UNITS_W-1:0] err_cost_q;
  logic                    err_clear;

  assign err_clear = commit && address == SCHED_ERR_LOG && strb_q[3] && wdata_q[31];

  // A request taken in the cycle of the clearing write lands in the cleared log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q    <= 1'b0;
      err_overflow_q <= 1'b0;
      err_tile_q     <= '0;
      err_cost_q     <= '0;
    end else if (over_event_i.valid && (!err_valid_q || err_clear)) begin
      err_valid_q    <= 1'b1;
      err_overflow_q <= over_event_i.several;
      err_tile_q     <= over_event_i.tile;
      err_cost_q     <= over_event_i.cost;
    end else if (over_event_i.valid) begin
      err_overflow_q <= 1'b1;
    end else if (err_clear) begin
      err_valid_q    <= 1'b0;
      err_overflow_q <= 1'b0;
      err_tile_q     <= '0;
      err_cost_q     <= '0;
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_events;
  logic [IRQ_BITS-1:0] irq_clear;
  logic                irq_q;

  assign irq_events[IRQ_OVER_LIMIT] = over_event_i.valid;
  assign irq_events[IRQ_WITHDRAW] = withdraw_i;
  assign irq_clear = (commit && address == SCHED_IRQ_STATUS && strb_q[0]) ?
      wdata_q[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      irq_q        <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [SCHED_DW-1:0] tile_word;

  always_comb begin
    tile_word = '0;
    if (address[2]) begin
      tile_word[WAIT_W-1:0] = wait_i[tile_index];
    end else begin
      tile_word[7:0]  = flags_i[tile_index];
      tile_word[15:8] = cost_i[tile_index];
    end
  end

  always_comb begin
    read_data = '0;
    unique case (address)
      SCHED_ID:         read_data = SCHED_ID_VALUE;
      SCHED_BUILD: begin
        read_data[5:0]   = 6'(TILES);
        read_data[15:8]  = 8'(COST_LIMIT);
        read_data[17:16] = 2'(SYNC_STAGES);
      end
      SCHED_CAP:        read_data[BUDGET_W-1:0] = cap_q;
      SCHED_AGE:        read_data[WAIT_W-1:0] = age_q;
      SCHED_LIMIT: begin
        read_data[BUDGET_W-1:0] = limit_i;
        read_data[16+:BUDGET_W] = budget_i;
      end
      SCHED_CHARGED: begin
        read_data[BUDGET_W-1:0] = charged_sum_i;
        read_data[16+:BUDGET_W] = granted_sum_i;
      end
      SCHED_GRANTS:     read_data[TILES-1:0] = grant_i;
      SCHED_ERR_LOG: begin
        read_data[PWR_UNITS_W-1:0] = err_cost_q;
        read_data[12:8]            = err_tile_q;
        read_data[30]              = err_overflow_q;
        read_data[31]              = err_valid_q;
      end
      SCHED_IRQ_STATUS: read_data[IRQ_BITS-1:0] = irq_status_q;
      SCHED_IRQ_ENABLE: read_data[IRQ_BITS-1:0] = irq_enable_q;
      SCHED_HOLD:       read_data[HOLD_W-1:0] = hold_q;
      default:          read_data = tile_mapped ? tile_word : '0;
    endcase
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_ASSERT(apb_enable_needs_select, penable_i |-> psel_i)
  `AMB_ASSERT(apb_request_stable, psel_i && penable_i && !pready_o |=> $stable
                                  ({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `AMB_ASSERT(pready_one_cycle, pready_o |=> !pready_o)
  `AMB_ASSERT(pready_in_access, pready_o |-> psel_i && penable_i)
  `AMB_ASSERT(error_data_zero, pready_o && pslverr_o |-> prdata_o == '0)
  `AMB_ASSERT(irq_follows_status, irq_o == $past((irq_status_q & irq_enable_q) != '0))
  `AMB_ASSERT_KNOWN(pready_known, pready_o)
  `AMB_ASSERT_KNOWN(pslverr_known, pslverr_o)
  `AMB_ASSERT_KNOWN(irq_known, irq_o)
  `AMB_COVER(apb_error, pready_o && pslverr_o)
  `AMB_COVER(err_overflow, err_valid_q && over_event_i.valid)
  `AMB_COVER(irq_clear_meets_event, (irq_clear & irq_events) != '0)

endmodule
