// ============================================================================
// amb_sched_requester.sv : power port of one tile on its own clock
// ============================================================================

module amb_sched_requester
  import amb_pkg::*;
#(
    parameter int unsigned TILE        = 0,
    parameter int unsigned COST_LIMIT  = 255,
    parameter int unsigned GRANT_SYNC  = 2
) (
    input  logic                   rst_ni,
    input  logic                   grant_i,
    output logic                   clk_o,
    output logic                   req_o,
    output logic [PWR_UNITS_W-1:0] units_o,
    output logic                   active_o
);

  // ==========================================================================
  // Clock
  // ==========================================================================

  // Edges fall on odd picoseconds and the scheduler's on even ones, so no
  // tile output ever changes on a scheduler edge.
  int unsigned period_ps = 4000;
  logic        clk = 1'b0;

  assign clk_o = clk;

  initial begin
    #(2 * (TILE % 7) + 1);
    forever begin
      #(period_ps / 2) clk = ~clk;
    end
  end

  `include "amb_unit_rand.svh"

  // ==========================================================================
  // Session plan
  // ==========================================================================

  typedef enum logic [2:0] {
    IDLE,
    SETUP,
    REQUEST,
    QUIESCE,
    LOAD,
    PAUSE,
    FINISH,
    RELEASE
  } state_e;

  typedef struct {
    int unsigned units;
    int unsigned loads;
    int unsigned load_cycles;
    int unsigned grant_timeout;
    int unsigned abort_load;
  } session_t;

  // Random traffic, or one session per start() call
  bit          random_mode    = 1'b0;
  int unsigned idle_max       = 60;
  int unsigned loads_max      = 6;
  int unsigned load_max       = 80;
  int unsigned units_max      = COST_LIMIT;
  int unsigned over_percent   = 0;
  int unsigned timeout_percent = 0;
  int unsigned abort_percent  = 0;
  int unsigned quick_percent  = 0;

  // Shortest low phase of the request between two handshakes, and the time
  // at which a loading, quiescing or paused session is cut short
  longint      low_min_ps     = 0;
  longint      stop_at_ps     = 0;

  session_t    next;
  bit          next_valid     = 1'b0;
  session_t    plan;

  // Event counts for the report
  int unsigned sessions       = 0;
  int unsigned pauses         = 0;
  int unsigned timeouts       = 0;
  int unsigned aborts         = 0;
  int unsigned stops          = 0;
  int unsigned quick          = 0;

  function automatic void start(int unsigned units, int unsigned loads, int unsigned load_cycles,
                                int unsigned grant_timeout = 0);
    next.units         = units;
    next.loads         = loads;
    next.load_cycles   = load_cycles;
    next.grant_timeout = grant_timeout;
    next.abort_load    = 0;
    next_valid         = 1'b1;
  endfunction

  function automatic session_t random_session();
    session_t s;
    if (chance(over_percent) && COST_LIMIT < 255) begin
      s.units = rnd_between(COST_LIMIT + 1, 255);
    end else begin
      s.units = rnd_between(1, (units_max < COST_LIMIT) ? units_max : COST_LIMIT);
    end
    s.loads         = rnd_between(1, loads_max);
    s.load_cycles   = rnd_between(4, load_max);
    s.grant_timeout = chance(timeout_percent) ? rnd_between(20, 400) : 0;
    s.abort_load    = chance(abort_percent) ? rnd_between(1, s.loads) : 0;
    return s;
  endfunction

  // ==========================================================================
  // Grant synchronizer
  // ==========================================================================

  logic [GRANT_SYNC-1:0] grant_q;
  logic                  grant_seen;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) grant_q <= '0;
    else grant_q <= {grant_q[GRANT_SYNC-2:0], grant_i};
  end

  assign grant_seen = grant_q[GRANT_SYNC-1];

  // ==========================================================================
  // Session machine
  // ==========================================================================

  // After a reset the grant synchronizer reads low until it has sampled the
  // grant, which may still be high from before the reset, so no request is
  // raised before then. The cost is loaded only while the grant is seen low,
  // and the request follows without a second look at the grant.

  state_e      state;
  int unsigned count;
  int unsigned settle;
  int unsigned load;
  int unsigned waited;
  bit          given_up;
  bit          ever_granted;
  longint      low_since = 0;

  function automatic bit low_long_enough();
    return $time - low_since >= low_min_ps;
  endfunction

  function automatic bit stop_due();
    return stop_at_ps != 0 && $time >= stop_at_ps;
  endfunction

  // Cost of the next session, loaded while the grant is seen low
  task automatic load_plan();
    plan = next_valid ? next : random_session();
    next_valid = 1'b0;
    units_o <= PWR_UNITS_W'(plan.units);
  endtask

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      if (req_o) low_since = $time;
      state    <= IDLE;
      req_o    <= 1'b0;
      units_o  <= '0;
      active_o <= 1'b0;
      count    <= 0;
      settle   <= GRANT_SYNC + 1;
      load     <= 0;
      waited   <= 0;
      given_up <= 1'b0;
    end else if (stop_due()) begin
      // A paused session gives up and a loading one aborts, so the request
      // and the active level fall together
      stop_at_ps = 0;
      if (state inside {QUIESCE, LOAD, PAUSE}) begin
        stops++;
        low_since = $time;
        req_o    <= 1'b0;
        active_o <= 1'b0;
        state    <= RELEASE;
      end
    end else begin
      case (state)
        IDLE: begin
          if (settle > 0) begin
            settle <= settle - 1;
          end else if (count > 0) begin
            count <= count - 1;
          end else if ((next_valid || random_mode) && !grant_seen) begin
            load_plan();
            count <= rnd_between(1, 3);
            state <= SETUP;
          end
        end

        // Request at least one cycle after the cost, and only once the
        // request has been low for the scheduler's low phase
        SETUP: begin
          if (count > 1) begin
            count <= count - 1;
          end else if (low_long_enough()) begin
            req_o        <= 1'b1;
            waited       <= 0;
            given_up     <= 1'b0;
            ever_granted = 1'b0;
            state        <= REQUEST;
          end
        end

        // The request stays high until the grant is seen, even after a
        // timeout, as the instance's 4-phase rule demands
        REQUEST: begin
          waited <= waited + 1;
          if (plan.grant_timeout != 0 && waited >= plan.grant_timeout && !given_up) begin
            given_up <= 1'b1;
            timeouts++;
          end
          if (grant_seen) begin
            ever_granted = 1'b1;
            if (given_up) begin
              low_since = $time;
              req_o <= 1'b0;
              state <= RELEASE;
            end else begin
              count <= rnd_between(1, 12);
              state <= QUIESCE;
            end
          end
        end

        QUIESCE: begin
          if (count > 1) begin
            count <= count - 1;
          end else if (!grant_seen) begin
            pauses++;
            waited <= 0;
            state  <= PAUSE;
          end else begin
            active_o <= 1'b1;
            load     <= 0;
            count    <= plan.load_cycles;
            state    <= LOAD;
          end
        end

        // The grant is checked at every load boundary
        LOAD: begin
          if (count > 1) begin
            count <= count - 1;
          end else if (load + 1 >= plan.loads || (plan.abort_load != 0 && load + 1 == plan.abort_load)) begin
            if (plan.abort_load != 0 && load + 1 == plan.abort_load) aborts++;
            active_o <= 1'b0;
            count    <= rnd_between(1, 8);
            state    <= FINISH;
          end else if (!grant_seen) begin
            active_o <= 1'b0;
            load     <= load + 1;
            waited   <= 0;
            pauses++;
            state    <= PAUSE;
          end else begin
            load  <= load + 1;
            count <= plan.load_cycles;
          end
        end

        PAUSE: begin
          waited <= waited + 1;
          if (grant_seen) begin
            active_o <= 1'b1;
            count    <= plan.load_cycles;
            state    <= LOAD;
          end else if (plan.grant_timeout != 0 && waited >= plan.grant_timeout) begin
            timeouts++;
            low_since = $time;
            req_o <= 1'b0;
            state <= RELEASE;
          end
        end

        FINISH: begin
          if (count > 1) begin
            count <= count - 1;
          end else begin
            low_since = $time;
            req_o <= 1'b0;
            state <= RELEASE;
          end
        end

        // Handshake complete once the grant is seen low. A quick session
        // loads its cost at once and asks again 1 to 12 cycles later.
        RELEASE: begin
          if (!grant_seen) begin
            sessions++;
            if (random_mode && chance(quick_percent)) begin
              quick++;
              load_plan();
              count <= rnd_between(1, 12);
              state <= SETUP;
            end else begin
              count <= random_mode ? rnd_between(0, idle_max) : 0;
              state <= IDLE;
            end
          end
        end

        default: state <= IDLE;
      endcase
    end
  end

  function automatic bit idle();
    return state == IDLE && !next_valid;
  endfunction

  function automatic bit loading();
    return state == LOAD;
  endfunction

endmodule
