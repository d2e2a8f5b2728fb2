from collections import deque

from . import records as rec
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


# register block access rules, shared by APB and the debug port
READ_ONLY_REGISTERS = (
    rec.REG_ID, rec.REG_BOOT_STATUS, rec.REG_SESSION_STATUS, rec.REG_RESET_POLICY, rec.REG_RQ_STATUS,
    rec.REG_RQ_DATA0, rec.REG_RQ_DATA1, rec.REG_RQ_DATA2, rec.REG_RQ_DATA3, rec.REG_FUSE_STATUS,
    rec.REG_TRIM_STATUS, rec.REG_BUILD, rec.REG_CAPTURE_TABLE0, rec.REG_CAPTURE_TABLE1, rec.REG_DUMP_STATUS,
)
MAPPED_REGISTERS = tuple(range(rec.REG_ID, rec.REG_DUMP_STATUS + 4, 4))
DUMP_CONFIG_REGISTERS = {rec.REG_DUMP_BASE: "base", rec.REG_DUMP_SIZE: "size", rec.REG_DUMP_LIMIT: "limit",
                         rec.REG_DUMP_TIMEOUT: "timeout"}
IDLE_REGISTERS = (rec.REG_SESSION_CTRL, rec.REG_BUDGET, rec.REG_QUIESCE_CFG, rec.REG_CLOCK_CFG,
                  *DUMP_CONFIG_REGISTERS, rec.REG_DUMP_PTR)
CONFIG_REGISTERS = (
    rec.REG_BUDGET, rec.REG_FAULT_CLASS0, rec.REG_FAULT_CLASS1, rec.REG_FAULT_IRQ_EN, rec.REG_RQ_THRESHOLD,
    rec.REG_QUIESCE_CFG, rec.REG_CLOCK_CFG, rec.REG_FUSE_CTRL,
)
RQ_DATA_REGISTERS = (rec.REG_RQ_DATA0, rec.REG_RQ_DATA1, rec.REG_RQ_DATA2, rec.REG_RQ_DATA3)
FULL_STROBE = 0xF
SESSION_START_BIT = 8
MAX_ONLINE_TARGET = rec.ONLINE_TARGET_CLOCK


def fault_class_reset():
    """Fault classes out of reset: the parity source unrecoverable, every other recoverable."""
    classes = 0
    for source in range(rec.NUM_FAULT_SOURCES):
        code = rec.CLASS_UNRECOVERABLE if source == rec.FAULT_PARITY else rec.CLASS_RECOVERABLE
        classes |= code << (2 * source)
    return classes


def parity(value):
    return bin(value).count("1") & 1


def config_reset():
    return {
        "budget": 0xFFF, "quiesce_debounce": 0x10, "quiesce_timeout": 0x10, "lock_timeout": 0x10,
        "clksel_timeout": 0x100, "reset_policy": 0, "fault_class": fault_class_reset(), "fault_irq_enable": 0,
        "session_irq_enable": 0, "queue_irq_enable": 0, "queue_threshold": 0, "fuse_program_enable": 0,
    }


