"""IEEE 1149.1 TAP controller and the block's JTAG instruction set."""

IR_LENGTH = 5
IR_CAPTURE = 0b00001

IDCODE = 0b00001
DBG_CTRL = 0b01000
DBG_ACCESS = 0b01001
BYPASS = 0b11111

IDCODE_DEFAULT = 0x14D42001

DR_LENGTH = {IDCODE: 32, DBG_CTRL: 32, DBG_ACCESS: 46}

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
    """The TAP as the debugger sees it: state, instruction and the registers that capture
    fixed values. DBG_CTRL and DBG_ACCESS captures come from the debug-access model."""

    def __init__(self, idcode=IDCODE_DEFAULT):
        self.idcode = idcode
        self.reset()

    def reset(self):
        self.state = RESET
        self.instruction = IDCODE
        self.shift = 0
        self.length = 0

    def capture_value(self):
        if self.instruction == IDCODE:
            return self.idcode
        return 0

    def step(self, tms, tdi, capture=None):
        """One rising TCK edge; returns the bit that was on TDO before it (None outside shifts).
        capture gives the captured value of DBG_CTRL and DBG_ACCESS."""
        state = self.state
        tdo = None
        if state in SHIFT_STATES:
            tdo = self.shift & 1
            self.shift = (self.shift >> 1) | (tdi << (self.length - 1))
        elif state == CAPTURE_IR:
            self.length = IR_LENGTH
            self.shift = IR_CAPTURE
        elif state == CAPTURE_DR:
            self.length = data_register(self.instruction)
            if self.instruction in (DBG_CTRL, DBG_ACCESS) and capture is not None:
                self.shift = capture
            else:
                self.shift = self.capture_value()
        elif state == UPDATE_IR:
            self.instruction = self.shift & ((1 << IR_LENGTH) - 1)
        self.state = NEXT[state][tms]
        if self.state == RESET:
            self.instruction = IDCODE
        return tdo
