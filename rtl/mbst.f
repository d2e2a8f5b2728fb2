-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/boot/boot.f
-f rtl/sched/sched.f
-f rtl/fault/fault.f
-f rtl/part/part.f
-f rtl/clk/clk.f
-f rtl/prpg/prpg.f
-f rtl/resp/resp.f
-f rtl/dump/dump.f
-f rtl/march/march.f
-f rtl/bira/bira.f
-f rtl/osc/osc.f
-f rtl/jtag/jtag.f
-f rtl/top/top.f
