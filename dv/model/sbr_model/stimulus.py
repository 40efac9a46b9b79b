"""Stimulus generators for the unit comparisons."""

from dataclasses import dataclass, field

import numpy as np

from . import bmu, design, media
from .params import FULL
from .sync import GATE_DELAY, READ_GATE_DELAY, Sector, soft_taps


@dataclass
class EngineWindow:
    ctx: int
    pair: bool
    bm: np.ndarray            # (steps, 16, 4)
    core: np.ndarray          # (steps,) bool
    truth: np.ndarray = None  # decided symbol of every step, when known
    cycles: list = field(default_factory=list)


def random_bm(rng, steps, pair, package=FULL, kind="uniform"):
    """Branch metrics within BM_MAX of the mode.

    kinds: uniform, zero (all ties), max (all BM_MAX), extreme (0 or BM_MAX).
    One-track windows carry random values in m = 2, 3, which the engine must
    ignore.
    """
    bm_max = package.BM_MAX_2T if pair else package.BM_MAX_1T
    shape = (steps, 16, 4)
    if kind == "uniform":
        bm = rng.integers(0, bm_max + 1, shape)
    elif kind == "zero":
        bm = np.zeros(shape, dtype=np.int64)
    elif kind == "max":
        bm = np.full(shape, bm_max, dtype=np.int64)
    elif kind == "extreme":
        bm = np.where(rng.random(shape) < 0.5, 0, bm_max)
    else:
        raise ValueError(kind)
    if not pair:
        bm[..., 2:] = rng.integers(0, 1 << package.BM_W, (steps, 16, 2))
    return bm


def channel_bm(rng, steps, pair, sigma, package=FULL):
    """Branch metrics of a noisy (or, with sigma 0, noiseless) matched channel.

    The samples are the target's ideal values plus Gaussian noise, quantized to
    the sample format. Returns bm and the decided symbol of every step.
    """
    own_one = np.array([40, 8, -3, 2])
    own_pair = np.array([[40, 8], [37, 4]])
    cross = np.array([32, 22, 2])
    bits = rng.integers(0, 2, (2, steps + 4))
    levels = 2 * bits - 1

    def window(series, delay):
        return series[4 - delay:4 - delay + steps]

    variance = max(int(sigma ** 2 * 65536), 1)
    scale = bmu.scale(variance)
    noise = sigma * 64 * rng.standard_normal((2, steps))

    def residual(ideal, track):
        samples = np.clip(np.rint((ideal + noise[track]) / 2), -256, 255).astype(np.int64)
        return 2 * samples

    if not pair:
        ideal = 64 * window(levels[0], 0) + sum(own_one[j - 1] * window(levels[0], j)
                                                for j in range(1, 5))
        bm, _ = bmu.branch_metrics(False, residual(ideal, 0), own_one, scale, package=package)
        truth = window(bits[0], 0)
    else:
        low = (64 * window(levels[0], 0) + own_pair[0, 0] * window(levels[0], 1)
               + own_pair[0, 1] * window(levels[0], 2))
        high = (64 * window(levels[1], 0) + own_pair[1, 0] * window(levels[1], 1)
                + own_pair[1, 1] * window(levels[1], 2)
                + sum(cross[j] * window(levels[0], j) for j in range(3)))
        bm, _ = bmu.branch_metrics(True, residual(low, 0), own_pair[0], scale,
                                   residual(high, 1), own_pair[1], cross, scale,
                                   package=package)
        truth = window(bits[0], 0) + 2 * window(bits[1], 0)
    return bm, truth


def core_mask(steps, warm):
    core = np.zeros(steps, bool)
    core[warm:steps - warm] = True
    return core


def schedule(rng, queues, idle_rate=0.0, clears=()):
    """Interleave the windows of two contexts onto engine cycles.

    queues[ctx] lists EngineWindow objects run back to back. A context steps
    at most every second cycle. Each cycle a ready context is chosen at random,
    or none with probability idle_rate. clears lists cycles at which i_clear is
    pulsed; a clear drops the window in progress in each context. Returns the
    command list: ("step", ctx, window, index), ("idle",) or ("clear",).
    """
    position = [[0, 0], [0, 0]]
    last_cycle = [-2, -2]
    commands = []
    clears = set(clears)
    while any(position[ctx][0] < len(queues[ctx]) for ctx in range(2)):
        cycle = len(commands)
        if cycle in clears:
            commands.append(("clear",))
            for ctx in range(2):
                window_index, step = position[ctx]
                if step:
                    position[ctx] = [window_index + 1, 0]
            continue
        ready = [ctx for ctx in range(2)
                 if position[ctx][0] < len(queues[ctx]) and last_cycle[ctx] < cycle - 1]
        if not ready or rng.random() < idle_rate:
            commands.append(("idle",))
            continue
        ctx = ready[rng.integers(len(ready))]
        window_index, step = position[ctx]
        window = queues[ctx][window_index]
        commands.append(("step", ctx, window, step))
        window.cycles.append(cycle)
        last_cycle[ctx] = cycle
        step += 1
        position[ctx] = [window_index + 1, 0] if step == len(window.bm) else [window_index, step]
    return commands


