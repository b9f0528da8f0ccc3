# ============================================================================
# two_vector.py : plain two-vector simulation of the CUT netlist
# ============================================================================
"""Pattern-by-pattern simulation of the CUT netlist, sharing no code with
kyupy. It gives the sequential good machines of the flow and is the
reference of its held-chain and transition-fault checks.

The Yosys netlist is read with the parser of gate_cut.py and compiled into
one Python function of bitwise operations on integers, bit m of every value
belonging to machine m. In a replay the scan chains are shifted tick by tick
from the reference model's scan-in and shift-enable vectors, so v1 and v2
come from the chain contents themselves.
"""

import numpy as np

import gate_cut

OPERATORS = {
    'AND2X1': '{A} & {B}',
    'NAND2X1': '({A} & {B}) ^ ALL',
    'OR2X1': '{A} | {B}',
    'NOR2X1': '({A} | {B}) ^ ALL',
    'XOR2X1': '{A} ^ {B}',
    'XNOR2X1': '{A} ^ {B} ^ ALL',
    'INVX1': '{A} ^ ALL',
    'BUFX1': '{A}',
}

# ============================================================================
# Netlist
# ============================================================================


class Circuit:
    """Compiled next-state function with a fault site on every listed net or
    branch. A fault is a kyupy fault name, a net (stem) or net>reader
    (branch), where the reader is a cell instance or an output port bit."""

    def __init__(self, path, flops, ram_width, names):
        netlist = gate_cut.Netlist(path)

        # Nets and their aliases
        alias = {}
        for lhs, rhs in netlist.assigns:
            alias[lhs] = rhs

        def root(bit):
            while bit in alias:
                bit = alias[bit]
            return bit

        index = {}

        def slot(bit):
            bit = root(bit)
            if bit not in index:
                index[bit] = len(index)
            return index[bit]

        self.state_in = [slot(f'state_i[{f}]') for f in range(flops)]
        self.ram_in = [slot(f'ram_data_i[{b}]') for b in range(ram_width)]
        self.zero = slot("1'b0")
        self.one = slot("1'b1")
        driven = {root(cell[2]['Y']): cell for cell in netlist.cells}
        inputs = {root(f'state_i[{f}]') for f in range(flops)}
        inputs |= {root(f'ram_data_i[{b}]') for b in range(ram_width)} | {"1'b0", "1'b1"}

        # Fault sites, one per net or branch
        cells = {cell[1]: cell for cell in netlist.cells}
        stems = {}
        branches = {}
        self.site = {}
        self.slot = {}
        for name in names:
            stem, _, reader = name.partition('>')
            net = root(stem)
            if net not in driven and net not in inputs:
                raise ValueError(f'fault {name} is not on a driven net')
            if not reader:
                sites = stems
                key = net
            elif reader in cells:
                pins = [pin for pin, bit in cells[reader][2].items()
                        if pin != 'Y' and root(bit) == net]
                if len(pins) != 1:
                    raise ValueError(f'branch {name} reads {len(pins)} pins')
                sites = branches
                key = ('pin', reader, pins[0])
            elif reader.startswith('next_o[') and root(reader) == net:
                sites = branches
                key = ('out', reader)
            else:
                raise ValueError(f'fault {name} is not in the netlist')
            if key not in sites:
                sites[key] = len(stems) + len(branches)
            self.site[name] = sites[key]
            self.slot[name] = slot(net)
        self.sites = len(stems) + len(branches)

        # Evaluation order
        order = []
        done = set(inputs)
        waiting = {}
        for cell in netlist.cells:
            needs = {root(bit) for pin, bit in cell[2].items() if pin != 'Y'}
            waiting[root(cell[2]['Y'])] = (cell, needs)
        readers = {}
        for net, (_, needs) in waiting.items():
            for need in needs:
                readers.setdefault(need, []).append(net)
        count = {net: len(needs - done) for net, (_, needs) in waiting.items()}
        ready = [net for net, left in count.items() if left == 0]
        while ready:
            net = ready.pop()
            order.append(net)
            done.add(net)
            for reader in readers.get(net, ()):
                count[reader] -= 1
                if count[reader] == 0:
                    ready.append(reader)
        if len(order) != len(waiting):
            raise ValueError(f'{path}: combinational loop or undriven cell input')

        # Code, one statement per cell, on local variables because they are
        # twice as fast as list items
        def read(bit, cell_name, pin):
            net = root(bit)
            key = ('pin', cell_name, pin)
            if key in branches:
                return f'((n{slot(net)} & K[{branches[key]}]) | P[{branches[key]}])'
            return f'n{slot(net)}'

        names = ', '.join(f'n{s}' for s in self.state_in)
        lines = ['def frame(state, K, P, ALL):', f'    {names}, = state']
        lines += [f'    n{s} = 0' for s in self.ram_in + [self.zero]]
        lines.append(f'    n{self.one} = ALL')
        for bit, site in stems.items():
            if bit in inputs:
                lines.append(f'    n{slot(bit)} = (n{slot(bit)} & K[{site}]) | P[{site}]')
        for net in order:
            cell = waiting[net][0]
            operands = {pin: read(bit, cell[1], pin) for pin, bit in cell[2].items() if pin != 'Y'}
            lines.append(f'    n{slot(net)} = {OPERATORS[cell[0]].format(**operands)}')
            if net in stems:
                site = stems[net]
                lines.append(f'    n{slot(net)} = (n{slot(net)} & K[{site}]) | P[{site}]')
        outputs = []
        for f in range(flops):
            key = ('out', f'next_o[{f}]')
            bit = root(f'next_o[{f}]')
            if key in branches:
                outputs.append(f'(n{slot(bit)} & K[{branches[key]}]) | P[{branches[key]}]')
            else:
                outputs.append(f'n{slot(bit)}')
        self.probes = sorted(set(self.slot.values()))
        probes = ''.join(f'n{s}, ' for s in self.probes)
        lines.append(f'    return [{", ".join(outputs)}], [{probes}]')
        namespace = {}
        exec(compile('\n'.join(lines), path, 'exec'), namespace)
        self.frame = namespace['frame']
        position = {net: index for index, net in enumerate(self.probes)}
        self.probe = {name: position[net] for name, net in self.slot.items()}

    def evaluate(self, state, forced, all_bits):
        """Next state of every flop from the flop values, with forced[site]
        = (bits forced to 0, bits forced to 1). Also returns the values of
        the fault nets, in the order of probe."""
        keep = [all_bits] * self.sites
        put = [0] * self.sites
        for site, (low, high) in forced.items():
            keep[site] = all_bits ^ (low | high)
            put[site] = high
        return self.frame(state, keep, put, all_bits)


