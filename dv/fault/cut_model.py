# ============================================================================
# cut_model.py : CUT stitching and kyupy gate-level simulation
# ============================================================================

import hashlib
import os
import pickle
from pathlib import Path

import numba
import numpy as np
from kyupy import logic, logic_sim, techlib, verilog

STUCK_AT_0 = 0
STUCK_AT_1 = 1

# Compiling kyupy's propagation kernel takes about a minute, so keep it in
# NUMBA_CACHE_DIR between runs
logic_sim._prop_cpu.enable_caching()

# ============================================================================
# Stitching
# ============================================================================


class Stitching:
    """Chains, cells and X chains as printed by amb_cut_replay_tb.

    The state vector of the flow netlist holds the CUT flops, the observe
    cells, the control enables and the observe enables, in this order. The
    enables are in no chain, and the flow sets them per pattern."""

    def __init__(self, path):
        self.cells = []
        groups = []
        x_chains = []
        with open(path) as table:
            for line in table:
                words = line.split()
                if words[0] == 'build':
                    (self.chains, self.groups, self.max_len, self.lanes, self.cut_flops,
                     self.functional) = map(int, words[1:7])
                elif words[0] == 'ram':
                    self.ram_data, self.ram_stage, self.ram_width = map(int, words[1:4])
                elif words[0] == 'tp':
                    self.ctrl_points, self.observe_cells = map(int, words[1:3])
                    self.site_params = words[3:6]
                elif words[0] == 'chain':
                    chain, group, x_chain, length = map(int, words[1:5])
                    cells = list(map(int, words[5:]))
                    if chain != len(self.cells) or len(cells) != length:
                        raise ValueError(f'{path}: chain {chain} is malformed')
                    self.cells.append(cells)
                    groups.append(group)
                    x_chains.append(x_chain)
                else:
                    raise ValueError(f'{path}: unknown line {words[0]}')
        if len(self.cells) != self.chains:
            raise ValueError(f'{path}: {len(self.cells)} chains listed, {self.chains} expected')
        self.scan_cells = self.cut_flops + self.observe_cells
        self.ctrl_first = self.scan_cells
        self.observe_en_first = self.scan_cells + self.ctrl_points
        self.flops = self.observe_en_first + self.observe_cells
        self.group = np.array(groups)
        self.x_chain = np.array(x_chains, dtype=bool)
        self.length = np.array([len(cells) for cells in self.cells])
        self.longest = int(self.length.max())

        # Cell i of chain c is flop cell_flop[c, i], -1 past the chain's end
        self.cell_flop = np.full((self.chains, self.longest), -1)
        for chain, cells in enumerate(self.cells):
            self.cell_flop[chain, :len(cells)] = cells
        used = np.sort(self.cell_flop[self.cell_flop >= 0])
        if not np.array_equal(used, np.arange(self.scan_cells)):
            raise ValueError(f'{path}: the chains do not hold every flop exactly once')

    def group_first(self):
        return [int(np.flatnonzero(self.group == g)[0]) for g in range(self.groups)]


# ============================================================================
# Netlist and fault list
# ============================================================================


def load_circuit(path, cache=None):
    """kyupy circuit of the netlist. Parsing takes about 15 s, so a pickled
    copy is kept in cache, which records the digest of the netlist it was
    made from and is rewritten when that differs."""
    digest = hashlib.sha256(Path(path).read_bytes()).hexdigest()
    if cache and Path(cache).exists():
        with open(cache, 'rb') as source:
            stored, circuit = pickle.load(source)
        if stored == digest:
            return circuit
    circuit = verilog.load(path, tlib=techlib.GSC180)
    if cache:
        partial = Path(f'{cache}.{os.getpid()}')
        with open(partial, 'wb') as out:
            pickle.dump((digest, circuit), out, protocol=pickle.HIGHEST_PROTOCOL)
        partial.replace(cache)
    return circuit


