import pytest

from env.tlp import cpl_tlp, decode, mrd_tlp, msg_tlp, mwr_tlp
from model.refmodel import (BURST_FIXED, BURST_INCR, BURST_WRAP, DECERR, OKAY, WIN_CFG, WIN_MEM, Bridge, ErrorExpectation, InboundModel,
                            MemoryImage, OutboundModel, ReadAnswerModel, Window, beat_lanes)
from model.rules import (byte_enable_errors, check_completions, check_memory_read, check_memory_write,
                         device_capabilities, expected_initfc, initfc_fit_errors, max_payload_supported,
                         named_config, posted_data_credits, split_inbound_read)
from model.scoreboard import (SLVERR, AxiResponseScoreboard, ContainmentChecker, ExactlyOnce,
                              OrderingScoreboard, TagScoreboard, WriteByteScoreboard)


def outbound():
    return OutboundModel(Bridge(primary_bus=0, secondary_bus=1, subordinate_bus=4, requester_id=0x0000),
                         [Window(WIN_MEM, 0x4000_0000, 0x4FFF_FFFF, 0x1_0000_0000),
                          Window(WIN_CFG, 0x8000_0000, 0x8FFF_FFFF)])


# OUTBOUND DECODE
def test_window_decode_and_miss():
    model = outbound()
    assert model.decode(0x4000_1234).kind == "mem"
    assert model.decode(0x4000_1234).address == 0x1_0000_1234
    assert model.decode(0x3FFF_FFFF).kind == "decerr"
    assert model.write_response(0x9000_0000) == DECERR
    assert model.write_response(0x4000_0000) == OKAY


@pytest.mark.parametrize("address,size,beats,burst,response", [
    (0x4000_0000, 6, 16, BURST_FIXED, None), (0x4000_0000, 6, 17, BURST_FIXED, SLVERR),
    (0x4000_0000, 6, 256, BURST_FIXED, SLVERR), (0x4000_0FC0, 6, 1, BURST_INCR, None),
    (0x4000_0F00, 6, 4, BURST_INCR, None), (0x4000_0F01, 6, 4, BURST_INCR, None),
    (0x4000_0F00, 6, 5, BURST_INCR, SLVERR), (0x4000_0FFE, 2, 1, BURST_INCR, None),
    (0x4000_0FFC, 2, 2, BURST_INCR, SLVERR), (0x4000_0FC0, 6, 16, BURST_WRAP, None),
    (0x4000_0000, 6, 3, BURST_WRAP, SLVERR), (0x4000_0000, 6, 1, BURST_WRAP, SLVERR),
    (0x4000_0004, 2, 4, BURST_WRAP, None), (0x4000_0002, 2, 4, BURST_WRAP, SLVERR),
    (0x4000_0020, 6, 4, BURST_WRAP, SLVERR), (0x4000_0000, 6, 1, 3, SLVERR),
    (0x4000_0000, 2, 4, 3, SLVERR), (0x4000_0000, 7, 1, BURST_INCR, SLVERR),
    (0x4000_0000, 7, 256, BURST_INCR, SLVERR), (0x4000_0000, 7, 2, BURST_WRAP, SLVERR),
    (0x4000_0000, 7, 1, BURST_FIXED, SLVERR), (0x9000_0000, 6, 256, BURST_FIXED, DECERR),
    (0x9000_0000, 7, 1, 3, DECERR)])
def test_refused_bursts(address, size, beats, burst, response):
    assert outbound().refused_response(address, size, beats, burst) == response


@pytest.mark.parametrize("bus,device,kind", [(0, 0, "local"), (0, 1, "none"), (1, 0, "type0"),
                                             (1, 1, "none"), (2, 5, "type1"), (4, 0, "type1"),
                                             (5, 0, "none")])
def test_ecam_routing(bus, device, kind):
    model = outbound()
    target = model.decode(0x8000_0000 | (bus << 20) | (device << 15) | (2 << 12) | 0x10)
    assert target.kind == kind
    assert target.register == 0x10 and target.function == 2


def split_like_a_bridge(address, data, mps=128):
    tlps = []
    while data:
        take = min(len(data), mps - address % mps, 4096 - address % 4096)
        tlps.append(mwr_tlp(address, data[:take], requester_id=0x0000))
        address += take
        data = data[take:]
    return tlps


