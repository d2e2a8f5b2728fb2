"""IEEE 1149.1 TAP controller and the block's JTAG instruction set."""

from . import debug

IR_LENGTH = 5
IR_CAPTURE = 0b00001

IDCODE = 0b00001
DBG_CTRL = 0b01000
DBG_ACCESS = 0b01001
BYPASS = 0b11111

IDCODE_DEFAULT = 0x14D42001

DR_LENGTH = {IDCODE: 32, DBG_CTRL: 32, DBG_ACCESS: 46}

# Capture bits of the debug registers that are fixed whatever the bridge state, as
# (value, mask); the remaining bits come from the debug-access rules.
CTRL_STATUS_BITS = (1 << debug.CTRL_CAPTURE_LAYOUT.fields["sticky_busy"][0]
                    | 1 << debug.CTRL_CAPTURE_LAYOUT.fields["outstanding"][0])
ACCESS_STATUS_BITS = sum(((1 << size) - 1) << lsb for lsb, size in debug.ACCESS_CAPTURE_LAYOUT.fields.values())
FIXED_CAPTURE = {
    DBG_CTRL: (debug.pack_ctrl_capture(), ((1 << 32) - 1) & ~CTRL_STATUS_BITS),
    DBG_ACCESS: (0, ((1 << 46) - 1) & ~ACCESS_STATUS_BITS),
}

RESET = "Test-Logic-Reset"
IDLE = "Run-Test/Idle"
SELECT_DR = "Select-DR-Scan"
CAPTURE_DR = "Capture-DR"
SHIFT_DR = "Shift-DR"
EXIT1_DR = "Exit1-DR"
PAUSE_DR = "Pause-DR"
EXIT2_DR = "Exit2-DR"
UPDATE_DR = "Update-DR"
SELECT_IR = "Select-IR-Scan"
CAPTURE_IR = "Capture-IR"
SHIFT_IR = "Shift-IR"
EXIT1_IR = "Exit1-IR"
PAUSE_IR = "Pause-IR"
EXIT2_IR = "Exit2-IR"
UPDATE_IR = "Update-IR"

# next state for TMS 0 and TMS 1
NEXT = {
    RESET: (IDLE, RESET),
    IDLE: (IDLE, SELECT_DR),
    SELECT_DR: (CAPTURE_DR, SELECT_IR),
    CAPTURE_DR: (SHIFT_DR, EXIT1_DR),
    SHIFT_DR: (SHIFT_DR, EXIT1_DR),
    EXIT1_DR: (PAUSE_DR, UPDATE_DR),
    PAUSE_DR: (PAUSE_DR, EXIT2_DR),
    EXIT2_DR: (SHIFT_DR, UPDATE_DR),
    UPDATE_DR: (IDLE, SELECT_DR),
    SELECT_IR: (CAPTURE_IR, RESET),
    CAPTURE_IR: (SHIFT_IR, EXIT1_IR),
    SHIFT_IR: (SHIFT_IR, EXIT1_IR),
    EXIT1_IR: (PAUSE_IR, UPDATE_IR),
    PAUSE_IR: (PAUSE_IR, EXIT2_IR),
    EXIT2_IR: (SHIFT_IR, UPDATE_IR),
    UPDATE_IR: (IDLE, SELECT_DR),
}

STATES = tuple(NEXT)
SHIFT_STATES = (SHIFT_DR, SHIFT_IR)
IR_STATES = (SELECT_IR, CAPTURE_IR, SHIFT_IR, EXIT1_IR, PAUSE_IR, EXIT2_IR, UPDATE_IR)

# encoding of tap_state_e in the package
ENCODING = {state: code for code, state in enumerate(
    (RESET, IDLE, SELECT_DR, CAPTURE_DR, SHIFT_DR, EXIT1_DR, PAUSE_DR, EXIT2_DR, UPDATE_DR,
     SELECT_IR, CAPTURE_IR, SHIFT_IR, EXIT1_IR, PAUSE_IR, EXIT2_IR, UPDATE_IR))}


def data_register(instruction):
    """Length of the data register that an instruction selects; 1 for BYPASS and unused codes."""
    return DR_LENGTH.get(instruction, 1)


def path(start, goal):
    """Shortest TMS sequence from one state to another (empty when they are equal)."""
    if start == goal:
        return []
    frontier = [(start, [])]
    seen = {start}
    while frontier:
        following = []
        for state, bits in frontier:
            for tms in (0, 1):
                target = NEXT[state][tms]
                if target == goal:
                    return bits + [tms]
                if target not in seen:
                    seen.add(target)
                    following.append((target, bits + [tms]))
        frontier = following
    raise ValueError(f"no path from {start} to {goal}")


