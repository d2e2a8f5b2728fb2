rtl/fault/mbst_slot_watchdog.sv
rtl/fault/mbst_fault.sv
