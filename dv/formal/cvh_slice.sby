# ============================================================================
# cvh_slice.sby
# Slice hazard exclusion and single ownership, two cores
# ============================================================================
[tasks]
bmc
cover
prove
prove_inv prove

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40
prove: mode prove
prove: depth 3

[engines]
smtbmc yices

[script]
~prove_inv: read_slang -D FORMAL -I . --top cvh_slice_prop common/*.v slice/*.v cvh_owner_chk.sv cvh_slice_prop.sv
prove_inv: read_slang -D FORMAL -I . --top cvh_slice_prop common/*.v slice/*.v cvh_owner_chk.sv cvh_slice_prop.sv cvh_slice_inv.sv
prep -top cvh_slice_prop
memory_map
opt -fast

[files]
../../rtl/include/cvh_defs.vh
../../rtl/include/cvh_regs.vh
../../rtl/include/cvh_mem_report.vh
../../rtl/include/cvh_secded_w.vh
../../rtl/common/
../../rtl/slice/
../../rtl/chk/cvh_owner_chk.sv
cvh_slice_prop.sv
prove_inv: cvh_slice_inv.sv