def test_write_tlps_against_expected_bytes():
    model = outbound()
    data = bytes(range(200))
    expected = model.expected_write_bytes(0x4000_0FF3, data, [1] * 200)
    tlps = split_like_a_bridge(0x1_0000_0FF3, data)
    assert model.check_write_tlps(tlps, expected) == []
    assert model.check_write_tlps(tlps[:-1], expected)
    assert model.check_write_tlps(tlps + tlps[-1:], expected)


def test_mps_and_4k_violations_found():
    assert check_memory_write(mwr_tlp(0x1_0000_0000, bytes(256)), 0)
    assert check_memory_write(mwr_tlp(0x1_0000_0FC0, bytes(128)), 1)
    assert check_memory_write(mwr_tlp(0x1_0000_0000, bytes(256)), 1) == []


def test_byte_enable_rules():
    assert byte_enable_errors(decode(mwr_tlp(0x1001, bytes(2)))) == []
    assert byte_enable_errors(decode(mwr_tlp(0x1003, bytes(6)))) == []
    assert byte_enable_errors(decode(mwr_tlp(0x1000, bytes(4), first_be=0x5, last_be=0)))  == []
    assert byte_enable_errors(decode(mwr_tlp(0x1004, bytes(12), first_be=0x5)))
    assert byte_enable_errors(decode(mwr_tlp(0x1000, bytes(8), first_be=0x5, last_be=0xA))) == []


def test_read_tlps_cover_request():
    model = outbound()
    tlps = [mrd_tlp(0x1_0000_0040, 64, tag=1), mrd_tlp(0x1_0000_0080, 128, tag=2)]
    assert model.check_read_tlps(tlps, 0x4000_0040, 192) == []
    assert model.check_read_tlps(tlps[:1], 0x4000_0040, 192)
    assert check_memory_read(mrd_tlp(0x1_0000_0040, 128))


# INBOUND
def test_inbound_read_pieces_cut_at_256():
    assert split_inbound_read(0x1F0, 600) == [(0x1F0, 16), (0x200, 256), (0x300, 256), (0x400, 72)]
    model = InboundModel(Bridge(msi_base=0xFEE0_0000, msi_limit=0xFEE0_0FFF))
    assert model.host_read_pieces(mrd_tlp(0x1000, 512)) == [(0x1000, 256), (0x1100, 256)]
    assert model.is_msi(mwr_tlp(0xFEE0_0004, bytes(4)))
    assert not model.is_msi(mwr_tlp(0xFEE1_0000, bytes(4)))


def test_posted_write_burst():
    model = InboundModel()
    address, beats, data = model.host_write_burst(mwr_tlp(0x2000, bytes(range(16))))
    assert (address, beats) == (0x2000, 1) and data == {0x2000 + k: k for k in range(16)}
    assert model.host_write_burst(mwr_tlp(0x203E, bytes(4)))[:2] == (0x2000, 2)
    assert model.host_write_burst(mwr_tlp(0x5000, bytes(4048)))[:2] == (0x5000, 64)
    assert model.host_write_burst(mwr_tlp(0x5000, bytes(4096)))[:2] == (0x5000, 64)
    address, beats, data = model.host_write_burst(mwr_tlp(0x5FC1, bytes(62)))
    assert (address, beats) == (0x5FC0, 1) and min(data) == 0x5FC1 and max(data) == 0x5FFE


# CONFIGURATION
@pytest.mark.parametrize("name,credits,payload,capabilities", [
    ("LRC_DEFAULT_CONFIG", 2044, 4096, 0x00008FE5), ("LRC_FORMAL_CONFIG", 60, 512, 0x00008FE2)])
def test_named_config_advertisement(name, credits, payload, capabilities):
    config = named_config(name)
    assert posted_data_credits(config) == credits
    assert max_payload_supported(config) == payload
    assert device_capabilities(config) == capabilities
    initfc = expected_initfc(config)
    assert initfc["P"][1] == credits and initfc["NP"][1] == 16 and initfc["CPL"] == (0, 0)
    assert initfc_fit_errors(initfc, config) == []


@pytest.mark.parametrize("ring,credits,payload", [
    (65536, 2047, 4096), (32832, 2047, 4096), (32768, 2044, 4096), (4160, 256, 4096), (4096, 252, 2048),
    (2112, 128, 2048), (2048, 124, 1024), (576, 32, 512), (512, 28, 256), (192, 8, 128), (128, 4, None)])