class Registers:
    """Contents of the register block and the rules of one access, taken one at a time in the
    order the access path takes them.

    The attributes set in __init__ mirror what other units drive into the block, such as fault
    and event status, boot and session state, and fuse and trim status. A caller keeps them up
    to date, and a new session state ends a pending start. write() and debug_access() apply an
    access at once. The unit testbench applies the operations of write_operations() itself, at
    the cycle the access takes effect.
    """

    STATE = ("locked", "armed", "config", "stored_parity", "queue", "popped", "fault_status", "inject_status",
             "session_event", "boot_status", "session_state", "session_target", "fuse_load_done",
             "fuse_bad_count", "trim_codes", "capture_table", "starting", "dump", "dump_ptr", "dump_busy",
             "dump_hung", "dump_next_seq")

    def __init__(self, build=rec.DEFAULT_BUILD):
        self.build = build
        self.fault_status = 0
        self.inject_status = 0
        self.session_event = 0
        self.boot_status = 0
        self.session_state = rec.SESSION_RESET
        self.session_target = 0
        self.fuse_load_done = 0
        self.fuse_bad_count = 0
        self.trim_codes = 0
        self.capture_table = rec.CAPTURE_TABLE_RESET
        # DUMP_PTR and DUMP_STATUS as the dump unit drives them
        self.dump_ptr = 0
        self.dump_busy = 0
        self.dump_hung = 0
        self.dump_next_seq = 0
        # an accepted start makes the block busy before the session state shows it
        self.starting = False
        self.reset()

    def reset(self):
        """Cold reset of the block; the mirrored inputs are left to the caller."""
        self.locked = True
        self.armed = False
        self.config = config_reset()
        self.dump = dict(rec.DUMP_CONFIG_RESET)
        self.stored_parity = self.parity()
        self.queue = deque()
        self.popped = 0

    def snapshot(self):
        """An independent copy of the register state, for a prediction that must not change it."""
        copy = Registers(self.build)
        for name in self.STATE:
            value = getattr(self, name)
            if isinstance(value, (dict, deque)):
                value = type(value)(value)
            setattr(copy, name, value)
        return copy

    @property
    def session_state(self):
        return self._session_state

    @session_state.setter
    def session_state(self, state):
        # the scheduler's state takes over from a pending start
        self._session_state = state
        self.starting = False

    def set_session(self, state, target=0):
        self.session_state = state
        self.session_target = target

    # derived values
    def config_word(self):
        config = self.config
        return rec.CONFIG_LAYOUT.pack(
            **{name: value & ((1 << rec.CONFIG_LAYOUT.fields[name][1]) - 1) for name, value in config.items()})

    def dump_word(self):
        """dump_config_t as the block drives it."""
        return rec.DUMP_CONFIG_LAYOUT.pack(**self.dump)

    def parity(self):
        """Parity of every bit the parity bit covers: the configuration and the four dump
        configuration registers, DUMP_PTR not among them."""
        value = 0
        for field in (*self.config.values(), *self.dump.values()):
            value ^= parity(field)
        return value

    def mismatch(self):
        return self.parity() != self.stored_parity

    @property
    def sequence(self):
        """Head sequence number: records popped since the cold reset, modulo 256."""
        return self.popped % rec.RQ_SEQ_MODULO

    def rq_status(self):
        level = len(self.queue)
        return rec.RQ_STATUS_LAYOUT.pack(
            level=level, empty=int(level == 0), full=int(level == rec.RQ_DEPTH), sequence=self.sequence)

    def absent(self, address):
        build = self.build
        return ((address == rec.REG_SESSION_CTRL and not build.online_en)
                or (address in (rec.REG_FUSE_CTRL, rec.REG_FUSE_STATUS) and not build.repair_en)
                or (address == rec.REG_TRIM_STATUS and not build.osc_en))

    def mapped(self, address):
        return address in MAPPED_REGISTERS

    # reads
    def read_value(self, address):
        config = self.config
        if not self.mapped(address) or address in rec.WRITE_ONLY_REGISTERS or self.absent(address):
            return 0
        if address == rec.REG_ID:
            return rec.ID_VALUE
        if address == rec.REG_LOCK:
            return int(self.locked)
        if address == rec.REG_BOOT_STATUS:
            fields = rec.BOOT_STATUS_PORT_LAYOUT.unpack(self.boot_status)
            return rec.BOOT_STATUS_LAYOUT.pack(**{name: fields[name] for name in rec.BOOT_STATUS_LAYOUT.fields})
        if address == rec.REG_SESSION_STATUS:
            return rec.SESSION_STATUS_LAYOUT.pack(state=self.session_state, target=self.session_target)
        if address == rec.REG_BUDGET:
            return config["budget"]
        if address == rec.REG_RESET_POLICY:
            return config["reset_policy"]
        if address == rec.REG_FAULT_STATUS:
            return self.fault_status | (self.inject_status << 30)
        if address == rec.REG_FAULT_CLASS0:
            return config["fault_class"] & 0xFFFFFFFF
        if address == rec.REG_FAULT_CLASS1:
            return config["fault_class"] >> 32
        if address == rec.REG_FAULT_IRQ_EN:
            return (config["fault_irq_enable"] | (config["session_irq_enable"] << 29)
                    | (config["queue_irq_enable"] << 30))
        if address == rec.REG_EVENT_STATUS:
            return self.session_event
        if address == rec.REG_RQ_STATUS:
            return self.rq_status()
        if address == rec.REG_RQ_THRESHOLD:
            return config["queue_threshold"]
        if address in RQ_DATA_REGISTERS:
            if not self.queue:
                return 0
            return (self.queue[0] >> (32 * RQ_DATA_REGISTERS.index(address))) & 0xFFFFFFFF
        if address == rec.REG_QUIESCE_CFG:
            return config["quiesce_debounce"] | (config["quiesce_timeout"] << 16)
        if address == rec.REG_CLOCK_CFG:
            return config["lock_timeout"] | (config["clksel_timeout"] << 16)
        if address == rec.REG_FUSE_CTRL:
            return config["fuse_program_enable"]
        if address == rec.REG_FUSE_STATUS:
            return self.fuse_load_done | (self.fuse_bad_count << 8)
        if address == rec.REG_TRIM_STATUS:
            return self.trim_codes
        if address == rec.REG_BUILD:
            return self.build.build_register()
        if address in (rec.REG_CAPTURE_TABLE0, rec.REG_CAPTURE_TABLE1):
            return rec.capture_table_registers(self.capture_table)[address]
        if address in DUMP_CONFIG_REGISTERS:
            return self.dump[DUMP_CONFIG_REGISTERS[address]]
        if address == rec.REG_DUMP_PTR:
            return self.dump_ptr
        if address == rec.REG_DUMP_STATUS:
            return rec.DUMP_STATUS_LAYOUT.pack(busy=self.dump_busy, hung=self.dump_hung, next_seq=self.dump_next_seq)
        raise AssertionError(f"no read rule for {address:#x}")

    def read(self, address):
        """(error, data) of a read."""
        if not self.mapped(address):
            return True, 0
        return False, self.read_value(address)

    # writes
    def write_error(self, address, data, strobe=FULL_STROBE):
        if address == rec.REG_KEY:
            return False
        if not self.mapped(address) or address in READ_ONLY_REGISTERS or self.absent(address):
            return True
        if strobe != FULL_STROBE:
            return True
        if self.locked and address != rec.REG_LOCK:
            return True
        if address in IDLE_REGISTERS and (self.session_state != rec.SESSION_IDLE or self.starting):
            return True
        if address == rec.REG_SESSION_CTRL and data >> SESSION_START_BIT & 1:
            target = data & 0x1F
            if target > MAX_ONLINE_TARGET or (target == MAX_ONLINE_TARGET and not self.build.osc_en):
                return True
        if address == rec.REG_RQ_POP and (not self.queue or rec.RQ_POP_LAYOUT.get(data, "sequence") != self.sequence):
            return True
        return self.dump_write_error(address, data)

    def dump_write_error(self, address, data):
        dump = self.dump
        if address in (rec.REG_DUMP_BASE, rec.REG_DUMP_SIZE):
            base = data if address == rec.REG_DUMP_BASE else dump["base"]
            size = data if address == rec.REG_DUMP_SIZE else dump["size"]
            return bool(data % rec.DUMP_ALIGN) or base + size > 1 << 32
        if address == rec.REG_DUMP_LIMIT:
            return data > rec.MAX_DUMP_LIMIT
        if address == rec.REG_DUMP_TIMEOUT:
            return bool(data >> 16)
        if address == rec.REG_DUMP_PTR:
            return data != 0 or bool(self.dump_busy)
        return False

    def key_step(self, address, data, strobe=FULL_STROBE):
        """(armed, unlock, fault) after a write: every write takes part in the key sequence."""
        if address != rec.REG_KEY:
            return False, False, self.armed
        first = strobe == FULL_STROBE and data == rec.KEY_FIRST
        second = strobe == FULL_STROBE and data == rec.KEY_SECOND
        if self.armed and second:
            return False, True, False
        if not self.armed and first:
            return True, False, False
        return False, False, True

    def write_operations(self, address, data, strobe=FULL_STROBE):
        """(error, key fault, operations, pulses) of a write, without applying it.

        The operations go to apply() in order. The pulses are the one-cycle outputs of the
        write toward the other units, keyed by port name without its prefix.
        """
        armed, unlock, fault = self.key_step(address, data, strobe)
        operations = [("unlock", None)] if unlock else []
        operations.append(("armed", armed))
        pulses = {}
        error = self.write_error(address, data, strobe)
        if error or address == rec.REG_KEY:
            return error, fault, operations, pulses
        if address == rec.REG_LOCK and data & 1:
            operations.append(("lock", None))
        elif address == rec.REG_SESSION_CTRL and data >> SESSION_START_BIT & 1:
            pulses["online_cmd"] = rec.ONLINE_CMD_LAYOUT.pack(valid=1, target=data & 0x1F)
            operations.append(("start", None))
        elif address == rec.REG_FAULT_STATUS:
            pulses["fault_clear"] = data & ((1 << rec.NUM_FAULT_SOURCES) - 1)
            pulses["inject_clear"] = (data >> 30) & 3
        elif address == rec.REG_FAULT_INJECT:
            pulses["inject_set"] = data & 3
        elif address == rec.REG_EVENT_STATUS:
            pulses["event_clear"] = data & 1
        elif address == rec.REG_RQ_POP:
            operations.append(("pop", None))
        elif address == rec.REG_PARITY_INJECT and data & 1:
            operations.append(("flip", None))
        elif address in CONFIG_REGISTERS or address in DUMP_CONFIG_REGISTERS:
            operations.append(("config", (address, data)))
        elif address == rec.REG_DUMP_PTR:
            pulses["dump_ptr_reset"] = 1
            operations.append(("dump_ptr", None))
        return error, fault, operations, pulses

    def apply(self, kind, argument=None):
        if kind == "armed":
            self.armed = argument
        elif kind == "unlock":
            self.locked = False
        elif kind == "lock":
            self.locked = True
        elif kind == "pop":
            self.queue.popleft()
            self.popped += 1
        elif kind == "flip":
            self.stored_parity ^= 1
        elif kind == "config":
            self.apply_config_write(*argument)
        elif kind == "start":
            self.starting = True
        elif kind == "dump_ptr":
            self.dump_ptr = 0
        else:
            raise ValueError(f"unknown register operation {kind}")

    def apply_config_write(self, address, data):
        config = self.config
        if address == rec.REG_BUDGET:
            config["budget"] = data & 0xFFF
        elif address == rec.REG_FAULT_CLASS0:
            config["fault_class"] = (config["fault_class"] & ~0xFFFFFFFF) | data
        elif address == rec.REG_FAULT_CLASS1:
            config["fault_class"] = (config["fault_class"] & 0xFFFFFFFF) | ((data & 0xF) << 32)
        elif address == rec.REG_FAULT_IRQ_EN:
            config["fault_irq_enable"] = data & ((1 << rec.NUM_FAULT_SOURCES) - 1)
            config["session_irq_enable"] = (data >> 29) & 1
            config["queue_irq_enable"] = (data >> 30) & 1
        elif address == rec.REG_RQ_THRESHOLD:
            config["queue_threshold"] = data & 0x7F
        elif address == rec.REG_QUIESCE_CFG:
            config["quiesce_debounce"] = data & 0xFFFF
            config["quiesce_timeout"] = data >> 16
        elif address == rec.REG_CLOCK_CFG:
            config["lock_timeout"] = data & 0xFFFF
            config["clksel_timeout"] = data >> 16
        elif address == rec.REG_FUSE_CTRL:
            config["fuse_program_enable"] = data & 1
        elif address in DUMP_CONFIG_REGISTERS:
            self.dump[DUMP_CONFIG_REGISTERS[address]] = data
        self.stored_parity = self.parity()

    def apply_pulses(self, pulses):
        """The effect of a write's pulses on the mirrored fault and event status."""
        self.fault_status &= ~pulses.get("fault_clear", 0)
        self.inject_status &= ~pulses.get("inject_clear", 0)
        self.inject_status |= pulses.get("inject_set", 0)
        self.session_event &= ~pulses.get("event_clear", 0)
        if pulses.get("key_fault"):
            self.fault_status |= 1 << rec.FAULT_KEY_SEQUENCE

    def write(self, address, data, strobe=FULL_STROBE):
        """(error, key fault) of a write, applied at once."""
        error, fault, operations, pulses = self.write_operations(address, data, strobe)
        for kind, argument in operations:
            self.apply(kind, argument)
        self.apply_pulses({**pulses, "key_fault": fault})
        return error, fault

    def boot_load(self, config, dump=rec.DUMP_CONFIG_RESET):
        """The configuration pulse of a valid image: header values (BOOT_CONFIG_LAYOUT names) and
        the dump configuration, which carries the reset values when the image has no dump buffer
        record. Returns the pulses toward the dump unit."""
        for name in rec.BOOT_CONFIG_LAYOUT.fields:
            self.config[name] = config[name]
        self.dump = dict(dump)
        self.dump_ptr = 0
        self.stored_parity = self.parity()
        return {"dump_ptr_reset": 1}

    def push(self, record):
        if len(self.queue) >= rec.RQ_DEPTH:
            raise AssertionError("push into a full result queue")
        self.queue.append(record)

    # debug port
    def debug_access(self, op, address, data=0, enabled=True):
        """(status, data) that DBG_ACCESS captures for one access, applied at once.

        An operation other than read or write starts nothing and gives None. A write that is
        performed returns data 0.
        """
        if op not in (OP_READ, OP_WRITE):
            return None
        if not enabled:
            return STATUS_DISABLED, 0
        if op == OP_READ:
            error, value = self.read(address)
        else:
            error, _ = self.write(address, data)
            value = 0
        if error:
            return STATUS_ERROR, 0
        return STATUS_DONE, value

    def predict_debug(self, op, address, data=0, enabled=True):
        """debug_access() on a copy, leaving this state unchanged."""
        return self.snapshot().debug_access(op, address, data, enabled)

    def debug_response(self, write, address, data=0):
        """(error, data) on the register block's debug port for one request, applied at once."""
        status, value = self.debug_access(OP_WRITE if write else OP_READ, address, data)
        return status == STATUS_ERROR, value
