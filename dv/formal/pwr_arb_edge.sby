# ============================================================================
# pwr_arb_edge.sby : token arbiter, six requesters, grant limit 1
# ============================================================================

# Unbounded: abc pdr proves every property in every reachable state. The
# grant bound at this size is (6 - 1) x (1 + 1) + 1 = 11 cycles, and every
# grant lasts one cycle.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top pwr_arb -G GRANT_LIMIT=1 nsn_sync.sv nsn_pwr_arb.sv pwr_arb.sv
prep -top pwr_arb

[files]
../../rtl/nsn_sync.sv
../../rtl/nsn_pwr_arb.sv
pwr_arb.sv
