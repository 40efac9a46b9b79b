"""Timing loop against the reference model, cycle by cycle, through its harness,
and the model's loop closed through a head model."""

import sys

import numpy as np
import pytest

from conftest import ROOT, run_harness, verilator_build
from sbr_model import media, records, sample_path, stimulus, sync, timing
from sbr_model.params import FULL

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402

SOURCES = ["rtl/sbr_timing.f", "dv/units/timing/sbr_timing_tb.sv"]


@pytest.fixture(scope="module")
def harness():
    return verilator_build("vmodel/timing", SOURCES, "sbr_timing_tb")


def mark_data(cycles, nbr_use):
    """Sequencer data flag on the words after each preamble, and nbr_use on
    them when the sector reads with K. Returns the first data cycle of each
    sector."""
    previous = {"active": 0, "preamble": 0}
    data = 0
    starts = []
    for index, entry in enumerate(cycles):
        if not entry["active"]:
            data = 0
        elif previous["preamble"] and not entry["preamble"]:
            data = 1
            starts.append(index)
        entry["data"] = data
        entry["nbr_use"] = data and nbr_use
        previous = entry
    return starts


def write_stimulus(path, cycles, zone):
    """The model's stimulus file with a seq line wherever data or nbr_use changes."""
    stimulus.write_timing_stimulus(path, cycles, zone)
    lines = path.read_text().splitlines()
    cycle_lines = iter(cycles)
    flags = (0, 0)
    out = []
    for line in lines:
        if line.startswith("cycle"):
            entry = next(cycle_lines)
            now = (int(entry.get("data", 0)), int(entry.get("nbr_use", 0)))
            if now != flags:
                out.append(f"seq {now[0]} {now[1]}")
                flags = now
        out.append(line)
    path.write_text("\n".join(out) + "\n")


def run(harness, tmp_path, seed, sectors, nbr_use=None, data_starts=None, hold_at=(),
        edit=None, **options):
    rng = np.random.default_rng(seed)
    cycles, zone = stimulus.timing_run(rng, sectors, **options)
    for cycle in hold_at:
        cycles[cycle]["hold"] = 1
    if edit is not None:
        edit(cycles)
    if nbr_use is not None:
        starts = mark_data(cycles, nbr_use)
        if data_starts is not None:
            data_starts[:] = starts
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    write_stimulus(stim, cycles, zone)
    actual = [tuple(int(value) for value in line.split())
              for line in run_harness(harness, stim, out, seed) if line.strip()]
    model = timing.Timing()
    expected = []
    for index, entry in enumerate(cycles):
        out_values = model.step(index, dict(entry, zone=zone))
        expected.append((index, out_values["phase"], out_values["freq"], out_values["lock_lost"]))
    return expected, actual


def first_difference(expected, actual):
    for want, got in zip(expected, actual):
        if want != got:
            return f"cycle {want[0]}: expected phase/freq/lock {want[1:]}, RTL gave {got[1:]}"
    return f"{len(expected)} lines expected, RTL gave {len(actual)}"


def test_zero_phase_start_and_tracking(harness, tmp_path):
    sectors = [{"data_cycles": 400, "preamble_cycles": 40},
               {"data_cycles": 300, "preamble_cycles": 30}]
    expected, actual = run(harness, tmp_path, 1, sectors, bias=0.15)
    phases = {line[1] for line in expected}
    assert len(phases) > 3, "the stimulus never moved the phase"
    assert actual == expected, first_difference(expected, actual)


def test_holds_servo_and_gaps(harness, tmp_path):
    sectors = [{"data_cycles": 500, "preamble_cycles": 40, "hold": ((50, 80),),
                "servo": set(range(200, 206)), "gaps": {300, 301, 350}}]
    expected, actual = run(harness, tmp_path, 2, sectors, gains=(0, 4, 600, 0), bias=-0.2)
    assert actual == expected, first_difference(expected, actual)


def test_loss_of_lock(harness, tmp_path):
    sectors = [{"data_cycles": 400, "preamble_cycles": 40},
               {"data_cycles": 200, "preamble_cycles": 40}]
    expected, actual = run(harness, tmp_path, 3, sectors, gains=(5, 12, 40, 6), bias=0.6)
    assert any(line[3] for line in expected), "the stimulus never lost lock"
    assert actual == expected, first_difference(expected, actual)


