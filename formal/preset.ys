# Formal start
#
# Give the configuration registers the values that software writes first: window 0 of both
# regions over every line, and the quiesce-done interrupts of both regions enabled. Only the
# reset values of these registers change, and only in the proof's netlist, so the enables
# and later commands still come through the register port.
cd cha_formal_top
select -assert-count 1 c:$driver$u_cha_top.u_regs.window_q[0][0].limit
select -assert-count 1 c:$driver$u_cha_top.u_regs.window_q[1][0].limit
select -assert-count 1 c:$driver$u_cha_top.u_regs.window_q[0][0].enable
select -assert-count 1 c:$driver$u_cha_top.u_regs.window_q[1][0].enable
select -assert-count 1 c:$driver$u_cha_top.u_regs.irq_enable_q
connect -port $driver$u_cha_top.u_regs.window_q[0][0].limit AD 42'h3ffffff
connect -port $driver$u_cha_top.u_regs.window_q[1][0].limit AD 42'h3ffffff
connect -port $driver$u_cha_top.u_regs.window_q[0][0].enable AD 1'b1
connect -port $driver$u_cha_top.u_regs.window_q[1][0].enable AD 1'b1
connect -port $driver$u_cha_top.u_regs.irq_enable_q AD 19'h3
cd
