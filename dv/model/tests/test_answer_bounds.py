from model.refmodel import (ReadAnswerModel, WriteAnswerModel, WriteTrace, beat_request_ceiling,
                            write_pause)

SPARSE = 0x5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555_5555


# WRITE PAUSE
def test_pause_counts_quiet_cycles_and_extra_requests():
    assert write_pause(0, [1, 1, 1], []) == 0
    assert write_pause(5, [1, 1], []) == 5
    assert write_pause(0, [16, 16], [4]) == 33
    assert write_pause(2, [1, 0, 3], [1]) == 4


def test_request_ceiling_one_per_touched_dw():
    assert beat_request_ceiling(SPARSE, 0x1000, 6) == 16
    assert beat_request_ceiling(SPARSE, 0x1010, 4) == 4
    assert beat_request_ceiling(0xF0, 0x1000, 6) == 1
    assert beat_request_ceiling(0x1_0001, 0x1000, 6) == 2
    assert beat_request_ceiling(0, 0x1000, 6) == 0


# WRITE BOUND
def test_sparse_write_bound_grows_with_its_requests():
    model = WriteAnswerModel(timeout=1024)
    taken = list(range(11, 75))
    bound, = model.bounds([WriteTrace(10, [16] * 64)], taken, idle=[])
    assert bound.last_w == 74
    assert bound.quiet == 0
    assert bound.paused == 64 * 15
    assert bound.latest == 10 + 1024 + 64 + 960


def test_quiet_cycles_end_at_the_last_w_handshake():
    model = WriteAnswerModel(timeout=1024)
    idle = [5, 12, 13, 14, 40, 41]
    bound, = model.bounds([WriteTrace(10, [1, 1])], taken=[11, 15], idle=idle)
    assert bound.quiet == 3
    assert bound.latest == 10 + 1024 + 64 + 3


def test_owed_beats_of_older_writes_count():
    model = WriteAnswerModel(timeout=1024)
    traces = [WriteTrace(10, [4, 4, 4]), WriteTrace(12, [1, 2])]
    taken = [11, 16, 21, 22, 24]
    first, second = model.bounds(traces, taken, idle=[])
    assert first.paused == 9
    assert second.paused == 3 + 3 + 1
    assert second.last_w == 24


def test_write_still_owed_counts_every_quiet_cycle():
    model = WriteAnswerModel(timeout=1024)
    bound, = model.bounds([WriteTrace(10, [1, 1])], taken=[11], idle=[12, 13, 14])
    assert bound.last_w is None
    assert bound.quiet == 3


# READ BOUND
def test_read_bound_follows_an_older_read_of_its_id():
    model = ReadAnswerModel(timeout=3000)
    assert model.bounds([(1, 100), (2, 101), (1, 102)]) == [3164, 3165, 3166]
    assert model.bounds([(1, 100, 3000), (1, 200, 1024), (2, 201, 1024)]) == [3164, 3164, 1289]