def test_clear_mid_sector(harness, tmp_path):
    sectors = [{"data_cycles": 300, "preamble_cycles": 40},
               {"data_cycles": 200, "preamble_cycles": 40}]
    expected, actual = run(harness, tmp_path, 4, sectors, clear_at=200, bias=0.1)
    assert actual == expected, first_difference(expected, actual)


def test_gains_without_k(harness, tmp_path, monkeypatch):
    """The same words with and without K. On data words read without K the
    frequency path takes a quarter of the step for the same pe, and lanes far
    from their ideal values are left out of pe. The stimulus's K ITI and slope
    push some lanes past the limit, so the RTL comparison covers those too."""
    sectors = [{"data_cycles": 600, "preamble_cycles": 40}]
    applied = []
    model_apply = timing.Timing._apply

    def record(self, value, zone):
        applied.append(value[0])
        model_apply(self, value, zone)

    monkeypatch.setattr(timing.Timing, "_apply", record)
    moves = {}
    per_pe = {}
    for nbr_use in (1, 0):
        folder = tmp_path / f"nbr{nbr_use}"
        folder.mkdir()
        starts = []
        applied.clear()
        expected, actual = run(harness, folder, 6, sectors, nbr_use=nbr_use, data_starts=starts,
                               gains=(1, 2, 600, 0), bias=0.1)
        assert actual == expected, first_difference(expected, actual)
        # The first data word reaches the codes 14 + 6 cycles after it is presented
        first = starts[0] + 20
        moves[nbr_use] = actual[-1][2] - actual[first][2]
        per_pe[nbr_use] = moves[nbr_use] / sum(applied)
    assert abs(moves[1]) >= 100, f"the stimulus moved the frequency code by only {moves[1]}"
    ratio = per_pe[1] / per_pe[0] if per_pe[0] else 0
    assert 3 <= ratio <= 5, f"frequency moved {ratio:.1f} times as far per unit of pe with K"

    # The same words without K and without the residual limit end elsewhere
    monkeypatch.setattr(timing, "NO_K_RESIDUAL_LIMIT", 1 << 20)
    free, _ = run(harness, tmp_path / "nbr0", 6, sectors, nbr_use=0, gains=(1, 2, 600, 0),
                  bias=0.1)
    assert free != expected, "no lane of the stimulus passed the residual limit"


def test_hold_of_its_own_word(harness, tmp_path):
    """The loop hold in cycle h is the defect monitor's verdict on the front-end
    word of cycle h - 7, which is eq word h + 7, so the update it skips would
    have reached the codes in cycle h + 13."""
    sectors = [{"data_cycles": 300, "preamble_cycles": 40}]
    lines = {}
    for name, hold_at in (("free", ()), ("held", (150,))):
        folder = tmp_path / name
        folder.mkdir()
        expected, actual = run(harness, folder, 7, sectors, hold_at=hold_at,
                               gains=(1, 2, 600, 0), bias=0.2)
        assert actual == expected, first_difference(expected, actual)
        lines[name] = actual
    first = next(index for index, (free, held) in enumerate(zip(lines["free"], lines["held"]))
                 if free != held)
    assert first == 150 + 13, f"the hold in cycle 150 first changed the codes in cycle {first}"


