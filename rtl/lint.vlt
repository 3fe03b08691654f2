`verilator_config

// The completion lanes of mkb_rx feed the tracker, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*/mkb_top.v" -match "*Signal is not used: 'cpl_*"
