import random

import pytest

from env.link_model import LinkConfig, LinkModel, connect_back_to_back, tlp_credits
from env.packets import INITFC2, NAK, Dllp, LinkProtocolError, Packer
from env.tlp import cpl_tlp, mrd_tlp, mwr_tlp


def make_pair(**overrides):
    left_config = LinkConfig(name="left", seed=11, **overrides)
    right_config = LinkConfig(name="right", seed=12, **overrides)
    left, right = LinkModel(left_config), LinkModel(right_config)
    left.link_up()
    right.link_up()
    return left, right


def random_tlps(rng, count, tag_base=0):
    tlps = []
    for index in range(count):
        choice = rng.random()
        address = 0x1000_0000 + 4 * rng.randrange(1 << 16)
        if choice < 0.5:
            tlps.append(mwr_tlp(address, bytes(rng.randrange(256) for _ in range(4 * rng.randrange(1, 33)))))
        elif choice < 0.8:
            tlps.append(mrd_tlp(address, 4 * rng.randrange(1, 33), tag=(tag_base + index) % 256))
        else:
            tlps.append(cpl_tlp(0x0100, (tag_base + index) % 256, bytes(4 * rng.randrange(0, 17))))
    return tlps


def test_flow_control_init_reaches_active():
    left, right = make_pair()
    assert connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    assert left.peer_initfc == {"P": (127, 2047), "NP": (127, 2047), "CPL": (0, 0)}


class SilentInit2Model(LinkModel):
    """A peer that leaves FC_INIT2 without ever sending an InitFC2 set."""

    def _queue_initfc(self, table):
        if table is not INITFC2:
            super()._queue_initfc(table)


def strict_against_silent(**silent_options):
    strict = LinkModel(LinkConfig(name="strict", seed=11, strict_init2=True))
    silent = SilentInit2Model(LinkConfig(name="silent", seed=12, strict_init2=False, **silent_options))
    strict.link_up()
    silent.link_up()
    return strict, silent


def test_strict_pair_reaches_active_on_initfc2():
    left, right = make_pair(strict_init2=True)
    assert connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    assert left.init2_left_by == right.init2_left_by == "InitFC2"
    assert left.peer_initfc2 == right.peer_initfc2 == {"P", "NP", "CPL"}
    assert max(left.active_cycle, right.active_cycle) < 2 * LinkConfig().initfc_interval


def test_strict_init2_ignores_updatefc_and_tlp():
    strict, silent = strict_against_silent(updatefc_period=300)
    assert connect_back_to_back(strict, silent, 200, until=lambda: silent.active)
    silent.send(mwr_tlp(0x40, bytes(range(16))))
    connect_back_to_back(strict, silent, 3000)
    assert strict.state == "init2" and not strict.peer_initfc2
    assert strict.stats["updatefc_received"] >= 9
    assert list(strict.rx_queue) == [mwr_tlp(0x40, bytes(range(16)))]
    assert not silent.replay_buffer

    # One class short of a set
    for fc_class in ("P", "NP"):
        silent.dllp_out.append(Dllp(INITFC2[fc_class], hdr_fc=127, data_fc=2047))
    connect_back_to_back(strict, silent, 200)
    assert strict.state == "init2" and strict.peer_initfc2 == {"P", "NP"}

    silent.dllp_out.append(Dllp(INITFC2["CPL"]))
    assert connect_back_to_back(strict, silent, 200, until=lambda: strict.active)
    assert strict.init2_left_by == "InitFC2"


@pytest.mark.parametrize("cause", ["UpdateFC", "TLP"])
def test_relaxed_init2_leaves_on_updatefc_or_tlp(cause):
    relaxed = LinkModel(LinkConfig(name="relaxed", seed=11, strict_init2=False))
    silent = SilentInit2Model(LinkConfig(name="silent", seed=12, strict_init2=False, updatefc_period=600))
    relaxed.link_up()
    silent.link_up()
    assert connect_back_to_back(relaxed, silent, 200, until=lambda: silent.active)
    assert relaxed.state == "init2"
    if cause == "TLP":
        silent.send(mwr_tlp(0x40, bytes(4)))
    assert connect_back_to_back(relaxed, silent, 1000, until=lambda: relaxed.active)
    assert relaxed.init2_left_by == cause and not relaxed.peer_initfc2
    if cause == "UpdateFC":
        assert relaxed.active_cycle >= 600


def run_traffic(left, right, count, seed, cycles):
    rng = random.Random(seed)
    sent_left = random_tlps(rng, count)
    sent_right = random_tlps(rng, count, tag_base=100)
    for tlp in sent_left:
        left.send(tlp)
    for tlp in sent_right:
        right.send(tlp)
    done = connect_back_to_back(
        left, right, cycles,
        until=lambda: len(right.rx_queue) == count and len(left.rx_queue) == count
        and not left.replay_buffer and not right.replay_buffer)
    assert done, (len(left.rx_queue), len(right.rx_queue), left.stats, right.stats)
    return sent_left, sent_right