@pytest.mark.parametrize("nbr_use", [0, 1])
@pytest.mark.parametrize("ppm", [300, -300])
def test_preamble_frequency_estimate(harness, tmp_path, ppm, nbr_use):
    """A clean 2T preamble read at an offset around the trigger. Read without K,
    the first sector after reset loads the offset's code into FA when its data
    start, and the second sector, whose preamble is read at 1,000 ppm, takes no
    estimate. Read with K, neither does. At the largest integral shift tracking
    moves the code by a code or two at most, so every larger move is the estimate's."""
    sectors = [{"data_cycles": 200, "preamble_cycles": 40},
               {"data_cycles": 200, "preamble_cycles": 40}]
    triggers = []
    starts = []

    def preamble_at_offset(cycles):
        triggers[:] = [c for c in range(1, len(cycles)) if cycles[c]["active"]
                       and cycles[c]["preamble"] and not cycles[c - 1]["preamble"]]
        for y, offset in zip(triggers, (ppm, 1000)):
            for cycle in range(y - 31, y + 9):
                positions = (4 * (cycle - y) + np.arange(4)) * (1 + offset * 1e-6)
                wave = np.rint(100 * np.sin(np.pi * positions / 2 + 0.3)).astype(int)
                cycles[cycle]["fe"] = [wave.tolist()] * 3
                cycles[cycle]["fe_valid"] = 1

    expected, actual = run(harness, tmp_path, 8, sectors, nbr_use=nbr_use, data_starts=starts,
                           edit=preamble_at_offset, gains=(1, 15, 600, 0))
    assert actual == expected, first_difference(expected, actual)
    codes = np.array([line[2] for line in actual])
    first = starts[0]
    assert np.abs(codes[:first + 1]).max() <= 2
    if nbr_use:
        assert np.abs(codes).max() <= 2
    else:
        wanted = -ppm * 1e-6 / FREQ_LSB
        assert abs(codes[first + 1] - wanted) <= 0.1 * abs(wanted), \
            f"code {codes[first + 1]} after the estimate, offset's code {wanted:.1f}"
        assert np.abs(codes[first + 1:] - codes[first + 1]).max() <= 2


def test_frequency_rails(harness, tmp_path):
    """A phase error that never closes, since the harness does not follow the
    codes, walks FA into its rail in each direction. The frequency code must
    then stay at 511 or -512 instead of wrapping."""
    sectors = [{"data_cycles": 300, "preamble_cycles": 40}]
    for bias, rail in ((-0.3, 511), (0.3, -512)):
        folder = tmp_path / f"rail{rail}"
        folder.mkdir()
        expected, actual = run(harness, folder, 9, sectors, gains=(4, 1, 600, 0), bias=bias)
        held = [line[2] for line in expected].count(rail)
        assert held > 50, f"the stimulus held the code at {rail} for only {held} cycles"
        assert actual == expected, first_difference(expected, actual)


# Closed loop on the model. The sample path drives a head model through its own
# AFE codes, as the top-level testbench does, so a loop that walks off shows up
# here in a minute of Python instead of a full-size run.

SINC_HALF = 8
FREQ_LSB = 2.0 ** -18


class Head:
    """Three readers over a band of five tracks: the study's 3 x 3 response at
    whole bits, a Hann-windowed sinc between them and the testbench's ADC."""

    def __init__(self, bits, adc_peak=40.0):
        side = media.STUDY_H[1, 0]
        levels = 2.0 * bits - 1.0
        length = bits.shape[1]
        self.clean = np.zeros((3, length + 2 * SINC_HALF))
        for reader in range(3):
            for cross in (-1, 0, 1):
                row = levels[reader + 1 + cross]
                for down in (-1, 0, 1):
                    weight = (1.0 if cross == 0 else side) * (1.0 if down == 0 else side)
                    shifted = np.zeros(length)
                    if down >= 0:
                        shifted[down:] = row[:length - down]
                    else:
                        shifted[:down] = row[-down:]
                    self.clean[reader, SINC_HALF:SINC_HALF + length] += weight * shifted
        self.scale = adc_peak / (1.0 + 2.0 * side) ** 2

    def word(self, times):
        ks = np.floor(times).astype(int)[:, None] + np.arange(-SINC_HALF + 1, SINC_HALF + 1)
        x = times[:, None] - ks
        kernel = np.sinc(x) * 0.5 * (1.0 + np.cos(np.pi * x / SINC_HALF))
        values = np.einsum("rlk,lk->rl", self.clean[:, ks + SINC_HALF], kernel) * self.scale
        codes = np.sign(values) * np.floor(np.abs(values) + 0.5)
        return np.clip(codes, -64, 63).astype(int)


