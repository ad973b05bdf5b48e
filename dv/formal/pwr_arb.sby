# ============================================================================
# pwr_arb.sby : token arbiter, six requesters, grant limit 9
# ============================================================================

# Unbounded: abc pdr proves every property in every reachable state. The
# grant bound at this size is (6 - 1) x (9 + 1) + 1 = 51 cycles.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top pwr_arb nsn_sync.sv nsn_pwr_arb.sv pwr_arb.sv
prep -top pwr_arb

[files]
../../rtl/nsn_sync.sv
../../rtl/nsn_pwr_arb.sv
pwr_arb.sv
