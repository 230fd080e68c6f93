import random

import cocotb

from dl_rx_bench import Bench, place
from dl_rx_model import (ACK, BAD, DUPLICATE, ERR_BAD_TLP, ERR_RECEIVER, GOOD, INACTIVE, NAK,
                         NULLIFIED, UPDATEFC, dllp_body_acknak, dllp_body_fc, dllp_packet,
                         empty_beat, pack, tlp_body, tlp_packet)


def tlp(rng, seq, dws=3, **kwargs):
    return tlp_packet(seq % 4096, tlp_body(rng, dws), **kwargs)


@cocotb.test()
async def two_tlps_share_a_beat(dut):
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    await bench.bring_up()

    beat = empty_beat()
    place(beat, tlp(rng, 0, 3), 1, 0)
    place(beat, tlp(rng, 1, 6), 6, 1)
    bench.send_beats([beat])
    await bench.drain_queue(30)
    assert bench.kinds() == [GOOD, GOOD]
    assert bench.verdicts[0][0] == bench.sent[-1] + 4, "verdict latency is four cycles"
    assert bench.requests[-1][1:] == (0, 1)
    assert bench.requests[-1][0] == bench.verdicts[0][0] + 21, "default Ack latency is 21 cycles"


@cocotb.test()
async def lcrc_error_on_second_of_two(dut):
    rng = random.Random(12)
    bench = Bench(dut)
    await bench.start()
    await bench.bring_up()

    beat = empty_beat()
    place(beat, tlp(rng, 0, 4), 0, 0)
    place(beat, tlp(rng, 1, 4, corrupt=True), 6, 1)
    bench.send_beats([beat])
    await bench.drain_queue(4)
    assert bench.kinds() == [GOOD, BAD]
    assert bench.requests[0][1:] == (1, 0), "NAK of sequence 0 expected"
    assert any(bits >> ERR_BAD_TLP & 1 for _, bits in bench.errors)

    bench.send([tlp(rng, 1, 4), tlp(rng, 2, 4)])
    await bench.drain_queue(30)
    assert bench.kinds() == [GOOD, BAD, GOOD, GOOD]
    assert bench.requests[-1][1:] == (0, 2)

    # largest TLP: 4-DW header and 1024 DWs of payload, good and corrupted
    bench.send([tlp(rng, 3, 1028), tlp(rng, 4, 1028, corrupt=True), tlp(rng, 4, 3)])
    await bench.drain_queue(30)
    assert bench.kinds()[4:] == [GOOD, BAD, GOOD]


@cocotb.test()
async def three_packets_touch_a_beat(dut):
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    await bench.bring_up()

    # TLP continuing into beat 2, a TLP inside it and a TLP leaving it
    long_tlp = tlp(rng, 0, 16)        # 18 DWs
    middle = tlp(rng, 1, 4)
    leaving = tlp(rng, 2, 8)
    first, second, third = empty_beat(), empty_beat(), empty_beat()
    place(first, long_tlp, 2, 0, last=False, part=(0, 14))
    place(second, long_tlp, 0, 0, first=False, stop_slot=0, part=(14, 18))
    place(second, middle, 4, 0, stop_slot=1)
    place(second, leaving, 10, 1, last=False, part=(0, 6))
    place(third, leaving, 0, 0, first=False, part=(6, 10))
    bench.send_beats([first, second, third])
    await bench.drain_queue(4)

    # DLLP continuing into the beat, then a TLP and a DLLP
    dllp = dllp_packet(dllp_body_acknak(ACK, 5))
    short = tlp(rng, 3, 3)
    last_dllp = dllp_packet(dllp_body_fc(UPDATEFC["P"], 10, 100))
    lead = tlp(rng, 3 + 1, 8)
    fourth, fifth = empty_beat(), empty_beat()
    place(fourth, lead, 5, 0)
    place(fourth, dllp, 15, 1, last=False, part=(0, 1))
    place(fifth, dllp, 0, 0, first=False, stop_slot=0, part=(1, 2))
    place(fifth, short, 1, 0, stop_slot=1)
    place(fifth, last_dllp, 6, 1, last=False, part=(0, 2))
    fifth["start"][1] = 1
    bench.send_beats([fourth, fifth])
    await bench.drain_queue(30)
    assert bench.kinds()[:3] == [GOOD, GOOD, GOOD]
    assert bench.kinds()[3:] == [BAD, GOOD], "TLP 4 ahead of 3 is bad, then 3 is good"


