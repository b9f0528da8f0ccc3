# ============================================================================
# session.py : BIST session stimuli from the reference model
# ============================================================================

import ctypes

import numpy as np

# Default build besides the CUT dimensions
PRPG_W = 64
MISR_W = 64
CHANNELS = 8
SEEDS = 64
INTERVALS = 64
STORE_WORDS = 512

# ============================================================================
# Registers and model interface
# ============================================================================

MODE = 0x080
LENGTH = 0x084
CAPTURE = 0x088
SHAPE = 0x08C
HOLD = 0x090
PATTERNS = 0x094
RESEED = 0x098
SEED_BASE = 0x0B0
GOLD_BASE = 0x0B4
DUMP_BASE = 0x0B8
SMASK_BASE = 0x0BC
PMASK_BASE = 0x0C0
STREAM_BASE = 0x0C8
BISECT = 0x0D8
BISECT_BASE = 0x0DC
PROGRAMMING = list(range(0x080, 0x0AC, 4)) + list(range(0x0B0, 0x0D0, 4)) + \
    list(range(0x100, 0x110, 4))

MODE_PLAIN = 1 << 1
MODE_STATIC_MASK = 1 << 8
MODE_DUMP = 1 << 10

# Settle 2, dead 1, gap 1
CAPTURE_WORD = 0x112

INFO_LOAD = 0
INFO_OBSERVE = 3
INFO_FIELDS = 13

OK = 1
END = 0

CHAIN_WORDS = 32
WIDE_WORDS = 4


