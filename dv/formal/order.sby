# the order unit's lists never retire a quad ahead of an older quad at its position;
# bounded proof of 20 cycles from reset at four tags and two positions
# run from dv/formal: sby -f order.sby (tasks bmc and cover)
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal -sv -I. chd_order_pick.v chd_order_list.v order_formal.sv
prep -top order_formal
memory_map
opt -fast

[files]
../../rtl/include/chd_params.vh
../../rtl/include/chd_defs.vh
../../rtl/include/chd_fp.vh
../../rtl/be/chd_order_pick.v
../../rtl/be/chd_order_list.v
order_formal.sv