@cocotb.test()
async def duplicates_are_acknowledged(dut):
    rng = random.Random(14)
    bench = Bench(dut, ack_limit=200)
    await bench.start()
    await bench.bring_up()

    bench.send([tlp(rng, seq, 5) for seq in range(5)])
    await bench.drain_queue()
    assert bench.requests == []
    bench.send([tlp(rng, 2, 5), tlp(rng, 3, 5)])
    await bench.drain_queue()
    assert bench.kinds() == [GOOD] * 5 + [DUPLICATE] * 2
    assert [request[1:] for request in bench.requests] == [(0, 4)]
    bench.send([tlp(rng, 5, 5)])
    await bench.drain_queue()
    assert bench.kinds()[-1] == GOOD

    # the oldest number still inside the duplicate window
    bench.send([tlp(rng, 6 - 2048, 5), tlp(rng, 6 - 2049, 5)])
    await bench.drain_queue()
    assert bench.kinds()[-2:] == [DUPLICATE, BAD]


@cocotb.test()
async def out_of_sequence_naks_once(dut):
    rng = random.Random(15)
    bench = Bench(dut, ack_limit=4)
    await bench.start()
    await bench.bring_up()

    bench.send([tlp(rng, 0), tlp(rng, 1)])
    await bench.drain_queue(10)
    bench.send([tlp(rng, 3), tlp(rng, 4), 20, tlp(rng, 5), tlp(rng, 1)])
    await bench.drain_queue(10)
    assert bench.kinds() == [GOOD, GOOD, BAD, BAD, BAD, DUPLICATE]
    naks = [request for request in bench.requests if request[1]]
    assert [request[1:] for request in naks] == [(1, 1)], "one NAK while NAK_SCHEDULED is set"
    assert bench.requests[-1][1] == 1, "no ACK for a duplicate while a NAK is scheduled"

    bench.send([tlp(rng, seq) for seq in range(2, 6)] + [tlp(rng, 7)])
    await bench.drain_queue(10)
    assert bench.kinds()[6:] == [GOOD] * 4 + [BAD]
    naks = [request for request in bench.requests if request[1]]
    assert naks[-1][1:] == (1, 5), "a good TLP clears NAK_SCHEDULED"


@cocotb.test()
async def nullified_and_end_bad(dut):
    rng = random.Random(16)
    bench = Bench(dut, ack_limit=6)
    await bench.start()
    await bench.bring_up()

    bench.send([tlp(rng, 0), tlp(rng, 1, nullify=True), tlp(rng, 1), 8])
    await bench.drain_queue(12)
    assert bench.kinds() == [GOOD, NULLIFIED, GOOD]
    assert not any(request[1] for request in bench.requests)
    assert not bench.errors

    # end-bad marker on a TLP whose LCRC is not inverted
    bench.send([tlp(rng, 2, bad=True)])
    await bench.drain_queue(12)
    assert bench.kinds()[-1] == BAD
    assert bench.requests[-1][1:] == (1, 1)
    assert bench.errors[-1][1] == 1 << ERR_BAD_TLP


@cocotb.test()
async def receiver_error_and_framing(dut):
    rng = random.Random(17)
    bench = Bench(dut, ack_limit=6)
    await bench.start()
    await bench.bring_up()

    bench.send([tlp(rng, 0, err=True)])
    await bench.drain_queue(4)
    assert bench.kinds() == [BAD]
    assert bench.requests[-1][1:] == (1, 4095)
    assert bench.errors[-1][1] == 1 << ERR_RECEIVER

    bench.send([tlp(rng, 0), dllp_packet(dllp_body_acknak(ACK, 0), err=True)])
    await bench.drain_queue(12)
    assert bench.kinds()[-1] == GOOD
    assert bench.errors[-1][1] == 1 << ERR_RECEIVER
    assert bench.received == []

    # framing Length that disagrees with the markers, and a Length below five
    bench.send([tlp(rng, 1, 4, length=7), 5, tlp(rng, 1, 4, length=5)])
    await bench.drain_queue(4)
    short = tlp_packet(1, b"", length=2)
    bench.send([short, tlp(rng, 1, 4)])
    await bench.drain_queue(12)
    assert bench.kinds()[-4:] == [BAD, BAD, BAD, GOOD]
    assert all(bits == 1 << ERR_RECEIVER for _, bits in bench.errors[-3:])


