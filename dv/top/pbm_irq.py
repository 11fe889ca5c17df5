"""irq_o recorder for the top-level tests."""

import cocotb
from cocotb.triggers import RisingEdge


class Irq:
    """irq_o in every cycle; the value read after an edge belongs to the cycle that the edge ends."""

    def __init__(self, env):
        self.env = env
        self.levels = {}
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            self.levels[self.env.sim_cycle() - 1] = int(dut.irq.value)

    def high_cycles(self, first, last):
        return [cycle for cycle in range(first, last + 1) if self.levels.get(cycle)]

    async def check(self, what, access, before, after):
        """irq_o is `before` up to access + 1 and `after` from access + 2 on."""
        await self.env.wait_cycles(4)
        seen = [self.levels.get(access + step) for step in range(4)]
        want = [before, before, after, after]
        if seen != want:
            self.env.problem(self.env.cycle, None,
                             f"{what}: irq_o {want} in cycles {access} to {access + 3}", f"{seen}")
