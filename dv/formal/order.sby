# order-list retire order, tags and progress at eight tags and two positions
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
# cover traces are replayed from the witness in Yosys, because dumping them
# from the solver took most of the cover run
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -G TAG_BITS=3 -G POS_BITS=1 chd_ram_1r1w.v chd_order_pick.v chd_order_list.v order_formal.sv --top order_formal
prep -top order_formal
# the shadow order matrix gets 72 write ports, which the solver handles
# far faster as flip-flops than as an array
memory_map

[files]
../../rtl/include/chd_params.vh
../../rtl/include/chd_defs.vh
../../rtl/include/chd_fp.vh
../../rtl/common/chd_ram_1r1w.v
../../rtl/be/chd_order_pick.v
../../rtl/be/chd_order_list.v
order_formal.sv
