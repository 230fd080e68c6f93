from model.refmodel import ReadAnswerModel, WriteAnswerModel, WriteTrace, beat_request_ceiling, write_pause

SPARSE = int("55" * 64, 16)


# WRITE PAUSE
def test_pause_counts_quiet_and_held_cycles():
    assert write_pause(0, 0) == 0
    assert write_pause(5, 0) == 5
    assert write_pause(2, 960) == 962


def test_request_ceiling_one_per_touched_dw():
    assert beat_request_ceiling(SPARSE, 0x1000, 6) == 16
    assert beat_request_ceiling(SPARSE, 0x1010, 4) == 4
    assert beat_request_ceiling(0xF0, 0x1000, 6) == 1
    assert beat_request_ceiling(0x1_0001, 0x1000, 6) == 2
    assert beat_request_ceiling(0, 0x1000, 6) == 0


# WRITE BOUND
def test_sparse_write_bound_grows_with_held_beats():
    model = WriteAnswerModel(timeout=1024)
    taken = [11 + 16 * beat for beat in range(64)]
    held = sorted(set(range(12, taken[-1])) - set(taken))
    bound, = model.bounds([WriteTrace(10, 64)], taken, idle=[], held=held)
    assert bound.last_w == taken[-1]
    assert bound.quiet == 0
    assert bound.held == 63 * 15
    assert bound.latest == 10 + 1024 + 64 + 945


def test_quiet_cycles_end_at_the_last_w_handshake():
    model = WriteAnswerModel(timeout=1024)
    idle = [5, 12, 13, 14, 40, 41]
    bound, = model.bounds([WriteTrace(10, 2)], taken=[11, 15], idle=idle, held=[])
    assert bound.quiet == 3
    assert bound.latest == 10 + 1024 + 64 + 3


def test_beats_of_older_writes_held_after_the_aw_count():
    model = WriteAnswerModel(timeout=1024)
    traces = [WriteTrace(10, 3), WriteTrace(12, 2)]
    taken = [11, 16, 21, 22, 24]
    held = [12, 13, 14, 15, 17, 18, 19, 20, 23]
    first, second = model.bounds(traces, taken, idle=[], held=held)
    assert first.last_w == 21 and first.paused == 8
    assert second.last_w == 24 and second.paused == 8


def test_write_still_owed_counts_every_quiet_cycle():
    model = WriteAnswerModel(timeout=1024)
    bound, = model.bounds([WriteTrace(10, 2)], taken=[11], idle=[12, 13, 14], held=[])
    assert bound.last_w is None
    assert bound.quiet == 3


# READ BOUND
def test_read_bound_follows_an_older_read_of_its_id():
    model = ReadAnswerModel(timeout=3000)
    assert model.bounds([(1, 100), (2, 101), (1, 102)]) == [3164, 3165, 3166]
    assert model.bounds([(1, 100, 3000), (1, 200, 1024), (2, 201, 1024)]) == [3164, 3164, 1289]