class ClosedReplay(sample_path._Replay):
    """The model's sample path with its ADC words sampled at its own AFE codes."""

    def __init__(self, head, gate, ppm, *args, **options):
        super().__init__(*args, **options)
        self.head, self.gate, self.ppm = head, gate, ppm
        self.positions = []

    def _cycle(self, cycle, state, seq, defect_out):
        afe = state.setdefault("afe", {"position": 16.25, "unwrapped": 0, "previous": 0})
        phase, freq = self.afe[cycle - 2][1:] if cycle >= 2 else (0, 0)
        afe["unwrapped"] += ((phase - afe["previous"] + 32) % 64) - 32
        afe["previous"] = phase
        spacing = (1.0 + self.ppm * 1e-6) * (1.0 + freq * FREQ_LSB)
        first = afe["position"] + afe["unwrapped"] / 64.0
        codes = self.head.word(first + spacing * np.arange(4))
        gate = int(self.gate[0] <= first < self.gate[1])
        self.adc[cycle] = [cycle, int(cycle >= 4), gate, 0, *codes.flatten()]
        afe["position"] += 4 * spacing
        del self.positions[cycle:]
        self.positions.append(first)
        super()._cycle(cycle, state, seq, defect_out)


class FixedReplay(ClosedReplay):
    """The same, with the ADC words sampled at a fixed offset from the bit
    centres whatever the AFE codes say."""

    offset = 0.0

    def _cycle(self, cycle, state, seq, defect_out):
        first = 16.0 + self.offset + 4 * cycle
        codes = self.head.word(first + np.arange(4))
        gate = int(self.gate[0] <= first < self.gate[1])
        self.adc[cycle] = [cycle, int(cycle >= 4), gate, 0, *codes.flatten()]
        del self.positions[cycle:]
        self.positions.append(first)
        sample_path._Replay._cycle(self, cycle, state, seq, defect_out)


def closed_loop_sector(mode, data_len, seed, with_k, ppm=0.0, preamble=256, lead=2000,
                       offset=None):
    """One noiseless sector after reset, read with or without K. Returns the
    sampling phase error in bits and the frequency code of every cycle from
    the sync pulse to the end pulse. With an offset the loop is open and the
    samples stay that far from the bit centres."""
    rng = np.random.default_rng(seed)
    fmt = tb_run.Format(preamble_len=preamble)
    zone = records.decode_zone(tb_run.zone_words(mode, fmt))
    tone = [1 if k % 4 in (0, 1) else 0 for k in range(preamble)]
    mark = [(fmt.sync_pattern >> (fmt.sync_len - 1 - j)) & 1 for j in range(fmt.sync_len)]
    data = rng.integers(0, 2, (5, data_len))
    tail = [1 if k % 4 in (0, 1) else 0 for k in range(fmt.postamble_len)]
    sector = np.concatenate([np.tile(tone + mark, (5, 1)), data, np.tile(tail, (5, 1))], axis=1)
    bits = np.concatenate([rng.integers(0, 2, (5, lead)), sector, rng.integers(0, 2, (5, 600))],
                          axis=1)
    total = int((bits.shape[1] - 64) / 4 / (1 + abs(ppm) * 1e-6))

    # K, when read, is complete long before the sector
    command = records.Command(100, 0x11, 0, mode, 0, 0, int(with_k), 0, 8, data_len, 0, zone)
    fetches = {}
    complete = np.zeros(total, dtype=np.int64)
    if with_k:
        fetches[0] = {"bits": data[0], "errors": np.zeros(data_len, bool), "complete": 0,
                      "first_beat": 0, "error_bits": 0}
        complete[:] = 1
    replay_class = ClosedReplay
    if offset is not None:
        replay_class = type("OffsetReplay", (FixedReplay,), {"offset": offset})
    replay = replay_class(Head(bits), (lead, lead + sector.shape[1]), ppm,
                          np.zeros((total, 16), dtype=np.int64), [command], fetches,
                          sample_path._enable(total, [(50, 1)]), complete, FULL)
    seq = [dict(pop=0, active=0, mode=0, slot=0, preamble=0, data=0, sync_pulse=0, end_pulse=0,
                nbr_use=0, seed_set=0, step=0, command=-1) for _ in range(total)]
    quiet = [(0, 0, 0, 0, 0, 0)] * total
    change = 0
    for _ in range(sample_path.MAX_ROUNDS):
        replay.run(seq, quiet, change)
        # The search leaves its detection and mark in the sectors it is given,
        # so every round takes new ones. Kept from the first round, the mark of
        # a sector sampled before any zero-phase start stayed for good.
        lines = sync.run_sync(replay.eq_cycles, sample_path._sectors([command]), FULL)
        new_seq = [{key: entry[key] for key in seq[0]} for entry in lines["seq"]]
        change = sample_path._first_change(seq, new_seq)
        if change is None:
            break
        seq = new_seq
    pulse = next(c for c, entry in enumerate(seq) if entry["sync_pulse"])
    end = next(c for c, entry in enumerate(seq) if entry["end_pulse"])
    assert seq[pulse]["nbr_use"] == int(with_k)
    positions = np.array(replay.positions[pulse:end])
    freq = np.array([code[2] for code in replay.afe[pulse:end]])
    return positions - np.rint(positions), freq