class Model:
    """ctypes binding of libamb_model.so for one build."""

    def __init__(self, path, stitching):
        self.lib = ctypes.CDLL(path)
        self.chains = stitching.chains
        self.handle = self.lib.amb_model_new(
            stitching.chains, stitching.max_len, PRPG_W, MISR_W, stitching.groups, CHANNELS,
            SEEDS, INTERVALS, STORE_WORDS)
        if self.handle < 0:
            raise RuntimeError('reference model refused the default build')
        for group, first in enumerate(stitching.group_first()):
            if self.lib.amb_model_set_group_first(self.handle, group, first) != 0:
                raise RuntimeError(f'reference model refused group {group}')
        self.lib.amb_model_reg_read.restype = ctypes.c_uint32
        self.lib.amb_model_observe.argtypes = [ctypes.c_int, ctypes.c_void_p, ctypes.c_void_p]
        self.scan_in = (ctypes.c_uint32 * CHAIN_WORDS)()
        self.shift_en = (ctypes.c_uint32 * CHAIN_WORDS)()
        self.slice = (ctypes.c_uint32 * CHAIN_WORDS)()
        self.info = (ctypes.c_int * INFO_FIELDS)()
        self.wide = (ctypes.c_uint32 * WIDE_WORDS)()

    def start(self, session, goldens=()):
        self.lib.amb_model_reset(self.handle)
        for address, value in session.registers():
            if self.lib.amb_model_reg_write(self.handle, address, ctypes.c_uint32(value)) != 0:
                raise RuntimeError(f'register {address:#x} refused')
        for word, value in session.store(goldens):
            self.lib.amb_model_store_write(self.handle, word, ctypes.c_uint32(value & 0xFFFFFFFF),
                                           ctypes.c_uint32(value >> 32))
        if self.lib.amb_model_session_start(self.handle) != 0:
            check = self.lib.amb_model_config_check(self.handle)
            raise RuntimeError(f'session {session.name} fails configuration check {check}')

    def registers(self):
        return [(address, self.lib.amb_model_reg_read(self.handle, address))
                for address in PROGRAMMING]

    def step(self):
        """(load, observe) of the next tick, or None at the end. The tick's
        scan-in stays in scan_in as words."""
        status = self.lib.amb_model_next_tick(self.handle, self.scan_in, self.shift_en, self.info)
        if status == END:
            return None
        if status != OK:
            raise RuntimeError(f'next_tick returned {status}')
        return self.info[INFO_LOAD], bool(self.info[INFO_OBSERVE])

    def observe_words(self, address):
        """Observes one tick's scan-out, given as the address of its words
        (see chain_words)."""
        if self.lib.amb_model_observe(self.handle, address, None) != OK:
            raise RuntimeError('observe refused')

    def last_slice(self):
        """Words of the last observed tick after the drop vector."""
        self.lib.amb_model_last_slice(self.handle, self.slice)
        return bytes(self.slice)

    @staticmethod
    def chain_words(bits):
        """Rows of per-chain bits (ticks, chains) as the model's words."""
        packed = np.packbits(bits, axis=-1, bitorder='little')
        words = np.zeros((len(bits), 4 * CHAIN_WORDS), dtype=np.uint8)
        words[:, :packed.shape[-1]] = packed
        return words.view(np.uint32)

    def chain_rows(self, data):
        """Per-chain bits of ticks whose words follow one another."""
        raw = np.frombuffer(data, dtype=np.uint8).reshape(-1, 4 * CHAIN_WORDS)
        return np.unpackbits(raw, axis=-1, bitorder='little', count=self.chains).astype(bool)

    def signature(self, interval):
        if self.lib.amb_model_signature(self.handle, interval, self.wide) != 0:
            raise RuntimeError(f'no signature for interval {interval}')
        return sum(int(self.wide[w]) << (32 * w) for w in range(MISR_W // 32))

    def golden_match(self, interval):
        return self.lib.amb_model_golden_match(self.handle, interval)

    def fail_interval(self):
        return self.lib.amb_model_fail_interval(self.handle)

    def prefix_signature(self, interval, prefix):
        if self.lib.amb_model_prefix_signature(self.handle, interval, prefix, self.wide) != 0:
            raise RuntimeError(f'no prefix signature {prefix} of interval {interval}')
        return sum(int(self.wide[w]) << (32 * w) for w in range(MISR_W // 32))

    def bisect_predict(self, interval, base, table):
        """Cause, replay count, first failing pattern and signature of a
        bisection run over the last session, with the table of prefix
        goldens written at base."""
        self.lib.amb_model_reg_write(self.handle, BISECT, ctypes.c_uint32(interval))
        self.lib.amb_model_reg_write(self.handle, BISECT_BASE, ctypes.c_uint32(base))
        for m, golden in enumerate(table):
            self.lib.amb_model_store_write(self.handle, base + m * (MISR_W // 64),
                                           ctypes.c_uint32(golden & 0xFFFFFFFF),
                                           ctypes.c_uint32(golden >> 32))
        replays = ctypes.c_int()
        pattern = ctypes.c_int()
        cause = self.lib.amb_model_bisect_predict(self.handle, ctypes.byref(replays),
                                                  ctypes.byref(pattern), self.wide)
        if cause < 0:
            raise RuntimeError(f'no bisection prediction for interval {interval}')
        signature = sum(int(self.wide[w]) << (32 * w) for w in range(MISR_W // 32))
        return cause, replays.value, pattern.value, signature


# ============================================================================
# Session programming
# ============================================================================


class Session:
    """Register and store image of one BIST session, laid out as the top-level
    testbench lays out its regions. Capture is one simultaneous pulse."""

    def __init__(self, name, stitching, patterns, interval_length, plain=False, k=1, hold=0,
                 stride=1, seed_count=16, reseed_period=256, seed=1, phases=((0, 0, 0),)):
        self.name = name
        if phases[0][0] != 0 or any(b[0] <= a[0] for a, b in zip(phases, phases[1:])):
            raise ValueError(f'phase starts {[start for start, *_ in phases]} do not ascend from 0')
        self.phases = phases
        self.stitching = stitching
        self.patterns = patterns
        self.interval_length = interval_length
        self.intervals = patterns // interval_length
        self.length = max(16, stitching.longest)
        self.mode = MODE_STATIC_MASK | MODE_DUMP | ((1 << stitching.groups) - 1) << 16
        if plain:
            self.mode |= MODE_PLAIN
        self.shape = sum(k << (3 * g) for g in range(stitching.groups))
        self.hold = stride << 16 | hold
        self.reseed = seed_count << 16 | reseed_period
        rng = np.random.default_rng(seed)
        self.seeds = [int.from_bytes(rng.bytes(PRPG_W // 8), 'little') or 1
                      for _ in range(seed_count)]

        mask_words = (stitching.chains + 63) // 64
        self.seed_base = 0
        self.gold_base = self.seed_base + seed_count * (PRPG_W // 64)
        self.dump_base = self.gold_base + self.intervals * (MISR_W // 64)
        self.smask_base = self.dump_base + self.intervals * (MISR_W // 64)
        self.pmask_base = self.smask_base + mask_words

        # The bisection table ends at the last store word, the limit of the
        # configuration check
        self.bisect_base = STORE_WORDS - interval_length * (MISR_W // 64)
        self.static_mask = [0] * mask_words
        for chain in np.flatnonzero(stitching.x_chain):
            self.static_mask[chain // 64] |= 1 << (chain % 64)

    def registers(self):
        return [(MODE, self.mode), (LENGTH, self.length), (CAPTURE, CAPTURE_WORD),
                (SHAPE, self.shape), (HOLD, self.hold),
                (PATTERNS, self.intervals << 16 | self.interval_length), (RESEED, self.reseed),
                (SEED_BASE, self.seed_base), (GOLD_BASE, self.gold_base),
                (DUMP_BASE, self.dump_base), (SMASK_BASE, self.smask_base),
                (PMASK_BASE, self.pmask_base), (STREAM_BASE, self.pmask_base)]

    def enables(self, pattern):
        """Control and observe enable masks of a pattern."""
        _, ctrl, observe = [phase for phase in self.phases if phase[0] <= pattern][-1]
        return ctrl, observe

    def store(self, goldens=()):
        words = [(self.seed_base + j, seed) for j, seed in enumerate(self.seeds)]
        words += [(self.gold_base + k, golden) for k, golden in enumerate(goldens)]
        words += [(self.smask_base + w, mask) for w, mask in enumerate(self.static_mask)]
        return words


# ============================================================================
# Stimuli and unloads
# ============================================================================


class Stimuli:
    """Ticks of one session, split by load, with the model's drop vector."""

    def __init__(self, model, session):
        model.start(session)
        ones = model.chain_words(np.ones((1, model.chains), dtype=bool))
        none = bytes(4 * CHAIN_WORDS)
        loads, scan_in, shift_en, observed = [], [], [], []
        while (tick := model.step()) is not None:
            load, observe = tick
            loads.append(load)
            scan_in.append(bytes(model.scan_in))
            shift_en.append(bytes(model.shift_en))
            if observe:
                model.observe_words(ones.ctypes.data)
            observed.append(model.last_slice() if observe else none)
        loads = np.array(loads)
        if loads[-1] != session.patterns:
            raise RuntimeError(f'session {session.name} ended at load {loads[-1]}')
        starts = np.searchsorted(loads, np.arange(session.patterns + 2))
        self.ticks = [slice(starts[p], starts[p + 1]) for p in range(session.patterns + 1)]
        self.scan_in = model.chain_rows(b''.join(scan_in))
        self.shift_en = model.chain_rows(b''.join(shift_en))
        self.observed = model.chain_rows(b''.join(observed))
        self.session = session
        self.stitching = session.stitching
        self.plans = {}
        self.per_flop()

    def shift_order(self, load):
        """Tick of every chain's m-th shift in row m, and shift counts."""
        shift = self.shift_en[self.ticks[load]]
        order = np.argsort(~shift, axis=0, kind='stable')
        return order, shift.sum(axis=0)

    def per_flop(self):
        """Stimulus, reload and observation of every flop by load: value[p, f]
        and loaded[p, f] give the load's scan-in value, seen[p, f] marks the
        flop's previous content as observed during load p. launched[p, f]
        marks the flops whose chain shifts in the last tick of the load, and
        launch[p, f] their value before that tick."""
        st = self.stitching
        loads = len(self.ticks)
        self.value = np.zeros((loads, st.flops), dtype=bool)
        self.loaded = np.zeros((loads, st.flops), dtype=bool)
        self.seen = np.zeros((loads, st.flops), dtype=bool)
        self.launch = np.zeros((loads, st.flops), dtype=bool)
        self.launched = np.zeros((loads, st.flops), dtype=bool)
        cells = st.cell_flop >= 0
        chain_index = np.nonzero(cells)[0]
        cell_index = np.nonzero(cells)[1]
        flop = st.cell_flop[cells]
        for p in range(loads):
            order, count = self.shift_order(p)
            if np.any((count > 0) & (count < st.length)):
                raise RuntimeError(f'load {p} shifts a chain by less than its length')
            shifting = count[chain_index] > 0
            rank = np.maximum(count[chain_index] - 1 - cell_index, 0)
            in_ticks = order[rank, chain_index] + self.ticks[p].start
            out_ticks = order[st.length[chain_index] - 1 - cell_index, chain_index] + \
                self.ticks[p].start
            self.loaded[p, flop] = shifting
            self.value[p, flop] = shifting & self.scan_in[in_ticks, chain_index]
            self.seen[p, flop] = shifting & self.observed[out_ticks, chain_index]

            # Launch shift. A chain as long as the load would launch the
            # captured bit of its first cell into its last, which is not
            # modelled.
            launching = self.shift_en[self.ticks[p].stop - 1][chain_index]
            before = count[chain_index] - 2 - cell_index
            if np.any(launching & (before < 0)):
                raise RuntimeError(f'load {p}: a chain as long as the load launches')
            launch_ticks = order[np.maximum(before, 0), chain_index] + self.ticks[p].start
            self.launched[p, flop] = launching
            self.launch[p, flop] = launching & self.scan_in[launch_ticks, chain_index]

            # Test-point enables of the pattern captured after this load
            ctrl, observe = self.session.enables(p)
            enables = [ctrl >> j & 1 for j in range(st.ctrl_points)]
            enables += [observe >> j & 1 for j in range(st.observe_cells)]
            self.loaded[p, st.ctrl_first:] = True
            self.value[p, st.ctrl_first:] = enables

    def unload(self, load, content, unknown):
        """scan_out and X flags of every tick of a load, from the flop
        contents before it."""
        if load not in self.plans:
            st = self.stitching
            order, _ = self.shift_order(load)
            shift = self.shift_en[self.ticks[load]]
            scan_in = self.scan_in[self.ticks[load]]
            done = np.cumsum(shift, axis=0) - shift
            cell = st.length[None, :] - 1 - done
            chains = np.arange(st.chains)[None, :].repeat(len(shift), axis=0)
            flop = st.cell_flop[chains, np.maximum(cell, 0)]
            through = scan_in[order[np.maximum(-1 - cell, 0), chains], chains]
            self.plans[load] = (cell >= 0, flop, through)
        inside, flop, through = self.plans[load]
        return np.where(inside, content[flop], through), inside & unknown[flop]
