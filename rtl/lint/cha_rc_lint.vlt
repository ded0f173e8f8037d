`verilator_config

// The line and address helpers take a whole address and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*/rtl/rc/cha_rc_pkg.sv" -match "*Bits of function variable are not used: '*'*"
// The last flop of a reset synchronizer drives asynchronous resets, and its chain shifts on the clock
lint_off -rule SYNCASYNCNET -file "*/rtl/common/cha_sync.sv" -match "*stage_q*"
// The home's package also holds the home's own sizes and lanes, which the cache does not use
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/cha_pkg.sv"
// The home's line helpers take a whole line and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/cha_pkg.sv" -match "*Bits of function variable are not used: '*'*"
