# ============================================================================
# cvh_rr_arb.sby
# Round-robin arbiter grant and progress proof
# ============================================================================
[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -G N=4 --top cvh_rr_arb_prop cvh_rr_arb.v cvh_rr_arb_prop.sv
prep -top cvh_rr_arb_prop

[files]
../../rtl/common/cvh_rr_arb.v
cvh_rr_arb_prop.sv
