# one primitive's bit through the WCB at 512 primitives per pass
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
# cover traces are replayed from the witness in Yosys, because dumping them
# from the solver took most of the cover run
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -I . chd_mask_pick.v chd_mask_wcb.v wcb_ram_probe.sv wcb_formal.sv --top wcb_formal
prep -top wcb_formal
# the entry keys are read at 68 ports, which the solver handles faster as
# flip-flops than as an array
memory_map

[files]
../../rtl/include/chd_params.vh
../../rtl/include/chd_defs.vh
../../rtl/include/chd_fp.vh
../../rtl/fe/chd_mask_pick.v
../../rtl/fe/chd_mask_wcb.v
wcb_ram_probe.sv
wcb_formal.sv
