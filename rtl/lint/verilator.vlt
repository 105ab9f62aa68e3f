`verilator_config

// The 2048x39 macro carries seven spare bits per word that we never write and never read.
lint_off -rule UNUSEDSIGNAL -file "*/common/sy_ram_sp.sv" -match "*macro_rdata*"

// Package constants serve every unit and build, so no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*/pkg/*.sv"

// Assertions disable on the asynchronous reset, which the rule mistakes for a synchronous use.
lint_off -rule SYNCASYNCNET
