# ============================================================================
# cvh_fifo.sby
# FIFO order and ownership proof
# ============================================================================
[tasks]
prove4 prove size4
prove3 prove size3
cover3 cover size3

[options]
timeout 120
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
size4: read_slang -G WIDTH=4 -G DEPTH=4 --top cvh_fifo_prop cvh_fifo.v cvh_fifo_prop.sv
size3: read_slang -G WIDTH=4 -G DEPTH=3 --top cvh_fifo_prop cvh_fifo.v cvh_fifo_prop.sv
prep -top cvh_fifo_prop

[files]
../../rtl/common/cvh_fifo.v
cvh_fifo_prop.sv