@cocotb.test()
async def sequence_wraps_at_4096(dut):
    rng = random.Random(18)
    bench = Bench(dut, ack_limit=32)
    await bench.start()
    await bench.bring_up()

    count = 4100
    bench.send([tlp(rng, seq, 3) for seq in range(count)])
    await bench.drain_queue(40)
    assert bench.kinds() == [GOOD] * count
    assert bench.requests[-1][1:] == (0, (count - 1) % 4096)

    # across the wrap: 4095 is a duplicate, 4 ahead of NEXT_RCV_SEQ is bad
    bench.send([tlp(rng, 4095, 3), tlp(rng, count + 1, 3), tlp(rng, count, 3)])
    await bench.drain_queue(40)
    assert bench.kinds()[count:] == [DUPLICATE, BAD, GOOD]


@cocotb.test()
async def ack_coalescing_under_the_timer(dut):
    rng = random.Random(19)
    limit = 10
    bench = Bench(dut, ack_limit=limit)
    await bench.start()
    await bench.bring_up()

    count = 60
    bench.send([tlp(rng, seq, rng.randrange(3, 20)) for seq in range(count)])
    await bench.drain_queue(limit + 8)
    assert bench.kinds() == [GOOD] * count
    acks = [request for request in bench.requests if not request[1]]
    assert 1 < len(acks) < count // 4, f"{len(acks)} ACKs for {count} TLPs"
    assert acks[-1][2] == count - 1
    for earlier, later in zip(acks, acks[1:]):
        assert later[0] - earlier[0] >= limit
    first_verdict = bench.verdicts[0][0]
    assert acks[0][0] == first_verdict + limit


@cocotb.test()
async def drain_and_link_reset(dut):
    rng = random.Random(20)
    bench = Bench(dut, ack_limit=6)
    await bench.start()
    await bench.bring_up()

    bench.send([tlp(rng, seq, 6) for seq in range(6)])
    await bench.run(3)
    bench.ctrl.drain = True
    await bench.drain_queue(10)
    verdicts_before = len(bench.verdicts)
    bench.send([tlp(rng, seq, 6) for seq in range(6, 10)])
    await bench.drain_queue(10)
    assert len(bench.verdicts) == verdicts_before, "no packet is delivered while draining"
    assert not bench.requests or bench.requests[-1][0] < bench.cycle - 15

    bench.ctrl.link_up = False
    await bench.run(4)
    bench.ctrl.link_reset = True
    await bench.run(1)
    bench.ctrl.link_reset = False
    bench.ctrl.drain = False
    await bench.run(4)
    assert bench.states[-1][1] == INACTIVE
    await bench.bring_up()
    bench.send([tlp(rng, 0, 6)])
    await bench.drain_queue(12)
    assert bench.kinds()[-1] == GOOD, "NEXT_RCV_SEQ starts again from zero"


@cocotb.test()
async def link_down_in_mid_traffic(dut):
    rng = random.Random(22)
    bench = Bench(dut, ack_limit=3)
    await bench.start()
    await bench.bring_up()

    bench.send([tlp(rng, seq, rng.randrange(3, 12)) for seq in range(12)])
    await bench.run(7)
    bench.queue.clear()
    bench.ctrl.link_up = False
    await bench.run(8)
    assert bench.states[-1][1] == INACTIVE
    late = [cycle for cycle, _, _ in bench.requests if cycle > bench.cycle - 7]
    assert not late, "no ACK/NAK request after link down"
    await bench.bring_up()
    bench.send([tlp(rng, 0, 3)])
    await bench.drain_queue(8)
    assert bench.kinds()[-1] == GOOD


def open_after(beats):
    """True when a packet is still open after the last of these beats."""
    open_packet = False
    for beat in beats:
        events = [(beat["start_dw"][s], True) for s in range(2) if beat["start"][s]]
        events += [(beat["stop_dw"][s], False) for s in range(2) if beat["stop"][s]]
        for _, starts in sorted(events):
            open_packet = starts
    return open_packet