class Netlist:
    """The Yosys-mapped next-state logic, loaded with kyupy."""

    def __init__(self, path, stitching, cache=None):
        self.circuit = load_circuit(path, cache)
        self.s_nodes = self.circuit.s_nodes
        position = {node.name: index for index, node in enumerate(self.s_nodes)}
        flops = range(stitching.flops)
        self.state_in = np.array([position[f'state_i[{f}]'] for f in flops])
        self.next_out = np.array([position[f'next_o[{f}]'] for f in flops])
        self.ram_in = np.array([position[f'ram_data_i[{b}]'] for b in range(stitching.ram_width)])
        if len(self.s_nodes) != 2 * stitching.flops + stitching.ram_width:
            raise ValueError(f'{path}: ports do not match {stitching.flops} flops')
        self.out_line = np.array([self.s_nodes[s].ins[0].index for s in self.next_out])
        self.simulators = {}

    def simulator(self, sims):
        """Two-valued kyupy simulator for pattern-by-pattern runs, built once."""
        if sims not in self.simulators:
            self.simulators[sims] = logic_sim.LogicSim(self.circuit, sims=sims, m=2)
        return self.simulators[sims]

    def faults(self):
        """Stuck-at 0 and 1 on every stem and on every branch of a net with two
        or more readers. A net with one reader is one site."""
        sites = {}
        for fork in self.circuit.forks.values():
            stem = fork.ins[0]
            if stem is None:
                continue
            sites.setdefault(stem.index, (fork.name, True))
            readers = [line for line in fork.outs if line is not None]
            if len(readers) > 1:
                for line in readers:
                    sites.setdefault(line.index, (f'{fork.name}>{line.reader.name}', False))
        return [(line, value, name, stem)
                for line, (name, stem) in sorted(sites.items())
                for value in (STUCK_AT_0, STUCK_AT_1)]

    def x_cone(self, frames=1):
        """Flops whose state after the given number of captures can depend on
        the RAM read data."""
        cone = np.zeros(0, dtype=int)
        for _ in range(frames):
            reached = set()
            todo = [self.s_nodes[s].outs[0] for s in self.ram_in]
            todo += [self.s_nodes[s].outs[0] for s in self.state_in[cone]]
            while todo:
                line = todo.pop()
                if line is None or line.index in reached:
                    continue
                reached.add(line.index)
                todo.extend(line.reader.outs)
            cone = np.flatnonzero(np.isin(self.out_line, list(reached)))
        return cone


# ============================================================================
# Simulation
# ============================================================================

KERNEL_NETLIST = """module kernels(a, b, y);
  input a, b;
  output y;
  wire n;
  NAND2X1 g0 (.A(a), .B(b), .Y(n));
  INVX1 g1 (.A(n), .Y(y));
endmodule
"""


def compile_kernels():
    """Compiles kyupy's propagation kernel and _cone into NUMBA_CACHE_DIR. A
    two-gate netlist gives them the argument types of the CUT, so this can
    run before the CUT netlist exists."""
    circuit = verilog.parse(KERNEL_NETLIST, tlib=techlib.GSC180)
    sim = logic_sim.LogicSim(circuit, sims=8, m=2)
    sim.c_prop()
    _cone(sim.ops, np.zeros(len(sim.c_locs), dtype=np.bool_))



@numba.njit(cache=True)
def _cone(ops, mark):
    keep = np.zeros(ops.shape[0], dtype=np.bool_)
    for i in range(ops.shape[0]):
        if mark[ops[i, 1]] or mark[ops[i, 2]] or mark[ops[i, 3]] or mark[ops[i, 4]] or \
                mark[ops[i, 5]]:
            mark[ops[i, 1]] = True
            keep[i] = True
    return keep


def pack(bits):
    """Bool array (..., patterns) to kyupy's bit-parallel bytes."""
    return np.packbits(bits, axis=-1, bitorder='little')


def unpack(packed, patterns):
    return np.unpackbits(packed, axis=-1, bitorder='little', count=patterns).astype(bool)


def first_pattern(rows):
    """Lowest pattern with a bit set in any row, or None."""
    if len(rows) == 0:
        return None
    any_row = np.bitwise_or.reduce(rows, axis=0)
    nonzero = np.flatnonzero(any_row)
    if len(nonzero) == 0:
        return None
    byte = int(any_row[nonzero[0]])
    return 8 * int(nonzero[0]) + (byte & -byte).bit_length() - 1


def pattern_range(nbytes, first, last):
    bits = np.zeros(8 * nbytes, dtype=bool)
    bits[first:last + 1] = True
    return pack(bits)


