// ============================================================================
// amb_sched_pkg.sv : power scheduler widths, registers and types
// ============================================================================

package amb_sched_pkg;

  import amb_pkg::PWR_UNITS_W;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned MAX_TILES = 32;
  localparam int unsigned BUDGET_W = PWR_UNITS_W + 5;
  localparam int unsigned WAIT_W = 16;
  localparam int unsigned HOLD_W = 8;
  localparam int unsigned TILE_INDEX_W = 5;
  localparam int unsigned SCHED_AW = 12;
  localparam int unsigned SCHED_DW = 32;

  // ==========================================================================
  // Register map (byte addresses)
  // ==========================================================================

  localparam logic [SCHED_AW-1:0] SCHED_ID = 12'h000;
  localparam logic [SCHED_AW-1:0] SCHED_BUILD = 12'h004;
  localparam logic [SCHED_AW-1:0] SCHED_CAP = 12'h008;
  localparam logic [SCHED_AW-1:0] SCHED_AGE = 12'h00C;
  localparam logic [SCHED_AW-1:0] SCHED_LIMIT = 12'h010;
  localparam logic [SCHED_AW-1:0] SCHED_CHARGED = 12'h014;
  localparam logic [SCHED_AW-1:0] SCHED_GRANTS = 12'h018;
  localparam logic [SCHED_AW-1:0] SCHED_ERR_LOG = 12'h01C;
  localparam logic [SCHED_AW-1:0] SCHED_IRQ_STATUS = 12'h020;
  localparam logic [SCHED_AW-1:0] SCHED_IRQ_ENABLE = 12'h024;
  localparam logic [SCHED_AW-1:0] SCHED_HOLD = 12'h028;
  localparam logic [SCHED_AW-1:0] SCHED_TILE_BASE = 12'h100;

  localparam logic [SCHED_DW-1:0] SCHED_ID_VALUE = 32'h414D_5320;
  localparam logic [BUDGET_W-1:0] CAP_RESET = '1;
  localparam logic [WAIT_W-1:0] AGE_RESET = 16'h0100;
  localparam logic [HOLD_W-1:0] HOLD_RESET = 8'h20;

  // Interrupt bits
  localparam int unsigned IRQ_OVER_LIMIT = 0;
  localparam int unsigned IRQ_WITHDRAW = 1;
  localparam int unsigned IRQ_BITS = 2;

  // ==========================================================================
  // Types
  // ==========================================================================

  // Field order follows TILE_STATE bits 7:0
  typedef struct packed {
    logic taken;
    logic over_limit;
    logic withdrawn;
    logic waiting;
    logic charged;
    logic grant;
    logic active;
    logic request;
  } tile_flags_t;

  typedef struct packed {
    logic                    valid;
    logic                    several;
    logic [TILE_INDEX_W-1:0] tile;
    logic [PWR_UNITS_W-1:0]  cost;
  } over_event_t;

endpackage