@cocotb.test()
async def link_down_in_mid_tlp(dut):
    rng = random.Random(23)
    bench = Bench(dut, ack_limit=4)
    await bench.start()

    # TLPs of 22 link DWs each open a lane in turn, so these cuts leave TLPs
    # 2, 3 and 3 open on each of the three lanes
    for kept, with_beat in ((3, False), (5, True), (5, False)):
        await bench.bring_up()
        beats = pack([tlp(rng, seq, 20) for seq in range(8)])[:kept]
        assert open_after(beats)
        bench.send_beats(beats[:-1] if with_beat else beats)
        await bench.drain_queue(0)
        if with_beat:
            bench.send_beats(beats[-1:])
        bench.ctrl.link_up = False
        await bench.run(8)
        assert bench.states[-1][1] == INACTIVE

    await bench.bring_up()
    verdicts_before = len(bench.verdicts)
    bench.send([tlp(rng, seq, size) for seq, size in enumerate([20, 3, 30, 14, 20, 7, 40, 20, 3])])
    await bench.drain_queue(12)
    assert bench.kinds()[verdicts_before:] == [GOOD] * 9


@cocotb.test()
async def reset_in_mid_traffic(dut):
    rng = random.Random(21)
    bench = Bench(dut, ack_limit=5)
    await bench.start()
    await bench.bring_up()

    bench.send([tlp(rng, seq, 9) for seq in range(8)])
    await bench.run(4)
    # the link goes down with the reset, as the disable request follows it
    bench.ctrl.link_up = False
    await bench.reset()
    # a beat in the first cycle after reset is dropped in DL_INACTIVE
    verdicts_before = len(bench.verdicts)
    bench.send([tlp(rng, 0, 3)])
    await bench.drain_queue(6)
    assert len(bench.verdicts) == verdicts_before
    await bench.bring_up()
    bench.send([tlp(rng, 0, 3), tlp(rng, 1, 3)])
    await bench.drain_queue(12)
    assert bench.kinds()[-2:] == [GOOD, GOOD]


async def random_traffic(dut, seed, cycles=3000):
    rng = random.Random(seed)
    bench = Bench(dut, ack_limit=rng.choice([0, 3, 17]))
    await bench.start()
    await bench.bring_up()

    # a transmitter that replays from its first lost TLP after a few more
    next_seq = 0
    replay_from = None
    items = []
    while len(items) < cycles // 3:
        roll = rng.random()
        if roll < 0.55:
            corrupt = rng.random() < 0.04
            err = rng.random() < 0.02
            items.append(tlp(rng, next_seq, rng.choice([3, 4, 5, 8, 14, 30, 66]), corrupt=corrupt,
                             err=err))
            if (corrupt or err) and replay_from is None:
                replay_from = next_seq
            next_seq += 1
            if replay_from is not None and rng.random() < 0.3:
                next_seq, replay_from = replay_from, None
        elif roll < 0.60 and next_seq:
            for seq in range(max(0, next_seq - rng.randrange(1, 6)), next_seq):
                items.append(tlp(rng, seq, 3))
        elif roll < 0.64:
            items.append(tlp(rng, next_seq, 4, nullify=True))
        elif roll < 0.80:
            body = rng.choice([dllp_body_acknak(ACK, rng.randrange(4096)),
                               dllp_body_acknak(NAK, rng.randrange(4096)),
                               dllp_body_fc(UPDATEFC[rng.choice(["P", "NP", "CPL"])],
                                            rng.randrange(256), rng.randrange(4096))])
            items.append(dllp_packet(body, corrupt=rng.random() < 0.05))
        else:
            items.append(rng.randrange(1, 12))
    bench.send(items, idle=0.1, rng=rng, fill=lambda k: rng.randrange(1 << 32))
    await bench.drain_queue(40)
    kinds = bench.kinds()
    for kind in (GOOD, BAD, DUPLICATE, NULLIFIED):
        assert kind in kinds, f"verdict {kind} never seen"
    assert len(kinds) == len(bench.model_tlps)
    assert bench.received, "no ACK/NAK passed to the transmitter"


@cocotb.test()
async def random_traffic_seed_1(dut):
    await random_traffic(dut, 101)


@cocotb.test()
async def random_traffic_seed_2(dut):
    await random_traffic(dut, 202)


@cocotb.test()
async def random_traffic_seed_3(dut):
    await random_traffic(dut, 303)