# ============================================================================
# Session replay
# ============================================================================


def replay(circuit, stimuli, stitching, faults, capture):
    """Replays a session tick by tick for the good machine and one machine per
    transition fault (name, stuck value), where stuck value 0 is slow-to-rise.

    Returns the captures (machines, patterns, flops) and the first pattern
    whose unload shows each faulty machine differ from the good one, -1 when
    none."""
    machines = len(faults) + 1
    if machines > 64:
        raise ValueError(f'{len(faults)} faults do not fit the 64-bit captures')
    all_bits = (1 << machines) - 1
    patterns = stimuli.session.patterns
    sites = [circuit.site[name] for name, _ in faults]
    probes = [circuit.probe[name] for name, _ in faults]
    shift_en = stimuli.shift_en.tolist()
    scan_in = stimuli.scan_in.tolist()
    observed = stimuli.observed.tolist()

    # Chain contents, scan-in end first
    chains = [[0] * len(cells) for cells in stitching.cells]
    captures = np.zeros((patterns, stitching.flops), dtype=object)
    first = [-1] * machines

    # Test-point enables sit outside the chains and come from the phase table
    def flops(contents, pattern):
        state = [0] * stitching.flops
        for cells, values in zip(stitching.cells, contents):
            for cell, value in zip(cells, values):
                state[cell] = value
        for f in range(stitching.ctrl_first, stitching.flops):
            state[f] = all_bits if stimuli.value[pattern, f] else 0
        return state

    for p in range(patterns + 1):
        ticks = range(stimuli.ticks[p].start, stimuli.ticks[p].stop)
        for t in ticks:
            if t == ticks[-1]:
                before = [list(values) for values in chains]
            for c, values in enumerate(chains):
                if not shift_en[t][c]:
                    continue
                out = values[-1]
                if p >= 1 and observed[t][c] and 0 < out < all_bits:
                    differ = out ^ (all_bits if out & 1 else 0)
                    for m in range(1, machines):
                        if differ >> m & 1 and first[m] < 0:
                            first[m] = p - 1
                chains[c] = [all_bits if scan_in[t][c] else 0] + values[:-1]
        if p == patterns:
            break

        # Launch and capture
        if capture == 'los':
            v2 = flops(chains, p)
            _, probed = circuit.evaluate(flops(before, p), {}, all_bits)
        else:
            v2, probed = circuit.evaluate(flops(chains, p), {}, all_bits)
        forced = {}
        for m, ((_, stuck), site, probe) in enumerate(zip(faults, sites, probes), 1):
            if (probed[probe] >> m & 1) == stuck:
                low, high = forced.get(site, (0, 0))
                forced[site] = (low | (1 << m), high) if stuck == 0 else (low, high | (1 << m))
        state, _ = circuit.evaluate(v2, forced, all_bits)
        captures[p] = state
        chains = [[state[cell] for cell in cells] for cells in stitching.cells]
    bits = np.array(captures.tolist(), dtype=np.uint64)
    values = np.stack([(bits >> np.uint64(m)) & np.uint64(1) for m in range(machines)]).astype(bool)
    return values, first[1:]


