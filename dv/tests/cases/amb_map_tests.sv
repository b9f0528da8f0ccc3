// ============================================================================
// amb_map_tests.sv : register map, reset values and access rules
// ============================================================================

// Test-point counts of the build
localparam int unsigned MAP_PHASES = PHASES;
localparam int unsigned MAP_TP_CTRL = TP_CTRL;
localparam int unsigned MAP_TP_OBS = TP_OBS;

typedef struct {
  bit [15:0] address;
  bit [31:0] reset;
  bit [31:0] mask;
  bit        writable;
} map_entry_t;

function automatic bit [31:0] low_bits(int unsigned count);
  return count >= 32 ? 32'hFFFF_FFFF : (32'd1 << count) - 1;
endfunction

// Every register of the map with its reset value and writable bits
function automatic void map_entries(ref map_entry_t entries[$]);
  bit [31:0] groups = low_bits(GROUPS);
  bit [31:0] shape = 32'h0024_9249 & low_bits(3 * GROUPS);
  entries.delete();
  entries.push_back('{REG_ID, SPEC_ID, 0, 0});
  entries.push_back('{REG_BUILD0, {16'(MAX_LEN), 16'(CHAINS)}, 0, 0});
  entries.push_back('{REG_BUILD1, {7'd0, 5'(CHANNELS), 4'(GROUPS), 8'(MISR_W), 8'(PRPG_W)}, 0, 0});
  entries.push_back('{REG_BUILD2, {4'($clog2(STORE_WORDS)), 3'(SE_PIPE), 9'(INTERVALS), 7'd0, 9'(SEEDS)},
                      0, 0});
  entries.push_back('{REG_BUILD3, {8'(PWR_LIMIT), 1'b0, 7'(MAP_TP_OBS), 1'b0, 7'(MAP_TP_CTRL), 4'd0,
                                   4'(MAP_PHASES)}, 0, 0});
  entries.push_back('{REG_CTRL, 0, 0, 1});
  entries.push_back('{REG_STATUS, 0, 0, 0});
  entries.push_back('{REG_FAIL_INTERVAL, 0, 0, 0});
  entries.push_back('{REG_PROGRESS, 0, 0, 0});
  entries.push_back('{REG_STALLS, 0, 0, 0});
  entries.push_back('{REG_IRQ_STATUS, 0, 0, 1});
  entries.push_back('{REG_IRQ_ENABLE, 0, 32'hF, 1});
  entries.push_back('{REG_ERR_STATUS, 0, 0, 0});
  for (int unsigned i = 0; i < ERR_DEPTH; i++) entries.push_back('{16'(REG_ERR_LOG0 + 4 * i), 0, 0, 0});
  for (int unsigned i = 0; i < 8; i++) entries.push_back('{16'(REG_FAIL_MAP0 + 4 * i), 0, 0, 0});
  entries.push_back('{REG_MODE, groups << 16, 32'h0000_1F7F | groups << 16, 1});
  entries.push_back('{REG_LENGTH, 16, 32'h1FFF, 1});
  entries.push_back('{REG_CAPTURE, 32'h112, 32'hFFF, 1});
  entries.push_back('{REG_SHAPE, shape, low_bits(3 * GROUPS), 1});
  entries.push_back('{REG_HOLD, 32'h0001_0000, 32'h07FF_07FF, 1});
  entries.push_back('{REG_PATTERNS, 32'h0001_0001, 32'h01FF_FFFF, 1});
  entries.push_back('{REG_RESEED, 32'h0001_0000, 32'h01FF_FFFF, 1});
  entries.push_back('{REG_TOPUP, 1, 32'h1F, 1});
  entries.push_back('{REG_TIMEOUT0, 32'h0100_0100, 32'hFFFF_FFFF, 1});
  entries.push_back('{REG_TIMEOUT1, 32'h100, 32'hFFFF, 1});
  entries.push_back('{REG_WATCHDOG, 0, 32'hFFFF_FFFF, 1});
  for (bit [15:0] address = REG_SEED_BASE; address <= REG_STREAM_WORDS; address += 4) begin
    entries.push_back('{address, 0, 32'hFFF, 1});
  end
  entries.push_back('{REG_TP_PHASES, 1, 32'hF, 1});
  entries.push_back('{REG_POWER, 1, 32'hFF, 1});
  for (int unsigned n = 0; n < 4; n++) begin
    bit [15:0] address = 16'(REG_POLY0 + 4 * n);
    entries.push_back('{address, 0, PRPG_W > 32 * n ? low_bits(PRPG_W - 32 * n) : 0, 1});
  end
  for (int unsigned j = 0; j < MAP_PHASES; j++) begin
    entries.push_back('{16'(REG_TP_START0 + 4 * j), 0, 32'h00FF_FFFF, 1});
    for (int unsigned w = 0; w < 2; w++) begin
      entries.push_back('{16'(REG_TP_CTRL0 + 8 * j + 4 * w), 0,
                          MAP_TP_CTRL > 32 * w ? low_bits(MAP_TP_CTRL - 32 * w) : 0, 1});
      entries.push_back('{16'(REG_TP_OBS0 + 8 * j + 4 * w), 0,
                          MAP_TP_OBS > 32 * w ? low_bits(MAP_TP_OBS - 32 * w) : 0, 1});
    end
  end
endfunction

// Addresses below the store window that no register holds
function automatic void map_holes(ref bit [15:0] holes[$]);
  holes = '{16'h0074, 16'h0078, 16'h007C, 16'h00AC, 16'h00FC, 16'h0110, 16'h01FC,
            16'h0220, 16'h023C, 16'h02C0, 16'h02FC, 16'h0300, 16'h7FFC};
  if (MAP_PHASES < 8) begin
    holes.push_back(16'(REG_TP_START0 + 4 * MAP_PHASES));
    holes.push_back(16'(REG_TP_CTRL0 + 8 * MAP_PHASES));
    holes.push_back(16'(REG_TP_OBS0 + 8 * MAP_PHASES + 4));
  end
endfunction

task automatic check_reset_values(ref map_entry_t entries[$], input string when);
  bit [31:0] value;
  bit [31:0] expected;
  foreach (entries[i]) begin
    expected = entries[i].reset;
    if (entries[i].address >= REG_POLY0 && entries[i].address < REG_TP_START0) begin
      expected = amb_dpi_reg_read(run_model.handle, entries[i].address);
    end
    apb.read_ok(entries[i].address, value);
    if (value != expected) begin
      tb_error($sformatf("register %03h reads %08h %s, reset value %08h", entries[i].address,
                         value, when, expected));
    end
  end
endtask

// Reset values of the whole map, writable bits, read-only and unmapped
// addresses refused, and the reset values again after rst_ni
task automatic test_register_map();
  map_entry_t entries[$];
  bit [15:0]  holes[$];
  bit [31:0]  value;
  bit         slverr;
  max_cycles = 1_000_000;
  map_entries(entries);
  map_holes(holes);
  check_reset_values(entries, "after reset");

  foreach (entries[i]) begin
    if (entries[i].address inside {REG_CTRL, REG_IRQ_STATUS}) continue;
    if (!entries[i].writable) begin
      apb.write_err(entries[i].address, 32'hFFFF_FFFF);
      continue;
    end
    apb.write_ok(entries[i].address, 32'hFFFF_FFFF);
    apb.read_ok(entries[i].address, value);
    if (value != entries[i].mask) begin
      tb_error($sformatf("register %03h reads %08h after writing ones, writable bits %08h",
                         entries[i].address, value, entries[i].mask));
    end
    apb.write_ok(entries[i].address, 32'h0);
    apb.read_ok(entries[i].address, value);
    if (value != 0) tb_error($sformatf("register %03h reads %08h after writing zero", entries[i].address, value));
    apb.write_ok(entries[i].address, 32'hFFFF_FFFF);
  end
  foreach (holes[i]) begin
    apb.read(holes[i], value, slverr);
    if (!slverr) tb_error($sformatf("read of unmapped %04h completed with %08h", holes[i], value));
    apb.write(holes[i], 32'h1, slverr);
    if (!slverr) tb_error($sformatf("write of unmapped %04h completed", holes[i]));
  end

  block_reset(2);
  check_reset_values(entries, "after rst_ni");
endtask