def test_posted_credits_follow_the_ring(ring, credits, payload):
    config = {"posted_ring_bytes": ring}
    assert posted_data_credits(config) == credits
    assert max_payload_supported(config) == payload
    if payload is not None:
        assert credits * 16 >= payload


def test_initfc_fit_errors():
    config = named_config("LRC_FORMAL_CONFIG")
    assert initfc_fit_errors({"P": (8, 60), "NP": (8, 16), "CPL": (0, 0)}, config) == []
    assert initfc_fit_errors({"P": (8, 63), "NP": (8, 16), "CPL": (0, 0)}, config)
    assert initfc_fit_errors({"P": (9, 60), "NP": (8, 16), "CPL": (0, 0)}, config)
    assert initfc_fit_errors({"P": (8, 60), "NP": (8, 16), "CPL": (0, 8)}, config)
    default = named_config("LRC_DEFAULT_CONFIG")
    assert initfc_fit_errors({"P": (127, 2047), "NP": (127, 16), "CPL": (0, 0)}, default)
    small = dict(config, posted_ring_bytes=128)
    assert any("Max_Payload_Size" in error
               for error in initfc_fit_errors({"P": (8, 4), "NP": (8, 16), "CPL": (0, 0)}, small))


def rcb_completions(request, memory, mps=128):
    header = decode(request)
    address, end = header.address, header.address + 4 * header.length
    result = []
    while address < end:
        cut = min(end, address + mps)
        if cut < end and cut % 64:
            cut -= cut % 64
        data = bytes(memory.get(a, 0) for a in range(address, cut))
        result.append(cpl_tlp(header.requester_id, header.tag, data, byte_count=end - address,
                              lower_address=address & 0x7F))
        address = cut
    return result


def test_completion_checks():
    memory = {0x2000 + k: k & 0xFF for k in range(512)}
    request = mrd_tlp(0x2010, 200, requester_id=0x0300, tag=9)
    good = rcb_completions(request, memory)
    assert check_completions(request, good, 0, memory) == []
    memory_changed = dict(memory)
    memory_changed[0x2011] ^= 1
    assert check_completions(request, good, 0, memory_changed)
    bad_split = [cpl_tlp(0x0300, 9, bytes(memory[0x2010 + k] for k in range(40)), byte_count=200,
                         lower_address=0x10)]
    assert any("RCB" in e or "never" in e for e in check_completions(request, bad_split, 0, memory))


# SCOREBOARDS
def test_exactly_once():
    board = ExactlyOnce("tlp", ordered=True)
    for key in range(4):
        board.expect(key)
    board.observe(0)
    board.observe(2)
    board.observe(2)
    board.observe(9)
    errors = board.final_errors()
    assert any("before" in e for e in errors)
    assert any("twice" in e for e in errors)
    assert any("never sent" in e for e in errors)
    assert any("never delivered" in e for e in errors)


def test_axi_responses_one_each():
    board = AxiResponseScoreboard()
    board.ar(10, 3, 0x100, 2)
    board.aw(11, 3, 0x200, 1)
    board.r(20, 3, 0, 1, False)
    board.r(21, 3, 0, 2, True)
    board.b(22, 3, 0)
    assert board.final_errors() == []
    board.b(23, 3, 0)
    board.ar(30, 1, 0x0, 1)
    errors = board.final_errors()
    assert any("no write outstanding" in e for e in errors)
    assert any("never answered" in e for e in errors)


def test_ordering_completion_after_posted_b():
    board = OrderingScoreboard()
    board.posted_arrival(100, mwr_tlp(0x1000, bytes(64)))
    board.posted_arrival(101, mwr_tlp(0x2000, bytes(64)))
    stamp = board.stamp()
    board.host_aw(110, 0x1000, key="a")
    board.host_b(130, "a")
    assert not board.completion_to_r(125, stamp)
    board.host_aw(112, 0x2000, key="b")
    board.host_b(150, "b")
    assert board.completion_to_r(160, stamp)
    assert board.completion_to_r(120, stamp, relaxed=True)
    assert len(board.errors) == 1


def test_posted_writes_issue_in_arrival_order():
    board = OrderingScoreboard()
    board.posted_arrival(1, mwr_tlp(0x1000, bytes(64)))
    board.posted_arrival(2, msg_tlp(0x20), makes_write=False)
    board.posted_arrival(3, mwr_tlp(0x2000, bytes(64)))
    board.host_aw(10, 0x2000)
    board.host_aw(11, 0x1000)
    assert len(board.errors) == 2
    board.host_aw(12, 0x3000)
    assert "matches no posted write" in board.errors[-1]


