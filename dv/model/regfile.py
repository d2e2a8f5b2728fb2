from . import records as rec
from .march import CollarError, Fault, Macro, coupling_idempotent, coupling_inversion

# fault kinds of one port only
READ_DECODER_OTHER = "read_decoder_other"
READ_DECODER_BOTH = "read_decoder_both"
WRITE_DECODER_OTHER = "write_decoder_other"
WRITE_DECODER_BOTH = "write_decoder_both"
PORT_INTERACTION = "port_interaction"


def read_decoder_other(address, other):
    """The read port reaches the word of other instead of address."""
    return Fault(READ_DECODER_OTHER, address=address, other=other)


def read_decoder_both(address, other):
    """The read port reaches both words and returns their AND."""
    return Fault(READ_DECODER_BOTH, address=address, other=other)


def write_decoder_other(address, other):
    """The write port writes the word of other instead of address."""
    return Fault(WRITE_DECODER_OTHER, address=address, other=other)


def write_decoder_both(address, other):
    """A write of address also writes the word of other."""
    return Fault(WRITE_DECODER_BOTH, address=address, other=other)


def up_coupling(word, bit, rising=True, inversion=True, value=1):
    """A transition of bit in word disturbs the same bit of word + 1."""
    if inversion:
        return coupling_inversion((word, bit), (word + 1, bit), rising)
    return coupling_idempotent((word, bit), (word + 1, bit), rising, value)


def port_interaction(writer, reader, bit):
    """A write of writer inverts bit of a read of reader issued in the same cycle."""
    return Fault(PORT_INTERACTION, cell=(reader, bit), address=writer, other=reader, bit=bit)


def row_neighbour(address, column_bits):
    """The next word in the same row, None at the last column."""
    if (address + 1) & ((1 << column_bits) - 1) == 0:
        return None
    return address + 1


def column_neighbour(address, column_bits, words):
    """The word of the next row in the same column, None in the last row."""
    below = address + (1 << column_bits)
    return below if below < words else None


class RegisterFile(Macro):
    """Two-port register file: a write port and a read port that can work in the same cycle.

    It has the SRAM model's faults, which act on both ports, decoder faults of each port alone
    and the port interaction fault. It has no spares, so a repair word is kept but never used."""

    def _index(self):
        super()._index()
        self.read_decoder = {}
        self.write_decoder = {}
        self.interactions = {}
        for fault in self.faults:
            if fault.kind == READ_DECODER_OTHER:
                self.read_decoder[fault.address] = [fault.other]
            elif fault.kind == READ_DECODER_BOTH:
                self.read_decoder[fault.address] = [fault.address, fault.other]
            elif fault.kind == WRITE_DECODER_OTHER:
                self.write_decoder[fault.address] = [fault.other]
            elif fault.kind == WRITE_DECODER_BOTH:
                self.write_decoder[fault.address] = [fault.address, fault.other]
            elif fault.kind == PORT_INTERACTION:
                key = (fault.address, fault.other)
                self.interactions[key] = self.interactions.get(key, 0) ^ (1 << fault.bit)

    def write(self, address, data):
        data &= self.mask
        targets = self.write_decoder.get(address) or self.decoder.get(address, (address,))
        for target in targets:
            self._store(target, data)

    def read(self, address):
        targets = self.read_decoder.get(address) or self.decoder.get(address, (address,))
        data = self.mask
        for target in targets:
            data &= self.main[target]
        return data

    def access(self, write=None, read=None, search=None, plane=rec.PLANE_DATA):
        """One cycle: a write (address, data) on the write port and a read on the read port.
        The read returns the contents before the write."""
        if search is not None or plane:
            raise CollarError("search or plane select on a register file")
        data = None
        if read is not None:
            if write is not None and write[0] == read:
                raise CollarError(f"read and write of register file word {read:#x} in one cycle")
            data = self.read(read)
            if write is not None:
                data ^= self.interactions.get((write[0], read), 0)
        if write is not None:
            self.write(*write)
        return data

