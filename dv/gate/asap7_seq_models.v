// ============================================================================
// asap7_seq_models.v : ASAP7 flip-flops for two-state simulation
// ============================================================================

// The library's sequential UDP tables are evaluated by Verilator outside the
// nonblocking region, so a flop behind a clock buffer can take the value
// that another flop launched at the same edge. These models replace the
// flip-flops of the library's SEQ file in the two-state build only.

`timescale 1ns / 10ps

// ============================================================================
// Asynchronous set and reset
// ============================================================================

// Both asserted gives QN = 0, as in the library's table
module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end
endmodule

// ============================================================================
// Rising edge
// ============================================================================

module DFFHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

// ============================================================================
// Falling edge
// ============================================================================

module DFFLQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(negedge CLK) Q <= D;
endmodule