class Tap:
    """The TAP as the debugger sees it: state, instruction, the instruction shift register
    and the selected data shift register. DBG_CTRL and DBG_ACCESS captures come from the
    debug-access rules; without one, only their fixed bits are known (known holds the mask of
    data register bits whose value the model knows)."""

    def __init__(self, idcode=IDCODE_DEFAULT):
        self.idcode = idcode
        self.updates = []
        self.reset()

    def reset(self):
        """TRST; the list of updates is kept."""
        self.state = RESET
        self.instruction = IDCODE
        self.ir_shift = IR_CAPTURE
        self.dr_shift = 0
        self.dr_length = data_register(IDCODE)
        self.known = 0

    def copy(self):
        other = Tap(self.idcode)
        other.__dict__.update(self.__dict__)
        other.updates = list(self.updates)
        return other

    @property
    def shift(self):
        return self.ir_shift if self.state in IR_STATES else self.dr_shift

    @property
    def length(self):
        return IR_LENGTH if self.state in IR_STATES else self.dr_length

    def outputs(self):
        """(tdo_en, tdo) while TCK is low in the present state; tdo is None when the bit
        that the design shows is not known to the model."""
        if self.state == SHIFT_IR:
            return 1, self.ir_shift & 1
        if self.state == SHIFT_DR:
            return 1, (self.dr_shift & 1) if self.known & 1 else None
        return 0, 0

    def capture_value(self):
        if self.instruction == IDCODE:
            return self.idcode
        return 0

    def capture(self, value=None):
        """Load the data shift register as Capture-DR does."""
        self.dr_length = data_register(self.instruction)
        full = (1 << self.dr_length) - 1
        if self.instruction in FIXED_CAPTURE and value is None:
            self.dr_shift, self.known = FIXED_CAPTURE[self.instruction]
        elif self.instruction in FIXED_CAPTURE:
            self.dr_shift, self.known = value, full
        else:
            self.dr_shift, self.known = self.capture_value(), full

    def step(self, tms, tdi, capture=None):
        """One rising TCK edge; returns the bit that was on TDO before it (None outside shifts).
        capture gives the captured value of DBG_CTRL and DBG_ACCESS. Every Update-DR edge
        appends (instruction, register, known mask) to updates."""
        state = self.state
        tdo = None
        if state == SHIFT_IR:
            tdo = self.ir_shift & 1
            self.ir_shift = (self.ir_shift >> 1) | (tdi << (IR_LENGTH - 1))
        elif state == SHIFT_DR:
            tdo = self.dr_shift & 1
            top = self.dr_length - 1
            self.dr_shift = (self.dr_shift >> 1) | (tdi << top)
            self.known = (self.known >> 1) | (1 << top)
        elif state == CAPTURE_IR:
            self.ir_shift = IR_CAPTURE
        elif state == CAPTURE_DR:
            self.capture(capture)
        elif state == UPDATE_IR:
            self.instruction = self.ir_shift
        elif state == UPDATE_DR:
            self.updates.append((self.instruction, self.dr_shift, self.known))
        self.state = NEXT[state][tms]
        if self.state == RESET:
            self.instruction = IDCODE
        return tdo


def access_event(update):
    """The access that an Update-DR starts on an idle bridge: (write, address, data), None
    for none, or "unknown" when the operation bits are not known."""
    instruction, value, known = update
    if instruction != DBG_ACCESS:
        return None
    if known & 0b11 != 0b11:
        return "unknown"
    op, address, data = debug.unpack_access_update(value)
    if op not in (debug.OP_READ, debug.OP_WRITE):
        return None
    return op == debug.OP_WRITE, address, data


def observe(tap, tms_bits, tdi_bits):
    """What a debugger sees for a TMS and TDI sequence from the state of a model: for every
    rising edge, TDO enable and TDO while TCK is low before it, and the access that the edge
    starts. A TDO bit or access that the model does not know is None or "unknown"."""
    tap = tap.copy()
    seen = []
    for tms, tdi in zip(tms_bits, tdi_bits):
        enable, tdo = tap.outputs()
        count = len(tap.updates)
        tap.step(tms, tdi)
        event = access_event(tap.updates[-1]) if len(tap.updates) > count else None
        seen.append((enable, tdo, event))
    return seen


def _alike(first, second):
    for (enable, tdo, event), (other_enable, other_tdo, other_event) in zip(first, second):
        if enable != other_enable:
            return False
        if tdo is not None and other_tdo is not None and tdo != other_tdo:
            return False
        if "unknown" not in (event, other_event) and event != other_event:
            return False
    return True


def _contents(tap):
    return tap.state, tap.instruction, tap.ir_shift, tap.dr_shift, tap.dr_length, tap.known


def _in_state(tap, state):
    other = tap.copy()
    other.state = state
    if state == RESET:
        other.instruction = IDCODE
    return other


def equivalent(tap, state):
    """True when the TAP in another state, the registers being the same, would be in the same
    state with the same registers after any edge and start no access: no debugger can then
    tell the two apart."""
    for tms in (0, 1):
        first = tap.copy()
        second = _in_state(tap, state)
        first.updates = []
        second.updates = []
        first.step(tms, 0)
        second.step(tms, 0)
        events = [access_event(update) for update in first.updates + second.updates]
        if _contents(first) != _contents(second) or any(events):
            return False
    return True


def confusable(tap, tms_bits, tdi_bits):
    """The other states that the sequence would not tell apart from the state of the model,
    the registers being the same (Test-Logic-Reset also selecting IDCODE). States that no
    sequence can tell apart (see equivalent) are left out."""
    expected = observe(tap, tms_bits, tdi_bits)
    return [state for state in STATES
            if state != tap.state and not equivalent(tap, state)
            and _alike(expected, observe(_in_state(tap, state), tms_bits, tdi_bits))]
