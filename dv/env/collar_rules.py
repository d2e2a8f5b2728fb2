from model import records as rec

CLASSES = (rec.MACRO_SRAM, rec.MACRO_REGFILE, rec.MACRO_TCAM)


def broken_rules(macro_class, enable, write, read, search, plane, same_word=False):
    """Names of the group bus rules that one cycle of strobes on a macro of a class breaks.
    same_word tells that the write and the read port address one word."""
    # a position of the reserved class has no collar, so any strobe on it is wrong
    if macro_class not in CLASSES:
        return [f"strobe on a position of class {macro_class}"]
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
    if macro_class == rec.MACRO_REGFILE and enable and write and read and same_word:
        broken.append("read and write of one word")
    return broken


def built_classes(scope):
    """MACRO_CLASS of a built unit as an int. A bench that checks against a table it cannot read
    would pass on any build, so a missing parameter fails here."""
    handle = getattr(scope, "MACRO_CLASS", None)
    if handle is None:
        raise AssertionError(f"no MACRO_CLASS in {scope._path}, the class rules cannot be checked")
    return int(handle.value)
