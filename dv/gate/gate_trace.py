import logging

import cocotb
from cocotb.triggers import RisingEdge

WATCHED = ("rx_tready", "tx_tvalid", "np_grant")
HEARTBEAT = 2_000


def describe(tlp):
    if tlp is None:
        return "unknown TLP"
    try:
        return tlp.summary()
    except Exception:  # a TLP the summary cannot print is still traced
        return repr(tlp)


class PortTrace:
    """Log lines with the cycle of every TLP taken on RX and sent on TX, every grant and every unknown
    control output, to compare a netlist run with the RTL run line by line."""

    def __init__(self, env):
        self.env = env
        self.log = logging.getLogger("cocotb.tb.trace")
        self.seen = {side.name: (0, 0) for side in env.sides}
        self.unknown = {}
        self.errors_seen = 0
        self.grant_run = {side.name: None for side in env.sides}  # first cycle of the current run of grants
        cocotb.start_soon(self.run())

    def phase(self, text):
        self.log.info("cycle %d: %s", self.env.cycle, text)

    async def run(self):
        edge = RisingEdge(self.env.dut.i_clk)
        dut = self.env.dut
        while True:
            await edge
            cycle = self.env.cycle
            if self.env.in_reset:
                continue
            if cycle % HEARTBEAT == 0:
                self.log.info("cycle %d: still running, outstanding %s", cycle, self.env.scoreboard.outstanding()[:2])
            errors = self.env.scoreboard.errors
            for text in errors[self.errors_seen:]:
                self.log.info("cycle %d: scoreboard error: %s", cycle, text)
            self.errors_seen = len(errors)
            for side in self.env.sides:
                ctrl = side.ctrl
                prefix = side.name.lower()
                values = {name: getattr(dut, f"o_{prefix}_{name}").value.binstr for name in WATCHED}
                for name, value in values.items():
                    key = (side.name, name)
                    if value not in ("0", "1") and key not in self.unknown:
                        self.unknown[key] = cycle
                        self.log.info("cycle %d: side %s %s is %s", cycle, side.name, name, value)
                    elif value in ("0", "1") and key in self.unknown:
                        self.log.info("cycle %d: side %s %s known again (%s)", cycle, side.name, name, value)
                        del self.unknown[key]
                granted = values["np_grant"] == "1"
                start = self.grant_run[side.name]
                if granted and start is None:
                    self.grant_run[side.name] = cycle
                elif not granted and start is not None:
                    self.log.info("cycle %d: side %s grants in cycles %d to %d", cycle, side.name, start, cycle - 1)
                    self.grant_run[side.name] = None
                rx_seen, tx_seen = self.seen[side.name]
                for taken, tlp in ctrl.rx_log[rx_seen:]:
                    self.log.info("cycle %d: RX %s took %s", taken, side.name, describe(tlp))
                for sent, tlp in ctrl.tx_log[tx_seen:]:
                    self.log.info("cycle %d: TX %s sent %s", sent, side.name, describe(tlp))
                self.seen[side.name] = (len(ctrl.rx_log), len(ctrl.tx_log))
