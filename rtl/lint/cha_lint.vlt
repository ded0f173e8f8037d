`verilator_config

// The line helpers take a whole line address and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*/rtl/pkg/cha_pkg.sv" -match "*Bits of function variable are not used: 'line'*"
