# ============================================================================
# cvh_mem_rd.sby
# Line buffer hold proof of the read unit
# ============================================================================
[tasks]
prove: default
cover: default
bmc
pdr

[options]
timeout 900
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 18
bmc: mode bmc
bmc: depth 20
pdr: mode prove

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices
pdr: abc pdr

[script]
read_slang -D FORMAL -I . --top cvh_mem_rd_prop cvh_rr_arb.v cvh_mem_rd.v cvh_mem_rd_env_chk.sv cvh_mem_rd_prop.sv
prep -flatten -top cvh_mem_rd_prop
memory_map
opt -fast
# Attempt counts and responses only choose between a retry and a completion,
# so they are left free. Line data never reaches a property and is removed.
cutpoint w:u_rd.lb_att_reg* w:u_rd.lb_resp0_reg* w:u_rd.lb_wr_resp_reg
opt_clean

[files]
../../rtl/include/cvh_defs.vh
../../rtl/include/cvh_regs.vh
../../rtl/include/cvh_mem_report.vh
../../rtl/common/cvh_rr_arb.v
../../rtl/slice/cvh_mem_rd.v
../../rtl/chk/cvh_mem_rd_env_chk.sv
cvh_mem_rd_prop.sv
