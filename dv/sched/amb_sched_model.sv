// ============================================================================
// amb_sched_model.sv : cycle reference model of the power scheduler
// ============================================================================

package amb_sched_model_pkg;

  localparam int unsigned UNITS_W  = 8;
  localparam int unsigned BUDGET_W = UNITS_W + 5;
  localparam int unsigned WAIT_MAX = 65535;

  // Register map
  localparam logic [11:0] ADDR_ID         = 12'h000;
  localparam logic [11:0] ADDR_BUILD      = 12'h004;
  localparam logic [11:0] ADDR_CAP        = 12'h008;
  localparam logic [11:0] ADDR_AGE        = 12'h00C;
  localparam logic [11:0] ADDR_LIMIT      = 12'h010;
  localparam logic [11:0] ADDR_CHARGED    = 12'h014;
  localparam logic [11:0] ADDR_GRANTS     = 12'h018;
  localparam logic [11:0] ADDR_ERR_LOG    = 12'h01C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] ADDR_HOLD       = 12'h028;
  localparam logic [11:0] ADDR_TILE_STATE = 12'h100;
  localparam logic [11:0] ADDR_TILE_WAIT  = 12'h104;

  localparam logic [31:0] ID_VALUE    = 32'h414D_5320;
  localparam int unsigned CAP_RESET   = 32'h1FFF;
  localparam int unsigned AGE_RESET   = 32'h0100;
  localparam int unsigned HOLD_RESET  = 32'h0020;
  localparam int unsigned IRQ_OVER    = 0;
  localparam int unsigned IRQ_WITHDRAW = 1;

  typedef struct {
    bit          psel;
    bit          penable;
    bit          pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } apb_in_t;

  // Events of one step, for coverage and the bounds checks of the bench
  typedef struct {
    int take;
    int over_take;
    int grant;
    int withdraw;
    int drop;
    int charge_on;
    int charge_off;
    bit barred;
    int bypassed;
    int blocked;
  } step_events_t;

  class amb_sched_model #(
      int unsigned TILES       = 8,
      int unsigned COST_LIMIT  = 255,
      int unsigned SYNC_STAGES = 2
  );

    // ========================================================================
    // State
    // ========================================================================

    // Tile state of the scheduler
    bit          taken     [TILES];
    bit          over      [TILES];
    bit          grant     [TILES];
    bit          charged   [TILES];
    bit          withdrawn [TILES];
    bit          dropped   [TILES];
    int unsigned cost      [TILES];
    int unsigned wait_time [TILES];
    int unsigned hold      [TILES];
    longint      age_stamp [TILES];
    longint      grant_stamp [TILES];

    // Synchronized inputs of the current cycle
    bit          r         [TILES];
    bit          a         [TILES];
    int unsigned u         [TILES];

    int unsigned charged_sum;
    int unsigned granted_sum;
    int          charged_delta;
    int          granted_delta;
    int unsigned limit;
    int unsigned budget_q;
    int unsigned cap;
    int unsigned age;
    int unsigned hold_limit;
    int unsigned drop_pointer;
    int unsigned charge_pointer;
    bit          decided_last;
    bit          served_last;
    longint      cycle;

    bit          err_valid;
    bit          err_overflow;
    int unsigned err_tile;
    int unsigned err_cost;
    bit [1:0]    irq_status;
    bit [1:0]    irq_enable;
    bit          irq;

    // APB: 0 idle or setup, 1 first access cycle, 2 second access cycle
    int unsigned apb_phase;
    logic [31:0] apb_rdata;
    bit          apb_error;
    bit          in_reset;

    step_events_t events;

    function new();
      reset();
    endfunction

    // ========================================================================
    // Reset
    // ========================================================================

    function void reset();
      for (int t = 0; t < TILES; t++) begin
        taken[t]       = 0;
        over[t]        = 0;
        grant[t]       = 0;
        charged[t]     = 0;
        withdrawn[t]   = 0;
        dropped[t]     = 0;
        cost[t]        = 0;
        wait_time[t]   = 0;
        hold[t]        = 0;
        age_stamp[t]   = 0;
        grant_stamp[t] = 0;
        r[t]           = 0;
        a[t]           = 0;
        u[t]           = 0;
      end
      charged_sum    = 0;
      granted_sum    = 0;
      charged_delta  = 0;
      granted_delta  = 0;
      limit          = 0;
      budget_q       = 0;
      cap            = CAP_RESET;
      age            = AGE_RESET;
      hold_limit     = HOLD_RESET;
      drop_pointer   = 0;
      charge_pointer = 0;
      decided_last   = 0;
      served_last    = 0;
      cycle          = 0;
      err_valid      = 0;
      err_overflow   = 0;
      err_tile       = 0;
      err_cost       = 0;
      irq_status     = '0;
      irq_enable     = '0;
      irq            = 0;
      apb_phase      = 0;
      apb_rdata      = '0;
      apb_error      = 0;
      in_reset       = 1;
    endfunction

    // ========================================================================
    // Derived state
    // ========================================================================

    function bit waiting(int t);
      return taken[t] && r[t] && !grant[t] && !over[t];
    endfunction

    function bit needs_drop(int t);
      return (grant[t] && !r[t]) || dropped[t];
    endfunction

    function bit older(int x, int y);
      return age_stamp[x] < age_stamp[y];
    endfunction

    function logic [TILES-1:0] grants();
      logic [TILES-1:0] g;
      for (int t = 0; t < TILES; t++) g[t] = grant[t];
      return g;
    endfunction

    function int unsigned granted_cost();
      int unsigned sum = 0;
      for (int t = 0; t < TILES; t++) if (grant[t]) sum += cost[t];
      return sum;
    endfunction

    function bit apb_ready();
      return !in_reset && apb_phase == 2;
    endfunction

    // ========================================================================
    // Registers
    // ========================================================================

    function bit mapped(logic [11:0] addr, output bit read_only);
      logic [11:0] word = {addr[11:2], 2'b00};
      read_only = 1;
      if (word >= ADDR_TILE_STATE) begin
        return 32'(word - ADDR_TILE_STATE) / 8 < TILES;
      end
      case (word)
        ADDR_ID, ADDR_BUILD, ADDR_LIMIT, ADDR_CHARGED, ADDR_GRANTS: return 1;
ADDR_CAP, ADDR_AGE, ADDR_ERR_LOG, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_HOLD: begin
          read_only = 0;
          return 1;
        end
        default: return 0;
      endcase
    endfunction

    function logic [31:0] read(logic [11:0] addr);
      logic [11:0] word = {addr[11:2], 2'b00};
      int unsigned t;
      bit          read_only;
      if (!mapped(addr, read_only)) return '0;
      if (word >= ADDR_TILE_STATE) begin
        t = 32'(word - ADDR_TILE_STATE) / 8;
        if (word[2]) return 32'(wait_time[t]);
        return {16'b0, 8'(cost[t]), taken[t], over[t], withdrawn[t], waiting(t), charged[t],
                grant[t], a[t], r[t]};
      end
      case (word)
        ADDR_ID:         return ID_VALUE;
        ADDR_BUILD:      return 32'(TILES) | (32'(COST_LIMIT) << 8) | (32'(SYNC_STAGES) << 16);
        ADDR_CAP:        return 32'(cap);
        ADDR_AGE:        return 32'(age);
        ADDR_LIMIT:      return 32'(limit) | (32'(budget_q) << 16);
        ADDR_CHARGED:    return 32'(charged_sum) | (32'(granted_sum) << 16);
        ADDR_GRANTS:     return 32'(grants());
        ADDR_ERR_LOG:    return {err_valid, err_overflow, 17'b0, 5'(err_tile), 8'(err_cost)};
        ADDR_IRQ_STATUS: return 32'(irq_status);
        ADDR_IRQ_ENABLE: return 32'(irq_enable);
        ADDR_HOLD:       return 32'(hold_limit);
        default:        return '0;
      endcase
    endfunction

    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobe);
      for (int b = 0; b < 4; b++) if (strobe[b]) old[8*b+:8] = data[8*b+:8];
      return old;
    endfunction

    // ========================================================================
    // One clock cycle
    // ========================================================================

    // Advances from cycle k to cycle k + 1. sync_r, sync_a and sync_u are the
    // tile inputs seen in cycle k, budget is the value sampled at edge k + 1.
    function void step(bit sync_r[TILES], bit sync_a[TILES], int unsigned sync_u[TILES],
                       int unsigned budget, apb_in_t apb);
      bit          next_grant     [TILES];
      bit          next_charged   [TILES];
      bit          next_withdrawn [TILES];
      bit          next_dropped   [TILES];
      bit          next_taken     [TILES];
      bit          next_over      [TILES];
      int unsigned next_cost      [TILES];
      int unsigned next_wait      [TILES];
      int          next_charged_delta = 0;
      int          next_granted_delta = 0;
      int unsigned next_cap = cap;
      int unsigned next_age = age;
      int unsigned next_hold_limit = hold_limit;
      int unsigned next_hold [TILES];
      bit [1:0]    next_irq_enable = irq_enable;
      bit [1:0]    irq_clear = '0;
      bit [1:0]    irq_set = '0;
      bit          err_clear = 0;
      bit          running;
      bit          barred;
      int          served;
      int          pick;
      bit          drop_pending;
      bit          uncharged_active;
      bit          blocked;
      bit          read_only;
      logic [11:0] word;
      logic [31:0] value;

      in_reset = 0;
      events.take       = -1;
      events.over_take  = -1;
      events.grant      = -1;
      events.withdraw   = -1;
      events.drop       = -1;
      events.charge_on  = -1;
      events.charge_off = -1;
      events.bypassed   = -1;
      events.blocked    = -1;

      // Decisions are barred by the events of the previous cycle
