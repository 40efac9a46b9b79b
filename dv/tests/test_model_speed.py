"""Run time of the reference model on a 4 KB two-track sector with one iteration."""

import time

import numpy as np

from sbr_model import sector, top

DATA_LEN = 4096 * 8
LIMIT_SECONDS = 60.0


def test_model_speed_two_track_4k():
    media = sector.media_sector(2, DATA_LEN, snr_db=20.0, seed=4)
    apriori = sector.decoder_apriori(media, 24)

    start = time.perf_counter()
    passes = top.detect_sector(2, media.cfg, media.store, lambda iteration, done: apriori,
                               iterations=1)
    seconds = time.perf_counter() - start
    print(f"4 KB two-track sector, first pass and one iteration: {seconds:.1f} s "
          f"(limit {LIMIT_SECONDS:.0f} s)")

    # Both passes cover every data bit of both tracks
    assert [p.kind for p in passes] == [top.PASS_FIRST, top.PASS_ITER]
    for sector_pass in passes:
        for track in range(2):
            steps = sum(len(p.llrs) for p in sector_pass.packets if p.track == track)
            assert steps == DATA_LEN
    _, _, decisions = top.track_llrs(passes[1].packets, 0, DATA_LEN)
    assert np.count_nonzero(decisions != media.data(0)) < DATA_LEN // 100
    assert seconds < LIMIT_SECONDS