def same_order_within_class(sent, received):
    # Posted requests may overtake the other classes, so compare per class.
    for fc_class in ("P", "NP", "CPL"):
        assert [t for t in received if tlp_credits(t)[0] == fc_class] == \
            [t for t in sent if tlp_credits(t)[0] == fc_class]
    assert sorted(received) == sorted(sent)


def test_clean_traffic_exactly_once():
    left, right = make_pair()
    sent_left, sent_right = run_traffic(left, right, 600, 1, 40000)
    same_order_within_class(sent_left, list(right.rx_queue))
    same_order_within_class(sent_right, list(left.rx_queue))
    assert left.stats["rx_bad"] == right.stats["rx_bad"] == 0


def test_errors_each_way_exactly_once():
    left, right = make_pair(corrupt_out=0.01, corrupt_in=0.01, rx_err_out=0.005,
                            duplicate_out=0.01, nullify_out=0.01)
    sent_left, sent_right = run_traffic(left, right, 1500, 2, 200000)
    same_order_within_class(sent_left, list(right.rx_queue))
    same_order_within_class(sent_right, list(left.rx_queue))
    for model in (left, right):
        assert model.stats["naks_sent"] > 0
        assert model.stats["rx_duplicate"] > 0
        assert model.stats["rx_nullified"] > 0


def test_every_nth_corruption_is_exact():
    left, right = make_pair(corrupt_out_every=50, corrupt_in_every=40)
    sent_left, sent_right = run_traffic(left, right, 400, 3, 100000)
    same_order_within_class(sent_left, list(right.rx_queue))
    same_order_within_class(sent_right, list(left.rx_queue))
    assert left.stats["tx_corrupted"] == left.tlps_sent // 50 == 8
    assert left.stats["naks_sent"] >= 1 and right.stats["naks_sent"] >= 1


def test_sequence_wraps_past_4096():
    left, right = make_pair(turnaround=40)
    for index in range(5000):
        left.send(mwr_tlp(0x2000 + 4 * (index % 64), index.to_bytes(4, "little")))
    assert connect_back_to_back(left, right, 60000, until=lambda: len(right.rx_queue) == 5000)
    assert [int.from_bytes(t[-4:], "little") for t in right.rx_queue] == list(range(5000))


def test_replay_timer_recovers_lost_ack():
    left, right = make_pair()
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    left.send(mwr_tlp(0x40, bytes(4)))
    # drop everything right sends for a while
    for _ in range(4000):
        beat = left.tick()
        if beat is not None:
            right.receive_beat(beat)
        right.tick()
    assert left.stats["replay_timeouts"] >= 1
    assert connect_back_to_back(left, right, 4000, until=lambda: not left.replay_buffer)
    assert len(right.rx_queue) == 1


def test_posted_throughput_with_turnaround():
    left, right = make_pair()
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    for index in range(3000):
        left.send(mwr_tlp(0x1_0000_0000 + 256 * index, bytes(256)))
    start = right.stats["rx_payload_bytes"]
    connect_back_to_back(left, right, 1000)
    middle = right.stats["rx_payload_bytes"]
    connect_back_to_back(left, right, 8000)
    rate = (right.stats["rx_payload_bytes"] - middle) / 8000
    assert middle > start
    # 70 DWs per 256-byte write at 59.1 B per cycle
    assert 50.0 <= rate <= 54.1


def test_over_advertisement_is_reported():
    left = LinkModel(LinkConfig(name="left", advertise={"P": (128, 2047), "NP": (127, 16), "CPL": (0, 0)}))
    right = LinkModel(LinkConfig(name="right"))
    left.link_up()
    right.link_up()
    with pytest.raises(LinkProtocolError, match="above 127/2047"):
        connect_back_to_back(left, right, 500)


def test_peer_exceeding_credits_is_reported():
    left = LinkModel(LinkConfig(name="left"))
    right = LinkModel(LinkConfig(name="right", advertise={"P": (4, 64), "NP": (4, 16), "CPL": (0, 0)}))
    left.link_up()
    right.link_up()
    right.auto_release = False
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    left.fc_limit["P"] = [100, 2000]     # left ignores what right granted
    for _ in range(8):
        left.send(mwr_tlp(0x80, bytes(64)))
    with pytest.raises(LinkProtocolError, match="exceeded P"):
        connect_back_to_back(left, right, 500)


def test_credits_gate_transmit():
    left = LinkModel(LinkConfig(name="left"))
    right = LinkModel(LinkConfig(name="right", advertise={"P": (4, 64), "NP": (2, 16), "CPL": (0, 0)}))
    left.link_up()
    right.link_up()
    right.auto_release = False
    for _ in range(10):
        left.send(mwr_tlp(0x80, bytes(64)))
    connect_back_to_back(left, right, 3000)
    assert len(right.rx_queue) == 4
    right.release("P", 4, 16)
    connect_back_to_back(left, right, 3000)
    assert len(right.rx_queue) == 8


