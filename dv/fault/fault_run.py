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
import subprocess
import sys
import time
from pathlib import Path

try:
    import numpy as np

    import cut_model
    import session as bist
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
        self.netlist = cut_model.Netlist(args.netlist, self.stitching)
        self.model = bist.Model(args.model, self.stitching)
        self.x_cone = self.netlist.x_cone()
        st = self.stitching
        if not np.isin(self.x_cone, np.arange(st.functional, st.flops)).all():
            raise RuntimeError('RAM read data reaches a functional flop')
        self.unknown = np.zeros(st.flops, dtype=bool)
        self.unknown[self.x_cone] = True

    def session(self, mode, patterns, interval_length, **extra):
        st = self.stitching
        if mode == 'plain':
            settings = dict(plain=True)
        else:
            settings = dict(k=int(mode[1:]), hold=st.chains // 5, stride=7 if st.chains > 8 else 3)
        settings.update(extra)
        return bist.Session(mode, st, patterns, interval_length, seed=self.args.seed, **settings)


def states(stimuli, captured):
    """Flop values at each capture: the load's scan-in, or the previous capture
    in a held chain."""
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


def sequential(ctx, all_stimuli):
    """Good captures of the sessions with held chains, pattern by pattern and
    all sessions at once, None for the others."""
    held = [s for s in all_stimuli if not s.loaded[1:s.session.patterns].all()]
    captured = []
    if held:
        patterns = held[0].session.patterns
        captured = list(cut_model.sequence(
            ctx.netlist, [(s.value[:patterns], s.loaded[:patterns]) for s in held]))
    return [captured.pop(0) if s in held else None for s in all_stimuli]


def prepare(ctx, machine, stimuli, captured):
    """Pattern-parallel good machine of a session, checked against the
    sequential run. Returns the captures (patterns, flops)."""
    patterns = stimuli.session.patterns
    good = machine.good(states(stimuli, captured).T).T
    if captured is not None and not np.array_equal(good, captured):
        raise RuntimeError(f'{stimuli.session.name}: parallel and sequential runs differ')
    seen = stimuli.seen[1:patterns + 1]
    kept = ~stimuli.loaded[1:patterns + 1]
    if seen[:, ctx.x_cone].any() or kept[:, ctx.x_cone].any():
        raise RuntimeError(f'{stimuli.session.name}: an X-source flop is observed or held')
    return good


def fault_effect(machine, fault, seen, kept, to_end):
    """First observed difference of a fault, following held chains exactly.

    Returns (first detecting pattern or None, differences of every capture
    as (flops, bytes) when to_end is set). A pass is exact up to the first
    pattern whose differing capture stays in a held chain, so the next pass
    starts after that pattern with the held flops inverted."""
    line, value = fault[0], fault[1]
    patterns = machine.patterns
    start = 0
    flips = []
    detected = None
    effect = np.zeros((len(seen), machine.nbytes), dtype=np.uint8) if to_end else None
    while True:
        cone, diff = machine.fault(line, value, flips)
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


def packed_masks(stimuli):
    patterns = stimuli.session.patterns
    seen = cut_model.pack(stimuli.seen[1:patterns + 1].T)
    kept = cut_model.pack(~stimuli.loaded[1:patterns + 1].T)
    return seen, kept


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
                out.write(f'C {all_groups:x}\n')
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
    """Pattern-parallel fault simulation against a pattern-by-pattern kyupy run
    with the fault injected in the whole netlist, on faults that reach a held
    chain and on others."""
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
    wrong = []
    for index in picked[True] + picked[False]:
        _, effect = fault_effect(machine, faults[index], seen, kept, True)
        stimulus = [(stimuli.value[:patterns], stimuli.loaded[:patterns])]
        reference = cut_model.sequence(ctx.netlist, stimulus, faults[index][:2])[0]
        if not np.array_equal(good ^ cut_model.unpack(effect, patterns).T, reference):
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


def coverage(ctx, modes, patterns, sample):
    if 'plain' not in modes:
        raise RuntimeError('coverage needs plain mode as the baseline')
    faults = ctx.netlist.faults()
    chosen = np.arange(len(faults))
    if sample:
        chosen = np.sort(np.random.default_rng(ctx.args.seed).choice(len(faults), sample,
                                                                     replace=False))
    what = f'a sample of {len(chosen)} faults (seed {ctx.args.seed})' if sample else \
        f'all {len(faults)} faults'
    print(f'INFO fault-coverage {what} of a list of {len(faults)} (stuck-at 0 and 1 on every '
          f'stem and fanout branch), {patterns} patterns')

    started = time.time()
    sessions = [ctx.session(mode, patterns, 64, seed_count=16, reseed_period=256)
                for mode in modes]
    all_stimuli = [bist.Stimuli(ctx.model, s) for s in sessions]
    all_captured = sequential(ctx, all_stimuli)
    machine = cut_model.Machine(ctx.netlist, patterns)
    print(f'INFO fault-coverage stimuli and sequential good machines in '
          f'{time.time() - started:.0f} s')

    result = {}
    for stimuli, captured in zip(all_stimuli, all_captured):
        started = time.time()
        prepare(ctx, machine, stimuli, captured)
        seen, kept = packed_masks(stimuli)
        hits = np.array([fault_effect(machine, faults[index], seen, kept, False)[0]
                         for index in chosen], dtype=float)
        mode = stimuli.session.name
        result[mode] = 100.0 * np.count_nonzero(hits == hits) / len(chosen)
        curve = ', '.join(f'{100.0 * np.count_nonzero(hits < n) / len(chosen):.2f}% at {n}'
                          for n in (64, 256, 1024) if n < patterns)
        print(f'INFO fault-coverage {mode} {result[mode]:.2f}% ({curve}) in '
              f'{time.time() - started:.0f} s')

    passed = True
    for mode in (m for m in modes if m != 'plain'):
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
# Diagnosis expectations
# ============================================================================


def run_model(ctx, stimuli, captured, goldens):
    """Feeds the unloads of the given captures through the reference model.
    Returns the interval signatures, the first failing interval and the fail map."""
    model = ctx.model
    st = ctx.stitching
    model.start(stimuli.session, goldens)
    tick = 0
    for p in range(len(stimuli.ticks)):
        if p == 0:
            value, x = stimuli.unload(0, np.zeros(st.flops, bool), np.ones(st.flops, bool))
        else:
            value, x = stimuli.unload(p, captured[p - 1], ctx.unknown)
        for t in range(len(value)):
            load, observe, scan_in, shift_en = model.next_tick()
            if load != p or not np.array_equal(scan_in, stimuli.scan_in[tick]):
                raise RuntimeError(f'model ticks changed at load {p}')
            if observe:
                if (x[t] & stimuli.observed[tick]).any():
                    raise RuntimeError(f'an X reaches an observed chain in load {p}')
                model.observe(value[t])
            tick += 1
    if model.next_tick() is not None:
        raise RuntimeError('model session runs past the last load')
    intervals = stimuli.session.intervals
    signatures = [model.signature(k) for k in range(intervals)]
    fail_map = sum((model.golden_match(k) == 0) << k for k in range(intervals))
    return signatures, model.fail_interval(), fail_map


def diagnosis(ctx, path, wanted, undetected_wanted):
    st = ctx.stitching
    session = ctx.session('k1', 256, 32, seed_count=4, reseed_period=16)
    stimuli = bist.Stimuli(ctx.model, session)
    captured = sequential(ctx, [stimuli])[0]
    machine = cut_model.Machine(ctx.netlist, session.patterns)
    good = prepare(ctx, machine, stimuli, captured)
    seen, kept = packed_masks(stimuli)

    goldens, _, _ = run_model(ctx, stimuli, good, ())
    _, first_fail, fail_map = run_model(ctx, stimuli, good, goldens)
    if first_fail != -1 or fail_map != 0:
        print(f'FAIL fault-diag-golden good machine fails interval {first_fail}')
        return False
    print(f'PASS fault-diag-golden good machine matches its {len(goldens)} goldens')

    # Draw stem faults until enough of each kind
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
        hit, _ = fault_effect(machine, fault, seen, kept, False)
        if hit is not None and detected_count < wanted:
            detected_count += 1
        elif hit is None and undetected_count < undetected_wanted:
            undetected_count += 1
        else:
            continue
        picked.append((index, fault, hit is not None))
        if detected_count == wanted and undetected_count == undetected_wanted:
            break

    # Expected block results
    digest = hashlib.sha256(Path(ctx.args.netlist).read_bytes()).hexdigest()
    registers = dict(ctx.model.registers())
    misses = 0
    with open(path, 'w') as out:
        for line in __doc__.strip().splitlines():
            out.write(f'# {line}'.rstrip() + '\n')
        out.write(f'build {st.chains} {st.groups} {st.max_len} {st.lanes} {st.flops} '
                  f'{bist.PRPG_W} {bist.MISR_W}\n')
        out.write(f'netlist {digest}\n')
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
          f'from {drawn} stem faults drawn, {session.patterns} patterns in '
          f'{session.intervals} intervals, written to {path}')
    if detected_count < wanted:
        print(f'FAIL fault-diag only {detected_count} detected faults drawn')
        return False
    print(f'PASS fault-diag {len(picked)} fault records, {misses} detected faults alias')
    return True


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description='kyupy fault runs on the CUT netlist')
    parser.add_argument('command', choices=['crosscheck', 'coverage', 'diagnosis'])
    parser.add_argument('--table', required=True)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--model', required=True)
    parser.add_argument('--replay')
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--modes', default='plain,k1')
    parser.add_argument('--patterns', type=int, default=4096)
    parser.add_argument('--sample', type=int, default=0)
    parser.add_argument('--faults', type=int, default=200)
    parser.add_argument('--undetected', type=int, default=8)
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    name = f'fault-{args.command}'
    try:
        started = time.time()
        ctx = Context(args)
        print(f'INFO {name} netlist and model loaded in {time.time() - started:.0f} s')
        if args.command == 'crosscheck':
            passed = all([crosscheck(ctx, mode, args.patterns) for mode in args.modes.split(',')]
                         + [exactness(ctx, args.patterns, 24)])
        elif args.command == 'coverage':
            passed = coverage(ctx, args.modes.split(','), args.patterns, args.sample)
        else:
            passed = diagnosis(ctx, Path(args.out) / 'diag_expect.txt', args.faults,
                               args.undetected)
        print(f'INFO {name} run time {time.time() - started:.0f} s')
    except Exception as error:
        print(f'FAIL {name} {type(error).__name__}: {error}')
        return 1
    return 0 if passed else 1


if __name__ == '__main__':
    sys.exit(main())