def write_engine_stimulus(path, commands):
    """Text stimulus of the engine harness, idles run-length coded."""
    lines = []
    idle = 0
    for command in commands:
        if command[0] == "idle":
            idle += 1
            continue
        if idle:
            lines.append(f"idle {idle}")
            idle = 0
        if command[0] == "clear":
            lines.append("clear")
            continue
        _, ctx, window, index = command
        flags = (ctx, int(window.pair), int(index == 0), int(window.core[index]),
                 int(index == len(window.bm) - 1))
        values = " ".join(str(int(value)) for value in window.bm[index].reshape(-1))
        lines.append("step " + " ".join(map(str, flags)) + " " + values)
    if idle:
        lines.append(f"idle {idle}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


@dataclass
class LaneWindow:
    ctx: int
    sub: int
    track_low: int
    out_tracks: int           # mask of absolute tracks
    rslot: int
    slot: int
    core_first: int
    scale: int
    symbol: np.ndarray        # (core,)
    rel: np.ndarray           # (core, 4)
    apriori: np.ndarray       # (core, 2) clipped, 7-bit signed
    erase: np.ndarray         # (core,)

    @property
    def pair(self):
        return self.sub != 0


def random_lane_window(rng, ctx, core_steps, sub, rslot, slot, core_first, kind="random"):
    """Symbols with consistent reliabilities (own entry zero) and side data."""
    pair = sub != 0
    symbol = rng.integers(0, 4 if pair else 2, core_steps)
    if kind == "extreme":
        rel = rng.choice([0, 1, 126, 127], (core_steps, 4))
    elif kind == "ties":
        rel = rng.integers(0, 3, (core_steps, 4))
    else:
        rel = rng.integers(0, 128, (core_steps, 4))
    rel[np.arange(core_steps), symbol] = 0
    if not pair:
        rel[:, 2:] = 127
    a_max = 48 if pair else 50
    if kind == "extreme":
        apriori = rng.choice([-a_max, a_max, 0], (core_steps, 2))
    else:
        apriori = rng.integers(-a_max, a_max + 1, (core_steps, 2))
    apriori[rng.random(core_steps) < 0.2] = 0
    if not pair:
        apriori[:, 1] = 0
    erase = rng.random(core_steps) < 0.05
    out_tracks = {0: 0b001, 1: 0b011, 2: 0b001, 3: 0b110}[sub]
    track_low = 1 if sub == 3 else 0
    scale = int(rng.choice([8, 8, 5, 15, 1, 0, 12]))
    return LaneWindow(ctx, sub, track_low, out_tracks, rslot, slot, core_first, scale,
                      symbol, rel, apriori, erase)


def lane_timeline(rng, queues, path_depth=32, idle_rate=0.2, gap=48):
    """Cycle commands for the LLR lane harness.

    Each context runs its windows one after another like an engine context
    would: a side entry on each core step, the engine output path_depth steps
    later plus the engine latency. The next window of a context is issued
    `gap` cycles after the previous one's last output. Returns the list of
    command strings.
    """
    events = {}
    issue_at = {}
    for ctx, queue in enumerate(queues):
        cycle = 2
        for window in queue:
            while cycle in issue_at or cycle in events:
                cycle += 1
            issue_at[cycle] = window
            cycle += 4
            warm = path_depth
            total = len(window.symbol) + 2 * warm
            step_cycles = []
            for _ in range(total):
                # Context c steps on cycles of parity c, as the BMU phase bit does
                while (cycle % 2 != ctx or rng.random() < idle_rate
                       or cycle in issue_at or cycle + 5 in issue_at):
                    cycle += 1
                step_cycles.append(cycle)
                cycle += 2
            for index in range(len(window.symbol)):
                side_cycle = step_cycles[warm + index]
                out_cycle = step_cycles[warm + index + path_depth] + 5
                events.setdefault(side_cycle, {})["side"] = (window, index)
                events.setdefault(out_cycle, {})["out"] = (window, index)
            cycle = step_cycles[-1] + 5 + gap

    commands = []
    idle = 0
    last = max(max(events), max(issue_at))
    for cycle in range(last + 1):
        if cycle in issue_at:
            if idle:
                commands.append(f"idle {idle}")
                idle = 0
            window = issue_at[cycle]
            commands.append(f"issue {window.ctx} {window.sub} {window.track_low} "
                            f"{window.out_tracks} {window.rslot} {window.slot} "
                            f"{window.core_first} {window.scale}")
            if cycle in events:
                raise AssertionError("issue cycle collides with a step")
            continue
        if cycle not in events:
            idle += 1
            continue
        if idle:
            commands.append(f"idle {idle}")
            idle = 0
        side = [0, 0, 0, 0, 0]
        out = [0, 0, 0, 0, 0, 0, 0, 0]
        if "side" in events[cycle]:
            window, index = events[cycle]["side"]
            side = [1, window.ctx, int(window.erase[index]), *window.apriori[index]]
        if "out" in events[cycle]:
            window, index = events[cycle]["out"]
            out = [1, window.ctx, int(index == len(window.symbol) - 1), window.symbol[index],
                   *window.rel[index]]
        commands.append("cycle " + " ".join(str(int(value)) for value in side + out))
    return commands


# Equalizer unit stimulus

PREAMBLE_WORD = (1, 1, 0, 0)
SYNC_MARK = [1, 0, 1, 1, 0, 0, 0, 1, 1, 1, 1, 0, 1, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0,
             1, 1, 1, 0, 0, 1, 0, 1]


@dataclass
class EqSector:
    mode: int                 # 0, 1, 2 as mode_e
    data_len: int
    nbr_use: bool
    preamble_words: int = 40
    idle_before: int = 12
    hold: tuple = ()          # (first, last) data-word ranges with i_hold high
    fallback_word: int = None  # data word at which reader 2 fails
    gap_word: int = None      # data word presented with fe_valid low
    slot: int = 0
    preamble_flips: tuple = ()  # (preamble word, lanes) of T0 bits written wrong


def zone_for(mode, snr_db, package=FULL):
    """Quantized zone of a mode: targets of every track and four seed sets."""
    taps = package.FIR_TAPS
    lead = (taps - 1) // 2 + 1
    three = design.design_zone(3, snr_db, fir_taps=taps, lead=lead)
    tracks = (design.design_zone(1, snr_db, fir_taps=taps, lead=lead)[:1] + three[1:]
              if mode == 0 else three)
    own, iti, fir = design.quantize_zone(tracks, package=package)
    seed = np.zeros((4, 3, 3, package.MAX_FIR_TAPS), dtype=np.int64)
    seed[0, :, :, :taps] = fir
    for failed in range(3):
        mask = [1, 1, 1]
        mask[failed] = 0
        fallback = [design.design_track(t.row, t.below, t.own.size + 1, fir_taps=taps,
                                        lead=t.lead, sigma=media.sigma_for_snr(snr_db),
                                        reader_mask=mask)
                    for t in tracks]
        seed[1 + failed, :, :, :taps] = design.quantize_zone(fallback, package=package)[2]
    return {"own": own, "iti": iti, "seed": seed, "lms_shift": 6, "var_shift": 6,
            "lead": lead}


def equalizer_run(rng, sectors, snr_db=22.0, package=FULL, reset_cycles=4, clear_at=None):
    """Cycle inputs of the equalizer harness for a run of sectors.

    Returns (cycles, zones, neighbors): the input dict of every cycle, the zone
    written before every cycle line, and for each sector the cycle it starts
    in with its K bits by internal step.
    """
    lanes = package.LANES
    cycles = []
    zones = []
    neighbors = []
    sigma = media.sigma_for_snr(snr_db)

    def add(zone, **fields):
        seq = {"active": 0, "mode": 0, "slot": 0, "preamble": 0, "data": 0, "sync_pulse": 0,
               "end_pulse": 0, "nbr_use": 0, "seed_set": 0, "step": 0}
        seq.update(fields.pop("seq", {}))
        entry = {"rst_n": 1, "clear": 0, "fe_valid": 1, "hold": 0, "fallback": 0,
                 "reader_failed": 0, "stream_bits": 0, "fe": [[0] * lanes] * 3, "seq": seq}
        entry.update(fields)
        cycles.append(entry)
        zones.append(zone)

    zone = zone_for(0, snr_db, package)
    for _ in range(reset_cycles):
        add(zone, rst_n=0, fe_valid=0)

    failed = 0
    for sector in sectors:
        zone = zone_for(sector.mode, snr_db, package)
        lead = zone["lead"]

        # Media bits of the band: preamble, sync mark, data, postamble
        pre_bits = sector.preamble_words * lanes
        total = sector.idle_before * lanes + pre_bits + len(SYNC_MARK) + sector.data_len + 64
        bits = rng.integers(0, 2, (media.TRACK_ROWS, total + 16))
        start = sector.idle_before * lanes
        pattern = np.resize(PREAMBLE_WORD, pre_bits)
        bits[:, start:start + pre_bits] = pattern
        for word, flipped in sector.preamble_flips:
            for lane in flipped:
                bits[media.K_ROW + 1, start + 4 * word + lane] ^= 1
        mark = start + pre_bits
        bits[:, mark:mark + len(SYNC_MARK)] = SYNC_MARK
        data_first = mark + len(SYNC_MARK)
        samples = media.read_samples(bits, sigma=sigma, rng=rng)
        fe_all = np.clip(np.rint(samples * 32), -512, 511).astype(np.int64)

        # Step of a position: data bit 0 is step STEP_BIAS
        def step_of(position):
            return position - data_first + package.STEP_BIAS

        neighbor = np.zeros(package.STEP_BIAS + sector.data_len + 256, dtype=np.int64)
        for position in range(total):
            step = step_of(position)
            if 0 <= step < neighbor.size:
                neighbor[step] = bits[media.K_ROW, position]
        neighbors.append((len(cycles), neighbor))

        words = total // lanes
        sync_word = (data_first + 8) // lanes
        stream_start = None
        data_words_seen = 0
        for word in range(words):
            first = word * lanes
            fe = [[int(fe_all[reader, min(first + lane + lead, fe_all.shape[1] - 1)])
                   for lane in range(lanes)] for reader in range(3)]
            seq = {"preamble": 0, "data": 0, "sync_pulse": 0, "end_pulse": 0, "nbr_use": 0,
                   "step": 0, "mode": sector.mode, "slot": sector.slot,
                   "seed_set": 0 if not failed else 1 + (failed & -failed).bit_length() - 1}
            active = word >= sector.idle_before - 4
            seq["active"] = int(active)
            if word >= sector.idle_before + 4 and word < sync_word:
                seq["preamble"] = 1
            step = step_of(first)
            if word >= sync_word:
                seq["step"] = step
                seq["nbr_use"] = int(sector.nbr_use)
                if step <= package.STEP_BIAS + sector.data_len - 1:
                    seq["data"] = 1
            if word == sync_word:
                seq["sync_pulse"] = 1
                if sector.nbr_use:
                    stream_start = (len(cycles) + 1, step + 4 * 2)
            if word == words - 1:
                seq["end_pulse"] = 1
            fields = {"fe": fe, "seq": seq}
            if seq["data"]:
                for first_word, last_word in sector.hold:
                    if first_word <= data_words_seen <= last_word:
                        fields["hold"] = 1
                if data_words_seen == sector.fallback_word:
                    failed |= 0b100
                    fields["fallback"] = 1
                if data_words_seen == sector.gap_word:
                    fields["fe_valid"] = 0
                data_words_seen += 1
            fields["reader_failed"] = failed
            if stream_start is not None and len(cycles) >= stream_start[0] + 6:
                k = len(cycles) - stream_start[0] - 6
                first_step = stream_start[1] + 4 * k
                fields["stream_bits"] = sum(int(neighbor[first_step + lane]) << lane
                                            for lane in range(lanes)
                                            if first_step + lane < neighbor.size)
            if clear_at is not None and len(cycles) == clear_at:
                fields["clear"] = 1
            add(zone, **fields)
        for _ in range(6):
            add(zone, fe_valid=0, reader_failed=failed)
    return cycles, zones, neighbors


def write_equalizer_stimulus(path, cycles, zones):
    lines = []
    current = None
    for entry, zone in zip(cycles, zones):
        if zone is not current:
            current = zone
            for set_index in range(4):
                for track in range(3):
                    for reader in range(3):
                        for tap in range(zone["seed"].shape[3]):
                            lines.append(f"seed {set_index} {track} {reader} {tap} "
                                         f"{int(zone['seed'][set_index, track, reader, tap])}")
            for track in range(3):
                lines += [f"own {track} {tap} {int(zone['own'][track][tap])}" for tap in range(4)]
                lines += [f"iti {track} {tap} {int(zone['iti'][track][tap])}" for tap in range(3)]
            lines.append(f"shift {zone['lms_shift']} {zone['var_shift']}")
        seq = entry["seq"]
        fields = [entry["rst_n"], entry["clear"], entry["fe_valid"], entry["hold"],
                  entry["fallback"], entry["reader_failed"], seq["active"], seq["mode"],
                  seq["slot"], seq["preamble"], seq["data"], seq["sync_pulse"],
                  seq["end_pulse"], seq["nbr_use"], seq["seed_set"], seq["step"],
                  entry["stream_bits"]]
        samples = [value for reader in entry["fe"] for value in reader]
        lines.append("cycle " + " ".join(str(int(value)) for value in fields + samples))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# Timing loop stimulus (open loop: the harness feeds equalized words directly)

PREAMBLE_LEAD = 26


# ITI taps of K on T0 in the timing stimulus
K_ITI = (24, 19, 4)


def timing_run(rng, sectors, own=(40, 8, -3, 2), gains=(3, 9, 600, 0), reset_cycles=4,
               clear_at=None, bias=0.0):
    """Cycle inputs of the timing harness.

    sectors: list of dicts with data_cycles, preamble_cycles, hold (ranges of
    data cycles), servo (data cycles with the gate high), gaps (data cycles
    with fe_valid low). Equalized words follow the front-end words by the
    equalizer latency; their samples are the ideal values of random decisions
    plus K's ITI, noise and a bias along the Mueller-Muller phase direction,
    and their errors are the samples less the ideal values and K's ITI.
    """
    zone = {"kp": gains[0], "ki": gains[1], "lol_threshold": gains[2], "lol_count": gains[3],
            "own": list(own)}
    cycles = []

    def add(**fields):
        entry = {"rst_n": 1, "clear": 0, "active": 0, "preamble": 0, "hold": 0, "servo_gate": 0,
                 "fe_valid": 1, "fe": [[0] * 4 for _ in range(3)]}
        entry.update(fields)
        if clear_at is not None and len(cycles) == clear_at:
            entry["clear"] = 1
        cycles.append(entry)

    for _ in range(reset_cycles):
        add(rst_n=0, fe_valid=0)
    for sector in sectors:
        for _ in range(10):
            add(fe=rng.integers(-40, 40, (3, 4)).tolist())
        phase = rng.uniform(0, 2 * np.pi)
        amplitude = rng.uniform(60, 140)
        # The trigger in cycle y measures the words of cycles y - 25 to y - 18,
        # so only those carry the 2T wave and a window off by a word shows
        for index in range(sector["preamble_cycles"] + PREAMBLE_LEAD):
            if 1 <= index <= 8:
                lanes = np.arange(4)
                wave = amplitude * np.sin(np.pi * lanes / 2 + phase)
                fe = np.rint(wave[None, :] * np.array([[0.4], [1.0], [0.4]])
                             + rng.normal(0, 4, (3, 4))).astype(int).tolist()
            else:
                fe = rng.integers(-150, 150, (3, 4)).tolist()
            add(active=1, preamble=int(index >= PREAMBLE_LEAD), fe=fe)
        for index in range(sector["data_cycles"]):
            fields = {"active": 1, "fe": rng.integers(-150, 150, (3, 4)).tolist()}
            if any(first <= index <= last for first, last in sector.get("hold", ())):
                fields["hold"] = 1
            if index in sector.get("servo", ()):
                fields["servo_gate"] = 1
            if index in sector.get("gaps", ()):
                fields["fe_valid"] = 0
            add(**fields)
        for _ in range(20):
            add(fe_valid=0)

    # Equalized words: the front-end word of 14 cycles earlier, rebuilt from decisions
    bits = [0, 0, 0, 0]
    neighbor = [0, 0]
    for index, entry in enumerate(cycles):
        source = cycles[index - 14] if index >= 14 else None
        valid = bool(source and source["rst_n"] and source["fe_valid"]) and entry["rst_n"]
        entry["eq_valid"] = int(valid)
        entry["z"] = [0, 0, 0, 0]
        entry["error"] = [0, 0, 0, 0]
        entry["decisions"] = 0
        if not valid:
            continue
        mask = int(rng.integers(0, 16))
        ideal = []
        iti = []
        for lane in range(4):
            bits.append((mask >> lane) & 1)
            neighbor.append(int(rng.integers(0, 2)))
            window = bits[-5:]
            ideal.append(64 * (2 * window[-1] - 1)
                         + sum(own[i - 1] * (2 * window[-1 - i] - 1) for i in range(1, 5)))
            iti.append(sum(tap * (2 * neighbor[-1 - j] - 1) for j, tap in enumerate(K_ITI)))
        bits = bits[-4:]
        neighbor = neighbor[-2:]
        for lane in range(4):
            slope = (ideal[(lane + 1) % 4] - ideal[lane - 1]) if 0 < lane < 3 else 0
            value = (ideal[lane] + iti[lane]) / 2 + bias * slope + rng.normal(0, 6)
            z = int(np.clip(np.rint(value), -256, 255))
            entry["z"][lane] = z
            entry["error"][lane] = (2 * z - ideal[lane] - iti[lane] + 1) >> 1
        entry["decisions"] = mask
    return cycles, zone


def write_timing_stimulus(path, cycles, zone):
    lines = [f"gains {zone['kp']} {zone['ki']} {zone['lol_threshold']} {zone['lol_count']}"]
    lines += [f"own {tap} {value}" for tap, value in enumerate(zone["own"])]
    for entry in cycles:
        fields = [entry["rst_n"], entry["clear"], entry["active"], entry["preamble"],
                  entry["hold"], entry["servo_gate"], entry["fe_valid"]]
        fields += [value for reader in entry["fe"] for value in reader]
        fields += [entry["eq_valid"], *entry["z"], *entry["error"], entry["decisions"]]
        lines.append("cycle " + " ".join(str(int(value)) for value in fields))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# Front-end stimulus

def frontend_run(rng, cycles_total=600, reset_cycles=4, zones=None, servo=(), holds=(),
                 failed_from=None, clear_at=None, dc_offset=(6, -9, 3), amplitude=14):
    """ADC words of three readers reading a band, with offsets, drift and gates.

    zones maps a cycle to the zone taking effect there. The readers see the
    study's channel with a per-reader DC offset, a slow baseline wander and a
    few rail hits, so the clip flags and both loops are exercised.
    """
    bits = media.random_bits(rng, media.TRACK_ROWS, 4 * cycles_total + 8)
    levels = media.read_samples(bits, sigma=0.15, rng=rng)
    wander = 3 * np.sin(np.arange(levels.shape[1]) / 150.0)
    entries = []
    for cycle in range(cycles_total):
        first = 4 * cycle
        adc = []
        for reader in range(3):
            values = amplitude * levels[reader, first:first + 4] + dc_offset[reader] + wander[first:first + 4]
            adc.append(np.clip(np.rint(values), -64, 63).astype(int).tolist())
        if rng.random() < 0.02:
            adc[int(rng.integers(3))][int(rng.integers(4))] = int(rng.choice([-64, 63]))
        active = cycle >= reset_cycles + 10
        entries.append({
            "rst_n": int(cycle >= reset_cycles), "clear": int(cycle == clear_at),
            "servo_gate": int(cycle in servo), "active": int(active),
            "data": int(active and cycle >= reset_cycles + 80),
            "hold": int(any(first_hold <= cycle <= last_hold for first_hold, last_hold in holds)),
            "failed": 0b010 if failed_from is not None and cycle >= failed_from else 0,
            "adc": adc,
        })
    return entries, dict(zones or {})


def write_frontend_stimulus(path, entries, zones):
    lines = []
    for cycle, entry in enumerate(entries):
        if cycle in zones:
            zone = zones[cycle]
            lines.append("zone " + " ".join(str(int(value)) for value in
                                             [zone["dc_shift"], zone["agc_shift"],
                                              zone["agc_target"], *zone["delay_int"],
                                              *zone["delay_frac"]]))
            # Zones without the preamble fields leave them at 0 in the harness
            if "agc_pre_target" in zone:
                lines.append(f"preamble {int(zone['preamble_len'])} {int(zone['agc_pre_target'])}")
        fields = [entry["rst_n"], entry["clear"], entry["servo_gate"], entry["active"],
                  entry["data"], entry["hold"], entry["failed"]]
        fields += [value for reader in entry["adc"] for value in reader]
        lines.append("cycle " + " ".join(str(int(value)) for value in fields))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# Defect monitor stimulus

ADC_LEAD = 7


def defect_run(rng, total=1400, reset_cycles=4, asperities=(), dropouts=(), dead=None,
               fail_clear_at=(), clear_at=None, inactive=(), invalid=(), clip_rate=0.002):
    """Front-end words with asperities (first, length, height), drop-outs
    (reader, first, length) and a reader going dead from a step on
    ((reader, first step)). Steps are 4 * cycle + lane."""
    steps = 4 * total
    samples = rng.normal(0, 90, (3, steps))
    for first, length, height in asperities:
        samples[:, first:first + length] += height
    for reader, first, length in dropouts:
        samples[reader, first:first + length] = rng.normal(0, 1.5, length)
    if dead is not None:
        reader, first = dead
        samples[reader, first:] = 7
    # ADC codes at about a twelfth of the front-end scale, with the same
    # asperities, ahead of the front-end words by the front end's latency
    adc = np.clip(np.trunc(np.roll(samples, -4 * ADC_LEAD, axis=1) / 12), -64, 63).astype(int)
    samples = np.clip(np.rint(samples), -512, 511).astype(int)
    entries = []
    for cycle in range(total):
        block = samples[:, 4 * cycle:4 * cycle + 4]
        clip = 0
        for bit in range(12):
            if rng.random() < clip_rate:
                clip |= 1 << bit
        entries.append({
            "rst_n": int(cycle >= reset_cycles), "clear": int(cycle == clear_at),
            "active": int(cycle >= reset_cycles + 2 and not any(a <= cycle <= b for a, b in inactive)),
            "fe_valid": int(cycle not in invalid),
            "fail_clear": 0b111 if cycle in fail_clear_at else 0,
            "clip": clip, "samples": block.tolist(),
            "adc": adc[:, 4 * cycle:4 * cycle + 4].tolist(),
        })
    return entries


def write_defect_stimulus(path, entries, zone):
    lines = ["zone " + " ".join(str(int(zone.get(key, 0))) for key in
                                ("ta_threshold", "dropout_threshold", "dropout_len",
                                 "erase_pre", "erase_post", "fail_len",
                                 "ta_adc_threshold"))]
    for entry in entries:
        fields = [entry["rst_n"], entry["clear"], entry["active"], entry["fe_valid"],
                  entry["fail_clear"], entry["clip"]]
        fields += [value for reader in entry["samples"] for value in reader]
        fields += [value for reader in entry.get("adc", [[0] * 4] * 3) for value in reader]
        lines.append("cycle " + " ".join(str(int(value)) for value in fields))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


# Sync and sequencer stimulus

def sync_run(rng, plans, tail=120, enable=1, epoch=1):
    """Cycles and prepared commands for the sync harness.

    plans: list of dicts with mode, data_len, preamble_len, sync_len, pattern,
    tolerance, window, slot, tag, nbr_enable, gap (idle cycles before the read
    gate rises), mark_errors (track -> number of flipped mark bits), and
    optional events as data-relative cycles: lock_lost, servo, overflow,
    gate_fall (read gate falls early), no_command (a rise with no command).

    For the soft mark search a plan may give threshold, retry_limit and T0's
    taps own and iti. T0's samples of such a sector are then its ideal values
    with K's bits equal to T0's, plus Gaussian noise of deviation noise (in
    LSBs). written_preamble lays a longer preamble than the zone's.
    """
    cycles = []
    commands = []
    tracks_bits = [[], [], []]

    def idle(count, **fields):
        for _ in range(count):
            entry = {"rst_n": 1, "clear": 0, "drain": 0, "enable": enable, "epoch": epoch,
                     "read_gate": 0, "servo_gate": 0, "lock_lost": 0, "nbr_complete": 0,
                     "buf_overflow": 0, "reader_failed": 0, "defect_event": 0, "erase": 0}
            entry.update(fields)
            cycles.append(entry)

    idle(4, rst_n=0)
    idle(30)
    ideal_spans = []
    for plan in plans:
        idle(plan.get("gap", 20))
        rise = len(cycles)
        length = min(plan["sync_len"], 32)
        own, iti = tuple(plan.get("own", (0, 0, 0, 0))), tuple(plan.get("iti", (0, 0, 0)))
        if not plan.get("no_command"):
            commands.append(Sector(plan["slot"], plan["tag"], plan["mode"], plan["data_len"],
                                   plan["nbr_enable"], plan["preamble_len"], plan["sync_len"],
                                   plan["pattern"], plan["tolerance"], plan["window"],
                                   sync_threshold=plan.get("threshold", 0),
                                   sync_retry_limit=plan.get("retry_limit", 0),
                                   target_own=own, target_iti=iti,
                                   var_floor=tuple(plan.get("var_floor", (0, 0, 0)))))
        # Bits on eq words: the rise shows at eq word rise + 22, the preamble starts 3 words on
        start_bit = 4 * (rise + READ_GATE_DELAY + 3) + int(rng.integers(0, 4))
        mark_bit = start_bit + plan.get("written_preamble", plan["preamble_len"])
        data_bit = mark_bit + length
        total_bits = data_bit + plan["data_len"] + 64 + 40
        for track in range(3):
            stream = tracks_bits[track]
            stream.extend(rng.integers(0, 2, max(0, total_bits - len(stream))).tolist())
            for position in range(start_bit, data_bit + plan["data_len"] + 64):
                step = position - data_bit + 64
                if plan["data_len"] + 64 > step >= 64:
                    continue
                j = 63 - step
                if 0 <= j < length:
                    bit = (plan["pattern"] >> j) & 1
                else:
                    bit = 1 if (step + plan["sync_len"] + plan["preamble_len"]) % 4 in (0, 1) else 0
                stream[position] = bit
            for flip in rng.choice(length, plan.get("mark_errors", {}).get(track, 0), replace=False):
                stream[data_bit - 1 - int(flip)] ^= 1
        gate_cycles = (total_bits - 40) // 4 - READ_GATE_DELAY - rise + 4
        fall = plan.get("gate_fall")
        span = gate_cycles if fall is None else fall
        if "own" in plan:
            ideal_spans.append((rise, rise + span + READ_GATE_DELAY + 8, soft_taps(own, iti),
                                plan.get("noise", 0.0)))
        first_data = data_bit // 4 - GATE_DELAY
        for offset in range(span):
            cycle = len(cycles)
            fields = {"read_gate": 1, "nbr_complete": plan.get("nbr_complete", 0)}
            relative = cycle - first_data
            if relative == plan.get("servo"):
                fields["servo_gate"] = 1
            if relative + GATE_DELAY == plan.get("lock_lost"):
                fields["lock_lost"] = 1
            if relative + GATE_DELAY == plan.get("overflow"):
                fields["buf_overflow"] = 1
            idle(1, **fields)
    idle(tail)

    # Equalizer-side fields: decisions from the streams, random samples and statistics
    for cycle, entry in enumerate(cycles):
        mask = 0
        for track in range(3):
            for lane in range(4):
                position = 4 * cycle + lane
                if position < len(tracks_bits[track]) and tracks_bits[track][position]:
                    mask |= 1 << (4 * track + lane)
        entry["decisions"] = mask
        entry["var"] = rng.integers(0, 65536, 3).tolist()
        entry["mse"] = rng.integers(0, 65536, 3).tolist()
        entry["samples"] = rng.integers(-256, 256, (3, 4)).tolist()
        entry["erase"] = int(rng.integers(0, 16)) if rng.random() < 0.05 else 0
        entry["defect_event"] = int(rng.random() < 0.02)
        entry["reader_failed"] = int(rng.choice([0, 0, 0, 2, 4, 6]))

    # T0's ideal samples, z = (sum of g_j a[k - j]) / 2 with a level of 32 LSBs
    bits = tracks_bits[0]
    for first, last, taps, noise in ideal_spans:
        for cycle in range(first, min(last, len(cycles))):
            for lane in range(4):
                position = 4 * cycle + lane
                level = sum(tap * (2 * bits[position - j] - 1) for j, tap in enumerate(taps)
                            if 0 <= position - j < len(bits))
                value = level / 2 + noise * rng.standard_normal()
                cycles[cycle]["samples"][0][lane] = int(np.clip(np.floor(value), -256, 255))
    return cycles, commands


def write_sync_stimulus(path, cycles, commands):
    """Command lines, each followed by a soft line when the sector sets a soft-search
    field or T0's taps and a floor line when it sets a variance floor, then the
    cycle lines."""
    lines = []
    for c in commands:
        lines.append(f"command {c.slot} {c.tag} {c.mode} {c.data_len} {c.nbr_enable} "
                     f"{c.preamble_len} {c.sync_len} {c.sync_pattern} {c.sync_tolerance} "
                     f"{c.sync_window}")
        soft = (c.sync_threshold, c.sync_retry_limit, *c.target_own, *c.target_iti)
        if any(soft):
            lines.append("soft " + " ".join(str(int(value)) for value in soft))
        if any(c.var_floor):
            lines.append("floor " + " ".join(str(int(value)) for value in c.var_floor))
    for entry in cycles:
        fields = [entry[key] for key in ("rst_n", "clear", "drain", "enable", "epoch", "read_gate",
                                         "servo_gate", "lock_lost", "nbr_complete",
                                         "buf_overflow", "reader_failed", "defect_event",
                                         "erase", "decisions")]
        fields += entry["var"] + entry["mse"]
        fields += [value for track in entry["samples"] for value in track]
        lines.append("cycle " + " ".join(str(int(value)) for value in fields))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