class Machine:
    """Two-valued kyupy simulation of every pattern of a session at once. The
    RAM read data is driven 0, which is exact outside x_cone()."""

    def __init__(self, netlist, patterns):
        self.netlist = netlist
        self.patterns = patterns
        self.sim = logic_sim.LogicSim(netlist.circuit, sims=patterns, m=2)
        locs = self.sim.c_locs
        self.in_loc = locs[self.sim.ppi_offset + netlist.state_in]
        self.ram_loc = locs[self.sim.ppi_offset + netlist.ram_in]
        self.out_loc = locs[self.sim.ppo_offset + netlist.next_out]
        self.nbytes = self.sim.c.shape[-1]
        self.all_patterns = np.full(self.nbytes, 255, dtype=np.uint8)

    def good(self, stimulus):
        """Captures (flops, patterns) for a stimulus of the same shape."""
        self.sim.c[self.in_loc, 0] = pack(stimulus)
        self.sim.c[self.ram_loc, 0] = 0
        self.sim.c_prop()
        self.c_good = self.sim.c.copy()
        return unpack(self.sim.c[self.out_loc, 0], self.patterns)

    def line_value(self, line):
        """Good value of a line in every pattern, packed."""
        return self.c_good[self.sim.c_locs[line], 0].copy()

    def fault(self, line, value, flips=(), mask=None, probe=None):
        """Simulates one stuck-at fault on the fault's fanout cone only, with
        the stimulus bits in flips (flop, pattern) inverted. The fault acts in
        the patterns set in mask (all by default), and line -1 is no fault.
        Returns the flops in the cone and their differences to the good
        machine, packed, and the value of line probe if one is given."""
        c = self.sim.c
        locs = self.sim.c_locs
        mark = np.zeros(len(locs), dtype=np.bool_)
        if line >= 0:
            mark[line] = True
        flipped = []
        for flop, pattern in flips:
            ppi = self.sim.ppi_offset + self.netlist.state_in[flop]
            mark[ppi] = True
            c[locs[ppi], 0, pattern // 8] ^= np.uint8(1 << (pattern % 8))
            flipped.append(locs[ppi])
        ops = self.sim.ops[_cone(self.sim.ops, mark)]
        logic_sim._prop_cpu(ops, locs, c, int(line), self.all_patterns if mask is None else mask,
                            int(value))

        cone = np.flatnonzero(mark[self.netlist.out_line])
        out = self.out_loc[cone]
        diff = c[out, 0] ^ self.c_good[out, 0]
        probed = None if probe is None else c[locs[probe], 0].copy()

        touched = np.concatenate([locs[ops[:, 1]], np.array(flipped, dtype=locs.dtype)])
        c[touched] = self.c_good[touched]
        if probe is None:
            return cone, diff
        return cone, diff, probed

    def inputs_high(self, flops):
        """Simulates the given state inputs at 1 in every pattern, on their
        fanout cone only. Returns the flops in the cone and their differences
        to the good machine, packed."""
        c = self.sim.c
        locs = self.sim.c_locs
        mark = np.zeros(len(locs), dtype=np.bool_)
        raised = []
        for flop in flops:
            ppi = self.sim.ppi_offset + self.netlist.state_in[flop]
            mark[ppi] = True
            c[locs[ppi], 0] = 255
            raised.append(locs[ppi])
        ops = self.sim.ops[_cone(self.sim.ops, mark)]
        logic_sim._prop_cpu(ops, locs, c, -1, self.all_patterns, 0)
        cone = np.flatnonzero(mark[self.netlist.out_line])
        out = self.out_loc[cone]
        diff = c[out, 0] ^ self.c_good[out, 0]
        touched = np.concatenate([locs[ops[:, 1]], np.array(raised, dtype=locs.dtype)])
        c[touched] = self.c_good[touched]
        return cone, diff


def sequence(netlist, stimuli, fault=(-1, 0)):
    """Captures of sessions whose held chains carry captures into the next
    pattern, one pattern at a time, with a stuck-at fault (line, value) if
    given. stimuli holds (value, loaded) pairs of (patterns, flops) arrays,
    and each session runs in its own kyupy slot."""
    sim = netlist.simulator(8 * ((len(stimuli) + 7) // 8))
    in_loc = sim.c_locs[sim.ppi_offset + netlist.state_in]
    ram_loc = sim.c_locs[sim.ppi_offset + netlist.ram_in]
    out_loc = sim.c_locs[sim.ppo_offset + netlist.next_out]
    patterns = len(stimuli[0][0])
    flops = len(netlist.state_in)
    captured = np.zeros((len(stimuli), patterns, flops), dtype=bool)
    previous = np.zeros((flops, len(stimuli)), dtype=bool)
    mask = np.full(sim.c.shape[-1], 255, dtype=np.uint8)
    for p in range(patterns):
        state = np.stack([np.where(loaded[p], value[p], previous[:, s])
                          for s, (value, loaded) in enumerate(stimuli)], axis=1)
        sim.c[in_loc, 0] = pack(state)
        sim.c[ram_loc, 0] = 0
        sim.c_prop(fault_line=fault[0], fault_mask=mask, fault_model=fault[1])
        previous = unpack(sim.c[out_loc, 0], len(stimuli))
        captured[:, p] = previous.T
    return captured


def good_unknown(netlist, states):
    """Captures of each state with the RAM read data unknown, in kyupy's
    4-valued logic. Returns (value, unknown) arrays of shape (states, flops)."""
    sim = logic_sim.LogicSim(netlist.circuit, sims=len(states), m=4)
    assigned = np.full((len(netlist.s_nodes), len(states)), logic.UNASSIGNED, np.uint8)
    assigned[netlist.state_in] = np.where(np.transpose(states), logic.ONE, logic.ZERO)
    assigned[netlist.ram_in] = logic.UNKNOWN
    sim.s[0] = logic.mv_to_bp(assigned)
    sim.s_to_c()
    sim.c_prop()
    sim.c_to_s()
    result = logic.bp_to_mv(sim.s[1, netlist.next_out])[:, :len(states)].T
    if not np.isin(result, (logic.ZERO, logic.ONE, logic.UNKNOWN)).all():
        raise ValueError('4-valued simulation left an output unassigned')
    return result == logic.ONE, result == logic.UNKNOWN