@pytest.mark.long
@pytest.mark.parametrize("mode,seed", [(0, 1), (0, 2), (1, 1), (1, 2), (1, 3), (2, 4)])
def test_closed_loop_4k_without_k(mode, seed):
    """A whole 4 KB sector read without K keeps lock. With the zone's gains on
    its data words the frequency code walked off and the loop slipped."""
    error, freq = closed_loop_sector(mode, 36864, seed, with_k=False)
    print(f"mode {mode} seed {seed}: phase error within {np.abs(error).max():.3f} bit, "
          f"frequency code {freq.min()} to {freq.max()}")
    assert np.abs(error).max() < 0.25, f"phase error reached {np.abs(error).max():.2f} bit"
    assert np.abs(freq).max() < 32, f"frequency code reached {np.abs(freq).max()}"


@pytest.mark.long
@pytest.mark.parametrize("offset", [-0.2, 0.2])
def test_detector_without_k_at_offset(offset, monkeypatch):
    """With the loop open and the samples 0.2 bit early or late, the mean pe of
    the data words of a sector read without K points back to the bit centre.
    Before the residual limit, wrong decisions made it about zero on the early
    side, where the sector that slipped had drifted."""
    errors = []
    model_apply = timing.Timing._apply

    def record(self, value, zone):
        if value[2]:
            errors.append(value[0])
        model_apply(self, value, zone)

    monkeypatch.setattr(timing.Timing, "_apply", record)
    closed_loop_sector(0, 8192, 2, with_k=False, offset=offset)
    mean = np.mean(errors)
    spread = np.std(errors) / np.sqrt(len(errors))
    print(f"offset {offset:+.1f} bit: mean pe {mean:+.2f} +- {spread:.2f} over {len(errors)} "
          "updates")
    assert -np.sign(offset) * mean > 4 * spread


@pytest.mark.long
@pytest.mark.parametrize("ppm,seed", [(300, 1), (-300, 1), (300, 2), (-300, 2)])
def test_closed_loop_frequency_settling(ppm, seed):
    """A first one-track sector of 8,192 bits read with K takes up the offset.
    The figure is the mean code over the last 512 cycles, within 10 % of the
    offset's code, because single readings wander by tens of codes."""
    error, freq = closed_loop_sector(0, 8192, seed, with_k=True, ppm=ppm)
    wanted = -ppm * 1e-6 / FREQ_LSB
    moved = np.flatnonzero(freq != 0)
    first = moved[0] if len(moved) else 0
    smooth = np.convolve(freq / wanted, np.ones(64) / 64, mode="same")
    rise = [int(np.argmax(smooth[first:] >= level)) for level in (0.63, 0.9)]
    mean = freq[-512:].mean()
    print(f"{ppm:+d} ppm seed {seed}: 63 % after {rise[0]} cycles, 90 % after "
          f"{rise[1]}, last 1,024 cycles std {freq[-1024:].std():.1f} codes and at most "
          f"{np.abs(freq[-1024:] - wanted).max():.0f} off, mean of the last 512 {mean:.1f} "
          f"(offset's code {wanted:.1f}), phase error within {np.abs(error).max():.2f} bit")
    assert np.abs(error).max() < 0.25, f"phase error reached {np.abs(error).max():.2f} bit"
    assert abs(mean - wanted) <= 0.1 * abs(wanted)
