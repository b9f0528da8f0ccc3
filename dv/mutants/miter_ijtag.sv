// ============================================================================
// miter_ijtag.sv : original and mutated amb_ijtag side by side
// ============================================================================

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

  amb_ijtag u_original (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tck_i       (tck_i),
    .reset_ni    (reset_ni),
    .select_i    (select_i),
    .capture_en_i(capture_en_i),
    .shift_en_i  (shift_en_i),
    .update_en_i (update_en_i),
    .si_i        (si_i),
    .so_o        (so[0]),
    .status_i    (status_i),
    .bus_req_o   (bus_req[0]),
    .bus_rsp_i   (bus_rsp_i)
  );

  amb_ijtag_mutant u_mutant (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tck_i       (tck_i),
    .reset_ni    (reset_ni),
    .select_i    (select_i),
    .capture_en_i(capture_en_i),
    .shift_en_i  (shift_en_i),
    .update_en_i (update_en_i),
    .si_i        (si_i),
    .so_o        (so[1]),
    .status_i    (status_i),
    .bus_req_o   (bus_req[1]),
    .bus_rsp_i   (bus_rsp_i)
  );

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  logic reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_comb begin
    if (reset_seen) begin
      assert (so[0] == so[1]);
      assert (bus_req[0] == bus_req[1]);
    end
  end

endmodule
