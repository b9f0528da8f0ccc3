#!/usr/bin/env python3
# ============================================================================
# fault_run.py : stuck-at coverage and diagnosis expectations with kyupy
# ============================================================================
"""Diagnosis expectation file, written by the diagnosis command.

Lines starting with # are comments. Every other line is a keyword and fields
separated by spaces, numbers in decimal unless marked 0x:

  build   CHAINS GROUPS MAX_LEN LANES FLOPS PRPG_W MISR_W
  netlist SHA256 of the gate-level netlist the faults refer to
  reg     ADDRESS VALUE     every programming register
  store   WORD VALUE        store words written before the start (seeds,
                            goldens, static mask), 64 bits, all others 0
  golden  INTERVAL VALUE    good-machine signature, MISR_W bits
  fault   ID NET STUCK DETECTED FIRST_FAIL FAIL_MAP SIGNATURE...

ID is the fault's index in the fault list, NET the net of the Yosys netlist
(write_verilog -noattr) that is stuck, STUCK 0 or 1, DETECTED 1 when kyupy
sees an observed response bit differ. FIRST_FAIL is the first interval whose
signature differs from its golden value, -1 when none. FAIL_MAP has bit k set
for a failing interval k, and one SIGNATURE per interval follows, in hex.
"""

import argparse
import hashlib
import re
import subprocess
import sys
import time
from pathlib import Path

try:
    import numpy as np

    import cut_model
    import session as bist
    import two_vector
except ImportError as missing:
    print(f'FAIL fault-packages {missing}')
    sys.exit(1)

# ============================================================================
# Set-up
# ============================================================================


