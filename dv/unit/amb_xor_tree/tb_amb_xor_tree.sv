// ============================================================================
// tb_amb_xor_tree.sv : parity of every width against a reduction XOR
// ============================================================================

module tb_amb_xor_tree;

  parameter int unsigned SEED = 1;
  parameter int unsigned VECTORS = 2000;

  // Widths below, at and above powers of two, so that padded leaves are used
  localparam int unsigned COUNT = 9;
  localparam logic [8*COUNT-1:0] WIDTHS = {8'd100, 8'd31, 8'd16, 8'd13, 8'd8, 8'd5, 8'd3, 8'd2, 8'd1};
  localparam int unsigned MAX_WIDTH = 100;

  logic [MAX_WIDTH-1:0] data;
  logic [    COUNT-1:0] parity;

  for (genvar w = 0; w < COUNT; w++) begin : g_width
    amb_xor_tree #(
      .WIDTH(WIDTHS[8*w+:8])
    ) dut (
      .data_i  (data[WIDTHS[8*w+:8]-1:0]),
      .parity_o(parity[w])
    );
  end

  int          errors;
  int          checks;
  int unsigned seed;
  logic        expected;

  // Random words with single-bit and all-ones corners
  initial begin
    seed = SEED;
    for (int v = 0; v < VECTORS; v++) begin
      for (int i = 0; i < MAX_WIDTH; i++) data[i] = 1'($urandom(seed));
      if (v < MAX_WIDTH) data = MAX_WIDTH'(1) << v;
      if (v == MAX_WIDTH) data = '1;
      #1;
      for (int w = 0; w < COUNT; w++) begin
        expected = 1'b0;
        for (int i = 0; i < WIDTHS[8*w+:8]; i++) expected ^= data[i];
        checks++;
        // A four-state simulator also sees an unknown parity here
        if (parity[w] !== expected) begin
          errors++;
          if (errors <= 10) $display("ERROR WIDTH %0d: parity %b, expected %b", WIDTHS[8*w+:8], parity[w], expected);
        end
      end
    end

    if (errors == 0) begin
      $display("PASS amb_xor_tree (%0d checks)", checks);
      $finish;
    end else begin
      $display("FAIL amb_xor_tree (%0d errors)", errors);
      $fatal(1);
    end
  end

endmodule
