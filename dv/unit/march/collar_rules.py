from model import records as rec


def broken_rules(macro_class, enable, write, read, search, plane):
    """Names of the group bus rules of the interface specification (Memory groups) that one
    cycle of strobes on a macro of a class breaks."""
    broken = []
    if search and macro_class != rec.MACRO_TCAM:
        broken.append("search strobe")
    if plane and macro_class != rec.MACRO_TCAM:
        broken.append("plane select")
    if plane and not enable:
        broken.append("plane select without an access strobe")
    if read and macro_class != rec.MACRO_REGFILE:
        broken.append("read-port strobe")
    if enable and not write and macro_class == rec.MACRO_REGFILE:
        broken.append("read through the access strobe")
    if macro_class != rec.MACRO_REGFILE and enable + read + search > 1:
        broken.append("more than one strobe")
    return broken