class Context:

    def __init__(self, args):
        self.args = args
        self.stitching = cut_model.Stitching(args.table)
        self.netlist = cut_model.Netlist(args.netlist, self.stitching,
                                         Path(args.out) / 'amb_cut_gates.pkl')
        self.compiled = None
        self.model = bist.Model(args.model, self.stitching)
        self.x_cone = self.netlist.x_cone()
        st = self.stitching
        if not np.isin(self.x_cone, np.arange(st.functional, st.flops)).all():
            raise RuntimeError('RAM read data reaches a functional flop')
        self.unknown = np.zeros(st.flops, dtype=bool)
        self.unknown[self.x_cone] = True

    def circuit(self):
        """Netlist compiled to Python without fault sites, made once."""
        if self.compiled is None:
            st = self.stitching
            self.compiled = two_vector.Circuit(self.args.netlist, st.flops, st.ram_width, [])
        return self.compiled

    def session(self, mode, patterns, interval_length, **extra):
        """Session of a mode: plain, or kN with 20% non-shift chains, or kNhP
        with P% non-shift chains. A tp suffix applies the phase table of the
        run, its starts scaled to the pattern count."""
        st = self.stitching
        base = mode[:-2] if mode.endswith('tp') else mode
        if base == 'plain':
            settings = dict(plain=True)
        else:
            match = re.fullmatch(r'k(\d)(?:h(\d+))?', base)
            if not match:
                raise ValueError(f'unknown mode {mode}')
            percent = int(match[2] or 20)
            settings = dict(k=int(match[1]), hold=st.chains * percent // 100,
                            stride=7 if st.chains > 8 else 3)
        if mode.endswith('tp'):
            settings['phases'] = self.phases(patterns)
        settings.update(extra)
        return bist.Session(mode, st, patterns, interval_length, seed=self.args.seed, **settings)

    def phases(self, patterns):
        """Phase table of --phases as (start, control mask, observe mask), the
        starts given for 4,096 patterns."""
        table = []
        for entry in self.args.phases.split(','):
            start, ctrl, observe = entry.split(':')
            table.append((int(start) * patterns // 4096, int(ctrl, 16), int(observe, 16)))
        return tuple(table)


def describe(mode):
    text = ', with the phase table' if mode.endswith('tp') else ''
    mode = mode[:-2] if mode.endswith('tp') else mode
    if mode == 'plain':
        return 'plain' + text
    match = re.fullmatch(r'k(\d)(?:h(\d+))?', mode)
    return f'k = {match[1]}, {match[2] or 20}% non-shift' + text


def phase_lines(session):
    st = session.stitching
    lines = []
    for j, (start, ctrl, observe) in enumerate(session.phases):
        lines.append(f'INFO phase {j} from pattern {start}: control enables '
                     f'{ctrl:0{(st.ctrl_points + 3) // 4}x}, observe enables '
                     f'{observe:0{(st.observe_cells + 3) // 4}x}')
    return lines


def states(stimuli, captured, patterns=None):
    """Flop values at each capture: the load's scan-in, or the previous capture
    in a held chain."""
    if patterns is None:
        patterns = stimuli.session.patterns if captured is None else len(captured)
    result = np.array(stimuli.value[:patterns])
    if not stimuli.loaded[0].all():
        raise RuntimeError('load 0 leaves flops unloaded')
    if captured is None:
        if not stimuli.loaded[:patterns].all():
            raise RuntimeError(f'{stimuli.session.name}: held chains need the sequential run')
        return result
    for p in range(1, patterns):
        held = ~stimuli.loaded[p]
        result[p, held] = captured[p - 1, held]
    return result


def sequential(ctx, all_stimuli, frames=1):
    """Good captures of the sessions with held chains, pattern by pattern and
    all sessions at once, None for the others. They come from the netlist
    compiled by two_vector.py, not from kyupy, which is four times slower
    on one pattern at a time."""
    held = [s for s in all_stimuli if not s.loaded[1:s.session.patterns].all()]
    captured = []
    if held:
        patterns = held[0].session.patterns
        captured = two_vector.sequence(
            ctx.circuit(), [(s.value[:patterns], s.loaded[:patterns]) for s in held], frames)
    return [captured.pop(0) if s in held else None for s in all_stimuli]


def prepare(ctx, machine, stimuli, captured):
    """Pattern-parallel good machine of a session, checked against the
    sequential run. Returns the captures (patterns, flops)."""
    patterns = machine.patterns
    good = machine.good(states(stimuli, captured, patterns).T).T
    if captured is not None and not np.array_equal(good, captured[:patterns]):
        raise RuntimeError(f'{stimuli.session.name}: parallel and sequential runs differ')
    seen = stimuli.seen[1:patterns + 1]
    kept = ~stimuli.loaded[1:patterns + 1]
    if seen[:, ctx.x_cone].any() or kept[:, ctx.x_cone].any():
        raise RuntimeError(f'{stimuli.session.name}: an X-source flop is observed or held')
    return good


def fault_effect(machine, fault, seen, kept, to_end, launch=None):
    """First observed difference of a fault, following held chains exactly.

    Returns (first detecting pattern or None, differences of every capture
    as (flops, bytes) when to_end is set). A pass is exact up to the first
    pattern whose differing capture stays in a held chain, so the next pass
    starts after that pattern with the held flops inverted. With a launch
    the fault is a transition fault, simulated on launch.second."""
    line, value = fault[0], fault[1]
    patterns = machine.patterns
    start = 0
    flips = []
    detected = None
    effect = np.zeros((len(seen), machine.nbytes), dtype=np.uint8) if to_end else None
    while True:
        if launch is None:
            cone, diff = machine.fault(line, value, flips)
        else:
            active, moved = launch.inputs(fault, start, flips)
            cone, diff = machine.fault(line, value, moved, active)
        window = cut_model.pattern_range(machine.nbytes, start, patterns - 1)
        diff &= window
        hit = cut_model.first_pattern(diff & seen[cone])
        carry = cut_model.first_pattern(diff & kept[cone])
        end = patterns - 1 if carry is None else carry
        if hit is not None and hit <= end and detected is None:
            detected = hit
            if not to_end:
                return detected, None
        if to_end:
            keep = cut_model.pattern_range(machine.nbytes, start, end)
            effect[cone] = (effect[cone] & ~keep) | (diff & keep)
        if carry is None or carry + 1 >= patterns:
            return detected, effect
        rows = np.flatnonzero(cut_model.unpack(diff & kept[cone], patterns)[:, carry])
        start = carry + 1
        flips = [(int(cone[r]), start) for r in rows]


def packed_masks(stimuli, patterns=None):
    patterns = patterns or stimuli.session.patterns
    seen = cut_model.pack(stimuli.seen[1:patterns + 1].T)
    kept = cut_model.pack(~stimuli.loaded[1:patterns + 1].T)
    return seen, kept


# Most faults are detected within the first patterns, which simulate many
# times faster than the whole session
PREFIX = 64


def first_hit(runs, fault):
    """First detecting pattern of a fault or None. runs holds (machine, seen,
    kept, launch) for the first PREFIX patterns and for the whole session."""
    for machine, seen, kept, launch in runs:
        hit, _ = fault_effect(machine, fault, seen, kept, False, launch)
        if hit is not None:
            return hit
    return None


# ============================================================================
# Cross-check against the SystemVerilog CUT model
# ============================================================================


def hex_bits(bits):
    return int.from_bytes(np.packbits(bits, bitorder='little').tobytes(), 'little')


def bits_of(text, count):
    raw = int(text, 16).to_bytes((count + 7) // 8, 'little')
    return np.unpackbits(np.frombuffer(raw, np.uint8), bitorder='little', count=count).astype(bool)


def crosscheck(ctx, mode, patterns):
    """Unloads of kyupy's good machine against a replay of the same ticks on
    the SystemVerilog CUT model, X flags included."""
    st = ctx.stitching
    full = ctx.session(mode, 4096, 64, seed_count=16, reseed_period=256)
    if mode.endswith('tp'):
        full.phases = ctx.phases(patterns)
    stimuli = bist.Stimuli(ctx.model, full)
    captured = cut_model.sequence(
        ctx.netlist, [(stimuli.value[:patterns], stimuli.loaded[:patterns])])[0]
    value, unknown = cut_model.good_unknown(ctx.netlist, states(stimuli, captured))
    if not np.array_equal(value & ~unknown, captured & ~unknown):
        raise RuntimeError('2-valued and 4-valued good machines differ')
    if np.flatnonzero(unknown.any(axis=0)).tolist() != ctx.x_cone.tolist():
        raise RuntimeError('X captures do not match the X cone')

    # Replay
    folder = Path(ctx.args.out)
    stimulus_path = folder / f'replay_{mode}.stim'
    response_path = folder / f'replay_{mode}.resp'
    all_groups = (1 << st.groups) - 1
    with open(stimulus_path, 'w') as out:
        for p in range(patterns + 1):
            for t in range(stimuli.ticks[p].start, stimuli.ticks[p].stop):
                out.write(f'S {hex_bits(stimuli.shift_en[t]):x} {hex_bits(stimuli.scan_in[t]):x}\n')
            if p < patterns:
                ctrl, observe = full.enables(p)
                out.write(f'C {all_groups:x} {ctrl:x} {observe:x}\n')
    subprocess.run([ctx.args.replay, f'+stimulus={stimulus_path}',
                    f'+response={response_path}'], check=True, capture_output=True)
    rows = [line.split() for line in open(response_path).read().splitlines()]
    sv_value = np.array([bits_of(row[0], st.chains) for row in rows])
    sv_x = np.array([bits_of(row[1], st.chains) for row in rows])

    # Expected unloads, load 0 from the unknown power-up state
    expect, expect_x, load = [], [], []
    for p in range(patterns + 1):
        if p == 0:
            v, x = stimuli.unload(0, np.zeros(st.flops, bool), np.ones(st.flops, bool))
        else:
            v, x = stimuli.unload(p, value[p - 1], unknown[p - 1])
        expect.append(v)
        expect_x.append(x)
        load += [p] * len(v)
    expect = np.concatenate(expect)
    expect_x = np.concatenate(expect_x)

    name = f'fault-crosscheck-{mode}'
    if sv_value.shape != expect.shape:
        print(f'FAIL {name} {len(rows)} ticks replayed, {len(expect)} expected')
        return False
    wrong = (sv_x != expect_x) | (~sv_x & (sv_value != expect))
    checked = int((~sv_x & ~wrong).sum())
    for tick, chain in np.argwhere(wrong)[:10]:
        print(f'INFO {name} load {load[tick]} tick {tick} chain {chain}: SystemVerilog '
              f'{int(sv_value[tick, chain])} x {int(sv_x[tick, chain])}, kyupy '
              f'{int(expect[tick, chain])} x {int(expect_x[tick, chain])}')
    if wrong.any() or checked == 0:
        print(f'FAIL {name} {int(wrong.sum())} scan-out bits differ, {checked} agree')
        return False
    print(f'PASS {name} {patterns} patterns, {len(rows)} ticks, {checked} known scan-out bits '
          f'agree, X flags equal')
    return True


def exactness(ctx, patterns, count):
    """Pattern-parallel fault simulation against a pattern-by-pattern run of
    the netlist compiled by two_vector.py with the fault injected, on faults
    that reach a held chain and on others."""
    session = ctx.session('k1', patterns, patterns, seed_count=4, reseed_period=16)
    stimuli = bist.Stimuli(ctx.model, session)
    captured = sequential(ctx, [stimuli])[0]
    machine = cut_model.Machine(ctx.netlist, patterns)
    good = prepare(ctx, machine, stimuli, captured)
    seen, kept = packed_masks(stimuli)
    faults = ctx.netlist.faults()
    picked = {True: [], False: []}
    for index in np.random.default_rng(ctx.args.seed).permutation(len(faults)):
        _, effect = fault_effect(machine, faults[index], seen, kept, True)
        held = bool((effect & kept).any())
        if effect.any() and len(picked[held]) < count // 2:
            picked[held].append(index)
        if len(picked[True]) + len(picked[False]) == count:
            break
    chosen = picked[True] + picked[False]
    names = [(faults[index][2], faults[index][1]) for index in chosen]
    circuit = two_vector.Circuit(ctx.args.netlist, ctx.stitching.flops, ctx.stitching.ram_width,
                                 [name for name, _ in names])
    stimulus = [(stimuli.value[:patterns], stimuli.loaded[:patterns])]
    reference = two_vector.sequence(circuit, stimulus, faults=names)
    if not np.array_equal(reference[0], good):
        raise RuntimeError('good machines of the pattern-by-pattern run differ')
    wrong = []
    for index, faulty in zip(chosen, reference[1:]):
        _, effect = fault_effect(machine, faults[index], seen, kept, True)
        if not np.array_equal(good ^ cut_model.unpack(effect, patterns).T, faulty):
            wrong.append(int(index))
    name = 'fault-exact'
    if wrong or len(picked[True]) == 0:
        print(f'FAIL {name} faults {wrong} differ, {len(picked[True])} reach a held chain')
        return False
    print(f'PASS {name} {len(picked[True])} faults that reach a held chain and '
          f'{len(picked[False])} others match a pattern-by-pattern run over {patterns} patterns')
    return True


# ============================================================================
# Stuck-at coverage
# ============================================================================


def draw(ctx, faults, sample):
    """Indices of the faults to run, all or a sample on the run's seed."""
    if not sample:
        return np.arange(len(faults)), f'all {len(faults)} faults'
    chosen = np.sort(np.random.default_rng(ctx.args.seed).choice(len(faults), sample,
                                                                 replace=False))
    return chosen, f'a sample of {len(chosen)} faults (seed {ctx.args.seed})'


def coverage(ctx, modes, patterns, sample):
    if 'plain' not in modes:
        raise RuntimeError('coverage needs plain mode as the baseline')
    faults = ctx.netlist.faults()
    chosen, what = draw(ctx, faults, sample)
    print(f'INFO fault-coverage {what} of a list of {len(faults)} (stuck-at 0 and 1 on every '
          f'stem and fanout branch), {patterns} patterns')

    started = time.time()
    sessions = [ctx.session(mode, patterns, 64, seed_count=16, reseed_period=256)
                for mode in modes]
    all_stimuli = [bist.Stimuli(ctx.model, s) for s in sessions]
    all_captured = sequential(ctx, all_stimuli)
    machines = [cut_model.Machine(ctx.netlist, n) for n in sorted({min(PREFIX, patterns),
                                                                  patterns})]
    print(f'INFO fault-coverage stimuli and sequential good machines in '
          f'{time.time() - started:.0f} s')

    result = {}
    for stimuli, captured in zip(all_stimuli, all_captured):
        started = time.time()
        runs = []
        for machine in machines:
            prepare(ctx, machine, stimuli, captured)
            runs.append((machine, *packed_masks(stimuli, machine.patterns), None))
        hits = np.array([first_hit(runs, faults[index]) for index in chosen], dtype=float)
        mode = stimuli.session.name
        result[mode] = 100.0 * np.count_nonzero(hits == hits) / len(chosen)
        curve = ', '.join(f'{100.0 * np.count_nonzero(hits < n) / len(chosen):.2f}% at {n}'
                          for n in (64, 256, 1024) if n < patterns)
        if mode.endswith('tp'):
            for line in phase_lines(stimuli.session):
                print(line)
        print(f'INFO fault-coverage {mode} ({describe(mode)}) {result[mode]:.2f}% ({curve}), '
              f'{np.count_nonzero(hits != hits)} of {len(chosen)} faults undetected, in '
              f'{time.time() - started:.0f} s')

    passed = True
    for mode in (m for m in modes if m.endswith('tp') and m[:-2] in result):
        print(f'INFO fault-coverage-test-points {mode[:-2]} {result[mode[:-2]]:.2f}% without and '
              f'{result[mode]:.2f}% with the phased test points, '
              f'{result[mode] - result[mode[:-2]]:+.2f} points, {what}')
    for mode in (m for m in modes if m != 'plain' and not m.endswith('tp')):
        difference = result[mode] - result['plain']
        text = (f'fault-coverage-{mode} {result[mode]:.2f}% against plain {result["plain"]:.2f}%, '
                f'difference {difference:+.2f} points')
        if mode != 'k1':
            print(f'INFO {text}')
        elif abs(difference) <= 1.0:
            print(f'PASS {text} (limit 1.0), {what}')
        else:
            print(f'FAIL {text} (limit 1.0), {what}')
            passed = False
    return passed


# ============================================================================
# Transition faults
# ============================================================================

CAPTURES = ('loc', 'los')
CAPTURE_NAMES = {'loc': 'launch-on-capture', 'los': 'launch-on-shift'}


class Launch:
    """Good machines of the two vectors of every pattern. first simulates v1
    and second v2, whose capture is unloaded. In launch-on-capture v1 is the
    loaded state and v2 its first capture. In launch-on-shift v1 is the
    state before the last shift tick and v2 the loaded state."""

    def __init__(self, ctx, patterns):
        self.ctx = ctx
        self.first = cut_model.Machine(ctx.netlist, patterns)
        self.second = cut_model.Machine(ctx.netlist, patterns)
        self.x_cone = {'loc': ctx.netlist.x_cone(2), 'los': ctx.x_cone}

    def prepare(self, capture, stimuli, captured):
        """Good machines of a session, checked against the sequential run.
        Returns the unloaded captures (patterns, flops)."""
        self.capture = capture
        patterns = self.second.patterns
        loaded = states(stimuli, captured, patterns)
        if capture == 'los':
            self.first.good(np.where(stimuli.launched[:patterns], stimuli.launch[:patterns],
                                     loaded).T)
            second = loaded
        else:
            second = self.first.good(loaded.T).T
        good = self.second.good(second.T).T
        name = f'{stimuli.session.name} {capture}'
        if captured is not None and not np.array_equal(good, captured[:patterns]):
            raise RuntimeError(f'{name}: parallel and sequential runs differ')
        seen = stimuli.seen[1:patterns + 1]
        kept = ~stimuli.loaded[1:patterns + 1]
        x_cone = self.x_cone[capture]
        if seen[:, x_cone].any() or kept[:, x_cone].any():
            raise RuntimeError(f'{name}: an X-source flop is observed or held')
        return good

    def inputs(self, fault, start, flips):
        """Patterns in which the fault is launched, because v1 holds its line
        at the initial value (the stuck value), and the stimulus flips of the
        capture frame, for a pass with the flops in flips inverted."""
        line, value = fault[0], fault[1]
        active = self.first.line_value(line)
        if value == cut_model.STUCK_AT_0:
            active = ~active
        if not flips:
            return active, flips
        cone, diff, level = self.first.fault(-1, 0, flips, probe=line)
        byte, bit = divmod(start, 8)
        launched = int(level[byte]) >> bit & 1 == value
        active[byte] = (int(active[byte]) & ~(1 << bit)) | (launched << bit)
        if self.capture == 'los':
            return active, flips
        rows = np.flatnonzero(cut_model.unpack(diff, self.first.patterns)[:, start])
        return active, [(int(cone[r]), start) for r in rows]


def transition(ctx, modes, captures, patterns, sample):
    if not set(captures) <= set(CAPTURES):
        raise ValueError(f'unknown capture mode in {captures}')
    faults = ctx.netlist.faults()
    chosen, what = draw(ctx, faults, sample)
    print(f'INFO fault-transition {what} of a list of {len(faults)} (slow-to-rise and '
          f'slow-to-fall on every stem and fanout branch), {patterns} patterns')

    started = time.time()
    sessions = [ctx.session(mode, patterns, 64, seed_count=16, reseed_period=256)
                for mode in modes]
    all_stimuli = [bist.Stimuli(ctx.model, s) for s in sessions]
    launches = [Launch(ctx, n) for n in sorted({min(PREFIX, patterns), patterns})]
    print(f'INFO fault-transition stimuli in {time.time() - started:.0f} s')

    for capture in captures:
        started = time.time()
        all_captured = sequential(ctx, all_stimuli, 2 if capture == 'loc' else 1)
        print(f'INFO fault-transition {capture} sequential good machines in '
              f'{time.time() - started:.0f} s')
        for stimuli, captured in zip(all_stimuli, all_captured):
            started = time.time()
            runs = []
            for launch in launches:
                launch.prepare(capture, stimuli, captured)
                runs.append((launch.second, *packed_masks(stimuli, launch.second.patterns),
                             launch))
            hits = np.array([first_hit(runs, faults[index]) for index in chosen], dtype=float)
            figure = 100.0 * np.count_nonzero(hits == hits) / len(chosen)
            curve = ', '.join(f'{100.0 * np.count_nonzero(hits < n) / len(chosen):.2f}% at {n}'
                              for n in (64, 256, 1024) if n < patterns)
            print(f'INFO fault-transition {capture} {stimuli.session.name} '
                  f'({CAPTURE_NAMES[capture]}, {describe(stimuli.session.name)}) {figure:.2f}% '
                  f'({curve}) in {time.time() - started:.0f} s')
    return True


def transition_check(ctx, modes, patterns, count):
    """Transition faults of the flow against a tick-by-tick replay of the
    session on the gate netlist (two_vector.py): every capture of the good
    machine and of every faulty machine, and the first detecting pattern."""
    faults = ctx.netlist.faults()
    launch = Launch(ctx, patterns)
    runs = []
    for mode in modes:
        session = ctx.session(mode, patterns, patterns // 4, seed_count=4, reseed_period=64)
        stimuli = bist.Stimuli(ctx.model, session)
        for capture in CAPTURES:
            captured = sequential(ctx, [stimuli], 2 if capture == 'loc' else 1)[0]
            good = launch.prepare(capture, stimuli, captured)
            seen, kept = packed_masks(stimuli)

            # Detected, undetected and any faults, drawn in an order of their
            # own, and simulated to the end once picked
            rng = np.random.default_rng([ctx.args.seed, len(runs)])
            wanted = {'detected': count // 3, 'undetected': count // 4}
            wanted['any'] = count - sum(wanted.values())
            picked = {}
            for index in rng.permutation(len(faults))[:50 * count]:
                hit, _ = fault_effect(launch.second, faults[index], seen, kept, False, launch)
                kind = 'undetected' if hit is None else 'detected'
                if not wanted[kind]:
                    kind = 'any'
                if wanted[kind]:
                    wanted[kind] -= 1
                    _, effect = fault_effect(launch.second, faults[index], seen, kept, True, launch)
                    faulty = good ^ cut_model.unpack(effect, patterns).T
                    picked[index] = (-1 if hit is None else hit, faulty, bool((effect & kept).any()))
                if len(picked) == count:
                    break
            if len(picked) < count:
                raise RuntimeError(f'{mode} {capture}: {wanted} faults of each kind missing '
                                   f'among the first {50 * count} drawn')
            runs.append((mode, capture, stimuli, good, picked, captured is not None))

    # Reference replays, one compiled netlist with a site for every fault
    started = time.time()
    names = sorted({faults[index][2] for run in runs for index in run[4]})
    circuit = two_vector.Circuit(ctx.args.netlist, ctx.stitching.flops, ctx.stitching.ram_width,
                                 names)
    print(f'INFO fault-transition-check netlist with {len(names)} fault sites compiled in '
          f'{time.time() - started:.0f} s')
    passed = True
    for mode, capture, stimuli, good, picked, held_chains in runs:
        started = time.time()
        values, first = two_vector.replay(circuit, stimuli, ctx.stitching,
                                          [(faults[index][2], faults[index][1]) for index in picked], capture)
        wrong = [] if np.array_equal(values[0], good) else ['good machine']
        for m, (index, (hit, faulty, _)) in enumerate(picked.items(), 1):
            if not np.array_equal(values[m], faulty) or first[m - 1] != hit:
                direction = 'rise' if faults[index][1] == cut_model.STUCK_AT_0 else 'fall'
                wrong.append(f'fault {index} ({faults[index][2]} slow-to-{direction})')
        detected = sum(1 for hit, _, _ in picked.values() if hit >= 0)
        held = sum(1 for *_, carried in picked.values() if carried)
        name = f'fault-transition-check-{capture}-{mode}'
        text = (f'{len(picked)} faults ({detected} detected, {held} carried in held chains), '
                f'{patterns} patterns')
        if held_chains and held == 0:
            print(f'FAIL {name} {text}, none carried in a held chain')
            passed = False
        elif wrong:
            print(f'FAIL {name} {text}, differ: {", ".join(wrong[:5])}')
            passed = False
        else:
            print(f'PASS {name} {text}: every capture and first detection equal to the '
                  f'tick-by-tick replay ({time.time() - started:.0f} s)')
    return passed


# ============================================================================
# Test-point sites
# ============================================================================

LANE_SITES = 8
SITE_NAMES = ('issue', 'count_full', 'count_zero', 'byte_last', 'wrap', 'clamp', 'sum_sign',
              'sticky')
CONTROL_SITE_NAMES = ('cycle_wrap',)


def site_name(site, lanes):
    if site >= lanes * LANE_SITES:
        return CONTROL_SITE_NAMES[site - lanes * LANE_SITES]
    return f'lane {site // LANE_SITES} {SITE_NAMES[site % LANE_SITES]}'


class SiteNetlist:
    """Flow netlist with an AND point (control j = 2s), an OR point (j = 2s + 1)
    and an observe cell on every site s."""

    def __init__(self, path, stitching):
        self.sites = stitching.lanes * LANE_SITES + len(CONTROL_SITE_NAMES)
        self.flops = stitching.cut_flops + 4 * self.sites
        self.ram_width = stitching.ram_width
        self.netlist = cut_model.Netlist(path, self, None)
        self.observe_first = stitching.cut_flops
        self.ctrl_first = self.observe_first + self.sites
        self.observe_en_first = self.ctrl_first + 2 * self.sites


def tp_sites(ctx, patterns):
    """Signal probability and observability of every site in a plain
    session, from the good machine and from forcing each site to 0 and to 1
    in every pattern. Prints the ranked lists of the site table."""
    st = ctx.stitching
    sites = SiteNetlist(ctx.args.site_netlist, st)
    session = ctx.session('plain', patterns, 64, seed_count=16, reseed_period=256)
    stimuli = bist.Stimuli(ctx.model, session)
    state = np.zeros((patterns, sites.flops), dtype=bool)
    state[:, :st.cut_flops] = stimuli.value[:patterns, :st.cut_flops]
    state[:, sites.observe_en_first:] = True
    machine = cut_model.Machine(sites.netlist, patterns)
    good = machine.good(state.T).T
    one = good[:, sites.observe_first:sites.observe_first + sites.sites].mean(axis=0)
    seen = cut_model.pack(stimuli.seen[1:patterns + 1, :st.cut_flops].T)

    observed = np.zeros(sites.sites)
    for site in range(sites.sites):
        union = np.zeros(machine.nbytes, dtype=np.uint8)
        for kind in range(2):
            cone, diff = machine.inputs_high([sites.ctrl_first + 2 * site + kind])
            functional = cone < st.cut_flops
            if functional.any():
                union |= np.bitwise_or.reduce(diff[functional] & seen[cone[functional]], axis=0)
        observed[site] = np.count_nonzero(cut_model.unpack(union, patterns)) / patterns

    lanes = st.lanes
    print(f'INFO fault-tp-sites {sites.sites} sites, {patterns} plain patterns (seed '
          f'{ctx.args.seed}), probability of 1 and observability from random simulation')
    control = sorted(range(sites.sites), key=lambda s: (min(one[s], 1 - one[s]), s))
    observe = sorted(range(sites.sites), key=lambda s: (observed[s], s))
    for rank, site in enumerate(control):
        kind = 'OR' if one[site] < 0.5 else 'AND'
        print(f'control {rank:3d} site {site:3d} {kind:3s} p1 {one[site]:.4f} '
              f'observability {observed[site]:.4f} ({site_name(site, lanes)})')
    for rank, site in enumerate(observe):
        print(f'observe {rank:3d} site {site:3d} p1 {one[site]:.4f} '
              f'observability {observed[site]:.4f} ({site_name(site, lanes)})')
    ranked = 64
    print('INFO fault-tp-sites the first 64 of each list, as the site table of amb_cut_pkg:')
    print('CTRL_RANK ' + ', '.join(str(s) for s in control[:ranked]))
    print('CTRL_ONE  ' + ', '.join('1' if one[s] < 0.5 else '0' for s in control[:ranked]))
    print('OBS_RANK  ' + ', '.join(str(s) for s in observe[:ranked]))
    return True


# ============================================================================
# Diagnosis expectations
# ============================================================================


def run_model(ctx, stimuli, captured, goldens):
    """Feeds the unloads of the given captures through the reference model.
    Returns the interval signatures, the first failing interval and the fail map."""
    model = ctx.model
    st = ctx.stitching
    model.start(stimuli.session, goldens)
    scan_in = np.frombuffer(model.scan_in, dtype=np.uint32)
    seen_in = np.zeros((len(stimuli.scan_in), len(scan_in)), dtype=np.uint32)
    loads = np.zeros(len(stimuli.scan_in), dtype=int)
    for p in range(len(stimuli.ticks)):
        if p == 0:
            value, x = stimuli.unload(0, np.zeros(st.flops, bool), np.ones(st.flops, bool))
        else:
            value, x = stimuli.unload(p, captured[p - 1], ctx.unknown)
        ticks = stimuli.ticks[p]
        if (x & stimuli.observed[ticks]).any():
            raise RuntimeError(f'an X reaches an observed chain in load {p}')
        words = model.chain_words(value)
        row = words.strides[0]
        for t, tick in enumerate(range(ticks.start, ticks.stop)):
            loads[tick], observe = model.step()
            seen_in[tick] = scan_in
            if observe:
                model.observe_words(words.ctypes.data + t * row)
    if not np.array_equal(seen_in, model.chain_words(stimuli.scan_in)) or \
            not np.array_equal(loads, np.repeat(np.arange(len(stimuli.ticks)),
                                                [t.stop - t.start for t in stimuli.ticks])):
        raise RuntimeError('model ticks changed')
    if model.step() is not None:
        raise RuntimeError('model session runs past the last load')
    intervals = stimuli.session.intervals
    signatures = [model.signature(k) for k in range(intervals)]
    fail_map = sum((model.golden_match(k) == 0) << k for k in range(intervals))
    return signatures, model.fail_interval(), fail_map


class Diagnosis:
    """Session of the diagnosis table and its faults: stem faults drawn in
    seed order until enough of each kind."""

    def __init__(self, ctx, wanted, undetected_wanted):
        self.session = ctx.session('k1', 256, 32, seed_count=4, reseed_period=16)
        self.stimuli = bist.Stimuli(ctx.model, self.session)
        captured = sequential(ctx, [self.stimuli])[0]
        self.machine = cut_model.Machine(ctx.netlist, self.session.patterns)
        self.good = prepare(ctx, self.machine, self.stimuli, captured)
        self.seen, self.kept = packed_masks(self.stimuli)
        self.picked, self.drawn = self.draw(ctx, wanted, undetected_wanted)
        self.digest = hashlib.sha256(Path(ctx.args.netlist).read_bytes()).hexdigest()

    def draw(self, ctx, wanted, undetected_wanted):
        faults = ctx.netlist.faults()
        order = np.random.default_rng(ctx.args.seed).permutation(len(faults))
        picked = []
        drawn = 0
        detected_count = 0
        undetected_count = 0
        for index in order:
            fault = faults[index]
            if not fault[3]:
                continue
            drawn += 1
            hit, _ = fault_effect(self.machine, fault, self.seen, self.kept, False)
            if hit is not None and detected_count < wanted:
                detected_count += 1
            elif hit is None and undetected_count < undetected_wanted:
                undetected_count += 1
            else:
                continue
            picked.append((index, fault, hit is not None))
            if detected_count == wanted and undetected_count == undetected_wanted:
                break
        return picked, drawn


def diagnosis_sites(ctx, path, wanted, undetected_wanted):
    """Fault lines of the diagnosis table without their results, which is
    all that the gate-level testbench build needs."""
    table = Diagnosis(ctx, wanted, undetected_wanted)
    with open(path, 'w') as out:
        out.write('# Fault sites of the diagnosis table, in table order\n')
        out.write(f'netlist {table.digest}\n')
        for index, fault, _ in table.picked:
            out.write(f'fault {index} {fault[2]} {fault[1]}\n')
    print(f'INFO fault-diag-sites {len(table.picked)} fault sites written to {path}')
    return True


def diagnosis(ctx, path, wanted, undetected_wanted):
    st = ctx.stitching
    table = Diagnosis(ctx, wanted, undetected_wanted)
    session, stimuli, machine = table.session, table.stimuli, table.machine
    good, seen, kept, picked = table.good, table.seen, table.kept, table.picked
    detected_count = sum(1 for *_, detected in picked if detected)
    undetected_count = len(picked) - detected_count

    goldens, _, _ = run_model(ctx, stimuli, good, ())
    _, first_fail, fail_map = run_model(ctx, stimuli, good, goldens)
    if first_fail != -1 or fail_map != 0:
        print(f'FAIL fault-diag-golden good machine fails interval {first_fail}')
        return False
    print(f'PASS fault-diag-golden good machine matches its {len(goldens)} goldens')

    # Expected block results
    registers = dict(ctx.model.registers())
    misses = 0
    with open(path, 'w') as out:
        for line in __doc__.strip().splitlines():
            out.write(f'# {line}'.rstrip() + '\n')
        out.write(f'build {st.chains} {st.groups} {st.max_len} {st.lanes} {st.cut_flops} '
                  f'{bist.PRPG_W} {bist.MISR_W}\n')
        out.write(f'netlist {table.digest}\n')
        for address, value in sorted(registers.items()):
            out.write(f'reg 0x{address:03X} 0x{value:08X}\n')
        for word, value in session.store(goldens):
            out.write(f'store {word} 0x{value:016X}\n')
        for k, golden in enumerate(goldens):
            out.write(f'golden {k} 0x{golden:016X}\n')
        for index, fault, detected in picked:
            _, effect = fault_effect(machine, fault, seen, kept, True)
            faulty = good ^ cut_model.unpack(effect, session.patterns).T
            signatures, first_fail, fail_map = run_model(ctx, stimuli, faulty, goldens)
            if detected and fail_map == 0:
                misses += 1
                print(f'INFO fault-diag fault {index} ({fault[2]} stuck-at {fault[1]}) is '
                      f'detected but every signature matches')
            if not detected and fail_map != 0:
                raise RuntimeError(f'fault {index} changes a signature without a detection')
            out.write(f'fault {index} {fault[2]} {fault[1]} {int(detected)} {first_fail} '
                      f'0x{fail_map:X} ' + ' '.join(f'0x{sig:016X}' for sig in signatures) + '\n')

    print(f'INFO fault-diag {detected_count} detected and {undetected_count} undetected faults '
          f'from {table.drawn} stem faults drawn, {session.patterns} patterns in '
          f'{session.intervals} intervals, written to {path}')
    if detected_count < wanted:
        print(f'FAIL fault-diag only {detected_count} detected faults drawn')
        return False
    print(f'PASS fault-diag {len(picked)} fault records, {misses} detected faults alias')
    return True


# ============================================================================
# Bisection expectations
# ============================================================================

BISECT_FORMAT = """Bisection expectation file, written by the bisection command.

It has the lines of the diagnosis expectation file, for the bisection
session, and three more keywords:

  table   BASE               store word of the bisection table (BISECT_BASE)
  prefix  INTERVAL M VALUE   good-machine prefix signature, golden M of the
                             table of INTERVAL
  bisect  ID INTERVAL CAUSE REPLAYS PATTERN SIGNATURE

A bisect line follows every fault line. It holds the model's result of a
run on INTERVAL, which is FIRST_FAIL when the session fails and the last
interval when it passes: CAUSE as coded in BISECT_STATUS, the replay count,
the first failing pattern (-1 unless the cause is found) and the MISR value
of the failing prefix (0 unless found).
"""

CAUSE_FOUND = 1
CAUSE_NOT_REPRODUCED = 2


class Bisection:
    """Short session of the bisection run and the faults of the diagnosis
    sites file, so that one gate-level build serves both runs."""

    def __init__(self, ctx, sites, patterns, interval_length, count):
        self.session = ctx.session('k1', patterns, interval_length, seed_count=4,
                                   reseed_period=16)
        self.stimuli = bist.Stimuli(ctx.model, self.session)
        captured = sequential(ctx, [self.stimuli])[0]
        self.machine = cut_model.Machine(ctx.netlist, self.session.patterns)
        self.good = prepare(ctx, self.machine, self.stimuli, captured)
        self.seen, self.kept = packed_masks(self.stimuli)
        self.digest = hashlib.sha256(Path(ctx.args.netlist).read_bytes()).hexdigest()
        self.picked = self.read_sites(ctx, sites)[:count or None]

    def read_sites(self, ctx, path):
        faults = ctx.netlist.faults()
        picked = []
        for line in Path(path).read_text().splitlines():
            fields = line.split()
            if not fields or fields[0].startswith('#'):
                continue
            if fields[0] == 'netlist':
                if fields[1] != self.digest:
                    raise RuntimeError(f'{path} refers to another netlist')
            elif fields[0] == 'fault' and len(fields) == 4:
                index = int(fields[1])
                fault = faults[index]
                if fault[2] != fields[2] or fault[1] != int(fields[3]):
                    raise RuntimeError(f'{path}: fault {index} is {fault[2]} stuck-at {fault[1]} '
                                       f'in the fault list')
                picked.append((index, fault))
            else:
                raise RuntimeError(f'{path}: line not understood: {line}')
        if not picked:
            raise RuntimeError(f'{path} holds no fault')
        return picked


def bisection(ctx, path, sites, patterns, interval_length, count):
    """Expectations of the first count faults of the sites file, all of
    them when count is 0. The gate-level build numbers its fault sites in
    file order, so a leading part keeps the numbers."""
    st = ctx.stitching
    table = Bisection(ctx, sites, patterns, interval_length, count)
    session, stimuli, machine, good = table.session, table.stimuli, table.machine, table.good
    model = ctx.model

    # Goldens and prefix goldens of the good machine
    goldens, _, _ = run_model(ctx, stimuli, good, ())
    _, first_fail, fail_map = run_model(ctx, stimuli, good, goldens)
    prefixes = [[model.prefix_signature(k, m) for m in range(1, interval_length + 1)]
                for k in range(session.intervals)]
    if first_fail != -1 or fail_map != 0:
        print(f'FAIL fault-bisect-golden good machine fails interval {first_fail}')
        return False
    wrong = [k for k in range(session.intervals) if prefixes[k][-1] != goldens[k]]
    if wrong:
        print(f'FAIL fault-bisect-golden prefix {interval_length} differs from the golden '
              f'value of intervals {wrong}')
        return False
    cause, replays, _, _ = model.bisect_predict(session.intervals - 1, session.bisect_base,
                                                prefixes[-1])
    if cause != CAUSE_NOT_REPRODUCED or replays != 1:
        print(f'FAIL fault-bisect-golden run on the good machine gives cause {cause} after '
              f'{replays} replays')
        return False
    print(f'PASS fault-bisect-golden good machine matches its {len(goldens)} goldens, the last '
          f'prefix of every interval equals its golden and a run is not reproduced')

    failing = []
    detected = 0
    with open(path, 'w') as out:
        for line in BISECT_FORMAT.strip().splitlines():
            out.write(f'# {line}'.rstrip() + '\n')
        out.write(f'build {st.chains} {st.groups} {st.max_len} {st.lanes} {st.cut_flops} '
                  f'{bist.PRPG_W} {bist.MISR_W}\n')
        out.write(f'netlist {table.digest}\n')
        for address, value in sorted(dict(model.registers()).items()):
            out.write(f'reg 0x{address:03X} 0x{value:08X}\n')
        for word, value in session.store(goldens):
            out.write(f'store {word} 0x{value:016X}\n')
        for k, golden in enumerate(goldens):
            out.write(f'golden {k} 0x{golden:016X}\n')
        out.write(f'table {session.bisect_base}\n')
        for k, row in enumerate(prefixes):
            for m, value in enumerate(row, 1):
                out.write(f'prefix {k} {m} 0x{value:016X}\n')

        for index, fault in table.picked:
            hit, _ = fault_effect(machine, fault, table.seen, table.kept, False)
            _, effect = fault_effect(machine, fault, table.seen, table.kept, True)
            faulty = good ^ cut_model.unpack(effect, session.patterns).T
            signatures, first_fail, fail_map = run_model(ctx, stimuli, faulty, goldens)
            detected += hit is not None
            if hit is None and fail_map != 0:
                raise RuntimeError(f'fault {index} changes a signature without a detection')
            out.write(f'fault {index} {fault[2]} {fault[1]} {int(hit is not None)} {first_fail} '
                      f'0x{fail_map:X} ' + ' '.join(f'0x{sig:016X}' for sig in signatures) + '\n')
            # A passing session gets a run of its last interval, whose last
            # replay ends with the split final unload
            interval = first_fail if first_fail >= 0 else session.intervals - 1
            cause, replays, pattern, signature = model.bisect_predict(
                interval, session.bisect_base, prefixes[interval])
            expected = CAUSE_FOUND if first_fail >= 0 else CAUSE_NOT_REPRODUCED
            if cause != expected or (first_fail < 0 and replays != 1):
                raise RuntimeError(f'fault {index} with first failing interval {first_fail}: '
                                   f'the run of interval {interval} gives cause {cause} after '
                                   f'{replays} replays')
            out.write(f'bisect {index} {interval} {cause} {replays} {pattern} '
                      f'0x{signature:016X}\n')
            if first_fail >= 0:
                failing.append((first_fail, replays, pattern - first_fail * interval_length))

    intervals = np.bincount([k for k, *_ in failing], minlength=session.intervals)
    replay_counts = np.bincount([r for _, r, _ in failing])
    offsets = np.bincount([o for *_, o in failing], minlength=interval_length)
    print(f'INFO fault-bisect {len(table.picked)} faults, {detected} detected, {len(failing)} '
          f'failing sessions, {session.patterns} patterns in {session.intervals} intervals of '
          f'{interval_length}, {len(table.picked) - len(failing)} runs not reproduced, written '
          f'to {path}')
    print('INFO fault-bisect failing interval k: ' +
          ', '.join(f'{n} at {k}' for k, n in enumerate(intervals) if n))
    print('INFO fault-bisect replays: ' +
          ', '.join(f'{n} runs of {r}' for r, n in enumerate(replay_counts) if n))
    print('INFO fault-bisect first failing pattern kI+j: ' +
          ', '.join(f'{n} at j = {j}' for j, n in enumerate(offsets) if n))
    if not failing:
        print('FAIL fault-bisect no fault fails the session')
        return False
    print(f'PASS fault-bisect {len(table.picked)} runs predicted')
    return True


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description='kyupy fault runs on the CUT netlist')
    parser.add_argument('command', choices=['kernels', 'prepare', 'crosscheck', 'coverage',
                                            'tp-sites',
                                            'transition', 'transition-check',
                                            'diagnosis-sites', 'diagnosis', 'bisection'])
    parser.add_argument('--table', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--model', required=True)
    parser.add_argument('--replay')
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--modes', default='plain,k1')
    parser.add_argument('--captures', default=','.join(CAPTURES))
    parser.add_argument('--patterns', type=int, default=4096)
    parser.add_argument('--sample', type=int, default=0)
    parser.add_argument('--faults', type=int, default=200,
                        help='detected faults to draw, or for bisection the leading faults of '
                        'the sites file to take, 0 for all')
    parser.add_argument('--undetected', type=int, default=8)
    parser.add_argument('--interval-length', type=int, default=64)
    parser.add_argument('--sites', help='fault sites file of the gate-level build')
    parser.add_argument('--phases', default='0:0:0',
                        help='phase table, start:control mask:observe mask in hex, starts for '
                        '4,096 patterns')
    parser.add_argument('--site-netlist', help='netlist with a test point on every site')
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    name = f'fault-{args.command}'
    try:
        started = time.time()
        if args.command == 'kernels':
            cut_model.compile_kernels()
            print(f'INFO {name} compiled in {time.time() - started:.0f} s')
            return 0
        ctx = Context(args)
        print(f'INFO {name} netlist and model loaded in {time.time() - started:.0f} s')
        if args.command == 'crosscheck':
            passed = all([crosscheck(ctx, mode, args.patterns) for mode in args.modes.split(',')]
                         + [exactness(ctx, args.patterns, 24)])
        elif args.command == 'coverage':
            passed = coverage(ctx, args.modes.split(','), args.patterns, args.sample)
        elif args.command == 'prepare':
            passed = True
        elif args.command == 'tp-sites':
            passed = tp_sites(ctx, args.patterns)
        elif args.command == 'transition':
            passed = transition(ctx, args.modes.split(','), args.captures.split(','),
                                args.patterns, args.sample)
        elif args.command == 'transition-check':
            passed = transition_check(ctx, args.modes.split(','), args.patterns, args.faults)
        elif args.command == 'diagnosis-sites':
            passed = diagnosis_sites(ctx, Path(args.out) / 'diag_sites.txt', args.faults,
                                     args.undetected)
        elif args.command == 'diagnosis':
            passed = diagnosis(ctx, Path(args.out) / 'diag_expect.txt', args.faults,
                               args.undetected)
        else:
            passed = bisection(ctx, Path(args.out) / 'bisect_expect.txt', args.sites,
                               args.patterns, args.interval_length, args.faults)
        print(f'INFO {name} run time {time.time() - started:.0f} s')
    except Exception as error:
        print(f'FAIL {name} {type(error).__name__}: {error}')
        return 1
    return 0 if passed else 1


if __name__ == '__main__':
    sys.exit(main())
