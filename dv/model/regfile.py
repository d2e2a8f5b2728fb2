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


def check_placement(fault, words, width):
    """Raises for a fault placed off the macro. A negative address would otherwise reach a word
    from the top of the array, and a victim past the end fail only when its aggressor flips."""
    addresses = [fault.address, fault.other]
    cells = [fault.cell, fault.aggressor]
    addresses += [cell[0] for cell in cells if cell is not None]
    bits = [fault.bit] + [cell[1] for cell in cells if cell is not None]
    if any(address is not None and not 0 <= address < words for address in addresses) or \
            any(bit is not None and not 0 <= bit < width for bit in bits):
        raise ValueError(f"fault {fault} outside a macro of {words} words of {width} bits")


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

    OWN_FAULTS = (READ_DECODER_OTHER, READ_DECODER_BOTH, WRITE_DECODER_OTHER, WRITE_DECODER_BOTH, PORT_INTERACTION)

    def _index(self):
        for fault in self.faults:
            check_placement(fault, self.words, self.width)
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



def fault_catalogue(address_bits, column_bits, width=rec.MEM_DATA_WIDTH):
    """One or more faults of every class of the register file model, by class name, placed in
    the middle of a macro of at least four words with a row of at least two columns."""
    from .march import coupling_idempotent, coupling_inversion, decoder_both, decoder_other, stuck_at, transition

    if address_bits < 2:
        raise ValueError("the catalogue needs a file of at least four words")
    words = 1 << address_bits
    columns = 1 << column_bits
    word = words // 2 + (1 if 2 < columns < words else 0)
    far = words - 2 if word < words - 2 else 0
    bit = min(width - 1, 3)
    other_bit = min(width - 1, 1)
    catalogue = {
        "stuck-at 0": [stuck_at(word, bit, 0)],
        "stuck-at 1": [stuck_at(word, bit, 1)],
        "transition up": [transition(word, bit, True)],
        "transition down": [transition(word, bit, False)],
        "coupling inversion": [coupling_inversion((far, other_bit), (word, bit), rising)
                               for rising in (True, False)],
        "coupling idempotent": [coupling_idempotent((word, bit), (far, other_bit), rising, value)
                                for rising in (True, False) for value in (0, 1)],
        "decoder other": [decoder_other(word, far)],
        "decoder both": [decoder_both(word, far)],
        "read decoder other": [read_decoder_other(word, far), read_decoder_other(far, word)],
        "read decoder both": [read_decoder_both(word, far), read_decoder_both(far, word)],
        "write decoder other": [write_decoder_other(word, far), write_decoder_other(far, word)],
        "write decoder both": [write_decoder_both(word, far), write_decoder_both(far, word)],
        "write decoder neighbour": [write_decoder_both(word, word + 1), write_decoder_both(word, word - 1)],
        "up-coupling inversion": [up_coupling(word, bit, rising) for rising in (True, False)],
        "up-coupling idempotent": [up_coupling(word, bit, rising, False, value)
                                   for rising in (True, False) for value in (0, 1)],
        "port interaction row": [port_interaction(word, word + 1, bit), port_interaction(word, word - 1, bit)],
    }
    if words > columns:
        below = word + columns if word + columns < words else word - columns
        catalogue["port interaction column"] = [port_interaction(word, below, bit), port_interaction(below, word, bit)]
    return catalogue

