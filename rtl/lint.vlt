`verilator_config

// The checkers stay disarmed until they have seen reset, which needs an
// initial value on a checker-only flag
lint_off -rule PROCASSINIT -file "*/sva/*" -match "*'reset_seen'*"
