from .records import Layout

# jtag instructions
IR_W = 5
IR_CAPTURE = 0b00001
IR_IDCODE = 0b00001
IR_DBG_CTRL = 0b01000
IR_DBG_ACCESS = 0b01001
IR_BYPASS = 0b11111
IDCODE_DEFAULT = 0x14D42001

# data register lengths
IDCODE_W = 32
CTRL_W = 32
ACCESS_W = 46
BYPASS_W = 1
DEBUG_VERSION = 1

# access operations
OP_NONE = 0
OP_READ = 1
OP_WRITE = 2
OP_RESERVED = 3

# access status
STATUS_NONE = 0
STATUS_DONE = 1
STATUS_ERROR = 2
STATUS_BUSY = 3
STATUS_DISABLED = 4
STATUS_RESET = 5
STATUS_NAMES = ("none", "done", "error", "busy", "disabled", "reset")

ACCESS_UPDATE_LAYOUT = Layout(ACCESS_W, [("op", 0, 2), ("address", 2, 12), ("data", 14, 32)])
ACCESS_CAPTURE_LAYOUT = Layout(ACCESS_W, [("status", 2, 3), ("data", 14, 32)])
CTRL_CAPTURE_LAYOUT = Layout(
    CTRL_W,
    [("version", 0, 4), ("length", 4, 8), ("sticky_busy", 16, 1), ("outstanding", 17, 1)],
)
CTRL_CLEAR_BIT = 31

# dbg_request_t {write, address, data} and dbg_response_t {error, data}
REQUEST_LAYOUT = Layout(45, [("data", 0, 32), ("address", 32, 12), ("write", 44, 1)])
RESPONSE_LAYOUT = Layout(33, [("data", 0, 32), ("error", 32, 1)])


def instruction_register(code):
    """The data register an instruction selects, as (name, length)."""
    if code == IR_IDCODE:
        return "idcode", IDCODE_W
    if code == IR_DBG_CTRL:
        return "ctrl", CTRL_W
    if code == IR_DBG_ACCESS:
        return "access", ACCESS_W
    return "bypass", BYPASS_W


def pack_access(op, address, data=0):
    """DBG_ACCESS as shifted in for an Update-DR."""
    return ACCESS_UPDATE_LAYOUT.pack(op=op, address=address, data=data)


def unpack_access_update(bits):
    """(op, address, data) of a DBG_ACCESS update value."""
    fields = ACCESS_UPDATE_LAYOUT.unpack(bits)
    return fields["op"], fields["address"], fields["data"]


def pack_access_capture(status, data=0):
    """DBG_ACCESS as captured, the data forced to 0 unless the status is done."""
    return ACCESS_CAPTURE_LAYOUT.pack(status=status, data=data if status == STATUS_DONE else 0)


def unpack_access_capture(bits):
    """(status, data) of a captured DBG_ACCESS.

    Bits outside the two fields must capture 0, so a value with any of them set
    raises ValueError.
    """
    if ACCESS_CAPTURE_LAYOUT.unused_bits(bits) or bits >> ACCESS_W:
        raise ValueError(f"DBG_ACCESS capture {bits:#x} has bits set outside status and data")
    fields = ACCESS_CAPTURE_LAYOUT.unpack(bits)
    return fields["status"], fields["data"]


def pack_ctrl_capture(sticky_busy=0, outstanding=0):
    return CTRL_CAPTURE_LAYOUT.pack(
        version=DEBUG_VERSION, length=ACCESS_W, sticky_busy=sticky_busy, outstanding=outstanding
    )


def unpack_ctrl(bits):
    """Fields of a captured DBG_CTRL, with "reserved" holding every other bit."""
    fields = CTRL_CAPTURE_LAYOUT.unpack(bits)
    fields["reserved"] = CTRL_CAPTURE_LAYOUT.unused_bits(bits) | (bits >> CTRL_W) << CTRL_W
    return fields


def ctrl_clear_value():
    """DBG_CTRL update value that clears sticky busy."""
    return 1 << CTRL_CLEAR_BIT


def pack_request(write, address, data=0):
    return REQUEST_LAYOUT.pack(write=int(bool(write)), address=address, data=data)


def unpack_request(bits):
    fields = REQUEST_LAYOUT.unpack(bits)
    return bool(fields["write"]), fields["address"], fields["data"]


def pack_response(error, data=0):
    return RESPONSE_LAYOUT.pack(error=int(bool(error)), data=data)


def unpack_response(bits):
    fields = RESPONSE_LAYOUT.unpack(bits)
    return bool(fields["error"]), fields["data"]
