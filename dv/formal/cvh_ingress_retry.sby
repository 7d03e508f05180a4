# ============================================================================
# cvh_ingress_retry.sby
# Retry queue age order and reservation proof
# ============================================================================
[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I . -G CORES=4 --top cvh_ingress_retry_prop cvh_ingress_retry.v cvh_ingress_retry_prop.sv
prep -top cvh_ingress_retry_prop

[files]
../../rtl/include/cvh_defs.vh
../../rtl/slice/cvh_ingress_retry.v
cvh_ingress_retry_prop.sv
