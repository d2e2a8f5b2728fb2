# The testbench sets the mbst_* variables before this file is read, and checks every line
# printed here against its models.

init

# scans
proc mbst_idcode {label} {
    global mbst_ir
    irscan mbst.tap $mbst_ir(idcode)
    set captured [drscan mbst.tap 32 0]
    echo "mbst idcode $label 0x$captured"
}

proc mbst_ctrl {label value} {
    global mbst_ir
    irscan mbst.tap $mbst_ir(ctrl)
    set request [format 0x%08x $value]
    set captured [drscan mbst.tap 32 $request]
    echo "mbst ctrl $label $request 0x$captured"
}

proc mbst_scan {label op address data args} {
    set request [format 0x%012x [expr {$op | ($address << 2) | ($data << 14)}]]
    set captured [drscan mbst.tap 46 $request {*}$args]
    echo "mbst access $label $request 0x$captured"
    set value [expr "0x$captured"]
    return [expr {($value >> 14) & 0xffffffff}]
}

# one access: the request, wait edges in Run-Test/Idle, then the scan that captures the result
proc mbst_access {label op address data wait} {
    global mbst_ir
    irscan mbst.tap $mbst_ir(access)
    mbst_scan $label/start $op $address $data
    if {$wait > 0} {
        runtest $wait
    }
    return [mbst_scan $label 0 0 0]
}

# The same with exactly idle edges in Run-Test/Idle. drscan always ends there, so for none
# the request ends in Pause-DR and Update-DR is left straight for Select-DR-Scan.
proc mbst_access_idle {label op address data idle} {
    global mbst_ir
    irscan mbst.tap $mbst_ir(access)
    if {$idle == 0} {
        mbst_scan $label/start $op $address $data -endstate DRPAUSE
        pathmove DRPAUSE DREXIT2 DRUPDATE DRSELECT DRCAPTURE DRSHIFT
    } else {
        mbst_scan $label/start $op $address $data
        if {$idle > 1} {
            runtest [expr {$idle - 1}]
        }
    }
    return [mbst_scan $label 0 0 0]
}

proc mbst_read {label address} {
    global mbst_wait
    return [mbst_access $label 1 $address 0 $mbst_wait]
}

proc mbst_write {label address data} {
    global mbst_wait
    mbst_access $label 2 $address $data $mbst_wait
}

# capture of the last result, without a new request
proc mbst_result {label} {
    global mbst_ir
    irscan mbst.tap $mbst_ir(access)
    return [mbst_scan $label 0 0 0]
}

# A BYPASS scan of a tagged value asks the testbench for an action, taken at its Update-DR.
proc mbst_tb {action} {
    global mbst_ir mbst_marker mbst_action
    irscan mbst.tap $mbst_ir(bypass)
    drscan mbst.tap 16 [format 0x%04x [expr {($mbst_marker << 8) | $mbst_action($action)}]]
    echo "mbst tb $action"
}

proc mbst_section {name} {
    global mbst_sections
    return [expr {[lsearch $mbst_sections $name] >= 0}]
}

mbst_idcode first
mbst_ctrl first 0

if {[mbst_section identification]} {
    mbst_read id $mbst_reg(id)
    mbst_read build $mbst_reg(build)
}

# writes while locked are refused
if {[mbst_section locked]} {
    mbst_write locked/budget $mbst_reg(budget) $mbst_value(locked_budget)
    mbst_read locked/budget_back $mbst_reg(budget)
}

# unlock, then a configuration write that the testbench reads back over APB
if {[mbst_section unlock]} {
    mbst_write key/first $mbst_reg(key) $mbst_value(key_first)
    mbst_write key/second $mbst_reg(key) $mbst_value(key_second)
    mbst_read key/lock $mbst_reg(lock)
    mbst_write threshold $mbst_reg(rq_threshold) $mbst_value(threshold)
    mbst_tb apb_threshold
}

# with i_dbg_en low nothing is performed, and the key sequence goes on across the refusals
if {[mbst_section disabled]} {
    mbst_write disabled/key_first $mbst_reg(key) $mbst_value(key_first)
    mbst_tb dbg_off
    mbst_write disabled/budget $mbst_reg(budget) $mbst_value(disabled_budget)
    mbst_read disabled/budget_back $mbst_reg(budget)
    mbst_tb dbg_on
    mbst_write disabled/key_second $mbst_reg(key) $mbst_value(key_second)
    mbst_read disabled/budget_after $mbst_reg(budget)
    mbst_read disabled/faults $mbst_reg(fault_status)
}

# too few edges in Run-Test/Idle: busy, and sticky busy until cleared
if {[mbst_section busy]} {
    mbst_access busy 1 $mbst_reg(id) 0 0
    mbst_ctrl busy/sticky 0
    mbst_write busy/ignored $mbst_reg(rq_threshold) $mbst_value(ignored_threshold)
    mbst_ctrl busy/clear $mbst_value(ctrl_clear)
    mbst_ctrl busy/cleared 0
    mbst_result busy/late
    mbst_read busy/threshold $mbst_reg(rq_threshold)
}

# a read at every idle count up to the required one, after a read of another value
if {[mbst_section idle]} {
    foreach idle $mbst_idle_counts {
        mbst_write idle$idle/set $mbst_reg(rq_threshold) $mbst_value(idle$idle)
        mbst_read idle$idle/before $mbst_reg(id)
        mbst_access_idle idle$idle 1 $mbst_reg(rq_threshold) 0 $idle
        mbst_ctrl idle$idle/clear $mbst_value(ctrl_clear)
        mbst_result idle$idle/late
    }
}

# on-line session started and polled over JTAG, its record popped with the head sequence number
if {[mbst_section online]} {
    mbst_tb online_start
    mbst_write online/start $mbst_reg(session_ctrl) $mbst_value(session_start)
    for {set poll 0} {$poll < $mbst_poll_limit} {incr poll} {
        runtest $mbst_poll_idle
        set status [mbst_read online/poll $mbst_reg(session_status)]
        if {($status & 7) == $mbst_value(session_idle)} {
            break
        }
    }
    mbst_tb online_end

    set rq_status [mbst_read online/rq_status $mbst_reg(rq_status)]
    set sequence [expr {($rq_status >> 16) & 0xff}]
    for {set word 0} {$word < 4} {incr word} {
        mbst_read online/data$word [expr {$mbst_reg(rq_data0) + 4 * $word}]
    }
    mbst_write online/pop_other $mbst_reg(rq_pop) [expr {($sequence + 1) & 0xff}]
    mbst_write online/pop $mbst_reg(rq_pop) $sequence
    mbst_read online/rq_status_after $mbst_reg(rq_status)
}

# TRST in mid-session, then OpenOCD's own IDCODE check again
if {[mbst_section trst]} {
    adapter assert trst
    adapter deassert trst
    echo "mbst trst"
    mbst_result trst/result
    jtag arp_init
    mbst_idcode trst
    mbst_ctrl trst 0
    mbst_read trst/id $mbst_reg(id)
}

# a core reset strikes the next request
if {[mbst_section reset]} {
    mbst_tb arm_core_reset
    mbst_access reset 1 $mbst_reg(id) 0 $mbst_reset_wait
    mbst_ctrl reset 0
    mbst_read reset/id $mbst_reg(id)
    mbst_read reset/lock $mbst_reg(lock)
}

echo "mbst end"
shutdown