def test_msi_and_intx_follow_writes():
    board = OrderingScoreboard()
    board.posted_arrival(5, mwr_tlp(0x3000, bytes(4)))
    stamp = board.stamp()
    board.host_aw(10, 0x3000, key=1)
    board.host_b(40, 1)
    assert not board.msi_aw(30, stamp)
    assert board.msi_aw(41, stamp)
    assert board.intx_change(45, stamp)


def test_tags_unique_and_quarantined():
    board = TagScoreboard(ten_bit=True)
    board.request(0, 0x105)
    board.request(5, 0x105)
    board.time_out(100, 0x105)
    board.request(50000, 0x105)
    board.request(600, 0x007)
    assert len(board.errors) == 3
    board.complete(0x105)
    board.request(60000, 0x105)
    board.complete(0x105)
    board.time_out(70000, 0x106)
    board.link_down()
    board.request(70001, 0x106)
    assert len(board.errors) == 3


def test_containment_answers():
    board = AxiResponseScoreboard()
    board.ar(100, 1, 0x0, 1)
    board.aw(101, 2, 0x0, 1)
    board.r(900, 1, SLVERR, (1 << 512) - 1, True)
    board.b(1100, 2, SLVERR)
    checker = ContainmentChecker(timeout_cycles=1000)
    checker.detected(200)
    checker.disable_seen(210)
    assert checker.check_answers(board.completed) == []
    late = ContainmentChecker(timeout_cycles=1000)
    late.detected(200)
    late.disable_seen(230)
    board.ar(100, 4, 0x0, 1)
    board.r(1300, 4, 0, 0, True)
    errors = late.check_answers(board.completed)
    assert any("budget" in e for e in errors)
    assert any("deadline" in e for e in errors)
    assert any("expected SLVERR" in e for e in errors)


def test_ido_stamp_follows_only_its_requester():
    board = OrderingScoreboard()
    board.posted_arrival(1, mwr_tlp(0x1000, bytes(64), requester_id=0x0100))
    board.posted_arrival(2, mwr_tlp(0x2000, bytes(64), requester_id=0x0101))
    stamp = board.stamp(requester_id=0x0101)
    board.host_aw(10, 0x1000, key="a")
    board.host_aw(11, 0x2000, key="b")
    board.host_b(20, "b")
    assert board.device_ar(21, stamp)
    assert not board.device_ar(21, board.stamp())
    assert len(board.errors) == 1


def test_ido_needs_the_enable_and_the_attribute():
    board = OrderingScoreboard()
    board.posted_arrival(1, mwr_tlp(0x1000, bytes(64), requester_id=0x0100, attr=4))
    board.posted_arrival(2, mwr_tlp(0x2000, bytes(64), requester_id=0x0101))
    read = decode(mrd_tlp(0x3000, 64, requester_id=0x0101, attr=4))
    plain_read = decode(mrd_tlp(0x3000, 64, requester_id=0x0101))
    completion = decode(cpl_tlp(0x0000, 5, bytes(4), completer_id=0x0101, attr=4))
    assert board.arrival_stamp(read, ido_enabled=True) == (2, 0x0101)
    assert board.arrival_stamp(completion, ido_enabled=True) == (2, 0x0101)
    assert board.arrival_stamp(read, ido_enabled=False) == 2
    assert board.arrival_stamp(plain_read, ido_enabled=True) == 2
    board.host_aw(10, 0x1000, key="a")
    board.host_aw(11, 0x2000, key="b")
    board.host_b(20, "b")
    assert board.device_ar(21, board.arrival_stamp(read, ido_enabled=True))
    assert not board.device_ar(21, board.arrival_stamp(plain_read, ido_enabled=True))


def test_write_bytes_once_in_order():
    board = WriteByteScoreboard("bytes")
    board.expect("w0", {0x10: 1, 0x11: 2})
    board.expect("w1", {0x10: 3})
    board.observe(5, {0x10: 1})
    assert not board.delivered("w0")
    board.observe(6, {0x11: 2, 0x10: 3})
    assert board.delivered("w0") and board.delivered("w1")
    assert board.final_errors() == []
    board.observe(7, {0x10: 3})
    board.expect("w2", {0x20: 9})
    board.observe(8, {0x20: 8})
    errors = board.final_errors()
    assert any("no write pending" in e for e in errors)
    assert any("expected 09" in e for e in errors)


