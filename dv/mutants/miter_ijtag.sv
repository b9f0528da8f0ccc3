// ============================================================================
// miter_ijtag.sv : original and mutated amb_ijtag side by side
// ============================================================================

`include "miter.svh"

module miter_ijtag
  import amb_pkg::*;
(
  input logic     clk_i,
  input logic     rst_ni,
  input logic     tck_i,
  input logic     reset_ni,
  input logic     select_i,
  input logic     capture_en_i,
  input logic     shift_en_i,
  input logic     update_en_i,
  input logic     si_i,
  input status_t  status_i,
  input bus_rsp_t bus_rsp_i
);

  logic     so        [2];
  bus_req_t bus_req   [2];

`define MITER_PARAMS

`define MITER_PORTS(COPY) \
    .clk_i       (clk_i), \
    .rst_ni      (rst_ni), \
    .tck_i       (tck_i), \
    .reset_ni    (reset_ni), \
    .select_i    (select_i), \
    .capture_en_i(capture_en_i), \
    .shift_en_i  (shift_en_i), \
    .update_en_i (update_en_i), \
    .si_i        (si_i), \
    .so_o        (so[COPY]), \
    .status_i    (status_i), \
    .bus_req_o   (bus_req[COPY]), \
    .bus_rsp_i   (bus_rsp_i)

  `MITER_PAIR(amb_ijtag)

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  `MITER_RESET_SEEN

  always_comb begin
    if (reset_seen) begin
      assert (so[0] == so[1]);
      assert (bus_req[0] == bus_req[1]);
    end
  end

endmodule

`undef MITER_PARAMS
`undef MITER_PORTS
