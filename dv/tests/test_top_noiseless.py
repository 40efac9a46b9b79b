"""Noiseless sectors on a matching target, every mode, read without a bit error."""

import pytest

from test_top_onetrack import compare_with_model, tb_run
from test_top_threetrack import back_to_back, beats, check_status, check_tracks, finish, setup
from tb_regs import NBR_IN_TIME

MODES = (0, 1, 2)
OFFSETS = (0, 300, -300)
RUN_TIMEOUT = 3600

# K late: the memory answers this many cycles after the request, so every
# fetch of a run ends after its sector's sync mark and the sample path runs
# without K, while detection waits for K.
LATE_LATENCY = 2500

# Lengths of each run's back-to-back sectors in bits. A 4 KB sector would
# space its successor far enough for that K to come in time, so the late runs
# keep to 4,096 bits.
SHORT_LENGTHS = (256, 528, 1008)
EARLY_LENGTHS = (36864, 528, 4096, 1008)
LATE_LENGTHS = (4096, 512, 2048, 1008)

long_run = pytest.mark.long


def run_noiseless(mode, ppm, lengths, k_late, seed, name):
    s = setup(data_len=lengths[0], seed=seed, modes=(mode,))
    s.set("offset_ppm", ppm)
    if k_late:
        s.set("axi_lat_min", LATE_LATENCY).set("axi_lat_max", LATE_LATENCY + 3)
    first_tag = 0x10 * (mode + 1)
    sectors = [(first_tag + index, length, mode) for index, length in enumerate(lengths)]
    back_to_back(s, sectors)
    limit = 200000 if k_late else 60000
    finish(s, sum(beats(length, mode) for length in lengths), len(lengths), limit=limit)
    records = tb_run.run(s, name, timeout=RUN_TIMEOUT)

    # With K late a short sector can complete ahead of a longer one before it
    status = {record[0] & 0xFF: record for record in tb_run.status_records(records)}
    assert sorted(status) == [tag for tag, _, _ in sectors]
    for index, (tag, length, _) in enumerate(sectors):
        check_status(status[tag], tag, length, noiseless=True)
        assert bool(status[tag][0] & NBR_IN_TIME) == (not k_late), \
            f"sector {index}: K {'late' if k_late else 'in time'}, status {status[tag][0]:08x}"
        check_tracks(records, index, tag, length, mode)
    compare_with_model(records)


@pytest.mark.parametrize("mode", MODES)
def test_top_noiseless_short(mode):
    ppm = OFFSETS[mode]
    run_noiseless(mode, ppm, SHORT_LENGTHS, False, 800 + mode, f"noiseless_short_m{mode}")


# Runs of each mode as (ppm, K late, seed). With K late every sector of the run,
# the first after reset included, is read without K.
RUNS = ((0, False, 0), (0, True, 1), (300, False, 2), (300, True, 3), (-300, False, 4),
        (-300, True, 4), (300, False, 6), (-300, False, 7))


def sweep_params():
    for mode in MODES:
        for ppm, k_late, seed in RUNS:
            name = f"{mode}-{ppm:+d}-{'k_late' if k_late else 'k_early'}-{seed}"
            yield pytest.param(mode, ppm, k_late, 810 + 10 * mode + seed, id=name)


@long_run
@pytest.mark.parametrize("mode,ppm,k_late,seed", list(sweep_params()))
def test_top_noiseless_sweep(mode, ppm, k_late, seed):
    lengths = LATE_LENGTHS if k_late else EARLY_LENGTHS
    name = f"noiseless_m{mode}_{ppm:+d}_{'late' if k_late else 'early'}_{seed}"
    run_noiseless(mode, ppm, lengths, k_late, seed, name)