def test_inbound_classification():
    bridge = Bridge(msi_base=0xFEE0_0000, msi_limit=0xFEE0_0FFF, memory_windows=[(0xC000_0000, 0xC00F_FFFF)])
    model = InboundModel(bridge)
    assert model.classify(mwr_tlp(0x1000, bytes(8))) == ("write", None)
    assert model.classify(mwr_tlp(0xFEE0_0004, bytes(4))) == ("msi", None)
    assert model.classify(mwr_tlp(0x1000, bytes(8), ep=1)) == ("drop", "POISONED")
    assert model.classify(mwr_tlp(0xC000_0100, bytes(8), ep=1)) == ("drop", "UNSUPPORTED")
    assert model.classify(mrd_tlp(0xC000_0100, 4)) == ("ur", "UNSUPPORTED")
    assert model.classify(mrd_tlp(0x2000, 64)) == ("complete", None)
    assert model.classify(msg_tlp(0x20)) == ("intx", None)


def test_memory_image_after_loss_of_state():
    image = MemoryImage()
    image.write({0x10: 5, 0x11: 6})
    image.write({0x10: 7})
    memory = {0x10: 7, 0x11: 6}
    assert image.check(lambda a: memory.get(a, 0), "m") == []
    memory[0x10] = 5
    assert len(image.check(lambda a: memory.get(a, 0), "m")) == 1
    image.forget()
    assert image.check(lambda a: memory.get(a, 0), "m") == []
    memory[0x11] = 9
    assert "never written" in image.check(lambda a: memory.get(a, 0), "m")[0]


def test_error_expectation():
    bits = {"BAD_TLP": 0, "POISONED": 8, "CPL_TIMEOUT": 10, "MALFORMED": 14}
    expectation = ErrorExpectation()
    expectation.expect("POISONED")
    expectation.allow("BAD_TLP")
    assert expectation.check_status(1 << 8 | 1, bits) == []
    errors = expectation.check_status(1 << 14, bits)
    assert len(errors) == 2
    fatal, nonfatal = expectation.uncorrectable(1 << 8 | 1 << 14 | 1, bits, 1 << 14)
    assert fatal == {"MALFORMED"} and nonfatal == {"POISONED"}


# READ ANSWERS
def test_read_answer_against_deadline_and_drain():
    model = ReadAnswerModel(timeout=3000)
    assert model.bound(100) == 3164
    assert model.answers(100, 1, completed=1500) == {OKAY}
    assert model.answers(100, 1, completed=model.data_by(100, 1) + 1) == {OKAY, SLVERR}
    assert model.answers(100, 1, completed=model.slverr_from(100, 1)) == {SLVERR}
    assert model.answers(100, 256, completed=None) == {SLVERR}
    assert model.answers(100, 4, completed=1500, contained=1400) == {SLVERR}
    assert model.answers(100, 4, completed=1500, contained=1600) == {OKAY, SLVERR}


def test_read_answer_beats():
    model = ReadAnswerModel(timeout=3000)
    assert beat_lanes(0x1010, 4, 48) == [(16, 0, 16), (32, 16, 16), (48, 32, 16)]
    expected = bytes(range(32))
    words = [int.from_bytes(bytes(16) + expected[:16], "little"), int.from_bytes(bytes(32) + expected[16:], "little")]
    assert model.beat_errors([OKAY, OKAY], words, 0x10, 4, expected, {OKAY}) == []
    ones = (1 << 512) - 1
    assert model.beat_errors([OKAY, SLVERR], [words[0], ones], 0x10, 4, expected, {OKAY, SLVERR}, mixed=True) == []
    assert model.beat_errors([OKAY, SLVERR], [words[0], ones], 0x10, 4, expected, {OKAY, SLVERR})
    assert model.beat_errors([SLVERR, OKAY], [ones, words[1]], 0x10, 4, expected, {OKAY, SLVERR}, mixed=True)
    assert model.beat_errors([OKAY], words[:1], 0x10, 4, expected, {OKAY})
    assert model.beat_errors([SLVERR, SLVERR], [ones, words[1]], 0x10, 4, expected, {SLVERR})