def test_ignored_credits_overrun_the_peer():
    left = LinkModel(LinkConfig(name="left", ignore_peer_credits=True))
    right = LinkModel(LinkConfig(name="right", advertise={"P": (4, 64), "NP": (2, 16), "CPL": (0, 0)}))
    left.link_up()
    right.link_up()
    right.auto_release = False
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    for _ in range(6):
        left.send(mwr_tlp(0x80, bytes(4)))
    with pytest.raises(LinkProtocolError, match="exceeded P header"):
        connect_back_to_back(left, right, 500)
    assert len(right.rx_queue) == 4


def test_posted_passes_blocked_non_posted():
    left = LinkModel(LinkConfig(name="left"))
    right = LinkModel(LinkConfig(name="right", advertise={"P": (127, 2047), "NP": (1, 16), "CPL": (0, 0)}))
    left.link_up()
    right.link_up()
    right.auto_release = False
    left.send(mrd_tlp(0x100, 4, tag=1))
    left.send(mrd_tlp(0x100, 4, tag=2))
    left.send(mwr_tlp(0x200, bytes(4)))
    connect_back_to_back(left, right, 3000)
    assert [tlp_credits(t)[0] for t in right.rx_queue] == ["NP", "P"]


def test_link_down_resets_and_reports_lost():
    left, right = make_pair()
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    for _ in range(20):
        left.send(mwr_tlp(0x80, bytes(64)))
    connect_back_to_back(left, right, 3)
    lost = left.link_down()
    right.link_down()
    assert lost and left.next_transmit_seq == 0
    left.link_up()
    right.link_up()
    assert connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)


def test_packer_rate_is_paced():
    packer = Packer(59.1)
    beats = sum(packer.next_beat(lambda: None) is not None for _ in range(1000))
    assert beats == 0


def test_held_acks_let_the_peer_reach_its_limit():
    left, right = make_pair(turnaround=40)
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    right.config.hold_acks = True
    for index in range(2100):
        left.send(mwr_tlp(0x2000 + 4 * (index % 64), index.to_bytes(4, "little")))
    connect_back_to_back(left, right, 8000)
    assert len(left.replay_buffer) == 2047 == right.stats["rx_unacked_max"]
    right.config.hold_acks = False
    assert connect_back_to_back(left, right, 8000, until=lambda: len(right.rx_queue) == 2100)


def test_more_than_2047_unacknowledged_is_reported():
    left, right = make_pair(turnaround=40)
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    right.config.hold_acks = True
    left.send(mwr_tlp(0x40, bytes(4)))
    connect_back_to_back(left, right, 200)
    right.last_acknak_seq = (right.last_acknak_seq - 2047) % 4096
    left.send(mwr_tlp(0x40, bytes(4)))
    with pytest.raises(LinkProtocolError, match="unacknowledged"):
        connect_back_to_back(left, right, 200)


def test_nak_turnaround_and_rejected_second_tlp_of_a_beat():
    left, right = make_pair(nak_turnaround=5)
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    right.rx_log = []
    rejected = []

    def reject(seq, tlp, slot, count):
        if count == 2 and slot == 1 and not rejected:
            rejected.append(seq)
            return True
        return False

    right.reject_in = reject
    for index in range(60):
        left.send(mwr_tlp(0x2000 + 4 * index, index.to_bytes(4, "little")))
    assert connect_back_to_back(left, right, 6000, until=lambda: len(right.rx_queue) == 60)
    assert rejected and right.stats["naks_sent"] == 1
    assert [int.from_bytes(t[-4:], "little") for t in right.rx_queue] == list(range(60))
    nak_cycle = next(cycle for cycle, kind, _ in right.acknak_log if kind == NAK)
    bad_cycle = next(cycle for cycle, _, verdict in right.rx_log if verdict == "rejected")
    assert nak_cycle - bad_cycle == 5


def test_beat_corruptor_hits_the_chosen_slot():
    left, right = make_pair()
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    right.rx_log = []
    hits = []

    def corrupt(beat):
        tlps = [p for p in beat.ended if p.info and p.info[0] == "tlp" and not p.info[2]]
        if hits or len(tlps) != 2:
            return []
        hits.append(tlps[1].info[1])
        return [beat.ended.index(tlps[1])]

    left.beat_corruptor = corrupt
    left.packer.place.extend([0, None])
    for index in range(3):
        left.send(mwr_tlp(0x2000 + 4 * index, index.to_bytes(4, "little")))
    assert connect_back_to_back(left, right, 4000, until=lambda: len(right.rx_queue) == 3 and not left.replay_buffer)
    assert [verdict for _, seq, verdict in right.rx_log if seq == hits[0]][0] == "bad"
    assert left.stats["naks_received"] == 1


def test_empty_cycle_inside_a_packet_is_reported():
    left, right = make_pair()
    connect_back_to_back(left, right, 2000, until=lambda: left.active and right.active)
    left.send(mwr_tlp(0x2000, bytes(256)))
    opened = False
    for _ in range(200):
        beat = left.tick()
        if beat is None:
            continue
        right.receive_beat(beat)
        if right.unpacker.current is not None and not right.unpacker.current_dllp:
            opened = True
            break
    assert opened, "no beat left a TLP open"
    with pytest.raises(LinkProtocolError, match="empty inside a packet"):
        right.receive_idle()
