# retire order of the order unit's per-position lists at eight tags and two
# positions; k-induction over the harness's list invariant, so prove is a full proof
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -G TAG_BITS=3 -G POS_BITS=1 chd_order_pick.v chd_order_list.v order_formal.sv --top order_formal
prep -top order_formal

[files]
../../rtl/include/chd_params.vh
../../rtl/include/chd_defs.vh
../../rtl/include/chd_fp.vh
../../rtl/be/chd_order_pick.v
../../rtl/be/chd_order_list.v
order_formal.sv
