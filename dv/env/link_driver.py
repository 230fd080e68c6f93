import random

from cocotb.triggers import RisingEdge

from env.ltssm import LtssmDriver, signal_bit
from env.packets import Beat, LinkProtocolError

DW_INDEX_BITS = 4


class LinkDriver:
    """Connects a LinkModel and the LTSSM model to the link pins of lrc_tb_top."""

    def __init__(self, dut, model, ltssm_delays=None, ready_rate=59.1, ready_stall=0.0, seed=5):
        self.dut = dut
        self.model = model
        self.ltssm = LtssmDriver(dut, model, ltssm_delays) if ltssm_delays else LtssmDriver(dut, model)
        self.ready_rate = ready_rate
        self.ready_stall = ready_stall
        self.rng = random.Random(seed)
        self.tokens = 0.0
        self.ready = 0
        self.cycle = 0
        self.beat_cycles = []           # cycle of every accepted transmit beat
        self.errors = []
        self.tx_beats = 0
        self.dropped_beats = 0
        self.unknown_valid = 0
        self.hold_ready_low = False
        self.tap = None                 # called with (cycle, beat) for every transmit beat
        self.rx_ends = []               # (cycle sampled by the root port, packet info)
        self.log_rx_ends = False
        self._idle_rx()
        dut.link_tx_ready.value = 0

    def _idle_rx(self):
        dut = self.dut
        dut.link_rx_valid.value = 0
        dut.link_rx_data.value = 0
        for name in ("start", "start_dw", "start_dllp", "stop", "stop_dw", "stop_bad", "stop_rx_err"):
            getattr(dut, f"link_rx_{name}").value = 0

    def _read_tx_beat(self):
        dut = self.dut
        beat = Beat()
        data = int(dut.link_tx_data.value)
        beat.data = [(data >> (32 * k)) & 0xFFFFFFFF for k in range(16)]
        for name in ("start", "start_dllp", "stop", "stop_bad"):
            value = int(getattr(dut, f"link_tx_{name}").value)
            setattr(beat, name, [value & 1, (value >> 1) & 1])
        beat.start_dw = Beat.unpacked(int(dut.link_tx_start_dw.value), DW_INDEX_BITS)
        beat.stop_dw = Beat.unpacked(int(dut.link_tx_stop_dw.value), DW_INDEX_BITS)
        return beat

    def _drive_rx(self, beat):
        dut = self.dut
        if beat is None:
            dut.link_rx_valid.value = 0
            return
        dut.link_rx_valid.value = 1
        dut.link_rx_data.value = beat.data_int()
        dut.link_rx_start.value = Beat.packed(beat.start, 1)
        dut.link_rx_start_dw.value = Beat.packed(beat.start_dw, DW_INDEX_BITS)
        dut.link_rx_start_dllp.value = Beat.packed(beat.start_dllp, 1)
        dut.link_rx_stop.value = Beat.packed(beat.stop, 1)
        dut.link_rx_stop_dw.value = Beat.packed(beat.stop_dw, DW_INDEX_BITS)
        dut.link_rx_stop_bad.value = Beat.packed(beat.stop_bad, 1)
        dut.link_rx_stop_rx_err.value = Beat.packed(beat.stop_rx_err, 1)

    def first_beat_cycle(self):
        """Cycle of the first beat of the packet being delivered now."""
        packet = self.model.last_rx_packet
        return self.beat_cycles[packet.info] if packet is not None else self.cycle

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # transmit beat from the root port
            valid = signal_bit(dut.link_tx_valid, default=None)
            if valid is None:
                self.unknown_valid += 1
            elif valid and self.ready:
                beat = self._read_tx_beat()
                self.beat_cycles.append(self.cycle)
                self.tx_beats += 1
                if self.tap:
                    self.tap(self.cycle, beat)

                # A beat sent while the link is down never reaches the device.
                if self.ltssm.core.link_up:
                    # a drain for containment cuts the packet being sent, and
                    # the next packet may follow while the link is still up
                    self.model.unpacker.cut_allowed = bool(signal_bit(dut.link_disable_req))
                    try:
                        self.model.receive_beat(beat)
                    except LinkProtocolError as error:
                        self.errors.append((self.cycle, str(error)))
                        raise
                else:
                    self.dropped_beats += 1
            elif valid == 0 and self.ready and self.ltssm.core.link_up \
                    and not signal_bit(dut.link_disable_req):
                # a drain for containment cuts the packet being sent
                try:
                    self.model.receive_idle()
                except LinkProtocolError as error:
                    self.errors.append((self.cycle, str(error)))
                    raise
            if valid:
                self.tokens -= 64 if self.ready else 0

            # link state, then the receive beat
            self.ltssm.step()
            beat = self.model.tick()
            self._drive_rx(beat)
            if beat is not None and self.log_rx_ends:
                for packet in beat.ended:
                    self.rx_ends.append((self.cycle + 1, packet.info))

            # physical layer pacing of transmit
            self.tokens = min(self.tokens + self.ready_rate, 128.0)
            ready = self.tokens >= 64 and not self.hold_ready_low
            if ready and self.ready_stall and self.rng.random() < self.ready_stall:
                ready = False
            self.ready = int(ready)
            dut.link_tx_ready.value = self.ready
