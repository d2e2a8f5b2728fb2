from cocotb import simulator

# group ports of the register file and TCAM collars
TWO_PORT_OUTPUTS = ("o_mem_rd", "o_mem_rd_addr", "o_mem_plane", "o_mem_search")
SEARCH_INPUTS = ("i_mem_hit", "i_mem_multi_hit", "i_mem_hit_index")


def reader(handle):
    """A function returning the port's value as an int.

    The value property builds a LogicArray on every read, which costs 10 to 30 times as much as
    the raw GPI read used here. The simulator is two-state, so the bit string holds only 0 and 1.
    """
    raw = handle._handle
    width = len(handle)
    if width < 32:
        return raw.get_signal_val_long
    return lambda: int(raw.get_signal_val_binstr(), 2)


def has_ports(dut, names):
    """Whether the design has every port named, as a netlist from an older release may not."""
    return all(hasattr(dut, name) for name in names)


def sim_steps():
    high, low = simulator.get_sim_time()
    return high << 32 | low
