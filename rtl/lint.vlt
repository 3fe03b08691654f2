`verilator_config

// The quarantine period feeds the tracker's quarantine, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*/mkb_top.v" -match "*Signal is not used: 'quarantine_us'*"
