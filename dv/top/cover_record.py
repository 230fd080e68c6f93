from pathlib import Path

import cocotb

DATA_PLUSARG = "verilator+coverage+file+"


class CoverRecord:
    """Cover points that only the testbench sees, written beside the coverage data of the run.

    Nothing is written when the run collects no coverage. Each hit is one line
    of the cover point's name and the cycle it was seen in.
    """

    def __init__(self, tb):
        self.tb = tb
        self.path = None
        for name in cocotb.plusargs:
            if name.startswith(DATA_PLUSARG):
                self.path = Path(name[len(DATA_PLUSARG):]).with_suffix(".cover")

        # Every run starts an empty record, so that none is left from an earlier run
        if self.path is not None:
            self.path.parent.mkdir(parents=True, exist_ok=True)
            self.path.write_text("")
            tb.log.info("cover records in %s", self.path)

    def hit(self, name, cycle=None):
        if self.path is None:
            return
        cycle = self.tb.cycle if cycle is None else cycle
        self.tb.log.info("COVER %s at cycle %d", name, cycle)
        with open(self.path, "a") as record:
            record.write(f"{name}\t{cycle}\n")
