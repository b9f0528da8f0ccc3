# ============================================================================
# cut_netlist.ys : CUT next-state logic mapped to gates
# ============================================================================
#
# Run after amb_cut_logic, and for the fault flow amb_cut_flow_logic, have
# been read, with LANES and the test-point parameters of the simulation:
#   yosys -p "read_slang -G LANES=12 dv/tb/amb_cut_logic.sv;
#             script dv/scripts/cut_netlist.ys;
#             write_verilog -noattr -noexpr build/cut/amb_cut_gates.v"
#
# Cell and pin names follow kyupy's built-in GSC180 library, so the netlist
# loads with kyupy.verilog.load(path, tlib=kyupy.techlib.GSC180). state_i
# holds the pseudo-primary inputs and next_o the pseudo-primary outputs.

hierarchy -check -auto-top
synth -flatten

# Two-input gates only
abc -g AND,NAND,OR,NOR,XOR
opt_clean -purge
check -assert

# Library names
chtype -map $_AND_  AND2X1
chtype -map $_NAND_ NAND2X1
chtype -map $_OR_   OR2X1
chtype -map $_NOR_  NOR2X1
chtype -map $_XOR_  XOR2X1
chtype -map $_NOT_  INVX1
chtype -map $_BUF_  BUFX1
stat