def sequence(circuit, stimuli, frames=1, faults=()):
    """Good captures of sessions whose held chains carry captures into the
    next pattern, one pattern at a time and one session per bit. stimuli
    holds (value, loaded) pairs of (patterns, flops) arrays. With two frames
    every pattern is captured twice, as in launch-on-capture. Stuck-at
    faults (name, value) run one session as the good machine and one machine
    per fault, and the captures of every machine are returned."""
    machines = len(faults) + 1 if faults else len(stimuli)
    if faults and len(stimuli) != 1:
        raise ValueError('faults need exactly one session')
    all_bits = (1 << machines) - 1
    patterns, flops = stimuli[0][0].shape
    value = np.zeros((patterns, flops), dtype=np.int64)
    loaded = np.zeros((patterns, flops), dtype=np.int64)
    for s, (session_value, session_loaded) in enumerate(stimuli):
        bits = all_bits if faults else 1 << s
        value |= np.where(session_value[:patterns], bits, 0)
        loaded |= np.where(session_loaded[:patterns], bits, 0)
    forced = {}
    for m, (name, stuck) in enumerate(faults, 1):
        low, high = forced.get(circuit.site[name], (0, 0))
        forced[circuit.site[name]] = (low | (1 << m), high) if stuck == 0 else (low, high | (1 << m))
    captured = np.zeros((patterns, flops), dtype=np.int64)
    previous = np.zeros(flops, dtype=np.int64)
    for p in range(patterns):
        state = ((value[p] & loaded[p]) | (previous & ~loaded[p])).tolist()
        for _ in range(frames):
            state, _ = circuit.evaluate(state, forced, all_bits)
        previous = np.array(state, dtype=np.int64)
        captured[p] = previous
    return [(captured >> m & 1).astype(bool) for m in range(machines)]
