from model import records as rec

from .memory import MemoryBank


class NarrowMemoryBank(MemoryBank):
    """Memory groups of a build whose o_mem_addr lanes are narrower than the package width.

    The packed address port is spread out to lanes of the package width, so the models of the
    default build serve it unchanged."""

    def __init__(self, bench, address_width):
        super().__init__(bench)
        mask = (1 << address_width) - 1

        def spread(narrow_port):
            def port():
                packed = narrow_port()
                return sum(
                    ((packed >> (address_width * group)) & mask) << (rec.MEM_ADDR_WIDTH * group)
                    for group in range(rec.NUM_GROUPS)
                )
            return port

        self.address_port = spread(self.address_port)
        if self.two_port:
            self.rd_address_port = spread(self.rd_address_port)
        width = len(bench.dut.o_mem_addr)
        if width != address_width * rec.NUM_GROUPS:
            raise ValueError(f"o_mem_addr has {width} bits, a build of {address_width}-bit lanes has "
                             f"{address_width * rec.NUM_GROUPS}")


def narrow_bench(bench, address_width):
    """Swap the memory models of a freshly made bench for those of a narrow build. Called before
    power_on."""
    bench.memory = NarrowMemoryBank(bench, address_width)
    return bench