barred = cycle < longint'(SYNC_STAGES) || cycle + 1 < longint'(hold_limit) || decided_last ||
               served_last;
      events.barred = barred;
      for (int t = 0; t < TILES; t++) begin
        r[t] = sync_r[t];
        a[t] = sync_a[t];
        u[t] = sync_u[t];
      end

      for (int t = 0; t < TILES; t++) begin
        next_grant[t]     = grant[t];
        next_charged[t]   = charged[t];
        next_withdrawn[t] = withdrawn[t];
        next_dropped[t]   = dropped[t];
        next_taken[t]     = taken[t];
        next_over[t]      = over[t];
        next_cost[t]      = cost[t];
        next_wait[t]      = wait_time[t];
        next_hold[t]      = (hold[t] > 0) ? hold[t] - 1 : 0;
      end

      // Nothing runs until the synchronizers hold sampled values
      running = cycle >= longint'(SYNC_STAGES);

      // Drop server
      served = -1;
      if (running) begin
        for (int i = 0; i < TILES; i++) begin
          pick = (drop_pointer + i) % TILES;
          if (needs_drop(pick)) begin
            served = pick;
            break;
          end
        end
      end
      if (served >= 0) begin
        next_dropped[served] = 0;
        next_granted_delta -= int'(cost[served]);
        drop_pointer = (served + 1) % TILES;
        events.drop = served;
      end

      // Every grant whose request is seen low falls now, and one that the
      // drop server did not serve keeps its cost in the granted sum
      for (int t = 0; t < TILES; t++) begin
        if (grant[t] && !r[t]) begin
          next_grant[t] = 0;
          if (t != served) next_dropped[t] = 1;
        end
      end
      drop_pending = 0;
      for (int t = 0; t < TILES; t++) if (needs_drop(t)) drop_pending = 1;

      // Charge server
      served = -1;
      if (running) begin
        for (int i = 0; i < TILES; i++) begin
          pick = (charge_pointer + i) % TILES;
          if (charged[pick] != (grant[pick] || dropped[pick] || a[pick] || hold[pick] > 0)) begin
            served = pick;
            break;
          end
        end
      end
      if (served >= 0) begin
        next_charged[served] = !charged[served];
        if (charged[served]) begin
          next_charged_delta -= int'(cost[served]);
          events.charge_off = served;
        end else begin
          next_charged_delta += int'(cost[served]);
          events.charge_on = served;
        end
        charge_pointer = (served + 1) % TILES;
      end

      // Decision
      uncharged_active = 0;
      for (int t = 0; t < TILES; t++) if (a[t] && !charged[t]) uncharged_active = 1;
      decided_last = 0;
      if (!barred && granted_sum > limit && !drop_pending) begin
        pick = -1;
        for (int t = 0; t < TILES; t++) begin
          if (grant[t] && (pick < 0 || grant_stamp[t] > grant_stamp[pick])) pick = t;
        end
        if (pick >= 0) begin
          next_grant[pick]     = 0;
          next_withdrawn[pick] = 1;
          next_hold[pick]      = hold_limit;
          next_granted_delta  -= int'(cost[pick]);
          irq_set[IRQ_WITHDRAW] = 1;
          decided_last = 1;
          events.withdraw = pick;
        end
      end else if (!barred && !uncharged_active) begin
        pick    = -1;
        blocked = 0;
        for (int t = 0; t < TILES; t++) begin
          if (!waiting(t)) continue;
          if (charged[t] || a[t] || charged_sum + cost[t] > limit) continue;
          blocked = 0;
          for (int o = 0; o < TILES; o++) begin
            if (o != t && waiting(o) && older(o, t) && wait_time[o] >= age) blocked = 1;
          end
          if (blocked) begin
            if (events.blocked < 0) events.blocked = t;
            continue;
          end
          if (pick < 0 || older(t, pick)) pick = t;
        end
        if (pick >= 0) begin
          for (int o = 0; o < TILES; o++) begin
            if (o != pick && waiting(o) && older(o, pick)) events.bypassed = o;
          end
          next_grant[pick]     = 1;
          next_charged[pick]   = 1;
          next_withdrawn[pick] = 0;
          next_charged_delta  += int'(cost[pick]);
          next_granted_delta  += int'(cost[pick]);
          grant_stamp[pick]    = cycle;
          decided_last = 1;
          events.grant = pick;
        end
      end

      // Takes, marks and wait times
      for (int t = 0; t < TILES; t++) begin
        if (!r[t]) begin
          next_taken[t]     = 0;
          next_over[t]      = 0;
          next_withdrawn[t] = 0;
        end else if (!taken[t] && !charged[t]) begin
          next_taken[t] = 1;
          next_wait[t]  = 0;
          age_stamp[t]  = cycle * 64 + longint'(t);
          if (u[t] > COST_LIMIT) begin
            next_over[t]       = 1;
            irq_set[IRQ_OVER] = 1;
            if (events.over_take < 0) events.over_take = t;
          end else if (events.take < 0) begin
            events.take = t;
          end
        end
        if (waiting(t) && wait_time[t] < WAIT_MAX) next_wait[t] = wait_time[t] + 1;
        if (!taken[t] && !charged[t]) next_cost[t] = u[t];
      end

      // Register access in the first access cycle
      if (apb.psel && apb.penable && apb_phase == 1) begin
        word      = {apb.paddr[11:2], 2'b00};
        apb_error = !mapped(apb.paddr, read_only) || (apb.pwrite && read_only);
        apb_rdata = (apb_error || apb.pwrite) ? '0 : read(apb.paddr);
        if (apb.pwrite && !apb_error) begin
          case (word)
            ADDR_CAP: begin
              value    = merge(32'(cap), apb.pwdata, apb.pstrb);
              next_cap = 32'(value[BUDGET_W-1:0]);
            end
            ADDR_AGE: begin
              value    = merge(32'(age), apb.pwdata, apb.pstrb);
              next_age = 32'(value[15:0]);
            end
            ADDR_ERR_LOG:    err_clear = apb.pstrb[3] && apb.pwdata[31];
            ADDR_IRQ_STATUS: if (apb.pstrb[0]) irq_clear = apb.pwdata[1:0];
            ADDR_IRQ_ENABLE: begin
              if (apb.pstrb[0]) next_irq_enable = apb.pwdata[1:0];
            end
            ADDR_HOLD: if (apb.pstrb[0]) next_hold_limit = 32'(apb.pwdata[7:0]);
            default: ;
          endcase
        end
      end

      // Error log, the lowest new tile first
      if (err_clear) begin
        err_valid    = 0;
        err_overflow = 0;
        err_tile     = 0;
        err_cost     = 0;
      end
      for (int t = 0; t < TILES; t++) begin
        if (r[t] && !taken[t] && !charged[t] && u[t] > COST_LIMIT) begin
          if (!err_valid) begin
            err_valid = 1;
            err_tile  = t;
            err_cost  = u[t];
          end else begin
            err_overflow = 1;
          end
        end
      end

      // Interrupts, registered
      irq        = |(irq_status & irq_enable);
      irq_status = (irq_status & ~irq_clear) | irq_set;
      irq_enable = next_irq_enable;

      // APB phase
      if (apb_phase == 2) apb_phase = 0;
      else if (apb.psel && !apb.penable) apb_phase = 1;
      else if (apb.psel && apb.penable && apb_phase == 1) apb_phase = 2;

      // Sums follow the marks of the previous cycle
      charged_sum   = 32'(int'(charged_sum) + charged_delta);
      granted_sum   = 32'(int'(granted_sum) + granted_delta);
      charged_delta = next_charged_delta;
      granted_delta = next_granted_delta;
      served_last   = events.charge_on >= 0 || events.charge_off >= 0 || events.drop >= 0;

      // Limit from the budget and cap of this cycle
      limit    = (budget_q < cap) ? budget_q : cap;
      budget_q = budget;
      cap      = next_cap;
      age      = next_age;
      hold_limit = next_hold_limit;

      for (int t = 0; t < TILES; t++) begin
        grant[t]     = next_grant[t];
        charged[t]   = next_charged[t];
        withdrawn[t] = next_withdrawn[t];
        dropped[t]   = next_dropped[t];
        taken[t]     = next_taken[t];
        over[t]      = next_over[t];
        cost[t]      = next_cost[t];
        wait_time[t] = next_wait[t];
        hold[t]      = next_hold[t];
      end
      cycle++;
    endfunction

  endclass

endpackage
