[tasks]
prove_w16
prove_w8
bmc_w64

[options]
prove_w16: mode prove
prove_w8: mode prove
bmc_w64: mode bmc
bmc_w64: depth 12

[engines]
prove_w16: abc pdr
prove_w8: abc pdr
bmc_w64: smtbmc bitwuzla

[script]
read_verilog -formal chd_walk_iter.v
read_verilog -formal -sv chd_walk_iter_formal.sv
prove_w16: chparam -set WIDTH 16 -set SLOTS 2 chd_walk_iter_formal
prove_w8: chparam -set WIDTH 8 -set SLOTS 1 chd_walk_iter_formal
bmc_w64: chparam -set WIDTH 64 -set SLOTS 2 chd_walk_iter_formal
prep -top chd_walk_iter_formal

[files]
../../rtl/be/chd_walk_iter.v
chd_walk_iter_formal.sv
